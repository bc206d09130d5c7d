// Encoder against an independent syndrome check, a serial CRC and the image layout.
module tb_encoder;
  import dgn_pkg::*;
  import dgn_code_rom_pkg::*;

  localparam int unsigned MAX_IMAGE = INFO_BYTES + MB_MAX * COL_BYTES;
  localparam int unsigned PARITY_DEADLINE = 40;  // cycles from the last read beat
  localparam int unsigned TIMEOUT = 20000;  // cycles without a response
  localparam int unsigned SLOTS = 8;  // jobs in flight in the testbench

  logic clk;
  logic rst_n;
  int   cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end
  always @(posedge clk) cycle <= cycle + 1;

  bit open_phase;  // write side always ready and clear

  // DUT
  logic                       cmd_valid;
  dgn_enc_cmd_t               cmd;
  logic                       cmd_ready;
  logic                       rsp_valid;
  dgn_job_rsp_t               rsp;
  logic                       rsp_ready;
  logic                       ct_req_valid;
  logic           [      1:0] ct_slot;
  logic           [COL_W-1:0] ct_col;
  logic                       ct_req_ready;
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
  logic                       wr_stream;
  logic                       wr_tail;
  logic                       wr_clear;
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
      .ct_req_valid_o (ct_req_valid),
      .ct_slot_o      (ct_slot),
      .ct_col_o       (ct_col),
      .ct_req_ready_i (ct_req_ready),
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
      .wr_stream_o    (wr_stream),
      .wr_tail_o      (wr_tail),
      .wr_clear_i     (wr_clear),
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

  // The loader takes the shared port ahead of the encoder, so ready drops at random, except
  // in the open phase. The circulants are valid only in the cycle after an accepted request.
  always @(posedge clk) begin
    ct_circs     <= (ct_req_valid && ct_req_ready) ? info_circs(int'(ct_slot), int'(ct_col)) : 'x;
    ct_req_ready <= ($urandom_range(99) < 70) || open_phase;
  end

  // JOBS
  // Job n lives in entry n mod SLOTS until its response has been checked.
  typedef struct {
    int slot;
    int s_bytes;
    int m_bytes;
    int p_bytes;
    int len;
    int mb;
    int n_info;
    int n_beats;
    int err_beat;  // read beat that returns an error, -1 for none
    bit wr_err;
    bit deadline;  // parity latency is checked
    bit open;  // queued in the open phase
    dgn_enc_cmd_t cmd;
    int rd_ready_cycle;
    int last_rd_cycle;
    int last_wr_cycle;
    int b_cycle;
    bit wr_done;
    int stream_cycle;  // stream flag raised, -1 before
    int stream_beats;  // beats not yet handed over then
    int stream_gaps;  // cycles of the flag without a beat
  } job_t;

  job_t         job                                                [SLOTS];
  byte unsigned src                                                [SLOTS] [INFO_BYTES];
  byte unsigned dst                                                [SLOTS] [ MAX_IMAGE];

  // Job counters, in job order
  int           made;  // prepared by the sequence
  int           cmd_count;  // commands accepted
  int           rd_req_count;
  int           rd_job;  // job whose read beats are being returned
  int           rd_beats_seen;
  int           wr_req_count;
  int           wr_job;  // job whose write beats are arriving
  int           wr_beats_seen;
  int           b_job;  // job whose write response is next
  int           rsp_count;

  int rd_gap, wr_gap, rsp_gap;  // stall percentages
  int rd_latency;  // cycles from a read request to its first beat
  int b_min, b_max;  // cycles from the last write beat to the write response
  int errors, worst_parity, last_rsp_cycle;
  int worst_stream, fewest_stream_beats;  // flag after the last read beat, beats left then
  bit rd_taken;

  // COMMANDS
  initial begin
    cmd_valid = 1'b0;
    cmd = '0;
    forever begin
      @(negedge clk);
      if (rst_n && cmd_count < made) begin
        cmd_valid = 1'b1;
        cmd = job[cmd_count%SLOTS].cmd;
      end else begin
        cmd_valid = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      cmd_count++;
    end
  end

  // READ CLIENT
  // Beats of one job come back in order, the next job's after them, each no
  // earlier than rd_latency cycles after its request.
  always @(posedge clk) begin
    rd_req_ready <= ($urandom_range(99) >= 30);
    if (rst_n && rd_req_valid && rd_req_ready) begin
      int k;
      k = rd_req_count % SLOTS;
      if (rd_req_count >= cmd_count) begin
        $error("read request %0d before its command", rd_req_count);
        errors++;
      end else if (rd_req.addr !== job[k].cmd.src || int'(rd_req.beats) != job[k].n_info) begin
        $error("job %0d: read request %h/%0d, want %h/%0d", rd_req_count, rd_req.addr,
               rd_req.beats, job[k].cmd.src, job[k].n_info);
        errors++;
      end
      job[k].rd_ready_cycle = cycle + rd_latency;
      rd_req_count++;
    end
    if (rst_n && rd_beat_valid && rd_beat_ready) begin
      rd_taken = 1'b1;
      rd_beats_seen++;
      if (rd_beats_seen == job[rd_job%SLOTS].n_info) begin
        job[rd_job%SLOTS].last_rd_cycle = cycle;
        rd_job++;
        rd_beats_seen = 0;
      end
    end
  end

  initial begin
    rd_beat_valid = 1'b0;
    rd_beat = '0;
    forever begin
      @(negedge clk);
      if (!rd_beat_valid || rd_taken) begin
        int k;
        rd_taken = 1'b0;
        k = rd_job % SLOTS;
        if (rst_n && rd_job < rd_req_count && cycle >= job[k].rd_ready_cycle && $urandom_range(
                99
            ) >= rd_gap) begin
          for (int b = 0; b < COL_BYTES; b++) begin
            int o;
            o = COL_BYTES * rd_beats_seen + b;
            rd_beat.data[8*b+:8] = (o < job[k].s_bytes + job[k].m_bytes) ? src[k][o]
                                                                            : 8'($urandom());
          end
          rd_beat.err   = (rd_beats_seen == job[k].err_beat);
          rd_beat.last  = (rd_beats_seen == job[k].n_info - 1);
          rd_beat_valid = 1'b1;
        end else begin
          rd_beat_valid = 1'b0;
        end
      end
    end
  end

  // WRITE CLIENT
  always @(posedge clk) begin
    wr_req_ready  <= ($urandom_range(99) >= 30) || open_phase;
    wr_beat_ready <= ($urandom_range(99) >= wr_gap);
    rsp_ready     <= ($urandom_range(99) >= rsp_gap);

    // The stream flag belongs to the job whose beats are arriving, once all of its reads are in.
    if (rst_n && wr_stream) begin
      int k;
      k = wr_job % SLOTS;
      if (wr_job >= wr_req_count || rd_job <= wr_job) begin
        $error("job %0d: stream flag before its write request or its last read beat", wr_job);
        errors++;
      end else begin
        if (job[k].stream_cycle < 0) begin
          job[k].stream_cycle = cycle;
          job[k].stream_beats = job[k].n_beats - wr_beats_seen;
        end
        if (!wr_beat_valid) job[k].stream_gaps++;
      end
    end
    if (rst_n && wr_req_valid && wr_req_ready) begin
      int k;
      k = wr_req_count % SLOTS;
      if (wr_req_count >= cmd_count) begin
        $error("write request %0d before its command", wr_req_count);
        errors++;
      end else if (wr_req.addr !== job[k].cmd.dst || int'(wr_req.beats) != job[k].n_beats) begin
        $error("job %0d: write request %h/%0d, want %h/%0d", wr_req_count, wr_req.addr,
               wr_req.beats, job[k].cmd.dst, job[k].n_beats);
        errors++;
      end
      wr_req_count++;
    end
    if (rst_n && wr_beat_valid && wr_beat_ready) begin
      int k;
      k = wr_job % SLOTS;
      if (wr_job >= wr_req_count) begin
        $error("job %0d: write beat before the write request", wr_job);
        errors++;
      end
      for (int b = 0; b < COL_BYTES; b++) begin
        int o;
        o = COL_BYTES * wr_beats_seen + b;
        if (wr_beat.strb[b]) begin
          if (o >= job[k].len) begin
            $error("job %0d: byte %0d written past the image", wr_job, o);
            errors++;
          end else begin
            dst[k][o] = wr_beat.data[8*b+:8];
          end
        end else if (o < job[k].len && job[k].err_beat < 0) begin
          $error("job %0d: byte %0d of the image not written", wr_job, o);
          errors++;
        end
      end
      if (wr_beat.last !== (wr_beats_seen == job[k].n_beats - 1)) begin
        $error("job %0d: beat %0d last flag %0b", wr_job, wr_beats_seen, wr_beat.last);
        errors++;
      end
      wr_beats_seen++;
      if (wr_beats_seen == job[k].n_beats) begin
        if (!wr_stream || job[k].stream_gaps > ENC_STREAM_GAPS) begin
          $error("job %0d: last beat with stream flag %0b after %0d cycles without a beat",
                 wr_job, wr_stream, job[k].stream_gaps);
          errors++;
        end
        job[k].last_wr_cycle = cycle;
        job[k].b_cycle = cycle + $urandom_range(b_max, b_min);
        wr_job++;
        wr_beats_seen = 0;
      end
    end
  end

  // SOURCE TAIL
  // wr_clear_i comes from the write side, so here it is random: high or low for runs of 1 to
  // clear_run_max cycles, high in clear_pct percent of them. For adv_pct percent of the jobs it
  // is held low from the cycle after the third-last source beat is taken until the last one is,
  // to show that the last two beats never wait for it. In the open phase it is held high.
  //
  // The testbench counts the source beats it hands over, the write requests it accepts and the
  // write beats it takes. With left(t) the source beats of the job on the write side not taken
  // before t, acc(t) its write request accepted before t, and lastw(t) the handshake of its last
  // write beat in t, it checks that:
  //  - wr_tail_o follows
  //      tail(t) = !lastw(t-1) && (tail(t-1) || left(t-1) <= ENC_TAIL_SRC + ENC_TAIL_LEAD),
  //    so the flag rises a cycle after at most six source beats are left, stays high up to the
  //    last write beat and drops right after it;
  //  - wr_tail_o is never high before acc(t), because the lock and the clear of the write side
  //    follow the transfer that is open there;
  //  - the source beat taken with exactly ENC_TAIL_SRC left needs wr_tail_o and wr_clear_i
  //    both high in the cycle before;
  //  - a source beat with 2 or 1 left waits at most TAIL_SRC_WAIT_LIMIT cycles while offered,
  //    also with wr_clear_i held low, where a hold by the tail would wait for ever;
  //  - in the open phase the source of every job is taken in exactly as many cycles as it has
  //    beats, from its first beat on. The source is offered in every cycle there and the write
  //    side is always ready and clear, so a cycle lost at the gate shows up as one more cycle.
  localparam int unsigned TAIL_SRC_WAIT_LIMIT = 64;

  int clear_pct;  // share of the runs with wr_clear_i high
  int clear_run_max;  // longest run of one level
  int adv_pct;  // jobs with wr_clear_i low over their last two source beats
  int clear_run;
  bit clear_level;
  int tk_job;  // job whose source beats are taken
  int tk_taken;  // of them, taken
  int tw_job;  // job whose write beats are taken
  bit tail_known;  // a previous cycle is recorded
  bit tail_prev;
  bit clear_prev;
  int left_prev;  // left(t-1)
  bit lastw_prev;
  bit adv;  // wr_clear_i held low up to the job's last source beat
  int src_wait;  // cycles the offered source beat has waited
  int tail_rises, adv_jobs, gate_waits, gate_wait_sum, gate_wait_max, last_wait_max;
  int wr_accepted;  // write requests accepted
  int open_first;  // cycle of the first source beat of the job
  int open_held;  // cycles since then with a beat offered and not taken
  int open_idle;  // cycles since then with no beat offered
  int open_made, open_jobs, open_beats, open_slow;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_known = 1'b0;
      clear_run  = 0;
      wr_clear <= 1'b0;
    end else begin
      int  left;
      int  src_left;
      bit  accepted;
      bit  want;
      bit  take;
      left = (tw_job >= cmd_count) ? 1000 :
             (tk_job > tw_job) ? 0 : job[tw_job%SLOTS].n_info - tk_taken;
      src_left = (tk_job >= cmd_count) ? 1000 : job[tk_job%SLOTS].n_info - tk_taken;
      accepted = (wr_accepted > tw_job);
      take = rd_beat_valid && rd_beat_ready;

      // wr_tail_o
      if (tail_known) begin
        want = !lastw_prev && (tail_prev || left_prev <= int'(ENC_TAIL_SRC + ENC_TAIL_LEAD));
        if (wr_tail !== want) begin
          $error("job %0d: wr_tail_o %0b, expected %0b (%0d source beats left and tail %0b in the cycle before, last write beat then %0b)",
                 tw_job, wr_tail, want, left_prev, tail_prev, lastw_prev);
          errors++;
        end
        if (wr_tail && !accepted) begin
          $error("job %0d: wr_tail_o high before its write request was accepted", tw_job);
          errors++;
        end
        if (wr_tail && !tail_prev) tail_rises++;
      end

      // Source beats near the end
      if (take && src_left == int'(ENC_TAIL_SRC)) begin
        if (!(tail_prev && clear_prev)) begin
          $error("job %0d: source beat with %0d left taken with wr_tail_o %0b and wr_clear_i %0b in the cycle before",
                 tk_job, src_left, tail_prev, clear_prev);
          errors++;
        end
        gate_waits++;
        gate_wait_sum += src_wait;
        if (src_wait > gate_wait_max) gate_wait_max = src_wait;
      end
      if (rd_beat_valid && !rd_beat_ready && src_left >= 1 && src_left < int'(ENC_TAIL_SRC)) begin
        if (src_wait == TAIL_SRC_WAIT_LIMIT) begin
          $error("job %0d: source beat with %0d left held for %0d cycles (wr_clear_i %0b)",
                 tk_job, src_left, src_wait, wr_clear);
          errors++;
        end
      end
      if (take && src_left >= 1 && src_left < int'(ENC_TAIL_SRC) && src_wait > last_wait_max) begin
        last_wait_max = src_wait;
      end
      src_wait = (rd_beat_valid && !rd_beat_ready) ? src_wait + 1 : 0;

      // Open write side
      if (src_left != 1000 && job[tk_job%SLOTS].open) begin
        int k;
        k = tk_job % SLOTS;
        if (take && tk_taken == 0) begin
          open_first = cycle;
          open_held  = 0;
          open_idle  = 0;
        end else if (tk_taken != 0 && !take) begin
          if (rd_beat_valid) open_held++;
          else open_idle++;
        end
        if (take && tk_taken == job[k].n_info - 1) begin
          open_jobs++;
          open_beats += job[k].n_info;
          if (cycle - open_first + 1 != job[k].n_info) begin
            $error("job %0d: %0d source beats taken in %0d cycles with the write side clear, %0d cycles held, %0d without a beat offered",
                   tk_job, job[k].n_info, cycle - open_first + 1, open_held, open_idle);
            errors++;
            open_slow++;
          end
        end
      end

      // Counters
      tail_prev  = wr_tail;
      clear_prev = wr_clear;
      left_prev  = left;
      lastw_prev = wr_beat_valid && wr_beat_ready && wr_beat.last;
      tail_known = 1'b1;
      if (wr_req_valid && wr_req_ready) wr_accepted++;
      if (take) begin
        if (src_left == int'(ENC_TAIL_SRC) && !job[tk_job%SLOTS].open
            && $urandom_range(99) < adv_pct) begin
          adv = 1'b1;
          adv_jobs++;
        end
        tk_taken++;
        if (tk_taken == job[tk_job%SLOTS].n_info) begin
          tk_job++;
          tk_taken = 0;
          adv = 1'b0;
        end
      end
      if (lastw_prev) tw_job++;

      // Next wr_clear_i
      if (clear_run == 0) begin
        clear_level = ($urandom_range(99) < clear_pct);
        clear_run   = $urandom_range(1, clear_run_max);
      end
      clear_run--;
      wr_clear <= (clear_level && !adv) || open_phase;
    end
  end

  // Write responses in transfer order
  initial begin
    wr_rsp_valid = 1'b0;
    wr_rsp_err   = 1'b0;
    forever begin
      @(negedge clk);
      if (b_job < wr_job && cycle >= job[b_job%SLOTS].b_cycle) begin
        wr_rsp_valid = 1'b1;
        wr_rsp_err   = job[b_job%SLOTS].wr_err;
        do @(posedge clk); while (!wr_rsp_ready);
        job[b_job%SLOTS].wr_done = 1'b1;
        b_job++;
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

  function automatic logic [31:0] crc32_serial(int k, int count);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      crc = crc ^ 32'(src[k][i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // H times the codeword, punctured bits read as zero. A good image has every
  // row zero except rows MB-2 and MB-1, which may differ only in punctured bits
  // and must be equal, because p(MB-1) enters both through the identity.
  task automatic check_syndrome(int n);
    logic [MB_MAX-1:0][Z-1:0] syn;
    logic [     Z-1:0]        col;
    logic [     Z-1:0]        punct_mask;
    int k, slot, mb, info, m, x;
    k    = n % SLOTS;
    slot = job[k].slot;
    mb   = job[k].mb;
    info = job[k].s_bytes + job[k].m_bytes;
    syn  = '0;
    m    = int'(DEFAULT_CFG[slot].m);
    x    = int'(DEFAULT_CFG[slot].x);
    for (int c = 0; c < KB; c++) begin
      for (int b = 0; b < COL_BYTES; b++) begin
        col[8*b+:8] = (COL_BYTES * c + b < info) ? src[k][COL_BYTES*c+b] : 8'h00;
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
        col[8*b+:8] = (q < COL_BYTES * mb - job[k].p_bytes) ? dst[k][info+q] : 8'h00;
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
    for (int i = Z - 8 * job[k].p_bytes; i < Z; i++) punct_mask[i] = 1'b1;
    for (int r = 0; r < mb - 2; r++) begin
      if (syn[r] != '0) begin
        $error("job %0d: syndrome row %0d is not zero", n, r);
        errors++;
      end
    end
    if (syn[mb-2] != syn[mb-1] || (syn[mb-1] & ~punct_mask) != '0) begin
      $error("job %0d: rows %0d and %0d do not close over the punctured bits", n, mb - 2, mb - 1);
      errors++;
    end
  endtask

  // RESPONSES
  // Every response belongs to the oldest job that has none yet.
  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      int k, info;
      dgn_status_e want;
      logic [31:0] want_crc;
      k = rsp_count % SLOTS;
      info = job[k].s_bytes + job[k].m_bytes;
      want = (job[k].err_beat >= 0) ? ST_READ_ERROR : (job[k].wr_err ? ST_WRITE_ERROR : ST_OK);
      want_crc = (want == ST_OK) ? crc32_serial(k, info) : 32'h0;
      if (rsp_count >= cmd_count) begin
        $error("response %0d before its command", rsp_count);
        errors++;
      end else begin
        if (rsp.tag !== job[k].cmd.tag || rsp.status !== want || rsp.iterations !== '0 ||
            rsp.corrected !== '0 || rsp.synd_weight !== '0 || rsp.crc !== want_crc) begin
          $error("job %0d: response tag %0d status %s crc %h, want tag %0d status %s crc %h",
                 rsp_count, rsp.tag, rsp.status.name(), rsp.crc, job[k].cmd.tag, want.name(),
                 want_crc);
          errors++;
        end
        if (rd_job <= rsp_count || wr_job <= rsp_count || !job[k].wr_done) begin
          $error("job %0d: response before its read, its write or its write response", rsp_count);
          errors++;
        end
        if (job[k].err_beat < 0) begin
          for (int i = 0; i < info; i++) begin
            if (dst[k][i] !== src[k][i]) begin
              $error("job %0d: image byte %0d is %h, source %h", rsp_count, i, dst[k][i],
                     src[k][i]);
              errors++;
              break;
            end
          end
          check_syndrome(rsp_count);
          if (job[k].deadline) begin
            int parity;
            parity = job[k].last_wr_cycle - job[k].last_rd_cycle;
            if (parity > worst_parity) worst_parity = parity;
            if (job[k].stream_cycle - job[k].last_rd_cycle > worst_stream) begin
              worst_stream = job[k].stream_cycle - job[k].last_rd_cycle;
            end
            if (job[k].stream_beats < fewest_stream_beats) begin
              fewest_stream_beats = job[k].stream_beats;
            end
            if (parity > PARITY_DEADLINE) begin
              $error("job %0d: parity out %0d cycles after the last read beat", rsp_count, parity);
              errors++;
            end
          end
        end
      end
      rsp_count++;
      last_rsp_cycle = cycle;
    end
  end

  // SEQUENCE
  task automatic queue_job(int slot, int size, int mq, int pq, bit read_error, bit write_error);
    int k;
    while (made - rsp_count >= SLOTS) @(negedge clk);
    k = made % SLOTS;
    job[k].slot = slot;
    job[k].s_bytes = 512 * (size + 1);
    job[k].m_bytes = 8 * mq;
    job[k].p_bytes = pq;
    job[k].mb = int'(DEFAULT_CFG[slot].mb);
    job[k].n_info = (job[k].s_bytes + job[k].m_bytes + COL_BYTES - 1) / COL_BYTES;
    job[k].len = job[k].s_bytes + job[k].m_bytes + COL_BYTES * job[k].mb - pq;
    job[k].n_beats = (job[k].len + COL_BYTES - 1) / COL_BYTES;
    job[k].err_beat = read_error ? $urandom_range(job[k].n_info - 1) : -1;
    job[k].wr_err = write_error;
    job[k].deadline = (wr_gap == 0);
    job[k].open = open_phase;
    if (open_phase) open_made++;
    job[k].rd_ready_cycle = 0;
    job[k].wr_done = 1'b0;
    job[k].stream_cycle = -1;
    job[k].stream_beats = 0;
    job[k].stream_gaps = 0;
    for (int i = 0; i < INFO_BYTES; i++) src[k][i] = 8'($urandom());
    for (int i = 0; i < MAX_IMAGE; i++) dst[k][i] = 8'h00;
    job[k].cmd = '0;
    job[k].cmd.tag = TAG_W'($urandom());
    job[k].cmd.slot = 2'(slot);
    job[k].cmd.code = DEFAULT_CFG[slot];
    job[k].cmd.geom = '{size: 3'(size), mq: 4'(mq), pq: 6'(pq)};
    job[k].cmd.src = {AXI_ADDR_W'($urandom()), 5'b00000};
    job[k].cmd.dst = {AXI_ADDR_W'($urandom()), 5'b00000};
    made++;
  endtask

  task automatic wait_done();
    int start;
    start = cycle;
    while (rsp_count < made && cycle - ((last_rsp_cycle > start) ? last_rsp_cycle : start) < TIMEOUT)
      @(posedge clk);
    if (rsp_count < made) begin
      $error("timed out at job %0d: %0d read beats of job %0d, %0d write beats of job %0d",
             rsp_count, rd_beats_seen, rd_job, wr_beats_seen, wr_job);
      errors++;
      $display("0 passed, 1 failed");
      $finish;
    end
    @(negedge clk);
  endtask

  task automatic run_job(int slot, int size, int mq, int pq, bit read_error, bit write_error);
    queue_job(slot, size, mq, pq, read_error, write_error);
    wait_done();
  endtask

  // Jobs queued back to back. Cycles are counted from the first command to
  // the last response.
  task automatic run_stream(string name, int count, bit random_geometry);
    int first, done;
    first = cycle;
    done  = rsp_count;
    for (int n = 0; n < count; n++) begin
      if (random_geometry) begin
        queue_job($urandom_range(DEFAULT_SLOTS - 1), $urandom_range(7), $urandom_range(MQ_MAX),
                  $urandom_range(PQ_MAX), $urandom_range(19) == 0, $urandom_range(19) == 0);
      end else begin
        queue_job(n % DEFAULT_SLOTS, 7, MQ_MAX, 0, 1'b0, 1'b0);
      end
    end
    wait_done();
    $display("tb_encoder: %s: %0d jobs in %0d cycles, %0d.%0d cycles a job", name,
             rsp_count - done, last_rsp_cycle - first, (last_rsp_cycle - first) / count,
             ((last_rsp_cycle - first) % count) * 10 / count);
  endtask

  initial begin
    errors = 0;
    worst_parity = 0;
    worst_stream = 0;
    fewest_stream_beats = MAX_IMAGE;
    made = 0;
    cmd_count = 0;
    rd_req_count = 0;
    rd_job = 0;
    rd_beats_seen = 0;
    wr_req_count = 0;
    wr_job = 0;
    wr_beats_seen = 0;
    b_job = 0;
    rsp_count = 0;
    rd_taken = 1'b0;
    last_rsp_cycle = 0;
    rd_gap = 0;
    wr_gap = 0;
    rsp_gap = 0;
    open_phase = 1'b0;
    rd_latency = 0;
    b_min = 0;
    b_max = 40;
    clear_pct = 50;
    clear_run_max = 16;
    adv_pct = 30;
    tk_job = 0;
    tk_taken = 0;
    tw_job = 0;
    adv = 1'b0;
    src_wait = 0;
    tail_rises = 0;
    adv_jobs = 0;
    gate_waits = 0;
    gate_wait_sum = 0;
    gate_wait_max = 0;
    last_wait_max = 0;
    wr_accepted = 0;
    open_first = 0;
    open_held = 0;
    open_idle = 0;
    open_made = 0;
    open_jobs = 0;
    open_beats = 0;
    open_slow = 0;
    rst_n = 1'b0;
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

    // Back to back at a realistic read latency, full-size images, no stalls
    rd_gap = 0;
    wr_gap = 0;
    rsp_gap = 0;
    rd_latency = 80;
    b_min = 20;
    b_max = 80;
    run_stream("back to back, 4 KiB + 64 B", 32, 1'b0);

    // Back to back with random geometry, stalls and error responses
    rd_gap  = 20;
    wr_gap  = 20;
    rsp_gap = 30;
    run_stream("back to back, random", 64, 1'b1);

    // Open phase: write side always ready and clear, source offered in every cycle
    rd_gap = 0;
    wr_gap = 0;
    rsp_gap = 0;
    open_phase = 1'b1;
    rd_latency = 10;
    b_min = 0;
    b_max = 40;
    for (int n = 0; n < 24; n++) begin
      run_job($urandom_range(DEFAULT_SLOTS - 1), $urandom_range(7), $urandom_range(MQ_MAX),
              $urandom_range(PQ_MAX), 1'b0, 1'b0);
    end
    rd_latency = 80;
    b_min = 20;
    b_max = 80;
    run_stream("back to back, 4 KiB + 64 B, write side clear", 32, 1'b0);
    open_phase = 1'b0;

    // Smallest images with slow write responses, so finished jobs fill the response queue
    // and the encoder has to refuse commands
    rd_gap = 0;
    wr_gap = 0;
    rsp_gap = 0;
    rd_latency = 10;
    b_min = 300;
    b_max = 400;
    for (int n = 0; n < 12; n++) queue_job(n % DEFAULT_SLOTS, 0, 0, 0, 1'b0, 1'b0);
    wait_done();

    $display("tb_encoder: %0d jobs, %0d errors, parity at most %0d cycles after the last read",
             rsp_count, errors, worst_parity);
    $display("tb_encoder: stream flag at most %0d cycles after the last read, %0d beats or more left",
             worst_stream, fewest_stream_beats);
    $display("tb_encoder: %0d tails; the third-last source beat waited %0d.%0d cycles on average, at most %0d; the last two at most %0d, %0d jobs with wr_clear_i low over them",
             tail_rises, gate_wait_sum / (gate_waits ? gate_waits : 1),
             (gate_wait_sum * 10 / (gate_waits ? gate_waits : 1)) % 10, gate_wait_max,
             last_wait_max, adv_jobs);
    if (tail_rises != rsp_count || gate_waits != rsp_count) begin
      $error("%0d tails and %0d third-last source beats for %0d jobs", tail_rises, gate_waits,
             rsp_count);
      errors++;
    end
    $display("tb_encoder: write side clear: %0d of %0d jobs checked, %0d source beats, %0d jobs slower than one beat a cycle",
             open_jobs, open_made, open_beats, open_slow);
    if (open_made == 0 || open_jobs != open_made) begin
      $error("%0d jobs of the open phase checked for %0d queued", open_jobs, open_made);
      errors++;
    end
    if (adv_jobs == 0 || gate_wait_max < 10) begin
      $error("wr_clear_i never held low over the last source beats, or never held a tail for long");
      errors++;
    end
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
