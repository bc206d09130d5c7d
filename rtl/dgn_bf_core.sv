// Eight-column bit-flipping core: syndrome sets, punctured start, iterations, stop rule and syndrome weight.

`include "dgn_assert.svh"

module dgn_bf_core
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Job
    input  logic                          start_i,
    input  logic                          estimate_i,    // punctured start and weight only
    input  logic                          set_i,
    input  logic      [       SLOT_W-1:0] slot_i,
    input  logic      [         MB_W-1:0] mb_i,
    input  dgn_geom_t                     geom_i,
    input  logic      [   BF_SCHED_W-1:0] thresholds_i,
    input  logic      [       ITER_W-1:0] cap_i,
    output logic                          busy_o,
    output logic                          done_o,
    output logic                          converged_o,
    output logic      [ ITER_COUNT_W-1:0] iterations_o,
    output logic      [SYND_WEIGHT_W-1:0] synd_weight_o,

    // Code table
    output logic           [   SLOT_W-1:0] ct_bf_slot_o,
    output logic           [BF_WORD_W-1:0] ct_bf_word_o,
    input  dgn_col_circs_t [ BF_LANES-1:0] ct_bf_circs_i,

    // Syndrome builder of the loader
    input  logic                   syn_clear_i,
    input  logic                   syn_ld_valid_i,
    input  logic                   syn_ld_set_i,
    input  dgn_col_circs_t         syn_ld_circs_i,
    input  logic           [Z-1:0] syn_ld_data_i,
    output logic                   syn_set_o,

    // Flip plane
    output logic                        fp_clear_o,
    output logic [BF_WORD_W-1:0]        fp_rd_word_o,
    input  logic [ BF_LANES-1:0][Z-1:0] fp_rd_data_i,
    output logic                        fp_wr_valid_o,
    output logic [BF_WORD_W-1:0]        fp_wr_word_o,
    output logic [ BF_LANES-1:0][Z-1:0] fp_wr_flips_o
);

  localparam int unsigned LaneW = $clog2(BF_LANES);
  localparam int unsigned PopW = $clog2(Z) + 1;
  localparam int unsigned DrainLoop = 3;  // decide, write back, zero check
  localparam int unsigned DrainPunct = 1;
  localparam logic [COL_W-1:0] ColP0 = COL_W'(KB);
  localparam logic [BF_WORD_W-1:0] ParityWord = BF_WORD_W'(BF_PARITY_WORD);

  typedef enum logic [2:0] {
    CORE_IDLE,
    CORE_CLEAR,
    CORE_PUNCT,
    CORE_DRAIN,
    CORE_CHECK,
    CORE_ITER,
    CORE_WEIGHT,
    CORE_DONE
  } core_state_e;

  // JOB REGISTERS
  core_state_e                   state_q;
  core_state_e                   state_d;
  logic                          set_q;
  logic        [     SLOT_W-1:0] slot_q;
  logic        [       MB_W-1:0] mb_q;
  logic        [      COL_W-1:0] n_info_q;
  logic        [COL_BYTES_W-1:0] tail_bytes_q;  // stored bytes of a partial last info column
  logic        [       PQ_W-1:0] pq_q;
  logic        [ BF_SCHED_W-1:0] thresholds_q;
  logic        [     ITER_W-1:0] cap_q;

  logic        [      COL_W-1:0] n_info_start;

  assign n_info_start = info_cols(geom_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q        <= 1'b0;
      slot_q       <= '0;
      mb_q         <= '0;
      n_info_q     <= '0;
      tail_bytes_q <= '0;
      pq_q         <= '0;
      thresholds_q <= '0;
      cap_q        <= '0;
    end else if (start_i && state_q == CORE_IDLE) begin
      set_q        <= set_i;
      slot_q       <= slot_i;
      mb_q         <= mb_i;
      n_info_q     <= n_info_start;
      tail_bytes_q <= COL_BYTES_W'({geom_i.mq[1:0], 3'b000});
      pq_q         <= geom_i.pq;
      thresholds_q <= thresholds_i;
      cap_q        <= estimate_i ? '0 : cap_i;
    end
  end

  // SYNDROME SETS
  logic                     syn_active;
  logic                     syn_valid;
  logic [MB_MAX-1:0][Z-1:0] syn_update;
  (* keep *) logic          syn_set_q;
  logic [MB_MAX-1:0][Z-1:0] syndrome;
  logic [MB_MAX-1:0]        row_nonzero;

  // The set select fans out to every syndrome bit. It is taken from a kept copy of set_q, so
  // synthesis cannot join them, and set_q drives the decoder's plane control alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_set_q <= 1'b0;
    end else if (start_i && state_q == CORE_IDLE) begin
      syn_set_q <= set_i;
    end
  end

  dgn_bf_syndrome u_syndrome (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (syn_clear_i),
      .ld_valid_i   (syn_ld_valid_i),
      .ld_set_i     (syn_ld_set_i),
      .ld_circs_i   (syn_ld_circs_i),
      .ld_data_i    (syn_ld_data_i),
      .core_active_i(syn_active),
      .core_set_i   (syn_set_q),
      .core_valid_i (syn_valid),
      .core_update_i(syn_update),
      .syndrome_o   (syndrome),
      .row_nonzero_o(row_nonzero)
  );

  // COLUMN LIMITS
  logic [    COL_W-1:0] last_col;
  logic [BF_WORD_W-1:0] last_info_word;
  logic [BF_WORD_W-1:0] last_word;

  assign last_col       = ColP0 + COL_W'(mb_q) - COL_W'(1);
  assign last_info_word = BF_WORD_W'((n_info_q - COL_W'(1)) >> LaneW);
  assign last_word      = BF_WORD_W'(last_col >> LaneW);

  // CONTROL
  logic [BF_WORD_W-1:0] word_q;
  logic [   ITER_W-1:0] iter_q;
  logic [ BF_THR_W-1:0] threshold_q;
  logic [          1:0] drain_q;
  logic [    ROW_W-1:0] weight_row_q;
  logic                 nonzero_q;
  logic                 converged_q;
  logic                 issue;
  logic                 last_issue;
  logic                 check_more;
  logic                 weight_borrow;

  assign issue         = state_q == CORE_ITER;
  assign last_issue    = issue && word_q == last_word;
  assign check_more    = state_q == CORE_CHECK && nonzero_q && iter_q != cap_q;
  assign weight_borrow = state_q == CORE_WEIGHT;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CORE_IDLE:   if (start_i) state_d = CORE_CLEAR;
      CORE_CLEAR:  state_d = CORE_PUNCT;
      CORE_PUNCT:  state_d = CORE_DRAIN;
      CORE_DRAIN:  if (drain_q == 2'd1) state_d = CORE_CHECK;
      CORE_CHECK: begin
        if (!nonzero_q) begin
          state_d = CORE_DONE;
        end else if (iter_q == cap_q) begin
          state_d = CORE_WEIGHT;
        end else begin
          state_d = CORE_ITER;
        end
      end
      CORE_ITER:   if (last_issue) state_d = CORE_DRAIN;
      CORE_WEIGHT: if (weight_row_q == ROW_W'(mb_q) + ROW_W'(1)) state_d = CORE_DONE;
      CORE_DONE:   state_d = CORE_IDLE;
      default:     state_d = CORE_IDLE;
    endcase
  end

  // Threshold of iteration t is entry min(t, 8), and a stored zero acts as one.
  function automatic logic [BF_THR_W-1:0] schedule_entry(input logic [BF_SCHED_W-1:0] sched,
                                                         input logic [ITER_W-1:0] iter);
    logic [BF_THR_W-1:0] entry;
    entry = sched[BF_SCHED_W-1-:BF_THR_W];
    for (int t = 1; t < BF_SCHED_LEN; t++) begin
      if (iter == ITER_W'(t)) begin
        entry = sched[BF_THR_W*(t-1)+:BF_THR_W];
      end
    end
    return (entry == '0) ? BF_THR_W'(1) : entry;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= CORE_IDLE;
      word_q       <= '0;
      iter_q       <= '0;
      threshold_q  <= '0;
      drain_q      <= '0;
      weight_row_q <= '0;
      nonzero_q    <= 1'b0;
      converged_q  <= 1'b0;
    end else begin
      state_q   <= state_d;
      nonzero_q <= |row_nonzero;

      if (state_q == CORE_IDLE && start_i) begin
        iter_q       <= '0;
        word_q       <= '0;
        weight_row_q <= '0;
        converged_q  <= 1'b0;
      end

      if (state_q == CORE_PUNCT) begin
        drain_q <= 2'(DrainPunct);
      end else if (last_issue) begin
        drain_q <= 2'(DrainLoop);
      end else if (state_q == CORE_DRAIN) begin
        drain_q <= drain_q - 2'd1;
      end

      if (check_more) begin
        iter_q      <= iter_q + ITER_W'(1);
        threshold_q <= schedule_entry(thresholds_q, iter_q + ITER_W'(1));
      end

      if (state_q == CORE_CHECK && !nonzero_q) begin
        converged_q <= 1'b1;
      end

      if (issue) begin
        if (last_issue) begin
          word_q <= '0;
        end else if (word_q == last_info_word && word_q < ParityWord) begin
          word_q <= ParityWord;
        end else begin
          word_q <= word_q + BF_WORD_W'(1);
        end
      end

      if (state_q == CORE_WEIGHT) begin
        weight_row_q <= weight_row_q + ROW_W'(1);
      end
    end
  end

  // FETCH
  // The code table answers one cycle later, so the lane attributes are registered alongside.
  assign ct_bf_slot_o = slot_q;
  assign ct_bf_word_o = word_q;

  logic                                  dec_valid_q;
  logic [BF_WORD_W-1:0]                  dec_word_q;
  logic [ BF_LANES-1:0]                  lane_active_q;
  logic [ BF_LANES-1:0][   BF_THR_W-1:0] lane_threshold_q;
  logic [ BF_LANES-1:0][COL_BYTES_W-1:0] lane_stored_q;
  logic [ BF_LANES-1:0][COL_BYTES_W-1:0] lane_punct_q;

  logic [ BF_LANES-1:0]                  lane_active_d;
  logic [ BF_LANES-1:0][   BF_THR_W-1:0] lane_threshold_d;
  logic [ BF_LANES-1:0][COL_BYTES_W-1:0] lane_stored_d;
  logic [ BF_LANES-1:0][COL_BYTES_W-1:0] lane_punct_d;

  always_comb begin
    for (int l = 0; l < BF_LANES; l++) begin
      logic [COL_W-1:0]    col;
      logic [BF_THR_W-1:0] relief;
      col                 = {word_q, LaneW'(l)};
      lane_active_d[l]    = col < n_info_q || (col >= ColP0 && col <= last_col);

      // Parity columns, p0 included, flip one vote below the information columns.
      relief              = (col < ColP0) ? BF_THR_W'(0) : BF_THR_W'(1);
      lane_threshold_d[l] = (threshold_q > relief) ? threshold_q - relief : BF_THR_W'(1);

      lane_stored_d[l]    = COL_BYTES_W'(COL_BYTES);
      if (col == n_info_q - COL_W'(1) && tail_bytes_q != '0) begin
        lane_stored_d[l] = tail_bytes_q;
      end
      lane_punct_d[l] = COL_BYTES_W'(COL_BYTES);
      if (col == last_col) begin
        lane_punct_d[l] = COL_BYTES_W'(COL_BYTES) - COL_BYTES_W'(pq_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    dec_word_q       <= word_q;
    lane_active_q    <= lane_active_d;
    lane_threshold_q <= lane_threshold_d;
    lane_stored_q    <= lane_stored_d;
    lane_punct_q     <= lane_punct_d;
  end

  // DECIDE AND WRITE BACK
  // A word decides one cycle before its flips reach the syndrome, so word k never sees the
  // flips of word k-1. This lag is part of the algorithm and must not be bypassed.
  // The two critical paths are here: row select, rotate, count and compare into the lane
  // registers, then rotate back, the eight-lane XOR and the syndrome XOR into the set.
  logic           [BF_LANES-1:0][      Z-1:0]            lane_flips;
  logic           [BF_LANES-1:0][ GROUPS-1:0]            back_valid;
  logic           [BF_LANES-1:0][ GROUPS-1:0][ROW_W-1:0] back_row;
  logic           [BF_LANES-1:0][ GROUPS-1:0][    Z-1:0] back;

  logic           [BF_LANES-1:0]                         lane_valid;
  dgn_col_circs_t [BF_LANES-1:0]                         lane_circs;
  logic           [BF_LANES-1:0][GROUP_W-1:0]            lane_view_group;
  logic           [BF_LANES-1:0][      Z-1:0]            lane_view;
  dgn_col_circs_t                                        weight_circs;

  assign fp_rd_word_o = dec_word_q;

  // Rows 4k to 4k+3 of the count, unrotated, as the four views of lane 0
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      weight_circs[g].valid = 1'b1;
      weight_circs[g].row   = {weight_row_q[ROW_W-1:GROUP_W], GROUP_W'(g)};
      weight_circs[g].shift = '0;
    end
  end

  // Lane 0 is idle in the count, which borrows its row select
  always_comb begin
    lane_circs         = ct_bf_circs_i;
    lane_circs[0]      = weight_borrow ? weight_circs : ct_bf_circs_i[0];
    lane_view_group    = '0;
    lane_view_group[0] = weight_row_q[GROUP_W-1:0];
  end

  assign lane_valid = {BF_LANES{dec_valid_q}} & lane_active_q;

  for (genvar l = 0; l < BF_LANES; l++) begin : g_lane
    dgn_bf_lane u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .valid_i       (lane_valid[l]),
        .circs_i       (lane_circs[l]),
        .syndrome_i    (syndrome),
        .flips_i       (fp_rd_data_i[l]),
        .threshold_i   (lane_threshold_q[l]),
        .stored_bytes_i(lane_stored_q[l]),
        .punct_byte_i  (lane_punct_q[l]),
        .view_group_i  (lane_view_group[l]),
        .view_o        (lane_view[l]),
        .flips_o       (lane_flips[l]),
        .back_valid_o  (back_valid[l]),
        .back_row_o    (back_row[l]),
        .back_o        (back[l])
    );
  end

  logic                 wb_valid_q;
  logic [BF_WORD_W-1:0] wb_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= dec_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_word_q <= dec_word_q;
  end

  // Several lanes can hit one row in a cycle, and all their flips are XORed in.
  logic [MB_MAX-1:0][Z-1:0] lane_update;

  always_comb begin
    for (int r = 0; r < MB_MAX; r++) begin
      lane_update[r] = '0;
      for (int l = 0; l < BF_LANES; l++) begin
        if (back_valid[l][r%GROUPS] && back_row[l][r%GROUPS] == ROW_W'(r)) begin
          lane_update[r] = lane_update[r] ^ back[l][r%GROUPS];
        end
      end
    end
  end

  // PUNCTURED START
  // Each punctured bit of the last parity column is set to satisfy row MB-1, which also
  // toggles the same bit of row MB-2 through the column's second identity circulant.
  logic [       Z-1:0]        punct_mask;
  logic [       Z-1:0]        punct_flips;
  logic [  MB_MAX-1:0][Z-1:0] punct_update;
  logic [BF_LANES-1:0][Z-1:0] punct_word;

  always_comb begin
    for (int j = 0; j < Z; j++) begin
      punct_mask[j] = (j >> 3) >= int'(COL_BYTES) - int'(pq_q);
    end
    punct_flips  = '0;
    punct_update = '0;
    // Only the three legal codes (MB 12, 16 and 20) are decoded, which keeps this mux narrow.
    for (int r = 11; r < MB_MAX; r += 4) begin
      if (mb_q == MB_W'(r + 1)) begin
        punct_flips       = syndrome[r] & punct_mask;
        punct_update[r]   = punct_flips;
        punct_update[r-1] = punct_flips;
      end
    end
    punct_word = '0;
    punct_word[last_col[LaneW-1:0]] = punct_flips;
  end

  // SYNDROME AND FLIP PLANE WRITES
  assign syn_active    = state_q != CORE_IDLE;
  assign syn_set_o     = set_q;
  assign syn_valid     = wb_valid_q || state_q == CORE_PUNCT;
  assign syn_update    = (state_q == CORE_PUNCT) ? punct_update : lane_update;

  assign fp_clear_o    = state_q == CORE_CLEAR;
  assign fp_wr_valid_o = wb_valid_q || state_q == CORE_PUNCT;
  assign fp_wr_word_o  = (state_q == CORE_PUNCT) ? last_word : wb_word_q;
  assign fp_wr_flips_o = (state_q == CORE_PUNCT) ? punct_word : lane_flips;

  // SYNDROME WEIGHT
  // One row a cycle, read through the row select of lane 0. A select of its own would draw
  // all 5,120 bits of the set to one place, which crowded the routing of the core. The row
  // and its popcount are registered in turn, because the set select fans out to every
  // syndrome bit.
  logic [         PopW-1:0] row_pop_q;
  logic                     row_pop_valid_q;
  logic [            Z-1:0] pop_row_q;
  logic                     pop_row_valid_q;
  logic [SYND_WEIGHT_W-1:0] weight_q;
  logic [         PopW-1:0] row_pop_d;

  always_comb begin
    row_pop_d = '0;
    for (int j = 0; j < Z; j++) begin
      row_pop_d = row_pop_d + PopW'(pop_row_q[j]);
    end
  end

  always_ff @(posedge clk_i) begin
    pop_row_q <= lane_view[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_pop_q       <= '0;
      row_pop_valid_q <= 1'b0;
      pop_row_valid_q <= 1'b0;
      weight_q        <= '0;
    end else begin
      pop_row_valid_q <= state_q == CORE_WEIGHT && weight_row_q < ROW_W'(mb_q);
      row_pop_valid_q <= pop_row_valid_q;
      row_pop_q       <= row_pop_d;
      if (state_q == CORE_IDLE) begin
        weight_q <= '0;
      end else if (row_pop_valid_q) begin
        weight_q <= weight_q + SYND_WEIGHT_W'(row_pop_q);
      end
    end
  end

  // RESULTS
  assign busy_o        = state_q != CORE_IDLE;
  assign done_o        = state_q == CORE_DONE;
  assign converged_o   = converged_q;
  assign iterations_o  = ITER_COUNT_W'(iter_q);
  assign synd_weight_o = weight_q;

  logic unused_views;  // lanes 1 to 7
  assign unused_views = ^lane_view[BF_LANES-1:1];

  // ASSERTIONS
  `DGN_ASSERT(StartOnlyIdle_A, start_i |-> state_q == CORE_IDLE)
  `DGN_ASSERT(CapNonZero_A, start_i && !estimate_i |-> cap_i != '0)
  `DGN_ASSERT(
      MbLegal_A,
      start_i |-> (mb_i == MB_W'(MB_MIN) || mb_i == MB_W'(MB_MIDDLE) || mb_i == MB_W'(MB_MAX)))
  `DGN_ASSERT(IterationInCap_A, iter_q <= cap_q || state_q == CORE_IDLE)
  `DGN_ASSERT_NEVER(IterateWithNoCap_A,
                    state_q == CORE_CHECK && cap_q == '0 && state_d == CORE_ITER)
  `DGN_ASSERT(ConvergedZeroWeight_A, done_o && converged_q |-> weight_q == '0)
  `DGN_ASSERT(IssueBackToBack_A, issue && !last_issue |=> issue)
  `DGN_ASSERT_NEVER(WriteBackInCount_A, weight_borrow && wb_valid_q)
  `DGN_ASSERT_NEVER(BorrowedLaneIdle_A, weight_borrow && lane_valid[0])
  `DGN_ASSERT_KNOWN(StateKnown_A, state_q)
  `DGN_ASSERT_KNOWN(SyndromeValidKnown_A, syn_valid)
  `DGN_ASSERT(SetCopy_A, syn_set_q == set_q)
  `DGN_COVER(ConvergedAtStart_C, done_o && converged_q && iter_q == '0)
  `DGN_COVER(Failed_C, done_o && !converged_q)
  `DGN_COVER(ConvergedIterating_C, done_o && converged_q && iter_q != '0)

  for (genvar l = 0; l < BF_LANES; l++) begin : g_lane_check
    `DGN_ASSERT(NoFlipInactive_A, (dec_valid_q && !lane_active_q[l]) |=> lane_flips[l] == '0)
  end

endmodule
