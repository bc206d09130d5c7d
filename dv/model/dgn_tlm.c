#include "dgn_tlm.h"

#include "dgn_ms_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define PAGE_BYTES 4096
#define MAX_RANGES 64

/* MEMORY MIRROR */
typedef struct {
  uint64_t base;
  uint8_t data[PAGE_BYTES];
} page_t;

static page_t **pages;
static int page_count, page_cap, page_last;

static page_t *page_find(uint64_t addr, int create) {
  uint64_t base = addr & ~(uint64_t)(PAGE_BYTES - 1);
  if (page_last < page_count && pages[page_last]->base == base) return pages[page_last];
  for (int i = 0; i < page_count; i++)
    if (pages[i]->base == base) {
      page_last = i;
      return pages[i];
    }
  if (!create) return NULL;
  if (page_count == page_cap) {
    page_cap = page_cap ? 2 * page_cap : 256;
    pages = (page_t **)realloc(pages, sizeof(page_t *) * (size_t)page_cap);
  }
  pages[page_count] = (page_t *)calloc(1, sizeof(page_t));
  pages[page_count]->base = base;
  page_last = page_count;
  return pages[page_count++];
}

void dgn_tlm_mem_write(uint64_t addr, const uint8_t *buf, int len) {
  for (int i = 0; i < len; i++) {
    page_t *pg = page_find(addr + (uint64_t)i, 1);
    pg->data[(addr + (uint64_t)i) & (PAGE_BYTES - 1)] = buf[i];
  }
}

void dgn_tlm_mem_read(uint64_t addr, uint8_t *buf, int len) {
  for (int i = 0; i < len; i++) {
    page_t *pg = page_find(addr + (uint64_t)i, 0);
    buf[i] = pg ? pg->data[(addr + (uint64_t)i) & (PAGE_BYTES - 1)] : 0;
  }
}

/* REGISTER STATE */
static dgn_code_t codes[4];
static int slot_enabled[4];
static int bf_cap = 20, ms_cap = 30, ms_offset = 2;
static int pp_wmax = 0, pp_cap = DGN_MS_CAP_RESET;
static uint32_t sched[4] = {0x6DB6E4u, 0x6DB6DCu, 0x6DB6DBu, 0x6DB924u};
static uint64_t cq_base;
static int cq_entries;
static int codes_ready;

static void codes_init(void) {
  if (codes_ready) return;
  for (int s = 0; s < 4; s++) dgn_code_default(s, &codes[s]);
  codes_ready = 1;
}

dgn_code_t *dgn_tlm_code(int slot) {
  codes_init();
  return &codes[slot & 3];
}

void dgn_tlm_slot_enable(int slot, int enabled) { slot_enabled[slot & 3] = enabled; }
void dgn_tlm_set_bf_cap(int cap) { bf_cap = cap; }
void dgn_tlm_set_ms_cap(int cap) { ms_cap = cap; }
void dgn_tlm_set_ms_offset(int offset) { ms_offset = offset & 15; }
void dgn_tlm_set_sched(int n, uint32_t value) { sched[n & 3] = value; }

void dgn_tlm_set_pp(int wmax, int cap) {
  pp_wmax = wmax;
  pp_cap = cap;
}

void dgn_tlm_set_cq(uint64_t base, int entries) {
  cq_base = base;
  cq_entries = entries;
}

/* ERROR RANGES */
typedef struct {
  uint64_t lo, hi;
  int write;
} range_t;

static range_t err_ranges[MAX_RANGES];
static int err_count;
static range_t reread_ranges[MAX_RANGES];
static int reread_count;
static range_t count_ranges[MAX_RANGES];
static int count_err_count;

static void add_range(range_t *ranges, int *count, uint64_t lo, uint64_t hi, int write) {
  if (*count < MAX_RANGES) {
    ranges[*count].lo = lo;
    ranges[*count].hi = hi;
    ranges[*count].write = write;
    (*count)++;
  }
}

void dgn_tlm_error_range(uint64_t lo, uint64_t hi, int write) {
  add_range(err_ranges, &err_count, lo, hi, write);
}

void dgn_tlm_error_range_reread(uint64_t lo, uint64_t hi) {
  add_range(reread_ranges, &reread_count, lo, hi, 0);
}

void dgn_tlm_error_range_count(uint64_t lo, uint64_t hi) {
  add_range(count_ranges, &count_err_count, lo, hi, 0);
}

void dgn_tlm_error_clear(void) {
  err_count = 0;
  reread_count = 0;
  count_err_count = 0;
}

/* Bursts move whole 32-byte beats, so a range hits an error if any of its beats does */
static int ranges_hit(const range_t *ranges, int count, uint64_t addr, int len, int write) {
  uint64_t lo = addr & ~31ull, hi = (addr + (uint64_t)len + 31) & ~31ull;
  for (int i = 0; i < count; i++)
    if (ranges[i].write == write && lo < ranges[i].hi && ranges[i].lo < hi) return 1;
  return 0;
}

static int range_hits_error(uint64_t addr, int len, int write) {
  return ranges_hit(err_ranges, err_count, addr, len, write);
}

static int range_hits_reread_error(uint64_t addr, int len) {
  return ranges_hit(reread_ranges, reread_count, addr, len, 0);
}

static int range_hits_count_error(uint64_t addr, int len) {
  return ranges_hit(count_ranges, count_err_count, addr, len, 0);
}

/* JOBS */
#define STAGES 3
#define IMAGES 5

/* One stage result as the decoder hands it to the job engine */
typedef struct {
  int stage, status, iterations, corrected;
  int uncertain; /* the specification leaves open whether it is counted */
  int pp;        /* the post-processor ran */
} stage_result_t;

