#!/usr/bin/env python3
import argparse
import ast
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PKG = ROOT / "rtl" / "dgn_pkg.sv"
HEADER = ROOT / "sw" / "dgn_regs.h"

ENUMS = ("dgn_opcode_e", "dgn_stage_e", "dgn_status_e", "dgn_slot_err_e")
ENTRIES = (("dgn_sqe_t", "DGN_SQE_", "SQE_BYTES"), ("dgn_cqe_t", "DGN_CQE_", "CQE_BYTES"))
REQUIRED_CONSTANTS = ("VERSION_VALUE", "SQE_BYTES", "CQE_BYTES", "TAGS", "SLOTS", "Z", "KB",
                      "MB_MAX", "MQ_MAX", "PQ_MAX", "ROW_WEIGHT_MAX", "BF_SCHEDS", "BF_SCHED_LEN",
                      "RD_RING", "RD_LOAD", "RD_MS", "RD_ENC", "WR_FAST", "WR_MS", "WR_ENC", "WR_CPL")
ACCESS_MACROS = ("DGN_GET", "DGN_PUT")


class Failures:
    def __init__(self):
        self.count = 0
        self.checked = 0

    def compare(self, what, expected, actual):
        self.checked += 1
        if expected == actual:
            print(f"ok    {what}: {fmt(expected)}")
        else:
            self.count += 1
            print(f"FAIL  {what}: package {fmt(expected)}, header {fmt(actual)}")

    def fail(self, message):
        self.checked += 1
        self.count += 1
        print(f"FAIL  {message}")


def fmt(value):
    if isinstance(value, int):
        return f"0x{value:X}" if value > 9 else str(value)
    return str(value)


# PACKAGE PARSING

def strip_sv_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


SIZED = re.compile(r"(\d+)\s*'\s*([hHdDbB])\s*([0-9a-fA-F_]+)")


def sized_literal(match):
    base = {"h": 16, "d": 10, "b": 2}[match.group(2).lower()]
    return int(match.group(1)), int(match.group(3).replace("_", ""), base)


def eval_arith(expr, env):
    expr = SIZED.sub(lambda m: str(sized_literal(m)[1]), expr)
    tree = ast.parse(expr.strip(), mode="eval")

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name):
            if node.id not in env:
                raise ValueError(f"unknown name {node.id}")
            return env[node.id]
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.USub):
            return -walk(node.operand)
        if isinstance(node, ast.BinOp):
            left, right = walk(node.left), walk(node.right)
            ops = {ast.Add: lambda a, b: a + b, ast.Sub: lambda a, b: a - b,
                   ast.Mult: lambda a, b: a * b, ast.Div: lambda a, b: a // b,
                   ast.LShift: lambda a, b: a << b}
            for kind, func in ops.items():
                if isinstance(node.op, kind):
                    return func(left, right)
        raise ValueError(f"unsupported expression {ast.dump(node)}")

    return walk(tree)


def eval_sv(expr, env):
    expr = expr.strip()
    if expr.startswith("{") and expr.endswith("}"):
        value = 0
        for part in expr[1:-1].split(","):
            match = SIZED.fullmatch(part.strip())
            if not match:
                raise ValueError(f"unsized concatenation element {part.strip()}")
            width, item = sized_literal(match)
            value = (value << width) | item
        return value
    return eval_arith(expr, env)


