#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgn_model.h"
#include "dgn_tlm.h"

#include "dgn_check.h"

/* INDEPENDENT REFERENCE */
/* Bitwise CRC-32 without a table: reflected polynomial 0xEDB88320, init and final XOR all ones */
static uint32_t crc_bitwise(const uint8_t *buf, int len) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < len; i++)
    for (int bit = 0; bit < 8; bit++) {
      uint32_t in = ((uint32_t)buf[i] >> bit) & 1;
      uint32_t low = (crc ^ in) & 1;
      crc >>= 1;
      if (low) crc ^= 0xEDB88320u;
    }
  return crc ^ 0xFFFFFFFFu;
}

/* Byte i gathered across every source, one output byte at a time */
static void xor_bytewise(int nsrc, uint8_t *const sources[], int len, uint8_t *out) {
  for (int i = 0; i < len; i++) {
    uint8_t v = 0;
    for (int k = 0; k < nsrc; k++) v ^= sources[k][i];
    out[i] = v;
  }
}

static void random_bytes(dgn_rng_t *rng, uint8_t *buf, int len) {
  for (int i = 0; i < len; i++) buf[i] = (uint8_t)dgn_rng_next(rng);
}

/* XOR HELPER */
static uint8_t store[DGN_XOR_SOURCES_MAX][DGN_INFO_BYTES_4K];

static void test_crc_reference(void) {
  static const char check[] = "123456789";
  uint8_t one = 0;
  CHECK(crc_bitwise((const uint8_t *)check, 9) == 0xCBF43926u, "bitwise CRC of the check string");
  CHECK(crc_bitwise(&one, 0) == 0, "bitwise CRC of nothing");
  CHECK(crc_bitwise(&one, 1) == 0xD202EF8Du, "bitwise CRC of one zero byte");
}

static void test_xor_helper(dgn_rng_t *rng) {
  static uint8_t out[DGN_INFO_BYTES_4K + 64], want[DGN_INFO_BYTES_4K];
  uint8_t *ref[DGN_XOR_SOURCES_MAX];
  const uint8_t *src[DGN_XOR_SOURCES_MAX];
  int cases = 0;

  for (int k = 0; k < DGN_XOR_SOURCES_MAX; k++) {
    random_bytes(rng, store[k], DGN_INFO_BYTES_4K);
    ref[k] = store[k];
    src[k] = store[k];
  }

  /* every source count and every S, M shape */
  for (int nsrc = 1; nsrc <= DGN_XOR_SOURCES_MAX; nsrc++)
    for (int size = 0; size < 8; size++)
      for (int mq = 0; mq <= 8; mq++) {
        int len = 512 * (size + 1) + 8 * mq;
        uint32_t crc;
        memset(out, 0xA5, sizeof(out));
        crc = dgn_xor(nsrc, src, len, out);
        xor_bytewise(nsrc, ref, len, want);
        CHECK(memcmp(out, want, (size_t)len) == 0, "XOR of %d sources, S+M %d", nsrc, len);
        CHECK(crc == crc_bitwise(want, len), "CRC of %d sources, S+M %d", nsrc, len);
        CHECK(out[len] == 0xA5 && out[len + 63] == 0xA5, "bytes past S+M written, %d sources",
              nsrc);
        cases++;
        /* fresh sources now and then, so that a source is not always the same bytes */
        if (mq == 8 && size == 7) random_bytes(rng, store[nsrc - 1], DGN_INFO_BYTES_4K);
      }

  /* one source is a copy, two equal sources cancel, and source 0 can be the output */
  {
    int len = 4160;
    const uint8_t *pair[3] = {store[3], store[3], store[5]};
    dgn_xor(1, src, len, out);
    CHECK(memcmp(out, store[0], (size_t)len) == 0, "one source is not a copy");
    dgn_xor(3, pair, len, out);
    CHECK(memcmp(out, store[5], (size_t)len) == 0, "equal sources do not cancel");
    xor_bytewise(4, ref + 10, len, want);
    memcpy(out, store[10], (size_t)len);
    src[10] = out;
    CHECK(dgn_xor(4, src + 10, len, out) == crc_bitwise(want, len) &&
              memcmp(out, want, (size_t)len) == 0,
          "XOR in place over source 0");
    src[10] = store[10];
  }
  printf("xor: helper checked on %d shapes against a bytewise XOR and a bitwise CRC\n", cases);
}

