// Follows every tag of the job engine and checks that each job completes once.
`include "dgn_assert.svh"

module dgn_job_engine_check
  import dgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input logic             free_valid_i,
    input logic [TAG_W-1:0] free_tag_i,
    input logic             alloc_i,
    input logic              alloc_now_i,   // completes at fetch
    input logic [ CID_W-1:0] alloc_cid_i,
    input logic              alloc_est_i,
    input logic [NIMG_W-1:0] alloc_nimg_i,
    input logic              alloc_xor_i,
    input logic              use_inc_i,  // slot use count taken
    input logic              use_dec_i,  // slot use count returned

    // Abort write
    input logic             abort_valid_i,
    input logic [CID_W-1:0] abort_cid_i,

    // Stage hand-over, from the command handshakes
    input logic              fp_start_i,
    input logic [ TAG_W-1:0] fp_start_tag_i,
    input logic              fp_start_est_i,
    input logic [NIMG_W-1:0] fp_start_idx_i,
    input logic              fp_start_last_i,
    input logic             enc_start_i,
    input logic [TAG_W-1:0] enc_start_tag_i,
    input logic             ms_start_i,
    input logic [TAG_W-1:0] ms_start_tag_i,

    // Unit responses, valid and ready
    input logic         fp_rsp_valid_i,
    input dgn_job_rsp_t fp_rsp_i,
    input logic         enc_rsp_valid_i,
    input logic         enc_rsp_ready_i,
    input dgn_job_rsp_t enc_rsp_i,
    input logic         ms_rsp_valid_i,
    input logic         ms_rsp_ready_i,
    input dgn_job_rsp_t ms_rsp_i,
    input logic             xor_commit_i,  // output pass of the running XOR job begins
    input logic [TAG_W-1:0] xor_commit_tag_i,

    // Estimate ending at the dispatch, taken
    input logic                    est_done_i,
    input logic        [TAG_W-1:0] est_done_tag_i,
    input dgn_status_e             est_done_status_i,

    // Engine decisions
    input logic                    escalate_i,
    input logic                    push_valid_i,  // completion queued for its write
    input logic        [TAG_W-1:0] push_tag_i,
    input dgn_status_e             push_status_i,
    input dgn_stage_e              push_stage_i,
    input logic                    retire_valid_i,
    input logic        [TAG_W-1:0] retire_tag_i,
    input logic        [  TAG_W:0] queued_i,  // jobs held by the dispatch

    // Shadow state, read by the formal harness
    output logic [TAGS-1:0] busy_o,
    output logic [TAGS-1:0] done_o,
    output logic [TAGS-1:0] queued_o,
    output logic [TAGS-1:0] at_fp_o,
    output logic [TAGS-1:0] at_enc_o,
    output logic [TAGS-1:0] at_ms_o,
    output logic [TAGS-1:0] aborted_o,
    output logic [TAGS-1:0][CID_W-1:0] cid_o,
    output logic [TAGS-1:0] est_o,
    output logic [TAGS-1:0][NIMG_W-1:0] nimg_o,
    output logic [TAGS-1:0][NIMG_W-1:0] sent_o,
    output logic [TAGS-1:0] xor_o,
    output logic [TAGS-1:0] locked_o
);

  // SHADOW STATE
  logic [TAGS-1:0]             busy_q;  // holds a tag
  logic [TAGS-1:0]             done_q;  // completion queued, tag not yet back
  logic [TAGS-1:0]             queued_q;  // waiting for its next stage
  logic [TAGS-1:0]             at_fp_q;
  logic [TAGS-1:0]             at_enc_q;
  logic [TAGS-1:0]             at_ms_q;
  logic [TAGS-1:0]             aborted_q;
  logic [TAGS-1:0][CID_W-1:0]  cid_q;
  logic [TAGS-1:0]             est_q;  // an estimate
  logic [TAGS-1:0][NIMG_W-1:0] nimg_q;
  logic [TAGS-1:0][NIMG_W-1:0] sent_q;  // images handed to the fast path
  logic [TAGS-1:0]             xor_q;  // an XOR job
  logic [TAGS-1:0]             locked_q;  // XOR result committed at its output pass

  // RESPONSE TAKEN
  logic             rsp_taken;
  logic [TAG_W-1:0] rsp_tag;
  dgn_status_e      rsp_status;
  logic             rsp_from_fp;
  logic             rsp_from_enc;
  logic             rsp_from_ms;
  logic             commit;
  logic [TAG_W-1:0] commit_tag;
  dgn_status_e      commit_status;
  logic             fp_first;  // first hand-over of a fast-path job

  assign rsp_from_fp  = fp_rsp_valid_i;
  assign rsp_from_ms  = ms_rsp_valid_i && ms_rsp_ready_i;
  assign rsp_from_enc = enc_rsp_valid_i && enc_rsp_ready_i;
  assign rsp_taken    = rsp_from_fp || rsp_from_ms || rsp_from_enc;

  always_comb begin
    rsp_tag    = enc_rsp_i.tag;
    rsp_status = enc_rsp_i.status;
    if (rsp_from_fp) begin
      rsp_tag    = fp_rsp_i.tag;
      rsp_status = fp_rsp_i.status;
    end else if (rsp_from_ms) begin
      rsp_tag    = ms_rsp_i.tag;
      rsp_status = ms_rsp_i.status;
    end
  end

  assign commit = (rsp_taken && !escalate_i) || est_done_i;
  assign commit_tag = rsp_taken ? rsp_tag : est_done_tag_i;
  assign commit_status = rsp_taken ? rsp_status : est_done_status_i;
  assign fp_first = !fp_start_est_i || fp_start_idx_i == '0;

  // Abort marks every open job with the CID whose response is not committed this cycle,
  // and whose XOR result is not committed before or in this cycle
  logic [TAGS-1:0] abort_hit;
  logic [TAGS-1:0] xor_hit;  // abort CID matches an open XOR job
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      xor_hit[t] = abort_valid_i && busy_q[t] && !done_q[t] && xor_q[t] && cid_q[t] == abort_cid_i;
      abort_hit[t] = abort_valid_i && busy_q[t] && !done_q[t] && !locked_q[t] &&
          cid_q[t] == abort_cid_i && !(commit && commit_tag == TAG_W'(t)) &&
          !(xor_commit_i && xor_commit_tag_i == TAG_W'(t));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      done_q    <= '0;
      queued_q  <= '0;
      at_fp_q   <= '0;
      at_enc_q  <= '0;
      at_ms_q   <= '0;
      aborted_q <= '0;
      cid_q     <= '0;
      est_q     <= '0;
      nimg_q    <= '0;
      sent_q    <= '0;
      xor_q     <= '0;
      locked_q  <= '0;
    end else begin
      aborted_q <= aborted_q | abort_hit;
      if (fp_start_i) begin
        queued_q[fp_start_tag_i] <= 1'b0;
        at_fp_q[fp_start_tag_i]  <= 1'b1;
        sent_q[fp_start_tag_i]   <= fp_start_idx_i + 1'b1;
      end
      if (est_done_i) begin
        queued_q[est_done_tag_i] <= 1'b0;
      end
      if (enc_start_i) begin
        queued_q[enc_start_tag_i] <= 1'b0;
        at_enc_q[enc_start_tag_i] <= 1'b1;
      end
      if (ms_start_i) begin
        queued_q[ms_start_tag_i] <= 1'b0;
        at_ms_q[ms_start_tag_i]  <= 1'b1;
      end
      if (rsp_taken) begin
        at_fp_q[rsp_tag]  <= at_fp_q[rsp_tag] && !rsp_from_fp;
        at_enc_q[rsp_tag] <= at_enc_q[rsp_tag] && !rsp_from_enc;
        at_ms_q[rsp_tag]  <= at_ms_q[rsp_tag] && !rsp_from_ms;
        if (escalate_i) begin
          queued_q[rsp_tag] <= 1'b1;
        end
      end
      if (xor_commit_i) begin
        locked_q[xor_commit_tag_i] <= 1'b1;
      end
      if (push_valid_i) begin
        done_q[push_tag_i] <= 1'b1;
      end
      if (alloc_i) begin
        busy_q[free_tag_i]    <= 1'b1;
        queued_q[free_tag_i]  <= !alloc_now_i;
        aborted_q[free_tag_i] <= 1'b0;
        cid_q[free_tag_i]     <= alloc_cid_i;
        est_q[free_tag_i]     <= alloc_est_i && !alloc_now_i;
        nimg_q[free_tag_i]    <= alloc_nimg_i;
        sent_q[free_tag_i]    <= '0;
        xor_q[free_tag_i]     <= alloc_xor_i && !alloc_now_i;
        locked_q[free_tag_i]  <= 1'b0;
      end
      if (retire_valid_i) begin
        busy_q[retire_tag_i]    <= 1'b0;
        done_q[retire_tag_i]    <= 1'b0;
        aborted_q[retire_tag_i] <= 1'b0;
        locked_q[retire_tag_i]  <= 1'b0;
      end
    end
  end

  assign busy_o    = busy_q;
  assign done_o    = done_q;
  assign queued_o  = queued_q;
  assign at_fp_o   = at_fp_q;
  assign at_enc_o  = at_enc_q;
  assign at_ms_o   = at_ms_q;
  assign aborted_o = aborted_q;
  assign cid_o     = cid_q;
  assign est_o     = est_q;
  assign nimg_o    = nimg_q;
  assign sent_o    = sent_q;
  assign xor_o     = xor_q;
  assign locked_o  = locked_q;

  // PROPERTIES
  logic open_push;
  logic [TAGS-1:0] open;
  logic [TAGS-1:0] places;

  assign open = busy_q & ~done_q;

  // The completion is the allocated tag's at fetch or the committed response's
  assign open_push = alloc_i && alloc_now_i ? push_tag_i == free_tag_i :
      commit && push_tag_i == commit_tag && open[commit_tag];

  // An open job is in exactly one place: queued or at one unit. A free tag is neither
  // completed nor aborted.
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      places[t] = 3'(queued_q[t]) + 3'(at_fp_q[t]) + 3'(at_enc_q[t]) + 3'(at_ms_q[t]) ==
          3'(open[t]) && (busy_q[t] || !(done_q[t] || aborted_q[t]));
    end
  end

  logic prop_free;
  logic prop_alloc;
  logic prop_push;
  logic prop_commit;
  logic prop_status;
  logic prop_start;
  logic prop_escalate;
  logic prop_retire;
  logic prop_places;
  logic prop_rsp;
  logic prop_queued;
  logic prop_images;
  logic prop_between;
  logic prop_estimated;
  logic prop_est_done;
  logic prop_xor_ok;
  logic prop_xor_use;
  logic prop_xor_stage;
  logic prop_xor_commit;
  logic push_now;
  logic [TAG_W:0] queued_count;
  logic [TAGS-1:0] midway;  // estimates with some but not all images handed over
  logic push_est;
  logic fp_rsp_rule;
  logic fp_rsp_status;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      midway[t] = busy_q[t] && est_q[t] && sent_q[t] != '0 && sent_q[t] != nimg_q[t];
    end
  end

  always_comb begin
    queued_count = '0;
    for (int t = 0; t < TAGS; t++) begin
      queued_count = queued_count + (TAG_W + 1)'(queued_q[t]);
    end
  end

  // The offered tag is free, and a fetched entry takes it
  assign prop_free = !free_valid_i || !busy_q[free_tag_i];
  assign prop_alloc = !alloc_i || (free_valid_i && !busy_q[free_tag_i]);
  // A completion only for a job in flight, never a second one
  assign prop_push = !push_valid_i || (open_push && !done_q[push_tag_i]);
  // Every commit and every entry completing at fetch is queued for its write, one a cycle
  assign prop_commit = (!(commit || (alloc_i && alloc_now_i)) || push_valid_i) &&
      !(commit && alloc_i && alloc_now_i);
  // An aborted job completes as ABORTED, any other with its unit's status
  assign prop_status = !(push_valid_i && commit) ||
      (push_status_i == (aborted_q[commit_tag] ? ST_ABORTED : commit_status));
  // A stage starts only for a queued job, and the later images of an estimate only at the
  // fast path
  assign prop_start = (!fp_start_i ||
                       (fp_first ? queued_q[fp_start_tag_i] :
                        at_fp_q[fp_start_tag_i] && est_q[fp_start_tag_i])) &&
      (!enc_start_i || queued_q[enc_start_tag_i]) && (!ms_start_i || queued_q[ms_start_tag_i]);
  // Only a decoder stage of an open decode escalates, and never after its abort
  assign prop_escalate = !escalate_i ||
      ((rsp_from_fp || rsp_from_ms) && open[rsp_tag] && !aborted_q[rsp_tag] && !est_q[rsp_tag] &&
       !xor_q[rsp_tag]);
  // A tag returns to the pool once, after its completion is written
  assign prop_retire = !retire_valid_i || done_q[retire_tag_i];
  assign prop_places = &places;
  // The dispatch holds every queued job, so none is lost or doubled on its way to a unit
  assign prop_queued = queued_i == queued_count;
  // Images of an estimate go in order, each once, the last one flagged. A decode has one.
  assign prop_images = !fp_start_i || (fp_start_est_i == est_q[fp_start_tag_i] &&
      (fp_start_est_i ? fp_start_idx_i == sent_q[fp_start_tag_i] &&
                        fp_start_idx_i < nimg_q[fp_start_tag_i] &&
                        fp_start_last_i == (fp_start_idx_i + 1'b1 == nimg_q[fp_start_tag_i]) :
                        fp_start_idx_i == '0 && fp_start_last_i));
  // No other fast-path command goes between the images of one estimate
  assign prop_between = !fp_start_i || midway == '0 || midway[fp_start_tag_i];
  // ESTIMATED only for an estimate, and never OK for one
  assign push_est = (alloc_i && alloc_now_i) ? alloc_est_i : est_q[push_tag_i];
  assign prop_estimated = !push_valid_i ||
      ((push_status_i != ST_ESTIMATED || (push_est && !(alloc_i && alloc_now_i))) &&
       !(push_est && push_status_i == ST_OK));
  // XOR jobs: a completion is OK only as the min-sum engine's OK response for the tag, the
  // job takes and returns no slot use count, and its completion reports stage 0
  assign push_now = alloc_i && alloc_now_i;
  assign prop_xor_ok =
      !(push_valid_i && !push_now && xor_q[push_tag_i] && push_status_i == ST_OK) ||
      (rsp_from_ms && ms_rsp_i.tag == push_tag_i && ms_rsp_i.status == ST_OK);
  assign prop_xor_use = !(use_inc_i && alloc_i && alloc_xor_i) &&
      !(use_dec_i && retire_valid_i && xor_q[retire_tag_i]);
  assign prop_xor_stage = !(push_valid_i && !push_now && xor_q[push_tag_i]) ||
      push_stage_i == STAGE_BF;
  // The engine commits an XOR job once, while it runs and before it answers
  assign prop_xor_commit = !xor_commit_i ||
      (at_ms_q[xor_commit_tag_i] && xor_q[xor_commit_tag_i] && !locked_q[xor_commit_tag_i] &&
       !ms_rsp_valid_i);
  // An estimate ends at the dispatch only before its first image
  assign prop_est_done = !est_done_i ||
      (est_q[est_done_tag_i] && queued_q[est_done_tag_i] && sent_q[est_done_tag_i] == '0);
  // A unit answers only for the job it holds, the fast path for an estimate after its last
  // image and with a status of the estimate
  assign fp_rsp_rule = !est_q[fp_rsp_i.tag] || sent_q[fp_rsp_i.tag] == nimg_q[fp_rsp_i.tag];
  assign fp_rsp_status = est_q[fp_rsp_i.tag] ?
      fp_rsp_i.status inside {ST_ESTIMATED, ST_ABORTED, ST_READ_ERROR, ST_WRITE_ERROR} :
      fp_rsp_i.status != ST_ESTIMATED;
  assign prop_rsp = (!fp_rsp_valid_i || (at_fp_q[fp_rsp_i.tag] && fp_rsp_rule && fp_rsp_status)) &&
      (!enc_rsp_valid_i || (at_enc_q[enc_rsp_i.tag] && enc_rsp_i.status != ST_ESTIMATED)) &&
      (!ms_rsp_valid_i || (at_ms_q[ms_rsp_i.tag] && ms_rsp_i.status != ST_ESTIMATED));

`ifdef FORMAL
  // The units and the completion writer keep their side, so these are assumed
  always_comb begin
    if (rst_ni) begin
      assume (prop_rsp);
      assume (prop_retire);
      assume (prop_xor_commit);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      free_f : assert (prop_free);
      alloc_f : assert (prop_alloc);
      push_f : assert (prop_push);
      commit_f : assert (prop_commit);
      status_f : assert (prop_status);
      start_f : assert (prop_start);
      escalate_f : assert (prop_escalate);
      places_f : assert (prop_places);
      queued_f : assert (prop_queued);
      images_f : assert (prop_images);
      between_f : assert (prop_between);
      estimated_f : assert (prop_estimated);
      est_done_f : assert (prop_est_done);
      xor_ok_f : assert (prop_xor_ok);
      xor_use_f : assert (prop_xor_use);
      xor_stage_f : assert (prop_xor_stage);
    end
  end
