// Random traffic with backpressure, flushes and resets on one shape of dgn_fifo.
module tb_fifo_check #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned CYCLES = 3000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic rst_n;
  logic flush;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [CountW-1:0] count;

  dgn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // REFERENCE
  logic [WIDTH-1:0] queue[$];
  int pops;
  int fulls;

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    pops = 0;
    fulls = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    repeat (2) @(negedge clk_i);
    rst_n = 1'b1;

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk_i);
      // A producer keeps valid and data until the FIFO takes them.
      if (!in_valid || in_ready) begin
        in_valid = ($urandom_range(0, 3) != 0);
        in_data  = WIDTH'($urandom());
      end
      // Phases with a slow consumer fill the FIFO.
      out_ready = ((c / 200) % 2 == 0) ? ($urandom_range(0, 3) == 0) : ($urandom_range(0, 3) != 0);
      flush = ($urandom_range(0, 499) == 0);
      if ($urandom_range(0, 999) == 0) begin
        rst_n = 1'b0;
        in_valid = 1'b0;
        @(negedge clk_i);
        rst_n = 1'b1;
      end
    end

    @(negedge clk_i);
    in_valid  = 1'b0;
    out_ready = 1'b1;
    repeat (DEPTH + 2) @(negedge clk_i);
    if (out_valid) begin
      $error("%m: FIFO not empty after draining");
      errors_o++;
    end
    if (pops < CYCLES / 4 || fulls == 0) begin
      $error("%m: weak run, %0d pops, %0d cycles full", pops, fulls);
      errors_o++;
    end
    done_o = 1'b1;
  end

  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      queue.delete();
    end else begin
      if (out_valid !== (queue.size() != 0)) begin
        $error("%m: out_valid %b with %0d entries", out_valid, queue.size());
        errors_o++;
      end
      if (in_ready !== (queue.size() < DEPTH)) begin
        $error("%m: in_ready %b with %0d entries", in_ready, queue.size());
        errors_o++;
      end
      if (32'(count) != queue.size()) begin
        $error("%m: count %0d, expected %0d", count, queue.size());
        errors_o++;
      end
      if (!in_ready) fulls++;
      if (out_valid && out_ready) begin
        pops++;
        if (queue.size() == 0 || out_data !== queue[0]) begin
          $error("%m: popped %h, expected %h", out_data, (queue.size() != 0) ? queue[0] : 'x);
          errors_o++;
        end
        if (queue.size() != 0) void'(queue.pop_front());
      end
      if (in_valid && in_ready) queue.push_back(in_data);
      if (flush) queue.delete();
    end
  end

endmodule
