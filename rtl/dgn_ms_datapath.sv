// Datapath of the layered min-sum engine: pass pipeline and check-node unit.

`include "dgn_assert.svh"

module dgn_ms_datapath
  import dgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [MS_OFFSET_W-1:0] offset_i,

    input logic       op_valid_i,
    input dgn_ms_op_t op_i,

    output logic                         wb_valid_o,
    output logic             [COL_W-1:0] wb_col_o,
    output logic                         row_done_valid_o,
    output dgn_ms_row_done_t             row_done_o,
    output logic                         out_valid_o,
    output logic             [COL_W-1:0] out_col_o,
    output logic             [    Z-1:0] out_bits_o,

    input  logic                    app_re_i,
    input  logic [       COL_W-1:0] app_raddr_i,
    output logic [APP_COUNTS_W-1:0] app_rdata_o,
    input  logic                    app_we_i,
    input  logic [       COL_W-1:0] app_waddr_i,
    input  logic [     Z*APP_W-1:0] app_wdata_i,
    output logic                    idle_o,

    // Post-processor
    input  logic                 list_i,
    output logic                 list_busy_o,
    input  logic [    COL_W-1:0] partial_col_i,
    input  logic [MQ_TAIL_W-1:0] partial_tail_i
);

  // CHECK-NODE UNIT WIRES
  logic [Z-1:0][APP_MAG_W-1:0] wr_mag;
  logic [Z-1:0] wr_sign;
  logic old_sel;
  logic old_valid;
  logic [ROW_W-1:0] old_row;
  logic [POS_W-1:0] old_pos;
  logic [EDGE_W-1:0] old_edge;
  logic [Z-1:0][APP_MAG_W-1:0] old_mag;
  logic [Z-1:0] old_sign;
  logic update_valid;
  logic update_first;
  logic update_last;
  logic [ROW_W-1:0] update_row;
  logic [POS_W-1:0] update_pos;
  logic [EDGE_W-1:0] update_edge;
  logic [Z-1:0][APP_W-1:0] update_value;

  // PASS PIPELINE
  dgn_ms_pass u_pass (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .offset_i        (offset_i),
      .op_valid_i      (op_valid_i),
      .op_i            (op_i),
      .wb_valid_o      (wb_valid_o),
      .wb_col_o        (wb_col_o),
      .row_done_valid_o(row_done_valid_o),
      .row_done_o      (row_done_o),
      .out_valid_o     (out_valid_o),
      .out_col_o       (out_col_o),
      .out_bits_o      (out_bits_o),
      .app_re_i        (app_re_i),
      .app_raddr_i     (app_raddr_i),
      .app_rdata_o     (app_rdata_o),
      .app_we_i        (app_we_i),
      .app_waddr_i     (app_waddr_i),
      .app_wdata_i     (app_wdata_i),
      .idle_o          (idle_o),
      .wr_mag_i        (wr_mag),
      .wr_sign_i       (wr_sign),
      .old_sel_o       (old_sel),
      .old_valid_o     (old_valid),
      .old_row_o       (old_row),
      .old_pos_o       (old_pos),
      .old_edge_o      (old_edge),
      .old_mag_i       (old_mag),
      .old_sign_i      (old_sign),
      .upd_valid_o     (update_valid),
      .upd_first_o     (update_first),
      .upd_last_o      (update_last),
      .upd_row_o       (update_row),
      .upd_pos_o       (update_pos),
      .upd_edge_o      (update_edge),
      .upd_q_o         (update_value),
      .list_i          (list_i),
      .list_busy_o     (list_busy_o),
      .partial_col_i   (partial_col_i),
      .partial_tail_i  (partial_tail_i)
  );

  // CHECK-NODE UNIT
  // The writer of the column is selected at issue, straight from the op port.
  dgn_ms_cnu u_cnu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .offset_i   (offset_i),
      .wr_sel_i   (op_valid_i),
      .wr_valid_i (op_i.writer.valid),
      .wr_row_i   (op_i.writer.row),
      .wr_pos_i   (op_i.writer.pos),
      .wr_mag_o   (wr_mag),
      .wr_sign_o  (wr_sign),
      .old_sel_i  (old_sel),
      .old_valid_i(old_valid),
      .old_row_i  (old_row),
      .old_pos_i  (old_pos),
      .old_edge_i (old_edge),
      .old_mag_o  (old_mag),
      .old_sign_o (old_sign),
      .upd_valid_i(update_valid),
      .upd_first_i(update_first),
      .upd_last_i (update_last),
      .upd_row_i  (update_row),
      .upd_pos_i  (update_pos),
      .upd_edge_i (update_edge),
      .upd_q_i    (update_value)
  );

endmodule