typedef struct {
  int done, cid, index, opcode;
  int status;       /* expected status without abort */
  int alt_status;   /* another status the specification allows, or -1 */
  int abort_may, abort_must;
  int writes;       /* the expected outcome writes the destination */
  int first, last, nimg;
  int stage;        /* last stage run */
  int results;
  stage_result_t result[STAGES];
  uint64_t src, dst, list;
  uint64_t image[IMAGES];
  int images;       /* images the stages read: 1, or NIMG once the soft stage read the list */
  int nsrc;
  uint64_t source[DGN_XOR_SOURCES_MAX];
  int sources_read, list_beats_read; /* as far as an XOR job may have read */
  int list_used, list_read;
  int src_len, dst_len;
  int iterations, corrected, synd_weight, cap;
  int pp_flag;      /* PP of the descriptor */
  int pp, pp_weight, pp_iterations; /* post-processor of the last stage */
  int pp_ran;       /* the post-processor ran before an error ended the job */
  int count_error;  /* READ_ERROR in the count pass, after the output pass wrote the result */
  int corrected_info; /* flips on data and metadata bits alone */
  uint32_t crc;
  uint8_t *expect;  /* destination contents for OK and CRC_MISMATCH */
  uint8_t *before;  /* destination contents when submitted */
} job_t;

static job_t *jobs;
static int job_count, job_cap;
static int checked, errors;

/* STATISTICS BOUNDS */
static uint32_t stat_lo[DGN_STATS], stat_hi[DGN_STATS];

void dgn_tlm_stats_clear(void) {
  memset(stat_lo, 0, sizeof(stat_lo));
  memset(stat_hi, 0, sizeof(stat_hi));
}

void dgn_tlm_stats_bounds(int which, uint32_t *lo, uint32_t *hi) {
  *lo = stat_lo[which];
  *hi = stat_hi[which];
}

/* Every stage result is counted once. An ABORTED completion may hide any of them, because
   the abort can reach the job before or after each stage handed its result. A result counts
   as a post-processor run whatever its status once the list pass has started, so READ_ERROR
   in the re-read or the count pass and WRITE_ERROR after a re-decode count too. */
static void stats_count(const job_t *j, int aborted) {
  for (int r = 0; r < j->results; r++) {
    const stage_result_t *res = &j->result[r];
    uint32_t add[DGN_STATS];
    memset(add, 0, sizeof(add));
    add[DGN_STAT_DECODES] = 1;
    if (res->status == DGN_ST_OK) add[DGN_STAT_CORRECTED] = 1;
    if (res->status == DGN_ST_UNCORRECTABLE) add[DGN_STAT_UNCORR] = 1;
    if (res->status == DGN_ST_CRC_MISMATCH) add[DGN_STAT_CRC_FAIL] = 1;
    if (res->pp) add[DGN_STAT_PP_RUNS] = 1;
    if (res->pp && res->status == DGN_ST_OK) add[DGN_STAT_PP_RESCUES] = 1;
    if (res->status == DGN_ST_OK || res->status == DGN_ST_CRC_MISMATCH) {
      add[DGN_STAT_BITS] = (uint32_t)res->corrected;
      add[DGN_STAT_ITERS] = (uint32_t)res->iterations;
    } else if (res->status == DGN_ST_UNCORRECTABLE) {
      add[DGN_STAT_ITERS] = (uint32_t)res->iterations;
    }
    for (int k = 0; k < DGN_STATS; k++) {
      if (!aborted && !res->uncertain) stat_lo[k] += add[k];
      stat_hi[k] += add[k];
    }
  }
}

void dgn_tlm_reset(void) {
  for (int i = 0; i < job_count; i++) {
    free(jobs[i].expect);
    free(jobs[i].before);
  }
  job_count = 0;
  dgn_tlm_stats_clear();
  for (int i = 0; i < page_count; i++) free(pages[i]);
  page_count = 0;
  page_last = 0;
  err_count = 0;
  reread_count = 0;
  count_err_count = 0;
  checked = 0;
  errors = 0;
}

static uint32_t get32(const uint8_t *b) {
  return (uint32_t)b[0] | (uint32_t)b[1] << 8 | (uint32_t)b[2] << 16 | (uint32_t)b[3] << 24;
}

static uint64_t get64(const uint8_t *b) { return (uint64_t)get32(b) | (uint64_t)get32(b + 4) << 32; }

static int overlap(uint64_t a, int alen, uint64_t b, int blen) {
  return a < b + (uint64_t)blen && b < a + (uint64_t)alen;
}

/* XOR buffer or list: 32-byte aligned, bits 63:40 clear, ending at or below 2^40 */
static int xor_buffer_bad(uint64_t addr, uint64_t len) {
  return (addr & 31) || (addr >> 40) || addr + len > (1ull << 40);
}

/* An XOR job has its own checks and ignores SLOT, PQ and the stage fields */
static int xor_descriptor_bad(const uint8_t *e) {
  uint32_t dw1 = get32(e + 4), dw2 = get32(e + 8);
  int nsrc = (dw1 >> 24) & 0x7F, mq = (dw2 >> 4) & 0xF;
  uint64_t len = 512 * ((dw2 & 7) + 1) + 8 * (uint64_t)mq;
  if (nsrc == 0 || nsrc > DGN_XOR_SOURCES_MAX) return 1;
  if (mq > 8) return 1;
  if (xor_buffer_bad(get64(e + 16), len) || xor_buffer_bad(get64(e + 32), len)) return 1;
  if (nsrc > 1 && xor_buffer_bad(get64(e + 24), 8 * (uint64_t)(nsrc - 1))) return 1;
  return 0;
}

