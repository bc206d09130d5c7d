#!/usr/bin/env python3
"""Table of the layout units from their report files, with the verdict of each unit.

Exits 1 if a report or section is missing, a line cannot be read, or a unit misses a
criterion: every net routed, no router DRC violation, and no negative setup or hold slack at
either corner (WC and BC).
"""

import argparse
import re
import sys
from pathlib import Path

HEADER_RE = re.compile(r"^(max_delay/setup|min_delay/hold|recovery/removal|removal|recovery)\b.*group\s+\S+$|"
                       r"^Required\s+Actual$|^Endpoint\s+Delay\s+Delay\s+Slack$|^-+$|^No paths found\.$")
END_RE = re.compile(r"^\S.*\s(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+\((MET|VIOLATED)\)$")
AREA_RE = re.compile(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$")
PHYSICAL_ONLY = {"CORE_WELLTAP", "CORE_SPACER", "CORE_ANTENNACELL", "ENDCAP", "ENDCAP_PRE", "ENDCAP_POST"}


class ReportError(Exception):
    pass


def read_sections(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            sections[name] = []
        elif name is not None:
            sections[name].append(line.rstrip())
        elif line.strip():
            raise ReportError(f"{path}: line before the first section: {line}")
    if "end" not in sections:
        raise ReportError(f"{path}: no end section, the report was cut off")
    return sections


def section(sections, name, path):
    if name not in sections:
        raise ReportError(f"{path}: no section '{name}'")
    return sections[name]


def slacks(lines, path, name, allow_empty):
    values = []
    for line in lines:
        text = line.strip()
        if not text or HEADER_RE.match(text):
            continue
        match = END_RE.match(text)
        if not match:
            raise ReportError(f"{path}: section '{name}': cannot read: {text}")
        values.append(float(match.group(3)))
    if not values and not allow_empty:
        raise ReportError(f"{path}: section '{name}' holds no timed endpoint")
    return values


def key_values(lines, path, name):
    values = {}
    for line in lines:
        text = line.strip()
        if not text:
            continue
        fields = text.split()
        if len(fields) != 2 or not re.fullmatch(r"-?\d+(\.\d+)?", fields[1]):
            raise ReportError(f"{path}: section '{name}': cannot read: {text}")
        values[fields[0]] = float(fields[1])
    return values


def seconds(path, key):
    if not path.is_file():
        raise ReportError(f"missing run time {path}")
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[0] == key and fields[1].isdigit():
            return int(fields[1])
        raise ReportError(f"{path}: cannot read: {line}")
    raise ReportError(f"{path}: no {key}")


def drc_count(path):
    if not path.is_file():
        raise ReportError(f"missing router DRC report {path}")
    count = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line.startswith(("\t", " ", "srcs:", "bbox", "comment")):
            raise ReportError(f"{path}: cannot read: {line}")
    return count


def unit_row(build, unit):
    flow = build / unit / "flow"
    reports = flow / "reports" / "asap7" / unit / "base"
    rpt = reports / "6_unit.rpt"
    drc = reports / "5_route_drc.rpt"
    if not rpt.is_file() and drc.is_file():
        raise ReportError(f"missing report {rpt}; the route left {drc_count(drc)} DRC violations")
    sections = read_sections(rpt)

    types = key_values(section(sections, "cells by type", rpt), rpt, "cells by type")
    cells = sum(int(count) for kind, count in types.items() if kind.startswith("CORE") and kind not in PHYSICAL_ONLY)
    macros = int(types.get("BLOCK", 0))
    core = key_values(section(sections, "core area", rpt)[:1], rpt, "core area")
    if "core_um2" not in core:
        raise ReportError(f"{rpt}: no core_um2")
    area_lines = [line for line in section(sections, "core area", rpt)[1:] if line.strip()]
    if len(area_lines) != 1 or not AREA_RE.match(area_lines[0]):
        raise ReportError(f"{rpt}: section 'core area': cannot read: {area_lines}")
    design_area, utilization = (float(x) for x in AREA_RE.match(area_lines[0]).groups())

    setup = slacks(section(sections, "setup WC worst", rpt), rpt, "setup WC worst", False)
    violators = slacks(section(sections, "setup WC violators", rpt), rpt, "setup WC violators", True)
    hold = slacks(section(sections, "hold BC worst", rpt), rpt, "hold BC worst", False)
    setup_bc = slacks(section(sections, "setup BC worst", rpt), rpt, "setup BC worst", False)
    hold_wc = slacks(section(sections, "hold WC worst", rpt), rpt, "hold WC worst", False)
    reference = key_values(section(sections, "clock reference", rpt), rpt, "clock reference")
    for key in ("reference_wc_ps", "reference_bc_ps", "clock_min_bc_ps", "clock_max_wc_ps"):
        if key not in reference:
            raise ReportError(f"{rpt}: no {key}")
    wiring = key_values(section(sections, "wiring", rpt), rpt, "wiring")
    for key in ("wiring_faults", "unrouted_nets"):
        if key not in wiring:
            raise ReportError(f"{rpt}: no {key}")

    return {
        "unit": unit,
        "cells": cells,
        "macros": macros,
        "core": core["core_um2"],
        "area": design_area,
        "util": utilization,
        "wns": min(setup),
        "tns": sum(slack for slack in violators if slack < 0),
        "hold": min(hold),
        "wns_bc": min(setup_bc),
        "hold_wc": min(hold_wc),
        "drc": drc_count(drc),
        "reference": (reference["reference_wc_ps"], reference["reference_bc_ps"]),
        "clock": (reference["clock_min_bc_ps"], reference["clock_max_wc_ps"]),
        "unrouted": int(wiring["unrouted_nets"]),
        "opens": int(wiring["wiring_faults"]),
        "seconds": seconds(build / unit / "syn" / "time.txt", "synthesis_s")
        + seconds(flow / "time.txt", "layout_s"),
    }


def misses(row):
    found = []
    if row["wns"] < 0:
        found.append(f"setup WNS {row['wns']:.1f} ps at WC")
    if row["hold"] < 0:
        found.append(f"hold {row['hold']:.1f} ps at BC")
    if row["wns_bc"] < 0:
        found.append(f"setup WNS {row['wns_bc']:.1f} ps at BC")
    if row["hold_wc"] < 0:
        found.append(f"hold {row['hold_wc']:.1f} ps at WC")
    if row["drc"]:
        found.append(f"{row['drc']} router DRC violations")
    if row["unrouted"] or row["opens"]:
        found.append(f"{row['unrouted']} unrouted nets, {row['opens']} wiring faults")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, type=Path, help="folder of the units")
    parser.add_argument("--units", required=True, help="unit names, separated by blanks")
    parser.add_argument("--verdict", action="store_true", help="print only PASS or the misses")
    args = parser.parse_args()

    rows = []
    errors = []
    for unit in args.units.split():
        try:
            rows.append(unit_row(args.build, unit))
        except ReportError as error:
            errors.append(f"{unit}: {error}")

    if args.verdict:
        if errors:
            print("FAIL " + "; ".join(errors))
            return 1
        found = [miss for row in rows for miss in misses(row)]
        print("FAIL " + "; ".join(found) if found else "PASS")
        return 1 if found else 0

    print("| Unit | Cells | Macros | Core um2 | Cell area um2 | Util % | WNS WC ps | TNS WC ps "
          "| Hold BC ps | WNS BC ps | Hold WC ps | Reference WC/BC ps | Clock BC-WC ps | DRC | Unrouted | Opens | Time s | Result |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|")
    failed = bool(errors)
    for row in rows:
        found = misses(row)
        failed |= bool(found)
        print(f"| {row['unit']} | {row['cells']:,} | {row['macros']} | {row['core']:,.0f} | {row['area']:,.0f} "
              f"| {row['util']:.0f} | {row['wns']:.1f} | {row['tns']:.1f} | {row['hold']:.1f} "
              f"| {row['wns_bc']:.1f} | {row['hold_wc']:.1f} "
              f"| {row['reference'][0]:.0f}/{row['reference'][1]:.0f} | {row['clock'][0]:.0f}-{row['clock'][1]:.0f} "
              f"| {row['drc']} "
              f"| {row['unrouted']} | {row['opens']} | {row['seconds']} | {'miss' if found else 'met'} |")
    if rows:
        total_cells = sum(row["cells"] for row in rows)
        total_area = sum(row["area"] for row in rows)
        total_seconds = sum(row["seconds"] for row in rows)
        print(f"\nTotal: {total_cells:,} cells, {total_area:,.0f} um2 of cells and macros, {total_seconds} s")
    for error in errors:
        print(f"ERROR {error}", file=sys.stderr)
    for row in rows:
        for miss in misses(row):
            print(f"MISS {row['unit']}: {miss}", file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