/* TRANSACTION-LEVEL MODEL */
#define SQE_ADDR 0x100000ull
#define LIST_ADDR 0x180000ull
#define SRC_ADDR 0x200000ull
#define SRC_STRIDE 0x2000ull
#define DST_ADDR 0x400000ull
#define TOP (1ull << 40)

static void put64(uint8_t *b, uint64_t v) {
  for (int k = 0; k < 8; k++) b[k] = (uint8_t)(v >> (8 * k));
}

static void put32(uint8_t *b, uint32_t v) {
  for (int k = 0; k < 4; k++) b[k] = (uint8_t)(v >> (8 * k));
}

typedef struct {
  int cid, nsrc, check, size, mq;
  uint32_t crc;
  uint64_t img0, list, dst;
} xor_job_t;

/* Fields an XOR job ignores carry values that would fail a decode: slot 3 is disabled, PQ is
   63 and FIRST is above LAST */
static void xor_entry(uint8_t e[64], const xor_job_t *x) {
  memset(e, 0, 64);
  e[0] = DGN_OP_XOR;
  e[1] = 0x5A;
  e[2] = (uint8_t)x->cid;
  e[3] = (uint8_t)(x->cid >> 8);
  put32(e + 4, 3u | 2u << 4 | 1u << 8 | 5u << 12 | 3u << 16 | (uint32_t)(x->nsrc & 0x7F) << 24 |
                   (uint32_t)x->check << 31);
  e[8] = (uint8_t)(x->size | x->mq << 4);
  e[9] = 63;
  put32(e + 12, x->crc);
  put64(e + 16, x->img0);
  put64(e + 24, x->list);
  put64(e + 32, x->dst);
  put32(e + 40, 0xFFFFFFFFu);
}

static uint64_t source_addr(int k) { return SRC_ADDR + SRC_STRIDE * (uint64_t)k; }

/* Sources at their own buffers and a list naming sources 1 to 63 */
static void xor_memory(dgn_rng_t *rng) {
  uint8_t entry[8];
  for (int k = 0; k < DGN_XOR_SOURCES_MAX; k++) {
    random_bytes(rng, store[k], DGN_INFO_BYTES_4K);
    dgn_tlm_mem_write(source_addr(k), store[k], DGN_INFO_BYTES_4K);
    if (k) {
      put64(entry, source_addr(k));
      dgn_tlm_mem_write(LIST_ADDR + 8 * (uint64_t)(k - 1), entry, 8);
    }
  }
}

static void list_entry_set(int source, uint64_t addr) {
  uint8_t entry[8];
  put64(entry, addr);
  dgn_tlm_mem_write(LIST_ADDR + 8 * (uint64_t)(source - 1), entry, 8);
}

static xor_job_t xor_job(int cid, int nsrc, int size, int mq) {
  xor_job_t x;
  memset(&x, 0, sizeof(x));
  x.cid = cid;
  x.nsrc = nsrc;
  x.size = size;
  x.mq = mq;
  x.img0 = source_addr(0);
  x.list = LIST_ADDR;
  x.dst = DST_ADDR;
  return x;
}

static int xor_len(const xor_job_t *x) { return 512 * (x->size + 1) + 8 * x->mq; }

/* Expected bytes and CRC from the C buffers the memory was filled from */
static uint32_t xor_expect(const xor_job_t *x, uint8_t *out) {
  uint8_t *ref[DGN_XOR_SOURCES_MAX];
  for (int k = 0; k < x->nsrc; k++) ref[k] = store[k];
  xor_bytewise(x->nsrc, ref, xor_len(x), out);
  return crc_bitwise(out, xor_len(x));
}

static int predict(const xor_job_t *x) {
  uint8_t e[64];
  int stage, iterations;
  xor_entry(e, x);
  dgn_tlm_mem_write(SQE_ADDR, e, 64);
  return dgn_tlm_predict(SQE_ADDR, &stage, &iterations);
}

static int submit_count;

static void submit(const xor_job_t *x) {
  uint8_t e[64];
  xor_entry(e, x);
  dgn_tlm_mem_write(SQE_ADDR, e, 64);
  dgn_tlm_submit(SQE_ADDR, submit_count++ & 15);
}

