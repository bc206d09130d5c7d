// Splits one client transfer into INCR bursts that stay inside a 512-byte window.
module dgn_burst_split
  import dgn_pkg::*;
#(
    localparam int unsigned BEAT_BYTES_W = $clog2(AXI_DATA_W / 8),
    localparam int unsigned WINDOW_BEATS_W = $clog2(AXI_BURST_BOUNDARY) - BEAT_BYTES_W,
    localparam int unsigned LEN_W = $clog2(AXI_MAX_BURST)
) (
    input  logic                       clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       req_valid_i,
    input  dgn_xfer_t                  req_i,
    output logic                       req_ready_o,
    output logic                       burst_valid_o,
    output logic      [AXI_ADDR_W-1:0] burst_addr_o,
    output logic      [     LEN_W-1:0] burst_len_o,    // beats - 1
    output logic                       burst_last_o,   // final burst of the transfer
    input  logic                       burst_take_i
);

  `include "dgn_assert.svh"

  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_BYTES_W;
  localparam int unsigned SPAN_W = WINDOW_BEATS_W + 1;  // 1..16 beats

  logic                    run_q;
  logic                    busy_d;
  logic                    busy_q;
  logic [ BEAT_ADDR_W-1:0] addr_d;
  logic [ BEAT_ADDR_W-1:0] addr_q;
  logic [XFER_BEATS_W-1:0] left_d;
  logic [XFER_BEATS_W-1:0] left_q;
  logic [      SPAN_W-1:0] to_boundary;
  logic [      SPAN_W-1:0] burst_beats;
  logic                    final_burst;
  logic                    accept;

  // BURST SIZE
  assign to_boundary = SPAN_W'(AXI_MAX_BURST) - SPAN_W'(addr_q[WINDOW_BEATS_W-1:0]);
  assign final_burst = (left_q <= XFER_BEATS_W'(to_boundary));
  assign burst_beats = final_burst ? SPAN_W'(left_q) : to_boundary;

  assign burst_valid_o = busy_q;
  assign burst_addr_o = {addr_q, BEAT_BYTES_W'(0)};
  assign burst_len_o = LEN_W'(burst_beats - SPAN_W'(1));
  assign burst_last_o = final_burst;

  // REQUEST INTAKE
  assign req_ready_o = run_q && !busy_q;
  assign accept = req_valid_i && req_ready_o;

  always_comb begin
    busy_d = busy_q;
    addr_d = addr_q;
    left_d = left_q;
    if (accept) begin
      busy_d = 1'b1;
      addr_d = req_i.addr[AXI_ADDR_W-1:BEAT_BYTES_W];
      left_d = req_i.beats;
    end else if (burst_take_i) begin
      busy_d = !final_burst;
      addr_d = addr_q + BEAT_ADDR_W'(burst_beats);
      left_d = left_q - XFER_BEATS_W'(burst_beats);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      busy_q <= 1'b0;
      addr_q <= '0;
      left_q <= '0;
    end else begin
      run_q  <= 1'b1;
      busy_q <= busy_d;
      addr_q <= addr_d;
      left_q <= left_d;
    end
  end

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(ReqValidKnown_A, req_valid_i)
  `DGN_ASSERT_KNOWN(BurstValidKnown_A, burst_valid_o)
  `DGN_ASSERT_HANDSHAKE(ReqHandshake_A, req_valid_i, req_ready_o, req_i)
  `DGN_ASSERT(ReqBeatsNonzero_A, req_valid_i |-> (req_i.beats != '0))
  `DGN_ASSERT(ReqAligned_A, req_valid_i |-> (req_i.addr[BEAT_BYTES_W-1:0] == '0))
  `DGN_ASSERT(TakeOnlyValid_A, burst_take_i |-> burst_valid_o)
  `DGN_ASSERT(
      BurstInWindow_A,
      burst_valid_o |-> (32'(addr_q[WINDOW_BEATS_W-1:0]) + 32'(burst_beats) <= AXI_MAX_BURST))
  `DGN_COVER(WindowCut_C, burst_take_i && !final_burst && (to_boundary != SPAN_W'(AXI_MAX_BURST)))

endmodule
