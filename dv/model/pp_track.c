#define _POSIX_C_SOURCE 200809L

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/mman.h>
#include <time.h>

#include "dgn_channel.h"
#include "dgn_model.h"
#include "dgn_ms_model.h"
#include "pp_cases.h"
#include "workers.h"

#define MB 16 /* rate 0.890 */
#define SECTOR 4096
#define META 64
#define READS 5
#define OFFSET DGN_MS_OFFSET_RESET
#define PP_WMAX 16
#define PP_CAP 30
#define WANTED 100
#define WORKERS_MAX 4
#define RECORDS_MAX 2048
#define CLASSES 5 /* w of 1-4, 5-8, 9-12, 13-16 and above 16 */
#define SEED_BASE 0x9A7C0000ull

/* README soft-stage entries (regions 0 to 5) at sigma 0.473, under the hard entries */
#define SOFT_ENTRIES 0x00B98013u

/* RULE VARIANTS */
typedef struct {
  const char *name;
  dgn_ms_pp_t pp;
} variant_t;

static const variant_t variants[] = {
    {"erase to +-3 with the channel sign (rule)", {PP_WMAX, PP_CAP, DGN_MS_PP_ERASE, DGN_MS_PP_ERASE_MAG, 0}},
    {"30 further iterations (control)", {PP_WMAX, PP_CAP, DGN_MS_PP_CONTINUE, 0, 0}},
    {"erase to +-1 with the channel sign", {PP_WMAX, PP_CAP, DGN_MS_PP_ERASE, 1, 0}},
    {"erase to +-2 with the channel sign", {PP_WMAX, PP_CAP, DGN_MS_PP_ERASE, 2, 0}},
    {"erase to 0", {PP_WMAX, PP_CAP, DGN_MS_PP_ERASE, 0, 0}},
    {"erase to +-5 with the channel sign", {PP_WMAX, PP_CAP, DGN_MS_PP_ERASE, 5, 0}},
    {"erase to +-8 with the channel sign", {PP_WMAX, PP_CAP, DGN_MS_PP_ERASE, 8, 0}},
    {"erase the 8 least reliable bits of a check", {PP_WMAX, PP_CAP, DGN_MS_PP_ERASE, 0, 8}},
    {"erase to 0, PP_CAP 63", {PP_WMAX, 63, DGN_MS_PP_ERASE, 0, 0}},
};
#define VARIANTS ((int)(sizeof(variants) / sizeof(variants[0])))

/* CHANNEL POINTS */
typedef struct {
  int stage;
  double ber, sigma;
  int cap;
} point_t;

/* Hard entries 6 and 7 at the channel LLR of a single read at 1 APP unit per LLR */
static uint32_t hard_llr(double ber) {
  dgn_ms_params_t par;
  double llr = log((1.0 - ber) / ber);
  dgn_ms_params_spec(&par);
  return SOFT_ENTRIES | dgn_llr_code(llr, par.llr_mag) << 24 | dgn_llr_code(-llr, par.llr_mag) << 28;
}

static void point_case(const point_t *pt, uint64_t seed, dgn_pp_case_t *pc) {
  memset(pc, 0, sizeof(*pc));
  strcpy(pc->name, "track");
  pc->mb = MB;
  pc->s = SECTOR;
  pc->m = META;
  pc->stage = pt->stage;
  pc->nimg = pt->stage == DGN_MS_STAGE_HARD ? 1 : READS;
  pc->ber = pt->ber;
  pc->sigma = pt->sigma;
  pc->seed = seed;
  pc->cap = pt->cap;
  pc->offset = OFFSET;
  if (pt->stage == DGN_MS_STAGE_HARD) {
    pc->llr = hard_llr(pt->ber);
  } else {
    dgn_ms_params_t par;
    dgn_vt_t vt;
    dgn_ms_params_spec(&par);
    dgn_vt_init(&vt, pt->sigma, READS);
    pc->llr = dgn_vt_llr_table(&vt, 1.0, par.llr_mag);
  }
}

