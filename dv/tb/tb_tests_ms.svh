// MIN-SUM STAGES AND ESCALATION
// Noise levels in thousandths of the cell distance to threshold 0, for full sectors of the
// default codes with the flash controller's LLR tables
localparam int SIGMA_BF = 340;  // bit flipping corrects nearly every sector
localparam int SIGMA_HARD = 400;  // bit flipping fails, hard min-sum corrects most
localparam int SIGMA_SOFT = 450;  // only soft min-sum corrects most
localparam int SIGMA_FAIL = 560;  // every stage fails
localparam longint unsigned PREDICT_ADDR = 64'h00_0F00_0000;  // model only, never in the ring

// The completion follows the stage's response through the job engine and the completion
// writer. The interface gives no figure for that path, so the release checks allow this much.
localparam int CPL_PATH_CYCLES = 64;

// Caps and offset that later fetches capture, in the block and the model. Entries already
// submitted are fetched first, so that they keep the values the model gave them.
task automatic ms_config(int cap, int offset);
  reg_poll(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), 5000, "entries fetched before a cap or offset write");
  reg_write(REG_MS_ITER_CAP, 32'(cap));
  reg_write(REG_MS_OFFSET, 32'(offset));
  dgn_dpi_tlm_set_ms_cap(cap);
  dgn_dpi_tlm_set_ms_offset(offset);
endtask

// Expected outcome of an entry before it is submitted
function automatic int predict(sqe_t e, output int stage, output int iterations);
  sqe_pack(e);
  dgn_dpi_tlm_mem_write(PREDICT_ADDR, sqe_buf, 64);
  return dgn_dpi_tlm_predict(PREDICT_ADDR, stage, iterations);
endfunction

// Sectors are drawn again until the model expects the wanted stage and status, with
// ITERATIONS within [min_iter, max_iter]
function automatic sqe_t draw_job(int slot, int size, int mq, int pq, int first, int last,
                                  int nimg, int sigma, int want_stage, int want_status,
                                  int min_iter = 0, int max_iter = 255, int tries = 24);
  sqe_t e;
  int stage;
  int iterations;
  int status;
  for (int n = 0; n < tries; n++) begin
    e = make_stages(slot, size, mq, pq, first, last, nimg, sigma);
    status = predict(e, stage, iterations);
    if (stage == want_stage && status == want_status && iterations >= min_iter &&
        iterations <= max_iter)
      return e;
  end
  fail($sformatf("no sector of slot %0d at noise %0d ends at stage %0d with status %0d in %0d draws",
                 slot, sigma, want_stage, want_status, tries));
  return e;
endfunction

// Release bound of a failing min-sum stage, from its last image beat to its completion write
function automatic int ms_release_bound(int slot, int size, int mq, int cap);
  int n_info = (512 * (size + 1) + 8 * mq + 31) / 32;
  int mb = dgn_dpi_code_get_cfg(slot) & 32'h1F;
  int edges = 4 * n_info + 3 + 2 * (mb - 1);
  return cap * 2 * (edges + 16 * mb) + 256 + 2 * (n_info + mb) + 16 + CPL_PATH_CYCLES;
endfunction

// Read bursts of one image, from its 512-byte windows
function automatic int image_bursts(longint unsigned addr, int len);
  longint unsigned last = addr + 64'(len) - 1;
  int windows = int'((last >> 9) - (addr >> 9)) + 1;
  int beats = int'((last >> 5) - (addr >> 5)) + 1;
  return beats > 16 * windows ? windows + (beats - 1) / 16 : windows;
endfunction

// Address of image k as the list in buffer memory gives it
function automatic longint unsigned list_entry(longint unsigned imglist, int k);
  logic [63:0] entry;
  for (int b = 0; b < 8; b++) entry[8*b+:8] = u_mem.read_byte(imglist + 64'(8 * (k - 1) + b));
  return entry;
endfunction

// Error response on 32 bytes, in the memory and the model
function automatic void data_error(longint unsigned lo, bit write, logic [1:0] resp);
  u_mem.add_error(lo, lo + 32, write, resp);
  dgn_dpi_tlm_error_range(lo, lo + 32, int'(write));
endfunction

// HARD MIN-SUM
task automatic test_ms_hard();
  int jobs = 3;
  void'($value$plusargs("JOBS=%d", jobs));
  standard_setup();
  memory_profile(60, 80, 80);
  for (int slot = 0; slot < 3; slot++) begin
    submit(make_stages(slot, 7, 8, 0, 1, 1, 1, 0, IMG_CLEAN));
    for (int n = 0; n < jobs; n++)
      submit(make_stages(slot, 7, 8, 0, 1, 1, 1, $urandom_range(SIGMA_BF, SIGMA_HARD + 20)));
    submit(make_stages(slot, $urandom_range(7), $urandom_range(8), $urandom_range(32), 1, 1,
                       $urandom_range(1, 5), $urandom_range(SIGMA_BF, SIGMA_HARD)));
  end
  wait_all();

  // failing sectors report the cap and the final syndrome weight
  ms_config(8, 2);
  for (int slot = 0; slot < 3; slot++)
    submit(draw_job(slot, 7, 8, 0, 1, 1, 1, SIGMA_SOFT + 30, 1, int'(ST_UNCORRECTABLE)));
  wait_all();

  // offset and cap as captured at fetch, with the registers rewritten while jobs run
  ms_config(12, 0);
  for (int n = 0; n < 3; n++) submit(make_stages(n, 7, 8, 0, 1, 1, 1, SIGMA_HARD));
  ms_config(20, 4);
  for (int n = 0; n < 3; n++) submit(make_stages(n, 7, 8, 0, 1, 1, 1, SIGMA_HARD));
  wait_all();
  ms_config(MS_ITER_CAP_RESET, MS_OFFSET_RESET);
  finish_checks();
  if (stage_count[1] < 9) fail($sformatf("only %0d decodes ended in hard min-sum", stage_count[1]));
endtask

// SOFT MIN-SUM
task automatic test_ms_soft();
  sqe_t e;
  int placed;
  standard_setup();
  memory_profile(60, 80, 80);
  for (int slot = 0; slot < 3; slot++) begin
    for (int nimg = 2; nimg <= 5; nimg++)
      submit(make_stages(slot, 7, 8, 0, 2, 2, nimg, $urandom_range(SIGMA_HARD, SIGMA_SOFT)));
    submit(make_stages(slot, $urandom_range(7), $urandom_range(8), $urandom_range(32), 2, 2,
                       $urandom_range(2, 5), $urandom_range(SIGMA_HARD, SIGMA_SOFT)));
  end

  // any LLR table decodes bit-exact, however poor
  for (int n = 0; n < 2; n++) begin
    e = make_stages($urandom_range(2), 7, 8, 0, 2, 2, 5, SIGMA_BF);
    e.llr = $urandom;
    submit(e);
  end
  e = make_stages(1, 7, 8, 0, 2, 2, 3, 0, IMG_CLEAN);
  submit(e);
  wait_all();

  // Image-list checks. Each one completes as BAD_DESC without a write to the destination.
  placed = status_count[ST_BAD_DESC];
  e = make_stages(1, 3, 2, 0, 2, 2, 3, SIGMA_HARD);
  u_flash.list_patch(e.imglist, 2, e.img0 + 64'd8);
  submit(e);
  e = make_stages(1, 3, 2, 0, 2, 2, 4, SIGMA_HARD);
  u_flash.list_patch(e.imglist, 3, e.img0 | 64'h100_0000_0000);
  submit(e);
  e = make_stages(2, 3, 2, 0, 2, 2, 5, SIGMA_HARD);
  u_flash.list_patch(e.imglist, 4, e.dst - 64'd32 * 10);
  submit(e);
  e = make_stages(0, 7, 8, 0, 2, 2, 2, SIGMA_HARD);
  u_flash.list_patch(e.imglist, 1, e.dst + 64'd4096);
  submit(e);
  // the list is read only by the soft stage, so a bad list behind a stage that converges is
  // never seen
  e = make_stages(1, 3, 2, 0, 0, 2, 3, 0, IMG_CLEAN);
  u_flash.list_patch(e.imglist, 1, e.img0 + 64'd8);
  submit(e);
  wait_all();
  if (status_count[ST_BAD_DESC] - placed != 4)
    fail($sformatf("%0d of the four bad image lists completed as BAD_DESC",
                   status_count[ST_BAD_DESC] - placed));

  // failing soft sectors, and other offsets
  ms_config(6, 4);
  submit(draw_job(1, 7, 8, 0, 2, 2, 5, SIGMA_FAIL, 2, int'(ST_UNCORRECTABLE)));
  ms_config(20, 1);
  for (int n = 0; n < 3; n++)
    submit(make_stages(n, 7, 8, 0, 2, 2, $urandom_range(2, 5), SIGMA_SOFT));
  wait_all();
  ms_config(MS_ITER_CAP_RESET, MS_OFFSET_RESET);

  // error responses on the min-sum reads and writes end the job at the stage that met them
  e = draw_job(1, 7, 8, 0, 1, 1, 1, SIGMA_HARD, 1, int'(ST_OK));
  data_error(e.dst + 64'd1024, 1'b1, AXI_RESP_SLVERR);
  submit(e);
  e = make_stages(2, 7, 8, 0, 2, 2, 4, SIGMA_SOFT);
  data_error(list_entry(e.imglist, 3) + 64'd2048, 1'b0, AXI_RESP_DECERR);
  submit(e);
  e = draw_job(0, 7, 8, 0, 0, 2, 3, SIGMA_SOFT, 2, int'(ST_OK));
  data_error(e.imglist, 1'b0, AXI_RESP_SLVERR);
  submit(e);
  e = draw_job(1, 7, 8, 0, 1, 2, 5, SIGMA_SOFT, 2, int'(ST_OK));
  data_error(list_entry(e.imglist, 4), 1'b0, AXI_RESP_SLVERR);
  submit(e);
  // an image that no stage reads
  e = draw_job(1, 7, 8, 0, 0, 2, 3, SIGMA_HARD, 1, int'(ST_OK));
  data_error(list_entry(e.imglist, 2), 1'b0, AXI_RESP_SLVERR);
  submit(e);
  wait_all();
  u_mem.clear_errors();
  dgn_dpi_tlm_error_clear();
  if (status_count[ST_READ_ERROR] != 3 || status_count[ST_WRITE_ERROR] != 1)
    fail($sformatf("%0d READ_ERROR and %0d WRITE_ERROR completions, expected 3 and 1",
                   status_count[ST_READ_ERROR], status_count[ST_WRITE_ERROR]));
  finish_checks();
  if (stage_count[2] < 15) fail($sformatf("only %0d decodes ended in soft min-sum", stage_count[2]));
endtask

// ESCALATION
task automatic test_escalate();
  sqe_t e;
  standard_setup();
  memory_profile(60, 80, 80);

  // one sector through all three stages, alone
  submit(draw_job(1, 7, 8, 0, 0, 2, 5, SIGMA_SOFT, 2, int'(ST_OK)));
  wait_all();
  if (stage_count[2] != 1) fail("the sector drawn for three stages did not end in soft min-sum");

  // jobs stopping at each stage, at every rate
  for (int slot = 0; slot < 3; slot++) begin
    submit(draw_job(slot, 7, 8, 0, 0, 2, 3, SIGMA_BF, 0, int'(ST_OK)));
    submit(draw_job(slot, 7, 8, 0, 0, 2, 3, SIGMA_HARD, 1, int'(ST_OK)));
    submit(draw_job(slot, 7, 8, 0, 0, 2, 4, SIGMA_SOFT, 2, int'(ST_OK)));
    submit(draw_job(slot, 7, 8, 0, 1, 2, 3, SIGMA_SOFT - 10, 2, int'(ST_OK)));
  end

  // LAST limits escalation
  ms_config(10, 2);
  submit(draw_job(1, 7, 8, 0, 0, 0, 3, SIGMA_HARD, 0, int'(ST_UNCORRECTABLE)));
  submit(draw_job(1, 7, 8, 0, 0, 1, 3, SIGMA_SOFT + 20, 1, int'(ST_UNCORRECTABLE)));
  submit(draw_job(2, 7, 8, 0, 1, 1, 5, SIGMA_SOFT + 20, 1, int'(ST_UNCORRECTABLE)));
  submit(draw_job(0, 7, 8, 0, 0, 2, 2, SIGMA_FAIL, 2, int'(ST_UNCORRECTABLE)));

  // a CRC mismatch ends the job at the stage that converged
  e = draw_job(1, 7, 8, 0, 0, 2, 3, SIGMA_BF, 0, int'(ST_OK));
  e.crc = ~e.crc;
  submit(e);
  e = draw_job(2, 7, 8, 0, 0, 2, 3, SIGMA_HARD, 1, int'(ST_OK));
  e.crc = e.crc ^ 32'h1;
  submit(e);
  e = draw_job(0, 7, 8, 0, 1, 2, 5, SIGMA_SOFT, 2, int'(ST_OK));
  e.crc = e.crc ^ 32'h8000_0000;
  submit(e);
  finish_checks();
  if (status_count[ST_CRC_MISMATCH] != 3)
    fail($sformatf("%0d CRC mismatches, expected 3", status_count[ST_CRC_MISMATCH]));
  ms_config(MS_ITER_CAP_RESET, MS_OFFSET_RESET);
endtask

// COLUMN SHARED ACROSS A LAYER BOUNDARY
// Columns c with c mod 4 = k sit in the last row of group k and in the first row of group
// k + 1, so every layer starts on columns that the row just before it wrote, and the lowest of
// them (column k) is the first circulant of that row. The other groups spread evenly, which
// keeps every row at 64 circulants or fewer.
task automatic slot_program_shared(int slot, int mb, int m);
  int rows = mb / 4;
  int x = $urandom_range(255);
  dgn_dpi_code_reset(slot);
  reg_write(REG_SLOT_CFG0 + 16'(4 * slot), 32'(mb | m << 8 | x << 16));
  dgn_dpi_code_cfg(slot, mb, m, x);
  for (int c = 0; c < KB; c++) begin
    for (int g = 0; g < 4; g++) begin
      int row;
      int shift = $urandom_range(255);
      if (g == c % 4) row = rows - 1;
      else if (g == (c + 1) % 4) row = 0;
      else row = (c / 4 + g) % rows;
      reg_write(REG_CT_WINDOW + 16'(CT_SLOT_STRIDE * slot) + 16'(4 * (4 * c + g)),
                32'(row << 8 | shift));
      dgn_dpi_code_circ(slot, c, g, row, shift);
    end
  end
endtask

task automatic test_ms_layer_share();
  int mb = 12 + 4 * $urandom_range(2);
  standard_setup();
  memory_profile(40, 90, 90);
  slot_program_shared(3, mb, 5);
  if (dgn_dpi_code_check(3) != 0)
    fail($sformatf("the shared-column matrix of MB %0d is rejected by the model", mb));
  slot_enable(3);
  $display("tb: slot 3 holds the shared-column matrix with MB %0d", mb);
  for (int c = 0; c < 8; c++)
    reg_expect(REG_CT_WINDOW + 16'h3000 + 16'(16 * c + 4 * (c % 4)), 32'h7FF,
               32'(dgn_dpi_code_get_circ(3, c, c % 4)), "shared-column window read back");

  submit(make_stages(3, 7, 8, 0, 1, 1, 1, 0, IMG_CLEAN));
  for (int n = 0; n < 3; n++) submit(make_stages(3, 7, 8, 0, 1, 1, 1, SIGMA_HARD - 20 * n));
  for (int n = 0; n < 3; n++) submit(make_stages(3, 7, 8, 0, 2, 2, 2 + n, SIGMA_SOFT - 20 * n));
  submit(make_stages(3, $urandom_range(7), $urandom_range(8), $urandom_range(32), 0, 2, 4,
                     SIGMA_HARD));
  submit(make_encode(3, 7, 8, 0));
  finish_checks();
  if (stage_count[1] + stage_count[2] < 4)
    fail($sformatf("only %0d decodes on the shared-column matrix ended in min-sum",
                   stage_count[1] + stage_count[2]));
endtask

// ERASED SECTOR THROUGH ALL STAGES
// Each one runs alone so that the release of its last stage can be timed from the last beat of
// its images to its completion write.
int erased_through = 0;

task automatic ms_erased_alone(int slot, int size, int mq, int pq, int first, int last, int nimg,
                               int cap);
  sqe_t e;
  longint unsigned busy;
  int bound;
  wait_tags_free();
  e = make_stages(slot, size, mq, pq, first, last, nimg, SIGMA_SOFT, IMG_ERASED);
  submit(e);
  wait_all();
  if (!cpl_status.exists(e.cid) || cpl_status[e.cid] != int'(ST_UNCORRECTABLE) ||
      cpl_stage[e.cid] != last)
    return;  // the model disagreed and said so already, or the erased sector decoded
  if (first == 0 && last == 2) erased_through++;
  busy = axi_event_cycle[EV_AW][WR_CPL] - axi_event_cycle[EV_RLAST][RD_MS];
  bound = ms_release_bound(slot, size, mq, cap);
  $display("tb: erased sector on slot %0d, stages %0d to %0d, %0d images, cap %0d: %0d cycles from the last image beat to the completion, bound %0d",
           slot, first, last, nimg, cap, busy, bound);
  if (last > 0 && busy > longint'(bound))
    fail($sformatf("erased sector on slot %0d with cap %0d released after %0d cycles, bound %0d",
                   slot, cap, busy, bound));
endtask

task automatic test_ms_erased();
  standard_setup();
  memory_profile(40, 90, 90);
  for (int slot = 0; slot < 3; slot++) begin
    ms_erased_alone(slot, 7, 8, 0, 0, 2, 5, MS_ITER_CAP_RESET);
    ms_erased_alone(slot, $urandom_range(7), $urandom_range(8), $urandom_range(32), 0, 2,
                    $urandom_range(2, 5), MS_ITER_CAP_RESET);
  end
  ms_erased_alone(1, 7, 8, 0, 1, 1, 1, MS_ITER_CAP_RESET);
  ms_erased_alone(2, 0, 0, 32, 2, 2, 3, MS_ITER_CAP_RESET);

  // the cap at both ends of its range
  ms_config(63, 2);
  ms_erased_alone(1, 7, 8, 0, 1, 1, 1, 63);
  ms_config(1, 2);
  ms_erased_alone(0, 7, 8, 0, 1, 2, 4, 1);
  ms_config(MS_ITER_CAP_RESET, MS_OFFSET_RESET);

  // erased sectors among ordinary ones
  memory_profile(80, 70, 80);
  for (int n = 0; n < 6; n++) begin
    if (n % 3 == 0) submit(make_stages(n % 3, 7, 8, 0, 0, 2, 3, SIGMA_SOFT, IMG_ERASED));
    else submit(make_stages($urandom_range(2), 7, 8, 0, 0, 2, 3, SIGMA_HARD));
  end
  finish_checks();
  if (erased_through < 6)
    fail($sformatf("only %0d erased sectors failed all three stages", erased_through));
endtask

// ABORT
// A job is timed alone with fixed memory timing, then run again with its abort placed at a
// sweep of cycles: every cycle around the start of its result write, where the decoder
// converges, and a coarser step before and after. Found aborts must come first, and every
// abort before the last data write must be found.
task automatic abort_sweep(sqe_t e, int rd_client, int wr_client, int fine, int coarse,
                           int after, string what);
  sqe_t again = e;
  logic [31:0] status;
  longint unsigned t0;
  int t_input = -1;
  int t_write_first = -1;
  int t_write_last = -1;
  int t_done;
  int unsigned ev_rd = axi_events[EV_RLAST][rd_client];
  int unsigned ev_aw = axi_events[EV_AW][wr_client];
  int unsigned ev_w = axi_events[EV_WLAST][wr_client];
  bit late_seen = 1'b0;
  int found = 0;
  int runs = 0;
  wait_tags_free();
  t0 = cycle;
  submit(e);
  fork
    wait_all();
    while (dgn_dpi_tlm_outstanding() != 0) begin
      @(posedge clk_i);
      if (axi_events[EV_RLAST][rd_client] != ev_rd && t_write_first < 0) t_input = int'(cycle - t0);
      ev_rd = axi_events[EV_RLAST][rd_client];
      if (axi_events[EV_AW][wr_client] != ev_aw && t_write_first < 0)
        t_write_first = int'(cycle - t0);
      if (axi_events[EV_WLAST][wr_client] != ev_w) t_write_last = int'(cycle - t0);
      ev_w = axi_events[EV_WLAST][wr_client];
    end
  join
  t_done = int'(last_cpl_cycle - t0);
  $display("tb: %s: input done %0d, first write %0d, last write %0d, completion %0d cycles after submission",
           what, t_input, t_write_first, t_write_last, t_done);
  if (t_input < 0 || t_write_first < 0 || t_write_last < 0) begin
    fail($sformatf("%s: the timed job showed no input or no result write", what));
    return;
  end
  wait_tags_free();
  for (int d = t_input - 8; d <= t_done + 8; ) begin
    again.cid = new_cid();
    t0 = cycle;
    void'(queue_entry(again));
    dgn_dpi_tlm_abort(again.cid, 0);
    fork
      ring_doorbell();
      begin
        while (cycle < t0 + longint'(d)) @(posedge clk_i);
        abort_write(again.cid);
      end
    join
    abort_wait_decided(status);
    wait_all();
    wait_tags_free();
    abort_check(again.cid, status, d <= t_write_last - 4,
                $sformatf("%s: abort %0d cycles after submission", what, d));
    if (status[ABORT_FOUND_BIT]) begin
      found++;
      if (late_seen)
        fail($sformatf("%s: abort %0d cycles after submission found the job after an earlier abort was late",
                       what, d));
    end else begin
      late_seen = 1'b1;
    end
    runs++;
    if (d >= t_write_first - fine && d < t_write_first + 8) d++;
    else if (d < t_write_first - fine) d = d + coarse > t_write_first - fine ? t_write_first - fine : d + coarse;
    else d += after;
  end
  $display("tb: %s: %0d of %0d aborts found the job", what, found, runs);
endtask

// Abort one job when the AXI traffic shows the wanted phase, and insist that it is found
task automatic ms_abort_at(sqe_t e, axi_event_e kind, int client, int unsigned count, int delay,
                           string what);
  logic [31:0] status;
  wait_tags_free();
  submit(e);
  wait_axi(kind, client, count, 200000);
  repeat (delay) @(posedge clk_i);
  dgn_dpi_tlm_abort(e.cid, 1);
  abort_write(e.cid);
  abort_wait_decided(status);
  wait_all();
  abort_check(e.cid, status, 1'b1, what);
endtask

task automatic test_ms_abort();
  sqe_t e;
  int fine = 48;
  int coarse = 199;
  int after = 16;
  int bursts;
  void'($value$plusargs("FINE=%d", fine));
  void'($value$plusargs("COARSE=%d", coarse));
  void'($value$plusargs("AFTER=%d", after));
  standard_setup();
  memory_profile(40, 100, 100);

  // convergence on bit flipping in a job that may escalate, and on hard min-sum
  abort_sweep(draw_job(1, 7, 8, 0, 0, 2, 3, SIGMA_BF, 0, int'(ST_OK), 2), RD_LOAD, WR_FAST, 96,
              4, 4, "bit flipping");
  abort_sweep(draw_job(1, 7, 8, 0, 1, 1, 1, SIGMA_HARD, 1, int'(ST_OK), 3, 10), RD_MS, WR_MS,
              fine, coarse, after, "hard min-sum");

  // each phase of a min-sum stage
  memory_profile(80, 80, 80);
  e = make_stages(2, 7, 8, 0, 2, 2, 4, SIGMA_SOFT);
  ms_abort_at(e, EV_AR, RD_MS, 1, 2, "abort while the image list is read");
  e = make_stages(2, 7, 8, 0, 2, 2, 4, SIGMA_SOFT);
  ms_abort_at(e, EV_AR, RD_MS, 4, 6, "abort while the images are read");
  e = make_stages(0, 7, 8, 0, 1, 1, 1, SIGMA_HARD);
  ms_abort_at(e, EV_RLAST, RD_MS, image_bursts(e.img0, dgn_dpi_image_bytes(0, 4096, 64, 0)), 40,
              "abort while decoding");
  e = draw_job(1, 7, 8, 0, 1, 1, 1, SIGMA_HARD, 1, int'(ST_OK));
  ms_abort_at(e, EV_AW, WR_MS, 1, 0, "abort while the result is written");
  e = draw_job(1, 7, 8, 0, 1, 1, 1, SIGMA_HARD, 1, int'(ST_OK));
  bursts = image_bursts(e.img0, dgn_dpi_image_bytes(1, 4096, 64, 0));
  ms_abort_at(e, EV_AR, RD_MS, bursts + 1, 1, "abort during the count pass");

  // between stages: bit flipping has failed and hard min-sum starts
  ms_config(8, 2);
  e = draw_job(1, 7, 8, 0, 0, 1, 1, SIGMA_SOFT, 1, int'(ST_UNCORRECTABLE));
  ms_abort_at(e, EV_AR, RD_MS, 1, 0, "abort as the second stage starts");
  e = draw_job(0, 7, 8, 0, 1, 2, 3, SIGMA_SOFT, 2, int'(ST_OK));
  ms_abort_at(e, EV_AR, RD_MS, image_bursts(e.img0, dgn_dpi_image_bytes(0, 4096, 64, 0)) + 1, 0,
              "abort as the soft stage starts");
  ms_config(MS_ITER_CAP_RESET, MS_OFFSET_RESET);

  // one CID on a min-sum job and a fast-path job
  begin
    logic [31:0] status;
    int cid = new_cid();
    wait_tags_free();
    e = make_stages(1, 7, 8, 0, 1, 1, 1, SIGMA_HARD);
    e.cid = cid;
    void'(queue_entry(e));
    e = make_decode(1, 7, 8, 0, BER_1E3);
    e.cid = cid;
    void'(queue_entry(e));
    ring_doorbell();
    reg_poll(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), 2000, "entries with one CID fetched");
    dgn_dpi_tlm_abort(cid, 0);
    abort_write(cid);
    abort_wait_decided(status);
    wait_all();
    if (!status[ABORT_FOUND_BIT] && !status[ABORT_LATE_BIT])
      fail($sformatf("abort of two busy jobs with one CID: status %h", status));
  end
  finish_checks();
endtask

// SLOT REWRITTEN WHILE MIN-SUM DECODES
task automatic test_ms_slot();
  int done_before;
  logic [31:0] use1;
  standard_setup();
  memory_profile(60, 80, 80);

  // failing sectors hold the min-sum engine on slot 1 through the whole rewrite
  for (int n = 0; n < 2; n++)
    submit(draw_job(1, 7, 8, 0, 1, 1, 1, SIGMA_SOFT + 30, 1, int'(ST_UNCORRECTABLE)));
  submit(make_stages(1, 7, 8, 0, 1, 1, 1, SIGMA_HARD));
  wait_axi(EV_AR, RD_MS, 1);
  done_before = completed;
  slot_program(3, 16, 9, 201, 32'hA5, -1);
  if (dgn_dpi_code_check(3) != 0) fail("the rewritten slot 3 matrix is not valid in the model");
  slot_enable(3);
  reg_read(REG_SLOT_STATUS0 + 16'h4, use1);
  if (use1[14:8] == 0 || completed - done_before >= 3)
    fail($sformatf("slot 1 min-sum jobs finished before the rewrite and enable of slot 3 did: use %0d",
                   use1[14:8]));

  // the rewritten slot decodes on every stage
  submit(make_stages(3, 7, 8, 0, 1, 1, 1, SIGMA_HARD));
  submit(make_stages(3, 7, 8, 0, 0, 2, 3, SIGMA_SOFT));
  submit(make_stages(3, $urandom_range(7), $urandom_range(8), $urandom_range(32), 2, 2, 5,
                     SIGMA_SOFT));
  submit(make_stages(1, 7, 8, 0, 2, 2, 2, SIGMA_HARD));
  wait_all();

  // a slot disabled while its job escalates keeps its matrix for every stage
  begin
    sqe_t e = draw_job(2, 7, 8, 0, 0, 2, 3, SIGMA_SOFT, 2, int'(ST_OK));
    logic [31:0] old_word;
    submit(e);
    reg_poll(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), 2000, "entry fetched");
    slot_disable(2);
    wait_axi(EV_AR, RD_MS, 1);
    reg_read(REG_CT_WINDOW + 16'h2000 + 16'd84, old_word);
    reg_write(REG_CT_WINDOW + 16'h2000 + 16'd84, old_word ^ 32'h1, 1);
    wait_all();
    reg_expect(REG_CT_WINDOW + 16'h2000 + 16'd84, '1, old_word, "window of a disabled slot in use");
    slot_enable(2);
  end
  finish_checks();
endtask

// MAXIMUM SHORTENING WITH PUNCTURING
task automatic test_ms_short();
  standard_setup();
  memory_profile(40, 80, 80);
  for (int slot = 0; slot < 3; slot++) begin
    submit(make_stages(slot, 0, 0, 32, 1, 1, 1, 0, IMG_CLEAN));
    for (int n = 0; n < 3; n++)
      submit(make_stages(slot, 0, 0, 32, 1, 1, 1, $urandom_range(SIGMA_SOFT, SIGMA_FAIL + 100)));
    submit(make_stages(slot, 0, 0, 32, 2, 2, $urandom_range(2, 5),
                       $urandom_range(SIGMA_SOFT, SIGMA_FAIL + 100)));
    submit(make_stages(slot, 0, 0, 32, 0, 2, 5, $urandom_range(SIGMA_SOFT, SIGMA_FAIL)));
    submit(make_stages(slot, 0, 0, 32, 1, 1, 1, 0, IMG_ERASED));
    submit(make_encode(slot, 0, 0, 32));
  end
  finish_checks();
  if (stage_count[1] < 6) fail($sformatf("only %0d short sectors ended in hard min-sum", stage_count[1]));
endtask

// RESET WITH MIN-SUM JOBS RUNNING
task automatic test_ms_reset();
  logic [31:0] rdata_first;
  bit err;
  standard_setup();
  memory_profile(60, 80, 80);

  // Mid-traffic, with the memory reset together with the block as the interface requires.
  // An access comes in the first cycle after the reset.
  for (int n = 0; n < 8; n++)
    submit(make_stages($urandom_range(2), 7, 8, 0, n % 3, 2, 3, SIGMA_HARD + 10 * n));
  wait_axi(EV_AW, WR_MS, 1, 400000);
  repeat ($urandom_range(200)) @(posedge clk_i);
  consumer_pause = 1'b1;
  u_mem.check_writes = 1'b0;
  dgn_dpi_tlm_drop_unfinished();
  submitted = completed;
  dgn_dpi_tlm_stats_clear();
  u_mem.clear_error_log();
  rst_ni <= 1'b0;
  repeat (5) @(posedge clk_i);
  rst_ni <= 1'b1;
  apb_access(1'b1, REG_MS_OFFSET, 32'd5, 4'hF, rdata_first, err, 1'b1);
  if (err) fail("MS_OFFSET write in the first cycle after the reset failed");
  reg_expect(REG_MS_OFFSET, '1, 32'd5, "MS_OFFSET written in the first cycle after the reset");
  reg_write(REG_MS_OFFSET, 32'(MS_OFFSET_RESET));
  u_mem.check_writes = 1'b1;
  cq_clear();
  cq_head = 0;
  cq_phase = 1'b1;
  consumer_pause = 1'b0;
  reset_values_check("reset with min-sum jobs running");
  slots_default_setup();
  rings_setup(256, 256);
  engine_enable();
  for (int n = 0; n < 6; n++)
    submit(make_stages(n % 3, 7, 8, 0, n % 3, 2, 2 + n % 4, SIGMA_HARD + 10 * n));
  wait_all();

  // reset during a soft stage's image reads, then stop and drain, and reset the block alone
  submit(make_stages(1, 7, 8, 0, 2, 2, 5, SIGMA_SOFT));
  wait_axi(EV_AR, RD_MS, 3);
  consumer_pause = 1'b1;
  u_mem.check_writes = 1'b0;
  dgn_dpi_tlm_drop_unfinished();
  submitted = completed;
  do_reset(3);
  u_mem.check_writes = 1'b1;
  cq_clear();
  cq_head = 0;
  cq_phase = 1'b1;
  consumer_pause = 1'b0;
  slots_default_setup();
  rings_setup(256, 256);
  engine_enable();
  submit(make_stages(0, 7, 8, 0, 0, 2, 4, SIGMA_SOFT));
  engine_drain();
  wait_all();
  mem_follows_reset = 1'b0;
  mem_rst_ni <= 1'b1;
  dgn_dpi_tlm_stats_clear();
  u_mem.clear_error_log();
  rst_ni <= 1'b0;
  repeat (4) @(posedge clk_i);
  rst_ni <= 1'b1;
  apb_access(1'b0, REG_VERSION, '0, 4'h0, rdata_first, err, 1'b1);
  if (err || rdata_first != VERSION_VALUE) fail("APB read in the first cycle after reset");
  mem_follows_reset = 1'b1;
  reset_values_check("reset after a drain");
  slots_default_setup();
  rings_setup(256, 256);
  engine_enable();
  submit(make_stages(2, 7, 8, 0, 1, 2, 3, SIGMA_SOFT));
  submit(make_stages(1, 7, 8, 0, 2, 2, 2, SIGMA_HARD));
  wait_all();

  // a slot disabled while its job escalates keeps its matrix for every stage
  begin
    sqe_t e = draw_job(2, 7, 8, 0, 0, 2, 3, SIGMA_SOFT, 2, int'(ST_OK));
    logic [31:0] old_word;
    submit(e);
    reg_poll(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), 2000, "entry fetched");
    slot_disable(2);
    wait_axi(EV_AR, RD_MS, 1);
    reg_read(REG_CT_WINDOW + 16'h2000 + 16'd84, old_word);
    reg_write(REG_CT_WINDOW + 16'h2000 + 16'd84, old_word ^ 32'h1, 1);
    wait_all();
    reg_expect(REG_CT_WINDOW + 16'h2000 + 16'd84, '1, old_word, "window of a disabled slot in use");
    slot_enable(2);
  end
  finish_checks();
endtask

// RANDOM TRAFFIC WITH EVERY STAGE
// A data error range of 32 bytes inside one of the job's reads or its destination
task automatic random_data_error(sqe_t e);
  longint unsigned lo;
  int len = dgn_dpi_image_bytes(e.slot, 512 * (e.size + 1), 8 * e.mq, 8 * e.pq);
  int target = $urandom_range(3);
  bit write = 1'b0;
  if (target == 0 || e.opcode == int'(OP_ENCODE)) begin
    lo = e.img0 + 64'(32 * $urandom_range((len - 1) / 32));
  end else if (target == 1 && e.nimg > 1) begin
    logic [63:0] entry;
    int k = $urandom_range(1, e.nimg - 1);
    for (int b = 0; b < 8; b++) entry[8*b+:8] = u_mem.read_byte(e.imglist + 64'(8 * (k - 1) + b));
    lo = entry + 64'(32 * $urandom_range((len - 1) / 32));
  end else if (target == 2 && e.nimg > 1) begin
    lo = e.imglist;
  end else begin
    lo = e.dst + 64'(32 * $urandom_range((512 * (e.size + 1) + 8 * e.mq - 1) / 32));
    write = 1'b1;
  end
  u_mem.add_error(lo, lo + 32, write, $urandom_range(1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
  dgn_dpi_tlm_error_range(lo, lo + 32, int'(write));
endtask

task automatic test_ms_random();
  int jobs = 90;
  void'($value$plusargs("JOBS=%d", jobs));
  watchdog = 20000000;
  standard_setup();
  memory_profile($urandom_range(1, 120), $urandom_range(30, 100), $urandom_range(30, 100));
  u_mem.interleave = 1'b1;
  ms_config($urandom_range(4, 16), $urandom_range(4));
  for (int n = 0; n < jobs; n++) begin
    int kind = $urandom_range(11);
    int slot = $urandom_range(2);
    int size = $urandom_range(7);
    int mq = $urandom_range(8);
    int pq = $urandom_range(32);
    sqe_t e;
    if (kind < 2) begin
      e = make_encode(slot, size, mq, pq);
    end else if (kind == 2) begin
      e = make_decode(slot, size, mq, pq, $urandom_range(2 * BER_1E3), IMG_CHANNEL, $urandom_range(3));
    end else begin
      int first = $urandom_range(2);
      int last = $urandom_range(first, 2);
      int nimg = last == 2 ? $urandom_range(2, 5) : $urandom_range(1, 5);
      int noise = $urandom_range(19);
      img_kind_e image = noise == 0 ? IMG_ERASED : noise == 1 ? IMG_CLEAN : IMG_CHANNEL;
      e = make_stages(slot, size, mq, pq, first, last, nimg, $urandom_range(SIGMA_BF, SIGMA_SOFT + 40),
                      image, $urandom_range(3));
      if ($urandom_range(7) == 0) e.llr = $urandom;
    end
    if ($urandom_range(11) == 0) random_data_error(e);
    while (submitted - completed > 40) @(posedge clk_i);
    submit(e);
    if ($urandom_range(14) == 0) begin
      repeat ($urandom_range(3000)) @(posedge clk_i);
      dgn_dpi_tlm_abort(e.cid, 0);
      abort_write(e.cid, 2);
    end
    if ($urandom_range(9) == 0)
      memory_profile($urandom_range(1, 120), $urandom_range(30, 100), $urandom_range(30, 100));
    // caps and offset change only with nothing in flight, because a write in the cycle of a
    // fetch may apply to that job or not
    if (n % 30 == 29) begin
      wait_all();
      ms_config($urandom_range(4, 16), $urandom_range(6));
    end
  end
  finish_checks();
  ms_config(MS_ITER_CAP_RESET, MS_OFFSET_RESET);
endtask

// FAST-PATH THROUGHPUT WITH SOFT JOBS BESIDE IT
// The same bit-flipping sectors run alone and with soft jobs beside them. The soft jobs are
// fetched first, and in the run without them entries for a disabled slot take their place in
// the ring, so the sectors sit at the same ring and completion indices in both runs.
task automatic throughput_run(ref sqe_t fast[$], input int soft_jobs, input bit with_soft,
                              input int sigma, output longint unsigned span,
                              output longint unsigned total);
  longint unsigned start;
  longint unsigned first_load;
  longint unsigned last_cpl = 0;
  int unsigned loads;
  sqe_t e;
  engine_drain();
  wait_all();
  engine_enable();
  for (int n = 0; n < soft_jobs; n++) begin
    e = make_stages(1 + n % 2, 7, 8, 0, 2, 2, 5, sigma);
    if (!with_soft) e.slot = 3;
    void'(queue_entry(e));
  end
  ring_doorbell();
  reg_poll(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), 2000, "entries ahead of the sectors fetched");
  foreach (fast[i]) begin
    fast[i].cid = new_cid();
    void'(queue_entry(fast[i]));
  end
  loads = axi_events[EV_AR][RD_LOAD];
  start = cycle;
  ring_doorbell();
  while (axi_events[EV_AR][RD_LOAD] == loads) @(posedge clk_i);
  first_load = axi_event_cycle[EV_AR][RD_LOAD];
  while (cpl_cycle.exists(fast[fast.size() - 1].cid) == 0 || dgn_dpi_tlm_outstanding() > soft_jobs)
    @(posedge clk_i);
  // no soft job writes through the fast path, so its latest result write is a sector's
  span = axi_event_cycle[EV_WLAST][WR_FAST] - first_load;
  foreach (fast[i])
    if (cpl_cycle.exists(fast[i].cid) && cpl_cycle[fast[i].cid] > last_cpl)
      last_cpl = cpl_cycle[fast[i].cid];
  total = last_cpl - start;
  if (with_soft && dgn_dpi_tlm_outstanding() == 0)
    fail("every soft job had completed before the last bit-flipping sector");
  wait_all();
endtask

// The same with XOR jobs of xor_sources full-sector sources ahead of the sectors. Without them
// their entries carry NSRC 0 and complete at fetch. Returns the XOR jobs still running when the
// last sector completed.
task automatic xor_throughput_run(ref sqe_t fast[$], input int xor_jobs, input int xor_sources,
                                  input bit with_xor, output longint unsigned span,
                                  output longint unsigned total, output int running);
  longint unsigned start;
  longint unsigned first_load;
  longint unsigned last_cpl = 0;
  int unsigned loads;
  int xor_cids[$];
  engine_drain();
  wait_all();
  engine_enable();
  for (int n = 0; n < xor_jobs; n++)
    xor_cids.push_back(xor_queue_new(with_xor ? xor_sources : 0, 7, 8, 1'b1));
  ring_doorbell();
  reg_poll(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), 2000, "entries ahead of the sectors fetched");
  foreach (fast[i]) begin
    fast[i].cid = new_cid();
    void'(queue_entry(fast[i]));
  end
  loads = axi_events[EV_AR][RD_LOAD];
  start = cycle;
  ring_doorbell();
  while (axi_events[EV_AR][RD_LOAD] == loads) @(posedge clk_i);
  first_load = axi_event_cycle[EV_AR][RD_LOAD];
  while (cpl_cycle.exists(fast[fast.size() - 1].cid) == 0 || dgn_dpi_tlm_outstanding() > xor_jobs)
    @(posedge clk_i);
  span = axi_event_cycle[EV_WLAST][WR_FAST] - first_load;
  foreach (fast[i])
    if (cpl_cycle.exists(fast[i].cid) && cpl_cycle[fast[i].cid] > last_cpl)
      last_cpl = cpl_cycle[fast[i].cid];
  total = last_cpl - start;
  running = 0;
  foreach (xor_cids[i])
    if (!cpl_cycle.exists(xor_cids[i]) || cpl_cycle[xor_cids[i]] > last_cpl) running++;
  wait_all();
  if (with_xor) begin
    foreach (xor_cids[i]) begin
      if (cpl_status[xor_cids[i]] != int'(ST_OK))
        fail($sformatf("XOR job CID %0d beside the sectors completed with status %0d", xor_cids[i],
                       cpl_status[xor_cids[i]]));
      xor_load_verify(xor_cids[i]);
    end
  end
endtask

task automatic test_throughput_soft();
  int jobs = 128;
  int soft_jobs = 8;
  sqe_t fast[$];
  sqe_t fast_exact[$];
  longint unsigned span[2];
  longint unsigned total[2];
  real gbps[2];
  int ms_writes;
  int sigma = SIGMA_SOFT;
  int xor_jobs = 4;
  int xor_sources = 8;
  int xor_running;
  void'($value$plusargs("JOBS=%d", jobs));
  void'($value$plusargs("XOR_JOBS=%d", xor_jobs));
  void'($value$plusargs("SOFT=%d", soft_jobs));
  void'($value$plusargs("SOFT_SIGMA=%d", sigma));
  standard_setup();
  for (int n = 0; n < jobs && n < sq_entries - soft_jobs - 1; n++)
    fast.push_back(make_decode(1, 7, 8, 0, BER_1E3));

  // The equal-cycles runs take only as many sectors as the job engine fetches at once in both.
  // The soft jobs hold tags, so with more sectors the run without them would fetch further ahead
  // at the doorbell and its first loads would wait behind those ring reads.
  for (int n = 0; n < fast.size() && n < 64 - soft_jobs; n++) fast_exact.push_back(fast[n]);

  // The same memory timing in both runs: fixed latency, no random ready or valid, bursts served
  // in order, and AWREADY independent of the address.
  memory_profile(80, 100, 100);
  u_mem.in_order = 1'b1;
  u_mem.aw_wait_percent = 0;
  throughput_run(fast_exact, soft_jobs, 1'b0, sigma, span[0], total[0]);
  ms_writes = axi_events[EV_WLAST][WR_MS];
  throughput_run(fast_exact, soft_jobs, 1'b1, sigma, span[1], total[1]);
  if (axi_events[EV_WLAST][WR_MS] == ms_writes && sigma == SIGMA_SOFT)
    fail("no soft job wrote its result");
  for (int k = 0; k < 2; k++)
    gbps[k] = 4096.0 * real'(fast_exact.size()) / (real'(total[k]) * 2.5);
  $display("tb: %0d bit-flipping sectors, %0d soft jobs of five images beside them",
           fast_exact.size(), soft_jobs);
  $display("fast-path throughput alone: %0.2f GB/s", gbps[0]);
  $display("fast-path throughput with soft jobs: %0.2f GB/s", gbps[1]);
  $display("bit-flipping sectors from the first load to the last result write: %0d cycles alone, %0d with soft jobs, difference %0d (%0.3f a sector)",
           span[0], span[1], longint'(span[1]) - longint'(span[0]),
           (real'(span[1]) - real'(span[0])) / real'(fast_exact.size()));
  if (span[1] != span[0])
    fail($sformatf("the bit-flipping sectors took %0d cycles with soft jobs beside them, %0d alone",
                   span[1], span[0]));

  // a post-processing job among the soft jobs, under the same equality
  throughput_pp_pair(fast_exact, soft_jobs, sigma);

  // XOR jobs beside the same sectors, reported without a bound
  xor_throughput_run(fast_exact, xor_jobs, xor_sources, 1'b0, span[0], total[0], xor_running);
  xor_throughput_run(fast_exact, xor_jobs, xor_sources, 1'b1, span[1], total[1], xor_running);
  $display("tb: XOR jobs beside the sectors: %0d cycles alone, %0d with %0d XOR jobs of %0d sources, difference %0d (%0.3f a sector)",
           span[0], span[1], xor_jobs, xor_sources, longint'(span[1]) - longint'(span[0]),
           (real'(span[1]) - real'(span[0])) / real'(fast_exact.size()));
  $display("tb: %0d of %0d XOR jobs were still running when the last sector completed; fast path %0.2f GB/s alone, %0.2f GB/s with them",
           xor_running, xor_jobs, 4096.0 * real'(fast_exact.size()) / (real'(total[0]) * 2.5),
           4096.0 * real'(fast_exact.size()) / (real'(total[1]) * 2.5));

  // the memory timing and sector count of the throughput test
  memory_profile(80, 70, 70);
  u_mem.in_order = 1'b0;
  u_mem.aw_wait_percent = 50;
  throughput_run(fast, soft_jobs, 1'b0, sigma, span[0], total[0]);
  throughput_run(fast, soft_jobs, 1'b1, sigma, span[1], total[1]);
  for (int k = 0; k < 2; k++) gbps[k] = 4096.0 * real'(fast.size()) / (real'(total[k]) * 2.5);
  $display("fast-path throughput with random backpressure: %0.2f GB/s alone, %0.2f GB/s with soft jobs",
           gbps[0], gbps[1]);
  for (int k = 0; k < 2; k++)
    if (gbps[k] < 3.0)
      fail($sformatf("throughput %0.2f GB/s %s, below 3.0", gbps[k], k ? "with soft jobs" : "alone"));
  check_no_wait_grant();
  finish_checks();
endtask
