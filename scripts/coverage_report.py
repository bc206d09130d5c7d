#!/usr/bin/env python3
import argparse
import csv
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

FILELIST = "rtl/dgn_top.f"
# Testbench files whose DGN_COVER points count with the RTL's
TB_COVER_FILES = ["dv/tb/tb_top.sv", "dv/tb/tb_tests_pp.svh"]
BRANCH_LINE_KINDS = {"case", "elsif", "if", "else"}
POINT_KINDS = {"line": BRANCH_LINE_KINDS | {"block"}, "branch": {"if", "else", "cond_then", "cond_else"}}
OTHER_TYPES = {"user", "toggle", "expr", "fsm_state", "fsm_arc"}
EXCLUSION_KINDS = {"line", "branch", "all"} | POINT_KINDS["line"] | POINT_KINDS["branch"]
RANGE = re.compile(r"(\d+)(?:-(\d+))?")


def fail(message):
    print(f"ERROR: {message}", file=sys.stderr)
    sys.exit(2)


# INPUTS
def read_dat(path):
    """Points summed over instances and testbenches, keyed by file, line, column, type and kind."""
    points = {}
    with open(path, encoding="utf-8") as fh:
        for number, raw in enumerate(fh, 1):
            raw = raw.rstrip("\n")
            if not raw or raw.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", raw)
            items = [item.partition("\x02") for item in match.group(1).split("\x01") if item] if match else []
            fields = {key: value for key, sep, value in items if sep}
            if not match or len(fields) != len(items) or not {"f", "l", "t", "o"} <= set(fields) \
                    or not fields["l"].isdigit():
                fail(f"{path}:{number}: unparsed line")
            line = int(fields["l"])
            point = points.setdefault((fields["f"], line, fields.get("n", ""), fields["t"], fields["o"]), {
                "file": fields["f"], "line": line, "col": fields.get("n", ""), "type": fields["t"],
                "kind": fields["o"], "span": set(), "count": 0})
            for part in fields.get("S", str(line)).split(","):
                span = RANGE.fullmatch(part)
                if not span or int(span.group(2) or span.group(1)) < int(span.group(1)):
                    fail(f"{path}:{number}: bad span {fields['S']!r}")
                point["span"].update(range(int(span.group(1)), int(span.group(2) or span.group(1)) + 1))
            point["count"] += int(match.group(2))
    if not points:
        fail(f"{path}: no coverage points")
    return list(points.values())


def read_exclusions(path):
    """Rows of file, lines, kind, text and reason. The text must stand on the first line."""
    with open(path, encoding="utf-8", newline="") as fh:
        reader = csv.DictReader(row for row in fh if row.strip() and not row.lstrip().startswith("#"))
        rows = list(reader)
    if reader.fieldnames != ["file", "lines", "kind", "text", "reason"]:
        fail(f"{path}: header must be file,lines,kind,text,reason")
    exclusions = []
    for number, row in enumerate(rows, 2):
        where = f"{path}: row {number}"
        if None in row or None in row.values():
            fail(f"{where}: wrong number of fields")
        span = RANGE.fullmatch(row["lines"].strip())
        if not span:
            fail(f"{where}: bad lines {row['lines']!r}")
        low, high = int(span.group(1)), int(span.group(2) or span.group(1))
        if row["kind"].strip() not in EXCLUSION_KINDS:
            fail(f"{where}: kind must be one of {sorted(EXCLUSION_KINDS)}")
        if len(row["reason"].strip()) < 20:
            fail(f"{where}: the reason is missing or too short")
        try:
            with open(row["file"], encoding="utf-8") as source:
                text = source.read().split("\n")
        except OSError as error:
            fail(f"{where}: {error}")
        if low < 1 or high < low or high > len(text):
            fail(f"{where}: lines {low}-{high} outside {row['file']}")
        if row["text"].strip() not in text[low - 1]:
            fail(f"{where}: {row['text'].strip()!r} is not on {row['file']}:{low}; the exclusion is stale")
        exclusions.append({"file": row["file"], "lo": low, "hi": high, "kind": row["kind"].strip(), "used": 0})
    return exclusions


