#!/usr/bin/env python3

import argparse
import csv
import json
import re
import sys
from collections import defaultdict

BRANCH_LINE_KINDS = {"case", "elsif", "if", "else"}
LINE_KINDS = BRANCH_LINE_KINDS | {"block"}
BRANCH_KINDS = {"if", "else", "cond_then", "cond_else"}
KINDS = {"line", "branch", "all"} | LINE_KINDS | BRANCH_KINDS
COVER_RE = re.compile(r"`DGN_COVER\s*\(\s*([A-Za-z_][A-Za-z0-9_]*)")


class ParseError(Exception):
    pass


def fail(msg):
    print(f"ERROR: {msg}", file=sys.stderr)
    sys.exit(2)


def parse_span(text, first):
    """Return the set of lines in a span such as '40-44,51,65-69'."""
    if not text:
        return {first}
    lines = set()
    for part in text.split(","):
        m = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not m:
            raise ParseError(f"bad span {text!r}")
        lo = int(m.group(1))
        hi = int(m.group(2) or lo)
        if hi < lo:
            raise ParseError(f"bad span {text!r}")
        lines.update(range(lo, hi + 1))
    return lines


def read_dat(path):
    """Return the points, each summed over instances and testbenches."""
    points = {}
    line_re = re.compile(r"^C '(.*)' (\d+)$")
    try:
        fh = open(path, encoding="utf-8", errors="strict")
    except OSError as exc:
        fail(f"cannot read {path}: {exc}")
    with fh:
        for num, raw in enumerate(fh, 1):
            raw = raw.rstrip("\n")
            if not raw or raw.startswith("#"):
                continue
            m = line_re.match(raw)
            if not m:
                raise ParseError(f"{path}:{num}: unparsed line")
            fields = {}
            for item in m.group(1).split("\x01"):
                if not item:
                    continue
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise ParseError(f"{path}:{num}: field without value: {item!r}")
                fields[key] = value
            for key in ("f", "l", "t", "o"):
                if key not in fields:
                    raise ParseError(f"{path}:{num}: point without {key!r}")
            if not fields["l"].isdigit():
                raise ParseError(f"{path}:{num}: bad line number {fields['l']!r}")
            ident = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"])
            point = points.get(ident)
            if point is None:
                point = {
                    "file": fields["f"],
                    "line": int(fields["l"]),
                    "col": fields.get("n", ""),
                    "type": fields["t"],
                    "kind": fields["o"],
                    "span": set(),
                    "count": 0,
                }
                points[ident] = point
            point["span"] |= parse_span(fields.get("S", ""), int(fields["l"]))
            point["count"] += int(m.group(2))
    if not points:
        raise ParseError(f"{path}: no coverage points")
    return list(points.values())


def is_rtl(path):
    return path.startswith("rtl/") and not path.startswith("rtl/macros/")


def read_filelist(path):
    files = []
    with open(path, encoding="utf-8") as fh:
        for raw in fh:
            item = raw.split("//")[0].strip()
            if not item or item.startswith("+") or item.startswith("-"):
                continue
            if is_rtl(item):
                files.append(item)
    return files


def read_exclusions(path, root):
    """Rows of file, lines, kind, text, reason; the text must stand on the first line."""
    rows = []
    try:
        fh = open(path, encoding="utf-8", newline="")
    except OSError as exc:
        fail(f"cannot read {path}: {exc}")
    with fh:
        body = [row for row in fh if row.strip() and not row.lstrip().startswith("#")]
    reader = csv.DictReader(body)
    want = ["file", "lines", "kind", "text", "reason"]
    if reader.fieldnames != want:
        raise ParseError(f"{path}: header must be {','.join(want)}")
    for num, row in enumerate(reader, 2):
        if None in row or any(row[k] is None for k in want):
            raise ParseError(f"{path}: row {num}: wrong number of fields")
        m = re.fullmatch(r"(\d+)(?:-(\d+))?", row["lines"].strip())
        if not m:
            raise ParseError(f"{path}: row {num}: bad lines {row['lines']!r}")
        lo, hi = int(m.group(1)), int(m.group(2) or m.group(1))
        kind = row["kind"].strip()
        if kind not in KINDS:
            raise ParseError(f"{path}: row {num}: kind must be one of {sorted(KINDS)}")
        if len(row["reason"].strip()) < 20:
            raise ParseError(f"{path}: row {num}: the reason is missing or too short")
        src = f"{root}/{row['file']}"
        try:
            with open(src, encoding="utf-8") as sf:
                text = sf.read().split("\n")
        except OSError as exc:
            raise ParseError(f"{path}: row {num}: {exc}") from exc
        if hi > len(text) or lo < 1 or hi < lo:
            raise ParseError(f"{path}: row {num}: lines {lo}-{hi} outside {row['file']}")
        if row["text"].strip() not in text[lo - 1]:
            raise ParseError(
                f"{path}: row {num}: {row['text'].strip()!r} is not on {row['file']}:{lo}; "
                "the exclusion is stale")
        rows.append({"file": row["file"], "lo": lo, "hi": hi, "kind": kind,
                     "reason": row["reason"].strip(), "used": 0})
    return rows


