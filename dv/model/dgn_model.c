#include "dgn_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgn_base_matrices.h"

/* CODE */
void dgn_code_default(int slot, dgn_code_t *code) {
  memset(code, 0, sizeof(*code));
  code->kb = DGN_KB_4K;
  if (slot < 0 || slot >= DGN_DEFAULT_SLOTS) return;
  code->mb = dgn_default_codes[slot].mb;
  code->m = dgn_default_codes[slot].m;
  code->x = dgn_default_codes[slot].x;
  memcpy(code->row_idx, dgn_default_codes[slot].row_idx, sizeof(dgn_default_codes[slot].row_idx));
  memcpy(code->shift, dgn_default_codes[slot].shift, sizeof(dgn_default_codes[slot].shift));
}

void dgn_code_default_8k(int k, dgn_code_t *code) {
  memset(code, 0, sizeof(*code));
  code->kb = DGN_KB_8K;
  if (k < 0 || k >= DGN_DEFAULT_CODES_8K) return;
  code->mb = dgn_default_codes_8k[k].mb;
  code->m = dgn_default_codes_8k[k].m;
  code->x = dgn_default_codes_8k[k].x;
  memcpy(code->row_idx, dgn_default_codes_8k[k].row_idx, sizeof(dgn_default_codes_8k[k].row_idx));
  memcpy(code->shift, dgn_default_codes_8k[k].shift, sizeof(dgn_default_codes_8k[k].shift));
}

static int kb_valid(int kb) { return kb == DGN_KB_4K || kb == DGN_KB_8K; }

/* A code without a valid size would index past its tables, so the model stops on it. */
static int code_kb(const dgn_code_t *code) {
  if (!kb_valid(code->kb) || code->mb < 0 || code->mb > DGN_MB_MAX) {
    fprintf(stderr, "dgn_model: code with KB %d and MB %d\n", code->kb, code->mb);
    abort();
  }
  return code->kb;
}

/* Circulants of block column c as (row, shift) pairs; returns the column weight */
static int column_circulants(const dgn_code_t *code, int c, int rows[4], int shifts[4]) {
  int kb = code->kb, mb = code->mb;
  if (c < kb) {
    for (int g = 0; g < DGN_GROUPS; g++) {
      rows[g] = 4 * code->row_idx[c][g] + g;
      shifts[g] = code->shift[c][g];
    }
    return 4;
  }
  if (c == kb) {
    rows[0] = 0;
    shifts[0] = code->x & 0xFF;
    rows[1] = code->m;
    shifts[1] = 0;
    rows[2] = mb - 1;
    shifts[2] = code->x & 0xFF;
    return 3;
  }
  if (c < kb + mb) {
    int j = c - kb;
    rows[0] = j - 1;
    shifts[0] = 0;
    rows[1] = j;
    shifts[1] = 0;
    return 2;
  }
  return 0;
}

int dgn_code_check(const dgn_code_t *code) {
  int kb = code->kb, mb = code->mb;
  int weight[DGN_MB_MAX];
  if (!kb_valid(kb)) return 1;
  if (kb == DGN_KB_4K && mb != 12 && mb != 16 && mb != 20) return 1;
  if (kb == DGN_KB_8K && mb != 24 && mb != 32 && mb != 40) return 1;
  if (code->m < 1 || code->m > mb - 2 || (code->m % 4 != 1 && code->m % 4 != 2)) return 2;
  for (int c = 0; c < kb; c++)
    for (int g = 0; g < DGN_GROUPS; g++)
      if (code->row_idx[c][g] >= mb / 4) return 3;
  memset(weight, 0, sizeof(weight));
  for (int c = 0; c < kb + mb; c++) {
    int rows[4], shifts[4];
    int w = column_circulants(code, c, rows, shifts);
    for (int k = 0; k < w; k++) weight[rows[k]]++;
  }
  for (int r = 0; r < mb; r++)
    if (weight[r] > 64) return 4;
  return 0;
}

/* GEOMETRY */
int dgn_info_cols(int s, int m) { return (s + m + DGN_COL_BYTES - 1) / DGN_COL_BYTES; }

int dgn_info_bytes(const dgn_code_t *code) { return code->kb * DGN_COL_BYTES; }

int dgn_geometry_ok(const dgn_code_t *code, int s, int m, int p) {
  int scale = code->kb == DGN_KB_8K ? 2 : 1;
  if (!kb_valid(code->kb)) return 0;
  if (s < 512 || s > 4096 * scale || s % 512) return 0;
  if (m < 0 || m > 64 * scale || m % 8) return 0;
  if (p < 0 || p > DGN_Z || p % 8) return 0;
  return s + m <= dgn_info_bytes(code);
}

