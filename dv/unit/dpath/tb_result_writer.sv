// Result writer against a decoder plane model, a memory write client and a serial CRC.
module tb_result_writer;
  import dgn_pkg::*;

  localparam int unsigned MAX_JOBS = 400;
  localparam int unsigned TIMEOUT = 200000;

  logic clk;
  logic rst_n;
  int   cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                     job_valid;
  dgn_wr_job_t              job;
  logic                     job_ready;
  logic                     col_rd_valid;
  logic         [COL_W-1:0] col_rd_col;
  logic         [    Z-1:0] col_data;
  logic         [    Z-1:0] col_flips;
  logic                     done;
  logic                     wr_req_valid;
  dgn_xfer_t                wr_req;
  logic                     wr_req_ready;
  logic                     wr_beat_valid;
  dgn_wbeat_t               wr_beat;
  logic                     wr_beat_ready;
  logic                     wr_rsp_valid;
  logic                     wr_rsp_err;
  logic                     wr_rsp_ready;
  logic                     rsp_valid;
  dgn_job_rsp_t             rsp;
  logic                     rsp_ready;
  logic                     stat_clr;
  dgn_stats_t               stats;
  logic                     ms_stat_valid;
  logic                     ms_stat_ready;
  dgn_job_rsp_t             ms_stat_rsp;
  logic                     ms_stat_xor;

  dgn_result_writer u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_valid_i    (job_valid),
      .job_i          (job),
      .job_ready_o    (job_ready),
      .col_rd_valid_o (col_rd_valid),
      .col_rd_col_o   (col_rd_col),
      .col_data_i     (col_data),
      .col_flips_i    (col_flips),
      .done_o         (done),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_o       (wr_req),
      .wr_req_ready_i (wr_req_ready),
      .wr_beat_valid_o(wr_beat_valid),
      .wr_beat_o      (wr_beat),
      .wr_beat_ready_i(wr_beat_ready),
      .wr_rsp_valid_i (wr_rsp_valid),
      .wr_rsp_err_i   (wr_rsp_err),
      .wr_rsp_ready_o (wr_rsp_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .rsp_ready_i    (rsp_ready),
      .stat_clr_i     (stat_clr),
      .stats_o        (stats),
      .ms_stat_valid_i(ms_stat_valid),
      .ms_stat_ready_i(ms_stat_ready),
      .ms_stat_rsp_i  (ms_stat_rsp),
      .ms_stat_xor_i  (ms_stat_xor)
  );

  `include "tb_est_ref.svh"

  // JOB RECORDS
  // An estimate is one job of NIMG image reports and at most one record write.
  typedef struct {
    dgn_wr_job_t     job;
    int              n_info;
    int              info_len;
    bit              wr_err;
    dgn_job_rsp_t    want;
    bit              estimate;
    bit              writes;  // a decode's data or an estimate's record
    est_job_t        est;
    dgn_wr_job_t     images[IMAGES_MAX];
    dgn_est_record_t record;
  } job_rec_t;

  job_rec_t             jobs [MAX_JOBS];
  byte unsigned         data [MAX_JOBS] [INFO_BYTES];
  logic         [Z-1:0] flips[MAX_JOBS] [    NB_MAX];
  int n_jobs, n_sent, n_rsp, errors;
  int images_sent, dones_due, records_written;
  bit tag_estimate[TAGS];  // kind of the job last sent with each tag
  int wr_gap, rsp_gap, job_gap, b_latency;
  dgn_stats_t want_stats;

  // Converged jobs in the order the writer reads them
  int         read_queue [$];
  int reads_done, done_seen;
  // Plane releases in order, by job
  int release_job[$];
  // Converged jobs in the order the writer writes them
  int write_queue[$];
  int beats_done;
  int b_queue    [$];  // finished transfers: job index
  int b_due      [$];  // cycle of their response

  function automatic logic [31:0] crc32_serial(int j);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < jobs[j].info_len; i++) begin
      crc = crc ^ 32'(data[j][i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic logic [Z-1:0] column(int j, int c);
    logic [Z-1:0] v;
    for (int b = 0; b < COL_BYTES; b++) begin
      v[8*b+:8] = (COL_BYTES * c + b < jobs[j].info_len) ? data[j][COL_BYTES*c+b] : 8'h00;
    end
    return v;
  endfunction

  // Draws a job and its expected response
  task automatic make_job(int j, dgn_bf_result_e result, int size, bit bad_crc, bit wr_err,
                          int flip_rate);
    int corrected;
    jobs[j].job = '0;
    jobs[j].job.tag = TAG_W'(j);
    jobs[j].job.plane = 1'(j);
    jobs[j].job.mb = 5'(12 + 4 * $urandom_range(2));
    jobs[j].job.geom = '{
        size: 3'(size),
        mq: 4'($urandom_range(MQ_MAX)),
        pq: 6'($urandom_range(PQ_MAX))
    };
    jobs[j].job.dst = {AXI_ADDR_W'($urandom()), 5'b00000};
    jobs[j].job.result = result;
    jobs[j].job.iterations = 8'($urandom_range(1, 63));
    jobs[j].job.synd_weight = (result == BF_FAILED) ? 13'($urandom_range(1, 8000)) : '0;
    jobs[j].info_len = 512 * (size + 1) + 8 * int'(jobs[j].job.geom.mq);
    jobs[j].n_info = (jobs[j].info_len + COL_BYTES - 1) / COL_BYTES;
    jobs[j].wr_err = wr_err;
    for (int i = 0; i < INFO_BYTES; i++)
      data[j][i] = (i < jobs[j].info_len) ? 8'($urandom()) : 8'h00;
    corrected = 0;
    for (int c = 0; c < NB_MAX; c++) begin
      flips[j][c] = '0;
      for (int b = 0; b < Z; b++) begin
        if (COL_BYTES * c + b / 8 < jobs[j].info_len && $urandom_range(999) < flip_rate) begin
          flips[j][c][b] = 1'b1;
          corrected++;
        end
      end
    end

    // Parity flips count too, but not those on the punctured top of the last column.
    for (int c = KB; c < KB + int'(jobs[j].job.mb); c++) begin
      for (int b = 0; b < Z; b++) begin
        if ($urandom_range(999) < flip_rate) begin
          flips[j][c][b] = 1'b1;
          if (c < KB + int'(jobs[j].job.mb) - 1 || b < Z - 8 * int'(jobs[j].job.geom.pq)) begin
            corrected++;
          end
        end
      end
    end
    jobs[j].job.crc = crc32_serial(j) ^ (bad_crc ? 32'h0000_0100 : 32'h0);
    jobs[j].estimate = 1'b0;
    jobs[j].writes = result == BF_CONVERGED;

    jobs[j].want = '0;
    jobs[j].want.tag = TAG_W'(j);
    unique case (result)
      BF_CONVERGED: begin
        if (wr_err) begin
          jobs[j].want.status = ST_WRITE_ERROR;
        end else begin
          jobs[j].want.status = bad_crc ? ST_CRC_MISMATCH : ST_OK;
          jobs[j].want.iterations = jobs[j].job.iterations;
          jobs[j].want.corrected = (corrected > 16'hFFFF) ? 16'hFFFF : 16'(corrected);
          jobs[j].want.crc = crc32_serial(j);
        end
      end
      BF_FAILED: begin
        jobs[j].want.status = ST_UNCORRECTABLE;
        jobs[j].want.iterations = jobs[j].job.iterations;
        jobs[j].want.synd_weight = jobs[j].job.synd_weight;
      end
      BF_READ_ERR: jobs[j].want.status = ST_READ_ERROR;
      default: jobs[j].want.status = ST_ABORTED;
    endcase
  endtask

  // Draws an estimate of nimg images (0 for a random count) and its expected response. Image
  // outcomes: 0 all weighed, 1 one read error, 2 one aborted, 3 a read error and an abort.
  task automatic make_estimate(int j, int nimg, int outcome, bit wr_err);
    int bad_read, bad_abort;
    jobs[j].est = est_random_job();
    jobs[j].est.drop = 1'b0;
    if (nimg > 0) begin
      jobs[j].est.nimg = nimg;
      for (int k = nimg; k < IMAGES_MAX; k++) begin
        jobs[j].est.weight[k] = 0;
        jobs[j].est.ones[k]   = 0;
      end
    end
    jobs[j].estimate = 1'b1;
    jobs[j].wr_err = wr_err;
    jobs[j].n_info = 1;
    jobs[j].info_len = 0;
    jobs[j].job = '0;
    jobs[j].job.tag = TAG_W'(j);
    jobs[j].job.mb = MB_W'(jobs[j].est.mb);
    jobs[j].job.geom = jobs[j].est.geom;
    jobs[j].job.dst = {AXI_ADDR_W'($urandom()), 5'b00000};
    jobs[j].job.crc = $urandom;
    jobs[j].job.estimate = 1'b1;
    bad_read = (outcome == 1 || outcome == 3) ? $urandom_range(jobs[j].est.nimg - 1) : -1;
    bad_abort = (outcome == 2 || outcome == 3) ? $urandom_range(jobs[j].est.nimg - 1) : -1;
    for (int k = 0; k < jobs[j].est.nimg; k++) begin
      dgn_wr_job_t image;
      image = jobs[j].job;
      image.plane = 1'($urandom);
      image.img_idx = NIMG_W'(k);
      image.img_last = k == jobs[j].est.nimg - 1;
      image.ones = EST_ONES_W'(jobs[j].est.ones[k]);
      image.synd_weight = SYND_WEIGHT_W'(jobs[j].est.weight[k]);
      image.result = (jobs[j].est.weight[k] == 0) ? BF_CONVERGED : BF_FAILED;
      if (k == bad_abort) image.result = BF_ABORTED;
      else if (k == bad_read) image.result = BF_READ_ERR;
      if (image.result inside {BF_ABORTED, BF_READ_ERR}) begin
        // A skipped image reports no weight, and the record is not written.
        image.synd_weight = '0;
        image.ones = '0;
      end
      jobs[j].images[k] = image;
    end
    jobs[j].record = est_expected(jobs[j].est);
    jobs[j].want = '0;
    jobs[j].want.tag = TAG_W'(j);
    jobs[j].writes = 1'b0;
    if (bad_abort >= 0) begin
      jobs[j].want.status = ST_ABORTED;
    end else if (bad_read >= 0) begin
      jobs[j].want.status = ST_READ_ERROR;
    end else if (wr_err) begin
      jobs[j].want.status = ST_WRITE_ERROR;
      jobs[j].writes = 1'b1;
    end else begin
      jobs[j].want.status = ST_ESTIMATED;
      jobs[j].want.synd_weight = jobs[j].record.least;
      jobs[j].writes = 1'b1;
    end
  endtask

  // DECODER MODEL: intake
  // A converged decode holds its plane until done, after its column reads. The decoder frees
  // an estimate image's plane as the image is taken, so it is never owed a done.
  task automatic send_report(dgn_wr_job_t report);
    while ($urandom_range(99) < job_gap) @(negedge clk);
    job_valid = 1'b1;
    job = report;
    do @(posedge clk); while (!job_ready);
    if (report.result == BF_CONVERGED && !report.estimate) begin
      release_job.push_back(n_sent);
      dones_due++;
    end
    @(negedge clk);
    job_valid = 1'b0;
    job = 'x;
  endtask

  initial begin
    job_valid = 1'b0;
    job = '0;
    forever begin
      @(negedge clk);
      if (rst_n && n_sent < n_jobs) begin
        tag_estimate[jobs[n_sent].job.tag] = jobs[n_sent].estimate;
        if (jobs[n_sent].estimate) begin
          for (int k = 0; k < jobs[n_sent].est.nimg; k++) begin
            if (k == jobs[n_sent].est.nimg - 1 && jobs[n_sent].writes) begin
              write_queue.push_back(n_sent);
            end
            send_report(jobs[n_sent].images[k]);
            images_sent++;
          end
        end else begin
          if (jobs[n_sent].job.result == BF_CONVERGED) begin
            read_queue.push_back(n_sent);
            write_queue.push_back(n_sent);
          end
          send_report(jobs[n_sent].job);
        end
        n_sent++;
      end
    end
  end

  // Information columns first, then the parity columns for the count
  function automatic int read_column(int j, int n);
    return (n < jobs[j].n_info) ? n : KB + n - jobs[j].n_info;
  endfunction

  // DECODER MODEL: plane reads with fixed latency
  int   rd_job_pipe  [BF_RD_LAT+1];
  int   rd_col_pipe  [BF_RD_LAT+1];
  logic rd_valid_pipe[BF_RD_LAT+1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i <= BF_RD_LAT; i++) rd_valid_pipe[i] <= 1'b0;
    end else begin
      rd_valid_pipe[0] <= col_rd_valid;
      if (col_rd_valid) begin
        if (read_queue.size() == 0) begin
          $error("column read %0d with no converged job", col_rd_col);
          errors++;
        end else begin
          if (int'(col_rd_col) != read_column(read_queue[0], reads_done)) begin
            $error("job %0d: read column %0d, want %0d", read_queue[0], col_rd_col,
                   read_column(read_queue[0], reads_done));
            errors++;
          end
          rd_job_pipe[0] <= read_queue[0];
          rd_col_pipe[0] <= int'(col_rd_col);
          if (reads_done == jobs[read_queue[0]].n_info + int'(jobs[read_queue[0]].job.mb) - 1) begin
            void'(read_queue.pop_front());
            reads_done = 0;
          end else begin
            reads_done++;
          end
        end
      end
      for (int i = 1; i < BF_RD_LAT; i++) begin
        rd_valid_pipe[i] <= rd_valid_pipe[i-1];
        rd_job_pipe[i]   <= rd_job_pipe[i-1];
        rd_col_pipe[i]   <= rd_col_pipe[i-1];
      end
    end
  end

  // Read data is valid BF_RD_LAT cycles after the request and X otherwise.
  always_comb begin
    if (rd_valid_pipe[BF_RD_LAT-1]) begin
      col_data  = (rd_col_pipe[BF_RD_LAT-1] < KB) ? column(rd_job_pipe[BF_RD_LAT-1], rd_col_pipe[BF_RD_LAT-1]) : 'x;
      col_flips = flips[rd_job_pipe[BF_RD_LAT-1]][rd_col_pipe[BF_RD_LAT-1]];
    end else begin
      col_data  = 'x;
      col_flips = 'x;
    end
  end

  // done follows the return of the last column of a converged decode
  int last_return_cycle;
  always @(posedge clk) begin
    if (rst_n && rd_valid_pipe[BF_RD_LAT-1] &&
        rd_col_pipe[BF_RD_LAT-1] == KB + int'(jobs[rd_job_pipe[BF_RD_LAT-1]].job.mb) - 1) begin
      last_return_cycle <= cycle;
    end
    if (rst_n && done) begin
      done_seen++;
      if (release_job.size() == 0) begin
        $error("done at cycle %0d with no plane held", cycle);
        errors++;
      end else begin
        if (cycle != last_return_cycle + 1) begin
          $error("done at cycle %0d, last column of job %0d returned at %0d", cycle,
                 release_job[0], last_return_cycle);
          errors++;
        end
        void'(release_job.pop_front());
      end
    end
  end

  // WRITE CLIENT
  int wr_req_count;
  int cur_write;

  always @(posedge clk) begin
    wr_req_ready  <= ($urandom_range(99) >= 20);
    wr_beat_ready <= ($urandom_range(99) >= wr_gap);
    rsp_ready     <= ($urandom_range(99) >= rsp_gap);
    if (rst_n && wr_req_valid && wr_req_ready) begin
      int j;
      j = write_queue[wr_req_count];
      if (wr_req_count >= write_queue.size()) begin
        $error("write request %h/%0d with no write due", wr_req.addr, wr_req.beats);
        errors++;
      end else if (wr_req.addr !== jobs[j].job.dst || int'(wr_req.beats) != jobs[j].n_info) begin
        $error("job %0d: write request %h/%0d, want %h/%0d", j, wr_req.addr, wr_req.beats,
               jobs[j].job.dst, jobs[j].n_info);
        errors++;
      end
      wr_req_count++;
    end
    if (rst_n && wr_beat_valid && wr_beat_ready) begin
      int j;
      j = write_queue[cur_write];
      if (cur_write >= wr_req_count) begin
        $error("job %0d: write beat ahead of its request", j);
        errors++;
      end
      if (jobs[j].estimate) begin
        if (wr_beat.strb !== '1 || wr_beat.last !== 1'b1) begin
          $error("job %0d: record beat strobes %h last %0b", j, wr_beat.strb, wr_beat.last);
          errors++;
        end
        if (wr_beat.data !== AXI_DATA_W'(jobs[j].record)) begin
          $error("job %0d: record %h, want %h", j, wr_beat.data, jobs[j].record);
          errors++;
        end
        records_written++;
      end
      for (int k = 0; k < COL_BYTES && !jobs[j].estimate; k++) begin
        int o;
        o = COL_BYTES * beats_done + k;
        if (wr_beat.strb[k] !== (o < jobs[j].info_len)) begin
          $error("job %0d: byte %0d strobe %0b", j, o, wr_beat.strb[k]);
          errors++;
        end else if (o < jobs[j].info_len && wr_beat.data[8*k+:8] !== data[j][o]) begin
          $error("job %0d: byte %0d is %h, want %h", j, o, wr_beat.data[8*k+:8], data[j][o]);
          errors++;
        end
      end
      if (!jobs[j].estimate && wr_beat.last !== (beats_done == jobs[j].n_info - 1)) begin
        $error("job %0d: beat %0d last %0b", j, beats_done, wr_beat.last);
        errors++;
      end
      if (beats_done == jobs[j].n_info - 1) begin
        beats_done = 0;
        cur_write++;
        b_queue.push_back(j);
        b_due.push_back(cycle + b_latency);
      end else begin
        beats_done++;
      end
    end
  end

  // Responses in transfer order, each no earlier than its due cycle
  initial begin
    wr_rsp_valid = 1'b0;
    wr_rsp_err   = 1'b0;
    forever begin
      @(negedge clk);
      if (b_queue.size() > 0 && cycle >= b_due[0]) begin
        wr_rsp_valid = 1'b1;
        wr_rsp_err   = jobs[b_queue[0]].wr_err;
        do @(posedge clk); while (!wr_rsp_ready);
        void'(b_queue.pop_front());
        void'(b_due.pop_front());
        @(negedge clk);
        wr_rsp_valid = 1'b0;
        wr_rsp_err   = 1'b0;
      end
    end
  end

  // RESPONSE CHECK
  function automatic logic [31:0] sat(logic [31:0] a, logic [31:0] b);
    logic [32:0] s;
    s = {1'b0, a} + {1'b0, b};
    return s[32] ? 32'hFFFF_FFFF : s[31:0];
  endfunction

  // MIN-SUM RESULTS
  // Units return zero counts for every status but OK, UNCORRECTABLE and CRC_MISMATCH.
  bit ms_stat_en;
  int ms_stat_pct;
  bit ms_stat_max;  // largest CORRECTED and ITERATIONS
  int both_counted;
  int ms_aborted;
  int ms_counted;
  bit ms_stat_phase;  // a lone valid on even cycles, a lone ready on odd ones
  int ms_xor_pct;  // drawn results that are XOR responses
  int ms_xor_seen;
  bit ms_direct;  // the XOR check drives the min-sum handshake itself
  int pp_counted;  // results counted in STAT_PP_RUNS
  int pp_rescued;
  int pp_not_counted;  // PP on an ABORTED result or an XOR response

  always @(posedge clk) begin
    dgn_job_rsp_t r;
    dgn_status_e  pick[7];
    bit           taken;
    pick = '{ST_OK, ST_UNCORRECTABLE, ST_CRC_MISMATCH, ST_ABORTED, ST_READ_ERROR, ST_WRITE_ERROR,
             ST_BAD_DESC};
    r = '0;
    r.tag = TAG_W'($urandom);
    r.status = pick[$urandom_range(6)];
    if (r.status inside {ST_OK, ST_UNCORRECTABLE, ST_CRC_MISMATCH}) begin
      r.iterations  = ms_stat_max ? '1 : ITER_COUNT_W'($urandom);
      r.corrected   = ms_stat_max ? '1 : CORRECTED_COUNT_W'($urandom);
      r.synd_weight = (r.status == ST_UNCORRECTABLE) ? SYND_WEIGHT_W'($urandom) : '0;
      r.crc         = $urandom;
    end
    // PP comes on every status, ABORTED included, which is not counted
    if (ms_stat_max || $urandom_range(1)) begin
      r.pp        = 1'b1;
      r.pp_weight = PP_WEIGHT_W'($urandom_range(PP_LIST, 1));
    end
    // The drawn results take both valid and ready. Between them the halves of the handshake
    // come alone and must not be counted.
    // XOR responses carry counts here, so a counted one would also show in the sums.
    taken = rst_n && ms_stat_en && (int'($urandom_range(99)) < ms_stat_pct);
    if (!ms_direct) begin
      ms_stat_valid <= taken || (rst_n && !ms_stat_phase);
      ms_stat_ready <= taken || (rst_n && ms_stat_phase);
      ms_stat_phase <= !ms_stat_phase;
      ms_stat_rsp   <= r;
      ms_stat_xor   <= int'($urandom_range(99)) < ms_xor_pct;
    end
  end

  always @(posedge clk) begin
    logic [31:0] add_decodes;
    logic [31:0] add_corrected;
    logic [31:0] add_uncorr;
    logic [31:0] add_crc_fail;
    logic [31:0] add_bits;
    logic [31:0] add_iters;
    bit fp_counts;
    bit ms_counts;
    bit pp_run;
    fp_counts = rst_n && rsp_valid && rsp_ready && rsp.status != ST_ABORTED &&
        !tag_estimate[rsp.tag];
    ms_counts = rst_n && ms_stat_valid && ms_stat_ready && ms_stat_rsp.status != ST_ABORTED &&
        !ms_stat_xor;
    add_decodes = 32'(fp_counts) + 32'(ms_counts);
    add_corrected = 32'(fp_counts && rsp.status == ST_OK) +
        32'(ms_counts && ms_stat_rsp.status == ST_OK);
    add_uncorr = 32'(fp_counts && rsp.status == ST_UNCORRECTABLE) +
        32'(ms_counts && ms_stat_rsp.status == ST_UNCORRECTABLE);
    add_crc_fail = 32'(fp_counts && rsp.status == ST_CRC_MISMATCH) +
        32'(ms_counts && ms_stat_rsp.status == ST_CRC_MISMATCH);
    add_bits = (fp_counts ? 32'(rsp.corrected) : 32'd0) +
        (ms_counts ? 32'(ms_stat_rsp.corrected) : 32'd0);
    add_iters = (fp_counts ? 32'(rsp.iterations) : 32'd0) +
        (ms_counts ? 32'(ms_stat_rsp.iterations) : 32'd0);
    if (fp_counts && ms_counts) both_counted++;
    if (rst_n && ms_stat_valid && ms_stat_ready && ms_stat_rsp.status == ST_ABORTED) ms_aborted++;
    if (rst_n && ms_stat_valid && ms_stat_ready && ms_stat_xor) ms_xor_seen++;
    if (ms_counts) ms_counted++;
    pp_run = ms_counts && ms_stat_rsp.pp;
    if (pp_run) pp_counted++;
    if (pp_run && ms_stat_rsp.status == ST_OK) pp_rescued++;
    if (rst_n && ms_stat_valid && ms_stat_ready && ms_stat_rsp.pp && !pp_run) pp_not_counted++;
    if (stat_clr) begin
      want_stats <= '0;
    end else begin
      want_stats.decodes <= sat(want_stats.decodes, add_decodes);
      want_stats.corrected <= sat(want_stats.corrected, add_corrected);
      want_stats.uncorr <= sat(want_stats.uncorr, add_uncorr);
      want_stats.crc_fail <= sat(want_stats.crc_fail, add_crc_fail);
      want_stats.bits <= sat(want_stats.bits, add_bits);
      want_stats.iters <= sat(want_stats.iters, add_iters);
      want_stats.pp_runs <= sat(want_stats.pp_runs, 32'(pp_run));
      want_stats.pp_rescues <= sat(want_stats.pp_rescues,
                                   32'(pp_run && ms_stat_rsp.status == ST_OK));
    end
  end

  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      if (n_rsp >= n_sent) begin
        $error("response with no job outstanding");
        errors++;
      end else if (rsp !== jobs[n_rsp].want) begin
        $error(
            "job %0d: response tag %0d %s it %0d corr %0d synd %0d crc %h, want tag %0d %s it %0d corr %0d synd %0d crc %h",
            n_rsp, rsp.tag, rsp.status.name(), rsp.iterations, rsp.corrected, rsp.synd_weight,
            rsp.crc, jobs[n_rsp].want.tag, jobs[n_rsp].want.status.name(),
            jobs[n_rsp].want.iterations, jobs[n_rsp].want.corrected, jobs[n_rsp].want.synd_weight,
            jobs[n_rsp].want.crc);
        errors++;
      end
      n_rsp++;
    end
  end

  task automatic wait_all(string what);
    int start;
    start = cycle;
    while (n_rsp < n_jobs && cycle - start < TIMEOUT) @(negedge clk);
    repeat (5) @(negedge clk);
    if (n_rsp != n_jobs || done_seen != dones_due || b_queue.size() != 0 ||
        cur_write != write_queue.size()) begin
      $error("%s: %0d of %0d responses, %0d done for %0d converged reports, %0d of %0d writes",
             what, n_rsp, n_jobs, done_seen, dones_due, cur_write, write_queue.size());
      errors++;
    end
  endtask

  // An XOR response of every status, each beside a counted min-sum decode result of the same
  // status. The counters must move by the decode results alone.
  task automatic xor_check();
    dgn_status_e statuses[7];
    dgn_stats_t  start;
    dgn_stats_t  want;
    statuses = '{ST_OK, ST_UNCORRECTABLE, ST_CRC_MISMATCH, ST_ABORTED, ST_READ_ERROR,
                 ST_WRITE_ERROR, ST_BAD_DESC};
    ms_direct = 1'b1;
    @(negedge clk);
    ms_stat_valid = 1'b0;
    ms_stat_ready = 1'b0;
    repeat (4) @(negedge clk);
    start = stats;
    want  = stats;
    foreach (statuses[s]) begin
      for (int k = 0; k < 2; k++) begin
        dgn_job_rsp_t r;
        r            = '0;
        r.tag        = TAG_W'($urandom);
        r.status     = statuses[s];
        r.iterations = ITER_COUNT_W'($urandom_range(1, 30));
        r.corrected  = CORRECTED_COUNT_W'($urandom_range(1, 500));
        r.crc        = $urandom;
        r.pp         = 1'b1;
        r.pp_weight  = PP_WEIGHT_W'($urandom_range(PP_LIST, 1));
        ms_stat_valid = 1'b1;
        ms_stat_ready = 1'b1;
        ms_stat_rsp   = r;
        ms_stat_xor   = (k == 1);
        if (k == 0 && r.status != ST_ABORTED) begin
          want.decodes++;
          want.corrected += 32'(r.status == ST_OK);
          want.uncorr += 32'(r.status == ST_UNCORRECTABLE);
          want.crc_fail += 32'(r.status == ST_CRC_MISMATCH);
          want.bits += 32'(r.corrected);
          want.iters += 32'(r.iterations);
          want.pp_runs++;
          want.pp_rescues += 32'(r.status == ST_OK);
        end
        @(negedge clk);
        ms_stat_valid = 1'b0;
        ms_stat_ready = 1'b0;
        ms_stat_xor   = 1'b0;
        repeat ($urandom_range(0, 3)) @(negedge clk);
      end
    end
    repeat (4) @(negedge clk);
    if (stats !== want || stats !== want_stats) begin
      $error("XOR responses: statistics %p, want %p (model %p)", stats, want, want_stats);
      errors++;
    end
    if (stats.decodes - start.decodes != 6) begin
      $error("XOR responses: %0d decode results counted, want 6", stats.decodes - start.decodes);
      errors++;
    end
    if (stats.pp_runs - start.pp_runs != 6 || stats.pp_rescues - start.pp_rescues != 1) begin
      $error("XOR responses: %0d post-processor runs and %0d rescues counted, want 6 and 1",
             stats.pp_runs - start.pp_runs, stats.pp_rescues - start.pp_rescues);
      errors++;
    end
    ms_direct = 1'b0;
  endtask

  initial begin
    int first_read, last_read, reads, want_reads;
    errors = 0;
    n_jobs = 0;
    n_sent = 0;
    n_rsp = 0;
    reads_done = 0;
    done_seen = 0;
    images_sent = 0;
    dones_due = 0;
    records_written = 0;
    beats_done = 0;
    wr_req_count = 0;
    cur_write = 0;
    last_return_cycle = -10;
    want_stats = '0;
    stat_clr = 1'b0;
    ms_stat_en = 1'b0;
    ms_stat_pct = 0;
    ms_stat_max = 1'b0;
    both_counted = 0;
    ms_aborted = 0;
    ms_counted = 0;
    ms_xor_pct = 0;
    ms_xor_seen = 0;
    ms_direct = 1'b0;
    pp_counted = 0;
    pp_rescued = 0;
    pp_not_counted = 0;
    wr_gap = 0;
    rsp_gap = 0;
    job_gap = 0;
    b_latency = 80;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Back-to-back 4 KiB converged jobs, no stalls, 80-cycle write responses:
    // the column reads must run at one a cycle across job boundaries.
    want_reads = 0;
    for (int j = 0; j < 8; j++) begin
      make_job(j, BF_CONVERGED, 7, 1'b0, 1'b0, 1);
      want_reads += jobs[j].n_info + int'(jobs[j].job.mb);
    end
    first_read = -1;
    last_read = 0;
    reads = 0;
    n_jobs = 8;
    fork
      begin
        while (n_rsp < n_jobs) begin
          @(posedge clk);
          if (col_rd_valid) begin
            if (first_read < 0) first_read = cycle;
            last_read = cycle;
            reads++;
          end
        end
      end
    join_none
    wait_all("throughput");
    $display("throughput: %0d column reads in %0d cycles", reads, last_read - first_read + 1);
    if (reads != want_reads || last_read - first_read + 1 > want_reads + 8 * 4) begin
      $error("throughput: %0d column reads took %0d cycles", reads, last_read - first_read + 1);
      errors++;
    end

    // Estimates of every outcome between decodes: all images weighed, a read error, an abort,
    // both, and a write error on the record
    begin
      int base;
      base = n_jobs;
      for (int i = 0; i < 30; i++) begin
        int j;
        j = base + 2 * i;
        make_job(j, (i % 3 == 2) ? BF_FAILED : BF_CONVERGED, $urandom_range(7), 1'b0, 1'b0, 1);
        make_estimate(j + 1, i % IMAGES_MAX + 1, (i < 10) ? 0 : i % 4, i % 7 == 3);
      end
      n_jobs = base + 60;
      wait_all("estimates");
    end

    // Back-to-back estimates with slow write responses
    b_latency = 200;
    for (int j = n_jobs; j < n_jobs + 6; j++) make_estimate(j, 0, 0, 1'b0);
    n_jobs += 6;
    wait_all("estimates back to back");
    b_latency = 80;

    // Random mix with stalls, CRC mismatches and write errors, estimates, and min-sum results
    ms_stat_en = 1'b1;
    ms_xor_pct = 25;
    for (int round = 0; round < 3; round++) begin
      int base;
      base = n_jobs;
      ms_stat_pct = 20 + 30 * round;
      wr_gap = 25 * round;
      rsp_gap = 30 * round;
      job_gap = 40 * round;
      b_latency = (round == 1) ? 0 : 80;
      for (int j = base; j < base + 60; j++) begin
        int pick;
        dgn_bf_result_e result;
        pick = $urandom_range(9);
        result = (pick < 6) ? BF_CONVERGED : ((pick < 8) ? BF_FAILED :
                                              ((pick == 8) ? BF_READ_ERR : BF_ABORTED));
        if ($urandom_range(4) == 0) begin
          make_estimate(j, 0, ($urandom_range(5) == 0) ? $urandom_range(1, 3) : 0,
                        $urandom_range(11) == 0);
        end else begin
          make_job(j, result, $urandom_range(7), $urandom_range(9) == 0, $urandom_range(11) == 0,
                   $urandom_range(3) * 2);
        end
      end
      n_jobs = base + 60;
      wait_all("random");
    end
    ms_stat_en = 1'b0;

    begin
      int outcome[dgn_status_e];
      for (int j = 0; j < n_jobs; j++) begin
        if (jobs[j].estimate) outcome[jobs[j].want.status]++;
      end
      $display("estimates: %0d images, %0d records written, %0d ESTIMATED, %0d WRITE_ERROR, %0d READ_ERROR, %0d ABORTED",
               images_sent, records_written, outcome[ST_ESTIMATED], outcome[ST_WRITE_ERROR],
               outcome[ST_READ_ERROR], outcome[ST_ABORTED]);
      if (outcome[ST_ESTIMATED] == 0 || outcome[ST_WRITE_ERROR] == 0 ||
          outcome[ST_READ_ERROR] == 0 || outcome[ST_ABORTED] == 0) begin
        $error("estimate outcomes not exercised");
        errors++;
      end
    end

    // Statistics, then a clear
    // A min-sum result is registered once before it is counted, and then takes the same two
    // cycles as a fast-path result.
    repeat (3) @(negedge clk);
    if (stats !== want_stats) begin
      $error("statistics %p, want %p", stats, want_stats);
      errors++;
    end
    if (stats.decodes == 0 || stats.bits == 0 || stats.crc_fail == 0 || stats.uncorr == 0) begin
      $error("statistics not exercised: %p", stats);
      errors++;
    end
    if (both_counted == 0 || ms_aborted == 0 || ms_counted == 0 || ms_xor_seen == 0) begin
      $error("min-sum statistics not exercised: %0d both, %0d aborted, %0d counted, %0d XOR",
             both_counted, ms_aborted, ms_counted, ms_xor_seen);
      errors++;
    end
    if (pp_counted == 0 || pp_rescued == 0 || pp_not_counted == 0 ||
        stats.pp_runs == 0 || stats.pp_rescues == 0) begin
      $error("post-processor statistics not exercised: %0d runs, %0d rescues, %0d left out",
             pp_counted, pp_rescued, pp_not_counted);
      errors++;
    end
    $display("post-processor results: %0d counted, %0d rescues, %0d left out", pp_counted,
             pp_rescued, pp_not_counted);
    xor_check();
    stat_clr = 1'b1;
    @(negedge clk);
    stat_clr = 1'b0;
    @(negedge clk);
    if (stats !== '0) begin
      $error("statistics not cleared: %p", stats);
      errors++;
    end

    // Saturation: the counters start just below the top and take both streams at full size
    force u_dut.u_stats.stats_q = '{
        decodes: 32'hFFFF_FFF0,
        corrected: 32'hFFFF_FFF8,
        uncorr: 32'hFFFF_FFF8,
        crc_fail: 32'hFFFF_FFF8,
        bits: 32'hFFFF_0000,
        iters: 32'hFFFF_FF00,
        pp_runs: 32'hFFFF_FFF0,
        pp_rescues: 32'hFFFF_FFF0
    };
    want_stats = '{
        decodes: 32'hFFFF_FFF0,
        corrected: 32'hFFFF_FFF8,
        uncorr: 32'hFFFF_FFF8,
        crc_fail: 32'hFFFF_FFF8,
        bits: 32'hFFFF_0000,
        iters: 32'hFFFF_FF00,
        pp_runs: 32'hFFFF_FFF0,
        pp_rescues: 32'hFFFF_FFF0
    };
    @(negedge clk);
    release u_dut.u_stats.stats_q;
    ms_stat_max = 1'b1;
    ms_xor_pct = 0;
    ms_stat_pct = 100;
    ms_stat_en = 1'b1;
    for (int j = n_jobs; j < n_jobs + 8; j++) begin
      make_job(j, ($urandom_range(1) == 0) ? BF_FAILED : BF_CONVERGED, $urandom_range(7), 1'b0,
               1'b0, 6);
    end
    n_jobs += 8;
    wait_all("saturation");
    repeat (40) @(negedge clk);
    ms_stat_en = 1'b0;
    repeat (4) @(negedge clk);
    if (stats !== want_stats || stats.decodes != '1 || stats.bits != '1 || stats.iters != '1 ||
        stats.corrected != '1 || stats.uncorr != '1 || stats.crc_fail != '1 ||
        stats.pp_runs != '1 || stats.pp_rescues != '1) begin
      $error("saturation: statistics %p, want all ones", stats);
      errors++;
    end

    $display("tb_result_writer: %0d jobs, %0d errors", n_jobs, errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