/* Completion entry: CID, status, stage and CRC as given, the other counts 0 */
static int complete(const xor_job_t *x, int status, int stage, uint32_t crc, const uint8_t *dst) {
  uint8_t cqe[16];
  memset(cqe, 0, sizeof(cqe));
  put32(cqe, (uint32_t)x->cid | (uint32_t)status << 16 | (uint32_t)stage << 20 | 1u << 31);
  put32(cqe + 8, crc);
  return dgn_tlm_complete(cqe, dst, dst ? xor_len(x) : 0, 0, 0);
}

static void test_tlm_completions(void) {
  static uint8_t want[DGN_INFO_BYTES_4K], bytes[DGN_INFO_BYTES_4K], before[DGN_INFO_BYTES_4K];
  xor_job_t x = xor_job(11, 64, 7, 8);
  uint32_t crc = xor_expect(&x, want);
  int len = xor_len(&x);
  uint8_t cqe[16];

  submit(&x);
  CHECK(dgn_tlm_expected_status(11) == DGN_ST_OK, "64 sources: expected %d",
        dgn_tlm_expected_status(11));
  CHECK(complete(&x, DGN_ST_OK, 0, crc, want) == 0, "good completion of 64 sources refused");

  printf("xor: refused completions follow\n");
  memcpy(bytes, want, (size_t)len);
  bytes[len - 1] ^= 0x10;
  submit(&x);
  CHECK(complete(&x, DGN_ST_OK, 0, crc, bytes) != 0, "last byte wrong accepted");
  submit(&x);
  CHECK(complete(&x, DGN_ST_OK, 0, crc ^ 1, want) != 0, "wrong CRC accepted");
  submit(&x);
  CHECK(complete(&x, DGN_ST_OK, 0, 0, want) != 0, "CRC 0 accepted");
  submit(&x);
  CHECK(complete(&x, DGN_ST_OK, 1, crc, want) != 0, "stage 1 accepted");
  submit(&x);
  CHECK(complete(&x, DGN_ST_CRC_MISMATCH, 0, crc, want) != 0, "CRC_MISMATCH without CHECK");
  submit(&x);
  memset(cqe, 0, sizeof(cqe));
  put32(cqe, 11u | 1u << 31);
  put32(cqe + 4, 1u << 16);
  put32(cqe + 8, crc);
  CHECK(dgn_tlm_complete(cqe, want, len, 0, 0) != 0, "syndrome weight 1 accepted");
  submit(&x);
  put32(cqe + 4, 0);
  put32(cqe + 12, 1u << 16);
  CHECK(dgn_tlm_complete(cqe, want, len, 0, 0) != 0, "one iteration accepted");

  /* CHECK compares the CRC, and the CRC field always holds the computed one */
  x.check = 1;
  x.crc = crc;
  CHECK(predict(&x) == DGN_ST_OK, "CHECK with the right CRC");
  x.crc = crc ^ 0x80000000u;
  CHECK(predict(&x) == DGN_ST_CRC_MISMATCH, "CHECK with a wrong CRC");
  submit(&x);
  CHECK(complete(&x, DGN_ST_CRC_MISMATCH, 0, crc, want) == 0, "CRC_MISMATCH refused");
  submit(&x);
  CHECK(complete(&x, DGN_ST_CRC_MISMATCH, 0, x.crc, want) != 0,
        "CRC_MISMATCH with the descriptor CRC accepted");
  submit(&x);
  CHECK(complete(&x, DGN_ST_CRC_MISMATCH, 0, crc, before) != 0,
        "CRC_MISMATCH without the bytes accepted");
  x.check = 0;
  CHECK(predict(&x) == DGN_ST_OK, "wrong CRC without CHECK");

  /* the destination on source 0 takes the sources as they were at submission */
  x = xor_job(12, 3, 1, 3);
  x.dst = x.img0;
  crc = xor_expect(&x, want);
  submit(&x);
  CHECK(complete(&x, DGN_ST_OK, 0, crc, want) == 0, "destination over source 0");
  x.dst = LIST_ADDR;
  submit(&x);
  CHECK(complete(&x, DGN_ST_OK, 0, crc, want) == 0, "destination over the list");
  x.dst = DST_ADDR;

  /* random jobs through the model against the reference */
  {
    dgn_rng_t rng;
    dgn_rng_seed(&rng, 7);
    for (int n = 0; n < 200; n++) {
      uint64_t r = dgn_rng_next(&rng);
      x = xor_job(100 + n, 1 + (int)(r % 64), (int)((r >> 8) & 7), (int)((r >> 12) % 9));
      crc = xor_expect(&x, want);
      submit(&x);
      CHECK(complete(&x, DGN_ST_OK, 0, crc, want) == 0, "random job %d: %d sources, S+M %d", n,
            x.nsrc, xor_len(&x));
    }
  }
  CHECK(dgn_tlm_outstanding() == 0, "%d jobs left over", dgn_tlm_outstanding());
  printf("xor: completions checked\n");
}

