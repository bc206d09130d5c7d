// Round trip of the rate matchers against the byte layout of the stored image.
module tb_rate_match;
  import dgn_pkg::*;

  localparam int unsigned MAX_IMAGE = INFO_BYTES + MB_MAX * COL_BYTES;
  localparam int unsigned TIMEOUT = 2000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT WIRING
  logic             start;
  dgn_geom_t        geom;
  logic       [4:0] mb;
  logic             parity;
  logic             in_valid;
  dgn_rbeat_t       in_beat;
  logic             in_ready;
  logic             mid_valid_raw;
  dgn_col_t         mid_col_raw;
  logic             mid_ready_raw;
  logic             mid_valid;
  dgn_col_t         mid_col;
  logic             mid_ready;
  logic             mid_stall;
  logic             out_valid;
  dgn_wbeat_t       out_beat;
  logic             out_ready;

  dgn_rate_match_in u_in (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .start_i     (start),
      .geom_i      (geom),
      .mb_i        (mb),
      .parity_i    (parity),
      .beat_valid_i(in_valid),
      .beat_i      (in_beat),
      .beat_ready_o(in_ready),
      .col_valid_o (mid_valid_raw),
      .col_o       (mid_col_raw),
      .col_ready_i (mid_ready_raw)
  );

  dgn_rate_match_out u_out (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .start_i     (start),
      .geom_i      (geom),
      .mb_i        (mb),
      .parity_i    (parity),
      .col_valid_i (mid_valid),
      .col_i       (mid_col),
      .col_ready_o (mid_ready),
      .beat_valid_o(out_valid),
      .beat_o      (out_beat),
      .beat_ready_i(out_ready)
  );

  // JOB IMAGE
  byte unsigned info[INFO_BYTES];
  byte unsigned par[MB_MAX*COL_BYTES];
  byte unsigned image[MAX_IMAGE];
  logic [Z-1:0] junk;  // written into bytes that must never reach memory
  int s_bytes, m_bytes, p_bytes, len, n_info, n_cols, n_beats;
  int cols_seen, beats_seen, errors, jobs;
  int in_gap, mid_gap, out_gap;  // stall percentages
  int cycle = 0;
  int first_out, last_out;

  function automatic logic [COL_W-1:0] col_index(int k);
    return COL_W'((k < n_info) ? k : KB + k - n_info);
  endfunction

  function automatic logic [Z-1:0] expected_col(int k);
    logic [Z-1:0] v;
    v = '0;
    for (int b = 0; b < COL_BYTES; b++) begin
      if (k < n_info) begin
        if (COL_BYTES * k + b < s_bytes + m_bytes) v[8*b+:8] = info[COL_BYTES*k+b];
      end else begin
        int q;
        q = COL_BYTES * (k - n_info) + b;
        if (q < int'(mb) * COL_BYTES - p_bytes) v[8*b+:8] = par[q];
      end
    end
    return v;
  endfunction

  // Shortened bytes of the partial column and punctured bytes of the last one
  function automatic logic [Z-1:0] dont_care_mask(int k);
    logic [Z-1:0] v;
    v = '0;
    for (int b = 0; b < COL_BYTES; b++) begin
      if (k < n_info) begin
        if (COL_BYTES * k + b >= s_bytes + m_bytes) v[8*b+:8] = 8'hFF;
      end else if (COL_BYTES * (k - n_info) + b >= int'(mb) * COL_BYTES - p_bytes) begin
        v[8*b+:8] = 8'hFF;
      end
    end
    return v;
  endfunction

  // MIDDLE: check columns, corrupt don't-care bytes, random stalls
  assign mid_valid     = mid_valid_raw && !mid_stall;
  assign mid_ready_raw = mid_ready && !mid_stall;
  always_comb begin
    mid_col = mid_col_raw;
    // Indexed from the column itself, because cols_seen moves on the clock edge.
    mid_col.data = mid_col_raw.data ^
        (junk & dont_care_mask((int'(mid_col_raw.col) < KB) ? int'(mid_col_raw.col) :
                               n_info + int'(mid_col_raw.col) - KB));
  end

  always @(posedge clk) begin
    mid_stall <= ($urandom_range(99) < mid_gap);
    out_ready <= ($urandom_range(99) >= out_gap);
    junk <= {8{$urandom()}};
    cycle <= cycle + 1;
    if (rst_n && mid_valid && mid_ready) begin
      if (mid_col_raw.data !== expected_col(
              cols_seen
          ) || mid_col_raw.col !== col_index(
              cols_seen
          ) || mid_col_raw.last !== (cols_seen == n_cols - 1) || mid_col_raw.err !== 1'b0) begin
        $error("job %0d column %0d: got col %0d last %0b data %h, want col %0d data %h", jobs,
               cols_seen, mid_col_raw.col, mid_col_raw.last, mid_col_raw.data, col_index(cols_seen
               ), expected_col(cols_seen));
        errors++;
      end
      cols_seen++;
    end
    if (rst_n && out_valid && out_ready) begin
      for (int b = 0; b < COL_BYTES; b++) begin
        int o;
        o = COL_BYTES * beats_seen + b;
        if (out_beat.strb[b] !== (o < len)) begin
          $error("job %0d beat %0d byte %0d: strb %0b", jobs, beats_seen, b, out_beat.strb[b]);
          errors++;
        end else if (o < len && out_beat.data[8*b+:8] !== image[o]) begin
          $error("job %0d beat %0d byte %0d: got %h want %h", jobs, beats_seen, b,
                 out_beat.data[8*b+:8], image[o]);
          errors++;
        end
      end
      if (out_beat.last !== (beats_seen == n_beats - 1)) begin
        $error("job %0d beat %0d: last %0b", jobs, beats_seen, out_beat.last);
        errors++;
      end
      if (beats_seen == 0) first_out = cycle;
      last_out = cycle;
      beats_seen++;
    end
  end

  task automatic run_job(int size, int mq, int pq, int mbv, bit par_mode);
    int cycles;
    geom.size = 3'(size);
    geom.mq = 4'(mq);
    geom.pq = 6'(pq);
    mb = 5'(mbv);
    parity = par_mode;
    s_bytes = 512 * (size + 1);
    m_bytes = 8 * mq;
    p_bytes = par_mode ? pq : 0;
    n_info = (s_bytes + m_bytes + COL_BYTES - 1) / COL_BYTES;
    n_cols = n_info + (par_mode ? mbv : 0);
    len = s_bytes + m_bytes + (par_mode ? COL_BYTES * mbv - pq : 0);
    n_beats = (len + COL_BYTES - 1) / COL_BYTES;
    for (int i = 0; i < INFO_BYTES; i++) info[i] = (i < s_bytes + m_bytes) ? 8'($urandom()) : 8'h00;
    for (int i = 0; i < MB_MAX * COL_BYTES; i++) par[i] = 8'($urandom());
    for (int i = 0; i < MAX_IMAGE; i++) begin
      if (i < s_bytes + m_bytes) image[i] = info[i];
      else if (i < len) image[i] = par[i-s_bytes-m_bytes];
      else image[i] = 8'h00;
    end
    cols_seen = 0;
    beats_seen = 0;
    in_gap = $urandom_range(2) * 25;
    mid_gap = $urandom_range(2) * 20;
    out_gap = $urandom_range(2) * 25;

    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;

    // Image beats, bytes past the end are random
    for (int b = 0; b < n_beats; b++) begin
      in_valid = 1'b0;
      while ($urandom_range(99) < in_gap) @(negedge clk);
      in_valid = 1'b1;
      for (int k = 0; k < COL_BYTES; k++) begin
        int o;
        o = COL_BYTES * b + k;
        in_beat.data[8*k+:8] = (o < len) ? image[o] : 8'($urandom());
      end
      in_beat.err  = 1'b0;
      in_beat.last = (b == n_beats - 1);
      do @(posedge clk); while (!in_ready);
      @(negedge clk);
    end
    in_valid = 1'b0;

    cycles   = 0;
    while ((beats_seen < n_beats || cols_seen < n_cols) && cycles < TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles >= TIMEOUT) begin
      $error(
          "job %0d (size %0d mq %0d pq %0d mb %0d parity %0b) timed out: %0d/%0d columns, %0d/%0d beats",
          jobs, size, mq, pq, mbv, par_mode, cols_seen, n_cols, beats_seen, n_beats);
      errors++;
    end
    repeat (3) @(negedge clk);
    if (cols_seen != n_cols || beats_seen != n_beats) begin
      $error("job %0d: %0d columns, %0d beats after the end", jobs, cols_seen, beats_seen);
      errors++;
    end
    jobs++;
  endtask

  // Back-to-back columns with no stalls must move one a cycle.
  task automatic check_rate();
    in_gap = 0;
    mid_gap = 0;
    out_gap = 0;
    geom = '{size: 3'd7, mq: 4'd8, pq: 6'd0};
    mb = 5'd16;
    parity = 1'b1;
    s_bytes = 4096;
    m_bytes = 64;
    p_bytes = 0;
    n_info = 130;
    n_cols = 146;
    len = 4160 + 512;
    n_beats = 146;
    for (int i = 0; i < MAX_IMAGE; i++) image[i] = 8'($urandom());
    for (int i = 0; i < INFO_BYTES; i++) info[i] = image[i];
    for (int i = 0; i < MB_MAX * COL_BYTES; i++) par[i] = image[INFO_BYTES+i];
    cols_seen  = 0;
    beats_seen = 0;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    for (int b = 0; b < n_beats; b++) begin
      in_valid = 1'b1;
      for (int k = 0; k < COL_BYTES; k++) in_beat.data[8*k+:8] = image[COL_BYTES*b+k];
      in_beat.err  = 1'b0;
      in_beat.last = (b == n_beats - 1);
      do @(posedge clk); while (!in_ready);
      @(negedge clk);
    end
    in_valid = 1'b0;
    repeat (10) @(negedge clk);
    if (beats_seen != n_beats || last_out - first_out + 1 != n_beats) begin
      $error("rate: %0d of %0d beats took %0d cycles", beats_seen, n_beats,
             last_out - first_out + 1);
      errors++;
    end
    repeat (3) @(negedge clk);
    jobs++;
  endtask

  initial begin
    static int mbs[3] = '{12, 16, 20};
    int pqs[5];
    errors = 0;
    jobs = 0;
    rst_n = 1'b0;
    start = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    geom = '0;
    mb = '0;
    parity = 1'b0;
    in_gap = 0;
    mid_gap = 0;
    out_gap = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    check_rate();
    for (int size = 0; size < 8; size++) begin
      for (int mq = 0; mq <= MQ_MAX; mq++) begin
        pqs = '{0, 8 * (mq % 4), 8 * (mq % 4) + 1, 32, $urandom_range(PQ_MAX)};
        for (int p = 0; p < 5; p++) begin
          for (int par_mode = 0; par_mode < 2; par_mode++) begin
            run_job(size, mq, pqs[p], mbs[$urandom_range(2)], 1'(par_mode));
          end
        end
      end
    end

    $display("tb_rate_match: %0d jobs, %0d errors", jobs, errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
