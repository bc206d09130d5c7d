#define _POSIX_C_SOURCE 200809L

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/mman.h>
#include <time.h>

#include "dgn_bp.h"
#include "dgn_channel.h"
#include "dgn_model.h"
#include "dgn_ms_model.h"
#include "pp_cases.h"
#include "workers.h"

#define MB 16 /* rate 0.890 */
#define SECTOR 4096
#define META 64
#define READS 5
#define STAGE_CAP DGN_MS_CAP_RESET
#define OFFSET DGN_MS_OFFSET_RESET
#define PP_CAP 30                       /* PP_CTRL.CAP reset */
#define PP_WMAX DGN_MS_PP_WMAX_MAX      /* PP_CTRL.WMAX resets to 0, which is off */
#define BER 0.001
#define COLLECT_BER 0.004
#define SIGMA 0.48
#define WORKERS_MAX 8
#define BITS_MAX 256                    /* largest error set kept from a failure */
#define CANDIDATES_MAX 1024
#define PATTERNS 8
#define COLLECT_SEED 0xF1000000ull
#define CHAIN_SEED 0xF2000000ull
#define FAILURE_SEED 0xF3000000ull

/* Frames of each phase, overridden by PP_FLOOR_FRAMES="hard soft chain sets stall" */
static long collect_hard = 6000, collect_soft = 3000, chain_frames = 4000, failure_frames = 8000,
            stall_frames = 4000;

static int workers = 2;
static const char *candidate; /* saturation rule of the study, NULL for the specified one */
static dgn_code_t code;
static int len, info_bits;

/* Erasure rule and control with the reset values */
static const dgn_ms_pp_t rule = {PP_WMAX, PP_CAP, DGN_MS_PP_ERASE, DGN_MS_PP_ERASE_MAG, 0};
static const dgn_ms_pp_t control = {PP_WMAX, PP_CAP, DGN_MS_PP_CONTINUE, 0, 0};


/* The specified decoder, or the candidate of PP_FLOOR_RULE */
static void floor_params(dgn_ms_params_t *par) {
  if (candidate == NULL)
    dgn_ms_params_spec(par);
  else if (dgn_ms_params_candidate(par, candidate) != 0) {
    fprintf(stderr, "PP_FLOOR_RULE: unknown rule %s\n", candidate);
    exit(2);
  }
}

/* CHANNEL */
typedef struct {
  int stage;
  uint32_t llr;
} input_t;

static input_t inputs[2], collect_hard_input;

/* Soft entries of the five-read table, hard entries at the LLR of one read at the raw BER */
static input_t hard_input(double ber) {
  dgn_ms_params_t par;
  dgn_vt_t vt;
  double llr = log((1.0 - ber) / ber);
  input_t in = {DGN_MS_STAGE_HARD, 0};

  dgn_ms_params_spec(&par);
  dgn_vt_init(&vt, SIGMA, READS);
  in.llr = (dgn_vt_llr_table(&vt, 1.0, par.llr_mag) & 0x00FFFFFFu) |
           dgn_llr_code(llr, par.llr_mag) << 24 | dgn_llr_code(-llr, par.llr_mag) << 28;
  return in;
}

static void inputs_init(void) {
  dgn_ms_params_t par;
  dgn_vt_t vt;

  dgn_ms_params_spec(&par);
  dgn_vt_init(&vt, SIGMA, READS);
  inputs[0] = hard_input(BER);
  collect_hard_input = hard_input(COLLECT_BER);
  inputs[1].stage = DGN_MS_STAGE_SOFT;
  inputs[1].llr = dgn_vt_llr_table(&vt, 1.0, par.llr_mag);
}

/* PATTERNS */
/* Bits are stored-image indices, 256 x column + lane, because the geometry fills every
   column: information columns 0 to 129, then p0 to p15. */
typedef struct {
  int weight, syndrome, rows;
  int alone; /* final weight of the plain stage on the set alone */
  int bit[BITS_MAX];
} pattern_t;

static void flip(uint8_t *image, int bit) { image[bit / 8] ^= (uint8_t)(1u << (bit % 8)); }

static int get(const uint8_t *image, int bit) { return (image[bit / 8] >> (bit % 8)) & 1; }

