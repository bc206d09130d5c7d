// CODE-TABLE WINDOW WAIT UNDER LOAD
// Wait states of a window access, from the interface specification, Code table, Read port
localparam int CT_WINDOW_WAIT_BOUND = 37;
localparam int CT_WINDOW_WAIT_IDLE = 4;

localparam logic [15:0] CT_WINDOW_END = REG_CT_WINDOW + 16'(SLOTS * CT_SLOT_STRIDE);
localparam int CT_FREE_SLOT = 3;  // disabled and unused, so its window takes writes

// Moments at which the processor starts a window access
typedef enum int {
  CT_AT_RANDOM,
  CT_AT_LOAD_AR,     // handshake of a sector's first load burst
  CT_AT_LOAD_DATA,   // first data beat of a sector
  CT_AT_VIEW_BUILD,  // a hard min-sum stage is reading image 0
  CT_AT_BACK_TO_BACK
} ct_moment_e;

bit ct_watch = 1'b0;
bit ct_idle = 1'b0;  // nothing but the window uses the table's port
ct_moment_e ct_moment = CT_AT_RANDOM;
int unsigned apb_waited = 0;
int unsigned ct_accesses = 0;
int unsigned ct_writes = 0;
int unsigned ct_over = 0;
int unsigned ct_wait_max = 0;
string ct_wait_max_what = "";
int unsigned ct_count_at[5];
int unsigned ct_max_at[5];
int unsigned ct_in_build = 0;  // accesses started during a view build
int unsigned ct_in_build_loading = 0;  // of those, with a sector's load burst outstanding
int unsigned ct_in_build_max = 0;
ct_moment_e ct_started_moment;
bit ct_started_in_build;
bit ct_started_loading;

// Sector and min-sum job addresses, so the monitors can tell bursts apart
bit ct_sector_img0[longint unsigned];
int ct_ms_mb[longint unsigned];  // image 0 of a hard min-sum job, by its MB
bit ct_ms_seen[longint unsigned];

// LOAD AND VIEW BUILD MONITOR
int unsigned load_ars = 0;
int unsigned load_lasts = 0;
bit load_in_burst = 1'b0;
int unsigned load_first_bursts[$];
int unsigned sector_ars = 0;
int unsigned sector_beats = 0;
int unsigned ms_ars = 0;
int unsigned ms_lasts = 0;
int unsigned view_builds = 0;
int unsigned view_builds_loading = 0;
bit view_build_open = 1'b0;
bit view_build_loading = 1'b0;
int unsigned view_build_lasts = 0;
int unsigned view_build_tail = 0;
longint unsigned view_build_end = 0;