/* Descriptor checks in the order of the specification */
static int descriptor_bad(const uint8_t *e, int *slot_out) {
  uint32_t dw0 = get32(e), dw1 = get32(e + 4), dw2 = get32(e + 8);
  int opcode = dw0 & 0xFF;
  int slot = dw1 & 3, first = (dw1 >> 4) & 3, last = (dw1 >> 8) & 3, nimg = (dw1 >> 12) & 7;
  int size = dw2 & 7, mq = (dw2 >> 4) & 0xF, pq = (dw2 >> 8) & 0x3F;
  uint64_t img0 = get64(e + 16), list = get64(e + 24), dst = get64(e + 32);
  int s = 512 * (size + 1), m = 8 * mq, p = 8 * pq;
  *slot_out = slot;
  if (opcode == DGN_OP_XOR) return xor_descriptor_bad(e);
  if (opcode != DGN_OP_ENCODE && opcode != DGN_OP_DECODE && opcode != DGN_OP_ESTIMATE) return 1;
  if (mq > 8 || pq > 32) return 1;
  if ((img0 & 31) || (dst & 31) || (img0 >> 40) || (dst >> 40)) return 1;
  if (opcode == 2) {
    int l = dgn_image_bytes(dgn_tlm_code(slot), s, m, p);
    if (first == 3 || last == 3 || first > last) return 1;
    if (nimg == 0 || nimg > 5) return 1;
    if (last == 2 && nimg == 1) return 1;
    if (nimg > 1 && ((list & 31) || (list >> 40))) return 1;
    if (overlap(dst, s + m, img0, l)) return 1;
  } else if (opcode == DGN_OP_ESTIMATE) {
    int l = dgn_image_bytes(dgn_tlm_code(slot), s, m, p);
    if (nimg == 0 || nimg > 5) return 1;
    if (nimg > 1 && ((list & 31) || (list >> 40))) return 1;
    if (overlap(dst, DGN_EST_RECORD_BYTES, img0, l)) return 1;
    if (nimg > 1 && overlap(dst, DGN_EST_RECORD_BYTES, list, 32)) return 1;
  } else {
    int l = dgn_image_bytes(dgn_tlm_code(slot), s, m, p);
    if (overlap(dst, l, img0, s + m)) return 1;
  }
  return 0;
}

static int popcount8(uint8_t v) {
  int n = 0;
  for (; v; v &= (uint8_t)(v - 1)) n++;
  return n;
}

static void stage_record(job_t *j, int stage, int status, int iterations, int corrected,
                         int uncertain) {
  stage_result_t *res = &j->result[j->results++];
  res->stage = stage;
  res->status = status;
  res->iterations = iterations;
  res->corrected = corrected;
  res->uncertain = uncertain;
  res->pp = 0;
}

/* Image list of the soft stage: entries 1 to NIMG - 1, checked like IMG0. Returns 0 when
   the list passes. */
static int image_list_read(job_t *j, int image_len) {
  uint8_t list[32];
  dgn_tlm_mem_read(j->list, list, 32);
  for (int k = 1; k < j->nimg; k++) {
    uint64_t addr = get64(list + 8 * (k - 1));
    if ((addr & 31) || (addr >> 40)) return 1;
    if (overlap(j->dst, j->dst_len, addr, image_len)) return 1;
    j->image[k] = addr;
  }
  j->images = j->nimg;
  j->list_read = 1;
  return 0;
}

/* Stages FIRST to LAST of a decode. A stage that fails below LAST hands the job on, every
   other outcome ends it. */
