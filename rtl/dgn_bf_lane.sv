// One block column of the flipping core: decide the flips, then rotate them back onto the checks.

`include "dgn_assert.svh"

module dgn_bf_lane
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Decision stage
    input logic valid_i,
    input dgn_col_circs_t circs_i,
    input logic [MB_MAX-1:0][Z-1:0] syndrome_i,
    input logic [Z-1:0] flips_i,
    input logic [BF_THR_W-1:0] threshold_i,
    input logic [COL_BYTES_W-1:0] stored_bytes_i,  // bytes below this may flip
    input logic [COL_BYTES_W-1:0] punct_byte_i,  // bytes from this one are punctured

    // View of one group, read in the same cycle
    input  logic [GROUP_W-1:0] view_group_i,
    output logic [      Z-1:0] view_o,

    // Write-back stage
    output logic [     Z-1:0]            flips_o,
    output logic [GROUPS-1:0]            back_valid_o,
    output logic [GROUPS-1:0][ROW_W-1:0] back_row_o,
    output logic [GROUPS-1:0][    Z-1:0] back_o
);

  localparam int unsigned RowSelW = ROW_W - 2;
  localparam int unsigned CountW = 3;

  // BYTE MASKS
  logic [Z-1:0] may_flip;
  logic [Z-1:0] stored;

  always_comb begin
    for (int j = 0; j < Z; j++) begin
      may_flip[j] = (j >> 3) < int'(stored_bytes_i);
      stored[j]   = (j >> 3) < int'(punct_byte_i);
    end
  end

  // CHECK VIEWS
  logic [GROUPS-1:0][Z-1:0] view;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [RowSelW-1:0] row_sel;
      logic [      Z-1:0] row;
      row_sel = circs_i[g].row[ROW_W-1:2];
      row     = '0;
      for (int k = 0; k < MB_MAX / GROUPS; k++) begin
        if (circs_i[g].valid && row_sel == RowSelW'(k)) begin
          row = syndrome_i[GROUPS*k+g];
        end
      end
      view[g] = rotl(row, circs_i[g].shift);
    end
  end

  assign view_o = view[view_group_i];

  // COUNT AND COMPARE
  logic [Z-1:0] flips_d;

  always_comb begin
    for (int j = 0; j < Z; j++) begin
      logic [CountW-1:0] votes;
      votes = CountW'(view[0][j]) + CountW'(view[1][j]) + CountW'(view[2][j])
          + CountW'(view[3][j]) + CountW'(flips_i[j] & stored[j]);
      flips_d[j] = valid_i && may_flip[j] && (votes >= threshold_i);
    end
  end

  // WRITE-BACK REGISTERS
  logic           [Z-1:0] flips_q;
  dgn_col_circs_t         circs_q;
  logic                   valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  // Datapath registers are qualified by valid_q, so they carry no reset.
  always_ff @(posedge clk_i) begin
    flips_q <= flips_d;
    circs_q <= circs_i;
  end

  // ROTATE BACK
  assign flips_o = valid_q ? flips_q : '0;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      back_valid_o[g] = valid_q && circs_q[g].valid;
      back_row_o[g]   = circs_q[g].row;
      back_o[g]       = rotr(flips_q, circs_q[g].shift);
    end
  end

  // ASSERTIONS
  `DGN_ASSERT(FlipOnlyOnStored_A, (flips_d & ~may_flip) == '0)
  `DGN_ASSERT(FlipOnlyWhenValid_A, valid_i || flips_d == '0)
  `DGN_ASSERT(
      RowInGroup_A,
      valid_i |-> (!circs_i[0].valid || circs_i[0].row[GROUP_W-1:0] == GROUP_W'(0)) && (!circs_i[1].valid || circs_i[1].row[GROUP_W-1:0] == GROUP_W'(1)) && (!circs_i[2].valid || circs_i[2].row[GROUP_W-1:0] == GROUP_W'(2)) && (!circs_i[3].valid || circs_i[3].row[GROUP_W-1:0] == GROUP_W'(3)))
  `DGN_ASSERT_KNOWN(BackValidKnown_A, back_valid_o)
  `DGN_COVER(LaneFlips_C, valid_q && flips_q != '0)

endmodule
