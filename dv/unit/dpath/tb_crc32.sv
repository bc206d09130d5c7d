// CRC-32 unit against zlib values for several message lengths.
module tb_crc32;
  import dgn_pkg::*;

  `include "crc_vectors.svh"

  logic                  clk;
  logic                  rst_n;
  logic                  init;
  logic                  valid;
  logic [AXI_DATA_W-1:0] data;
  logic [           2:0] qwords;
  logic [          31:0] crc;
  int                    errors;
  int                    checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dgn_crc32 u_crc (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .init_i  (init),
      .valid_i (valid),
      .data_i  (data),
      .qwords_i(qwords),
      .crc_o   (crc)
  );

  // Same generator as crc_vectors.py
  function automatic void next_byte(inout logic [31:0] state, output logic [7:0] value);
    state = (state * 32'd1103515245 + 32'd12345) & 32'h7FFF_FFFF;
    value = state[23:16];
  endfunction

  // Sends one message. The check runs CRC_LAT cycles after the last beat, in
  // parallel with whatever the caller drives next.
  task automatic send(int vec, int gap, bit early_init);
    logic [31:0] state;
    int          beats;
    state = CRC_SEED[vec];
    beats = (CRC_LENGTH[vec] + 31) / 32;
    if (early_init) begin
      init = 1'b1;
      @(negedge clk);
      init = 1'b0;
      repeat ($urandom_range(2)) @(negedge clk);
    end
    for (int b = 0; b < beats; b++) begin
      int left;
      left = CRC_LENGTH[vec] - 32 * b;
      data = {8{$urandom()}};
      for (int k = 0; k < 32 && k < left; k++) next_byte(state, data[8*k+:8]);
      qwords = (left >= 32) ? 3'd4 : 3'(left / 8);
      valid  = 1'b1;
      init   = (b == 0) && !early_init;
      @(negedge clk);
      valid = 1'b0;
      init  = 1'b0;
      data  = {8{$urandom()}};
      if (b != beats - 1) repeat ((gap > 0) ? $urandom_range(gap) : 0) @(negedge clk);
    end
    fork
      begin
        automatic int v = vec;
        repeat (CRC_LAT - 1) @(negedge clk);
        checks++;
        if (crc !== CRC_EXPECTED[v]) begin
          $error("vector %0d (%0d bytes): crc %h, zlib %h", v, CRC_LENGTH[v], crc, CRC_EXPECTED[v]);
          errors++;
        end
      end
    join_none
  endtask

  initial begin
    errors = 0;
    checks = 0;
    rst_n  = 1'b0;
    init   = 1'b0;
    valid  = 1'b0;
    data   = '0;
    qwords = 3'd4;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Back to back, with gaps, and with init ahead of the data
    for (int round = 0; round < 4; round++) begin
      for (int v = 0; v < CRC_VECTORS; v++) begin
        send(v, (round == 0) ? 0 : 3, round == 3);
      end
    end
    repeat (2 * CRC_LAT + 2) @(negedge clk);

    if (checks != 4 * CRC_VECTORS) begin
      $error("only %0d of %0d checks ran", checks, 4 * CRC_VECTORS);
      errors++;
    end
    $display("tb_crc32: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