/* Block column c's circulants as rows and shifts; check i of row r reads lane (i + s) */
static int circulants(int c, int *rows, int *shifts) {
  int mb = code.mb;
  if (c < DGN_KB_4K) {
    for (int g = 0; g < DGN_GROUPS; g++) {
      rows[g] = 4 * code.row_idx[c][g] + g;
      shifts[g] = code.shift[c][g];
    }
    return DGN_GROUPS;
  }
  if (c == DGN_KB_4K) {
    rows[0] = 0, shifts[0] = code.x;
    rows[1] = code.m, shifts[1] = 0;
    rows[2] = mb - 1, shifts[2] = code.x;
    return 3;
  }
  rows[0] = c - DGN_KB_4K - 1, shifts[0] = 0;
  rows[1] = c - DGN_KB_4K, shifts[1] = 0;
  return 2;
}

/* Syndrome of a pattern, by row. Returns its weight, and the rows holding any unsatisfied
   check in *rows. */
static int pattern_syndrome(const pattern_t *pt, int *rows) {
  uint8_t check[DGN_MB_MAX][DGN_Z];
  int weight = 0;

  memset(check, 0, sizeof(check));
  for (int n = 0; n < pt->weight; n++) {
    int c = pt->bit[n] / DGN_Z, lane = pt->bit[n] % DGN_Z, r[4], s[4];
    int k = circulants(c, r, s);
    for (int e = 0; e < k; e++) check[r[e]][(lane - s[e] + DGN_Z) % DGN_Z] ^= 1;
  }
  *rows = 0;
  for (int r = 0; r < code.mb; r++) {
    int any = 0;
    for (int i = 0; i < DGN_Z; i++) any |= check[r][i], weight += check[r][i];
    *rows += any;
  }
  return weight;
}

/* Weight of the pattern on a codeword by the encoder's own syndrome, which must agree */
static int encoder_syndrome(const pattern_t *pt) {
  static uint8_t info[DGN_INFO_BYTES_4K], image[DGN_IMAGE_BYTES_4K];
  dgn_rng_t rng;
  dgn_rng_seed(&rng, 1);
  for (int b = 0; b < SECTOR + META; b++) info[b] = (uint8_t)dgn_rng_next(&rng);
  dgn_encode(&code, SECTOR, META, 0, info, image);
  for (int n = 0; n < pt->weight; n++) flip(image, pt->bit[n]);
  return dgn_syndrome_weight(&code, SECTOR, META, 0, image);
}

static int compare_int(const void *a, const void *b) { return *(const int *)a - *(const int *)b; }

/* Every lane moves by t: an automorphism of the code, as every column is filled */
static void pattern_shift(const pattern_t *from, int t, pattern_t *to) {
  *to = *from;
  for (int n = 0; n < from->weight; n++) {
    int c = from->bit[n] / DGN_Z, lane = from->bit[n] % DGN_Z;
    to->bit[n] = DGN_Z * c + (lane + t) % DGN_Z;
  }
  qsort(to->bit, (size_t)to->weight, sizeof(int), compare_int);
}

/* Parity chain at lane i: p0 lane i and p1 to p15 lane i - x */
static void chain_pattern(int lane, pattern_t *pt) {
  memset(pt, 0, sizeof(*pt));
  pt->bit[pt->weight++] = DGN_Z * DGN_KB_4K + lane;
  for (int k = 1; k < code.mb; k++)
    pt->bit[pt->weight++] = DGN_Z * (DGN_KB_4K + k) + (lane - code.x + DGN_Z) % DGN_Z;
}

/* FRAMES */
typedef struct {
  const input_t *in;
  uint64_t seed;
  const pattern_t *base; /* NULL: chain at a drawn lane, else this set at a drawn shift */
  double ber, sigma;
} frame_t;