int dgn_image_bytes(const dgn_code_t *code, int s, int m, int p) {
  return s + m + DGN_COL_BYTES * code->mb - p / 8;
}

void dgn_sched_unpack(uint32_t reg, uint8_t thresholds[8]) {
  for (int t = 0; t < DGN_BF_SCHED_LEN; t++) thresholds[t] = (uint8_t)((reg >> (3 * t)) & 7);
}

/* CRC-32 */
static uint32_t crc_table[256];
static int crc_table_ready;

static void crc_init(void) {
  for (uint32_t n = 0; n < 256; n++) {
    uint32_t c = n;
    for (int k = 0; k < 8; k++) c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
    crc_table[n] = c;
  }
  crc_table_ready = 1;
}

uint32_t dgn_crc32_update(uint32_t crc, const uint8_t *buf, int len) {
  if (!crc_table_ready) crc_init();
  crc = ~crc;
  for (int i = 0; i < len; i++) crc = crc_table[(crc ^ buf[i]) & 0xFF] ^ (crc >> 8);
  return ~crc;
}

uint32_t dgn_crc32(const uint8_t *buf, int len) { return dgn_crc32_update(0, buf, len); }

/* BIT PLANES */
typedef uint8_t plane_t[DGN_NB_MAX][DGN_Z];
typedef uint8_t rows_t[DGN_MB_MAX][DGN_Z];

typedef struct {
  int s, m, p, kb, mb, n_info, nb;
  plane_t stored; /* 1 for bits held in the image */
} layout_t;

static void layout_init(layout_t *lay, const dgn_code_t *code, int s, int m, int p) {
  lay->s = s;
  lay->m = m;
  lay->p = p;
  lay->kb = code_kb(code);
  lay->mb = code->mb;
  lay->n_info = dgn_info_cols(s, m);
  lay->nb = lay->kb + code->mb;
  memset(lay->stored, 0, sizeof(lay->stored));
  for (int c = 0; c < lay->n_info; c++)
    for (int j = 0; j < DGN_Z; j++) lay->stored[c][j] = (c * DGN_Z + j) < 8 * (s + m);
  for (int q = 0; q < lay->mb; q++)
    for (int j = 0; j < DGN_Z; j++)
      lay->stored[lay->kb + q][j] = (q * DGN_Z + j) < DGN_Z * lay->mb - p;
}

/* Stored image to the codeword plane: shortened and punctured bits are 0 */
static void image_to_plane(const layout_t *lay, const uint8_t *image, plane_t y) {
  int info = lay->s + lay->m;
  int parity_stored = DGN_COL_BYTES * lay->mb - lay->p / 8;
  memset(y, 0, sizeof(plane_t));
  for (int c = 0; c < lay->n_info; c++)
    for (int j = 0; j < DGN_Z; j++) {
      int b = c * DGN_COL_BYTES + j / 8;
      if (b < info) y[c][j] = (image[b] >> (j % 8)) & 1;
    }
  for (int q = 0; q < lay->mb; q++)
    for (int j = 0; j < DGN_Z; j++) {
      int b = q * DGN_COL_BYTES + j / 8;
      if (b < parity_stored) y[lay->kb + q][j] = (image[info + b] >> (j % 8)) & 1;
    }
}

static void syndrome_build(const dgn_code_t *code, const layout_t *lay, plane_t y, rows_t syn) {
  memset(syn, 0, sizeof(rows_t));
  for (int c = 0; c < lay->nb; c++) {
    int rows[4], shifts[4];
    int w;
    if (c >= lay->n_info && c < lay->kb) continue;
    w = column_circulants(code, c, rows, shifts);
    for (int k = 0; k < w; k++)
      for (int i = 0; i < DGN_Z; i++) syn[rows[k]][i] ^= y[c][(i + shifts[k]) % DGN_Z];
  }
}

static int syndrome_popcount(const layout_t *lay, rows_t syn) {
  int n = 0;
  for (int r = 0; r < lay->mb; r++)
    for (int i = 0; i < DGN_Z; i++) n += syn[r][i];
  return n;
}

/* Punctured bits start from the values that satisfy the last parity row */
static void punctured_start(const layout_t *lay, rows_t syn, plane_t flip) {
  int last = lay->nb - 1;
  for (int i = DGN_Z - lay->p; i < DGN_Z; i++) {
    flip[last][i] = syn[lay->mb - 1][i];
    syn[lay->mb - 1][i] ^= flip[last][i];
    syn[lay->mb - 2][i] ^= flip[last][i];
  }
}