static void test_tlm_fetch(void) {
  xor_job_t x = xor_job(20, 5, 3, 4);
  int len = xor_len(&x);

  CHECK(predict(&x) == DGN_ST_OK, "good job with ignored fields at decode-failing values");
  x.nsrc = 0;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "NSRC 0");
  x.nsrc = 65;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "NSRC 65");
  x.nsrc = 127;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "NSRC 127");
  x.nsrc = 64;
  CHECK(predict(&x) == DGN_ST_OK, "NSRC 64");
  x.nsrc = 1;
  x.list = LIST_ADDR + 3;
  CHECK(predict(&x) == DGN_ST_OK, "one source ignores the list");
  x.list = TOP | 8;
  CHECK(predict(&x) == DGN_ST_OK, "one source ignores a list above 2^40");
  x.nsrc = 2;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "list with bit 40");
  x.list = LIST_ADDR + 8;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "list unaligned");
  x = xor_job(20, 5, 3, 4);
  x.mq = 9;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "MQ 9");
  x.mq = 15;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "MQ 15");
  x.mq = 4;
  x.img0 += 16;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "IMG0 unaligned");
  x.img0 = source_addr(0) | 1ull << 40;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "IMG0 with bit 40");
  x.img0 = source_addr(0);
  x.dst += 8;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "DST unaligned");
  x.dst = DST_ADDR | 1ull << 63;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "DST with bit 63");
  x.dst = DST_ADDR;

  /* buffers that end exactly at 2^40, and 32 bytes later */
  x.size = 1;
  x.mq = 0;
  len = xor_len(&x);
  x.dst = TOP - (uint64_t)len;
  CHECK(predict(&x) == DGN_ST_OK, "destination ending at 2^40");
  x.dst = TOP - (uint64_t)len + 32;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "destination past 2^40");
  x.dst = DST_ADDR;
  x.mq = 8;
  len = xor_len(&x);
  x.img0 = TOP - 1024 - 64;
  dgn_tlm_mem_write(x.img0, store[0], len);
  CHECK(predict(&x) == DGN_ST_OK, "source 0 ending at 2^40");
  x.img0 += 32;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "source 0 past 2^40");
  x.img0 = source_addr(0);
  x.nsrc = 5;
  x.list = TOP - 32;
  {
    uint8_t entries[32];
    for (int k = 0; k < 4; k++) put64(entries + 8 * k, source_addr(k + 1));
    dgn_tlm_mem_write(x.list, entries, 32);
  }
  CHECK(predict(&x) == DGN_ST_OK, "list ending at 2^40");
  x.nsrc = 6;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "list past 2^40");

  /* no overlap check */
  x = xor_job(20, 5, 3, 4);
  x.dst = x.img0 + 32;
  CHECK(predict(&x) == DGN_ST_OK, "destination overlapping source 0");
  x.dst = LIST_ADDR;
  CHECK(predict(&x) == DGN_ST_OK, "destination on the list");

  /* a disabled slot and other opcodes */
  x = xor_job(20, 5, 3, 4);
  {
    uint8_t e[64];
    int stage, iterations;
    xor_entry(e, &x);
    e[0] = 5;
    dgn_tlm_mem_write(SQE_ADDR, e, 64);
    CHECK(dgn_tlm_predict(SQE_ADDR, &stage, &iterations) == DGN_ST_BAD_DESC, "opcode 5");
    e[0] = DGN_OP_XOR;
    e[4] = 3;
    dgn_tlm_mem_write(SQE_ADDR, e, 64);
    CHECK(dgn_tlm_predict(SQE_ADDR, &stage, &iterations) == DGN_ST_OK, "slot 3 disabled");
  }
  printf("xor: fetch checks checked\n");
}