/* Data, then the pattern's cells written inverted, then the channel reads them */
static void frame_build(const frame_t *fr, uint8_t *info, uint8_t *sent, uint8_t *const images[]) {
  static uint8_t stored[DGN_IMAGE_BYTES_4K];
  pattern_t pt;
  dgn_rng_t rng;

  dgn_rng_seed(&rng, fr->seed);
  for (int b = 0; b < SECTOR + META; b++) info[b] = (uint8_t)dgn_rng_next(&rng);
  dgn_encode(&code, SECTOR, META, 0, info, sent);
  memcpy(stored, sent, (size_t)len);
  if (fr->base == NULL) {
    chain_pattern((int)(dgn_rng_next(&rng) % DGN_Z), &pt);
    for (int n = 0; n < pt.weight; n++) flip(stored, pt.bit[n]);
  } else if (fr->base->weight > 0) {
    pattern_shift(fr->base, (int)(dgn_rng_next(&rng) % DGN_Z), &pt);
    for (int n = 0; n < pt.weight; n++) flip(stored, pt.bit[n]);
  }

  if (fr->in->stage == DGN_MS_STAGE_HARD) {
    memcpy(images[0], stored, (size_t)len);
    dgn_channel_hard(images[0], len, fr->ber, &rng);
  } else {
    dgn_vt_t vt;
    dgn_vt_init(&vt, fr->sigma, READS);
    dgn_vt_read(&vt, stored, len, &rng, images);
  }
}

static int nimg_of(const input_t *in) { return in->stage == DGN_MS_STAGE_HARD ? 1 : READS; }

/* RULE AND CONTROL */
enum { FRAMES, STAGE_FAIL, STAGE_WRONG, RAN, RULE_RESCUE, RULE_WRONG, CONTROL_RESCUE,
       CONTROL_WRONG, RULE_ONLY, CONTROL_ONLY, W_64, W_256, W_MORE, COUNTS };

/* Stage with the rule or the control: the outcome of its re-decode, or DGN_PP_NONE */
static int run(const dgn_ms_params_t *par, const dgn_ms_pp_t *pp, const input_t *in, int cap,
               uint8_t *const images[], const uint8_t *info, uint8_t *out, dgn_ms_result_t *res) {
  dgn_ms_decode_pp_params(par, pp, &code, SECTOR, META, 0, in->stage, nimg_of(in),
                          (const uint8_t *const *)images, in->llr, cap, OFFSET, out, NULL, res);
  if (!res->pp) return DGN_PP_NONE;
  if (!res->converged) return DGN_PP_FAIL;
  return memcmp(out, info, SECTOR + META) == 0 ? DGN_PP_RESCUE : DGN_PP_WRONG;
}

/* The control on a frame that the rule post-processed, then the counts of both */
static void judge(const dgn_ms_params_t *par, const input_t *in, int cap, uint8_t *const images[],
                  const uint8_t *info, int by_rule, long frame, long *t) {
  static uint8_t out[DGN_INFO_BYTES_4K];
  dgn_ms_result_t res;
  int by_control = run(par, &control, in, cap, images, info, out, &res);

  if (by_control == DGN_PP_NONE) {
    fprintf(stderr, "frame %ld: the control saw another stage\n", frame);
    exit(1);
  }
  t[RAN]++;
  t[RULE_RESCUE] += by_rule == DGN_PP_RESCUE;
  t[RULE_WRONG] += by_rule == DGN_PP_WRONG;
  t[CONTROL_RESCUE] += by_control == DGN_PP_RESCUE;
  t[CONTROL_WRONG] += by_control == DGN_PP_WRONG;
  t[RULE_ONLY] += by_rule == DGN_PP_RESCUE && by_control != DGN_PP_RESCUE;
  t[CONTROL_ONLY] += by_control == DGN_PP_RESCUE && by_rule != DGN_PP_RESCUE;
}

/* COLLECTION OF FAILURES */
typedef struct {
  long frames, failures, judged[COUNTS];
  int count;
  pattern_t set[CANDIDATES_MAX];
} pool_t;

static pool_t *pools;

typedef struct {
  const input_t *in;
  double ber, sigma;
  long first, count;
} collect_t;

