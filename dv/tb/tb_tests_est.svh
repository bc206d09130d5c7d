// READ-THRESHOLD ESTIMATES
// Reads of the drifted channel in thousandths of the cell distance to threshold 0. The five
// reads stand a step apart around the nominal threshold 0.
localparam int EST_SIGMA = 350;
localparam int EST_STEP = 100;
localparam int EST_T0 = -2 * EST_STEP;

// Level drifts (storing 0, storing 1) whose best threshold lies inside the sweep
localparam int EST_DRIFTS = 6;
localparam int EST_DRIFT0[EST_DRIFTS] = '{0, -60, 50, -150, 120, -200};
localparam int EST_DRIFT1[EST_DRIFTS] = '{0, -20, 80, -50, 180, 40};

// The list read passes the ring read client and the checks of its entries before the first
// image is handed over. The interface gives no figure for that path beyond the memory's
// latency, so the cost check allows this much.
localparam int EST_LIST_PATH_CYCLES = 32;

// A page of random data, encoded, for the reads of one estimate
function automatic void est_page(int slot, int size, int mq, int pq);
  int s = 512 * (size + 1), m = 8 * mq, p = 8 * pq;
  int len = dgn_dpi_image_bytes(slot, s, m, p);
  for (int b = 0; b < s + m; b++) info_buf[b] = 8'($urandom);
  dgn_dpi_encode(slot, s, m, p, info_buf, image_buf);
  u_flash.program_page(image_buf, len);
endfunction

// Estimate of the reads the flash controller holds. The record goes to a 32-byte buffer of
// random bytes, and the fields an estimate ignores are random.
function automatic sqe_t make_estimate(int slot, int size, int mq, int pq);
  sqe_t e;
  u_flash.place(e.img0, e.imglist);
  e.dst = alloc(32);
  mem_fill_random(e.dst, 32);
  e.opcode = int'(OP_ESTIMATE);
  e.cid = new_cid();
  e.slot = slot;
  e.first = $urandom_range(3);
  e.last = $urandom_range(3);
  e.nimg = u_flash.read_count;
  e.sched = $urandom_range(3);
  e.size = size;
  e.mq = mq;
  e.pq = pq;
  e.crc = $urandom;
  e.llr = $urandom;
  return e;
endfunction

// Sweep of nimg reads at EST_T0 + k * step over a page whose levels drifted
function automatic sqe_t make_sweep(int slot, int size, int mq, int pq, int nimg, int d0, int d1,
                                    int sigma = EST_SIGMA, int t0 = EST_T0,
                                    int step = EST_STEP);
  est_page(slot, size, mq, pq);
  u_flash.read_levels(sigma, d0, d1, t0, step, nimg);
  return make_estimate(slot, size, mq, pq);
endfunction

function automatic sqe_t make_est_clean(int slot, int size, int mq, int pq, int nimg);
  est_page(slot, size, mq, pq);
  u_flash.read_clean(nimg);
  return make_estimate(slot, size, mq, pq);
endfunction

