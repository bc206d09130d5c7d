// Behavioural model of the 128x64 register file macro, for simulation only.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  localparam int unsigned Rows = 128;

  logic [63:0] mem[Rows];

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // A read of the row being written returns the old contents.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

`ifndef SYNTHESIS
  // An unknown enable would corrupt the macro, so stop the simulation there.
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      $error("%m: unknown write enable or address");
    end
  end

  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      $error("%m: unknown read enable or address");
    end
  end
`endif

endmodule