static void collect_worker(int id, void *arg) {
  const collect_t *cl = arg;
  static uint8_t info[DGN_INFO_BYTES_4K], sent[DGN_IMAGE_BYTES_4K], out[DGN_INFO_BYTES_4K];
  static uint8_t hard[DGN_IMAGE_BYTES_4K], store[READS][DGN_IMAGE_BYTES_4K];
  uint8_t *images[READS];
  pool_t *pool = &pools[id];
  dgn_ms_params_t par;

  floor_params(&par);
  for (int k = 0; k < READS; k++) images[k] = store[k];
  for (long f = cl->first + id; f < cl->first + cl->count; f += workers) {
    frame_t fr = {cl->in, COLLECT_SEED + (uint64_t)f, NULL, cl->ber, cl->sigma};
    static const pattern_t none;
    dgn_ms_result_t res;
    pattern_t *pt;

    fr.base = &none;
    frame_build(&fr, info, sent, images);
    dgn_ms_decode_params(&par, &code, SECTOR, META, 0, cl->in->stage, nimg_of(cl->in),
                         (const uint8_t *const *)images, cl->in->llr, STAGE_CAP, OFFSET, out,
                         hard, &res);
    pool->frames++;
    if (res.converged) continue;
    pool->failures++;
    if (res.synd_weight <= PP_WMAX) {
      static uint8_t decoded[DGN_INFO_BYTES_4K];
      dgn_ms_result_t again;
      int by_rule = run(&par, &rule, cl->in, STAGE_CAP, images, info, decoded, &again);
      judge(&par, cl->in, STAGE_CAP, images, info, by_rule, f, pool->judged);
    }
    if (pool->count == CANDIDATES_MAX) continue;
    pt = &pool->set[pool->count];
    memset(pt, 0, sizeof(*pt));
    for (int b = 0; b < 8 * len && pt->weight <= BITS_MAX; b++)
      if (get(hard, b) != get(sent, b)) {
        if (pt->weight < BITS_MAX) pt->bit[pt->weight] = b;
        pt->weight++;
      }
    if (pt->weight > BITS_MAX) continue;
    pt->syndrome = res.synd_weight;
    pool->count++;
  }
}

/* Smallest lane rotation of a set, to tell sets apart up to the automorphism */
static void canonical(const pattern_t *pt, pattern_t *best) {
  *best = *pt;
  for (int t = 1; t < DGN_Z; t++) {
    pattern_t shifted;
    pattern_shift(pt, t, &shifted);
    if (memcmp(shifted.bit, best->bit, sizeof(int) * (size_t)pt->weight) < 0) *best = shifted;
  }
}

static int compare_size(const void *a, const void *b) {
  const pattern_t *x = a, *y = b;
  if (x->weight != y->weight) return x->weight - y->weight;
  return x->syndrome - y->syndrome;
}

static pattern_t chosen[PATTERNS];
static int chosen_count, stall_cap[2];

/* Codeword of the frames of a pattern alone, every read equal to the stored image */
static void alone_image(const pattern_t *pt, uint8_t *sent, uint8_t *image) {
  static uint8_t info[DGN_INFO_BYTES_4K];
  dgn_rng_t rng;

  dgn_rng_seed(&rng, 2);
  for (int b = 0; b < SECTOR + META; b++) info[b] = (uint8_t)dgn_rng_next(&rng);
  dgn_encode(&code, SECTOR, META, 0, info, sent);
  memcpy(image, sent, (size_t)len);
  for (int n = 0; n < pt->weight; n++) flip(image, pt->bit[n]);
}

/* Final weight of a stage at cap on the pattern alone, and its wrong information bits */
static int weight_alone_params(const dgn_ms_params_t *par, const pattern_t *pt, const input_t *in,
                               int cap, int *wrong_info) {
  static uint8_t sent[DGN_IMAGE_BYTES_4K], image[DGN_IMAGE_BYTES_4K], out[DGN_INFO_BYTES_4K];
  static uint8_t hard[DGN_IMAGE_BYTES_4K];
  const uint8_t *images[READS] = {image, image, image, image, image};
  dgn_ms_result_t res;

  alone_image(pt, sent, image);
  dgn_ms_decode_params(par, &code, SECTOR, META, 0, in->stage, nimg_of(in), images, in->llr,
                       cap, OFFSET, out, hard, &res);
  if (wrong_info) {
    *wrong_info = 0;
    for (int b = 0; b < info_bits; b++) *wrong_info += get(hard, b) != get(sent, b);
  }
  return res.converged ? 0 : res.synd_weight;
}