def parse_package(path):
    text = strip_sv_comments(path.read_text())
    params = {}
    unparsed = {}
    for match in re.finditer(r"localparam\b[^=;]*?\b([A-Za-z_]\w*)\s*=\s*([^;]*);", text):
        name, expr = match.group(1), match.group(2)
        try:
            params[name] = eval_sv(expr, params)
        except (ValueError, SyntaxError) as error:
            unparsed[name] = str(error)

    enums = {}
    enum_widths = {}
    for match in re.finditer(r"typedef\s+enum\s+logic\s*\[([^\]:]+):\s*0\s*\]\s*\{(.*?)\}\s*(\w+)\s*;",
                             text, flags=re.S):
        enum_widths[match.group(3)] = eval_arith(match.group(1), params) + 1
        members = {}
        for item in match.group(2).split(","):
            name, _, value = item.partition("=")
            members[name.strip()] = eval_sv(value, params)
        enums[match.group(3)] = members

    structs = {}
    widths = dict(enum_widths)
    unsized = {}
    for match in re.finditer(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, flags=re.S):
        fields = []
        try:
            for field in re.finditer(r"(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+)\s*;", match.group(1)):
                kind, dims, name = field.groups()
                if kind == "logic":
                    width = 1
                elif kind in widths:
                    width = widths[kind]
                else:
                    raise ValueError(f"{match.group(2)}.{name}: cannot size type {kind}")
                for high, low in re.findall(r"\[([^\]:]+):([^\]]+)\]", dims):
                    width *= eval_arith(high, params) - eval_arith(low, params) + 1
                fields.append((name, width))
        except ValueError as error:
            unsized[match.group(2)] = str(error)
            continue
        lsb = 0
        layout = {}
        for name, width in reversed(fields):
            layout[name] = (lsb, width)
            lsb += width
        structs[match.group(2)] = (layout, lsb)
        widths[match.group(2)] = lsb
    for name, error in unsized.items():
        unparsed[name] = error
    return params, unparsed, enums, enum_widths, structs


# HEADER PARSING

def parse_header(path):
    objects = []
    functions = []
    for line in path.read_text().splitlines():
        match = re.match(r"\s*#\s*define\s+(DGN_\w+)(\()?\s*(.*)$", line)
        if not match:
            continue
        name, is_function, body = match.groups()
        if is_function:
            functions.append(name)
        elif body.strip():
            objects.append(name)
    return objects, functions


def header_values(objects, calls, build_dir, compiler, sqe_bytes, cqe_bytes):
    build_dir.mkdir(parents=True, exist_ok=True)
    source = build_dir / "check_reg_values.c"
    lines = [
        "#include <stdio.h>",
        '#include "dgn_regs.h"',
        '#include "dgn_regs.h"',
        f'_Static_assert(sizeof(dgn_sqe_t) == {sqe_bytes}u, "submission entry size");',
        f'_Static_assert(sizeof(dgn_cqe_t) == {cqe_bytes}u, "completion entry size");',
        '_Static_assert(sizeof(dgn_sqe_t) == DGN_SQE_BYTES, "DGN_SQE_BYTES");',
        '_Static_assert(sizeof(dgn_cqe_t) == DGN_CQE_BYTES, "DGN_CQE_BYTES");',
        "int main(void) {",
    ]
    for name in objects:
        lines.append(f'  printf("%s %llu\\n", "{name}", (unsigned long long)({name}));')
    for key, expression in calls:
        lines.append(f'  printf("%s %llu\\n", "{key}", (unsigned long long)({expression}));')
    lines += ["  return 0;", "}", ""]
    source.write_text("\n".join(lines))

    binary = build_dir / "check_reg_values"
    c99_object = build_dir / "dgn_regs_c99.o"
    c99_source = build_dir / "dgn_regs_c99.c"
    c99_source.write_text('#include "dgn_regs.h"\nint dgn_regs_c99_unit;\n')
    include = f"-I{HEADER.parent}"
    commands = [
        [compiler, "-std=c99", "-pedantic", "-Wall", "-Wextra", "-Werror", include, "-c",
         str(c99_source), "-o", str(c99_object)],
        [compiler, "-std=c11", "-pedantic", "-Wall", "-Wextra", "-Werror", "-O1", include,
         str(source), "-o", str(binary)],
    ]
    for command in commands:
        print("run  ", " ".join(command))
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            sys.stdout.write(result.stdout + result.stderr)
            raise RuntimeError(f"compiler exited with {result.returncode}")
    result = subprocess.run([str(binary)], capture_output=True, text=True, check=True)
    values = {}
    for line in result.stdout.splitlines():
        key, _, value = line.rpartition(" ")
        values[key] = int(value)
    return values


# CHECKS

def contiguous(mask):
    if mask == 0:
        return None
    shift = (mask & -mask).bit_length() - 1
    width = (mask >> shift).bit_length()
    if (mask >> shift) != (1 << width) - 1:
        return None
    return shift, width