always @(posedge clk_i) begin
  if (!rst_ni) begin
    load_ars = 0;
    load_lasts = 0;
    load_in_burst = 1'b0;
    load_first_bursts.delete();
    ms_ars = 0;
    ms_lasts = 0;
    view_build_open = 1'b0;
  end else begin
    // A sector starts on its image address. Loader bursts return in order, so the first beat
    // of the sector's burst follows the last beats of every burst before it.
    if (arvalid && arready && arid[3:2] == 2'(RD_LOAD)) begin
      if (ct_sector_img0.exists(longint'(araddr))) begin
        load_first_bursts.push_back(load_ars);
        sector_ars++;
      end
      load_ars++;
    end
    if (rvalid && rready && rid[3:2] == 2'(RD_LOAD)) begin
      if (!load_in_burst && load_first_bursts.size() > 0 &&
          load_first_bursts[0] == load_lasts) begin
        void'(load_first_bursts.pop_front());
        sector_beats++;
      end
      load_in_burst = !rlast;
      if (rlast) load_lasts++;
    end

    // The view is built while image 0 of the stage is read, and the part not hidden there
    // takes at most 2 x (n_info + MB) + 16 cycles more.
    if (arvalid && arready && arid[3:2] == 2'(RD_MS)) begin
      automatic longint unsigned addr = longint'(araddr);
      if (ct_ms_mb.exists(addr) && !ct_ms_seen.exists(addr)) begin
        automatic int len = 4096 + 64 + 32 * ct_ms_mb[addr];
        ct_ms_seen[addr] = 1'b1;
        view_build_open = 1'b1;
        view_build_loading = 1'b0;
        view_build_lasts = ms_ars + 32'(image_bursts(addr, len));
        view_build_tail = 2 * (KB + ct_ms_mb[addr]) + 16;
        view_build_end = 0;
        view_builds++;
      end
      ms_ars++;
    end
    if (rvalid && rready && rlast && rid[3:2] == 2'(RD_MS)) begin
      ms_lasts++;
      if (view_build_open && view_build_end == 0 && ms_lasts >= view_build_lasts)
        view_build_end = cycle + 64'(view_build_tail);
    end
    if (view_build_open && load_ars != load_lasts && !view_build_loading) begin
      view_build_loading = 1'b1;
      view_builds_loading++;
    end
    if (view_build_open && view_build_end != 0 && cycle >= view_build_end) view_build_open = 1'b0;
  end
end

// APB WAIT MONITOR
// Waits are counted at the pins: cycles of an access phase with PREADY low.
function automatic void ct_access_done(logic [15:0] addr, bit write, int unsigned waited,
                                       bit answered);
  string what;
  if (addr < REG_CT_WINDOW || addr >= CT_WINDOW_END) begin
    if (waited != 0 && !(addr >= REG_SLOT_CTRL0 && addr < REG_SLOT_CTRL0 + 16'(4 * SLOTS)) &&
        !(addr >= REG_SLOT_CFG0 && addr < REG_SLOT_CFG0 + 16'(4 * SLOTS)))
      fail($sformatf("access to register %h waited %0d cycles", addr, waited));
    return;
  end
  what = $sformatf("window %s of %h at cycle %0d, started %s%s%s", write ? "write" : "read", addr,
                   cycle, ct_started_moment.name(), ct_started_in_build ? " in a view build" : "",
                   ct_started_loading ? " with a sector loading" : "");
  ct_accesses++;
  if (write) ct_writes++;
  ct_count_at[ct_started_moment]++;
  if (waited > ct_max_at[ct_started_moment]) ct_max_at[ct_started_moment] = waited;
  if (ct_started_in_build) begin
    ct_in_build++;
    if (ct_started_loading) ct_in_build_loading++;
    if (waited > ct_in_build_max) ct_in_build_max = waited;
  end
  if (waited > ct_wait_max) begin
    ct_wait_max = waited;
    ct_wait_max_what = what;
  end
  if (!answered || waited > (ct_idle ? CT_WINDOW_WAIT_IDLE : CT_WINDOW_WAIT_BOUND)) begin
    ct_over++;
    if (ct_over <= 5)
      fail($sformatf("%s: %0d wait cycles%s, bound %0d", what, waited,
                     answered ? "" : " and no PREADY",
                     ct_idle ? CT_WINDOW_WAIT_IDLE : CT_WINDOW_WAIT_BOUND));
  end
endfunction

always @(posedge clk_i) begin
  if (!rst_ni) begin
    apb_waited = 0;
  end else if (psel && !penable) begin
    apb_waited = 0;
    ct_started_moment = ct_moment;
    ct_started_in_build = view_build_open;
    ct_started_loading = load_ars != load_lasts;
  end else if (psel && penable) begin
    if (pready) begin
      if (ct_watch) ct_access_done(paddr, pwrite, apb_waited, 1'b1);
      apb_waited = 0;
    end else begin
      apb_waited++;
    end
  end else if (apb_waited != 0) begin
    // the driver gave up on the access
    if (ct_watch) ct_access_done(paddr, pwrite, apb_waited, 1'b0);
    apb_waited = 0;
  end
end

function automatic void ct_stats_clear();
  ct_accesses = 0;
  ct_writes = 0;
  ct_wait_max = 0;
  ct_wait_max_what = "";
  ct_in_build = 0;
  ct_in_build_loading = 0;
  ct_in_build_max = 0;
  for (int k = 0; k < 5; k++) begin
    ct_count_at[k] = 0;
    ct_max_at[k] = 0;
  end
endfunction

// PROCESSOR
logic [10:0] ct_free_words[4 * KB];  // what the free slot's window must read

task automatic ct_window_access(ct_moment_e moment);
  int kind = $urandom_range(9);
  int slot = $urandom_range(SLOTS - 2);
  int word = $urandom_range(4 * KB - 1);
  logic [10:0] value = 11'($urandom);
  logic [31:0] expected;
  logic [31:0] data;
  logic [15:0] addr;
  bit write = 1'b0;
  bit err;
  if (kind < 4) begin
    expected = 32'(dgn_dpi_code_get_circ(slot, word / 4, word % 4));
  end else begin
    slot = CT_FREE_SLOT;
    write = kind >= 7;
    expected = write ? 32'(value) : 32'(ct_free_words[word]);
  end
  addr = REG_CT_WINDOW + 16'(CT_SLOT_STRIDE * slot) + 16'(4 * word);

  // The access starts at a falling edge with the bus free. Where two accesses meet at one
  // rising edge, PSEL gets nonblocking writes from both, and Verilator was seen to leave it
  // low under PENABLE.
  if (clk_i !== 1'b0) @(negedge clk_i);
  while (apb_busy) @(negedge clk_i);
  ct_moment = moment;
  apb_access(write, addr, expected, 4'hF, data, err, 1'b1);
  ct_moment = CT_AT_RANDOM;
  if (err) begin
    fail($sformatf("window %s of slot %0d word %0d failed", write ? "write" : "read", slot, word));
  end else if (write) begin
    ct_free_words[word] = value;
  end else if (data != expected) begin
    fail($sformatf("window read of slot %0d column %0d group %0d: %h, expected %h", slot,
                   word / 4, word % 4, data, expected));
  end
endtask

function automatic int unsigned ct_event_count(ct_moment_e moment);
  case (moment)
    CT_AT_LOAD_AR: return sector_ars;
    CT_AT_LOAD_DATA: return sector_beats;
    CT_AT_VIEW_BUILD: return view_builds;
    default: return 0;
  endcase
endfunction

// Waits for the monitor to see the moment, at the falling edge so that an access can start in
// the next cycle
task automatic ct_wait_event(input ct_moment_e moment, input int limit, output bit seen);
  int unsigned earlier = ct_event_count(moment);
  seen = 1'b0;
  for (int n = 0; n < limit && !seen; n++) begin
    @(negedge clk_i);
    seen = ct_event_count(moment) != earlier;
  end
endtask

bit ct_stop = 1'b0;

task automatic ct_window_processor();
  bit seen;
  while (!ct_stop) begin
    case ($urandom_range(7))
      0, 1: begin
        repeat ($urandom_range(80)) @(posedge clk_i);
        ct_window_access(CT_AT_RANDOM);
      end
      2: begin
        ct_wait_event(CT_AT_LOAD_AR, 2000, seen);
        ct_window_access(seen ? CT_AT_LOAD_AR : CT_AT_RANDOM);
      end
      3: begin
        ct_wait_event(CT_AT_LOAD_DATA, 2000, seen);
        ct_window_access(seen ? CT_AT_LOAD_DATA : CT_AT_RANDOM);
      end
      4, 5: begin
        if (!view_build_open) ct_wait_event(CT_AT_VIEW_BUILD, 500, seen);
        if (view_build_open) begin
          repeat ($urandom_range(1, 12)) begin
            if (view_build_open) ct_window_access(CT_AT_VIEW_BUILD);
            repeat ($urandom_range(20)) @(posedge clk_i);
          end
        end else begin
          ct_window_access(CT_AT_RANDOM);
        end
      end
      default: begin
        repeat ($urandom_range(2, 6)) ct_window_access(CT_AT_BACK_TO_BACK);
      end
    endcase
  end
endtask

task automatic test_ct_window_wait();
  int jobs = 128;
  int ms_every = 24;
  int ms_slots[5] = '{0, 2, 1, 0, 2};
  int fast_cids[$];
  int ms_jobs = 0;
  int fast_done = 0;
  longint unsigned start;
  longint unsigned fast_last = 0;
  real gbps;
  void'($value$plusargs("JOBS=%d", jobs));
  standard_setup();
  reg_expect(REG_SLOT_STATUS0 + 16'(4 * CT_FREE_SLOT), 32'h7F03, 32'h0,
             "free slot disabled and unused");

  // free slot filled with known words on an idle block
  ct_watch = 1'b1;
  ct_idle = 1'b1;
  for (int w = 0; w < 4 * KB; w++) begin
    ct_free_words[w] = 11'($urandom);
    reg_write(REG_CT_WINDOW + 16'(CT_SLOT_STRIDE * CT_FREE_SLOT) + 16'(4 * w),
              32'(ct_free_words[w]));
  end
  @(posedge clk_i);
  ct_idle = 1'b0;
  $display("tb: idle block, longest window wait %0d cycles over %0d accesses, bound %0d",
           ct_wait_max, ct_accesses, CT_WINDOW_WAIT_IDLE);

  // Back-to-back sectors on slot 1 with hard min-sum jobs among them, on other slots and on
  // slot 1 itself, so that views build while sectors stream in
  memory_profile(80, 70, 70);
  for (int n = 0; n < jobs && n < sq_entries - 8; n++) begin
    sqe_t e;
    if (n % ms_every == 0 && ms_jobs < 5) begin
      e = make_stages(ms_slots[ms_jobs], 7, 8, 0, 1, 1, 1, SIGMA_HARD);
      ct_ms_mb[e.img0] = dgn_dpi_code_get_cfg(ms_slots[ms_jobs]) & 32'h1F;
      ms_jobs++;
      void'(queue_entry(e));
    end
    e = make_decode(1, 7, 8, 0, BER_1E3);
    ct_sector_img0[e.img0] = 1'b1;
    fast_cids.push_back(queue_entry(e));
  end
  ct_stats_clear();
  ct_stop = 1'b0;
  start = cycle;
  fork
    ring_doorbell();
    ct_window_processor();
    begin
      wait_all();
      ct_stop = 1'b1;
    end
  join

  foreach (fast_cids[i]) begin
    if (cpl_cycle.exists(fast_cids[i])) begin
      fast_done++;
      if (cpl_cycle[fast_cids[i]] > fast_last) fast_last = cpl_cycle[fast_cids[i]];
    end
  end
  gbps = 4096.0 * real'(fast_done) / (real'(fast_last - start) * 2.5);
  $display("tb: %0d sectors in %0d cycles beside %0d hard min-sum jobs, %0d view builds seen, %0d of them with a sector loading",
           fast_done, fast_last - start, ms_jobs, view_builds, view_builds_loading);
  $display("tb: %0d window accesses (%0d writes), %0d sector load starts and %0d first beats seen",
           ct_accesses, ct_writes, sector_ars, sector_beats);
  for (int k = 0; k < 5; k++) begin
    ct_moment_e moment = ct_moment_e'(k);
    $display("tb: started %s: %0d accesses, longest wait %0d cycles", moment.name(),
             ct_count_at[k], ct_max_at[k]);
  end
  $display("tb: started in a view build: %0d accesses, %0d with a sector loading, longest wait %0d cycles",
           ct_in_build, ct_in_build_loading, ct_in_build_max);
  $display("longest window wait: %0d cycles, bound %0d (%s)", ct_wait_max, CT_WINDOW_WAIT_BOUND,
           ct_wait_max_what);
  $display("fast-path throughput: %0.2f GB/s", gbps);

  // the run must have reached every moment it aims at
  if (fast_done != fast_cids.size())
    fail($sformatf("%0d of %0d sectors completed", fast_done, fast_cids.size()));
  if (ct_count_at[CT_AT_LOAD_AR] < 8 || ct_count_at[CT_AT_LOAD_DATA] < 8 || ct_in_build < 8 ||
      ct_in_build_loading == 0 || ct_writes < 16)
    fail("too few window accesses at load starts, in view builds or as writes");
  if (gbps < 3.0) fail($sformatf("throughput %0.2f GB/s below 3.0", gbps));
  if (ct_over != 0) fail($sformatf("%0d window accesses waited longer than their bound", ct_over));

  // every word of the free slot, and a column of each default slot, on the idle block
  for (int w = 0; w < 4 * KB; w++)
    reg_expect(REG_CT_WINDOW + 16'(CT_SLOT_STRIDE * CT_FREE_SLOT) + 16'(4 * w), '1,
               32'(ct_free_words[w]), "free slot window after the run");
  for (int s = 0; s < SLOTS - 1; s++) begin
    int c = $urandom_range(KB - 1);
    for (int g = 0; g < 4; g++)
      reg_expect(REG_CT_WINDOW + 16'(CT_SLOT_STRIDE * s) + 16'(4 * (4 * c + g)), '1,
                 32'(dgn_dpi_code_get_circ(s, c, g)), "default slot window after the run");
  end
  ct_watch = 1'b0;
  finish_checks();
endtask
