// GATE-LEVEL JOB MIX
// Encodes, bit-flipping decodes and min-sum decodes of one 512 B sector and one full sector
// each on one slot, a checked XOR job, a five-read estimate and then a post-processed rescue.
// The run is kept short for the synthesized netlist, so only slot 1 is loaded, the min-sum
// decodes are drawn to correct in few iterations and the rescue is of a 512 B frame.

// The XOR job types come with the XOR tests, which are included after this file
typedef struct xor_job_t;

localparam int GATE_XOR_SOURCES = 4;
localparam int GATE_XOR_PAGE_SOURCE = 2;  // list entry 1
localparam int GATE_PAGE = 4096;
localparam string GATE_PP_CASE = "w16";  // sixteen listed checks, rescued in 9 iterations

// Source of len random bytes that starts `below` bytes under a 4 KiB boundary, so its reads
// cross the page
function automatic longint unsigned gate_page_source(int len, int below,
                                                     output byte unsigned data[IMAGE_MAX]);
  longint unsigned boundary = (data_next + 64'(below) + 64'(GATE_PAGE - 1)) &
                              ~64'(GATE_PAGE - 1);
  longint unsigned addr = boundary - 64'(below);
  data_next = (addr + 64'(len) + 63) & ~64'd31;
  for (int i = 0; i < IMAGE_MAX; i++) data[i] = i < len ? 8'($urandom) : 8'h00;
  xor_put(addr, data, len);
  xor_tail_garbage(addr, len);
  return addr;
endfunction

task automatic test_gate_mix();
  sqe_t jobs[$];
  sqe_t estimate;
  xor_job_t x;
  longint unsigned srcs[$];
  byte unsigned data[IMAGE_MAX];
  byte unsigned acc[IMAGE_MAX];
  int xor_len = xor_bytes(7, 8);
  longint unsigned crossing;
  dgn_est_record_t record;
  int pp_cid;
  do_reset();
  pp_reset_state();
  reg_expect(REG_VERSION, '1, VERSION_VALUE, "version");
  slot_load_default(1);
  slot_enable(1);
  rings_setup(16, 16);
  engine_enable();
  memory_profile(40, 80, 80);

  // short sectors
  jobs.push_back(make_encode(1, 0, 0, 0));
  jobs.push_back(draw_job(1, 0, 0, 0, 0, 0, 1, SIGMA_BF, 0, int'(ST_OK), 1, 8));
  jobs.push_back(draw_job(1, 0, 0, 0, 1, 1, 1, SIGMA_HARD, 1, int'(ST_OK), 2, 8));

  // full sectors, the min-sum one soft from five reads
  jobs.push_back(make_encode(1, 7, 8, 0));
  jobs.push_back(draw_job(1, 7, 8, 0, 0, 0, 1, SIGMA_BF, 0, int'(ST_OK), 1, 8));
  jobs.push_back(draw_job(1, 7, 8, 0, 2, 2, 5, SIGMA_SOFT, 2, int'(ST_OK), 2, 8));

  // XOR of four full sectors with CHECK set, one source across a page
  for (int i = 0; i < IMAGE_MAX; i++) acc[i] = 8'h00;
  for (int k = 0; k < GATE_XOR_SOURCES; k++) begin
    if (k == GATE_XOR_PAGE_SOURCE)
      srcs.push_back(gate_page_source(xor_len, 32 * $urandom_range(1, 127), data));
    else
      srcs.push_back(xor_source(xor_len, data));
    xor_into(acc, data, xor_len);
  end
  crossing = srcs[GATE_XOR_PAGE_SOURCE];
  if ((crossing & 64'(GATE_PAGE - 1)) + 64'(xor_len) <= 64'(GATE_PAGE))
    fail($sformatf("XOR source %0d at %h does not cross a 4 KiB page", GATE_XOR_PAGE_SOURCE,
                   crossing));
  x = xor_make(srcs, 7, 8, 1'b1, 32'(dgn_dpi_crc32(acc, xor_len)));
  xor_want[x.cid] = acc;

  // estimate of five reads of a drifted full sector
  estimate = make_sweep(1, 7, 8, 0, 5, -60, -20);

  foreach (jobs[i]) void'(queue_entry(jobs[i]));
  void'(xor_queue(x));
  est_submit(estimate);
  finish_checks();

  // XOR bytes, CRC and completion, and the model's status
  xor_check(x, int'(ST_OK), "gate mix XOR job");
  $display("tb: XOR job of %0d sources checked, source %0d at %h crosses the page at %h",
           x.nsrc, GATE_XOR_PAGE_SOURCE, crossing,
           (crossing + 64'(GATE_PAGE)) & ~64'(GATE_PAGE - 1));

  // estimate record in memory against the model's
  if (!cpl_status.exists(estimate.cid) || cpl_status[estimate.cid] != int'(ST_ESTIMATED)) begin
    fail($sformatf("estimate CID %0d did not complete as ESTIMATED", estimate.cid));
  end else if (!est_model.exists(estimate.cid)) begin
    fail($sformatf("the model expects no record of estimate CID %0d", estimate.cid));
  end else begin
    record = record_read(estimate.dst);
    if (record != est_model[estimate.cid])
      fail($sformatf("estimate record %h, the model's %h", record, est_model[estimate.cid]));
    $display("tb: estimate record checked: FIRST %0d LAST %0d EDGE_LO %0d EDGE_HI %0d OFFSET %0d",
             record.first, record.last, record.edge_lo, record.edge_hi, $signed(record.offset));
  end
  if (est_records_checked != 1)
    fail($sformatf("%0d estimate records checked at completion, expected 1", est_records_checked));

  // Post-processed rescue on its own, because PP_CTRL is written with the engine idle. It
  // leaves MS_ITER_CAP at the case's cap.
  pp_run_case(GATE_PP_CASE, pp_cid);
  if (pp_cid < 0 || !cpl_entry.exists(pp_cid) || cpl_status[pp_cid] != int'(ST_OK) ||
      cpl_entry[pp_cid][22] != 1'b1)
    fail($sformatf("case %s was not rescued by the post-processor", GATE_PP_CASE));
  finish_checks();
  pp_stats_check(1, 1);

  if (status_count[int'(ST_OK)] != jobs.size() + 2)
    fail($sformatf("%0d of %0d jobs completed OK", status_count[int'(ST_OK)], jobs.size() + 2));
  if (status_count[int'(ST_ESTIMATED)] != 1)
    fail($sformatf("%0d estimates completed as ESTIMATED, expected 1",
                   status_count[int'(ST_ESTIMATED)]));
  if (stage_count[0] != 2 || stage_count[1] != 2 || stage_count[2] != 1)
    fail($sformatf("decodes ended at stages 0, 1, 2: %0d %0d %0d, expected 2 2 1", stage_count[0],
                   stage_count[1], stage_count[2]));
  $display("tb: gate mix done at cycle %0d", cycle);
endtask
