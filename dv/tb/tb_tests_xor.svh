// XOR JOBS
typedef byte unsigned xor_buf_t[IMAGE_MAX];

typedef struct {
  int cid;
  int nsrc;
  bit check;
  int slot;  // ignored by the block
  int size;
  int mq;
  logic [31:0] crc;
  longint unsigned img0;
  longint unsigned imglist;
  longint unsigned dst;
} xor_job_t;

localparam longint unsigned XOR_ADDR_TOP = 64'h100_0000_0000;  // 2^40, end of the address space

// Outcomes the XOR tests reach, for the cover points at the end of this file
typedef enum int {
  XOR_OUTCOME_CRC_MISMATCH,
  XOR_OUTCOME_LIST_ERROR,
  XOR_OUTCOME_BAD_ENTRY,
  XOR_OUTCOME_ABORT_READS,
  XOR_OUTCOME_ABORT_OUTPUT,
  XOR_OUTCOMES
} xor_outcome_e;
logic [XOR_OUTCOMES-1:0][31:0] xor_outcomes = '0;

xor_buf_t xor_want[int];  // bytes an XOR job must write, by CID
logic [63:0] xor_dst_before[int];  // destination digest at submission
logic [63:0] xor_tail_before[int];  // bytes after S + M in the last beat of the destination
int xor_model_status[int];  // status the model expects without an abort
xor_job_t xor_jobs[int];  // jobs as queued, by CID
longint unsigned xor_srcs[int][$];  // source addresses by CID, as made
int xor_verified = 0;  // destinations found equal to the XOR built here

function automatic int xor_bytes(int size, int mq);
  return 512 * (size + 1) + 8 * mq;
endfunction

function automatic int xor_span(int len);
  return 32 * ((len + 31) / 32);
endfunction