function automatic dgn_est_record_t record_read(longint unsigned addr);
  dgn_est_record_t record;
  for (int b = 0; b < 32; b++) record[8*b+:8] = u_mem.read_byte(addr + 64'(b));
  return record;
endfunction

// Estimated best threshold in thousandths, from a record in memory
function automatic int record_threshold(dgn_est_record_t r, int t0, int step);
  if (r.first == r.last && !r.edge_lo && !r.edge_hi)
    return t0 + step * int'(r.first) + step * int'($signed(r.offset)) / 8;
  return t0 + step * (int'(r.first) + int'(r.last)) / 2;
endfunction

// Records the model expects, kept at submission so that a test can check that its reads give
// the case it was written for
dgn_est_record_t est_model[int];

task automatic est_submit(sqe_t e);
  byte unsigned record[32];
  void'(queue_entry(e));
  if (dgn_dpi_tlm_expected_record(e.cid, record) != 0)
    for (int b = 0; b < 32; b++) est_model[e.cid][8*b+:8] = record[b];
  ring_doorbell();
endtask

function automatic void record_expect(dgn_est_record_t r, int first, int last, bit edge_lo,
                                      bit edge_hi, int offset, string what);
  if (int'(r.first) != first || int'(r.last) != last || r.edge_lo != edge_lo ||
      r.edge_hi != edge_hi || int'($signed(r.offset)) != offset)
    fail($sformatf("%s: FIRST %0d LAST %0d EDGE_LO %0d EDGE_HI %0d OFFSET %0d, expected %0d %0d %0d %0d %0d",
                   what, r.first, r.last, r.edge_lo, r.edge_hi, $signed(r.offset), first, last,
                   edge_lo, edge_hi, offset));
endfunction

// Fields of a completed estimate's record, read from memory, and of the model's record. The
// model checks every bit as well; this repeats the cases that the interface states outright.
task automatic est_expect(sqe_t e, int first, int last, bit edge_lo, bit edge_hi, int offset,
                          string what);
  if (!est_model.exists(e.cid)) fail($sformatf("%s: the model expects no record of CID %0d", what, e.cid));
  else record_expect(est_model[e.cid], first, last, edge_lo, edge_hi, offset, {what, " (model)"});
  if (!cpl_status.exists(e.cid) || cpl_status[e.cid] != int'(ST_ESTIMATED)) begin
    fail($sformatf("%s: CID %0d did not complete as ESTIMATED", what, e.cid));
    return;
  end
  record_expect(record_read(e.dst), first, last, edge_lo, edge_hi, offset, what);
endtask

// Bits of read k flipped until the model gives it the wanted syndrome weight. One bit adds 4 in
// a data column, 3 in the first parity column and 2 in the others, unless its checks meet
// those of an earlier flip, and then the next bit is tried.
function automatic void flip_read(int slot, int size, int mq, int pq, int k, int want);
  int s = 512 * (size + 1), m = 8 * mq, p = 8 * pq;
  int len = dgn_dpi_image_bytes(slot, s, m, p);
  int weight;
  image_buf = u_flash.reads[k];
  weight = dgn_dpi_syndrome_weight(slot, s, m, p, image_buf);
  for (int n = 0; n < 64 && weight != want; n++) begin
    int need = want - weight;
    int piece = need >= 4 && need != 5 ? 4 : need == 5 ? 3 : need;
    int byte_idx = piece == 4 ? 37 * n : s + m + (piece == 3 ? 0 : 64) + n;
    byte unsigned bit_mask = 8'(1 << (n % 8));
    if (piece < 2 || byte_idx >= len) break;
    image_buf[byte_idx] ^= bit_mask;
    if (dgn_dpi_syndrome_weight(slot, s, m, p, image_buf) != weight + piece)
      image_buf[byte_idx] ^= bit_mask;
    weight = dgn_dpi_syndrome_weight(slot, s, m, p, image_buf);
  end
  if (weight != want) fail($sformatf("read %0d of slot %0d reaches weight %0d, not %0d", k, slot, weight, want));
  u_flash.reads[k] = image_buf;
endfunction

// Error response on an estimate's list, noted for the cover point
function automatic void est_list_fault(sqe_t e, logic [1:0] resp);
  data_error(e.imglist, 1'b0, resp);
  est_list_error[e.cid] = 1'b1;
endfunction

// SWEEPS OF A DRIFTED CHANNEL
task automatic test_est_sweep();
  sqe_t sweeps[$];
  int best[$];
  int placed;
  real error_sum = 0.0;
  real error_worst = 0.0;
  real model_sum = 0.0;
  standard_setup();
  memory_profile(60, 80, 80);
  for (int slot = 0; slot < 3; slot++) begin
    for (int d = 0; d < EST_DRIFTS; d++) begin
      sqe_t e = make_sweep(slot, 7, 8, 0, 5, EST_DRIFT0[d], EST_DRIFT1[d]);
      sweeps.push_back(e);
      best.push_back(dgn_dpi_levels_best(EST_SIGMA, EST_DRIFT0[d], EST_DRIFT1[d]));
      est_submit(e);
    end
    // random drifts, fewer reads and other geometries
    for (int n = 0; n < 3; n++)
      submit(make_sweep(slot, $urandom_range(7), $urandom_range(8), $urandom_range(32),
                        $urandom_range(2, 5), -int'($urandom_range(150)), int'($urandom_range(150))));
  end
  wait_all();
  placed = status_count[ST_ESTIMATED];
  foreach (sweeps[i]) begin
    dgn_est_record_t r = record_read(sweeps[i].dst);
    real error = real'(record_threshold(r, EST_T0, EST_STEP) - best[i]) / real'(EST_STEP);
    real model_error = real'(record_threshold(est_model[sweeps[i].cid], EST_T0, EST_STEP) - best[i]) /
                       real'(EST_STEP);
    if (error < 0) error = -error;
    if (model_error < 0) model_error = -model_error;
    error_sum += error;
    model_sum += model_error;
    if (error > error_worst) error_worst = error;
  end
  $display("tb: %0d sweeps of five reads, estimate against the best threshold: mean %0.3f steps, worst %0.3f (model: mean %0.3f)",
           sweeps.size(), error_sum / real'(sweeps.size()), error_worst, model_sum / real'(sweeps.size()));
  finish_checks();
  if (placed != 27) fail($sformatf("%0d of 27 sweeps completed as ESTIMATED", placed));
endtask

// A SWEEP PAST A LEVEL
// Reads at -2.4 to 0.0 step 0.6 pass below the level of cells storing 1, so read 0 comes back
// almost all zero, with a syndrome weight near 0. It must stay out of the run by its ones.
task automatic test_est_past_level();
  sqe_t low[$];
  sqe_t high[$];
  int bites = 0;
  standard_setup();
  memory_profile(40, 80, 80);
  for (int slot = 0; slot < 3; slot++) begin
    for (int n = 0; n < 2; n++) begin
      low.push_back(make_sweep(slot, 7, 8, 0, 5, 0, 0, 300, -2400, 600));
      est_submit(low[low.size() - 1]);
      // the mirror image, past the level of cells storing 0: the last read is almost all one
      high.push_back(make_sweep(slot, 7, 8, 0, 5, 0, 0, 300, 0, 600));
      est_submit(high[high.size() - 1]);
    end
  end
  wait_all();

  // in the model, read 0 must stay out, and must have been lighter than every read that takes
  // part in at least one sweep, or the test does not show the hazard
  foreach (low[i]) begin
    dgn_est_record_t m = est_model[low[i].cid];
    if (m.part[0] || m.first == 0)
      fail($sformatf("model: image 0 of CID %0d takes part (PART %b)", low[i].cid, m.part));
    if (m.image[0].weight < m.least) bites++;
  end
  if (bites == 0) fail("no sweep gave its almost all-zero read the least weight");
  $display("tb: %0d of %0d sweeps past the low level gave read 0 a weight below LEAST", bites,
           low.size());

  foreach (low[i]) begin
    dgn_est_record_t r = record_read(low[i].dst);
    if (cpl_status[low[i].cid] != int'(ST_ESTIMATED) || r.part[0] || r.first == 0 ||
        8 * int'(r.image[0].ones) >= 3 * int'(r.stored))
      fail($sformatf("sweep below the low level, CID %0d: image 0 with %0d ones of %0d takes part (PART %b, FIRST %0d)",
                     low[i].cid, r.image[0].ones, r.stored, r.part, r.first));
  end
  foreach (high[i]) begin
    dgn_est_record_t r = record_read(high[i].dst);
    if (cpl_status[high[i].cid] != int'(ST_ESTIMATED) || r.part[4] || r.first == 4)
      fail($sformatf("sweep above the high level, CID %0d: image 4 takes part (PART %b, FIRST %0d)",
                     high[i].cid, r.part, r.first));
  end
  finish_checks();
endtask

// CLEAN READS WITH EQUAL WEIGHTS
task automatic test_est_clean();
  sqe_t flat[$];
  sqe_t falling[$];
  standard_setup();
  memory_profile(40, 80, 80);
  for (int slot = 0; slot < 3; slot++) begin
    int pq = slot == 1 ? 32 : 0;
    flat.push_back(make_est_clean(slot, 7, 8, pq, 5));
    est_submit(flat[flat.size() - 1]);

    // weights 9, 3, 0, 0, 0
    est_page(slot, 7, 8, pq);
    u_flash.read_clean(5);
    flip_read(slot, 7, 8, pq, 0, 9);
    flip_read(slot, 7, 8, pq, 1, 3);
    falling.push_back(make_estimate(slot, 7, 8, pq));
    est_submit(falling[falling.size() - 1]);
  end
  // clean reads of a short punctured sector, with fewer images
  for (int nimg = 2; nimg <= 4; nimg++) submit(make_est_clean(nimg - 2, 0, 1, 32, nimg));
  wait_all();
  foreach (flat[i]) est_expect(flat[i], 0, 4, 1'b1, 1'b1, 0, "weights 0,0,0,0,0");
  foreach (falling[i]) est_expect(falling[i], 2, 4, 1'b0, 1'b1, 0, "weights 9,3,0,0,0");
  finish_checks();
endtask

// ONE IMAGE
// The list is never read: its address may be unaligned or lie on the record.
task automatic test_est_one();
  sqe_t e;
  sqe_t clean;
  standard_setup();
  memory_profile(40, 80, 80);
  for (int slot = 0; slot < 3; slot++) begin
    clean = make_est_clean(slot, 7, 8, 0, 1);
    est_submit(clean);
    submit(make_sweep(slot, $urandom_range(7), $urandom_range(8), $urandom_range(32), 1,
                      -int'($urandom_range(100)), int'($urandom_range(100))));
    e = make_sweep(slot, 3, 2, 8, 1, 0, 0);
    e.imglist = e.imglist + 8;
    submit(e);
    e = make_sweep(slot, 3, 2, 8, 1, 0, 0);
    e.imglist = e.dst;
    submit(e);
    // an erased read has every bit one and an all-zero read none: neither takes part
    est_page(slot, 1, 0, 0);
    u_flash.read_erased(1);
    submit(make_estimate(slot, 1, 0, 0));
    est_page(slot, 1, 0, 0);
    u_flash.read_clean(1);
    for (int b = 0; b < IMAGE_MAX; b++) u_flash.reads[0][b] = 8'h00;
    submit(make_estimate(slot, 1, 0, 0));
    wait_all();
    est_expect(clean, 0, 0, 1'b1, 1'b1, 0, "one clean image");
  end
  finish_checks();
endtask

// ERRORS, ABORT, SLOT AND DESCRIPTORS
task automatic test_est_errors();
  sqe_t e;
  sqe_t good;
  logic [31:0] status;
  int unsigned data_events;
  int unsigned loads;
  int rd_before;
  int len;
  standard_setup();
  memory_profile(60, 80, 80);
  len = dgn_dpi_image_bytes(1, 2048, 16, 64);

  // error responses: image 3, the list, the record write
  rd_before = status_count[ST_READ_ERROR];
  e = make_sweep(1, 7, 8, 0, 5, -50, 20);
  data_error(list_entry(e.imglist, 3) + 64'd1024, 1'b0, AXI_RESP_SLVERR);
  submit(e);
  e = make_sweep(2, 7, 8, 0, 4, -50, 20);
  est_list_fault(e, AXI_RESP_DECERR);
  submit(e);
  e = make_sweep(0, 7, 8, 0, 3, -50, 20);
  data_error(e.img0, 1'b0, AXI_RESP_SLVERR);
  submit(e);
  e = make_sweep(0, 7, 8, 0, 5, -50, 20);
  data_error(e.dst, 1'b1, AXI_RESP_SLVERR);
  submit(e);
  // an error on an image past NIMG is never met
  e = make_sweep(1, 7, 8, 0, 5, -50, 20);
  e.nimg = 3;
  data_error(list_entry(e.imglist, 4), 1'b0, AXI_RESP_SLVERR);
  submit(e);
  wait_all();
  u_mem.clear_errors();
  dgn_dpi_tlm_error_clear();
  if (status_count[ST_READ_ERROR] - rd_before != 3 || status_count[ST_WRITE_ERROR] != 1)
    fail($sformatf("%0d READ_ERROR and %0d WRITE_ERROR completions, expected 3 and 1",
                   status_count[ST_READ_ERROR] - rd_before, status_count[ST_WRITE_ERROR]));

  // abort while images load, and right behind the list read
  e = make_sweep(1, 7, 8, 0, 5, 0, 0);
  submit(e);
  wait_axi(EV_AR, RD_LOAD, 2 * image_bursts(e.img0, dgn_dpi_image_bytes(1, 4096, 64, 0)));
  dgn_dpi_tlm_abort(e.cid, 1);
  abort_write(e.cid);
  abort_wait_decided(status);
  wait_all();
  abort_check(e.cid, status, 1'b1, "estimate aborted while its images load");
  e = make_sweep(2, 7, 8, 0, 5, 0, 0);
  submit(e);
  wait_axi(EV_AR, RD_RING, 2);
  dgn_dpi_tlm_abort(e.cid, 1);
  abort_write(e.cid);
  abort_wait_decided(status);
  wait_all();
  abort_check(e.cid, status, 1'b1, "estimate aborted at its list read");

  // disabled slot, and BAD_DESC ahead of it
  e = make_sweep(1, 3, 2, 8, 3, 0, 0);
  e.slot = 3;
  submit(e);
  e.cid = new_cid();
  e.nimg = 0;
  submit(e);
  slot_disable(0);
  submit(make_sweep(0, 3, 2, 8, 2, 0, 0));
  wait_all();
  slot_enable(0);

  // descriptors refused at fetch: none may read or write data
  good = make_sweep(1, 3, 2, 8, 5, 0, 0);
  data_events = axi_events[EV_AR][RD_LOAD] + axi_events[EV_AR][RD_ENC] + axi_events[EV_AR][RD_MS] +
                axi_events[EV_AW][WR_FAST] + axi_events[EV_AW][WR_ENC] + axi_events[EV_AW][WR_MS];
  e = good; e.nimg = 0; e.cid = new_cid(); submit(e);
  e = good; e.nimg = 6; e.cid = new_cid(); submit(e);
  e = good; e.nimg = 7; e.cid = new_cid(); submit(e);
  e = good; e.mq = 9; e.cid = new_cid(); submit(e);
  e = good; e.pq = 33; e.cid = new_cid(); submit(e);
  e = good; e.img0 = good.img0 + 16; e.cid = new_cid(); submit(e);
  e = good; e.img0 = good.img0 | 64'h80_0000_0000_0000; e.cid = new_cid(); submit(e);
  e = good; e.dst = good.dst + 8; e.cid = new_cid(); submit(e);
  e = good; e.dst = good.dst | 64'h100_0000_0000; e.cid = new_cid(); submit(e);
  e = good; e.imglist = good.imglist + 4; e.cid = new_cid(); submit(e);
  e = good; e.nimg = 2; e.imglist = good.imglist | 64'h1000_0000_0000_0000; e.cid = new_cid(); submit(e);
  e = good; e.dst = good.img0 + 64'(32 * ((len - 1) / 32)); e.cid = new_cid(); submit(e);
  e = good; e.dst = good.img0; e.cid = new_cid(); submit(e);
  e = good; e.dst = good.imglist; e.cid = new_cid(); submit(e);
  e = good; e.nimg = 2; e.dst = good.imglist; e.cid = new_cid(); submit(e);
  wait_all();
  if (axi_events[EV_AR][RD_LOAD] + axi_events[EV_AR][RD_ENC] + axi_events[EV_AR][RD_MS] +
      axi_events[EV_AW][WR_FAST] + axi_events[EV_AW][WR_ENC] + axi_events[EV_AW][WR_MS] != data_events)
    fail("an estimate refused at fetch read or wrote data");

  // the record just past image 0, and on the unused list of an estimate of one image, are legal
  e = good; e.dst = good.img0 + 64'(32 * ((len + 31) / 32)); e.cid = new_cid(); submit(e);
  e = make_sweep(1, 3, 2, 8, 1, 0, 0); e.dst = e.imglist; submit(e);
  wait_all();

  // list entries: unaligned, a high bit, an image over the record; entries past NIMG ignored
  loads = axi_events[EV_AR][RD_LOAD];
  e = make_sweep(1, 3, 2, 8, 3, 0, 0);
  u_flash.list_patch(e.imglist, 2, list_entry(e.imglist, 2) + 64'd8);
  submit(e);
  e = make_sweep(1, 3, 2, 8, 4, 0, 0);
  u_flash.list_patch(e.imglist, 3, list_entry(e.imglist, 3) | 64'h100_0000_0000);
  submit(e);
  e = make_sweep(2, 3, 2, 8, 5, 0, 0);
  u_flash.list_patch(e.imglist, 4, e.dst - 64'd32 * 10);
  submit(e);
  e = make_sweep(0, 3, 2, 8, 2, 0, 0);
  u_flash.list_patch(e.imglist, 1, e.dst);
  submit(e);
  wait_all();
  if (axi_events[EV_AR][RD_LOAD] != loads)
    fail("an estimate whose list failed its checks loaded an image");

  // NIMG = 4 with a bad fourth entry: over the record, unaligned, bit 40 set, and an aligned
  // image whose read fails. The entry holds image 4, so it is ignored and four images load.
  begin
    sqe_t four[$];
    int bursts = 0;
    for (int n = 0; n < 4; n++) begin
      int image_len = dgn_dpi_image_bytes(n % 3, 2048, 16, 64);
      longint unsigned bad;
      e = make_sweep(n % 3, 3, 2, 8, 4, -40, 30);
      case (n)
        0: bad = e.dst;
        1: bad = list_entry(e.imglist, 3) + 64'd8;
        2: bad = list_entry(e.imglist, 3) | 64'h100_0000_0000;
        default: begin
          bad = alloc(image_len);
          data_error(bad, 1'b0, AXI_RESP_SLVERR);
        end
      endcase
      u_flash.list_patch(e.imglist, 4, bad);
      bursts += image_bursts(e.img0, image_len);
      for (int k = 1; k < 4; k++) bursts += image_bursts(list_entry(e.imglist, k), image_len);
      four.push_back(e);
    end
    loads = axi_events[EV_AR][RD_LOAD];
    foreach (four[i]) void'(queue_entry(four[i]));
    foreach (four[i]) begin
      byte unsigned record[32];
      if (dgn_dpi_tlm_expected_record(four[i].cid, record) == 0)
        fail($sformatf("model: NIMG 4 estimate CID %0d with a bad fourth entry gives no record",
                       four[i].cid));
      else
        for (int b = 0; b < 32; b++) est_model[four[i].cid][8*b+:8] = record[b];
    end
    ring_doorbell();
    wait_all();
    u_mem.clear_errors();
    dgn_dpi_tlm_error_clear();
    if (axi_events[EV_AR][RD_LOAD] - loads != bursts)
      fail($sformatf("NIMG 4 estimates with a bad fourth entry: %0d load bursts, four images take %0d",
                     axi_events[EV_AR][RD_LOAD] - loads, bursts));
    foreach (four[i]) begin
      int cid = four[i].cid;
      dgn_est_record_t r;
      if (!cpl_status.exists(cid) || cpl_status[cid] != int'(ST_ESTIMATED)) begin
        fail($sformatf("NIMG 4 estimate CID %0d with bad fourth entry %0d: status %0d, expected ESTIMATED",
                       cid, i, cpl_status.exists(cid) ? cpl_status[cid] : -1));
        continue;
      end
      r = record_read(four[i].dst);
      if (r != est_model[cid]) fail($sformatf("NIMG 4 estimate CID %0d: record differs from the model", cid));
      if (r.image[4] != '0 || r.part[4]) fail($sformatf("NIMG 4 estimate CID %0d: image 4 in the record", cid));
    end
  end

  e = make_sweep(0, 3, 2, 8, 2, 0, 0);
  u_flash.list_patch(e.imglist, 2, e.dst);
  u_flash.list_patch(e.imglist, 3, 64'd4);
  submit(e);
  submit(good);
  finish_checks();
endtask

// LIST READ ERROR WHILE HALTED
// Decodes fill the fast path's two input buffers and the memory holds their image reads, so the
// estimate behind them cannot reach the head of the fast-path queue and read its list. The
// encode fetched after the estimate is then the first job to complete, and its completion write
// fails and halts the engine. Only then are the image reads released.
localparam int EST_HALT_DECODES = 4;

// Port events of that case, by cycle, 0 until seen
bit est_halt_watching = 1'b0;
longint unsigned est_halt_cpl_b = 0;  // error response of the completion write
longint unsigned est_halt_list_ar = 0;  // AR of the estimate's list
longint unsigned est_halt_list_r = 0;  // error beat of the list read

task automatic est_halt_watch(longint unsigned list_addr);
  while (est_halt_watching) begin
    @(posedge clk_i);
    if (bvalid && bready && bid[3:2] == 2'(WR_CPL) && bresp[1] && est_halt_cpl_b == 0)
      est_halt_cpl_b = cycle;
    if (arvalid && arready && arid[3:2] == 2'(RD_RING) && 64'(araddr) == list_addr &&
        est_halt_list_ar == 0)
      est_halt_list_ar = cycle;
    if (rvalid && rready && rid[3:2] == 2'(RD_RING) && rresp[1] && est_halt_list_r == 0)
      est_halt_list_r = cycle;
  end
endtask

// Waits until the block has no AXI transfer pending or outstanding for a while
task automatic bus_quiet(input int unsigned span, input int unsigned limit, input string what);
  int unsigned quiet = 0;
  int unsigned n = 0;
  while (quiet < span) begin
    @(posedge clk_i);
    n++;
    if (arvalid || awvalid || wvalid || u_mem.range_busy(64'd0, 64'hFF_FFFF_FFFF)) quiet = 0;
    else quiet++;
    if (n > limit) begin
      fail($sformatf("%s: the bus is still busy after %0d cycles", what, limit));
      break;
    end
  end
endtask

function automatic logic [31:0] err_info_value(int cid, int client, bit write, logic [1:0] resp);
  logic [31:0] info = '0;
  info[ERR_INFO_RESP_LSB+:2] = resp;
  info[ERR_INFO_WRITE_BIT] = write;
  info[ERR_INFO_CLIENT_LSB+:2] = 2'(client);
  info[ERR_INFO_VALID_BIT] = 1'b1;
  info[ERR_INFO_CID_LSB+:16] = 16'(cid);
  return info;
endfunction

task automatic test_est_err_after_halt();
  sqe_t est;
  sqe_t enc;
  longint unsigned cpl_addr;
  int failed_index;
  int tags;
  int unsigned cpl_writes;
  logic [1:0] cpl_resp = $urandom_range(1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  logic [1:0] list_resp = $urandom_range(1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  logic [31:0] value;
  standard_setup();
  memory_profile(40, 80, 80);
  reg_write(REG_IRQ_ENABLE, 32'h6);

  // decodes, the estimate, then the encode whose completion entry fails
  u_mem.read_hold[RD_LOAD << 2] = 1'b1;  // loader ID
  for (int n = 0; n < EST_HALT_DECODES; n++)
    void'(queue_entry(make_decode($urandom_range(2), 0, 0, 0, BER_1E3)));
  est = make_sweep(1, 0, 0, 0, $urandom_range(2, 5), -50, 20);
  est_list_fault(est, list_resp);
  void'(queue_entry(est));
  enc = make_encode($urandom_range(2), $urandom_range(3), $urandom_range(8), $urandom_range(32));
  void'(queue_entry(enc));
  tags = EST_HALT_DECODES + 2;
  failed_index = cq_head;
  cpl_addr = cq_base + 64'(16 * failed_index);
  u_mem.add_error(cpl_addr, cpl_addr + 16, 1'b1, cpl_resp);
  est_halt_watching = 1'b1;
  fork
    est_halt_watch(est.imglist);
  join_none
  ring_doorbell();

  // halt on the encode's completion, the list not yet read
  reg_poll(REG_STATUS, 32'h2, 32'h2, 20000, "engine halts on the completion write");
  if (est_halt_cpl_b == 0) fail("halted, but no completion write error was seen on B");
  if (est_halt_list_ar != 0)
    fail($sformatf("case not reached: the estimate read its list at cycle %0d while the decodes ahead of it were held (completion error at cycle %0d)",
                   est_halt_list_ar, est_halt_cpl_b));
  cpl_writes = axi_events[EV_AW][WR_CPL];
  reg_expect(REG_STATUS, 32'h7F03, 32'(tags << STATUS_BUSY_TAGS_LSB) | 32'h2,
             "halted with every job holding its tag");
  reg_expect(REG_ERR_INFO, '1, err_info_value(enc.cid, WR_CPL, 1'b1, cpl_resp),
             "ERR_INFO of the completion write");
  reg_expect(REG_ERR_ADDR_LO, '1, 32'(cpl_addr & ~64'd31), "ERR_ADDR_LO of the completion write");
  reg_expect(REG_ERR_ADDR_HI, '1, 32'(cpl_addr >> 32), "ERR_ADDR_HI of the completion write");
  reg_expect(REG_ERR_COUNT, '1, 32'd1, "ERR_COUNT after the completion write");
  reg_expect(REG_IRQ_STATUS, 32'h2, 32'h2, "IRQ HALT");

  // the images load, and the estimate reads its list, which fails
  u_mem.read_hold = '0;
  begin
    int unsigned n = 0;
    while (est_halt_list_r == 0 && n < 50000) begin
      @(posedge clk_i);
      n++;
    end
  end
  if (est_halt_list_ar == 0) fail("case not reached: the estimate never read its list");
  else if (est_halt_list_r == 0) fail("the list read gave no error beat");
  if (est_halt_list_ar != 0 && est_halt_list_ar <= est_halt_cpl_b)
    fail($sformatf("case not reached: list read at cycle %0d, completion error at cycle %0d",
                   est_halt_list_ar, est_halt_cpl_b));
  $display("tb: completion write error at cycle %0d, list read issued at cycle %0d, failed at cycle %0d",
           est_halt_cpl_b, est_halt_list_ar, est_halt_list_r);

  // the running jobs finish and wait, and the latest error is the list read
  bus_quiet(1000, 200000, "jobs running while halted");
  reg_read(REG_ERR_INFO, value);
  $display("tb: ERR_INFO %h at cycle %0d, the list read gives %h", value, cycle,
           err_info_value(0, RD_RING, 1'b0, list_resp));
  reg_expect(REG_ERR_INFO, '1, err_info_value(0, RD_RING, 1'b0, list_resp),
             "ERR_INFO of the list read after the halt");
  reg_expect(REG_ERR_ADDR_LO, '1, 32'(est.imglist), "ERR_ADDR_LO of the list read");
  reg_expect(REG_ERR_ADDR_HI, '1, 32'(est.imglist >> 32), "ERR_ADDR_HI of the list read");
  reg_expect(REG_ERR_COUNT, '1, 32'd2, "ERR_COUNT after the list read");
  reg_expect(REG_STATUS, 32'h7F03, 32'(tags << STATUS_BUSY_TAGS_LSB) | 32'h2,
             "still halted after the list read error, every tag held");
  if (axi_events[EV_AW][WR_CPL] != cpl_writes)
    fail($sformatf("%0d completion writes while halted", axi_events[EV_AW][WR_CPL] - cpl_writes));
  if (completed != 0) fail($sformatf("%0d completions taken while halted", completed));
  est_halt_watching = 1'b0;

  // the failed completion is written again at its index, then the rest
  u_mem.clear_errors();
  reg_write(REG_IRQ_CLEAR, 32'h2);
  reg_write(REG_CTRL, 32'h3);
  reg_poll(REG_STATUS, 32'h2, 32'h0, 5000, "engine resumes");
  wait_all();
  dgn_dpi_tlm_error_clear();
  if ({u_mem.read_byte(cpl_addr + 1), u_mem.read_byte(cpl_addr)} != 16'(enc.cid) ||
      u_mem.read_byte(cpl_addr + 3) >> 7 != 8'd1)
    fail($sformatf("CQ index %0d does not hold the encode's completion with phase 1 after the retry",
                   failed_index));
  if (!cpl_status.exists(enc.cid) || cpl_status[enc.cid] != int'(ST_OK))
    fail($sformatf("the encode CID %0d did not complete OK", enc.cid));
  if (!cpl_status.exists(est.cid) || cpl_status[est.cid] != int'(ST_READ_ERROR))
    fail($sformatf("the estimate CID %0d did not complete as READ_ERROR", est.cid));
  // DATA_ERR once the completions are written and the block is idle
  reg_poll(REG_STATUS, 32'h1, 32'h1, 5000, "idle after the retry");
  reg_expect(REG_IRQ_STATUS, 32'h4, 32'h4, "IRQ DATA_ERR after the estimate");
  finish_checks();
endtask

// PUNCTURED AND SHORTENED
task automatic test_est_geometry();
  int slot = 0;
  standard_setup();
  memory_profile(20, 80, 80);
  for (int size = 0; size < 8; size++) begin
    for (int mq = 0; mq <= 8; mq++) begin
      int pq = (size + mq) % 3 == 0 ? 32 : (size + mq) % 3 == 1 ? 0 : $urandom_range(1, 31);
      submit(make_sweep(slot, size, mq, pq, $urandom_range(1, 5), -int'($urandom_range(150)),
                        int'($urandom_range(150))));
      slot = (slot + 1) % 3;
    end
    wait_all();
  end
  for (int s = 0; s < 3; s++) submit(make_est_clean(s, 0, 0, 32, 5));
  finish_checks();
endtask

// ESTIMATES AMONG ENCODES AND DECODES
function automatic void est_random_error(sqe_t e);
  int len = dgn_dpi_image_bytes(e.slot, 512 * (e.size + 1), 8 * e.mq, 8 * e.pq);
  int target = $urandom_range(2);
  logic [1:0] resp = $urandom_range(1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  if (target == 0) begin
    int k = $urandom_range(e.nimg - 1);
    longint unsigned base = k == 0 ? e.img0 : list_entry(e.imglist, k);
    data_error(base + 64'(32 * $urandom_range((len - 1) / 32)), 1'b0, resp);
  end else if (target == 1 && e.nimg > 1) begin
    est_list_fault(e, resp);
  end else begin
    data_error(e.dst, 1'b1, resp);
  end
endfunction

task automatic test_est_mix();
  int jobs = 90;
  void'($value$plusargs("JOBS=%d", jobs));
  watchdog = 20000000;
  standard_setup();
  memory_profile($urandom_range(1, 120), $urandom_range(30, 100), $urandom_range(30, 100));
  u_mem.interleave = 1'b1;
  for (int n = 0; n < jobs; n++) begin
    int kind = $urandom_range(9);
    int slot = $urandom_range(2);
    int size = $urandom_range(7);
    int mq = $urandom_range(8);
    int pq = $urandom_range(32);
    sqe_t e;
    if (kind < 2) begin
      e = make_encode(slot, size, mq, pq);
    end else if (kind < 4) begin
      e = make_decode(slot, size, mq, pq, $urandom_range(2 * BER_1E3), IMG_CHANNEL, $urandom_range(3));
    end else if (kind == 4) begin
      int first = $urandom_range(2);
      int last = $urandom_range(first, 2);
      e = make_stages(slot, size, mq, pq, first, last, last == 2 ? $urandom_range(2, 5) : 1,
                      $urandom_range(SIGMA_BF, SIGMA_SOFT), IMG_CHANNEL, $urandom_range(3));
    end else if (kind == 5) begin
      e = make_est_clean(slot, size, mq, pq, $urandom_range(1, 5));
    end else begin
      e = make_sweep(slot, size, mq, pq, $urandom_range(1, 5), -int'($urandom_range(200)),
                     int'($urandom_range(200)));
    end
    if (e.opcode == int'(OP_ESTIMATE) && $urandom_range(11) == 0) est_random_error(e);
    while (submitted - completed > 40) @(posedge clk_i);
    submit(e);
    if ($urandom_range(14) == 0) begin
      repeat ($urandom_range(2000)) @(posedge clk_i);
      dgn_dpi_tlm_abort(e.cid, 0);
      abort_write(e.cid, 2);
    end
    if ($urandom_range(9) == 0)
      memory_profile($urandom_range(1, 120), $urandom_range(30, 100), $urandom_range(30, 100));
  end
  finish_checks();
  $display("tb: %0d estimate records checked", est_records_checked);
  if (status_count[ST_ESTIMATED] < jobs / 4)
    fail($sformatf("only %0d estimates of %0d jobs completed as ESTIMATED", status_count[ST_ESTIMATED], jobs));
endtask

// FAST PATH WITH ESTIMATES
// The same bit-flipping sectors run alone and with estimates of five images among them. Each
// estimate may cost the fast path five sector loads and its list latency, no more, and the
// loads together must still reach 3.0 GB/s.
task automatic est_throughput_run(ref sqe_t fast[$], ref sqe_t est[$], input int every,
                                  output longint unsigned total, output int unsigned loads);
  longint unsigned start;
  int e_next = 0;
  int unsigned loads_before;
  engine_drain();
  wait_all();
  engine_enable();
  foreach (fast[i]) begin
    fast[i].cid = new_cid();
    void'(queue_entry(fast[i]));
    if (every > 0 && i % every == every - 1 && e_next < est.size()) begin
      est[e_next].cid = new_cid();
      void'(queue_entry(est[e_next]));
      e_next++;
    end
  end
  loads_before = axi_events[EV_AR][RD_LOAD];
  start = cycle;
  ring_doorbell();
  wait_all();
  total = last_cpl_cycle - start;
  loads = axi_events[EV_AR][RD_LOAD] - loads_before;
endtask

task automatic test_est_throughput();
  int jobs = 64;
  int estimates = 8;
  sqe_t fast[$];
  sqe_t est[$];
  longint unsigned total[2];
  int unsigned loads[2];
  int image_loads = 0;
  int len = dgn_dpi_image_bytes(1, 4096, 64, 0);
  real sector_cycles;
  real bound;
  real gbps;
  void'($value$plusargs("JOBS=%d", jobs));
  void'($value$plusargs("ESTIMATES=%d", estimates));
  standard_setup();
  for (int n = 0; n < jobs; n++) fast.push_back(make_decode(1, 7, 8, 0, BER_1E3));
  for (int n = 0; n < estimates; n++) est.push_back(make_sweep(1, 7, 8, 0, 5, -60, 20));

  // fixed latency, bursts in order, no random ready or valid
  memory_profile(80, 100, 100);
  u_mem.in_order = 1'b1;
  u_mem.aw_wait_percent = 0;
  est_throughput_run(fast, est, 0, total[0], loads[0]);
  est_throughput_run(fast, est, jobs / estimates, total[1], loads[1]);
  foreach (est[i]) begin
    image_loads += image_bursts(est[i].img0, len);
    for (int k = 1; k < 5; k++) image_loads += image_bursts(list_entry(est[i].imglist, k), len);
  end
  if (int'(loads[1] - loads[0]) != image_loads)
    fail($sformatf("the estimates added %0d load bursts, their images take %0d", loads[1] - loads[0],
                   image_loads));
  sector_cycles = real'(total[0]) / real'(jobs);
  bound = real'(total[0]) + real'(estimates) * (5.0 * sector_cycles + real'(u_mem.read_latency) +
                                                real'(EST_LIST_PATH_CYCLES));
  gbps = 4096.0 * real'(jobs + 5 * estimates) / (real'(total[1]) * 2.5);
  $display("tb: %0d sectors alone in %0d cycles (%0.1f a sector); with %0d estimates of five images %0d cycles, bound %0.0f",
           jobs, total[0], sector_cycles, estimates, total[1], bound);
  $display("fast-path loads with estimates: %0.2f GB/s", gbps);
  if (real'(total[1]) > bound)
    fail($sformatf("estimates cost the fast path %0d cycles, more than the bound of %0.0f",
                   total[1] - total[0], bound - real'(total[0])));
  if (gbps < 3.0) fail($sformatf("fast-path loads with estimates at %0.2f GB/s, below 3.0", gbps));
  u_mem.in_order = 1'b0;
  u_mem.aw_wait_percent = 50;
  check_no_wait_grant();
  finish_checks();
endtask
