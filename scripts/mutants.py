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
TABLE_NOTE = ("# Deliberate test bugs. Each row is applied only to a copy of the tree by scripts/mutants.py.\n"
              "# args, where given, replaces the plusargs of the row's test (NAME_ARGS in the Makefile) in both\n"
              "# simulators, so that the row runs only the cases of a long test that kill it. Empty runs the\n"
              "# whole test.\n")
FIELDS = ["id", "draw", "unit", "class", "file", "line", "operator", "test", "args", "old", "new"]
CLASS_ROWS = 15
TIMEOUT = 1200  # seconds for one test of one mutant

# UNITS AND THEIR TESTS
UNITS = {
    "regs_ct": "dgn_regs dgn_code_table",
    "job_engine": "dgn_job_engine dgn_sq_fetch dgn_job_table dgn_job_dispatch dgn_cq_writer",
    "axi_mgr": "dgn_axi_mgr dgn_axi_rd dgn_axi_wr dgn_burst_split dgn_axi_issue",
    "ram": "dgn_fifo dgn_ram_1r1w dgn_ram_1rw",
    "rate_match": "dgn_rate_match_in dgn_rate_match_out",
    "crc32": "dgn_crc32",
    "encoder": "dgn_encoder dgn_enc_accum dgn_ct_prefetch",
    "result_writer": "dgn_result_writer dgn_result_stats",
    "estimator": "dgn_estimator",
    "bf_decoder": "dgn_bf_decoder dgn_bf_control dgn_bf_loader dgn_bf_syndrome dgn_bf_core dgn_bf_lane "
                  "dgn_bf_flip_plane dgn_code_copy",
    "ms_decoder": "dgn_ms_decoder dgn_ms_shell dgn_ms_intake dgn_ms_output dgn_layer_seq dgn_ms_view "
                  "dgn_ms_datapath dgn_ms_pass dgn_ms_cnu dgn_ms_msg dgn_circ_shift dgn_app_mem "
                  "dgn_soft_combine dgn_ms_sources",
}
UNIT_TEST = {unit: test for test, units in UNITS.items() for unit in units.split()}
CONTROL_UNITS = set("dgn_regs dgn_code_table dgn_job_engine dgn_sq_fetch dgn_job_table dgn_job_dispatch "
                    "dgn_cq_writer dgn_axi_mgr dgn_axi_rd dgn_axi_wr dgn_burst_split dgn_axi_issue dgn_fifo "
                    "dgn_ram_1r1w dgn_ram_1rw dgn_code_copy dgn_ct_prefetch dgn_ms_decoder dgn_ms_shell "
                    "dgn_ms_intake dgn_ms_output dgn_layer_seq dgn_ms_view dgn_ms_sources".split())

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
    out = ""
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return out, True
            i, in_block = end + 2, False
        elif text.startswith("/*", i):
            i, in_block = i + 2, True
        elif text.startswith("//", i):
            break
        elif text[i] == '"':
            end = text.find('"', i + 1)
            end = len(text) - 1 if end < 0 else end
            out += text[i:end + 1]
            i = end + 1
        else:
            out += text[i]
            i += 1
    return out, in_block


def depth_of(text):
    return sum(text.count(a) - text.count(b) for a, b in ("()", "[]", "{}"))


