#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgn_channel.h"
#include "dgn_model.h"
#include "dgn_ms_model.h"
#include "dgn_tlm.h"
#include "pp_cases.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

static dgn_rng_t channel_rng;
static int channel_ready;

static void codes_init(void) {
  if (channel_ready) return;
  dgn_rng_seed(&channel_rng, 1);
  channel_ready = 1;
}

/* Code table as the testbench believes the block holds it, shared with the scoreboard */
static dgn_code_t *code_of(int slot) { return dgn_tlm_code(slot); }

/* OPEN ARRAYS */
static int array_len(const svOpenArrayHandle h) { return svSize(h, 1); }

static void array_in(const svOpenArrayHandle h, uint8_t *buf, int len) {
  uint8_t *base = (uint8_t *)svGetArrayPtr(h);
  int low = svLow(h, 1);
  if (len > array_len(h)) len = array_len(h);
  if (base) {
    memcpy(buf, base, (size_t)len);
    return;
  }
  for (int i = 0; i < len; i++) buf[i] = *(uint8_t *)svGetArrElemPtr1(h, low + i);
}

static void array_out(const svOpenArrayHandle h, const uint8_t *buf, int len) {
  uint8_t *base = (uint8_t *)svGetArrayPtr(h);
  int low = svLow(h, 1);
  if (len > array_len(h)) len = array_len(h);
  if (base) {
    memcpy(base, buf, (size_t)len);
    return;
  }
  for (int i = 0; i < len; i++) *(uint8_t *)svGetArrElemPtr1(h, low + i) = buf[i];
}

/* CODE TABLE */
void dgn_dpi_code_reset(int slot) { dgn_code_default(slot, code_of(slot)); }

/* SLOT_CFG has no KB field yet, so every slot holds a 4 KiB code. */
void dgn_dpi_code_cfg(int slot, int mb, int m, int x) {
  dgn_code_t *code = code_of(slot);
  code->kb = DGN_KB_4K;
  code->mb = mb;
  code->m = m;
  code->x = x;
}

void dgn_dpi_code_circ(int slot, int col, int group, int row_idx, int shift) {
  dgn_code_t *code = code_of(slot);
  if (col < 0 || col >= DGN_KB_4K) return;
  code->row_idx[col][group & 3] = (unsigned char)row_idx;
  code->shift[col][group & 3] = (unsigned char)shift;
}

/* SLOT_CFG layout */
int dgn_dpi_code_get_cfg(int slot) {
  dgn_code_t *code = code_of(slot);
  return (code->mb & 0x1F) | (code->m & 0x1F) << 8 | (code->x & 0xFF) << 16;
}

/* Code-table window layout: {row index, shift} */
int dgn_dpi_code_get_circ(int slot, int col, int group) {
  dgn_code_t *code = code_of(slot);
  return (code->row_idx[col][group & 3] & 7) << 8 | code->shift[col][group & 3];
}

int dgn_dpi_code_check(int slot) { return dgn_code_check(code_of(slot)); }

/* GEOMETRY AND CRC */
int dgn_dpi_image_bytes(int slot, int s, int m, int p) {
  return dgn_image_bytes(code_of(slot), s, m, p);
}

int dgn_dpi_crc32(const svOpenArrayHandle buf, int len) {
  uint8_t *tmp = (uint8_t *)malloc((size_t)(len > 0 ? len : 1));
  uint32_t crc;
  array_in(buf, tmp, len);
  crc = dgn_crc32(tmp, len);
  free(tmp);
  return (int)crc;
}

/* XOR of nsrc buffers of len bytes placed one after another in sources; returns the CRC-32 */
int dgn_dpi_xor(int nsrc, const svOpenArrayHandle sources, int len, const svOpenArrayHandle out) {
  static uint8_t in[DGN_XOR_SOURCES_MAX][DGN_INFO_BYTES_4K], res[DGN_INFO_BYTES_4K];
  const uint8_t *src[DGN_XOR_SOURCES_MAX];
  uint8_t *base = (uint8_t *)svGetArrayPtr(sources);
  int low = svLow(sources, 1);
  uint32_t crc;
  if (nsrc > DGN_XOR_SOURCES_MAX) nsrc = DGN_XOR_SOURCES_MAX;
  if (len > DGN_INFO_BYTES_4K) len = DGN_INFO_BYTES_4K;
  if (nsrc * len > array_len(sources)) nsrc = array_len(sources) / (len > 0 ? len : 1);
  for (int k = 0; k < nsrc; k++) {
    for (int i = 0; i < len; i++)
      in[k][i] = base ? base[k * len + i] : *(uint8_t *)svGetArrElemPtr1(sources, low + k * len + i);
    src[k] = in[k];
  }
  crc = dgn_xor(nsrc, src, len, res);
  array_out(out, res, len);
  return (int)crc;
}