`endif

  // CONCURRENT FORM
  `DGN_ASSERT(FreeTagIdle_A, free_valid_i |-> !busy_q[free_tag_i])
  `DGN_ASSERT(AllocIdleTag_A, alloc_i |-> free_valid_i && !busy_q[free_tag_i])
  `DGN_ASSERT(CompletionOpen_A, push_valid_i |-> open_push && !done_q[push_tag_i])
  `DGN_ASSERT(CommitQueued_A, commit || (alloc_i && alloc_now_i) |-> push_valid_i)
  `DGN_ASSERT_NEVER(CommitWithFetch_A, commit && alloc_i && alloc_now_i)
  `DGN_ASSERT(CompletionStatus_A,
              push_valid_i && commit |->
              push_status_i == (aborted_q[commit_tag] ? ST_ABORTED : commit_status))
  `DGN_ASSERT(StartQueued_A, prop_start)
  `DGN_ASSERT(EscalateOpen_A,
              escalate_i |->
              (rsp_from_fp || rsp_from_ms) && open[rsp_tag] && !aborted_q[rsp_tag] &&
              !est_q[rsp_tag] && !xor_q[rsp_tag])
  `DGN_ASSERT(OnePlace_A, &places)
  `DGN_ASSERT(QueuedHeld_A, prop_queued)
  `DGN_ASSERT(RetireDone_A, retire_valid_i |-> done_q[retire_tag_i])
  `DGN_ASSERT(RspFromHolder_A, prop_rsp)
  `DGN_ASSERT(EstimateImages_A, prop_images)
  `DGN_ASSERT(EstimateImagesTogether_A, prop_between)
  `DGN_ASSERT(EstimateStatus_A, prop_estimated)
  `DGN_ASSERT(EstimateEndsQueued_A, prop_est_done)
  `DGN_ASSERT(XorOkFromEngine_A, prop_xor_ok)
  `DGN_ASSERT(XorNoUseCount_A, prop_xor_use)
  `DGN_ASSERT(XorStageZero_A, prop_xor_stage)
  `DGN_ASSERT(XorCommitWhileRunning_A, prop_xor_commit)
  `DGN_COVER(AbortedCommit_C, push_valid_i && commit && aborted_q[rsp_tag])
  `DGN_COVER(EscalatedStart_C, ms_start_i && aborted_q[ms_start_tag_i])
  `DGN_COVER(RetireReuse_C, retire_valid_i && alloc_i)
  `DGN_COVER(EstimatedCommit_C, push_valid_i && commit && push_status_i == ST_ESTIMATED)
  `DGN_COVER(EstimateAbortedMidway_C, push_valid_i && commit && est_q[commit_tag] &&
                                      aborted_q[commit_tag] && !est_done_i)
  `DGN_COVER(EstimateDoneAborted_C, est_done_i && aborted_q[est_done_tag_i])
  `DGN_COVER(XorOkCommit_C, push_valid_i && commit && xor_q[commit_tag] && push_status_i == ST_OK)
  `DGN_COVER(XorAbortedCommit_C,
             push_valid_i && commit && xor_q[commit_tag] && aborted_q[commit_tag])
  `DGN_COVER(XorLateAbort_C, abort_valid_i && |(xor_hit & locked_q))
  `DGN_COVER(XorAbortAtCommit_C, xor_commit_i && xor_hit[xor_commit_tag_i])

endmodule