int dgn_syndrome_weight(const dgn_code_t *code, int s, int m, int p, const uint8_t *image) {
  static layout_t lay;
  static plane_t y, flip;
  static rows_t syn;
  layout_init(&lay, code, s, m, p);
  image_to_plane(&lay, image, y);
  syndrome_build(code, &lay, y, syn);
  memset(flip, 0, sizeof(flip));
  punctured_start(&lay, syn, flip);
  return syndrome_popcount(&lay, syn);
}

/* ENCODER */
static void rotr_xor(uint8_t *dst, const uint8_t *src, int s) {
  for (int i = 0; i < DGN_Z; i++) dst[i] ^= src[(i + s) % DGN_Z];
}

void dgn_encode(const dgn_code_t *code, int s, int m, int p, const uint8_t *info,
                uint8_t *image) {
  static layout_t lay;
  static plane_t x;
  static rows_t lambda;
  int kb, mb = code->mb;
  int parity_stored;
  uint8_t *par0, *par;

  layout_init(&lay, code, s, m, p);
  kb = lay.kb;
  memset(x, 0, sizeof(x));
  for (int c = 0; c < lay.n_info; c++)
    for (int j = 0; j < DGN_Z; j++) {
      int b = c * DGN_COL_BYTES + j / 8;
      if (b < s + m) x[c][j] = (info[b] >> (j % 8)) & 1;
    }

  /* row sums of the information part */
  memset(lambda, 0, sizeof(lambda));
  for (int c = 0; c < lay.n_info; c++)
    for (int g = 0; g < DGN_GROUPS; g++)
      rotr_xor(lambda[4 * code->row_idx[c][g] + g], x[c], code->shift[c][g]);

  /* accumulation */
  par0 = x[kb];
  for (int r = 0; r < mb; r++)
    for (int i = 0; i < DGN_Z; i++) par0[i] ^= lambda[r][i];
  par = x[kb + 1];
  memcpy(par, lambda[0], DGN_Z);
  rotr_xor(par, par0, code->x & 0xFF);
  for (int j = 1; j <= mb - 2; j++) {
    uint8_t *next = x[kb + j + 1];
    for (int i = 0; i < DGN_Z; i++)
      next[i] = lambda[j][i] ^ x[kb + j][i] ^ (j == code->m ? par0[i] : 0);
  }

  /* stored image */
  memcpy(image, info, (size_t)(s + m));
  parity_stored = DGN_COL_BYTES * mb - p / 8;
  for (int b = 0; b < parity_stored; b++) {
    uint8_t v = 0;
    for (int k = 0; k < 8; k++) v |= (uint8_t)(x[kb + b / 32][8 * (b % 32) + k] << k);
    image[s + m + b] = v;
  }
}

/* BIT-FLIPPING DECODER */
typedef struct {
  int count;
  int col[DGN_BF_LANES * DGN_Z];
  int bit[DGN_BF_LANES * DGN_Z];
} flips_t;

static void flips_apply(const dgn_code_t *code, const flips_t *f, rows_t syn, plane_t flip) {
  for (int k = 0; k < f->count; k++) {
    int rows[4], shifts[4];
    int c = f->col[k], j = f->bit[k];
    int w = column_circulants(code, c, rows, shifts);
    flip[c][j] ^= 1;
    for (int e = 0; e < w; e++) syn[rows[e]][(j - shifts[e] + DGN_Z) % DGN_Z] ^= 1;
  }
}

static int column_active(const layout_t *lay, int c) {
  return c < lay->n_info || (c >= lay->kb && c < lay->nb);
}

