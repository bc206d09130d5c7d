#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "dgn_bp.h"
#include "dgn_channel.h"
#include "dgn_model.h"
#include "dgn_ms_model.h"

#define SECTOR 4096
#define META 64
#define CAP 30
#define CHANNEL_GAIN 1.0 /* APP units per unit of LLR, the default of the precision sweep */
#define HARD_INDEX 3u /* hard reads at +8 and -8 */

#include "dgn_check.h"

/* TABLES TYPED FROM THE SPECIFICATION */
static const int spec_llr_mag[8] = {1, 3, 5, 8, 10, 13, 18, 27};
static const int spec_dequant[16] = {1, 2, 3, 4, 5, 6, 7, 8, 9, 11, 13, 14, 15, 15, 15, 15};
static const int spec_quant_edge[16] = {0, 1, 2, 3, 4, 5, 6, 8, 9, 10, 12, 13, 16, 18, 22, 27};

/* FRAMES */
typedef struct {
  dgn_code_t code;
  int s, m, p, len;
  uint8_t *info, *image, *reads[DGN_READS_MAX], *out, *hard;
  double *llr;
  uint8_t *region;
} frame_t;

static void frame_init(frame_t *f, int slot, int s, int m, int p) {
  dgn_code_default(slot, &f->code);
  f->s = s;
  f->m = m;
  f->p = p;
  f->len = dgn_image_bytes(&f->code, s, m, p);
  f->info = malloc((size_t)(s + m));
  f->image = malloc((size_t)f->len);
  for (int k = 0; k < DGN_READS_MAX; k++) f->reads[k] = malloc((size_t)f->len);
  f->out = malloc((size_t)(s + m));
  f->hard = malloc((size_t)f->len);
  f->llr = malloc(sizeof(double) * 8 * (size_t)f->len);
  f->region = malloc(8 * (size_t)f->len);
}

static void frame_free(frame_t *f) {
  free(f->info);
  free(f->image);
  for (int k = 0; k < DGN_READS_MAX; k++) free(f->reads[k]);
  free(f->out);
  free(f->hard);
  free(f->llr);
  free(f->region);
}

static void frame_encode(frame_t *f, dgn_rng_t *rng) {
  for (int b = 0; b < f->s + f->m; b++) f->info[b] = (uint8_t)dgn_rng_next(rng);
  dgn_encode(&f->code, f->s, f->m, f->p, f->info, f->image);
}

/* Every read equals the stored image */
static void frame_clean_reads(frame_t *f) {
  for (int k = 0; k < DGN_READS_MAX; k++) memcpy(f->reads[k], f->image, (size_t)f->len);
}

static void frame_vt(frame_t *f, const dgn_vt_t *vt, dgn_rng_t *rng) {
  dgn_vt_read(vt, f->image, f->len, rng, f->reads);
}

static int popcount8(uint8_t v) {
  int n = 0;
  for (; v; v &= (uint8_t)(v - 1)) n++;
  return n;
}

static int bytes_differ(const uint8_t *a, const uint8_t *b, int len) {
  int n = 0;
  for (int i = 0; i < len; i++) n += popcount8(a[i] ^ b[i]);
  return n;
}

static void decode(const dgn_ms_params_t *par, frame_t *f, int stage, int nimg, uint32_t llr,
                   int cap, int offset, dgn_ms_result_t *res) {
  dgn_ms_decode_params(par, &f->code, f->s, f->m, f->p, stage, nimg,
                       (const uint8_t *const *)f->reads, llr, cap, offset, f->out, f->hard, res);
}

static int same_result(const dgn_ms_result_t *a, const dgn_ms_result_t *b) {
  return a->converged == b->converged && a->iterations == b->iterations &&
         a->corrected == b->corrected && a->synd_weight == b->synd_weight &&
         a->edges == b->edges && a->check_passes == b->check_passes;
}

static double rate_of(const dgn_code_t *code, int s, int m) {
  return 8.0 * (s + m) / (8.0 * (s + m) + DGN_Z * code->mb);
}

/* Table with the channel at CHANNEL_GAIN units per unit of LLR */
static uint32_t channel_table(double sigma, int reads) {
  dgn_vt_t vt;
  dgn_vt_init(&vt, sigma, reads);
  return dgn_vt_llr_table(&vt, CHANNEL_GAIN, spec_llr_mag);
}


/* Hard-stage table: entries 6 and 7 at magnitude index HARD_INDEX */
static uint32_t table_hard(void) { return (HARD_INDEX << 24) | ((8u | HARD_INDEX) << 28); }

/* PARAMETRIC DECODER AGAINST THE TYPED TABLES */
static void test_tables(void) {
  dgn_ms_params_t derived, typed, linear;
  int same = 1;

  dgn_ms_params_spec(&derived);
  CHECK(derived.app_max == 63, "APP saturation %d", derived.app_max);
  for (int j = 0; j < 8; j++) same &= derived.llr_mag[j] == spec_llr_mag[j];
  for (int i = 0; i < 16; i++)
    same &= derived.dequant[i] == spec_dequant[i] && derived.quant_edge[i] == spec_quant_edge[i];
  CHECK(same, "tables derived at 7 bits and scale 8 differ from the specification");

  /* the code of a is the largest i with QUANT_EDGE[i] <= a */
  for (int a = 0; a <= 63; a++) {
    int expected = 0;
    while (expected < 15 && spec_quant_edge[expected + 1] <= a) expected++;
    CHECK(dgn_ms_code(&derived, a) == expected, "code(%d) = %d, expected %d", a,
          dgn_ms_code(&derived, a), expected);
  }
  for (unsigned c = 0; c < 16; c++) {
    int expected = c & 8 ? -spec_llr_mag[c & 7] : spec_llr_mag[c & 7];
    CHECK(dgn_ms_llr_value(&derived, c) == expected, "channel code %u", c);
  }

  /* decodes with tables typed in by hand against the derived instance */
  typed = derived;
  memcpy(typed.llr_mag, spec_llr_mag, sizeof(typed.llr_mag));
  memcpy(typed.dequant, spec_dequant, sizeof(typed.dequant));
  memcpy(typed.quant_edge, spec_quant_edge, sizeof(typed.quant_edge));
  dgn_ms_params_init(&linear, 7, 8.0, 1);
  {
    frame_t f;
    dgn_rng_t rng;
    dgn_vt_t vt;
    int agree = 0, linear_differs = 0, frames = 4;
    dgn_ms_result_t a, b, c;
    uint8_t *hard = malloc(20000);

    frame_init(&f, 1, SECTOR, META, 0);
    dgn_rng_seed(&rng, 101);
    for (int k = 0; k < frames; k++) {
      double sigma = k < 2 ? 0.47 : 0.50;
      dgn_vt_init(&vt, sigma, 5);
      frame_encode(&f, &rng);
      frame_vt(&f, &vt, &rng);
      decode(&derived, &f, DGN_MS_STAGE_SOFT, 5, channel_table(sigma, 5), CAP, 2, &a);
      memcpy(hard, f.hard, (size_t)f.len);
      decode(&typed, &f, DGN_MS_STAGE_SOFT, 5, channel_table(sigma, 5), CAP, 2, &b);
      agree += same_result(&a, &b) && memcmp(hard, f.hard, (size_t)f.len) == 0;
      decode(&linear, &f, DGN_MS_STAGE_SOFT, 5, channel_table(sigma, 5), CAP, 2, &c);
      linear_differs += !same_result(&a, &c) || memcmp(hard, f.hard, (size_t)f.len) != 0;
    }
    printf("tables: derived and typed instances agree on %d of %d frames, linear minima differ on %d\n",
           agree, frames, linear_differs);
    CHECK(agree == frames, "typed tables disagree with the derived instance");
    CHECK(linear_differs > 0, "the minima code has no effect on the decode");
    free(hard);
    frame_free(&f);
  }
}