static int weight_alone(const pattern_t *pt, const input_t *in, int cap) {
  dgn_ms_params_t par;
  floor_params(&par);
  return weight_alone_params(&par, pt, in, cap, NULL);
}

/* Floating-point BP on the pattern alone at the LLR of one read at BER: final weight */
static int bp_alone(const pattern_t *pt, int cap) {
  static uint8_t sent[DGN_IMAGE_BYTES_4K], image[DGN_IMAGE_BYTES_4K], hard[DGN_IMAGE_BYTES_4K];
  static double llr[8 * DGN_IMAGE_BYTES_4K];
  double magnitude = log((1.0 - BER) / BER);
  int iterations;

  alone_image(pt, sent, image);
  for (int b = 0; b < 8 * len; b++) llr[b] = get(image, b) ? -magnitude : magnitude;
  if (dgn_bp_decode_llr(&code, SECTOR, META, 0, llr, cap, hard, &iterations)) return 0;
  return dgn_syndrome_weight(&code, SECTOR, META, 0, hard);
}

static void collect(void) {
  static pattern_t all[WORKERS_MAX * CANDIDATES_MAX * 2];
  struct timespec start;
  collect_t runs[2] = {{&collect_hard_input, COLLECT_BER, 0, 0, collect_hard}, {&inputs[1], 0, SIGMA, 0, collect_soft}};
  int total = 0;

  clock_gettime(CLOCK_MONOTONIC, &start);
  printf("Failures of the plain stage at cap %d, seeds 0x%llX + frame:\n", STAGE_CAP,
         (unsigned long long)COLLECT_SEED);
  for (int k = 0; k < 2; k++) {
    long frames = 0, failures = 0, judged[COUNTS] = {0};
    int kept = 0;
    runs[k].first = k ? collect_hard : 0;
    pools = shared_zeroed(sizeof(pool_t) * WORKERS_MAX);
    fork_workers(workers, collect_worker, &runs[k]);
    for (int id = 0; id < workers; id++) {
      frames += pools[id].frames;
      failures += pools[id].failures;
      for (int n = 0; n < pools[id].count; n++) all[total++] = pools[id].set[n], kept++;
      for (int c = 0; c < COUNTS; c++) judged[c] += pools[id].judged[c];
    }
    if (k == 0)
      printf("  hard, raw BER %.3g, LLR word 0x%08X: %ld frames, %ld failures, %d leave at most %d wrong bits\n",
             COLLECT_BER, collect_hard_input.llr, frames, failures, kept, BITS_MAX);
    else
      printf("  soft, sigma %.2f, LLR word 0x%08X: %ld frames, %ld failures, %d leave at most %d wrong bits\n",
             SIGMA, inputs[1].llr, frames, failures, kept, BITS_MAX);
    printf("    %ld failures with 0 < w <= %d: the rule rescued %ld with %ld wrong codewords, the "
           "control %ld with %ld (%ld by the rule alone, %ld by the control alone)\n",
           judged[RAN], PP_WMAX, judged[RULE_RESCUE], judged[RULE_WRONG], judged[CONTROL_RESCUE],
           judged[CONTROL_WRONG], judged[RULE_ONLY], judged[CONTROL_ONLY]);
    munmap(pools, sizeof(pool_t) * WORKERS_MAX);
  }

  qsort(all, (size_t)total, sizeof(pattern_t), compare_size);
  for (int n = 0; n < total && chosen_count < PATTERNS; n++) {
    pattern_t form, other;
    int seen = 0;
    if (all[n].weight == 0) continue;
    canonical(&all[n], &form);
    for (int k = 0; k < chosen_count && !seen; k++) {
      if (chosen[k].weight != form.weight) continue;
      canonical(&chosen[k], &other);
      seen = memcmp(form.bit, other.bit, sizeof(int) * (size_t)form.weight) == 0;
    }
    if (!seen) chosen[chosen_count++] = all[n];
  }
  printf("  %d smallest error sets, in %.0f s:\n", chosen_count, seconds_since(&start));
  for (int k = 0; k < chosen_count; k++) {
    pattern_t *pt = &chosen[k];
    int bits_info = 0, bits_parity;
    pt->syndrome = pattern_syndrome(pt, &pt->rows);
    if (pt->syndrome != encoder_syndrome(pt)) {
      printf("syndrome of set %d disagrees with the encoder's\n", k);
      exit(1);
    }
    pt->alone = weight_alone(pt, &inputs[0], STAGE_CAP);
    for (int n = 0; n < pt->weight; n++) bits_info += pt->bit[n] < info_bits;
    bits_parity = pt->weight - bits_info;
    printf("  set %d: %d bits (%d information, %d parity), %d unsatisfied checks in %d rows, "
           "final weight of the plain stage on the set alone %d\n",
           k, pt->weight, bits_info, bits_parity, pt->syndrome, pt->rows, pt->alone);
  }
}

