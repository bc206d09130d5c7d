// ENCODER PARITY LATENCY BESIDE THE FAST PATH
// The figure of test_enc_latency (last source R beat to last parity W beat, at most 40 cycles)
// for one 4 KiB + 64 B encode at a time, while one to four fast-path decodes of 4 KiB + 64 B
// sectors at MB 16 write beside it. The fast path comes before the encoder on W, so the
// decodes are placed for their write bursts to fall into the encoder's tail: a sweep of their
// submission against the encode's in small steps, then random placements.
localparam int CONTEND_SPAN = 500;  // decodes submitted up to this many cycles from the encode
localparam int CONTEND_SECTORS = 4;  // decodes beside one encode, at most

// Sweep: every contend_step cycles from the decodes contend_early cycles ahead of the encode to
// contend_late cycles after it, each with 1 to CONTEND_SECTORS decodes submitted together
// (plusargs CONTEND_STEP, CONTEND_EARLY, CONTEND_LATE, CONTEND_RANDOM). A decode submitted well
// after the encode loads behind its source and writes some 450 cycles later, past its parity, so
// the sweep stops soon after the encode and the random placements cover the rest.
int contend_early = 500;
int contend_late = 50;
int contend_step = 5;
int contend_random = 100;  // random placements a code

// SUBMISSION AT SET CYCLES
// Jobs due in one cycle share a doorbell. A doorbell still on APB pushes the next one later,
// so each job's doorbell cycle (the end of its SQ_TAIL write) is kept, with the status the model
// expects of it.
task automatic contend_submit(sqe_t jobs[$], int at[$], ref longint unsigned rung[$],
                              ref int expected[$]);
  int order[$];
  longint unsigned t0 = cycle;
  int i = 0;
  // by cycle, ties in list order
  foreach (jobs[k]) begin
    int j = order.size();
    while (j > 0 && at[order[j-1]] > at[k]) j--;
    order.insert(j, k);
  end
  rung.delete();
  expected.delete();
  foreach (jobs[k]) begin
    rung.push_back(0);
    expected.push_back(-1);
  end
  while (i < order.size()) begin
    int batch[$];
    while (cycle - t0 < 64'(at[order[i]])) @(posedge clk_i);
    // every job whose cycle has come goes on this doorbell
    while (i < order.size() && cycle - t0 >= 64'(at[order[i]])) begin
      expected[order[i]] = dgn_dpi_tlm_expected_status(queue_entry(jobs[order[i]]));
      batch.push_back(order[i]);
      i++;
    end
    ring_doorbell();
    foreach (batch[b]) rung[batch[b]] = cycle;
  end
endtask

// RESULTS
// Fast-path sectors by the MB of the encode beside them: completion after their doorbell
int contend_sectors[int];
int contend_sector_min[int];
int contend_sector_max[int];
longint contend_sector_sum[int];
// Groups by MB * 8 + sectors: last completion after the first doorbell of the group
int contend_groups[int];
int contend_group_min[int];
int contend_group_max[int];
longint contend_group_sum[int];
int contend_tail_beats[int];  // most fast-path W beats between the last source and parity beats
int contend_dec_ok = 0;
int contend_dec_unc = 0;

function automatic void contend_keep(int key, int value, ref int n[int], ref int lo[int],
                                     ref int hi[int], ref longint sum[int]);
  if (!n.exists(key)) begin
    n[key] = 0;
    lo[key] = value;
    hi[key] = value;
    sum[key] = 0;
  end
  n[key]++;
  if (value < lo[key]) lo[key] = value;
  if (value > hi[key]) hi[key] = value;
  sum[key] += longint'(value);
endfunction

// A noun for n things (an empty string literal would print as a NUL in Verilator)
function automatic string contend_plural(int n, string noun);
  if (n == 1) return noun;
  return {noun, "s"};
endfunction

function automatic int contend_slot(int mb);
  for (int s = 0; s < 3; s++) if ((dgn_dpi_code_get_cfg(s) & 32'h1F) == mb) return s;
  fail($sformatf("no slot holds the MB %0d code", mb));
  return 0;
endfunction

// Jobs completed as they should: the encode OK, each decode at stage 0 with the model's status
function automatic void contend_status(string what, int cid, bit decode, int expected);
  if (!cpl_status.exists(cid)) begin
    fail($sformatf("%s: CID %0d has no completion", what, cid));
  end else if (!decode) begin
    if (cpl_status[cid] != int'(ST_OK))
      fail($sformatf("%s: the encode completed with status %0d", what, cpl_status[cid]));
  end else begin
    if (cpl_status[cid] != expected || cpl_stage[cid] != 0)
      fail($sformatf("%s: decode CID %0d completed with status %0d at stage %0d, expected %0d at stage 0",
                     what, cid, cpl_status[cid], cpl_stage[cid], expected));
    if (cpl_status[cid] == int'(ST_OK)) contend_dec_ok++;
    else contend_dec_unc++;
  end
endfunction

// ONE ENCODE BESIDE DECODES
// offsets: each decode's submission in cycles after the encode's (negative: before it).
// An encode slot of -1 runs the decodes alone, for reference.
task automatic contend_job(int enc_slot, int dec_slot, int offsets[$], string how);
  sqe_t jobs[$];
  int at[$];
  longint unsigned rung[$];
  int expected[$];
  int first = 0;
  int mb = enc_slot < 0 ? 0 : dgn_dpi_code_get_cfg(enc_slot) & 32'h1F;
  int len = enc_slot < 0 ? 0 : dgn_dpi_image_bytes(enc_slot, 4096, 64, 0);
  int src_beats = (4096 + 64 + 31) / 32;
  int parity_beats = (len + 31) / 32 - src_beats;
  int figure;
  int tail = 0;
  int n = offsets.size();
  longint unsigned dec_first = 0;
  longint unsigned dec_last = 0;
  string what;

  foreach (offsets[k]) if (offsets[k] < first) first = offsets[k];
  if (enc_slot >= 0) begin
    jobs.push_back(make_encode(enc_slot, 7, 8, 0));
    at.push_back(-first);
  end
  foreach (offsets[k]) begin
    jobs.push_back(make_decode(dec_slot, 7, 8, 0, BER_1E3));
    at.push_back(offsets[k] - first);
  end
  what = enc_slot < 0 ? $sformatf("%0d %s alone", n, contend_plural(n, "decode")) :
                        $sformatf("MB %0d, %0d %s %s", mb, n, contend_plural(n, "decode"), how);

  if (enc_slot >= 0) enc_watch_arm(jobs[0], 4096, 64, len);
  contend_submit(jobs, at, rung, expected);
  wait_all();
  if (enc_slot >= 0) begin
    // the doorbells as they went, after any APB access ahead of them
    string rang = "";
    for (int k = 1; k < jobs.size(); k++)
      rang = $sformatf("%s %0d", rang, longint'(rung[k]) - longint'(rung[0]));
    what = {what, " (doorbells at", rang, ")"};
    contend_status(what, jobs[0].cid, 1'b0, expected[0]);
    if (enc_watch_end(what, src_beats, parity_beats, figure)) begin
      foreach (enc_fast_w[k])
        if (enc_fast_w[k] > enc_src_last && enc_fast_w[k] < enc_parity_last) tail++;
      $display("tb: %s: source beats over %0d cycles, parity %0d cycles after the last source beat, %0d fast-path W beats between",
               what, int'(enc_src_last - enc_src_first) + 1, figure, tail);
      enc_record(mb, figure, what);
      if (!contend_tail_beats.exists(mb) || tail > contend_tail_beats[mb])
        contend_tail_beats[mb] = tail;
    end
  end

  for (int k = jobs.size() - n; k < jobs.size(); k++) begin
    contend_status(what, jobs[k].cid, 1'b1, expected[k]);
    if (!cpl_cycle.exists(jobs[k].cid)) continue;
    contend_keep(mb, int'(cpl_cycle[jobs[k].cid] - rung[k]), contend_sectors, contend_sector_min,
                 contend_sector_max, contend_sector_sum);
    if (dec_first == 0 || rung[k] < dec_first) dec_first = rung[k];
    if (cpl_cycle[jobs[k].cid] > dec_last) dec_last = cpl_cycle[jobs[k].cid];
  end
  if (dec_last > dec_first)
    contend_keep(8 * mb + n, int'(dec_last - dec_first), contend_groups, contend_group_min,
                 contend_group_max, contend_group_sum);
  repeat (20) @(posedge clk_i);
endtask

task automatic test_enc_contend();
  int dec_slot;
  int worst = 0;
  void'($value$plusargs("CONTEND_EARLY=%d", contend_early));
  void'($value$plusargs("CONTEND_LATE=%d", contend_late));
  void'($value$plusargs("CONTEND_STEP=%d", contend_step));
  void'($value$plusargs("CONTEND_RANDOM=%d", contend_random));
  standard_setup();
  memory_fixed(ENC_READ_LATENCY, ENC_WRITE_LATENCY);
  dec_slot = contend_slot(16);

  // the fast path alone, for its completion times
  for (int n = 1; n <= CONTEND_SECTORS; n++) begin
    int none[$];
    for (int k = 0; k < n; k++) none.push_back(0);
    contend_job(-1, dec_slot, none, "");
  end

  for (int slot = 0; slot < 3; slot++) begin
    // sweep: the decodes together, in steps from well ahead of the encode to after it
    for (int offset = -contend_early; offset <= contend_late; offset += contend_step) begin
      for (int n = 1; n <= CONTEND_SECTORS; n++) begin
        int offsets[$];
        for (int k = 0; k < n; k++) offsets.push_back(offset);
        contend_job(slot, dec_slot, offsets,
                    offset < 0 ? $sformatf("submitted %0d cycles before the encode", -offset) :
                                 $sformatf("submitted %0d cycles after the encode", offset));
      end
    end
    // random: each decode on its own, up to CONTEND_SPAN cycles before or after the encode
    for (int j = 0; j < contend_random; j++) begin
      int offsets[$];
      string how = "submitted at";
      repeat ($urandom_range(1, CONTEND_SECTORS)) begin
        offsets.push_back($urandom_range(2 * CONTEND_SPAN) - CONTEND_SPAN);
        how = $sformatf("%s %0d", how, offsets[$]);
      end
      contend_job(slot, dec_slot, offsets, {how, " cycles from the encode"});
    end
  end

  // SUMMARY
  for (int n = 1; n <= CONTEND_SECTORS; n++)
    if (contend_groups.exists(n))
      $display("tb: fast path alone, %0d %s: last completion %0d cycles after the doorbell",
               n, contend_plural(n, "sector"), contend_group_max[n]);
  foreach (enc_worst[mb]) begin
    string groups = "";
    for (int n = 1; n <= CONTEND_SECTORS; n++) begin
      int key = 8 * mb + n;
      if (contend_groups.exists(key))
        groups = $sformatf("%s; %0d %s %0d to %0d, mean %0d", groups, n, contend_plural(n, "sector"),
                           contend_group_min[key], contend_group_max[key],
                           int'(contend_group_sum[key] / contend_groups[key]));
    end
    $display("tb: encoder parity latency beside the fast path at MB %0d: %0d jobs, worst %0d cycles, best %0d, %0d over %0d, up to %0d fast-path W beats in the tail",
             mb, enc_jobs[mb], enc_worst[mb], enc_best[mb],
             enc_over_mb.exists(mb) ? enc_over_mb[mb] : 0, ENC_PARITY_DEADLINE,
             contend_tail_beats.exists(mb) ? contend_tail_beats[mb] : 0);
    if (contend_sectors.exists(mb))
      $display("tb: fast-path sectors beside MB %0d: %0d sectors, completion %0d to %0d cycles after their doorbell, mean %0d; last completion after the group's first doorbell%s",
               mb, contend_sectors[mb], contend_sector_min[mb], contend_sector_max[mb],
               int'(contend_sector_sum[mb] / contend_sectors[mb]), groups);
    if (enc_worst[mb] > worst) worst = enc_worst[mb];
  end
  if (enc_worst.num() != 3) fail($sformatf("%0d codes measured, expected 3", enc_worst.num()));
  $display("tb: fast-path decodes: %0d OK, %0d uncorrectable", contend_dec_ok, contend_dec_unc);
  $display("tb: encoder parity latency beside the fast path: worst %0d cycles, %0d jobs over the limit of %0d",
           worst, enc_over, ENC_PARITY_DEADLINE);
  finish_checks();
endtask
