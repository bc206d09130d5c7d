// Random traffic on one shape of dgn_ram_1r1w against a behavioural array.
module tb_ram_1r1w_check #(
    parameter int unsigned DEPTH    = 16,
    parameter int unsigned WIDTH    = 32,
    parameter bit          TAIL_RF  = 1'b0,
    parameter bit          SMALL_RF = 1'b0,
    parameter int unsigned CYCLES   = 2000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrW = $clog2(DEPTH);

  logic we;
  logic re;
  logic [AddrW-1:0] waddr;
  logic [AddrW-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  dgn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .TAIL_RF(TAIL_RF),
      .SMALL_RF(SMALL_RF)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // REFERENCE
  logic [WIDTH-1:0] ref_mem[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expect_valid;
  int reads_checked;

  function automatic logic [AddrW-1:0] pick_addr();
    int unsigned r;
    r = $urandom_range(0, 9);
    // Favour the edges of the macro blocks and the tail.
    case (r)
      0: return AddrW'(DEPTH - 1);
      1: return '0;
      2: return AddrW'((DEPTH > 128) ? 127 : DEPTH / 2);
      3: return AddrW'((DEPTH > 128) ? 128 : DEPTH / 2);
      default: return AddrW'($urandom_range(0, DEPTH - 1));
    endcase
  endfunction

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
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    expect_valid = 1'b0;
    reads_checked = 0;
    for (int i = 0; i < DEPTH; i++) written[i] = 1'b0;

    // Fill every row once so later reads all have a reference.
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk_i);
      we = 1'b1;
      waddr = AddrW'(a);
      wdata = random_word();
    end

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk_i);
      we = ($urandom_range(0, 1) == 1);
      re = ($urandom_range(0, 2) != 0);
      waddr = pick_addr();
      raddr = ($urandom_range(0, 4) == 0) ? waddr : pick_addr();
      wdata = random_word();
    end

    @(negedge clk_i);
    we = 1'b0;
    re = 1'b0;
    repeat (3) @(negedge clk_i);
    if (reads_checked < CYCLES / 2) begin
      $error("%m: only %0d reads checked", reads_checked);
      errors_o++;
    end
    done_o = 1'b1;
  end

  // Read data follows the read by one cycle and holds until the next read.
  always @(posedge clk_i) begin
    if (expect_valid && rdata !== expected) begin
      $error("%m: read data %h, expected %h", rdata, expected);
      errors_o++;
    end
    if (expect_valid) reads_checked++;
  end

  always @(posedge clk_i) begin
    if (re) begin
      expect_valid <= written[raddr];
      expected <= ref_mem[raddr];
    end
    if (we) begin
      ref_mem[waddr] <= wdata;
      written[waddr] <= 1'b1;
    end
  end

endmodule