def candidate_lines(path):
    """(line number, line, start of the mutable text) for every line of logic."""
    in_block = in_header = in_assertions = False
    simulation_only = []
    pending = None  # kind of a statement that continues on the next line
    depth = 0
    for number, raw in enumerate(path.read_text().split("\n"), 1):
        code, in_block = strip_comment(raw, in_block)
        text = code.strip()

        # Simulation-only code and the assertion section
        if re.match(r"^`(ifdef|ifndef)\b", text):
            simulation_only.append(text.startswith("`ifndef") and "SYNTHESIS" in text)
        elif text.startswith("`else") and simulation_only and "SYNTHESIS" in text:
            simulation_only[-1] = not simulation_only[-1]
        elif text.startswith("`endif") and simulation_only:
            simulation_only.pop()
        if re.match(r"^`(ifdef|ifndef|else|endif)", text) or any(simulation_only):
            continue
        if raw.strip() == "// ASSERTIONS":
            in_assertions = True
        if text.startswith("endmodule"):
            in_assertions = False
        if in_assertions or not text or text.startswith("endmodule"):
            continue

        # Statements spread over several lines
        if pending:
            if pending in ("logic", "skip"):
                done = text.endswith(";")
            else:
                depth += depth_of(text)
                done = depth <= 0
            if pending in ("logic", "condition"):
                yield number, raw, raw.index(text[0])
            pending = None if done else pending
            continue
        if in_header:
            in_header = not text.endswith(");")
            continue

        if text.startswith("module"):
            in_header = not text.endswith(");")
        elif text.startswith("`"):
            depth = depth_of(text)
            pending = "macro" if depth > 0 else None
        elif DECLARATION.match(text) or text.startswith("."):
            pending = None if text.endswith((";", ",")) else "skip"
        elif re.match(r"^(return|assign)\b", text):
            start = raw.index(text)
            start = raw.index("=", start) + 1 if text.startswith("assign") else start + len("return")
            pending = None if text.endswith(";") else "logic"
            yield number, raw, start
        elif CONDITION.match(text):
            if not re.match(r"^if\s*\(\s*!\s*rst_ni\s*\)", text):
                depth = depth_of(text)
                pending = "condition" if depth > 0 else None
                yield number, raw, raw.index("(", raw.index("if"))
        elif SKIPPED.match(text):
            continue
        elif ASSIGNMENT.match(text) and not text.startswith("dgn_"):
            pending = None if text.endswith(";") else "logic"
            yield number, raw, raw.index(text) + ASSIGNMENT.match(text).end()
        elif CASE_ITEM.match(text) and not re.search(r"\bbegin\s*:", text):
            yield number, raw, raw.index(text)


# MUTATION OPERATORS
# Each operator returns every line it can make from one line by changing one site.
KEYWORDS = {"begin", "end", "if", "else", "case", "endcase", "default", "assign", "return", "for",
            "unique", "priority", "inside", "signed", "unsigned"}
