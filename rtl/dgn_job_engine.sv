// Job engine: submission fetch, job table, dispatch, escalation, abort and completion writes.

`include "dgn_assert.svh"

module dgn_job_engine
  import dgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Registers
    input  dgn_cfg_t                    cfg_i,
    input  logic                        resume_i,
    input  logic                        abort_valid_i,
    input  logic            [CID_W-1:0] abort_cid_i,
    output dgn_eng_status_t             status_o,
    output dgn_eng_events_t             events_o,
    input  logic                        axi_idle_i,

    // Code table
    input  dgn_slot_cfg_t    [ SLOTS-1:0] slot_cfg_i,
    input  dgn_slot_status_t [ SLOTS-1:0] slot_status_i,
    output logic                          use_inc_valid_o,
    output logic             [SLOT_W-1:0] use_inc_slot_o,
    output logic                          use_dec_valid_o,
    output logic             [SLOT_W-1:0] use_dec_slot_o,

    // Ring read client
    output logic       rd_req_valid_o,
    output dgn_xfer_t  rd_req_o,
    input  logic       rd_req_ready_i,
    input  logic       rd_beat_valid_i,
    input  dgn_rbeat_t rd_beat_i,
    output logic       rd_beat_ready_o,

    // Completion write client
    output logic       wr_req_valid_o,
    output dgn_xfer_t  wr_req_o,
    input  logic       wr_req_ready_i,
    output logic       wr_beat_valid_o,
    output dgn_wbeat_t wr_beat_o,
    input  logic       wr_beat_ready_i,
    input  logic       wr_rsp_valid_i,
    input  logic       wr_rsp_err_i,
    output logic       wr_rsp_ready_o,

    // Fast path
    output logic         fp_cmd_valid_o,
    output dgn_fp_cmd_t  fp_cmd_o,
    input  logic         fp_cmd_ready_i,
    input  logic         fp_rsp_valid_i,
    input  dgn_job_rsp_t fp_rsp_i,
    output logic         fp_rsp_ready_o,

    // Encoder
    output logic         enc_cmd_valid_o,
    output dgn_enc_cmd_t enc_cmd_o,
    input  logic         enc_cmd_ready_i,
    input  logic         enc_rsp_valid_i,
    input  dgn_job_rsp_t enc_rsp_i,
    output logic         enc_rsp_ready_o,

    // Min-sum engine
    output logic         ms_cmd_valid_o,
    output dgn_ms_cmd_t  ms_cmd_o,
    input  logic         ms_cmd_ready_i,
    input  logic         ms_rsp_valid_i,
    input  dgn_job_rsp_t ms_rsp_i,
    output logic         ms_rsp_ready_o,
    input  logic         ms_xor_commit_i, // the running XOR job's output pass begins

    output logic             abort_tag_valid_o,
    output logic [TAG_W-1:0] abort_tag_o
);

  // FETCH
  logic                             entry_valid;
  logic            [     CID_W-1:0] entry_cid;
  logic                             entry_encode;
  logic                             entry_estimate;
  logic                             entry_xor;
  logic                             entry_bad;
  logic            [           1:0] entry_first;
  logic            [           1:0] entry_last;
  logic            [    NIMG_W-1:0] entry_nimg;
  logic            [    SLOT_W-1:0] entry_slot;
  logic            [           1:0] entry_sched;
  logic                             entry_pp;
  dgn_geom_t                        entry_geom;
  logic            [AXI_ADDR_W-1:0] entry_img0;
  logic            [AXI_ADDR_W-1:0] entry_dst;
  logic            [          31:0] entry_crc;
  logic            [AXI_ADDR_W-1:0] entry_imglist;
  logic            [          31:0] entry_llr;
  logic                             entry_ready;
  logic            [RING_IDX_W-1:0] sq_head;
  logic                             fetch_err;
  logic                             fetch_busy;
  logic            [       TAG_W:0] tags_free;
  logic            [     TAG_W+1:0] fetch_beats;
  logic                             fetch_req_valid;
  dgn_xfer_t                        fetch_req;
  logic                             fetch_beat_valid;
  logic                             fetch_beat_ready;

  // IMAGE LIST READ
  logic                             list_req_valid;
  logic            [AXI_ADDR_W-1:0] list_req_addr;
  logic                             list_req_ready;
  logic                             list_wait;
  logic                             list_beat;
  logic                             list_fire;
  logic            [     TAG_W+1:0] ahead_d;
  logic            [     TAG_W+1:0] ahead_q;  // fetch beats due before the list beat
  logic                             est_done_valid;
  logic            [     TAG_W-1:0] est_done_tag;
  dgn_status_e                      est_done_status;
  logic                             est_take;
  logic            [     TAG_W-1:0] est_tag;
  logic                             est_aborted;

  // ALLOCATION
  logic                             free_valid;
  logic            [     TAG_W-1:0] free_tag;
  logic                             pending_hit;
  logic                             entry_now;  // completes without a unit
  dgn_status_e                      entry_status;
  logic                             entry_ms;  // first stage is min-sum, or an XOR job
  logic                             entry_use;  // takes a slot use count
  logic                             entry_pp_decode;  // a decode that may post-process
  logic                             now_ready;
  logic                             ms_push_ready;
  logic                             entry_wait;
  logic                             alloc;
  logic                             alloc_dispatch;
  logic                             alloc_now;
  dgn_fp_cmd_t                      job_cmd;
  dgn_ms_cmd_t                      job_ms_cmd;

  // RESPONSES AND COMMIT
  logic                             rsp_valid;
  logic                             rsp_from_ms;
  dgn_job_rsp_t                     rsp;
  dgn_stage_e                       rsp_stage;
  logic                             rsp_more;
  logic                             ms_rsp_fire;
  dgn_stage_e                       ms_stage;
  logic                             ms_more;
  logic                             ms_pp;
  logic                             rsp_pp_valid;  // a min-sum decode result that shows PP
  logic            [     TAG_W-1:0] ms_tag;
  logic                             escalate;
  dgn_stage_e                       esc_stage;
  logic                             commit_valid;
  logic            [     TAG_W-1:0] commit_tag;
  logic            [     CID_W-1:0] commit_cid;
  logic                             commit_aborted;
  logic                             commit_more;
  logic                             push_valid;
  dgn_job_rsp_t                     push_rsp;
  logic            [     CID_W-1:0] push_cid;
  dgn_stage_e                       push_stage;

  // DISPATCH AND RETIRE
  logic            [      TAGS-1:0] dispatched;
  logic            [       TAG_W:0] queued;
  logic                             retire_valid;
  logic            [     TAG_W-1:0] retire_tag;
  dgn_status_e                      retire_status;
  logic                             retire_use;
  logic            [    SLOT_W-1:0] retire_slot;
  logic                             cpl_err;
  logic            [     CID_W-1:0] cpl_err_cid;
  logic            [RING_IDX_W-1:0] cq_tail;
  logic                             cq_phase;
  logic                             cpl_busy;
  logic            [       TAG_W:0] busy_count;

  // ABORT
  logic                             abort_event;
  logic                             abort_pending;
  logic                             abort_found;
  logic                             abort_not_found;
  logic                             abort_late;
  logic            [     CID_W-1:0] abort_cid;

  // ENGINE STATE
  logic                             halted_d;
  logic                             halted_q;
  logic            [     CID_W-1:0] halt_cid_d;
  logic            [     CID_W-1:0] halt_cid_q;
  logic                             idle_q;
  dgn_eng_events_t                  events_d;
  dgn_eng_events_t                  events_q;

  assign tags_free = (TAG_W + 1)'(TAGS) - busy_count;

  // SUBMISSION FETCH
  dgn_sq_fetch u_sq_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .en_i            (cfg_i.en),
      .en_rise_i       (cfg_i.en_rise),
      .sq_base_i       (cfg_i.sq_base),
      .sq_size_i       (cfg_i.sq_size),
      .sq_tail_i       (cfg_i.sq_tail),
      .halted_i        (halted_q),
      .req_hold_i      (list_req_valid),
      .tags_free_i     (tags_free),
      .slot_cfg_i      (slot_cfg_i),
      .rd_req_valid_o  (fetch_req_valid),
      .rd_req_o        (fetch_req),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_beat_valid_i (fetch_beat_valid),
      .rd_beat_i       (rd_beat_i),
      .rd_beat_ready_o (fetch_beat_ready),
      .entry_valid_o   (entry_valid),
      .entry_cid_o     (entry_cid),
      .entry_encode_o  (entry_encode),
      .entry_estimate_o(entry_estimate),
      .entry_xor_o     (entry_xor),
      .entry_bad_o     (entry_bad),
      .entry_first_o   (entry_first),
      .entry_last_o    (entry_last),
      .entry_nimg_o    (entry_nimg),
      .entry_slot_o    (entry_slot),
      .entry_sched_o   (entry_sched),
      .entry_pp_o      (entry_pp),
      .entry_geom_o    (entry_geom),
      .entry_img0_o    (entry_img0),
      .entry_dst_o     (entry_dst),
      .entry_crc_o     (entry_crc),
      .entry_imglist_o (entry_imglist),
      .entry_llr_o     (entry_llr),
      .entry_ready_i   (entry_ready),
      .head_o          (sq_head),
      .err_o           (fetch_err),
      .busy_o          (fetch_busy),
      .beats_out_o     (fetch_beats)
  );

  // RING READ PORT
  // The list read goes out when no fetch request is waiting, and holds new fetch requests
  // back until it is taken. Beats return in request order, so the list beat follows the
  // fetch beats that were on the bus when the list read was taken.
  assign list_req_ready = rd_req_ready_i && !fetch_req_valid;
  assign list_fire = list_req_valid && list_req_ready;
  assign rd_req_valid_o = fetch_req_valid || list_req_valid;
  assign rd_req_o = fetch_req_valid ? fetch_req : '{addr: list_req_addr, beats: XFER_BEATS_W'(1)};

  assign list_beat = list_wait && ahead_q == '0;
  assign fetch_beat_valid = rd_beat_valid_i && !list_beat;
  assign rd_beat_ready_o = list_beat || fetch_beat_ready;

  always_comb begin
    ahead_d = ahead_q;
    if (list_fire) begin
      ahead_d = fetch_beats - (TAG_W + 2)'(fetch_beat_valid && fetch_beat_ready);
    end else if (list_wait && fetch_beat_valid && fetch_beat_ready) begin
      ahead_d = ahead_q - 1'b1;
    end
  end

  // ENTRY DISPOSITION
  // Priority: latched abort, bad descriptor, then bad slot. An XOR job names no slot.
  always_comb begin
    entry_now    = 1'b1;
    entry_status = ST_OK;
    if (pending_hit) begin
      entry_status = ST_ABORTED;
    end else if (entry_bad) begin
      entry_status = ST_BAD_DESC;
    end else if (!entry_xor && !slot_status_i[entry_slot].enabled) begin
      entry_status = ST_BAD_SLOT;
    end else begin
      entry_now = 1'b0;
    end
  end

  assign entry_ms = !entry_encode && !entry_estimate && (entry_xor || entry_first != STAGE_BF);
  assign entry_use = !entry_xor;
  assign entry_pp_decode = entry_pp && !entry_encode && !entry_estimate && !entry_xor &&
      entry_last != STAGE_BF;

  // Allocation waits out the abort cycle, so the entry is matched by the latch instead.
  // An entry completing at once waits for a cycle without a unit response or an estimate
  // ending at the dispatch, and a min-sum entry for a cycle in which no response can
  // escalate into the min-sum queue.
  assign now_ready = !fp_rsp_valid_i && !ms_rsp_valid_i && !enc_rsp_valid_i && !est_done_valid;
  assign ms_push_ready = !fp_rsp_valid_i && !ms_rsp_valid_i;
  assign entry_wait = entry_now ? !now_ready : entry_ms && !ms_push_ready;
  assign entry_ready = free_valid && !abort_valid_i && !entry_wait;
  assign alloc = entry_valid && entry_ready;
  assign alloc_dispatch = alloc && !entry_now;
  assign alloc_now = alloc && entry_now;

  // Captured job parameters
  always_comb begin
    job_cmd            = '0;
    job_cmd.tag        = free_tag;
    job_cmd.slot       = entry_slot;
    job_cmd.geom       = entry_geom;
    job_cmd.img0       = entry_img0;
    job_cmd.dst        = entry_dst;
    job_cmd.crc        = entry_crc;
    job_cmd.thresholds = cfg_i.sched[entry_sched];
    job_cmd.cap        = cfg_i.bf_cap;
    job_cmd.estimate   = entry_estimate;
  end

  // The store keeps the LLR word, which carries NSRC and CHECK for an XOR job
  always_comb begin
    job_ms_cmd         = '0;
    job_ms_cmd.tag     = free_tag;
    job_ms_cmd.stage   = entry_xor ? STAGE_XOR : dgn_stage_e'(entry_first);
    job_ms_cmd.nimg    = entry_nimg;
    job_ms_cmd.imglist = entry_imglist;
    job_ms_cmd.llr     = entry_llr;
    job_ms_cmd.cap     = cfg_i.ms_cap;
    job_ms_cmd.offset  = cfg_i.ms_offset;
  end

  // JOB TABLE
  dgn_job_table u_job_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .en_rise_i        (cfg_i.en_rise),
      .free_valid_o     (free_valid),
      .free_tag_o       (free_tag),
      .entry_cid_i      (entry_cid),
      .pending_hit_o    (pending_hit),
      .alloc_valid_i    (alloc),
      .alloc_slot_i     (entry_slot),
      .alloc_use_i      (alloc_dispatch && entry_use),
      .alloc_done_i     (entry_now),
      .alloc_more_i     (entry_last != STAGE_BF && !entry_estimate),
      .xor_commit_i     (ms_xor_commit_i),
      .xor_commit_tag_i (ms_tag),
      .commit_valid_i   (commit_valid),
      .commit_tag_i     (commit_tag),
      .commit_cid_o     (commit_cid),
      .commit_aborted_o (commit_aborted),
      .commit_more_o    (commit_more),
      .dispatched_i     (dispatched),
      .lookup_tag_i     (est_tag),
      .lookup_aborted_o (est_aborted),
      .retire_valid_i   (retire_valid),
      .retire_tag_i     (retire_tag),
      .retire_use_o     (retire_use),
      .retire_slot_o    (retire_slot),
      .abort_valid_i    (abort_valid_i),
      .abort_cid_i      (abort_cid_i),
      .sq_head_i        (sq_head),
      .sq_tail_i        (cfg_i.sq_tail),
      .abort_tag_valid_o(abort_tag_valid_o),
      .abort_tag_o      (abort_tag_o),
      .abort_event_o    (abort_event),
      .abort_pending_o  (abort_pending),
      .abort_found_o    (abort_found),
      .abort_not_found_o(abort_not_found),
      .abort_late_o     (abort_late),
      .abort_cid_o      (abort_cid),
      .busy_count_o     (busy_count)
  );

  // DISPATCH
  dgn_job_dispatch u_dispatch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_cfg_i       (slot_cfg_i),
      .push_valid_i     (alloc_dispatch),
      .push_encode_i    (entry_encode),
      .push_ms_i        (entry_ms),
      .push_cmd_i       (job_cmd),
      .push_ms_cmd_i    (job_ms_cmd),
      .push_last_i      (entry_xor ? STAGE_XOR : dgn_stage_e'(entry_last)),
      .push_pp_i        (entry_pp_decode),
      .pp_wmax_i        (cfg_i.pp_wmax),
      .pp_cap_i         (cfg_i.pp_cap),
      .esc_valid_i      (escalate),
      .esc_tag_i        (rsp.tag),
      .esc_stage_i      (esc_stage),
      .fp_cmd_valid_o   (fp_cmd_valid_o),
      .fp_cmd_o         (fp_cmd_o),
      .fp_cmd_ready_i   (fp_cmd_ready_i),
      .list_req_valid_o (list_req_valid),
      .list_req_addr_o  (list_req_addr),
      .list_req_ready_i (list_req_ready),
      .list_wait_o      (list_wait),
      .list_beat_valid_i(rd_beat_valid_i && list_beat),
      .list_beat_i      (rd_beat_i),
      .est_done_valid_o (est_done_valid),
      .est_done_tag_o   (est_done_tag),
      .est_done_status_o(est_done_status),
      .est_done_ready_i (est_take),
      .est_tag_o        (est_tag),
      .est_aborted_i    (est_aborted),
      .enc_cmd_valid_o  (enc_cmd_valid_o),
      .enc_cmd_o        (enc_cmd_o),
      .enc_cmd_ready_i  (enc_cmd_ready_i),
      .ms_cmd_valid_o   (ms_cmd_valid_o),
      .ms_cmd_o         (ms_cmd_o),
      .ms_cmd_ready_i   (ms_cmd_ready_i),
      .ms_rsp_fire_i    (ms_rsp_fire),
      .ms_stage_o       (ms_stage),
      .ms_more_o        (ms_more),
      .ms_pp_o          (ms_pp),
      .ms_tag_o         (ms_tag),
      .dispatched_o     (dispatched),
      .queued_o         (queued)
  );

  assign use_inc_valid_o = alloc_dispatch && entry_use;
  assign use_inc_slot_o  = entry_slot;

  // RESPONSE SELECT
  // One unit response is taken a cycle: fast path, min-sum, then encoder.
  assign fp_rsp_ready_o  = 1'b1;
  assign ms_rsp_ready_o  = !fp_rsp_valid_i;
  assign enc_rsp_ready_o = !fp_rsp_valid_i && !ms_rsp_valid_i;
  assign rsp_valid       = fp_rsp_valid_i || ms_rsp_valid_i || enc_rsp_valid_i;
  assign rsp_from_ms     = !fp_rsp_valid_i && ms_rsp_valid_i;
  assign ms_rsp_fire     = ms_rsp_valid_i && ms_rsp_ready_o;

  always_comb begin
    rsp       = enc_rsp_i;
    rsp_stage = STAGE_BF;
    rsp_more  = 1'b0;
    esc_stage = STAGE_HARD;
    if (fp_rsp_valid_i) begin
      rsp      = fp_rsp_i;
      rsp_more = commit_more;
    end else if (ms_rsp_valid_i) begin
      rsp       = ms_rsp_i;
      rsp_stage = (ms_stage == STAGE_XOR) ? STAGE_BF : ms_stage;
      rsp_more  = ms_more;
      esc_stage = STAGE_SOFT;
    end
  end

  // ESCALATION
  // A failed stage below LAST is not committed and the job queues for the next stage. An
  // aborted job commits instead, and an abort in this cycle finds the job still open.
  assign escalate = rsp_valid && rsp.status == ST_UNCORRECTABLE && rsp_more && !commit_aborted;

  // An estimate that ends at the dispatch commits in a cycle without a unit response
  assign est_take = est_done_valid && !rsp_valid;
  assign commit_valid = (rsp_valid && !escalate) || est_take;
  assign commit_tag = rsp_valid ? rsp.tag : est_done_tag;

  // PP and PP_WEIGHT are reported only by a post-processing decode stage that ends as OK,
  // CRC_MISMATCH or UNCORRECTABLE. Other responses leave them 0, as the abort below does.
  assign rsp_pp_valid = rsp_from_ms && ms_stage != STAGE_XOR && ms_pp &&
      rsp.status inside {ST_OK, ST_CRC_MISMATCH, ST_UNCORRECTABLE};

  // COMMIT
  // One finished job enters the completion queue a cycle: a unit response, then fetch.
  always_comb begin
    push_valid = commit_valid || alloc_now;
    push_cid   = commit_valid ? commit_cid : entry_cid;
    push_stage = commit_valid ? rsp_stage : STAGE_BF;
    push_rsp   = '0;
    if (commit_valid) begin
      if (est_take) begin
        push_rsp.tag    = est_done_tag;
        push_rsp.status = est_done_status;
      end else if (rsp.status == ST_ESTIMATED) begin
        push_rsp.tag         = rsp.tag;
        push_rsp.status      = ST_ESTIMATED;
        push_rsp.synd_weight = rsp.synd_weight;
      end else begin
        push_rsp = rsp;
        if (!(rsp_pp_valid && rsp.pp)) begin
          push_rsp.pp        = 1'b0;
          push_rsp.pp_weight = '0;
        end
      end
      if (commit_aborted) begin
        push_rsp        = '0;
        push_rsp.tag    = commit_tag;
        push_rsp.status = ST_ABORTED;
      end
    end else begin
      push_rsp.tag    = free_tag;
      push_rsp.status = entry_status;
    end
  end

  // COMPLETION WRITES
  dgn_cq_writer u_cq_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .en_rise_i      (cfg_i.en_rise),
      .cq_base_i      (cfg_i.cq_base),
      .cq_size_i      (cfg_i.cq_size),
      .cq_head_i      (cfg_i.cq_head),
      .sq_head_i      (sq_head),
      .halted_i       (halted_q),
      .push_valid_i   (push_valid),
      .push_rsp_i     (push_rsp),
      .push_cid_i     (push_cid),
      .push_stage_i   (push_stage),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_o       (wr_req_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_beat_valid_o(wr_beat_valid_o),
      .wr_beat_o      (wr_beat_o),
      .wr_beat_ready_i(wr_beat_ready_i),
      .wr_rsp_valid_i (wr_rsp_valid_i),
      .wr_rsp_err_i   (wr_rsp_err_i),
      .wr_rsp_ready_o (wr_rsp_ready_o),
      .retire_valid_o (retire_valid),
      .retire_tag_o   (retire_tag),
      .retire_status_o(retire_status),
      .err_o          (cpl_err),
      .err_cid_o      (cpl_err_cid),
      .tail_o         (cq_tail),
      .phase_o        (cq_phase),
      .busy_o         (cpl_busy)
  );

  assign use_dec_valid_o = retire_valid && retire_use;
  assign use_dec_slot_o  = retire_slot;

  // HALT
  // A new ring error in the cycle of a resume keeps the engine halted.
  always_comb begin
    halted_d   = halted_q;
    halt_cid_d = halt_cid_q;
    if (resume_i) begin
      halted_d = 1'b0;
    end
    if (fetch_err) begin
      halted_d   = 1'b1;
      halt_cid_d = '0;
    end
    if (cpl_err) begin
      halted_d   = 1'b1;
      halt_cid_d = cpl_err_cid;
    end
  end

  // EVENTS
  always_comb begin
    events_d = '0;
    events_d.cpl = retire_valid;
    events_d.halt = fetch_err || cpl_err;
    events_d.data_err = retire_valid &&
        (retire_status == ST_READ_ERROR || retire_status == ST_WRITE_ERROR);
    events_d.abort_done = abort_event;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q   <= 1'b0;
      halt_cid_q <= '0;
      idle_q     <= 1'b1;
      events_q   <= '0;
      ahead_q    <= '0;
    end else begin
      ahead_q    <= ahead_d;
      halted_q   <= halted_d;
      halt_cid_q <= halt_cid_d;
      idle_q     <= busy_count == '0 && !fetch_busy && !cpl_busy && !alloc;
      events_q   <= events_d;
    end
  end

  // STATUS
  always_comb begin
    status_o                 = '0;
    status_o.idle            = idle_q;
    status_o.halted          = halted_q;
    status_o.busy_tags       = busy_count;
    status_o.sq_head         = sq_head;
    status_o.cq_tail         = cq_tail;
    status_o.cq_phase        = cq_phase;
    status_o.abort_pending   = abort_pending;
    status_o.abort_found     = abort_found;
    status_o.abort_not_found = abort_not_found;
    status_o.abort_late      = abort_late;
    status_o.abort_cid       = abort_cid;
    status_o.halt_cid        = halt_cid_q;
  end

  assign events_o = events_q;

  // The AXI manager idle flag is combined with this unit's idle by the registers
  logic unused_inputs;
  assign unused_inputs = axi_idle_i;

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(FpRspReadyKnown_A, fp_rsp_ready_o)
  `DGN_ASSERT_KNOWN(MsRspReadyKnown_A, ms_rsp_ready_o)
  `DGN_ASSERT_KNOWN(EncRspReadyKnown_A, enc_rsp_ready_o)
  `DGN_ASSERT_KNOWN(UseIncKnown_A, use_inc_valid_o)
  `DGN_ASSERT_KNOWN(UseDecKnown_A, use_dec_valid_o)
  `DGN_ASSERT_KNOWN(EscalateKnown_A, escalate)
  `DGN_ASSERT_HANDSHAKE(MsRspStable_A, ms_rsp_valid_i, ms_rsp_ready_o, ms_rsp_i)
  `DGN_ASSERT_HANDSHAKE(EncRspStable_A, enc_rsp_valid_i, enc_rsp_ready_o, enc_rsp_i)
  `DGN_ASSERT(TagForEveryEntry_A, entry_valid |-> free_valid)
  `DGN_ASSERT(TagsCover_A, int'(busy_count) + int'(tags_free) == TAGS)
  `DGN_ASSERT(QueuedAreBusy_A, queued <= busy_count)
  `DGN_ASSERT(
      UseCountPositive_A,
      use_dec_valid_o |-> slot_status_i[use_dec_slot_o].use_count != '0 || (use_inc_valid_o && use_inc_slot_o == use_dec_slot_o))
  `DGN_ASSERT(UseOnEnabledSlot_A, use_inc_valid_o |-> slot_status_i[use_inc_slot_o].enabled)
  `DGN_ASSERT(IdleMeansEmpty_A, idle_q |-> !fp_cmd_valid_o && !enc_cmd_valid_o && !ms_cmd_valid_o)
  `DGN_ASSERT_NEVER(EscalateWithEntry_A, escalate && alloc_dispatch && entry_ms)
  `DGN_ASSERT(EscalateFromDecoder_A, escalate |-> fp_rsp_valid_i || rsp_from_ms)
  `DGN_ASSERT(
      OkFromStage_A,
      push_valid && push_rsp.status == ST_OK |-> commit_valid && !commit_aborted && rsp.status == ST_OK)
  `DGN_ASSERT(XorCommitRunning_A, ms_xor_commit_i |-> ms_stage == STAGE_XOR && !ms_rsp_valid_i)
  `DGN_ASSERT(XorNoUseCount_A, alloc && entry_xor |-> !use_inc_valid_o)
  `DGN_ASSERT(XorNoEscalation_A, escalate |-> !(rsp_from_ms && ms_stage == STAGE_XOR))
  `DGN_ASSERT(PpOnlyFromDecodeStage_A,
              push_valid && push_rsp.pp |-> commit_valid && !commit_aborted && rsp_from_ms && ms_stage inside {STAGE_HARD, STAGE_SOFT} && !ms_more)
  `DGN_ASSERT(PpWeightOnlyWithPp_A, push_valid && !push_rsp.pp |-> push_rsp.pp_weight == '0)
  `DGN_ASSERT(MsPpOnlyWhenAsked_A, ms_rsp_valid_i && ms_rsp_i.pp |-> ms_pp)
  `DGN_COVER(PpCompletion_C, push_valid && push_rsp.pp)
  `DGN_COVER(PpCompletionOk_C, push_valid && push_rsp.pp && push_rsp.status == ST_OK)
  `DGN_COVER(PpAbortedAtCommit_C, commit_valid && commit_aborted && rsp_pp_valid && rsp.pp)
  `DGN_COVER(XorEntryWaitsForQueue_C, entry_valid && !entry_now && entry_xor && !ms_push_ready)
  `DGN_COVER(XorCommitWithAbort_C, ms_xor_commit_i && abort_valid_i)
  `DGN_COVER(XorCommitWithResponse_C, ms_xor_commit_i && commit_valid)
  `DGN_COVER(BothResponses_C, fp_rsp_valid_i && enc_rsp_valid_i)
  `DGN_COVER(AllResponses_C, fp_rsp_valid_i && ms_rsp_valid_i && enc_rsp_valid_i)
  `DGN_COVER(AbortWithResponse_C, abort_valid_i && commit_valid)
  `DGN_COVER(AbortWithEscalation_C, abort_valid_i && escalate)
  `DGN_COVER(EscalateToHard_C, escalate && !rsp_from_ms)
  `DGN_COVER(EscalateToSoft_C, escalate && rsp_from_ms)
  `DGN_COVER(AbortedFailureCommits_C,
             rsp_valid && rsp.status == ST_UNCORRECTABLE && rsp_more && commit_aborted)
  `DGN_COVER(AbortWithEntry_C, abort_valid_i && entry_valid)
  `DGN_COVER(ResumeAfterHalt_C, halted_q && resume_i)
  `DGN_COVER(EntryWaitsForQueue_C, entry_valid && entry_now && !now_ready)
  `DGN_COVER(MsEntryWaitsForQueue_C, entry_valid && !entry_now && entry_ms && !ms_push_ready)

  // Ring port shared with the image-list read
  `DGN_ASSERT_HANDSHAKE(RdReqStable_A, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `DGN_ASSERT(ListBeatLast_A, rd_beat_valid_i && list_beat |-> rd_beat_i.last)
  `DGN_ASSERT(AheadCounted_A, list_wait && ahead_q != '0 |-> fetch_beats >= ahead_q)
  `DGN_ASSERT(EstDoneNoEscalation_A, est_take |-> !escalate && !alloc_now)
  `DGN_COVER(ListBeatBehindFetch_C, list_fire && fetch_beats != '0)
  `DGN_COVER(ListBeatTaken_C, rd_beat_valid_i && list_beat)
  `DGN_COVER(EstDoneWithResponse_C, est_done_valid && rsp_valid)
  `DGN_COVER(EstDoneWithAbort_C, est_take && abort_valid_i && abort_cid_i == commit_cid)

`ifndef SYNTHESIS
  // Estimates in flight, for the completion checks only
  logic [TAGS-1:0] estimate_tags_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_tags_q <= '0;
    end else if (alloc) begin
      estimate_tags_q[free_tag] <= entry_estimate && !entry_now;
    end
  end

  `DGN_ASSERT(
      EstimateNeverOk_A,
      push_valid && estimate_tags_q[push_rsp.tag] && !alloc_now |-> push_rsp.status != ST_OK)
  `DGN_ASSERT(
      EstimatedOnlyEstimate_A,
      push_valid && push_rsp.status == ST_ESTIMATED |-> !alloc_now && estimate_tags_q[push_rsp.tag])
  `DGN_ASSERT(EstimateDoneIsEstimate_A, est_done_valid |-> estimate_tags_q[est_done_tag])
  `DGN_ASSERT(
      EstimatedCounts_A,
      push_valid && push_rsp.status == ST_ESTIMATED |-> push_stage == STAGE_BF && push_rsp.iterations == '0 && push_rsp.corrected == '0 && push_rsp.crc == '0)
`endif

endmodule
