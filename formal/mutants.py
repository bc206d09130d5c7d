#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

# name, sby file, task, RTL file, text to replace, replacement, formal label, SVA label. A change
# in two places gives both texts as tuples.
MUTANTS = [
    ("bs_window", "burst_split", "safety", "dgn_burst_split.sv",
     "SPAN_W'(AXI_MAX_BURST) -\n", "SPAN_W'(AXI_MAX_BURST + 1) -\n", "window_f", "Window_A"),
    ("bs_order", "burst_split", "safety", "dgn_burst_split.sv",
     "(BEAT_ADDR_W - WINDOW_BEATS_W)'(1)", "(BEAT_ADDR_W - WINDOW_BEATS_W)'(2)", "order_f",
     "Order_A"),
    ("bs_excess", "burst_split", "safety", "dgn_burst_split.sv",
     "XFER_BEATS_W'(len_q) - XFER_BEATS_W'(1);", "XFER_BEATS_W'(len_q) - XFER_BEATS_W'(0);",
     "no_excess_f", "NoExcess_A"),
    ("bs_last", "burst_split", "safety", "dgn_burst_split.sv",
     "(next_left <= XFER_BEATS_W'(AXI_MAX_BURST))", "(next_left < XFER_BEATS_W'(AXI_MAX_BURST))",
     "last_f", "Last_A"),
    ("bs_open", "burst_split", "safety", "dgn_burst_split.sv",
     "busy_d  = !final_q;", "busy_d  = 1'b0;", "open_f", "Open_A"),
    ("bs_one_open", "burst_split", "safety", "dgn_burst_split.sv",
     "assign req_ready_o = run_q && !busy_q;", "assign req_ready_o = run_q;", "one_open_f",
     "OneOpen_A"),
    ("bs_progress", "burst_split", "progress", "dgn_burst_split.sv",
     "end else if (burst_take_i) begin",
     "end else if (burst_take_i && !(len_q == '0 && !final_q)) begin", "progress_f",
     "Progress_A"),
    ("fifo_count", "fifo", "d4", "dgn_fifo.sv",
     "if (push && !pop) begin", "if (push) begin", "count_f", "Count_A"),
    ("fifo_flags", "fifo", "d4", "dgn_fifo.sv",
     "assign in_ready_o  = (count_q != CountW'(DEPTH));",
     "assign in_ready_o  = (count_q <= CountW'(DEPTH));", "flags_f", "Flags_A"),
    ("fifo_order", "fifo", "d3", "dgn_fifo.sv",
     "mem_q[wr_ptr_q] <= in_data_i;", "mem_q[rd_ptr_q] <= in_data_i;", "order_f", "Order_A"),
    ("jt_exclusive", "job_table", "own", "dgn_job_table.sv",
     "assign taken_busy = kept_busy | (TAGS'(1) << free_tag_q);",
     "assign taken_busy = kept_busy;", "exclusive_f", "Exclusive_A"),
    ("jt_offered", "job_table", "own", "dgn_job_table.sv",
     "free_valid_q     <= 1'b1;", "free_valid_q     <= 1'b0;", "offered_f", "Offered_A"),
    ("jt_lowest", "job_table", "own", "dgn_job_table.sv",
     "for (int t = TAGS - 1; t >= 0; t--) begin", "for (int t = 0; t < TAGS; t++) begin",
     "lowest_f", "Lowest_A"),
    ("jt_count", "job_table", "count", "dgn_job_table.sv",
     "- (TAG_W + 1)'(retire_valid_i);", "- (TAG_W + 1)'(retire_valid_i && !alloc_valid_i);",
     "count_f", "Count_A"),
    ("jt_cid", "job_table", "cid", "dgn_job_table.sv",
     "assign commit_cid_o     = cid_q[commit_tag_i];",
     "assign commit_cid_o     = cid_q[retire_tag_i];", "cid_f", "Cid_A"),
    ("ls_col", "layer_seq", "safety", "dgn_layer_seq.sv",
     "load_busy        = load_hit || col_bit(", "load_busy        = col_bit(", "col_f",
     "IssueColNotPending_A"),
    ("ls_writer", "layer_seq", "safety", "dgn_layer_seq.sv",
     "entry_upd[i].writer = issue_writer;", "entry_upd[i].writer = entry_q[i].writer;", "writer_f",
     "IssueWriterNotPending_A"),
    ("ls_row_start", "layer_seq", "safety", "dgn_layer_seq.sv",
     ("row_pending_now, head_row", "(rows_out_q == '0) && !(|col_pending_q)"),
     ("MB_MAX'(0), head_row", "!(|col_pending_q)"), "row_start_f",
     "RowStartNotPending_A"),
    ("ls_row_same", "layer_seq", "safety", "dgn_layer_seq.sv",
     "assign in_row = (32'(fill_q) > i) && (entry_q[i].row == head_row);",
     "assign in_row = (32'(fill_q) > i);", "row_same_f", "RowOpsContiguous_A"),
    ("ls_row_last", "layer_seq", "safety", "dgn_layer_seq.sv",
     "(row_left_q == RowCountW'(1))", "(row_left_q == RowCountW'(2))", "row_last_f",
     "RowOpsComplete_A"),
    ("ls_progress", "layer_seq", "progress", "dgn_layer_seq.sv",
     ("assign writer_ready = !entry_q[i].writer.valid || !row_bit(",
      "row_pending_now, entry_q[i].writer.row"),
     ("assign writer_ready = !row_bit(", "row_pending_now, entry_q[i].row"), "stall_f",
     "ReleaseBound_A"),
]

