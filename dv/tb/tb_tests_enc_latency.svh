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

function automatic bit enc_parity_beat(longint unsigned addr, logic [AXI_STRB_W-1:0] strb);
  for (int k = 0; k < AXI_STRB_W; k++)
    if (strb[k] && addr + 64'(k) >= enc_parity_lo && addr + 64'(k) < enc_parity_hi) return 1'b1;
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
      if (enc_watch && enc_aw_q[0].id[3:2] == 2'(WR_ENC) && enc_parity_beat(addr, strb)) begin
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

// Each code runs every geometry (4,160 bytes, 1,048 bytes, 512 bytes and a random metadata
// length) at P 0, 256 and a random value between, each with every split. Each encode is
// judged on its parity latency and on its source rate.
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
  finish_checks();
endtask