static void decode_eval(job_t *j, const uint8_t *e, const dgn_code_t *code, int s, int m,
                        int p) {
  uint32_t dw1 = get32(e + 4);
  uint32_t llr = get32(e + 40);
  uint32_t desc_crc = get32(e + 12);
  int len = dgn_image_bytes(code, s, m, p);
  uint8_t *images[IMAGES];
  uint8_t thr[8];

  memset(images, 0, sizeof(images));
  j->first = (dw1 >> 4) & 3;
  j->last = (dw1 >> 8) & 3;
  j->nimg = (dw1 >> 12) & 7;
  j->pp_flag = (dw1 >> 20) & 1;
  j->list = get64(e + 24);
  j->src_len = len;
  j->dst_len = s + m;
  j->image[0] = j->src;
  j->images = 1;
  j->expect = (uint8_t *)malloc((size_t)j->dst_len);
  images[0] = (uint8_t *)malloc((size_t)len);
  dgn_tlm_mem_read(j->src, images[0], len);
  dgn_sched_unpack(sched[(dw1 >> 16) & 3], thr);

  for (int stage = j->first; stage <= j->last; stage++) {
    int converged = 0, read_error = 0;
    j->stage = stage;

    if (stage == 0) {
      dgn_bf_result_t res;
      read_error = range_hits_error(j->src, len, 0);
      if (!read_error) {
        dgn_bf_decode(code, s, m, p, images[0], thr, bf_cap, j->expect, &res);
        j->cap = bf_cap;
        converged = res.converged;
        j->iterations = res.iterations;
        j->corrected = res.corrected;
        j->synd_weight = res.synd_weight;
      }
    } else {
      dgn_ms_result_t res;
      int reads = stage == DGN_MS_STAGE_SOFT ? j->nimg : 1;
      int wmax = stage == j->last && j->pp_flag ? pp_wmax : 0;
      if (stage == DGN_MS_STAGE_SOFT && !j->list_read) {
        j->list_used = 1;
        if (range_hits_error(j->list, 32, 0)) {
          read_error = 1;
        } else if (image_list_read(j, len)) {
          /* whether the engine hands this to the statistics is not specified */
          j->status = DGN_ST_BAD_DESC;
          stage_record(j, stage, DGN_ST_BAD_DESC, 0, 0, 1);
          break;
        }
        for (int k = 1; k < j->images && !read_error; k++) {
          images[k] = (uint8_t *)malloc((size_t)len);
          dgn_tlm_mem_read(j->image[k], images[k], len);
        }
      }
      for (int k = 0; k < reads && !read_error; k++)
        read_error = range_hits_error(j->image[k], len, 0);
      if (!read_error) {
        dgn_ms_decode_pp(code, s, m, p, stage, reads, (const uint8_t *const *)images, llr,
                         ms_cap, ms_offset, wmax, pp_cap, j->expect, &res);
        j->cap = ms_cap;
        converged = res.converged;
        j->iterations = res.iterations;
        j->corrected = res.corrected;
        j->synd_weight = res.synd_weight;
        j->pp = res.pp;
        j->pp_weight = res.pp_weight;
        j->pp_iterations = res.pp_iterations;

        /* an error that only the post-processor's re-read meets */
        for (int k = 0; k < reads && res.pp && !read_error; k++)
          read_error = range_hits_reread_error(j->image[k], len);
        if (read_error) j->pp_ran = 1;
      }
    }

    if (read_error) {
      j->status = DGN_ST_READ_ERROR;
      j->iterations = j->corrected = j->synd_weight = 0;
      stage_record(j, stage, DGN_ST_READ_ERROR, 0, 0, 0);
      j->result[j->results - 1].pp = j->pp_ran;
      j->pp = j->pp_weight = 0;
      break;
    }
    if (converged) {
      j->crc = dgn_crc32(j->expect, j->dst_len);
      j->status = j->crc == desc_crc ? DGN_ST_OK : DGN_ST_CRC_MISMATCH;
      j->writes = 1;
      j->corrected_info = 0;
      for (int b = 0; b < j->dst_len; b++)
        j->corrected_info += popcount8((uint8_t)(j->expect[b] ^ images[0][b]));
      if (stage != 0 && range_hits_count_error(j->image[0], len)) {
        j->status = DGN_ST_READ_ERROR;
        j->count_error = 1;
        j->iterations = j->corrected = j->synd_weight = 0;
        stage_record(j, stage, DGN_ST_READ_ERROR, 0, 0, 0);
        j->result[j->results - 1].pp = j->pp;
        j->pp_ran = j->pp;
        j->pp = j->pp_weight = 0;
      } else if (range_hits_error(j->dst, j->dst_len, 1)) {
        j->status = DGN_ST_WRITE_ERROR;
        stage_record(j, stage, DGN_ST_WRITE_ERROR, 0, 0, 0);
        j->result[j->results - 1].pp = j->pp;
        j->pp_ran = j->pp;
        j->pp = j->pp_weight = 0;
      } else {
        stage_record(j, stage, j->status, j->iterations, j->corrected, 0);
        j->result[j->results - 1].pp = j->pp;
      }
      break;
    }
    stage_record(j, stage, DGN_ST_UNCORRECTABLE, j->cap + j->pp_iterations, 0, 0);
    j->result[j->results - 1].pp = j->pp;
    if (stage == j->last) {
      j->status = DGN_ST_UNCORRECTABLE;
      j->corrected = 0;
    }
  }
  for (int k = 0; k < IMAGES; k++) free(images[k]);
}

/* Estimate: the list when NIMG > 1, every image, then the record. FIRST, LAST, SCHED, CRC and
   LLR are ignored, and nothing reaches the statistics. */
static void estimate_eval(job_t *j, const uint8_t *e, const dgn_code_t *code, int s, int m,
                          int p) {
  int len = dgn_image_bytes(code, s, m, p);
  uint8_t *images[IMAGES];
  dgn_est_t est;

  j->nimg = (get32(e + 4) >> 12) & 7;
  j->list = get64(e + 24);
  j->src_len = len;
  j->dst_len = DGN_EST_RECORD_BYTES;
  j->image[0] = j->src;
  j->images = 1;

  if (j->nimg > 1) {
    j->list_used = 1;
    if (range_hits_error(j->list, 32, 0)) {
      j->status = DGN_ST_READ_ERROR;
      j->images = 0;
      return;
    }
    if (image_list_read(j, len)) {
      j->status = DGN_ST_BAD_DESC;
      j->images = 0;
      return;
    }
  }
  for (int k = 0; k < j->nimg; k++)
    if (range_hits_error(j->image[k], len, 0)) {
      j->status = DGN_ST_READ_ERROR;
      return;
    }

  memset(images, 0, sizeof(images));
  for (int k = 0; k < j->nimg; k++) {
    images[k] = (uint8_t *)malloc((size_t)len);
    dgn_tlm_mem_read(j->image[k], images[k], len);
  }
  dgn_estimate(code, s, m, p, j->nimg, (const uint8_t *const *)images, &est);
  for (int k = 0; k < IMAGES; k++) free(images[k]);
  j->expect = (uint8_t *)malloc(DGN_EST_RECORD_BYTES);
  dgn_est_pack(&est, j->expect);
  j->synd_weight = est.least;
  j->writes = 1;
  j->status = range_hits_error(j->dst, DGN_EST_RECORD_BYTES, 1) ? DGN_ST_WRITE_ERROR
                                                                : DGN_ST_ESTIMATED;
}