void dgn_bf_decode(const dgn_code_t *code, int s, int m, int p, const uint8_t *image,
                   const uint8_t thresholds[8], int cap, uint8_t *out,
                   dgn_bf_result_t *res) {
  static layout_t lay;
  static plane_t y, flip;
  static rows_t syn;
  static flips_t pending, current;
  int words[DGN_BF_WORDS];
  int n_words = 0;
  int t = 0;
  int converged;

  layout_init(&lay, code, s, m, p);
  image_to_plane(&lay, image, y);

  /* load and punctured start */
  syndrome_build(code, &lay, y, syn);
  memset(flip, 0, sizeof(flip));
  punctured_start(&lay, syn, flip);
  converged = syndrome_popcount(&lay, syn) == 0;

  for (int w = 0; w < (lay.nb + DGN_BF_LANES - 1) / DGN_BF_LANES; w++) {
    int active = 0;
    for (int l = 0; l < DGN_BF_LANES; l++) active |= column_active(&lay, DGN_BF_LANES * w + l);
    if (active) words[n_words++] = w;
  }

  /* iterations */
  while (!converged && t < cap) {
    int thr;
    t++;
    thr = thresholds[(t < DGN_BF_SCHED_LEN ? t : DGN_BF_SCHED_LEN) - 1];
    if (thr == 0) thr = 1;
    pending.count = 0;
    for (int k = 0; k < n_words; k++) {
      current.count = 0;
      for (int l = 0; l < DGN_BF_LANES; l++) {
        int c = DGN_BF_LANES * words[k] + l;
        int rows[4], shifts[4];
        int w, tw;
        if (!column_active(&lay, c)) continue;
        w = column_circulants(code, c, rows, shifts);
        /* parity columns flip one vote earlier than information columns */
        tw = c < lay.kb ? thr : thr - 1;
        if (tw < 1) tw = 1;
        for (int j = 0; j < DGN_Z; j++) {
          int u = 0, d;
          if (c < lay.kb && !lay.stored[c][j]) continue;
          for (int e = 0; e < w; e++) u += syn[rows[e]][(j - shifts[e] + DGN_Z) % DGN_Z];
          d = lay.stored[c][j] ? flip[c][j] : 0;
          if (u + d >= tw) {
            current.col[current.count] = c;
            current.bit[current.count] = j;
            current.count++;
          }
        }
      }
      flips_apply(code, &pending, syn, flip);
      pending.count = current.count;
      memcpy(pending.col, current.col, sizeof(int) * (size_t)current.count);
      memcpy(pending.bit, current.bit, sizeof(int) * (size_t)current.count);
    }
    flips_apply(code, &pending, syn, flip);
    converged = syndrome_popcount(&lay, syn) == 0;
  }

  /* results */
  res->converged = converged;
  res->iterations = t;
  res->synd_weight = syndrome_popcount(&lay, syn);
  res->corrected = 0;
  for (int c = 0; c < lay.nb; c++)
    for (int j = 0; j < DGN_Z; j++)
      if (lay.stored[c][j]) res->corrected += flip[c][j];
  for (int b = 0; b < s + m; b++) {
    uint8_t v = 0;
    int c = b / DGN_COL_BYTES, j0 = 8 * (b % DGN_COL_BYTES);
    for (int k = 0; k < 8; k++) v |= (uint8_t)((y[c][j0 + k] ^ flip[c][j0 + k]) << k);
    out[b] = v;
  }
}

/* XOR JOBS */
/* Source 0 is copied, then every later source is folded in, the order of the engine */
uint32_t dgn_xor(int nsrc, const uint8_t *const sources[], int len, uint8_t *out) {
  if (nsrc < 1)
    memset(out, 0, (size_t)len);
  else if (out != sources[0])
    memmove(out, sources[0], (size_t)len);
  for (int k = 1; k < nsrc; k++)
    for (int i = 0; i < len; i++) out[i] ^= sources[k][i];
  return dgn_crc32(out, len);
}

/* READ-THRESHOLD ESTIMATE */
int dgn_ones(const uint8_t *image, int len) {
  int n = 0;
  for (int b = 0; b < len; b++)
    for (uint8_t v = image[b]; v; v &= (uint8_t)(v - 1)) n++;
  return n;
}

void dgn_estimate(const dgn_code_t *code, int s, int m, int p, int nimg,
                  const uint8_t *const images[], dgn_est_t *est) {
  int len = dgn_image_bytes(code, s, m, p);
  memset(est, 0, sizeof(*est));
  est->nimg = nimg;
  est->mb = code->mb;
  est->stored = 8 * len;
  for (int k = 0; k < nimg && k < DGN_EST_IMAGES; k++) {
    est->weight[k] = dgn_syndrome_weight(code, s, m, p, images[k]);
    est->ones[k] = dgn_ones(images[k], len);
  }
  dgn_est_decide(est);
}

static int est_takes_part(const dgn_est_t *est, int k) {
  return k >= 0 && k < est->nimg && ((est->part >> k) & 1);
}