/* INDEPENDENT LAYERED FORM */
/* The usual layered offset min-sum: a posterior per bit in column order and every
   check-to-bit message kept. Deferring the update, as the specification does, must not
   change any value, so this form decides every bit exactly as the model does. */
typedef struct {
  int converged, iterations, weight;
} reference_t;

static int ref_sat(int v, int max) { return v > max ? max : v < -max ? -max : v; }

/* Circulants of each row of the code view, columns in increasing order */
typedef struct {
  int n[DGN_MB_MAX], col[DGN_MB_MAX][64], shift[DGN_MB_MAX][64];
} ref_rows_t;

static void reference_rows(const frame_t *f, ref_rows_t *rows_out) {
  int mb = f->code.mb, n_info = dgn_info_cols(f->s, f->m);
  int (*row_col)[64] = rows_out->col, (*row_shift)[64] = rows_out->shift, *row_n = rows_out->n;

  memset(rows_out, 0, sizeof(*rows_out));
  for (int c = 0; c < DGN_KB_4K + mb; c++) {
    int rows[3], shifts[3], w = 0;
    if (c >= n_info && c < DGN_KB_4K) continue;
    if (c < DGN_KB_4K) {
      for (int g = 0; g < DGN_GROUPS; g++) {
        int r = 4 * f->code.row_idx[c][g] + g;
        row_col[r][row_n[r]] = c;
        row_shift[r][row_n[r]++] = f->code.shift[c][g];
      }
      continue;
    }
    if (c == DGN_KB_4K) {
      rows[0] = 0, shifts[0] = f->code.x, rows[1] = f->code.m, shifts[1] = 0;
      rows[2] = mb - 1, shifts[2] = f->code.x, w = 3;
    } else {
      rows[0] = c - DGN_KB_4K - 1, rows[1] = c - DGN_KB_4K, shifts[0] = shifts[1] = 0, w = 2;
    }
    for (int k = 0; k < w; k++) {
      row_col[rows[k]][row_n[rows[k]]] = c;
      row_shift[rows[k]][row_n[rows[k]]++] = shifts[k] & 0xFF;
    }
  }
}

/* Posterior of every bit in column order after the last reference decode */
static int ref_posterior[DGN_NB_MAX][DGN_Z];

/* start, when not NULL, replaces the channel values: bit j of column c at start[256c + j] */
static reference_t reference_run(const dgn_ms_params_t *par, frame_t *f, int stage, int nimg,
                                 uint32_t llr, int cap, int offset, const int8_t *start,
                                 uint8_t *hard) {
  int (*posterior)[DGN_Z] = ref_posterior;
  static int message[DGN_MB_MAX][64][DGN_Z];
  static int8_t channel[8 * DGN_IMAGE_BYTES_4K];
  static ref_rows_t rows;
  int (*row_col)[64] = rows.col, (*row_shift)[64] = rows.shift, *row_n = rows.n;
  int mb = f->code.mb, max = par->app_max;
  int info_bits = 8 * (f->s + f->m), parity_bits = DGN_Z * mb - f->p;
  reference_t out = {0, 0, 0};

  reference_rows(f, &rows);
  dgn_ms_channel(par, f->len, stage, nimg, (const uint8_t *const *)f->reads, llr, channel);
  for (int c = 0; c < DGN_KB_4K + mb; c++)
    for (int j = 0; j < DGN_Z; j++) {
      int bit = DGN_Z * (c < DGN_KB_4K ? c : c - DGN_KB_4K) + j;
      if (start)
        posterior[c][j] = start[DGN_Z * c + j];
      else if (c < DGN_KB_4K)
        posterior[c][j] = bit < info_bits ? channel[bit] : max;
      else
        posterior[c][j] = bit < parity_bits ? channel[info_bits + bit] : 0;
    }
  memset(message, 0, sizeof(message));

  for (int t = 1; t <= cap; t++) {
    int unsatisfied = 0;
    out.iterations = t;
    for (int g = 0; g < DGN_GROUPS; g++)
      for (int r = g; r < mb; r += DGN_GROUPS)
        for (int i = 0; i < DGN_Z; i++) {
          int q[64], code[64], parity = 0, sign = 0, min1 = 99, min2 = 99, pos = -1;
          for (int k = 0; k < row_n[r]; k++) {
            int *p = &posterior[row_col[r][k]][(i + row_shift[r][k]) % DGN_Z];
            parity ^= *p < 0;
            q[k] = ref_sat(*p - message[r][k][i], max);
            code[k] = dgn_ms_code(par, abs(q[k]));
            sign ^= q[k] < 0;
            if (code[k] < min1) min1 = code[k], pos = k;
          }
          for (int k = 0; k < row_n[r]; k++)
            if (k != pos && code[k] < min2) min2 = code[k];
          for (int k = 0; k < row_n[r]; k++) {
            int magnitude = par->dequant[k == pos ? min2 : min1] - offset;
            if (magnitude < 0) magnitude = 0;
            message[r][k][i] = sign ^ (q[k] < 0) ? -magnitude : magnitude;
            posterior[row_col[r][k]][(i + row_shift[r][k]) % DGN_Z] = ref_sat(q[k] + message[r][k][i], max);
          }
          unsatisfied |= parity;
        }
    if (unsatisfied && t < cap) continue;
    out.weight = 0;
    for (int r = 0; r < mb; r++)
      for (int i = 0; i < DGN_Z; i++) {
        int parity = 0;
        for (int k = 0; k < row_n[r]; k++)
          parity ^= posterior[row_col[r][k]][(i + row_shift[r][k]) % DGN_Z] < 0;
        out.weight += parity;
      }
    if (out.weight == 0) {
      out.converged = 1;
      break;
    }
  }

  memset(hard, 0, (size_t)f->len);
  for (int c = 0; c < DGN_KB_4K + mb; c++)
    for (int j = 0; j < DGN_Z; j++) {
      int bit = DGN_Z * (c < DGN_KB_4K ? c : c - DGN_KB_4K) + j, index;
      if (c < DGN_KB_4K ? bit >= info_bits : bit >= parity_bits) continue;
      index = c < DGN_KB_4K ? bit : info_bits + bit;
      if (posterior[c][j] < 0) hard[index / 8] |= (uint8_t)(1u << (index % 8));
    }
  return out;
}