BMC_DEPTH = 12

# Units whose planted changes show only in longer traces, with the BMC depth of each task and the
# solver. Their simulator test is the unit test that carries the concurrent forms in the RTL.
DEEP_UNITS = {"layer_seq": ({"safety": 24, "progress": 26}, "bitwuzla")}
SIM_BENCHES = {"layer_seq": ("dv/unit/layer_seq/tb_layer_seq.f", "tb_layer_seq")}


def mutant_sby(text, task, rtl_file, mutated, depth=BMC_DEPTH, solver="yices"):
    """The unit's .sby turned into a bounded run of one task on the mutated file."""
    out = []
    section = None
    for line in text.splitlines():
        head = re.match(r"^\[(\w+)\]$", line)
        if head:
            section = head.group(1)
            if section != "tasks":
                out.append(line)
            if section == "options":
                out += ["mode bmc", f"depth {depth}"]
            if section == "engines":
                out.append(f"smtbmc --keep-going {solver}")
            continue
        if section in ("tasks", "options", "engines"):
            continue
        if section in ("script", "files"):
            label = re.match(r"^(\w+): (.*)$", line)
            if label:
                if label.group(1) != task:
                    continue
                line = label.group(2)
        if section == "files" and line.strip() == f"rtl/{rtl_file}":
            line = str(mutated)
        out.append(line)
    return "\n".join(out) + "\n"


def run_mutant(mutant, out, sim_cmd):
    """One mutant: the bounded check, then the simulator if a command is given."""
    name, sby, task, rtl_file, old, new, label, sva = mutant
    run = out / name
    shutil.rmtree(run, ignore_errors=True)
    run.mkdir(parents=True)
    src = pathlib.Path("rtl", rtl_file).read_text()
    olds, news = (old, new) if isinstance(old, tuple) else ((old,), (new,))
    for old_text, new_text in zip(olds, news):
        if src.count(old_text) != 1:
            sys.exit(f"{name}: the text to replace is not found once in rtl/{rtl_file}")
        src = src.replace(old_text, new_text)
    mutated = run / rtl_file
    mutated.write_text(src)
    sby_text = pathlib.Path("formal", f"{sby}.sby").read_text()
    depth, solver = BMC_DEPTH, "yices"
    if sby in DEEP_UNITS:
        depths, solver = DEEP_UNITS[sby]
        depth = depths[task]
    (run / "check.sby").write_text(mutant_sby(sby_text, task, rtl_file, mutated, depth, solver))
    logfile = run / "bmc" / "logfile.txt"
    proc = subprocess.Popen(["sby", "-f", "-d", str(run / "bmc"), str(run / "check.sby")],
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                            start_new_session=True)
    # A deep run stops once its target has failed, because the steps after it cost the most.
    stopped = False
    while proc.poll() is None:
        time.sleep(2)
        log = logfile.read_text(errors="replace") if logfile.exists() else ""
        if sby in DEEP_UNITS and re.search(rf"Assert failed in \S+: {label}$", log, re.M):
            os.killpg(proc.pid, signal.SIGTERM)
            proc.wait()
            stopped = True
    log = logfile.read_text(errors="replace") if logfile.exists() else ""
    failed = set(re.findall(r"failed assertion \S+\.(\w+) ", log))
    failed |= set(re.findall(r"Assert failed in \S+: (\w+)$", log, re.M))
    failed = sorted(failed)
    formal_ok = ("DONE (FAIL" in log or stopped) and label in failed

    sim_ok = None
    if sim_cmd:
        bench, top = SIM_BENCHES.get(sby, ("formal/formal_sim.f", "formal_sim_tb"))
        files = pathlib.Path(bench).read_text()
        (run / "sim.f").write_text(files.replace(f"rtl/{rtl_file}", str(mutated)))
        cmd = sim_cmd.format(files=run / "sim.f", top=top, seed=1)
        res = subprocess.run(shlex.split(cmd), capture_output=True, text=True, check=False)
        (run / "sim.log").write_text(res.stdout + res.stderr)
        sim_ok = res.returncode != 0 and f"assertion {sva} failed" in res.stdout + res.stderr
    return name, label, ",".join(failed) or "none", formal_ok, sva, sim_ok


def main():
    parser = argparse.ArgumentParser(
        description="Plant one bug per formal property in a copy of the RTL and check that "
        "the property fails, in a bounded check and in the simulator.")
    parser.add_argument("--out", required=True, help="folder for the mutated copies and runs")
    parser.add_argument("--sim-cmd", help="simulator command, with {files}, {top} and {seed} in it;"
                        " without it only the formal runs are made")
    parser.add_argument("--only", help="run one mutant")
    parser.add_argument("--units", nargs="+", help="run the mutants of these .sby files only")
    parser.add_argument("--jobs", type=int, default=4, help="mutants run at once")
    args = parser.parse_args()

    out = pathlib.Path(args.out).resolve()
    chosen = [m for m in MUTANTS if (not args.only or m[0] == args.only)
              and (not args.units or m[1] in args.units)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(lambda m: run_mutant(m, out, args.sim_cmd), chosen))
    bad = 0
    for name, label, failed, formal_ok, sva, sim_ok in rows:
        ok = formal_ok and sim_ok is not False
        bad += not ok
        print(f"{name:14} {label:12} formal {'caught' if formal_ok else 'MISSED'}"
              f" ({failed})"
              + ("" if sim_ok is None else f"; {sva} {'caught' if sim_ok else 'MISSED'}"))
    print(f"{len(rows) - bad} passed, {bad} failed")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