def check_field(failures, label, name, values, shift, width):
    for suffix in ("_SHIFT", "_MASK"):
        if name + suffix not in values:
            failures.fail(f"{label}: {name}{suffix} missing from the header")
            return
    if shift is not None:
        failures.compare(f"{label} position {name}_SHIFT", shift, values[name + "_SHIFT"])
    else:
        print(f"note  {name}_SHIFT = {values[name + '_SHIFT']}: the package has no position for it")
    found = contiguous(values[name + "_MASK"])
    if found is None:
        failures.fail(f"{label}: {name}_MASK 0x{values[name + '_MASK']:X} is not contiguous")
        return
    expected = (values[name + "_SHIFT"] if shift is None else shift, width)
    failures.compare(f"{label} mask {name}_MASK", expected, found)


def main():
    parser = argparse.ArgumentParser(description="Compare sw/dgn_regs.h with rtl/dgn_pkg.sv.")
    parser.add_argument("--build-dir", default=os.path.join(os.environ.get("BUILD_DIR", "build"),
                                                            "reg_header"))
    parser.add_argument("--cc", default=os.environ.get("CC", "cc"))
    args = parser.parse_args()

    failures = Failures()
    params, unparsed, enums, enum_widths, structs = parse_package(PKG)
    objects, functions = parse_header(HEADER)
    claimed = set()

    def width_of(struct, field):
        return structs[struct][0][field][1]

    field_widths = {
        "STATUS_BUSY_TAGS": width_of("dgn_eng_status_t", "busy_tags"),
        "ABORT_CID": params["CID_W"],
        "SLOT_ERR": enum_widths["dgn_slot_err_e"],
        "SLOT_USE": width_of("dgn_slot_status_t", "use_count"),
        "SLOT_CFG_MB": width_of("dgn_slot_cfg_t", "mb"),
        "SLOT_CFG_M": width_of("dgn_slot_cfg_t", "m"),
        "SLOT_CFG_X": width_of("dgn_slot_cfg_t", "x"),
        "ERR_INFO_RESP": width_of("dgn_axi_err_t", "resp"),
        "ERR_INFO_CLIENT": width_of("dgn_axi_err_t", "client"),
        "ERR_INFO_CID": params["CID_W"],
        "SQ_BASE_LO": 32 - params["SQ_BASE_LO_LSB"],
        "CQ_BASE_LO": 32 - params["CQ_BASE_LO_LSB"],
    }
    # Fields that the package describes by widths and types only: (shift or None, width).
    header_only = {
        "DGN_BASE_HI": (0, params["AXI_ADDR_W"] - 32),
        "DGN_ERR_ADDR_HI": (0, params["AXI_ADDR_W"] - 32),
        "DGN_RING_IDX": (0, params["RING_IDX_W"]),
        "DGN_ABORT_REQ_CID": (0, params["CID_W"]),
        "DGN_ITER_CAP": (0, params["ITER_W"]),
        "DGN_MS_OFFSET": (0, width_of("dgn_cfg_t", "ms_offset")),
        "DGN_SLOT_CTRL_EN": (0, 1),
        "DGN_CT_SHIFT": (0, params["SHIFT_W"]),
        "DGN_CT_ROW_IDX": (params["SHIFT_W"], params["ROW_IDX_W"]),
    }

    calls = []
    for n in range(params["BF_SCHEDS"]):
        calls.append((f"DGN_REG_BF_SCHED({n})", f"DGN_REG_BF_SCHED({n})"))
    for s in range(params["SLOTS"]):
        for reg in ("SLOT_CTRL", "SLOT_STATUS", "SLOT_CFG"):
            calls.append((f"DGN_REG_{reg}({s})", f"DGN_REG_{reg}({s})"))
        for c in (0, 1, params["KB"] - 1):
            for g in range(params["GROUPS"]):
                calls.append((f"DGN_REG_CT_ENTRY({s},{c},{g})", f"DGN_REG_CT_ENTRY({s}, {c}, {g})"))
    for t in range(1, params["BF_SCHED_LEN"] + 1):
        calls.append((f"DGN_BF_THR_SHIFT({t})", f"DGN_BF_THR_SHIFT({t})"))
    for e in range(8):
        calls.append((f"DGN_SQE_LLR_ENTRY_SHIFT({e})", f"DGN_SQE_LLR_ENTRY_SHIFT({e})"))
    calls.append(("roundtrip SLOT_CFG_X", "DGN_GET(DGN_PUT(DGN_SLOT_CFG_X, 0xA5u), DGN_SLOT_CFG_X)"))
    calls.append(("roundtrip CQE_STATUS", "DGN_GET(DGN_PUT(DGN_CQE_STATUS, 7u), DGN_CQE_STATUS)"))

    print(f"package: {PKG.relative_to(ROOT)} ({len(params)} localparams, {len(enums)} enums, "
          f"{len(structs)} structs)")
    print(f"header:  {HEADER.relative_to(ROOT)} ({len(objects)} values, {len(functions)} macros)")
    for name, error in unparsed.items():
        print(f"note  localparam {name} not evaluated ({error})")
    try:
        values = header_values(objects, calls, Path(args.build_dir), args.cc,
                               params["SQE_BYTES"], params["CQE_BYTES"])
    except (RuntimeError, OSError, subprocess.CalledProcessError) as error:
        print(f"FAIL  header does not compile or run: {error}")
        return 1

    print("-- register offsets")
    for name in sorted(n for n in params if n.startswith("REG_")) + ["CT_SLOT_STRIDE"]:
        c_name = "DGN_" + name
        claimed.add(c_name)
        if c_name not in values:
            failures.fail(f"{name}: {c_name} missing from the header")
        else:
            failures.compare(f"{name} -> {c_name}", params[name], values[c_name])
    for n in range(params["BF_SCHEDS"]):
        failures.compare(f"REG_BF_SCHED0 + 4*{n} -> DGN_REG_BF_SCHED({n})",
                         params["REG_BF_SCHED0"] + 4 * n, values[f"DGN_REG_BF_SCHED({n})"])
    for s in range(params["SLOTS"]):
        for reg in ("SLOT_CTRL", "SLOT_STATUS", "SLOT_CFG"):
            failures.compare(f"REG_{reg}0 + 4*{s} -> DGN_REG_{reg}({s})",
                             params[f"REG_{reg}0"] + 4 * s, values[f"DGN_REG_{reg}({s})"])
        for c in (0, 1, params["KB"] - 1):
            for g in range(params["GROUPS"]):
                expected = (params["REG_CT_WINDOW"] + params["CT_SLOT_STRIDE"] * s
                            + 4 * (params["GROUPS"] * c + g))
                failures.compare(f"window slot {s} column {c} group {g} -> DGN_REG_CT_ENTRY",
                                 expected, values[f"DGN_REG_CT_ENTRY({s},{c},{g})"])

    print("-- register fields")
    for name in sorted(n for n in params if n.endswith("_BIT") or n.endswith("_LSB")):
        stem = name.rsplit("_", 1)[0]
        c_name = "DGN_" + stem
        claimed.update({c_name + "_SHIFT", c_name + "_MASK"})
        if name.endswith("_BIT"):
            width = 1
        elif stem in field_widths:
            width = field_widths[stem]
        else:
            failures.fail(f"{name}: no width rule for this field in the checker")
            continue
        check_field(failures, name, c_name, values, params[name], width)
    for c_name, (shift, width) in header_only.items():
        claimed.update({c_name + "_SHIFT", c_name + "_MASK"})
        check_field(failures, "package widths", c_name, values, shift, width)
    claimed.add("DGN_IRQ_ALL_MASK")
    failures.compare("IRQ_CAUSES -> DGN_IRQ_ALL_MASK", (1 << params["IRQ_CAUSES"]) - 1,
                     values.get("DGN_IRQ_ALL_MASK"))
    claimed.add("DGN_BF_THR_MASK")
    failures.compare("BF_THR_W -> DGN_BF_THR_MASK", (1 << params["BF_THR_W"]) - 1,
                     values.get("DGN_BF_THR_MASK"))
    for t in range(1, params["BF_SCHED_LEN"] + 1):
        failures.compare(f"schedule entry {t} -> DGN_BF_THR_SHIFT({t})", params["BF_THR_W"] * (t - 1),
                         values[f"DGN_BF_THR_SHIFT({t})"])

    print("-- enums")
    for enum in ENUMS:
        for member, value in enums[enum].items():
            c_name = "DGN_" + member
            claimed.add(c_name)
            if c_name not in values:
                failures.fail(f"{enum}.{member}: {c_name} missing from the header")
            else:
                failures.compare(f"{enum}.{member} -> {c_name}", value, values[c_name])

    print("-- constants")
    for name in REQUIRED_CONSTANTS:
        if "DGN_" + name not in values:
            failures.fail(f"{name}: DGN_{name} missing from the header")
    for c_name in objects:
        name = c_name[len("DGN_"):]
        if c_name not in claimed and name in params:
            claimed.add(c_name)
            failures.compare(f"{name} -> {c_name}", params[name], values[c_name])

    print("-- entry layouts")
    for struct, prefix, bytes_name in ENTRIES:
        layout, total = structs[struct]
        claimed.add(prefix + "BYTES")
        failures.compare(f"{struct} width -> 8 * {bytes_name}", 8 * params[bytes_name], total)
        for field, (lsb, width) in layout.items():
            if re.search(r"rsvd|^dw\d+$", field):
                continue
            c_name = prefix + field.upper()
            if width == 64:
                claimed.update({c_name + "_LO_DW", c_name + "_HI_DW"})
                for part, dword in (("_LO_DW", lsb // 32), ("_HI_DW", lsb // 32 + 1)):
                    if c_name + part not in values:
                        failures.fail(f"{struct}.{field}: {c_name}{part} missing from the header")
                    else:
                        failures.compare(f"{struct}.{field} -> {c_name}{part}", dword, values[c_name + part])
                if lsb % 32:
                    failures.fail(f"{struct}.{field}: 64-bit field not dword aligned")
                continue
            claimed.update({c_name + "_DW", c_name + "_SHIFT", c_name + "_MASK"})
            if (lsb % 32) + width > 32:
                failures.fail(f"{struct}.{field}: field crosses a dword")
                continue
            if c_name + "_DW" not in values:
                failures.fail(f"{struct}.{field}: {c_name}_DW missing from the header")
                continue
            failures.compare(f"{struct}.{field} -> {c_name}_DW", lsb // 32, values[c_name + "_DW"])
            check_field(failures, f"{struct}.{field}", c_name, values, lsb % 32, width)
    llr_layout = structs["dgn_sqe_t"][0]["llr"]
    claimed.add("DGN_SQE_LLR_ENTRY_MASK")
    failures.compare("LLR table entry mask -> DGN_SQE_LLR_ENTRY_MASK", (1 << (llr_layout[1] // 8)) - 1,
                     values.get("DGN_SQE_LLR_ENTRY_MASK"))
    for e in range(8):
        failures.compare(f"LLR table entry {e} -> DGN_SQE_LLR_ENTRY_SHIFT({e})", e * llr_layout[1] // 8,
                         values[f"DGN_SQE_LLR_ENTRY_SHIFT({e})"])

    print("-- field access macros")
    failures.compare("DGN_GET(DGN_PUT(SLOT_CFG_X, 0xA5))", 0xA5, values["roundtrip SLOT_CFG_X"])
    failures.compare("DGN_GET(DGN_PUT(CQE_STATUS, 7))", 7, values["roundtrip CQE_STATUS"])

    print("-- header names without a package counterpart")
    for c_name in objects:
        if c_name not in claimed:
            failures.fail(f"{c_name} has no counterpart in the package")
    checked_functions = {"DGN_REG_BF_SCHED", "DGN_REG_SLOT_CTRL", "DGN_REG_SLOT_STATUS",
                         "DGN_REG_SLOT_CFG", "DGN_REG_CT_ENTRY", "DGN_BF_THR_SHIFT",
                         "DGN_SQE_LLR_ENTRY_SHIFT"} | set(ACCESS_MACROS)
    for name in functions:
        if name not in checked_functions:
            failures.fail(f"macro {name}() is not checked")

    print(f"{failures.checked} comparisons, {failures.count} failed")
    return 1 if failures.count else 0


if __name__ == "__main__":
    sys.exit(main())
