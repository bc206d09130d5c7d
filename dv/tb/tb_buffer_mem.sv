module tb_buffer_mem
  import dgn_pkg::*;
  import tb_dpi_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic [AXI_ID_W-1:0]   awid_i,
  input  logic [AXI_ADDR_W-1:0] awaddr_i,
  input  logic [7:0]            awlen_i,
  input  logic [2:0]            awsize_i,
  input  logic [1:0]            awburst_i,
  input  logic                  awlock_i,
  input  logic [3:0]            awcache_i,
  input  logic [2:0]            awprot_i,
  input  logic [3:0]            awqos_i,
  input  logic                  awvalid_i,
  output logic                  awready_o,
  input  logic [AXI_DATA_W-1:0] wdata_i,
  input  logic [AXI_STRB_W-1:0] wstrb_i,
  input  logic                  wlast_i,
  input  logic                  wvalid_i,
  output logic                  wready_o,
  output logic [AXI_ID_W-1:0]   bid_o,
  output logic [1:0]            bresp_o,
  output logic                  bvalid_o,
  input  logic                  bready_i,
  input  logic [AXI_ID_W-1:0]   arid_i,
  input  logic [AXI_ADDR_W-1:0] araddr_i,
  input  logic [7:0]            arlen_i,
  input  logic [2:0]            arsize_i,
  input  logic [1:0]            arburst_i,
  input  logic                  arlock_i,
  input  logic [3:0]            arcache_i,
  input  logic [2:0]            arprot_i,
  input  logic [3:0]            arqos_i,
  input  logic                  arvalid_i,
  output logic                  arready_o,
  output logic [AXI_ID_W-1:0]   rid_o,
  output logic [AXI_DATA_W-1:0] rdata_o,
  output logic [1:0]            rresp_o,
  output logic                  rlast_o,
  output logic                  rvalid_o,
  input  logic                  rready_i
);

  // KNOBS
  int unsigned read_latency = 80;
  int unsigned write_latency = 4;
  int unsigned ready_percent = 100;  // chance an AR/AW/W ready is high
  int unsigned valid_percent = 100;  // chance an R/B beat is offered
  bit          interleave = 1'b0;  // R beats of different IDs interleave
  bit          in_order = 1'b0;  // bursts are served in the order they were accepted
  int unsigned aw_wait_percent = 50;  // 512-byte windows whose AWREADY waits for WVALID
  bit          wlast_after_aw = 1'b1;  // WLAST is accepted only once its AW is
  bit          check_writes = 1'b1;
  logic [(1<<AXI_ID_W)-1:0] read_hold = '0;  // R beats of these IDs wait until cleared

  // Reorder mode: each read burst takes up to reorder_spread extra cycles of latency, so younger
  // bursts of other IDs often overtake older ones, and the next beat goes to another ID when one
  // is due. Bursts of one ID still return in order.
  bit          reorder = 1'b0;
  int unsigned reorder_spread = 160;

  // Slow mode: AR, AW and W are accepted, and R beats given, only in every n-th cycle
  int unsigned ar_every = 1;
  int unsigned r_every = 1;
  int unsigned aw_every = 1;
  int unsigned w_every = 1;

  // MEMORY
  logic [AXI_DATA_W-1:0] lines[longint unsigned];

  function automatic byte unsigned read_byte(longint unsigned addr);
    longint unsigned line = addr >> 5;
    if (!lines.exists(line)) return 8'h00;
    return lines[line][8*int'(addr&31)+:8];
  endfunction

  function automatic void write_byte(longint unsigned addr, byte unsigned value);
    longint unsigned line = addr >> 5;
    if (!lines.exists(line)) lines[line] = '0;
    lines[line][8*int'(addr&31)+:8] = value;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_line(longint unsigned line);
    if (!lines.exists(line)) return '0;
    return lines[line];
  endfunction

  // ERROR RANGES
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit write;
    logic [1:0] resp;
    int unsigned passes;  // beats of the range still answered OKAY
  } err_range_t;
  err_range_t err_ranges[$];

  // A range with passes > 0 answers its first beats OKAY, so a test can fail one given read
  // of a beat that a job reads several times
  function automatic void add_error(longint unsigned lo, longint unsigned hi, bit write,
                                    logic [1:0] resp, int unsigned passes = 0);
    err_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.write = write;
    range.resp = resp;
    range.passes = passes;
    err_ranges.push_back(range);
  endfunction

  function automatic void clear_errors();
    err_ranges.delete();
  endfunction

  // Called once for every beat handed out
  function automatic logic [1:0] beat_resp(longint unsigned addr, bit write);
    foreach (err_ranges[i]) begin
      if (err_ranges[i].write == write && addr + 32 > err_ranges[i].lo && addr < err_ranges[i].hi) begin
        if (err_ranges[i].passes == 0) return err_ranges[i].resp;
        err_ranges[i].passes--;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  // BURST STATE
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned addr;
    int beats;
    int sent;
    longint unsigned due;
    logic [1:0] resp;
    bit failed;  // an error beat of this burst was handed out
    longint unsigned order;  // acceptance order of a read burst
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } wbeat_t;

  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  wbeat_t w_q[$];
  int rd_current;  // index in rd_q of the beat on R, -1 when none
  int b_current;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned bad_writes;
  int unsigned rd_outstanding_max;
  int unsigned wr_outstanding_max;
  int unsigned wr_outstanding;

  // Read beats out of acceptance order, per client (ID[3:2])
  longint unsigned rd_accepted;
  logic [AXI_ID_W-1:0] r_last_id;  // ID of the latest beat handed out
  bit r_last_open;  // the burst of that beat has beats left
  bit r_overtakes;  // the beat on R overtakes an older burst of another ID
  bit r_switches;  // the beat on R interleaves with an unfinished burst of another ID
  int unsigned overtaking_beats[4];
  int unsigned interleaved_beats[4];

  // W bursts against AW bursts, as W may lead its address
  int unsigned aw_accepted;
  int unsigned w_done;  // W bursts whose last beat was accepted
  bit w_in_burst;
  int unsigned w_seen;  // W bursts whose WVALID was seen
  logic aw_ready_q;
  logic w_ready_q;
  int unsigned aw_accepted_q;
  int unsigned w_done_q;
  int unsigned w_seen_q;

  // Failing bursts handed out (a read burst once, at its first failing beat), and the latest one
  int unsigned err_responses;
  longint unsigned err_last_addr;
  logic [AXI_ID_W-1:0] err_last_id;
  logic err_last_write;
  logic [1:0] err_last_resp;

  function automatic void clear_error_log();
    err_responses = 0;
    err_last_addr = 0;
    err_last_id = '0;
    err_last_write = 1'b0;
    err_last_resp = '0;
  endfunction

  // Handshake history for the stability checks
  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;
  logic [AXI_ID_W+AXI_ADDR_W+8-1:0] ar_payload_q;
  logic [AXI_ID_W+AXI_ADDR_W+8-1:0] aw_payload_q;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_payload_q;

  function automatic void fail(string what);
    errors++;
    $error("axi memory: %s", what);
  endfunction

  function automatic void check_burst(string kind, logic [AXI_ID_W-1:0] id,
                                      logic [AXI_ADDR_W-1:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic lock,
                                      logic [3:0] cache, logic [2:0] prot, logic [3:0] qos);
    if (size != 3'd5 || burst != 2'b01 || lock || cache != 4'b0011 || prot != 0 || qos != 0)
      fail($sformatf("%s attributes size %0d burst %0d lock %0d cache %0h prot %0d qos %0d", kind,
                     size, burst, lock, cache, prot, qos));
    if (len > 8'd15) fail($sformatf("%s burst of %0d beats", kind, len + 1));
    if (addr[4:0] != 0) fail($sformatf("%s address %h not 32-byte aligned", kind, addr));
    if ((addr & 40'h1FF) + (40'(len) + 1) * 32 > 512)
      fail($sformatf("%s burst at %h of %0d beats crosses 512 bytes", kind, addr, len + 1));
    if (id[1:0] != 0) fail($sformatf("%s id %h low bits not zero", kind, id));
  endfunction

  // Oldest burst of each ID not held is eligible; returns a random eligible index or -1
  function automatic int pick(ref burst_t q[$], input bit need_due,
                              input logic [(1<<AXI_ID_W)-1:0] hold = '0);
    int candidates[$];
    bit seen[1 << AXI_ID_W];
    foreach (q[i]) begin
      if (!seen[q[i].id]) begin
        seen[q[i].id] = 1'b1;
        if ((!need_due || q[i].due <= cycle) && !hold[q[i].id]) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    if (in_order) return candidates[0];
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // A burst accepted and not finished that touches [lo, hi)
  function automatic bit range_busy(longint unsigned lo, longint unsigned hi);
    foreach (rd_q[i])
      if (rd_q[i].addr < hi && lo < rd_q[i].addr + 64'(32 * rd_q[i].beats)) return 1'b1;
    foreach (aw_q[i])
      if (aw_q[i].addr < hi && lo < aw_q[i].addr + 64'(32 * aw_q[i].beats)) return 1'b1;
    foreach (b_q[i])
      if (b_q[i].addr < hi && lo < b_q[i].addr + 64'(32 * b_q[i].beats)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // True in the cycle after this edge when the slow mode lets a channel move
  function automatic bit next_turn(int unsigned every);
    return every <= 1 || (cycle + 1) % 64'(every) == 0;
  endfunction

  // Reorder mode: the oldest due burst of an ID other than the latest beat's, when there is one
  function automatic int pick_other(input logic [(1<<AXI_ID_W)-1:0] hold);
    int candidates[$];
    bit seen[1 << AXI_ID_W];
    foreach (rd_q[i]) begin
      if (!seen[rd_q[i].id]) begin
        seen[rd_q[i].id] = 1'b1;
        if (rd_q[i].due <= cycle && !hold[rd_q[i].id] && rd_q[i].id != r_last_id)
          candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return pick(rd_q, 1'b1, hold);
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // A read burst accepted before rd_q[index], of another ID, with beats still to send
  function automatic bit overtakes(int index);
    foreach (rd_q[i])
      if (rd_q[i].order < rd_q[index].order && rd_q[i].id != rd_q[index].id) return 1'b1;
    return 1'b0;
  endfunction

  // Drops every transaction in flight; memory contents stay
  function automatic void drop_transactions();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_q.delete();
    rd_current = -1;
    b_current = -1;
    wr_outstanding = 0;
    r_last_open = 1'b0;
    aw_accepted = 0;
    w_done = 0;
    w_in_burst = 1'b0;
    w_seen = 0;
  endfunction

  // The choice follows the burst's 512-byte window, so a job's bus timing repeats when it runs
  // again at the same addresses, as the abort sweep expects.
  function automatic bit aw_waits(logic [AXI_ADDR_W-1:0] addr, int unsigned percent);
    longint unsigned hash = 64'(addr >> 9) * 64'h9E37_79B9_7F4A_7C15;
    return (hash >> 40) % 100 < 64'(percent);
  endfunction

  // READY
  // AWREADY of a waiting burst rises only after WVALID of that burst was seen on an earlier
  // edge. The top-level testbench pairs WLAST with AW in handshake order, so WLAST is held
  // until its AW is accepted, in this cycle or before.
  assign awready_o = aw_ready_q &&
                     (!aw_waits(awaddr_i, aw_wait_percent) || w_seen_q > aw_accepted_q);
  assign wready_o = w_ready_q && !(wlast_after_aw && wlast_i &&
                                   w_done_q >= aw_accepted_q + 32'(awvalid_i && awready_o));

  initial begin
    void'($value$plusargs("AW_WAIT_PERCENT=%d", aw_wait_percent));
    clear_error_log();
    rd_current = -1;
    b_current = -1;
    cycle = 0;
    rd_accepted = 0;
    r_last_id = '0;
    r_last_open = 1'b0;
    r_overtakes = 1'b0;
    r_switches = 1'b0;
  end

  // The queues are plain variables owned by this one process, so blocking updates are intended.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_transactions();
      arready_o <= 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
      aw_accepted_q <= 0;
      w_done_q <= 0;
      w_seen_q <= 0;
      rvalid_o <= 1'b0;
      bvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q <= 1'b0;
    end else begin
      cycle++;

      // STABILITY
      if (ar_wait_q && (!arvalid_i || ar_payload_q != {arid_i, araddr_i, arlen_i}))
        fail("AR dropped or changed before ready");
      if (aw_wait_q && (!awvalid_i || aw_payload_q != {awid_i, awaddr_i, awlen_i}))
        fail("AW dropped or changed before ready");
      if (w_wait_q && (!wvalid_i || w_payload_q != {wdata_i, wstrb_i, wlast_i}))
        fail("W dropped or changed before ready");
      ar_wait_q <= arvalid_i && !arready_o;
      aw_wait_q <= awvalid_i && !awready_o;
      w_wait_q <= wvalid_i && !wready_o;
      ar_payload_q <= {arid_i, araddr_i, arlen_i};
      aw_payload_q <= {awid_i, awaddr_i, awlen_i};
      w_payload_q <= {wdata_i, wstrb_i, wlast_i};

      // READ ADDRESS
      if (arvalid_i && arready_o) begin
        burst_t burst;
        check_burst("AR", arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i,
                    arprot_i, arqos_i);
        burst.id = arid_i;
        burst.addr = 64'(araddr_i);
        burst.beats = int'(arlen_i) + 1;
        burst.sent = 0;
        burst.due = cycle + 64'(read_latency) + (reorder ? 64'($urandom_range(reorder_spread)) : 0);
        burst.resp = AXI_RESP_OKAY;
        burst.failed = 1'b0;
        burst.order = rd_accepted++;
        rd_q.push_back(burst);
        if (rd_q.size() > 16) fail($sformatf("%0d read bursts outstanding", rd_q.size()));
        if (rd_q.size() > rd_outstanding_max) rd_outstanding_max = rd_q.size();
      end
      arready_o <= chance(ready_percent) && next_turn(ar_every);

      // READ DATA
      if (rvalid_o && rready_i) begin
        if (rresp_o[1] && !rd_q[rd_current].failed) begin
          rd_q[rd_current].failed = 1'b1;
          err_responses++;
          err_last_addr = rd_q[rd_current].addr;
          err_last_id = rid_o;
          err_last_write = 1'b0;
          err_last_resp = rresp_o;
        end
        if (r_overtakes) overtaking_beats[rid_o[3:2]]++;
        if (r_switches) interleaved_beats[rid_o[3:2]]++;
        r_last_id = rid_o;
        rd_q[rd_current].sent++;
        r_last_open = rd_q[rd_current].sent != rd_q[rd_current].beats;
        if (rd_q[rd_current].sent == rd_q[rd_current].beats) begin
          rd_q.delete(rd_current);
          reads_done++;
          rd_current = -1;
        end else if (interleave || reorder) begin
          rd_current = -1;
        end
      end
      if (!(rvalid_o && !rready_i)) begin
        rvalid_o <= 1'b0;
        if (rd_current < 0) rd_current = reorder ? pick_other(read_hold) : pick(rd_q, 1'b1, read_hold);
        if (rd_current >= 0 && chance(valid_percent) && next_turn(r_every)) begin
          automatic longint unsigned addr = rd_q[rd_current].addr + 32 * rd_q[rd_current].sent;
          r_overtakes <= overtakes(rd_current);
          r_switches <= r_last_open && rd_q[rd_current].id != r_last_id;
          rvalid_o <= 1'b1;
          rid_o <= rd_q[rd_current].id;
          rdata_o <= read_line(addr >> 5);
          rresp_o <= beat_resp(addr, 1'b0);
          rlast_o <= rd_q[rd_current].sent == rd_q[rd_current].beats - 1;
        end
      end

      // W may lead its AW, but only for bursts granted: AWs accepted and the one presented
      if (wvalid_i && w_done >= aw_accepted + 32'(awvalid_i))
        fail($sformatf("W burst %0d offered with %0d AW bursts accepted and AWVALID %0d",
                       w_done + 1, aw_accepted, awvalid_i));
      if (wvalid_i || w_in_burst) w_seen = w_done + 1;

      // WRITE ADDRESS
      if (awvalid_i && awready_o) begin
        burst_t burst;
        check_burst("AW", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i,
                    awprot_i, awqos_i);
        burst.id = awid_i;
        burst.addr = 64'(awaddr_i);
        burst.beats = int'(awlen_i) + 1;
        burst.sent = 0;
        burst.due = 0;
        burst.resp = AXI_RESP_OKAY;
        burst.failed = 1'b0;
        aw_q.push_back(burst);
        aw_accepted++;
        wr_outstanding++;
        if (wr_outstanding > 16) fail($sformatf("%0d write bursts outstanding", wr_outstanding));
        if (wr_outstanding > wr_outstanding_max) wr_outstanding_max = wr_outstanding;
      end
      aw_ready_q <= chance(ready_percent) && next_turn(aw_every);

      // WRITE DATA
      // Beats are kept in order and paired with AW bursts in order, before or after their AW.
      if (wvalid_i && wready_o) begin
        wbeat_t beat;
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.last = wlast_i;
        w_q.push_back(beat);
        w_in_burst = !wlast_i;
        if (wlast_i) w_done++;
      end
      aw_accepted_q <= aw_accepted;
      w_done_q <= w_done;
      w_seen_q <= w_seen;
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        automatic wbeat_t beat = w_q.pop_front();
        automatic longint unsigned addr = aw_q[0].addr + 32 * aw_q[0].sent;
        automatic logic [1:0] resp = beat_resp(addr, 1'b1);
        if (resp != AXI_RESP_OKAY && !aw_q[0].resp[1]) aw_q[0].resp = resp;
        for (int k = 0; k < AXI_STRB_W; k++) begin
          if (beat.strb[k]) begin
            if (check_writes && dgn_dpi_tlm_write_allowed(addr + 64'(k)) == 0) begin
              bad_writes++;
              fail($sformatf("write to %h outside every destination", addr + 64'(k)));
            end
            if (!resp[1]) write_byte(addr + 64'(k), beat.data[8*k+:8]);
          end
        end
        aw_q[0].sent++;
        if (beat.last != (aw_q[0].sent == aw_q[0].beats))
          fail($sformatf("WLAST %0d on beat %0d of %0d", beat.last, aw_q[0].sent, aw_q[0].beats));
        if (aw_q[0].sent == aw_q[0].beats) begin
          automatic burst_t done = aw_q.pop_front();
          done.due = cycle + 64'(write_latency);
          b_q.push_back(done);
        end
      end
      w_ready_q <= chance(ready_percent) && next_turn(w_every);

      // WRITE RESPONSE
      if (bvalid_o && bready_i) begin
        if (bresp_o[1]) begin
          err_responses++;
          err_last_addr = b_q[b_current].addr;
          err_last_id = bid_o;
          err_last_write = 1'b1;
          err_last_resp = bresp_o;
        end
        b_q.delete(b_current);
        b_current = -1;
        wr_outstanding--;
        writes_done++;
      end
      if (!(bvalid_o && !bready_i)) begin
        bvalid_o <= 1'b0;
        b_current = pick(b_q, 1'b1);
        if (b_current >= 0 && chance(valid_percent)) begin
          bvalid_o <= 1'b1;
          bid_o <= b_q[b_current].id;
          bresp_o <= b_q[b_current].resp;
        end else begin
          b_current = -1;
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
