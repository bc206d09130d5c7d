#!/usr/bin/env python3
import argparse
import ast
import operator
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PKG = ROOT / "rtl" / "dgn_pkg.sv"
REGS = ROOT / "rtl" / "dgn_regs.sv"
HEADER = ROOT / "sw" / "dgn_regs.h"
SPEC = ROOT / "doc" / "interface.rst"

ENUMS = ("dgn_opcode_e", "dgn_stage_e", "dgn_status_e", "dgn_slot_err_e")
REQUIRED = ("VERSION_VALUE", "VERSION_MAJOR", "VERSION_MINOR", "SQE_BYTES", "CQE_BYTES", "TAGS", "SLOTS", "Z", "KB", "MB_MAX",
            "MQ_MAX", "PQ_MAX", "ROW_WEIGHT_MAX", "BF_SCHEDS", "BF_SCHED_LEN", "RD_RING", "RD_LOAD",
            "RD_MS", "RD_ENC", "WR_FAST", "WR_MS", "WR_ENC", "WR_CPL")
# Command kinds that never reach software: STAGE_XOR marks a min-sum command, and a
# completion reports STAGE 0 for an XOR job
INTERNAL = {"STAGE_XOR"}
MACROS = {"DGN_GET", "DGN_PUT", "DGN_REG_BF_SCHED", "DGN_REG_SLOT_CTRL", "DGN_REG_SLOT_STATUS",
          "DGN_REG_SLOT_CFG", "DGN_REG_CT_ENTRY", "DGN_BF_THR_SHIFT", "DGN_SQE_LLR_ENTRY_SHIFT"}
SIZED = re.compile(r"(\d+)\s*'\s*([hdb])\s*([0-9a-f_]+)", re.I)
BINARY = {ast.Add: operator.add, ast.Sub: operator.sub, ast.Mult: operator.mul,
          ast.Div: operator.floordiv, ast.LShift: operator.lshift, ast.BitOr: operator.or_}


# PACKAGE
def literal(match):
    return int(match.group(1)), int(match.group(3).replace("_", ""),
                                     {"h": 16, "d": 10, "b": 2}[match.group(2).lower()])


def evaluate(expr, env):
    expr = expr.strip()
    if expr.startswith("{"):
        value = 0
        for part in expr.strip("{}").split(","):
            width, item = literal(SIZED.fullmatch(part.strip()))
            value = (value << width) | item
        return value

    def walk(node):
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name):
            return env[node.id]
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.USub):
            return -walk(node.operand)
        if isinstance(node, ast.BinOp) and type(node.op) in BINARY:
            return BINARY[type(node.op)](walk(node.left), walk(node.right))
        if (isinstance(node, ast.Call) and isinstance(node.func, ast.Name)
                and node.func.id == "clog2" and len(node.args) == 1):
            return max(walk(node.args[0]) - 1, 0).bit_length()
        if (isinstance(node, ast.Call) and isinstance(node.func, ast.Name)
                and node.func.id == "cast" and len(node.args) == 2):
            return walk(node.args[1]) & ((1 << walk(node.args[0])) - 1)
        raise ValueError(ast.dump(node))

    expr = SIZED.sub(lambda m: str(literal(m)[1]), expr).replace("$clog2(", "clog2(")
    # A width cast W'(x) and the fill '0
    expr = re.sub(r"(\w+)\s*'\s*\(", r"cast(\1, ", expr)
    expr = re.sub(r"(?<![\w)])'0\b", "0", expr)
    return walk(ast.parse(expr, mode="eval").body)


def strip_comments(path):
    return re.sub(r"//[^\n]*", "", re.sub(r"/\*.*?\*/", " ", path.read_text(), flags=re.S))


def localparams(text, env):
    found = {}
    for name, expr in re.findall(r"localparam\b[^=;]*?\b(\w+)\s*=\s*([^;]*);", text):
        try:
            found[name] = evaluate(expr, {**env, **found})
        except (ValueError, SyntaxError, KeyError, AttributeError) as error:
            print(f"note  localparam {name} not evaluated ({error})")
    return found