/* Tracked points. At the reset cap of 30 a failure of weight 16 or less came once in
   2,000 frames at raw BER 0.004, too rare to collect, so the stage stops at 10. */
static const point_t tracked[] = {
    {DGN_MS_STAGE_HARD, 0.0035, 0, 10},
    {DGN_MS_STAGE_SOFT, 0, 0.48, 10},
};
#define ROUND_FRAMES 800
#define FRAMES_MAX 40000

static long frames_max = FRAMES_MAX;

static int weight_class(int w) { return w > 16 ? 4 : (w - 1) / 4; }

/* SHARED TALLIES */
typedef struct {
  long frames, failures, stage_wrong, by_class[CLASSES];
  int records;
  struct {
    long frame;
    int w, outcome[VARIANTS];
  } record[RECORDS_MAX];
} tally_t;

static tally_t *tallies;
static int workers = WORKERS_MAX;


/* TRACKING */
typedef struct {
  point_t point;
  long first, count;
} round_t;

static int variant_outcome(const variant_t *v, const dgn_pp_case_t *pc, const dgn_code_t *code,
                           uint8_t *const images[], const uint8_t *info, uint8_t *out) {
  static dgn_ms_params_t par;
  dgn_ms_result_t res;
  dgn_ms_params_spec(&par);
  dgn_ms_decode_pp_params(&par, &v->pp, code, pc->s, pc->m, pc->p, pc->stage, pc->nimg,
                          (const uint8_t *const *)images, pc->llr, pc->cap, pc->offset, out, NULL,
                          &res);
  if (!res.pp) return DGN_PP_NONE;
  if (!res.converged) return DGN_PP_FAIL;
  return memcmp(out, info, (size_t)(pc->s + pc->m)) == 0 ? DGN_PP_RESCUE : DGN_PP_WRONG;
}

static void track_worker(int id, void *arg) {
  const round_t *round = arg;
  static uint8_t info[DGN_INFO_BYTES_4K], out[DGN_INFO_BYTES_4K], store[READS][DGN_IMAGE_BYTES_4K];
  uint8_t *images[READS];
  tally_t *t = &tallies[id];
  dgn_ms_params_t par;

  dgn_ms_params_spec(&par);
  for (int k = 0; k < READS; k++) images[k] = store[k];
  for (long f = round->first + id; f < round->first + round->count; f += workers) {
    dgn_pp_case_t pc;
    dgn_code_t code;
    dgn_ms_result_t res;
    int w;

    point_case(&round->point, SEED_BASE + (uint64_t)f, &pc);
    dgn_pp_case_frame(&pc, &code, info, images, NULL);
    dgn_ms_decode_params(&par, &code, pc.s, pc.m, pc.p, pc.stage, pc.nimg,
                         (const uint8_t *const *)images, pc.llr, pc.cap, pc.offset, out, NULL,
                         &res);
    t->frames++;
    if (res.converged) {
      t->stage_wrong += memcmp(out, info, SECTOR + META) != 0;
      continue;
    }
    w = res.synd_weight;
    t->failures++;
    t->by_class[weight_class(w)]++;
    if (w > PP_WMAX || t->records == RECORDS_MAX) continue;
    t->record[t->records].frame = f;
    t->record[t->records].w = w;
    for (int v = 0; v < VARIANTS; v++)
      t->record[t->records].outcome[v] = variant_outcome(&variants[v], &pc, &code, images, info, out);
    t->records++;
  }
}

