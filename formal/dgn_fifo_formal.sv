// Checks that the FIFO hands out every pushed word once, in order, with a true count.
`include "dgn_assert.svh"

module dgn_fifo_formal #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             mark_i        // follow the word pushed now
);

  logic              in_ready;
  logic              out_valid;
  logic [ WIDTH-1:0] out_data;
  logic [CountW-1:0] count;

  dgn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // REFERENCE COUNT AND ONE FOLLOWED WORD
  // Any pushed word may be the followed one, so what holds for it holds for all.
  logic              push;
  logic              pop;
  logic [CountW-1:0] count_q;
  logic              follow_q;
  logic [ WIDTH-1:0] word_q;
  logic [CountW-1:0] ahead_q;  // words to leave before the followed one

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      follow_q <= 1'b0;
      word_q   <= '0;
      ahead_q  <= '0;
    end else if (flush_i) begin
      count_q  <= '0;
      follow_q <= 1'b0;
    end else begin
      count_q <= count_q + CountW'(push) - CountW'(pop);
      if (follow_q) begin
        if (pop) begin
          follow_q <= (ahead_q != '0);
          ahead_q  <= ahead_q - CountW'(1);
        end
      end else if (push && mark_i) begin
        follow_q <= 1'b1;
        word_q   <= in_data_i;
        ahead_q  <= count_q - CountW'(pop);
      end
    end
  end

  // PROPERTIES
  // The count is pushes less pops since the last flush
  logic prop_count;
  // Ready and valid follow the count: no push when full, no pop when empty
  logic prop_flags;
  // The followed word leaves at its turn and unchanged
  logic prop_order;

  assign prop_count = (count == count_q);
  assign prop_flags = (in_ready == (count_q < CountW'(DEPTH))) && (out_valid == (count_q != '0));
  assign prop_order = !(follow_q && pop && (ahead_q == '0)) || (out_data == word_q);

`ifdef FORMAL
  // Reset in the first cycle
  logic f_started_q = 1'b0;
  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
  end

  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      count_f : assert (prop_count);
      flags_f : assert (prop_flags);
      order_f : assert (prop_order);
    end
  end
`endif

  // CONCURRENT FORM
  `DGN_ASSERT(Count_A, count == count_q)
  `DGN_ASSERT(Flags_A, (in_ready == (count_q < CountW'(DEPTH))) && (out_valid == (count_q != '0)))
  `DGN_ASSERT(Order_A, follow_q && pop && (ahead_q == '0) |-> out_data == word_q)
  `DGN_COVER(FollowedOut_C, follow_q && pop && (ahead_q == '0) && (count_q == CountW'(DEPTH)))

endmodule