def classify(point):
    if point["type"] == "branch":
        return "branch"
    if point["type"] == "line":
        return "line"
    if point["type"] == "user":
        return "cover"
    return None


def excluded(point, exclusions):
    for ex in exclusions:
        if ex["file"] != point["file"] or not ex["lo"] <= point["line"] <= ex["hi"]:
            continue
        if ex["kind"] in ("all", point["type"], point["kind"]):
            ex["used"] += 1
            return True
    return False


def figures(points):
    """Per file: lines hit and total, branches hit and total, and the holes."""
    line_min = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    holes = defaultdict(list)
    for p in points:
        if p["type"] == "line":
            for ln in p["span"]:
                prev = line_min[p["file"]].get(ln)
                line_min[p["file"]][ln] = p["count"] if prev is None else min(prev, p["count"])
        if p["type"] == "branch" or (p["type"] == "line" and p["kind"] in BRANCH_LINE_KINDS):
            branches[p["file"]][1] += 1
            if p["count"] > 0:
                branches[p["file"]][0] += 1
        if p["count"] == 0:
            holes[p["file"]].append(p)
    out = {}
    for f in set(line_min) | set(branches):
        lines = line_min.get(f, {})
        out[f] = {
            "lines_hit": sum(1 for c in lines.values() if c > 0),
            "lines": len(lines),
            "branches_hit": branches[f][0],
            "branches": branches[f][1],
            "holes": sorted(holes[f], key=lambda p: (p["line"], p["col"])),
        }
    return out


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def fmt(hit, total):
    if not total:
        return "-"
    return f"{hit}/{total} {pct(hit, total):5.1f}%"


def total_of(fig):
    t = {"lines_hit": 0, "lines": 0, "branches_hit": 0, "branches": 0}
    for v in fig.values():
        for k in t:
            t[k] += v[k]
    return t


