// Random traffic on one shape of dgn_ram_1rw against a behavioural array.
module tb_ram_1rw_check #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 2000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrW = $clog2(DEPTH);

  logic en;
  logic we;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  dgn_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // REFERENCE
  logic [WIDTH-1:0] ref_mem[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expect_valid;
  int reads_checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] w = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      w = (w << 32) | WIDTH'($urandom());
    end
    return w;
  endfunction

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expect_valid = 1'b0;
    reads_checked = 0;

    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk_i);
      en = 1'b1;
      we = 1'b1;
      addr = AddrW'(a);
      wdata = random_word();
    end

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk_i);
      en = ($urandom_range(0, 3) != 0);
      we = ($urandom_range(0, 1) == 1);
      addr = AddrW'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
    end

    @(negedge clk_i);
    en = 1'b0;
    repeat (3) @(negedge clk_i);
    if (reads_checked < CYCLES / 4) begin
      $error("%m: only %0d reads checked", reads_checked);
      errors_o++;
    end
    done_o = 1'b1;
  end

  always @(posedge clk_i) begin
    if (expect_valid && rdata !== expected) begin
      $error("%m: read data %h, expected %h", rdata, expected);
      errors_o++;
    end
    if (expect_valid) reads_checked++;
  end

  always @(posedge clk_i) begin
    if (en && !we) begin
      expect_valid <= 1'b1;
      expected <= ref_mem[addr];
    end
    if (en && we) begin
      ref_mem[addr] <= wdata;
    end
  end

endmodule