void dgn_est_decide(dgn_est_t *est) {
  int b = est->stored;

  /* images outside the job read as zero */
  for (int k = est->nimg; k < DGN_EST_IMAGES; k++) est->weight[k] = est->ones[k] = 0;

  /* ones band and weight limit */
  est->part = 0;
  est->count = 0;
  for (int k = 0; k < est->nimg; k++) {
    int ones8 = 8 * est->ones[k];
    if (3 * b <= ones8 && ones8 <= 5 * b && est->weight[k] < DGN_EST_WEIGHT_PER_ROW * est->mb) {
      est->part |= 1 << k;
      est->count++;
    }
  }
  est->few = est->count < 3;
  est->first = est->last = est->edge_lo = est->edge_hi = est->offset = 0;
  est->least = DGN_EST_NO_WEIGHT;
  if (est->count == 0) return;

  /* run of least weights */
  for (int k = 0; k < est->nimg; k++)
    if (est_takes_part(est, k) && est->weight[k] < est->least) est->least = est->weight[k];
  est->first = -1;
  for (int k = 0; k < est->nimg && est->first < 0; k++)
    if (est_takes_part(est, k) && est->weight[k] == est->least) est->first = k;
  est->last = est->first;
  while (est_takes_part(est, est->last + 1) && est->weight[est->last + 1] == est->least)
    est->last++;
  est->edge_lo = est->first == 0 || !est_takes_part(est, est->first - 1);
  est->edge_hi = est->last == est->nimg - 1 || !est_takes_part(est, est->last + 1);

  /* vertex of the parabola through the least weight and its neighbours, in eighths */
  if (est->first == est->last && !est->edge_lo && !est->edge_hi) {
    int a = est->weight[est->first - 1], c = est->weight[est->first + 1];
    int d = a - 2 * est->least + c, n = 4 * (a - c);
    int mag = (2 * (n < 0 ? -n : n) + d) / (2 * d);
    est->offset = n < 0 ? -mag : mag;
  }
}

void dgn_est_pack(const dgn_est_t *est, uint8_t record[DGN_EST_RECORD_BYTES]) {
  uint32_t dw[8];

  /* An 8 KiB image can outgrow the record's fields, which keep their 4 KiB widths for now. */
  for (int k = 0; k < DGN_EST_IMAGES; k++)
    if (est->weight[k] > 0x1FFF || est->ones[k] > 0xFFFF || est->stored > 0xFFFF) {
      fprintf(stderr, "dgn_est_pack: image %d does not fit the record\n", k);
      abort();
    }
  memset(dw, 0, sizeof(dw));
  for (int k = 0; k < DGN_EST_IMAGES; k++)
    dw[k] = ((uint32_t)est->weight[k] & 0x1FFFu) | ((uint32_t)est->ones[k] & 0xFFFFu) << 16;
  dw[5] = (uint32_t)est->first & 7u;
  dw[5] |= ((uint32_t)est->last & 7u) << 4;
  dw[5] |= (uint32_t)est->edge_lo << 8;
  dw[5] |= (uint32_t)est->edge_hi << 9;
  dw[5] |= (uint32_t)est->few << 10;
  dw[5] |= ((uint32_t)est->count & 7u) << 12;
  dw[5] |= ((uint32_t)est->part & 0x1Fu) << 16;
  dw[5] |= ((uint32_t)est->offset & 0xFFu) << 24;
  dw[6] = ((uint32_t)est->stored & 0xFFFFu) | ((uint32_t)est->least & 0x1FFFu) << 16;
  for (int k = 0; k < 8; k++)
    for (int j = 0; j < 4; j++) record[4 * k + j] = (uint8_t)(dw[k] >> (8 * j));
}

double dgn_est_position(const dgn_est_t *est) {
  if (est->first == est->last && !est->edge_lo && !est->edge_hi) return est->first + est->offset / 8.0;
  return (est->first + est->last) / 2.0;
}

/* CHANNEL MODEL */
void dgn_rng_seed(dgn_rng_t *rng, uint64_t seed) { rng->state = seed ^ 0x9E3779B97F4A7C15ull; }

uint64_t dgn_rng_next(dgn_rng_t *rng) {
  uint64_t z = (rng->state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

double dgn_rng_uniform(dgn_rng_t *rng) { return (double)(dgn_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0); }

int dgn_channel_hard(uint8_t *image, int len, double ber, dgn_rng_t *rng) {
  int flipped = 0;
  for (int b = 0; b < len; b++)
    for (int k = 0; k < 8; k++)
      if (dgn_rng_uniform(rng) < ber) {
        image[b] ^= (uint8_t)(1u << k);
        flipped++;
      }
  return flipped;
}

void dgn_channel_erased(uint8_t *image, int len) { memset(image, 0xFF, (size_t)len); }