def excluded(point, exclusions):
    for row in exclusions:
        if row["file"] == point["file"] and row["lo"] <= point["line"] <= row["hi"] \
                and row["kind"] in ("all", point["type"], point["kind"]):
            row["used"] += 1
            return True
    return False


# FIGURES
def figures(points):
    """Per file: lines hit and total, branches hit and total, and the unhit points."""
    line_counts = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    holes = defaultdict(list)
    for p in points:
        if p["type"] == "line":
            for line in p["span"]:
                line_counts[p["file"]][line] = min(line_counts[p["file"]].get(line, p["count"]), p["count"])
        if p["type"] == "branch" or p["kind"] in BRANCH_LINE_KINDS:
            branches[p["file"]][0] += p["count"] > 0
            branches[p["file"]][1] += 1
        if p["count"] == 0:
            holes[p["file"]].append(p)
    return {f: {"lines_hit": sum(1 for c in line_counts[f].values() if c > 0),
                "lines": len(line_counts[f]),
                "branches_hit": branches[f][0],
                "branches": branches[f][1],
                "holes": sorted(holes[f], key=lambda p: (p["line"], p["col"]))}
            for f in set(line_counts) | set(branches)}


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(hit, total):
    return f"{hit}/{total} {pct(hit, total):5.1f}%" if total else "-"


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point figures of the RTL "
                                     "from merged Verilator coverage.")
    parser.add_argument("--dat")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--check-exclusions", action="store_true")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--json")
    parser.add_argument("--holes", type=int, default=0)
    args = parser.parse_args()

    try:
        exclusions = read_exclusions(args.exclusions)
        if args.check_exclusions:
            print(f"{args.exclusions}: {len(exclusions)} rows, each names the text on its line")
            return 0
        if not args.dat:
            fail("--dat is required unless --check-exclusions is given")
        points = read_dat(args.dat)
        with open(FILELIST, encoding="utf-8") as fh:
            rtl_files = [item for item in (line.split("//")[0].strip() for line in fh)
                         if item.startswith("rtl/") and not item.startswith("rtl/macros/")]
        sources = {f: Path(f).read_text(encoding="utf-8") for f in rtl_files}
        cover_sources = dict(sources, **{f: Path(f).read_text(encoding="utf-8") for f in TB_COVER_FILES})
    except (OSError, UnicodeDecodeError) as error:
        fail(str(error))

    # Point types and kinds
    unknown = {p["type"] for p in points} - set(POINT_KINDS) - OTHER_TYPES
    if unknown:
        fail(f"unknown point types {sorted(unknown)}")
    rtl = [p for p in points if p["file"] in sources and p["type"] in POINT_KINDS]
    for p in rtl:
        if p["kind"] not in POINT_KINDS[p["type"]]:
            fail(f"{p['file']}:{p['line']}: unknown {p['type']} point {p['kind']!r}")
    if not rtl:
        fail(f"{args.dat} holds no line or branch point of the files in {FILELIST}")
    kept = [p for p in rtl if not excluded(p, exclusions)]
    stale = [row for row in exclusions if not row["used"]]
    for row in stale:
        print(f"ERROR: exclusion {row['file']}:{row['lo']}-{row['hi']} ({row['kind']}) matches no point",
              file=sys.stderr)
    if stale:
        sys.exit(2)

    # Table before and after the exclusions
    before = figures(rtl)
    after = figures(kept)
    keys = ("lines_hit", "lines", "branches_hit", "branches")
    empty = dict.fromkeys(keys, 0)
    total_before = {k: sum(v[k] for v in before.values()) for k in keys}
    total_after = {k: sum(v[k] for v in after.values()) for k in keys}

    def row(name, b, a):
        cells = (cell(b["lines_hit"], b["lines"]), cell(a["lines_hit"], a["lines"]),
                 cell(b["branches_hit"], b["branches"]), cell(a["branches_hit"], a["branches"]))
        return f"{name:34}" + "".join(f" {c:>17}" for c in cells)

    files = sorted(set(rtl_files) | set(before))
    print(f"Coverage of {len(files)} RTL files from {args.dat}")
    print(f"Exclusions: {len(exclusions)} rows, {len(rtl) - len(kept)} points excluded")
    print()
    header = f"{'file':34}" + "".join(f" {c:>17}" for c in (
        "lines before", "lines after", "branches before", "branches after"))
    print(header)
    print("-" * len(header))
    for f in files:
        print(row(f, before[f], after.get(f, empty)) if f in before else f"{f:34} {'no points':>17}")
    print("-" * len(header))
    print(row("total", total_before, total_after))
    print()

    # Lowest files and holes
    def file_pct(f):
        return pct(after[f]["lines_hit"] + after[f]["branches_hit"], after[f]["lines"] + after[f]["branches"])

    ranked = sorted((f for f in after if after[f]["lines"] + after[f]["branches"]),
                    key=lambda f: (file_pct(f), f))
    lowest = [f for f in ranked if file_pct(f) < 100.0][:5]
    print(f"Lowest after exclusions, lines and branches together ({len(lowest)} files below 100%):")
    for f in lowest:
        print(f"  {f:34} {file_pct(f):5.1f}%  unhit: {after[f]['lines'] - after[f]['lines_hit']} lines, "
              f"{after[f]['branches'] - after[f]['branches_hit']} branches")
    print()
    if args.holes:
        print(f"Unhit points after exclusions (first {args.holes} per file):")
        for f in ranked:
            for p in after[f]["holes"][:args.holes]:
                span = sorted(p["span"])
                where = f"{span[0]}-{span[-1]}" if len(span) > 1 else f"{p['line']}"
                print(f"  {f}:{p['line']} {p['type']} {p['kind']} (lines {where})")
        print()

    # Cover points, every DGN_COVER in the RTL and the top-level testbench
    declared = [(f, text.count("\n", 0, m.start()) + 1, m.group(1)) for f, text in cover_sources.items()
                for m in re.finditer(r"`DGN_COVER\s*\(\s*([A-Za-z_]\w*)", text)]
    counts = defaultdict(int)
    for p in points:
        if p["file"] in cover_sources and p["type"] == "user":
            counts[(p["file"], p["kind"])] += p["count"]
    unmeasured = [d for d in declared if (d[0], d[2]) not in counts]
    unhit = [d for d in declared if not counts.get((d[0], d[2]))]
    print(f"Cover points: {len(declared) - len(unhit)} of {len(declared)} hit")
    for f, n, name in declared:
        count = counts.get((f, name))
        state = "not measured" if count is None else ("hit" if count else "NOT HIT")
        print(f"  {f}:{n} {name:28} {state:12} {'' if count is None else count}")
    print()

    if args.json:
        with open(args.json, "w", encoding="utf-8") as fh:
            json.dump({
                "before": {f: {k: v[k] for k in keys} for f, v in before.items()},
                "after": {f: {k: v[k] for k in keys} for f, v in after.items()},
                "total_before": total_before, "total_after": total_after,
                "covers": [{"file": f, "line": n, "name": name, "count": counts.get((f, name))}
                           for f, n, name in declared],
                "min": args.min,
            }, fh, indent=1)

    # Verdict
    ok = not unhit
    verdict = []
    for name, hit, total in (("lines", "lines_hit", "lines"), ("branches", "branches_hit", "branches")):
        value = pct(total_after[hit], total_after[total])
        reached = total_after[total] > 0 and value >= args.min
        ok = ok and reached
        verdict.append(f"{name} {value:.1f}% {'reaches' if reached else 'is below'} {args.min:g}%")
    verdict.append(f"{len(unhit)} cover points not hit, {len(unmeasured)} not measured")
    missing = [f for f in rtl_files if f not in before]
    if missing:
        verdict.append(f"no code points in {' '.join(missing)}")
    print(("PASS: " if ok else "FAIL: ") + "; ".join(verdict))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
