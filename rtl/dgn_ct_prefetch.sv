// Reads a job's columns from the code table ahead of its data and queues their circulants.

`include "dgn_assert.svh"

module dgn_ct_prefetch
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Job
    input logic              start_i,
    input logic [SLOT_W-1:0] slot_i,
    input logic [ COL_W-1:0] n_info_i,
    input logic [ COL_W-1:0] last_col_i,

    // Circulants in column order
    input  logic           pop_i,
    output logic           head_valid_o,
    output dgn_col_circs_t head_o,

    // Code table
    output logic                        ct_req_valid_o,
    output logic           [SLOT_W-1:0] ct_slot_o,
    output logic           [ COL_W-1:0] ct_col_o,
    input  logic                        ct_req_ready_i,
    input  dgn_col_circs_t              ct_circs_i
);

  localparam int unsigned DEPTH = 3;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CIRCS_W = $bits(dgn_col_circs_t);

  // REQUESTS
  logic active_q;
  logic inflight_q;
  logic [SLOT_W-1:0] slot_q;
  logic [COL_W-1:0] n_info_q;
  logic [COL_W-1:0] last_col_q;
  logic [COL_W-1:0] col_q;
  logic [COUNT_W-1:0] count;
  logic issue;

  // The count does not wait for this cycle's pop, so the queue holds one entry more than a
  // stream of one column a cycle needs. That keeps the pop off the table's address path.
  assign ct_req_valid_o = active_q && (int'(count) + int'(inflight_q) < DEPTH);
  assign ct_slot_o = slot_q;
  assign ct_col_o = col_q;
  assign issue = ct_req_valid_o && ct_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      inflight_q <= 1'b0;
      slot_q     <= '0;
      n_info_q   <= '0;
      last_col_q <= '0;
      col_q      <= '0;
    end else begin
      inflight_q <= issue;
      if (start_i) begin
        active_q   <= 1'b1;
        slot_q     <= slot_i;
        n_info_q   <= n_info_i;
        last_col_q <= last_col_i;
        col_q      <= '0;
      end else if (issue) begin
        if (col_q == last_col_q) begin
          active_q <= 1'b0;
        end else if (col_q == n_info_q - COL_W'(1)) begin
          col_q <= COL_W'(KB);
        end else begin
          col_q <= col_q + COL_W'(1);
        end
      end
    end
  end

  // QUEUE
  logic push_ready;
  logic [CIRCS_W-1:0] head_bits;

  dgn_fifo #(
      .WIDTH(CIRCS_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (inflight_q),
      .in_ready_o (push_ready),
      .in_data_i  (ct_circs_i),
      .out_valid_o(head_valid_o),
      .out_ready_i(pop_i),
      .out_data_o (head_bits),
      .count_o    (count)
  );

  assign head_o = dgn_col_circs_t'(head_bits);

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(CtReqValidKnown_A, ct_req_valid_o)
  `DGN_ASSERT_KNOWN(HeadValidKnown_A, head_valid_o)
  `DGN_ASSERT_HANDSHAKE(CtReqHandshake_A, ct_req_valid_o, ct_req_ready_i, {ct_slot_o, ct_col_o})
  `DGN_ASSERT(PushHasRoom_A, inflight_q |-> push_ready)
  `DGN_ASSERT(PopWithHead_A, pop_i |-> head_valid_o)
  `DGN_ASSERT(StartWhenDrained_A, start_i |-> !active_q && !inflight_q && !head_valid_o)
  `DGN_ASSERT(LastAfterInfo_A,
              start_i |-> (last_col_i == n_info_i - COL_W'(1)) || (last_col_i >= COL_W'(KB)))
  `DGN_COVER(QueueFull_C, count == COUNT_W'(DEPTH))
  `DGN_COVER(RequestHeld_C, ct_req_valid_o && !ct_req_ready_i)

endmodule