static void track_point(const point_t *pt, long round_frames, long frames_max) {
  struct timespec start;
  tally_t sum;
  long counts[VARIANTS][4];
  dgn_pp_case_t pc;
  round_t round = {*pt, 0, round_frames};

  clock_gettime(CLOCK_MONOTONIC, &start);
  memset(&sum, 0, sizeof(sum));
  memset(counts, 0, sizeof(counts));
  tallies = shared_zeroed(sizeof(tally_t) * WORKERS_MAX);

  /* whole rounds until enough small-weight failures, so the frame count follows the seed */
  while (sum.records < WANTED && round.first < frames_max) {
    fork_workers(workers, track_worker, &round);
    round.first += round.count;
    memset(&sum, 0, sizeof(sum));
    for (int id = 0; id < workers; id++) {
      sum.frames += tallies[id].frames;
      sum.failures += tallies[id].failures;
      sum.stage_wrong += tallies[id].stage_wrong;
      sum.records += tallies[id].records;
      for (int c = 0; c < CLASSES; c++) sum.by_class[c] += tallies[id].by_class[c];
    }
    fprintf(stderr, "  %ld frames, %ld failures, %d of weight 1 to 16, %.0f s\n", sum.frames,
            sum.failures, sum.records, seconds_since(&start));
  }

  for (int id = 0; id < workers; id++)
    for (int r = 0; r < tallies[id].records; r++)
      for (int v = 0; v < VARIANTS; v++) counts[v][tallies[id].record[r].outcome[v]]++;

  point_case(pt, SEED_BASE, &pc);
  printf("\n%s, rate 0.890, %d + %d B, P = 0, MS cap %d, offset %d, LLR word 0x%08X, seeds 0x%llX + frame\n",
         pt->stage == DGN_MS_STAGE_HARD ? "hard stage (image 0)" : "soft stage (5 reads)", SECTOR,
         META, pt->cap, OFFSET, pc.llr, (unsigned long long)SEED_BASE);
  if (pt->stage == DGN_MS_STAGE_HARD)
    printf("  channel raw BER %.4g\n", pt->ber);
  else
    printf("  channel sigma %.4g, Eb/N0 %.3f dB\n", pt->sigma,
           dgn_vt_ebn0(pt->sigma, 8.0 * (SECTOR + META) / (8.0 * (SECTOR + META) + DGN_Z * MB)));
  if (sum.records < WANTED)
    printf("  only %d failures of weight 1 to 16 within %ld frames, short of %d\n", sum.records,
           frames_max, WANTED);
  printf("  %ld frames, %ld stage failures (w 1-4: %ld, 5-8: %ld, 9-12: %ld, 13-16: %ld, above 16: %ld), "
         "%ld converged to other data\n",
         sum.frames, sum.failures, sum.by_class[0], sum.by_class[1], sum.by_class[2], sum.by_class[3],
         sum.by_class[4], sum.stage_wrong);
  printf("  %-44s %8s %8s %8s  of %d failures with 0 < w <= %d\n", "rule", "rescued", "wrong",
         "failed", sum.records, PP_WMAX);
  for (int v = 0; v < VARIANTS; v++)
    printf("  %-44s %8ld %8ld %8ld\n", variants[v].name, counts[v][DGN_PP_RESCUE],
           counts[v][DGN_PP_WRONG], counts[v][DGN_PP_FAIL]);
  printf("  run time %.0f s on %d workers\n", seconds_since(&start), workers);
  fflush(stdout);
  munmap(tallies, sizeof(tally_t) * WORKERS_MAX);
}


/* CASE SEARCH */
/* Stage weight and list geometry of the last decode */
typedef struct {
  int w, listed, one_row, middle_row, all_groups, two_rows_col, partial_short, punctured;
} geometry_t;

/* Rows and shifts of the edges of row r in the code view */
static int row_edges(const dgn_code_t *code, int n_info, int r, int *col, int *shift) {
  int n = 0, mb = code->mb;
  for (int c = 0; c < n_info; c++)
    for (int g = 0; g < DGN_GROUPS; g++)
      if (4 * code->row_idx[c][g] + g == r) {
        col[n] = c;
        shift[n++] = code->shift[c][g];
      }
  if (r == 0 || r == code->m || r == mb - 1) {
    col[n] = DGN_KB_4K;
    shift[n++] = r == code->m && r != 0 && r != mb - 1 ? 0 : code->x;
  }
  for (int k = 0; k < mb - 1; k++)
    if (r == k || r == k + 1) {
      col[n] = DGN_KB_4K + 1 + k;
      shift[n++] = 0;
    }
  return n;
}