static reference_t reference_decode(const dgn_ms_params_t *par, frame_t *f, int stage, int nimg,
                                    uint32_t llr, int cap, int offset, uint8_t *hard) {
  return reference_run(par, f, stage, nimg, llr, cap, offset, NULL, hard);
}

static void test_reference(void) {
  const int geometry[3][3] = {{SECTOR, META, 0}, {1536, 24, 64}, {512, 0, 256}};
  dgn_ms_params_t spec;
  uint8_t *hard = malloc(DGN_IMAGE_BYTES_4K);
  int same = 0, cases = 0, converged = 0;
  long iterations = 0;

  dgn_ms_params_spec(&spec);
  for (int g = 0; g < 3; g++) {
    frame_t f;
    dgn_rng_t rng;
    frame_init(&f, g, geometry[g][0], geometry[g][1], geometry[g][2]);
    dgn_rng_seed(&rng, 150 + (uint64_t)g);
    for (int n = 0; n < 4; n++) {
      double sigma = 0.42 + 0.04 * n;
      int stage = n & 1 ? DGN_MS_STAGE_HARD : DGN_MS_STAGE_SOFT;
      uint32_t llr = channel_table(sigma, 5);
      dgn_vt_t vt;
      dgn_ms_result_t res;
      reference_t ref;
      dgn_vt_init(&vt, sigma, 5);
      frame_encode(&f, &rng);
      frame_vt(&f, &vt, &rng);
      decode(&spec, &f, stage, 5, llr, 12, n, &res);
      ref = reference_decode(&spec, &f, stage, 5, llr, 12, n, hard);
      cases++;
      converged += res.converged;
      iterations += res.iterations;
      same += res.converged == ref.converged && res.iterations == ref.iterations &&
              res.synd_weight == (ref.converged ? 0 : ref.weight) &&
              memcmp(hard, f.hard, (size_t)f.len) == 0;
    }
    frame_free(&f);
  }
  printf("independent layered form: %d of %d decodes identical (%d converged, %ld iterations)\n",
         same, cases, converged, iterations);
  CHECK(same == cases, "model differs from the independent layered form");
  CHECK(iterations > 3 * cases, "independent form compared on trivial decodes only");
  free(hard);
}

/* ENCODED CODEWORDS */
static void test_clean(void) {
  const int geometry[4][3] = {{SECTOR, META, 0}, {SECTOR, META, 256}, {512, 0, 256}, {1536, 24, 64}};
  dgn_ms_params_t spec;
  int cases = 0, good = 0;

  dgn_ms_params_spec(&spec);
  for (int slot = 0; slot < 3; slot++)
    for (int g = 0; g < 4; g++)
      for (int stage = DGN_MS_STAGE_HARD; stage <= DGN_MS_STAGE_SOFT; stage++) {
        frame_t f;
        dgn_rng_t rng;
        dgn_ms_result_t res;
        int n_info = dgn_info_cols(geometry[g][0], geometry[g][1]);
        int edges;
        frame_init(&f, slot, geometry[g][0], geometry[g][1], geometry[g][2]);
        edges = 4 * n_info + 3 + 2 * (f.code.mb - 1);
        dgn_rng_seed(&rng, 200 + (uint64_t)(8 * slot + 2 * g + stage));
        frame_encode(&f, &rng);
        frame_clean_reads(&f);
        memset(f.out, 0, (size_t)(f.s + f.m));
        decode(&spec, &f, stage, 5, channel_table(0.45, 5), CAP, 2, &res);
        cases++;
        /* a punctured bit of value 1 fails its first read-time check */
        if (res.converged && res.iterations == (f.p ? 2 : 1) && res.corrected == 0 && res.synd_weight == 0 &&
            res.check_passes == 1 && res.edges == edges &&
            memcmp(f.out, f.info, (size_t)(f.s + f.m)) == 0 &&
            memcmp(f.hard, f.image, (size_t)f.len) == 0)
          good++;
        else
          printf("FAIL: clean slot %d S=%d M=%d P=%d stage %d: converged %d iterations %d corrected %d edges %d/%d\n",
                 slot, f.s, f.m, f.p, stage, res.converged, res.iterations, res.corrected,
                 res.edges, edges);
        frame_free(&f);
      }
  printf("clean codewords: %d of %d converge at iteration 1 with nothing corrected\n", good, cases);
  CHECK(good == cases, "clean codewords");
}

/* HARD ERRORS */
static void test_hard_errors(void) {
  const double ber[3] = {2e-3, 4e-3, 6e-3};
  dgn_ms_params_t spec;
  frame_t f;
  dgn_rng_t rng;

  dgn_ms_params_spec(&spec);
  frame_init(&f, 1, SECTOR, META, 0);
  dgn_rng_seed(&rng, 300);
  for (int k = 0; k < 3; k++) {
    int good = 0, frames = 4;
    long iterations = 0;
    for (int n = 0; n < frames; n++) {
      dgn_ms_result_t res;
      int flipped;
      frame_encode(&f, &rng);
      frame_clean_reads(&f);
      flipped = dgn_channel_hard(f.reads[0], f.len, ber[k], &rng);
      decode(&spec, &f, DGN_MS_STAGE_HARD, 1, table_hard(), CAP, 2, &res);
      iterations += res.iterations;
      good += res.converged && res.corrected == flipped &&
              memcmp(f.out, f.info, (size_t)(f.s + f.m)) == 0 && res.iterations > 1;
    }
    printf("hard errors at BER %.0e: %d of %d frames corrected, mean iterations %.1f\n", ber[k],
           good, frames, (double)iterations / frames);
    CHECK(good == frames, "hard errors at BER %.0e: %d of %d corrected", ber[k], good, frames);
  }
  frame_free(&f);
}

/* ORDER OF ROWS AND EDGES */
static void test_order(void) {
  const double sigma[4] = {0.44, 0.46, 0.48, 0.55};
  dgn_ms_params_t natural, shuffled;
  frame_t f;
  dgn_rng_t rng;
  uint8_t *hard = malloc(DGN_IMAGE_BYTES_4K);
  int same = 0, failed = 0, converged = 0, cases = 0;
  long ties = 0;

  dgn_ms_params_spec(&natural);
  shuffled = natural;
  frame_init(&f, 1, SECTOR, META, 0);
  dgn_rng_seed(&rng, 400);
  for (int k = 0; k < 4; k++) {
    dgn_vt_t vt;
    dgn_ms_result_t a, b;
    dgn_vt_init(&vt, sigma[k], 5);
    frame_encode(&f, &rng);
    frame_vt(&f, &vt, &rng);
    for (int stage = DGN_MS_STAGE_HARD; stage <= DGN_MS_STAGE_SOFT; stage++) {
      decode(&natural, &f, stage, 5, channel_table(sigma[k], 5), 12, k & 1 ? 0 : 2, &a);
      ties += dgn_ms_last_ties();
      memcpy(hard, f.hard, (size_t)f.len);
      shuffled.order_seed = 17 + (uint64_t)k;
      decode(&shuffled, &f, stage, 5, channel_table(sigma[k], 5), 12, k & 1 ? 0 : 2, &b);
      cases++;
      same += same_result(&a, &b) && memcmp(hard, f.hard, (size_t)f.len) == 0;
      failed += !a.converged;
      converged += a.converged;
    }
  }
  printf("order: %d of %d decodes identical with shuffled rows and edges (%d converged, %d failed, %ld tied row states)\n",
         same, cases, converged, failed, ties);
  CHECK(same == cases, "decode depends on the order of rows or edges");
  CHECK(failed > 0 && converged > 0 && ties > 0, "order cases do not cover both outcomes and ties");
  free(hard);
  frame_free(&f);
}