static void test_tlm_entries(void) {
  xor_job_t x = xor_job(30, 8, 0, 0);
  int len;

  list_entry_set(3, source_addr(3) + 8);
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "entry of source 3 unaligned");
  x.nsrc = 3;
  CHECK(predict(&x) == DGN_ST_OK, "entry past NSRC - 2 checked");
  list_entry_set(3, source_addr(3) | 1ull << 40);
  x.nsrc = 4;
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "entry with bit 40");
  list_entry_set(3, source_addr(3));

  /* a source ending at 2^40, and one past it */
  x.nsrc = 7;
  x.mq = 4;
  len = xor_len(&x);
  list_entry_set(6, TOP - (uint64_t)len);
  dgn_tlm_mem_write(TOP - (uint64_t)len, store[6], len);
  CHECK(predict(&x) == DGN_ST_OK, "source 6 ending at 2^40");
  list_entry_set(6, TOP - (uint64_t)len + 32);
  CHECK(predict(&x) == DGN_ST_BAD_DESC, "source 6 past 2^40");
  x.nsrc = 6;
  CHECK(predict(&x) == DGN_ST_OK, "entry 5 ignored with six sources");
  list_entry_set(6, source_addr(6));

  /* a bad entry writes nothing and reads only up to its beat */
  list_entry_set(10, 0x13);
  x = xor_job(31, 12, 0, 0);
  submit(&x);
  {
    uint64_t addr;
    int rlen;
    CHECK(dgn_tlm_expected_status(31) == DGN_ST_BAD_DESC, "bad entry of source 10");
    CHECK(dgn_tlm_write_allowed(DST_ADDR) == 0, "bad entry: destination writable");
    CHECK(dgn_tlm_job_reads(31, 5, &addr, &rlen) && addr == LIST_ADDR && rlen == 96,
          "bad entry: list reads %d bytes", rlen);
    CHECK(dgn_tlm_job_reads(31, 9, &addr, &rlen) && addr == source_addr(8),
          "bad entry: source 8 not read");
    CHECK(!dgn_tlm_job_reads(31, 10, &addr, &rlen), "bad entry: source 9 read");
  }
  CHECK(complete(&x, DGN_ST_BAD_DESC, 0, 0, store[40]) != 0, "BAD_DESC with bytes written");
  printf("xor: refused completion above is expected\n");
  list_entry_set(10, source_addr(10));
  printf("xor: list entries checked\n");
}

