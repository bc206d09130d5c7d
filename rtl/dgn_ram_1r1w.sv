// Memory with one read and one write port, mapped to register file macros or flops.

`include "dgn_assert.svh"

module dgn_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    parameter bit TAIL_RF = 1'b0,  // rows past the last 128-row block in 32x46 macros
    parameter bit SMALL_RF = 1'b0,  // every row in 32x46 macros, none in 128x64
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  // MAPPING
  localparam int unsigned BigRows = 128;
  localparam int unsigned BigWidth = 64;
  localparam int unsigned BigAddrW = 7;
  localparam int unsigned SmallRows = 32;
  localparam int unsigned SmallWidth = 46;
  localparam int unsigned SmallAddrW = 5;
  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned FlopDepthMax = 63;

  localparam bit AllFlops = (DEPTH * WIDTH <= FlopBitsMax) || (DEPTH <= FlopDepthMax);
  localparam int unsigned Blocks = (AllFlops || SMALL_RF) ? 0 : DEPTH / BigRows;
  localparam int unsigned BigSlices = (WIDTH + BigWidth - 1) / BigWidth;
  localparam int unsigned TailRows = DEPTH - Blocks * BigRows;
  localparam bit TailInRf = !AllFlops && (TAIL_RF || SMALL_RF) && (TailRows != 0);
  localparam int unsigned TailBanks = (TailRows + SmallRows - 1) / SmallRows;
  localparam int unsigned SmallSlices = (WIDTH + SmallWidth - 1) / SmallWidth;
  localparam int unsigned TailAddrW = (TailRows > 1) ? $clog2(TailRows) : 1;
  localparam int unsigned BankW = (TailBanks > 1) ? $clog2(TailBanks) : 1;

  // Region of an address: 0..Blocks-1 are macro blocks, Blocks is the tail
  localparam int unsigned Regions = Blocks + 1;
  localparam int unsigned RegionW = (Regions > 1) ? $clog2(Regions) : 1;

  // ADDRESS SPLIT
  logic [RegionW-1:0] read_region;
  logic [RegionW-1:0] write_region;
  logic [RegionW-1:0] read_region_q;

  if (AddrW <= BigAddrW || Blocks == 0) begin : g_one_region
    assign read_region  = '0;
    assign write_region = '0;
  end else begin : g_regions
    assign read_region  = RegionW'(raddr_i[AddrW-1:BigAddrW]);
    assign write_region = RegionW'(waddr_i[AddrW-1:BigAddrW]);
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      read_region_q <= read_region;
    end
  end

  // Padded to a power of two so that no read index passes the end
  logic [2**RegionW-1:0][WIDTH-1:0] region_rdata;

  for (genvar r = Regions; r < 2 ** RegionW; r++) begin : g_spare_region
    assign region_rdata[r] = '0;
  end

  // MACRO BLOCKS
  for (genvar b = 0; b < Blocks; b++) begin : g_block
    logic block_we;
    logic block_re;
    /* verilator lint_off UNUSEDSIGNAL */
    // The last slice is wider than the data and its spare read bits go nowhere.
    logic [BigSlices*BigWidth-1:0] block_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [BigSlices*BigWidth-1:0] block_wdata;

    assign block_we = we_i && (write_region == RegionW'(b));
    assign block_re = re_i && (read_region == RegionW'(b));
    assign block_wdata = (BigSlices * BigWidth)'(wdata_i);

    for (genvar s = 0; s < BigSlices; s++) begin : g_slice
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .wen_in   (block_we),
          .ren_in   (block_re),
          .raddr_in (raddr_i[BigAddrW-1:0]),
          .waddr_in (waddr_i[BigAddrW-1:0]),
          .wdata_in (block_wdata[s*BigWidth+:BigWidth]),
          .wmask_in ({BigWidth{1'b1}}),
          .rdata_out(block_rdata[s*BigWidth+:BigWidth])
      );
    end

    assign region_rdata[b] = block_rdata[WIDTH-1:0];
  end

  // TAIL ROWS
  if (TailRows == 0) begin : g_no_tail
    assign region_rdata[Blocks] = '0;
  end else begin : g_tail
    logic tail_we;
    logic tail_re;
    logic [TailAddrW-1:0] tail_waddr;
    logic [TailAddrW-1:0] tail_raddr;

    assign tail_we = we_i && (write_region == RegionW'(Blocks));
    assign tail_re = re_i && (read_region == RegionW'(Blocks));

    // The tail starts on a 128-row boundary, so its row is the low address bits.
    assign tail_waddr = TailAddrW'(waddr_i);
    assign tail_raddr = TailAddrW'(raddr_i);

    if (TailInRf) begin : g_rf
      logic [BankW-1:0] bank_q;
      /* verilator lint_off UNUSEDSIGNAL */
      // Spare bits of the last slice, as in the big blocks.
      logic [2**BankW-1:0][SmallSlices*SmallWidth-1:0] bank_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [SmallSlices*SmallWidth-1:0] bank_wdata;

      assign bank_wdata = (SmallSlices * SmallWidth)'(wdata_i);

      for (genvar k = 0; k < TailBanks; k++) begin : g_bank
        logic bank_we;
        logic bank_re;

        if (TailBanks == 1) begin : g_one
          assign bank_we = tail_we;
          assign bank_re = tail_re;
        end else begin : g_many
          assign bank_we = tail_we && (tail_waddr[TailAddrW-1:SmallAddrW] == BankW'(k));
          assign bank_re = tail_re && (tail_raddr[TailAddrW-1:SmallAddrW] == BankW'(k));
        end

        for (genvar s = 0; s < SmallSlices; s++) begin : g_slice
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .wen_in   (bank_we),
              .ren_in   (bank_re),
              .raddr_in (SmallAddrW'(tail_raddr)),
              .waddr_in (SmallAddrW'(tail_waddr)),
              .wdata_in (bank_wdata[s*SmallWidth+:SmallWidth]),
              .wmask_in ({SmallWidth{1'b1}}),
              .rdata_out(bank_rdata[k][s*SmallWidth+:SmallWidth])
          );
        end
      end

      for (genvar k = TailBanks; k < 2 ** BankW; k++) begin : g_spare_bank
        assign bank_rdata[k] = '0;
      end

      if (TailBanks == 1) begin : g_one_sel
        assign bank_q = '0;
      end else begin : g_bank_sel
        always_ff @(posedge clk_i) begin
          if (tail_re) begin
            bank_q <= tail_raddr[TailAddrW-1:SmallAddrW];
          end
        end
      end

      assign region_rdata[Blocks] = bank_rdata[bank_q][WIDTH-1:0];
    end else begin : g_flops
      logic [TailRows-1:0][WIDTH-1:0] mem_q;  // packed, so synthesis keeps it as flops
      logic [WIDTH-1:0] tail_rdata_q;

      logic tail_wrow_valid;
      logic tail_rrow_valid;

      // The row index is wider than the tail, so rows past it are never addressed.
      assign tail_wrow_valid = 32'(tail_waddr) < TailRows;
      assign tail_rrow_valid = 32'(tail_raddr) < TailRows;

      always_ff @(posedge clk_i) begin
        if (tail_we && tail_wrow_valid) begin
          mem_q[tail_waddr] <= wdata_i;
        end
      end

      logic [WIDTH-1:0] tail_row_data;

      // Row select by compare, so no read index passes the last row
      always_comb begin
        tail_row_data = '0;
        for (int unsigned row = 0; row < TailRows; row++) begin
          if (32'(tail_raddr) == row) begin
            tail_row_data = mem_q[row];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (tail_re && tail_rrow_valid) begin
          tail_rdata_q <= tail_row_data;
        end
      end

      assign region_rdata[Blocks] = tail_rdata_q;
    end
  end

  // READ DATA
  assign rdata_o = region_rdata[read_region_q];

  // ASSERTIONS
`ifndef SYNTHESIS
  // No reset reaches this wrapper, so its assertions are enabled from time zero.
  logic rst_ni;
  assign rst_ni = 1'b1;
`endif

  `DGN_ASSERT(ReadAddrInRange_A, re_i |-> (int'(raddr_i) < DEPTH))
  `DGN_ASSERT(WriteAddrInRange_A, we_i |-> (int'(waddr_i) < DEPTH))
  `DGN_COVER(ReadWriteSameRow_C, re_i && we_i && (raddr_i == waddr_i))

`ifndef SYNTHESIS
  initial begin
    if (DEPTH < 2) $fatal(1, "%m: DEPTH must be at least 2");
  end
`endif

endmodule