/* One read burst of an XOR job */
typedef struct {
  int source;  /* source number, or -1 for a list beat */
  int beat;    /* list beat */
  int error;   /* a beat of the burst has an error response */
  int bad;     /* list beat with an entry in use that fails its check */
} xor_burst_t;

#define XOR_BURSTS_MAX (DGN_XOR_SOURCES_MAX * 10 + 16)

/* Bursts of one source: one per 512-byte window, as a burst never crosses one */
static int xor_source_bursts(xor_burst_t *burst, int n, int source, uint64_t addr, int len) {
  uint64_t end = addr + (((uint64_t)len + 31) & ~31ull);
  while (addr < end) {
    uint64_t next = (addr | 511) + 1;
    if (next > end) next = end;
    burst[n].source = source;
    burst[n].beat = -1;
    burst[n].error = range_hits_error(addr, (int)(next - addr), 0);
    burst[n].bad = 0;
    n++;
    addr = next;
  }
  return n;
}

/* XOR job. The reads are listed in the order the engine issues them, with list beat b just
   ahead of source 4b + 1, and the first failing burst decides. A read error lets the burst
   after it still be in flight, and beat 0 may go before or after source 0, so a bad entry in
   that burst may also end the job as BAD_DESC. */
static void xor_eval(job_t *j, const uint8_t *e, int s, int m) {
  static xor_burst_t burst[XOR_BURSTS_MAX];
  static uint8_t data[DGN_XOR_SOURCES_MAX][DGN_INFO_BYTES_4K];
  const uint8_t *sources[DGN_XOR_SOURCES_MAX];
  uint32_t dw1 = get32(e + 4), desc_crc = get32(e + 12);
  int check = (int)(dw1 >> 31);
  int len = s + m, n, beats, fail = -1, beat0 = -1, issued;

  j->nsrc = (dw1 >> 24) & 0x7F;
  j->list = get64(e + 24);
  j->src_len = len;
  j->dst_len = len;
  j->source[0] = j->src;
  beats = (j->nsrc + 2) / 4;

  /* read order */
  n = xor_source_bursts(burst, 0, 0, j->src, len);
  for (int b = 0; b < beats; b++) {
    uint8_t entries[32];
    int bad = 0;
    dgn_tlm_mem_read(j->list + 32 * (uint64_t)b, entries, 32);
    for (int k = 0; k < 4 && 4 * b + k + 1 < j->nsrc; k++) {
      uint64_t addr = get64(entries + 8 * k);
      j->source[4 * b + k + 1] = addr;
      bad |= xor_buffer_bad(addr, (uint64_t)len);
    }
    if (b == 0) beat0 = n;
    burst[n].source = -1;
    burst[n].beat = b;
    burst[n].error = range_hits_error(j->list + 32 * (uint64_t)b, 32, 0);
    burst[n].bad = bad && !burst[n].error;
    n++;
    if (bad) break;
    for (int k = 0; k < 4 && 4 * b + k + 1 < j->nsrc; k++)
      n = xor_source_bursts(burst, n, 4 * b + k + 1, j->source[4 * b + k + 1], len);
  }
  for (int r = 0; r < n && fail < 0; r++)
    if (burst[r].error || burst[r].bad) fail = r;

  /* reads the job may have issued */
  issued = fail < 0 ? n : fail + 2 > n ? n : fail + 2;
  for (int r = 0; r < issued; r++) {
    if (burst[r].source >= j->sources_read) j->sources_read = burst[r].source + 1;
    if (burst[r].beat >= j->list_beats_read) j->list_beats_read = burst[r].beat + 1;
  }
  if (fail >= 0 && burst[fail].source == 0 && beat0 >= 0 && j->list_beats_read < 1)
    j->list_beats_read = 1;

  if (fail >= 0) {
    if (burst[fail].bad) {
      j->status = DGN_ST_BAD_DESC;
    } else {
      j->status = DGN_ST_READ_ERROR;
      if (fail + 1 < n && burst[fail + 1].bad) j->alt_status = DGN_ST_BAD_DESC;
      if (burst[fail].source == 0 && beat0 >= 0 && burst[beat0].bad)
        j->alt_status = DGN_ST_BAD_DESC;
    }
    return;
  }

  /* every read passed */
  for (int k = 0; k < j->nsrc; k++) {
    dgn_tlm_mem_read(j->source[k], data[k], len);
    sources[k] = data[k];
  }
  j->expect = (uint8_t *)malloc((size_t)len);
  j->crc = dgn_xor(j->nsrc, sources, len, j->expect);
  j->status = check && j->crc != desc_crc ? DGN_ST_CRC_MISMATCH : DGN_ST_OK;
  j->writes = 1;
  if (range_hits_error(j->dst, len, 1)) j->status = DGN_ST_WRITE_ERROR;
}