IDENT = re.compile(r"[A-Za-z_]\w*")
SIZED = re.compile(r"\b(\d+)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)\b")
SWAPS = {
    "eq": (r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="}),
    "logic": (r"&&|\|\|", {"&&": "||", "||": "&&"}),
    "bit": (r"(?<![&|~^])[&|](?![&|=])", {"&": "|", "|": "&"}),
    "lt": (r"(?<![<=])<=?(?![<=])", {"<": "<=", "<=": "<"}),
    "gt": (r"(?<![>=\-])>=?(?![>=])", {">": ">=", ">=": ">"}),
}


def closing(raw, index, end, pair):
    """Index just past the bracket that closes the one at index, or None."""
    depth = 0
    for i in range(index, end):
        depth += {pair[0]: 1, pair[1]: -1}.get(raw[i], 0)
        if depth == 0:
            return i + 1
    return None


def in_brackets(raw, start, end):
    spans = []
    stack = []
    for i in range(start, end):
        if raw[i] == "[":
            stack.append(i)
        elif raw[i] == "]" and stack:
            spans.append((stack.pop(), i))
    return lambda index: any(low < index < high for low, high in spans)


def op_arithmetic(raw, start, end):
    inside = in_brackets(raw, start, end)
    sites = []
    for match in re.finditer(r"(?<=[\w)\]'}] )[+-](?= [\w(~!{])|(?<=[\w)\]}])[+-](?=[\w(])", raw[start:end]):
        index = start + match.start()
        if raw[index + 1:index + 2] != ":" and not inside(index):
            sites.append(raw[:index] + ("-" if match.group(0) == "+" else "+") + raw[index + 1:])
    return sites


def op_invert(raw, start, end):
    if not re.match(r"\s*(end\s+)?(else\s+)?if\s*\(", raw):
        return []
    close = closing(raw, start, end, "()")
    return [raw[:start] + "(!" + raw[start:close] + ")" + raw[close:]] if close else []


def op_constant(raw, start, end):
    sites = []
    for match in SIZED.finditer(raw, start, end):
        width, sign, base, digits = match.groups()
        digits = digits.replace("_", "")
        flipped = int(digits, {"b": 2, "d": 10, "h": 16}[base.lower()]) ^ 1
        text = {"b": format(flipped, "b").zfill(len(digits)), "h": format(flipped, "x").zfill(len(digits)),
                "d": str(flipped)}[base.lower()]
        sites.append(raw[:match.start()] + f"{width}'{sign}{base}{text}" + raw[match.end():])
    for match in re.finditer(r"(?<![\w)\]])'([01])(?!\w)", raw[start:end]):
        index = start + match.start()
        sites.append(raw[:index] + ("'1" if match.group(1) == "0" else "'0") + raw[index + 2:])
    return sites


def op_complement(raw, start, end):
    """A lower-case signal name, not in a bit select, gets a ~ in front."""
    inside = in_brackets(raw, start, end)
    sites = []
    for match in IDENT.finditer(raw, start, end):
        low, high = match.span()
        if match.group(0) in KEYWORDS or not match.group(0)[0].islower() or len(match.group(0)) < 2:
            continue
        if raw[:low].rstrip().endswith((".", "'", "::", "$", "`")) or inside(low):
            continue
        if low > 0 and (raw[low - 1].isalnum() or raw[low - 1] in "_'"):
            continue
        if raw[high:high + 1] in ("(", "'") or raw[high:high + 2] == "::":
            continue
        sites.append(raw[:low] + "~" + raw[low:])
    return sites


def operand_end(raw, index, end):
    i = index
    while i < end and raw[i] == " ":
        i += 1
    while i < end and raw[i] in "!~":
        i += 1
    if i < end and raw[i] == "(":
        return closing(raw, i, end, "()")
    match = re.compile(r"[\w']+").match(raw, i)
    if not match:
        return None
    i = match.end()
    while i < end:
        if raw[i] == "(" and raw[i - 1] == "'":
            i = closing(raw, i, end, "()")
        elif raw[i] == "[":
            i = closing(raw, i, end, "[]")
        elif raw[i] == "." and IDENT.match(raw, i + 1):
            i = IDENT.match(raw, i + 1).end()
        else:
            break
        if i is None:
            return None
    return i


def op_drop(raw, start, end):
    inside = in_brackets(raw, start, end)
    sites = []
    for match in re.finditer(r" (&&|\|\||&|\||\^|\+|-) ", raw[start:end]):
        low = start + match.start()
        high = None if inside(low) else operand_end(raw, start + match.end(), end)
        if high is not None and raw[high:end].lstrip()[:1] in (
                "", ")", ";", ",", "}", "?", ":", "&", "|", "=", "!", "<", ">", "^"):
            sites.append(raw[:low] + raw[high:])
    return sites


def swap(name):
    pattern, table = SWAPS[name]
    return lambda raw, start, end: [raw[:start + m.start()] + table[m.group(0)] + raw[start + m.end():]
                                    for m in re.finditer(pattern, raw[start:end])]


OPERATORS = {**{name: swap(name) for name in SWAPS}, "arith": op_arithmetic, "invert": op_invert,
             "const": op_constant, "compl": op_complement, "drop": op_drop}


def mutations(raw, start):
    end = len(strip_comment(raw, False)[0].rstrip())
    found = {}
    for name, operator in OPERATORS.items():
        sites = list(dict.fromkeys(site for site in operator(raw, start, end) if site != raw))
        if sites:
            found[name] = sites
    return found


# SEEDED DRAWS
def shuffle(items, text, folder):
    """Order items with shuf, reading random bytes from SHA-256 in counter mode over the text."""
    source = Path(folder) / hashlib.sha256(text.encode()).hexdigest()[:16]
    source.write_bytes(b"".join(hashlib.sha256(f"{text}:{n}".encode()).digest() for n in range(1 << 14)))
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:-1]