/* TIES */
static void test_ties(void) {
  dgn_rng_t rng;
  int bad = 0;

  /* equal minima: the lowest position wins in every order */
  {
    const int codes[5] = {7, 3, 9, 3, 3};
    for (int rotate = 0; rotate < 5; rotate++) {
      dgn_ms_fold_t fold;
      dgn_ms_fold_init(&fold);
      for (int n = 0; n < 5; n++) {
        int k = (n + rotate) % 5;
        dgn_ms_fold_edge(&fold, codes[k], k, k == 2);
      }
      bad += fold.min1 != 3 || fold.min2 != 3 || fold.pos != 1 || fold.sign != 1;
    }
  }

  /* random rows against a direct evaluation */
  dgn_rng_seed(&rng, 500);
  for (int trial = 0; trial < 20000; trial++) {
    int n = 2 + (int)(dgn_rng_next(&rng) % 63), codes[64], order[64], signs = 0;
    int min1 = 99, pos = -1, min2 = 99;
    dgn_ms_fold_t fold;
    for (int k = 0; k < n; k++) {
      codes[k] = (int)(dgn_rng_next(&rng) % (trial & 1 ? 4 : 16));
      order[k] = k;
    }
    for (int k = n - 1; k > 0; k--) {
      int j = (int)(dgn_rng_next(&rng) % (uint64_t)(k + 1)), swap = order[k];
      order[k] = order[j];
      order[j] = swap;
    }
    for (int k = 0; k < n; k++)
      if (codes[k] < min1) {
        min1 = codes[k];
        pos = k;
      }
    for (int k = 0; k < n; k++)
      if (k != pos && codes[k] < min2) min2 = codes[k];
    dgn_ms_fold_init(&fold);
    for (int e = 0; e < n; e++) {
      int k = order[e], sign = (int)((dgn_rng_next(&rng) >> 7) & 1);
      signs ^= sign;
      dgn_ms_fold_edge(&fold, codes[k], k, sign);
    }
    bad += fold.min1 != min1 || fold.min2 != min2 || fold.pos != pos || fold.sign != signs;
  }
  printf("ties: %d row folds wrong\n", bad);
  CHECK(bad == 0, "check-node fold wrong on %d rows", bad);
}

/* FRESH ROWS */
static void test_fresh(void) {
  dgn_ms_params_t spec;
  frame_t a, b;
  dgn_rng_t rng;
  dgn_vt_t vt;
  dgn_ms_result_t alone, after, hard_stage;
  uint8_t *hard = malloc(DGN_IMAGE_BYTES_4K);
  int same = 0, cases = 0;

  dgn_ms_params_spec(&spec);
  frame_init(&a, 1, SECTOR, META, 0);
  frame_init(&b, 1, SECTOR, META, 0);
  dgn_rng_seed(&rng, 600);
  for (int offset = 0; offset <= 2; offset += 2) {
    dgn_vt_init(&vt, 0.56, 5);
    frame_encode(&a, &rng);
    frame_vt(&a, &vt, &rng);
    dgn_vt_init(&vt, 0.44, 5);
    frame_encode(&b, &rng);
    frame_vt(&b, &vt, &rng);

    /* a stage on another frame or a failed hard stage leaves nothing behind */
    decode(&spec, &b, DGN_MS_STAGE_SOFT, 5, channel_table(0.44, 5), CAP, offset, &alone);
    memcpy(hard, b.hard, (size_t)b.len);
    decode(&spec, &a, DGN_MS_STAGE_SOFT, 5, channel_table(0.56, 5), CAP, offset, &after);
    CHECK(!after.converged, "fresh: frame a converged at sigma 0.56");
    decode(&spec, &b, DGN_MS_STAGE_SOFT, 5, channel_table(0.44, 5), CAP, offset, &after);
    cases++;
    same += same_result(&alone, &after) && memcmp(hard, b.hard, (size_t)b.len) == 0;
    decode(&spec, &b, DGN_MS_STAGE_HARD, 5, channel_table(0.44, 5), 3, offset, &hard_stage);
    decode(&spec, &b, DGN_MS_STAGE_SOFT, 5, channel_table(0.44, 5), CAP, offset, &after);
    cases++;
    same += same_result(&alone, &after) && memcmp(hard, b.hard, (size_t)b.len) == 0;
    CHECK(alone.iterations > 2, "fresh: frame b decoded in %d iterations", alone.iterations);
  }
  printf("fresh: %d of %d stages unchanged by the stage before\n", same, cases);
  CHECK(same == cases, "state of an earlier stage leaks into the next");
  free(hard);
  frame_free(&a);
  frame_free(&b);
}

/* MAXIMUM SHORTENING */
static void test_shortening(void) {
  dgn_ms_params_t spec;
  int good = 0, cases = 0;

  dgn_ms_params_spec(&spec);
  for (int slot = 0; slot < 3; slot++) {
    frame_t f;
    dgn_rng_t rng;
    frame_init(&f, slot, 512, 0, 256);
    dgn_rng_seed(&rng, 700 + (uint64_t)slot);
    for (int n = 0; n < 3; n++) {
      dgn_ms_result_t res;
      int flipped;
      frame_encode(&f, &rng);
      frame_clean_reads(&f);
      flipped = dgn_channel_hard(f.reads[0], f.len, 5e-3, &rng);
      decode(&spec, &f, DGN_MS_STAGE_HARD, 1, table_hard(), CAP, 2, &res);
      cases++;
      good += res.converged && res.corrected == flipped && flipped > 0 &&
              memcmp(f.out, f.info, 512) == 0 && memcmp(f.hard, f.image, (size_t)f.len) == 0 &&
              res.edges == 4 * 16 + 3 + 2 * (f.code.mb - 1);
    }
    frame_free(&f);
  }
  printf("S=512 M=0 P=256: %d of %d frames corrected at the three rates\n", good, cases);
  CHECK(good == cases, "maximum shortening: %d of %d", good, cases);
}

