// Unit testbench of the bit-flipping decoder, checked bit for bit against the C model.
module tb_bf_decoder;
  import dgn_pkg::*;
  import dgn_code_rom_pkg::*;

  import "DPI-C" function int tb_bf_new_job(
    input int id,
    input int slot,
    input int s,
    input int m,
    input int p,
    input int kind,
    input int ber_ppm,
    input int seed,
    input int sched,
    input int cap
  );
  import "DPI-C" function int tb_bf_image_byte(
    input int id,
    input int b
  );
  import "DPI-C" function int tb_bf_out_byte(
    input int id,
    input int b
  );
  import "DPI-C" function int tb_bf_expect(
    input int id,
    input int what
  );
  import "DPI-C" function int tb_bf_estimate_expect(
    input int id,
    input int what
  );

  localparam int unsigned TimeoutCycles = 2_000_000;
  localparam int unsigned AddrJobShift = 20;
  localparam int unsigned KindHard = 0;
  localparam int unsigned KindErased = 1;
  localparam int AbortNone = 0;
  localparam int AbortLoading = 1;  // at the read request
  localparam int AbortQueued = 2;  // after the load, while the job ahead still decodes
  localparam int QueuedAbortDelay = 8;
  localparam int LookaheadMin = 16;  // beats of one min-sum read burst

  typedef struct {
    int id;
    int slot;
    int s;
    int m;
    int p;
    int kind;
    int ber_ppm;
    int sched_sel;
    int cap;
    int err_beat;  // beat with a read error, -1 for none
    int abort_mode;
    int len;
    int beats;
    logic [31:0] crc;
    int tag;  // the first image's id for every image of an estimate
    bit estimate;
    int img_idx;
    bit img_last;
    bit estimate_aborted;  // an abort is planned on some image of this estimate
  } job_t;

  typedef struct {
    int id;
    int due;
  } abort_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // DUT SIGNALS
  logic                             cmd_valid;
  dgn_fp_cmd_t                      cmd;
  logic                             cmd_ready;
  logic                             abort_tag_valid;
  logic             [    TAG_W-1:0] abort_tag;
  logic                             rd_req_valid;
  dgn_xfer_t                        rd_req;
  logic                             rd_req_ready;
  logic                             rd_beat_valid;
  dgn_rbeat_t                       rd_beat;
  logic                             rd_beat_ready;
  logic                             ct_bf_plane;
  logic             [          1:0] ct_bf_slot;
  logic             [BF_WORD_W-1:0] ct_bf_word;
  dgn_col_circs_t   [ BF_LANES-1:0] ct_bf_circs;
  logic                             ct_ld_req_valid;
  logic             [          1:0] ct_ld_slot;
  logic             [    COL_W-1:0] ct_ld_col;
  logic                             ct_ld_plane;
  logic                             ct_ld_req_ready;
  dgn_col_circs_t                   ct_ld_circs;
  logic                             wr_job_valid;
  dgn_wr_job_t                      wr_job;
  logic                             wr_job_ready;
  logic                             col_rd_valid;
  logic             [    COL_W-1:0] col_rd_col;
  logic             [        Z-1:0] col_data;
  logic             [        Z-1:0] col_flips;
  logic                             wr_done;
  logic                             rd_soon;

  dgn_slot_cfg_t    [    SLOTS-1:0] slot_cfg;
  dgn_slot_status_t [    SLOTS-1:0] slot_status;
  logic                             ct_req_valid;
  dgn_ct_req_t                      ct_req;
  logic                             ct_rsp_valid;
  dgn_ct_rsp_t                      ct_rsp;
  logic                             unused_outputs;
  logic                             slot_event;
  logic                             ct_enc_req_ready;
  dgn_col_circs_t                   ct_enc_circs;
  logic                             ct_ms_req_ready;
  dgn_col_circs_t                   ct_ms_circs;

  assign unused_outputs = ^{slot_status, slot_event, ct_enc_req_ready, ct_enc_circs,
                            ct_ms_req_ready, ct_ms_circs};

  // DUT AND CODE TABLE
  dgn_bf_decoder u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cmd_valid_i      (cmd_valid),
      .cmd_i            (cmd),
      .cmd_ready_o      (cmd_ready),
      .abort_tag_valid_i(abort_tag_valid),
      .abort_tag_i      (abort_tag),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_o         (rd_req),
      .rd_req_ready_i   (rd_req_ready),
      .rd_beat_valid_i  (rd_beat_valid),
      .rd_beat_i        (rd_beat),
      .rd_beat_ready_o  (rd_beat_ready),
      .ct_bf_plane_o    (ct_bf_plane),
      .ct_bf_slot_o     (ct_bf_slot),
      .ct_bf_word_o     (ct_bf_word),
      .ct_bf_circs_i    (ct_bf_circs),
      .ct_ld_req_valid_o(ct_ld_req_valid),
      .ct_ld_slot_o     (ct_ld_slot),
      .ct_ld_col_o      (ct_ld_col),
      .ct_ld_plane_o    (ct_ld_plane),
      .ct_ld_req_ready_i(ct_ld_req_ready),
      .ct_ld_circs_i    (ct_ld_circs),
      .wr_job_valid_o   (wr_job_valid),
      .wr_job_o         (wr_job),
      .wr_job_ready_i   (wr_job_ready),
      .col_rd_valid_i   (col_rd_valid),
      .col_rd_col_i     (col_rd_col),
      .col_data_o       (col_data),
      .col_flips_o      (col_flips),
      .wr_done_i        (wr_done),
      .rd_soon_o        (rd_soon)
  );

  dgn_code_table u_code_table (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ct_req_valid_i (ct_req_valid),
      .ct_req_i       (ct_req),
      .ct_rsp_valid_o (ct_rsp_valid),
      .ct_rsp_o       (ct_rsp),
      .slot_cfg_o     (slot_cfg),
      .slot_status_o  (slot_status),
      .slot_event_o   (slot_event),
      .use_inc_valid_i(1'b0),
      .use_inc_slot_i (2'd0),
      .use_dec_valid_i(1'b0),
      .use_dec_slot_i (2'd0),
      .ld_req_valid_i (ct_ld_req_valid),
      .ld_slot_i      (ct_ld_slot),
      .ld_col_i       (ct_ld_col),
      .ld_plane_i     (ct_ld_plane),
      .ld_req_ready_o (ct_ld_req_ready),
      .ld_circs_o     (ct_ld_circs),
      .enc_req_valid_i(1'b0),
      .enc_slot_i     (2'd0),
      .enc_col_i      ('0),
      .enc_req_ready_o(ct_enc_req_ready),
      .enc_circs_o    (ct_enc_circs),
      .ms_req_valid_i (1'b0),
      .ms_slot_i      (2'd0),
      .ms_col_i       ('0),
      .ms_req_ready_o (ct_ms_req_ready),
      .ms_circs_o     (ct_ms_circs),
      .bf_plane_i     (ct_bf_plane),
      .bf_slot_i      (ct_bf_slot),
      .bf_word_i      (ct_bf_word),
      .bf_circs_o     (ct_bf_circs)
  );

  // CODE TABLE LOAD
  // The table has no reset image, so the default matrices go in through the register port.
  task automatic ct_write(input dgn_ct_kind_e kind, input int slot, input int col, input int group,
                          input logic [31:0] data);
    @(negedge clk);
    ct_req_valid = 1'b1;
    ct_req = '{
        write: 1'b1,
        kind: kind,
        slot: 2'(slot),
        col: COL_W'(col),
        group: 2'(group),
        wdata: data
    };
    @(negedge clk);
    ct_req_valid = 1'b0;
    while (!ct_rsp_valid) @(negedge clk);
    if (ct_rsp.err) fail($sformatf("code table write refused: slot %0d column %0d", slot, col));
  endtask

  task automatic load_default_codes();
    for (int s = 0; s < DEFAULT_SLOTS; s++) begin
      ct_write(CT_CFG, s, 0, 0, 32'({
               DEFAULT_CFG[s].x, 3'd0, DEFAULT_CFG[s].m, 3'd0, DEFAULT_CFG[s].mb}));
      for (int c = 0; c < KB; c++) begin
        for (int g = 0; g < GROUPS; g++) begin
          ct_write(CT_WINDOW, s, c, g, 32'(DEFAULT_TABLE[s][c][g]));
        end
      end
    end
  endtask

  initial begin
    ct_req_valid = 1'b0;
    ct_req       = '0;
  end

  // SCOREBOARD STATE
  job_t   plan              [$];
  job_t   sent              [$];
  job_t   by_id             [int];
  int     feed_ids          [$];
  int     next_id;
  int     results_seen;
  int     reset_epoch;
  int     plane_index;
  int     cycles;
  abort_t queued_aborts     [$];
  int     errors;
  int     checked;
  int     converged_jobs;
  int     failed_jobs;
  int     skipped_jobs;
  int     estimate_images;
  int     estimate_weighted;
  int     max_iterations;
  int     seed;
  int     gap_max;
  string  test_name;

  function automatic logic [BF_SCHED_W-1:0] schedule(input int sel);
    case (sel)
      0: return BF_SCHED0_RESET;
      1: return BF_SCHED1_RESET;
      2: return BF_SCHED2_RESET;
      3: return BF_SCHED3_RESET;
      // Register values other than the defaults: all zero (read as one) and all two
      4: return '0;
      default: return {BF_SCHED_LEN{3'd2}};
    endcase
  endfunction

  function automatic int rand_range(input int lo, input int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic void fail(input string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // Plans one job and asks the model for its image and expected result.
  function automatic void add_job(input int slot, input int s, input int m, input int p,
                                  input int kind, input int ber_ppm, input int sched_sel,
                                  input int cap, input int err_beat = -1,
                                  input int abort_mode = AbortNone);
    job_t job;
    job.id = next_id;
    next_id++;
    job.slot = slot;
    job.s = s;
    job.m = m;
    job.p = p;
    job.kind = kind;
    job.ber_ppm = ber_ppm;
    job.sched_sel = sched_sel;
    job.cap = cap;
    job.err_beat = err_beat;
    job.abort_mode = abort_mode;
    job.crc = $urandom;
    job.tag = job.id;
    job.estimate = 1'b0;
    job.img_idx = 0;
    job.img_last = 1'b0;
    job.estimate_aborted = 1'b0;
    job.len =
        tb_bf_new_job(job.id, slot, s, m, p, kind, ber_ppm, seed, int'(schedule(sched_sel)), cap);
    job.beats = (job.len + 31) / 32;
    if (err_beat >= job.beats) job.err_beat = job.beats - 1;
    plan.push_back(job);
    by_id[job.id] = job;
  endfunction

  function automatic void add_random_job(input int ber_ppm);
    add_job(rand_range(0, 2), 512 * rand_range(1, 8), 8 * rand_range(0, 8), 8 * rand_range(0, 32),
            KindHard, ber_ppm, rand_range(0, 3), 20);
  endfunction

  // Plans the images of one estimate, read at thresholds one step apart. The error rate grows
  // away from the middle image, as it does in a sweep across the best threshold.
  function automatic void add_estimate(input int slot, input int s, input int m, input int p,
                                       input int nimg, input int ber_ppm, input int kind = KindHard,
                                       input int err_img = -1, input int err_beat = 0,
                                       input int abort_img = -1, input int abort_mode = AbortNone);
    int tag;
    tag = next_id;
    for (int k = 0; k < nimg; k++) begin
      int distance;
      distance = (2 * k > nimg - 1) ? 2 * k - (nimg - 1) : (nimg - 1) - 2 * k;
      // Cap and schedule are ignored for an estimate, so they are drawn at random
      add_job(slot, s, m, p, kind, ber_ppm * (1 + distance), rand_range(0, 5), rand_range(0, 20),
              (k == err_img) ? err_beat : -1, (k == abort_img) ? abort_mode : AbortNone);
      plan[$].tag = tag;
      plan[$].estimate = 1'b1;
      plan[$].img_idx = k;
      plan[$].img_last = (k == nimg - 1);
      plan[$].estimate_aborted = (abort_img >= 0 && abort_img < nimg);
      by_id[plan[$].id] = plan[$];
    end
  endfunction

  // TEST PLANS
  task automatic plan_rates();
    for (int slot = 0; slot < 3; slot++) begin
      add_job(slot, 4096, 64, 0, KindHard, 1000, 0, 20);
      add_job(slot, 4096, 0, 128, KindHard, 1000, 0, 20);
      add_job(slot, 2048, 24, 56, KindHard, 1000, 0, 20);
      add_job(slot, 4096, 64, 0, KindHard, 300, 0, 20);
      add_job(slot, 4096, 64, 0, KindHard, 100, 2, 20);
      add_job(slot, 4096, 32, 64, KindHard, 600, 1, 20);
    end
  endtask

  task automatic plan_sizes();
    for (int size = 1; size <= 8; size++) begin
      add_job(rand_range(0, 2), 512 * size, 0, 8 * rand_range(0, 32), KindHard, 500, 0, 20);
      add_job(rand_range(0, 2), 512 * size, 64, 8 * rand_range(0, 32), KindHard, 1000, 0, 20);
      add_job(rand_range(0, 2), 512 * size, 8 * rand_range(1, 7), 8 * rand_range(0, 32), KindHard,
              1000, 0, 20);
    end
  endtask

  task automatic plan_heavy();
    for (int sel = 0; sel < 4; sel++) begin
      add_job(rand_range(0, 2), 4096, 64, 0, KindHard, 5000, sel, 20);
      add_job(rand_range(0, 2), 4096, 64, 0, KindHard, 10000, sel, 20);
    end
    for (int k = 0; k < 4; k++) begin
      add_job(rand_range(0, 2), 4096, 64, 0, KindHard, 2000 + 500 * k, k, 20);
    end
    add_job(1, 4096, 64, 0, KindHard, 5000, 0, 1);
    add_job(0, 4096, 64, 0, KindHard, 1000, 0, 1);
    add_job(2, 2048, 16, 64, KindHard, 10000, 1, 1);
    add_job(0, 4096, 0, 0, KindHard, 20000, 2, 20);
  endtask

  task automatic plan_special();
    for (int slot = 0; slot < 3; slot++) begin
      add_job(slot, 512, 0, 256, KindHard, 1000, 0, 20);
      add_job(slot, 512, 0, 256, KindHard, 10000, 3, 20);
      add_job(slot, 4096, 64, 0, KindHard, 0, 0, 20);
    end
    for (int mq = 1; mq <= 3; mq++) begin
      add_job(mq - 1, 512 * mq, 8 * mq, 8 * rand_range(0, 32), KindHard, 2000, 4, 3);
      add_job(mq - 1, 512 * mq, 8 * mq + 32, 8 * rand_range(0, 32), KindHard, 2000, 5, 5);
      add_job(mq - 1, 512, 8 * mq, 8 * rand_range(0, 32), KindHard, 3000, 2, 20);
      add_job(mq - 1, 1024, 8 * mq + 32, 8 * rand_range(0, 32), KindHard, 8000, 2, 20);
    end
    add_job(0, 512, 0, 256, KindHard, 0, 0, 20);
    add_job(1, 4096, 64, 0, KindErased, 0, 0, 20);
    add_job(2, 1024, 40, 96, KindHard, 1000, 0, 20, 3);
    add_job(1, 4096, 64, 0, KindHard, 1000, 0, 20, 1000);
    add_job(0, 3072, 8, 8, KindHard, 1000, 0, 20, -1, AbortLoading);
    add_job(2, 4096, 64, 256, KindHard, 1000, 0, 20, 0, AbortLoading);
    add_job(0, 4096, 64, 0, KindHard, 20000, 0, 20);
    add_job(1, 512, 0, 0, KindHard, 1000, 0, 20, -1, AbortQueued);
    add_job(2, 4096, 64, 0, KindHard, 20000, 0, 20);
    add_job(0, 2048, 64, 128, KindHard, 1000, 0, 20, 2, AbortQueued);
    add_job(1, 1536, 56, 32, KindHard, 5000, 0, 20);
  endtask

  task automatic plan_estimates();
    // Single images, from the greatest shortening with 256 punctured bits to a full sector
    for (int slot = 0; slot < 3; slot++) begin
      add_estimate(slot, 512, 0, 256, 1, 0);
      add_estimate(slot, 512, 0, 256, 1, 20000);
      add_estimate(slot, 4096, 64, 0, 1, 3000);
      add_estimate(slot, 4096, 0, 0, 1, 0);
    end

    // Sequences of one to five images between decodes
    for (int nimg = 1; nimg <= 5; nimg++) begin
      int ber;
      ber = (nimg % 3 == 0) ? 0 : 2000 * nimg;
      add_estimate(rand_range(0, 2), 512 * rand_range(1, 8), 8 * rand_range(0, 8), 8 * rand_range(
                   0, 32), nimg, ber);
      add_random_job(1000);
    end
    for (int k = 0; k < 4; k++) begin
      add_estimate(rand_range(0, 2), 512 * rand_range(1, 8), 8 * rand_range(0, 8), 8 * rand_range(
                   0, 32), rand_range(1, 5), 1000 * rand_range(0, 8));
      if (rand_range(0, 1) != 0) add_random_job(500);
    end

    // Estimates back to back, a clean one, and an erased page that is all ones
    add_estimate(0, 2048, 24, 56, 5, 5000);
    add_estimate(1, 4096, 64, 128, 4, 20000);
    add_estimate(2, 1024, 8, 8, 2, 0);
    add_estimate(1, 4096, 64, 0, 3, 0, KindErased);
    add_estimate(0, 512, 0, 256, 5, 0);

    // Read errors and aborts
    add_estimate(2, 1024, 40, 96, 3, 2000, KindHard, 1, 3);
    add_estimate(1, 4096, 64, 0, 1, 2000, KindHard, 0, 1000);
    add_estimate(0, 3072, 8, 8, 4, 2000, KindHard, -1, 0, 2, AbortLoading);
    // The queued abort must reach image 0 while the decode ahead still iterates
    add_job(2, 4096, 64, 0, KindHard, 20000, 0, 20);
    add_estimate(1, 2048, 64, 128, 3, 2000, KindHard, -1, 0, 0, AbortQueued);
    add_estimate(2, 512, 0, 256, 5, 5000, KindHard, 4, 0, 3, AbortLoading);
    add_estimate(0, 4096, 64, 256, 1, 1000, KindHard, -1, 0, 0, AbortLoading);
    add_job(0, 4096, 64, 0, KindHard, 1000, 0, 20);
  endtask

  // COMMAND DRIVER
  // Every driver assigns its outputs once a cycle, after the clock edge. Two nonblocking
  // writes of one signal around a wait were seen to land out of order in Verilator.
  initial begin
    int gap;
    cmd_valid = 1'b0;
    cmd       = '0;
    gap       = 0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        cmd_valid <= 1'b0;
        gap = 0;
      end else if (!(cmd_valid && !cmd_ready)) begin
        logic send;
        send = 1'b0;
        if (gap > 0) begin
          gap--;
        end else if (plan.size() != 0) begin
          job_t job;
          job  = plan.pop_front();
          send = 1'b1;
          cmd.tag        <= TAG_W'(job.tag);
          cmd.slot       <= 2'(job.slot);
          cmd.code       <= slot_cfg[job.slot];
          cmd.geom.size  <= 3'(job.s / 512 - 1);
          cmd.geom.mq    <= 4'(job.m / 8);
          cmd.geom.pq    <= 6'(job.p / 8);
          cmd.img0       <= AXI_ADDR_W'(job.id) << AddrJobShift;
          cmd.dst        <= AXI_ADDR_W'(job.tag + 1) << AddrJobShift;
          cmd.crc        <= job.crc;
          cmd.thresholds <= schedule(job.sched_sel);
          cmd.cap        <= ITER_W'(job.cap);
          cmd.estimate   <= job.estimate;
          // A decode's image fields are left at random, as the decoder must ignore them
          cmd.img_idx    <= job.estimate ? NIMG_W'(job.img_idx) : NIMG_W'($urandom);
          cmd.img_last   <= job.estimate ? job.img_last : 1'($urandom);
          sent.push_back(job);
          gap = rand_range(0, gap_max);
        end
        cmd_valid <= send;
      end
    end
  end

  // READ REQUESTS AND ABORTS
  initial begin
    rd_req_ready    = 1'b0;
    abort_tag_valid = 1'b0;
    abort_tag       = '0;
    wait (rst_n);
    forever begin
      logic abort_now;
      @(posedge clk);
      abort_now = 1'b0;
      if (!rst_n) begin
        abort_tag_valid <= 1'b0;
        rd_req_ready    <= 1'b0;
        continue;
      end
      if (rd_req_valid && rd_req_ready) begin
        int id;
        id = int'(rd_req.addr >> AddrJobShift);
        if (!by_id.exists(id)) begin
          fail($sformatf("read request for unknown address %h", rd_req.addr));
        end else begin
          if (int'(rd_req.beats) != by_id[id].beats) begin
            fail($sformatf(
                 "job %0d: %0d beats requested, %0d expected", id, rd_req.beats, by_id[id].beats));
          end
          feed_ids.push_back(id);
          if (by_id[id].abort_mode == AbortLoading) begin
            abort_now = 1'b1;
            abort_tag <= TAG_W'(by_id[id].tag);
          end
        end
      end
      if (!abort_now && queued_aborts.size() != 0 && queued_aborts[0].due <= cycles) begin
        int id;
        id = queued_aborts[0].id;
        void'(queued_aborts.pop_front());
        abort_now = 1'b1;
        abort_tag <= TAG_W'(by_id[id].tag);
        if (results_seen >= id) begin
          fail($sformatf("job %0d: the job ahead reported before the queued abort", id));
        end
      end else if (!abort_now && $urandom_range(49) == 0) begin
        // A tag far from every job in flight must change nothing
        abort_now = 1'b1;
        abort_tag <= TAG_W'(results_seen + 32);
      end
      abort_tag_valid <= abort_now;
      rd_req_ready    <= ($urandom_range(3) != 0);
    end
  end

  // READ BEATS
  initial begin
    int id;
    int beat_index;
    int latency;
    rd_beat_valid = 1'b0;
    rd_beat       = '0;
    id            = -1;
    beat_index    = 0;
    latency       = 0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        rd_beat_valid <= 1'b0;
        id = -1;
      end else if (!(rd_beat_valid && !rd_beat_ready)) begin
        logic send;
        send = 1'b0;
        if (id < 0 && feed_ids.size() != 0) begin
          id         = feed_ids.pop_front();
          beat_index = 0;
          latency    = rand_range(1, 20);
        end
        if (id >= 0) begin
          if (latency > 0) begin
            latency--;
          end else if ($urandom_range(3) != 0) begin
            dgn_rbeat_t beat;
            for (int k = 0; k < COL_BYTES; k++) begin
              int at;
              at = COL_BYTES * beat_index + k;
              beat.data[8*k+:8] = (at < by_id[id].len) ? 8'(tb_bf_image_byte(id, at)) :
                  8'($urandom);
            end
            beat.err  = (beat_index == by_id[id].err_beat);
            beat.last = (beat_index == by_id[id].beats - 1);
            rd_beat <= beat;
            send = 1'b1;
            beat_index++;
            if (beat_index == by_id[id].beats) begin
              if (by_id[id].abort_mode == AbortQueued) begin
                queued_aborts.push_back('{id: id, due: cycles + QueuedAbortDelay});
              end
              id = -1;
            end
          end
        end
        rd_beat_valid <= send;
      end
    end
  end

  // RESULT WRITER SIDE
  logic [  1:0]      pipe_valid;
  logic [  1:0][7:0] pipe_col;
  logic [Z-1:0]      got_data   [NB_MAX];
  logic [Z-1:0]      got_flips  [NB_MAX];

  always @(posedge clk) begin
    if (pipe_valid[1]) begin
      got_data[pipe_col[1]]  <= col_data;
      got_flips[pipe_col[1]] <= col_flips;
    end
    pipe_valid[1] <= pipe_valid[0];
    pipe_col[1]   <= pipe_col[0];
    pipe_valid[0] <= col_rd_valid;
    pipe_col[0]   <= col_rd_col;
  end

  // Reads the listed columns, one request a cycle with random gaps.
  task automatic read_columns(input int cols[$]);
    int k;
    k = 0;
    while (k < cols.size()) begin
      @(posedge clk);
      if (!rst_n) begin
        col_rd_valid <= 1'b0;
        return;
      end
      if ($urandom_range(3) != 0) begin
        col_rd_valid <= 1'b1;
        col_rd_col   <= COL_W'(cols[k]);
        k++;
      end else begin
        col_rd_valid <= 1'b0;
      end
    end
    @(posedge clk);
    col_rd_valid <= 1'b0;
  endtask

  task automatic check_result(input job_t job, input dgn_wr_job_t result);
    int epoch;
    int exp_converged;
    int exp_iterations;
    int exp_corrected;
    int exp_weight;
    int exp_ones;
    dgn_bf_result_e exp_result;
    epoch          = reset_epoch;
    exp_converged  = tb_bf_expect(job.id, 0);
    exp_iterations = tb_bf_expect(job.id, 1);
    exp_corrected  = tb_bf_expect(job.id, 2);
    exp_weight     = tb_bf_expect(job.id, 3);
    exp_ones       = 0;
    if (job.estimate) begin
      exp_weight     = tb_bf_estimate_expect(job.id, 0);
      exp_ones       = tb_bf_estimate_expect(job.id, 1);
      exp_iterations = 0;
      exp_converged  = (exp_weight == 0);
    end
    // An abort marks every image of its estimate that has not reached the core yet, so an image
    // other than the one the abort was aimed at may also report it.
    if (job.abort_mode != AbortNone || (job.estimate_aborted && result.result == BF_ABORTED)) begin
      exp_ones = 0;
      exp_result = BF_ABORTED;
      exp_iterations = 0;
      exp_weight = 0;
    end else if (job.err_beat >= 0) begin
      exp_ones = 0;
      exp_result = BF_READ_ERR;
      exp_iterations = 0;
      exp_weight = 0;
    end else begin
      exp_result = (exp_converged != 0) ? BF_CONVERGED : BF_FAILED;
    end
    if (result.tag != TAG_W'(job.tag) || result.dst != AXI_ADDR_W'(job.tag + 1) << AddrJobShift
        || result.crc != job.crc || result.geom.size != 3'(job.s / 512 - 1)
        || result.geom.mq != 4'(job.m / 8) || result.geom.pq != 6'(job.p / 8)) begin
      fail($sformatf("job %0d: job fields not passed through (tag %0d)", job.id, result.tag));
    end
    if (result.estimate != job.estimate || int'(result.img_idx) != job.img_idx
        || result.img_last != (job.img_last || !job.estimate)) begin
      fail($sformatf(
           "job %0d: estimate %0d image %0d last %0d reported, planned %0d %0d %0d",
           job.id,
           result.estimate,
           result.img_idx,
           result.img_last,
           job.estimate,
           job.img_idx,
           job.img_last
           ));
    end
    if (int'(result.ones) != exp_ones) begin
      fail($sformatf("job %0d: %0d ones reported, expected %0d", job.id, result.ones, exp_ones));
    end
    if (job.estimate) begin
      estimate_images++;
      if (result.result == BF_FAILED) estimate_weighted++;
    end
    // Loads alternate between the two channel planes, in job order
    if (int'(result.plane) != plane_index % 2) begin
      fail($sformatf("job %0d: plane %0d reported", job.id, result.plane));
    end
    if (result.result != exp_result || int'(result.iterations) != exp_iterations
        || int'(result.synd_weight) != exp_weight) begin
      fail($sformatf(
           "job %0d: result %s iterations %0d weight %0d, model %s %0d %0d",
           job.id,
           result.result.name(),
           result.iterations,
           result.synd_weight,
           exp_result.name(),
           exp_iterations,
           exp_weight
           ));
    end
    case (result.result)
      BF_CONVERGED: converged_jobs++;
      BF_FAILED: failed_jobs++;
      default: skipped_jobs++;
    endcase
    if (int'(result.iterations) > max_iterations) max_iterations = int'(result.iterations);

    // An estimate image is done once its report is taken, with no column read
    if (result.result == BF_CONVERGED && !job.estimate) begin
      int n_info;
      int mb;
      int corrected;
      int bad_bytes;
      int cols[$];
      n_info = (job.s + job.m + 31) / 32;
      mb = int'(slot_cfg[job.slot].mb);
      cols = {};
      for (int c = 0; c < n_info; c++) cols.push_back(c);
      for (int c = KB; c < KB + mb; c++) cols.push_back(c);
      read_columns(cols);
      repeat (BF_RD_LAT + 1) @(posedge clk);
      if (epoch != reset_epoch) return;

      bad_bytes = 0;
      for (int b = 0; b < job.s + job.m; b++) begin
        logic [7:0] got;
        got = got_data[b/32][8*(b%32)+:8];
        if (int'(got) != tb_bf_out_byte(job.id, b)) bad_bytes++;
      end
      if (bad_bytes != 0) begin
        fail($sformatf("job %0d: %0d decoded bytes differ from the model", job.id, bad_bytes));
      end

      // Flips on stored bits, information and parity, punctured bits left out
      corrected = 0;
      for (int c = 0; c < n_info; c++) corrected += $countones(got_flips[c]);
      for (int c = KB; c < KB + mb; c++) begin
        for (int j = 0; j < Z; j++) begin
          if (c < KB + mb - 1 || j < Z - job.p) corrected += int'(got_flips[c][j]);
        end
      end
      if (corrected != exp_corrected) begin
        fail($sformatf("job %0d: %0d bits corrected, model %0d", job.id, corrected, exp_corrected));
      end
      for (int c = 0; c < n_info; c++) begin
        if ($isunknown(got_data[c]) || $isunknown(got_flips[c])) begin
          fail($sformatf("job %0d: unknown bits in column %0d", job.id, c));
        end
      end
      repeat (rand_range(1, 4)) @(posedge clk);
      if (epoch != reset_epoch) return;
      wr_done <= 1'b1;
      @(posedge clk);
      wr_done <= 1'b0;
    end
  endtask

  initial begin
    wr_job_ready = 1'b0;
    col_rd_valid = 1'b0;
    col_rd_col   = '0;
    wr_done      = 1'b0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        wr_job_ready <= 1'b0;
        wr_done      <= 1'b0;
      end else if (wr_job_valid && wr_job_ready) begin
        dgn_wr_job_t result;
        job_t job;
        result = wr_job;
        results_seen++;
        wr_job_ready <= 1'b0;
        if (sent.size() == 0) begin
          fail("result with no job outstanding");
        end else begin
          int epoch;
          epoch = reset_epoch;
          job   = sent.pop_front();
          check_result(job, result);
          if (epoch == reset_epoch) begin
            checked++;
            plane_index++;
          end
        end
      end else begin
        wr_job_ready <= ($urandom_range(3) != 0);
      end
    end
  end

  // LOADER LOOKAHEAD
  // A failed decode or an estimate image frees its plane as its report is taken, with no write.
  // With a sector waiting, rd_soon_o must be high for LookaheadMin cycles before that report,
  // or since the cycle after the sector began to wait, so that no min-sum read burst issued in
  // that time stands in front of the sector's first beats. The lookahead of the last pass is
  // registered, hence the one cycle.
  int soon_run;
  int cmd_wait;
  int lookahead_checks;
  int lookahead_least;
  logic report_seen_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      soon_run      <= 0;
      cmd_wait      <= 0;
      report_seen_q <= 1'b0;
    end else begin
      soon_run      <= rd_soon ? soon_run + 1 : 0;
      cmd_wait      <= (cmd_valid && !cmd_ready) ? cmd_wait + 1 : 0;
      report_seen_q <= wr_job_valid;
      if (wr_job_valid && !report_seen_q && cmd_valid
          && (wr_job.result == BF_FAILED || (wr_job.estimate && wr_job.result == BF_CONVERGED))) begin
        int need;
        need = (cmd_wait - 1 < LookaheadMin) ? cmd_wait - 1 : LookaheadMin;
        lookahead_checks++;
        if (cmd_wait >= LookaheadMin && (lookahead_least < 0 || soon_run < lookahead_least))
          lookahead_least = soon_run;
        if (soon_run < need) begin
          fail($sformatf("tag %0d: rd_soon_o high %0d cycles before a report that frees its plane, %0d needed",
                         wr_job.tag, soon_run, need));
        end
      end
    end
  end

  // MAIN

  always @(posedge clk) cycles <= cycles + 1;

  initial begin
    int random_jobs;
    int total;
    int base;
    errors            = 0;
    results_seen      = 0;
    reset_epoch       = 0;
    plane_index       = 0;
    next_id           = 0;
    checked           = 0;
    converged_jobs    = 0;
    failed_jobs       = 0;
    skipped_jobs      = 0;
    estimate_images   = 0;
    estimate_weighted = 0;
    max_iterations    = 0;
    lookahead_checks  = 0;
    lookahead_least   = -1;
    cycles            = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom);
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("gap=%d", gap_max)) gap_max = 3;
    if (!$value$plusargs("random=%d", random_jobs)) random_jobs = 0;
    void'($urandom(seed));

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    load_default_codes();

    if (test_name == "reset") begin
      // Reset in the middle of traffic, then a fresh set of jobs must pass
      for (int k = 0; k < 6; k++) add_random_job(1000);
      add_estimate(1, 2048, 16, 64, 3, 5000);
      repeat (rand_range(100, 1500)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      reset_epoch++;
      plane_index = 0;
      plan.delete();
      sent.delete();
      feed_ids.delete();
      queued_aborts.delete();
      repeat (3) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      load_default_codes();
      plan_special();
    end
    if (test_name == "rates" || test_name == "all") plan_rates();
    if (test_name == "sizes" || test_name == "all") plan_sizes();
    if (test_name == "heavy" || test_name == "all") plan_heavy();
    if (test_name == "special" || test_name == "all") plan_special();
    if (test_name == "estimate" || test_name == "all") plan_estimates();
    for (int k = 0; k < random_jobs; k++) add_random_job((rand_range(0, 1) != 0) ? 500 : 1000);
    base  = checked;
    total = plan.size();
    if (total == 0) fail($sformatf("test %s plans no job", test_name));

    while (checked - base < total && cycles < TimeoutCycles) @(posedge clk);
    if (checked - base < total)
      fail($sformatf("time-out: %0d of %0d jobs checked", checked, total));
    $display(
        "tb_bf_decoder %s seed %0d: %0d jobs (%0d converged, %0d failed, %0d skipped), %0d estimate images (%0d with weight), max %0d iterations, %0d cycles, %0d errors",
        test_name, seed, checked, converged_jobs, failed_jobs, skipped_jobs, estimate_images,
        estimate_weighted, max_iterations, cycles, errors);
    $display("tb_bf_decoder: lookahead checked at %0d reports that free their plane, least lead %0d cycles",
             lookahead_checks, lookahead_least);
    if (test_name == "all" && lookahead_checks == 0) fail("no report freed its plane with a sector waiting");
    if (errors != 0) $fatal(1, "FAIL tb_bf_decoder");
    $display("PASS tb_bf_decoder");
    $finish;
  end

endmodule