// Bytes placed in the buffer memory and in the model's copy
function automatic void xor_put(longint unsigned addr, xor_buf_t data, int len);
  for (int i = 0; i < len; i++) u_mem.write_byte(addr + 64'(i), data[i]);
  dgn_dpi_tlm_mem_write(addr, data, len);
endfunction

function automatic void xor_take(longint unsigned addr, int len, output xor_buf_t data);
  for (int i = 0; i < IMAGE_MAX; i++) data[i] = i < len ? u_mem.read_byte(addr + 64'(i)) : 8'h00;
endfunction

// The model reads its own copy of memory, so bytes the block wrote are copied into it before a
// later job reads them
function automatic void xor_mirror_sync(longint unsigned addr, int len);
  xor_buf_t data;
  xor_take(addr, len, data);
  dgn_dpi_tlm_mem_write(addr, data, len);
endfunction

// Random bytes from len to the end of the last beat, which every read of the buffer fetches
function automatic void xor_tail_garbage(longint unsigned addr, int len);
  xor_buf_t data;
  int tail = xor_span(len) - len;
  for (int i = 0; i < tail; i++) data[i] = 8'($urandom);
  if (tail > 0) xor_put(addr + 64'(len), data, tail);
endfunction

// Random source of len bytes, in a fresh buffer unless one is given
function automatic longint unsigned xor_source(int len, output xor_buf_t data,
                                               input longint unsigned at = 0);
  longint unsigned addr = at != 0 ? at : alloc(len);
  for (int i = 0; i < IMAGE_MAX; i++) data[i] = i < len ? 8'($urandom) : 8'h00;
  xor_put(addr, data, len);
  xor_tail_garbage(addr, len);
  return addr;
endfunction

function automatic void xor_into(ref xor_buf_t acc, input xor_buf_t data, input int len);
  for (int i = 0; i < len; i++) acc[i] ^= data[i];
endfunction

function automatic logic [63:0] xor_list_word(longint unsigned list, int entry);
  logic [63:0] value;
  for (int b = 0; b < 8; b++) value[8*b+:8] = u_mem.read_byte(list + 64'(8 * entry + b));
  return value;
endfunction

// List entry e (source e + 1) rewritten
function automatic void xor_list_patch(longint unsigned list, int entry, longint unsigned value);
  xor_buf_t data;
  for (int b = 0; b < 8; b++) data[b] = 8'(value >> (8 * b));
  xor_put(list + 64'(8 * entry), data, 8);
endfunction

// List of sources 1 to NSRC - 1 in a region of at least room bytes, or at a given address. The
// entries after the last one in its beat hold addresses that fail every check, because the block
// must ignore them.
function automatic longint unsigned xor_list(longint unsigned srcs[$], int room = 0,
                                             longint unsigned at = 0);
  int entries = srcs.size() - 1;
  int span = xor_span(8 * entries);
  longint unsigned list = at != 0 ? at : alloc(span > room ? span : room);
  xor_buf_t data;
  for (int k = 0; k < span / 8; k++) begin
    logic [63:0] value;
    value = k < entries ? srcs[k+1] : {$urandom, $urandom} | 64'h1;
    for (int b = 0; b < 8; b++) data[8*k+b] = value[8*b+:8];
  end
  xor_put(list, data, span);
  return list;
endfunction

// Job over the given sources, with a destination of random bytes. The list goes to list_addr
// when it is given. With no source the entry completes at fetch as BAD_DESC.
function automatic xor_job_t xor_make(longint unsigned srcs[$], int size, int mq, bit check,
                                      logic [31:0] crc, longint unsigned list_addr = 0);
  xor_job_t x;
  int len = xor_bytes(size, mq);
  xor_buf_t fill;
  x.cid = new_cid();
  x.nsrc = srcs.size();
  x.check = check;
  x.slot = $urandom_range(3);
  x.size = size;
  x.mq = mq;
  x.crc = crc;
  x.img0 = x.nsrc > 0 ? srcs[0] : alloc(len);
  x.imglist = x.nsrc > 1 ? xor_list(srcs, 0, list_addr) :
              {$urandom, $urandom} | 64'h8000_0000_0000_0004;
  x.dst = alloc(len);
  for (int i = 0; i < IMAGE_MAX; i++) fill[i] = 8'($urandom);
  xor_put(x.dst, fill, xor_span(len));
  xor_srcs[x.cid] = srcs;
  return x;
endfunction

// Job over nsrc random sources, with its expected bytes. The source addresses go to srcs.
// Source 0 goes to src0 and the list to list_addr when they are given.
function automatic xor_job_t xor_random(int nsrc, int size, int mq, bit check,
                                        ref longint unsigned srcs[$],
                                        input longint unsigned src0 = 0,
                                        input longint unsigned list_addr = 0);
  xor_job_t x;
  xor_buf_t data;
  xor_buf_t acc;
  int len = xor_bytes(size, mq);
  for (int i = 0; i < IMAGE_MAX; i++) acc[i] = 8'h00;
  srcs.delete();
  for (int k = 0; k < nsrc; k++) begin
    srcs.push_back(xor_source(len, data, k == 0 ? src0 : 0));
    xor_into(acc, data, len);
  end
  x = xor_make(srcs, size, mq, check, check ? 32'(dgn_dpi_crc32(acc, len)) : 32'($urandom),
               list_addr);
  xor_want[x.cid] = acc;
  return x;
endfunction

// Entry at the ring tail, with the fields an XOR job ignores at random; the doorbell is separate
function automatic int xor_queue(xor_job_t x);
  logic [511:0] v = '0;
  longint unsigned addr = sq_base + 64 * sq_tail;
  int len = xor_bytes(x.size, x.mq);
  v[7:0] = 8'(OP_XOR);
  v[15:8] = 8'($urandom);
  v[31:16] = 16'(x.cid);
  v[33:32] = 2'(x.slot);
  v[37:36] = 2'($urandom);  // FIRST
  v[41:40] = 2'($urandom);  // LAST
  v[46:44] = 3'($urandom);  // NIMG
  v[49:48] = 2'($urandom);  // SCHED
  v[62:56] = 7'(x.nsrc);
  v[63] = x.check;
  v[66:64] = 3'(x.size);
  v[71:68] = 4'(x.mq);
  v[77:72] = 6'($urandom_range(32));  // PQ
  v[127:96] = x.crc;
  v[191:128] = x.img0;
  v[255:192] = x.imglist;
  v[319:256] = x.dst;
  v[351:320] = $urandom;  // LLR
  v[511:352] = {5{32'($urandom)}};
  for (int i = 0; i < 64; i++) sqe_buf[i] = v[8*i+:8];
  mem_put_sqe(addr);
  void'(dgn_dpi_tlm_submit(addr, sq_tail));
  xor_model_status[x.cid] = dgn_dpi_tlm_expected_status(x.cid);
  desc_crc[x.cid] = x.crc;
  desc_opcode[x.cid] = int'(OP_XOR);
  xor_dst_before[x.cid] = mem_digest(x.dst, len);
  xor_tail_before[x.cid] = mem_digest(x.dst + 64'(len), xor_span(len) - len);
  xor_jobs[x.cid] = x;
  sq_tail = (sq_tail + 1) % sq_entries;
  submitted++;
  return x.cid;
endfunction

task automatic xor_submit(xor_job_t x);
  void'(xor_queue(x));
  ring_doorbell();
endtask

// For the tests of files included ahead of the types: a job over nsrc random sources, queued
// without the doorbell, with CHECK and the matching CRC when asked
function automatic int xor_queue_new(int nsrc, int size, int mq, bit check);
  longint unsigned srcs[$];
  return xor_queue(xor_random(nsrc, size, mq, check, srcs));
endfunction

// Latest completion entry of a CID in the ring, searched back from the head
function automatic bit xor_cpl_entry(int cid, output logic [127:0] entry);
  for (int n = 1; n <= cq_entries; n++) begin
    int index = ((cq_head - n) % cq_entries + cq_entries) % cq_entries;
    for (int b = 0; b < 16; b++) entry[8*b+:8] = u_mem.read_byte(cq_base + 64'(16 * index + b));
    if (entry[15:0] == 16'(cid)) return 1'b1;
  end
  entry = '0;
  return 1'b0;
endfunction

function automatic logic [31:0] xor_cpl_crc(int cid);
  logic [127:0] entry;
  if (!xor_cpl_entry(cid, entry)) fail($sformatf("CID %0d has no completion entry in the ring", cid));
  return entry[95:64];
endfunction

function automatic string xor_status_name(int status);
  case (status)
    int'(ST_OK): return "OK";
    int'(ST_UNCORRECTABLE): return "UNCORRECTABLE";
    int'(ST_CRC_MISMATCH): return "CRC_MISMATCH";
    int'(ST_ABORTED): return "ABORTED";
    int'(ST_READ_ERROR): return "READ_ERROR";
    int'(ST_WRITE_ERROR): return "WRITE_ERROR";
    int'(ST_BAD_DESC): return "BAD_DESC";
    int'(ST_BAD_SLOT): return "BAD_SLOT";
    int'(ST_ESTIMATED): return "ESTIMATED";
    -1: return "none";
    default: return $sformatf("status %0d", status);
  endcase
endfunction

// Bytes at addr that differ from want, and the first of them
function automatic int xor_bytes_differ(longint unsigned addr, xor_buf_t want, int len,
                                    output int first);
  int count = 0;
  first = -1;
  for (int i = 0; i < len; i++) begin
    if (u_mem.read_byte(addr + 64'(i)) != want[i]) begin
      if (first < 0) first = i;
      count++;
    end
  end
  return count;
endfunction

function automatic void xor_expect_status(int cid, int status, string what);
  if (!cpl_status.exists(cid)) fail($sformatf("%s: CID %0d has no completion", what, cid));
  else if (cpl_status[cid] != status)
    fail($sformatf("%s: CID %0d completed as %s, expected %s", what, cid,
                   xor_status_name(cpl_status[cid]), xor_status_name(status)));
endfunction

// Destination of a queued XOR job that wrote its result, against the XOR built here. Unlike
// xor_check it needs no completion entry in the ring, so it serves jobs whose entry has been
// overwritten since.
function automatic void xor_verify(int cid);
  int len;
  int first;
  int status;
  xor_job_t x;
  if (!xor_jobs.exists(cid) || !xor_want.exists(cid) || !cpl_status.exists(cid)) begin
    fail($sformatf("XOR job CID %0d has no completion to verify", cid));
    return;
  end
  status = cpl_status[cid];
  if (status != int'(ST_OK) && status != int'(ST_CRC_MISMATCH)) return;
  x = xor_jobs[cid];
  len = xor_bytes(x.size, x.mq);
  if (xor_bytes_differ(x.dst, xor_want[cid], len, first) != 0) begin
    fail($sformatf("XOR job CID %0d: destination byte %0d is %h, the XOR of the sources is %h",
                   cid, first, u_mem.read_byte(x.dst + 64'(first)), xor_want[cid][first]));
    return;
  end
  xor_verified++;
endfunction

// Name the throughput tests use
function automatic void xor_load_verify(int cid);
  xor_verify(cid);
endfunction

// Completion and destination of an XOR job against what the test built, independent of the
// model. With want_status -1 any status is taken. An aborted job must leave its destination
// untouched unless may_write is set.
task automatic xor_check(xor_job_t x, int want_status, string what, bit may_write = 1'b0);
  logic [127:0] entry;
  int len = xor_bytes(x.size, x.mq);
  int status = cpl_status.exists(x.cid) ? cpl_status[x.cid] : -1;
  logic [31:0] crc_field;
  int first;
  int differ;
  if (status < 0 || !xor_cpl_entry(x.cid, entry)) begin
    fail($sformatf("%s: CID %0d has no completion", what, x.cid));
    return;
  end
  if (want_status >= 0 && want_status != int'(ST_ABORTED) && xor_model_status[x.cid] != want_status)
    fail($sformatf("model: %s: CID %0d expects %s, the test %s", what, x.cid,
                   xor_status_name(xor_model_status[x.cid]), xor_status_name(want_status)));
  if (want_status >= 0 && status != want_status)
    fail($sformatf("%s: CID %0d completed as %s, expected %s", what, x.cid, xor_status_name(status),
                   xor_status_name(want_status)));
  if (entry[21:20] != 2'd0 || entry[63:32] != 32'd0 || entry[127:112] != 16'd0)
    fail($sformatf("%s: CID %0d has STAGE %0d, CORRECTED %0d, SYNDROME %0d, ITERATIONS %0d",
                   what, x.cid, entry[21:20], entry[47:32], entry[60:48], entry[119:112]));
  crc_field = entry[95:64];
  if (status == int'(ST_OK) || status == int'(ST_CRC_MISMATCH)) begin
    xor_buf_t got;
    logic [31:0] crc;
    if (!xor_want.exists(x.cid)) begin
      fail($sformatf("%s: no expected bytes for CID %0d", what, x.cid));
      return;
    end
    differ = xor_bytes_differ(x.dst, xor_want[x.cid], len, first);
    if (differ != 0)
      fail($sformatf("%s: CID %0d wrote %0d of %0d bytes wrong, first at +%0d (%h, expected %h)",
                     what, x.cid, differ, len, first, u_mem.read_byte(x.dst + 64'(first)),
                     xor_want[x.cid][first]));
    xor_take(x.dst, len, got);
    crc = 32'(dgn_dpi_crc32(got, len));
    if (crc_field != crc)
      fail($sformatf("%s: CID %0d CRC field %h, CRC of the written bytes %h", what, x.cid,
                     crc_field, crc));
    if (status == int'(ST_OK) && x.check && crc != x.crc)
      fail($sformatf("%s: CID %0d is OK with CHECK set, but the written CRC %h is not %h", what,
                     x.cid, crc, x.crc));
    if (status == int'(ST_CRC_MISMATCH) && (!x.check || crc == x.crc))
      fail($sformatf("%s: CID %0d is CRC_MISMATCH with CHECK %0d, written CRC %h, expected %h",
                     what, x.cid, x.check, crc, x.crc));
  end else begin
    if (crc_field != 0)
      fail($sformatf("%s: CID %0d completed as %s with CRC field %h", what, x.cid,
                     xor_status_name(status), crc_field));
    if ((status == int'(ST_READ_ERROR) || status == int'(ST_BAD_DESC) ||
         (status == int'(ST_ABORTED) && !may_write)) &&
        mem_digest(x.dst, len) != xor_dst_before[x.cid])
      fail($sformatf("%s: CID %0d completed as %s and changed its destination", what, x.cid,
                     xor_status_name(status)));
  end
  if (mem_digest(x.dst + 64'(len), xor_span(len) - len) != xor_tail_before[x.cid])
    fail($sformatf("%s: CID %0d wrote past S + M in its last destination beat", what, x.cid));
endtask

// Data traffic of every client but the ring fetch and the completion writer
function automatic int unsigned xor_data_traffic();
  return axi_events[EV_AR][RD_LOAD] + axi_events[EV_AR][RD_ENC] + axi_events[EV_AR][RD_MS] +
         axi_events[EV_AW][WR_FAST] + axi_events[EV_AW][WR_ENC] + axi_events[EV_AW][WR_MS];
endfunction

// Min-sum read bursts by address and cycle, and the first error beat they met, sampled at the
// falling edge until every job has completed
longint unsigned xor_watch_addr[$];
longint unsigned xor_watch_cycle[$];
longint unsigned xor_watch_error = 0;

task automatic xor_read_watch();
  xor_watch_addr.delete();
  xor_watch_cycle.delete();
  xor_watch_error = 0;
  while (dgn_dpi_tlm_outstanding() != 0) begin
    @(negedge clk_i);
    if (arvalid && arready && arid[3:2] == 2'(RD_MS)) begin
      xor_watch_addr.push_back(64'(araddr));
      xor_watch_cycle.push_back(cycle);
    end
    if (xor_watch_error == 0 && rvalid && rready && rid[3:2] == 2'(RD_MS) && rresp[1])
      xor_watch_error = cycle;
  end
endtask

// Bursts the watch saw after a cycle into [lo, lo + len)
function automatic int xor_reads_after(longint unsigned since, longint unsigned lo, int len);
  int count = 0;
  foreach (xor_watch_addr[i])
    if (xor_watch_cycle[i] > since && xor_watch_addr[i] >= lo && xor_watch_addr[i] < lo + 64'(len))
      count++;
  return count;
endfunction

// STRIPE REBUILD
// Eight members and their parity, encoded and stored. One member fails every decoding stage,
// and it is rebuilt from the decoded data of the other seven and of the parity sector.
task automatic stripe_rebuild(int slot, int size, int mq, int pq);
  int s = 512 * (size + 1);
  int m = 8 * mq;
  int len_info = s + m;
  int len = dgn_dpi_image_bytes(slot, s, m, 8 * pq);
  int mb = dgn_dpi_code_get_cfg(slot) & 32'h1F;
  int shift = mb == 12 ? -30 : mb == 20 ? 20 : 0;
  int lost = $urandom_range(7);
  int sigma_ok[3] = '{SIGMA_BF, SIGMA_HARD, SIGMA_SOFT - 20};
  xor_buf_t members[9];
  xor_buf_t acc;
  sqe_t enc[9];
  sqe_t dec[9];
  longint unsigned data_addr[$];
  longint unsigned decoded[$];
  logic [31:0] lost_crc;
  xor_job_t parity;
  xor_job_t rebuild;
  string what = $sformatf("stripe on slot %0d, S + M = %0d, member %0d lost", slot, len_info, lost);

  // user data of the eight members, encoded, and their parity without check
  for (int i = 0; i < IMAGE_MAX; i++) acc[i] = 8'h00;
  for (int k = 0; k < 8; k++) begin
    enc[k] = make_encode(slot, size, mq, pq);
    members[k] = info_buf;
    xor_tail_garbage(enc[k].img0, len_info);
    data_addr.push_back(enc[k].img0);
    xor_into(acc, members[k], len_info);
    void'(queue_entry(enc[k]));
  end
  ring_doorbell();
  wait_all();

  // The parity runs after the encodes, because the testbench checks that no read of a job's
  // source is outstanding at its completion, whichever job issued it.
  members[8] = acc;
  parity = xor_make(data_addr, size, mq, 1'b0, $urandom);
  xor_want[parity.cid] = acc;
  xor_submit(parity);
  wait_all();
  xor_check(parity, int'(ST_OK), {what, ": parity"});
  xor_mirror_sync(parity.dst, len_info);

  // the parity sector encoded
  enc[8] = make_encode(slot, size, mq, pq);
  enc[8].img0 = parity.dst;
  submit(enc[8]);
  wait_all();
  for (int k = 0; k < 9; k++)
    if (!cpl_status.exists(enc[k].cid) || cpl_status[enc[k].cid] != int'(ST_OK))
      fail($sformatf("%s: encode of member %0d did not complete OK", what, k));
  lost_crc = xor_cpl_crc(enc[lost].cid);
  if (lost_crc != 32'(dgn_dpi_crc32(members[lost], len_info)))
    fail($sformatf("%s: encode CRC %h of the lost member is not the CRC of its data", what,
                   lost_crc));

  // The nine stored pages go through the flash controller. The lost member reads erased, or
  // heavy noise if the erased page decodes, and the others are drawn again until the model
  // expects them to decode.
  for (int k = 0; k < 9; k++) begin
    bit failing = k == lost;
    int stage;
    int iterations;
    int status;
    bit found = 1'b0;
    sqe_t e;
    for (int i = 0; i < IMAGE_MAX; i++) image_buf[i] = u_mem.read_byte(enc[k].dst + 64'(i));
    u_flash.program_page(image_buf, len);
    for (int n = 0; n < 24 && !found; n++) begin
      if (failing && n == 0) u_flash.read_erased(3);
      else if (failing) u_flash.read_vt(SIGMA_FAIL + 100 + shift, (SIGMA_FAIL + 100 + shift) / 2, 3);
      else u_flash.read_vt(sigma_ok[k % 3] + shift, (sigma_ok[k % 3] + shift) / 2, 3);
      u_flash.place(e.img0, e.imglist);
      e.dst = alloc(len_info);
      mem_fill_random(e.dst, len_info);
      e.opcode = int'(OP_DECODE);
      e.cid = new_cid();
      e.slot = slot;
      e.first = 0;
      e.last = 2;
      e.nimg = 3;
      e.sched = $urandom_range(3);
      e.size = size;
      e.mq = mq;
      e.pq = pq;
      e.crc = 32'(dgn_dpi_crc32(members[k], len_info));
      e.llr = u_flash.llr_table(3);
      status = predict(e, stage, iterations);
      found = failing ? status == int'(ST_UNCORRECTABLE) && stage == 2 : status == int'(ST_OK);
    end
    if (!found) fail($sformatf("%s: no read of member %0d gives the outcome it needs", what, k));
    dec[k] = e;
  end
  for (int k = 0; k < 9; k++) void'(queue_entry(dec[k]));
  ring_doorbell();
  wait_all();
  if (!cpl_status.exists(dec[lost].cid) || cpl_status[dec[lost].cid] != int'(ST_UNCORRECTABLE) ||
      cpl_stage[dec[lost].cid] != 2)
    fail($sformatf("%s: the lost member's decode did not end UNCORRECTABLE in soft min-sum", what));
  for (int k = 0; k < 9; k++) begin
    int first;
    if (k == lost) continue;
    if (!cpl_status.exists(dec[k].cid) || cpl_status[dec[k].cid] != int'(ST_OK)) begin
      fail($sformatf("%s: decode of member %0d did not complete OK", what, k));
    end else if (xor_bytes_differ(dec[k].dst, members[k], len_info, first) != 0) begin
      fail($sformatf("%s: decode of member %0d differs from its data at +%0d", what, k, first));
    end
    xor_mirror_sync(dec[k].dst, len_info);
    decoded.push_back(dec[k].dst);
  end
  decoded.shuffle();

  // the rebuild, checked against the lost member's CRC
  rebuild = xor_make(decoded, size, mq, 1'b1, lost_crc);
  xor_want[rebuild.cid] = members[lost];
  xor_submit(rebuild);
  wait_all();
  xor_check(rebuild, int'(ST_OK), {what, ": rebuild"});
  $display("tb: %s: rebuilt, stages of the members %0d %0d %0d %0d %0d %0d %0d %0d %0d", what,
           cpl_stage[dec[0].cid], cpl_stage[dec[1].cid], cpl_stage[dec[2].cid],
           cpl_stage[dec[3].cid], cpl_stage[dec[4].cid], cpl_stage[dec[5].cid],
           cpl_stage[dec[6].cid], cpl_stage[dec[7].cid], cpl_stage[dec[8].cid]);
endtask

task automatic test_xor_stripe();
  standard_setup();
  memory_profile(60, 80, 80);
  stripe_rebuild(1, 7, 8, 0);
  stripe_rebuild(2, 3, 5, 8);
  stripe_rebuild(0, 0, 1, $urandom_range(32));
  finish_checks();
endtask

// ONE WRONG SOURCE
// A member rebuilt from its stripe with one source replaced: another buffer, or the right one
// with a single bit flipped
task automatic test_xor_mismatch();
  int mismatches = 0;
  standard_setup();
  memory_profile(60, 80, 80);
  for (int n = 0; n < 9; n++) begin
    int size = n == 0 ? 7 : $urandom_range(7);
    int mq = n == 0 ? 8 : $urandom_range(8);
    int len = xor_bytes(size, mq);
    int lost = $urandom_range(7);
    int wrong = n % 3 == 0 ? 0 : n % 3 == 1 ? $urandom_range(1, 6) : 7;
    bit check = n < 7;
    bit control = n == 6;  // every source right
    xor_buf_t members[9];
    xor_buf_t given;
    xor_buf_t acc;
    longint unsigned addr[9];
    longint unsigned srcs[$];
    xor_job_t x;
    for (int i = 0; i < IMAGE_MAX; i++) acc[i] = 8'h00;
    for (int k = 0; k < 8; k++) begin
      addr[k] = xor_source(len, members[k]);
      xor_into(acc, members[k], len);
    end
    members[8] = acc;
    addr[8] = alloc(len);
    xor_put(addr[8], members[8], len);
    xor_tail_garbage(addr[8], len);
    for (int k = 0; k < 9; k++) if (k != lost) srcs.push_back(addr[k]);
    srcs.shuffle();

    // the wrong source, and the XOR the job is actually given
    given = members[lost];
    if (!control) begin
      xor_buf_t right;
      xor_buf_t bad;
      xor_take(srcs[wrong], len, right);
      if (n / 3 == 0) begin
        void'(xor_source(len, bad));
      end else begin
        int at = n / 3 == 1 ? $urandom_range(len - 1) : len - 1;
        bad = right;
        bad[at] ^= 8'(1 << $urandom_range(7));
      end
      srcs[wrong] = alloc(len);
      xor_put(srcs[wrong], bad, len);
      xor_tail_garbage(srcs[wrong], len);
      xor_into(given, right, len);
      xor_into(given, bad, len);
    end
    x = xor_make(srcs, size, mq, check, 32'(dgn_dpi_crc32(members[lost], len)));
    xor_want[x.cid] = given;
    xor_submit(x);
    wait_all();
    xor_check(x, check && !control ? int'(ST_CRC_MISMATCH) : int'(ST_OK),
              $sformatf("rebuild %0d, S + M = %0d, wrong source %0d%s", n, len,
                        control ? -1 : wrong, check ? "" : " without check"));
    if (cpl_status.exists(x.cid) && cpl_status[x.cid] == int'(ST_CRC_MISMATCH)) begin
      mismatches++;
      xor_outcomes[XOR_OUTCOME_CRC_MISMATCH] += 1;
    end
  end
  finish_checks();
  if (mismatches != 6) fail($sformatf("%0d CRC mismatches, expected 6", mismatches));
endtask

// SOURCE COUNTS AND GEOMETRIES
task automatic test_xor_sizes();
  xor_job_t jobs[$];
  longint unsigned srcs[$];
  xor_job_t x;
  int mq_pick[8] = '{0, 1, 5, 8, 2, 3, 7, 4};
  standard_setup();
  memory_profile(40, 80, 80);

  // one source: a copy, with the list ignored
  jobs.push_back(xor_random(1, 7, 8, 1'b1, srcs));
  jobs.push_back(xor_random(1, 0, 1, 1'b0, srcs));
  jobs.push_back(xor_random(1, 4, 5, 1'b1, srcs));

  // 64 sources: the list takes 16 beats, and the last one holds an entry to ignore
  jobs.push_back(xor_random(64, 7, 8, 1'b1, srcs));
  jobs.push_back(xor_random(64, 0, 5, 1'b0, srcs));
  jobs.push_back(xor_random(63, 1, 0, 1'b1, srcs));
  foreach (jobs[i]) xor_submit(jobs[i]);
  wait_all();

  // every data size, with metadata leaving a partial column (M = 8, 40, 16, 24, 56) or none
  for (int size = 0; size < 8; size++) begin
    jobs.push_back(xor_random($urandom_range(2, 9), size, mq_pick[size], $urandom_range(1), srcs));
    xor_submit(jobs[jobs.size() - 1]);
    jobs.push_back(xor_random($urandom_range(2, 17), size, $urandom_range(8), $urandom_range(1), srcs));
    xor_submit(jobs[jobs.size() - 1]);
  end
  wait_all();

  // The destination over source 0, over the list, over a later source and across the end of a
  // source: every read comes before the first write, so the result is the XOR of the sources as
  // they were.
  for (int n = 0; n < 4; n++) begin
    int size = n == 0 ? 7 : $urandom_range(7);
    int mq = n == 0 ? 8 : $urandom_range(8);
    int len = xor_bytes(size, mq);
    int nsrc = n == 1 ? 9 : $urandom_range(3, 9);
    x = xor_random(nsrc, size, mq, 1'b1, srcs);
    case (n)
      0: x.dst = x.img0;
      1: begin
        // the list moves to a region that holds the destination
        x.imglist = xor_list(srcs, xor_span(len));
        x.dst = x.imglist;
      end
      2: x.dst = srcs[nsrc - 1];
      default: begin
        // source 1 moves to a region one beat longer, and the destination starts a beat into it
        xor_buf_t data;
        longint unsigned region = alloc(len + 32);
        xor_take(srcs[1], len, data);
        xor_put(region + 64'd32, data, len);
        xor_tail_garbage(region + 64'd32, len);
        srcs[1] = region + 64'd32;
        x.imglist = xor_list(srcs);
        x.dst = region;
      end
    endcase
    xor_submit(x);
    wait_all();
    xor_check(x, int'(ST_OK), $sformatf("destination overlap %0d", n));
    xor_mirror_sync(x.dst, len);
  end

  foreach (jobs[i])
    xor_check(jobs[i], int'(ST_OK), $sformatf("%0d sources, S + M = %0d", jobs[i].nsrc,
                                             xor_bytes(jobs[i].size, jobs[i].mq)));
  finish_checks();
endtask

// ERROR RESPONSES
task automatic test_xor_errors();
  xor_job_t failing[$];
  int want[$];
  bit list_fault[$];
  xor_job_t x;
  longint unsigned srcs[$];
  int len;
  int errors_before;
  standard_setup();
  memory_profile(60, 80, 80);
  u_mem.interleave = 1'b1;

  // a middle source, source 0, the partial last beat of the last source
  len = xor_bytes(7, 8);
  x = xor_random(9, 7, 8, 1'b1, srcs);
  data_error(srcs[4] + 64'(32 * $urandom_range((len - 1) / 32)), 1'b0, AXI_RESP_SLVERR);
  failing.push_back(x); want.push_back(int'(ST_READ_ERROR)); list_fault.push_back(1'b0);
  x = xor_random(5, 2, 3, 1'b0, srcs);
  data_error(srcs[0], 1'b0, AXI_RESP_DECERR);
  failing.push_back(x); want.push_back(int'(ST_READ_ERROR)); list_fault.push_back(1'b0);
  len = xor_bytes(3, 5);
  x = xor_random(6, 3, 5, 1'b1, srcs);
  data_error(srcs[5] + 64'(32 * (len / 32)), 1'b0, AXI_RESP_SLVERR);
  failing.push_back(x); want.push_back(int'(ST_READ_ERROR)); list_fault.push_back(1'b0);

  // the list: its first beat, a later beat, and a later beat whose entries would fail their
  // checks, which are not checked on an error response
  x = xor_random(20, 1, 2, 1'b1, srcs);
  data_error(x.imglist, 1'b0, AXI_RESP_SLVERR);
  failing.push_back(x); want.push_back(int'(ST_READ_ERROR)); list_fault.push_back(1'b1);
  x = xor_random(20, 1, 2, 1'b0, srcs);
  data_error(x.imglist + 64'd64, 1'b0, AXI_RESP_DECERR);
  failing.push_back(x); want.push_back(int'(ST_READ_ERROR)); list_fault.push_back(1'b1);
  x = xor_random(14, 0, 8, 1'b1, srcs);
  xor_list_patch(x.imglist, 5, xor_list_word(x.imglist, 5) + 64'd8);
  xor_list_patch(x.imglist, 6, xor_list_word(x.imglist, 6) | 64'h100_0000_0000);
  data_error(x.imglist + 64'd32, 1'b0, AXI_RESP_SLVERR);
  failing.push_back(x); want.push_back(int'(ST_READ_ERROR)); list_fault.push_back(1'b1);

  // the destination
  len = xor_bytes(5, 1);
  x = xor_random(4, 5, 1, 1'b1, srcs);
  data_error(x.dst + 64'(32 * $urandom_range((len - 1) / 32)), 1'b1, AXI_RESP_SLVERR);
  failing.push_back(x); want.push_back(int'(ST_WRITE_ERROR)); list_fault.push_back(1'b0);
  x = xor_random(2, 0, 0, 1'b0, srcs);
  data_error(x.dst + 64'(32 * 15), 1'b1, AXI_RESP_DECERR);
  failing.push_back(x); want.push_back(int'(ST_WRITE_ERROR)); list_fault.push_back(1'b0);

  // Errors the job never meets: the beat after a source's last one, and a list beat after the
  // one that holds the last entry
  len = xor_bytes(6, 3);
  x = xor_random(5, 6, 3, 1'b1, srcs);
  data_error(srcs[2] + 64'(xor_span(len)), 1'b0, AXI_RESP_SLVERR);
  data_error(x.imglist + 64'd32, 1'b0, AXI_RESP_SLVERR);
  failing.push_back(x); want.push_back(int'(ST_OK)); list_fault.push_back(1'b0);

  errors_before = status_count[ST_READ_ERROR];
  foreach (failing[i]) void'(xor_queue(failing[i]));
  ring_doorbell();
  wait_all();
  u_mem.clear_errors();
  dgn_dpi_tlm_error_clear();
  foreach (failing[i]) begin
    xor_check(failing[i], want[i], $sformatf("error case %0d", i));
    if (list_fault[i] && cpl_status.exists(failing[i].cid) &&
        cpl_status[failing[i].cid] == int'(ST_READ_ERROR))
      xor_outcomes[XOR_OUTCOME_LIST_ERROR] += 1;
  end
  if (status_count[ST_READ_ERROR] - errors_before != 6 || status_count[ST_WRITE_ERROR] != 2)
    fail($sformatf("%0d READ_ERROR and %0d WRITE_ERROR completions, expected 6 and 2",
                   status_count[ST_READ_ERROR] - errors_before, status_count[ST_WRITE_ERROR]));

  // Alone, with its bursts watched. A transfer once requested from the AXI manager cannot be
  // withdrawn, and the next one may already be requested when the failing beat arrives, so the
  // rest of the failing source, the next source and one list beat are let through. No source
  // after those is read.
  begin
    int failing_src = $urandom_range(2, 6);
    int beat;
    int later = 0;
    len = xor_bytes(7, 8);
    beat = $urandom_range((len - 1) / 32);
    x = xor_random(9, 7, 8, 1'b1, srcs);
    data_error(srcs[failing_src] + 64'(32 * beat), 1'b0, AXI_RESP_SLVERR);
    wait_tags_free();
    xor_submit(x);
    xor_read_watch();
    wait_all();
    u_mem.clear_errors();
    dgn_dpi_tlm_error_clear();
    xor_check(x, int'(ST_READ_ERROR), $sformatf("error on beat %0d of source %0d", beat, failing_src));
    for (int k = failing_src + 2; k < 9; k++) later += xor_reads_after(xor_watch_error, srcs[k], len);
    $display("tb: error on beat %0d of source %0d: %0d bursts of the source, %0d of the next, %0d of later sources and %0d list beats after the error beat",
             beat, failing_src, xor_reads_after(xor_watch_error, srcs[failing_src], len),
             xor_reads_after(xor_watch_error, srcs[failing_src + 1], len), later,
             xor_reads_after(xor_watch_error, x.imglist, 64));
    if (xor_watch_error == 0) fail("the error beat of the watched XOR job was not seen");
    if (later != 0 || xor_reads_after(xor_watch_error, x.imglist, 64) > 1)
      fail($sformatf("error on beat %0d of source %0d: %0d bursts of sources after the next and %0d list beats read after the error",
                     beat, failing_src, later, xor_reads_after(xor_watch_error, x.imglist, 64)));
  end

  // the engine goes on with XOR jobs and a min-sum decode
  x = xor_random(7, 7, 8, 1'b1, srcs);
  xor_submit(x);
  submit(make_stages(1, 7, 8, 0, 1, 1, 1, SIGMA_HARD));
  wait_all();
  xor_check(x, int'(ST_OK), "XOR job after the errors");
  finish_checks();
endtask

// ABORT
// Abort of an XOR job at cycle d after its submission, for the sweep across the start of its
// output pass. Each run refills the destination, so that bytes the job wrote can be told from
// the old ones. The outcome is judged from the run's own port events: an abort decided before
// the last source beat arrived must be found, and an abort written after the first destination
// AW must be late.
int xor_sweep_found = 0;
int xor_sweep_late = 0;
int xor_sweep_wrote = 0;

task automatic xor_abort_run(xor_job_t x, int d);
  logic [31:0] status;
  xor_buf_t fill;
  int len = xor_bytes(x.size, x.mq);
  longint unsigned t0;
  longint unsigned t_start = 0;
  longint unsigned t_end = 0;
  longint unsigned t_aw = 0;
  int unsigned ev_aw = axi_events[EV_AW][WR_MS];
  int timed = x.cid;
  bit aborted;
  for (int i = 0; i < IMAGE_MAX; i++) fill[i] = 8'($urandom);
  xor_put(x.dst, fill, len);
  x.cid = new_cid();
  xor_want[x.cid] = xor_want[timed];
  wait_tags_free();
  t0 = cycle;
  void'(xor_queue(x));
  dgn_dpi_tlm_abort(x.cid, 0);
  fork
    ring_doorbell();
    begin
      while (cycle < t0 + longint'(d)) @(posedge clk_i);
      t_start = cycle;
      abort_write(x.cid);
      t_end = cycle;
    end
    while (t_end == 0 || dgn_dpi_tlm_outstanding() != 0) begin
      @(posedge clk_i);
      if (t_aw == 0 && axi_events[EV_AW][WR_MS] != ev_aw) t_aw = axi_event_cycle[EV_AW][WR_MS];
    end
  join
  abort_wait_decided(status);
  wait_all();
  abort_check(x.cid, status, t_end + 16 < axi_event_cycle[EV_RLAST][RD_MS],
              $sformatf("XOR job aborted %0d cycles after submission", d));
  aborted = cpl_status.exists(x.cid) && cpl_status[x.cid] == int'(ST_ABORTED);
  if (t_aw != 0 && t_aw < t_start && !status[ABORT_LATE_BIT])
    fail($sformatf("XOR job aborted %0d cycles after submission, after its first destination AW: ABORT_STATUS %h",
                   d, status));
  if (aborted) begin
    int first;
    xor_sweep_found++;
    // found before the last source beat: nothing written
    xor_check(x, int'(ST_ABORTED), $sformatf("XOR job aborted %0d cycles after submission", d),
              t_end + 16 >= axi_event_cycle[EV_RLAST][RD_MS]);
    if (mem_digest(x.dst, len) != xor_dst_before[x.cid]) begin
      xor_sweep_wrote++;
      if (xor_bytes_differ(x.dst, xor_want[x.cid], len, first) != 0)
        fail($sformatf("XOR job aborted %0d cycles after submission holds neither its old bytes nor the result",
                       d));
    end
  end else begin
    xor_check(x, int'(ST_OK), $sformatf("XOR job aborted late %0d cycles after submission", d));
    if (status[ABORT_LATE_BIT]) begin
      xor_sweep_late++;
      xor_outcomes[XOR_OUTCOME_ABORT_OUTPUT] += 1;
    end
  end
  xor_mirror_sync(x.dst, len);
endtask

task automatic test_xor_abort();
  logic [31:0] status;
  xor_job_t x;
  xor_job_t y;
  sqe_t e;
  longint unsigned srcs[$];
  longint unsigned srcs_y[$];
  int errors_before;
  int boundary;
  int in_flight;
  int later;
  longint unsigned t_abort;
  int n;
  standard_setup();
  memory_profile(80, 90, 90);

  // Queued behind a long hard min-sum stage. Error responses wait on the first beat of every
  // source and on the list, so a read of any of them would show.
  ms_config(63, 2);
  e = draw_job(1, 7, 8, 0, 1, 1, 1, SIGMA_FAIL, 1, int'(ST_UNCORRECTABLE));
  x = xor_random(6, 7, 8, 1'b1, srcs);
  foreach (srcs[i]) data_error(srcs[i], 1'b0, AXI_RESP_SLVERR);
  data_error(x.imglist, 1'b0, AXI_RESP_SLVERR);
  errors_before = u_mem.err_responses;
  n = int'(axi_events[EV_RLAST][RD_MS]) + image_bursts(e.img0, dgn_dpi_image_bytes(1, 4096, 64, 0));
  void'(queue_entry(e));
  void'(xor_queue(x));
  ring_doorbell();
  reg_poll(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), 2000, "decode and XOR job fetched");
  while (int'(axi_events[EV_RLAST][RD_MS]) < n && !cpl_status.exists(e.cid)) @(posedge clk_i);
  if (cpl_status.exists(e.cid)) fail("the long min-sum stage ended before the abort");
  dgn_dpi_tlm_abort(x.cid, 1);
  abort_write(x.cid);
  $display("tb: XOR job aborted in the min-sum queue at cycle %0d, %0d error responses so far",
           cycle, u_mem.err_responses - errors_before);
  abort_wait_decided(status);
  wait_all();
  abort_check(x.cid, status, 1'b1, "XOR job aborted in the min-sum queue");
  xor_check(x, int'(ST_ABORTED), "XOR job aborted in the min-sum queue");
  if (u_mem.err_responses != errors_before) begin
    string which = u_mem.err_last_addr == x.imglist ? "the list" : "a source";
    foreach (srcs[i]) if (u_mem.err_last_addr == srcs[i]) which = $sformatf("source %0d", i);
    fail($sformatf("the XOR job aborted in the queue was read: %0d bursts, the latest of %s, after the decode ahead of it completed at cycle %0d, the XOR job at %0d",
                   u_mem.err_responses - errors_before, which,
                   cpl_cycle.exists(e.cid) ? cpl_cycle[e.cid] : 0,
                   cpl_cycle.exists(x.cid) ? cpl_cycle[x.cid] : 0));
  end
  u_mem.clear_errors();
  dgn_dpi_tlm_error_clear();
  ms_config(MS_ITER_CAP_RESET, MS_OFFSET_RESET);

  // At the first read of a source, with the previous source's last burst in flight, and a soft
  // decode and an XOR job queued behind. No beat of the aborted job may reach them.
  memory_profile(150, 90, 90);
  u_mem.interleave = 1'b1;
  for (int run = 0; run < 2; run++) begin
    x = xor_random(8, 7, 8, 1'b1, srcs);
    e = draw_job(2, 7, 8, 0, 2, 2, 4, SIGMA_SOFT, 2, int'(ST_OK));
    y = xor_random($urandom_range(2, 12), $urandom_range(7), $urandom_range(8), 1'b1, srcs_y);
    boundary = run == 0 ? 1 : $urandom_range(2, 5);
    wait_tags_free();
    void'(xor_queue(x));
    void'(queue_entry(e));
    void'(xor_queue(y));
    fork
      xor_read_watch();
    join_none
    ring_doorbell();
    // sampled at the falling edge, where the handshake of the coming rising edge is stable
    n = 0;
    do begin
      @(negedge clk_i);
      n++;
    end while (!(arvalid && arready && arid[3:2] == 2'(RD_MS) && 64'(araddr) == srcs[boundary]) &&
               n < 100000);
    if (n >= 100000) fail($sformatf("no read of XOR source %0d seen", boundary));
    dgn_dpi_tlm_abort(x.cid, 1);
    abort_write(x.cid);
    in_flight = int'(axi_events[EV_AR][RD_MS] - axi_events[EV_RLAST][RD_MS]);
    t_abort = cycle;
    abort_wait_decided(status);
    wait_all();
    // The abort stops the read requests once it is decided. As with a read error, the transfers
    // of this source and the next may already be requested, and no source after them is read.
    later = 0;
    for (int k = boundary + 2; k < 8; k++) later += xor_reads_after(t_abort + 16, srcs[k], xor_bytes(7, 8));
    if (later != 0 || xor_reads_after(t_abort + 16, x.imglist, 64) > 1)
      fail($sformatf("XOR job aborted at source %0d: %0d bursts of sources after the next and %0d list beats read after the abort",
                     boundary, later, xor_reads_after(t_abort + 16, x.imglist, 64)));
    $display("tb: XOR job aborted at the first read of source %0d with %0d min-sum read bursts in flight, %0d bursts of the next source read after the abort",
             boundary, in_flight, xor_reads_after(t_abort + 16, srcs[boundary + 1], xor_bytes(7, 8)));
    abort_check(x.cid, status, 1'b1, $sformatf("XOR job aborted at source %0d", boundary));
    xor_check(x, int'(ST_ABORTED), $sformatf("XOR job aborted at source %0d", boundary));
    if (in_flight == 0)
      fail($sformatf("XOR job aborted at source %0d with no read in flight", boundary));
    else if (cpl_status.exists(x.cid) && cpl_status[x.cid] == int'(ST_ABORTED))
      xor_outcomes[XOR_OUTCOME_ABORT_READS] += 1;
    if (!cpl_status.exists(e.cid) || cpl_status[e.cid] != int'(ST_OK))
      fail("soft decode queued behind the aborted XOR job did not complete OK");
    xor_check(y, int'(ST_OK), "XOR job queued behind the aborted one");
  end
  u_mem.interleave = 1'b0;

  // during the output pass: late, and the job completes normally
  memory_profile(40, 100, 100);
  x = xor_random(6, 7, 8, 1'b1, srcs);
  wait_tags_free();
  xor_submit(x);
  wait_axi(EV_AW, WR_MS, 1, 200000);
  dgn_dpi_tlm_abort(x.cid, 0);
  abort_write(x.cid);
  abort_wait_decided(status);
  wait_all();
  abort_check(x.cid, status, 1'b0, "XOR job aborted in its output pass");
  if (!status[ABORT_LATE_BIT])
    fail($sformatf("XOR job aborted in its output pass: ABORT_STATUS %h, expected LATE", status));
  else xor_outcomes[XOR_OUTCOME_ABORT_OUTPUT] += 1;
  xor_check(x, int'(ST_OK), "XOR job aborted in its output pass");

  // Sweep across the start of the output pass, timed from one run without an abort
  begin
    longint unsigned t0;
    int t_last_read;
    int t_first_aw;
    int unsigned ev_aw;
    int step = 1;
    void'($value$plusargs("XOR_ABORT_STEP=%d", step));
    x = xor_random(4, 3, 5, 1'b1, srcs);
    wait_tags_free();
    ev_aw = axi_events[EV_AW][WR_MS];
    t0 = cycle;
    xor_submit(x);
    wait_all();
    xor_check(x, int'(ST_OK), "XOR job timed for the abort sweep");
    xor_mirror_sync(x.dst, xor_bytes(x.size, x.mq));
    t_last_read = int'(axi_event_cycle[EV_RLAST][RD_MS] - t0);
    t_first_aw = axi_events[EV_AW][WR_MS] != ev_aw ? int'(axi_event_cycle[EV_AW][WR_MS] - t0) : -1;
    $display("tb: abort sweep XOR job: last source beat %0d, latest destination AW %0d, completion %0d cycles after submission",
             t_last_read, t_first_aw, int'(last_cpl_cycle - t0));
    if (t_first_aw < 0) begin
      fail("the XOR job timed for the abort sweep wrote nothing");
    end else begin
      for (int d = t_last_read - 40; d <= t_first_aw + 8; d += step)
        xor_abort_run(x, d);
    end
    $display("tb: abort sweep: %0d found (%0d of them with the result written), %0d late",
             xor_sweep_found, xor_sweep_wrote, xor_sweep_late);
    if (xor_sweep_found == 0 || xor_sweep_late == 0)
      fail("the abort sweep did not reach both outcomes");
  end
  finish_checks();
endtask

// BAD DESCRIPTORS AND LIST ENTRIES
task automatic test_xor_bad();
  xor_job_t good;
  xor_job_t x;
  xor_job_t bad[$];
  longint unsigned srcs[$];
  xor_buf_t data;
  int len;
  int len_even;
  int unsigned traffic;
  int unsigned ms_writes;
  int bad_before;
  standard_setup();
  memory_profile(60, 80, 80);
  len = xor_bytes(3, 5);  // 2088 bytes, a partial last beat
  len_even = xor_bytes(3, 4);  // 2080 bytes
  good = xor_random(10, 3, 5, 1'b1, srcs);

  // refused at fetch, with no data access
  x = good; x.nsrc = 0; bad.push_back(x);
  x = good; x.nsrc = 65; bad.push_back(x);
  x = good; x.nsrc = 127; bad.push_back(x);
  x = good; x.mq = 9; bad.push_back(x);
  x = good; x.mq = 15; bad.push_back(x);
  x = good; x.img0 = good.img0 + 8; bad.push_back(x);
  x = good; x.img0 = good.img0 | 64'h100_0000_0000; bad.push_back(x);
  x = good; x.img0 = good.img0 | 64'h8000_0000_0000_0000; bad.push_back(x);
  x = good; x.img0 = XOR_ADDR_TOP - 64'(xor_span(len) - 32); bad.push_back(x);
  x = good; x.dst = good.dst + 16; bad.push_back(x);
  x = good; x.dst = good.dst | 64'h100_0000_0000; bad.push_back(x);
  x = good; x.dst = good.dst | 64'h0010_0000_0000_0000; bad.push_back(x);
  x = good; x.dst = XOR_ADDR_TOP - 64'(xor_span(len) - 32); bad.push_back(x);
  x = good; x.imglist = good.imglist + 8; bad.push_back(x);
  x = good; x.imglist = good.imglist | 64'h100_0000_0000; bad.push_back(x);
  x = good; x.imglist = good.imglist | 64'h0400_0000_0000_0000; bad.push_back(x);
  x = good; x.imglist = XOR_ADDR_TOP - 64'd64; bad.push_back(x);  // 72 bytes of list
  bad_before = status_count[ST_BAD_DESC];
  traffic = xor_data_traffic();
  foreach (bad[i]) begin
    bad[i].cid = new_cid();
    void'(xor_queue(bad[i]));
  end
  ring_doorbell();
  wait_all();
  if (xor_data_traffic() != traffic) fail("an XOR job refused at fetch read or wrote data");
  foreach (bad[i]) xor_check(bad[i], int'(ST_BAD_DESC), $sformatf("descriptor case %0d", i));

  // Entries refused as their beat arrives: in the first beat and in later ones. The last case
  // also has an error response on a list beat that the job must not reach.
  bad.delete();
  for (int n = 0; n < 8; n++) begin
    int entry = n < 4 ? n : n == 7 ? 4 : 4 + n;  // entries 0 to 3, then 8, 9, 10 and 4
    int nsrc = n < 4 ? 10 : n == 7 ? 10 : 12;
    x = xor_random(nsrc, 3, 5, n % 2, srcs);
    case (n % 4)
      0: xor_list_patch(x.imglist, entry, srcs[entry + 1] + 64'd8);
      1: xor_list_patch(x.imglist, entry, srcs[entry + 1] | 64'h100_0000_0000);
      2: xor_list_patch(x.imglist, entry, srcs[entry + 1] | 64'h8000_0000_0000_0000);
      default: xor_list_patch(x.imglist, entry, XOR_ADDR_TOP - 64'(xor_span(len) - 32));
    endcase
    if (n == 7) data_error(x.imglist + 64'd64, 1'b0, AXI_RESP_SLVERR);
    bad.push_back(x);
  end
  ms_writes = axi_events[EV_AW][WR_MS];
  foreach (bad[i]) void'(xor_queue(bad[i]));
  ring_doorbell();
  wait_all();
  u_mem.clear_errors();
  dgn_dpi_tlm_error_clear();
  if (axi_events[EV_AW][WR_MS] != ms_writes) fail("an XOR job with a bad list entry wrote data");
  foreach (bad[i]) begin
    xor_check(bad[i], int'(ST_BAD_DESC), $sformatf("list entry case %0d", i));
    if (cpl_status.exists(bad[i].cid) && cpl_status[bad[i].cid] == int'(ST_BAD_DESC))
      xor_outcomes[XOR_OUTCOME_BAD_ENTRY] += 1;
  end
  if (status_count[ST_BAD_DESC] - bad_before != 25)
    fail($sformatf("%0d BAD_DESC completions, expected 25", status_count[ST_BAD_DESC] - bad_before));

  // Legal at the edges, each alone: buffers and a list that end exactly at 2^40, one source
  // with a list that would fail, the destination over source 0 and a disabled slot. Every list
  // the tests build also has bad entries after the last one in its beat.
  for (int n = 0; n < 7; n++) begin
    int nsrc = n == 4 ? 9 : n == 5 ? 1 : 4;
    x = n == 0 ? good : xor_random(nsrc, 3, n < 4 ? 4 : 5, n % 2, srcs);
    case (n)
      1: begin
        xor_take(x.img0, len_even, data);
        x.img0 = XOR_ADDR_TOP - 64'(len_even);
        xor_put(x.img0, data, len_even);
      end
      2: begin
        xor_take(srcs[2], len_even, data);
        srcs[2] = XOR_ADDR_TOP - 64'(len_even);
        xor_put(srcs[2], data, len_even);
        xor_list_patch(x.imglist, 1, srcs[2]);
      end
      3: begin
        x.dst = XOR_ADDR_TOP - 64'(len_even);
        for (int i = 0; i < IMAGE_MAX; i++) data[i] = 8'($urandom);
        xor_put(x.dst, data, len_even);
      end
      4: begin
        x.imglist = XOR_ADDR_TOP - 64'd64;
        for (int k = 1; k < nsrc; k++) xor_list_patch(x.imglist, k - 1, srcs[k]);
      end
      5: x.imglist = 64'hFFFF_FFFF_FFFF_FFF3;
      6: begin
        x.dst = x.img0;
        x.slot = 3;
      end
      default: ;
    endcase
    xor_submit(x);
    wait_all();
    xor_check(x, int'(ST_OK), $sformatf("legal edge case %0d", n));
  end
  finish_checks();
endtask

// XOR COVER POINTS
// Each fires in the cycle after a test counted the outcome.
`DGN_COVER(XorCrcMismatch_C, xor_outcomes[XOR_OUTCOME_CRC_MISMATCH] != $past(xor_outcomes[XOR_OUTCOME_CRC_MISMATCH]))
`DGN_COVER(XorListReadError_C, xor_outcomes[XOR_OUTCOME_LIST_ERROR] != $past(xor_outcomes[XOR_OUTCOME_LIST_ERROR]))
`DGN_COVER(XorBadEntry_C, xor_outcomes[XOR_OUTCOME_BAD_ENTRY] != $past(xor_outcomes[XOR_OUTCOME_BAD_ENTRY]))
`DGN_COVER(XorAbortReadsInFlight_C, xor_outcomes[XOR_OUTCOME_ABORT_READS] != $past(xor_outcomes[XOR_OUTCOME_ABORT_READS]))
`DGN_COVER(XorAbortOutputPass_C, xor_outcomes[XOR_OUTCOME_ABORT_OUTPUT] != $past(xor_outcomes[XOR_OUTCOME_ABORT_OUTPUT]))
