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

BMC_DEPTH = 12
SIM_LOG_LINES = 2000
RW_DEPTH = 40  # the result writer answers a converged job from step 37
RW_EST_DEPTH = 16  # and an estimate record, with the estimator cut free, much sooner
MS_PP_DEPTH = 24  # a min-sum stage answers after its re-decode from about step 20
# Simulator test of each mutant: file list and top. The harnesses' own random test is the
# default, and the job engine and result writer checkers are bound into their unit tests.
BENCHES = {
    "formal": ("formal/formal_sim.f", "formal_sim_tb"),
    "job_engine": ("dv/unit/job_engine/tb_job_engine.f", "tb_job_engine"),
    "result_writer": ("dv/unit/dpath/tb_result_writer.f", "tb_result_writer"),
    "regs_ct": ("dv/unit/regs_ct/tb_regs_ct.f", "tb_regs_ct"),
    "layer_seq": ("dv/unit/layer_seq/tb_layer_seq.f", "tb_layer_seq"),
}
# Units whose planted changes show only in longer traces, with the BMC depth of each task and the
# solver. Their runs stop once the target has failed.
DEEP_UNITS = {"layer_seq": ({"safety": 24, "progress": 26}, "bitwuzla")}

# name, sby file, task, RTL file, text to replace, replacement, formal label, SVA label (None
# where no bench holds the concurrent form), and optionally the bench and the depth of the
# bounded check. A change in two places gives both texts as tuples.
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
    # The concurrent form, CorrectedOnlyClean_A, runs in the min-sum engine's testbench,
    # which needs the C model, so these two have no SVA label. An OK answer needs a full
    # output pass of at least 16 columns, about 30 cycles after reset.
    ("ms_clean", "ms_decoder", "prove", "dgn_ms_output.sv",
     "    end else if (!result_q.converged) begin\n",
     "    end else if (!result_q.converged && (result_q.iterations == '0)) begin\n", "clean_f",
     None, "formal", 36),
    ("ms_crc", "ms_decoder", "prove", "dgn_ms_output.sv",
     "rsp_d.status     = (crc == job_i.crc) ? ST_OK : ST_CRC_MISMATCH;",
     "rsp_d.status     = (crc[15:0] == job_i.crc[15:0]) ? ST_OK : ST_CRC_MISMATCH;", "crc_f",
     None, "formal", 36),
    # An XOR job with CHECK set answers OK only on a matching CRC; its output pass of 16
    # columns also ends about 24 cycles after reset.
    ("ms_xor", "ms_decoder", "prove", "dgn_ms_output.sv",
     "      if (!job_i.check) begin\n", "      if (!job_i.check || job_i.xor_job) begin\n", "xor_f",
     None, "formal", 36),
    # Post-processed answers, whose concurrent forms run in formal_sim_tb with stand-ins for the
    # sequencer and datapath. A failed re-decode is answered from step 9.
    ("ms_pp_first", "ms_decoder", "prove", "dgn_ms_output.sv",
     "      if (decode_done_i) begin\n        result_q <= result_i;",
     "      if (decode_done_i && !pp_i) begin\n        result_q <= result_i;", "pp_redecode_f",
     "PpRedecode_A", "formal", MS_PP_DEPTH),
    ("ms_pp_weight", "ms_decoder", "prove", "dgn_ms_output.sv",
     "assign pp_weight     = pp_i ? pp_weight_i : '0;",
     "assign pp_weight     = pp_i ? PP_WEIGHT_W'(result_q.synd_weight) : '0;", "pp_weight_f",
     "PpWeight_A", "formal", MS_PP_DEPTH),
    ("ms_pp_iter", "ms_decoder", "prove", "dgn_ms_output.sv",
     "assign pp_iterations = pp_i ? ITER_COUNT_W'(job_i.cap) : '0;",
     "assign pp_iterations = '0;", "pp_iterations_f", "PpIterations_A", "formal", MS_PP_DEPTH),
    ("ms_pp_error", "ms_decoder", "prove", "dgn_ms_output.sv",
     "      rsp_d.status = ST_READ_ERROR;\n      rsp_d.pp     = pp_i;",
     "      rsp_d.status = ST_READ_ERROR;\n      rsp_d.pp     = pp_i;\n      rsp_d.pp_weight = pp_weight;",
     "pp_error_f", "PpError_A", "formal", MS_PP_DEPTH),
    ("ms_pp_flag", "ms_decoder", "prove", "dgn_ms_shell.sv",
     "pp_wmax_q   <= (cmd_i.pp && !xor_cmd) ? cmd_i.pp_wmax : '0;",
     "pp_wmax_q   <= !xor_cmd ? cmd_i.pp_wmax : '0;", "pp_trigger_f", "PpTrigger_A", "formal",
     MS_PP_DEPTH),
    ("ms_pp_wmax", "ms_decoder", "prove", "dgn_ms_shell.sv",
     "<= SYND_WEIGHT_W'(pp_wmax_q));", "<= SYND_WEIGHT_W'(pp_wmax_q) + SYND_WEIGHT_W'(1));",
     "pp_off_f", "PpOff_A", "formal", MS_PP_DEPTH),
    # The code table's checks need an enable walk, a use count or a port wait first.
    ("ct_window", "code_table", "slots", "dgn_code_table.sv",
     "      || (use_q[ct_req_i.slot] != '0);", "      || 1'b0;", "window_f",
     "WindowWriteUnprotected_A", "regs_ct", 20),
    ("ct_cfg", "code_table", "slots", "dgn_code_table.sv",
     "(ct_req_i.kind == CT_CFG)\n      && !slot_protected;", "(ct_req_i.kind == CT_CFG);",
     "cfg_f", "ProtectedCfgStable_A", "regs_ct", 20),
    ("ct_use", "code_table", "slots", "dgn_code_table.sv",
     "- SLOT_USE_W'(use_dec_valid_i && (use_dec_slot_i == SLOT_W'(s)));",
     "- SLOT_USE_W'(use_dec_valid_i);", "use_f", "UseCountNoWrap_A", "regs_ct", 20),
    ("ct_response", "code_table", "port", "dgn_code_table.sv",
     "assign window_first = apb_pending_q && (!walk_req || window_turn_q);",
     "assign window_first = apb_pending_q && !walk_req;", "response_f", "WindowWaitBound_A",
     "regs_ct", 48),
    ("ct_walk", "code_table", "port", "dgn_code_table.sv",
     "assign window_first = apb_pending_q && (!walk_req || window_turn_q);",
     "assign window_first = apb_pending_q;", "walk_f", "WalkWaitBound_A", "regs_ct", 48),
    ("ct_force", "code_table", "port", "dgn_code_table.sv",
     "      side_hold_d = '0;", "      side_hold_d = PORT_HOLD_W'(CT_PORT_HOLD - 1);", "force_f",
     "ForcedGrantSpaced_A", "regs_ct", 48),
    ("ls_col", "layer_seq", "safety", "dgn_layer_seq.sv",
     "load_busy        = load_hit || col_bit(", "load_busy        = col_bit(", "col_f",
     "IssueColNotPending_A", "layer_seq"),
    ("ls_writer", "layer_seq", "safety", "dgn_layer_seq.sv",
     "entry_upd[i].writer = issue_writer;", "entry_upd[i].writer = entry_q[i].writer;", "writer_f",
     "IssueWriterNotPending_A", "layer_seq"),
    ("ls_row_start", "layer_seq", "safety", "dgn_layer_seq.sv",
     ("row_pending_now, head_row", "(rows_out_q == '0) && !(|col_pending_q)"),
     ("MB_MAX'(0), head_row", "!(|col_pending_q)"), "row_start_f",
     "RowStartNotPending_A", "layer_seq"),
    ("ls_row_same", "layer_seq", "safety", "dgn_layer_seq.sv",
     "assign in_row = (32'(fill_q) > i) && (entry_q[i].row == head_row);",
     "assign in_row = (32'(fill_q) > i);", "row_same_f", "RowOpsContiguous_A", "layer_seq"),
    ("ls_row_last", "layer_seq", "safety", "dgn_layer_seq.sv",
     "(row_left_q == RowCountW'(1))", "(row_left_q == RowCountW'(2))", "row_last_f",
     "RowOpsComplete_A", "layer_seq"),
    ("ls_progress", "layer_seq", "progress", "dgn_layer_seq.sv",
     ("assign writer_ready = !entry_q[i].writer.valid || !row_bit(",
      "row_pending_now, entry_q[i].writer.row"),
     ("assign writer_ready = !row_bit(", "row_pending_now, entry_q[i].row"), "stall_f",
     "ReleaseBound_A", "layer_seq"),
    ("je_escalate", "job_engine", "prove", "dgn_job_engine.sv",
     "rsp.status == ST_UNCORRECTABLE && rsp_more && !commit_aborted;",
     "rsp.status == ST_UNCORRECTABLE && rsp_more;", "escalate_f", "EscalateOpen_A", "job_engine"),
    ("je_status", "job_engine", "prove", "dgn_job_engine.sv",
     "push_rsp.status = ST_ABORTED;", "push_rsp.status = rsp.status;", "status_f",
     "CompletionStatus_A", "job_engine"),
    ("je_twice", "job_engine", "prove", "dgn_job_engine.sv",
     "assign commit_valid = (rsp_valid && !escalate) || est_take;",
     "assign commit_valid = rsp_valid || est_take;",
     "push_f", "CompletionOpen_A", "job_engine"),
    ("je_start", "job_engine", "prove", "dgn_job_dispatch.sv",
     "read_tag_q  <= read_tag_d;", "read_tag_q  <= ms_head_tag;", "start_f", "StartQueued_A",
     "job_engine"),
    ("je_queued", "job_engine", "prove", "dgn_job_dispatch.sv",
     "assign ms_push  = (push_valid_i && push_ms_i) || esc_valid_i;",
     "assign ms_push  = push_valid_i && push_ms_i;", "queued_f", "QueuedHeld_A", "job_engine"),
    ("je_ok", "job_engine", "prove", "dgn_job_engine.sv",
     "entry_status = ST_BAD_SLOT;", "entry_status = ST_OK;", "ok_f", "OkFromStage_A",
     "job_engine"),
    ("je_estimated", "job_engine", "prove", "dgn_job_engine.sv",
     "push_rsp.status      = ST_ESTIMATED;", "push_rsp.status      = ST_OK;", "estimated_f",
     "EstimateStatus_A", "job_engine"),
    ("je_images", "job_engine", "prove", "dgn_job_dispatch.sv",
     "fp_cmd_q.img_idx + NIMG_W'(2) == est_nimg_q;", "fp_cmd_q.img_idx + NIMG_W'(1) == est_nimg_q;",
     "images_f", "EstimateImages_A", "job_engine"),
    ("je_between", "job_engine", "prove", "dgn_job_dispatch.sv",
     "fp_valid_d  = fp_valid_q && !(fp_cmd_ready_i && !fp_next_image);",
     "fp_valid_d  = fp_valid_q && !fp_cmd_ready_i;", "between_f", "EstimateImagesTogether_A",
     "job_engine", 13),
    # XOR checks of the fetch, each refusing or letting through one kind of XOR entry
    ("fx_count", "sq_fetch", "prove", "dgn_sq_fetch.sv",
     "s1_xor_word.nsrc > SRC_COUNT_W'(XOR_SOURCES_MAX)",
     "s1_xor_word.nsrc > SRC_COUNT_W'(XOR_SOURCES_MAX + 1)", "count_f", "XorCount_A"),
    ("fx_mq", "sq_fetch", "prove", "dgn_sq_fetch.sv",
     "s1_q.mq > MQ_W'(MQ_MAX) ||", "(!s1_xor && s1_q.mq > MQ_W'(MQ_MAX)) ||", "mq_f", "XorMq_A"),
    ("fx_align", "sq_fetch", "prove", "dgn_sq_fetch.sv",
     "(s1_xor_word.nsrc > SRC_COUNT_W'(1) &&\n      (s1_q.imglist[4:0] != '0",
     "(s1_xor_word.nsrc > SRC_COUNT_W'(1) &&\n      (1'b0", "align_f", "XorAlign_A"),
    ("fx_ends", "sq_fetch", "prove", "dgn_sq_fetch.sv",
     "s2_q.dst[AXI_ADDR_W-1:LINE_LSB], s2_src_len_q", "s2_q.img0[AXI_ADDR_W-1:LINE_LSB], s2_src_len_q",
     "ends_f", "XorEnds_A"),
    ("fx_overlap", "sq_fetch", "prove", "dgn_sq_fetch.sv",
     "s3_bad_q <= s2_fmt_bad_q || (s2_xor ? s2_ends_high : s2_overlap);",
     "s3_bad_q <= s2_fmt_bad_q || s2_overlap || (s2_xor && s2_ends_high);", "accept_f",
     "XorAccept_A"),
    ("fx_word", "sq_fetch", "prove", "dgn_sq_fetch.sv",
     "s1_d.llr = dgn_xor_word_t'{rsvd: '0, check: s1_d.check, nsrc: s1_d.nsrc};",
     "s1_d.llr = dgn_xor_word_t'{rsvd: '0, check: 1'b0, nsrc: s1_d.nsrc};", "fields_f",
     "EntryFields_A"),
    # XOR jobs in the job engine. The escalation and the early commit show only after a hand-over
    # to min-sum and its output pass, near step 7.
    ("je_xor_use", "job_engine", "prove", "dgn_job_engine.sv",
     "assign entry_use = !entry_xor;", "assign entry_use = 1'b1;", "xor_use_f", "XorNoUseCount_A",
     "job_engine"),
    ("je_xor_held", "job_engine", "prove", "dgn_job_engine.sv",
     ".alloc_use_i      (alloc_dispatch && entry_use),", ".alloc_use_i      (alloc_dispatch),",
     "xor_use_f", "XorNoUseCount_A", "job_engine"),
    ("je_xor_stage", "job_engine", "prove", "dgn_job_engine.sv",
     "rsp_stage = (ms_stage == STAGE_XOR) ? STAGE_BF : ms_stage;", "rsp_stage = ms_stage;",
     "xor_stage_f", "XorStageZero_A", "job_engine"),
    ("je_xor_ok", "job_engine", "prove", "dgn_job_engine.sv",
     "rsp_stage = (ms_stage == STAGE_XOR) ? STAGE_BF : ms_stage;",
     "rsp_stage = (ms_stage == STAGE_XOR) ? STAGE_BF : ms_stage;\n"
     "      if (ms_stage == STAGE_XOR && ms_rsp_i.status == ST_CRC_MISMATCH) begin\n"
     "        rsp.status = ST_OK;\n"
     "      end", "xor_ok_f", "XorOkFromEngine_A", "job_engine"),
    ("je_xor_commit", "job_engine", "prove", "dgn_job_table.sv",
     "assign xor_mask         = xor_commit_i ? TAGS'(1) << xor_commit_tag_i : '0;",
     "assign xor_mask         = '0;", "status_f", "CompletionStatus_A", "job_engine"),
    ("je_xor_escalate", "job_engine", "prove", "dgn_job_dispatch.sv",
     "ms_more_q <= !read_soft_q && read_desc.last == STAGE_SOFT;",
     "ms_more_q <= !read_soft_q && (read_desc.last == STAGE_SOFT || read_xor);", "escalate_f",
     "XorCmdFields_A", "job_engine"),
    ("rw_crc", "result_writer", "prove", "dgn_result_writer.sv",
     "(result_out.crc == track.crc) ? ST_OK : ST_CRC_MISMATCH;", "ST_OK;", "ok_f",
     "OkOnlyClean_A", "result_writer", RW_DEPTH),
    ("rw_failed", "result_writer", "prove", "dgn_result_writer.sv",
     "rsp_d.status      = ST_UNCORRECTABLE;", "rsp_d.status      = ST_OK;", "ok_f",
     "OkOnlyClean_A", "result_writer"),
    ("rw_inside", "result_writer", "prove", "dgn_result_writer.sv",
     "end else if (rsp_ready_i) begin\n      rsp_valid_q <= 1'b0;",
     "end else if (rsp_ready_i) begin\n      rsp_valid_q <= 1'b1;", "inside_f", "RspInside_A",
     "result_writer"),
    ("rw_kind", "result_writer", "prove", "dgn_result_writer.sv",
     "rsp_d.status      = ST_ESTIMATED;", "rsp_d.status      = ST_OK;", "kind_f", "JobKind_A",
     "result_writer", RW_EST_DEPTH),
]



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