/* ENCODER AND DECODER */
void dgn_dpi_encode(int slot, int s, int m, int p, const svOpenArrayHandle info,
                    const svOpenArrayHandle image) {
  static uint8_t in[DGN_INFO_BYTES_4K], out[DGN_IMAGE_BYTES_4K];
  const dgn_code_t *code = code_of(slot);
  array_in(info, in, s + m);
  dgn_encode(code, s, m, p, in, out);
  array_out(image, out, dgn_image_bytes(code, s, m, p));
}

void dgn_dpi_bf_decode(int slot, int s, int m, int p, const svOpenArrayHandle image, int sched,
                       int cap, const svOpenArrayHandle out, int *converged, int *iterations,
                       int *corrected, int *synd_weight) {
  static uint8_t in[DGN_IMAGE_BYTES_4K], dec[DGN_INFO_BYTES_4K];
  const dgn_code_t *code = code_of(slot);
  uint8_t thresholds[8];
  dgn_bf_result_t res;
  dgn_sched_unpack((uint32_t)sched, thresholds);
  array_in(image, in, dgn_image_bytes(code, s, m, p));
  dgn_bf_decode(code, s, m, p, in, thresholds, cap, dec, &res);
  array_out(out, dec, s + m);
  *converged = res.converged;
  *iterations = res.iterations;
  *corrected = res.corrected;
  *synd_weight = res.synd_weight;
}

int dgn_dpi_syndrome_weight(int slot, int s, int m, int p, const svOpenArrayHandle image) {
  static uint8_t in[DGN_IMAGE_BYTES_4K];
  const dgn_code_t *code = code_of(slot);
  array_in(image, in, dgn_image_bytes(code, s, m, p));
  return dgn_syndrome_weight(code, s, m, p, in);
}

/* CHANNEL MODEL */
void dgn_dpi_channel_seed(int seed) {
  codes_init();
  dgn_rng_seed(&channel_rng, (uint64_t)(uint32_t)seed);
}

/* Hard errors at a raw BER given in errors per 10^9 bits; returns the bits flipped */
int dgn_dpi_channel_hard(const svOpenArrayHandle image, int len, int ber_ppb) {
  static uint8_t buf[DGN_IMAGE_BYTES_4K];
  int flipped;
  codes_init();
  if (len > DGN_IMAGE_BYTES_4K) len = DGN_IMAGE_BYTES_4K;
  array_in(image, buf, len);
  flipped = dgn_channel_hard(buf, len, ber_ppb * 1e-9, &channel_rng);
  array_out(image, buf, len);
  return flipped;
}

/* Reads of a stored image at shifted thresholds. Noise and step are given in thousandths of
   the distance from a cell to the read threshold 0. The reads stay here until the next call. */
static uint8_t vt_reads[DGN_READS_MAX][DGN_IMAGE_BYTES_4K];

void dgn_dpi_channel_vt(const svOpenArrayHandle image, int len, int sigma_milli, int step_milli,
                        int reads) {
  static uint8_t page[DGN_IMAGE_BYTES_4K];
  uint8_t *out[DGN_READS_MAX];
  dgn_vt_t vt;
  codes_init();
  if (len > DGN_IMAGE_BYTES_4K) len = DGN_IMAGE_BYTES_4K;
  if (reads < 1) reads = 1;
  if (reads > DGN_READS_MAX) reads = DGN_READS_MAX;
  vt.sigma = sigma_milli * 1e-3;
  vt.step = step_milli * 1e-3;
  vt.reads = reads;
  for (int k = 0; k < DGN_READS_MAX; k++) out[k] = vt_reads[k];
  array_in(image, page, len);
  dgn_vt_read(&vt, page, len, &channel_rng, out);
}

