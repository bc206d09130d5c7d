// Bit-flipping fast path: control with loader and channel planes, flipping core and flip plane.

`include "dgn_assert.svh"

module dgn_bf_decoder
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
    output logic                           ct_bf_plane_o,
    output logic           [   SLOT_W-1:0] ct_bf_slot_o,
    output logic           [BF_WORD_W-1:0] ct_bf_word_o,
    input  dgn_col_circs_t [ BF_LANES-1:0] ct_bf_circs_i,
    output logic                           ct_ld_req_valid_o,
    output logic           [   SLOT_W-1:0] ct_ld_slot_o,
    output logic           [    COL_W-1:0] ct_ld_col_o,
    output logic                           ct_ld_plane_o,
    input  logic                           ct_ld_req_ready_i,
    input  dgn_col_circs_t                 ct_ld_circs_i,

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
    output logic rd_soon_o  // the loader can start a sector soon
);

  // CONTROL
  logic                               core_start;
  logic                               core_estimate;
  logic                               core_set;
  logic           [       SLOT_W-1:0] core_slot;
  logic           [         MB_W-1:0] core_mb;
  dgn_geom_t                          core_geom;
  logic           [   BF_SCHED_W-1:0] core_thresholds;
  logic           [       ITER_W-1:0] core_cap;
  logic                               core_busy;
  logic                               core_done;
  logic                               core_converged;
  logic           [ ITER_COUNT_W-1:0] core_iterations;
  logic           [SYND_WEIGHT_W-1:0] core_synd_weight;
  logic                               syn_clear;
  logic                               syn_ld_valid;
  dgn_col_circs_t                     syn_ld_circs;
  logic           [            Z-1:0] syn_ld_data;
  logic           [            Z-1:0] flip_col;

  dgn_bf_control u_control (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_i             (cmd_i),
      .cmd_ready_o       (cmd_ready_o),
      .abort_tag_valid_i (abort_tag_valid_i),
      .abort_tag_i       (abort_tag_i),
      .rd_req_valid_o    (rd_req_valid_o),
      .rd_req_o          (rd_req_o),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_beat_valid_i   (rd_beat_valid_i),
      .rd_beat_i         (rd_beat_i),
      .rd_beat_ready_o   (rd_beat_ready_o),
      .ct_ld_req_valid_o (ct_ld_req_valid_o),
      .ct_ld_slot_o      (ct_ld_slot_o),
      .ct_ld_col_o       (ct_ld_col_o),
      .ct_ld_plane_o     (ct_ld_plane_o),
      .ct_ld_req_ready_i (ct_ld_req_ready_i),
      .ct_ld_circs_i     (ct_ld_circs_i),
      .wr_job_valid_o    (wr_job_valid_o),
      .wr_job_o          (wr_job_o),
      .wr_job_ready_i    (wr_job_ready_i),
      .col_rd_valid_i    (col_rd_valid_i),
      .col_rd_col_i      (col_rd_col_i),
      .col_data_o        (col_data_o),
      .col_flips_o       (col_flips_o),
      .wr_done_i         (wr_done_i),
      .rd_soon_o         (rd_soon_o),
      .core_start_o      (core_start),
      .core_estimate_o   (core_estimate),
      .core_set_o        (core_set),
      .core_slot_o       (core_slot),
      .core_mb_o         (core_mb),
      .core_geom_o       (core_geom),
      .core_thresholds_o (core_thresholds),
      .core_cap_o        (core_cap),
      .core_busy_i       (core_busy),
      .core_done_i       (core_done),
      .core_converged_i  (core_converged),
      .core_iterations_i (core_iterations),
      .core_synd_weight_i(core_synd_weight),
      .core_syn_set_i    (ct_bf_plane_o),
      .syn_clear_o       (syn_clear),
      .syn_ld_valid_o    (syn_ld_valid),
      .syn_ld_circs_o    (syn_ld_circs),
      .syn_ld_data_o     (syn_ld_data),
      .flip_col_i        (flip_col)
  );

  // FLIPPING CORE
  logic                        fp_clear;
  logic [BF_WORD_W-1:0]        fp_rd_word;
  logic [ BF_LANES-1:0][Z-1:0] fp_rd_data;
  logic                        fp_wr_valid;
  logic [BF_WORD_W-1:0]        fp_wr_word;
  logic [ BF_LANES-1:0][Z-1:0] fp_wr_flips;

  dgn_bf_core u_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (core_start),
      .estimate_i    (core_estimate),
      .set_i         (core_set),
      .slot_i        (core_slot),
      .mb_i          (core_mb),
      .geom_i        (core_geom),
      .thresholds_i  (core_thresholds),
      .cap_i         (core_cap),
      .busy_o        (core_busy),
      .done_o        (core_done),
      .converged_o   (core_converged),
      .iterations_o  (core_iterations),
      .synd_weight_o (core_synd_weight),
      .ct_bf_slot_o  (ct_bf_slot_o),
      .ct_bf_word_o  (ct_bf_word_o),
      .ct_bf_circs_i (ct_bf_circs_i),
      .syn_clear_i   (syn_clear),
      .syn_ld_valid_i(syn_ld_valid),
      .syn_ld_set_i  (ct_ld_plane_o),
      .syn_ld_circs_i(syn_ld_circs),
      .syn_ld_data_i (syn_ld_data),
      .syn_set_o     (ct_bf_plane_o),
      .fp_clear_o    (fp_clear),
      .fp_rd_word_o  (fp_rd_word),
      .fp_rd_data_i  (fp_rd_data),
      .fp_wr_valid_o (fp_wr_valid),
      .fp_wr_word_o  (fp_wr_word),
      .fp_wr_flips_o (fp_wr_flips)
  );

  // FLIP PLANE
  dgn_bf_flip_plane u_flip_plane (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (fp_clear),
      .rd_word_i  (ct_bf_word_o),
      .rd_data_o  (fp_rd_data),
      .wr_valid_i (fp_wr_valid),
      .wr_word_i  (fp_wr_word),
      .wr_flips_i (fp_wr_flips),
      .col_valid_i(col_rd_valid_i),
      .col_i      (col_rd_col_i),
      .col_flips_o(flip_col)
  );

  // ASSERTIONS
  // The flip plane keeps its own copy of the core's decide word. The check is placed here rather
  // than in the control unit, so the core's copy needs no port there.
  `DGN_ASSERT(WordCopy_A, !$isunknown($past(ct_bf_word_o)) |-> fp_rd_word == $past(ct_bf_word_o))

endmodule
