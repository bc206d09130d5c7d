// Pipelined barrel rotator over a vector of lanes, the rotation amount travelling with the data.

`include "dgn_assert.svh"

module dgn_circ_shift #(
    parameter int unsigned LANES = 256,
    parameter int unsigned WIDTH = 7,
    parameter int unsigned STAGES = 1,  // register stages, also the latency in cycles
    parameter int unsigned OUT_LEVELS = 3,  // mux levels after the last register
    localparam int unsigned AmountW = $clog2(LANES)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  logic [AmountW-1:0]            amount_i,
    input  logic [  LANES-1:0][WIDTH-1:0] data_i,
    output logic                          valid_o,
    output logic [  LANES-1:0][WIDTH-1:0] data_o
);

  localparam int unsigned Levels = AmountW;
  localparam int unsigned RegLevels = Levels - OUT_LEVELS;  // levels ahead of the last register

  // Segment of a level: levels 0..RegLevels-1 share the STAGES registered segments evenly and
  // the remaining levels form the unregistered output segment.
  function automatic int unsigned segment(input int unsigned level);
    if (level >= RegLevels) begin
      return STAGES;
    end
    return (level * STAGES) / RegLevels;
  endfunction

  // LEVELS
  logic [Levels:0][LANES-1:0][WIDTH-1:0] level_data;
  logic [Levels-1:0][AmountW-1:0] level_amount;
  logic [Levels:0] level_valid;

  assign level_data[0]   = data_i;
  assign level_amount[0] = amount_i;
  assign level_valid[0]  = valid_i;

  for (genvar l = 0; l < Levels; l++) begin : g_level
    logic [LANES-1:0][WIDTH-1:0] rotated;

    // Lane i takes lane i + 2^l
    for (genvar i = 0; i < LANES; i++) begin : g_lane
      assign rotated[i] = level_amount[l][l] ? level_data[l][(i+(1<<l))%LANES] : level_data[l][i];
    end

    if ((l + 1 < Levels) && (segment(l) != segment(l + 1))) begin : g_reg
      logic [LANES-1:0][WIDTH-1:0] data_q;
      logic [AmountW-1:0] amount_q;
      logic valid_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= level_valid[l];
        end
      end

      always_ff @(posedge clk_i) begin
        if (level_valid[l]) begin
          data_q   <= rotated;
          amount_q <= level_amount[l];
        end
      end

      assign level_data[l+1]   = data_q;
      assign level_amount[l+1] = amount_q;
      assign level_valid[l+1]  = valid_q;
    end else begin : g_wire
      assign level_data[l+1]  = rotated;
      assign level_valid[l+1] = level_valid[l];
      if (l + 1 < Levels) begin : g_amount
        assign level_amount[l+1] = level_amount[l];
      end
    end
  end

  assign data_o  = level_data[Levels];
  assign valid_o = level_valid[Levels];

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `DGN_ASSERT_KNOWN(AmountKnown_A, !valid_i || !$isunknown(amount_i))
  `DGN_COVER(FullTurn_C, valid_i && amount_i == AmountW'(LANES - 1))

`ifndef SYNTHESIS
  initial begin
    if (LANES != (1 << AmountW)) $fatal(1, "%m: LANES must be a power of two");
    if (OUT_LEVELS >= Levels) $fatal(1, "%m: OUT_LEVELS must leave a level for each stage");
    if (STAGES == 0 || STAGES > RegLevels) $fatal(1, "%m: STAGES out of range");
  end
`endif

endmodule