static void geometry(const dgn_pp_case_t *pc, const dgn_code_t *code, const dgn_ms_result_t *res,
                     geometry_t *g) {
  int row[DGN_MS_PP_LIST_MAX], bit[DGN_MS_PP_LIST_MAX], groups = 0;
  int n_info = dgn_info_cols(pc->s, pc->m), info_bits = 8 * (pc->s + pc->m);
  int parity_bits = DGN_Z * code->mb - pc->p;
  int on_rows[DGN_NB_MAX] = {0};

  memset(g, 0, sizeof(*g));
  g->w = res->pp ? res->pp_weight : res->converged ? 0 : res->synd_weight;
  g->listed = dgn_ms_last_list(row, bit, DGN_MS_PP_LIST_MAX);
  if (g->listed <= 0) return;
  g->one_row = g->listed > 1;
  for (int n = 0; n < g->listed; n++) {
    int col[64], shift[64], edges = row_edges(code, n_info, row[n], col, shift), first = 1;
    groups |= 1 << (row[n] % DGN_GROUPS);
    g->one_row &= row[n] == row[0];
    for (int a = 0; a < n; a++) first &= row[a] != row[n];
    for (int k = 0; k < edges; k++) {
      int c = col[k], j = (bit[n] + shift[k]) % DGN_Z;
      if (first) on_rows[c]++;
      if (c < DGN_KB_4K && DGN_Z * c + j >= info_bits) g->partial_short = 1;
      if (c >= DGN_KB_4K && DGN_Z * (c - DGN_KB_4K) + j >= parity_bits) g->punctured = 1;
    }
  }
  g->middle_row = g->one_row && row[0] == code->m;
  g->all_groups = groups == (1 << DGN_GROUPS) - 1;
  for (int c = 0; c < DGN_NB_MAX; c++) g->two_rows_col |= on_rows[c] >= 2;
}

typedef int (*predicate_t)(const dgn_ms_result_t *res, int outcome, const geometry_t *g);

static int ran(const dgn_ms_result_t *res, int o, const geometry_t *g) { return res->pp && o >= 0 && g->w > 0; }
static int rescued(const dgn_ms_result_t *res, int o, const geometry_t *g) { return ran(res, o, g) && o == DGN_PP_RESCUE; }
static int failed(const dgn_ms_result_t *res, int o, const geometry_t *g) { return ran(res, o, g) && o == DGN_PP_FAIL; }
static int wrong(const dgn_ms_result_t *res, int o, const geometry_t *g) { return ran(res, o, g) && o == DGN_PP_WRONG; }
static int w16(const dgn_ms_result_t *res, int o, const geometry_t *g) { return ran(res, o, g) && g->w == 16; }
static int w17(const dgn_ms_result_t *res, int o, const geometry_t *g) { return !res->pp && !res->converged && o == DGN_PP_NONE && g->w == 17; }
static int w5(const dgn_ms_result_t *res, int o, const geometry_t *g) { return ran(res, o, g) && g->w == 5; }
static int w6(const dgn_ms_result_t *res, int o, const geometry_t *g) { return !res->pp && !res->converged && o == DGN_PP_NONE && g->w == 6; }
static int w1(const dgn_ms_result_t *res, int o, const geometry_t *g) { return ran(res, o, g) && g->w == 1; }
static int one_row(const dgn_ms_result_t *res, int o, const geometry_t *g) { return ran(res, o, g) && g->middle_row; }
static int all_groups(const dgn_ms_result_t *res, int o, const geometry_t *g) { return ran(res, o, g) && g->all_groups; }
static int two_rows(const dgn_ms_result_t *res, int o, const geometry_t *g) { return ran(res, o, g) && g->two_rows_col; }
static int partial(const dgn_ms_result_t *res, int o, const geometry_t *g) { return ran(res, o, g) && g->partial_short; }
static int punctured(const dgn_ms_result_t *res, int o, const geometry_t *g) { return ran(res, o, g) && g->punctured; }
static int at_most(const dgn_ms_result_t *res, int o, const geometry_t *g) { return failed(res, o, g) && res->iterations == 126; }
static int plain(const dgn_ms_result_t *res, int o, const geometry_t *g) { (void)o; (void)g; return !res->pp; }