/* MEASUREMENT */

typedef struct {
  long count[PATTERNS + 1][COUNTS]; /* by set, the chain in entry 0 */
} tally_t;

static tally_t *tallies;

typedef struct {
  const input_t *in;
  int chain, cap;
  uint64_t seed_base;
  long frames;
} measure_t;

static void measure_worker(int id, void *arg) {
  const measure_t *ms = arg;
  static uint8_t info[DGN_INFO_BYTES_4K], sent[DGN_IMAGE_BYTES_4K], out[DGN_INFO_BYTES_4K];
  static uint8_t store[READS][DGN_IMAGE_BYTES_4K];
  uint8_t *images[READS];
  dgn_ms_params_t par;

  floor_params(&par);
  for (int k = 0; k < READS; k++) images[k] = store[k];
  for (long f = id; f < ms->frames; f += workers) {
    int set = ms->chain ? 0 : (int)(f % chosen_count);
    long *t = tallies[id].count[ms->chain ? 0 : 1 + set];
    frame_t fr = {ms->in, ms->seed_base + (uint64_t)f, ms->chain ? NULL : &chosen[set], BER, SIGMA};
    dgn_ms_result_t res;
    int by_rule;

    frame_build(&fr, info, sent, images);
    by_rule = run(&par, &rule, ms->in, ms->cap, images, info, out, &res);
    t[FRAMES]++;
    if (by_rule == DGN_PP_NONE && res.converged) {
      t[STAGE_WRONG] += memcmp(out, info, SECTOR + META) != 0;
      continue;
    }
    t[STAGE_FAIL]++;
    if (by_rule == DGN_PP_NONE) {
      t[res.synd_weight <= 64 ? W_64 : res.synd_weight <= 256 ? W_256 : W_MORE]++;
      continue;
    }
    judge(&par, ms->in, ms->cap, images, info, by_rule, f, t);
  }
}

static void print_counts(const char *label, const long *c) {
  printf("  %-30s %6ld %6ld %5ld %5ld %5ld %5ld %5ld %6ld %5ld %6ld %5ld %5ld %5ld\n", label, c[FRAMES],
         c[STAGE_FAIL], c[W_64], c[W_256], c[W_MORE], c[STAGE_WRONG], c[RAN], c[RULE_RESCUE],
         c[RULE_WRONG], c[CONTROL_RESCUE], c[CONTROL_WRONG], c[RULE_ONLY], c[CONTROL_ONLY]);
}

