// XOR JOBS UNDER LOAD
// Buffer of len bytes that starts `below` bytes below a 4 KiB boundary
function automatic longint unsigned alloc_across_page(int len, int below);
  longint unsigned boundary = (data_next + 64'(below) + 4095) & ~64'd4095;
  longint unsigned addr = boundary - 64'(below);
  data_next = (addr + 64'(len) + 63) & ~64'd31;
  return addr;
endfunction

// Read bursts of an XOR job as the interface counts them: one transfer per source and a list
// beat for every four entries
function automatic int xor_read_bursts(int cid, int len);
  int bursts = 0;
  longint unsigned sources[$] = xor_srcs[cid];
  foreach (sources[k]) bursts += image_bursts(sources[k], len);
  return bursts + (sources.size() + 2) / 4;
endfunction

// COVER COUNTS
typedef enum int {
  XOR_COV_MS_OVERTAKE,  // an R beat of the min-sum reader overtook an older burst of another ID
  XOR_COV_MS_INTERLEAVE,  // an R beat of the min-sum reader came between beats of another burst
  XOR_COV_WAIT_READ,  // a min-sum read burst granted after waiting at least MS_WAIT cycles
  XOR_COV_WAIT_WRITE,  // the same for a min-sum write burst
  XOR_COV_RESET_READS,  // reset while an XOR job reads its sources
  XOR_COV_RESET_OUTPUT,  // reset during an XOR job's output pass
  XOR_COVS
} xor_cov_e;
logic [XOR_COVS-1:0][31:0] xor_cov = '0;  // packed, so that the cover points can take $past

always @(posedge clk_i) begin
  if (rst_ni && rvalid && rready && rid[3:2] == 2'(RD_MS)) begin
    if (u_mem.r_overtakes) xor_cov[XOR_COV_MS_OVERTAKE] = xor_cov[XOR_COV_MS_OVERTAKE] + 1;
    if (u_mem.r_switches) xor_cov[XOR_COV_MS_INTERLEAVE] = xor_cov[XOR_COV_MS_INTERLEAVE] + 1;
  end
end

// Min-sum grants on AR and AW with their addresses, and the fast path's handshakes, while a test
// watches them
bit ms_grant_watch = 1'b0;
longint unsigned ms_ar_cycle[$];
longint unsigned ms_ar_addr[$];
longint unsigned ms_aw_cycle[$];
longint unsigned ms_aw_addr[$];
longint unsigned load_ar_cycle[$];
longint unsigned fast_aw_cycle[$];
longint unsigned cpl_aw_cycle[$];

always @(posedge clk_i) begin
  if (rst_ni && ms_grant_watch) begin
    if (arvalid && arready && arid[3:2] == 2'(RD_MS)) begin
      ms_ar_cycle.push_back(cycle);
      ms_ar_addr.push_back(64'(araddr));
    end
    if (arvalid && arready && arid[3:2] == 2'(RD_LOAD)) load_ar_cycle.push_back(cycle);
    if (awvalid && awready && awid[3:2] == 2'(WR_MS)) begin
      ms_aw_cycle.push_back(cycle);
      ms_aw_addr.push_back(64'(awaddr));
    end
    if (awvalid && awready && awid[3:2] == 2'(WR_FAST)) fast_aw_cycle.push_back(cycle);
    if (awvalid && awready && awid[3:2] == 2'(WR_CPL)) cpl_aw_cycle.push_back(cycle);
  end
end

function automatic void ms_grant_clear();
  ms_ar_cycle.delete();
  ms_ar_addr.delete();
  ms_aw_cycle.delete();
  ms_aw_addr.delete();
  load_ar_cycle.delete();
  fast_aw_cycle.delete();
  cpl_aw_cycle.delete();
endfunction

longint unsigned wait_start;  // doorbell of the latest wait-bound run

// Grants of one job's bursts on one channel, picked by address, in cycles after the doorbell
function automatic string grant_times(ref longint unsigned cycles[$], ref longint unsigned addrs[$],
                                      input longint unsigned lo[$], input longint unsigned hi[$],
                                      output longint unsigned last);
  int bursts = 0;
  longint unsigned first = 0;
  last = 0;
  foreach (cycles[i]) begin
    foreach (lo[r]) begin
      if (addrs[i] >= lo[r] && addrs[i] < hi[r]) begin
        if (bursts == 0) first = cycles[i] - wait_start;
        last = cycles[i] - wait_start;
        bursts++;
        break;
      end
    end
  end
  return $sformatf("%0d bursts granted from %0d to %0d", bursts, first, last);
endfunction

// Longest span in [from, to) without a fast-path handshake from the list
function automatic longint unsigned fast_quiet(ref longint unsigned events[$],
                                               input longint unsigned from,
                                               input longint unsigned to);
  longint unsigned last = from;
  longint unsigned quiet = 0;
  foreach (events[i]) begin
    if (events[i] < from) continue;
    if (events[i] >= to) break;
    if (events[i] - last > quiet) quiet = events[i] - last;
    last = events[i];
  end
  if (to - last > quiet) quiet = to - last;
  return quiet;
endfunction

// REORDERED READ DATA
// Read data of different IDs comes back out of order and interleaved beat by beat. An XOR job
// and a soft decode, each with a 4 KiB page boundary inside a buffer, run beside fast-path sectors.
task automatic test_xor_reorder();
  int sectors = 48;
  int jobs = 2;
  int mq = 0;
  xor_job_t xor_reorder_jobs[$];
  longint unsigned srcs[$];
  sqe_t soft_jobs[$];
  sqe_t fast[$];
  void'($value$plusargs("JOBS=%d", sectors));
  standard_setup();
  memory_profile(80, 80, 90);
  u_mem.reorder = 1'b1;
  u_mem.interleave = 1'b1;

  for (int n = 0; n < jobs; n++) begin
    // source 0 of 16 beats straddles a page, half on either side, and the second job's list
    // straddles one as well
    longint unsigned src0 = alloc_across_page(512, 32 * (8 - 3 * n));
    longint unsigned list = n == 1 ? alloc_across_page(64, 32) : 0;
    xor_reorder_jobs.push_back(xor_random(8, 0, mq, 1'b1, srcs, src0, list));

    begin
      sqe_t e = draw_job(n % 2 ? 2 : 1, 0, 0, 0, 2, 2, 3 + n, SIGMA_SOFT, 2, int'(ST_OK));
      int len = dgn_dpi_image_bytes(e.slot, 512, 0, 0);
      longint unsigned img0 = alloc_across_page(len, 32 * (4 + 5 * n));
      xor_buf_t image;
      xor_take(e.img0, len, image);
      xor_put(img0, image, len);
      e.img0 = img0;
      soft_jobs.push_back(e);
    end
  end
  for (int n = 0; n < sectors; n++) fast.push_back(make_decode(1, 7, 8, 0, BER_1E3));

  // the min-sum jobs among the first sectors
  foreach (fast[i]) begin
    void'(queue_entry(fast[i]));
    if (i % 4 == 1 && i / 4 < jobs) begin
      void'(xor_queue(xor_reorder_jobs[i/4]));
      void'(queue_entry(soft_jobs[i/4]));
    end
  end
  ring_doorbell();
  finish_checks();

  foreach (xor_reorder_jobs[n]) begin
    xor_expect_status(xor_reorder_jobs[n].cid, int'(ST_OK), "XOR job beside reordered reads");
    xor_verify(xor_reorder_jobs[n].cid);
  end
  foreach (soft_jobs[n]) xor_expect_status(soft_jobs[n].cid, int'(ST_OK), "soft decode beside reordered reads");
  $display("tb: R beats overtaking an older burst of another ID, per client (ring, load, min-sum, encoder): %0d %0d %0d %0d",
           u_mem.overtaking_beats[0], u_mem.overtaking_beats[1], u_mem.overtaking_beats[2],
           u_mem.overtaking_beats[3]);
  $display("tb: R beats interleaved with another ID's burst, per client: %0d %0d %0d %0d",
           u_mem.interleaved_beats[0], u_mem.interleaved_beats[1], u_mem.interleaved_beats[2],
           u_mem.interleaved_beats[3]);
  if (u_mem.overtaking_beats[RD_MS] == 0 || u_mem.interleaved_beats[RD_MS] == 0)
    fail("no min-sum read beat was reordered or interleaved");
  u_mem.reorder = 1'b0;
endtask

// MIN-SUM WAIT BOUND
// Slow-mode turns of each channel. The loader issues about ten bursts a sector and the result
// writer about nine, so AR and AW turns this far apart keep a fast-path burst waiting on both.
int slow_ar = 64;
int slow_r = 2;
int slow_aw = 80;
int slow_w = 2;

task automatic slow_memory(bit on);
  memory_profile(80, 100, 100);
  u_mem.in_order = on;
  u_mem.aw_wait_percent = on ? 0 : 50;
  u_mem.ar_every = on ? slow_ar : 1;
  u_mem.r_every = on ? slow_r : 1;
  u_mem.aw_every = on ? slow_aw : 1;
  u_mem.w_every = on ? slow_w : 1;
endtask

// Cycles a min-sum read burst can take in the slow mode from the moment it is ready to its last
// beat: the wait bound, a free slot of the 16 outstanding (the oldest burst's latency and beats),
// the AR turn, and its own beats behind up to 16 full bursts of the memory's in-order queue
function automatic longint unsigned read_burst_allowance();
  return MS_WAIT + 64'(slow_ar) + 64'(u_mem.read_latency + 16 * slow_r) +
         64'(u_mem.read_latency + 16 * 16 * slow_r);
endfunction

// The same for a write burst: the wait bound, the AW turn, the W beats of up to 16 bursts ahead
// of it (the burst in progress and the bursts holding the slots), its own beats and its response
function automatic longint unsigned write_burst_allowance();
  return MS_WAIT + 64'(slow_aw) + 64'(17 * 16 * slow_w) + 64'(u_mem.write_latency) + 8;
endfunction

// COMPLETION WAITS
// Cycles from a job's answer to the grant of its completion write, less the cycles that the
// bound leaves out: a completion write whose count is full waiting for the channel, and a writer
// with no write of its own waiting for a grant that cannot read its next entry for responses,
// ring room or a halt. Grants come in the order in which the writer reads its entries. No
// encode runs here, so no encoder tail adds to a single step.
localparam longint unsigned CPL_WAIT_BOUND = 64'(TAGS) * (64'(MS_WAIT) + 64'd4 + 64'(ENC_TAIL_HOLD));

bit cpl_watch = 1'b0;
longint unsigned cpl_held = 0;  // cycles left out so far
int cpl_forced = 0;  // completion writes granted by their wait count
longint unsigned cpl_last_grant = 0;
longint unsigned cpl_last_grant_held = 0;
longint unsigned cpl_step_worst = 0;  // from the later of the answer and the grant ahead
longint unsigned cpl_answer_cycle[int];
longint unsigned cpl_answer_held[int];
longint unsigned cpl_wait_gross[int];
longint unsigned cpl_wait_net[int];
int cpl_read_cids[$];

function automatic void cpl_watch_clear();
  cpl_held = 0;
  cpl_forced = 0;
  cpl_last_grant = 0;
  cpl_last_grant_held = 0;
  cpl_step_worst = 0;
  cpl_answer_cycle.delete();
  cpl_answer_held.delete();
  cpl_wait_gross.delete();
  cpl_wait_net.delete();
  cpl_read_cids.delete();
endfunction

// Sampled at the falling edge. The netlist keeps none of these names, so a gate-level run sees
// no grant and a test that needs them fails there.
`ifndef GATE_LEVEL
always @(negedge clk_i) begin
  if (rst_ni && cpl_watch) begin
    bit own;
    bit held;
    int cid;
    own = u_dut.u_job_engine.u_cq_writer.read_valid_q || u_dut.u_job_engine.u_cq_writer.req_valid_q ||
          u_dut.u_job_engine.u_cq_writer.beat_valid_q || u_dut.u_axi_mgr.u_wr.xfer_open[WR_CPL];
    held = (u_dut.u_axi_mgr.u_wr.u_issue.wait_full[WR_CPL] && !u_dut.u_axi_mgr.u_wr.grant[WR_CPL]) ||
           (u_dut.u_job_engine.u_cq_writer.issue_ptr_q != u_dut.u_job_engine.u_cq_writer.push_ptr_q &&
            !own && (!u_dut.u_job_engine.u_cq_writer.flight_ready ||
                     u_dut.u_job_engine.u_cq_writer.ring_full || u_dut.u_job_engine.u_cq_writer.halted_i));
    if (u_dut.u_job_engine.u_cq_writer.push_valid_i) begin
      cid = int'(u_dut.u_job_engine.u_cq_writer.push_cid_i);
      cpl_answer_cycle[cid] = cycle;
      cpl_answer_held[cid] = cpl_held;
    end
    if (u_dut.u_job_engine.u_cq_writer.read_valid_q)
      cpl_read_cids.push_back(int'(u_dut.u_job_engine.u_cq_writer.read_cid));
    if (u_dut.u_axi_mgr.u_wr.grant[WR_CPL]) begin
      if (u_dut.u_axi_mgr.u_wr.wait_grant) cpl_forced++;
      if (cpl_read_cids.size() == 0) begin
        fail("a completion write was granted with no entry read for it");
      end else begin
        cid = cpl_read_cids.pop_front();
        if (!cpl_answer_cycle.exists(cid)) begin
          fail($sformatf("completion write of CID %0d granted with no answer seen", cid));
        end else begin
          longint unsigned step;
          cpl_wait_gross[cid] = cycle - cpl_answer_cycle[cid];
          cpl_wait_net[cid] = cpl_wait_gross[cid] - (cpl_held - cpl_answer_held[cid]);
          step = cpl_answer_cycle[cid] > cpl_last_grant ? cpl_wait_net[cid] :
                 cycle - cpl_last_grant - (cpl_held - cpl_last_grant_held);
          if (step > cpl_step_worst) cpl_step_worst = step;
        end
      end
      cpl_last_grant = cycle;
      cpl_last_grant_held = cpl_held;
    end
    if (held) cpl_held++;
  end
end
`endif

// Bit-flipping sectors back to back with a soft decode and an XOR job queued behind the first
// sectors. Without the min-sum jobs their entries are replaced by ones that complete at fetch.
// The time is taken from the doorbell to each completion.
task automatic wait_run(ref sqe_t fast[$], input sqe_t soft_job, input xor_job_t x, input bit with_ms,
                        input int ahead, output longint unsigned span,
                        output longint unsigned soft_cycles, output longint unsigned xor_cycles,
                        output longint unsigned fast_end);
  longint unsigned start;
  longint unsigned first_load;
  int unsigned loads;
  sqe_t s = soft_job;
  xor_job_t j = x;
  longint unsigned none[$];
  engine_drain();
  wait_all();
  engine_enable();
  if (!with_ms) begin
    s.slot = 3;
    s.cid = new_cid();
    j = xor_random(0, 0, 0, 1'b0, none);
  end
  foreach (fast[i]) begin
    fast[i].cid = new_cid();
    void'(queue_entry(fast[i]));
    if (i == ahead - 1) begin
      void'(queue_entry(s));
      void'(xor_queue(j));
    end
  end
  ms_grant_clear();
  ms_grant_watch = with_ms;
  loads = axi_events[EV_AR][RD_LOAD];
  start = cycle;
  wait_start = start;
  ring_doorbell();
  while (axi_events[EV_AR][RD_LOAD] == loads) @(posedge clk_i);
  first_load = axi_event_cycle[EV_AR][RD_LOAD];
  wait_all(4000000);
  ms_grant_watch = 1'b0;
  fast_end = 0;
  foreach (fast[i])
    if (cpl_cycle.exists(fast[i].cid) && cpl_cycle[fast[i].cid] > fast_end)
      fast_end = cpl_cycle[fast[i].cid];
  span = fast_end - first_load;
  fast_end -= start;
  soft_cycles = cpl_cycle.exists(s.cid) ? cpl_cycle[s.cid] - start : 0;
  xor_cycles = cpl_cycle.exists(j.cid) ? cpl_cycle[j.cid] - start : 0;
endtask

// Gaps between consecutive grants of the bursts of one job on one channel, with the bursts
// picked by address
function automatic void grant_gaps(ref longint unsigned cycles[$], ref longint unsigned addrs[$],
                                   ref longint unsigned fast_events[$], input longint unsigned lo[$],
                                   input longint unsigned hi[$], input longint unsigned allowance,
                                   input string what, input xor_cov_e cov,
                                   output longint unsigned max_gap, output int bursts,
                                   output int waited);
  longint unsigned last = 0;
  bit have = 1'b0;
  max_gap = 0;
  bursts = 0;
  waited = 0;
  foreach (cycles[i]) begin
    bit mine = 1'b0;
    foreach (lo[r]) if (addrs[i] >= lo[r] && addrs[i] < hi[r]) mine = 1'b1;
    if (!mine) continue;
    bursts++;
    if (have) begin
      longint unsigned gap = cycles[i] - last;
      if (gap > max_gap) max_gap = gap;
      if (gap > allowance)
        fail($sformatf("%s: a burst was granted %0d cycles after the one before, allowance %0d",
                       what, gap, allowance));
      // A gap of MS_WAIT with the fast path busy throughout is the wait bound at work
      if (gap >= MS_WAIT && fast_quiet(fast_events, last, cycles[i]) < 64'(MS_WAIT / 2)) begin
        waited++;
        xor_cov[cov] = xor_cov[cov] + 1;
      end
    end
    last = cycles[i];
    have = 1'b1;
  end
endfunction

task automatic test_ms_wait();
  int sectors = 220;
  int ahead = 8;
  int xor_sources = 6;
  int xor_size = 1;
  sqe_t fast[$];
  sqe_t soft_job;
  xor_job_t x;
  longint unsigned span[2];
  longint unsigned soft_cycles[2];
  longint unsigned xor_cycles[2];
  longint unsigned fast_end[2];
  int image_len;
  int soft_reads;
  int soft_writes;
  int xor_reads;
  int xor_writes;
  int xor_len;
  longint unsigned soft_engine;
  longint unsigned xor_engine;
  longint unsigned soft_bound;
  longint unsigned xor_bound;
  longint unsigned fetch_allowance;
  longint unsigned soft_held;
  longint unsigned xor_held;
  longint unsigned cpl_worst;
  int cpl_worst_cid;
  longint unsigned last_grant;
  longint unsigned soft_last;
  longint unsigned xor_last;
  longint unsigned max_gap;
  int bursts;
  int waited;
  longint unsigned lo[$];
  longint unsigned hi[$];
  longint unsigned sources[$];
  void'($value$plusargs("JOBS=%d", sectors));
  void'($value$plusargs("SLOW_AR=%d", slow_ar));
  void'($value$plusargs("SLOW_AW=%d", slow_aw));
  void'($value$plusargs("SLOW_R=%d", slow_r));
  void'($value$plusargs("SLOW_W=%d", slow_w));
  watchdog = 20000000;
  standard_setup();
  for (int n = 0; n < sectors && n < sq_entries - 3; n++) fast.push_back(make_decode(1, 7, 8, 0, BER_1E3));
  soft_job = draw_job(2, 0, 0, 0, 2, 2, 3, SIGMA_SOFT, 2, int'(ST_OK));
  x = xor_random(xor_sources, xor_size, 0, 1'b1, sources);
  xor_len = 512 * (xor_size + 1);

  // Bursts of each job as the interface gives them. The soft stage reads the list and its
  // images, and a converged stage reads image 0 again for CORRECTED.
  image_len = dgn_dpi_image_bytes(soft_job.slot, 512, 0, 0);
  soft_reads = 1 + 2 * image_bursts(soft_job.img0, image_len);
  for (int k = 1; k < soft_job.nimg; k++) soft_reads += image_bursts(list_entry(soft_job.imglist, k), image_len);
  soft_writes = image_bursts(soft_job.dst, 512);
  xor_reads = xor_read_bursts(x.cid, xor_len);
  xor_writes = image_bursts(x.dst, xor_len);

  // The entries are fetched by the ring client, two bursts at most for the first ten entries,
  // allowed like min-sum reads. The soft stage then adds its release bound, which holds its
  // iterations and the completion path, and the XOR job, queued behind it, its engine time
  // without the memory's share.
  fetch_allowance = 2 * read_burst_allowance();
  soft_engine = fetch_allowance + 64'(soft_reads) * read_burst_allowance() +
                64'(soft_writes) * write_burst_allowance() +
                64'(ms_release_bound(soft_job.slot, 0, 0, MS_ITER_CAP_RESET));
  xor_engine = soft_engine + 64'(xor_reads) * read_burst_allowance() +
               64'(xor_writes) * write_burst_allowance() +
               64'((xor_reads + 2) * 24 + 2 * (xor_len / 32) + 64 + CPL_PATH_CYCLES);

  slow_memory(1'b1);
  cpl_watch_clear();
  cpl_watch = 1'b1;
  wait_run(fast, soft_job, x, 1'b0, ahead, span[0], soft_cycles[0], xor_cycles[0], fast_end[0]);
  wait_run(fast, soft_job, x, 1'b1, ahead, span[1], soft_cycles[1], xor_cycles[1], fast_end[1]);
  cpl_watch = 1'b0;

  // Every completion of both runs within the completion bound, the cycles it leaves out not
  // counted
  cpl_worst = 0;
  cpl_worst_cid = -1;
  foreach (cpl_wait_net[cid]) begin
    if (cpl_worst_cid < 0 || cpl_wait_net[cid] > cpl_worst) begin
      cpl_worst = cpl_wait_net[cid];
      cpl_worst_cid = cid;
    end
  end
  if (cpl_wait_net.size() != cpl_answer_cycle.size() || cpl_wait_net.size() < 2 * (fast.size() + 2) ||
      cpl_read_cids.size() != 0)
    fail($sformatf("%0d completion grants matched to %0d answers, %0d entries read and not granted",
                   cpl_wait_net.size(), cpl_answer_cycle.size(), cpl_read_cids.size()));
  if (!cpl_wait_net.exists(soft_job.cid) || !cpl_wait_net.exists(x.cid)) begin
    fail("no completion grant seen for the soft decode or the XOR job");
  end else begin
    $display("tb: completion waits of %0d jobs, longest %0d cycles (CID %0d, %0d before the cycles left out), bound 64 (MS_WAIT + 4 + ENC_TAIL_HOLD) = %0d; %0d completion writes went first after MS_WAIT",
             cpl_wait_net.size(), cpl_worst, cpl_worst_cid, cpl_wait_gross[cpl_worst_cid],
             CPL_WAIT_BOUND, cpl_forced);
    $display("tb: completion wait of the soft decode %0d cycles (%0d before the cycles left out), of the XOR job %0d (%0d)",
             cpl_wait_net[soft_job.cid], cpl_wait_gross[soft_job.cid], cpl_wait_net[x.cid],
             cpl_wait_gross[x.cid]);
    $display("tb: longest completion step %0d cycles, from the later of the answer and the grant ahead, bound MS_WAIT + 4 = %0d",
             cpl_step_worst, MS_WAIT + 4);
    if (cpl_step_worst > 64'(MS_WAIT + 4))
      fail($sformatf("a completion write was granted %0d cycles after the later of its answer and the grant ahead, bound %0d",
                     cpl_step_worst, MS_WAIT + 4));
    if (cpl_worst > CPL_WAIT_BOUND)
      fail($sformatf("the completion of CID %0d waited %0d cycles, bound %0d", cpl_worst_cid,
                     cpl_worst, CPL_WAIT_BOUND));
  end

  // A job's time: its engine bound, the completion bound with the cycles it leaves out, and its
  // own completion write as a write burst
  soft_held = cpl_wait_gross.exists(soft_job.cid) ?
              cpl_wait_gross[soft_job.cid] - cpl_wait_net[soft_job.cid] : 0;
  xor_held = cpl_wait_gross.exists(x.cid) ? cpl_wait_gross[x.cid] - cpl_wait_net[x.cid] : 0;
  soft_bound = soft_engine + CPL_WAIT_BOUND + soft_held + write_burst_allowance();
  xor_bound = xor_engine + CPL_WAIT_BOUND + xor_held + write_burst_allowance();

  $display("tb: slow memory, AR every %0d cycles, R every %0d, AW every %0d, W every %0d, %0d-cycle read latency",
           slow_ar, slow_r, slow_aw, slow_w, u_mem.read_latency);
  $display("tb: min-sum bursts counted: soft decode %0d reads %0d writes, XOR job %0d reads %0d writes; allowance a read burst %0d, a write burst %0d",
           soft_reads, soft_writes, xor_reads, xor_writes, read_burst_allowance(),
           write_burst_allowance());
  $display("tb: engine bounds %0d for the soft decode, %0d for the XOR job; completion bound %0d, and %0d and %0d cycles left out of it",
           soft_engine, xor_engine, CPL_WAIT_BOUND, soft_held, xor_held);
  $display("tb: soft decode completed %0d cycles after the doorbell, bound %0d",
           soft_cycles[1], soft_bound);
  $display("tb: XOR job completed %0d cycles after the doorbell, bound %0d", xor_cycles[1], xor_bound);
  $display("tb: last bit-flipping sector completed %0d cycles after the doorbell with the min-sum jobs",
           fast_end[1]);
  $display("tb: %0d bit-flipping sectors from the first load to the last completion: %0d cycles alone, %0d with the min-sum jobs, %0d lost (%0.1f a sector alone, %0.1f with them)",
           fast.size(), span[0], span[1], longint'(span[1]) - longint'(span[0]),
           real'(span[0]) / real'(fast.size()), real'(span[1]) / real'(fast.size()));

  lo = {soft_job.img0, soft_job.imglist};
  hi = {soft_job.img0 + 64'(image_len), soft_job.imglist + 64'd32};
  for (int k = 1; k < soft_job.nimg; k++) begin
    lo.push_back(list_entry(soft_job.imglist, k));
    hi.push_back(list_entry(soft_job.imglist, k) + 64'(image_len));
  end
  $display("tb: soft decode reads: %s", grant_times(ms_ar_cycle, ms_ar_addr, lo, hi, last_grant));
  soft_last = last_grant;
  lo = {soft_job.dst};
  hi = {soft_job.dst + 64'd512};
  $display("tb: soft decode writes: %s", grant_times(ms_aw_cycle, ms_aw_addr, lo, hi, last_grant));
  if (last_grant > soft_last) soft_last = last_grant;
  lo = {x.imglist};
  hi = {x.imglist + 64'(8 * (xor_sources - 1))};
  sources = xor_srcs[x.cid];
  foreach (sources[k]) begin
    lo.push_back(sources[k]);
    hi.push_back(sources[k] + 64'(xor_len));
  end
  $display("tb: XOR job reads: %s", grant_times(ms_ar_cycle, ms_ar_addr, lo, hi, last_grant));
  lo = {x.dst};
  hi = {x.dst + 64'(xor_len)};
  $display("tb: XOR job writes: %s", grant_times(ms_aw_cycle, ms_aw_addr, lo, hi, xor_last));
  if (soft_last > soft_engine)
    fail($sformatf("the soft decode's last burst was granted %0d cycles after the doorbell, engine bound %0d",
                   soft_last, soft_engine));
  if (xor_last > xor_engine)
    fail($sformatf("the XOR job's last burst was granted %0d cycles after the doorbell, engine bound %0d",
                   xor_last, xor_engine));
  lo.delete();
  hi.delete();
  $display("tb: completion writes granted %0d, longest span without one %0d cycles",
           cpl_aw_cycle.size(), fast_quiet(cpl_aw_cycle, wait_start, wait_start + fast_end[1]));
  xor_expect_status(soft_job.cid, int'(ST_OK), "soft decode under a saturated fast path");
  xor_expect_status(x.cid, int'(ST_OK), "XOR job under a saturated fast path");
  xor_verify(x.cid);
  if (soft_cycles[1] == 0 || soft_cycles[1] > soft_bound)
    fail($sformatf("the soft decode took %0d cycles, bound %0d", soft_cycles[1], soft_bound));
  if (xor_cycles[1] == 0 || xor_cycles[1] > xor_bound)
    fail($sformatf("the XOR job took %0d cycles, bound %0d", xor_cycles[1], xor_bound));

  // Without the wait bound the min-sum jobs would end only after the stream, so the run shows
  // nothing unless they end while sectors still stream.
  if (xor_cycles[1] >= fast_end[1] || soft_cycles[1] >= fast_end[1])
    fail($sformatf("the min-sum jobs ended at %0d and %0d cycles, not before the last sector at %0d",
                   soft_cycles[1], xor_cycles[1], fast_end[1]));

  // grants of one job's consecutive bursts, each within its allowance
  sources = xor_srcs[x.cid];
  foreach (sources[k]) begin
    lo.push_back(sources[k]);
    hi.push_back(sources[k] + 64'(xor_len));
  end
  lo.push_back(x.imglist);
  hi.push_back(x.imglist + 64'(8 * (xor_sources - 1)));
  grant_gaps(ms_ar_cycle, ms_ar_addr, load_ar_cycle, lo, hi,
             read_burst_allowance() + 64'(u_mem.read_latency + 16 * slow_r + 64),
             "XOR source reads", XOR_COV_WAIT_READ, max_gap, bursts, waited);
  $display("tb: XOR job read bursts %0d, longest gap between grants %0d cycles, %0d grants after a wait of MS_WAIT with the loader busy",
           bursts, max_gap, waited);
  if (bursts > xor_reads)
    fail($sformatf("the XOR job issued %0d read bursts, the interface allows %0d", bursts, xor_reads));
  lo = {soft_job.dst};
  hi = {soft_job.dst + 64'd512};
  grant_gaps(ms_aw_cycle, ms_aw_addr, fast_aw_cycle, lo, hi,
             write_burst_allowance() + 64, "soft decode writes", XOR_COV_WAIT_WRITE, max_gap,
             bursts, waited);
  $display("tb: soft decode write bursts %0d, longest gap %0d, %0d after a wait of MS_WAIT with fast-path writes busy",
           bursts, max_gap, waited);
  lo = {x.dst};
  hi = {x.dst + 64'(xor_len)};
  grant_gaps(ms_aw_cycle, ms_aw_addr, fast_aw_cycle, lo, hi,
             write_burst_allowance() + 64, "XOR writes", XOR_COV_WAIT_WRITE, max_gap, bursts,
             waited);
  $display("tb: XOR write bursts %0d, longest gap %0d, %0d after a wait of MS_WAIT with fast-path writes busy",
           bursts, max_gap, waited);
  $display("tb: wait-bound grants seen: %0d reads, %0d writes", xor_cov[XOR_COV_WAIT_READ],
           xor_cov[XOR_COV_WAIT_WRITE]);
  slow_memory(1'b0);
  finish_checks();
endtask

// RANDOM TRAFFIC WITH XOR JOBS
function automatic int xor_random_sources();
  int pick = $urandom_range(19);
  if (pick < 13) return $urandom_range(1, 8);
  if (pick < 18) return $urandom_range(9, 24);
  return $urandom_range(25, XOR_SOURCES_MAX);
endfunction

// An error response on one source beat, on a list beat or on the destination
function automatic void xor_random_error(xor_job_t j);
  int len = xor_bytes(j.size, j.mq);
  int target = $urandom_range(2);
  logic [1:0] resp = $urandom_range(1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  longint unsigned sources[$] = xor_srcs[j.cid];
  if (target == 1 && j.nsrc > 1) begin
    data_error(j.imglist + 64'(32 * $urandom_range((8 * (j.nsrc - 1) - 1) / 32)), 1'b0, resp);
  end else if (target == 2) begin
    data_error(j.dst + 64'(32 * $urandom_range((len - 1) / 32)), 1'b1, resp);
  end else begin
    data_error(sources[$urandom_range(j.nsrc - 1)] + 64'(32 * $urandom_range((len - 1) / 32)),
               1'b0, resp);
  end
endfunction

task automatic test_xor_random();
  int jobs = 80;
  int xor_cids[$];
  int verified_before;
  void'($value$plusargs("JOBS=%d", jobs));
  watchdog = 30000000;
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
    int cid;
    sqe_t e;
    while (submitted - completed > 40) @(posedge clk_i);
    if (kind < 4) begin
      // CHECK clear, set with the CRC of the XOR, or set with another CRC; the destination
      // is sometimes a source, which the interface allows because every read comes first
      int nsrc = xor_random_sources();
      int check = $urandom_range(2);
      longint unsigned srcs[$];
      xor_job_t j;
      j = xor_random(nsrc, size, mq, check != 0, srcs);
      if (check == 2) j.crc ^= 32'h1 << $urandom_range(31);
      if ($urandom_range(7) == 0) j.dst = srcs[$urandom_range(nsrc - 1)];
      if ($urandom_range(11) == 0) xor_random_error(j);
      xor_submit(j);
      cid = j.cid;
      xor_cids.push_back(cid);
    end else begin
      if (kind == 4) begin
        e = make_encode(slot, size, mq, pq);
      end else if (kind == 5) begin
        e = make_decode(slot, size, mq, pq, $urandom_range(2 * BER_1E3), IMG_CHANNEL, $urandom_range(3));
      end else if (kind == 6 || kind == 7) begin
        e = make_stages(slot, size, mq, pq, 0, 2, $urandom_range(2, 5),
                        $urandom_range(SIGMA_BF, SIGMA_SOFT + 40), IMG_CHANNEL, $urandom_range(3));
      end else if (kind == 8 || kind == 9) begin
        e = make_stages(slot, size, mq, pq, 2, 2, $urandom_range(2, 5),
                        $urandom_range(SIGMA_HARD, SIGMA_SOFT + 40), IMG_CHANNEL, $urandom_range(3));
      end else if (kind == 10) begin
        e = make_sweep(slot, size, mq, pq, $urandom_range(1, 5), -int'($urandom_range(200)),
                       int'($urandom_range(200)));
      end else begin
        e = make_est_clean(slot, size, mq, pq, $urandom_range(1, 5));
      end
      if (e.opcode == int'(OP_DECODE) && $urandom_range(13) == 0) random_data_error(e);
      submit(e);
      cid = e.cid;
    end
    if ($urandom_range(14) == 0) begin
      repeat ($urandom_range(3000)) @(posedge clk_i);
      dgn_dpi_tlm_abort(cid, 0);
      abort_write(cid, 2);
    end
    if ($urandom_range(9) == 0)
      memory_profile($urandom_range(1, 120), $urandom_range(30, 100), $urandom_range(30, 100));
    u_mem.reorder = $urandom_range(3) == 0;
  end
  finish_checks();
  verified_before = xor_verified;
  foreach (xor_cids[i]) xor_verify(xor_cids[i]);
  $display("tb: %0d XOR jobs, %0d destinations checked against the XOR computed here",
           xor_cids.size(), xor_verified - verified_before);
  if (xor_verified - verified_before < xor_cids.size() / 3)
    fail($sformatf("only %0d of %0d XOR jobs wrote their destination",
                   xor_verified - verified_before, xor_cids.size()));
  u_mem.reorder = 1'b0;
  ms_config(MS_ITER_CAP_RESET, MS_OFFSET_RESET);
endtask

// RESET IN MID-XOR
// The block and the memory are reset together while an XOR job is in flight. The consumer stops
// and the model drops the unfinished jobs first, as in the other reset tests.
task automatic xor_reset_now(int cid, xor_cov_e cov, int cycles);
  if (cpl_status.exists(cid)) fail($sformatf("XOR job CID %0d completed before its reset", cid));
  else xor_cov[cov] = xor_cov[cov] + 1;
  @(posedge clk_i);
  consumer_pause = 1'b1;
  // a doorbell write of the consumer still in flight would be cut by the reset
  while (apb_busy) @(posedge clk_i);
  u_mem.check_writes = 1'b0;
  dgn_dpi_tlm_drop_unfinished();
  submitted = completed;
  dgn_dpi_tlm_stats_clear();
  u_mem.clear_error_log();
  rst_ni <= 1'b0;
  repeat (cycles) @(posedge clk_i);
endtask

// Reset released with an APB access in the first cycle after it, then the block is set up again
task automatic xor_reset_release(logic [15:0] addr, logic [31:0] value, bit write);
  logic [31:0] rdata_first;
  bit err;
  rst_ni <= 1'b1;
  apb_access(write, addr, value, write ? 4'hF : 4'h0, rdata_first, err, 1'b1);
  if (err) fail($sformatf("APB access to %h in the first cycle after the reset failed", addr));
  if (!write && rdata_first != value)
    fail($sformatf("APB read of %h in the first cycle after the reset gave %h, expected %h", addr,
                   rdata_first, value));
  u_mem.check_writes = 1'b1;
  cq_clear();
  cq_head = 0;
  cq_phase = 1'b1;
  consumer_pause = 1'b0;
endtask

task automatic test_xor_reset();
  xor_job_t j;
  longint unsigned srcs[$];
  sqe_t e;
  standard_setup();
  memory_profile(60, 80, 80);

  // during the source reads, beside fast-path sectors
  j = xor_random(24, 7, 8, 1'b1, srcs);
  for (int n = 0; n < 4; n++) submit(make_decode(1, 7, 8, 0, BER_1E3));
  xor_submit(j);
  wait_axi(EV_AR, RD_MS, 6 + $urandom_range(20), 400000);
  if (axi_events[EV_AW][WR_MS] != 0) fail("the XOR job wrote before its last source was read");
  xor_reset_now(j.cid, XOR_COV_RESET_READS, 4);
  xor_reset_release(REG_VERSION, VERSION_VALUE, 1'b0);
  reset_values_check("reset during an XOR job's source reads");
  slots_default_setup();
  rings_setup(256, 256);
  engine_enable();
  j = xor_random(5, 7, 8, 1'b1, srcs);
  xor_submit(j);
  e = make_decode(0, 7, 8, 0, BER_1E3);
  submit(e);
  wait_all();
  xor_expect_status(j.cid, int'(ST_OK), "XOR job after a reset during source reads");
  xor_verify(j.cid);

  // during the output pass, after its first write burst
  begin
    int unsigned writes = axi_events[EV_AW][WR_MS];
    j = xor_random(3, 7, 8, 1'b0, srcs);
    xor_submit(j);
    wait_axi(EV_AW, WR_MS, 1, 400000);
    repeat ($urandom_range(20)) @(posedge clk_i);
    if (axi_events[EV_AW][WR_MS] - writes >= 9) fail("the XOR job's output pass ended before the reset");
  end
  xor_reset_now(j.cid, XOR_COV_RESET_OUTPUT, 3);
  xor_reset_release(REG_MS_OFFSET, 32'd6, 1'b1);
  reg_expect(REG_MS_OFFSET, '1, 32'd6, "MS_OFFSET written in the first cycle after the reset");
  reg_write(REG_MS_OFFSET, 32'(MS_OFFSET_RESET));
  reset_values_check("reset during an XOR job's output pass");
  slots_default_setup();
  rings_setup(256, 256);
  engine_enable();
  j = xor_random(9, 3, 4, 1'b1, srcs);
  xor_submit(j);
  e = make_stages(1, 7, 8, 0, 0, 2, 3, SIGMA_HARD);
  submit(e);
  submit(make_decode(2, 7, 8, 0, BER_1E3));
  finish_checks();
  xor_expect_status(j.cid, int'(ST_OK), "XOR job after a reset during the output pass");
  xor_verify(j.cid);
endtask
