// Checks that the burst splitter cuts each transfer into in-order bursts inside a window.
`include "dgn_assert.svh"

module dgn_burst_split_formal
  import dgn_pkg::*;
#(
    parameter bit          GRANT_ALWAYS = 1'b0,
    parameter int unsigned WINDOW_BEATS = AXI_MAX_BURST
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      req_valid_i,
    input dgn_xfer_t req_i,
    input logic      take_i
);

  localparam int unsigned BEAT_BYTES_W = $clog2(AXI_DATA_W / 8);
  localparam int unsigned WINDOW_BEATS_W = $clog2(WINDOW_BEATS);
  localparam int unsigned LEN_W = $clog2(AXI_MAX_BURST);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_BYTES_W;
  localparam int unsigned BURSTS_W = XFER_BEATS_W + 1;

  logic                  req_ready;
  logic                  burst_valid;
  logic [AXI_ADDR_W-1:0] burst_addr;
  logic [     LEN_W-1:0] burst_len;
  logic                  burst_last;
  logic                  burst_take;

  dgn_burst_split #(
      .WINDOW_BEATS(WINDOW_BEATS)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_i        (req_i),
      .req_ready_o  (req_ready),
      .burst_valid_o(burst_valid),
      .burst_addr_o (burst_addr),
      .burst_len_o  (burst_len),
      .burst_last_o (burst_last),
      .burst_take_i (burst_take)
  );

  // The arbiter takes only an offered burst
  assign burst_take = burst_valid && (GRANT_ALWAYS || take_i);

  // REFERENCE OF THE OPEN TRANSFER
  logic                    accept;
  logic [         LEN_W:0] beats;  // of the offered burst, 1..16
  logic                    open_q;
  logic [ BEAT_ADDR_W-1:0] next_q;  // beat address the next burst must start at
  logic [XFER_BEATS_W-1:0] left_q;  // beats not yet taken
  logic [    BURSTS_W-1:0] bound_q;  // bursts the transfer may take
  logic [    BURSTS_W-1:0] cycles_q;  // cycles since the transfer was taken

  logic [    BURSTS_W-1:0] req_span;

  assign accept = req_valid_i && req_ready;
  assign beats = (LEN_W + 1)'(burst_len) + (LEN_W + 1)'(1);
  // Windows the transfer touches
  assign req_span = (BURSTS_W'(req_i.addr[BEAT_BYTES_W+:WINDOW_BEATS_W]) + BURSTS_W'(req_i.beats)
                     + BURSTS_W'(WINDOW_BEATS - 1)) >> WINDOW_BEATS_W;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= 1'b0;
      next_q   <= '0;
      left_q   <= '0;
      bound_q  <= '0;
      cycles_q <= '0;
    end else if (accept) begin
      open_q   <= 1'b1;
      next_q   <= req_i.addr[AXI_ADDR_W-1:BEAT_BYTES_W];
      left_q   <= req_i.beats;
      bound_q  <= req_span;
      cycles_q <= '0;
    end else if (open_q) begin
      cycles_q <= cycles_q + BURSTS_W'(1);
      if (burst_take) begin
        open_q <= !burst_last;
        next_q <= next_q + BEAT_ADDR_W'(beats);
        left_q <= left_q - XFER_BEATS_W'(beats);
      end
    end
  end

  // PROPERTIES
  // A burst is offered exactly while a transfer is open
  logic prop_open;
  // The burst stays inside its window
  logic prop_window;
  // It starts where the previous one ended, or at the transfer's start
  logic prop_order;
  // It takes no beat past the transfer's end
  logic prop_no_excess;
  // The final burst takes all that is left, and only the final one does
  logic prop_last;
  // A transfer ends within the number of windows it touches
  logic prop_progress;
  // A new transfer is taken only when the last one has ended
  logic prop_one_open;

  assign prop_open = (burst_valid == open_q);
  assign prop_window = !burst_valid ||
      (32'(burst_addr[BEAT_BYTES_W+:WINDOW_BEATS_W]) + 32'(burst_len) < WINDOW_BEATS);
  assign prop_order = !burst_valid || (burst_addr == {next_q, BEAT_BYTES_W'(0)});
  assign prop_no_excess = !burst_valid || (XFER_BEATS_W'(beats) <= left_q);
  assign prop_last = !burst_valid || (burst_last == (XFER_BEATS_W'(beats) == left_q));
  assign prop_progress = !open_q || (cycles_q < bound_q);
  assign prop_one_open = !accept || !open_q;

`ifdef FORMAL
  // Reset in the first cycle
  logic f_started_q = 1'b0;
  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
  end

  // Requests as the clients make them
  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
    end
    if (req_valid_i) begin
      assume (req_i.beats != '0);
      assume (req_i.addr[BEAT_BYTES_W-1:0] == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      open_f : assert (prop_open);
      window_f : assert (prop_window);
      order_f : assert (prop_order);
      no_excess_f : assert (prop_no_excess);
      last_f : assert (prop_last);
      one_open_f : assert (prop_one_open);
      if (GRANT_ALWAYS) begin
        progress_f : assert (prop_progress);
      end
    end
  end
`endif

  // CONCURRENT FORM
  `DGN_ASSERT(Open_A, burst_valid == open_q)
  `DGN_ASSERT(
      Window_A,
      burst_valid |-> (32'(burst_addr[BEAT_BYTES_W+:WINDOW_BEATS_W]) + 32'(burst_len) < WINDOW_BEATS))
  `DGN_ASSERT(Order_A, burst_valid |-> burst_addr == {next_q, BEAT_BYTES_W'(0)})
  `DGN_ASSERT(NoExcess_A, burst_valid |-> XFER_BEATS_W'(beats) <= left_q)
  `DGN_ASSERT(Last_A, burst_valid |-> burst_last == (XFER_BEATS_W'(beats) == left_q))
  `DGN_ASSERT(OneOpen_A, accept |-> !open_q)
  if (GRANT_ALWAYS) begin : g_progress
    `DGN_ASSERT(Progress_A, open_q |-> cycles_q < bound_q)
  end
  `DGN_COVER(TransferDone_C, burst_take && burst_last)

endmodule