/* Expected outcome of the entry at addr, as the block sees it at fetch */
static void job_eval(job_t *j, uint64_t addr, int index) {
  uint8_t e[64];
  int slot, bad;
  uint32_t dw2;
  int s, m, p;
  const dgn_code_t *code;

  dgn_tlm_mem_read(addr, e, 64);
  memset(j, 0, sizeof(*j));
  j->cid = (int)(get32(e) >> 16);
  j->index = index;
  j->opcode = e[0];
  j->alt_status = -1;
  bad = descriptor_bad(e, &slot);
  dw2 = get32(e + 8);
  s = 512 * ((dw2 & 7) + 1);
  m = 8 * ((dw2 >> 4) & 0xF);
  p = 8 * ((dw2 >> 8) & 0x3F);
  code = dgn_tlm_code(slot);
  j->src = get64(e + 16);
  j->dst = get64(e + 32);

  if (bad) {
    j->status = DGN_ST_BAD_DESC;
  } else if (j->opcode == DGN_OP_XOR) {
    xor_eval(j, e, s, m);
  } else if (!slot_enabled[slot]) {
    j->status = DGN_ST_BAD_SLOT;
  } else if (j->opcode == 1) {
    uint8_t *info = (uint8_t *)malloc((size_t)(s + m));
    j->src_len = s + m;
    j->dst_len = dgn_image_bytes(code, s, m, p);
    j->expect = (uint8_t *)malloc((size_t)j->dst_len);
    dgn_tlm_mem_read(j->src, info, s + m);
    dgn_encode(code, s, m, p, info, j->expect);
    j->crc = dgn_crc32(info, s + m);
    j->status = DGN_ST_OK;
    j->writes = 1;
    free(info);
    if (range_hits_error(j->src, j->src_len, 0)) {
      j->status = DGN_ST_READ_ERROR;
    } else if (range_hits_error(j->dst, j->dst_len, 1)) {
      j->status = DGN_ST_WRITE_ERROR;
    }
  } else if (j->opcode == DGN_OP_ESTIMATE) {
    estimate_eval(j, e, code, s, m, p);
  } else {
    decode_eval(j, e, code, s, m, p);
  }
  if (j->dst_len) {
    j->before = (uint8_t *)malloc((size_t)j->dst_len);
    dgn_tlm_mem_read(j->dst, j->before, j->dst_len);
  }
}

int dgn_tlm_submit(uint64_t addr, int index) {
  if (job_count == job_cap) {
    job_cap = job_cap ? 2 * job_cap : 256;
    jobs = (job_t *)realloc(jobs, sizeof(job_t) * (size_t)job_cap);
  }
  job_eval(&jobs[job_count], addr, index);
  return job_count++;
}

int dgn_tlm_predict(uint64_t addr, int *stage, int *iterations) {
  int pp, weight, syndrome;
  return dgn_tlm_predict_pp(addr, stage, iterations, &pp, &weight, &syndrome);
}

int dgn_tlm_predict_pp(uint64_t addr, int *stage, int *iterations, int *pp, int *pp_weight,
                       int *syndrome) {
  job_t j;
  job_eval(&j, addr, 0);
  free(j.expect);
  free(j.before);
  *stage = j.stage;
  *iterations = j.iterations;
  *pp = j.pp || j.pp_ran;
  *pp_weight = j.pp_weight;
  *syndrome = j.synd_weight;
  return j.status;
}

void dgn_tlm_abort(int cid, int must) {
  for (int i = 0; i < job_count; i++)
    if (!jobs[i].done && jobs[i].cid == cid) {
      jobs[i].abort_may = 1;
      jobs[i].abort_must |= must;
    }
}

void dgn_tlm_drop_unfinished(void) {
  for (int i = 0; i < job_count; i++) jobs[i].done = 1;
}

int dgn_tlm_write_allowed(uint64_t addr) {
  if (cq_entries && addr >= cq_base && addr < cq_base + 16ull * (uint64_t)cq_entries) return 1;
  for (int i = 0; i < job_count; i++) {
    job_t *j = &jobs[i];
    if (j->done || !(j->writes || j->abort_may)) continue;
    if (j->status == DGN_ST_BAD_DESC || j->status == DGN_ST_BAD_SLOT) continue;
    if (j->status == DGN_ST_READ_ERROR && j->opcode != DGN_OP_ENCODE && !j->count_error) continue;
    if (addr >= j->dst && addr < j->dst + (uint64_t)j->dst_len) return 1;
  }
  return 0;
}

static job_t *job_by_cid(int cid) {
  for (int i = 0; i < job_count; i++)
    if (!jobs[i].done && jobs[i].cid == cid) return &jobs[i];
  return NULL;
}

/* A completion and an unfinished job fit when the job can end with that status and stage. An
   abort may also complete a job with STAGE 0 before its first stage, which fits loosely. */
static int job_fits(const job_t *j, int status, int stage, int loose) {
  int want = j->opcode == 2 ? j->stage : 0;
  if ((status == j->status || status == j->alt_status) && stage == want) return 1;
  if (status != DGN_ST_ABORTED || !j->abort_may) return 0;
  return (stage >= j->first && stage <= want) || (loose && stage == 0);
}

/* Job of a completion: the oldest unfinished job with its CID that fits it, else the oldest.
   Several jobs share a CID only when software reuses one. */
static job_t *job_of_completion(const uint8_t cqe[16]) {
  uint32_t dw0 = get32(cqe);
  int cid = dw0 & 0xFFFF, status = (dw0 >> 16) & 0xF, stage = (dw0 >> 20) & 3;
  for (int loose = 0; loose < 2; loose++)
    for (int i = 0; i < job_count; i++)
      if (!jobs[i].done && jobs[i].cid == cid && job_fits(&jobs[i], status, stage, loose))
        return &jobs[i];
  return job_by_cid(cid);
}

int dgn_tlm_cpl_dst(const uint8_t cqe[16], uint64_t *addr, int *len) {
  job_t *j = job_of_completion(cqe);
  if (!j) return 0;
  *addr = j->dst;
  *len = j->dst_len;
  return 1;
}

int dgn_tlm_job_dst(int cid, uint64_t *addr, int *len) {
  job_t *j = job_by_cid(cid);
  if (!j) return 0;
  *addr = j->dst;
  *len = j->dst_len;
  return 1;
}