/* ERASED SECTOR */
static void test_erased(void) {
  dgn_ms_params_t spec;
  frame_t f;
  dgn_rng_t rng;

  dgn_ms_params_spec(&spec);
  frame_init(&f, 1, SECTOR, META, 0);
  dgn_rng_seed(&rng, 800);
  frame_encode(&f, &rng);
  for (int k = 0; k < DGN_READS_MAX; k++) dgn_channel_erased(f.reads[k], f.len);
  {
    int ones_codeword = dgn_syndrome_weight(&f.code, f.s, f.m, f.p, f.reads[0]) == 0;
    for (int stage = DGN_MS_STAGE_HARD; stage <= DGN_MS_STAGE_SOFT; stage++) {
      dgn_ms_result_t res;
      memset(f.out, 0xA5, (size_t)(f.s + f.m));
      decode(&spec, &f, stage, 5, channel_table(0.45, 5), CAP, 2, &res);
      printf("erased sector, stage %d: converged %d, iterations %d, syndrome %d, corrected %d\n",
             stage, res.converged, res.iterations, res.synd_weight, res.corrected);
      if (ones_codeword) {
        CHECK(res.converged && res.iterations == 1 && res.corrected == 0, "erased codeword");
      } else if (res.converged) {
        CHECK(dgn_syndrome_weight(&f.code, f.s, f.m, f.p, f.hard) == 0 &&
                  res.corrected == bytes_differ(f.hard, f.reads[0], f.len) &&
                  memcmp(f.out, f.hard, (size_t)(f.s + f.m)) == 0,
              "erased sector converged to a non-codeword");
      } else {
        int out_untouched = 1;
        for (int b = 0; b < f.s + f.m; b++) out_untouched &= f.out[b] == 0xA5;
        CHECK(res.iterations == CAP && res.corrected == 0 && res.synd_weight > 0 &&
                  res.synd_weight == dgn_syndrome_weight(&f.code, f.s, f.m, f.p, f.hard) &&
                  out_untouched,
              "erased sector failure: iterations %d syndrome %d", res.iterations, res.synd_weight);
      }
    }
  }
  frame_free(&f);
}

/* ITERATION CAP */
static void test_cap(void) {
  const int caps[3] = {1, 5, CAP};
  dgn_ms_params_t spec;
  frame_t f;
  dgn_rng_t rng;
  dgn_vt_t vt;
  dgn_ms_result_t res, full;

  dgn_ms_params_spec(&spec);
  frame_init(&f, 1, SECTOR, META, 0);
  dgn_rng_seed(&rng, 900);

  /* a frame beyond the decoder fails at every cap */
  dgn_vt_init(&vt, 0.56, 5);
  frame_encode(&f, &rng);
  frame_vt(&f, &vt, &rng);
  for (int k = 0; k < 3; k++) {
    int untouched = 1;
    memset(f.out, 0x5A, (size_t)(f.s + f.m));
    decode(&spec, &f, DGN_MS_STAGE_SOFT, 5, channel_table(0.56, 5), caps[k], 2, &res);
    for (int b = 0; b < f.s + f.m; b++) untouched &= f.out[b] == 0x5A;
    printf("cap %d: converged %d, iterations %d, syndrome %d, check passes %d\n", caps[k],
           res.converged, res.iterations, res.synd_weight, res.check_passes);
    CHECK(!res.converged && res.iterations == caps[k] && res.corrected == 0 && untouched &&
              res.synd_weight > 0 && res.check_passes >= 1 && res.check_passes <= caps[k] &&
              res.synd_weight == dgn_syndrome_weight(&f.code, f.s, f.m, f.p, f.hard),
          "cap %d: converged %d iterations %d syndrome %d", caps[k], res.converged,
          res.iterations, res.synd_weight);
  }

  /* below the iterations a frame needs, every cap ends the stage at the cap */
  dgn_vt_init(&vt, 0.46, 5);
  frame_encode(&f, &rng);
  frame_vt(&f, &vt, &rng);
  decode(&spec, &f, DGN_MS_STAGE_SOFT, 5, channel_table(0.46, 5), CAP, 2, &full);
  CHECK(full.converged && full.iterations > 2, "cap: reference frame converged %d in %d",
        full.converged, full.iterations);
  if (full.converged) {
    uint8_t *hard = malloc((size_t)f.len);
    int wrong = 0, failed = 0;
    memcpy(hard, f.hard, (size_t)f.len);
    for (int c = 1; c < full.iterations; c++) {
      decode(&spec, &f, DGN_MS_STAGE_SOFT, 5, channel_table(0.46, 5), c, 2, &res);
      failed += !res.converged;
      wrong += res.iterations != c || (res.converged && memcmp(hard, f.hard, (size_t)f.len) != 0);
    }
    decode(&spec, &f, DGN_MS_STAGE_SOFT, 5, channel_table(0.46, 5), full.iterations, 2, &res);
    wrong += !res.converged || res.iterations != full.iterations || res.corrected != full.corrected;
    printf("caps 1 to %d on a frame that needs %d iterations: %d fail at the cap, %d wrong\n",
           full.iterations, full.iterations, failed, wrong);
    CHECK(wrong == 0 && failed > 0, "caps below the need of a frame");
    free(hard);
  }
  frame_free(&f);
}

