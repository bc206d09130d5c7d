// Splits a stored image beat stream into information and parity columns.

`include "dgn_assert.svh"

module dgn_rate_match_in
  import dgn_pkg::*;
(
    input  logic                  clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  start_i,
    input  dgn_geom_t             geom_i,
    input  logic       [MB_W-1:0] mb_i,
    input  logic                  parity_i,
    input  logic                  beat_valid_i,
    input  dgn_rbeat_t            beat_i,
    output logic                  beat_ready_o,
    output logic                  col_valid_o,
    output dgn_col_t              col_o,
    input  logic                  col_ready_i
);

  localparam int unsigned QWORD_W = 64;
  localparam int unsigned QWORDS = Z / QWORD_W;  // 4 per column
  localparam int unsigned HOLD_W = Z - QWORD_W;  // widest tail, 24 bytes
  localparam int unsigned BYTE_IDX_W = $clog2(COL_BYTES);

  // JOB GEOMETRY
  logic                    active_q;
  logic                    parity_q;
  logic [             1:0] tail_q;  // (S+M) mod 32 in 8-byte units
  logic [       COL_W-1:0] n_info_q;
  logic [       COL_W-1:0] last_col_q;
  logic [XFER_BEATS_W-1:0] beats_q;
  logic [   COL_BYTES-1:0] keep_q;  // bytes of the last column that are not punctured

  logic [       COL_W-1:0] start_n_info;
  logic [ IMAGE_LEN_W-1:0] start_len;
  logic [XFER_BEATS_W-1:0] start_beats;
  logic [   COL_BYTES-1:0] start_keep;

  always_comb begin
    start_n_info = info_cols(geom_i);
    start_len = parity_i ? image_bytes(geom_i, mb_i) : info_bytes(geom_i);
    start_beats = XFER_BEATS_W'((start_len + IMAGE_LEN_W'(COL_BYTES - 1)) >> BYTE_IDX_W);
    for (int k = 0; k < COL_BYTES; k++) begin
      start_keep[k] = (k + 32'(geom_i.pq)) < COL_BYTES;
    end
  end

  // STREAM STATE
  logic     [XFER_BEATS_W-1:0] beat_count_q;
  logic     [       COL_W-1:0] next_col_q;
  logic     [      HOLD_W-1:0] hold_q;
  logic                        hold_err_q;
  logic                        col_valid_q;
  dgn_col_t                    col_q;

  logic                        advance;
  logic                        beats_left;
  logic                        take_beat;
  logic                        flush;
  logic                        load;
  logic                        last_beat;
  logic                        is_parity;
  logic                        is_partial;
  logic                        is_last;
  logic     [           Z-1:0] joined;
  logic     [           Z-1:0] shaped;
  logic                        shaped_err;
  logic     [      HOLD_W-1:0] hold_d;

  assign advance      = !col_valid_q || col_ready_i;
  assign beats_left   = beat_count_q != beats_q;
  assign beat_ready_o = active_q && beats_left && advance;
  assign take_beat    = beat_valid_i && beat_ready_o;
  // Every beat is in and the last parity column still waits in the tail.
  assign flush        = active_q && !beats_left && advance;
  assign load         = take_beat || flush;
  assign last_beat    = beat_count_q == beats_q - XFER_BEATS_W'(1);
  assign is_parity    = next_col_q >= COL_W'(KB);
  assign is_partial   = !is_parity && (next_col_q == n_info_q - COL_W'(1)) && (tail_q != 2'd0);
  assign is_last      = next_col_q == last_col_q;

  // Parity byte q sits at image offset S+M+q, so a parity column takes the
  // tail of the previous beat and the head of this one.
  always_comb begin
    logic [Z-1:0] source;
    source = flush ? '0 : beat_i.data;
    joined = source;
    hold_d = hold_q;
    unique case (tail_q)
      2'd1: begin
        joined = {source[QWORD_W-1:0], hold_q};
        hold_d = source[Z-1:QWORD_W];
      end
      2'd2: begin
        joined = {source[2*QWORD_W-1:0], hold_q[2*QWORD_W-1:0]};
        hold_d = {{QWORD_W{1'b0}}, source[Z-1:2*QWORD_W]};
      end
      2'd3: begin
        joined = {source[3*QWORD_W-1:0], hold_q[QWORD_W-1:0]};
        hold_d = {{2 * QWORD_W{1'b0}}, source[Z-1:3*QWORD_W]};
      end
      default: begin
        joined = source;
      end
    endcase
  end

  // Shortened and punctured bytes
  always_comb begin
    shaped     = is_parity ? joined : beat_i.data;
    shaped_err = flush ? 1'b0 : beat_i.err;
    if (is_parity && (tail_q != 2'd0)) begin
      shaped_err = shaped_err || hold_err_q;
    end
    if (is_partial) begin
      for (int q = 0; q < QWORDS; q++) begin
        if (q >= int'(tail_q)) begin
          shaped[q*QWORD_W+:QWORD_W] = '0;
        end
      end
    end
    if (is_parity && is_last) begin
      for (int k = 0; k < COL_BYTES; k++) begin
        if (!keep_q[k]) begin
          shaped[8*k+:8] = '0;
        end
      end
    end
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      parity_q     <= 1'b0;
      tail_q       <= '0;
      n_info_q     <= '0;
      last_col_q   <= '0;
      beats_q      <= '0;
      keep_q       <= '0;
      beat_count_q <= '0;
      next_col_q   <= '0;
      hold_err_q   <= 1'b0;
      col_valid_q  <= 1'b0;
    end else begin
      if (start_i) begin
        active_q     <= 1'b1;
        parity_q     <= parity_i;
        tail_q       <= geom_i.mq[1:0];
        n_info_q     <= start_n_info;
        last_col_q   <= parity_i ? COL_W'(KB - 1) + COL_W'(mb_i) : start_n_info - COL_W'(1);
        beats_q      <= start_beats;
        keep_q       <= start_keep;
        beat_count_q <= '0;
        next_col_q   <= '0;
      end else if (load) begin
        if (is_last) begin
          active_q <= 1'b0;
        end
        if (take_beat) begin
          beat_count_q <= beat_count_q + XFER_BEATS_W'(1);
          hold_err_q   <= beat_i.err;
        end
        if (!is_parity && next_col_q == n_info_q - COL_W'(1)) begin
          next_col_q <= COL_W'(KB);
        end else begin
          next_col_q <= next_col_q + COL_W'(1);
        end
      end
      if (load) begin
        col_valid_q <= 1'b1;
      end else if (col_ready_i) begin
        col_valid_q <= 1'b0;
      end
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    if (take_beat) begin
      hold_q <= hold_d;
    end
    if (load) begin
      col_q.data <= shaped;
      col_q.col  <= next_col_q;
      col_q.err  <= shaped_err;
      col_q.last <= is_last;
    end
  end

  assign col_valid_o = col_valid_q;
  assign col_o       = col_q;

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(ColValidKnown_A, col_valid_o)
  `DGN_ASSERT_KNOWN(BeatReadyKnown_A, beat_ready_o)
  `DGN_ASSERT(ColPayloadKnown_A, col_valid_o |-> !$isunknown(col_o))
  `DGN_ASSERT_HANDSHAKE(ColHandshake_A, col_valid_o, col_ready_i, col_o)
  `DGN_ASSERT_NEVER(StartWhileActive_A, start_i && active_q)
  `DGN_ASSERT(LastBeatFlagged_A, (take_beat && last_beat) |-> beat_i.last)
  `DGN_ASSERT(FlushOnlyParity_A, flush |-> (parity_q && is_last))
  `DGN_ASSERT(BeatCountBound_A, beat_count_q <= beats_q)

  `DGN_COVER(FlushColumn_C, flush)
  `DGN_COVER(ShiftedParity_C, take_beat && is_parity && tail_q != '0)
  `DGN_COVER(BackpressureStall_C, col_valid_o && !col_ready_i && beat_valid_i)

endmodule
