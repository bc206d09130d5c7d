// Flip plane of the fast path, one bit per codeword bit in words of eight block columns.

`include "dgn_assert.svh"

module dgn_bf_flip_plane
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic clear_i,

    // Flipping core word access, data the cycle after the word
    input  logic [BF_WORD_W-1:0]        rd_word_i,
    output logic [ BF_LANES-1:0][Z-1:0] rd_data_o,
    input  logic                        wr_valid_i,
    input  logic [BF_WORD_W-1:0]        wr_word_i,
    input  logic [ BF_LANES-1:0][Z-1:0] wr_flips_i,

    // Result writer column access, flips the cycle after the request
    input  logic             col_valid_i,
    input  logic [COL_W-1:0] col_i,
    output logic [    Z-1:0] col_flips_o
);

  localparam int unsigned LaneW = $clog2(BF_LANES);

  // STORAGE
  // The plane is 19 x 2048 bits in flops. A 19-row array would fill under 60% of the
  // shallowest register file macro, and every word needs its own XOR on write.
  logic [BF_WORDS-1:0][BF_LANES-1:0][Z-1:0] plane_q;
  logic [BF_WORDS-1:0]                      word_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= '0;
    end else if (clear_i) begin
      word_valid_q <= '0;
    end else if (wr_valid_i) begin
      word_valid_q[wr_word_i] <= 1'b1;
    end
  end

  // A word with its valid bit clear reads as zero, so a write starts from zero.
  always_ff @(posedge clk_i) begin
    for (int w = 0; w < BF_WORDS; w++) begin
      if (wr_valid_i && !clear_i && wr_word_i == BF_WORD_W'(w)) begin
        plane_q[w] <= (word_valid_q[w] ? plane_q[w] : '0) ^ wr_flips_i;
      end
    end
  end

  // READ PORTS
  // The word and column registers sit here rather than with the requesters, so the wide
  // selects start from registers of this unit and not from its ports.
  logic [BF_WORD_W-1:0] rd_word_q;
  logic [    COL_W-1:0] col_q;
  logic [BF_WORD_W-1:0] col_word;
  logic [    LaneW-1:0] col_lane;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_q <= '0;
    end else if (col_valid_i) begin
      col_q <= col_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_word_q <= rd_word_i;
  end

  assign col_word = col_q[COL_W-1:LaneW];
  assign col_lane = col_q[LaneW-1:0];

  always_comb begin
    rd_data_o   = '0;
    col_flips_o = '0;
    for (int w = 0; w < BF_WORDS; w++) begin
      if (rd_word_q == BF_WORD_W'(w) && word_valid_q[w]) begin
        rd_data_o = plane_q[w];
      end
      if (col_word == BF_WORD_W'(w) && word_valid_q[w]) begin
        col_flips_o = plane_q[w][col_lane];
      end
    end
  end

  // ASSERTIONS
  `DGN_ASSERT(WriteWordInRange_A, wr_valid_i |-> wr_word_i < BF_WORD_W'(BF_WORDS))
  `DGN_ASSERT_NEVER(ClearNotWithWrite_A, clear_i && wr_valid_i)
  `DGN_ASSERT_KNOWN(WrValidKnown_A, wr_valid_i)
  `DGN_COVER(WriteAfterClear_C, $past(clear_i) && wr_valid_i)

endmodule
