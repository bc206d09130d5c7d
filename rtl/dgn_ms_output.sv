// Min-sum output and count passes and the response of a stage.

`include "dgn_assert.svh"

module dgn_ms_output
  import dgn_pkg::*;
#(
    parameter int unsigned OUT_CREDITS = 4  // decision FIFO entries and sequencer credits
) (
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Stage control
    input  dgn_ms_state_e state_i,
    input  logic          cmd_valid_i,
    input  logic          drained_i,
    input  logic          output_start_i,
    input  logic          count_start_i,
    output logic          out_start_o,
    output logic          out_phase_o,
    output logic          out_free_o,
    output logic          dec_room_o,      // two decision FIFO entries free
    output logic          count_done_o,
    output logic          writes_idle_o,

    // Stage
    input logic           [COL_W-1:0] last_info_i,
    input logic           [COL_W-1:0] last_parity_i,
    input dgn_ms_job_t                job_i,
    input logic                       aborted_i,
    input logic                       bad_desc_i,
    input logic                       rd_err_i,
    input logic                       decode_done_i,
    input dgn_ms_result_t             result_i,
    input logic                       pp_i,         // the post-processor ran
    input logic [PP_WEIGHT_W-1:0]     pp_weight_i,

    // Decisions from the datapath
    input logic         dec_valid_i,
    input logic [Z-1:0] dec_bits_i,

    // Image columns of the count pass
    input  logic     col_valid_i,
    input  dgn_col_t col_i,
    input  logic     pass_count_i,
    output logic     decisions_valid_o,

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

    output dgn_job_rsp_t rsp_o
);

  localparam int unsigned FIFO_COUNT_W = $clog2(OUT_CREDITS + 1);
  localparam int unsigned QWORD_W = 64;
  localparam int unsigned QWORDS = Z / QWORD_W;
  localparam int unsigned TAIL_W = 2;  // quadwords of a partial column
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = Z / CHUNK_W;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_W + 1);
  localparam int unsigned COL_COUNT_W = $clog2(Z + 1);
  localparam logic [COL_W-1:0] ColP0 = COL_W'(KB);

  logic              accept;
  logic [TAIL_W-1:0] tail;

  assign accept = cmd_valid_i && (state_i == MS_IDLE);
  assign tail   = job_i.geom.mq[TAIL_W-1:0];

  // DECODE RESULT
  dgn_ms_result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      if (accept) begin
        result_q <= '0;
      end
      if (decode_done_i) begin
        result_q <= result_i;
      end
      // An XOR job has no decode, and its output pass stands for a converged one.
      if (output_start_i && job_i.xor_job) begin
        result_q.converged <= 1'b1;
      end
    end
  end

  // DECISION COLUMNS
  // The datapath cannot stall its decisions, and the sequencer issues an output op only
  // against a free entry here.
  logic                    fifo_in_ready;
  logic                    fifo_valid;
  logic [           Z-1:0] fifo_bits;
  logic                    fifo_pop;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic                    out_phase_q;
  logic                    out_start_q;
  logic                    rmo_col_ready;
  logic                    out_pop;
  logic                    take_count;
  logic [       COL_W-1:0] pop_col_q;
  logic                    pop_last_info;

  assign take_count = col_valid_i && pass_count_i && fifo_valid;
  assign out_pop = out_phase_q && fifo_valid && rmo_col_ready;
  assign fifo_pop = out_pop || take_count;
  assign pop_last_info = pop_col_q == last_info_i;

  dgn_fifo #(
      .WIDTH(Z),
      .DEPTH(OUT_CREDITS)
  ) u_decisions (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (dec_valid_i),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (dec_bits_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_bits),
      .count_o    (fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_col_q <= '0;
    end else if (out_start_q || count_start_i) begin
      pop_col_q <= '0;
    end else if (fifo_pop) begin
      pop_col_q <= pop_last_info ? ColP0 : pop_col_q + COL_W'(1);
    end
  end

  assign decisions_valid_o = fifo_valid;
  assign out_free_o        = fifo_pop;
  assign dec_room_o        = fifo_count < FIFO_COUNT_W'(OUT_CREDITS - 1);

  // OUTPUT PASS
  dgn_col_t               out_col;
  logic                   wr_req_valid_q;
  logic                   wr_open_q;
  logic                   wr_err_q;
  logic                   rmo_beat_valid;
  logic     [CRC_LAT-1:0] crc_settle_q;
  logic     [       31:0] crc;

  always_comb begin
    out_col      = '0;
    out_col.data = fifo_bits;
    out_col.col  = pop_col_q;
    out_col.last = pop_last_info;
  end

  dgn_rate_match_out u_rate_match_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (out_start_q),
      .geom_i      (job_i.geom),
      .mb_i        (job_i.mb),
      .parity_i    (1'b0),
      .col_valid_i (fifo_valid && out_phase_q),
      .col_i       (out_col),
      .col_ready_o (rmo_col_ready),
      .beat_valid_o(rmo_beat_valid),
      .beat_o      (wr_beat_o),
      .beat_ready_i(wr_beat_ready_i && !wr_req_valid_q)
  );

  dgn_crc32 u_crc32 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .init_i  (out_pop && (pop_col_q == '0)),
      .valid_i (out_pop),
      .data_i  (fifo_bits),
      .qwords_i((pop_last_info && (tail != '0)) ? {1'b0, tail} : 3'(QWORDS)),
      .crc_o   (crc)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_start_q    <= 1'b0;
      out_phase_q    <= 1'b0;
      wr_req_valid_q <= 1'b0;
      wr_open_q      <= 1'b0;
      wr_err_q       <= 1'b0;
      crc_settle_q   <= '0;
    end else begin
      out_start_q  <= output_start_i;
      crc_settle_q <= {crc_settle_q[CRC_LAT-2:0], out_pop && pop_last_info};
      if (output_start_i) begin
        out_phase_q <= 1'b1;
      end else if (out_pop && pop_last_info) begin
        out_phase_q <= 1'b0;
      end
      if (output_start_i) begin
        wr_req_valid_q <= 1'b1;
      end else if (wr_req_ready_i) begin
        wr_req_valid_q <= 1'b0;
      end
      if (output_start_i) begin
        wr_open_q <= 1'b1;
      end else if (wr_rsp_valid_i) begin
        wr_open_q <= 1'b0;
      end
      if (accept) begin
        wr_err_q <= 1'b0;
      end else if (wr_rsp_valid_i && wr_rsp_ready_o && wr_rsp_err_i) begin
        wr_err_q <= 1'b1;
      end
    end
  end

  assign wr_req_valid_o  = wr_req_valid_q;
  assign wr_req_o        = '{addr: job_i.dst, beats: XFER_BEATS_W'(last_info_i) + XFER_BEATS_W'(1)};
  assign wr_beat_valid_o = rmo_beat_valid && !wr_req_valid_q;
  assign wr_rsp_ready_o  = wr_open_q;
  assign out_start_o     = out_start_q;
  assign out_phase_o     = out_phase_q;
  assign writes_idle_o   = !wr_open_q && (crc_settle_q == '0);

  // COUNT PASS
  // Stored bits whose decision differs from image 0, over three pipeline stages.
  logic [                Z-1:0]                    stored;
  logic [           CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_ones;
  logic [           CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_count_q;
  logic [      COL_COUNT_W-1:0]                    col_count;
  logic [      COL_COUNT_W-1:0]                    col_count_q;
  logic [                  1:0]                    count_valid_q;
  logic [                  1:0]                    count_last_q;
  logic                                            count_done_q;
  logic [CORRECTED_COUNT_W-1:0]                    corrected_q;
  logic                                            count_partial;
  logic                                            count_parity;

  assign count_partial = (col_i.col == last_info_i) && (tail != '0);
  assign count_parity  = col_i.col == last_parity_i;

  always_comb begin
    for (int b = 0; b < Z; b++) begin
      stored[b] = !(count_partial && ((b / QWORD_W) >= int'(tail)))
          && !(count_parity && (((Z - 1 - b) / 8) < int'(job_i.geom.pq)));
    end
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_ones[c] = '0;
      for (int b = 0; b < CHUNK_W; b++) begin
        chunk_ones[c] = chunk_ones[c] + CHUNK_COUNT_W'((col_i.data[c*CHUNK_W+b]
            ^ fifo_bits[c*CHUNK_W+b]) && stored[c*CHUNK_W+b]);
      end
    end
    col_count = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      col_count = col_count + COL_COUNT_W'(chunk_count_q[c]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_count) begin
      chunk_count_q <= chunk_ones;
    end
    if (count_valid_q[0]) begin
      col_count_q <= col_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= '0;
      count_last_q  <= '0;
      count_done_q  <= 1'b0;
      corrected_q   <= '0;
    end else begin
      count_valid_q <= {count_valid_q[0], take_count};
      count_last_q  <= {count_last_q[0], take_count && col_i.last};
      if (accept || count_start_i) begin
        count_done_q <= 1'b0;
        corrected_q  <= '0;
      end else begin
        if (count_valid_q[1]) begin
          corrected_q <= corrected_q + CORRECTED_COUNT_W'(col_count_q);
        end
        if (count_last_q[1]) begin
          count_done_q <= 1'b1;
        end
      end
    end
  end

  assign count_done_o = count_done_q;

  // RESPONSE
  // After the post-processor, ITERATIONS adds the stage's cap to the re-decode's iterations.
  dgn_job_rsp_t                       rsp_q;
  dgn_job_rsp_t                       rsp_d;
  logic         [ITER_COUNT_W-1:0]    pp_iterations;
  logic         [ PP_WEIGHT_W-1:0]    pp_weight;

  assign pp_iterations = pp_i ? ITER_COUNT_W'(job_i.cap) : '0;
  assign pp_weight     = pp_i ? pp_weight_i : '0;

  always_comb begin
    rsp_d     = '0;
    rsp_d.tag = job_i.tag;
    if (bad_desc_i) begin
      rsp_d.status = ST_BAD_DESC;
    end else if (aborted_i || result_q.aborted) begin
      rsp_d.status = ST_ABORTED;
    end else if (rd_err_i) begin
      rsp_d.status = ST_READ_ERROR;
      rsp_d.pp     = pp_i;
    end else if (!result_q.converged) begin
      rsp_d.status      = ST_UNCORRECTABLE;
      rsp_d.iterations  = result_q.iterations + pp_iterations;
      rsp_d.synd_weight = result_q.synd_weight;
      rsp_d.pp          = pp_i;
      rsp_d.pp_weight   = pp_weight;
    end else if (wr_err_q) begin
      rsp_d.status = ST_WRITE_ERROR;
      rsp_d.pp     = pp_i;
    end else begin
      rsp_d.status     = (crc == job_i.crc) ? ST_OK : ST_CRC_MISMATCH;
      rsp_d.iterations = result_q.iterations + pp_iterations;
      rsp_d.pp         = pp_i;
      rsp_d.pp_weight  = pp_weight;
      rsp_d.corrected  = corrected_q;
      rsp_d.crc        = crc;
      if (!job_i.check) begin
        rsp_d.status = ST_OK;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if ((state_i == MS_FINISH) && drained_i) begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_o = rsp_q;

  logic unused_signals;
  assign unused_signals = ^{job_i.slot, job_i.img0, job_i.llr, job_i.offset, col_i.err};

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(WrReqValidKnown_A, wr_req_valid_o)
  `DGN_ASSERT_KNOWN(WrBeatValidKnown_A, wr_beat_valid_o)
  `DGN_ASSERT_HANDSHAKE(WrReqHandshake_A, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `DGN_ASSERT_HANDSHAKE(WrBeatHandshake_A, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o)
  `DGN_ASSERT(WrRspExpected_A, wr_rsp_valid_i |-> wr_open_q)
  `DGN_ASSERT(WritesDrainedAtResponse_A, (state_i == MS_RESPOND) |-> !wr_open_q)
  `DGN_ASSERT_NEVER(DecisionOverflow_A, dec_valid_i && !fifo_in_ready)
  `DGN_ASSERT(CountPairsColumns_A, take_count |-> (col_i.col == pop_col_q))

