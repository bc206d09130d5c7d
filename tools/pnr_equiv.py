#!/usr/bin/env python3

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

# Cells without function or pins, left out of the routed netlist before the proof
PHYSICAL_RE = re.compile(r"^[ \t]*(?:TAPCELL|FILLER|DECAP)\w*[ \t]+\S+[ \t]*\(([^;]*)\);[ \t]*\n", re.M)
PORT_RE = re.compile(r"^[ \t]*(input|output|inout)\b(?:[ \t]*\[[^\]]*\])?([^;]*);", re.M)
VERDICTS = {0: "proved", 1: "not equivalent", 2: "undecided", 3: "netlist refused",
            4: "job refused", 5: "checker failed"}
# Findings of gatesyn ref that name an x of the reference. The job keeps golden_x: free, so
# the netlist must agree whatever such an x holds, and the finding is only listed.
X_FINDINGS = ("x", "undriven", "full_case", "parallel_case")


def read_status(path):
    units = {}
    for number, line in enumerate(open(path), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        fields = {"unit": words[0]}
        # the layout's own verdict comes last and may hold spaces
        line, _, result = line.partition(" result=")
        fields["result"] = result.strip()
        for word in line.split()[1:]:
            if "=" not in word:
                sys.exit(f"pnr_equiv: {path}:{number}: cannot read '{word}'")
            key, value = word.split("=", 1)
            fields[key] = value
        for key in ("top", "netlist", "stages", "routed"):
            if key not in fields:
                sys.exit(f"pnr_equiv: {path}:{number}: no {key}= for unit {words[0]}")
        # a unit laid out again appends a new line, and the latest one counts
        units[words[0]] = fields
    return units


def run(command, log, cwd=None):
    with open(log, "w") as out:
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, cwd=cwd,
                              env=dict(os.environ, TMPDIR="/tmp")).returncode


def yaml_list(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def write_job(folder, top, libs, args):
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{top}'",
        f"verilog_design2_top: '{top}'",
        f"liberty_files: {yaml_list(libs)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: {yaml_list(args.clock)}",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
        "report_json: report.json",
        "log_file: eqcheck_full.log",
    ]
    open(os.path.join(folder, "job.yaml"), "w").write("\n".join(lines) + "\n")


def check(folder, eqcheck):
    """Runs the job of a folder; returns the exit code, seconds and the verdict line."""
    start = time.time()
    code = run([eqcheck, "--config", "job.yaml"], os.path.join(folder, "eqcheck.log"), folder)
    seconds = time.time() - start
    verdict = ""
    for line in open(os.path.join(folder, "eqcheck.log")):
        if "Verdict:" in line:
            verdict = line.split("Verdict:", 1)[1].strip()
    return code, seconds, verdict


def ports(text):
    return {name.strip(): kind for kind, names in PORT_RE.findall(text) for name in names.split(",")}


def candidate(routed, synthesized, target):
    """Writes the routed netlist without its physical cells, or returns why it can't be used."""
    text = open(routed).read()
    if any(pins.strip() for pins in PHYSICAL_RE.findall(text)):
        return "a physical cell has pins"
    before, after = ports(open(synthesized).read()), ports(text)
    if before != after:
        names = sorted(name for name in set(before) | set(after) if before.get(name) != after.get(name))
        return "ports differ from the synthesized netlist: " + ", ".join(
            f"{name} ({before.get(name, 'none')}, now {after.get(name, 'none')})" for name in names[:8])
    open(target, "w").write(PHYSICAL_RE.sub("", text))
    return None


def plant_change(source, target):
    """Copy of a netlist with the first AND2 cell turned into an OR2."""
    text = open(source).read()
    match = re.search(r"\bAND2x2_ASAP7_75t_R\b", text)
    if not match:
        return False
    open(target, "w").write(text[:match.start()] + "OR2x2_ASAP7_75t_R" + text[match.end():])
    return True