/* SOFT COMBINING */
static void test_combining(void) {
  dgn_ms_params_t spec;
  frame_t f;
  dgn_rng_t rng;
  int8_t *value;

  dgn_ms_params_spec(&spec);
  frame_init(&f, 1, SECTOR, META, 0);
  value = malloc(8 * (size_t)f.len);
  dgn_rng_seed(&rng, 1000);

  /* channel value of every bit against its counted region */
  for (int nimg = 2; nimg <= 5; nimg++) {
    uint32_t llr = (uint32_t)dgn_rng_next(&rng);
    int wrong = 0;
    for (int k = 0; k < nimg; k++)
      for (int b = 0; b < f.len; b++) f.reads[k][b] = (uint8_t)dgn_rng_next(&rng);
    dgn_ms_channel(&spec, f.len, DGN_MS_STAGE_SOFT, nimg, (const uint8_t *const *)f.reads, llr, value);
    for (int i = 0; i < 8 * f.len; i++) {
      int region = 0, code;
      for (int k = 0; k < nimg; k++) region += (f.reads[k][i / 8] >> (i % 8)) & 1;
      code = (int)((llr >> (4 * region)) & 0xF);
      wrong += value[i] != (code & 8 ? -spec_llr_mag[code & 7] : spec_llr_mag[code & 7]);
    }
    dgn_ms_channel(&spec, f.len, DGN_MS_STAGE_HARD, nimg, (const uint8_t *const *)f.reads, llr, value);
    for (int i = 0; i < 8 * f.len; i++) {
      int code = (int)((llr >> (4 * (6 + ((f.reads[0][i / 8] >> (i % 8)) & 1)))) & 0xF);
      wrong += value[i] != (code & 8 ? -spec_llr_mag[code & 7] : spec_llr_mag[code & 7]);
    }
    printf("combining %d images: %d channel values wrong\n", nimg, wrong);
    CHECK(wrong == 0, "combining %d images: %d channel values wrong", nimg, wrong);
  }

  /* identical images with the hard codes at regions 0 and n decode as the hard stage */
  for (int nimg = 2; nimg <= 5; nimg++) {
    dgn_vt_t vt;
    dgn_ms_result_t hard_res, soft_res;
    uint8_t *hard = malloc((size_t)f.len);
    uint32_t llr = channel_table(0.50, 1);
    uint32_t merged = ((llr >> 24) & 0xF) | (((llr >> 28) & 0xF) << (4 * nimg)) | (0x3u << 4);
    dgn_vt_init(&vt, 0.40, 1);
    frame_encode(&f, &rng);
    frame_vt(&f, &vt, &rng);
    for (int k = 1; k < nimg; k++) memcpy(f.reads[k], f.reads[0], (size_t)f.len);
    decode(&spec, &f, DGN_MS_STAGE_HARD, nimg, llr, CAP, 2, &hard_res);
    memcpy(hard, f.hard, (size_t)f.len);
    decode(&spec, &f, DGN_MS_STAGE_SOFT, nimg, merged | (llr & 0xFF000000u), CAP, 2, &soft_res);
    CHECK(same_result(&hard_res, &soft_res) && memcmp(hard, f.hard, (size_t)f.len) == 0 &&
              hard_res.iterations > 1,
          "%d identical images differ from the hard stage", nimg);
    free(hard);
  }

  /* more reads recover frames that the hard stage cannot */
  {
    const double sigma = 0.47;
    int hard_ok = 0, soft_ok[DGN_READS_MAX + 1] = {0}, frames = 3;
    for (int n = 0; n < frames; n++) {
      dgn_vt_t vt;
      dgn_ms_result_t res;
      dgn_vt_init(&vt, sigma, 5);
      frame_encode(&f, &rng);
      frame_vt(&f, &vt, &rng);
      decode(&spec, &f, DGN_MS_STAGE_HARD, 1, channel_table(sigma, 5), CAP, 2, &res);
      hard_ok += res.converged && memcmp(f.out, f.info, (size_t)(f.s + f.m)) == 0;
      for (int nimg = 2; nimg <= 5; nimg++) {
        /* reads 0 to n - 1 are the thresholds of an n-read channel */
        dgn_vt_init(&vt, sigma, nimg);
        decode(&spec, &f, DGN_MS_STAGE_SOFT, nimg, channel_table(sigma, nimg), CAP, 2, &res);
        soft_ok[nimg] += res.converged && memcmp(f.out, f.info, (size_t)(f.s + f.m)) == 0;
      }
    }
    printf("sigma %.2f: hard stage corrects %d of %d frames, soft with 2 to 5 images %d %d %d %d\n",
           sigma, hard_ok, frames, soft_ok[2], soft_ok[3], soft_ok[4], soft_ok[5]);
    CHECK(hard_ok < frames && soft_ok[5] == frames && soft_ok[3] >= hard_ok,
          "soft combining does not beat the hard stage");
  }
  free(value);
  frame_free(&f);
}

/* SHORT SOFT-PATH CHECK AGAINST BP */
static void test_against_bp(void) {
  const double sigma[2] = {0.45, 0.48};
  const int frames[2] = {3, 6};
  dgn_ms_params_t spec;
  frame_t f;
  dgn_rng_t rng;
  int errors_bp[2] = {0, 0}, errors_ms[2] = {0, 0}, errors_hard[2] = {0, 0};

  dgn_ms_params_spec(&spec);
  frame_init(&f, 1, SECTOR, META, 0);
  dgn_rng_seed(&rng, 1100);
  for (int k = 0; k < 2; k++) {
    dgn_vt_t vt;
    uint32_t llr = channel_table(sigma[k], 5);
    dgn_vt_init(&vt, sigma[k], 5);
    for (int n = 0; n < frames[k]; n++) {
      dgn_ms_result_t res;
      int iterations, ok;
      frame_encode(&f, &rng);
      frame_vt(&f, &vt, &rng);
      dgn_vt_regions((const uint8_t *const *)f.reads, 5, f.len, f.region);
      dgn_vt_channel_llr(&vt, f.region, f.len, f.llr);
      ok = dgn_bp_decode_llr(&f.code, f.s, f.m, f.p, f.llr, CAP, f.hard, &iterations);
      errors_bp[k] += !ok || memcmp(f.hard, f.image, (size_t)f.len) != 0;
      dgn_ms_decode(&f.code, f.s, f.m, f.p, DGN_MS_STAGE_SOFT, 5, (const uint8_t *const *)f.reads,
                    llr, CAP, DGN_MS_OFFSET_RESET, f.out, &res);
      errors_ms[k] += !res.converged || memcmp(f.out, f.info, (size_t)(f.s + f.m)) != 0;
      dgn_ms_decode(&f.code, f.s, f.m, f.p, DGN_MS_STAGE_HARD, 1, (const uint8_t *const *)f.reads,
                    llr, CAP, DGN_MS_OFFSET_RESET, f.out, &res);
      errors_hard[k] += !res.converged || memcmp(f.out, f.info, (size_t)(f.s + f.m)) != 0;
    }
    printf("sigma %.2f (Eb/N0 %.2f dB), %d frames: frame errors BP %d, soft min-sum %d, hard min-sum %d\n",
           sigma[k], dgn_vt_ebn0(sigma[k], rate_of(&f.code, f.s, f.m)), frames[k], errors_bp[k],
           errors_ms[k], errors_hard[k]);
  }
  CHECK(errors_bp[0] == 0 && errors_ms[0] == 0, "soft path fails at a comfortable noise level");
  CHECK(errors_hard[1] >= errors_ms[1] && errors_ms[1] >= errors_bp[1] && errors_hard[1] > errors_bp[1],
        "frame errors not ordered hard >= soft min-sum >= BP");
  frame_free(&f);
}

/* POST-PROCESSOR */
/* Steps 1 to 3 restated from the specification on the reference form, then the re-decode
   of the reference form from the restated erased channel, against the model */
#define PP_WMAX 16

typedef struct {
  int slot, s, m, p, stage, cap, pp_cap;
  double noise; /* raw BER of the hard stage, sigma of the soft stage */
  uint64_t seed;
} pp_config_t;

typedef struct {
  int frames, listed, same_list, same_input, same_decode, converged, rescued, converged_zero;
  int one_row, all_groups, two_rows_col, partial_kept, punctured_hit;
} pp_tally_t;

/* Channel values of the frame restated: entry 6 + b for a hard read b, entry = number of
   reads of 1 in the soft stage */
static void pp_start(const frame_t *f, int stage, int nimg, uint32_t llr, int8_t *start) {
  int info_bits = 8 * (f->s + f->m), parity_bits = DGN_Z * f->code.mb - f->p;

  for (int c = 0; c < DGN_KB_4K + f->code.mb; c++)
    for (int j = 0; j < DGN_Z; j++) {
      int bit = DGN_Z * (c < DGN_KB_4K ? c : c - DGN_KB_4K) + j, index, entry = 0;
      unsigned code;
      int8_t *q = &start[DGN_Z * c + j];
      if (c < DGN_KB_4K && bit >= info_bits) {
        *q = 63;
        continue;
      }
      if (c >= DGN_KB_4K && bit >= parity_bits) {
        *q = 0;
        continue;
      }
      index = c < DGN_KB_4K ? bit : info_bits + bit;
      if (stage == DGN_MS_STAGE_HARD)
        entry = 6 + ((f->reads[0][index / 8] >> (index % 8)) & 1);
      else
        for (int n = 0; n < nimg; n++) entry += (f->reads[n][index / 8] >> (index % 8)) & 1;
      code = (llr >> (4 * entry)) & 0xF;
      *q = (int8_t)(code & 8 ? -spec_llr_mag[code & 7] : spec_llr_mag[code & 7]);
    }
}

