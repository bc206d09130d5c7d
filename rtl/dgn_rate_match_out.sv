// Packs information and parity columns into the stored byte stream.

`include "dgn_assert.svh"

module dgn_rate_match_out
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
    input  logic                  col_valid_i,
    input  dgn_col_t              col_i,
    output logic                  col_ready_o,
    output logic                  beat_valid_o,
    output dgn_wbeat_t            beat_o,
    input  logic                  beat_ready_i
);

  localparam int unsigned QWORD_W = 64;
  localparam int unsigned HOLD_W = Z - QWORD_W;  // widest tail, 24 bytes
  localparam int unsigned BYTE_IDX_W = $clog2(COL_BYTES);

  // JOB GEOMETRY
  logic                    merge_q;  // parity follows a partial column
  logic [             1:0] tail_q;  // (S+M) mod 32 in 8-byte units
  logic [       COL_W-1:0] n_info_q;
  logic [       COL_W-1:0] last_col_q;
  logic [XFER_BEATS_W-1:0] beats_q;
  logic [  AXI_STRB_W-1:0] last_strb_q;

  logic [       COL_W-1:0] start_n_info;
  logic [ IMAGE_LEN_W-1:0] start_len;
  logic [XFER_BEATS_W-1:0] start_beats;
  logic [  AXI_STRB_W-1:0] start_strb;

  always_comb begin
    start_n_info = info_cols(geom_i);
    start_len = parity_i ? image_bytes(geom_i, mb_i) : info_bytes(geom_i);
    start_beats = XFER_BEATS_W'((start_len + IMAGE_LEN_W'(COL_BYTES - 1)) >> BYTE_IDX_W);
    for (int k = 0; k < AXI_STRB_W; k++) begin
      start_strb[k] = (start_len[BYTE_IDX_W-1:0] == '0) || (k < int'(start_len[BYTE_IDX_W-1:0]));
    end
  end

  // STREAM STATE
  logic                          cols_active_q;
  logic       [       COL_W-1:0] next_col_q;
  logic       [XFER_BEATS_W-1:0] beat_count_q;
  logic       [      HOLD_W-1:0] hold_q;
  logic                          beat_valid_q;
  dgn_wbeat_t                    beat_q;

  logic                          advance;
  logic                          beats_left;
  logic                          take_col;
  logic                          flush;
  logic                          emit;
  logic                          last_beat;
  logic                          is_parity;
  logic                          is_partial;
  logic                          is_last;
  logic                          col_emits;
  logic       [           Z-1:0] joined;
  logic       [      HOLD_W-1:0] hold_d;

  assign advance     = !beat_valid_q || beat_ready_i;
  assign beats_left  = beat_count_q != beats_q;
  assign col_ready_o = cols_active_q && advance;
  assign take_col    = col_valid_i && col_ready_o;
  // Columns are done and the tail of the last parity column is still held.
  assign flush       = !cols_active_q && beats_left && advance;
  assign last_beat   = beat_count_q == beats_q - XFER_BEATS_W'(1);
  assign is_parity   = next_col_q >= COL_W'(KB);
  assign is_partial  = !is_parity && (next_col_q == n_info_q - COL_W'(1)) && (tail_q != 2'd0);
  assign is_last     = next_col_q == last_col_q;

  // The partial column waits for the head of p0. A wholly punctured last
  // column has no beat of its own.
  always_comb begin
    if (merge_q && (is_partial || is_parity)) begin
      col_emits = !is_partial;
    end else begin
      col_emits = beats_left;
    end
  end
  assign emit = (take_col && col_emits) || flush;

  // Byte realignment
  always_comb begin
    logic [Z-1:0] source;
    source = flush ? '0 : col_i.data;
    joined = source;
    hold_d = hold_q;
    if (merge_q && (flush || is_partial || is_parity)) begin
      unique case (tail_q)
        2'd1: begin
          joined = {source[3*QWORD_W-1:0], hold_q[QWORD_W-1:0]};
          hold_d = is_partial ? {{2 * QWORD_W{1'b0}}, source[QWORD_W-1:0]}
                              : {{2 * QWORD_W{1'b0}}, source[Z-1:3*QWORD_W]};
        end
        2'd2: begin
          joined = {source[2*QWORD_W-1:0], hold_q[2*QWORD_W-1:0]};
          hold_d = is_partial ? {{QWORD_W{1'b0}}, source[2*QWORD_W-1:0]}
                              : {{QWORD_W{1'b0}}, source[Z-1:2*QWORD_W]};
        end
        2'd3: begin
          joined = {source[QWORD_W-1:0], hold_q};
          hold_d = is_partial ? source[3*QWORD_W-1:0] : source[Z-1:QWORD_W];
        end
        default: begin
          joined = source;
        end
      endcase
    end
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q       <= 1'b0;
      tail_q        <= '0;
      n_info_q      <= '0;
      last_col_q    <= '0;
      beats_q       <= '0;
      last_strb_q   <= '0;
      cols_active_q <= 1'b0;
      next_col_q    <= '0;
      beat_count_q  <= '0;
      beat_valid_q  <= 1'b0;
    end else begin
      if (start_i) begin
        merge_q       <= parity_i && (geom_i.mq[1:0] != 2'd0);
        tail_q        <= geom_i.mq[1:0];
        n_info_q      <= start_n_info;
        last_col_q    <= parity_i ? COL_W'(KB - 1) + COL_W'(mb_i) : start_n_info - COL_W'(1);
        beats_q       <= start_beats;
        last_strb_q   <= start_strb;
        cols_active_q <= 1'b1;
        next_col_q    <= '0;
        beat_count_q  <= '0;
      end else begin
        if (take_col) begin
          if (is_last) begin
            cols_active_q <= 1'b0;
          end
          if (!is_parity && next_col_q == n_info_q - COL_W'(1)) begin
            next_col_q <= COL_W'(KB);
          end else begin
            next_col_q <= next_col_q + COL_W'(1);
          end
        end
        if (emit) begin
          beat_count_q <= beat_count_q + XFER_BEATS_W'(1);
        end
      end
      if (emit) begin
        beat_valid_q <= 1'b1;
      end else if (beat_ready_i) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    if (take_col) begin
      hold_q <= hold_d;
    end
    if (emit) begin
      beat_q.data <= joined;
      beat_q.strb <= last_beat ? last_strb_q : '1;
      beat_q.last <= last_beat;
    end
  end

  // The error flag is handled by the producer, which owns the job status.
  logic unused_col_err;
  assign unused_col_err = col_i.err;

  assign beat_valid_o   = beat_valid_q;
  assign beat_o         = beat_q;

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(BeatValidKnown_A, beat_valid_o)
  `DGN_ASSERT_KNOWN(ColReadyKnown_A, col_ready_o)
  `DGN_ASSERT(BeatPayloadKnown_A, beat_valid_o |-> !$isunknown(beat_o))
  `DGN_ASSERT_HANDSHAKE(BeatHandshake_A, beat_valid_o, beat_ready_i, beat_o)
  `DGN_ASSERT_NEVER(StartWhileActive_A, start_i && (cols_active_q || beats_left))
  `DGN_ASSERT(ColumnOrder_A, take_col |-> (col_i.col == next_col_q))
  `DGN_ASSERT(ColumnLast_A, take_col |-> (col_i.last == is_last))
  `DGN_ASSERT(BeatCountBound_A, beat_count_q <= beats_q)
  `DGN_ASSERT(LastBeatAtEnd_A,
              (emit && last_beat) |-> (flush || (take_col && is_last) || (is_parity && !merge_q)))

  `DGN_COVER(FlushBeat_C, flush)
  `DGN_COVER(DroppedColumn_C, take_col && !col_emits)
  `DGN_COVER(BackpressureStall_C, beat_valid_o && !beat_ready_i && col_valid_i)

endmodule