# TABLE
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


def select(rows, args):
    return [r for r in rows if (not args.units or r["unit"] in args.units or r["test"] in args.units)
            and (not args.ids or r["id"] in args.ids)]


def old_texts(rev):
    """Every line of the RTL at rev, stripped, so that a moved line is not taken as new."""
    names = subprocess.run(["git", "ls-tree", "--name-only", rev, "rtl/"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    texts = set()
    for name in names:
        if name.endswith(".sv"):
            body = subprocess.run(["git", "show", f"{rev}:{name}"], cwd=ROOT, capture_output=True,
                                  text=True, check=True).stdout
            texts.update(line.strip() for line in body.splitlines())
    return texts


def added_lines(rel, rev, before):
    """Numbers of the lines of rel that are new since rev and were in no RTL file then."""
    diff = subprocess.run(["git", "diff", "-U0", rev, "--", rel], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    known = subprocess.run(["git", "cat-file", "-e", f"{rev}:{rel}"], cwd=ROOT,
                           capture_output=True).returncode == 0
    lines = (ROOT / rel).read_text().splitlines()
    if known:
        numbers = set()
        for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
            first, count = int(match.group(1)), int(match.group(2) if match.group(2) else 1)
            numbers.update(range(first, first + count))
    else:
        numbers = set(range(1, len(lines) + 1))
    return {n for n in numbers if lines[n - 1].strip() not in before}


def cmd_draw(args):
    unknown = [u for u in args.units if u not in UNIT_TEST]
    if unknown:
        sys.exit(f"not a unit of the mutant draw: {' '.join(unknown)}")
    rows = read_table()
    new_lines = {}
    if args.new_since:
        before = old_texts(args.new_since)
        for unit in args.units or UNIT_TEST:
            rel = f"rtl/{unit}.sv"
            new_lines[rel] = added_lines(rel, args.new_since, before)
    seed = SEED.read_text().strip()
    draw = max([int(r["draw"]) for r in rows] + [0]) + 1
    taken = {(r["file"], r["old"]) for r in rows}
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    added = []
    with tempfile.TemporaryDirectory() as folder:
        for kind in ("control", "datapath"):
            units = [u for u in UNIT_TEST if (u in CONTROL_UNITS) == (kind == "control")
                     and (not args.units or u in args.units)]
            if args.new_since:
                need = args.rows
            else:
                need = args.rows - sum(1 for r in rows if r["class"] == kind and r["unit"] in units)
            if need <= 0:
                continue
            pool = {}
            for unit in units:
                rel = f"rtl/{unit}.sv"
                fresh = new_lines.get(rel)
                for number, raw, start in candidate_lines(ROOT / rel):
                    if args.new_since and number not in fresh:
                        continue
                    if (rel, raw) not in taken and mutations(raw, start):
                        pool[f"{rel}:{number}"] = (unit, rel, number, raw, start)
            order = shuffle(sorted(pool), f"{seed}:draw{draw}:{kind}", folder) if pool else []
            for key in order[:need]:
                unit, rel, number, raw, start = pool[key]
                ident = f"M{next_id:02d}"
                found = mutations(raw, start)
                operator = shuffle(sorted(found), f"{seed}:{ident}:operator", folder)[0]
                sites = found[operator]
                site = int(shuffle([str(i) for i in range(len(sites))], f"{seed}:{ident}:site", folder)[0])
                added.append({"id": ident, "draw": str(draw), "unit": unit, "class": kind, "file": rel,
                              "line": str(number), "operator": operator, "test": UNIT_TEST[unit],
                              "old": raw, "new": sites[site]})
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
    found = [i for i, text in enumerate(lines) if text == row["old"]]
    if not found:
        # A reformat that only respaced the line still finds it
        found = [i for i, text in enumerate(lines) if text.split() == row["old"].split()]
    return min(found, key=lambda i: (abs(i - int(row["line"]) + 1), i)) if found else None


def copy_tree(dest):
    shutil.rmtree(dest, ignore_errors=True)
    shutil.copytree(ROOT, dest, symlinks=True, ignore=lambda folder, names: [
        n for n in names if n in (".git", "__pycache__")
        or (Path(folder) == ROOT and (n == "build" or n.startswith(".")))])


def apply(tree, row):
    """Apply the row to its file in the tree; the line number, or None if the line is gone."""
    path = tree / row["file"]
    lines = path.read_text().split("\n")
    index = locate(lines, row)
    if index is None:
        return None
    if lines[index] == row["old"]:
        lines[index] = row["new"]
    else:
        lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"].lstrip()
    path.write_text("\n".join(lines))
    return index + 1


def make(tree, *targets):
    return subprocess.run(["make", "-s", "-C", str(tree), "--no-print-directory", f"BUILD={tree / 'build'}",
                           *targets], capture_output=True, text=True)


def build_check(tree, test, log):
    """Elaborate the test's files in Verilator with the warnings of the test build off."""
    value = {}
    for name in ("FILES", "TOP", "DEPS"):
        result = make(tree, "--eval", f"print-value: ; @echo '$({test}_{name})'", "print-value")
        value[name] = result.stdout.strip() if result.returncode == 0 else ""
    if not value["FILES"] or not value["TOP"]:
        return False, f"test {test} is not defined in the Makefile"
    missing = [name for name in value["FILES"].split() if not (tree / name).exists()]
    if value["DEPS"] or missing:
        make(tree, *value["DEPS"].split(), *missing)
    command = ["verilator", "--lint-only", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", value["TOP"]]
    for name in value["FILES"].split():
        command += ["-f", name]
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(" ".join(command) + "\n" + result.stdout + result.stderr)
    return result.returncode == 0, f"Verilator exit {result.returncode}, see {log}"


def run_make(tree, target, jobs, timeout, log, overrides=()):
    command = ["make", "-C", str(tree), "--no-print-directory", f"BUILD={tree / 'build'}", f"JOBS={jobs}",
               *overrides, target]
    with open(log, "a") as fh:
        fh.write(" ".join(command) + "\n")
        fh.flush()
        process = subprocess.Popen(command, stdout=fh, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


# A simulator log that shows the test ran: a runtime error report or the test's own totals.
RAN_RE = re.compile(r"^(ERROR: |\s+Time: \d+|PASS |FAIL |\d+ passed, \d+ failed)", re.M)
COMPILE_ERROR_RE = re.compile(r"^\S+:\d+: error: ", re.M)


def run_test(tree, test, jobs, log, args=""):
    """Build check in Verilator, then the simulator, then Verilator only for a survivor.

    The simulator compiles in about a second, so most mutants die there and the
    Verilator build, which takes 20 s to 90 s, runs for survivors only, and for a
    mutant that the simulator does not compile. args, where given, replaces the
    test's plusargs in both.
    """
    overrides = [f"{test}_ARGS={args}"] if args else []
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text("")
    start = time.monotonic()
    if not build_check(tree, test, log.with_suffix(".build.log"))[0]:
        return "no build", "Verilator", time.monotonic() - start
    # make prints its own FAIL line for a failing seed, so only the rest tells that a run began
    own_lines = re.compile(rf"^FAIL {re.escape(test)}\b.*$", re.M)
    refused = False
    for target, simulator in ((f"sim-{test}", "simulator"), (f"vl-{test}", "Verilator")):
        offset = len(log.read_text(errors="replace"))
        code = run_make(tree, target, jobs, max(1, TIMEOUT - (time.monotonic() - start)), log, overrides)
        seconds = time.monotonic() - start
        text = log.read_text(errors="replace")[offset:]
        if code is None:
            return "timeout", f"{simulator} after {seconds:.0f} s", seconds
        if code == 0:
            continue
        if re.search(rf"^FAIL {re.escape(test)}: Verilator build$", text, re.M) or \
                re.search(r"^test \S+: NAME_FILES and NAME_TOP must be set$", text, re.M):
            return "no build", simulator, seconds
        if f"No rule to make target '{target}'" in text:
            return "no test", f"{target} is not in the Makefile", seconds
        ran = RAN_RE.search(own_lines.sub("", text))
        if simulator == "simulator" and COMPILE_ERROR_RE.search(text) and not ran:
            # The simulator refuses some mutants that Verilator builds, an enum set from its
            # complement among them, so Verilator alone decides such a row.
            refused = True
            continue
        # Only a failing seed kills, never a make stopped from outside or failing elsewhere
        if code < 0:
            return "error", f"{simulator}: make ended by signal {-code}", seconds
        match = re.search(rf"^FAIL {re.escape(test)} \S+ seed (\d+)", text, re.M)
        if not match:
            return "error", f"{simulator}: make failed without a failing seed, see {log}", seconds
        note = ", not compiled by the simulator" if refused else ""
        return "killed", f"{simulator} seed {match.group(1)}{note}", seconds
    return "survived", "not compiled by the simulator" if refused else "", time.monotonic() - start


# SUBCOMMANDS
def cmd_check(args, prune=False):
    rows = read_table() if prune else select(read_table(), args)
    tree = args.work / "check"
    keep = []
    for row in rows:
        path = ROOT / row["file"]
        reason = None
        if locate(path.read_text().split("\n") if path.exists() else [], row) is None:
            reason = "line gone"
        elif not args.no_build:
            copy_tree(tree)
            apply(tree, row)
            ok, detail = build_check(tree, row["test"], args.work / f"{row['id']}.check.log")
            # Pruning keeps a row whose test is not in the Makefile yet
            if not ok and not (prune and "not defined" in detail):
                reason = f"does not build ({row['test']}), {detail}"
        if reason and prune:
            print(f"removed {row['id']} ({reason}): {row['file']}:{row['line']}: {row['old'].strip()}")
        elif reason:
            print(f"{row['id']} {reason}")
        else:
            keep.append(row)
            if not prune:
                print(f"{row['id']} {'present' if args.no_build else 'builds'}")
    shutil.rmtree(tree, ignore_errors=True)
    if prune:
        write_table(keep)
        print(f"{len(rows) - len(keep)} rows removed, {len(keep)} kept")
        return 0
    print(f"{len(keep)} passed, {len(rows) - len(keep)} failed")
    return 1 if len(keep) < len(rows) else 0


def cmd_run(args):
    rows = select(read_table(), args)
    with open(WAIVERS, newline="") as fh:
        waivers = {row["id"]: row for row in csv.DictReader(fh)}
    args.work.mkdir(parents=True, exist_ok=True)
    parallel = max(1, args.jobs)
    jobs = max(1, (os.cpu_count() or 2) // parallel)

    # Unmutated runs of each test and args of the rows, so that a failing test kills nothing
    baseline = {}

    def run_of(row):
        return row["test"], row.get("args") or ""

    def base(number, run):
        test, plusargs = run
        name = f"{test}.{number}" if plusargs else test
        copy_tree(args.work / "base" / name)
        verdict, _, seconds = run_test(args.work / "base" / name, test, jobs, args.work / "base" / f"{name}.log",
                                       plusargs)
        print(f"baseline {test}{' ' + plusargs if plusargs else ''}: "
              f"{'pass' if verdict == 'survived' else verdict} ({seconds:.0f} s)", flush=True)
        return run, verdict

    # A row whose simulation run is replaced by its equivalence proof is listed, not run
    def proved(row):
        return waivers.get(row["id"], {}).get("kind") == "proved"

    if not args.no_baseline:
        with ThreadPoolExecutor(parallel) as pool:
            runs = sorted({run_of(r) for r in rows if not proved(r)})
            baseline = dict(pool.map(base, range(len(runs)), runs))

    def one(row):
        if proved(row):
            return "proved", "run replaced by its proof in waivers.csv", 0
        if baseline and baseline[run_of(row)] != "survived":
            return "no baseline", f"{row['test']} unmutated: {baseline[run_of(row)]}", 0
        tree = args.work / row["id"] / "tree"
        copy_tree(tree)
        if apply(tree, row) is None:
            return "gone", "old text not found", 0
        verdict, detail, seconds = run_test(tree, row["test"], jobs, args.work / row["id"] / "make.log",
                                            row.get("args") or "")
        if verdict == "killed":
            shutil.rmtree(tree / "build", ignore_errors=True)
        return verdict, detail, seconds

    # Rows with a waiver start first, because a survivor also builds and runs in Verilator and
    # would otherwise end the run alone.
    results = []
    with ThreadPoolExecutor(parallel) as pool:
        futures = {row["id"]: pool.submit(one, row)
                   for row in sorted(rows, key=lambda r: r["id"] not in waivers)}
        for row in rows:
            verdict, detail, seconds = futures[row["id"]].result()
            results.append((verdict, detail))
            print(f"{row['id']} {verdict} {detail} ({seconds:.0f} s)", flush=True)

    # Summary
    passed = failed = skipped = 0
    summary = [("id", "unit", "test", "operator", "result", "detail")]
    for row, (verdict, detail) in zip(rows, results):
        if verdict == "survived" and row["id"] in waivers:
            verdict = f"survived, {waivers[row['id']]['kind']}"
            skipped += 1
        elif verdict == "proved":
            verdict = "proved equivalent, not run"
            skipped += 1
        elif verdict == "killed":
            passed += 1
        else:
            failed += 1
        summary.append((row["id"], row["unit"], row["test"], row["operator"], verdict, detail))
    with open(args.work / "results.csv", "w", newline="") as fh:
        csv.writer(fh, lineterminator="\n").writerows(summary)
    widths = [max(len(line[i]) for line in summary) for i in range(len(summary[0]))]
    print()
    for line in summary:
        print("  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())
    print()
    print(f"mutants: {passed} passed, {failed} failed" + (f", {skipped} skipped" if skipped else ""))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="One-line RTL mutants of dv/mutants/table.csv")
    sub = parser.add_subparsers(dest="command", required=True)
    draw = sub.add_parser("draw")
    draw.add_argument("--units", nargs="+", default=[])
    draw.add_argument("--rows", type=int, default=CLASS_ROWS, help="rows per class of the units")
    draw.add_argument("--new-since", metavar="REV",
                      help="draw only lines written since this commit (not moved), --rows more per class")
    for name in ("check", "prune", "run"):
        command = sub.add_parser(name)
        command.add_argument("--work", type=Path,
                             default=Path(os.environ.get("BUILD", ROOT / "build")) / "mutants")
        if name != "prune":
            command.add_argument("--units", nargs="+", default=[])
            command.add_argument("--ids", nargs="+", default=[])
    sub.choices["check"].add_argument("--no-build", action="store_true")
    sub.choices["prune"].set_defaults(no_build=False)
    sub.choices["run"].add_argument("--jobs", type=int, default=4)
    sub.choices["run"].add_argument("--no-baseline", action="store_true")
    args = parser.parse_args()
    if hasattr(args, "work"):
        args.work = args.work.resolve()
    commands = {"draw": cmd_draw, "check": cmd_check, "prune": lambda a: cmd_check(a, prune=True),
                "run": cmd_run}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
