// ENCODER PARITY LATENCY AND SOURCE RATE AT THE PORTS
// A job's figure is the number of cycles from its last source R beat (encoder input) to the
// last W beat that carries one of its parity bytes. The requirement allows 40.
// The requirement also asks for 256 bits, one R beat, a cycle. With no other job in the block
// and a memory that is always ready, the encoder takes its source at one beat a cycle, so the
// source R beats of an encode alone span as many cycles as there are beats.
localparam int ENC_PARITY_DEADLINE = 40;
localparam int ENC_READ_LATENCY = 20;
localparam int ENC_WRITE_LATENCY = 4;

// Where a 512-byte boundary falls in the parity beats of the destination
typedef enum int {
  ENC_SPLIT_AT_PARITY,  // on the first parity beat
  ENC_SPLIT_AFTER_FIRST,  // on the second
  ENC_SPLIT_MIDDLE,
  ENC_SPLIT_AT_LAST,  // the last parity beat starts a burst
  ENC_SPLIT_AT_END,  // the image ends on the boundary
  ENC_SPLITS
} enc_split_e;

// JOB ON WATCH
bit enc_watch = 1'b0;
longint unsigned enc_parity_lo;  // parity bytes of the job, [lo, hi)
longint unsigned enc_parity_hi;
int unsigned enc_src_beats;
longint unsigned enc_src_first;
longint unsigned enc_src_last;
int unsigned enc_parity_beats;
int unsigned enc_parity_bursts;
longint unsigned enc_parity_first;
longint unsigned enc_parity_last;
longint unsigned enc_fast_w[$];  // W beats of fast-path bursts while on watch

// GROUP ON WATCH
// Encodes submitted back to back, on one doorbell. A source R beat belongs to the encode whose
// source holds its address (from the AR burst it answers), a parity W beat to the encode whose
// parity bytes it writes.
localparam int ENC_GROUP_TAIL = 6;  // source beats left when the encoder tail begins

typedef struct {
  longint unsigned addr;
  int beats;
  int taken;
} enc_group_ar_t;

bit enc_group_on = 1'b0;
longint unsigned enc_group_src_lo[$];  // source bytes, [lo, hi)
longint unsigned enc_group_src_hi[$];
longint unsigned enc_group_parity_lo[$];  // parity bytes, [lo, hi)
longint unsigned enc_group_parity_hi[$];
int enc_group_src_beats[$];
int enc_group_src_seen[$];
longint unsigned enc_group_src_first[$];
longint unsigned enc_group_tail_first[$];  // sixth-last source beat
longint unsigned enc_group_src_last[$];
int enc_group_tail_held[$];  // tail cycles with a source beat offered and not taken
int enc_group_tail_empty[$];  // tail cycles with no source beat offered
int enc_group_parity_seen[$];
longint unsigned enc_group_parity_last[$];
int enc_group_tail_open = -1;  // encode between its sixth-last and last source beats
int enc_group_stray = 0;  // encoder beats of no encode in the group
enc_group_ar_t enc_group_ar_q[$];
longint unsigned enc_group_other_w[$];  // W beats of other clients
int enc_group_other_client[$];

function automatic int enc_group_source_owner(longint unsigned addr);
  foreach (enc_group_src_lo[k])
    if (addr >= enc_group_src_lo[k] && addr < enc_group_src_hi[k]) return k;
  return -1;
endfunction

function automatic int enc_group_parity_owner(longint unsigned addr,
                                              logic [AXI_STRB_W-1:0] strb);
  foreach (enc_group_parity_lo[k])
    if (enc_parity_beat(addr, strb, enc_group_parity_lo[k], enc_group_parity_hi[k])) return k;
  return -1;
endfunction