static void measure(const input_t *in, int chain, int cap, long frames, uint64_t seed_base) {
  struct timespec start;
  measure_t ms = {in, chain, cap, seed_base, frames};
  long sum[PATTERNS + 1][COUNTS];
  char label[64];

  if (frames <= 0 || (!chain && chosen_count == 0)) return;
  clock_gettime(CLOCK_MONOTONIC, &start);
  tallies = shared_zeroed(sizeof(tally_t) * WORKERS_MAX);
  fork_workers(workers, measure_worker, &ms);
  memset(sum, 0, sizeof(sum));
  for (int id = 0; id < workers; id++)
    for (int s = 0; s <= PATTERNS; s++)
      for (int k = 0; k < COUNTS; k++) sum[s][k] += tallies[id].count[s][k];
  munmap(tallies, sizeof(tally_t) * WORKERS_MAX);

  printf("\n%s, %s, LLR word 0x%08X, MS cap %d, seeds 0x%llX + frame\n",
         chain ? "Parity chain at a drawn lane" : "Smallest failure sets in turn, at a drawn lane shift",
         in->stage == DGN_MS_STAGE_HARD ? "hard input at raw BER 0.001" : "five reads at sigma 0.48",
         in->llr, cap, (unsigned long long)seed_base);
  printf("  %-30s %6s %6s %5s %5s %5s %5s %5s %6s %5s %6s %5s %5s %5s\n", "", "frames", "stage",
         "w to", "w to", "w", "stage", "pp", "rule", "rule", "contr", "contr", "rule", "contr");
  printf("  %-30s %6s %6s %5s %5s %5s %5s %5s %6s %5s %6s %5s %5s %5s\n", "", "", "fail", "64",
         "256", ">256", "wrong", "ran", "resc", "wrong", "resc", "wrong", "only", "only");
  if (chain) {
    print_counts("chain", sum[0]);
  } else {
    long total[COUNTS] = {0};
    for (int s = 0; s < chosen_count; s++) {
      snprintf(label, sizeof(label), "set %d (%d bits, %d checks)", s, chosen[s].weight,
               chosen[s].syndrome);
      print_counts(label, sum[1 + s]);
      for (int k = 0; k < COUNTS; k++) total[k] += sum[1 + s][k];
    }
    print_counts("all sets", total);
  }
  printf("  run time %.0f s on %d workers\n", seconds_since(&start), workers);
  fflush(stdout);
}

/* CHAIN CHECK */
/* Every lane's chain must leave one unsatisfied check, in row m */
static int check_chain(void) {
  for (int lane = 0; lane < DGN_Z; lane++) {
    pattern_t pt;
    int rows;
    chain_pattern(lane, &pt);
    pt.syndrome = pattern_syndrome(&pt, &rows);
    if (pt.syndrome != encoder_syndrome(&pt) || rows != 1 || pt.syndrome != 1) {
      printf("chain at lane %d: %d unsatisfied checks in %d rows, %d by the encoder\n", lane,
             pt.syndrome, rows, encoder_syndrome(&pt));
      return 1;
    }
  }
  {
    pattern_t pt;
    chain_pattern(0, &pt);
    printf("Parity chain: %d bits (p0 lane i, p1 to p%d lane i - %d), 1 unsatisfied check in "
           "row %d at every lane\n",
           pt.weight, code.mb - 1, code.x, code.m);
    for (int k = 0; k < 2; k++) {
      dgn_ms_params_t par;
      int w = 0, wrong = 0;
      floor_params(&par);
      for (stall_cap[k] = 0; stall_cap[k] < STAGE_CAP; stall_cap[k]++) {
        w = weight_alone_params(&par, &pt, &inputs[k], stall_cap[k] + 1, &wrong);
        if (w == 0 || w > PP_WMAX) break;
      }
      printf("  %s input, chain alone: weight at most %d up to cap %d, %d at cap %d with %d of %d "
             "information bits wrong\n", k ? "soft" : "hard", PP_WMAX, stall_cap[k], w,
             stall_cap[k] + 1, wrong, info_bits);
      if (stall_cap[k] == 0) return 1;
    }
    printf("  chain alone at cap %d: floating-point BP at raw BER %.3g ends with weight %d",
           STAGE_CAP, BER, bp_alone(&pt, STAGE_CAP));
    /* the model holds APP values of up to 8 bits */
    for (int bits = 6; bits <= 8; bits++) {
      dgn_ms_params_t par;
      dgn_ms_params_init(&par, bits, DGN_MS_SCALE, 0);
      printf(", %d-bit APP min-sum %d", bits,
             weight_alone_params(&par, &pt, &inputs[0], STAGE_CAP, NULL));
    }
    printf("\n");
  }
  return 0;
}

