// Checks that a changed copy of the estimator answers exactly as the estimator does.
`include "dgn_assert.svh"

module dgn_estimator_equiv_formal
  import dgn_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          image_valid_i,
    input logic      [       NIMG_W-1:0] image_idx_i,
    input logic                          image_last_i,
    input logic                          image_drop_i,
    input logic      [SYND_WEIGHT_W-1:0] image_weight_i,
    input logic      [   EST_ONES_W-1:0] image_ones_i,
    input logic      [         MB_W-1:0] mb_i,
    input dgn_geom_t                     geom_i,
    input logic                          record_ready_i
);

  localparam logic [NIMG_W-1:0] IMAGE_TOP = NIMG_W'(IMAGES_MAX - 1);

  // ESTIMATOR AND CHANGED COPY
  logic            ref_image_ready;
  logic            ref_record_valid;
  dgn_est_record_t ref_record;

  logic            mut_image_ready;
  logic            mut_record_valid;
  dgn_est_record_t mut_record;

  dgn_estimator u_ref (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .image_valid_i (image_valid_i),
      .image_ready_o (ref_image_ready),
      .image_idx_i   (image_idx_i),
      .image_last_i  (image_last_i),
      .image_drop_i  (image_drop_i),
      .image_weight_i(image_weight_i),
      .image_ones_i  (image_ones_i),
      .mb_i          (mb_i),
      .geom_i        (geom_i),
      .record_valid_o(ref_record_valid),
      .record_o      (ref_record),
      .record_ready_i(record_ready_i)
  );

  dgn_estimator_mutant u_mut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .image_valid_i (image_valid_i),
      .image_ready_o (mut_image_ready),
      .image_idx_i   (image_idx_i),
      .image_last_i  (image_last_i),
      .image_drop_i  (image_drop_i),
      .image_weight_i(image_weight_i),
      .image_ones_i  (image_ones_i),
      .mb_i          (mb_i),
      .geom_i        (geom_i),
      .record_valid_o(mut_record_valid),
      .record_o      (mut_record),
      .record_ready_i(record_ready_i)
  );

  // PROPERTIES
  logic prop_outputs;

  assign prop_outputs = ref_image_ready == mut_image_ready
      && ref_record_valid == mut_record_valid && ref_record == mut_record;

`ifdef FORMAL
  logic f_started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
  end

  // Reset in the first cycle. The image registers have no reset and power up alike in both
  // copies, as they would in one simulation of each.
  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
      assume (u_ref.weight_q == u_mut.weight_q && u_ref.ones_q == u_mut.ones_q
          && u_ref.stored_q == u_mut.stored_q && u_ref.mb_q == u_mut.mb_q);
    end
  end

  // An offered image is one of the five. This is the estimator's own ImageInRange_A. The fetch
  // refuses a list of more than five images, and the dispatch asserts the index against the
  // list length. The free task drops the assumption and must fail.
`ifndef FREE_INDEX
  always_comb begin
    if (image_valid_i) begin
      assume (image_idx_i <= IMAGE_TOP);
    end
  end
`endif

  always_ff @(posedge clk_i) begin
    outputs_f : assert (prop_outputs);

    // Induction helpers: every register agrees, and the check and scan indices stay on an image
    intake_h :
    assert (u_ref.state_q == u_mut.state_q && u_ref.weight_q == u_mut.weight_q
        && u_ref.ones_q == u_mut.ones_q && u_ref.stored_q == u_mut.stored_q
        && u_ref.mb_q == u_mut.mb_q);
    check_h :
    assert (u_ref.check_valid_q == u_mut.check_valid_q && u_ref.check_idx_q == u_mut.check_idx_q
        && u_ref.check_last_q == u_mut.check_last_q && u_ref.drop_q == u_mut.drop_q
        && u_ref.part_q == u_mut.part_q);
    scan_h :
    assert (u_ref.scan_valid_q == u_mut.scan_valid_q && u_ref.scan_idx_q == u_mut.scan_idx_q
        && u_ref.scan_last_q == u_mut.scan_last_q && u_ref.found_q == u_mut.found_q
        && u_ref.least_q == u_mut.least_q && u_ref.first_q == u_mut.first_q
        && u_ref.run_last_q == u_mut.run_last_q);
    divide_h :
    assert (u_ref.rem_q == u_mut.rem_q && u_ref.divisor_q == u_mut.divisor_q
        && u_ref.negative_q == u_mut.negative_q && u_ref.quotient_q == u_mut.quotient_q
        && u_ref.step_q == u_mut.step_q);
`ifndef FREE_INDEX
    index_h : assert (u_ref.check_idx_q <= IMAGE_TOP && u_ref.scan_idx_q <= IMAGE_TOP);
`endif
  end
`endif

  // CONCURRENT FORM
  `DGN_ASSERT(Outputs_A, prop_outputs)

endmodule
