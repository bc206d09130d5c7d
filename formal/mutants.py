#!/usr/bin/env python3
import argparse
import concurrent.futures
import pathlib
import re
import shlex
import shutil
import subprocess
import sys

# name, sby file, task, RTL file, text to replace, replacement, formal label, SVA label (None
# where the concurrent form runs outside formal_sim_tb and SIM_TESTS)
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
    # The concurrent form, CorrectedOnlyClean_A, runs in the min-sum engine's testbench and
    # not in formal_sim_tb, so these two have no SVA label. An OK answer needs a full output
    # pass of at least 16 columns, about 30 cycles after reset.
    ("ms_clean", "ms_decoder", "prove", "dgn_ms_output.sv",
     "    end else if (!result_q.converged) begin\n",
     "    end else if (!result_q.converged && (result_q.iterations == '0)) begin\n", "clean_f",
     None),
    ("ms_crc", "ms_decoder", "prove", "dgn_ms_output.sv",
     "rsp_d.status     = (crc == job_i.crc) ? ST_OK : ST_CRC_MISMATCH;",
     "rsp_d.status     = (crc[15:0] == job_i.crc[15:0]) ? ST_OK : ST_CRC_MISMATCH;", "crc_f",
     None),
    ("ct_window", "code_table", "slots", "dgn_code_table.sv",
     "      || (use_q[ct_req_i.slot] != '0);", "      || 1'b0;", "window_f",
     "WindowWriteUnprotected_A"),
    ("ct_cfg", "code_table", "slots", "dgn_code_table.sv",
     "(ct_req_i.kind == CT_CFG)\n      && !slot_protected;", "(ct_req_i.kind == CT_CFG);",
     "cfg_f", "ProtectedCfgStable_A"),
    ("ct_use", "code_table", "slots", "dgn_code_table.sv",
     "- SLOT_USE_W'(use_dec_valid_i && (use_dec_slot_i == SLOT_W'(s)));",
     "- SLOT_USE_W'(use_dec_valid_i);", "use_f", "UseCountNoWrap_A"),
    ("ct_response", "code_table", "port", "dgn_code_table.sv",
     "assign window_first = apb_pending_q && (!walk_req || window_turn_q);",
     "assign window_first = apb_pending_q && !walk_req;", "response_f", "WindowWaitBound_A"),
    ("ct_walk", "code_table", "port", "dgn_code_table.sv",
     "assign window_first = apb_pending_q && (!walk_req || window_turn_q);",
     "assign window_first = apb_pending_q;", "walk_f", "WalkWaitBound_A"),
    ("ct_force", "code_table", "port", "dgn_code_table.sv",
     "      side_hold_d = '0;", "      side_hold_d = PORT_HOLD_W'(CT_PORT_HOLD - 1);", "force_f",
     "ForcedGrantSpaced_A"),
]

BMC_DEPTH = 12
# The code table's properties are concurrent assertions in the RTL, so its mutants run the
# regs_ct unit test. Its bounded checks need an enable walk, a use count or a port wait first.
SIM_TESTS = {"code_table": ("dv/unit/regs_ct/tb_regs_ct.f", "tb_regs_ct")}
BMC_DEPTHS = {("code_table", "slots"): 20, ("code_table", "port"): 48, ("ms_decoder", "prove"): 36}


def mutant_sby(text, task, rtl_file, mutated, depth):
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
                out.append("smtbmc --keep-going yices")
            continue
        if section in ("tasks", "options", "engines"):
            continue
        if section == "script":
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
    if src.count(old) != 1:
        sys.exit(f"{name}: the text to replace is not found once in rtl/{rtl_file}")
    mutated = run / rtl_file
    mutated.write_text(src.replace(old, new))
    sby_text = pathlib.Path("formal", f"{sby}.sby").read_text()
    depth = BMC_DEPTHS.get((sby, task), BMC_DEPTH)
    (run / "check.sby").write_text(mutant_sby(sby_text, task, rtl_file, mutated, depth))
    subprocess.run(["sby", "-f", "-d", str(run / "bmc"), str(run / "check.sby")],
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, check=False)
    logfile = run / "bmc" / "logfile.txt"
    log = logfile.read_text() if logfile.exists() else ""
    failed = sorted(set(re.findall(r"failed assertion \S+\.(\w+) ", log)))
    formal_ok = "DONE (FAIL" in log and label in failed

    sim_ok = None
    if sim_cmd and sva:
        sim_files, sim_top = SIM_TESTS.get(sby, ("formal/formal_sim.f", "formal_sim_tb"))
        files = pathlib.Path(sim_files).read_text()
        (run / "sim.f").write_text(files.replace(f"rtl/{rtl_file}", str(mutated)))
        cmd = sim_cmd.format(files=run / "sim.f", top=sim_top, seed=1)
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
    parser.add_argument("--jobs", type=int, default=4, help="mutants run at once")
    args = parser.parse_args()

    out = pathlib.Path(args.out).resolve()
    chosen = [m for m in MUTANTS if not args.only or m[0] == args.only]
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
