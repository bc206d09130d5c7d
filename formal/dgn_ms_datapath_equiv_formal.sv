// Checks that a changed copy of the min-sum pass pipeline drives its outputs and its cut-out parts as the pipeline does.
`include "dgn_assert.svh"

module dgn_ms_datapath_equiv_formal
  import dgn_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [MS_OFFSET_W-1:0]   offset_i,
    input logic                     op_valid_i,
    input dgn_ms_op_t               op_i,
    input logic                     app_re_i,
    input logic [      COL_W-1:0]   app_raddr_i,
    input logic                     app_we_i,
    input logic [      COL_W-1:0]   app_waddr_i,
    input logic [    Z*APP_W-1:0]   app_wdata_i,
    // Check-node unit outputs, the same free values for both copies
    input logic [Z-1:0][APP_MAG_W-1:0] wr_mag_i,
    input logic [Z-1:0]                wr_sign_i,
    input logic [Z-1:0][APP_MAG_W-1:0] old_mag_i,
    input logic [Z-1:0]                old_sign_i,

    // Partial column of the post-processor's erase mask
    input logic [COL_W-1:0]     partial_col_i,
    input logic [MQ_TAIL_W-1:0] partial_tail_i
);

  // PIPELINE AND CHANGED COPY
  logic                         ref_wb_valid;
  logic             [COL_W-1:0] ref_wb_col;
  logic                         ref_row_done_valid;
  dgn_ms_row_done_t             ref_row_done;
  logic                         ref_out_valid;
  logic             [COL_W-1:0] ref_out_col;
  logic             [    Z-1:0] ref_out_bits;
  logic      [APP_COUNTS_W-1:0] ref_app_rdata;
  logic                         ref_idle;
  logic                         ref_old_sel;
  logic                         ref_old_valid;
  logic             [ROW_W-1:0] ref_old_row;
  logic             [POS_W-1:0] ref_old_pos;
  logic            [EDGE_W-1:0] ref_old_edge;
  logic                         ref_upd_valid;
  logic                         ref_upd_first;
  logic                         ref_upd_last;
  logic             [ROW_W-1:0] ref_upd_row;
  logic             [POS_W-1:0] ref_upd_pos;
  logic            [EDGE_W-1:0] ref_upd_edge;
  logic [Z-1:0][APP_W-1:0]      ref_upd_q;

  logic                         mut_wb_valid;
  logic             [COL_W-1:0] mut_wb_col;
  logic                         mut_row_done_valid;
  dgn_ms_row_done_t             mut_row_done;
  logic                         mut_out_valid;
  logic             [COL_W-1:0] mut_out_col;
  logic             [    Z-1:0] mut_out_bits;
  logic      [APP_COUNTS_W-1:0] mut_app_rdata;
  logic                         mut_idle;
  logic                         mut_old_sel;
  logic                         mut_old_valid;
  logic             [ROW_W-1:0] mut_old_row;
  logic             [POS_W-1:0] mut_old_pos;
  logic            [EDGE_W-1:0] mut_old_edge;
  logic                         mut_upd_valid;
  logic                         mut_upd_first;
  logic                         mut_upd_last;
  logic             [ROW_W-1:0] mut_upd_row;
  logic             [POS_W-1:0] mut_upd_pos;
  logic            [EDGE_W-1:0] mut_upd_edge;
  logic [Z-1:0][APP_W-1:0]      mut_upd_q;

  // The post-processor's list stays empty, so its erase mask is 0 in both copies.

  dgn_ms_pass u_ref (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .offset_i        (offset_i),
      .op_valid_i      (op_valid_i),
      .op_i            (op_i),
      .wb_valid_o      (ref_wb_valid),
      .wb_col_o        (ref_wb_col),
      .row_done_valid_o(ref_row_done_valid),
      .row_done_o      (ref_row_done),
      .out_valid_o     (ref_out_valid),
      .out_col_o       (ref_out_col),
      .out_bits_o      (ref_out_bits),
      .app_re_i        (app_re_i),
      .app_raddr_i     (app_raddr_i),
      .app_rdata_o     (ref_app_rdata),
      .app_we_i        (app_we_i),
      .app_waddr_i     (app_waddr_i),
      .app_wdata_i     (app_wdata_i),
      .idle_o          (ref_idle),
      .wr_mag_i        (wr_mag_i),
      .wr_sign_i       (wr_sign_i),
      .old_sel_o       (ref_old_sel),
      .old_valid_o     (ref_old_valid),
      .old_row_o       (ref_old_row),
      .old_pos_o       (ref_old_pos),
      .old_edge_o      (ref_old_edge),
      .old_mag_i       (old_mag_i),
      .old_sign_i      (old_sign_i),
      .upd_valid_o     (ref_upd_valid),
      .upd_first_o     (ref_upd_first),
      .upd_last_o      (ref_upd_last),
      .upd_row_o       (ref_upd_row),
      .upd_pos_o       (ref_upd_pos),
      .upd_edge_o      (ref_upd_edge),
      .upd_q_o         (ref_upd_q),
      .list_i          (1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .list_busy_o     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .partial_col_i   (partial_col_i),
      .partial_tail_i  (partial_tail_i)
  );

  dgn_ms_pass_mutant u_mut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .offset_i        (offset_i),
      .op_valid_i      (op_valid_i),
      .op_i            (op_i),
      .wb_valid_o      (mut_wb_valid),
      .wb_col_o        (mut_wb_col),
      .row_done_valid_o(mut_row_done_valid),
      .row_done_o      (mut_row_done),
      .out_valid_o     (mut_out_valid),
      .out_col_o       (mut_out_col),
      .out_bits_o      (mut_out_bits),
      .app_re_i        (app_re_i),
      .app_raddr_i     (app_raddr_i),
      .app_rdata_o     (mut_app_rdata),
      .app_we_i        (app_we_i),
      .app_waddr_i     (app_waddr_i),
      .app_wdata_i     (app_wdata_i),
      .idle_o          (mut_idle),
      .wr_mag_i        (wr_mag_i),
      .wr_sign_i       (wr_sign_i),
      .old_sel_o       (mut_old_sel),
      .old_valid_o     (mut_old_valid),
      .old_row_o       (mut_old_row),
      .old_pos_o       (mut_old_pos),
      .old_edge_o      (mut_old_edge),
      .old_mag_i       (old_mag_i),
      .old_sign_i      (old_sign_i),
      .upd_valid_o     (mut_upd_valid),
      .upd_first_o     (mut_upd_first),
      .upd_last_o      (mut_upd_last),
      .upd_row_o       (mut_upd_row),
      .upd_pos_o       (mut_upd_pos),
      .upd_edge_o      (mut_upd_edge),
      .upd_q_o         (mut_upd_q),
      .list_i          (1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .list_busy_o     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .partial_col_i   (partial_col_i),
      .partial_tail_i  (partial_tail_i)
  );

  // PROPERTIES
  logic prop_outputs;

  assign prop_outputs = ref_wb_valid == mut_wb_valid && ref_wb_col == mut_wb_col
      && ref_row_done_valid == mut_row_done_valid && ref_row_done == mut_row_done
      && ref_out_valid == mut_out_valid && ref_out_col == mut_out_col
      && ref_out_bits == mut_out_bits && ref_app_rdata == mut_app_rdata && ref_idle == mut_idle;

`ifdef FORMAL
  // Reset in the first cycle
  logic f_started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
  end

  // The APP memory and shifter are cut out, and the check-node unit is outside the pipeline. Both
  // copies see the same free values at their outputs, which holds as long as their inputs agree,
  // and those are asserted.
  // The flops without a reset start with the same contents in both copies, because the copies
  // differ in one line only and a run is compared against itself.
  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
      assume (u_ref.col_q == u_mut.col_q && u_ref.row_q == u_mut.row_q
          && u_ref.pos_q == u_mut.pos_q && u_ref.edge_q == u_mut.edge_q
          && u_ref.amount_q == u_mut.amount_q && u_ref.posterior_q == u_mut.posterior_q
          && u_ref.update_q == u_mut.update_q && u_ref.synd_q == u_mut.synd_q
          && u_ref.part_q == u_mut.part_q && u_ref.part_row_q == u_mut.part_row_q
          && u_ref.weight_q == u_mut.weight_q && u_ref.weight_row_q == u_mut.weight_row_q
          && u_ref.u_pp.shift_q == u_mut.u_pp.shift_q);
    end
    assume (u_ref.app_rdata == u_mut.app_rdata);
    assume (u_ref.rotated_valid == u_mut.rotated_valid && u_ref.rotated == u_mut.rotated);
  end

  always_ff @(posedge clk_i) begin
    if (f_started_q) begin
      list_empty_f : assert (u_ref.u_pp.count_q == '0 && u_mut.u_pp.count_q == '0
          && !u_ref.u_pp.busy_q && !u_mut.u_pp.busy_q && !u_ref.u_pp.list_q && !u_mut.u_pp.list_q);
    end
    outputs_f : assert (prop_outputs);

    // APP memory inputs
    app_mem_f :
    assert (u_ref.app_re == u_mut.app_re && u_ref.app_raddr == u_mut.app_raddr
        && u_ref.app_we == u_mut.app_we && u_ref.app_waddr == u_mut.app_waddr
        && u_ref.app_wdata == u_mut.app_wdata);

    // Check-node unit inputs. The old-message valid is compared only with its select, because
    // the unit samples it into the message unit and the edge-sign read enable under the select.
    cnu_writer_f :
    assert (u_ref.offset_i == u_mut.offset_i && u_ref.op_valid_i == u_mut.op_valid_i
        && u_ref.op_i.writer == u_mut.op_i.writer);
    cnu_old_f :
    assert (ref_old_sel == mut_old_sel && (!ref_old_sel || ref_old_valid == mut_old_valid)
        && ref_old_row == mut_old_row && ref_old_pos == mut_old_pos
        && ref_old_edge == mut_old_edge);
    cnu_update_f :
    assert (ref_upd_valid == mut_upd_valid && ref_upd_first == mut_upd_first
        && ref_upd_last == mut_upd_last && ref_upd_row == mut_upd_row
        && ref_upd_pos == mut_upd_pos && ref_upd_edge == mut_upd_edge
        && ref_upd_q == mut_upd_q);

    // Shifter inputs
    shift_f :
    assert (u_ref.valid_q[2] == u_mut.valid_q[2] && u_ref.amount_q[2] == u_mut.amount_q[2]
        && u_ref.posterior_q == u_mut.posterior_q);

    // Induction helpers: stage and check state agrees, the fresh flags while their stage holds an op
    stage_h :
    assert (u_ref.valid_q == u_mut.valid_q && u_ref.kind_q == u_mut.kind_q
        && u_ref.first_q == u_mut.first_q && u_ref.last_q == u_mut.last_q
        && u_ref.col_q == u_mut.col_q && u_ref.row_q == u_mut.row_q
        && u_ref.pos_q == u_mut.pos_q && u_ref.edge_q == u_mut.edge_q
        && u_ref.amount_q == u_mut.amount_q
        && (u_ref.fresh_q & u_ref.valid_q) == (u_mut.fresh_q & u_mut.valid_q));
    check_h :
    assert (u_ref.synd_q == u_mut.synd_q && u_ref.nonzero_q == u_mut.nonzero_q
        && u_ref.part_q == u_mut.part_q && u_ref.part_row_q == u_mut.part_row_q
        && u_ref.part_valid_q == u_mut.part_valid_q && u_ref.weight_q == u_mut.weight_q
        && u_ref.weight_row_q == u_mut.weight_row_q
        && u_ref.weight_valid_q == u_mut.weight_valid_q);
  end
`endif

  // CONCURRENT FORM
  `DGN_ASSERT(Outputs_A, prop_outputs)

endmodule