def main():
    parser = argparse.ArgumentParser(description="Equivalence of every routed unit of the layout status file")
    parser.add_argument("--status", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--files", required=True, help="RTL file list")
    parser.add_argument("--rtl-root", default=".",
                        help="folder from which the file list's paths count, the repository by default")
    parser.add_argument("--libs", required=True, nargs="+", help="cell and macro Liberty files")
    parser.add_argument("--macros", nargs="*", default=[], help="macro modules of the RTL")
    parser.add_argument("--clock", nargs="+", default=["clk_i"])
    parser.add_argument("--units", nargs="*", help="only these units")
    parser.add_argument("--budget", type=int, default=3600, help="seconds a proof may take")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--no-control", action="store_true")
    parser.add_argument("--gatesyn", default="gatesyn")
    parser.add_argument("--eqcheck", default="eqcheck")
    args = parser.parse_args()

    if not os.path.isfile(args.status):
        sys.exit(f"pnr_equiv: no layout status file {args.status}")
    units = read_status(args.status)
    if args.units:
        missing = sorted(set(args.units) - set(units))
        if missing:
            sys.exit(f"pnr_equiv: units not in {args.status}: {' '.join(missing)}")
        units = {name: units[name] for name in args.units}
    if not units:
        sys.exit(f"pnr_equiv: {args.status} names no routed unit")

    work = os.path.realpath(args.work)
    rtl_root = os.path.realpath(args.rtl_root)
    print(f"pnr_equiv: references from {args.files} in {rtl_root}", flush=True)
    results = []
    for name, unit in units.items():
        folder = os.path.join(work, name)
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(os.path.join(folder, "in"))
        missing = [what for key, what in (("routed", "routed netlist"), ("netlist", "synthesized netlist"))
                   if not os.path.isfile(unit[key])]
        missing += [] if os.path.isdir(unit["stages"]) else ["stages folder"]
        if missing:
            note = "no " + ", no ".join(missing)
            if unit["result"]:
                note += f" (layout: {unit['result'][:120]})"
            results.append((name, unit["top"], -1, 0.0, note, False))
            continue
        start = time.time()

        # REFERENCE
        command = [args.gatesyn, "ref", "--top", unit["top"], "-o", os.path.join(folder, "in/ref.v"),
                   "--findings", os.path.join(folder, "findings.txt")]
        for lib in args.libs:
            command += ["--lib", lib]
        for box in args.macros:
            command += ["--blackbox", box]
        command += ["-f", args.files]
        if run(command, os.path.join(folder, "ref.log"), rtl_root) != 0:
            results.append((name, unit["top"], -1, time.time() - start, "reference not written", False))
            continue
        kinds = {line.split()[0] for line in open(os.path.join(folder, "findings.txt")) if line.strip()}
        x_kinds = sorted(kinds & set(X_FINDINGS))
        if "stop" in kinds:
            results.append((name, unit["top"], -1, time.time() - start, "reference stopped", False))
            continue

        # CANDIDATE
        refused = candidate(unit["routed"], unit["netlist"], os.path.join(folder, "in/net.v"))
        if refused:
            results.append((name, unit["top"], -1, time.time() - start, "routed netlist not used: " + refused,
                            False))
            continue
        shutil.copytree(unit["stages"], os.path.join(folder, "in/stages"), symlinks=False)

        # PROOF
        write_job(folder, unit["top"], args.libs, args)
        code, seconds, verdict = check(folder, args.eqcheck)
        note = VERDICTS.get(code, f"exit {code}")
        if x_kinds:
            note += f" (reference findings: {', '.join(x_kinds)})"
        results.append((name, unit["top"], code, time.time() - start, note, code == 0))
        print(f"pnr_equiv: {name} ({unit['top']}): {note}, exit {code}, {seconds:.0f} s: {verdict}",
              flush=True)

    # PLANTED CHANGE
    # The smallest unit that was proved is checked again with one cell changed.
    control = None
    proved = [r for r in results if r[5]]
    if not args.no_control:
        if not proved:
            control = ("planted", "-", -1, 0.0, "no proved unit to plant a change in", False)
        else:
            name = min(proved, key=lambda r: os.path.getsize(os.path.join(work, r[0], "in/net.v")))[0]
            source = os.path.join(work, name)
            folder = os.path.join(work, "planted")
            shutil.rmtree(folder, ignore_errors=True)
            shutil.copytree(os.path.join(source, "in"), os.path.join(folder, "in"))
            shutil.copy(os.path.join(source, "job.yaml"), folder)
            if not plant_change(os.path.join(source, "in/net.v"), os.path.join(folder, "in/net.v")):
                control = ("planted", name, -1, 0.0, "no AND2 cell to change", False)
            else:
                code, seconds, verdict = check(folder, args.eqcheck)
                note = f"copy of {name} with one AND2 made an OR2: " + VERDICTS.get(code, f"exit {code}")
                control = ("planted", name, code, seconds, note, code == 1)
                print(f"pnr_equiv: planted change in {name}: exit {code}, {seconds:.0f} s", flush=True)

    # SUMMARY
    rows = results + ([control] if control else [])
    table = [f"{'unit':<14} {'top':<18} {'exit':>4} {'seconds':>8}  {'check':<6} result"]
    for name, top, code, seconds, note, passed in rows:
        table.append(f"{name:<14} {top:<18} {code if code >= 0 else '-':>4} {seconds:>8.0f}  "
                     f"{'pass' if passed else 'FAIL':<6} {note}")
    text = "\n".join(table) + "\n"
    open(os.path.join(work, "summary.txt"), "w").write(text)
    print(text, end="")
    failed = [row[0] for row in rows if not row[5]]
    if failed:
        print(f"pnr_equiv: FAILED: {' '.join(failed)}")
        return 1
    print(f"pnr_equiv: all {len(results)} routed units proved")
    return 0


if __name__ == "__main__":
    sys.exit(main())
