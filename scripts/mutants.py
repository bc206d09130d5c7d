#!/usr/bin/env python3

import argparse
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.csv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.csv"
SEED = ROOT / "dv" / "mutants" / "seed"
TABLE_NOTE = "# Deliberate test bugs. Each row is applied only to a copy of the tree by scripts/mutants.py.\n"
FIELDS = ["id", "draw", "unit", "class", "file", "line", "operator", "test", "old", "new"]

# UNITS AND THEIR TESTS
CONTROL_UNITS = [
    "dgn_regs", "dgn_code_table", "dgn_job_engine", "dgn_sq_fetch", "dgn_job_table",
    "dgn_job_dispatch", "dgn_cq_writer", "dgn_axi_mgr", "dgn_axi_rd", "dgn_axi_wr",
    "dgn_burst_split", "dgn_axi_issue", "dgn_fifo", "dgn_ram_1r1w", "dgn_ms_decoder",
    "dgn_layer_seq", "dgn_ms_view",
]
DATAPATH_UNITS = [
    "dgn_rate_match_in", "dgn_rate_match_out", "dgn_crc32", "dgn_encoder", "dgn_enc_accum",
    "dgn_result_writer", "dgn_bf_decoder", "dgn_bf_loader", "dgn_bf_syndrome", "dgn_bf_core",
    "dgn_bf_lane", "dgn_bf_flip_plane", "dgn_ms_datapath", "dgn_ms_cnu", "dgn_ms_msg",
    "dgn_circ_shift", "dgn_app_mem", "dgn_soft_combine",
]
UNIT_TEST = {
    "dgn_regs": "regs_ct",
    "dgn_code_table": "regs_ct",
    "dgn_job_engine": "job_engine",
    "dgn_sq_fetch": "job_engine",
    "dgn_job_table": "job_engine",
    "dgn_job_dispatch": "job_engine",
    "dgn_cq_writer": "job_engine",
    "dgn_axi_mgr": "axi_mgr",
    "dgn_axi_rd": "axi_mgr",
    "dgn_axi_wr": "axi_mgr",
    "dgn_burst_split": "axi_mgr",
    "dgn_axi_issue": "axi_mgr",
    "dgn_fifo": "ram",
    "dgn_ram_1r1w": "ram",
    "dgn_rate_match_in": "rate_match",
    "dgn_rate_match_out": "rate_match",
    "dgn_crc32": "crc32",
    "dgn_encoder": "encoder",
    "dgn_enc_accum": "encoder",
    "dgn_result_writer": "result_writer",
    "dgn_bf_decoder": "bf_decoder",
    "dgn_bf_loader": "bf_decoder",
    "dgn_bf_syndrome": "bf_decoder",
    "dgn_bf_core": "bf_decoder",
    "dgn_bf_lane": "bf_decoder",
    "dgn_bf_flip_plane": "bf_decoder",
    "dgn_ms_decoder": "ms_decoder",
    "dgn_layer_seq": "ms_decoder",
    "dgn_ms_view": "ms_decoder",
    "dgn_ms_datapath": "ms_decoder",
    "dgn_ms_cnu": "ms_decoder",
    "dgn_ms_msg": "ms_decoder",
    "dgn_circ_shift": "ms_decoder",
    "dgn_app_mem": "ms_decoder",
    "dgn_soft_combine": "ms_decoder",
}
TOP_TEST = "top_random"

# CANDIDATE LINES
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|input|output|"
    r"inout|import|function|task|struct|enum|automatic|static|const)\b")
SKIPPED = re.compile(
    r"^(begin|end|endcase|endfunction|endtask|endgenerate|generate|always_ff|always_comb|"
    r"always_latch|always|else\s+begin|else$|for|while|repeat|foreach|unique|priority|case|casez|"
    r"casex|initial|final|assert|assume|cover|property|sequence|default\s*:\s*begin\s*$)\b")
CASE_ITEM = re.compile(r"^([\w'.\[\]{}, :]+?|default)\s*:\s*(?!:)")
ASSIGNMENT = re.compile(r"^[\w.\[\]{}:+\-*' ,()`]+?\s*(<=|=)(?!=)")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")