def register_file_params(params, failures):
    """Offsets (REG_*) and field positions (*_LSB, *_BIT of a register) that the register
    file declares itself, merged into the package's."""
    found = localparams(strip_comments(REGS), params)
    registers = [n[4:] for n in found if n.startswith("REG_")]
    for name, value in found.items():
        own = name.startswith("REG_") or (
            name.endswith(("_LSB", "_BIT")) and any(name.startswith(r + "_") for r in registers))
        if not own:
            continue
        if name in params and params[name] != value:
            failures.append(f"{name} is 0x{params[name]:X} in the package and 0x{value:X} in "
                            f"{REGS.name}")
        params[name] = value


def parse_package():
    text = strip_comments(PKG)
    params = localparams(text, {})

    enums = {}
    widths = {}
    for high, body, name in re.findall(
            r"typedef\s+enum\s+logic\s*\[([^\]:]+):\s*0\s*\]\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S):
        widths[name] = evaluate(high, params) + 1
        # An item without a value follows the one before it, as in SystemVerilog
        members = {}
        value = -1
        for item in body.split(","):
            member, _, expr = item.partition("=")
            value = evaluate(expr, params) if expr.strip() else value + 1
            members[member.strip()] = value
        enums[name] = members

    # Packed structs, fields from the LSB up
    structs = {}
    for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S):
        layout = {}
        lsb = 0
        for kind, dims, field in reversed(re.findall(r"(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+)\s*;", body)):
            if kind != "logic" and kind not in widths:
                print(f"note  struct {name} not sized (field type {kind})")
                break
            width = 1 if kind == "logic" else widths[kind]
            for high, low in re.findall(r"\[([^\]:]+):([^\]]+)\]", dims):
                width *= evaluate(high, params) - evaluate(low, params) + 1
            layout[field] = (lsb, width)
            lsb += width
        else:
            structs[name] = layout
            widths[name] = lsb
    return params, enums, widths, structs


# HEADER
def header_values(expressions, build):
    build.mkdir(parents=True, exist_ok=True)
    (build / "dgn_regs_c99.c").write_text('#include "dgn_regs.h"\nint dgn_regs_c99_unit;\n')
    prints = "".join(f'  printf("%llu\\n", (unsigned long long)({e}));\n' for e in expressions)
    (build / "check_reg_values.c").write_text(
        '#include <stdio.h>\n#include "dgn_regs.h"\n#include "dgn_regs.h"\n'
        f"int main(void) {{\n{prints}  return 0;\n}}\n")
    flags = ["-pedantic", "-Wall", "-Wextra", "-Werror", f"-I{HEADER.parent}"]
    binary = build / "check_reg_values"
    for command in (["cc", "-std=c99", *flags, "-c", str(build / "dgn_regs_c99.c"),
                     "-o", str(build / "dgn_regs_c99.o")],
                    ["cc", "-std=c11", *flags, str(build / "check_reg_values.c"), "-o", str(binary)]):
        print("run  ", " ".join(command))
        subprocess.run(command, check=True)
    lines = subprocess.run([str(binary)], capture_output=True, text=True, check=True).stdout.split()
    if len(lines) != len(expressions):
        raise RuntimeError(f"{len(lines)} values printed for {len(expressions)} expressions")
    return [int(line) for line in lines]


