// Checks the min-sum engine's answers, with and without the post-processor.
`include "dgn_assert.svh"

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
  // The sequencer and the CRC unit are cut out, so the decode results and the CRC are free.
  // A stage that post-processes sees four results: its decode, the list pass, the erase pass
  // and the re-decode.
  logic                          accept;
  logic                          decode_done;
  dgn_ms_result_t                result;
  logic                          clean_h;  // the last decode result converged
  logic        [           31:0] crc_cmd_h;  // CRC of the command taken
  logic        [           31:0] crc_h;  // CRC unit output before the response
  logic                          xor_h;  // the command taken is an XOR job
  logic                          check_h;  // and its CHECK bit
  logic                          pp_h;  // and its PP bit
  logic        [PP_WEIGHT_W-1:0] pp_wmax_h;
  logic        [     ITER_W-1:0] cap_h;
  logic        [            2:0] results_h;  // decode results since the command, up to 7
  dgn_ms_result_t                first_h;  // the stage's own decode result
  dgn_ms_result_t                last_h;  // the latest decode result

  assign accept      = cmd_valid_i && cmd_ready;
  assign decode_done = u_dut.decode_done;
  assign result      = u_dut.seq_result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_h   <= 1'b0;
      crc_cmd_h <= '0;
      crc_h     <= '0;
      xor_h     <= 1'b0;
      check_h   <= 1'b0;
      pp_h      <= 1'b0;
      pp_wmax_h <= '0;
      cap_h     <= '0;
      results_h <= '0;
      first_h   <= '0;
      last_h    <= '0;
    end else begin
      if (accept) begin
        clean_h   <= 1'b0;
        crc_cmd_h <= cmd_i.crc;
        xor_h     <= cmd_i.stage == STAGE_XOR;
        check_h   <= cmd_i.check;
        pp_h      <= cmd_i.pp;
        pp_wmax_h <= cmd_i.pp_wmax;
        cap_h     <= cmd_i.cap;
        results_h <= '0;
        first_h   <= '0;
        last_h    <= '0;
      end else if (decode_done) begin
        clean_h <= result.converged && !result.aborted;
        last_h  <= result;
        if (results_h == '0) begin
          first_h <= result;
        end
        if (results_h != '1) begin
          results_h <= results_h + 3'd1;
        end
      end
      if (!rsp_valid) begin
        crc_h <= u_dut.u_shell.u_output.crc;
      end
    end
  end

  // Post-processor trigger of the stage's own result
  logic first_trigger;

  assign first_trigger = (results_h != '0) && !first_h.converged && !first_h.aborted
      && (first_h.synd_weight != '0)
      && (first_h.synd_weight <= SYND_WEIGHT_W'(pp_wmax_h));

  // PROPERTIES
  logic answered_ok;
  logic crc_matched;
  logic decoded;
  logic no_pp;
  logic prop_clean;
  logic prop_crc;
  logic prop_xor;
  logic prop_flag;
  logic prop_pp_redecode;
  logic prop_pp_trigger;
  logic prop_pp_weight;
  logic prop_pp_iterations;
  logic prop_pp_off;
  logic prop_pp_error;
  logic pp_decoded;

  assign answered_ok = rsp_valid && (rsp.status == ST_OK);
  assign crc_matched = (crc_h == crc_cmd_h) && (rsp.crc == crc_cmd_h);
  assign decoded     = rsp.status inside {ST_OK, ST_CRC_MISMATCH, ST_UNCORRECTABLE};
  assign no_pp       = !pp_h || xor_h || ((results_h != '0) && !first_trigger);

  assign prop_clean  = !answered_ok || xor_h || clean_h;
  assign prop_crc    = !answered_ok || xor_h || crc_matched;
  assign prop_xor    = !(answered_ok && xor_h && check_h) || crc_matched;
  assign prop_flag   = !rsp_valid || (rsp_xor == xor_h);

  // Post-processed answers
  // A post-processor that started and then met a read or write error reports PP with its
  // error status and no decode fields.
  assign pp_decoded = rsp_valid && rsp.pp && decoded;
  assign prop_pp_redecode = !pp_decoded || ((results_h == 3'd4) && !last_h.aborted
      && ((rsp.status == ST_UNCORRECTABLE)
          ? (!last_h.converged && (rsp.synd_weight == last_h.synd_weight))
          : last_h.converged));
  assign prop_pp_trigger = !(rsp_valid && rsp.pp) || (pp_h && !xor_h && first_trigger);
  assign prop_pp_weight = !pp_decoded
      || (SYND_WEIGHT_W'(rsp.pp_weight) == first_h.synd_weight);
  assign prop_pp_iterations = !pp_decoded
      || (rsp.iterations == ITER_COUNT_W'(cap_h) + last_h.iterations);
  assign prop_pp_error = !(rsp_valid && rsp.pp && !decoded)
      || ((rsp.status inside {ST_READ_ERROR, ST_WRITE_ERROR}) && (rsp.pp_weight == '0)
          && (rsp.iterations == '0));

  // Answers without the post-processor
  assign prop_pp_off = !(rsp_valid && no_pp)
      || (!rsp.pp && (rsp.pp_weight == '0) && (results_h <= 3'd1)
          && (!decoded || (rsp.iterations == first_h.iterations))
          && ((rsp.status != ST_UNCORRECTABLE)
              || (!first_h.converged && (rsp.synd_weight == first_h.synd_weight))));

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
      pp_redecode_f : assert (prop_pp_redecode);
      pp_trigger_f : assert (prop_pp_trigger);
      pp_weight_f : assert (prop_pp_weight);
      pp_iterations_f : assert (prop_pp_iterations);
      pp_off_f : assert (prop_pp_off);
      pp_error_f : assert (prop_pp_error);

      ok_c : cover (answered_ok && !xor_h);
      crc_mismatch_c : cover (rsp_valid && !xor_h && (rsp.status == ST_CRC_MISMATCH));
      uncorrectable_c : cover (rsp_valid && (rsp.status == ST_UNCORRECTABLE));
      xor_ok_c : cover (answered_ok && xor_h && check_h);
      xor_mismatch_c : cover (rsp_valid && xor_h && (rsp.status == ST_CRC_MISMATCH));
      pp_ok_c : cover (answered_ok && rsp.pp);
      pp_mismatch_c : cover (rsp_valid && rsp.pp && (rsp.status == ST_CRC_MISMATCH));
      pp_failed_c : cover (rsp_valid && rsp.pp && (rsp.status == ST_UNCORRECTABLE));
      pp_error_c : cover (rsp_valid && rsp.pp && !decoded);
      pp_off_c : cover (rsp_valid && pp_h && !xor_h && (rsp.status == ST_UNCORRECTABLE) && !rsp.pp);
    end
  end
`endif

  // CONCURRENT FORM
  `DGN_ASSERT(PpRedecode_A, prop_pp_redecode)
  `DGN_ASSERT(PpTrigger_A, prop_pp_trigger)
  `DGN_ASSERT(PpWeight_A, prop_pp_weight)
  `DGN_ASSERT(PpIterations_A, prop_pp_iterations)
  `DGN_ASSERT(PpOff_A, prop_pp_off)
  `DGN_ASSERT(PpError_A, prop_pp_error)

endmodule
