// ERROR-FLOOR POST-PROCESSOR
// Frames come from the cases of make pp-cases. The C model rebuilds each one from its line, and
// the transaction-level model predicts every completion again from the bytes in memory and the
// registers in force.
localparam logic [15:0] PP_CTRL_REG = 16'h007C;
localparam logic [15:0] STAT_PP_RUNS_REG = 16'h0118;
localparam logic [15:0] STAT_PP_RESCUES_REG = 16'h011C;
localparam logic [31:0] PP_CTRL_RESET = 32'h0000_1E00;  // WMAX 0, CAP 30
localparam int PP_STAT_FIRST = 6;  // STAT_PP_RUNS in the model's statistics order

// Fields of a case, in the order of pp_cases.h
localparam int PPC_MB = 0;
localparam int PPC_S = 1;
localparam int PPC_M = 2;
localparam int PPC_P = 3;
localparam int PPC_STAGE = 4;
localparam int PPC_NIMG = 5;
localparam int PPC_LLR = 6;
localparam int PPC_CAP = 7;
localparam int PPC_OFFSET = 8;
localparam int PPC_WMAX = 9;
localparam int PPC_PPCAP = 10;
localparam int PPC_LEN = 11;
localparam int PPC_CONVERGED = 12;
localparam int PPC_ITERATIONS = 13;
localparam int PPC_SYNDROME = 14;
localparam int PPC_CORRECTED = 15;
localparam int PPC_PP = 16;
localparam int PPC_WEIGHT = 17;
localparam int PPC_PP_ITERATIONS = 18;
localparam int PPC_OUTCOME = 19;
localparam int PPC_FIELDS = 20;

// Outcomes of a case
localparam int PP_NONE = 0;
localparam int PP_RESCUE = 1;
localparam int PP_WRONG = 2;
localparam int PP_FAIL = 3;

typedef int pp_fields_t[PPC_FIELDS];

typedef struct {
  string name;
  pp_fields_t f;
  sqe_t e;
  longint unsigned image[READS_MAX];
} pp_frame_t;

string pp_cases_file = "dv/tests/cases/pp_frames.txt";

// Registers as the block holds them
int pp_wmax_now = 0;
int pp_cap_now = 30;
int pp_ms_cap_now = 30;
int pp_ms_offset_now = 2;

// SETUP AND LIMITS
task automatic pp_reset_state();
  pp_wmax_now = 0;
  pp_cap_now = 30;
  pp_ms_cap_now = int'(MS_ITER_CAP_RESET);
  pp_ms_offset_now = int'(MS_OFFSET_RESET);
  dgn_dpi_tlm_set_pp(pp_wmax_now, pp_cap_now);
  dgn_dpi_tlm_set_ms_cap(pp_ms_cap_now);
  dgn_dpi_tlm_set_ms_offset(pp_ms_offset_now);
endtask

