// Encoder against an independent syndrome check, a serial CRC and the image layout.
module tb_encoder;
  import dgn_pkg::*;
  import dgn_code_rom_pkg::*;

  localparam int unsigned MAX_IMAGE = INFO_BYTES + MB_MAX * COL_BYTES;
  localparam int unsigned PARITY_DEADLINE = 40;  // cycles from the last read beat
  localparam int unsigned TIMEOUT = 20000;

  logic clk;
  logic rst_n;
  int   cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                       cmd_valid;
  dgn_enc_cmd_t               cmd;
  logic                       cmd_ready;
  logic                       rsp_valid;
  dgn_job_rsp_t               rsp;
  logic                       rsp_ready;
  logic           [      1:0] ct_slot;
  logic           [COL_W-1:0] ct_col;
  dgn_col_circs_t             ct_circs;
  logic                       rd_req_valid;
  dgn_xfer_t                  rd_req;
  logic                       rd_req_ready;
  logic                       rd_beat_valid;
  dgn_rbeat_t                 rd_beat;
  logic                       rd_beat_ready;
  logic                       wr_req_valid;
  dgn_xfer_t                  wr_req;
  logic                       wr_req_ready;
  logic                       wr_beat_valid;
  dgn_wbeat_t                 wr_beat;
  logic                       wr_beat_ready;
  logic                       wr_rsp_valid;
  logic                       wr_rsp_err;
  logic                       wr_rsp_ready;

  dgn_encoder u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .cmd_ready_o    (cmd_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .rsp_ready_i    (rsp_ready),
      .ct_slot_o      (ct_slot),
      .ct_col_o       (ct_col),
      .ct_circs_i     (ct_circs),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_o       (rd_req),
      .rd_req_ready_i (rd_req_ready),
      .rd_beat_valid_i(rd_beat_valid),
      .rd_beat_i      (rd_beat),
      .rd_beat_ready_o(rd_beat_ready),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_o       (wr_req),
      .wr_req_ready_i (wr_req_ready),
      .wr_beat_valid_o(wr_beat_valid),
      .wr_beat_o      (wr_beat),
      .wr_beat_ready_i(wr_beat_ready),
      .wr_rsp_valid_i (wr_rsp_valid),
      .wr_rsp_err_i   (wr_rsp_err),
      .wr_rsp_ready_o (wr_rsp_ready)
  );

  // CODE TABLE ENCODER PORT
  function automatic dgn_col_circs_t info_circs(int slot, int col);
    dgn_col_circs_t circs;
    circs = '0;
    if (slot < DEFAULT_SLOTS && col < KB) begin
      for (int g = 0; g < GROUPS; g++) begin
        circs[g].valid = 1'b1;
        circs[g].row   = ROW_W'(GROUPS * DEFAULT_TABLE[slot][col][g][ROW_IDX_W+SHIFT_W-1:SHIFT_W] + g);
        circs[g].shift = DEFAULT_TABLE[slot][col][g][SHIFT_W-1:0];
      end
    end
    return circs;
  endfunction

  always @(posedge clk) ct_circs <= info_circs(int'(ct_slot), int'(ct_col));

  // JOB STATE
  byte unsigned src[INFO_BYTES];
  byte unsigned dst[ MAX_IMAGE];
  int s_bytes, m_bytes, p_bytes, len, mb, n_info, n_beats;
  int err_beat;  // read beat that returns an error, -1 for none
  bit wr_err;
  int rd_gap, wr_gap, rsp_gap;  // stall percentages
  int errors, jobs, worst_parity;
  int rd_beats_seen, wr_beats_seen, last_rd_cycle, last_wr_cycle;
  int wr_req_seen, rd_req_seen;
  bit wr_done;

  // READ CLIENT
  always @(posedge clk) begin
    rd_req_ready <= ($urandom_range(99) >= 30);
  end

  initial begin
    rd_beat_valid = 1'b0;
    rd_beat = '0;
    forever begin
      @(negedge clk);
      if (rd_req_seen > 0 && rd_beats_seen < n_beats_in() && $urandom_range(99) >= rd_gap) begin
        int b;
        b = rd_beats_seen;
        rd_beat_valid = 1'b1;
        for (int k = 0; k < COL_BYTES; k++) begin
          int o;
          o = COL_BYTES * b + k;
          rd_beat.data[8*k+:8] = (o < s_bytes + m_bytes) ? src[o] : 8'($urandom());
        end
        rd_beat.err  = (b == err_beat);
        rd_beat.last = (b == n_beats_in() - 1);
        do @(posedge clk); while (!rd_beat_ready);
        rd_beats_seen++;
        last_rd_cycle = cycle;
        @(negedge clk);
        rd_beat_valid = 1'b0;
      end
    end
  end

  function automatic int n_beats_in();
    return n_info;
  endfunction

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      if (rd_req.addr !== cmd.src || int'(rd_req.beats) != n_info) begin
        $error("job %0d: read request %h/%0d, want %h/%0d", jobs, rd_req.addr, rd_req.beats,
               cmd.src, n_info);
        errors++;
      end
      rd_req_seen++;
    end
  end

  // WRITE CLIENT
  always @(posedge clk) begin
    wr_req_ready  <= ($urandom_range(99) >= 30);
    wr_beat_ready <= ($urandom_range(99) >= wr_gap);
    rsp_ready     <= ($urandom_range(99) >= rsp_gap);
    if (rst_n && wr_req_valid && wr_req_ready) begin
      if (wr_req.addr !== cmd.dst || int'(wr_req.beats) != n_beats) begin
        $error("job %0d: write request %h/%0d, want %h/%0d", jobs, wr_req.addr, wr_req.beats,
               cmd.dst, n_beats);
        errors++;
      end
      wr_req_seen++;
    end
    if (rst_n && wr_beat_valid && wr_beat_ready) begin
      for (int k = 0; k < COL_BYTES; k++) begin
        int o;
        o = COL_BYTES * wr_beats_seen + k;
        if (wr_beat.strb[k]) begin
          if (o >= len) begin
            $error("job %0d: byte %0d written past the image", jobs, o);
            errors++;
          end else begin
            dst[o] = wr_beat.data[8*k+:8];
          end
        end else if (o < len && err_beat < 0) begin
          $error("job %0d: byte %0d of the image not written", jobs, o);
          errors++;
        end
      end
      if (wr_req_seen == 0) begin
        $error("job %0d: write beat before the write request", jobs);
        errors++;
      end
      if (wr_beat.last !== (wr_beats_seen == n_beats - 1)) begin
        $error("job %0d: beat %0d last flag %0b", jobs, wr_beats_seen, wr_beat.last);
        errors++;
      end
      wr_beats_seen++;
      last_wr_cycle = cycle;
    end
  end

  initial begin
    wr_rsp_valid = 1'b0;
    wr_rsp_err   = 1'b0;
    forever begin
      @(negedge clk);
      if (wr_beats_seen == n_beats && n_beats > 0 && !wr_done) begin
        repeat ($urandom_range(40)) @(negedge clk);
        wr_rsp_valid = 1'b1;
        wr_rsp_err   = wr_err;
        do @(posedge clk); while (!wr_rsp_ready);
        wr_done = 1'b1;
        @(negedge clk);
        wr_rsp_valid = 1'b0;
        wr_rsp_err   = 1'b0;
      end
    end
  end

  // REFERENCE
  function automatic logic [Z-1:0] rotate_right(logic [Z-1:0] x, int s);
    logic [Z-1:0] y;
    for (int i = 0; i < Z; i++) y[i] = x[(i+s)%Z];
    return y;
  endfunction

  function automatic logic [31:0] crc32_serial(int count);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      crc = crc ^ 32'(src[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // H times the codeword, punctured bits read as zero. A good image has every
  // row zero except rows MB-2 and MB-1, which may differ only in punctured bits
  // and must be equal, because p(MB-1) enters both through the identity.
  task automatic check_syndrome(int slot);
    logic [MB_MAX-1:0][Z-1:0] syn;
    logic [     Z-1:0]        col;
    logic [     Z-1:0]        punct_mask;
    int m, x;
    syn = '0;
    m   = int'(DEFAULT_CFG[slot].m);
    x   = int'(DEFAULT_CFG[slot].x);
    for (int c = 0; c < KB; c++) begin
      for (int b = 0; b < COL_BYTES; b++) begin
        col[8*b+:8] = (COL_BYTES * c + b < s_bytes + m_bytes) ? src[COL_BYTES*c+b] : 8'h00;
      end
      for (int g = 0; g < GROUPS; g++) begin
        int row, shift;
        row   = GROUPS * int'(DEFAULT_TABLE[slot][c][g][ROW_IDX_W+SHIFT_W-1:SHIFT_W]) + g;
        shift = int'(DEFAULT_TABLE[slot][c][g][SHIFT_W-1:0]);
        syn[row] ^= rotate_right(col, shift);
      end
    end
    for (int j = 0; j < mb; j++) begin
      for (int b = 0; b < COL_BYTES; b++) begin
        int q;
        q = COL_BYTES * j + b;
        col[8*b+:8] = (q < COL_BYTES * mb - p_bytes) ? dst[s_bytes+m_bytes+q] : 8'h00;
      end
      if (j == 0) begin
        syn[0] ^= rotate_right(col, x);
        syn[m] ^= col;
        syn[mb-1] ^= rotate_right(col, x);
      end else begin
        syn[j-1] ^= col;
        syn[j] ^= col;
      end
    end
    punct_mask = '0;
    for (int i = Z - 8 * p_bytes; i < Z; i++) punct_mask[i] = 1'b1;
    for (int r = 0; r < mb - 2; r++) begin
      if (syn[r] != '0) begin
        $error("job %0d: syndrome row %0d is not zero", jobs, r);
        errors++;
      end
    end
    if (syn[mb-2] != syn[mb-1] || (syn[mb-1] & ~punct_mask) != '0) begin
      $error("job %0d: rows %0d and %0d do not close over the punctured bits", jobs, mb - 2,
             mb - 1);
      errors++;
    end
  endtask

  task automatic run_job(int slot, int size, int mq, int pq, bit read_error, bit write_error);
    int start_cycle;
    s_bytes = 512 * (size + 1);
    m_bytes = 8 * mq;
    p_bytes = pq;
    mb = int'(DEFAULT_CFG[slot].mb);
    n_info = (s_bytes + m_bytes + COL_BYTES - 1) / COL_BYTES;
    len = s_bytes + m_bytes + COL_BYTES * mb - pq;
    n_beats = (len + COL_BYTES - 1) / COL_BYTES;
    err_beat = read_error ? $urandom_range(n_info - 1) : -1;
    wr_err = write_error;
    for (int i = 0; i < INFO_BYTES; i++) src[i] = 8'($urandom());
    for (int i = 0; i < MAX_IMAGE; i++) dst[i] = 8'h00;
    rd_beats_seen = 0;
    wr_beats_seen = 0;
    rd_req_seen = 0;
    wr_req_seen = 0;
    wr_done = 1'b0;

    cmd = '0;
    cmd.tag = TAG_W'($urandom());
    cmd.slot = 2'(slot);
    cmd.code = DEFAULT_CFG[slot];
    cmd.geom = '{size: 3'(size), mq: 4'(mq), pq: 6'(pq)};
    cmd.src = {AXI_ADDR_W'($urandom()), 5'b00000};
    cmd.dst = {AXI_ADDR_W'($urandom()), 5'b00000};
    @(negedge clk);
    cmd_valid = 1'b1;
    do @(posedge clk); while (!cmd_ready);
    start_cycle = cycle;
    @(negedge clk);
    cmd_valid = 1'b0;

    while (!(rsp_valid && rsp_ready) && cycle - start_cycle < TIMEOUT) @(posedge clk);
    if (!(rsp_valid && rsp_ready)) begin
      $error("job %0d timed out: %0d/%0d read beats, %0d/%0d write beats", jobs, rd_beats_seen,
             n_info, wr_beats_seen, n_beats);
      errors++;
    end else begin
      dgn_status_e want;
      want = read_error ? ST_READ_ERROR : (write_error ? ST_WRITE_ERROR : ST_OK);
      if (rsp.tag !== cmd.tag || rsp.status !== want || rsp.iterations !== '0 ||
          rsp.corrected !== '0 || rsp.synd_weight !== '0 ||
          rsp.crc !== ((want == ST_OK) ? crc32_serial(
              s_bytes + m_bytes
          ) : 32'h0)) begin
        $error("job %0d: response tag %0d status %s crc %h, want tag %0d status %s crc %h", jobs,
               rsp.tag, rsp.status.name(), rsp.crc, cmd.tag, want.name(), crc32_serial(
               s_bytes + m_bytes));
        errors++;
      end
      if (rd_beats_seen != n_info || wr_beats_seen != n_beats || !wr_done) begin
        $error("job %0d: %0d read beats, %0d write beats at the response", jobs, rd_beats_seen,
               wr_beats_seen);
        errors++;
      end
      if (!read_error) begin
        for (int i = 0; i < s_bytes + m_bytes; i++) begin
          if (dst[i] !== src[i]) begin
            $error("job %0d: image byte %0d is %h, source %h", jobs, i, dst[i], src[i]);
            errors++;
            break;
          end
        end
        check_syndrome(slot);
        if (wr_gap == 0) begin
          if (last_wr_cycle - last_rd_cycle > worst_parity)
            worst_parity = last_wr_cycle - last_rd_cycle;
          if (last_wr_cycle - last_rd_cycle > PARITY_DEADLINE) begin
            $error("job %0d: parity out %0d cycles after the last read beat", jobs,
                   last_wr_cycle - last_rd_cycle);
            errors++;
          end
        end
      end
    end
    @(negedge clk);
    jobs++;
  endtask

  initial begin
    errors = 0;
    jobs = 0;
    worst_parity = 0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    n_info = 0;
    n_beats = 0;
    rd_req_seen = 0;
    rd_beats_seen = 0;
    wr_beats_seen = 0;
    wr_done = 1'b1;
    rd_gap = 0;
    wr_gap = 0;
    rsp_gap = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Every slot at the full and the smallest size, no stalls
    for (int slot = 0; slot < DEFAULT_SLOTS; slot++) begin
      run_job(slot, 7, 8, 0, 1'b0, 1'b0);
      run_job(slot, 0, 0, 32, 1'b0, 1'b0);
      run_job(slot, 0, 1, 8, 1'b0, 1'b0);
    end

    // Random geometry and stalls
    for (int n = 0; n < 60; n++) begin
      rd_gap  = $urandom_range(2) * 20;
      wr_gap  = $urandom_range(2) * 20;
      rsp_gap = $urandom_range(1) * 50;
      run_job($urandom_range(DEFAULT_SLOTS - 1), $urandom_range(7), $urandom_range(MQ_MAX),
              $urandom_range(PQ_MAX), 1'b0, 1'b0);
    end

    // Error responses
    for (int n = 0; n < 6; n++) begin
      rd_gap = 20;
      wr_gap = 20;
      run_job($urandom_range(DEFAULT_SLOTS - 1), $urandom_range(7), $urandom_range(MQ_MAX),
              $urandom_range(PQ_MAX), n % 2 == 0, n % 3 == 0);
    end

    $display("tb_encoder: %0d jobs, %0d errors, parity at most %0d cycles after the last read",
             jobs, errors, worst_parity);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
