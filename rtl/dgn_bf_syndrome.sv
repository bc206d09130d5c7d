// Two syndrome sets, one built by the loader while the flipping core updates the other.

`include "dgn_assert.svh"

module dgn_bf_syndrome
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Loader side
    input logic                   clear_i,
    input logic                   ld_valid_i,
    input logic                   ld_set_i,
    input dgn_col_circs_t         ld_circs_i,
    input logic           [Z-1:0] ld_data_i,

    // Flipping core side
    input  logic                     core_active_i,
    input  logic                     core_set_i,
    input  logic                     core_valid_i,
    input  logic [MB_MAX-1:0][Z-1:0] core_update_i,
    output logic [MB_MAX-1:0][Z-1:0] syndrome_o,
    output logic [MB_MAX-1:0]        row_nonzero_o
);

  localparam int unsigned Sets = 2;

  // LOADER CONTRIBUTION
  // Row r is reached only through group r mod 4, so each row takes at most one rotated copy.
  logic [GROUPS-1:0][Z-1:0] ld_rotated;
  logic [MB_MAX-1:0][Z-1:0] ld_update;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      ld_rotated[g] = rotr(ld_data_i, ld_circs_i[g].shift);
    end
    for (int r = 0; r < MB_MAX; r++) begin
      ld_update[r] = '0;
      if (ld_circs_i[r%GROUPS].valid && ld_circs_i[r%GROUPS].row == ROW_W'(r)) begin
        ld_update[r] = ld_rotated[r%GROUPS];
      end
    end
  end

  // SETS
  logic [Sets-1:0][MB_MAX-1:0][Z-1:0] set_q;

  // Syndrome bits are data and are zeroed by clear_i at the start of every load.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Sets; s++) begin
      if (clear_i && ld_set_i == 1'(s)) begin
        set_q[s] <= '0;
      end else if (ld_valid_i && ld_set_i == 1'(s)) begin
        set_q[s] <= set_q[s] ^ ld_update;
      end else if (core_valid_i && core_set_i == 1'(s)) begin
        set_q[s] <= set_q[s] ^ core_update_i;
      end
    end
  end

  // CORE VIEW
  assign syndrome_o = set_q[core_set_i];

  always_comb begin
    for (int r = 0; r < MB_MAX; r++) begin
      row_nonzero_o[r] = |syndrome_o[r];
    end
  end

  // ASSERTIONS
  `DGN_ASSERT_NEVER(LoaderSetNotCoreSet_A,
                    core_active_i && (ld_valid_i || clear_i) && ld_set_i == core_set_i)
  `DGN_ASSERT_NEVER(CoreUpdateWhenActive_A, core_valid_i && !core_active_i)
  `DGN_ASSERT_NEVER(ClearNotWithXor_A, clear_i && ld_valid_i)
  `DGN_ASSERT_KNOWN(LoaderValidKnown_A, ld_valid_i)
  `DGN_ASSERT_KNOWN(CoreValidKnown_A, core_valid_i)
  `DGN_COVER(BothSetsBusy_C, core_valid_i && ld_valid_i)

endmodule