def strip_comment(text, in_block):
    out = []
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return "".join(out), True
            i = end + 2
            in_block = False
        elif text.startswith("/*", i):
            in_block = True
            i += 2
        elif text.startswith("//", i):
            break
        elif text[i] == '"':
            end = text.find('"', i + 1)
            end = len(text) - 1 if end < 0 else end
            out.append(text[i:end + 1])
            i = end + 1
        else:
            out.append(text[i])
            i += 1
    return "".join(out), in_block


def paren_depth(text):
    return text.count("(") - text.count(")") + text.count("[") - text.count("]") \
        + text.count("{") - text.count("}")


def candidate_lines(path):
    """Yield (line number, raw line, start of the mutable region) for lines of logic."""
    lines = path.read_text().split("\n")
    in_block = False
    ifdef_stack = []
    in_header = False
    in_assertions = False
    cont_kind = None
    depth = 0
    for number, raw in enumerate(lines, 1):
        code, in_block = strip_comment(raw, in_block)
        stripped = code.strip()
        label = raw.strip()

        # Simulation-only code and the assertion section
        if re.match(r"^`(ifdef|ifndef)\b", stripped):
            ifdef_stack.append("SYNTHESIS" in stripped and stripped.startswith("`ifndef"))
            continue
        if stripped.startswith("`else"):
            if ifdef_stack:
                ifdef_stack[-1] = not ifdef_stack[-1] if "SYNTHESIS" in stripped else ifdef_stack[-1]
            continue
        if stripped.startswith("`endif"):
            if ifdef_stack:
                ifdef_stack.pop()
            continue
        if any(ifdef_stack):
            continue
        if label == "// ASSERTIONS":
            in_assertions = True
        if stripped.startswith("endmodule"):
            in_assertions = False
            continue
        if in_assertions or not stripped:
            continue

        # Statements spread over several lines
        if cont_kind is not None:
            if cont_kind in ("logic", "skip"):
                done = stripped.endswith(";")
            else:
                depth += paren_depth(stripped)
                done = depth <= 0
            if cont_kind in ("logic", "condition"):
                yield number, raw, raw.index(stripped[0])
            if done:
                cont_kind = None
            continue
        if in_header:
            if stripped.endswith(");"):
                in_header = False
            continue

        if stripped.startswith("module"):
            in_header = not stripped.endswith(");")
            continue
        if stripped.startswith("`"):
            depth = paren_depth(stripped)
            if depth > 0:
                cont_kind = "macro"
            continue
        if DECLARATION.match(stripped) or stripped.startswith("."):
            if not stripped.endswith(";") and not stripped.endswith(","):
                cont_kind = "skip"
            continue
        if re.match(r"^(return|assign)\b", stripped):
            start = raw.index(stripped)
            if stripped.startswith("assign"):
                start = raw.index("=", start) + 1
            else:
                start += len("return")
            if not stripped.endswith(";"):
                cont_kind = "logic"
            yield number, raw, start
            continue
        if CONDITION.match(stripped):
            if re.match(r"^if\s*\(\s*!\s*rst_ni\s*\)", stripped):
                continue
            start = raw.index("(", raw.index("if"))
            depth = paren_depth(stripped)
            if depth > 0:
                cont_kind = "condition"
            yield number, raw, start
            continue
        if SKIPPED.match(stripped):
            continue
        match = ASSIGNMENT.match(stripped)
        if match and not stripped.startswith("dgn_"):
            start = raw.index(stripped) + match.end()
            if not stripped.endswith(";"):
                cont_kind = "logic"
            yield number, raw, start
            continue
        match = CASE_ITEM.match(stripped)
        if match and not re.search(r"\bbegin\s*:", stripped):
            yield number, raw, raw.index(stripped)
            continue


# MUTATION OPERATORS
# Each operator returns every new line it can make from one line, changing one site.
KEYWORDS = {
    "begin", "end", "if", "else", "case", "endcase", "default", "assign", "return", "for",
    "unique", "priority", "inside", "signed", "unsigned",
}
IDENT = re.compile(r"[A-Za-z_]\w*")
SIZED = re.compile(r"\b(\d+)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)\b")


def code_end(raw):
    code, _ = strip_comment(raw, False)
    return len(code.rstrip())


def bracket_spans(raw, start, end):
    spans = []
    stack = []
    for i in range(start, end):
        if raw[i] == "[":
            stack.append(i)
        elif raw[i] == "]" and stack:
            spans.append((stack.pop(), i))
    return spans


