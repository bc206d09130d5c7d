// APP memory of the min-sum engine, one word of Z lanes per block column.

`include "dgn_assert.svh"

module dgn_app_mem
  import dgn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        re_i,
    input  logic [COL_W-1:0]            raddr_i,
    output logic [    Z-1:0][APP_W-1:0] rdata_o,
    input  logic                        we_i,
    input  logic [COL_W-1:0]            waddr_i,
    input  logic [    Z-1:0][APP_W-1:0] wdata_i
);

  // The 22 columns past the first 128 sit in register file macros, not in flops.
  dgn_ram_1r1w #(
      .DEPTH  (NB_MAX),
      .WIDTH  (Z * APP_W),
      .TAIL_RF(1'b1)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );

  // ASSERTIONS
  `DGN_ASSERT(ReadColumnInRange_A, re_i |-> (int'(raddr_i) < NB_MAX))
  `DGN_ASSERT(WriteColumnInRange_A, we_i |-> (int'(waddr_i) < NB_MAX))
  `DGN_ASSERT_KNOWN(EnablesKnown_A, {re_i, we_i})
  `DGN_ASSERT_KNOWN(WriteDataKnown_A, !we_i || !$isunknown(wdata_i))

endmodule