def run_sim(cmd, logfile, pattern):
    """Run the simulator until it reports the pattern. A mutant can fail an assertion in
    every cycle, so the output is read as it comes and only its start is kept."""
    found = False
    with open(logfile, "w") as log, subprocess.Popen(
            shlex.split(cmd), stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
            text=True) as proc:
        for count, line in enumerate(proc.stdout):
            if count < SIM_LOG_LINES:
                log.write(line)
            if pattern in line:
                # A failed assertion fails the run, so the rest need not be simulated
                log.write(line)
                found = True
                proc.kill()
                break
        proc.wait()
        if not found:
            log.write(f"exit {proc.returncode}\n")
    return found


def run_mutant(mutant, out, sim_cmd, stop=False):
    """One mutant: the bounded check, then the simulator if a command is given."""
    name, sby, task, rtl_file, old, new, label, sva = mutant[:8]
    bench = mutant[8] if len(mutant) > 8 else "formal"
    depth = mutant[9] if len(mutant) > 9 else BMC_DEPTH
    solver = "yices"
    if sby in DEEP_UNITS:
        depths, solver = DEEP_UNITS[sby]
        depth = depths[task]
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
        if (stop or sby in DEEP_UNITS) and re.search(
                rf"Assert failed in \S+: (?:\w+\.)*{label}$", log, re.M):
            os.killpg(proc.pid, signal.SIGTERM)
            proc.wait()
            stopped = True
    log = logfile.read_text(errors="replace") if logfile.exists() else ""
    failed = set(re.findall(r"failed assertion \S+\.(\w+) ", log))
    # The summary lists only the first traces, so the engine's own lines are read as well,
    # with the checker's instance name in front of its properties.
    failed |= set(re.findall(r"Assert failed in \S+: (?:\w+\.)*(\w+)$", log, re.M))
    failed = sorted(failed)
    formal_ok = ("DONE (FAIL" in log or stopped) and label in failed

    sim_ok = None
    if sim_cmd and sva:
        file_list, top = BENCHES[bench]
        files = pathlib.Path(file_list).read_text()
        if files.count(f"rtl/{rtl_file}\n") != 1:
            sys.exit(f"{name}: rtl/{rtl_file} is not listed once in {file_list}")
        (run / "sim.f").write_text(files.replace(f"rtl/{rtl_file}\n", f"{mutated}\n"))
        cmd = sim_cmd.format(files=run / "sim.f", top=top, seed=1)
        sim_ok = run_sim(cmd, run / "sim.log", f"assertion {sva} failed")
    return name, label, ",".join(failed) or "none", formal_ok, sva, sim_ok


def main():
    parser = argparse.ArgumentParser(
        description="Plant one bug per formal property in a copy of the RTL and check that "
        "the property fails, in a bounded check and in the simulator.")
    parser.add_argument("--out", required=True, help="folder for the mutated copies and runs")
    parser.add_argument("--sim-cmd", help="simulator command, with {files}, {top} and {seed} in it;"
                        " without it only the formal runs are made")
    parser.add_argument("--only", nargs="+", help="run these mutants only")
    parser.add_argument("--units", nargs="+", help="run the mutants of these .sby files only")
    parser.add_argument("--jobs", type=int, default=4, help="mutants run at once")
    parser.add_argument("--stop", action="store_true",
                        help="end each bounded check once its target has failed")
    args = parser.parse_args()

    out = pathlib.Path(args.out).resolve()
    chosen = [m for m in MUTANTS if (not args.only or m[0] in args.only)
              and (not args.units or m[1] in args.units)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(lambda m: run_mutant(m, out, args.sim_cmd, args.stop), chosen))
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