static void pp_frame(const pp_config_t *cfg, frame_t *f, dgn_rng_t *rng, uint32_t *llr) {
  frame_encode(f, rng);
  if (cfg->stage == DGN_MS_STAGE_HARD) {
    memcpy(f->reads[0], f->image, (size_t)f->len);
    dgn_channel_hard(f->reads[0], f->len, cfg->noise, rng);
    *llr = channel_table(0.473, 5);
  } else {
    dgn_vt_t vt;
    dgn_vt_init(&vt, cfg->noise, 5);
    frame_vt(f, &vt, rng);
    *llr = channel_table(cfg->noise, 5);
  }
}

static void pp_compare(const pp_config_t *cfg, frame_t *f, uint32_t llr, pp_tally_t *t) {
  static int8_t start[DGN_NB_MAX * DGN_Z], erased[DGN_NB_MAX * DGN_Z], model_input[DGN_NB_MAX * DGN_Z];
  static ref_rows_t rows;
  static uint8_t ref_hard[DGN_IMAGE_BYTES_4K];
  dgn_ms_params_t spec;
  dgn_ms_pp_t pp = {PP_WMAX, cfg->pp_cap, DGN_MS_PP_ERASE, DGN_MS_PP_ERASE_MAG, 0};
  dgn_ms_result_t res, plain;
  reference_t stage, again;
  int list_row[DGN_MS_PP_LIST_MAX], list_bit[DGN_MS_PP_LIST_MAX], model_row[DGN_MS_PP_LIST_MAX],
      model_bit[DGN_MS_PP_LIST_MAX];
  int listed = 0, weight = 0, count, mb = f->code.mb, info_bits = 8 * (f->s + f->m);
  int parity_bits = DGN_Z * mb - f->p, n_info = dgn_info_cols(f->s, f->m), same;
  int nimg = cfg->stage == DGN_MS_STAGE_HARD ? 1 : 5;

  dgn_ms_params_spec(&spec);
  reference_rows(f, &rows);
  pp_start(f, cfg->stage, nimg, llr, start);

  /* step 1: suspect list from the reference's cap */
  stage = reference_run(&spec, f, cfg->stage, nimg, llr, cfg->cap, 2, start, ref_hard);
  if (stage.converged) return;
  for (int r = 0; r < mb; r++)
    for (int i = 0; i < DGN_Z; i++) {
      int parity = 0;
      for (int k = 0; k < rows.n[r]; k++)
        parity ^= ref_posterior[rows.col[r][k]][(i + rows.shift[r][k]) % DGN_Z] < 0;
      if (parity && listed < DGN_MS_PP_LIST_MAX) {
        list_row[listed] = r;
        list_bit[listed++] = i;
      }
      weight += parity;
    }
  CHECK(weight == stage.weight, "reference weight %d against %d", weight, stage.weight);
  if (weight > PP_WMAX) return;

  /* steps 2 and 3: channel again, then the erase */
  memcpy(erased, start, sizeof(erased));
  for (int n = 0; n < listed; n++) {
    int r = list_row[n], i = list_bit[n], rows_hit[DGN_NB_MAX] = {0};
    for (int k = 0; k < rows.n[r]; k++) {
      int c = rows.col[r][k], j = (i + rows.shift[r][k]) % DGN_Z;
      if (c < DGN_KB_4K && DGN_Z * c + j >= info_bits) {
        t->partial_kept++;
        continue;
      }
      if (c >= DGN_KB_4K && DGN_Z * (c - DGN_KB_4K) + j >= parity_bits) t->punctured_hit++;
      if (erased[DGN_Z * c + j] != 0)
        erased[DGN_Z * c + j] = erased[DGN_Z * c + j] < 0 ? -DGN_MS_PP_ERASE_MAG : DGN_MS_PP_ERASE_MAG;
      rows_hit[c]++;
    }
  }
  {
    int groups = 0, one = listed > 1, two = 0;
    for (int n = 0; n < listed; n++) {
      groups |= 1 << (list_row[n] % DGN_GROUPS);
      one &= list_row[n] == list_row[0];
    }
    for (int a = 0; a < listed && !two; a++)
      for (int b = 0; b < listed && !two; b++) {
        if (list_row[a] == list_row[b]) continue;
        for (int k = 0; k < rows.n[list_row[a]] && !two; k++)
          for (int l = 0; l < rows.n[list_row[b]]; l++)
            two |= rows.col[list_row[a]][k] == rows.col[list_row[b]][l];
      }
    t->one_row += one;
    t->all_groups += groups == 15;
    t->two_rows_col += two;
  }

  /* model */
  dgn_ms_decode_pp_params(&spec, &pp, &f->code, f->s, f->m, f->p, cfg->stage, nimg,
                          (const uint8_t *const *)f->reads, llr, cfg->cap, 2, f->out, f->hard, &res);
  t->frames++;
  t->listed += listed;
  count = dgn_ms_last_list(model_row, model_bit, DGN_MS_PP_LIST_MAX);
  same = count == listed;
  for (int n = 0; same && n < listed; n++) same = model_row[n] == list_row[n] && model_bit[n] == list_bit[n];
  t->same_list += same;
  CHECK(same, "suspect list: model %d entries, restated %d (MB %d, S %d, seed %llu)", count, listed,
        mb, f->s, (unsigned long long)cfg->seed);
  CHECK(res.pp == 1 && res.pp_weight == weight, "post-processor did not run on weight %d", weight);

  same = dgn_ms_last_pp_input(model_input) == 1;
  for (int c = 0; same && c < DGN_KB_4K + mb; c++) {
    if (c >= n_info && c < DGN_KB_4K) continue;
    same = memcmp(&model_input[DGN_Z * c], &erased[DGN_Z * c], DGN_Z) == 0;
  }
  t->same_input += same;
  CHECK(same, "erased channel differs (MB %d, S %d)", mb, f->s);

  /* step 4 on the reference form */
  again = reference_run(&spec, f, cfg->stage, nimg, llr, cfg->pp_cap, 2, erased, ref_hard);
  same = res.converged == again.converged && res.pp_iterations == again.iterations &&
         res.iterations == cfg->cap + again.iterations &&
         res.synd_weight == (again.converged ? 0 : again.weight) &&
         memcmp(ref_hard, f->hard, (size_t)f->len) == 0;
  t->same_decode += same;
  CHECK(same, "re-decode differs from the reference form (model %d/%d/%d, reference %d/%d/%d)",
        res.converged, res.pp_iterations, res.synd_weight, again.converged, again.iterations,
        again.weight);

  CHECK(res.iterations <= cfg->cap + cfg->pp_cap, "ITERATIONS %d above %d + %d", res.iterations,
        cfg->cap, cfg->pp_cap);
  if (res.converged) {
    int zero;
    t->converged++;
    zero = dgn_syndrome_weight(&f->code, f->s, f->m, f->p, f->hard) == 0;
    t->converged_zero += zero;
    t->rescued += memcmp(f->out, f->info, (size_t)(f->s + f->m)) == 0;
    CHECK(zero && res.synd_weight == 0, "post-processed decode converged with a nonzero syndrome");
  }

  /* the public entry point gives the same result, and PP_WMAX = 0 the stage alone */
  {
    dgn_ms_result_t entry;
    dgn_ms_decode_pp(&f->code, f->s, f->m, f->p, cfg->stage, nimg, (const uint8_t *const *)f->reads,
                     llr, cfg->cap, 2, PP_WMAX, cfg->pp_cap, f->out, &entry);
    CHECK(same_result(&entry, &res) && entry.pp == res.pp && entry.pp_iterations == res.pp_iterations,
          "dgn_ms_decode_pp differs from its parameter form");
    dgn_ms_decode_pp(&f->code, f->s, f->m, f->p, cfg->stage, nimg, (const uint8_t *const *)f->reads,
                     llr, cfg->cap, 2, weight - 1, cfg->pp_cap, f->out, &entry);
    dgn_ms_decode(&f->code, f->s, f->m, f->p, cfg->stage, nimg, (const uint8_t *const *)f->reads,
                  llr, cfg->cap, 2, f->out, &plain);
    CHECK(same_result(&entry, &plain) && entry.pp == 0 && entry.pp_weight == 0 &&
              entry.synd_weight == weight,
          "PP_WMAX = w - 1 does not give the stage's own result");
  }
}