void dgn_dpi_channel_vt_image(int read, const svOpenArrayHandle image, int len) {
  if (len > DGN_IMAGE_BYTES_4K) len = DGN_IMAGE_BYTES_4K;
  array_out(image, vt_reads[read % DGN_READS_MAX], len);
}

/* Reads of a stored image by a channel whose levels drifted: cells storing 0 at +1 + d0 and
   cells storing 1 at -1 + d1, read at thresholds t0 + k * step for k = 0 to reads - 1. Values
   are in thousandths, and the reads stay here for dgn_dpi_channel_vt_image. */
void dgn_dpi_channel_levels(const svOpenArrayHandle image, int len, int sigma_milli, int d0_milli,
                            int d1_milli, int t0_milli, int step_milli, int reads) {
  static uint8_t page[DGN_IMAGE_BYTES_4K];
  uint8_t *out[DGN_READS_MAX];
  double threshold[DGN_READS_MAX];
  dgn_levels_t lv;
  codes_init();
  if (len > DGN_IMAGE_BYTES_4K) len = DGN_IMAGE_BYTES_4K;
  if (reads < 1) reads = 1;
  if (reads > DGN_READS_MAX) reads = DGN_READS_MAX;
  lv.sigma = sigma_milli * 1e-3;
  lv.d0 = d0_milli * 1e-3;
  lv.d1 = d1_milli * 1e-3;
  for (int k = 0; k < DGN_READS_MAX; k++) {
    out[k] = vt_reads[k];
    threshold[k] = (t0_milli + k * step_milli) * 1e-3;
  }
  array_in(image, page, len);
  dgn_levels_read(&lv, threshold, reads, page, len, &channel_rng, out);
}

/* Best threshold of a drifted channel, in thousandths */
int dgn_dpi_levels_best(int sigma_milli, int d0_milli, int d1_milli) {
  dgn_levels_t lv;
  lv.sigma = sigma_milli * 1e-3;
  lv.d0 = d0_milli * 1e-3;
  lv.d1 = d1_milli * 1e-3;
  return (int)lround(1e3 * dgn_levels_best(&lv));
}

/* Nearest channel code of a value in APP units, with the sign toward a stored 1 in bit 3 */
static unsigned llr_code(double app) {
  static const int mag[DGN_MS_LLR_ENTRIES] = {1, 3, 5, 8, 10, 13, 18, 27};
  unsigned best = 0;
  for (unsigned j = 1; j < DGN_MS_LLR_ENTRIES; j++)
    if (fabs(fabs(app) - mag[j]) < fabs(fabs(app) - mag[best])) best = j;
  return (app < 0 ? 8u : 0u) | best;
}

/* Descriptor LLR table of a noise level: entries 0 to reads by region, 6 and 7 for one read.
   The LLRs are scaled so that a single read lands at hard_app units, because a channel value
   above the largest message would outvote every check. */
int dgn_dpi_channel_llr(int sigma_milli, int step_milli, int reads, int hard_app) {
  double llr[DGN_REGIONS_MAX], scale;
  uint32_t table = 0;
  dgn_vt_t vt;
  vt.sigma = sigma_milli * 1e-3;
  vt.step = step_milli * 1e-3;
  vt.reads = 1;
  dgn_vt_region_llr(&vt, llr);
  scale = hard_app / fabs(llr[0]);
  table |= llr_code(scale * llr[0]) << 24 | llr_code(scale * llr[1]) << 28;
  vt.reads = reads < 1 ? 1 : reads > DGN_READS_MAX ? DGN_READS_MAX : reads;
  dgn_vt_region_llr(&vt, llr);
  for (int r = 0; r <= vt.reads && r < 6; r++) table |= llr_code(scale * llr[r]) << (4 * r);
  return (int)table;
}

int dgn_dpi_random(void) {
  codes_init();
  return (int)(uint32_t)dgn_rng_next(&channel_rng);
}

