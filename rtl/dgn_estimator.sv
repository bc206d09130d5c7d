// Read-threshold estimator: image weights and ones in, the estimate record out.

`include "dgn_assert.svh"

module dgn_estimator
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Images, in order from image 0
    input  logic                          image_valid_i,
    output logic                          image_ready_o,
    input  logic      [       NIMG_W-1:0] image_idx_i,
    input  logic                          image_last_i,
    input  logic                          image_drop_i,    // with the last image: no record
    input  logic      [SYND_WEIGHT_W-1:0] image_weight_i,
    input  logic      [   EST_ONES_W-1:0] image_ones_i,
    input  logic      [         MB_W-1:0] mb_i,
    input  dgn_geom_t                     geom_i,

    // Record
    output logic            record_valid_o,
    output dgn_est_record_t record_o,
    input  logic            record_ready_i
);

  localparam int unsigned BAND_W = EST_ONES_W + 3;  // 8 * ONES
  localparam int unsigned LIMIT_W = MB_W + 7;  // 112 * MB
  localparam int unsigned REM_W = SYND_WEIGHT_W + 4;  // 2|N| + D < 9D
  localparam int unsigned DIVISOR_W = SYND_WEIGHT_W + 4;  // 8D
  localparam int unsigned QUOTIENT_W = 3;  // 0..4
  localparam int unsigned DIVIDE_STEPS = 3;
  localparam int unsigned STEP_W = 2;
  localparam logic [QUOTIENT_W-1:0] QUOTIENT_MAX = QUOTIENT_W'(4);
  localparam logic [NIMG_W-1:0] IMAGE_TOP = NIMG_W'(IMAGES_MAX - 1);

  typedef enum logic [2:0] {
    EST_IDLE,     // waiting for image 0
    EST_COLLECT,  // images after image 0
    EST_DRAIN,    // last image in the check and scan stages
    EST_SETUP,    // edges known, divider operands
    EST_NUMER,    // numerator of the rounded quotient
    EST_DIVIDE,
    EST_DONE      // record offered
  } est_state_e;

  est_state_e                                     state_q;
  logic       [IMAGES_MAX-1:0][SYND_WEIGHT_W-1:0] weight_q;
  logic       [IMAGES_MAX-1:0][   EST_ONES_W-1:0] ones_q;
  logic       [EST_ONES_W-1:0]                    stored_q;  // B
  logic       [      MB_W-1:0]                    mb_q;
  logic       [IMAGES_MAX-1:0]                    part_q;
  logic                                           accept;

  assign image_ready_o = state_q == EST_IDLE || state_q == EST_COLLECT;
  assign accept        = image_valid_i && image_ready_o;

  // INTAKE
  // Image 0 clears the other images, so those past NIMG read as 0 and never take part.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int k = 0; k < IMAGES_MAX; k++) begin
        if (image_idx_i == NIMG_W'(k)) begin
          weight_q[k] <= image_weight_i;
          ones_q[k]   <= image_ones_i;
        end else if (image_idx_i == '0) begin
          weight_q[k] <= '0;
          ones_q[k]   <= '0;
        end
      end
    end
    if (accept && image_idx_i == '0) begin
      stored_q <= ((EST_ONES_W'(geom_i.size) + EST_ONES_W'(1)) << 12)
                + (EST_ONES_W'(mb_i) << 8)
                + (EST_ONES_W'(geom_i.mq) << 6)
                - (EST_ONES_W'(geom_i.pq) << 3);
      mb_q <= mb_i;
    end
  end

  // CHECK STAGE
  // An image takes part when 3B <= 8 ONES <= 5B and its weight is below 112 MB.
  logic                     check_valid_q;
  logic [       NIMG_W-1:0] check_idx_q;
  logic                     check_last_q;
  logic                     drop_q;
  logic [       BAND_W-1:0] band_ones;
  logic [       BAND_W-1:0] band_low;
  logic [       BAND_W-1:0] band_high;
  logic [      LIMIT_W-1:0] weight_limit;
  logic [SYND_WEIGHT_W-1:0] check_weight;
  logic                     takes_part;

  always_comb begin
    band_ones    = '0;
    check_weight = '0;
    for (int k = 0; k < IMAGES_MAX; k++) begin
      if (check_idx_q == NIMG_W'(k)) begin
        band_ones    = BAND_W'(ones_q[k]) << 3;
        check_weight = weight_q[k];
      end
    end
    band_low = BAND_W'(stored_q) + (BAND_W'(stored_q) << 1);
    band_high = BAND_W'(stored_q) + (BAND_W'(stored_q) << 2);
    weight_limit = (LIMIT_W'(mb_q) << 7) - (LIMIT_W'(mb_q) << 4);

    takes_part   = band_low <= band_ones && band_ones <= band_high
                 && check_weight < SYND_WEIGHT_W'(weight_limit);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_idx_q   <= '0;
      check_last_q  <= 1'b0;
      drop_q        <= 1'b0;
      part_q        <= '0;
    end else begin
      check_valid_q <= accept;
      if (accept) begin
        check_idx_q  <= image_idx_i;
        check_last_q <= image_last_i;
        drop_q       <= image_last_i && image_drop_i;
      end
      if (accept && image_idx_i == '0) begin
        part_q <= '0;
      end
      for (int k = 0; k < IMAGES_MAX; k++) begin
        if (check_valid_q && check_idx_q == NIMG_W'(k)) begin
          part_q[k] <= takes_part;
        end
      end
    end
  end

  // SCAN STAGE
  // One image a cycle in index order: the least weight, its first image and the run of equal
  // weights that follows it.
  logic                     scan_valid_q;
  logic [       NIMG_W-1:0] scan_idx_q;
  logic                     scan_last_q;
  logic                     found_q;
  logic [SYND_WEIGHT_W-1:0] least_q;
  logic [       NIMG_W-1:0] first_q;
  logic [       NIMG_W-1:0] run_last_q;
  logic [SYND_WEIGHT_W-1:0] scan_weight;
  logic                     scan_part;
  logic                     scan_fresh;

  always_comb begin
    scan_weight = '0;
    scan_part   = 1'b0;
    for (int k = 0; k < IMAGES_MAX; k++) begin
      if (scan_idx_q == NIMG_W'(k)) begin
        scan_weight = weight_q[k];
        scan_part   = part_q[k];
      end
    end
    scan_fresh = scan_idx_q == '0 || !found_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_valid_q <= 1'b0;
      scan_idx_q   <= '0;
      scan_last_q  <= 1'b0;
      found_q      <= 1'b0;
      least_q      <= '0;
      first_q      <= '0;
      run_last_q   <= '0;
    end else begin
      scan_valid_q <= check_valid_q;
      if (check_valid_q) begin
        scan_idx_q  <= check_idx_q;
        scan_last_q <= check_last_q;
      end
      if (scan_valid_q) begin
        if (scan_part && (scan_fresh || scan_weight < least_q)) begin
          found_q    <= 1'b1;
          least_q    <= scan_weight;
          first_q    <= scan_idx_q;
          run_last_q <= scan_idx_q;
        end else if (scan_part && scan_weight == least_q
                     && run_last_q + NIMG_W'(1) == scan_idx_q) begin
          run_last_q <= scan_idx_q;
        end else if (scan_idx_q == '0) begin
          found_q <= 1'b0;
        end
      end
    end
  end

  // EDGES AND COUNT
  logic              edge_lo;
  logic              edge_hi;
  logic              apply;
  logic [NIMG_W-1:0] count;
  logic [NIMG_W-1:0] first;
  logic [NIMG_W-1:0] run_last;
  logic              part_below;  // image FIRST - 1 takes part
  logic              part_above;  // image LAST + 1 takes part

  always_comb begin
    count      = '0;
    part_below = 1'b0;
    part_above = 1'b0;
    for (int k = 0; k < IMAGES_MAX; k++) begin
      count = count + NIMG_W'(part_q[k]);
      if (first_q == NIMG_W'(k + 1)) begin
        part_below = part_q[k];
      end
      if (run_last_q + NIMG_W'(1) == NIMG_W'(k)) begin
        part_above = part_q[k];
      end
    end
    first    = found_q ? first_q : '0;
    run_last = found_q ? run_last_q : '0;
    edge_lo  = found_q && !part_below;
    edge_hi  = found_q && !part_above;
    apply    = found_q && first_q == run_last_q && !edge_lo && !edge_hi;
  end

  // DIVIDER
  // OFFSET = sign(N) * floor((2|N| + D) / 2D) with N = 4(a - c) and D = a - 2b + c, taken
  // as the restoring division of 8|a - c| + D by 8D, 4D and 2D in turn.
  logic [SYND_WEIGHT_W-1:0] weight_below;
  logic [SYND_WEIGHT_W-1:0] weight_above;
  logic [SYND_WEIGHT_W-1:0] weight_least;
  logic [        REM_W-1:0] rem_q;
  logic [    DIVISOR_W-1:0] divisor_q;
  logic                     negative_q;
  logic [   QUOTIENT_W-1:0] quotient_q;
  logic [       STEP_W-1:0] step_q;
  logic [    DIVISOR_W-1:0] divisor_setup;  // D
  logic [        REM_W-1:0] rem_eighth;
  logic [        REM_W-1:0] numerator;  // 8|a - c| + D
  logic [        REM_W-1:0] rem_less;
  logic                     fits;
  logic                     divide_start;
  logic                     divide_done;

  always_comb begin
    weight_below = '0;
    weight_above = '0;
    weight_least = '0;
    for (int k = 0; k < IMAGES_MAX; k++) begin
      if (first_q == NIMG_W'(k + 1)) begin
        weight_below = weight_q[k];
      end
      if (first_q + NIMG_W'(1) == NIMG_W'(k)) begin
        weight_above = weight_q[k];
      end
      if (first_q == NIMG_W'(k)) begin
        weight_least = weight_q[k];
      end
    end
    divisor_setup = DIVISOR_W'(weight_below) + DIVISOR_W'(weight_above)
                  - (DIVISOR_W'(weight_least) << 1);

    rem_eighth = rem_q << 3;
    numerator = REM_W'(divisor_q) + (rem_q[REM_W-1] ? -rem_eighth : rem_eighth);
    rem_less = rem_q - REM_W'(divisor_q);
    fits = REM_W'(divisor_q) <= rem_q;
  end

  assign divide_start = state_q == EST_SETUP && apply;
  assign divide_done  = state_q == EST_DIVIDE && step_q == STEP_W'(DIVIDE_STEPS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q      <= '0;
      divisor_q  <= '0;
      negative_q <= 1'b0;
      quotient_q <= '0;
      step_q     <= '0;
    end else begin
      unique case (state_q)
        EST_SETUP: begin
          rem_q      <= REM_W'(weight_below) - REM_W'(weight_above);
          divisor_q  <= divisor_setup;
          negative_q <= 1'b0;
          quotient_q <= '0;
          step_q     <= '0;
        end
        EST_NUMER: begin
          negative_q <= rem_q[REM_W-1];
          rem_q      <= numerator;
          divisor_q  <= divisor_q << 3;
        end
        EST_DIVIDE: begin
          if (fits) begin
            rem_q <= rem_less;
          end
          quotient_q <= {quotient_q[QUOTIENT_W-2:0], fits};
          divisor_q  <= divisor_q >> 1;
          step_q     <= step_q + STEP_W'(1);
        end
        default: begin
        end
      endcase
    end
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EST_IDLE;
    end else begin
      unique case (state_q)
        EST_IDLE, EST_COLLECT: begin
          if (accept) begin
            state_q <= image_last_i ? EST_DRAIN : EST_COLLECT;
          end
        end
        EST_DRAIN: begin
          if (scan_valid_q && scan_last_q) begin
            state_q <= drop_q ? EST_IDLE : EST_SETUP;
          end
        end
        EST_SETUP: begin
          state_q <= apply ? EST_NUMER : EST_DONE;
        end
        EST_NUMER: begin
          state_q <= EST_DIVIDE;
        end
        EST_DIVIDE: begin
          if (divide_done) begin
            state_q <= EST_DONE;
          end
        end
        EST_DONE: begin
          if (record_ready_i) begin
            state_q <= EST_IDLE;
          end
        end
        default: begin
          state_q <= EST_IDLE;
        end
      endcase
    end
  end

  // RECORD
  logic [EST_OFFSET_W-1:0] offset;

  assign offset = negative_q ? -EST_OFFSET_W'(quotient_q) : EST_OFFSET_W'(quotient_q);

  always_comb begin
    record_o = '0;
    for (int k = 0; k < IMAGES_MAX; k++) begin
      record_o.image[k].weight = weight_q[k];
      record_o.image[k].ones   = ones_q[k];
    end
    record_o.first   = first;
    record_o.last    = run_last;
    record_o.edge_lo = edge_lo;
    record_o.edge_hi = edge_hi;
    record_o.few     = count < NIMG_W'(3);
    record_o.count   = count;
    record_o.part    = part_q;
    record_o.offset  = offset;
    record_o.stored  = stored_q;
    record_o.least   = found_q ? least_q : EST_NO_WEIGHT;
  end

  assign record_valid_o = state_q == EST_DONE;

  // ASSERTIONS
  logic [NIMG_W-1:0] nimg;
  logic              offset_in_range;
  logic              run_consistent;

  assign nimg = scan_idx_q + NIMG_W'(1);
  assign offset_in_range = $signed(offset) >= -8'sd4 && $signed(offset) <= 8'sd4;

  always_comb begin
    run_consistent = found_q == (count != '0);
    for (int k = 0; k < IMAGES_MAX; k++) begin
      if (found_q && NIMG_W'(k) >= first_q && NIMG_W'(k) <= run_last_q) begin
        run_consistent &= part_q[k] && weight_q[k] == least_q;
      end
      if (found_q && part_q[k]) begin
        run_consistent &= weight_q[k] >= least_q;
        if (NIMG_W'(k) < first_q) begin
          run_consistent &= weight_q[k] != least_q;
        end
      end
      if (NIMG_W'(k) >= nimg) begin
        run_consistent &= !part_q[k] && weight_q[k] == '0 && ones_q[k] == '0;
      end
    end
  end

  `DGN_ASSERT_KNOWN(ImageReadyKnown_A, image_ready_o)
  `DGN_ASSERT_KNOWN(RecordValidKnown_A, record_valid_o)
  `DGN_ASSERT(RecordKnown_A, record_valid_o |-> !$isunknown(record_o))
  `DGN_ASSERT_HANDSHAKE(RecordHandshake_A, record_valid_o, record_ready_i, record_o)
  `DGN_ASSERT(ImageInRange_A, image_valid_i |-> image_idx_i <= IMAGE_TOP)
  `DGN_ASSERT(FirstImageFirst_A, accept && state_q == EST_IDLE |-> image_idx_i == '0)
  `DGN_ASSERT(ImagesInOrder_A,
              accept && state_q == EST_COLLECT |-> image_idx_i == check_idx_q + NIMG_W'(1))
  `DGN_ASSERT(OffsetRange_A, record_valid_o |-> offset_in_range)
  `DGN_ASSERT(OffsetOnlyApplied_A, record_valid_o && !apply |-> offset == '0)
  `DGN_ASSERT(FirstLastOrder_A,
              record_valid_o |-> record_o.first <= record_o.last && record_o.last < nimg)
  `DGN_ASSERT(RunConsistent_A, record_valid_o |-> run_consistent)
  `DGN_ASSERT(DivideStartIdle_A, divide_start |-> state_q != EST_DIVIDE)
  `DGN_ASSERT(DivideSteps_A, divide_start |=> ##DIVIDE_STEPS divide_done)
  `DGN_ASSERT(
      DivideRemainder_A,
      record_valid_o && apply |-> quotient_q <= QUOTIENT_MAX && rem_q < REM_W'(divisor_q << 1))
  `DGN_ASSERT(DivisorPositive_A, state_q == EST_NUMER |-> divisor_q >= DIVISOR_W'(2))

  `DGN_COVER(EdgeLo_C, record_valid_o && record_ready_i && record_o.edge_lo)
  `DGN_COVER(EdgeHi_C, record_valid_o && record_ready_i && record_o.edge_hi)
  `DGN_COVER(Few_C, record_valid_o && record_ready_i && record_o.few && record_o.count != '0)
  `DGN_COVER(TieRun_C, record_valid_o && record_ready_i && record_o.last > record_o.first)
  `DGN_COVER(OffsetUp_C, record_valid_o && record_ready_i && apply && $signed(offset) > 0)
  `DGN_COVER(OffsetDown_C, record_valid_o && record_ready_i && apply && $signed(offset) < 0)
  `DGN_COVER(OffsetFour_C, record_valid_o && record_ready_i && apply && quotient_q == QUOTIENT_MAX)
  `DGN_COVER(NoneTakesPart_C, record_valid_o && record_ready_i && record_o.count == '0)
  `DGN_COVER(Dropped_C, state_q == EST_DRAIN && scan_valid_q && scan_last_q && drop_q)

endmodule