// AR and R of the encoder input in one cycle
function automatic void enc_group_r_cycle();
  if (arvalid && arready && arid[3:2] == 2'(RD_ENC)) begin
    enc_group_ar_t burst;
    burst.addr = 64'(araddr);
    burst.beats = int'(arlen) + 1;
    burst.taken = 0;
    enc_group_ar_q.push_back(burst);
  end

  if (rvalid && rready && rid[3:2] == 2'(RD_ENC)) begin
    longint unsigned addr;
    int owner;
    if (enc_group_ar_q.size() == 0) begin
      enc_group_stray++;
      return;
    end
    addr = enc_group_ar_q[0].addr + 64'(32 * enc_group_ar_q[0].taken);
    enc_group_ar_q[0].taken++;
    if (enc_group_ar_q[0].taken == enc_group_ar_q[0].beats) void'(enc_group_ar_q.pop_front());
    owner = enc_group_source_owner(addr);
    if (owner < 0) begin
      enc_group_stray++;
      return;
    end
    if (enc_group_src_seen[owner] == 0) enc_group_src_first[owner] = cycle;
    enc_group_src_seen[owner]++;
    if (enc_group_src_seen[owner] == enc_group_src_beats[owner] - (ENC_GROUP_TAIL - 1)) begin
      enc_group_tail_first[owner] = cycle;
      enc_group_tail_open = owner;
    end
    if (enc_group_src_seen[owner] == enc_group_src_beats[owner]) begin
      enc_group_src_last[owner] = cycle;
      if (enc_group_tail_open == owner) enc_group_tail_open = -1;
    end
  end else if (enc_group_tail_open >= 0) begin
    if (rvalid && rid[3:2] == 2'(RD_ENC)) enc_group_tail_held[enc_group_tail_open]++;
    else enc_group_tail_empty[enc_group_tail_open]++;
  end
endfunction

// A W beat once its burst is known
function automatic void enc_group_w_beat(logic [AXI_ID_W-1:0] id, longint unsigned addr,
                                         logic [AXI_STRB_W-1:0] strb, longint unsigned at);
  int owner;
  if (id[3:2] != 2'(WR_ENC)) begin
    enc_group_other_w.push_back(at);
    enc_group_other_client.push_back(int'(id[3:2]));
    return;
  end
  owner = enc_group_parity_owner(addr, strb);
  if (owner < 0) return;
  enc_group_parity_seen[owner]++;
  enc_group_parity_last[owner] = at;
endfunction

// W BEATS AGAINST AW BURSTS
// W may run ahead of its AW, so beats wait here until the AW of their burst is seen.
typedef struct {
  logic [AXI_ID_W-1:0] id;
  longint unsigned addr;
  int beats;
  int sent;
  bit parity;  // a beat of the burst carried parity of the job on watch
} enc_aw_t;

enc_aw_t enc_aw_q[$];
longint unsigned enc_w_cycle[$];
logic [AXI_STRB_W-1:0] enc_w_strb[$];

// A W beat that enables a byte of [lo, hi)
function automatic bit enc_parity_beat(longint unsigned addr, logic [AXI_STRB_W-1:0] strb,
                                       longint unsigned lo, longint unsigned hi);
  for (int k = 0; k < AXI_STRB_W; k++)
    if (strb[k] && addr + 64'(k) >= lo && addr + 64'(k) < hi) return 1'b1;
  return 1'b0;
endfunction

always @(posedge clk_i) begin
  if (!rst_ni) begin
    enc_aw_q.delete();
    enc_w_cycle.delete();
    enc_w_strb.delete();
  end else begin
    if (enc_watch && rvalid && rready && rid[3:2] == 2'(RD_ENC)) begin
      if (enc_src_beats == 0) enc_src_first = cycle;
      enc_src_beats++;
      enc_src_last = cycle;
    end
    if (enc_group_on) enc_group_r_cycle();
    if (awvalid && awready) begin
      enc_aw_t burst;
      burst.id = awid;
      burst.addr = 64'(awaddr);
      burst.beats = int'(awlen) + 1;
      burst.sent = 0;
      burst.parity = 1'b0;
      enc_aw_q.push_back(burst);
    end
    if (wvalid && wready) begin
      enc_w_cycle.push_back(cycle);
      enc_w_strb.push_back(wstrb);
    end

    while (enc_aw_q.size() > 0 && enc_w_cycle.size() > 0) begin
      automatic longint unsigned beat_cycle = enc_w_cycle.pop_front();
      automatic logic [AXI_STRB_W-1:0] strb = enc_w_strb.pop_front();
      automatic longint unsigned addr = enc_aw_q[0].addr + 64'(32 * enc_aw_q[0].sent);
      if (enc_watch && enc_aw_q[0].id[3:2] == 2'(WR_FAST)) enc_fast_w.push_back(beat_cycle);
      if (enc_group_on) enc_group_w_beat(enc_aw_q[0].id, addr, strb, beat_cycle);
      if (enc_watch && enc_aw_q[0].id[3:2] == 2'(WR_ENC)
          && enc_parity_beat(addr, strb, enc_parity_lo, enc_parity_hi)) begin
        if (enc_parity_beats == 0) enc_parity_first = beat_cycle;
        enc_parity_last = beat_cycle;
        enc_parity_beats++;
        if (!enc_aw_q[0].parity) enc_parity_bursts++;
        enc_aw_q[0].parity = 1'b1;
      end
      enc_aw_q[0].sent++;
      if (enc_aw_q[0].sent == enc_aw_q[0].beats) void'(enc_aw_q.pop_front());
    end
  end
end

// OFFSETS
// Window position (beat 0 to 15 of its 512-byte window) of the first parity beat that puts
// the boundary where the split asks
function automatic int enc_split_position(enc_split_e split, int parity_beats);
  case (split)
    ENC_SPLIT_AT_PARITY: return 0;
    ENC_SPLIT_AFTER_FIRST: return 15;
    ENC_SPLIT_MIDDLE: return (16 - (parity_beats / 2) % 16) % 16;
    ENC_SPLIT_AT_LAST: return (16 - (parity_beats - 1) % 16) % 16;
    default: return (16 - parity_beats % 16) % 16;
  endcase
endfunction

// RESULTS
int enc_best[int];  // by MB
int enc_worst[int];
int enc_jobs[int];
int enc_over_mb[int];
logic [15:0] enc_offsets[int];  // destination beats in a 512-byte window, by MB
int enc_over = 0;
int enc_src_worst[int];  // source cycles less source beats, by MB
int enc_src_worst_beats = 0;  // the encode furthest from one beat a cycle
int enc_src_worst_cycles = 0;
int enc_src_slow = 0;  // encodes that took their source in more cycles than beats

// The watch on one encode of S + M source bytes and an image of len bytes at its destination.
// Its source beats are the R beats of the encoder input (one encode at a time), its parity beats
// the W beats of encoder output bursts that carry a byte of [DST + S + M, DST + len).
function automatic void enc_watch_arm(sqe_t e, int s, int m, int len);
  enc_parity_lo = e.dst + 64'(s + m);
  enc_parity_hi = e.dst + 64'(len);
  enc_src_beats = 0;
  enc_parity_beats = 0;
  enc_parity_bursts = 0;
  enc_fast_w.delete();
  enc_watch = 1'b1;
endfunction

// Ends the watch once the encode has completed; the figure is the cycles from the last source
// R beat to the last parity W beat. False, with a failure, when the beats are not those expected.
function automatic bit enc_watch_end(string what, int src_beats, int parity_beats,
                                     output int figure);
  enc_watch = 1'b0;
  figure = 0;
  if (enc_src_beats != src_beats || enc_parity_beats != parity_beats) begin
    fail($sformatf("%s: %0d source beats and %0d parity beats seen, expected %0d and %0d", what,
                   enc_src_beats, enc_parity_beats, src_beats, parity_beats));
    return 1'b0;
  end
  figure = int'(longint'(enc_parity_last) - longint'(enc_src_last));
  return 1'b1;
endfunction

// A figure against the requirement, kept by MB
function automatic void enc_record(int mb, int figure, string what);
  if (figure > ENC_PARITY_DEADLINE) begin
    fail($sformatf("%s: last parity beat %0d cycles after the last source beat, limit %0d", what,
                   figure, ENC_PARITY_DEADLINE));
    enc_over++;
    enc_over_mb[mb] = enc_over_mb.exists(mb) ? enc_over_mb[mb] + 1 : 1;
  end
  if (!enc_best.exists(mb) || figure < enc_best[mb]) enc_best[mb] = figure;
  if (!enc_worst.exists(mb) || figure > enc_worst[mb]) enc_worst[mb] = figure;
  enc_jobs[mb] = enc_jobs.exists(mb) ? enc_jobs[mb] + 1 : 1;
endfunction

// The source rate of an encode alone against one beat a cycle, kept by MB
function automatic void enc_source_record(int mb, string what);
  int cycles = int'(enc_src_last - enc_src_first) + 1;
  int extra = cycles - int'(enc_src_beats);
  if (extra != 0) begin
    fail($sformatf("%s: %0d source beats taken over %0d cycles, %0d more than at one beat a cycle",
                   what, enc_src_beats, cycles, extra));
    enc_src_slow++;
  end
  if (!enc_src_worst.exists(mb) || extra > enc_src_worst[mb]) enc_src_worst[mb] = extra;
  if (enc_src_worst_beats == 0 || extra > enc_src_worst_cycles - enc_src_worst_beats) begin
    enc_src_worst_beats = int'(enc_src_beats);
    enc_src_worst_cycles = cycles;
  end
endfunction

// One encode alone: source anywhere, destination placed so that a 512-byte boundary falls as
// the split asks
task automatic enc_latency_job(int slot, int size, int mq, int pq, enc_split_e split);
  sqe_t e;
  int s = 512 * (size + 1);
  int m = 8 * mq;
  int len = dgn_dpi_image_bytes(slot, s, m, 8 * pq);
  int mb = dgn_dpi_code_get_cfg(slot) & 32'h1F;
  int first = (s + m) / 32;  // image beat of the first parity byte
  int parity_beats = (len + 31) / 32 - first;
  int src_beats = (s + m + 31) / 32;
  int position = enc_split_position(split, parity_beats);
  int offset = 32 * ((position - first % 16 + 16) % 16);
  int figure;
  string what;

  // make_encode's own destination is left unused
  e = make_encode(slot, size, mq, pq);
  e.dst = ((data_next + 511) & ~64'd511) + 64'(offset);
  data_next = (e.dst + 64'(len) + 63) & ~64'd31;
  mem_fill_random(e.dst, len);
  what = $sformatf("MB %0d S %0d M %0d P %0d, destination at %0d in its 512-byte window, %0d parity beats from window beat %0d",
                   mb, s, m, 8 * pq, offset, parity_beats, position);

  enc_watch_arm(e, s, m, len);
  submit(e);
  wait_all();
  if (!enc_watch_end(what, src_beats, parity_beats, figure)) return;
  $display("tb: %s: source beats over %0d cycles, %0d parity bursts, parity beats %0d to %0d cycles after the last source beat",
           what, int'(enc_src_last - enc_src_first) + 1, enc_parity_bursts,
           int'(longint'(enc_parity_first) - longint'(enc_src_last)), figure);
  enc_record(mb, figure, what);
  enc_source_record(mb, what);
  if (!enc_offsets.exists(mb)) enc_offsets[mb] = '0;
  enc_offsets[mb][offset / 32] = 1'b1;
endtask

// RESULTS OF THE GROUPS
int enc_group_jobs[int];  // by MB
int enc_group_hits[int];  // encodes with a W beat of another client during their source
int enc_group_hits_small[int];  // of those, 512-byte sectors
int enc_group_hits_completion[int];  // encodes with a completion write during their source
int enc_group_tail_worst[int];  // cycles for the last six source beats
int enc_group_tail_slow[int];  // encodes whose last six source beats took more than six cycles
int enc_group_parity_worst[int];
int enc_group_worst = 0;
string enc_group_worst_what = "";

function automatic void enc_group_clear();
  enc_group_src_lo.delete();
  enc_group_src_hi.delete();
  enc_group_parity_lo.delete();
  enc_group_parity_hi.delete();
  enc_group_src_beats.delete();
  enc_group_src_seen.delete();
  enc_group_src_first.delete();
  enc_group_tail_first.delete();
  enc_group_src_last.delete();
  enc_group_tail_held.delete();
  enc_group_tail_empty.delete();
  enc_group_parity_seen.delete();
  enc_group_parity_last.delete();
  enc_group_ar_q.delete();
  enc_group_other_w.delete();
  enc_group_other_client.delete();
  enc_group_tail_open = -1;
  enc_group_stray = 0;
endfunction

function automatic void enc_group_count(ref int counts[int], input int mb);
  counts[mb] = counts.exists(mb) ? counts[mb] + 1 : 1;
endfunction

// One encode of a group against the tail rule and the parity deadline
function automatic void enc_group_judge(int k, int mb, bit shortest, int parity_beats, string what);
  int tail;
  int figure;
  int other = 0;
  int completion = 0;
  longint first_other = -1;

  if (enc_group_src_seen[k] != enc_group_src_beats[k] || enc_group_parity_seen[k] != parity_beats) begin
    fail($sformatf("%s: %0d source beats and %0d parity beats seen, expected %0d and %0d", what,
                   enc_group_src_seen[k], enc_group_parity_seen[k], enc_group_src_beats[k],
                   parity_beats));
    return;
  end
  tail = int'(enc_group_src_last[k] - enc_group_tail_first[k]) + 1;
  figure = int'(longint'(enc_group_parity_last[k]) - longint'(enc_group_src_last[k]));
  foreach (enc_group_other_w[j]) begin
    if (enc_group_other_w[j] < enc_group_src_first[k] || enc_group_other_w[j] > enc_group_src_last[k])
      continue;
    if (first_other < 0) first_other = longint'(enc_group_other_w[j] - enc_group_src_first[k]);
    other++;
    if (enc_group_other_client[j] == WR_CPL) completion++;
  end
  what = $sformatf("%s, source over %0d cycles, %0d W %s of other clients during it (%0d of completion writes)",
                   what, int'(enc_group_src_last[k] - enc_group_src_first[k]) + 1, other,
                   other == 1 ? "beat" : "beats", completion);
  if (other > 0) what = $sformatf("%s, the first %0d cycles after its first source beat", what,
                                  first_other);
  $display("tb: %s: last six source beats over %0d cycles, parity %0d cycles after the last source beat",
           what, tail, figure);

  enc_group_count(enc_group_jobs, mb);
  if (other > 0) enc_group_count(enc_group_hits, mb);
  if (other > 0 && shortest) enc_group_count(enc_group_hits_small, mb);
  if (completion > 0) enc_group_count(enc_group_hits_completion, mb);
  if (tail != ENC_GROUP_TAIL) begin
    fail($sformatf("%s: last six source beats taken over %0d cycles, %0d with a beat offered and not taken, %0d with none offered",
                   what, tail, enc_group_tail_held[k], enc_group_tail_empty[k]));
    enc_group_count(enc_group_tail_slow, mb);
  end
  if (!enc_group_tail_worst.exists(mb) || tail > enc_group_tail_worst[mb])
    enc_group_tail_worst[mb] = tail;
  if (tail > enc_group_worst) begin
    enc_group_worst = tail;
    enc_group_worst_what = what;
  end
  if (figure > ENC_PARITY_DEADLINE)
    fail($sformatf("%s: last parity beat %0d cycles after the last source beat, limit %0d", what,
                   figure, ENC_PARITY_DEADLINE));
  if (!enc_group_parity_worst.exists(mb) || figure > enc_group_parity_worst[mb])
    enc_group_parity_worst[mb] = figure;
endfunction

// Encodes of the given sizes (0 for 512 bytes, 1 for 1,048 bytes, 7 for 4,160 bytes), each
// with its destination at the given beat of a 256-byte window, submitted on one doorbell
task automatic enc_group_run(int slot, int sizes[$], int offsets[$], string how);
  sqe_t jobs[$];
  int parity_beats[$];
  string what[$];
  int mb = dgn_dpi_code_get_cfg(slot) & 32'h1F;

  enc_group_clear();
  foreach (sizes[k]) begin
    sqe_t e;
    int mq = sizes[k] == 0 ? $urandom_range(8) : sizes[k] == 1 ? 3 : 8;
    int pq = $urandom_range(3) == 0 ? 0 : $urandom_range(1, 32);
    int s = 512 * (sizes[k] + 1);
    int m = 8 * mq;
    int len = dgn_dpi_image_bytes(slot, s, m, 8 * pq);

    // make_encode's own destination is left unused
    e = make_encode(slot, sizes[k], mq, pq);
    e.dst = ((data_next + 255) & ~64'd255) + 64'(32 * offsets[k]);
    data_next = (e.dst + 64'(len) + 63) & ~64'd31;
    mem_fill_random(e.dst, len);
    jobs.push_back(e);
    parity_beats.push_back((len + 31) / 32 - (s + m) / 32);
    what.push_back($sformatf("MB %0d %s, encode %0d of %0d: S %0d M %0d P %0d, destination at %0d in its 256-byte window",
                             mb, how, k + 1, sizes.size(), s, m, 8 * pq, 32 * offsets[k]));

    enc_group_src_lo.push_back(e.img0);
    enc_group_src_hi.push_back(e.img0 + 64'(s + m));
    enc_group_parity_lo.push_back(e.dst + 64'(s + m));
    enc_group_parity_hi.push_back(e.dst + 64'(len));
    enc_group_src_beats.push_back((s + m + 31) / 32);
    enc_group_src_seen.push_back(0);
    enc_group_src_first.push_back(0);
    enc_group_tail_first.push_back(0);
    enc_group_src_last.push_back(0);
    enc_group_tail_held.push_back(0);
    enc_group_tail_empty.push_back(0);
    enc_group_parity_seen.push_back(0);
    enc_group_parity_last.push_back(0);
  end

  enc_group_on = 1'b1;
  foreach (jobs[k]) void'(queue_entry(jobs[k]));
  ring_doorbell();
  wait_all();
  enc_group_on = 1'b0;

  if (enc_group_stray != 0)
    fail($sformatf("MB %0d %s: %0d encoder source beats outside every source of the group", mb,
                   how, enc_group_stray));
  foreach (jobs[k]) enc_group_judge(k, mb, sizes[k] == 0, parity_beats[k], what[k]);
endtask

// Back-to-back groups of a code: 512-byte sectors, whose source (16 to 18 beats) is short
// enough for the completion write of the encode ahead to land anywhere in it, then 1,048-byte
// and 4,160-byte sectors and mixed groups. Destinations step through every beat of a 256-byte
// window.
task automatic enc_group_slot(int slot);
  for (int g = 0; g < 6; g++) begin
    int sizes[$];
    int offsets[$];
    for (int j = 0; j < 8; j++) begin
      sizes.push_back(0);
      offsets.push_back((3 * j + g) % 8);
    end
    enc_group_run(slot, sizes, offsets, $sformatf("512-byte group %0d", g + 1));
  end

  for (int g = 0; g < 2; g++) begin
    int sizes[$];
    int offsets[$];
    for (int j = 0; j < 6; j++) begin
      sizes.push_back(1);
      offsets.push_back((j + 3 * g) % 8);
    end
    enc_group_run(slot, sizes, offsets, $sformatf("1,048-byte group %0d", g + 1));
  end

  for (int g = 0; g < 2; g++) begin
    int sizes[$];
    int offsets[$];
    for (int j = 0; j < 4; j++) begin
      sizes.push_back(7);
      offsets.push_back((2 * j + g) % 8);
    end
    enc_group_run(slot, sizes, offsets, $sformatf("4,160-byte group %0d", g + 1));
  end

  for (int g = 0; g < 4; g++) begin
    int choice[4] = '{0, 0, 1, 7};
    int sizes[$];
    int offsets[$];
    for (int j = 0; j < 8; j++) begin
      sizes.push_back(choice[$urandom_range(3)]);
      offsets.push_back($urandom_range(7));
    end
    enc_group_run(slot, sizes, offsets, $sformatf("mixed group %0d", g + 1));
  end
endtask

// Each code runs every geometry (4,160 bytes, 1,048 bytes, 512 bytes and a random metadata
// length) at P 0, 256 and a random value between, each with every split. Each encode is
// judged on its parity latency and on its source rate. Back-to-back groups follow, judged on
// the last six source beats and the parity latency of every encode.
task automatic test_enc_latency();
  int sizes[3] = '{7, 1, 0};
  int worst = 0;
  standard_setup();
  memory_fixed(ENC_READ_LATENCY, ENC_WRITE_LATENCY);

  for (int slot = 0; slot < 3; slot++) begin
    for (int geometry = 0; geometry < 3; geometry++) begin
      for (int puncture = 0; puncture < 3; puncture++) begin
        for (int split = 0; split < int'(ENC_SPLITS); split++) begin
          int mq;
          int pq;
          mq = geometry == 0 ? 8 : geometry == 1 ? 3 : $urandom_range(8);
          pq = puncture == 0 ? 0 : puncture == 1 ? 32 : $urandom_range(1, 31);
          enc_latency_job(slot, sizes[geometry], mq, pq, enc_split_e'(split));
        end
      end
    end
  end

  foreach (enc_worst[mb]) begin
    $display("tb: encoder parity latency at MB %0d: worst %0d cycles, best %0d, over %0d jobs and %0d destination offsets; source at worst %0d cycles more than its beats",
             mb, enc_worst[mb], enc_best[mb], enc_jobs[mb], $countones(enc_offsets[mb]),
             enc_src_worst.exists(mb) ? enc_src_worst[mb] : 0);
    if ($countones(enc_offsets[mb]) < 4)
      fail($sformatf("MB %0d ran only %0d destination offsets", mb, $countones(enc_offsets[mb])));
    if (enc_worst[mb] > worst) worst = enc_worst[mb];
  end
  if (enc_worst.num() != 3) fail($sformatf("%0d codes measured, expected 3", enc_worst.num()));
  $display("tb: encoder parity latency: worst %0d cycles, %0d jobs over the limit of %0d", worst,
           enc_over, ENC_PARITY_DEADLINE);
  $display("tb: encoder source: %0d beats in %0d cycles at worst, %0d jobs slower than one beat a cycle",
           enc_src_worst_beats, enc_src_worst_cycles, enc_src_slow);

  // BACK TO BACK
  for (int slot = 0; slot < 3; slot++) enc_group_slot(slot);
  foreach (enc_group_jobs[mb]) begin
    int hits = enc_group_hits.exists(mb) ? enc_group_hits[mb] : 0;
    $display("tb: back-to-back encodes at MB %0d: %0d judged, %0d with a W beat of another client during their source (%0d with a completion write, %0d of 512 bytes), last six source beats in %0d cycles at worst, %0d encodes over six, parity at worst %0d cycles after the last source beat",
             mb, enc_group_jobs[mb], hits,
             enc_group_hits_completion.exists(mb) ? enc_group_hits_completion[mb] : 0,
             enc_group_hits_small.exists(mb) ? enc_group_hits_small[mb] : 0,
             enc_group_tail_worst[mb], enc_group_tail_slow.exists(mb) ? enc_group_tail_slow[mb] : 0,
             enc_group_parity_worst[mb]);
    if (hits == 0 || !enc_group_hits_small.exists(mb))
      fail($sformatf("MB %0d: %0d back-to-back encodes, none of them of 512 bytes, had a W beat of another client during the source",
                     mb, hits));
  end
  if (enc_group_jobs.num() != 3)
    fail($sformatf("%0d codes ran back to back, expected 3", enc_group_jobs.num()));
  if (enc_group_worst > ENC_GROUP_TAIL)
    $display("tb: back-to-back encodes: last six source beats in %0d cycles at worst (%s)",
             enc_group_worst, enc_group_worst_what);
  else
    $display("tb: back-to-back encodes: last six source beats in %0d cycles at worst",
             enc_group_worst);
  finish_checks();
endtask
