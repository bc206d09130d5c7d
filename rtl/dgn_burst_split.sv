// Splits one client transfer into INCR bursts that stay inside an aligned window.

`include "dgn_assert.svh"

module dgn_burst_split
  import dgn_pkg::*;
#(
    parameter  int unsigned WINDOW_BEATS   = AXI_MAX_BURST,  // power of two, at most 16
    localparam int unsigned BEAT_BYTES_W   = $clog2(AXI_DATA_W / 8),
    localparam int unsigned WINDOW_BEATS_W = $clog2(WINDOW_BEATS),
    localparam int unsigned LEN_W          = $clog2(AXI_MAX_BURST)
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

  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_BYTES_W;
  localparam int unsigned SPAN_W = WINDOW_BEATS_W + 1;  // 1..WINDOW_BEATS beats

  logic                    run_q;
  logic                    busy_d;
  logic                    busy_q;
  logic [ BEAT_ADDR_W-1:0] addr_d;
  logic [ BEAT_ADDR_W-1:0] addr_q;
  logic [XFER_BEATS_W-1:0] left_d;
  logic [XFER_BEATS_W-1:0] left_q;  // beats from the current burst on
  logic [       LEN_W-1:0] len_d;
  logic [       LEN_W-1:0] len_q;
  logic                    final_d;
  logic                    final_q;
  logic                    accept;

  // First burst of a new request
  logic [      SPAN_W-1:0] req_to_boundary;
  logic                    req_final;
  logic [      SPAN_W-1:0] req_beats;

  // Burst after a cut, which always starts on a window
  logic [ BEAT_ADDR_W-1:0] next_addr;
  logic [XFER_BEATS_W-1:0] next_left;
  logic                    next_final;
  logic [      SPAN_W-1:0] next_beats;

  // BURST SIZE
  // The size of the next burst is worked out a cycle ahead from registers alone, so the
  // take, which comes late out of the arbiter, only selects.
  assign req_to_boundary = SPAN_W'(WINDOW_BEATS) -
      SPAN_W'(req_i.addr[BEAT_BYTES_W+:WINDOW_BEATS_W]);
  assign req_final = (req_i.beats <= XFER_BEATS_W'(req_to_boundary));
  assign req_beats = req_final ? SPAN_W'(req_i.beats) : req_to_boundary;

  assign next_addr = {
    addr_q[BEAT_ADDR_W-1:WINDOW_BEATS_W] + (BEAT_ADDR_W - WINDOW_BEATS_W)'(1), WINDOW_BEATS_W'(0)
  };
  assign next_left = left_q - XFER_BEATS_W'(len_q) - XFER_BEATS_W'(1);
  assign next_final = (next_left <= XFER_BEATS_W'(WINDOW_BEATS));
  assign next_beats = next_final ? SPAN_W'(next_left) : SPAN_W'(WINDOW_BEATS);

  assign burst_valid_o = busy_q;
  assign burst_addr_o = {addr_q, BEAT_BYTES_W'(0)};
  assign burst_len_o = len_q;
  assign burst_last_o = final_q;

  // REQUEST INTAKE
  assign req_ready_o = run_q && !busy_q;
  assign accept = req_valid_i && req_ready_o;

  always_comb begin
    busy_d  = busy_q;
    addr_d  = addr_q;
    left_d  = left_q;
    len_d   = len_q;
    final_d = final_q;
    if (accept) begin
      busy_d  = 1'b1;
      addr_d  = req_i.addr[AXI_ADDR_W-1:BEAT_BYTES_W];
      left_d  = req_i.beats;
      len_d   = LEN_W'(req_beats - SPAN_W'(1));
      final_d = req_final;
    end else if (burst_take_i) begin
      busy_d  = !final_q;
      addr_d  = next_addr;
      left_d  = next_left;
      len_d   = LEN_W'(next_beats - SPAN_W'(1));
      final_d = next_final;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      busy_q  <= 1'b0;
      addr_q  <= '0;
      left_q  <= '0;
      len_q   <= '0;
      final_q <= 1'b0;
    end else begin
      run_q   <= 1'b1;
      busy_q  <= busy_d;
      addr_q  <= addr_d;
      left_q  <= left_d;
      len_q   <= len_d;
      final_q <= final_d;
    end
  end

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(ReqValidKnown_A, req_valid_i)
  `DGN_ASSERT_KNOWN(BurstValidKnown_A, burst_valid_o)
  `DGN_ASSERT_HANDSHAKE(ReqHandshake_A, req_valid_i, req_ready_o, req_i)
  `DGN_ASSERT(ReqBeatsNonzero_A, req_valid_i |-> (req_i.beats != '0))
  `DGN_ASSERT(ReqAligned_A, req_valid_i |-> (req_i.addr[BEAT_BYTES_W-1:0] == '0))
  `DGN_ASSERT(TakeOnlyValid_A, burst_take_i |-> burst_valid_o)
  `DGN_ASSERT(BurstInWindow_A,
              burst_valid_o |-> (int'(addr_q[WINDOW_BEATS_W-1:0]) + int'(len_q) < WINDOW_BEATS))
  `DGN_ASSERT(
      CutAtWindowEnd_A,
      burst_valid_o && !final_q |-> (int'(addr_q[WINDOW_BEATS_W-1:0]) + int'(len_q) == WINDOW_BEATS - 1))
  `DGN_ASSERT(FinalTakesRest_A, burst_valid_o && final_q |-> (int'(len_q) + 1 == int'(left_q)))
  `DGN_ASSERT(MoreThanBurst_A, burst_valid_o && !final_q |-> (int'(len_q) + 1 < int'(left_q)))
  `DGN_COVER(WindowCut_C,
             burst_take_i && !final_q && (addr_q[WINDOW_BEATS_W-1:0] != WINDOW_BEATS_W'(0)))

endmodule