static void test_tlm_errors(void) {
  static uint8_t want[DGN_INFO_BYTES_4K];
  uint8_t before[DGN_INFO_BYTES_4K];
  xor_job_t x = xor_job(40, 9, 0, 1);
  int len = xor_len(&x);
  uint32_t crc;

  /* 520 bytes fill 17 beats, and the 17th is read whole */
  dgn_tlm_error_range(source_addr(5) + 100, source_addr(5) + 101, 0);
  CHECK(predict(&x) == DGN_ST_READ_ERROR, "read error in source 5");
  dgn_tlm_error_clear();
  dgn_tlm_error_range(source_addr(8) + 536, source_addr(8) + 540, 0);
  CHECK(predict(&x) == DGN_ST_READ_ERROR, "read error in the last beat of source 8");
  dgn_tlm_error_clear();
  dgn_tlm_error_range(source_addr(8) + 544, source_addr(8) + 576, 0);
  CHECK(predict(&x) == DGN_ST_OK, "read error past the last beat of source 8");
  dgn_tlm_error_clear();
  dgn_tlm_error_range(source_addr(9), source_addr(9) + 32, 0);
  CHECK(predict(&x) == DGN_ST_OK, "read error on a source not in use");
  dgn_tlm_error_clear();
  dgn_tlm_error_range(LIST_ADDR + 32, LIST_ADDR + 33, 0);
  CHECK(predict(&x) == DGN_ST_READ_ERROR, "read error on list beat 1");
  dgn_tlm_error_clear();
  dgn_tlm_error_range(LIST_ADDR + 64, LIST_ADDR + 96, 0);
  CHECK(predict(&x) == DGN_ST_OK, "read error on a list beat not read");
  dgn_tlm_error_clear();
  dgn_tlm_error_range(DST_ADDR, DST_ADDR + 32, 0);
  CHECK(predict(&x) == DGN_ST_OK, "read error on the destination");
  dgn_tlm_error_clear();

  /* write errors, within the last beat and past it */
  dgn_tlm_error_range(DST_ADDR + 530, DST_ADDR + 531, 1);
  CHECK(predict(&x) == DGN_ST_WRITE_ERROR, "write error in the last beat");
  dgn_tlm_error_clear();
  dgn_tlm_error_range(DST_ADDR + 544, DST_ADDR + 576, 1);
  CHECK(predict(&x) == DGN_ST_OK, "write error past the destination");
  dgn_tlm_error_clear();
  dgn_tlm_error_range(source_addr(2), source_addr(2) + 32, 1);
  CHECK(predict(&x) == DGN_ST_OK, "write error on a source");
  dgn_tlm_error_range(source_addr(2), source_addr(2) + 32, 0);
  dgn_tlm_error_range(DST_ADDR, DST_ADDR + 32, 1);
  CHECK(predict(&x) == DGN_ST_READ_ERROR, "READ_ERROR before WRITE_ERROR");
  dgn_tlm_error_clear();

  /* completions of failed jobs: no CRC, destination untouched or free */
  dgn_tlm_mem_read(DST_ADDR, before, len);
  dgn_tlm_error_range(source_addr(3), source_addr(3) + 32, 0);
  submit(&x);
  CHECK(dgn_tlm_write_allowed(DST_ADDR) == 0, "read error: destination writable");
  CHECK(complete(&x, DGN_ST_READ_ERROR, 0, 0, before) == 0, "READ_ERROR refused");
  submit(&x);
  CHECK(complete(&x, DGN_ST_READ_ERROR, 0, 0, store[30]) != 0, "READ_ERROR that wrote accepted");
  submit(&x);
  CHECK(complete(&x, DGN_ST_BAD_DESC, 0, 0, before) != 0, "BAD_DESC for a read error accepted");
  dgn_tlm_error_clear();
  crc = xor_expect(&x, want);
  dgn_tlm_error_range(DST_ADDR + 256, DST_ADDR + 288, 1);
  submit(&x);
  CHECK(dgn_tlm_write_allowed(DST_ADDR + (uint64_t)len - 1), "write error: destination locked");
  CHECK(!dgn_tlm_write_allowed(DST_ADDR + (uint64_t)len), "write error: byte past S+M free");
  CHECK(!dgn_tlm_write_allowed(DST_ADDR - 1), "write error: byte before DST free");
  CHECK(complete(&x, DGN_ST_WRITE_ERROR, 0, 0, store[31]) == 0, "WRITE_ERROR refused");
  submit(&x);
  CHECK(complete(&x, DGN_ST_WRITE_ERROR, 0, crc, want) != 0, "WRITE_ERROR with a CRC accepted");
  dgn_tlm_error_clear();
  printf("xor: error responses checked, refused completions above are expected\n");
}

/* Read error against a bad list entry: the first failing burst in read order decides, and a
   bad entry in the burst after a read error is also allowed */
