// Min-sum engine: one job stage from its image reads to its response.

`include "dgn_assert.svh"

module dgn_ms_decoder
  import dgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job engine
    input  logic                     cmd_valid_i,
    input  dgn_ms_cmd_t              cmd_i,
    output logic                     cmd_ready_o,
    output logic                     rsp_valid_o,
    output dgn_job_rsp_t             rsp_o,
    input  logic                     rsp_ready_i,
    input  logic                     abort_tag_valid_i,
    input  logic         [TAG_W-1:0] abort_tag_i,
    output logic                     rsp_xor_o,          // the response is an XOR job's
    output logic                     xor_commit_o,       // the running XOR job's output pass begins

    // Code table
    output logic                        ct_req_valid_o,
    output logic           [SLOT_W-1:0] ct_req_slot_o,
    output logic           [ COL_W-1:0] ct_req_col_o,
    input  logic                        ct_req_ready_i,
    input  dgn_col_circs_t              ct_rsp_circs_i,

    // Read client
    output logic       rd_req_valid_o,
    output dgn_xfer_t  rd_req_o,
    input  logic       rd_req_ready_i,
    input  logic       rd_beat_valid_i,
    input  dgn_rbeat_t rd_beat_i,
    output logic       rd_beat_ready_o,

    // Write client
    output logic       wr_req_valid_o,
    output dgn_xfer_t  wr_req_o,
    input  logic       wr_req_ready_i,
    output logic       wr_beat_valid_o,
    output dgn_wbeat_t wr_beat_o,
    input  logic       wr_beat_ready_i,
    input  logic       wr_rsp_valid_i,
    input  logic       wr_rsp_err_i,
    output logic       wr_rsp_ready_o,

    output logic busy_o
);

  localparam int unsigned OUT_CREDITS = 4;  // decision FIFO entries and sequencer credits

  // SUB-UNIT WIRES
  logic                                seq_start;
  logic             [      SLOT_W-1:0] seq_slot;
  logic             [        MB_W-1:0] seq_mb;
  dgn_geom_t                           seq_geom;
  logic             [      ITER_W-1:0] seq_cap;
  logic                                view_done;
  logic                                decode_pulse;
  logic                                decode_done;
  dgn_ms_result_t                      seq_result;
  logic                                out_pass;
  logic                                out_all;
  logic                                out_free;
  logic                                seq_abort;
  logic                                seq_busy;
  logic                                op_valid;
  dgn_ms_op_t                          op;
  logic                                wb_valid;
  logic             [       COL_W-1:0] wb_col;
  logic                                row_done_valid;
  dgn_ms_row_done_t                    row_done;
  logic             [ MS_OFFSET_W-1:0] offset;
  logic                                dec_valid;
  logic             [       COL_W-1:0] dec_col;
  logic             [           Z-1:0] dec_bits;
  logic                                app_re;
  logic             [       COL_W-1:0] app_raddr;
  logic             [APP_COUNTS_W-1:0] app_rdata;
  logic                                app_we;
  logic             [       COL_W-1:0] app_waddr;
  logic             [     Z*APP_W-1:0] app_wdata;
  logic                                datapath_idle;
  dgn_ms_op_e                          seq_pass;
  logic                                list;
  logic                                list_busy;
  logic             [       COL_W-1:0] partial_col;
  logic             [   MQ_TAIL_W-1:0] partial_tail;

  // SHELL
  dgn_ms_shell #(
      .OUT_CREDITS(OUT_CREDITS)
  ) u_shell (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_i            (cmd_i),
      .cmd_ready_o      (cmd_ready_o),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_o            (rsp_o),
      .rsp_ready_i      (rsp_ready_i),
      .rsp_xor_o        (rsp_xor_o),
      .xor_commit_o     (xor_commit_o),
      .abort_tag_valid_i(abort_tag_valid_i),
      .abort_tag_i      (abort_tag_i),
      .rd_req_valid_o   (rd_req_valid_o),
      .rd_req_o         (rd_req_o),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_beat_valid_i  (rd_beat_valid_i),
      .rd_beat_i        (rd_beat_i),
      .rd_beat_ready_o  (rd_beat_ready_o),
      .wr_req_valid_o   (wr_req_valid_o),
      .wr_req_o         (wr_req_o),
      .wr_req_ready_i   (wr_req_ready_i),
      .wr_beat_valid_o  (wr_beat_valid_o),
      .wr_beat_o        (wr_beat_o),
      .wr_beat_ready_i  (wr_beat_ready_i),
      .wr_rsp_valid_i   (wr_rsp_valid_i),
      .wr_rsp_err_i     (wr_rsp_err_i),
      .wr_rsp_ready_o   (wr_rsp_ready_o),
      .seq_start_o      (seq_start),
      .seq_slot_o       (seq_slot),
      .seq_mb_o         (seq_mb),
      .seq_geom_o       (seq_geom),
      .seq_cap_o        (seq_cap),
      .seq_view_done_i  (view_done),
      .seq_decode_o     (decode_pulse),
      .seq_pass_o       (seq_pass),
      .seq_decode_done_i(decode_done),
      .seq_result_i     (seq_result),
      .seq_out_pass_o   (out_pass),
      .seq_out_all_o    (out_all),
      .seq_out_free_o   (out_free),
      .seq_abort_o      (seq_abort),
      .seq_busy_i       (seq_busy),
      .offset_o         (offset),
      .dec_valid_i      (dec_valid),
      .dec_col_i        (dec_col),
      .dec_bits_i       (dec_bits),
      .app_re_o         (app_re),
      .app_raddr_o      (app_raddr),
      .app_rdata_i      (app_rdata),
      .app_we_o         (app_we),
      .app_waddr_o      (app_waddr),
      .app_wdata_o      (app_wdata),
      .datapath_idle_i  (datapath_idle),
      .partial_col_o    (partial_col),
      .partial_tail_o   (partial_tail),
      .busy_o           (busy_o)
  );

  // SEQUENCER AND DATAPATH
  // The sequencer samples the stage's fields with its start, from the shell's held command.
  dgn_layer_seq #(
      .OUT_CREDITS(OUT_CREDITS)
  ) u_layer_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (seq_start),
      .slot_i          (seq_slot),
      .mb_i            (seq_mb),
      .geom_i          (seq_geom),
      .cap_i           (seq_cap),
      .view_done_o     (view_done),
      .decode_i        (decode_pulse),
      .decode_done_o   (decode_done),
      .result_o        (seq_result),
      .out_pass_i      (out_pass),
      .out_all_i       (out_all),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_pass_done_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_free_i      (out_free),
      .abort_i         (seq_abort),
      .busy_o          (seq_busy),
      /* verilator lint_off PINCONNECTEMPTY */
      .edges_o         (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pass_i          (seq_pass),
      .list_o          (list),
      .list_busy_i     (list_busy),
      .ct_req_valid_o  (ct_req_valid_o),
      .ct_req_slot_o   (ct_req_slot_o),
      .ct_req_col_o    (ct_req_col_o),
      .ct_req_ready_i  (ct_req_ready_i),
      .ct_rsp_circs_i  (ct_rsp_circs_i),
      .op_valid_o      (op_valid),
      .op_o            (op),
      .wb_valid_i      (wb_valid),
      .wb_col_i        (wb_col),
      .row_done_valid_i(row_done_valid),
      .row_done_i      (row_done)
  );

  dgn_ms_datapath u_datapath (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .offset_i        (offset),
      .op_valid_i      (op_valid),
      .op_i            (op),
      .wb_valid_o      (wb_valid),
      .wb_col_o        (wb_col),
      .row_done_valid_o(row_done_valid),
      .row_done_o      (row_done),
      .out_valid_o     (dec_valid),
      .out_col_o       (dec_col),
      .out_bits_o      (dec_bits),
      .app_re_i        (app_re),
      .app_raddr_i     (app_raddr),
      .app_rdata_o     (app_rdata),
      .app_we_i        (app_we),
      .app_waddr_i     (app_waddr),
      .app_wdata_i     (app_wdata),
      .idle_o          (datapath_idle),
      .list_i          (list),
      .list_busy_o     (list_busy),
      .partial_col_i   (partial_col),
      .partial_tail_i  (partial_tail)
  );

endmodule
