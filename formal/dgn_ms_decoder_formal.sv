// Checks that a min-sum stage answers OK only after a converged decode and a matching CRC.

module dgn_ms_decoder_formal
  import dgn_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       cmd_valid_i,
    input dgn_ms_cmd_t                cmd_i,
    input logic                       rsp_ready_i,
    input logic                       abort_tag_valid_i,
    input logic           [TAG_W-1:0] abort_tag_i,
    input logic                       ct_req_ready_i,
    input dgn_col_circs_t             ct_rsp_circs_i,
    input logic                       rd_req_ready_i,
    input logic                       rd_beat_valid_i,
    input dgn_rbeat_t                 rd_beat_i,
    input logic                       wr_req_ready_i,
    input logic                       wr_beat_ready_i,
    input logic                       wr_rsp_valid_i,
    input logic                       wr_rsp_err_i
);

  // DECODER
  logic                      cmd_ready;
  logic                      rsp_valid;
  dgn_job_rsp_t              rsp;
  logic                      ct_req_valid;
  logic         [SLOT_W-1:0] ct_req_slot;
  logic         [ COL_W-1:0] ct_req_col;
  logic                      rd_req_valid;
  dgn_xfer_t                 rd_req;
  logic                      rd_beat_ready;
  logic                      wr_req_valid;
  dgn_xfer_t                 wr_req;
  logic                      wr_beat_valid;
  dgn_wbeat_t                wr_beat;
  logic                      wr_rsp_ready;
  logic                      busy;
  logic                      rsp_xor;
  logic                      xor_commit;

  dgn_ms_decoder u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_i            (cmd_i),
      .cmd_ready_o      (cmd_ready),
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .rsp_ready_i      (rsp_ready_i),
      .abort_tag_valid_i(abort_tag_valid_i),
      .abort_tag_i      (abort_tag_i),
      .rsp_xor_o        (rsp_xor),
      .xor_commit_o     (xor_commit),
      .ct_req_valid_o   (ct_req_valid),
      .ct_req_slot_o    (ct_req_slot),
      .ct_req_col_o     (ct_req_col),
      .ct_req_ready_i   (ct_req_ready_i),
      .ct_rsp_circs_i   (ct_rsp_circs_i),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_o         (rd_req),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_beat_valid_i  (rd_beat_valid_i),
      .rd_beat_i        (rd_beat_i),
      .rd_beat_ready_o  (rd_beat_ready),
      .wr_req_valid_o   (wr_req_valid),
      .wr_req_o         (wr_req),
      .wr_req_ready_i   (wr_req_ready_i),
      .wr_beat_valid_o  (wr_beat_valid),
      .wr_beat_o        (wr_beat),
      .wr_beat_ready_i  (wr_beat_ready_i),
      .wr_rsp_valid_i   (wr_rsp_valid_i),
      .wr_rsp_err_i     (wr_rsp_err_i),
      .wr_rsp_ready_o   (wr_rsp_ready),
      .busy_o           (busy)
  );

  // REFERENCE
  // The sequencer and the CRC unit are cut out, so the decode result and the CRC are free.
  logic        accept;
  logic        decode_done;
  logic        clean_h;  // the stage's decode converged
  logic [31:0] crc_cmd_h;  // CRC of the command taken
  logic [31:0] crc_h;  // CRC unit output before the response
  logic        xor_h;  // the command taken is an XOR job
  logic        check_h;  // and its CHECK bit

  assign accept      = cmd_valid_i && cmd_ready;
  assign decode_done = u_dut.decode_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_h   <= 1'b0;
      crc_cmd_h <= '0;
      crc_h     <= '0;
      xor_h     <= 1'b0;
      check_h   <= 1'b0;
    end else begin
      if (accept) begin
        clean_h   <= 1'b0;
        crc_cmd_h <= cmd_i.crc;
        xor_h     <= cmd_i.stage == STAGE_XOR;
        check_h   <= cmd_i.check;
      end else if (decode_done) begin
        clean_h <= u_dut.seq_result.converged && !u_dut.seq_result.aborted;
      end
      if (!rsp_valid) begin
        crc_h <= u_dut.u_shell.u_output.crc;
      end
    end
  end

  // PROPERTIES
  logic answered_ok;
  logic crc_matched;
  logic prop_clean;
  logic prop_crc;
  logic prop_xor;
  logic prop_flag;

  assign answered_ok = rsp_valid && (rsp.status == ST_OK);
  assign crc_matched = (crc_h == crc_cmd_h) && (rsp.crc == crc_cmd_h);
  assign prop_clean  = !answered_ok || xor_h || clean_h;
  assign prop_crc    = !answered_ok || xor_h || crc_matched;
  assign prop_xor    = !(answered_ok && xor_h && check_h) || crc_matched;
  assign prop_flag   = !rsp_valid || (rsp_xor == xor_h);

`ifdef FORMAL
  // Reset in the first cycle
  logic f_started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
  end

  // The sequencer reports a result only in the decode state after its decode command, which
  // DecodeDoneExpected_A checks in simulation.
  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
    end
    assume (!decode_done || ((u_dut.u_shell.state_q == MS_DECODE) && u_dut.u_shell.decode_sent_q));
  end

  always_ff @(posedge clk_i) begin
    if (f_started_q && rst_ni) begin
      clean_f : assert (prop_clean);
      crc_f : assert (prop_crc);
      xor_f : assert (prop_xor);
      flag_f : assert (prop_flag);

      ok_c : cover (answered_ok && !xor_h);
      crc_mismatch_c : cover (rsp_valid && !xor_h && (rsp.status == ST_CRC_MISMATCH));
      uncorrectable_c : cover (rsp_valid && (rsp.status == ST_UNCORRECTABLE));
      xor_ok_c : cover (answered_ok && xor_h && check_h);
      xor_mismatch_c : cover (rsp_valid && xor_h && (rsp.status == ST_CRC_MISMATCH));
    end
  end
`endif

endmodule