static void test_tlm_order(void) {
  uint8_t before[DGN_INFO_BYTES_4K];
  xor_job_t x = xor_job(50, 16, 0, 0);
  int len = xor_len(&x);
  dgn_tlm_mem_read(DST_ADDR, before, len);

  list_entry_set(2, 0x21);
  dgn_tlm_error_range(source_addr(6), source_addr(6) + 32, 0);
  submit(&x);
  CHECK(dgn_tlm_expected_status(50) == DGN_ST_BAD_DESC, "bad entry ahead of a read error");
  CHECK(complete(&x, DGN_ST_READ_ERROR, 0, 0, before) != 0, "READ_ERROR accepted");
  list_entry_set(2, source_addr(2));
  dgn_tlm_error_clear();

  list_entry_set(10, 0x21);
  dgn_tlm_error_range(source_addr(1), source_addr(1) + 32, 0);
  submit(&x);
  CHECK(dgn_tlm_expected_status(50) == DGN_ST_READ_ERROR, "read error well ahead of a bad entry");
  CHECK(complete(&x, DGN_ST_BAD_DESC, 0, 0, before) != 0, "BAD_DESC accepted");
  submit(&x);
  CHECK(complete(&x, DGN_ST_READ_ERROR, 0, 0, before) == 0, "READ_ERROR refused");
  dgn_tlm_error_clear();

  /* source 8 is the burst just ahead of list beat 2 */
  dgn_tlm_error_range(source_addr(8) + 480, source_addr(8) + 512, 0);
  submit(&x);
  CHECK(dgn_tlm_expected_status(50) == DGN_ST_READ_ERROR, "read error just ahead of a bad entry");
  CHECK(complete(&x, DGN_ST_BAD_DESC, 0, 0, before) == 0, "BAD_DESC in flight refused");
  submit(&x);
  CHECK(complete(&x, DGN_ST_READ_ERROR, 0, 0, before) == 0, "READ_ERROR in flight refused");
  dgn_tlm_error_clear();
  list_entry_set(10, source_addr(10));

  /* source 0 against beat 0, and an error on the beat that holds the bad entry */
  list_entry_set(3, 0x21);
  dgn_tlm_error_range(source_addr(0), source_addr(0) + 32, 0);
  submit(&x);
  CHECK(complete(&x, DGN_ST_BAD_DESC, 0, 0, before) == 0, "beat 0 ahead of source 0 refused");
  dgn_tlm_error_clear();
  dgn_tlm_error_range(LIST_ADDR, LIST_ADDR + 32, 0);
  submit(&x);
  CHECK(dgn_tlm_expected_status(50) == DGN_ST_READ_ERROR, "entries of a failed beat checked");
  CHECK(complete(&x, DGN_ST_BAD_DESC, 0, 0, before) != 0, "entries of a failed beat checked");
  dgn_tlm_error_clear();
  list_entry_set(3, source_addr(3));

  /* reads in flight at a read error: sources 0 to 2 and list beat 0 */
  dgn_tlm_error_range(source_addr(1), source_addr(1) + 32, 0);
  submit(&x);
  {
    uint64_t addr;
    int rlen;
    CHECK(dgn_tlm_job_read_count(50) == 17, "read count %d", dgn_tlm_job_read_count(50));
    CHECK(dgn_tlm_job_reads(50, 2, &addr, &rlen) && addr == source_addr(2) && rlen == len,
          "source 2 in flight");
    CHECK(!dgn_tlm_job_reads(50, 3, &addr, &rlen), "source 3 read after a read error");
    CHECK(dgn_tlm_job_reads(50, 5, &addr, &rlen) && rlen == 32, "list beat 0 not read");
  }
  CHECK(complete(&x, DGN_ST_READ_ERROR, 0, 0, before) == 0, "READ_ERROR refused");
  dgn_tlm_error_clear();
  printf("xor: order of outcomes checked, refused completions above are expected\n");
}

static void test_tlm_abort(void) {
  static uint8_t want[DGN_INFO_BYTES_4K], before[DGN_INFO_BYTES_4K], other[DGN_INFO_BYTES_4K];
  xor_job_t x = xor_job(60, 6, 2, 5);
  int len = xor_len(&x);
  uint32_t crc = xor_expect(&x, want);
  dgn_tlm_mem_read(DST_ADDR, before, len);
  memcpy(other, want, (size_t)len);
  other[7] ^= 1;

  /* an abort the test does not time: untouched, the result, or the normal completion */
  submit(&x);
  dgn_tlm_abort(60, 0);
  CHECK(dgn_tlm_write_allowed(DST_ADDR), "abort: destination locked");
  CHECK(complete(&x, DGN_ST_ABORTED, 0, 0, before) == 0, "ABORTED untouched refused");
  submit(&x);
  dgn_tlm_abort(60, 0);
  CHECK(complete(&x, DGN_ST_ABORTED, 0, 0, want) == 0, "ABORTED holding the result refused");
  submit(&x);
  dgn_tlm_abort(60, 0);
  CHECK(complete(&x, DGN_ST_OK, 0, crc, want) == 0, "late abort refused");
  printf("xor: refused completions follow\n");
  submit(&x);
  dgn_tlm_abort(60, 0);
  CHECK(complete(&x, DGN_ST_ABORTED, 0, 0, other) != 0, "ABORTED with other bytes accepted");
  submit(&x);
  dgn_tlm_abort(60, 0);
  CHECK(complete(&x, DGN_ST_ABORTED, 0, crc, before) != 0, "ABORTED with a CRC accepted");
  submit(&x);
  dgn_tlm_abort(60, 0);
  CHECK(complete(&x, DGN_ST_OK, 0, crc, other) != 0, "late abort with other bytes accepted");

  /* an abort before the output pass */
  submit(&x);
  dgn_tlm_abort(60, 1);
  CHECK(complete(&x, DGN_ST_ABORTED, 0, 0, before) == 0, "ABORTED untouched refused");
  submit(&x);
  dgn_tlm_abort(60, 1);
  CHECK(complete(&x, DGN_ST_ABORTED, 0, 0, want) != 0, "must abort holding the result");
  submit(&x);
  dgn_tlm_abort(60, 1);
  CHECK(complete(&x, DGN_ST_OK, 0, crc, want) != 0, "must abort completing OK");

  /* a pending abort wins over the fetch checks */
  x.nsrc = 0;
  submit(&x);
  dgn_tlm_abort(60, 1);
  CHECK(complete(&x, DGN_ST_ABORTED, 0, 0, NULL) == 0, "pending abort of a bad entry refused");
  x.nsrc = 6;

  /* an abort of a job with a write error leaves the destination undefined */
  dgn_tlm_error_range(DST_ADDR, DST_ADDR + 32, 1);
  submit(&x);
  dgn_tlm_abort(60, 0);
  CHECK(complete(&x, DGN_ST_ABORTED, 0, 0, other) == 0, "ABORTED after a write error refused");
  dgn_tlm_error_clear();
  printf("xor: aborts checked\n");
}