typedef struct {
  const char *name;
  int mb, s, m, p, stage;
  double noise; /* raw BER of the hard stage, sigma of the soft stage */
  int cap, pp_wmax, pp_cap;
  predicate_t predicate;
  int required;
  long bound;
  int offset; /* MS_OFFSET, 0 for the usual one */
  int chain_lanes; /* lanes of a parity chain drawn from the seed, with no channel errors */
  const int *lanes; /* the chain lanes themselves, in place of drawn ones */
} case_spec_t;

#define HARD DGN_MS_STAGE_HARD
#define SOFT DGN_MS_STAGE_SOFT

static const int chain_lane[] = {0};

/* Cases not marked required may find no frame within their bound. A list within one row
   needs a pattern along the parity chain, because every information column has one edge
   in each row group, so one_row flips 16 chains in a clean frame and keeps a seed whose
   list lies in row m. Its stage stops at cap 5, because at caps 2 to 4 the list had moved
   to row m + 1 in every chained frame we tried. */
static const case_spec_t case_specs[] = {
    {"rescue_hard", 16, 4096, 64, 0, HARD, 0.0035, 10, 16, 30, rescued, 1, 2000, 0, 0, NULL},
    {"rescue_soft", 16, 4096, 64, 0, SOFT, 0.48, 10, 16, 30, rescued, 1, 2000, 0, 0, NULL},
    {"no_rescue", 16, 4096, 64, 0, SOFT, 0.48, 10, 16, 4, failed, 1, 2000, 0, 0, NULL},
    {"wrong_codeword", 12, 512, 0, 0, HARD, 0.04, 3, 16, 30, wrong, 0, 20000, 0, 0, NULL},
    {"w16", 16, 512, 8, 0, HARD, 0.035, 3, 16, 30, w16, 1, 20000, 0, 0, NULL},
    {"w17", 16, 512, 8, 0, HARD, 0.035, 3, 16, 30, w17, 1, 20000, 0, 0, NULL},
    {"w5_wmax5", 16, 512, 8, 0, HARD, 0.03, 3, 5, 30, w5, 1, 20000, 0, 0, NULL},
    {"w6_wmax5", 16, 512, 8, 0, HARD, 0.03, 3, 5, 30, w6, 1, 20000, 0, 0, NULL},
    {"w1", 16, 512, 8, 0, HARD, 0.03, 3, 16, 30, w1, 0, 5000, 0, 0, NULL},
    {"one_row", 16, 512, 8, 0, HARD, 0.03, 5, 16, 30, one_row, 1, 1000, 0, 16, NULL},
    {"all_groups", 16, 512, 8, 0, HARD, 0.03, 3, 16, 30, all_groups, 1, 20000, 0, 0, NULL},
    {"two_rows_col", 16, 512, 8, 0, HARD, 0.03, 3, 16, 30, two_rows, 1, 20000, 0, 0, NULL},
    {"short_partial", 16, 512, 8, 0, HARD, 0.03, 3, 16, 30, partial, 1, 20000, 0, 0, NULL},
    {"heavy_short_r867", 20, 512, 0, 0, HARD, 0.02, 3, 16, 30, ran, 1, 20000, 0, 0, NULL},
    {"heavy_short_r890", 16, 512, 0, 0, HARD, 0.03, 3, 16, 30, ran, 1, 20000, 0, 0, NULL},
    {"heavy_short_r915", 12, 512, 0, 0, HARD, 0.03, 3, 16, 30, ran, 1, 20000, 0, 0, NULL},
    {"punct_r867", 20, 512, 8, 256, HARD, 0.02, 3, 16, 30, punctured, 1, 20000, 0, 0, NULL},
    {"punct_r890", 16, 512, 8, 256, HARD, 0.03, 3, 16, 30, punctured, 1, 20000, 0, 0, NULL},
    {"punct_r915", 12, 512, 8, 256, HARD, 0.03, 3, 16, 30, punctured, 1, 20000, 0, 0, NULL},
    {"pp_cap1", 16, 512, 8, 0, HARD, 0.03, 3, 16, 1, ran, 1, 20000, 0, 0, NULL},
    {"iterations_126", 16, 512, 8, 0, HARD, 0.045, 63, 16, 63, at_most, 0, 2000, 0, 0, NULL},
    /* A re-decode that fails at PP_CAP 63 is rare with the working offset, so the frame of
       the release bound takes MS_OFFSET 15, which zeroes every message of the hard stage. */
    {"bound_r867", 20, 4096, 64, 0, HARD, 0.0001, 3, 16, 63, failed, 1, 4000, 15, 0, NULL},
    /* One chain at a fixed lane on clean hard input, at the reset cap and at cap 5, with the
       post-processor off and the LLR word of raw BER 1e-3 (hard entries +8 and -8). The
       seed is the first, because any outcome is the model's to give. */
    {"chain", 16, 4096, 64, 0, HARD, 0.001, DGN_MS_CAP_RESET, 0, 30, plain, 1, 1, 0, 1, chain_lane},
    {"chain_cap5", 16, 4096, 64, 0, HARD, 0.001, 5, 0, 30, plain, 1, 1, 0, 1, chain_lane},
    /* A rescue at MS_ITER_CAP 3 and PP_CTRL.CAP 8, for the error responses after the
       post-processor */
    {"rescue_cap3", 16, 4096, 64, 0, HARD, 0.003, 3, 16, 8, rescued, 1, 2000, 0, 0, NULL},
};
#define CASES ((int)(sizeof(case_specs) / sizeof(case_specs[0])))
#define CASE_SEED_BASE 0xC45E0000ull