/* SATURATION TRACE */
/* The chain alone at one lane, iteration by iteration, under each candidate rule */
static int trace_chain(int argc, char **argv) {
  static uint8_t sent[DGN_IMAGE_BYTES_4K], image[DGN_IMAGE_BYTES_4K], out[DGN_INFO_BYTES_4K];
  const uint8_t *images[READS] = {image, image, image, image, image};
  int lane = argc > 2 ? atoi(argv[2]) : 0, cap = argc > 3 ? atoi(argv[3]) : STAGE_CAP;
  const char *rules[] = {"clip", "wide", "hold", "limit15", "limit13", "limit11", "limit9"};
  pattern_t pt;

  chain_pattern(lane, &pt);
  alone_image(&pt, sent, image);
  for (int k = 0; k < 2; k++) {
    for (unsigned n = 0; n < sizeof(rules) / sizeof(rules[0]); n++) {
      dgn_ms_params_t par;
      dgn_ms_result_t res;
      if (argc > 4 && strcmp(argv[4], "all") != 0 && strcmp(argv[4], rules[n]) != 0) continue;
      dgn_ms_params_candidate(&par, rules[n]);
      printf("\nChain at lane %d alone, %s input, rule %s, cap %d\n", lane, k ? "soft" : "hard",
             rules[n], cap);
      dgn_ms_trace(stdout, sent);
      if (argc > 6) dgn_ms_trace_watch(atoi(argv[5]), atoi(argv[6]));
      dgn_ms_decode_params(&par, &code, SECTOR, META, 0, inputs[k].stage, nimg_of(&inputs[k]),
                           images, inputs[k].llr, cap, OFFSET, out, NULL, &res);
      dgn_ms_trace(NULL, NULL);
      printf("converged %d, iterations %d, weight %d\n", res.converged, res.iterations,
             res.synd_weight);
    }
  }
  return 0;
}

int main(int argc, char **argv) {
  struct timespec start;
  const char *env = getenv("PP_WORKERS");

  if (env && atoi(env) > 0 && atoi(env) <= WORKERS_MAX) workers = atoi(env);
  candidate = getenv("PP_FLOOR_RULE");
  if (candidate && *candidate == '\0') candidate = NULL;
  env = getenv("PP_FLOOR_FRAMES");
  if (env && sscanf(env, "%ld %ld %ld %ld %ld", &collect_hard, &collect_soft, &chain_frames,
                    &failure_frames, &stall_frames) != 5) {
    fprintf(stderr, "PP_FLOOR_FRAMES takes five counts: hard and soft collection, chain, sets, chain at the stall cap\n");
    return 2;
  }
  clock_gettime(CLOCK_MONOTONIC, &start);
  dgn_code_default(dgn_pp_slot(MB), &code);
  len = dgn_image_bytes(&code, SECTOR, META, 0);
  info_bits = 8 * (SECTOR + META);
  if (len * 8 != DGN_Z * (DGN_KB_4K + MB) || info_bits != DGN_Z * DGN_KB_4K) {
    printf("the geometry does not fill every column\n");
    return 1;
  }
  inputs_init();
  if (argc > 1 && strcmp(argv[1], "trace") == 0) return trace_chain(argc, argv);
  printf("Rate 0.890, %d + %d B, P = 0, MS cap %d, offset %d, PP_CTRL.WMAX %d, PP_CTRL.CAP %d, "
         "%d workers, saturation rule %s\n", SECTOR, META, STAGE_CAP, OFFSET, PP_WMAX, PP_CAP,
         workers, candidate ? candidate : "of the specification");
  if (check_chain()) return 1;
  collect();

  measure(&inputs[0], 1, STAGE_CAP, chain_frames, CHAIN_SEED);
  measure(&inputs[1], 1, STAGE_CAP, chain_frames, CHAIN_SEED + 0x100000);
  measure(&inputs[0], 0, STAGE_CAP, failure_frames, FAILURE_SEED);
  measure(&inputs[1], 0, STAGE_CAP, failure_frames, FAILURE_SEED + 0x100000);

  /* the chain again at the last cap at which it still stalls alone */
  for (int k = 0; k < 2; k++)
    measure(&inputs[k], 1, stall_cap[k], stall_frames, CHAIN_SEED + 0x200000 + 0x100000 * (uint64_t)k);
  printf("\nTotal run time %.0f s\n", seconds_since(&start));
  return 0;
}