/* TRANSACTION-LEVEL MODEL */
void dgn_dpi_tlm_reset(void) { dgn_tlm_reset(); }
void dgn_dpi_tlm_slot_enable(int slot, int enabled) { dgn_tlm_slot_enable(slot, enabled); }
void dgn_dpi_tlm_set_bf_cap(int cap) { dgn_tlm_set_bf_cap(cap); }
void dgn_dpi_tlm_set_ms_cap(int cap) { dgn_tlm_set_ms_cap(cap); }
void dgn_dpi_tlm_set_ms_offset(int offset) { dgn_tlm_set_ms_offset(offset); }
void dgn_dpi_tlm_set_sched(int n, int value) { dgn_tlm_set_sched(n, (uint32_t)value); }
void dgn_dpi_tlm_set_pp(int wmax, int cap) { dgn_tlm_set_pp(wmax, cap); }
void dgn_dpi_tlm_set_cq(long long base, int entries) { dgn_tlm_set_cq((uint64_t)base, entries); }

void dgn_dpi_tlm_mem_write(long long addr, const svOpenArrayHandle buf, int len) {
  uint8_t *tmp = (uint8_t *)malloc((size_t)(len > 0 ? len : 1));
  array_in(buf, tmp, len);
  dgn_tlm_mem_write((uint64_t)addr, tmp, len);
  free(tmp);
}

void dgn_dpi_tlm_error_range(long long lo, long long hi, int write) {
  dgn_tlm_error_range((uint64_t)lo, (uint64_t)hi, write);
}

void dgn_dpi_tlm_error_range_reread(long long lo, long long hi) {
  dgn_tlm_error_range_reread((uint64_t)lo, (uint64_t)hi);
}

void dgn_dpi_tlm_error_range_count(long long lo, long long hi) {
  dgn_tlm_error_range_count((uint64_t)lo, (uint64_t)hi);
}

void dgn_dpi_tlm_error_clear(void) { dgn_tlm_error_clear(); }
int dgn_dpi_tlm_submit(long long addr, int index) { return dgn_tlm_submit((uint64_t)addr, index); }
void dgn_dpi_tlm_abort(int cid, int must) { dgn_tlm_abort(cid, must); }

int dgn_dpi_tlm_predict(long long addr, int *stage, int *iterations) {
  return dgn_tlm_predict((uint64_t)addr, stage, iterations);
}

int dgn_dpi_tlm_predict_pp(long long addr, int *stage, int *iterations, int *pp, int *pp_weight,
                           int *syndrome) {
  return dgn_tlm_predict_pp((uint64_t)addr, stage, iterations, pp, pp_weight, syndrome);
}

int dgn_dpi_tlm_job_read_count(int cid) { return dgn_tlm_job_read_count(cid); }

int dgn_dpi_tlm_job_reads(int cid, int k, long long *addr, int *len) {
  uint64_t a = 0;
  int found = dgn_tlm_job_reads(cid, k, &a, len);
  *addr = (long long)a;
  return found;
}
void dgn_dpi_tlm_drop_unfinished(void) { dgn_tlm_drop_unfinished(); }
int dgn_dpi_tlm_write_allowed(long long addr) { return dgn_tlm_write_allowed((uint64_t)addr); }

int dgn_dpi_tlm_job_dst(int cid, long long *addr, int *len) {
  uint64_t a = 0;
  int found = dgn_tlm_job_dst(cid, &a, len);
  *addr = (long long)a;
  if (!found) *len = 0;
  return found;
}

int dgn_dpi_tlm_cpl_dst(const svOpenArrayHandle cqe, long long *addr, int *len) {
  uint8_t entry[16];
  uint64_t a = 0;
  int found;
  array_in(cqe, entry, 16);
  found = dgn_tlm_cpl_dst(entry, &a, len);
  *addr = (long long)a;
  if (!found) *len = 0;
  return found;
}

int dgn_dpi_tlm_job_src(int cid, long long *addr, int *len) {
  uint64_t a = 0;
  int found = dgn_tlm_job_src(cid, &a, len);
  *addr = (long long)a;
  if (!found) *len = 0;
  return found;
}

int dgn_dpi_tlm_complete(const svOpenArrayHandle cqe, const svOpenArrayHandle dst, int dst_len,
                         int sq_tail, int sq_entries) {
  static uint8_t entry[16], bytes[DGN_IMAGE_BYTES_4K];
  if (dst_len > DGN_IMAGE_BYTES_4K) dst_len = DGN_IMAGE_BYTES_4K;
  array_in(cqe, entry, 16);
  array_in(dst, bytes, dst_len);
  return dgn_tlm_complete(entry, bytes, dst_len, sq_tail, sq_entries);
}