/* PP_WMAX = 0 against dgn_ms_decode, results and written bytes */
static int pp_off_same(const pp_config_t *cfg, frame_t *f, uint32_t llr) {
  static uint8_t out_a[DGN_INFO_BYTES_4K], out_b[DGN_INFO_BYTES_4K];
  dgn_ms_result_t a, b;
  int nimg = cfg->stage == DGN_MS_STAGE_HARD ? 1 : 5;
  memset(out_a, 0x5A, sizeof(out_a));
  memset(out_b, 0x5A, sizeof(out_b));
  dgn_ms_decode(&f->code, f->s, f->m, f->p, cfg->stage, nimg, (const uint8_t *const *)f->reads, llr,
                cfg->cap, 2, out_a, &a);
  dgn_ms_decode_pp(&f->code, f->s, f->m, f->p, cfg->stage, nimg, (const uint8_t *const *)f->reads,
                   llr, cfg->cap, 2, 0, cfg->pp_cap, out_b, &b);
  return same_result(&a, &b) && b.pp == 0 && b.pp_weight == 0 && b.pp_iterations == 0 &&
         memcmp(out_a, out_b, sizeof(out_a)) == 0;
}

static void test_post_processor(void) {
  const pp_config_t configs[] = {
      {1, 512, 8, 0, DGN_MS_STAGE_HARD, 3, 20, 0.03, 1200},
      {0, 512, 0, 256, DGN_MS_STAGE_SOFT, 3, 20, 0.58, 1300},
      {2, 1536, 24, 64, DGN_MS_STAGE_HARD, 4, 2, 0.018, 1400},
      {1, SECTOR, META, 0, DGN_MS_STAGE_HARD, 10, 20, 0.0035, 1500},
  };
  const int wanted[] = {8, 6, 6, 2}, tries = 300;
  pp_tally_t t;
  int off_same = 0, off_cases = 0, overflow = 0, converged = 0;

  memset(&t, 0, sizeof(t));
  for (int k = 0; k < (int)(sizeof(configs) / sizeof(configs[0])); k++) {
    const pp_config_t *cfg = &configs[k];
    frame_t f;
    dgn_rng_t rng;
    int found = t.frames;
    frame_init(&f, cfg->slot, cfg->s, cfg->m, cfg->p);
    dgn_rng_seed(&rng, cfg->seed);
    for (int n = 0; n < tries && t.frames - found < wanted[k]; n++) {
      dgn_ms_result_t res;
      uint32_t llr;
      int nimg = cfg->stage == DGN_MS_STAGE_HARD ? 1 : 5;
      pp_frame(cfg, &f, &rng, &llr);
      if (n < 8) {
        off_same += pp_off_same(cfg, &f, llr);
        off_cases++;
      }
      dgn_ms_decode(&f.code, f.s, f.m, f.p, cfg->stage, nimg, (const uint8_t *const *)f.reads, llr,
                    cfg->cap, 2, f.out, &res);
      if (res.converged && !converged) {
        int row, bit;
        converged = 1;
        CHECK(dgn_ms_last_list(&row, &bit, 1) == 0, "suspect list after a converged stage");
      }
      if (!res.converged && res.synd_weight > PP_WMAX && !overflow) {
        int row, bit;
        overflow = 1;
        CHECK(dgn_ms_last_list(&row, &bit, 1) == -1, "suspect list of weight %d not -1", res.synd_weight);
      }
      if (!res.converged && res.synd_weight <= PP_WMAX) pp_compare(cfg, &f, llr, &t);
    }
    CHECK(t.frames - found == wanted[k], "MB %d S %d: %d of %d post-processed frames found",
          f.code.mb, f.s, t.frames - found, wanted[k]);
    frame_free(&f);
  }
  printf("post-processor: %d frames, %d listed checks; list %d, erased channel %d and re-decode %d "
         "identical to the restatement; %d converged (%d to the sent data, %d with a zero syndrome)\n",
         t.frames, t.listed, t.same_list, t.same_input, t.same_decode, t.converged, t.rescued,
         t.converged_zero);
  printf("post-processor geometry: one row %d, every group %d, a column on two listed rows %d, "
         "shortened bits kept %d, punctured bits reached %d; PP_WMAX = 0 identical on %d of %d\n",
         t.one_row, t.all_groups, t.two_rows_col, t.partial_kept, t.punctured_hit, off_same, off_cases);
  CHECK(off_same == off_cases, "PP_WMAX = 0 differs from dgn_ms_decode");
  CHECK(t.all_groups > 0 && t.two_rows_col > 0 && t.partial_kept > 0 && t.punctured_hit > 0,
        "post-processor frames miss a list geometry");
  CHECK(t.converged > 0 && t.converged < t.frames, "re-decodes all converged or all failed");
  CHECK(overflow && converged, "no stage above weight 16 or no converged stage to check the list on");
}

int main(void) {
  clock_t start = clock();

  test_tables();
  test_reference();
  test_clean();
  test_hard_errors();
  test_order();
  test_ties();
  test_fresh();
  test_shortening();
  test_erased();
  test_cap();
  test_combining();
  test_against_bp();
  test_post_processor();

  printf("\n%s: %d failure(s), %.1f s\n", failures ? "FAILED" : "PASSED", failures,
         (double)(clock() - start) / CLOCKS_PER_SEC);
  return failures ? 1 : 0;
}