static void test_tlm_reads_and_stats(void) {
  xor_job_t x = xor_job(70, 9, 4, 2);
  int len = xor_len(&x);
  uint64_t addr, saddr;
  int rlen, slen;
  long long src, dst;
  static uint8_t want[DGN_INFO_BYTES_4K];
  uint32_t crc;

  dgn_tlm_stats_clear();
  submit(&x);
  CHECK(dgn_tlm_job_read_count(70) == 10, "read count %d", dgn_tlm_job_read_count(70));
  for (int k = 0; k < 10; k++) {
    int q = k < 5 ? k : k - 1;
    int found = dgn_tlm_job_reads(70, k, &addr, &rlen);
    if (k == 5)
      CHECK(found && addr == LIST_ADDR && rlen == 64, "list range %d bytes", rlen);
    else
      CHECK(found && addr == source_addr(q) && rlen == len, "read %d of source %d", k, q);
  }
  CHECK(!dgn_tlm_job_reads(70, 10, &addr, &rlen), "read 10 of nine sources");
  CHECK(dgn_tlm_job_src(70, &saddr, &slen) && saddr == source_addr(0) && slen == len, "source");
  CHECK(dgn_tlm_job_dst(70, &saddr, &slen) && saddr == DST_ADDR && slen == len, "destination");
  CHECK(dgn_tlm_job_ranges(70, 0, &src, &slen, &dst, &rlen) && (uint64_t)dst == DST_ADDR &&
            rlen == len && (uint64_t)src == source_addr(0),
        "job ranges");
  crc = xor_expect(&x, want);
  CHECK(complete(&x, DGN_ST_OK, 0, crc, want) == 0, "completion refused");
  CHECK(!dgn_tlm_write_allowed(DST_ADDR), "destination writable after the completion");

  x.check = 1;
  x.crc = ~crc;
  submit(&x);
  CHECK(complete(&x, DGN_ST_CRC_MISMATCH, 0, crc, want) == 0, "CRC_MISMATCH refused");
  for (int k = 0; k < DGN_STATS; k++) {
    uint32_t lo, hi;
    dgn_tlm_stats_bounds(k, &lo, &hi);
    CHECK(lo == 0 && hi == 0, "statistic %d counts XOR jobs: %u to %u", k, lo, hi);
  }
  printf("xor: read ranges and statistics checked\n");
}

int main(void) {
  dgn_rng_t rng;
  dgn_rng_seed(&rng, 3);

  test_crc_reference();
  test_xor_helper(&rng);

  dgn_tlm_reset();
  for (int slot = 0; slot < 4; slot++) dgn_tlm_slot_enable(slot, slot < 3);
  xor_memory(&rng);
  test_tlm_completions();
  test_tlm_fetch();
  test_tlm_entries();
  test_tlm_errors();
  test_tlm_order();
  test_tlm_abort();
  test_tlm_reads_and_stats();
  CHECK(dgn_tlm_outstanding() == 0, "%d jobs left over", dgn_tlm_outstanding());
  dgn_tlm_reset();

  printf("%d passed, %d failed\n", failures ? 0 : 1, failures ? 1 : 0);
  return failures ? 1 : 0;
}