static void spec_case(const case_spec_t *cs, int index, long k, dgn_pp_case_t *pc) {
  point_t pt = {cs->stage, cs->stage == HARD ? cs->noise : 0, cs->stage == SOFT ? cs->noise : 0, cs->cap};
  point_case(&pt, CASE_SEED_BASE + ((uint64_t)index << 24) + (uint64_t)k, pc);
  snprintf(pc->name, sizeof(pc->name), "%s", cs->name);
  pc->mb = cs->mb;
  pc->s = cs->s;
  pc->m = cs->m;
  pc->p = cs->p;
  pc->pp_wmax = cs->pp_wmax;
  pc->pp_cap = cs->pp_cap;
  if (cs->offset) pc->offset = cs->offset;

  /* The LLR word stays that of the case's raw BER. */
  if (cs->chain_lanes) {
    dgn_rng_t rng;
    dgn_rng_seed(&rng, pc->seed ^ 0x5DEECE66Dull);
    pc->ber = 0;
    if (cs->lanes) {
      memcpy(pc->chain, cs->lanes, sizeof(int) * (size_t)cs->chain_lanes);
      pc->chain_lanes = cs->chain_lanes;
    }
    while (pc->chain_lanes < cs->chain_lanes) {
      int lane = (int)(dgn_rng_next(&rng) % DGN_Z), fresh = 1;
      for (int n = 0; n < pc->chain_lanes; n++) fresh &= pc->chain[n] != lane;
      if (fresh) pc->chain[pc->chain_lanes++] = lane;
    }
  }
}