`ifndef SYNTHESIS
  // Stage converged and CRC at the finish
  logic clean_q;
  logic crc_matched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_q       <= 1'b0;
      crc_matched_q <= 1'b0;
    end else begin
      if (accept) begin
        clean_q <= 1'b0;
      end else if (decode_done_i) begin
        clean_q <= result_i.converged && !result_i.aborted;
      end
      if (state_i == MS_FINISH) begin
        crc_matched_q <= crc == job_i.crc;
      end
    end
  end
`endif

  // A stage answers OK only if its decode converged and the CRC of its output matched.
  `DGN_ASSERT(
      CorrectedOnlyClean_A,
      ((state_i == MS_RESPOND) && (rsp_o.status == ST_OK) && !job_i.xor_job) |-> (clean_q && crc_matched_q && (rsp_o.crc == job_i.crc)))
  // An XOR job with CHECK set answers OK only if the CRC of its output matched.
  `DGN_ASSERT(
      XorCheckedOnlyMatch_A,
      ((state_i == MS_RESPOND) && (rsp_o.status == ST_OK) && job_i.xor_job && job_i.check) |-> (crc_matched_q && (rsp_o.crc == job_i.crc)))
  `DGN_ASSERT(DecodeStagesChecked_A, (state_i != MS_IDLE) |-> (job_i.check || job_i.xor_job))

  `DGN_COVER(WriteError_C, wr_rsp_valid_i && wr_rsp_err_i)
  `DGN_COVER(DecisionsFull_C, !fifo_in_ready)
  `DGN_COVER(XorCrcMismatch_C,
             (state_i == MS_RESPOND) && job_i.xor_job && (rsp_o.status == ST_CRC_MISMATCH))
  `DGN_COVER(
      XorUnchecked_C,
      (state_i == MS_RESPOND) && job_i.xor_job && !job_i.check && (rsp_o.status == ST_OK) && (rsp_o.crc != job_i.crc))

endmodule
