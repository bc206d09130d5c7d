#!/usr/bin/env python3

import argparse
import gzip
import re
import sys
from collections import Counter

KEYWORDS = {
    "wire", "input", "output", "inout", "reg", "logic", "assign", "supply0", "supply1",
    "tri", "wand", "wor", "parameter", "localparam", "defparam", "specify", "endspecify",
}


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt", errors="replace") as fh:
        return fh.read()


AREAS = {}


def liberty_cells(paths):
    """Return {cell: (kind, bits)} with kind flop, latch, macro or logic."""
    cells = {}
    for path in paths:
        text = read_text(path)
        parts = re.split(r"\bcell\s*\(\s*\"?([A-Za-z0-9_$]+)\"?\s*\)", text)
        for name, body in zip(parts[1::2], parts[2::2]):
            area = re.search(r"\barea\s*:\s*([0-9.eE+-]+)", body)
            AREAS[name] = float(area.group(1)) if area else 0.0
            memory = re.search(r"\bmemory\s*\(\s*\)\s*\{([^}]*)\}", body)
            if memory:
                addr = re.search(r"address_width\s*:\s*(\d+)", memory.group(1))
                word = re.search(r"word_width\s*:\s*(\d+)", memory.group(1))
                if not (addr and word):
                    raise ValueError(f"{path}: memory {name} without its width")
                cells[name] = ("macro", (1 << int(addr.group(1))) * int(word.group(1)))
            elif re.search(r"\bff\s*\(", body):
                cells[name] = ("flop", len(re.findall(r"\bff\s*\(", body)))
            elif re.search(r"\blatch\s*\(", body):
                cells[name] = ("latch", len(re.findall(r"\blatch\s*\(", body)))
            else:
                cells[name] = ("logic", 0)
    return cells


def netlist_modules(path):
    """Return {module: Counter(cell type)} of a structural Verilog netlist."""
    text = read_text(path)
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    text = re.sub(r"\(\*.*?\*\)", " ", text, flags=re.S)
    modules = {}
    for match in re.finditer(r"\bmodule\s+(\\\S+|\w+)(.*?)\bendmodule\b", text, flags=re.S):
        name, body = match.group(1), match.group(2)
        counts = Counter()
        # the first statement is the port list
        for stmt in body.split(";")[1:]:
            words = stmt.split()
            if not words or words[0] in KEYWORDS or words[0].startswith("`"):
                continue
            head = re.match(r"\s*(\\\S+|[A-Za-z_][\w$]*)\s*(#\s*\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$\[\]]*)\s*\(",
                            stmt, flags=re.S)
            if not head:
                raise ValueError(f"{path}: module {name}: cannot parse '{stmt.strip()[:80]}'")
            counts[head.group(1).lstrip("\\")] += 1
            INSTANCES.setdefault(name.lstrip("\\"), []).append(
                (head.group(1).lstrip("\\"), head.group(3).lstrip("\\")))
        modules[name.lstrip("\\")] = counts
    return modules


INSTANCES = {}


def unit_of(instance, depth):
    """Hierarchical prefix of a flat instance name; cells named by synthesis have none."""
    parts = instance.split(".")
    if len(parts) == 1:
        return "(logic without a hierarchical name)"
    name = parts[0]
    if depth > 1 and len(parts) > 2:
        name = ".".join(parts[:2])
    return name


def add_cell(row, cell, cells):
    """Add a library cell, or everything inside a kept module, to a table row."""
    if cell not in cells:
        for inner, _ in INSTANCES.get(cell, []):
            add_cell(row, inner, cells)
        return
    kind, bits = cells[cell]
    row[f"{kind} area"] += AREAS.get(cell, 0.0)
    if kind == "macro":
        row["macros"] += 1
        row["macro bits"] += bits
    elif kind in ("flop", "latch"):
        row["flop bits"] += bits


def unit_table(top, cells, deep):
    rows = {}
    for cell, instance in INSTANCES.get(top, []):
        unit = unit_of(instance, 2 if instance.split(".")[0] in deep else 1)
        if cell not in cells:
            unit = f"{instance} ({cell})"
        add_cell(rows.setdefault(unit, Counter()), cell, cells)
    print(f"{'Unit':<40}{'Flop bits':>10}{'Flop um2':>10}{'Macros':>8}{'Macro bits':>12}"
          f"{'Macro um2':>11}{'Logic um2':>11}")
    for unit in sorted(rows, key=lambda u: -sum(v for k, v in rows[u].items() if k.endswith("area"))):
        row = rows[unit]
        print(f"{unit:<40}{row['flop bits']:>10}{row['flop area'] + row['latch area']:>10.0f}"
              f"{row['macros']:>8}{row['macro bits']:>12}{row['macro area']:>11.0f}{row['logic area']:>11.0f}")
    print()


def count(top, modules, cells):
    totals = Counter()
    unknown = set()
    memo = {}

    def walk(module):
        if module in memo:
            return memo[module]
        result = Counter()
        for cell, n in modules[module].items():
            if cell in modules:
                for key, value in walk(cell).items():
                    result[key] += n * value
            elif cell in cells:
                kind, bits = cells[cell]
                if kind == "macro":
                    result[f"macro {cell}"] += n
                    result["macro bits"] += n * bits
                elif kind in ("flop", "latch"):
                    result[f"{kind} bits"] += n * bits
            else:
                unknown.add(cell)
        memo[module] = result
        return result

    totals.update(walk(top))
    return totals, unknown


def main():
    parser = argparse.ArgumentParser(description="Count the storage bits of a synthesized netlist against a limit.")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", nargs="+", required=True, help="Liberty files, plain or .gz")
    parser.add_argument("--limit", type=int, required=True, help="storage bits allowed")
    parser.add_argument("--units", nargs="*", default=None,
                        help="print flops, macros and named logic per unit; units named here are split one level deeper")
    args = parser.parse_args()

    try:
        cells = liberty_cells(args.lib)
        modules = netlist_modules(args.netlist)
    except (OSError, ValueError) as err:
        print(f"FAIL: {err}")
        return 1
    if args.top not in modules:
        print(f"FAIL: module {args.top} is not in {args.netlist}")
        return 1

    totals, unknown = count(args.top, modules, cells)
    if unknown:
        print("FAIL: cells found in no Liberty file: " + ", ".join(sorted(unknown)))
        return 1

    if args.units is not None:
        unit_table(args.top, cells, set(args.units))

    flops = totals["flop bits"]
    latches = totals["latch bits"]
    macro_bits = totals["macro bits"]
    total = flops + latches + macro_bits
    print(f"{'Storage':<28}{'Count':>10}{'Bits':>12}")
    print(f"{'flip-flops':<28}{flops:>10}{flops:>12}")
    print(f"{'latches':<28}{latches:>10}{latches:>12}")
    for key in sorted(k for k in totals if k.startswith("macro ") and k != "macro bits"):
        cell = key.split(" ", 1)[1]
        n = totals[key]
        print(f"{cell:<28}{n:>10}{n * cells[cell][1]:>12}")
    print(f"{'total':<28}{'':>10}{total:>12}")
    print(f"{'limit':<28}{'':>10}{args.limit:>12}")
    if total == 0:
        print("FAIL: no storage found, the netlist was not read as expected")
        return 1
    if total > args.limit:
        print(f"FAIL: storage {total} bits is over the limit of {args.limit}")
        return 1
    print(f"PASS: storage {total} bits, {args.limit - total} under the limit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