# CHECKS
def main():
    parser = argparse.ArgumentParser(description="Compare sw/dgn_regs.h with rtl/dgn_pkg.sv.")
    parser.add_argument("--build-dir", required=True)
    args = parser.parse_args()

    params, enums, widths, structs = parse_package()
    failures = []
    register_file_params(params, failures)
    objects = []
    functions = []
    for name, call, body in re.findall(r"^\s*#\s*define\s+(DGN_\w+)(\()?(.*)$", HEADER.read_text(), re.M):
        if call:
            functions.append(name)
        elif body.strip():
            objects.append(name)
    checks = []

    def expect(label, expression, value):
        checks.append((label, expression, value))

    def field(label, name, shift, width):
        expect(label, name + "_SHIFT", shift)
        expect(label, name + "_MASK", ((1 << width) - 1) << shift)

    # Register offsets
    for name in sorted(n for n in params if n.startswith("REG_")) + ["CT_SLOT_STRIDE"]:
        expect(name, "DGN_" + name, params[name])
    for n in range(params["BF_SCHEDS"]):
        expect(f"REG_BF_SCHED0 + 4*{n}", f"DGN_REG_BF_SCHED({n})", params["REG_BF_SCHED0"] + 4 * n)
    for s in range(params["SLOTS"]):
        for reg in ("SLOT_CTRL", "SLOT_STATUS", "SLOT_CFG"):
            expect(f"REG_{reg}0 + 4*{s}", f"DGN_REG_{reg}({s})", params[f"REG_{reg}0"] + 4 * s)
        for c in (0, 1, params["KB"] - 1):
            for g in range(params["GROUPS"]):
                expect(f"window slot {s} column {c} group {g}", f"DGN_REG_CT_ENTRY({s}, {c}, {g})",
                       params["REG_CT_WINDOW"] + params["CT_SLOT_STRIDE"] * s
                       + 4 * (params["GROUPS"] * c + g))

    # Register fields
    width = {name: layout[member][1] for name, layout, member in (
        ("STATUS_BUSY_TAGS", structs["dgn_eng_status_t"], "busy_tags"),
        ("SLOT_USE", structs["dgn_slot_status_t"], "use_count"),
        ("SLOT_CFG_MB", structs["dgn_slot_cfg_t"], "mb"),
        ("SLOT_CFG_M", structs["dgn_slot_cfg_t"], "m"),
        ("SLOT_CFG_X", structs["dgn_slot_cfg_t"], "x"),
        ("ERR_INFO_RESP", structs["dgn_axi_err_t"], "resp"),
        ("ERR_INFO_CLIENT", structs["dgn_axi_err_t"], "client"))}
    width.update(ABORT_CID=params["CID_W"], ERR_INFO_CID=params["CID_W"],
                 SLOT_ERR=widths["dgn_slot_err_e"], SQ_BASE_LO=32 - params["SQ_BASE_LO_LSB"],
                 CQ_BASE_LO=32 - params["CQ_BASE_LO_LSB"],
                 PP_CTRL_WMAX=structs["dgn_cfg_t"]["pp_wmax"][1],
                 PP_CTRL_CAP=structs["dgn_cfg_t"]["pp_cap"][1],
                 VERSION_MAJOR=16, VERSION_MINOR=16)
    for name in sorted(n for n in params if n.endswith(("_BIT", "_LSB"))):
        stem = name.rsplit("_", 1)[0]
        if name.endswith("_BIT") or stem in width:
            field(name, "DGN_" + stem, params[name], 1 if name.endswith("_BIT") else width[stem])
        else:
            failures.append(f"{name}: no width rule for this field")
    for name, shift, size in (("BASE_HI", 0, params["AXI_ADDR_W"] - 32),
                              ("ERR_ADDR_HI", 0, params["AXI_ADDR_W"] - 32),
                              ("RING_IDX", 0, params["RING_IDX_W"]),
                              ("ABORT_REQ_CID", 0, params["CID_W"]),
                              ("ITER_CAP", 0, params["ITER_W"]),
                              ("MS_OFFSET", 0, structs["dgn_cfg_t"]["ms_offset"][1]),
                              ("SLOT_CTRL_EN", 0, 1),
                              ("CT_SHIFT", 0, params["SHIFT_W"]),
                              ("CT_ROW_IDX", params["SHIFT_W"], params["ROW_IDX_W"])):
        field("package widths", "DGN_" + name, shift, size)
    expect("IRQ_CAUSES", "DGN_IRQ_ALL_MASK", (1 << params["IRQ_CAUSES"]) - 1)
    expect("BF_THR_W", "DGN_BF_THR_MASK", (1 << params["BF_THR_W"]) - 1)
    for t in range(1, params["BF_SCHED_LEN"] + 1):
        expect(f"schedule entry {t}", f"DGN_BF_THR_SHIFT({t})", params["BF_THR_W"] * (t - 1))

    # Enums and constants
    for enum in ENUMS:
        for member, value in enums[enum].items():
            if member not in INTERNAL:
                expect(f"{enum}.{member}", "DGN_" + member, value)
    for name in REQUIRED:
        expect(name, "DGN_" + name, params[name])

    # Entry layouts
    for struct, prefix, total in (("dgn_sqe_t", "DGN_SQE_", "SQE_BYTES"),
                                  ("dgn_cqe_t", "DGN_CQE_", "CQE_BYTES")):
        expect(f"{struct} width / 8", f"sizeof({struct})", widths[struct] // 8)
        if widths[struct] != 8 * params[total]:
            failures.append(f"{struct} is {widths[struct]} bits, not 8 * {total}")
        for name, (lsb, size) in structs[struct].items():
            if re.search(r"rsvd|^dw\d+$", name):
                continue
            c_name = prefix + name.upper()
            if size == 64 and lsb % 32 == 0:
                expect(f"{struct}.{name}", c_name + "_LO_DW", lsb // 32)
                expect(f"{struct}.{name}", c_name + "_HI_DW", lsb // 32 + 1)
            elif lsb % 32 + size > 32:
                failures.append(f"{struct}.{name}: field crosses a dword")
            else:
                expect(f"{struct}.{name}", c_name + "_DW", lsb // 32)
                field(f"{struct}.{name}", c_name, lsb % 32, size)
    llr = structs["dgn_sqe_t"]["llr"][1] // 8
    expect("LLR table entry", "DGN_SQE_LLR_ENTRY_MASK", (1 << llr) - 1)
    for e in range(8):
        expect(f"LLR table entry {e}", f"DGN_SQE_LLR_ENTRY_SHIFT({e})", e * llr)
    expect("field access", "DGN_GET(DGN_PUT(DGN_SLOT_CFG_X, 0xA5u), DGN_SLOT_CFG_X)", 0xA5)
    expect("field access", "DGN_GET(DGN_PUT(DGN_CQE_STATUS, 7u), DGN_CQE_STATUS)", 7)

    # The release that the register map gives
    row = re.search(r"- ``0x000``\s*\n\s*- ``VERSION``\s*\n\s*- RO\s*\n\s*- ([^\n]*)", SPEC.read_text())
    listed = re.search(r"``0x([0-9A-Fa-f_]+)``", row.group(1)) if row else None
    if not listed:
        failures.append(f"no VERSION value in the register map of {SPEC.name}")
    elif int(listed.group(1).replace("_", ""), 16) != params["VERSION_VALUE"]:
        failures.append(f"VERSION is 0x{params['VERSION_VALUE']:08X} in the package and "
                        f"0x{listed.group(1)} in {SPEC.name}")
    else:
        print(f"ok    VERSION 0x{listed.group(1)} in {SPEC.name} and the package")

    # Other values of the package, and names the package does not explain
    claimed = {expression for _, expression, _ in checks}
    for c_name in objects:
        if c_name not in claimed and c_name[4:] in params:
            expect(c_name[4:], c_name, params[c_name[4:]])
        elif c_name not in claimed:
            failures.append(f"{c_name} has no counterpart in the package")
    failures += [f"macro {name}() is not checked" for name in functions if name not in MACROS]
    names = set(objects) | set(functions) | {"sizeof"}
    for label, expression, _ in checks:
        if re.match(r"\w+", expression).group(0) not in names:
            failures.append(f"{label}: {expression} missing from the header")
    checks = [c for c in checks if re.match(r"\w+", c[1]).group(0) in names]

    try:
        values = header_values([expression for _, expression, _ in checks], Path(args.build_dir))
    except (OSError, RuntimeError, subprocess.CalledProcessError) as error:
        print(f"FAIL  header does not compile or run: {error}")
        return 1
    failed = len(failures)
    for message in failures:
        print(f"FAIL  {message}")
    for (label, expression, expected), actual in zip(checks, values):
        failed += expected != actual
        print(f"{'ok  ' if expected == actual else 'FAIL'}  {label} -> {expression}: "
              f"package 0x{expected:X}, header 0x{actual:X}")
    print(f"{len(checks) + len(failures) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