def main():
    ap = argparse.ArgumentParser(
        description="Line, branch and cover-point figures of the RTL from merged Verilator "
                    "coverage; see dv/coverage/README.rst.")
    ap.add_argument("--dat", help="merged coverage file")
    ap.add_argument("--check-exclusions", action="store_true",
                    help="only check that every exclusion row names the text on its line")
    ap.add_argument("--exclusions", required=True, help="CSV of exclusions with reasons")
    ap.add_argument("--filelist", default="rtl/dgn_top.f", help="RTL file list")
    ap.add_argument("--root", default=".", help="repository root")
    ap.add_argument("--min", type=float, default=90.0, help="threshold in percent")
    ap.add_argument("--json", help="write the figures here too")
    ap.add_argument("--holes", type=int, default=0,
                    help="list up to this many unhit points per file")
    args = ap.parse_args()

    if args.check_exclusions:
        try:
            rows = read_exclusions(args.exclusions, args.root)
        except (ParseError, OSError) as exc:
            fail(str(exc))
        print(f"{args.exclusions}: {len(rows)} rows, each names the text on its line")
        return
    if not args.dat:
        fail("--dat is required unless --check-exclusions is given")

    try:
        points = read_dat(args.dat)
        exclusions = read_exclusions(args.exclusions, args.root)
        rtl_files = read_filelist(f"{args.root}/{args.filelist}")
    except ParseError as exc:
        fail(str(exc))
    except OSError as exc:
        fail(str(exc))

    known = {"line", "branch", "user", "toggle", "expr", "fsm_state", "fsm_arc"}
    unknown = {p["type"] for p in points} - known
    if unknown:
        fail(f"unknown point types {sorted(unknown)}")
    for p in points:
        if p["file"] not in set(rtl_files):
            continue
        if (p["type"] == "line" and p["kind"] not in LINE_KINDS) or \
                (p["type"] == "branch" and p["kind"] not in BRANCH_KINDS):
            fail(f"{p['file']}:{p['line']}: unknown {p['type']} point {p['kind']!r}")

    rtl_set = set(rtl_files)
    rtl = [p for p in points if p["file"] in rtl_set and classify(p) in ("line", "branch")]
    covers = [p for p in points if p["file"] in rtl_set and classify(p) == "cover"]
    if not rtl:
        fail(f"{args.dat} holds no line or branch point of the files in {args.filelist}")
    kept = [p for p in rtl if not excluded(p, exclusions)]
    stale = [ex for ex in exclusions if ex["used"] == 0]
    if stale:
        for ex in stale:
            print(f"ERROR: exclusion {ex['file']}:{ex['lo']}-{ex['hi']} ({ex['kind']}) "
                  "matches no point", file=sys.stderr)
        sys.exit(2)

    before = figures(rtl)
    after = figures(kept)
    files = sorted(set(rtl_files) | set(before))
    missing = [f for f in rtl_files if f not in before]

    print(f"Coverage of {len(files)} RTL files from {args.dat}")
    print(f"Exclusions: {len(exclusions)} rows, {len(rtl) - len(kept)} points excluded")
    print()
    cols = ("lines before", "lines after", "branches before", "branches after")
    hdr = f"{'file':34}" + "".join(f" {c:>17}" for c in cols)

    def row(name, b, a):
        cells = (fmt(b["lines_hit"], b["lines"]), fmt(a["lines_hit"], a["lines"]),
                 fmt(b["branches_hit"], b["branches"]), fmt(a["branches_hit"], a["branches"]))
        return f"{name:34}" + "".join(f" {c:>17}" for c in cells)

    empty = {"lines_hit": 0, "lines": 0, "branches_hit": 0, "branches": 0}
    print(hdr)
    print("-" * len(hdr))
    for f in files:
        if f not in before:
            print(f"{f:34} {'no points':>17}")
            continue
        print(row(f, before[f], after.get(f, empty)))
    tb, ta = total_of(before), total_of(after)
    print("-" * len(hdr))
    print(row("total", tb, ta))
    print()

    def file_pct(f):
        a = after[f]
        return pct(a["lines_hit"] + a["branches_hit"], a["lines"] + a["branches"])

    ranked = sorted((f for f in after if after[f]["lines"] + after[f]["branches"]),
                    key=lambda f: (file_pct(f), f))
    lowest = [f for f in ranked if file_pct(f) < 100.0][:5]
    print(f"Lowest after exclusions, lines and branches together ({len(lowest)} files below 100%):")
    for f in lowest:
        a = after[f]
        print(f"  {f:34} {file_pct(f):5.1f}%  unhit: {a['lines'] - a['lines_hit']} lines, "
              f"{a['branches'] - a['branches_hit']} branches")
    print()

    if args.holes:
        print(f"Unhit points after exclusions (first {args.holes} per file):")
        for f in ranked:
            for p in after[f]["holes"][:args.holes]:
                span = sorted(p["span"])
                where = f"{span[0]}-{span[-1]}" if len(span) > 1 else f"{p['line']}"
                print(f"  {f}:{p['line']} {p['type']} {p['kind']} (lines {where})")
        print()

    # Cover points: every DGN_COVER in the RTL, hit or not
    declared = []
    for f in rtl_files:
        with open(f"{args.root}/{f}", encoding="utf-8") as fh:
            text = fh.read()
        for m in COVER_RE.finditer(text):
            declared.append((f, text.count("\n", 0, m.start()) + 1, m.group(1)))
    counts = {}
    for p in covers:
        counts[(p["file"], p["kind"])] = counts.get((p["file"], p["kind"]), 0) + p["count"]
    unmeasured = [(f, n, name) for f, n, name in declared if (f, name) not in counts]
    unhit = [(f, n, name) for f, n, name in declared if counts.get((f, name), 0) == 0]
    print(f"Cover points: {len(declared) - len(unhit)} of {len(declared)} hit")
    for f, n, name in declared:
        c = counts.get((f, name))
        state = "not measured" if c is None else ("hit" if c else "NOT HIT")
        print(f"  {f}:{n} {name:28} {state:12} {c if c is not None else ''}")
    print()

    line_ok = ta["lines"] > 0 and pct(ta["lines_hit"], ta["lines"]) >= args.min
    branch_ok = ta["branches"] > 0 and pct(ta["branches_hit"], ta["branches"]) >= args.min
    verdict = []
    verdict.append(f"lines {pct(ta['lines_hit'], ta['lines']):.1f}% "
                   f"{'reaches' if line_ok else 'is below'} {args.min:g}%")
    verdict.append(f"branches {pct(ta['branches_hit'], ta['branches']):.1f}% "
                   f"{'reaches' if branch_ok else 'is below'} {args.min:g}%")
    verdict.append(f"{len(unhit)} cover points not hit, {len(unmeasured)} not measured")
    if missing:
        verdict.append(f"no code points in {' '.join(missing)}")

    if args.json:
        with open(args.json, "w", encoding="utf-8") as fh:
            json.dump({
                "before": {f: {k: v for k, v in before[f].items() if k != "holes"} for f in before},
                "after": {f: {k: v for k, v in after[f].items() if k != "holes"} for f in after},
                "total_before": tb, "total_after": ta,
                "covers": [{"file": f, "line": n, "name": name, "count": counts.get((f, name))}
                           for f, n, name in declared],
                "min": args.min,
            }, fh, indent=1)

    ok = line_ok and branch_ok and not unhit and not unmeasured
    print(("PASS: " if ok else "FAIL: ") + "; ".join(verdict))
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