int dgn_dpi_tlm_outstanding(void) { return dgn_tlm_outstanding(); }
void dgn_dpi_tlm_stats_clear(void) { dgn_tlm_stats_clear(); }

void dgn_dpi_tlm_stat_bounds(int which, int *lo, int *hi) {
  uint32_t a, b;
  dgn_tlm_stats_bounds(which, &a, &b);
  *lo = (int)a;
  *hi = (int)b;
}
int dgn_dpi_tlm_expected_status(int cid) { return dgn_tlm_expected_status(cid); }

int dgn_dpi_tlm_expected_record(int cid, const svOpenArrayHandle record) {
  uint8_t bytes[DGN_EST_RECORD_BYTES];
  if (!dgn_tlm_expected_record(cid, bytes)) return 0;
  array_out(record, bytes, DGN_EST_RECORD_BYTES);
  return 1;
}
int dgn_dpi_tlm_checked(void) { return dgn_tlm_checked(); }

/* POST-PROCESSOR CASES */
/* The case last loaded: its line, data, images, the model's decoded bytes and its parameters
   and result in the order of pp_cases.h */
static char pp_line[1024];
static uint8_t pp_info[DGN_INFO_BYTES_4K];
static uint8_t pp_images[DGN_READS_MAX * DGN_IMAGE_BYTES_4K];
static uint8_t pp_out[DGN_INFO_BYTES_4K];
static int pp_params[DGN_PP_PARAMS];
static int pp_list_count, pp_list_row[DGN_MS_PP_LIST_MAX], pp_list_bit[DGN_MS_PP_LIST_MAX];

/* The rebuild's decode is the model's last, so its suspect list is taken at once */
static void pp_list_take(void) {
  pp_list_count = dgn_ms_last_list(pp_list_row, pp_list_bit, DGN_MS_PP_LIST_MAX);
}

/* Line of the named case in file; 1 when found */
static int pp_case_find(const char *file, const char *name, char *line, int size) {
  FILE *f = fopen(file, "r");
  int found = 0;
  size_t n = strlen(name);
  if (!f) return 0;
  while (!found && fgets(line, size, f)) {
    const char *p = line;
    while (*p == ' ' || *p == '\t') p++;
    if (strncmp(p, name, n) == 0 && (p[n] == ' ' || p[n] == '\t')) found = 1;
  }
  if (found) line[strcspn(line, "\r\n")] = '\0';
  fclose(f);
  return found;
}

static void pp_params_out(const svOpenArrayHandle params) {
  int n = svSize(params, 1), low = svLow(params, 1);
  for (int k = 0; k < n && k < DGN_PP_PARAMS; k++) *(int *)svGetArrElemPtr1(params, low + k) = pp_params[k];
}

/* Loads a case: 0 when its frame gives the result its line states, 1 when it gives another,
   -1 for a malformed line and -2 when the file has no such case */
int dgn_dpi_pp_case(const char *file, const char *name, const svOpenArrayHandle params) {
  int rc;
  if (!pp_case_find(file, name, pp_line, (int)sizeof(pp_line))) return -2;
  memset(pp_out, 0, sizeof(pp_out));
  rc = dgn_pp_case_build(pp_line, pp_info, pp_images, pp_out, pp_params);
  pp_list_take();
  pp_params_out(params);
  return rc;
}

/* Another frame of the named case with some fields replaced ("key=value ..."): seeds from
   the case's own are tried until the model gives the wanted outcome (pp_cases.h codes).
   Returns the seed found, or 0 after tries seeds or when the case is missing. */
static int expected_field(const char *word) {
  return strncmp(word, "w=", 2) == 0 || strncmp(word, "pp=", 3) == 0 ||
         strncmp(word, "outcome=", 8) == 0 || strncmp(word, "iterations=", 11) == 0;
}