task automatic pp_setup();
  void'($value$plusargs("PP_CASES=%s", pp_cases_file));
  standard_setup();
  pp_reset_state();
  reg_expect(PP_CTRL_REG, '1, PP_CTRL_RESET, "PP_CTRL after reset");
  memory_profile(40, 90, 90);
endtask

// PP_CTRL is written with the engine stopped and idle, then the engine is enabled again
task automatic pp_ctrl_write(int wmax, int cap);
  reg_write(PP_CTRL_REG, 32'(wmax | cap << 8));
  reg_expect(PP_CTRL_REG, '1, 32'(wmax | cap << 8), "PP_CTRL read back");
  dgn_dpi_tlm_set_pp(wmax, cap);
  pp_wmax_now = wmax;
  pp_cap_now = cap;
endtask

task automatic pp_ctrl(int wmax, int cap);
  if (wmax == pp_wmax_now && cap == pp_cap_now) return;
  wait_all();
  engine_drain();
  pp_ctrl_write(wmax, cap);
  engine_enable();
endtask

task automatic pp_ms(int cap, int offset);
  if (cap == pp_ms_cap_now && offset == pp_ms_offset_now) return;
  ms_config(cap, offset);
  pp_ms_cap_now = cap;
  pp_ms_offset_now = offset;
endtask

task automatic pp_bf_cap(int cap);
  wait_all();
  reg_write(REG_BF_ITER_CAP, 32'(cap));
  dgn_dpi_tlm_set_bf_cap(cap);
endtask

// Write that must fail with PSLVERR and leave PP_CTRL as it was
task automatic pp_ctrl_refused(logic [31:0] data, string what);
  spec_write_refused(PP_CTRL_REG, data, 4'hF, what);
endtask

// CASES
function automatic int pp_slot(int mb);
  for (int s = 0; s < 3; s++) if ((dgn_dpi_code_get_cfg(s) & 32'h1F) == mb) return s;
  fail($sformatf("no default slot holds a code with MB %0d", mb));
  return 0;
endfunction

function automatic bit pp_case_exists(string name);
  pp_fields_t f;
  return dgn_dpi_pp_case(pp_cases_file, name, f) != -2;
endfunction

// A missing or malformed case fails the test. A frame that no longer gives the result its line
// states fails it too, and still runs against the model.
function automatic bit pp_load(string name, output pp_frame_t fr);
  int rc = dgn_dpi_pp_case(pp_cases_file, name, fr.f);
  fr.name = name;
  if (rc == -2) begin
    fail($sformatf("case %s is not in %s", name, pp_cases_file));
    return 1'b0;
  end
  if (rc == -1) begin
    fail($sformatf("case %s of %s is malformed", name, pp_cases_file));
    return 1'b0;
  end
  if (rc == 1) fail($sformatf("the frame of case %s does not give the result its line states", name));
  $display("tb: case %s", dgn_dpi_pp_case_line());
  return 1'b1;
endfunction

// Another frame of a case with some fields replaced, drawn by the model until it gives the
// wanted outcome
function automatic bit pp_search(string name, string fields, int want, output pp_frame_t fr);
  longint seed;
  fr.name = name;
  if (!pp_case_exists(name)) return 1'b0;
  seed = dgn_dpi_pp_case_search(pp_cases_file, name, fields, want, 40, fr.f);
  if (seed == 0) return 1'b0;
  $display("tb: searched frame %s", dgn_dpi_pp_case_line());
  return 1'b1;
endfunction

function automatic int pp_case_status(pp_fields_t f);
  if (f[PPC_OUTCOME] == PP_WRONG) return int'(ST_CRC_MISMATCH);
  if (f[PPC_CONVERGED] != 0) return int'(ST_OK);
  return int'(ST_UNCORRECTABLE);
endfunction

// Images of the frame in memory and a decode of them with a fresh destination. first and last
// of -1 take the case's stage.
function automatic void pp_place(ref pp_frame_t fr, input int first, input int last,
                                 input bit pp);
  sqe_t e;
  int s = fr.f[PPC_S];
  int m = fr.f[PPC_M];
  int nimg = fr.f[PPC_NIMG];
  int len = fr.f[PPC_LEN];
  dgn_dpi_pp_case_info(info_buf);
  e.crc = 32'(dgn_dpi_crc32(info_buf, s + m));
  for (int k = 0; k < nimg; k++) begin
    dgn_dpi_pp_case_image(k, image_buf);
    u_flash.reads[k] = image_buf;
  end
  u_flash.page_len = len;
  u_flash.read_count = nimg;
  u_flash.place(e.img0, e.imglist);
  fr.image[0] = e.img0;
  for (int k = 1; k < nimg; k++) fr.image[k] = list_entry(e.imglist, k);
  e.opcode = int'(OP_DECODE);
  e.slot = pp_slot(fr.f[PPC_MB]);
  e.first = first < 0 ? fr.f[PPC_STAGE] : first;
  e.last = last < 0 ? fr.f[PPC_STAGE] : last;
  e.nimg = nimg;
  e.sched = 0;
  e.size = s / 512 - 1;
  e.mq = m / 8;
  e.pq = fr.f[PPC_P] / 8;
  e.llr = 32'(fr.f[PPC_LLR]);
  e.pp = int'(pp);
  e.cid = new_cid();
  e.dst = alloc(s + m);
  mem_fill_random(e.dst, s + m);
  fr.e = e;
endfunction

// The same images with other stages or PP, and a fresh destination
function automatic sqe_t pp_again(sqe_t e, int first, int last, bit pp);
  int len = 512 * (e.size + 1) + 8 * e.mq;
  e.cid = new_cid();
  e.first = first;
  e.last = last;
  e.pp = int'(pp);
  e.dst = alloc(len);
  mem_fill_random(e.dst, len);
  return e;
endfunction

// The case's images placed again for a job that may run beside another job of the case, because
// a job must not complete while a read of its images is outstanding, whoever issued it
function automatic bit pp_fresh(string name, int first, int last, bit pp, output pp_frame_t fr);
  if (!pp_load(name, fr)) return 1'b0;
  pp_place(fr, first, last, pp);
  return 1'b1;
endfunction

// Caps and offset of the case, and the PP_CTRL given
task automatic pp_config(pp_frame_t fr, int wmax, int ppcap);
  pp_ms(fr.f[PPC_CAP], fr.f[PPC_OFFSET]);
  pp_ctrl(wmax, ppcap);
endtask

// The model's outcome of an entry with the registers in force
function automatic int pp_predict(sqe_t e, output int stage, output int iterations,
                                  output int pp, output int weight, output int syndrome);
  sqe_pack(e);
  dgn_dpi_tlm_mem_write(PREDICT_ADDR, sqe_buf, 64);
  return dgn_dpi_tlm_predict_pp(PREDICT_ADDR, stage, iterations, pp, weight, syndrome);
endfunction

// Submits the entry with the case's caps and the PP_CTRL given. When the job is the case's own
// (its stage alone, its limits, PP set), the model's prediction from memory must agree with the
// result of the case's rebuild.
task automatic pp_submit(pp_frame_t fr, sqe_t e, int wmax, int ppcap);
  int stage;
  int iterations;
  int pp;
  int weight;
  int syndrome;
  int status;
  pp_config(fr, wmax, ppcap);
  status = pp_predict(e, stage, iterations, pp, weight, syndrome);
  pp_expected[e.cid] = pp;
  if (e.first == fr.f[PPC_STAGE] && e.last == e.first && e.pp != 0 &&
      status != int'(ST_READ_ERROR) && status != int'(ST_WRITE_ERROR) &&
      wmax == fr.f[PPC_WMAX] && ppcap == fr.f[PPC_PPCAP] &&
      (status != pp_case_status(fr.f) || pp != fr.f[PPC_PP] ||
       iterations != fr.f[PPC_ITERATIONS] || syndrome != fr.f[PPC_SYNDROME] ||
       weight != fr.f[PPC_WEIGHT]))
    fail($sformatf("%s: the model predicts status %0d PP %0d weight %0d iterations %0d syndrome %0d from memory, the case's rebuild PP %0d weight %0d iterations %0d syndrome %0d",
                   fr.name, status, pp, weight, iterations, syndrome, fr.f[PPC_PP],
                   fr.f[PPC_WEIGHT], fr.f[PPC_ITERATIONS], fr.f[PPC_SYNDROME]));
  submit(e);
endtask

// The completion of cid has the status, PP flag and stage a test meant to reach (-1: any). The
// model checks every other field and every destination byte.
function automatic void pp_expect(int cid, int status, int pp, string what, int stage = -1);
  logic [127:0] c;
  if (!cpl_entry.exists(cid)) begin
    fail($sformatf("%s: CID %0d has no completion", what, cid));
    return;
  end
  c = cpl_entry[cid];
  if (int'(c[19:16]) != status || (pp >= 0 && int'(c[22]) != pp) ||
      (stage >= 0 && int'(c[21:20]) != stage))
    fail($sformatf("%s: CID %0d completed with status %0d PP %0d stage %0d, expected status %0d PP %0d stage %0d",
                   what, cid, c[19:16], c[22], c[21:20], status, pp, stage));
  else
    $display("tb: %s: status %0d stage %0d PP %0d weight %0d iterations %0d syndrome %0d",
             what, c[19:16], c[21:20], c[22], c[124:120], c[119:112], c[60:48]);
endfunction

// A case run as itself, alone
task automatic pp_run_case(string name, output int cid);
  pp_frame_t fr;
  cid = -1;
  if (!pp_load(name, fr)) return;
  pp_place(fr, -1, -1, 1'b1);
  pp_submit(fr, fr.e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
  cid = fr.e.cid;
  wait_all();
  pp_expect(cid, pp_case_status(fr.f), fr.f[PPC_PP], name);
endtask

// STAT_PP_RUNS and STAT_PP_RESCUES against the model's bounds, and at least the runs a test
// meant to reach
task automatic pp_stats_check(int runs_min, int rescues_min);
  string names[2] = '{"STAT_PP_RUNS", "STAT_PP_RESCUES"};
  int least[2];
  least[0] = runs_min;
  least[1] = rescues_min;
  for (int k = 0; k < 2; k++) begin
    logic [31:0] value;
    int lo;
    int hi;
    dgn_dpi_tlm_stat_bounds(PP_STAT_FIRST + k, lo, hi);
    reg_read(STAT_PP_RUNS_REG + 16'(4 * k), value);
    $display("tb: %s reads %0d, model %0d..%0d", names[k], value, lo, hi);
    if (value < 32'(lo) || value > 32'(hi))
      fail($sformatf("%s reads %0d, expected %0d..%0d", names[k], value, lo, hi));
    if (lo < least[k]) fail($sformatf("%s: the model counts %0d, the test meant at least %0d",
                                      names[k], lo, least[k]));
  end
endtask

// BUS VIEW OF A JOB'S IMAGES
function automatic int pp_len(pp_frame_t fr);
  return fr.f[PPC_LEN];
endfunction

// Read bursts of one pass over the frame's images
function automatic int pp_bursts(pp_frame_t fr);
  int n = 0;
  for (int k = 0; k < fr.f[PPC_NIMG]; k++) n += image_bursts(fr.image[k], pp_len(fr));
  return n;
endfunction

function automatic void pp_watch(pp_frame_t fr);
  watch_clear();
  for (int k = 0; k < fr.f[PPC_NIMG]; k++) begin
    watch_lo.push_back(fr.image[k]);
    watch_hi.push_back(fr.image[k] + 64'(pp_len(fr)));
  end
endfunction

task automatic pp_wait_rlast(int unsigned count, int unsigned limit, string what);
  longint unsigned start = cycle;
  while (watch_rlast < count) begin
    @(posedge clk_i);
    if (cycle - start > 64'(limit)) begin
      fail($sformatf("%s: %0d of %0d image bursts read in %0d cycles", what, watch_rlast, count,
                     limit));
      break;
    end
  end
endtask

// Cycles of one iteration of the frame's code view, and E with it
function automatic int pp_edges(pp_frame_t fr);
  int n_info = (fr.f[PPC_S] + fr.f[PPC_M] + 31) / 32;
  return 4 * n_info + 3 + 2 * (fr.f[PPC_MB] - 1);
endfunction

function automatic int pp_iteration_cycles(pp_frame_t fr);
  return 2 * (pp_edges(fr) + 16 * fr.f[PPC_MB]);
endfunction

// RESCUES
task automatic test_pp_rescue();
  pp_frame_t fr;
  int cid;
  pp_setup();
  pp_run_case("rescue_hard", cid);
  pp_run_case("rescue_soft", cid);

  // The hard frame again, reached from a failed bit-flipping stage. Bit flipping corrects the
  // frame at its reset cap, so the cap is 1 for this job.
  if (pp_load("rescue_hard", fr)) begin
    pp_bf_cap(1);
    pp_place(fr, 0, 1, 1'b1);
    pp_submit(fr, fr.e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
    wait_all();
    pp_expect(fr.e.cid, int'(ST_OK), 1, "rescue_hard after bit flipping", 1);
    pp_bf_cap(int'(BF_ITER_CAP_RESET));
  end
  finish_checks();
  pp_stats_check(3, 3);
endtask

// RE-DECODES THAT FAIL OR MISCORRECT
task automatic test_pp_fail();
  int cid;
  int rescues = 0;
  bit fr_found = 1'b0;
  pp_frame_t fr;
  pp_setup();
  pp_run_case("no_rescue", cid);
  if (!pp_case_exists("wrong_codeword")) begin
    fr_found = pp_search("no_rescue", "", PP_WRONG, fr);
    if (fr_found) begin
      pp_place(fr, -1, -1, 1'b1);
      pp_submit(fr, fr.e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
      wait_all();
      pp_expect(fr.e.cid, int'(ST_CRC_MISMATCH), 1, "wrong codeword found from no_rescue");
    end
  end
  if (pp_case_exists("wrong_codeword")) begin
    pp_run_case("wrong_codeword", cid);
  end else if (!fr_found) begin
    $display("tb: SKIPPED the wrong codeword: %s holds no wrong_codeword case, and 40 frames drawn from no_rescue held none",
             pp_cases_file);
  end

  // a rescue after them, so that the statistics count one of each
  if (pp_case_exists("rescue_hard")) begin
    pp_run_case("rescue_hard", cid);
    rescues = 1;
  end
  finish_checks();
  pp_stats_check(1 + rescues + int'(pp_case_exists("wrong_codeword")) + int'(fr_found), rescues);
endtask

// NOT TRIGGERED
task automatic test_pp_off();
  pp_frame_t fr;
  sqe_t e;
  int stage;
  int iterations;
  int pp;
  int weight;
  int syndrome;
  int status;
  pp_setup();

  if (pp_load("rescue_hard", fr)) begin
    int w = fr.f[PPC_WEIGHT];
    pp_place(fr, -1, -1, 1'b1);

    // the weight one above PP_WMAX
    if (w > 1) begin
      e = pp_again(fr.e, fr.e.first, fr.e.last, 1'b1);
      pp_submit(fr, e, w - 1, fr.f[PPC_PPCAP]);
      wait_all();
      pp_expect(e.cid, int'(ST_UNCORRECTABLE), 0, $sformatf("weight %0d over PP_WMAX %0d", w, w - 1));
    end else begin
      fail("rescue_hard has weight 1, so no PP_WMAX lies below it");
    end

    // PP clear in the descriptor, then PP_WMAX = 0
    e = pp_again(fr.e, fr.e.first, fr.e.last, 1'b0);
    pp_submit(fr, e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
    wait_all();
    pp_expect(e.cid, int'(ST_UNCORRECTABLE), 0, "PP clear in the descriptor");
    e = pp_again(fr.e, fr.e.first, fr.e.last, 1'b1);
    pp_submit(fr, e, 0, fr.f[PPC_PPCAP]);
    wait_all();
    pp_expect(e.cid, int'(ST_UNCORRECTABLE), 0, "PP_WMAX 0");

    // bit flipping alone on the hard frame, with PP set and a cap of 1 that it fails at
    pp_bf_cap(1);
    e = pp_again(fr.e, 0, 0, 1'b1);
    pp_config(fr, 16, fr.f[PPC_PPCAP]);
    status = pp_predict(e, stage, iterations, pp, weight, syndrome);
    $display("tb: bit flipping alone on rescue_hard: status %0d, weight %0d", status, syndrome);
    if (status != int'(ST_UNCORRECTABLE))
      fail("bit flipping converges on rescue_hard, so the bit-flipping job shows nothing");
    pp_submit(fr, e, 16, fr.f[PPC_PPCAP]);
    wait_all();
    pp_expect(e.cid, int'(ST_UNCORRECTABLE), 0, "bit-flipping job with PP set", 0);
    pp_bf_cap(int'(BF_ITER_CAP_RESET));
  end

  // weight 17 with PP_WMAX = 16, and weight 6 with PP_WMAX = 5
  begin
    int cid;
    pp_run_case("w17", cid);
    if (cid >= 0) pp_expect(cid, int'(ST_UNCORRECTABLE), 0, "w17");
    pp_run_case("w6_wmax5", cid);
    if (cid >= 0) pp_expect(cid, int'(ST_UNCORRECTABLE), 0, "w6_wmax5");
  end

  // A hard stage below LAST fails and escalates, and only the soft stage post-processes
  if (pp_load("rescue_soft", fr)) begin
    sqe_t hard;
    pp_place(fr, 1, 2, 1'b1);
    hard = pp_again(fr.e, 1, 1, 1'b1);
    pp_config(fr, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
    status = pp_predict(hard, stage, iterations, pp, weight, syndrome);
    $display("tb: hard stage alone on rescue_soft: status %0d, weight %0d, would post-process %0d",
             status, syndrome, pp);
    if (status != int'(ST_UNCORRECTABLE))
      fail("the hard stage converges on rescue_soft, so nothing escalates");
    pp_submit(fr, fr.e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
    wait_all();
    pp_expect(fr.e.cid, pp_case_status(fr.f), fr.f[PPC_PP], "hard stage escalating to soft", 2);
  end

  // an encode ignores PP
  e = make_encode(1, 7, 8, 0);
  e.pp = 1;
  submit(e);
  wait_all();
  pp_expect(e.cid, int'(ST_OK), 0, "encode with PP set");
  finish_checks();
  pp_stats_check(1, 0);
endtask

// LIMITS AND GEOMETRY
// MB of a name that ends in a rate, else 0
function automatic int pp_name_mb(string name);
  string rate;
  if (name.len() < 5) return 0;
  rate = name.substr(name.len() - 4, name.len() - 1);
  if (rate == "r867") return 20;
  if (rate == "r890") return 16;
  if (rate == "r915") return 12;
  return 0;
endfunction

task automatic test_pp_limits();
  string names[$] = '{"w16", "w17", "all_groups", "two_rows_col", "short_partial",
                      "heavy_short_r867", "heavy_short_r890", "heavy_short_r915", "punct_r867",
                      "punct_r890", "punct_r915", "w5_wmax5", "pp_cap1"};
  int runs = 0;
  pp_setup();
  foreach (names[i]) begin
    pp_frame_t fr;
    string name = names[i];
    if (!pp_load(name, fr)) continue;

    // the predicate of each name, as far as the line shows it
    if (name == "w16" && (fr.f[PPC_WEIGHT] != 16 || fr.f[PPC_PP] != 1))
      fail($sformatf("w16: weight %0d, PP %0d", fr.f[PPC_WEIGHT], fr.f[PPC_PP]));
    if (name == "w17" && (fr.f[PPC_SYNDROME] != 17 || fr.f[PPC_PP] != 0 || fr.f[PPC_WMAX] != 16))
      fail($sformatf("w17: weight %0d, PP %0d, PP_WMAX %0d", fr.f[PPC_SYNDROME], fr.f[PPC_PP],
                     fr.f[PPC_WMAX]));
    if (name != "w17" && fr.f[PPC_PP] != 1) fail($sformatf("%s does not post-process", name));
    if (name.substr(0, 4) == "heavy" && (fr.f[PPC_S] != 512 || fr.f[PPC_M] != 0))
      fail($sformatf("%s: S %0d, M %0d", name, fr.f[PPC_S], fr.f[PPC_M]));
    if (name == "short_partial" && (fr.f[PPC_S] != 512 || fr.f[PPC_M] != 8))
      fail($sformatf("short_partial: S %0d, M %0d", fr.f[PPC_S], fr.f[PPC_M]));
    if (name.substr(0, 4) == "punct" && fr.f[PPC_P] != 256)
      fail($sformatf("%s: P %0d", name, fr.f[PPC_P]));
    if (pp_name_mb(name) != 0 && fr.f[PPC_MB] != pp_name_mb(name))
      fail($sformatf("%s is on the code with MB %0d", name, fr.f[PPC_MB]));

    pp_place(fr, -1, -1, 1'b1);
    pp_submit(fr, fr.e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
    wait_all();
    pp_expect(fr.e.cid, pp_case_status(fr.f), fr.f[PPC_PP], name);
    runs += fr.f[PPC_PP];
  end
  finish_checks();
  pp_stats_check(runs, 0);
endtask

// Every listed check in one row. The case flips sixteen parity chains in a clean frame, which
// leave their checks in row m, the middle row of p0, and the stage stops with them there.
task automatic test_pp_one_row();
  pp_frame_t fr;
  int rows[PP_LIST];
  int bits[PP_LIST];
  pp_setup();
  if (pp_load("one_row", fr)) begin
    int middle = int'(dgn_dpi_code_get_cfg(pp_slot(fr.f[PPC_MB])) >> 8) & 31;
    int listed = dgn_dpi_pp_case_list(rows, bits);
    int lists_before = pp_rtl_lists;

    // the model's list
    if (fr.f[PPC_PP] != 1) fail("one_row does not post-process");
    if (listed < 2 || listed != fr.f[PPC_WEIGHT])
      fail($sformatf("one_row: the model lists %0d checks at weight %0d", listed,
                     fr.f[PPC_WEIGHT]));
    for (int k = 0; k < listed && k < PP_LIST; k++) begin
      if (rows[k] != middle)
        fail($sformatf("one_row: listed check %0d is in row %0d, row m is %0d", k, rows[k],
                       middle));
    end
    $display("tb: one_row: the model lists %0d checks, all in row m = %0d", listed, middle);

    pp_place(fr, -1, -1, 1'b1);
    pp_submit(fr, fr.e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
    wait_all();
    pp_expect(fr.e.cid, pp_case_status(fr.f), fr.f[PPC_PP], "one_row");

`ifndef GATE_LEVEL
    // the engine's list against the model's
    if (pp_rtl_lists != lists_before + 1) begin
      fail($sformatf("one_row: the engine took %0d lists, expected 1", pp_rtl_lists - lists_before));
    end else begin
      if (pp_rtl_count != listed)
        fail($sformatf("one_row: the engine lists %0d checks, the model %0d", pp_rtl_count, listed));
      for (int k = 0; k < listed && k < PP_LIST; k++) begin
        if (pp_rtl_row[k] != rows[k] || pp_rtl_bit[k] != bits[k])
          fail($sformatf("one_row: entry %0d of the engine is (%0d, %0d), the model's (%0d, %0d)",
                         k, pp_rtl_row[k], pp_rtl_bit[k], rows[k], bits[k]));
      end
      $display("tb: one_row: the engine's list of %0d entries matches the model's", pp_rtl_count);
    end
`endif
  end
  finish_checks();
  pp_stats_check(1, 0);
endtask

// PARITY CHAIN ON HARD INPUT
// A chain at one lane leaves a single unsatisfied check, in row m, of an otherwise clean frame.
// The jobs decode it with PP clear, and every expected figure comes from the model.
localparam logic [31:0] CHAIN_LLR = 32'hB3B9_8013;  // hard entries +8 and -8
localparam int CHAIN_BITS = 16;

// A stage that ran bit-exact with the model through passes in which minima without their
// limit would have driven a posterior past +-63 and the limited table kept it within range
int unsigned chain_limit_kept = 0;
`DGN_COVER(MsLimitKeptPosterior_C, chain_limit_kept != $past(chain_limit_kept))

task automatic chain_run(string name, int first, int cap, string what);
  pp_frame_t fr;
  byte unsigned clean[IMAGE_MAX];
  int stage;
  int iterations;
  int pp;
  int weight;
  int syndrome;
  int status;
  int flips = 0;
  int slot;
  int unsatisfied;
  int wrong;
  int limit_kept;
  int unsigned errors_before = errors;
  dgn_status_e outcome;
  if (!pp_load(name, fr)) return;

  // the frame: one chain on a clean 4 KiB + 64 B rate-0.890 image, hard input, PP off
  if (fr.f[PPC_MB] != 16 || fr.f[PPC_S] != 4096 || fr.f[PPC_M] != 64 || fr.f[PPC_P] != 0 ||
      fr.f[PPC_STAGE] != 1 || fr.f[PPC_CAP] != cap || fr.f[PPC_OFFSET] != int'(MS_OFFSET_RESET) ||
      fr.f[PPC_WMAX] != 0 || fr.f[PPC_PP] != 0 || 32'(fr.f[PPC_LLR]) != CHAIN_LLR)
    fail($sformatf("%s: the line is not a hard rate-0.890 4 KiB + 64 B frame with cap %0d, offset %0d, PP_WMAX 0 and LLR word %h",
                   name, cap, MS_OFFSET_RESET, CHAIN_LLR));
  slot = pp_slot(fr.f[PPC_MB]);
  dgn_dpi_pp_case_info(info_buf);
  dgn_dpi_pp_case_image(0, image_buf);
  dgn_dpi_encode(slot, fr.f[PPC_S], fr.f[PPC_M], fr.f[PPC_P], info_buf, clean);
  for (int b = 0; b < fr.f[PPC_LEN]; b++) flips += $countones(image_buf[b] ^ clean[b]);
  unsatisfied = dgn_dpi_syndrome_weight(slot, fr.f[PPC_S], fr.f[PPC_M], fr.f[PPC_P], image_buf);
  if (flips != CHAIN_BITS || unsatisfied != 1)
    fail($sformatf("%s: the image differs from the codeword in %0d bits with %0d unsatisfied checks, expected %0d and 1",
                   name, flips, unsatisfied, CHAIN_BITS));

  // The model's outcome from memory must be the case's own, after a failed bit-flipping stage
  // too, because the hard stage reads the same image afresh.
  pp_place(fr, first, 1, 1'b0);
  pp_config(fr, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
  if (first == 0) begin
    sqe_t bf = pp_again(fr.e, 0, 0, 1'b0);
    status = pp_predict(bf, stage, iterations, pp, weight, syndrome);
    $display("tb: %s: the model ends bit flipping alone with status %0d after %0d iterations, syndrome weight %0d",
             what, status, iterations, syndrome);
  end
  status = pp_predict(fr.e, stage, iterations, pp, weight, syndrome);
  if (stage != 1)
    fail($sformatf("%s: the model ends the job at stage %0d, so the hard stage does not run",
                   what, stage));
  if (status != pp_case_status(fr.f) || iterations != fr.f[PPC_ITERATIONS] ||
      syndrome != fr.f[PPC_SYNDROME] || pp != 0)
    fail($sformatf("%s: the model predicts status %0d iterations %0d syndrome %0d PP %0d from memory, the case's rebuild status %0d iterations %0d syndrome %0d",
                   what, status, iterations, syndrome, pp, pp_case_status(fr.f),
                   fr.f[PPC_ITERATIONS], fr.f[PPC_SYNDROME]));
  outcome = dgn_status_e'(status);
  wrong = dgn_dpi_pp_case_wrong_bits();
  if (wrong < 0) fail($sformatf("%s: the model's decisions do not rebuild", name));
  limit_kept = dgn_dpi_pp_case_limit_kept();
  if (limit_kept < 0) fail($sformatf("%s: the model's stage does not rebuild", name));
  $display("tb: %s: the model ends the hard stage at cap %0d with %s after %0d iterations, syndrome weight %0d, %0d corrected, %0d of %0d information bits decided wrong",
           what, fr.f[PPC_CAP], outcome.name(), iterations, syndrome,
           fr.f[PPC_CORRECTED], wrong, 8 * (fr.f[PPC_S] + fr.f[PPC_M]));

  // the completion and the destination against the model
  pp_submit(fr, fr.e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
  wait_all();
  pp_expect(fr.e.cid, pp_case_status(fr.f), 0, what, 1);
  if (cpl_entry.exists(fr.e.cid)) begin
    logic [127:0] c = cpl_entry[fr.e.cid];
    if (int'(c[119:112]) != fr.f[PPC_ITERATIONS] || int'(c[60:48]) != fr.f[PPC_SYNDROME] ||
        (fr.f[PPC_CONVERGED] != 0 && int'(c[47:32]) != fr.f[PPC_CORRECTED]))
      fail($sformatf("%s: iterations %0d syndrome %0d corrected %0d, the model %0d %0d %0d", what,
                     c[119:112], c[60:48], c[47:32], fr.f[PPC_ITERATIONS],
                     fr.f[PPC_SYNDROME], fr.f[PPC_CORRECTED]));
  end

  // a stage that matched the model and whose minima limit kept posteriors within +-63
  $display("tb: %s: %0d posteriors that minima without their limit would have clipped", what,
           limit_kept);
  if (errors == errors_before && limit_kept > 0) chain_limit_kept++;
endtask


task automatic test_ms_chain();
  pp_setup();
  chain_run("chain", 1, int'(MS_ITER_CAP_RESET), "chain, hard min-sum");
  chain_run("chain", 0, int'(MS_ITER_CAP_RESET), "chain, bit flipping then hard min-sum");
  chain_run("chain_cap5", 1, 5, "chain at cap 5, hard min-sum");
  pp_ms(int'(MS_ITER_CAP_RESET), int'(MS_OFFSET_RESET));
  finish_checks();
endtask

// ERRORS, ABORTS AND PP_CTRL
// An error response on one beat of image k, armed once the stage's first reads have passed, so
// that only the re-read meets it
task automatic pp_reread_error(pp_frame_t fr, int k, string what);
  sqe_t e = pp_again(fr.e, fr.e.first, fr.e.last, 1'b1);
  int n = pp_bursts(fr);
  longint unsigned lo = fr.image[k] + 64'(32 * $urandom_range((pp_len(fr) - 1) / 32));
  wait_tags_free();
  pp_watch(fr);
  dgn_dpi_tlm_error_range_reread(lo, lo + 32);
  pp_submit(fr, e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
  pp_wait_rlast(n, 400000, what);
  if (watch_ar != n)
    fail($sformatf("%s: %0d image bursts issued when the first %0d had returned", what, watch_ar, n));
  u_mem.add_error(lo, lo + 32, 1'b0, AXI_RESP_SLVERR);
  wait_all();
  u_mem.clear_errors();
  dgn_dpi_tlm_error_clear();
  if (watch_ar <= n) fail($sformatf("%s: the job did not read its images again", what));
  pp_expect(e.cid, int'(ST_READ_ERROR), 0, what);
endtask

// Abort of a post-processing job in one phase, placed by the image reads seen on the bus:
// 0 during the re-read, 1 as the re-read's last beat arrives (erase pass), 2 some iterations
// into the re-decode
task automatic pp_abort_in(pp_frame_t fr, int phase, string what);
  logic [31:0] status;
  sqe_t e = pp_again(fr.e, fr.e.first, fr.e.last, 1'b1);
  int n = pp_bursts(fr);
  int unsigned ms_writes;
  int unsigned seen_ar;
  int unsigned seen_rlast;
  longint unsigned after_last = 0;
  int delay = 3 * pp_iteration_cycles(fr);
  wait_tags_free();
  pp_watch(fr);
  ms_writes = axi_events[EV_AW][WR_MS];
  pp_submit(fr, e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
  if (phase == 0) begin
    pp_wait_rlast(n, 400000, what);
    while (watch_ar <= n) @(posedge clk_i);
  end else begin
    pp_wait_rlast(2 * n, 800000, what);
    if (phase == 2) repeat (delay) @(posedge clk_i);
  end
  dgn_dpi_tlm_abort(e.cid, 1);
  abort_write(e.cid);
  seen_ar = watch_ar;
  seen_rlast = watch_rlast;
  if (watch_rlast_cycle.size() >= 2 * n) after_last = cycle - watch_rlast_cycle[2*n-1];
  abort_wait_decided(status);
  wait_all();
  abort_check(e.cid, status, 1'b1, what);
  pp_expect(e.cid, int'(ST_ABORTED), 0, what);
  $display("tb: %s: abort written with %0d of %0d re-read bursts issued and %0d returned, %0d cycles after the last",
           what, seen_ar - n, n, seen_rlast - n, after_last);
  case (phase)
    0: if (seen_ar <= n || seen_rlast >= 2 * n)
        fail($sformatf("%s: the abort was written outside the re-read", what));
    1: if (seen_rlast != 2 * n || after_last > 64'(pp_iteration_cycles(fr)))
        fail($sformatf("%s: the abort was written %0d cycles after the re-read", what, after_last));
    default: if (seen_rlast != 2 * n || fr.f[PPC_PPCAP] * pp_iteration_cycles(fr) < 2 * delay)
        fail($sformatf("%s: the abort does not land early in the re-decode (%0d cycles after the re-read, PP_CTRL.CAP %0d)",
                       what, after_last, fr.f[PPC_PPCAP]));
  endcase
  if (axi_events[EV_AW][WR_MS] != ms_writes) fail($sformatf("%s: the aborted job wrote", what));
  if (watch_ar > 2 * n) fail($sformatf("%s: %0d image bursts, more than two passes", what, watch_ar));
endtask

task automatic test_pp_errors();
  pp_frame_t fr;
  sqe_t e;
  pp_setup();

  // read errors in the re-read of a hard and of a soft stage
  if (pp_load("rescue_hard", fr)) begin
    pp_place(fr, -1, -1, 1'b1);
    pp_reread_error(fr, 0, "read error in the hard stage's re-read");

    // write error on the rescued output
    e = pp_again(fr.e, fr.e.first, fr.e.last, 1'b1);
    data_error(e.dst + 64'd512, 1'b1, AXI_RESP_SLVERR);
    pp_submit(fr, e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
    wait_all();
    u_mem.clear_errors();
    dgn_dpi_tlm_error_clear();
    pp_expect(e.cid, int'(ST_WRITE_ERROR), 0, "write error after a rescue");
  end
  if (pp_load("rescue_soft", fr)) begin
    pp_place(fr, -1, -1, 1'b1);
    pp_reread_error(fr, fr.f[PPC_NIMG] - 1, "read error in the soft stage's re-read");
  end

  // Aborts in each phase, on a frame whose re-decode runs to a cap of 30, long enough to abort
  // it a few iterations in
  if (pp_search("no_rescue", "pp_cap=30", PP_FAIL, fr)) begin
    pp_place(fr, -1, -1, 1'b1);
    pp_abort_in(fr, 0, "abort during the re-read");
    pp_abort_in(fr, 1, "abort at the erase pass");
    pp_abort_in(fr, 2, "abort during the re-decode");

    // PP_CTRL writes while a job is in flight, with the engine enabled and then disabled
    e = pp_again(fr.e, fr.e.first, fr.e.last, 1'b1);
    pp_submit(fr, e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
    wait_axi(EV_AR, RD_MS, 1, 200000);
    pp_ctrl_refused(32'(4 | 12 << 8), "PP_CTRL write with the engine enabled and a job in flight");
    reg_write(REG_CTRL, 32'h0);
    reg_expect(REG_STATUS, 32'h1, 32'h0, "a job in flight after CTRL.EN = 0");
    pp_ctrl_refused(32'(4 | 12 << 8), "PP_CTRL write with the engine disabled and a job in flight");
    wait_all();
    reg_poll(REG_STATUS, 32'h1, 32'h1, 20000, "idle after the job");
    engine_enable();
  end

  // enabled and idle, then disabled and idle with values out of range
  wait_all();
  reg_poll(REG_STATUS, 32'h1, 32'h1, 20000, "idle");
  pp_ctrl_refused(32'(4 | 12 << 8), "PP_CTRL write with the engine enabled and idle");
  engine_drain();
  pp_ctrl_refused(32'(17 | 12 << 8), "PP_CTRL with WMAX 17");
  pp_ctrl_refused(32'(31 | 63 << 8), "PP_CTRL with WMAX 31");
  pp_ctrl_refused(32'(16 | 0 << 8), "PP_CTRL with CAP 0");
  pp_ctrl_refused(32'h0000_0005, "PP_CTRL with CAP 0 and WMAX 5");
  // unlisted bits read 0 and ignore writes
  reg_write(PP_CTRL_REG, 32'hFFFF_CCE5);
  reg_expect(PP_CTRL_REG, '1, 32'h0000_0C05, "PP_CTRL with unlisted bits written");
  reg_write(PP_CTRL_REG, 32'(16 | 63 << 8));
  reg_expect(PP_CTRL_REG, '1, 32'(16 | 63 << 8), "PP_CTRL at the top of both ranges");
  reg_write(PP_CTRL_REG, 32'(pp_wmax_now | pp_cap_now << 8));
  engine_enable();
  finish_checks();
endtask

// RANDOM TRAFFIC WITH THE POST-PROCESSOR
task automatic test_pp_random();
  int jobs = 90;
  int predicted = 0;
  string names[$] = '{"rescue_hard", "rescue_soft", "no_rescue"};
  void'($value$plusargs("JOBS=%d", jobs));
  watchdog = 20000000;
  pp_setup();

  // PP_CTRL is set with the engine stopped, before it is enabled again. WMAX is 16 because the
  // hard and soft rescue frames stop at weight 16.
  pp_ctrl(16, $urandom_range(2, 40));
  memory_profile($urandom_range(1, 120), $urandom_range(30, 100), $urandom_range(30, 100));
  u_mem.interleave = 1'b1;
  pp_ms($urandom_range(2, 10), $urandom_range(4));
  for (int n = 0; n < jobs; n++) begin
    int kind = $urandom_range(11);
    int slot = $urandom_range(2);
    int size = $urandom_range(7);
    int mq = $urandom_range(8);
    int pq = $urandom_range(32);
    sqe_t e;
    if (kind < 2) begin
      e = make_encode(slot, size, mq, pq);
      e.pp = $urandom_range(1);
    end else if (kind == 2) begin
      e = make_decode(slot, size, mq, pq, $urandom_range(2 * BER_1E3), IMG_CHANNEL, $urandom_range(3));
      e.pp = $urandom_range(1);
    end else begin
      int first = $urandom_range(2);
      int last = $urandom_range(first, 2);
      int nimg = last == 2 ? $urandom_range(2, 5) : $urandom_range(1, 5);
      int noise = $urandom_range(19);
      img_kind_e image = noise == 0 ? IMG_ERASED : noise == 1 ? IMG_CLEAN : IMG_CHANNEL;
      e = make_stages(slot, size, mq, pq, first, last, nimg, $urandom_range(SIGMA_BF, SIGMA_SOFT + 40),
                      image, $urandom_range(3));
      if ($urandom_range(7) == 0) e.llr = $urandom;
      e.pp = $urandom_range(2) != 0;
    end
    if ($urandom_range(11) == 0) random_data_error(e);
    while (submitted - completed > 40) @(posedge clk_i);
    begin
      int stage;
      int iterations;
      int pp;
      int weight;
      int syndrome;
      void'(pp_predict(e, stage, iterations, pp, weight, syndrome));
      pp_expected[e.cid] = pp;
      predicted += pp;
    end
    submit(e);
    if ($urandom_range(14) == 0) begin
      repeat ($urandom_range(3000)) @(posedge clk_i);
      dgn_dpi_tlm_abort(e.cid, 0);
      abort_write(e.cid, 2);
    end
    if ($urandom_range(9) == 0)
      memory_profile($urandom_range(1, 120), $urandom_range(30, 100), $urandom_range(30, 100));

    // Caps and offset change only with nothing in flight. Every other time the caps of a case
    // come in, with its frame among the next jobs at every stage that reaches it.
    if (n % 30 == 29) begin
      wait_all();
      if (n % 60 == 29) begin
        string name = names[$urandom_range(names.size() - 1)];
        pp_frame_t fr;
        if (!pp_load(name, fr)) continue;
        pp_ms(fr.f[PPC_CAP], fr.f[PPC_OFFSET]);
        for (int first = 0; first <= fr.f[PPC_STAGE]; first++) begin
          int stage;
          int iterations;
          int pp;
          int weight;
          int syndrome;
          if (!pp_fresh(name, first, fr.f[PPC_STAGE], 1'b1, fr)) break;
          e = fr.e;
          void'(pp_predict(e, stage, iterations, pp, weight, syndrome));
          pp_expected[e.cid] = pp;
          predicted += pp;
          submit(e);
        end
      end else begin
        pp_ms($urandom_range(2, 10), $urandom_range(6));
      end
    end
  end
  finish_checks();
  $display("tb: %0d post-processor runs predicted, %0d completions with PP set", predicted,
           pp_runs_seen);
  if (predicted == 0) fail("the random mix ran no post-processor");
  pp_stats_check(0, 0);
endtask

// RESET IN MID-POST-PROCESS
task automatic test_pp_reset();
  pp_frame_t fr;
  logic [31:0] rdata_first;
  bit err;
  int cid;
  pp_setup();
  if (pp_search("no_rescue", "pp_cap=30", PP_FAIL, fr)) begin
    int n;
    pp_place(fr, -1, -1, 1'b1);
    n = pp_bursts(fr);
    pp_watch(fr);
    pp_submit(fr, fr.e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
    pp_wait_rlast(2 * n, 800000, "re-read before the reset");
    repeat (2 * pp_iteration_cycles(fr)) @(posedge clk_i);
    if (cpl_entry.exists(fr.e.cid)) fail("the job completed before the reset in its re-decode");
  end

  // the memory is reset with the block, as the interface requires
  consumer_pause = 1'b1;
  u_mem.check_writes = 1'b0;
  dgn_dpi_tlm_drop_unfinished();
  submitted = completed;
  dgn_dpi_tlm_stats_clear();
  u_mem.clear_error_log();
  rst_ni <= 1'b0;
  repeat (5) @(posedge clk_i);
  rst_ni <= 1'b1;
  apb_access(1'b0, PP_CTRL_REG, '0, 4'h0, rdata_first, err, 1'b1);
  if (err || rdata_first != PP_CTRL_RESET)
    fail($sformatf("PP_CTRL read in the first cycle after the reset: PSLVERR %0d, %h", err,
                   rdata_first));
  pp_reset_state();
  u_mem.check_writes = 1'b1;
  cq_clear();
  cq_head = 0;
  cq_phase = 1'b1;
  consumer_pause = 1'b0;
  reset_values_check("reset in mid-post-process");
  for (int k = 0; k < 2; k++)
    reg_expect(STAT_PP_RUNS_REG + 16'(4 * k), '1, 32'h0, "post-processor statistics after reset");
  slots_default_setup();
  rings_setup(256, 256);
  engine_enable();
  pp_run_case("rescue_hard", cid);
  finish_checks();
  pp_stats_check(1, 1);
endtask

// RELEASE BOUND
// PP_CTRL.CAP = 63 on the rate-0.867 code, on a frame whose re-decode fails. The time runs from
// the stage's last image beat to its completion write, less the re-read, which memory paces.
task automatic test_pp_bound();
  pp_frame_t fr;
  bit found;
  int n;
  int cap;
  longint unsigned busy;
  longint unsigned reread;
  longint unsigned bound;
  longint unsigned allowance;
  pp_setup();
  found = pp_load("bound_r867", fr);
  if (!found) found = pp_search("no_rescue", "mb=20 pp_wmax=16 pp_cap=63", PP_FAIL, fr);
  if (!found) found = pp_search("heavy_short_r867", "pp_wmax=16 pp_cap=63", PP_FAIL, fr);
  if (!found) found = pp_search("punct_r867", "pp_wmax=16 pp_cap=63", PP_FAIL, fr);

  // Without such a frame the bound is still measured on the frame of no_rescue, and the test
  // fails for the missing rate.
  if (!found) begin
    fail("no frame of the rate-0.867 code whose re-decode fails at PP_CTRL.CAP 63 was found");
    found = pp_search("no_rescue", "pp_wmax=16 pp_cap=63", PP_FAIL, fr);
  end
  if (!found) begin
    fail("no frame at all whose re-decode fails at PP_CTRL.CAP 63 was found");
    finish_checks();
    return;
  end
  pp_place(fr, -1, -1, 1'b1);
  n = pp_bursts(fr);
  cap = fr.f[PPC_CAP];
  wait_tags_free();
  pp_watch(fr);
  pp_submit(fr, fr.e, 16, 63);
  wait_all();
  pp_expect(fr.e.cid, int'(ST_UNCORRECTABLE), 1, "release-bound frame");
  if (watch_rlast_cycle.size() != 2 * n || watch_ar_cycle.size() != 2 * n) begin
    fail($sformatf("release bound: %0d and %0d image bursts seen, expected two passes of %0d",
                   watch_ar_cycle.size(), watch_rlast_cycle.size(), n));
  end else begin
    reread = watch_rlast_cycle[2*n-1] - watch_ar_cycle[n];
    busy = axi_event_cycle[EV_AW][WR_CPL] - watch_rlast_cycle[n-1] - reread;
    bound = 64'((cap + 63 + 1) * pp_iteration_cycles(fr) + 512);
    // two code-view builds that the reads may not hide, and the completion path
    allowance = 64'(2 * (2 * ((fr.f[PPC_S] + fr.f[PPC_M] + 31) / 32 + fr.f[PPC_MB]) + 16) +
                    CPL_PATH_CYCLES);
    $display("tb: release bound: MB %0d, S %0d, M %0d, cap %0d, PP_CTRL.CAP 63, E %0d: %0d cycles measured (re-read of %0d cycles taken out), bound %0d plus %0d for the view builds and the completion path",
             fr.f[PPC_MB], fr.f[PPC_S], fr.f[PPC_M], cap, pp_edges(fr), busy, reread, bound,
             allowance);
    if (busy > bound + allowance)
      fail($sformatf("post-processing stage released after %0d cycles, bound %0d + %0d", busy,
                     bound, allowance));
  end
  finish_checks();
endtask

// ESCALATION INTO THE SOFT STAGE
// The soft stage reached from a failed hard stage (and from bit flipping before it) decides as
// a soft-first job on the same images does, with the post-processor off and on.
task automatic pp_fields_same(sqe_t a, sqe_t b, string what);
  logic [127:0] x;
  logic [127:0] y;
  int len = 512 * (a.size + 1) + 8 * a.mq;
  if (!cpl_entry.exists(a.cid) || !cpl_entry.exists(b.cid)) begin
    fail($sformatf("%s: a completion is missing", what));
    return;
  end
  x = cpl_entry[a.cid];
  y = cpl_entry[b.cid];
  if (x[22:16] != y[22:16] || x[95:32] != y[95:32] || x[124:112] != y[124:112])
    fail($sformatf("%s: completion %h against the soft-first job's %h", what, x, y));
  if (x[19:16] == 4'(ST_OK) || x[19:16] == 4'(ST_CRC_MISMATCH)) begin
    for (int i = 0; i < len; i++) begin
      if (u_mem.read_byte(a.dst + 64'(i)) != u_mem.read_byte(b.dst + 64'(i))) begin
        fail($sformatf("%s: destination byte %0d differs from the soft-first job's", what, i));
        break;
      end
    end
  end
endtask

task automatic test_pp_escalate();
  pp_frame_t fr;
  pp_setup();
  if (pp_load("rescue_soft", fr)) begin
    pp_place(fr, 2, 2, 1'b0);
    for (int pp = 0; pp < 2; pp++) begin
      sqe_t soft_first;
      sqe_t from_hard;
      sqe_t from_bf;
      sqe_t hard = pp_again(fr.e, 1, 1, pp);
      int stage;
      int iterations;
      int pp_ran;
      int weight;
      int syndrome;
      pp_config(fr, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
      if (pp_predict(hard, stage, iterations, pp_ran, weight, syndrome) != int'(ST_UNCORRECTABLE))
        fail("the hard stage converges on rescue_soft, so nothing escalates");
      void'(pp_fresh("rescue_soft", 2, 2, pp, fr));
      soft_first = fr.e;
      void'(pp_fresh("rescue_soft", 1, 2, pp, fr));
      from_hard = fr.e;
      void'(pp_fresh("rescue_soft", 0, 2, pp, fr));
      from_bf = fr.e;
      pp_submit(fr, soft_first, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
      pp_submit(fr, from_hard, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
      pp_submit(fr, from_bf, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
      wait_all();
      pp_expect(soft_first.cid, pp ? pp_case_status(fr.f) : int'(ST_UNCORRECTABLE), pp ? fr.f[PPC_PP] : 0,
                $sformatf("soft-first job, PP %0d", pp), 2);
      pp_expect(from_hard.cid, pp ? pp_case_status(fr.f) : int'(ST_UNCORRECTABLE),
                pp ? fr.f[PPC_PP] : 0, $sformatf("soft stage after hard, PP %0d", pp), 2);
      pp_fields_same(from_hard, soft_first, $sformatf("soft stage after hard, PP %0d", pp));
      pp_fields_same(from_bf, soft_first, $sformatf("soft stage after bit flipping and hard, PP %0d", pp));
    end
  end
  finish_checks();
  pp_stats_check(2, 0);
endtask

// FAST PATH WITH A POST-PROCESSING JOB BESIDE IT
// As throughput_run, with a post-processing job ahead of the soft jobs. In the run without them
// every one of these entries names a disabled slot.
task automatic throughput_run_pp(ref sqe_t fast[$], input pp_frame_t fr, input int soft_jobs,
                                 input bit with_soft, input int sigma,
                                 output longint unsigned span, output longint unsigned total,
                                 output longint unsigned reread_at, output int pp_cid);
  longint unsigned start;
  longint unsigned first_load;
  longint unsigned last_cpl = 0;
  int unsigned loads;
  int n = pp_bursts(fr);
  sqe_t e;
  engine_drain();
  wait_all();
  engine_enable();
  pp_watch(fr);
  e = pp_again(fr.e, fr.e.first, fr.e.last, 1'b1);
  if (!with_soft) e.slot = 3;
  pp_expected[e.cid] = with_soft;
  pp_cid = e.cid;
  void'(queue_entry(e));
  for (int k = 0; k < soft_jobs; k++) begin
    e = make_stages(1 + k % 2, 7, 8, 0, 2, 2, 5, sigma);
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
  while (cpl_cycle.exists(fast[fast.size() - 1].cid) == 0 ||
         dgn_dpi_tlm_outstanding() > soft_jobs + 1)
    @(posedge clk_i);
  span = axi_event_cycle[EV_WLAST][WR_FAST] - first_load;
  foreach (fast[i])
    if (cpl_cycle.exists(fast[i].cid) && cpl_cycle[fast[i].cid] > last_cpl)
      last_cpl = cpl_cycle[fast[i].cid];
  total = last_cpl - start;
  reread_at = 0;
  if (watch_ar_cycle.size() > n && watch_ar_cycle[n] < last_cpl)
    reread_at = watch_ar_cycle[n] - first_load;
  wait_all();
endtask

// Called by test_throughput_soft with its memory timing in force. One soft job gives its place
// to the post-processing job, so the tags held are the same as in its own runs.
task automatic throughput_pp_pair(ref sqe_t fast[$], input int soft_jobs, input int sigma);
  pp_frame_t fr;
  longint unsigned span[2];
  longint unsigned total[2];
  longint unsigned reread_at[2];
  int pp_cid[2];
  if (!pp_load("no_rescue", fr)) return;
  pp_place(fr, -1, -1, 1'b1);
  wait_all();
  engine_drain();
  pp_ms(fr.f[PPC_CAP], fr.f[PPC_OFFSET]);
  if (pp_wmax_now != fr.f[PPC_WMAX] || pp_cap_now != fr.f[PPC_PPCAP])
    pp_ctrl_write(fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
  for (int k = 0; k < 2; k++)
    throughput_run_pp(fast, fr, soft_jobs - 1, k != 0, sigma, span[k], total[k], reread_at[k],
                      pp_cid[k]);
  pp_expect(pp_cid[1], pp_case_status(fr.f), fr.f[PPC_PP], "post-processing job beside the sectors");
  $display("tb: post-processing job beside the sectors: %0d cycles alone, %0d with it and %0d soft jobs, difference %0d; its re-read began %0d cycles after the first load",
           span[0], span[1], soft_jobs - 1, longint'(span[1]) - longint'(span[0]), reread_at[1]);
  if (reread_at[1] == 0)
    fail("the post-processing job did not begin its re-read before the last sector completed");
  if (span[1] != span[0])
    fail($sformatf("the bit-flipping sectors took %0d cycles with a post-processing job beside them, %0d alone",
                   span[1], span[0]));
  pp_ms(int'(MS_ITER_CAP_RESET), int'(MS_OFFSET_RESET));
endtask

// STATISTICS OF POST-PROCESSED ERRORS
// Every STAT_* register after one job, against the model, which must give one value, and against
// the decodes, runs and rescues the test meant to reach
task automatic pp_stats_exact(int decodes, int runs, int rescues, string what);
  string names[8] = '{"STAT_DECODES", "STAT_CORRECTED", "STAT_UNCORR", "STAT_CRC_FAIL",
                      "STAT_BITS", "STAT_ITERS", "STAT_PP_RUNS", "STAT_PP_RESCUES"};
  int meant[8] = '{decodes, -1, -1, -1, -1, -1, runs, rescues};
  for (int k = 0; k < 8; k++) begin
    logic [31:0] value;
    int lo;
    int hi;
    dgn_dpi_tlm_stat_bounds(k, lo, hi);
    reg_read(REG_STAT_DECODES + 16'(4 * k), value);
    $display("tb: %s: %s reads %0d, model %0d..%0d", what, names[k], value, lo, hi);
    if (lo != hi)
      fail($sformatf("%s: the model gives %s as %0d..%0d, not one value", what, names[k], lo, hi));
    else if (value != 32'(lo))
      fail($sformatf("%s: %s reads %0d, expected %0d", what, names[k], value, lo));
    if (meant[k] >= 0 && lo != meant[k])
      fail($sformatf("%s: the model counts %0d in %s, the test meant %0d", what, lo, names[k],
                     meant[k]));
  end
endtask

// Error kinds of one post-processed job
localparam int PP_ERR_NONE = 0;
localparam int PP_ERR_WRITE = 1;  // every write burst to the destination
localparam int PP_ERR_COUNT = 2;  // third read of image 0's first beat, in the count pass
localparam int PP_ERR_REREAD = 3;  // second read of that beat, in the re-read

// One job of the case on a fresh destination, with the statistics cleared before it
task automatic pp_error_job(pp_frame_t fr, int kind, string what);
  sqe_t e = pp_again(fr.e, fr.e.first, fr.e.last, 1'b1);
  int n = pp_bursts(fr);
  int len = 512 * (e.size + 1) + 8 * e.mq;
  logic [1:0] resp = $urandom_range(1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  longint unsigned beat = fr.image[0];
  int status;
  int runs;
  int rescues;

  wait_all();
  wait_tags_free();
  stat_clear();
  pp_watch(fr);
  case (kind)
    PP_ERR_WRITE: begin
      u_mem.add_error(e.dst, e.dst + 64'(len), 1'b1, resp);
      dgn_dpi_tlm_error_range(e.dst, e.dst + 64'(len), 1);
    end
    PP_ERR_COUNT: begin
      u_mem.add_error(beat, beat + 32, 1'b0, resp, 2);
      dgn_dpi_tlm_error_range_count(beat, beat + 32);
    end
    PP_ERR_REREAD: begin
      u_mem.add_error(beat, beat + 32, 1'b0, resp, 1);
      dgn_dpi_tlm_error_range_reread(beat, beat + 32);
    end
    default: ;
  endcase
  if (kind != PP_ERR_NONE) $display("tb: %s: error response %0d", what, resp);
  pp_submit(fr, e, fr.f[PPC_WMAX], fr.f[PPC_PPCAP]);
  wait_all();
  u_mem.clear_errors();
  dgn_dpi_tlm_error_clear();
  if (kind == PP_ERR_NONE ? u_mem.err_responses != 0 :
      kind == PP_ERR_WRITE ? u_mem.err_responses == 0 : u_mem.err_responses != 1)
    fail($sformatf("%s: %0d failing bursts handed out", what, u_mem.err_responses));

  status = kind == PP_ERR_NONE ? int'(ST_OK) : kind == PP_ERR_WRITE ? int'(ST_WRITE_ERROR)
                                                                    : int'(ST_READ_ERROR);
  pp_expect(e.cid, status, int'(kind == PP_ERR_NONE), what, fr.f[PPC_STAGE]);
  $display("tb: %s: %0d image bursts, %0d a pass", what, watch_ar, n);
  if (kind == PP_ERR_REREAD && (watch_ar <= n || watch_ar > 2 * n))
    fail($sformatf("%s: %0d image bursts, expected a re-read that ends the job", what, watch_ar));
  if (kind == PP_ERR_NONE && watch_ar != 3 * n)
    fail($sformatf("%s: %0d image bursts, expected the input pass, the re-read and the count pass",
                   what, watch_ar));
  if (kind == PP_ERR_WRITE && watch_ar < 2 * n)
    fail($sformatf("%s: %0d image bursts, the images were not read again", what, watch_ar));
  if (kind == PP_ERR_COUNT && watch_ar <= 2 * n)
    fail($sformatf("%s: %0d image bursts, no count pass after the re-read", what, watch_ar));

  runs = 1;
  rescues = int'(kind == PP_ERR_NONE);
  pp_stats_exact(1, runs, rescues, what);
  err_log_check();
endtask

// A rescued hard stage that then meets a write error, a read error in its count pass or a read
// error in its re-read still counts as a post-processor run. The case's stage stops at
// MS_ITER_CAP 3 with a weight within WMAX 16, and its re-decode converges within CAP 8.
task automatic test_pp_error_stats();
  pp_frame_t fr;
  pp_setup();
  if (pp_load("rescue_cap3", fr)) begin
    if (fr.f[PPC_CAP] != 3 || fr.f[PPC_WMAX] != 16 || fr.f[PPC_PPCAP] != 8 ||
        fr.f[PPC_MB] != 16 || fr.f[PPC_S] != 4096 || fr.f[PPC_M] != 64 || fr.f[PPC_P] != 0 ||
        fr.f[PPC_STAGE] != 1 || fr.f[PPC_OUTCOME] != PP_RESCUE || fr.f[PPC_WEIGHT] < 1 ||
        fr.f[PPC_WEIGHT] > 16)
      fail("case rescue_cap3 is not a hard 4 KiB + 64 B rescue at MS_ITER_CAP 3, WMAX 16 and CAP 8");
    pp_place(fr, -1, -1, 1'b1);
    pp_error_job(fr, PP_ERR_NONE, "rescue without errors");
    pp_error_job(fr, PP_ERR_WRITE, "write error on every destination burst after a rescue");
    pp_error_job(fr, PP_ERR_COUNT, "read error in the count pass after a rescue");
    pp_error_job(fr, PP_ERR_REREAD, "read error in the re-read");
  end
  finish_checks();
endtask
