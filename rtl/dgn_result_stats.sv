// Saturating stage-result counters fed by the fast path and the min-sum engine.

`include "dgn_assert.svh"

module dgn_result_stats
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Fast-path responses as the job engine takes them
    input logic         fp_take_i,
    input logic         fp_estimate_i,
    input dgn_job_rsp_t fp_rsp_i,

    // Min-sum results as the job engine takes them
    input logic         ms_stat_valid_i,
    input logic         ms_stat_ready_i,
    input dgn_job_rsp_t ms_stat_rsp_i,
    input logic         ms_stat_xor_i,    // an XOR job's response, never counted

    input  logic       stat_clr_i,
    output dgn_stats_t stats_o
);

  localparam int unsigned STAT_W = 32;
  localparam int unsigned STEP_COUNT_W = 2;  // two results a cycle
  localparam int unsigned STEP_BITS_W = CORRECTED_COUNT_W + 1;
  localparam int unsigned STEP_ITERS_W = ITER_COUNT_W + 1;

  typedef struct packed {
    logic [STEP_COUNT_W-1:0] decodes;
    logic [STEP_COUNT_W-1:0] corrected;
    logic [STEP_COUNT_W-1:0] uncorr;
    logic [STEP_COUNT_W-1:0] crc_fail;
    logic [STEP_BITS_W-1:0]  bits;
    logic [STEP_ITERS_W-1:0] iters;
    logic                    pp_runs;  // min-sum only, one a cycle
    logic                    pp_rescues;
  } stat_step_t;

  function automatic logic [STAT_W-1:0] saturate_add(input logic [STAT_W-1:0] count,
                                                     input logic [STAT_W-1:0] step);
    logic [STAT_W:0] sum;
    sum = {1'b0, count} + {1'b0, step};
    return sum[STAT_W] ? '1 : sum[STAT_W-1:0];
  endfunction

  // Contribution of one counted result
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stat_step_t result_step(input logic counted, input dgn_job_rsp_t result);
    stat_step_t step;
    step = '0;
    if (counted) begin
      step.decodes   = STEP_COUNT_W'(1);
      step.corrected = STEP_COUNT_W'(result.status == ST_OK);
      step.uncorr    = STEP_COUNT_W'(result.status == ST_UNCORRECTABLE);
      step.crc_fail  = STEP_COUNT_W'(result.status == ST_CRC_MISMATCH);
      step.bits      = STEP_BITS_W'(result.corrected);
      step.iters     = STEP_ITERS_W'(result.iterations);
    end
    step.pp_runs    = 1'b0;
    step.pp_rescues = 1'b0;
    return step;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  dgn_stats_t   stats_q;
  logic         fp_counted;
  logic         ms_counted;
  logic         ms_counted_q;
  dgn_job_rsp_t ms_stat_q;
  stat_step_t   fp_step;
  stat_step_t   ms_step;
  stat_step_t   step_d;
  stat_step_t   step_q;

  // FAST PATH
  // Estimates leave the decode statistics unchanged, whatever their outcome.
  assign fp_counted = fp_take_i && fp_rsp_i.status != ST_ABORTED && !fp_estimate_i;
  assign fp_step = result_step(fp_counted, fp_rsp_i);

  // MIN-SUM
  // The min-sum handshake reaches this unit through the engine's response arbiter, so the
  // result is registered before it is counted, one cycle after the fast path's.
  assign ms_counted = ms_stat_valid_i && ms_stat_ready_i && ms_stat_rsp_i.status != ST_ABORTED
                      && !ms_stat_xor_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ms_counted_q <= 1'b0;
    end else begin
      ms_counted_q <= ms_counted;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ms_counted) begin
      ms_stat_q <= ms_stat_rsp_i;
    end
  end

  // A run counts whatever its status, as a stage result does, although the completion shows
  // PP with OK, CRC_MISMATCH and UNCORRECTABLE only.
  always_comb begin
    ms_step = result_step(ms_counted_q, ms_stat_q);
    ms_step.pp_runs = ms_counted_q && ms_stat_q.pp;
    ms_step.pp_rescues = ms_step.pp_runs && ms_stat_q.status == ST_OK;
  end

  // COUNTERS
  // Both results of a cycle are summed here and added to the counters in the next cycle,
  // which keeps the narrow sum out of the 32-bit saturating adds.
  always_comb begin
    step_d.decodes   = fp_step.decodes + ms_step.decodes;
    step_d.corrected = fp_step.corrected + ms_step.corrected;
    step_d.uncorr    = fp_step.uncorr + ms_step.uncorr;
    step_d.crc_fail  = fp_step.crc_fail + ms_step.crc_fail;
    step_d.bits      = fp_step.bits + ms_step.bits;
    step_d.iters     = fp_step.iters + ms_step.iters;
    step_d.pp_runs    = ms_step.pp_runs;
    step_d.pp_rescues = ms_step.pp_rescues;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= step_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_q <= '0;
    end else if (stat_clr_i) begin
      stats_q <= '0;
    end else begin
      stats_q.decodes   <= saturate_add(stats_q.decodes, STAT_W'(step_q.decodes));
      stats_q.corrected <= saturate_add(stats_q.corrected, STAT_W'(step_q.corrected));
      stats_q.uncorr    <= saturate_add(stats_q.uncorr, STAT_W'(step_q.uncorr));
      stats_q.crc_fail  <= saturate_add(stats_q.crc_fail, STAT_W'(step_q.crc_fail));
      stats_q.bits      <= saturate_add(stats_q.bits, STAT_W'(step_q.bits));
      stats_q.iters     <= saturate_add(stats_q.iters, STAT_W'(step_q.iters));
      stats_q.pp_runs    <= saturate_add(stats_q.pp_runs, STAT_W'(step_q.pp_runs));
      stats_q.pp_rescues <= saturate_add(stats_q.pp_rescues, STAT_W'(step_q.pp_rescues));
    end
  end

  assign stats_o = stats_q;

  // The fast path never post-processes
  logic unused_fp_pp;
  assign unused_fp_pp = ^{fp_step.pp_runs, fp_step.pp_rescues};

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(StatsKnown_A, stats_o)
  `DGN_ASSERT(StepBound_A, step_q.decodes <= STEP_COUNT_W'(2))
  `DGN_ASSERT(XorNeverCounted_A,
              (ms_stat_valid_i && ms_stat_ready_i && ms_stat_xor_i) |=> !ms_counted_q)
  `DGN_ASSERT(PpRescueIsRun_A, step_q.pp_rescues |-> step_q.pp_runs)
  `DGN_ASSERT(PpRunIsDecode_A, step_q.pp_runs |-> step_q.decodes != '0)
  `DGN_ASSERT(PpRescuesBelowRuns_A, stats_q.pp_rescues <= stats_q.pp_runs)
  `DGN_COVER(PpRun_C, ms_step.pp_runs && !ms_step.pp_rescues)
  `DGN_COVER(PpRescue_C, ms_step.pp_rescues)
  `DGN_COVER(PpRunWithFastPath_C, ms_step.pp_runs && fp_counted)
  `DGN_COVER(XorResult_C, ms_stat_valid_i && ms_stat_ready_i && ms_stat_xor_i)
  `DGN_COVER(BothCounted_C, fp_counted && ms_counted_q)

endmodule