def inside(spans, index):
    return any(low < index < high for low, high in spans)


def swap_sites(raw, start, end, pattern, table):
    sites = []
    for match in re.finditer(pattern, raw[start:end]):
        low = start + match.start()
        high = start + match.end()
        sites.append(raw[:low] + table[match.group(0)] + raw[high:])
    return sites


def op_equality(raw, start, end):
    return swap_sites(raw, start, end, r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="})


def op_logical(raw, start, end):
    return swap_sites(raw, start, end, r"&&|\|\|", {"&&": "||", "||": "&&"})


def op_bitwise(raw, start, end):
    return swap_sites(raw, start, end, r"(?<![&|~^])[&|](?![&|=])", {"&": "|", "|": "&"})


def op_arithmetic(raw, start, end):
    spans = bracket_spans(raw, start, end)
    sites = []
    for match in re.finditer(r"(?<=[\w)\]'}] )[+-](?= [\w(~!{])|(?<=[\w)\]}])[+-](?=[\w(])",
                             raw[start:end]):
        index = start + match.start()
        if raw[index + 1:index + 2] == ":" or inside(spans, index):
            continue
        sites.append(raw[:index] + ("-" if match.group(0) == "+" else "+") + raw[index + 1:])
    return sites


def op_less(raw, start, end):
    return swap_sites(raw, start, end, r"(?<![<=])<=?(?![<=])", {"<": "<=", "<=": "<"})


def op_greater(raw, start, end):
    return swap_sites(raw, start, end, r"(?<![>=\-])>=?(?![>=])", {">": ">=", ">=": ">"})


def op_invert(raw, start, end):
    if not re.match(r"\s*(end\s+)?(else\s+)?if\s*\(", raw):
        return []
    depth = 0
    for i in range(start, end):
        depth += {"(": 1, ")": -1}.get(raw[i], 0)
        if depth == 0:
            return [raw[:start] + "(!" + raw[start:i + 1] + ")" + raw[i + 1:]]
    return []


def op_constant(raw, start, end):
    sites = []
    for match in SIZED.finditer(raw, start, end):
        width, sign, base, digits = match.groups()
        clean = digits.replace("_", "")
        value = int(clean, {"b": 2, "d": 10, "h": 16}[base.lower()])
        flipped = value ^ 1
        if base.lower() == "b":
            text = format(flipped, "b").zfill(len(clean))
        elif base.lower() == "h":
            text = format(flipped, "x").zfill(len(clean))
        else:
            text = str(flipped)
        new = f"{width}'{sign}{base}{text}"
        sites.append(raw[:match.start()] + new + raw[match.end():])
    for match in re.finditer(r"(?<![\w)\]])'([01])(?!\w)", raw[start:end]):
        index = start + match.start()
        flipped = "'1" if match.group(1) == "0" else "'0"
        sites.append(raw[:index] + flipped + raw[index + 2:])
    return sites


def signal_sites(raw, start, end):
    """Spans of signal references: a lower-case name with its field and bit selects."""
    spans = bracket_spans(raw, start, end)
    sites = []
    for match in IDENT.finditer(raw, start, end):
        name = match.group(0)
        low = match.start()
        before = raw[:low].rstrip()
        if name in KEYWORDS or not name[0].islower() or len(name) < 2:
            continue
        if before.endswith((".", "'", "::", "$", "`")) or inside(spans, low):
            continue
        if low > 0 and (raw[low - 1].isalnum() or raw[low - 1] in "_'"):
            continue
        high = match.end()
        if raw[high:high + 1] in ("(", "'") or raw[high:high + 2] == "::":
            continue
        while high < end:
            if raw[high] == "." and IDENT.match(raw, high + 1):
                high = IDENT.match(raw, high + 1).end()
            elif raw[high] == "[":
                depth = 0
                for i in range(high, end):
                    depth += {"[": 1, "]": -1}.get(raw[i], 0)
                    if depth == 0:
                        high = i + 1
                        break
                else:
                    break
            else:
                break
        sites.append((low, high))
    return sites


def op_complement(raw, start, end):
    return [raw[:low] + "~" + raw[low:] for low, _ in signal_sites(raw, start, end)]


def operand_end(raw, index, end):
    i = index
    while i < end and raw[i] == " ":
        i += 1
    while i < end and raw[i] in "!~":
        i += 1
    if i < end and raw[i] == "(":
        depth = 0
        for j in range(i, end):
            depth += {"(": 1, ")": -1}.get(raw[j], 0)
            if depth == 0:
                return j + 1
        return None
    match = re.compile(r"[\w']+").match(raw, i)
    if not match:
        return None
    i = match.end()
    while i < end:
        if raw[i] == "(" and raw[i - 1] == "'":
            depth = 0
            for j in range(i, end):
                depth += {"(": 1, ")": -1}.get(raw[j], 0)
                if depth == 0:
                    i = j + 1
                    break
            else:
                return None
        elif raw[i] in "[":
            depth = 0
            for j in range(i, end):
                depth += {"[": 1, "]": -1}.get(raw[j], 0)
                if depth == 0:
                    i = j + 1
                    break
            else:
                return None
        elif raw[i] == "." and IDENT.match(raw, i + 1):
            i = IDENT.match(raw, i + 1).end()
        else:
            break
    return i


def op_drop(raw, start, end):
    spans = bracket_spans(raw, start, end)
    sites = []
    for match in re.finditer(r" (&&|\|\||&|\||\^|\+|-) ", raw[start:end]):
        low = start + match.start()
        if inside(spans, low):
            continue
        high = operand_end(raw, start + match.end(), end)
        if high is None:
            continue
        after = raw[high:end].lstrip()
        if after[:1] not in ("", ")", ";", ",", "}", "?", ":", "&", "|", "=", "!", "<", ">", "^"):
            continue
        sites.append(raw[:low] + raw[high:])
    return sites


OPERATORS = [
    ("eq", "swap == and !=", op_equality),
    ("logic", "swap && and ||", op_logical),
    ("bit", "swap & and |", op_bitwise),
    ("arith", "swap + and -", op_arithmetic),
    ("lt", "swap < and <=", op_less),
    ("gt", "swap > and >=", op_greater),
    ("invert", "invert the condition of an if", op_invert),
    ("const", "flip bit 0 of a sized constant, or swap '0 and '1", op_constant),
    ("compl", "replace a signal with its complement", op_complement),
    ("drop", "drop the term after a binary operator", op_drop),
]


def mutations(raw, start):
    end = code_end(raw)
    found = {}
    for name, _, operator in OPERATORS:
        sites = [s for s in operator(raw, start, end) if s != raw]
        if sites:
            found[name] = list(dict.fromkeys(sites))
    return found


# SEEDED DRAWS
def random_source(text, folder):
    path = Path(folder) / hashlib.sha256(text.encode()).hexdigest()[:16]
    with open(path, "wb") as fh:
        for counter in range(1 << 14):
            fh.write(hashlib.sha256(f"{text}:{counter}".encode()).digest())
    return path


def shuffle(items, text, folder):
    """Order items with shuf, fed by a stream made from the seed text."""
    source = random_source(text, folder)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:-1]


