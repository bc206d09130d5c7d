// Region count and channel value of every lane of one block column.

`include "dgn_assert.svh"

module dgn_soft_combine
  import dgn_pkg::*;
#(
    localparam int unsigned TailW = 2
) (
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic valid_i,
    input logic hard_i,  // one image, entries 6 and 7
    input logic xor_i,  // parity of the sources in bit 0
    input logic first_i,  // count starts from 0
    input logic last_i,  // count goes through the table
    input logic [LLR_ENTRIES-1:0][LLR_CODE_W-1:0] llr_i,
    input logic partial_i,  // column n_info - 1, short tail
    input logic [TailW-1:0] tail_i,  // stored quadwords of that column
    input logic last_parity_i,
    input logic [PQ_W-1:0] pq_i,
    input logic [Z-1:0] bits_i,
    input logic [APP_COUNTS_W-1:0] counts_i,  // count fields of the stored word
    output logic [Z*APP_W-1:0] word_o
);

  localparam int unsigned QWORD_W = 64;
  localparam int unsigned INDEX_W = $clog2(LLR_ENTRIES);
  localparam logic [APP_W-1:0] ShortenedValue = APP_W'(APP_MAX);
  localparam logic [INDEX_W-1:0] HardIndex = INDEX_W'(LLR_HARD_ENTRY);

  // CHANNEL VALUES
  logic [LLR_ENTRIES-1:0][APP_W-1:0] channel;

  always_comb begin
    for (int e = 0; e < LLR_ENTRIES; e++) begin
      logic [APP_W-1:0] magnitude;
      magnitude  = {1'b0, LLR_MAG[llr_i[e][LLR_CODE_W-2:0]]};
      channel[e] = llr_i[e][LLR_CODE_W-1] ? -magnitude : magnitude;
    end
  end

  // LANES
  logic [Z-1:0][REGION_W-1:0] count;

  always_comb begin
    for (int lane = 0; lane < Z; lane++) begin
      logic [REGION_W-1:0] previous;
      logic [ INDEX_W-1:0] index;
      logic                shortened;
      logic                punctured;

      previous = first_i ? '0 : counts_i[lane*REGION_W+:REGION_W];
      count[lane] = previous + REGION_W'(bits_i[lane]);
      index = hard_i ? (HardIndex | INDEX_W'(bits_i[lane])) : INDEX_W'(count[lane]);

      shortened = partial_i && ((lane / QWORD_W) >= int'(tail_i));
      punctured = last_parity_i && (((Z - 1 - lane) / 8) < int'(pq_i));

      if (xor_i) begin
        word_o[lane*APP_W+:APP_W] = APP_W'(count[lane][0]);
      end else if (!last_i) begin
        word_o[lane*APP_W+:APP_W] = APP_W'(count[lane]);
      end else if (shortened) begin
        word_o[lane*APP_W+:APP_W] = ShortenedValue;
      end else if (punctured) begin
        word_o[lane*APP_W+:APP_W] = '0;
      end else begin
        word_o[lane*APP_W+:APP_W] = channel[index];
      end
    end
  end

  // ASSERTIONS
  logic count_ok;

  always_comb begin
    count_ok = 1'b1;
    for (int lane = 0; lane < Z; lane++) begin
      if (count[lane] > REGION_W'(IMAGES_MAX)) begin
        count_ok = 1'b0;
      end
    end
  end

  `DGN_ASSERT_KNOWN(ValidKnown_A, valid_i)
  `DGN_ASSERT(HardSingleImage_A, (valid_i && hard_i) |-> (first_i && last_i))
  `DGN_ASSERT(XorNoTable_A, (valid_i && xor_i) |-> (!hard_i && !last_i))
  `DGN_ASSERT(RegionInRange_A, (valid_i && !hard_i) |-> count_ok)
  `DGN_ASSERT(TailLegal_A, (valid_i && partial_i) |-> (tail_i != '0))
  `DGN_ASSERT(PunctureLegal_A, valid_i |-> (pq_i <= PQ_W'(PQ_MAX)))
  `DGN_ASSERT(WordKnown_A, valid_i |-> !$isunknown(word_o))

  `DGN_COVER(MiddleImage_C, valid_i && !xor_i && !first_i && !last_i)
  `DGN_COVER(XorInPlace_C, valid_i && xor_i && !first_i)
  `DGN_COVER(LastImage_C, valid_i && !hard_i && last_i)
  `DGN_COVER(PartialColumn_C, valid_i && last_i && partial_i)
  `DGN_COVER(PuncturedColumn_C, valid_i && last_i && last_parity_i && pq_i != '0)

endmodule