int dgn_tlm_job_src(int cid, uint64_t *addr, int *len) {
  job_t *j = job_by_cid(cid);
  if (!j) return 0;
  *addr = j->src;
  *len = j->src_len;
  return 1;
}

int dgn_tlm_job_reads(int cid, int k, uint64_t *addr, int *len) {
  job_t *j = job_by_cid(cid);
  *addr = 0;
  *len = 0;
  if (!j || j->opcode == DGN_OP_ENCODE || j->src_len == 0) return 0;
  if (j->opcode == DGN_OP_XOR) {
    int q = k < IMAGES ? k : k - 1;
    if (k == IMAGES && j->list_beats_read > 0) {
      *addr = j->list;
      *len = 32 * j->list_beats_read;
    } else if (k != IMAGES && q >= 0 && q < j->sources_read) {
      *addr = j->source[q];
      *len = j->src_len;
    }
  } else if (k < j->images) {
    *addr = j->image[k];
    *len = j->src_len;
  } else if (k == IMAGES && j->list_used) {
    *addr = j->list;
    *len = 32;
  }
  return *len > 0;
}

int dgn_tlm_job_read_count(int cid) {
  job_t *j = job_by_cid(cid);
  if (j && j->opcode == DGN_OP_XOR && j->nsrc > IMAGES) return j->nsrc + 1;
  return IMAGES + 1;
}

int dgn_tlm_jobs_with_cid(int cid) {
  int n = 0;
  for (int i = 0; i < job_count; i++) n += !jobs[i].done && jobs[i].cid == cid;
  return n;
}

int dgn_tlm_job_ranges(int cid, int n, long long *src, int *src_len, long long *dst,
                       int *dst_len) {
  for (int i = 0; i < job_count; i++) {
    if (jobs[i].done || jobs[i].cid != cid) continue;
    if (n-- > 0) continue;
    *src = (long long)jobs[i].src;
    *src_len = jobs[i].src_len;
    *dst = (long long)jobs[i].dst;
    *dst_len = jobs[i].dst_len;
    return 1;
  }
  *src = 0;
  *src_len = 0;
  *dst = 0;
  *dst_len = 0;
  return 0;
}

int dgn_tlm_expected_status(int cid) {
  job_t *j = job_by_cid(cid);
  return j ? j->status : -1;
}

int dgn_tlm_expected_record(int cid, uint8_t record[DGN_EST_RECORD_BYTES]) {
  job_t *j = job_by_cid(cid);
  if (!j || j->opcode != DGN_OP_ESTIMATE || j->status != DGN_ST_ESTIMATED) return 0;
  memcpy(record, j->expect, DGN_EST_RECORD_BYTES);
  return 1;
}

#define FIELD(name, got, want)                                                          \
  do {                                                                                  \
    if ((long)(got) != (long)(want)) {                                                  \
      printf("TLM: CID %d status %d: %s is %ld, expected %ld\n", cid, status, name, \
             (long)(got), (long)(want));                                                \
      fails++;                                                                          \
    }                                                                                   \
  } while (0)