/* Outcome of seed k of a case, -1 when the predicate does not hold */
static int try_case(const case_spec_t *cs, int index, long k, dgn_pp_case_t *pc) {
  static uint8_t info[DGN_INFO_BYTES_4K], out[DGN_INFO_BYTES_4K], store[READS][DGN_IMAGE_BYTES_4K];
  uint8_t *images[READS];
  dgn_code_t code;
  dgn_ms_result_t res;
  geometry_t g;
  int outcome;

  for (int n = 0; n < READS; n++) images[n] = store[n];
  spec_case(cs, index, k, pc);
  outcome = dgn_pp_case_run(pc, &code, info, images, out, &res);
  if (outcome < 0) return -1;
  geometry(pc, &code, &res, &g);
  if (!cs->predicate(&res, outcome, &g)) return -1;
  pc->w = g.w;
  pc->pp = res.pp;
  pc->outcome = outcome;
  pc->iterations = res.iterations;
  return outcome;
}

typedef struct {
  int index;
  long *best; /* shared: least seed offset found */
} search_t;

static void search_worker(int id, void *arg) {
  const search_t *sr = arg;
  const case_spec_t *cs = &case_specs[sr->index];
  for (long k = id; k < cs->bound && k < __atomic_load_n(sr->best, __ATOMIC_SEQ_CST); k += workers) {
    dgn_pp_case_t pc;
    if (try_case(cs, sr->index, k, &pc) < 0) continue;
    long seen = __atomic_load_n(sr->best, __ATOMIC_SEQ_CST);
    while (k < seen && !__atomic_compare_exchange_n(sr->best, &seen, k, 0, __ATOMIC_SEQ_CST, __ATOMIC_SEQ_CST)) {
    }
    return;
  }
}

static int write_cases(const char *path) {
  struct timespec start;
  long *best = shared_zeroed(sizeof(long));
  FILE *file = fopen(path, "w");
  int missing = 0;

  if (!file) {
    perror(path);
    return 2;
  }
  clock_gettime(CLOCK_MONOTONIC, &start);
  fprintf(file, "# Generated by make pp-cases (dv/model/pp_track.c); do not edit.\n");
  for (int i = 0; i < CASES; i++) {
    const case_spec_t *cs = &case_specs[i];
    search_t sr = {i, best};
    dgn_pp_case_t pc;
    char line[512];

    *best = cs->bound;
    fork_workers(workers, search_worker, &sr);
    if (*best >= cs->bound) {
      fprintf(file, "# %s: no frame within %ld seeds\n", cs->name, cs->bound);
      printf("%-18s none within %ld seeds%s\n", cs->name, cs->bound, cs->required ? " (required)" : "");
      missing += cs->required;
      continue;
    }
    if (try_case(cs, i, *best, &pc) < 0) {
      printf("%-18s seed %ld does not repeat\n", cs->name, *best);
      return 2;
    }
    dgn_pp_case_format(&pc, line, sizeof(line));
    {
      static uint8_t info[DGN_INFO_BYTES_4K], images[DGN_READS_MAX * DGN_IMAGE_BYTES_4K], out[DGN_INFO_BYTES_4K];
      int params[DGN_PP_PARAMS];
      if (dgn_pp_case_build(line, info, images, out, params) != 0) {
        printf("%-18s line does not rebuild: %s\n", cs->name, line);
        return 2;
      }
    }
    fprintf(file, "%s\n", line);
    printf("%-18s seed offset %6ld: %s\n", cs->name, *best, line);
    if (pc.chain_lanes)
      printf("%-18s %d of %d information bits decided wrong\n", "", dgn_pp_case_wrong_bits(&pc),
             8 * (pc.s + pc.m));
    fflush(stdout);
  }
  fclose(file);
  printf("%d cases searched in %.0f s, %d required case(s) missing\n", CASES,
         seconds_since(&start), missing);
  return missing ? 1 : 0;
}

