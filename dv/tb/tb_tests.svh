localparam int BER_1E3 = 1000000;  // raw BER 1e-3 in errors per 10^9 bits
localparam logic [31:0] ALT_SCHED = 32'h008E_38E4;  // thresholds 4 4 3 4 3 4 3 4

// SMOKE
task automatic test_smoke();
  standard_setup();
  submit(make_encode(1, 7, 8, 0));
  submit(make_decode(1, 7, 8, 0, 0, IMG_CHANNEL));
  submit(make_decode(0, 0, 0, 0, BER_1E3));
  wait_all(200000);
  reg_expect_unmapped(16'h0130);
  finish_checks();
endtask

// ENCODER
task automatic test_encode();
  standard_setup();
  memory_profile(80, 60, 70);
  for (int slot = 0; slot < 3; slot++) begin
    submit(make_encode(slot, 7, 8, 0));
    submit(make_encode(slot, 0, 0, 32));
    for (int n = 0; n < 6; n++)
      submit(make_encode(slot, $urandom_range(7), $urandom_range(8), $urandom_range(32)));
  end
  finish_checks();
endtask

// DECODER
task automatic test_decode();
  standard_setup();
  memory_profile(80, 60, 70);
  for (int slot = 0; slot < 3; slot++) begin
    for (int n = 0; n < 6; n++) submit(make_decode(slot, 7, 8, 0, BER_1E3));
    for (int n = 0; n < 4; n++)
      submit(make_decode(slot, $urandom_range(7), $urandom_range(8), $urandom_range(32),
                         $urandom_range(2 * BER_1E3), IMG_CHANNEL, $urandom_range(3)));
  end
  finish_checks();
endtask

// GEOMETRY
// Every sector and metadata size, once without and once with puncturing, on a rotating slot
task automatic test_geometry();
  int slot = 0;
  standard_setup();
  memory_profile(20, 80, 80);
  for (int size = 0; size < 8; size++) begin
    for (int mq = 0; mq <= 8; mq++) begin
      int pq = (size + mq) % 4 == 0 ? 32 : $urandom_range(1, 32);
      submit(make_decode(slot, size, mq, 0, BER_1E3));
      submit(make_decode((slot + 1) % 3, size, mq, pq, BER_1E3));
      submit(make_encode((slot + 2) % 3, size, mq, (size + mq) % 2 == 0 ? 0 : pq));
      slot = (slot + 1) % 3;
    end
    wait_all();
  end

  // maximum shortening with puncturing at every rate
  for (int s = 0; s < 3; s++) begin
    submit(make_decode(s, 0, 0, 32, BER_1E3));
    submit(make_decode(s, 0, 0, 32, 2 * BER_1E3));
    submit(make_decode(s, 0, 0, 32, 0, IMG_CLEAN));
    submit(make_encode(s, 0, 0, 32));
  end
  finish_checks();
endtask

// ERASED SECTORS
// An erased sector fails bit flipping. Each one runs alone so its release can be timed: the
// bound allows the fetch, the load at one beat a cycle, 64 cycles an iteration up to the cap
// and a fixed margin.
task automatic erased_alone(int slot, int size, int mq, int pq, int cap);
  longint unsigned t0;
  int bound;
  int beats = (dgn_dpi_image_bytes(slot, 512 * (size + 1), 8 * mq, 8 * pq) + 31) / 32;
  wait_tags_free();
  t0 = cycle;
  submit(make_decode(slot, size, mq, pq, 0, IMG_ERASED));
  wait_all();
  bound = 2 * int'(u_mem.read_latency) + 2 * beats + 64 * cap + 600;
  if (last_cpl_cycle - t0 > longint'(bound))
    fail($sformatf("erased sector on slot %0d with cap %0d completed after %0d cycles, bound %0d",
                   slot, cap, last_cpl_cycle - t0, bound));
endtask

task automatic test_erased();
  standard_setup();
  for (int slot = 0; slot < 3; slot++) begin
    erased_alone(slot, 7, 8, 0, 20);
    erased_alone(slot, 0, 0, 32, 20);
    erased_alone(slot, $urandom_range(7), $urandom_range(8), $urandom_range(32), 20);
  end

  // the cap at both ends of its range
  reg_write(REG_BF_ITER_CAP, 32'd63);
  dgn_dpi_tlm_set_bf_cap(63);
  erased_alone(1, 7, 8, 0, 63);
  reg_write(REG_BF_ITER_CAP, 32'd1);
  dgn_dpi_tlm_set_bf_cap(1);
  erased_alone(2, 7, 8, 0, 1);
  reg_write(REG_BF_ITER_CAP, 32'd20);
  dgn_dpi_tlm_set_bf_cap(20);

  // erased sectors among ordinary ones
  memory_profile(80, 70, 80);
  for (int n = 0; n < 12; n++) begin
    if (n % 3 == 0) submit(make_decode(n % 3, 7, 8, 0, 0, IMG_ERASED));
    else submit(make_decode($urandom_range(2), 7, 8, 0, BER_1E3));
  end
  finish_checks();
  if (status_count[ST_UNCORRECTABLE] < 15)
    fail($sformatf("only %0d erased sectors failed", status_count[ST_UNCORRECTABLE]));
endtask

// ABORT
task automatic abort_write(int cid, int expect_err = 0);
  reg_write(REG_ABORT_CID, 32'(cid), expect_err);
endtask

task automatic abort_wait_decided(output logic [31:0] status);
  int unsigned n = 0;
  do begin
    reg_read(REG_ABORT_STATUS, status);
    n++;
  end while (status[ABORT_PENDING_BIT] && n < 5000);
  if (status[ABORT_PENDING_BIT]) fail("abort stays pending");
endtask

// The abort result must agree with the completion of the job it names
task automatic abort_check(int cid, logic [31:0] status, bit must_find, string what);
  if (status[31:16] != 16'(cid))
    fail($sformatf("%s: ABORT_STATUS %h names another CID than %0d", what, status, cid));
  if (!cpl_status.exists(cid)) begin
    fail($sformatf("%s: CID %0d has no completion", what, cid));
  end else if (status[ABORT_FOUND_BIT] != (cpl_status[cid] == int'(ST_ABORTED))) begin
    fail($sformatf("%s: ABORT_STATUS %h but the completion has status %0d", what, status,
                   cpl_status[cid]));
  end
  if (must_find && !status[ABORT_FOUND_BIT])
    fail($sformatf("%s: ABORT_STATUS %h, expected FOUND", what, status));
endtask

task automatic wait_tags_free();
  reg_poll(REG_STATUS, 32'h7F << STATUS_BUSY_TAGS_LSB, 32'h0, 5000, "tags free");
endtask

// Abort one job at a phase that the AXI traffic shows, and insist that it is found.
// A count of 0 waits for every read burst of the image.
task automatic abort_at_phase(axi_event_e kind, int client, int unsigned count, int delay,
                              string what);
  logic [31:0] status;
  sqe_t e = make_decode(1, 7, 8, 0, BER_1E3);
  if (count == 0) begin
    longint unsigned last = e.img0 + 64'(dgn_dpi_image_bytes(1, 4096, 64, 0)) - 1;
    count = int'((last >> 9) - (e.img0 >> 9)) + 1;
  end
  submit(e);
  wait_axi(kind, client, count);
  repeat (delay) @(posedge clk_i);
  dgn_dpi_tlm_abort(e.cid, 1);
  abort_write(e.cid);
  abort_wait_decided(status);
  wait_all();
  abort_check(e.cid, status, 1'b1, what);
endtask

task automatic test_abort();
  logic [31:0] status;
  sqe_t e;
  int cid;
  longint unsigned t0;
  int t_done;
  int t_load_done;
  int t_write_first;
  int t_write_last;
  int step = 1;
  int unsigned loads;
  int aborted_before;
  void'($value$plusargs("ABORT_STEP=%d", step));
  standard_setup();
  memory_profile(80, 70, 80);

  // queued in the fast path behind six jobs
  for (int n = 0; n < 6; n++) submit(make_decode(1, 7, 8, 0, BER_1E3));
  e = make_decode(1, 7, 8, 0, BER_1E3);
  submit(e);
  reg_poll(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), 2000, "entries fetched");
  dgn_dpi_tlm_abort(e.cid, 1);
  abort_write(e.cid);
  abort_wait_decided(status);
  wait_all();
  abort_check(e.cid, status, 1'b1, "abort of a queued job");

  // one CID on three busy jobs: each of them completes once as ABORTED
  wait_tags_free();
  cid = new_cid();
  aborted_before = status_count[ST_ABORTED];
  for (int n = 0; n < 3; n++) begin
    e = make_decode(1, 7, 8, 0, BER_1E3);
    e.cid = cid;
    void'(queue_entry(e));
  end
  ring_doorbell();
  reg_poll(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), 2000, "entries with one CID fetched");
  dgn_dpi_tlm_abort(cid, 1);
  abort_write(cid);
  abort_wait_decided(status);
  wait_all();
  abort_check(cid, status, 1'b1, "abort of three jobs with one CID");
  if (status_count[ST_ABORTED] - aborted_before != 3)
    fail($sformatf("abort of three jobs with one CID: %0d ABORTED completions",
                   status_count[ST_ABORTED] - aborted_before));

  // loading, decoding and writing, each job alone
  wait_tags_free();
  abort_at_phase(EV_AR, RD_LOAD, 1, 8, "abort while loading");
  wait_tags_free();
  abort_at_phase(EV_RLAST, RD_LOAD, 0, 2, "abort while decoding");
  wait_tags_free();
  abort_at_phase(EV_AW, WR_FAST, 1, 0, "abort while writing");

  // after completion: no tag matches and the head is at the tail
  wait_tags_free();
  abort_write(e.cid);
  abort_wait_decided(status);
  if (!status[ABORT_NOT_FOUND_BIT]) fail($sformatf("abort after completion: status %h", status));

  // Convergence cycle. One job is timed alone with a fixed memory timing, then the same job
  // is run again with its abort placed at every cycle from the end of its load to its
  // completion. Found aborts must come first, and every abort before the last data write
  // must be found.
  // A frame that bit flipping cannot correct writes no result, so the timed job is drawn
  // again until one does.
  memory_profile(80, 100, 100);
  wait_tags_free();
  begin
    sqe_t again;
    int unsigned ev_load;
    int unsigned ev_aw;
    int unsigned ev_w;
    bit late_seen = 1'b0;
    int found = 0;
    t_write_last = -1;
    for (int attempt = 0; attempt < 4 && t_write_last < 0; attempt++) begin
      e = make_decode(1, 7, 8, 0, BER_1E3);
      again = e;
      t0 = cycle;
      t_load_done = -1;
      t_write_first = -1;
      t_write_last = -1;
      ev_load = axi_events[EV_RLAST][RD_LOAD];
      ev_aw = axi_events[EV_AW][WR_FAST];
      ev_w = axi_events[EV_WLAST][WR_FAST];
      submit(e);
      fork
        wait_all();
        while (dgn_dpi_tlm_outstanding() != 0) begin
          @(posedge clk_i);
          if (axi_events[EV_RLAST][RD_LOAD] != ev_load) t_load_done = int'(cycle - t0);
          ev_load = axi_events[EV_RLAST][RD_LOAD];
          if (axi_events[EV_AW][WR_FAST] != ev_aw && t_write_first < 0)
            t_write_first = int'(cycle - t0);
          if (axi_events[EV_WLAST][WR_FAST] != ev_w) t_write_last = int'(cycle - t0);
          ev_w = axi_events[EV_WLAST][WR_FAST];
        end
      join
      wait_tags_free();
    end
    t_done = int'(last_cpl_cycle - t0);
    $display("tb: abort sweep job: load done %0d, first write %0d, last write %0d, completion %0d cycles after submission",
             t_load_done, t_write_first, t_write_last, t_done);
    if (t_load_done < 0 || t_write_first < 0 || t_write_last < 0)
      fail("abort sweep: the timed job showed no load or no result write");
    wait_tags_free();
    for (int d = t_load_done - 8; d <= t_done + 8; d += step) begin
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
      abort_check(again.cid, status, d <= t_write_last - 4, $sformatf("abort %0d cycles after submission", d));
      if (status[ABORT_FOUND_BIT]) begin
        found++;
        if (late_seen) fail($sformatf("abort %0d cycles after submission found the job after an earlier abort was late", d));
      end else begin
        late_seen = 1'b1;
      end
    end
    $display("tb: abort sweep: %0d of the aborts found the job", found);
  end

  // all 64 tags busy: an entry not yet fetched must complete ABORTED
  memory_profile(400, 30, 30);
  for (int n = 0; n < 70; n++) void'(queue_entry(make_decode(1, 7, 8, 0, BER_1E3)));
  e = make_decode(2, 0, 0, 0, 0);
  cid = queue_entry(e);
  ring_doorbell();
  reg_poll(REG_STATUS, 32'h7F << STATUS_BUSY_TAGS_LSB, 32'd64 << STATUS_BUSY_TAGS_LSB, 5000,
           "all tags busy");
  dgn_dpi_tlm_abort(cid, 1);
  abort_write(cid);
  reg_expect(REG_ABORT_STATUS, 32'h1, 32'h1, "abort of an unfetched job is pending");
  abort_write(cid, 1);  // a second abort while one is pending fails
  reg_expect(REG_ABORT_STATUS, 32'hFFFF_0001, {16'(cid), 16'h1}, "abort after a refused second abort");
  abort_wait_decided(status);
  wait_all();
  abort_check(cid, status, 1'b1, "abort of an unfetched job with every tag busy");

  // fetch in flight: doorbell and abort back to back with a slow ring read
  memory_profile(200, 100, 100);
  e = make_decode(0, 3, 0, 0, 0);
  cid = queue_entry(e);
  ring_doorbell();
  dgn_dpi_tlm_abort(cid, 1);
  abort_write(cid);
  abort_wait_decided(status);
  wait_all();
  abort_check(cid, status, 1'b1, "abort during the fetch");

  // a pending abort wins over the descriptor checks
  e = make_decode(0, 3, 0, 0, 0);
  e.opcode = 0;
  cid = queue_entry(e);
  ring_doorbell();
  dgn_dpi_tlm_abort(cid, 1);
  abort_write(cid);
  abort_wait_decided(status);
  wait_all();
  abort_check(cid, status, 1'b1, "abort of a bad entry during its fetch");

  // the ring pointers restart while an abort is pending
  memory_profile(80, 70, 80);
  engine_drain();
  reg_write(REG_SQ_TAIL, 32'((sq_tail + 1) % sq_entries));
  abort_write(16'hBEEF);
  reg_expect(REG_ABORT_STATUS, 32'h7, 32'h1, "abort pending with the engine stopped");
  engine_enable();
  reg_expect(REG_ABORT_STATUS, 32'hFFFF_0007, 32'hBEEF_0004, "pending abort after EN is set");
  submit(make_decode(1, 7, 8, 0, BER_1E3));
  finish_checks();
endtask

// CODE-TABLE SLOTS
task automatic slot_program(int slot, int mb, int m, int x, int shift_xor, int row_force);
  dgn_dpi_code_reset(slot);
  reg_write(REG_SLOT_CFG0 + 16'(4 * slot), 32'(mb | m << 8 | x << 16));
  dgn_dpi_code_cfg(slot, mb, m, x);
  for (int c = 0; c < KB; c++) begin
    for (int g = 0; g < 4; g++) begin
      int word = dgn_dpi_code_get_circ(0, c, g);
      int row = row_force >= 0 ? row_force : (word >> 8) & 7;
      int shift = (word & 32'hFF) ^ shift_xor;
      reg_write(REG_CT_WINDOW + 16'(CT_SLOT_STRIDE * slot) + 16'(4 * (4 * c + g)),
                32'(row << 8 | shift));
      dgn_dpi_code_circ(slot, c, g, row, shift);
    end
  end
endtask

task automatic test_slot();
  logic [31:0] old_word;
  int legal_mb[3] = '{12, 16, 20};
  standard_setup();
  memory_profile(80, 70, 80);

  // rejected matrices in slot 3, one per error code
  slot_program(3, 13, 5, 1, 0, -1);
  slot_enable(3, 1'b0);
  reg_expect(REG_SLOT_STATUS0 + 16'hC, 32'h74, 32'h14, "MB rejected");
  reg_write(REG_SLOT_CFG0 + 16'hC, 32'(12 | 3 << 8 | 1 << 16));
  slot_enable(3, 1'b0);
  reg_expect(REG_SLOT_STATUS0 + 16'hC, 32'h74, 32'h24, "m rejected");

  // m = 0 at every MB, then a min-sum job naming the rejected slot
  foreach (legal_mb[i]) begin
    int mb = legal_mb[i];
    reg_write(REG_SLOT_CFG0 + 16'hC, 32'(mb | 0 << 8 | 1 << 16));
    dgn_dpi_code_cfg(3, mb, 0, 1);
    if (dgn_dpi_code_check(3) != 2) fail($sformatf("model: m = 0 at MB %0d is not ERR 2", mb));
    slot_enable(3, 1'b0);
    reg_expect(REG_SLOT_STATUS0 + 16'hC, 32'h77, 32'h24, $sformatf("m = 0 rejected at MB %0d", mb));
  end
  begin
    sqe_t e = make_stages(0, 7, 8, 0, 1, 2, 3, 0, IMG_CLEAN);
    e.slot = 3;
    if (dgn_dpi_tlm_expected_status(queue_entry(e)) != int'(ST_BAD_SLOT))
      fail("model: a job naming the slot rejected for m = 0 is not BAD_SLOT");
    ring_doorbell();
    wait_all();
    if (!cpl_status.exists(e.cid) || cpl_status[e.cid] != int'(ST_BAD_SLOT))
      fail($sformatf("min-sum job CID %0d on the slot rejected for m = 0: status %0d, expected BAD_SLOT",
                     e.cid, cpl_status.exists(e.cid) ? cpl_status[e.cid] : -1));
  end
  reg_write(REG_SLOT_CFG0 + 16'hC, 32'(12 | 5 << 8 | 1 << 16));
  dgn_dpi_code_cfg(3, 12, 5, 1);
  reg_write(REG_CT_WINDOW + 16'h3000 + 16'(4 * (4 * 7 + 1)), 32'h0300);
  slot_enable(3, 1'b0);
  reg_expect(REG_SLOT_STATUS0 + 16'hC, 32'h74, 32'h34, "row rejected");
  slot_program(3, 12, 5, 1, 0, 0);
  slot_enable(3, 1'b0);
  reg_expect(REG_SLOT_STATUS0 + 16'hC, 32'h74, 32'h44, "weight rejected");

  // several reasons: the lowest code wins
  reg_write(REG_SLOT_CFG0 + 16'hC, 32'(13 | 3 << 8 | 1 << 16));
  slot_enable(3, 1'b0);
  reg_expect(REG_SLOT_STATUS0 + 16'hC, 32'h74, 32'h14, "MB and m rejected");

  // slot 3 rewritten while slot 1 decodes. Sixteen jobs keep slot 1 busy for about twice
  // as long as the rewrite takes.
  for (int n = 0; n < 16; n++) submit(make_decode(1, 7, 8, 0, BER_1E3));
  slot_program(3, 12, 5, 77, 32'h5A, -1);
  if (dgn_dpi_code_check(3) != 0) fail("the rewritten slot 3 matrix is not valid in the model");
  begin
    logic [31:0] use1;
    reg_read(REG_SLOT_STATUS0 + 16'h4, use1);
    if (use1[14:8] == 0) fail("slot 1 has no job left while slot 3 is rewritten");
  end
  reg_expect(REG_SLOT_CFG0 + 16'hC, 32'h00FF_1F1F, 32'(12 | 5 << 8 | 77 << 16), "slot 3 config");
  for (int c = 0; c < KB; c += 43) begin
    reg_expect(REG_CT_WINDOW + 16'h3000 + 16'(16 * c + 4 * (c % 4)), 32'h7FF,
               32'(dgn_dpi_code_get_circ(3, c, c % 4)), "slot 3 window read back");
  end
  // a disable during the check cancels it without an interrupt
  reg_write(REG_IRQ_CLEAR, 32'h10);
  reg_write(REG_SLOT_CTRL0 + 16'hC, 32'h1);
  reg_expect(REG_SLOT_STATUS0 + 16'hC, 32'h7, 32'h2, "slot 3 checking");
  reg_write(REG_SLOT_CTRL0 + 16'hC, 32'h0);
  repeat (300) @(posedge clk_i);
  reg_expect(REG_SLOT_STATUS0 + 16'hC, 32'h77, 32'h00, "slot 3 check cancelled");
  reg_expect(REG_IRQ_STATUS, 32'h10, 32'h00, "no IRQ SLOT after a cancelled check");

  slot_enable(3);
  reg_expect(REG_IRQ_STATUS, 32'h10, 32'h10, "IRQ SLOT after an enable check");
  reg_expect(REG_SLOT_STATUS0 + 16'hC, 32'h77, 32'h01, "slot 3 enabled");
  for (int n = 0; n < 4; n++) submit(make_decode(3, $urandom_range(7), $urandom_range(8), 0, BER_1E3 / 2));
  submit(make_encode(3, 7, 8, 0));

  // writes to a slot in use fail and change nothing
  submit(make_decode(1, 7, 8, 0, BER_1E3));
  reg_read(REG_CT_WINDOW + 16'h1000 + 16'd8, old_word);
  reg_write(REG_CT_WINDOW + 16'h1000 + 16'd8, old_word ^ 32'h1, 1);
  reg_expect(REG_CT_WINDOW + 16'h1000 + 16'd8, '1, old_word, "window of an enabled slot");
  reg_write(REG_SLOT_CFG0 + 16'd4, 32'(16 | 9 << 8), 1);
  reg_write(REG_SLOT_CTRL0 + 16'd4, 32'h1, 1);
  reg_write(REG_CT_WINDOW + 16'h1000 + 16'(4 * 4 * KB), 32'h0, 1);
  wait_all();

  // disabled slot: jobs complete BAD_SLOT, a job in flight finishes normally, and the slot
  // stays protected until its last job has completed
  submit(make_decode(2, 7, 8, 0, BER_1E3));
  reg_poll(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), 2000, "entry fetched");
  slot_disable(2);
  reg_expect(REG_SLOT_STATUS0 + 16'h8, 32'h7F03, 32'h0100, "slot 2 disabled with one user");
  reg_read(REG_CT_WINDOW + 16'h2000 + 16'd20, old_word);
  reg_write(REG_CT_WINDOW + 16'h2000 + 16'd20, old_word ^ 32'h3, 1);
  reg_write(REG_SLOT_CFG0 + 16'h8, 32'(20 | 9 << 8), 1);
  submit(make_decode(2, 7, 8, 0, BER_1E3));
  wait_all();
  wait_tags_free();
  reg_expect(REG_SLOT_STATUS0 + 16'h8, 32'h7F03, 32'h0000, "slot 2 free");
  reg_expect(REG_CT_WINDOW + 16'h2000 + 16'd20, '1, old_word, "window of a slot in use");
  reg_write(REG_CT_WINDOW + 16'h2000 + 16'd20, old_word ^ 32'h3);
  reg_expect(REG_CT_WINDOW + 16'h2000 + 16'd20, '1, old_word ^ 32'h3, "window of a free slot");
  reg_write(REG_CT_WINDOW + 16'h2000 + 16'd20, old_word);

  // window reads past column 129 fail
  reg_expect_unmapped(REG_CT_WINDOW + 16'h1000 + 16'(16 * KB));
  finish_checks();
endtask

// AXI ERROR RESPONSES
task automatic halt_recover(int client, bit write, int cid, logic [1:0] resp,
                            longint unsigned addr);
  logic [31:0] info;
  logic [31:0] head;
  reg_poll(REG_STATUS, 32'h2, 32'h2, 5000, "engine halts");
  repeat (4) @(posedge clk_i);
  if (!irq) fail("irq_o low while halted with IRQ HALT enabled");
  reg_expect(REG_IRQ_STATUS, 32'h2, 32'h2, "IRQ HALT");
  reg_read(REG_ERR_INFO, info);
  if (info[ERR_INFO_VALID_BIT] != 1'b1 || info[4:3] != 2'(client) || info[2] != write ||
      info[1:0] != resp || info[31:16] != (write ? 16'(cid) : 16'h0))
    fail($sformatf("ERR_INFO %h after a %s error of client %0d", info, write ? "write" : "read",
                   client));
  reg_expect(REG_ERR_ADDR_LO, '1, addr[31:0], "ERR_ADDR_LO of the ring access");
  reg_expect(REG_ERR_ADDR_HI, '1, 32'(addr[39:32]), "ERR_ADDR_HI of the ring access");

  // nothing moves while halted
  reg_read(REG_SQ_HEAD, head);
  repeat (400) @(posedge clk_i);
  reg_expect(REG_SQ_HEAD, 32'hFFF, head, "submission head while halted");
  reg_expect(REG_STATUS, 32'h2, 32'h2, "still halted");
  err_log_check();

  u_mem.clear_errors();
  dgn_dpi_tlm_error_clear();
  reg_write(REG_IRQ_CLEAR, 32'h1F);
  reg_write(REG_CTRL, 32'h3);  // EN stays set, RESUME
  reg_poll(REG_STATUS, 32'h2, 32'h0, 5000, "engine resumes");
endtask

task automatic test_axi_err();
  sqe_t e;
  longint unsigned addr;
  int errors_before;
  int failed_index;
  int landed;
  int next_head;
  int cids[4];
  int write_latency;
  byte unsigned landed_bytes[48];
  logic [31:0] info;
  standard_setup();
  memory_profile(40, 70, 80);
  reg_write(REG_IRQ_ENABLE, 32'h1E);

  // ring fetch: the engine halts, retries the same entry and goes on
  addr = sq_base + 64 * sq_tail;
  u_mem.add_error(addr, addr + 64, 1'b0, AXI_RESP_SLVERR);
  submit(make_decode(0, 1, 0, 0, BER_1E3));
  submit(make_decode(1, 1, 0, 0, BER_1E3));
  halt_recover(RD_RING, 1'b0, 0, AXI_RESP_SLVERR, addr);
  wait_all();

  // image load and encoder read
  e = make_decode(1, 7, 8, 0, BER_1E3);
  u_mem.add_error(e.img0 + 1024, e.img0 + 1056, 1'b0, AXI_RESP_DECERR);
  u_mem.add_error(e.img0 + 1056, e.img0 + 1088, 1'b0, AXI_RESP_SLVERR);
  dgn_dpi_tlm_error_range(e.img0 + 1024, e.img0 + 1088, 0);
  submit(e);
  e = make_encode(2, 7, 8, 0);
  u_mem.add_error(e.img0 + 4096, e.img0 + 4128, 1'b0, AXI_RESP_SLVERR);
  dgn_dpi_tlm_error_range(e.img0 + 4096, e.img0 + 4128, 0);
  submit(e);
  // the parity part of an image
  e = make_decode(0, 3, 4, 16, BER_1E3);
  begin
    longint unsigned parity = e.img0 + 2048 + 32 + 64;
    u_mem.add_error(parity, parity + 32, 1'b0, AXI_RESP_SLVERR);
    dgn_dpi_tlm_error_range(parity, parity + 32, 0);
  end
  submit(e);
  wait_all();
  reg_expect(REG_IRQ_STATUS, 32'h4, 32'h4, "IRQ DATA_ERR");
  err_log_check();
  repeat (4) @(posedge clk_i);
  if (!irq) fail("irq_o low with IRQ DATA_ERR set and enabled");
  reg_write(REG_IRQ_CLEAR, 32'h4);
  reg_expect(REG_IRQ_STATUS, 32'h4, 32'h0, "IRQ DATA_ERR cleared");

  // result write and encoder write
  e = make_decode(1, 7, 8, 0, 0, IMG_CLEAN);
  u_mem.add_error(e.dst, e.dst + 32, 1'b1, AXI_RESP_SLVERR);
  dgn_dpi_tlm_error_range(e.dst, e.dst + 32, 1);
  submit(e);
  e = make_decode(2, 5, 3, 0, BER_1E3);
  u_mem.add_error(e.dst + 3000, e.dst + 3032, 1'b1, AXI_RESP_DECERR);
  dgn_dpi_tlm_error_range(e.dst + 3000, e.dst + 3032, 1);
  submit(e);
  e = make_encode(0, 3, 2, 4);
  u_mem.add_error(e.dst + 2048, e.dst + 2080, 1'b1, AXI_RESP_DECERR);
  dgn_dpi_tlm_error_range(e.dst + 2048, e.dst + 2080, 1);
  submit(e);
  wait_all();
  u_mem.clear_errors();
  dgn_dpi_tlm_error_clear();
  err_log_check();

  // EXOKAY is OKAY: reads and writes complete normally and are not logged
  errors_before = int'(u_mem.err_responses);
  e = make_decode(1, 7, 8, 0, BER_1E3);
  u_mem.add_error(e.img0, e.img0 + 4800, 1'b0, AXI_RESP_EXOKAY);
  u_mem.add_error(e.dst, e.dst + 4200, 1'b1, AXI_RESP_EXOKAY);
  submit(e);
  e = make_encode(2, 7, 8, 0);
  u_mem.add_error(e.img0, e.img0 + 4200, 1'b0, AXI_RESP_EXOKAY);
  u_mem.add_error(e.dst, e.dst + 4800, 1'b1, AXI_RESP_EXOKAY);
  submit(e);
  wait_all();
  u_mem.clear_errors();
  if (int'(u_mem.err_responses) != errors_before) fail("EXOKAY counted as an error by the memory");
  err_log_check();

  // completion write: halts with the CID logged, the retry delivers it
  addr = cq_base + 16 * cq_head;
  u_mem.add_error(addr, addr + 16, 1'b1, AXI_RESP_SLVERR);
  e = make_decode(2, 0, 0, 0, 0);
  submit(e);
  halt_recover(WR_CPL, 1'b1, e.cid, AXI_RESP_SLVERR, addr & ~64'd31);
  wait_all();

  // Completion write failing while later ones land. Software takes the landed entries and
  // moves CQ_HEAD past them before RESUME; the replay must rewrite them unchanged.
  // The error covers a whole beat, so the failing entry is odd and its partner is earlier.
  while (cq_head % 2 == 0 || cq_head + 8 >= cq_entries) begin
    e = make_decode(0, 3, 0, 0, 0);
    e.opcode = 0;
    submit(e);
    wait_all();
  end
  consumer_pause = 1'b1;
  failed_index = cq_head;
  addr = cq_base + 16 * failed_index;
  u_mem.add_error(addr, addr + 16, 1'b1, AXI_RESP_SLVERR);
  write_latency = u_mem.write_latency;
  u_mem.write_latency = 300;
  for (int n = 0; n < 4; n++) begin
    e = make_decode(0, 3, 0, 0, 0);
    e.opcode = 0;
    cids[n] = queue_entry(e);
  end
  ring_doorbell();
  reg_poll(REG_STATUS, 32'h2, 32'h2, 5000, "engine halts on the completion write");
  reg_read(REG_ERR_INFO, info);
  if (info[31:16] != 16'(cids[0]))
    fail($sformatf("ERR_INFO %h, expected the CID %0d of the first completion", info, cids[0]));
  repeat (400) @(posedge clk_i);
  landed = 0;
  while (landed < 3 && u_mem.read_byte(addr + 64'(16 * (landed + 1) + 3)) >> 7 == 8'(cq_phase))
    landed++;
  if (landed < 2)
    fail($sformatf("only %0d completions landed after the failing one", landed));

  // host side while halted
  cq_head = failed_index + 1;
  repeat (landed) take_completion();
  for (int i = 0; i < 16 * landed; i++) landed_bytes[i] = u_mem.read_byte(addr + 64'(16 + i));
  reg_write(REG_CQ_HEAD, 32'(cq_head));
  u_mem.clear_errors();
  u_mem.write_latency = write_latency;
  reg_write(REG_IRQ_CLEAR, 32'h1F);
  reg_write(REG_CTRL, 32'h3);
  reg_poll(REG_STATUS, 32'h2, 32'h0, 5000, "engine resumes");

  // the retried entry at its index with its phase
  begin
    int waited = 0;
    while (u_mem.read_byte(addr + 3) >> 7 != 8'(cq_phase) && waited < 5000) begin
      @(posedge clk_i);
      waited++;
    end
  end
  if (u_mem.read_byte(addr + 3) >> 7 != 8'(cq_phase))
    fail($sformatf("retried completion missing at CQ index %0d", failed_index));
  next_head = cq_head;
  cq_head = failed_index;
  take_completion();
  if (cpl_status.exists(cids[0]) == 0)
    fail($sformatf("CID %0d of the retried completion was not taken", cids[0]));
  cq_head = next_head;
  consumer_pause = 1'b0;
  wait_all();
  reg_poll(REG_STATUS, 32'h1, 32'h1, 5000, "idle after the replay");
  // SQ_HEAD is the head at the rewrite, so it may only have moved on towards the tail
  for (int n = 0; n < landed; n++) begin
    byte unsigned entry[16];
    int head_before;
    int head_after;
    for (int i = 0; i < 16; i++) entry[i] = u_mem.read_byte(addr + 64'(16 * (n + 1) + i));
    for (int i = 0; i < 16; i++)
      if (entry[i] != landed_bytes[16 * n + i] && i != 12 && !(i == 13 && entry[i] >> 4 ==
                                                                landed_bytes[16 * n + i] >> 4))
        fail($sformatf("replayed completion at CQ index %0d differs at byte %0d",
                       failed_index + 1 + n, i));
    head_before = int'({landed_bytes[16 * n + 13][3:0], landed_bytes[16 * n + 12]});
    head_after = int'({entry[13][3:0], entry[12]});
    if ((head_after - head_before + sq_entries) % sq_entries >
        (sq_tail - head_before + sq_entries) % sq_entries)
      fail($sformatf("replayed completion at CQ index %0d: SQ_HEAD %0d, first written with %0d",
                     failed_index + 1 + n, head_after, head_before));
  end
  finish_checks();

  // statistics clear also clears the error log
  stat_clear();
  err_log_check();
  stats_check();
endtask

// COMPLETION RING FULL
task automatic test_cq_full();
  logic [31:0] tail;
  logic [31:0] status;
  int cids[$];
  int waiting = -1;
  standard_setup();
  engine_drain();
  rings_setup(64, 4);
  engine_enable();
  consumer_pause = 1'b1;
  for (int n = 0; n < 10; n++) cids.push_back(queue_entry(make_decode($urandom_range(2), n % 4, 0, 0, 0)));
  ring_doorbell();
  repeat (3000) @(posedge clk_i);
  reg_read(REG_CQ_TAIL, tail);
  if (tail[11:0] != 12'd3) fail($sformatf("CQ_TAIL %0d with a full ring of 4", tail[11:0]));
  reg_expect(REG_SQ_HEAD, 32'hFFF, 32'd10, "fetch goes on while the completion ring is full");
  reg_expect(REG_STATUS, 32'h7F01, 32'h0700, "finished jobs hold their tags");
  if (completed != 0) fail("consumer ran while paused");

  // a finished job waiting for room is committed, so its abort is late
  foreach (cids[i]) begin
    bit written = 1'b0;
    for (int k = 0; k < 3; k++)
      if ({u_mem.read_byte(cq_base + 16 * k + 1), u_mem.read_byte(cq_base + 16 * k)} == 16'(cids[i]))
        written = 1'b1;
    if (!written && waiting < 0) waiting = cids[i];
  end
  abort_write(waiting);
  abort_wait_decided(status);
  if (!status[ABORT_LATE_BIT]) fail($sformatf("abort of a job waiting for the ring: status %h", status));
  consumer_pause = 1'b0;
  finish_checks();
  abort_check(waiting, status, 1'b0, "abort of a job waiting for the ring");
endtask

// REGISTER WRITES DURING A JOB
task automatic test_reg_midjob();
  standard_setup();
  memory_profile(80, 70, 80);
  for (int n = 0; n < 8; n++) submit(make_decode(1, 7, 8, 0, 2 * BER_1E3, IMG_CHANNEL, n % 2));
  reg_poll(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), 2000, "entries fetched");
  reg_write(REG_BF_ITER_CAP, 32'd3);
  reg_write(REG_BF_SCHED0, ALT_SCHED);
  reg_write(REG_BF_SCHED0 + 16'd4, 32'h0);
  reg_write(REG_BF_ITER_CAP, 32'd0, 1);
  reg_write(REG_MS_ITER_CAP, 32'd0, 1);
  reg_write(REG_MS_OFFSET, 32'hF);
  reg_expect(REG_MS_OFFSET, '1, 32'hF, "MS_OFFSET");
  reg_expect(REG_BF_ITER_CAP, '1, 32'd3, "BF_ITER_CAP after a refused write of 0");
  reg_expect(REG_BF_SCHED0 + 16'd4, '1, 32'h0, "BF_SCHED1 stores 0");
  wait_all();
  engine_drain();
  stats_check();
  stat_clear();
  stats_check();
  engine_enable();

  // later jobs take the new values; threshold 0 is used as 1
  dgn_dpi_tlm_set_bf_cap(3);
  dgn_dpi_tlm_set_sched(0, ALT_SCHED);
  dgn_dpi_tlm_set_sched(1, 0);
  for (int n = 0; n < 8; n++) submit(make_decode(1, 7, 8, 0, 2 * BER_1E3, IMG_CHANNEL, n % 2));
  finish_checks();
endtask

// CRC MISMATCH AFTER A ZERO SYNDROME
task automatic test_crc_mismatch();
  sqe_t e;
  standard_setup();
  for (int slot = 0; slot < 3; slot++) begin
    e = make_decode(slot, 7, 8, 0, 0, IMG_CLEAN);
    e.crc = ~e.crc;
    submit(e);
    e = make_decode(slot, $urandom_range(7), $urandom_range(8), $urandom_range(32), 200000);
    e.crc = e.crc ^ 32'h8000_0000;
    submit(e);
  end
  finish_checks();
  reg_expect(REG_STAT_CRC_FAIL, '1, 32'(status_count[2]), "CRC failure statistics");
endtask

// RESET
// Control state right after a reset
task automatic reset_values_check(string what);
  reg_expect(REG_CTRL, '1, 32'h0, what);
  reg_expect(REG_STATUS, '1, 32'h1, what);
  reg_expect(REG_IRQ_STATUS, '1, 32'h0, what);
  reg_expect(REG_IRQ_ENABLE, '1, 32'h0, what);
  reg_expect(REG_SQ_SIZE, '1, 32'h0, what);
  reg_expect(REG_SQ_HEAD, '1, 32'h0, what);
  reg_expect(REG_SQ_TAIL, '1, 32'h0, what);
  reg_expect(REG_CQ_HEAD, '1, 32'h0, what);
  reg_expect(REG_CQ_TAIL, '1, 32'h1 << CQ_TAIL_PHASE_BIT, what);
  reg_expect(REG_ABORT_STATUS, '1, 32'h0, what);
  reg_expect(REG_BF_ITER_CAP, '1, 32'(BF_ITER_CAP_RESET), what);
  reg_expect(REG_MS_ITER_CAP, '1, 32'(MS_ITER_CAP_RESET), what);
  reg_expect(REG_MS_OFFSET, '1, 32'(MS_OFFSET_RESET), what);
  reg_expect(REG_BF_SCHED0, '1, 32'h006D_B6E4, what);
  reg_expect(REG_BF_SCHED0 + 16'hC, '1, 32'h006D_B924, what);
  for (int s = 0; s < SLOTS; s++) begin
    reg_expect(REG_SLOT_STATUS0 + 16'(4 * s), '1, 32'h0, what);
    reg_expect(REG_SLOT_CFG0 + 16'(4 * s), '1, 32'h0, what);
  end
  for (int k = 0; k < 6; k++) reg_expect(REG_STAT_DECODES + 16'(4 * k), '1, 32'h0, what);
  reg_expect(REG_ERR_INFO, '1, 32'h0, what);
  reg_expect(REG_ERR_COUNT, '1, 32'h0, what);
endtask

task automatic test_reset();
  logic [31:0] rdata_first;
  bit err;
  standard_setup();
  memory_profile(80, 70, 80);

  // mid-traffic, memory model reset with the block
  for (int n = 0; n < 12; n++) submit(make_decode($urandom_range(2), 7, 8, 0, BER_1E3));
  repeat (1500) @(posedge clk_i);
  // The consumer stops before the model drops the unfinished jobs, because a completion can
  // still land before the reset takes hold. Software restarts the rings after a reset, so
  // such entries are cleared unread.
  consumer_pause = 1'b1;
  u_mem.check_writes = 1'b0;
  dgn_dpi_tlm_drop_unfinished();
  submitted = completed;
  do_reset(5);
  u_mem.check_writes = 1'b1;
  cq_clear();
  cq_head = 0;
  cq_phase = 1'b1;
  consumer_pause = 1'b0;
  reset_values_check("reset in mid-traffic");
  slots_default_setup();
  rings_setup(256, 256);
  engine_enable();
  for (int n = 0; n < 4; n++) submit(make_decode($urandom_range(2), 7, 8, 0, BER_1E3));
  wait_all();

  // stop and drain, then reset the block alone with an access in the first cycle after it
  for (int n = 0; n < 4; n++) submit(make_encode($urandom_range(2), 7, 8, 0));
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

  // doorbell in the first cycle after reset
  reg_write(REG_CTRL, 32'h0);
  reg_poll(REG_STATUS, 32'h1, 32'h1, 1000, "idle");
  dgn_dpi_tlm_stats_clear();
  u_mem.clear_error_log();
  rst_ni <= 1'b0;
  repeat (3) @(posedge clk_i);
  sq_tail = 0;
  cq_head = 0;
  cq_phase = 1'b1;
  rst_ni <= 1'b1;
  apb_access(1'b1, REG_SQ_TAIL, 32'd0, 4'hF, rdata_first, err, 1'b1);
  if (err) fail("doorbell in the first cycle after reset failed");
  reg_expect(REG_SQ_TAIL, 32'hFFF, 32'd0, "doorbell in the first cycle after reset");

  // A doorbell past the reset ring size (one entry) fails even in the first cycle
  rst_ni <= 1'b0;
  repeat (3) @(posedge clk_i);
  rst_ni <= 1'b1;
  apb_access(1'b1, REG_CQ_HEAD, 32'd1, 4'hF, rdata_first, err, 1'b1);
  if (!err) fail("CQ_HEAD doorbell of 1 with the reset ring size was accepted after reset");
  reg_expect(REG_CQ_HEAD, 32'hFFF, 32'd0, "refused doorbell in the first cycle after reset");
  slots_default_setup();
  rings_setup(256, 256);
  engine_enable();
  submit(make_decode(1, 7, 8, 0, BER_1E3));
  finish_checks();
endtask

// BAD DESCRIPTORS
// Image k of a list moved to another address, in the memory and the model
function automatic void image_move(longint unsigned imglist, int k, longint unsigned to, int len);
  longint unsigned from = list_entry(imglist, k);
  for (int b = 0; b < len; b++) image_buf[b] = u_mem.read_byte(from + 64'(b));
  mem_put(to, image_buf, len);
  u_flash.list_patch(imglist, k, to);
endfunction

function automatic logic [63:0] mem_digest(longint unsigned addr, int len);
  logic [63:0] digest = 64'hCBF2_9CE4_8422_2325;
  for (int b = 0; b < len; b++) digest = (digest ^ 64'(u_mem.read_byte(addr + 64'(b)))) * 64'h100_0000_01B3;
  return digest;
endfunction

// Bytes a job writes at its destination: the record of an estimate, or the information part
function automatic int dst_bytes(sqe_t e);
  return e.opcode == int'(OP_ESTIMATE) ? 32 : 512 * (e.size + 1) + 8 * e.mq;
endfunction

// A soft decode and an estimate whose list image k lies one beat over either end of the
// destination (over) or right beside it, at the geometry that k picks
function automatic void list_image_at_dst(int k, bit over, ref sqe_t jobs[$]);
  int slot = k % 3;
  int size = k / 2 % 2 ? 3 : 7;
  int mq = k / 2 % 2 ? 2 : 8;
  int pq = k / 2 % 2 ? 8 : 0;
  int info = 512 * (size + 1) + 8 * mq;
  int len = dgn_dpi_image_bytes(slot, 512 * (size + 1), 8 * mq, 8 * pq);
  int span = 32 * ((len + 31) / 32);
  int info_span = 32 * ((info + 31) / 32);
  int overlap = over ? 32 : 0;
  longint unsigned region;
  sqe_t e;

  e = make_stages(slot, size, mq, pq, 2, 2, IMAGES_MAX, 0, IMG_CLEAN);
  region = alloc(span + info_span);
  if (k % 2) begin
    image_move(e.imglist, k, region, len);
    e.dst = region + 64'(span - overlap);
  end else begin
    e.dst = region;
    image_move(e.imglist, k, region + 64'(info_span - overlap), len);
  end
  if (!over) mem_fill_random(e.dst, info);
  jobs.push_back(e);

  e = make_sweep(slot, size, mq, pq, IMAGES_MAX, 0, 0);
  region = alloc(span + 32 - overlap);
  if (k % 2) begin
    image_move(e.imglist, k, region, len);
    e.dst = region + 64'(span - overlap);
  end else begin
    e.dst = region;
    image_move(e.imglist, k, region + 64'(32 - overlap), len);
  end
  if (!over) mem_fill_random(e.dst, 32);
  jobs.push_back(e);
endfunction

task automatic test_bad_desc();
  sqe_t e;
  sqe_t good;
  sqe_t refused[$];
  sqe_t legal[$];
  int legal_status[int];
  logic [63:0] dst_digest[int];
  int unsigned data_events;
  int unsigned loads;
  standard_setup();
  good = make_decode(1, 3, 2, 8, 0, IMG_CLEAN);

  // none of these may read or write data
  data_events = axi_events[EV_AR][RD_LOAD] + axi_events[EV_AR][RD_ENC] + axi_events[EV_AR][RD_MS] +
                axi_events[EV_AW][WR_FAST] + axi_events[EV_AW][WR_ENC] + axi_events[EV_AW][WR_MS];

  e = good; e.opcode = 0; e.cid = new_cid(); submit(e);
  e = good; e.opcode = 4; e.cid = new_cid(); submit(e);
  e = good; e.opcode = 32'hFF; e.cid = new_cid(); submit(e);
  e = good; e.mq = 9; e.cid = new_cid(); submit(e);
  e = good; e.pq = 33; e.cid = new_cid(); submit(e);
  e = good; e.img0 = good.img0 + 8; e.cid = new_cid(); submit(e);
  e = good; e.dst = good.dst + 16; e.cid = new_cid(); submit(e);
  e = good; e.img0 = good.img0 | 64'h100_0000_0000; e.cid = new_cid(); submit(e);
  e = good; e.dst = good.dst | 64'h8000_0000_0000_0000; e.cid = new_cid(); submit(e);
  e = good; e.first = 3; e.last = 3; e.cid = new_cid(); submit(e);
  e = good; e.last = 3; e.cid = new_cid(); submit(e);
  e = good; e.first = 1; e.last = 0; e.cid = new_cid(); submit(e);
  e = good; e.nimg = 0; e.cid = new_cid(); submit(e);
  e = good; e.nimg = 6; e.cid = new_cid(); submit(e);
  e = good; e.last = 2; e.nimg = 1; e.cid = new_cid(); submit(e);
  e = good; e.nimg = 2; e.imglist = good.imglist + 4; e.cid = new_cid(); submit(e);
  e = good; e.nimg = 3; e.imglist = good.imglist | 64'h10_0000_0000_0000; e.cid = new_cid(); submit(e);
  e = good; e.dst = good.img0 + 64; e.cid = new_cid(); submit(e);
  e = good; e.first = 1; e.last = 2; e.nimg = 3; e.dst = good.img0 + 64; e.cid = new_cid(); submit(e);
  e = good; e.last = 2; e.nimg = 1; e.dst = good.img0 + 32; e.cid = new_cid(); submit(e);
  e = make_encode(0, 1, 0, 0); e.dst = e.img0 + 512; e.cid = new_cid(); submit(e);

  // disabled slot, and a bad entry naming a disabled slot
  e = good; e.slot = 3; e.cid = new_cid(); submit(e);
  e = good; e.slot = 3; e.mq = 15; e.cid = new_cid(); submit(e);

  wait_all();
  if (axi_events[EV_AR][RD_LOAD] + axi_events[EV_AR][RD_ENC] + axi_events[EV_AR][RD_MS] +
      axi_events[EV_AW][WR_FAST] + axi_events[EV_AW][WR_ENC] + axi_events[EV_AW][WR_MS] != data_events)
    fail("a job rejected at fetch read or wrote data");

  // a decode that starts in min-sum is an ordinary job
  e = good; e.first = 1; e.last = 2; e.nimg = 3; e.cid = new_cid(); submit(e);
  wait_all();

  // List image k of a soft decode or an estimate over its destination, by one beat at either
  // end. The list checks refuse the job after its list read, before any write, and an estimate
  // loads no image. Each end is tried with L a multiple of 32 bytes and with L not.
  for (int k = 1; k < IMAGES_MAX; k++) list_image_at_dst(k, 1'b1, refused);
  foreach (refused[i]) begin
    dst_digest[refused[i].cid] = mem_digest(refused[i].dst, dst_bytes(refused[i]));
    if (dgn_dpi_tlm_expected_status(queue_entry(refused[i])) != int'(ST_BAD_DESC))
      fail($sformatf("model: CID %0d with a list image over its destination is not BAD_DESC",
                     refused[i].cid));
  end
  loads = axi_events[EV_AR][RD_LOAD];
  ring_doorbell();
  wait_all();
  if (axi_events[EV_AR][RD_LOAD] != loads)
    fail($sformatf("%0d image loads for estimates refused at their list", axi_events[EV_AR][RD_LOAD] - loads));
  foreach (refused[i]) begin
    int cid = refused[i].cid;
    string kind = refused[i].opcode == int'(OP_ESTIMATE) ? "estimate" : "soft decode";
    if (!cpl_status.exists(cid) || cpl_status[cid] != int'(ST_BAD_DESC))
      fail($sformatf("%s CID %0d with list image %0d over its destination: status %0d, expected BAD_DESC",
                     kind, cid, i / 2 + 1, cpl_status.exists(cid) ? cpl_status[cid] : -1));
    if (mem_digest(refused[i].dst, dst_bytes(refused[i])) != dst_digest[cid])
      fail($sformatf("%s CID %0d refused at its list wrote its destination", kind, cid));
  end

  // the same images touching the destination from outside are legal
  for (int k = 1; k < IMAGES_MAX; k++) list_image_at_dst(k, 1'b0, legal);
  foreach (legal[i]) begin
    legal_status[legal[i].cid] = dgn_dpi_tlm_expected_status(queue_entry(legal[i]));
    if (legal_status[legal[i].cid] != int'(legal[i].opcode == int'(OP_ESTIMATE) ? ST_ESTIMATED : ST_OK))
      fail($sformatf("model: CID %0d with a list image beside its destination expects status %0d",
                     legal[i].cid, legal_status[legal[i].cid]));
  end
  ring_doorbell();
  wait_all();
  foreach (legal[i]) begin
    int cid = legal[i].cid;
    int want = legal[i].opcode == int'(OP_ESTIMATE) ? int'(ST_ESTIMATED) : int'(ST_OK);
    if (!cpl_status.exists(cid) || cpl_status[cid] != want)
      fail($sformatf("CID %0d with list image %0d beside its destination: status %0d, expected %0d",
                     cid, i / 2 + 1, cpl_status.exists(cid) ? cpl_status[cid] : -1, want));
  end

  // fields a decode of one image does not use: an unaligned list, any LLR table
  // (one at a time, because they share a destination)
  e = good; e.imglist = good.imglist + 8; e.llr = $urandom; e.cid = new_cid(); submit(e);
  wait_all();
  e = good; e.last = 1; e.cid = new_cid(); submit(e);
  wait_all();
  submit(good);
  finish_checks();
endtask

// THROUGHPUT
// A 64-source XOR job of full sectors goes ahead of the sectors in the ring, so that the min-sum
// engine reads its sources while they stream. The time runs to the last sector's completion.
task automatic test_throughput();
  int jobs = 128;
  int xor_cid;
  int sector_cids[$];
  longint unsigned start;
  longint unsigned cycles;
  longint unsigned fast_end = 0;
  real gbps;
  void'($value$plusargs("JOBS=%d", jobs));
  standard_setup();
  memory_profile(80, 70, 70);
  xor_cid = xor_queue_new(XOR_SOURCES_MAX, 7, 8, 1'b1);
  for (int n = 0; n < jobs && n < sq_entries - 2; n++)
    sector_cids.push_back(queue_entry(make_decode(1, 7, 8, 0, BER_1E3)));
  start = cycle;
  ring_doorbell();
  wait_all();
  foreach (sector_cids[i])
    if (cpl_cycle.exists(sector_cids[i]) && cpl_cycle[sector_cids[i]] > fast_end)
      fast_end = cpl_cycle[sector_cids[i]];
  cycles = fast_end - start;
  gbps = 4096.0 * real'(sector_cids.size()) / (real'(cycles) * 2.5);
  $display("tb: %0d sectors in %0d cycles", sector_cids.size(), cycles);
  $display("fast-path throughput: %0.2f GB/s", gbps);
  if (cpl_cycle.exists(xor_cid))
    $display("tb: XOR job of %0d sources completed %0d cycles after the doorbell, status %0d, the last sector %0d",
             XOR_SOURCES_MAX, cpl_cycle[xor_cid] - start, cpl_status[xor_cid], cycles);
  if (gbps < 3.0) fail($sformatf("throughput %0.2f GB/s below 3.0", gbps));
  if (!cpl_status.exists(xor_cid) || cpl_status[xor_cid] != int'(ST_OK))
    fail("the XOR job beside the sectors did not complete as OK");
  else xor_load_verify(xor_cid);
  check_no_wait_grant();
  finish_checks();
endtask

// RANDOM TRAFFIC
task automatic test_random();
  int jobs = 150;
  void'($value$plusargs("JOBS=%d", jobs));
  standard_setup();
  memory_profile($urandom_range(1, 120), $urandom_range(30, 100), $urandom_range(30, 100));
  u_mem.interleave = 1'b1;
  for (int n = 0; n < jobs; n++) begin
    int kind = $urandom_range(9);
    sqe_t e;
    if (kind < 3) e = make_encode($urandom_range(2), $urandom_range(7), $urandom_range(8), $urandom_range(32));
    else if (kind == 3) e = make_decode($urandom_range(2), $urandom_range(7), $urandom_range(8), 0, 0, IMG_ERASED);
    else e = make_decode($urandom_range(2), $urandom_range(7), $urandom_range(8), $urandom_range(32),
                         $urandom_range(2 * BER_1E3), IMG_CHANNEL, $urandom_range(3));
    while (submitted - completed > 200) @(posedge clk_i);
    submit(e);
    if ($urandom_range(19) == 0) begin
      repeat ($urandom_range(300)) @(posedge clk_i);
      dgn_dpi_tlm_abort(e.cid, 0);
      abort_write(e.cid, 2);
    end
    if ($urandom_range(9) == 0) memory_profile($urandom_range(1, 120), $urandom_range(30, 100), $urandom_range(30, 100));
  end
  finish_checks();
endtask

// ONE JOB
// Reproduces a single job: +OP=1 encode or 2 decode, +SLOT, +SIZE, +MQ, +PQ, +BER (per 10^9 bits)
task automatic test_one();
  int op = 2;
  int slot = 1;
  int size = 7;
  int mq = 8;
  int pq = 0;
  int ber = BER_1E3;
  void'($value$plusargs("OP=%d", op));
  void'($value$plusargs("SLOT=%d", slot));
  void'($value$plusargs("SIZE=%d", size));
  void'($value$plusargs("MQ=%d", mq));
  void'($value$plusargs("PQ=%d", pq));
  void'($value$plusargs("BER=%d", ber));
  standard_setup();
  if (op == 1) submit(make_encode(slot, size, mq, pq));
  else submit(make_decode(slot, size, mq, pq, ber));
  finish_checks();
endtask

// CODE TABLE RAM
// The testbench drives the table's min-sum port itself, while no min-sum job runs.
bit ms_drive = 1'b0;
int ms_reads = 0;
int port_waits = 0;

// The port reader forces nets inside the top and watches the table's request ports. A netlist
// keeps neither under these names, so GATE_LEVEL leaves them out and the test fails there.
`ifndef GATE_LEVEL
always @(posedge clk_i) begin
  if (ms_drive && ((u_dut.u_code_table.ld_req_valid_i && !u_dut.u_code_table.ld_req_ready_o) ||
                   (u_dut.u_code_table.enc_req_valid_i && !u_dut.u_code_table.enc_req_ready_o)))
    port_waits++;
end
`endif

task automatic ms_port_reader(int slot);
`ifdef GATE_LEVEL
  fail("the min-sum port reader needs the RTL hierarchy");
`else
  int col = -1;
  // The forced nets are the idle engine's own request outputs, so its assertions on them
  // are off while the testbench drives the port.
  $assertoff(0, u_dut.u_ms_decoder);
  force u_dut.ct_ms_valid = 1'b0;
  while (ms_drive || col >= 0) begin
    @(negedge clk_i);
    if (col >= 0) begin
      for (int g = 0; g < 4; g++) begin
        int word = dgn_dpi_code_get_circ(slot, col, g);
        dgn_circ_t circ = u_dut.ct_ms_circs[g];
        if (!circ.valid || circ.row != ROW_W'(4 * ((word >> 8) & 7) + g)
            || circ.shift != SHIFT_W'(word & 8'hFF))
          fail($sformatf("min-sum port slot %0d column %0d group %0d: %h, want %h", slot, col,
                         g, circ, word));
      end
      ms_reads++;
    end
    col = -1;
    if (ms_drive) begin
      int next = $urandom_range(KB - 1);
      force u_dut.ct_ms_valid = 1'b1;
      force u_dut.ct_ms_slot = SLOT_W'(slot);
      force u_dut.ct_ms_col = COL_W'(next);
      #1;
      if (u_dut.ct_ms_ready) col = next;
    end else begin
      force u_dut.ct_ms_valid = 1'b0;
    end
  end
  release u_dut.ct_ms_valid;
  release u_dut.ct_ms_slot;
  release u_dut.ct_ms_col;
  @(posedge clk_i);
  $asserton(0, u_dut.u_ms_decoder);
`endif
endtask

// A failing sector on slot 2, then back-to-back sectors on slot 0; returns their cycles.
// Every run starts from reset with the same seeds and buffer addresses, so runs without the
// min-sum reads take exactly the same cycles.
task automatic ct_ram_burst(bit with_ms, output longint unsigned cycles);
  longint unsigned start;
  longint unsigned heap = data_next;
  do_reset();
  slots_default_setup();
  rings_setup(256, 256);
  engine_enable();
  memory_profile(80, 100, 100);
  data_next = heap;
  process::self().srandom(test_seed);
  dgn_dpi_channel_seed(test_seed);
  void'(queue_entry(make_decode(2, 7, 8, 0, 30 * BER_1E3)));
  for (int n = 0; n < 12; n++) void'(queue_entry(make_decode(0, 7, 8, 0, BER_1E3)));
  ms_reads = 0;
  if (with_ms) begin
    ms_drive = 1'b1;
    fork
      ms_port_reader(2);
    join_none
  end
  start = cycle;
  ring_doorbell();
  wait_all();
  cycles = last_cpl_cycle - start;
  ms_drive = 1'b0;
  repeat (4) @(posedge clk_i);
endtask

task automatic test_ct_ram();
  int missing;
  logic [31:0] old_word;
  longint unsigned quiet;
  longint unsigned again;
  longint unsigned busy;
  longint unsigned spread;
  do_reset();

  // every column but one written: the enable is refused with ERR 5
  missing = $urandom_range(KB - 1);
  slot_load_default(0, missing);
  slot_enable(0, 1'b0);
  reg_expect(REG_SLOT_STATUS0, 32'h74, 32'h54, "slot 0 enabled with a column unwritten");
  for (int g = 0; g < 4; g++) begin
    reg_write(REG_CT_WINDOW + 16'(4 * (4 * missing + g)), 32'(dgn_dpi_code_get_circ(0, missing, g)));
  end
  slot_enable(0);

  // a window write to a column the walk has passed is refused and changes nothing
  slot_load_default(1);
  reg_read(REG_CT_WINDOW + 16'h1000, old_word);
  reg_write(REG_SLOT_CTRL0 + 16'h4, 32'h1);
  reg_write(REG_CT_WINDOW + 16'h1000, old_word ^ 32'h1, 1);
  reg_expect(REG_SLOT_STATUS0 + 16'h4, 32'h2, 32'h2, "slot 1 still checking after the write");
  reg_poll(REG_SLOT_STATUS0 + 16'h4, 32'h2, 32'h0, 400, "slot 1 check ends");
  reg_expect(REG_SLOT_STATUS0 + 16'h4, 32'h77, 32'h01, "slot 1 enabled");
  reg_expect(REG_CT_WINDOW + 16'h1000, '1, old_word, "window word behind the walk");
  dgn_dpi_tlm_slot_enable(1, 1);

  // a warm reset forgets every written column, so an enable without writes is refused
  do_reset();
  slot_enable(0, 1'b0);
  reg_expect(REG_SLOT_STATUS0, 32'h74, 32'h54, "slot 0 enabled after a warm reset");

  // the min-sum port reading slot 2 never delays the fast path
  ct_ram_burst(1'b0, quiet);
  ct_ram_burst(1'b0, again);
  ct_ram_burst(1'b1, busy);
  $display("tb: failing sector and 12 sectors in %0d and %0d cycles, %0d with %0d min-sum port reads",
           quiet, again, busy, ms_reads);
  // The direct check: the loader and the encoder never wait for the port while the min-sum
  // reads run. Whole runs still differ by a few cycles of testbench timing (two runs without
  // reads have differed by up to 5), so the cycle comparison allows 8 more than the slower run.
  spread = (again > quiet) ? again - quiet : quiet - again;
  if (spread > 8) fail($sformatf("two runs without reads took %0d and %0d cycles", quiet, again));
  if (ms_reads < 100) fail($sformatf("only %0d min-sum port reads", ms_reads));
  if (port_waits != 0) fail($sformatf("the loader or encoder waited %0d cycles for the table port",
                                      port_waits));
  if (busy > ((again > quiet) ? again : quiet) + 8)
    fail($sformatf("fast path took %0d cycles with min-sum port reads, %0d and %0d without", busy,
                   quiet, again));
  finish_checks();
endtask
