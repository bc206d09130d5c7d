// Copies of the information circulants for the flipping core, one per channel plane.

`include "dgn_assert.svh"

module dgn_code_copy
  import dgn_pkg::*;
#(
    localparam int unsigned EntriesW = GROUPS * (ROW_IDX_W + SHIFT_W)
) (
    input logic clk_i,

    // Column from the loader's table read
    input logic                we_i,
    input logic                wplane_i,
    input logic [   COL_W-1:0] wcol_i,
    input logic [EntriesW-1:0] wdata_i,

    // Word of eight columns, read data the next cycle
    input  logic                               rplane_i,
    input  logic [BF_WORD_W-1:0]               rword_i,
    output logic [ BF_LANES-1:0][EntriesW-1:0] rdata_o
);

  localparam int unsigned Planes = 2;
  localparam int unsigned LaneW = $clog2(BF_LANES);

  logic rplane_q;

  always_ff @(posedge clk_i) begin
    rplane_q <= rplane_i;
  end

  // LANES
  // Lane l holds the columns 8w + l. Lanes 0 and 1 also hold columns 128 and 129.
  for (genvar l = 0; l < BF_LANES; l++) begin : g_lane
    localparam int unsigned LaneDepth = (KB - l + BF_LANES - 1) / BF_LANES;
    localparam int unsigned LaneAddrW = $clog2(LaneDepth);

    logic lane_we;
    logic lane_re;
    logic [Planes-1:0][EntriesW-1:0] plane_rdata;

    // The column check keeps the write address in range even before reset.
    assign lane_we = we_i && (wcol_i < COL_W'(KB)) && (wcol_i[LaneW-1:0] == LaneW'(l));
    assign lane_re = int'(rword_i) < LaneDepth;

    for (genvar p = 0; p < Planes; p++) begin : g_plane
      dgn_ram_1r1w #(
          .DEPTH(LaneDepth),
          .WIDTH(EntriesW)
      ) u_ram (
          .clk_i  (clk_i),
          .we_i   (lane_we && (wplane_i == 1'(p))),
          .waddr_i(LaneAddrW'(wcol_i[COL_W-1:LaneW])),
          .wdata_i(wdata_i),
          .re_i   (lane_re && (rplane_i == 1'(p))),
          .raddr_i(LaneAddrW'(rword_i)),
          .rdata_o(plane_rdata[p])
      );
    end

    assign rdata_o[l] = plane_rdata[rplane_q];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // No reset reaches the copies, so their cover points count from time zero.
  logic rst_ni;
  assign rst_ni = 1'b1;
`endif

  `DGN_COVER(FillWhileRead_C, we_i && (wplane_i != rplane_i))

endmodule