/* Every line of a case file rebuilds to its expected result */
static int check_cases(const char *path) {
  static uint8_t info[DGN_INFO_BYTES_4K], images[DGN_READS_MAX * DGN_IMAGE_BYTES_4K], out[DGN_INFO_BYTES_4K];
  FILE *file = fopen(path, "r");
  char line[1024];
  int cases = 0, bad = 0;

  if (!file) {
    perror(path);
    return 2;
  }
  while (fgets(line, sizeof(line), file)) {
    dgn_pp_case_t pc;
    int params[DGN_PP_PARAMS], kind = dgn_pp_case_parse(line, &pc);
    if (kind == 0) continue;
    cases++;
    if (kind < 0 || dgn_pp_case_build(line, info, images, out, params) != 0) {
      printf("FAIL: %s", line);
      bad++;
    }
  }
  fclose(file);
  printf("%d passed, %d failed\n", cases - bad, bad);
  return bad || cases == 0 ? 1 : 0;
}

/* SCAN */
/* Failure weights at a few points, to choose the tracked ones */
static void scan(int stage, double from, double to, int points, int cap, long frames) {
  for (int i = 0; i < points; i++) {
    point_t pt = {stage, 0, 0, cap};
    round_t round;
    long classes[CLASSES] = {0}, n = 0, failures = 0;
    double x = points > 1 ? from + (to - from) * i / (points - 1) : from;
    if (stage == DGN_MS_STAGE_HARD)
      pt.ber = x;
    else
      pt.sigma = x;
    round = (round_t){pt, 0, frames};
    tallies = shared_zeroed(sizeof(tally_t) * WORKERS_MAX);
    fork_workers(workers, track_worker, &round);
    for (int id = 0; id < workers; id++) {
      n += tallies[id].frames;
      failures += tallies[id].failures;
      for (int c = 0; c < CLASSES; c++) classes[c] += tallies[id].by_class[c];
    }
    printf("stage %d x %.5g cap %d: %ld frames, FER %.4f, w 1-4 %ld, 5-8 %ld, 9-12 %ld, 13-16 %ld, >16 %ld\n",
           stage, x, cap, n, (double)failures / n, classes[0], classes[1], classes[2], classes[3],
           classes[4]);
    fflush(stdout);
    munmap(tallies, sizeof(tally_t) * WORKERS_MAX);
  }
}

int main(int argc, char **argv) {
  const char *mode = argc > 1 ? argv[1] : "track";
  const char *env = getenv("PP_WORKERS");

  if (env && atoi(env) > 0 && atoi(env) <= WORKERS_MAX) workers = atoi(env);
  env = getenv("PP_FRAMES_MAX");
  if (env && atol(env) > 0) frames_max = atol(env);
  if (strcmp(mode, "track") == 0 && argc == 2) {
    for (int k = 0; k < (int)(sizeof(tracked) / sizeof(tracked[0])); k++)
      track_point(&tracked[k], ROUND_FRAMES, frames_max);
    return 0;
  }
  if (strcmp(mode, "track") == 0 && argc == 5) {
    point_t pt = {atoi(argv[2]), 0, 0, atoi(argv[4])};
    if (pt.stage == DGN_MS_STAGE_HARD)
      pt.ber = atof(argv[3]);
    else
      pt.sigma = atof(argv[3]);
    track_point(&pt, ROUND_FRAMES, frames_max);
    return 0;
  }
  if (strcmp(mode, "cases") == 0 && argc == 3) return write_cases(argv[2]);
  if (strcmp(mode, "check-cases") == 0 && argc == 3) return check_cases(argv[2]);
  if (strcmp(mode, "scan") == 0 && argc == 8) {
    scan(atoi(argv[2]), atof(argv[3]), atof(argv[4]), atoi(argv[5]), atoi(argv[6]), atol(argv[7]));
    return 0;
  }
  fprintf(stderr, "usage: %s track [stage ber|sigma cap] | cases FILE | check-cases FILE | scan stage from to points cap frames\n", argv[0]);
  return 2;
}
