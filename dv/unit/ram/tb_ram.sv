// Storage wrapper testbench: several RAM shapes and FIFOs under random traffic.
module tb_ram;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  localparam int unsigned Checks = 15;

  logic [Checks-1:0] done;
  int errors[Checks];

  // ONE READ ONE WRITE
  tb_ram_1r1w_check #(
      .DEPTH  (150),
      .WIDTH  (256),
      .TAIL_RF(1'b0)
  ) u_150x256_flops (
      .clk_i(clk),
      .done_o(done[0]),
      .errors_o(errors[0])
  );
  tb_ram_1r1w_check #(
      .DEPTH  (150),
      .WIDTH  (256),
      .TAIL_RF(1'b1)
  ) u_150x256_rf (
      .clk_i(clk),
      .done_o(done[1]),
      .errors_o(errors[1])
  );
  tb_ram_1r1w_check #(
      .DEPTH  (19),
      .WIDTH  (2048),
      .TAIL_RF(1'b0)
  ) u_19x2048 (
      .clk_i(clk),
      .done_o(done[2]),
      .errors_o(errors[2])
  );
  tb_ram_1r1w_check #(
      .DEPTH  (64),
      .WIDTH  (300),
      .TAIL_RF(1'b1)
  ) u_64x300_rf (
      .clk_i(clk),
      .done_o(done[3]),
      .errors_o(errors[3])
  );
  tb_ram_1r1w_check #(
      .DEPTH  (64),
      .WIDTH  (300),
      .TAIL_RF(1'b0)
  ) u_64x300_flops (
      .clk_i(clk),
      .done_o(done[4]),
      .errors_o(errors[4])
  );
  tb_ram_1r1w_check #(
      .DEPTH  (16),
      .WIDTH  (32),
      .TAIL_RF(1'b0)
  ) u_16x32 (
      .clk_i(clk),
      .done_o(done[5]),
      .errors_o(errors[5])
  );
  tb_ram_1r1w_check #(
      .DEPTH  (256),
      .WIDTH  (64),
      .TAIL_RF(1'b1)
  ) u_256x64 (
      .clk_i(clk),
      .done_o(done[6]),
      .errors_o(errors[6])
  );
  tb_ram_1r1w_check #(
      .DEPTH  (300),
      .WIDTH  (20),
      .TAIL_RF(1'b1)
  ) u_300x20_rf (
      .clk_i(clk),
      .done_o(done[7]),
      .errors_o(errors[7])
  );
  tb_ram_1r1w_check #(
      .DEPTH  (561),
      .WIDTH  (256),
      .TAIL_RF(1'b0)
  ) u_561x256 (
      .clk_i(clk),
      .done_o(done[8]),
      .errors_o(errors[8])
  );
  tb_ram_1r1w_check #(
      .DEPTH   (512),
      .WIDTH   (44),
      .SMALL_RF(1'b1)
  ) u_512x44_small (
      .clk_i(clk),
      .done_o(done[14]),
      .errors_o(errors[14])
  );

  // SINGLE PORT
  tb_ram_1rw_check #(
      .DEPTH(150),
      .WIDTH(256)
  ) u_1rw_150x256 (
      .clk_i(clk),
      .done_o(done[9]),
      .errors_o(errors[9])
  );
  tb_ram_1rw_check #(
      .DEPTH(16),
      .WIDTH(32)
  ) u_1rw_16x32 (
      .clk_i(clk),
      .done_o(done[10]),
      .errors_o(errors[10])
  );

  // FIFOS
  tb_fifo_check #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_fifo_4 (
      .clk_i(clk),
      .done_o(done[11]),
      .errors_o(errors[11])
  );
  tb_fifo_check #(
      .WIDTH(37),
      .DEPTH(5)
  ) u_fifo_5 (
      .clk_i(clk),
      .done_o(done[12]),
      .errors_o(errors[12])
  );
  tb_fifo_check #(
      .WIDTH(3),
      .DEPTH(1)
  ) u_fifo_1 (
      .clk_i(clk),
      .done_o(done[13]),
      .errors_o(errors[13])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    for (int i = 0; i < Checks; i++) total += errors[i];
    if (total != 0) $fatal(1, "tb_ram: %0d errors", total);
    $display("PASS tb_ram at %0t", $time);
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "tb_ram: timeout");
  end

endmodule