int dgn_tlm_complete(const uint8_t cqe[16], const uint8_t *dst, int dst_len, int sq_tail,
                     int sq_entries) {
  uint32_t dw0 = get32(cqe), dw1 = get32(cqe + 4), dw2 = get32(cqe + 8), dw3 = get32(cqe + 12);
  int cid = dw0 & 0xFFFF, status = (dw0 >> 16) & 0xF;
  int corrected = dw1 & 0xFFFF, synd = (dw1 >> 16) & 0x1FFF, iterations = (dw3 >> 16) & 0xFF;
  int sq_head = dw3 & 0xFFF;
  int pp = (dw0 >> 22) & 1, pp_weight = (dw3 >> 24) & 0x1F;
  job_t *j = job_of_completion(cqe);
  int fails = 0;
  int allowed;

  checked++;
  if (!j) {
    printf("TLM: completion for CID %d that has no unfinished job (lost or duplicated)\n", cid);
    errors++;
    return 1;
  }
  j->done = 1;

  /* status */
  allowed = status == j->status || status == j->alt_status;
  if (j->abort_may && status == DGN_ST_ABORTED) allowed = 1;
  if (j->abort_must && status != DGN_ST_ABORTED) allowed = 0;
  if (!allowed) {
    char alt[16] = "";
    if (j->alt_status >= 0) snprintf(alt, sizeof(alt), " or %d", j->alt_status);
    printf("TLM: CID %d completed with status %d, expected %d%s%s\n", cid, status, j->status, alt,
           j->abort_must ? " (must abort)" : j->abort_may ? " or ABORTED" : "");
    fails++;
  }

  /* statistics: stage results, never the jobs that complete at fetch */
  if (j->opcode == 2) stats_count(j, status == DGN_ST_ABORTED);

  /* stage: the last one run, anything up to it for an abort */
  {
    int stage = (dw0 >> 20) & 3;
    int want = j->opcode == 2 ? j->stage : 0;
    if (status == DGN_ST_ABORTED && j->abort_may) {
      if (stage != 0 && (stage < j->first || stage > want)) {
        printf("TLM: CID %d aborted with stage %d, expected 0 or %d to %d\n", cid, stage,
               j->first, want);
        fails++;
      }
    } else {
      FIELD("stage", stage, want);
    }
  }

  /* reserved fields */
  FIELD("dw0 reserved", (dw0 >> 23) & 0xFF, 0);
  FIELD("dw1 reserved", dw1 >> 29, 0);
  FIELD("dw3 reserved", (dw3 >> 12 & 0xF) | (dw3 >> 29) << 4, 0);

  /* post-processor: shown only on OK, CRC_MISMATCH and UNCORRECTABLE, never on an abort */
  if (status == j->status && (status == DGN_ST_OK || status == DGN_ST_CRC_MISMATCH ||
                              status == DGN_ST_UNCORRECTABLE)) {
    FIELD("pp", pp, j->pp);
    FIELD("pp_weight", pp_weight, j->pp ? j->pp_weight : 0);
  } else {
    FIELD("pp", pp, 0);
    FIELD("pp_weight", pp_weight, 0);
  }

  /* SQ head: past this entry and not past the tail */
  if (sq_entries > 0) {
    int ahead = (sq_head - (j->index + 1) + 2 * sq_entries) % sq_entries;
    int room = (sq_tail - (j->index + 1) + 2 * sq_entries) % sq_entries;
    if (sq_head >= sq_entries || ahead > room) {
      printf("TLM: CID %d sq_head %d not in (%d, %d]\n", cid, sq_head, j->index, sq_tail);
      fails++;
    }
  }

  /* fields per status */
  if (status == j->status || !allowed) {
    switch (status) {
      case DGN_ST_OK:
        if (j->opcode == 2) {
          FIELD("iterations", iterations, j->iterations);
          FIELD("corrected", corrected, j->corrected);
          FIELD("syndrome weight", synd, 0);
          if (corrected != j->corrected)
            printf("TLM: CID %d: the model flipped %d data and metadata bits and %d parity bits\n",
                   cid, j->corrected_info, j->corrected - j->corrected_info);
        } else {
          FIELD("iterations", iterations, 0);
          FIELD("corrected", corrected, 0);
          FIELD("syndrome weight", synd, 0);
        }
        FIELD("crc", dw2, j->crc);
        break;
      case DGN_ST_UNCORRECTABLE:
        FIELD("iterations", iterations, j->cap + j->pp_iterations);
        FIELD("syndrome weight", synd, j->synd_weight);
        FIELD("corrected", corrected, 0);
        FIELD("crc", dw2, 0);
        break;
      case DGN_ST_ESTIMATED:
        FIELD("iterations", iterations, 0);
        FIELD("corrected", corrected, 0);
        FIELD("syndrome weight (LEAST)", synd, j->synd_weight);
        FIELD("crc", dw2, 0);
        break;
      case DGN_ST_CRC_MISMATCH:
        FIELD("iterations", iterations, j->iterations);
        FIELD("corrected", corrected, j->corrected);
        FIELD("syndrome weight", synd, 0);
        if (corrected != j->corrected)
          printf("TLM: CID %d: the model flipped %d data and metadata bits and %d parity bits\n",
                 cid, j->corrected_info, j->corrected - j->corrected_info);
        FIELD("crc", dw2, j->crc);
        break;
      default:
        FIELD("iterations", iterations, 0);
        FIELD("corrected", corrected, 0);
        FIELD("syndrome weight", synd, 0);
        FIELD("crc", dw2, 0);
        break;
    }
  } else {
    FIELD("iterations", iterations, 0);
    FIELD("corrected", corrected, 0);
    FIELD("syndrome weight", synd, 0);
    FIELD("crc", dw2, 0);
  }

  /* destination bytes */
  if (dst && dst_len >= j->dst_len && j->dst_len > 0) {
    const uint8_t *want = NULL, *result = NULL;
    if ((status == DGN_ST_OK || status == DGN_ST_CRC_MISMATCH || status == DGN_ST_ESTIMATED) &&
        status == j->status)
      want = j->expect;
    else if (status == DGN_ST_READ_ERROR && j->count_error)
      want = range_hits_error(j->dst, j->dst_len, 1) ? NULL : j->expect;
    else if (status == DGN_ST_UNCORRECTABLE || status == DGN_ST_BAD_DESC ||
             status == DGN_ST_BAD_SLOT ||
             (status == DGN_ST_READ_ERROR && j->opcode != DGN_OP_ENCODE))
      want = j->before;
    else if (status == DGN_ST_ABORTED && j->opcode == DGN_OP_XOR && allowed) {
      /* An abort that may have met the start of the output pass can leave the result */
      if (j->abort_must || !j->writes) {
        want = j->before;
      } else if (j->status != DGN_ST_WRITE_ERROR) {
        want = j->before;
        result = j->expect;
      }
    }
    if (want) {
      int bad = 0, first = -1;
      for (int b = 0; b < j->dst_len; b++)
        if (dst[b] != want[b]) {
          if (first < 0) first = b;
          bad++;
        }
      if (bad && result && memcmp(dst, result, (size_t)j->dst_len) == 0) bad = 0;
      if (bad) {
        printf("TLM: CID %d status %d: %d destination bytes differ, first at +%d (0x%02x, expected 0x%02x)\n",
               cid, status, bad, first, dst[first], want[first]);
        if (j->opcode == DGN_OP_ESTIMATE)
          for (int k = 0; k < DGN_EST_RECORD_BYTES / 4; k++)
            printf("TLM: CID %d record dword %d is %08x, expected %08x\n", cid, k, get32(dst + 4 * k),
                   get32(want + 4 * k));
        fails++;
      }
    }
  }
  errors += fails;
  return fails;
}

int dgn_tlm_outstanding(void) {
  int n = 0;
  for (int i = 0; i < job_count; i++) n += !jobs[i].done;
  return n;
}

int dgn_tlm_checked(void) { return checked; }
int dgn_tlm_errors(void) { return errors; }
