// Row accumulators of the encoder and the parity recursion over them.

`include "dgn_assert.svh"

module dgn_enc_accum
  import dgn_pkg::*;
(
    input  logic                   clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   clear_i,
    input  logic                   add_valid_i,
    input  logic           [Z-1:0] add_data_i,
    input  dgn_col_circs_t         add_circs_i,
    input  logic                   step_i,
    output logic           [Z-1:0] sum_o,
    output logic           [Z-1:0] head_o,
    output logic           [Z-1:0] next_head_o
);

  logic [MB_MAX-1:0][Z-1:0] acc_q;
  logic [GROUPS-1:0][Z-1:0] rotated;
  logic [MB_MAX-1:0][Z-1:0] added;

  // ROW CONTRIBUTIONS
  // Rows of one group share no column, so each row takes at most one term.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      rotated[g] = rotr(add_data_i, add_circs_i[g].shift);
    end
    for (int r = 0; r < MB_MAX; r++) begin
      added[r] = acc_q[r];
      if (add_circs_i[r%GROUPS].valid && add_circs_i[r%GROUPS].row == ROW_W'(r)) begin
        added[r] = acc_q[r] ^ rotated[r%GROUPS];
      end
    end
  end

  // ACCUMULATORS
  // A step emits row 0 and folds row 1 into it, so row 0 walks through the
  // prefix sums that make p1 to p(MB-1).
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      acc_q <= '0;
    end else if (step_i) begin
      acc_q[0] <= acc_q[0] ^ acc_q[1];
      for (int r = 1; r < MB_MAX - 1; r++) begin
        acc_q[r] <= acc_q[r+1];
      end
      acc_q[MB_MAX-1] <= '0;
    end else if (add_valid_i) begin
      acc_q <= added;
    end
  end

  always_comb begin
    sum_o = '0;
    for (int r = 0; r < MB_MAX; r++) begin
      sum_o = sum_o ^ acc_q[r];
    end
  end

  assign head_o      = acc_q[0];
  assign next_head_o = acc_q[0] ^ acc_q[1];

  // ASSERTIONS
  `DGN_ASSERT_NEVER(AddAndStep_A, add_valid_i && step_i)
  `DGN_ASSERT_NEVER(ClearAndAdd_A, clear_i && (add_valid_i || step_i))
  for (genvar g = 0; g < GROUPS; g++) begin : gen_group_check
    `DGN_ASSERT(CircRowGroup_A,
                (add_valid_i && add_circs_i[g].valid) |->
                                (add_circs_i[g].row[GROUP_W-1:0] == GROUP_W'(g) &&
                                 add_circs_i[g].row < ROW_W'(MB_MAX)))
  end

  `DGN_COVER(Step_C, step_i)

endmodule