long long dgn_dpi_pp_case_search(const char *file, const char *name, const char *fields,
                                 int want, int tries, const svOpenArrayHandle params) {
  uint8_t *images[DGN_READS_MAX];
  char line[1024], base[1024], merged[1400] = "";
  dgn_pp_case_t pc;
  dgn_code_t code;
  dgn_ms_result_t res;
  const char *p;

  if (!pp_case_find(file, name, line, (int)sizeof(line))) return 0;
  if (dgn_pp_case_parse(line, &pc) != 1) return 0;

  /* the case's line less its expected fields, then the fields given, which win */
  dgn_pp_case_format(&pc, base, (int)sizeof(base));
  strncat(base, " ", sizeof(base) - strlen(base) - 1);
  strncat(base, fields, sizeof(base) - strlen(base) - 1);
  for (p = base; *p;) {
    char word[128];
    int n = 0;
    while (*p == ' ') p++;
    while (*p && *p != ' ' && n < (int)sizeof(word) - 1) word[n++] = *p++;
    word[n] = '\0';
    if (n == 0 || expected_field(word)) continue;
    strncat(merged, word, sizeof(merged) - strlen(merged) - 2);
    strcat(merged, " ");
  }
  if (dgn_pp_case_parse(merged, &pc) != 1) return 0;

  for (int k = 0; k < DGN_READS_MAX; k++)
    images[k] = pp_images + (size_t)k * DGN_IMAGE_BYTES_4K;
  for (int t = 0; t < tries; t++) {
    uint64_t seed = pc.seed;
    pc.seed = seed + 0x9E3779B97F4A7C15ull * (uint64_t)(t + 1);
    memset(pp_out, 0, sizeof(pp_out));
    if (dgn_pp_case_run(&pc, &code, pp_info, images, pp_out, &res) == want) {
      pc.w = res.pp ? res.pp_weight : res.converged ? 0 : res.synd_weight;
      pc.pp = res.pp;
      pc.outcome = want;
      pc.iterations = res.iterations;
      dgn_pp_case_format(&pc, pp_line, (int)sizeof(pp_line));
      memset(pp_out, 0, sizeof(pp_out));
      if (dgn_pp_case_build(pp_line, pp_info, pp_images, pp_out, pp_params) != 0) return 0;
      pp_list_take();
      pp_params_out(params);
      return (long long)pc.seed;
    }
    pc.seed = seed;
  }
  return 0;
}

/* Line, data, image k and decoded bytes of the case last loaded */
const char *dgn_dpi_pp_case_line(void) { return pp_line; }

void dgn_dpi_pp_case_info(const svOpenArrayHandle info) {
  array_out(info, pp_info, pp_params[DGN_PP_S] + pp_params[DGN_PP_M]);
}

void dgn_dpi_pp_case_image(int k, const svOpenArrayHandle image) {
  array_out(image, pp_images + (size_t)(k % DGN_READS_MAX) * DGN_IMAGE_BYTES_4K,
            pp_params[DGN_PP_LEN]);
}

void dgn_dpi_pp_case_out(const svOpenArrayHandle out) {
  array_out(out, pp_out, pp_params[DGN_PP_S] + pp_params[DGN_PP_M]);
}

/* Suspect list of the case last loaded, as dgn_ms_last_list gives it */
int dgn_dpi_pp_case_list(const svOpenArrayHandle rows, const svOpenArrayHandle bits) {
  int n = svSize(rows, 1), low = svLow(rows, 1), bit_low = svLow(bits, 1);
  for (int k = 0; k < pp_list_count && k < n && k < svSize(bits, 1); k++) {
    *(int *)svGetArrElemPtr1(rows, low + k) = pp_list_row[k];
    *(int *)svGetArrElemPtr1(bits, bit_low + k) = pp_list_bit[k];
  }
  return pp_list_count;
}

/* Information bits that the stage of the case last loaded decides wrong, or -1 */
int dgn_dpi_pp_case_wrong_bits(void) {
  dgn_pp_case_t pc;
  if (dgn_pp_case_parse(pp_line, &pc) != 1) return -1;
  return dgn_pp_case_wrong_bits(&pc);
}
/* Posteriors of that stage that the minima without their limit would have clipped, or -1 */
int dgn_dpi_pp_case_limit_kept(void) {
  dgn_pp_case_t pc;
  if (dgn_pp_case_parse(pp_line, &pc) != 1 || dgn_pp_case_wrong_bits(&pc) < 0) return -1;
  return (int)dgn_ms_last_limit_kept();
}

int dgn_dpi_tlm_errors(void) { return dgn_tlm_errors(); }

#ifdef __cplusplus
}
#endif
