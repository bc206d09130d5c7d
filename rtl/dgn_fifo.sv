// First-word fall-through FIFO in flops.

`include "dgn_assert.svh"

module dgn_fifo #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned PtrW   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ WIDTH-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ WIDTH-1:0] out_data_o,
    output logic [CountW-1:0] count_o
);

  localparam logic [PtrW-1:0] LastSlot = PtrW'(DEPTH - 1);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PtrW-1:0] wr_ptr_d;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_d;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_d;
  logic [CountW-1:0] count_q;

  logic push;
  logic pop;

  assign in_ready_o  = (count_q != CountW'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign count_o     = count_q;

  // Entry select by compare, so a depth that is not a power of two is never read past
  always_comb begin
    out_data_o = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (32'(rd_ptr_q) == i) begin
        out_data_o = mem_q[i];
      end
    end
  end

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // POINTERS
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;

    if (push) begin
      wr_ptr_d = (wr_ptr_q == LastSlot) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop) begin
      rd_ptr_d = (rd_ptr_q == LastSlot) ? '0 : rd_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end

    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      count_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // ASSERTIONS
  `DGN_ASSERT(CountInRange_A, count_q <= CountW'(DEPTH))
  `DGN_ASSERT_NEVER(PushWhenFull_A, push && (count_q == CountW'(DEPTH)))
  `DGN_ASSERT_NEVER(PopWhenEmpty_A, pop && (count_q == '0))
  `DGN_ASSERT(PointersMatchCount_A,
              (count_q == '0 || count_q == CountW'(DEPTH)) == (wr_ptr_q == rd_ptr_q))
  `DGN_ASSERT(CountTracksTransfers_A, !flush_i |=> (count_q == $past(count_q) + CountW'($past(push)
                                      ) - CountW'($past(pop))))
  `DGN_ASSERT(OutputHeld_A, (out_valid_o && !out_ready_i && !flush_i) |=> (out_valid_o && $stable
                            (out_data_o)))
  `DGN_ASSERT_KNOWN(ControlKnown_A, {in_ready_o, out_valid_o, count_o})
  `DGN_ASSERT_KNOWN(OutDataKnown_A, !out_valid_o || !$isunknown(out_data_o))
  `DGN_COVER(Full_C, !in_ready_o)
  `DGN_COVER(PushPopFull_C, !in_ready_o && pop ##1 in_ready_o)

endmodule
