// Bit-flipping fast path control: loader, channel planes, plane states, dispatch and reports.

`include "dgn_assert.svh"

module dgn_bf_control
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Jobs
    input  logic                    cmd_valid_i,
    input  dgn_fp_cmd_t             cmd_i,
    output logic                    cmd_ready_o,
    input  logic                    abort_tag_valid_i,
    input  logic        [TAG_W-1:0] abort_tag_i,

    // Read client
    output logic       rd_req_valid_o,
    output dgn_xfer_t  rd_req_o,
    input  logic       rd_req_ready_i,
    input  logic       rd_beat_valid_i,
    input  dgn_rbeat_t rd_beat_i,
    output logic       rd_beat_ready_o,

    // Code table
    output logic                        ct_ld_req_valid_o,
    output logic           [SLOT_W-1:0] ct_ld_slot_o,
    output logic           [ COL_W-1:0] ct_ld_col_o,
    output logic                        ct_ld_plane_o,
    input  logic                        ct_ld_req_ready_i,
    input  dgn_col_circs_t              ct_ld_circs_i,

    // Result writer
    output logic                    wr_job_valid_o,
    output dgn_wr_job_t             wr_job_o,
    input  logic                    wr_job_ready_i,
    input  logic                    col_rd_valid_i,
    input  logic        [COL_W-1:0] col_rd_col_i,
    output logic        [    Z-1:0] col_data_o,
    output logic        [    Z-1:0] col_flips_o,
    input  logic                    wr_done_i,

    // Memory arbitration
    output logic rd_soon_o,  // the loader can start a sector soon

    // Flipping core
    output logic                          core_start_o,
    output logic                          core_estimate_o,
    output logic                          core_set_o,
    output logic      [       SLOT_W-1:0] core_slot_o,
    output logic      [         MB_W-1:0] core_mb_o,
    output dgn_geom_t                     core_geom_o,
    output logic      [   BF_SCHED_W-1:0] core_thresholds_o,
    output logic      [       ITER_W-1:0] core_cap_o,
    input  logic                          core_busy_i,
    input  logic                          core_done_i,
    input  logic                          core_converged_i,
    input  logic      [ ITER_COUNT_W-1:0] core_iterations_i,
    input  logic      [SYND_WEIGHT_W-1:0] core_synd_weight_i,
    input  logic                          core_syn_set_i,

    // Syndrome sets of the core
    output logic                   syn_clear_o,
    output logic                   syn_ld_valid_o,
    output dgn_col_circs_t         syn_ld_circs_o,
    output logic           [Z-1:0] syn_ld_data_o,

    // Flip plane
    input logic [Z-1:0] flip_col_i
);

  localparam int unsigned Planes = 2;

  typedef enum logic [2:0] {
    PLANE_FREE,
    PLANE_LOADING,
    PLANE_LOADED,
    PLANE_DECODE,
    PLANE_REPORT,
    PLANE_HOLD
  } plane_state_e;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [SLOT_W-1:0]     slot;
    dgn_slot_cfg_t         code;
    dgn_geom_t             geom;
    logic [AXI_ADDR_W-1:0] dst;
    logic [31:0]           crc;
    logic [BF_SCHED_W-1:0] thresholds;
    logic [ITER_W-1:0]     cap;
    logic                  read_err;
    logic                  aborted;
    logic                  estimate;
    logic [NIMG_W-1:0]     img_idx;
    logic                  img_last;
  } plane_job_t;

  plane_state_e [Planes-1:0]                 plane_state_q;
  plane_job_t   [Planes-1:0]                 plane_job_q;

  // LOADER
  logic                                      ld_plane;
  logic                                      ld_start;
  logic                                      ld_busy;
  logic                                      ld_done;
  logic                                      ld_done_err;
  logic                                      ch_we;
  logic         [ COL_W-1:0]                 ch_waddr;
  logic         [     Z-1:0]                 ch_wdata;
  logic                                      syn_clear;
  logic         [Planes-1:0][EST_ONES_W-1:0] ld_ones;
  logic         [Planes-1:0]                 ld_ones_pending;

  dgn_bf_loader u_loader (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_i            (cmd_i),
      .cmd_ready_o      (cmd_ready_o),
      .plane_free_i     (plane_state_q[ld_plane] == PLANE_FREE),
      .plane_o          (ld_plane),
      .start_o          (ld_start),
      .busy_o           (ld_busy),
      .done_o           (ld_done),
      .done_err_o       (ld_done_err),
      .count_i          (plane_job_q[ld_plane].estimate),
      .ones_o           (ld_ones),
      .ones_pending_o   (ld_ones_pending),
      .rd_req_valid_o   (rd_req_valid_o),
      .rd_req_o         (rd_req_o),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_beat_valid_i  (rd_beat_valid_i),
      .rd_beat_i        (rd_beat_i),
      .rd_beat_ready_o  (rd_beat_ready_o),
      .ct_ld_req_valid_o(ct_ld_req_valid_o),
      .ct_ld_slot_o     (ct_ld_slot_o),
      .ct_ld_col_o      (ct_ld_col_o),
      .ct_ld_req_ready_i(ct_ld_req_ready_i),
      .ct_ld_circs_i    (ct_ld_circs_i),
      .ch_we_o          (ch_we),
      .ch_waddr_o       (ch_waddr),
      .ch_wdata_o       (ch_wdata),
      .syn_clear_o      (syn_clear),
      .syn_valid_o      (syn_ld_valid_o),
      .syn_circs_o      (syn_ld_circs_o),
      .syn_data_o       (syn_ld_data_o)
  );

  assign ct_ld_plane_o = ld_plane;

  // CHANNEL PLANES
  logic                     rd_valid_q;
  logic [Planes-1:0][Z-1:0] ch_rdata;

  for (genvar p = 0; p < Planes; p++) begin : g_plane
    dgn_ram_1r1w #(
        .DEPTH  (NB_MAX),
        .WIDTH  (Z),
        .TAIL_RF(0)
    ) u_channel (
        .clk_i  (clk_i),
        .we_i   (ch_we && ld_plane == 1'(p)),
        .waddr_i(ch_waddr),
        .wdata_i(ch_wdata),
        .re_i   (col_rd_valid_i),
        .raddr_i(col_rd_col_i),
        .rdata_o(ch_rdata[p])
    );
  end

  // SYNDROME CLEAR
  // The loader's clear is its accept, which comes through from cmd_valid_i. It is registered
  // before it crosses into the core's unit. The set is cleared one cycle later, which is still
  // ahead of its first column, because the loader takes columns only once it is busy.
  logic syn_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_clear_q <= 1'b0;
    end else begin
      syn_clear_q <= syn_clear;
    end
  end

  assign syn_clear_o = syn_clear_q;

  // DISPATCH
  // Planes are loaded and decoded in turn, so the core always takes the older job. An estimate
  // image also waits while a plane is held for write-out, because the core clears and writes
  // the flip plane at its punctured start.
  logic        core_plane_q;
  logic        flip_plane_held;
  logic        next_loaded;
  logic        next_skip;
  logic        dispatch_skip;
  logic        dispatch_decode;
  logic        report_plane_q;
  logic        report_hold_q;
  logic        hold_plane_q;
  logic        wr_job_valid_q;
  dgn_wr_job_t wr_job_q;
  logic        wr_job_taken;

  assign flip_plane_held = plane_state_q[0] == PLANE_HOLD || plane_state_q[1] == PLANE_HOLD;
  assign next_loaded = plane_state_q[core_plane_q] == PLANE_LOADED
      && !core_busy_i && !wr_job_valid_q;
  assign next_skip = plane_job_q[core_plane_q].read_err || plane_job_q[core_plane_q].aborted;
  assign dispatch_skip = next_loaded && next_skip;
  assign dispatch_decode = next_loaded && !next_skip && !flip_plane_held;
  assign wr_job_taken = wr_job_valid_q && wr_job_ready_i;

  // LOADER LOOKAHEAD
  // A waiting sector starts loading once a plane is free. A plane being reported or written out
  // frees at the end of its write, so the loader's next read is near then too. A decode that
  // fails its last pass, and every estimate image, free the plane at the report with no write,
  // so the lookahead starts with that pass.
  logic last_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pass_q <= 1'b0;
    end else begin
      last_pass_q <= core_busy_i && (plane_job_q[core_syn_set_i].estimate
          || core_iterations_i == ITER_COUNT_W'(plane_job_q[core_syn_set_i].cap));
    end
  end

  always_comb begin
    rd_soon_o = cmd_valid_i && last_pass_q;
    for (int p = 0; p < Planes; p++) begin
      rd_soon_o |= cmd_valid_i && (plane_state_q[p] == PLANE_FREE
                                   || plane_state_q[p] == PLANE_REPORT
                                   || plane_state_q[p] == PLANE_HOLD);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_plane_q <= 1'b0;
    end else if (dispatch_skip || dispatch_decode) begin
      core_plane_q <= !core_plane_q;
    end
  end

  // CORE JOB
  assign core_start_o      = dispatch_decode;
  assign core_estimate_o   = plane_job_q[core_plane_q].estimate;
  assign core_set_o        = core_plane_q;
  assign core_slot_o       = plane_job_q[core_plane_q].slot;
  assign core_mb_o         = plane_job_q[core_plane_q].code.mb;
  assign core_geom_o       = plane_job_q[core_plane_q].geom;
  assign core_thresholds_o = plane_job_q[core_plane_q].thresholds;
  assign core_cap_o        = plane_job_q[core_plane_q].cap;

  // RESULTS
  logic        report_plane;
  dgn_wr_job_t report;

  assign report_plane = dispatch_skip ? core_plane_q : core_syn_set_i;

  always_comb begin
    report.tag         = plane_job_q[report_plane].tag;
    report.plane       = report_plane;
    report.geom        = plane_job_q[report_plane].geom;
    report.mb          = plane_job_q[report_plane].code.mb;
    report.dst         = plane_job_q[report_plane].dst;
    report.crc         = plane_job_q[report_plane].crc;
    report.result      = core_converged_i ? BF_CONVERGED : BF_FAILED;
    report.iterations  = core_iterations_i;
    report.synd_weight = core_synd_weight_i;
    report.estimate    = plane_job_q[report_plane].estimate;
    report.img_idx     = '0;
    report.img_last    = 1'b1;
    report.ones        = '0;
    if (plane_job_q[report_plane].estimate) begin
      report.img_idx  = plane_job_q[report_plane].img_idx;
      report.img_last = plane_job_q[report_plane].img_last;
      report.ones     = ld_ones[report_plane];
    end
    if (dispatch_skip) begin
      report.result      = plane_job_q[report_plane].aborted ? BF_ABORTED : BF_READ_ERR;
      report.iterations  = '0;
      report.synd_weight = '0;
      report.ones        = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_job_valid_q <= 1'b0;
      wr_job_q       <= '0;
      report_plane_q <= 1'b0;
      report_hold_q  <= 1'b0;
    end else if (dispatch_skip || core_done_i) begin
      wr_job_valid_q <= 1'b1;
      wr_job_q       <= report;
      report_plane_q <= report_plane;
      report_hold_q  <= !dispatch_skip && core_converged_i && !plane_job_q[report_plane].estimate;
    end else if (wr_job_taken) begin
      wr_job_valid_q <= 1'b0;
    end
  end

  assign wr_job_valid_o = wr_job_valid_q;
  assign wr_job_o       = wr_job_q;

  // PLANE STATE
  // A converged decode is held for its write-out until wr_done_i. A failed decode and every
  // estimate image free their plane as the writer takes the report, so wr_done_i never
  // follows them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plane_state_q <= {Planes{PLANE_FREE}};
      plane_job_q   <= '0;
      hold_plane_q  <= 1'b0;
    end else begin
      for (int p = 0; p < Planes; p++) begin
        if (ld_start && ld_plane == 1'(p)) begin
          plane_state_q[p]          <= PLANE_LOADING;
          plane_job_q[p].tag        <= cmd_i.tag;
          plane_job_q[p].slot       <= cmd_i.slot;
          plane_job_q[p].code       <= cmd_i.code;
          plane_job_q[p].geom       <= cmd_i.geom;
          plane_job_q[p].dst        <= cmd_i.dst;
          plane_job_q[p].crc        <= cmd_i.crc;
          plane_job_q[p].thresholds <= cmd_i.thresholds;
          plane_job_q[p].cap        <= cmd_i.cap;
          plane_job_q[p].read_err   <= 1'b0;
          plane_job_q[p].aborted    <= abort_tag_valid_i && abort_tag_i == cmd_i.tag;
          plane_job_q[p].estimate   <= cmd_i.estimate;
          plane_job_q[p].img_idx    <= cmd_i.img_idx;
          plane_job_q[p].img_last   <= cmd_i.img_last;
        end else begin
          if (abort_tag_valid_i && plane_job_q[p].tag == abort_tag_i
              && (plane_state_q[p] == PLANE_LOADING || plane_state_q[p] == PLANE_LOADED)) begin
            plane_job_q[p].aborted <= 1'b1;
          end
          if (ld_done && ld_plane == 1'(p)) begin
            plane_state_q[p]        <= PLANE_LOADED;
            plane_job_q[p].read_err <= ld_done_err;
          end
          if ((dispatch_skip || dispatch_decode) && core_plane_q == 1'(p)) begin
            plane_state_q[p] <= dispatch_skip ? PLANE_REPORT : PLANE_DECODE;
          end
          if (core_done_i && core_syn_set_i == 1'(p)) begin
            plane_state_q[p] <= PLANE_REPORT;
          end
          if (wr_job_taken && report_plane_q == 1'(p)) begin
            plane_state_q[p] <= report_hold_q ? PLANE_HOLD : PLANE_FREE;
          end
          if (wr_done_i && plane_state_q[p] == PLANE_HOLD) begin
            plane_state_q[p] <= PLANE_FREE;
          end
        end
      end
      if (wr_job_taken && report_hold_q) begin
        hold_plane_q <= report_plane_q;
      end
    end
  end

  // COLUMN READS
  // The plane RAM answers in one cycle; flips are merged in the second, so BF_RD_LAT is 2.
  logic [Z-1:0] col_data_q;
  logic [Z-1:0] col_flips_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= col_rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      col_data_q  <= ch_rdata[hold_plane_q] ^ flip_col_i;
      col_flips_q <= flip_col_i;
    end
  end

  assign col_data_o  = col_data_q;
  assign col_flips_o = col_flips_q;

  // ASSERTIONS
  `DGN_ASSERT_HANDSHAKE(WrJobStable_A, wr_job_valid_o, wr_job_ready_i, wr_job_o)
  `DGN_ASSERT_HANDSHAKE(CmdStable_A, cmd_valid_i, cmd_ready_o, cmd_i)
  `DGN_ASSERT(LoadIntoLoadingPlane_A, ch_we |-> plane_state_q[ld_plane] == PLANE_LOADING)
  `DGN_ASSERT(SyndromeIntoLoadingSet_A, syn_ld_valid_o |-> plane_state_q[ld_plane] == PLANE_LOADING)
  `DGN_ASSERT(ClearIntoLoadingSet_A, syn_clear_q |-> plane_state_q[ld_plane] == PLANE_LOADING)
  `DGN_ASSERT(CoreOwnsDecodeSet_A, core_busy_i |-> plane_state_q[core_syn_set_i] == PLANE_DECODE)
  `DGN_ASSERT_NEVER(CoreNotOnLoadingSet_A, core_busy_i && ld_busy && core_syn_set_i == ld_plane)
  `DGN_ASSERT_NEVER(
      OneFlipPlaneOwner_A,
      plane_state_q[0] inside {PLANE_DECODE, PLANE_HOLD} && plane_state_q[1] inside {PLANE_DECODE, PLANE_HOLD})
  `DGN_ASSERT(WriteDoneWithHold_A, wr_done_i |-> flip_plane_held)
  `DGN_ASSERT(ColumnReadWithHold_A,
              col_rd_valid_i |-> flip_plane_held || (wr_job_taken && report_hold_q))
  `DGN_ASSERT(ColumnReadInRange_A, col_rd_valid_i |-> col_rd_col_i < COL_W'(NB_MAX))
  `DGN_ASSERT(ColumnDataKnown_A, $past(rd_valid_q) |-> !$isunknown({col_data_o, col_flips_o}))
  `DGN_ASSERT(HoldPlaneMatch_A, flip_plane_held |-> plane_state_q[hold_plane_q] == PLANE_HOLD)
  `DGN_ASSERT_NEVER(CoreDoneWithReportPending_A, core_done_i && wr_job_valid_q)
  `DGN_ASSERT_KNOWN(WrJobValidKnown_A, wr_job_valid_o)
  `DGN_ASSERT_KNOWN(CmdReadyKnown_A, cmd_ready_o)
  `DGN_ASSERT_KNOWN(RdReqValidKnown_A, rd_req_valid_o)
  `DGN_ASSERT(WrJobKnown_A, wr_job_valid_o |-> !$isunknown(wr_job_o))

  // Estimate images
  `DGN_ASSERT(EstimateNoIteration_A,
              core_done_i && plane_job_q[core_syn_set_i].estimate |-> core_iterations_i == '0)
  `DGN_ASSERT(
      EstimateOnesFinal_A,
      core_done_i && plane_job_q[core_syn_set_i].estimate |-> !ld_ones_pending[core_syn_set_i])
  for (genvar p = 0; p < Planes; p++) begin : g_estimate_check
    `DGN_ASSERT_NEVER(EstimateNeverHeld_A,
                      plane_state_q[p] == PLANE_HOLD && plane_job_q[p].estimate)
  end

`ifndef SYNTHESIS
  logic              estimate_report;
  logic              estimate_skipped;
  logic              converged_on_zero;
  logic              fields_match;
  logic              decode_fields_clear;
  logic              estimates_in_both;
  logic              core_next_estimate;
  logic [      31:0] stored_bits;
  logic [NIMG_W-1:0] cmd_image_q;
  logic [NIMG_W-1:0] report_image_q;

  assign estimate_report = wr_job_valid_o && wr_job_o.estimate;
  assign estimate_skipped = wr_job_o.result inside {BF_READ_ERR, BF_ABORTED};
  assign converged_on_zero = (wr_job_o.result == BF_CONVERGED) == (wr_job_o.synd_weight == '0);
  assign stored_bits = 32'(8) * 32'(image_bytes(wr_job_o.geom, wr_job_o.mb));
  assign fields_match = plane_job_q[report_plane_q].estimate
      && wr_job_o.tag == plane_job_q[report_plane_q].tag
      && wr_job_o.dst == plane_job_q[report_plane_q].dst
      && wr_job_o.img_idx == plane_job_q[report_plane_q].img_idx
      && wr_job_o.img_last == plane_job_q[report_plane_q].img_last;
  assign decode_fields_clear = wr_job_o.img_idx == '0 && wr_job_o.img_last && wr_job_o.ones == '0;
  assign estimates_in_both = plane_job_q[0].estimate && plane_job_q[1].estimate
      && plane_job_q[0].tag == plane_job_q[1].tag
      && plane_state_q[0] != PLANE_FREE && plane_state_q[1] != PLANE_FREE;
  assign core_next_estimate = plane_job_q[core_plane_q].estimate;

  `DGN_ASSERT(EstimateReportNoIteration_A, estimate_report |-> wr_job_o.iterations == '0)
  `DGN_ASSERT(EstimateOnesBound_A, estimate_report |-> 32'(wr_job_o.ones) <= stored_bits)
  `DGN_ASSERT(EstimateOutcome_A, estimate_report && !estimate_skipped |-> converged_on_zero)
  `DGN_ASSERT(EstimateReportFields_A, estimate_report |-> fields_match)
  `DGN_ASSERT(DecodeReportFields_A, wr_job_valid_o && !wr_job_o.estimate |-> decode_fields_clear)

  // Images of one estimate come in order, with nothing between them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_image_q    <= '0;
      report_image_q <= '0;
    end else begin
      if (cmd_valid_i && cmd_ready_o) begin
        cmd_image_q <= (cmd_i.estimate && !cmd_i.img_last) ? cmd_i.img_idx + NIMG_W'(1) : '0;
      end
      if (wr_job_taken) begin
        report_image_q <= (wr_job_o.estimate && !wr_job_o.img_last) ?
            wr_job_o.img_idx + NIMG_W'(1) : '0;
      end
    end
  end

  `DGN_ASSERT(EstimateCmdOrder_A,
              cmd_valid_i && cmd_ready_o && cmd_i.estimate |-> cmd_i.img_idx == cmd_image_q)
  `DGN_ASSERT(DecodeBetweenImages_A,
              cmd_valid_i && cmd_ready_o && !cmd_i.estimate |-> cmd_image_q == '0)
  `DGN_ASSERT(EstimateReportOrder_A, estimate_report |-> wr_job_o.img_idx == report_image_q)
  `DGN_ASSERT(DecodeReportBetweenImages_A,
              wr_job_valid_o && !wr_job_o.estimate |-> report_image_q == '0)

  `DGN_COVER(EstimateClean_C, wr_job_taken && wr_job_o.estimate && wr_job_o.result == BF_CONVERGED)
  `DGN_COVER(EstimateWeight_C, wr_job_taken && wr_job_o.estimate && wr_job_o.result == BF_FAILED)
  `DGN_COVER(EstimateBothPlanes_C, estimates_in_both)
  `DGN_COVER(EstimateAborted_C,
             dispatch_skip && core_next_estimate && plane_job_q[core_plane_q].aborted)
  `DGN_COVER(EstimateReadError_C,
             dispatch_skip && core_next_estimate && !plane_job_q[core_plane_q].aborted)
  `DGN_COVER(EstimateLoadWhileHolding_C,
             ld_busy && plane_job_q[ld_plane].estimate && flip_plane_held)
`endif

  // Decodes
  `DGN_COVER(LoadWhileDecoding_C, ld_busy && core_busy_i)
  `DGN_COVER(LoadWhileHolding_C, ld_busy && flip_plane_held)
  `DGN_COVER(SkipReadError_C, dispatch_skip && plane_job_q[core_plane_q].read_err)
  `DGN_COVER(SkipAborted_C, dispatch_skip && plane_job_q[core_plane_q].aborted)
  `DGN_COVER(
      AbortQueued_C,
      abort_tag_valid_i && ((plane_state_q[0] == PLANE_LOADED && plane_job_q[0].tag == abort_tag_i) || (plane_state_q[1] == PLANE_LOADED && plane_job_q[1].tag == abort_tag_i)))
  `DGN_COVER(AbortWhileLoading_C,
             abort_tag_valid_i && ld_busy && plane_job_q[ld_plane].tag == abort_tag_i)

endmodule
