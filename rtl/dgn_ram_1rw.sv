// Single-port memory built on the one-read one-write wrapper.

`include "dgn_assert.svh"

module dgn_ram_1rw #(
    parameter  int unsigned DEPTH = 128,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  logic write;
  logic read;

  assign write = en_i && we_i;
  assign read  = en_i && !we_i;

  dgn_ram_1r1w #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .TAIL_RF(1'b0)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (write),
      .waddr_i(addr_i),
      .wdata_i(wdata_i),
      .re_i   (read),
      .raddr_i(addr_i),
      .rdata_o(rdata_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // No reset reaches this wrapper, so its assertions are enabled from time zero.
  logic rst_ni;
  assign rst_ni = 1'b1;
`endif

  `DGN_ASSERT(AddrInRange_A, en_i |-> (int'(addr_i) < DEPTH))
  `DGN_COVER(ReadAfterWrite_C, write ##1 read)

endmodule