# TABLE
def unit_files():
    return {unit: f"rtl/{unit}.sv" for unit in CONTROL_UNITS + DATAPATH_UNITS}


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE, newline="") as fh:
        return list(csv.DictReader(line for line in fh if not line.startswith("#")))


def write_table(rows):
    with open(TABLE, "w", newline="") as fh:
        fh.write(TABLE_NOTE)
        writer = csv.DictWriter(fh, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_waivers():
    if not WAIVERS.exists():
        return {}
    with open(WAIVERS, newline="") as fh:
        return {row["id"]: row for row in csv.DictReader(fh)}


def select(rows, args):
    chosen = rows
    if args.units:
        chosen = [r for r in chosen if r["unit"] in args.units or r["test"] in args.units]
    if args.ids:
        chosen = [r for r in chosen if r["id"] in args.ids]
    return chosen


def cmd_draw(args):
    rows = read_table()
    seed = SEED.read_text().strip()
    draw = max([int(r["draw"]) for r in rows] + [0]) + 1
    taken = {(r["file"], r["old"]) for r in rows}
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    added = []
    with tempfile.TemporaryDirectory() as folder:
        for kind, units, want in (("control", CONTROL_UNITS, args.control),
                                  ("datapath", DATAPATH_UNITS, args.datapath)):
            if args.units:
                units = [unit for unit in units if unit in args.units]
                have = sum(1 for r in rows if r["class"] == kind and r["unit"] in args.units)
            else:
                have = sum(1 for r in rows if r["class"] == kind)
            need = max(0, want - have)
            if need == 0:
                continue
            pool = {}
            for unit in units:
                path = ROOT / "rtl" / f"{unit}.sv"
                for number, raw, start in candidate_lines(path):
                    rel = f"rtl/{unit}.sv"
                    if (rel, raw) in taken or not mutations(raw, start):
                        continue
                    pool[f"{rel}:{number}"] = (unit, rel, number, raw, start)
            order = shuffle(sorted(pool), f"{seed}:draw{draw}:{kind}", folder)
            for key in order[:need]:
                unit, rel, number, raw, start = pool[key]
                ident = f"M{next_id:02d}"
                found = mutations(raw, start)
                operator = shuffle(sorted(found), f"{seed}:{ident}:operator", folder)[0]
                sites = found[operator]
                new = sites[int(shuffle([str(i) for i in range(len(sites))],
                                        f"{seed}:{ident}:site", folder)[0])]
                row = {
                    "id": ident, "draw": str(draw), "unit": unit, "class": kind, "file": rel,
                    "line": str(number), "operator": operator,
                    "test": UNIT_TEST.get(unit, TOP_TEST), "old": raw, "new": new,
                }
                added.append(row)
                taken.add((rel, raw))
                next_id += 1
            print(f"{kind}: {len(pool)} candidate lines, {min(need, len(order))} drawn")
    write_table(rows + added)
    for row in added:
        print(f"{row['id']} {row['file']}:{row['line']} {row['operator']}")
    print(f"{len(added)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


# COPIES AND BUILDS
def locate(lines, row):
    """Index of the line holding the row's old text nearest its recorded number, or None."""
    target = int(row["line"]) - 1
    exact = [i for i, text in enumerate(lines) if text == row["old"]]
    if not exact:
        # Reformatting only changes spacing, so the line is still there
        old = " ".join(row["old"].split())
        exact = [i for i, text in enumerate(lines) if " ".join(text.split()) == old]
    if not exact:
        return None
    return min(exact, key=lambda i: (abs(i - target), i))


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    ignore = shutil.ignore_patterns(".git", "__pycache__")

    def skip(folder, names):
        skipped = set(ignore(folder, names))
        if Path(folder) == ROOT:
            skipped.update(name for name in names if name == "build" or name.startswith("."))
        return skipped

    shutil.copytree(ROOT, dest, ignore=skip, symlinks=True)


def apply(tree, row):
    path = tree / row["file"]
    lines = path.read_text().split("\n")
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"].lstrip() if lines[index] != row["old"] else row["new"]
    path.write_text("\n".join(lines))
    return index + 1


def make_files(extra):
    return ["-f", "Makefile", "-f", str(Path(extra).resolve())] if extra else []


def make_value(tree, name, build, extra=None):
    result = subprocess.run(
        ["make", "-s", "-C", str(tree), "--no-print-directory", *make_files(extra), f"BUILD={build}",
         "--eval", f"print-value: ; @echo '$({name})'", "print-value"],
        capture_output=True, text=True)
    return result.stdout.strip() if result.returncode == 0 else ""


def build_check(tree, test, log, extra=None):
    """Elaborate the test's files in Verilator with the test build's warnings off."""
    build = tree / "build"
    files = make_value(tree, f"{test}_FILES", build, extra)
    top = make_value(tree, f"{test}_TOP", build, extra)
    if not files or not top:
        return False, f"test {test} is not defined in the Makefile"
    deps = make_value(tree, f"{test}_DEPS", build, extra).split()
    if deps:
        subprocess.run(["make", "-s", "-C", str(tree), *make_files(extra), f"BUILD={build}", *deps],
                       capture_output=True)
    for name in files.split():
        if not (tree / name).exists():
            subprocess.run(["make", "-s", "-C", str(tree), *make_files(extra), f"BUILD={build}", name],
                           capture_output=True)
    command = ["verilator", "--lint-only", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "--top-module", top]
    for name in files.split():
        command += ["-f", name]
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(" ".join(command) + "\n" + result.stdout + result.stderr)
    return result.returncode == 0, f"Verilator exit {result.returncode}, see {log}"


def run_make(tree, target, jobs, timeout, log, extra=None):
    command = ["make", "-C", str(tree), "--no-print-directory", *make_files(extra),
               f"BUILD={tree / 'build'}", f"JOBS={jobs}", target]
    start = time.monotonic()
    with open(log, "a") as fh:
        fh.write(" ".join(command) + "\n")
        fh.flush()
        process = subprocess.Popen(command, stdout=fh, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


# A simulator log that shows the test ran: a runtime error report or the test's own totals.
RAN_RE = re.compile(r"^(ERROR: |\s+Time: \d+|PASS |FAIL |\d+ passed, \d+ failed)", re.M)
COMPILE_ERROR_RE = re.compile(r"^\S+:\d+: error: ", re.M)


def run_test(tree, test, jobs, timeout, log, extra=None):
    """Build check in Verilator, then the simulator, then Verilator only for a survivor.

    The simulator compiles in about a second, so most mutants die there and the
    Verilator build, which takes 20 s to 90 s, runs for survivors only.
    """
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text("")
    start = time.monotonic()
    ok, _ = build_check(tree, test, log.with_suffix(".build.log"), extra)
    seconds = time.monotonic() - start
    if not ok:
        return "no build", "Verilator", seconds
    for target, simulator in ((f"sim-{test}", "simulator"), (f"vl-{test}", "Verilator")):
        code, spent = run_make(tree, target, jobs, max(1, timeout - seconds), log, extra)
        seconds += spent
        text = log.read_text(errors="replace")
        if code is None:
            return "timeout", f"{simulator} after {seconds:.0f} s", seconds
        if code != 0:
            if re.search(rf"^FAIL {re.escape(test)}: Verilator build$", text, re.M) or \
                    re.search(r"^test \S+: NAME_FILES and NAME_TOP must be set$", text, re.M):
                return "no build", simulator, seconds
            if f"No rule to make target '{target}'" in text:
                return "no test", f"{target} is not in the Makefile", seconds
            if simulator == "simulator" and COMPILE_ERROR_RE.search(text) and not RAN_RE.search(text):
                return "no build", simulator, seconds
            match = re.search(rf"^FAIL {re.escape(test)} \S+ seed (\d+)", text, re.M)
            return "killed", f"{simulator} seed {match.group(1)}" if match else simulator, seconds
    return "survived", "", seconds


# SUBCOMMANDS
def work_folder(args):
    base = args.work or os.environ.get("BUILD", str(ROOT / "build"))
    return Path(base).resolve() / "mutants" if not args.work else Path(args.work).resolve()


def cmd_check(args):
    rows = select(read_table(), args)
    work = work_folder(args)
    tree = work / "check"
    bad = 0
    for row in rows:
        lines = (ROOT / row["file"]).read_text().split("\n") if (ROOT / row["file"]).exists() else []
        if locate(lines, row) is None:
            print(f"{row['id']} gone: {row['file']} no longer holds its line")
            bad += 1
            continue
        if args.no_build:
            print(f"{row['id']} present")
            continue
        copy_tree(tree)
        apply(tree, row)
        ok, detail = build_check(tree, row["test"], work / f"{row['id']}.check.log",
                                 args.extra_mk)
        print(f"{row['id']} {'builds' if ok else 'no build'} ({row['test']}) {'' if ok else detail}")
        bad += 0 if ok else 1
    if tree.exists():
        shutil.rmtree(tree)
    print(f"{len(rows) - bad} passed, {bad} failed")
    return 1 if bad else 0


def cmd_prune(args):
    rows = read_table()
    work = work_folder(args)
    tree = work / "prune"
    keep = []
    for row in rows:
        lines = (ROOT / row["file"]).read_text().split("\n") if (ROOT / row["file"]).exists() else []
        reason = None
        if locate(lines, row) is None:
            reason = "line gone"
        else:
            copy_tree(tree)
            apply(tree, row)
            ok, detail = build_check(tree, row["test"], work / f"{row['id']}.prune.log",
                                     args.extra_mk)
            if not ok and "not defined" not in detail:
                reason = "does not build"
        if reason:
            print(f"removed {row['id']} ({reason}): {row['file']}:{row['line']}: {row['old'].strip()}")
        else:
            keep.append(row)
    if tree.exists():
        shutil.rmtree(tree)
    write_table(keep)
    print(f"{len(rows) - len(keep)} rows removed, {len(keep)} kept")
    return 0


def cmd_run(args):
    rows = select(read_table(), args)
    waivers = read_waivers()
    work = work_folder(args)
    work.mkdir(parents=True, exist_ok=True)
    parallel = max(1, args.jobs)
    jobs = max(1, (os.cpu_count() or 2) // parallel)
    results = {}

    # Unmutated runs, so that a failing test kills nothing
    baseline = {}
    if not args.no_baseline:
        def base(test):
            tree = work / "base" / test
            copy_tree(tree)
            verdict, detail, seconds = run_test(tree, test, jobs, args.timeout,
                                                work / "base" / f"{test}.log", args.extra_mk)
            return test, verdict, seconds

        with ThreadPoolExecutor(parallel) as pool:
            for test, verdict, seconds in pool.map(base, sorted({r["test"] for r in rows})):
                baseline[test] = verdict
                print(f"baseline {test}: {'pass' if verdict == 'survived' else verdict} ({seconds:.0f} s)",
                      flush=True)

    def one(row):
        ident = row["id"]
        if baseline and baseline.get(row["test"]) != "survived":
            return ident, "no baseline", f"{row['test']} unmutated: {baseline.get(row['test'])}", 0
        tree = work / ident / "tree"
        copy_tree(tree)
        if apply(tree, row) is None:
            return ident, "gone", "old text not found", 0
        verdict, detail, seconds = run_test(tree, row["test"], jobs, args.timeout,
                                            work / ident / "make.log", args.extra_mk)
        if not args.keep and verdict == "killed":
            shutil.rmtree(tree / "build", ignore_errors=True)
        return ident, verdict, detail, seconds

    with ThreadPoolExecutor(parallel) as pool:
        for ident, verdict, detail, seconds in pool.map(one, rows):
            results[ident] = (verdict, detail, seconds)
            print(f"{ident} {verdict} {detail} ({seconds:.0f} s)", flush=True)

    # Summary
    passed = failed = skipped = 0
    summary = [("id", "unit", "test", "operator", "result", "detail")]
    for row in rows:
        verdict, detail, _ = results[row["id"]]
        if verdict == "survived" and row["id"] in waivers:
            verdict = f"survived, {waivers[row['id']]['kind']}"
            skipped += 1
        elif verdict == "killed":
            passed += 1
        else:
            failed += 1
        summary.append((row["id"], row["unit"], row["test"], row["operator"], verdict, detail))
    widths = [max(len(line[i]) for line in summary) for i in range(len(summary[0]))]
    with open(work / "results.csv", "w", newline="") as fh:
        csv.writer(fh, lineterminator="\n").writerows(summary)
    print()
    for line in summary:
        print("  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())
    print()
    print(f"mutants: {passed} passed, {failed} failed" + (f", {skipped} skipped" if skipped else ""))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="One-line RTL mutants of dv/mutants/table.csv")
    sub = parser.add_subparsers(dest="command", required=True)

    draw = sub.add_parser("draw", help="append drawn rows until each class holds its count")
    draw.add_argument("--control", type=int, default=15)
    draw.add_argument("--datapath", type=int, default=15)
    draw.add_argument("--units", nargs="+", default=[],
                      help="draw from these units only; the counts are then theirs")

    for name, text in (("check", "report rows whose line is gone or that do not build"),
                       ("prune", "remove rows whose line is gone or that do not build"),
                       ("run", "run each selected row against its test on a copy")):
        command = sub.add_parser(name, help=text)
        command.add_argument("--work", help="folder for copies and logs (default $BUILD/mutants)")
        command.add_argument("--extra-mk", help="make file read after the Makefile, for tests "
                             "that are not in it yet")
        if name != "prune":
            command.add_argument("--units", nargs="+", default=[],
                                 help="units or tests whose rows are selected")
            command.add_argument("--ids", nargs="+", default=[], help="row ids")
        if name == "check":
            command.add_argument("--no-build", action="store_true", help="look for the lines only")
        if name == "run":
            command.add_argument("--jobs", type=int, default=4, help="mutants run at once")
            command.add_argument("--timeout", type=int, default=1200, help="seconds per test run")
            command.add_argument("--no-baseline", action="store_true",
                                 help="skip the unmutated run of each test")
            command.add_argument("--keep", action="store_true", help="keep build output of kills")

    args = parser.parse_args()
    handler = {"draw": cmd_draw, "check": cmd_check, "prune": cmd_prune, "run": cmd_run}
    return handler[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
