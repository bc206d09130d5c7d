#include "dgn_ms_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MS_KB DGN_KB_4K /* the min-sum model takes 4 KiB codes only */
#define ROWS_MAX DGN_MB_MAX
#define ROW_EDGES_MAX 64
#define MASK (DGN_Z - 1)

/* TABLES */
static int round_half_up(double v) { return (int)floor(v + 0.5); }

static int clip_max(int v, int max) { return v > max ? max : v; }

void dgn_ms_params_init(dgn_ms_params_t *par, int app_bits, double scale, int linear_minima) {
  double top_edge = 2.0 * atanh(15.0 / 16.0);

  memset(par, 0, sizeof(*par));
  par->app_bits = app_bits;
  par->scale = scale;
  par->linear_minima = linear_minima;
  par->app_max = (1 << (app_bits - 1)) - 1;

  for (int j = 0; j < DGN_MS_LLR_ENTRIES; j++)
    par->llr_mag[j] = clip_max(round_half_up(scale * 2.0 * atanh((2 * j + 1) / 16.0)), par->app_max);

  for (int i = 0; i < DGN_MS_CODES; i++) {
    double edge, value;
    if (linear_minima) {
      edge = i * top_edge / 15.0;
      value = i < 15 ? (i + 0.5) * top_edge / 15.0 : 2.0 * atanh(31.0 / 32.0);
    } else {
      edge = 2.0 * atanh(i / 16.0);
      value = 2.0 * atanh((2 * i + 1) / 32.0);
    }
    par->quant_edge[i] = round_half_up(scale * edge);
    par->dequant[i] = clip_max(round_half_up(scale * value), par->app_max);
    par->dequant_full[i] = par->dequant[i];
  }
}

void dgn_ms_params_spec(dgn_ms_params_t *par) {
  dgn_ms_params_init(par, DGN_MS_APP_BITS, DGN_MS_SCALE, 0);
  dgn_ms_params_limit(par, DGN_MS_MSG_LIMIT);
}

void dgn_ms_params_limit(dgn_ms_params_t *par, int limit) {
  for (int i = 0; i < DGN_MS_CODES; i++) par->dequant[i] = clip_max(par->dequant[i], limit);
}

int dgn_ms_params_candidate(dgn_ms_params_t *par, const char *name) {
  char rule[64];
  int limit;

  dgn_ms_params_init(par, DGN_MS_APP_BITS, DGN_MS_SCALE, 0);
  if (strlen(name) >= sizeof(rule)) return -1;
  strcpy(rule, name);
  for (char *part = strtok(rule, "+"); part; part = strtok(NULL, "+")) {
    if (strcmp(part, "clip") == 0)
      par->sat_rule = DGN_MS_SAT_CLIP;
    else if (strcmp(part, "wide") == 0)
      par->sat_rule = DGN_MS_SAT_WIDE;
    else if (strcmp(part, "hold") == 0)
      par->sat_rule = DGN_MS_SAT_HOLD;
    else if (sscanf(part, "limit%d", &limit) == 1 && limit > 0)
      dgn_ms_params_limit(par, limit);
    else
      return -1;
  }
  return 0;
}

int dgn_ms_code(const dgn_ms_params_t *par, int magnitude) {
  int code = 0;
  for (int i = 1; i < DGN_MS_CODES; i++)
    if (par->quant_edge[i] <= magnitude) code = i;
  return code;
}

int dgn_ms_llr_value(const dgn_ms_params_t *par, unsigned code) {
  int magnitude = par->llr_mag[code & 7];
  return code & 8 ? -magnitude : magnitude;
}

/* CHECK-NODE FOLD */
void dgn_ms_fold_init(dgn_ms_fold_t *fold) {
  fold->min1 = DGN_MS_CODES - 1;
  fold->min2 = DGN_MS_CODES - 1;
  fold->pos = ROW_EDGES_MAX - 1;
  fold->sign = 0;
}

void dgn_ms_fold_edge(dgn_ms_fold_t *fold, int code, int position, int sign) {
  fold->sign ^= sign;
  if (code < fold->min1 || (code == fold->min1 && position < fold->pos)) {
    fold->min2 = fold->min1;
    fold->min1 = code;
    fold->pos = position;
  } else if (code < fold->min2) {
    fold->min2 = code;
  }
}

/* CHANNEL VALUES */
void dgn_ms_channel(const dgn_ms_params_t *par, int len, int stage, int nimg,
                    const uint8_t *const images[], uint32_t llr, int8_t *value) {
  int entry_value[DGN_MS_LLR_ENTRIES];

  for (int e = 0; e < DGN_MS_LLR_ENTRIES; e++)
    entry_value[e] = dgn_ms_llr_value(par, (llr >> (4 * e)) & 0xF);
  if (stage == DGN_MS_STAGE_HARD) nimg = 1;

  for (int b = 0; b < len; b++)
    for (int k = 0; k < 8; k++) {
      int entry;
      if (stage == DGN_MS_STAGE_HARD) {
        entry = 6 + ((images[0][b] >> k) & 1);
      } else {
        entry = 0;
        for (int n = 0; n < nimg; n++) entry += (images[n][b] >> k) & 1;
      }
      value[8 * b + k] = (int8_t)entry_value[entry];
    }
}

/* CODE VIEW */
typedef struct {
  int mb, n_info, rows, edges;
  int row_edges[ROWS_MAX];
  int col[ROWS_MAX][ROW_EDGES_MAX];   /* increasing, so the index is the static position */
  int shift[ROWS_MAX][ROW_EDGES_MAX];
} view_t;

static int column_active(const view_t *v, int c) {
  return c < v->n_info || (c >= MS_KB && c < MS_KB + v->mb);
}

static void view_add(view_t *v, int row, int c, int shift) {
  int k = v->row_edges[row]++;
  v->col[row][k] = c;
  v->shift[row][k] = shift & MASK;
  v->edges++;
}

static void view_build(view_t *v, const dgn_code_t *code, int s, int m) {
  int mb = code->mb;

  memset(v, 0, sizeof(*v));
  v->mb = mb;
  v->rows = mb;
  v->n_info = dgn_info_cols(s, m);

  /* columns in increasing order give the static positions */
  for (int c = 0; c < MS_KB + mb; c++) {
    if (!column_active(v, c)) continue;
    if (c < MS_KB) {
      for (int g = 0; g < DGN_GROUPS; g++) view_add(v, 4 * code->row_idx[c][g] + g, c, code->shift[c][g]);
    } else if (c == MS_KB) {
      int rows[3] = {0, code->m, mb - 1};
      int shifts[3] = {code->x, 0, code->x};
      for (int k = 0; k < 3; k++) view_add(v, rows[k], c, shifts[k]);
    } else {
      view_add(v, c - MS_KB - 1, c, 0);
      view_add(v, c - MS_KB, c, 0);
    }
  }
}

/* DECODER STATE */
typedef struct {
  const dgn_ms_params_t *par;
  int offset;
  view_t view;
  int8_t code_of[128];                    /* magnitude to minima code */
  int8_t q[DGN_NB_MAX][DGN_Z];            /* in the rotation of the last writer */
  int writer[DGN_NB_MAX], writer_pos[DGN_NB_MAX], writer_shift[DGN_NB_MAX];
  uint8_t min1[ROWS_MAX][DGN_Z], min2[ROWS_MAX][DGN_Z], pos[ROWS_MAX][DGN_Z], sign[ROWS_MAX][DGN_Z];
  uint8_t edge_sign[ROWS_MAX][ROW_EDGES_MAX][DGN_Z];
  int fresh[ROWS_MAX];
  long ties, limit_kept;
  dgn_rng_t order_rng;
} state_t;

static state_t st;
static long last_ties, last_limit_kept;
static int trace_info_bits, trace_parity_bits;

/* unsatisfied checks of the latest check pass, and of the last decode's stage */
static int pass_count, pass_row[DGN_MS_PP_LIST_MAX], pass_bit[DGN_MS_PP_LIST_MAX];
static int list_count, list_row[DGN_MS_PP_LIST_MAX], list_bit[DGN_MS_PP_LIST_MAX];
static int pp_input_valid;
static int8_t pp_input[DGN_NB_MAX][DGN_Z];

long dgn_ms_last_ties(void) { return last_ties; }

long dgn_ms_last_limit_kept(void) { return last_limit_kept; }

static int sat(int v, int max) { return v > max ? max : v < -max ? -max : v; }

/* Magnitude of the message of row r to its edge at position k, check bit i */
static int message_magnitude(int r, int k, int i) {
  int code = st.pos[r][i] == k ? st.min2[r][i] : st.min1[r][i];
  int magnitude = st.par->dequant[code] - st.offset;
  return magnitude < 0 ? 0 : magnitude;
}

/* Signed message of column c's last writer at lane i, with the writer's edge sign read from Q */
static int writer_message(int c, int i) {
  int r = st.writer[c], magnitude;
  if (r < 0) return 0;
  magnitude = message_magnitude(r, st.writer_pos[c], i);
  return st.sign[r][i] ^ (st.q[c][i] < 0) ? -magnitude : magnitude;
}

/* Q[c] + R_w in the writer's rotation, saturated at the APP limit, or one bit wider under
   DGN_MS_SAT_WIDE */
static void column_posterior(int c, int8_t *out) {
  int max = st.par->sat_rule == DGN_MS_SAT_WIDE ? 2 * st.par->app_max + 1 : st.par->app_max;
  for (int i = 0; i < DGN_Z; i++) out[i] = (int8_t)sat(st.q[c][i] + writer_message(c, i), max);
}

/* Posteriors of column c that the writer's minimum without its limit would have clipped */
static void count_limit_kept(int c) {
  int r = st.writer[c], k = st.writer_pos[c], max = st.par->app_max;
  if (r < 0) return;
  for (int i = 0; i < DGN_Z; i++) {
    int code = st.pos[r][i] == k ? st.min2[r][i] : st.min1[r][i];
    int full = st.par->dequant_full[code] - st.offset, q = st.q[c][i], w = writer_message(c, i);
    if (full < 0) full = 0;
    if (w < 0) full = -full;
    st.limit_kept += (q + full > max || q + full < -max) && q + w <= max && q + w >= -max;
  }
}

/* TRACE */
static struct {
  FILE *out;
  const uint8_t *sent;
  int shadow[DGN_NB_MAX][DGN_Z]; /* Q without saturation, in the rotation of st.q */
  int iteration;
  long posterior_clips, q_clips, turns, turns_total;
  int first_iteration, first_row, first_col, first_lane, first_real, first_shadow;
  int watch_col, watch_lane;
} trace = {.watch_col = -1};

void dgn_ms_trace_watch(int col, int lane) {
  trace.watch_col = col;
  trace.watch_lane = lane;
}

void dgn_ms_trace(void *out, const uint8_t *sent) {
  trace.out = (FILE *)out;
  trace.sent = sent;
}

static void shuffle(int *list, int n) {
  for (int k = n - 1; k > 0; k--) {
    int j = (int)(dgn_rng_next(&st.order_rng) % (uint64_t)(k + 1));
    int swap = list[k];
    list[k] = list[j];
    list[j] = swap;
  }
}

/* One row of an iteration; returns 1 when its read-time check is not zero */
static int row_update(int r) {
  static dgn_ms_fold_t fold[DGN_Z];
  int8_t posterior[DGN_Z];
  static int shadow_post[DGN_Z], q_before[DGN_Z], w_before[DGN_Z];
  uint8_t check[DGN_Z];
  int order[ROW_EDGES_MAX];
  int n = st.view.row_edges[r], max = st.par->app_max, any = 0;

  for (int i = 0; i < DGN_Z; i++) dgn_ms_fold_init(&fold[i]);
  memset(check, 0, sizeof(check));
  for (int k = 0; k < n; k++) order[k] = k;
  if (st.par->order_seed) shuffle(order, n);

  for (int e = 0; e < n; e++) {
    int k = order[e];
    int c = st.view.col[r][k], s = st.view.shift[r][k];
    int d = (s - st.writer_shift[c]) & MASK;

    column_posterior(c, posterior);
    count_limit_kept(c);
    if (trace.out) {
      for (int i = 0; i < DGN_Z; i++) {
        int w = writer_message(c, i);
        shadow_post[i] = trace.shadow[c][i] + w;
        q_before[i] = st.q[c][i];
        w_before[i] = w;
        trace.posterior_clips += sat(st.q[c][i] + w, max) != st.q[c][i] + w;
      }
    }
    for (int i = 0; i < DGN_Z; i++) {
      int l = posterior[(i + d) & MASK];
      int old = 0, updated, negative;
      check[i] ^= l < 0;
      if (!st.fresh[r]) {
        old = message_magnitude(r, k, i);
        if (st.sign[r][i] ^ st.edge_sign[r][k][i]) old = -old;
      }
      if (st.par->sat_rule == DGN_MS_SAT_HOLD && (l >= max || l <= -max))
        updated = l;
      else
        updated = sat(l - old, max);
      if (trace.out) {
        int exact = shadow_post[(i + d) & MASK] - old;
        trace.q_clips += updated != l - old;
        trace.shadow[c][i] = exact;
        if (c == trace.watch_col && ((i + s) & MASK) == trace.watch_lane)
          fprintf(trace.out, "  iteration %d row %2d: Q %4d + writer %4d = posterior %4d, old %4d, "
                  "stored %4d; unsaturated %4d\n", trace.iteration, r, q_before[(i + d) & MASK],
                  w_before[(i + d) & MASK], l, old, updated, exact);
        if (updated != 0 && exact != 0 && (updated < 0) != (exact < 0)) {
          if (trace.turns_total++ == 0) {
            trace.first_iteration = trace.iteration;
            trace.first_row = r;
            trace.first_col = c;
            trace.first_lane = (i + s) & MASK;
            trace.first_real = updated;
            trace.first_shadow = exact;
          }
          trace.turns++;
        }
      }
      negative = updated < 0;
      st.q[c][i] = (int8_t)updated;
      st.edge_sign[r][k][i] = (uint8_t)negative;
      dgn_ms_fold_edge(&fold[i], st.code_of[negative ? -updated : updated], k, negative);
    }
    st.writer[c] = r;
    st.writer_pos[c] = k;
    st.writer_shift[c] = s;
  }

  /* commit */
  for (int i = 0; i < DGN_Z; i++) {
    st.min1[r][i] = (uint8_t)fold[i].min1;
    st.min2[r][i] = (uint8_t)fold[i].min2;
    st.pos[r][i] = (uint8_t)fold[i].pos;
    st.sign[r][i] = (uint8_t)fold[i].sign;
    st.ties += fold[i].min1 == fold[i].min2;
    any |= check[i];
  }
  st.fresh[r] = 0;
  return any;
}

/* Exact syndrome weight from every column's posterior, no state change. The first
   DGN_MS_PP_LIST_MAX unsatisfied checks are kept in row then bit order. */
static int check_pass(void) {
  static int8_t posterior[DGN_NB_MAX][DGN_Z];
  int weight = 0;

  pass_count = 0;
  for (int c = 0; c < MS_KB + st.view.mb; c++)
    if (column_active(&st.view, c)) column_posterior(c, posterior[c]);
  for (int r = 0; r < st.view.rows; r++) {
    uint8_t check[DGN_Z];
    memset(check, 0, sizeof(check));
    for (int k = 0; k < st.view.row_edges[r]; k++) {
      int c = st.view.col[r][k];
      int d = (st.view.shift[r][k] - st.writer_shift[c]) & MASK;
      for (int i = 0; i < DGN_Z; i++) check[i] ^= posterior[c][(i + d) & MASK] < 0;
    }
    for (int i = 0; i < DGN_Z; i++) {
      if (check[i] && pass_count < DGN_MS_PP_LIST_MAX) {
        pass_row[pass_count] = r;
        pass_bit[pass_count] = i;
        pass_count++;
      }
      weight += check[i];
    }
  }
  return weight;
}

int dgn_ms_last_list(int *row, int *bit, int max) {
  for (int n = 0; n < list_count && n < max; n++) {
    row[n] = list_row[n];
    bit[n] = list_bit[n];
  }
  return list_count;
}

int dgn_ms_last_pp_input(int8_t *q) {
  if (!pp_input_valid) return 0;
  memcpy(q, pp_input, sizeof(pp_input));
  return 1;
}

/* INPUT PASSES */
/* Q of every column from the channel values, no last writers */
static void load_channel(const int8_t *channel, int info_bits, int parity_bits) {
  for (int c = 0; c < MS_KB + st.view.mb; c++) {
    st.writer[c] = -1;
    st.writer_pos[c] = 0;
    st.writer_shift[c] = 0;
    for (int j = 0; j < DGN_Z; j++) {
      int v;
      if (c < MS_KB) {
        int bit = DGN_Z * c + j;
        v = bit < info_bits ? channel[bit] : st.par->app_max;
      } else {
        int bit = DGN_Z * (c - MS_KB) + j;
        v = bit < parity_bits ? channel[info_bits + bit] : 0;
      }
      st.q[c][j] = (int8_t)v;
      trace.shadow[c][j] = v;
    }
  }
}

/* Hard decisions of every stored bit, in stored-image order (8 len bits) */
static void decisions(uint8_t *image, int len, int info_bits, int parity_bits) {
  int8_t posterior[DGN_Z];

  memset(image, 0, (size_t)len);
  for (int c = 0; c < MS_KB + st.view.mb; c++) {
    if (!column_active(&st.view, c)) continue;
    column_posterior(c, posterior);
    for (int j = 0; j < DGN_Z; j++) {
      int bit = DGN_Z * (c < MS_KB ? c : c - MS_KB) + j;
      int index = c < MS_KB ? bit : info_bits + bit;
      if (bit >= (c < MS_KB ? info_bits : parity_bits)) continue;
      if (posterior[(j - st.writer_shift[c]) & MASK] < 0) image[index / 8] |= (uint8_t)(1u << (index % 8));
    }
  }
}

/* Weight, wrong bits of the stored image and the counts of one iteration */
static void trace_iteration(int t) {
  static uint8_t decided[DGN_IMAGE_BYTES_4K];
  int len = (trace_info_bits + trace_parity_bits) / 8;
  int weight = check_pass(), wrong = 0, wrong_info = 0;

  decisions(decided, len, trace_info_bits, trace_parity_bits);
  for (int index = 0; index < 8 * len; index++) {
    if (((decided[index / 8] ^ trace.sent[index / 8]) >> (index % 8)) & 1) {
      wrong++;
      wrong_info += index < trace_info_bits;
    }
  }
  fprintf(trace.out, "iteration %2d: weight %5d, wrong bits %5d (%5d information), posterior clips %6ld, "
          "Q clips %6ld, sign turns %5ld\n", t, weight, wrong, wrong_info, trace.posterior_clips,
          trace.q_clips, trace.turns);
  trace.posterior_clips = trace.q_clips = trace.turns = 0;
}

/* ITERATIONS */
/* Up to cap iterations from the present state. Returns 1 on a zero syndrome, with the
   iterations run in *iterations and the last weight in *weight. */
static int iterate(int cap, int group_rows[DGN_GROUPS][ROWS_MAX / DGN_GROUPS], int *iterations,
                   int *weight, int *passes) {
  int converged = 0, t;

  *weight = 0;
  if (cap < 1) cap = 1;
  for (t = 1; t <= cap; t++) {
    int unsatisfied = 0;
    trace.iteration = t;
    for (int g = 0; g < DGN_GROUPS; g++) {
      int n = st.view.rows / DGN_GROUPS;
      if (st.par->order_seed) shuffle(group_rows[g], n);
      for (int k = 0; k < n; k++) unsatisfied |= row_update(group_rows[g][k]);
    }
    if (trace.out) trace_iteration(t);
    if (unsatisfied && t < cap) continue;
    (*passes)++;
    *weight = check_pass();
    if (*weight == 0) {
      converged = 1;
      break;
    }
    if (t == cap) break;
  }
  if (t > cap) t = cap;
  *iterations = t;
  return converged;
}

/* POST-PROCESSOR ERASE */
/* Natural-order posterior of every active column */
static void natural_posteriors(int8_t (*natural)[DGN_Z]) {
  int8_t posterior[DGN_Z];
  for (int c = 0; c < MS_KB + st.view.mb; c++) {
    if (!column_active(&st.view, c)) continue;
    column_posterior(c, posterior);
    for (int j = 0; j < DGN_Z; j++) natural[c][j] = posterior[(j - st.writer_shift[c]) & MASK];
  }
}

static int magnitude_of(int v) { return v < 0 ? -v : v; }

/* Erased value of a bit with channel value v, which is never a shortened bit */
static int8_t erased(const dgn_ms_pp_t *pp, int v) {
  if (pp->erase_value == 0 || v == 0) return 0;
  return (int8_t)(v < 0 ? -pp->erase_value : pp->erase_value);
}

/* After load_channel: the bits of every listed check lose their channel value, except the
   shortened bits of the partial column, which stay at the saturated 0. */
static void erase_list(const dgn_ms_pp_t *pp, const int8_t (*natural)[DGN_Z], int info_bits) {
  for (int n = 0; n < list_count; n++) {
    int r = list_row[n], i = list_bit[n], edges = st.view.row_edges[r];
    int chosen[ROW_EDGES_MAX];

    for (int k = 0; k < edges; k++) chosen[k] = 1;
    if (pp->erase_least > 0 && pp->erase_least < edges) {
      /* keep the edges-erase_least bits of largest posterior magnitude, lower position first on ties */
      for (int k = 0; k < edges; k++) chosen[k] = 0;
      for (int pick = 0; pick < pp->erase_least; pick++) {
        int best = -1, best_mag = 0;
        for (int k = 0; k < edges; k++) {
          int c = st.view.col[r][k], j = (i + st.view.shift[r][k]) & MASK;
          int mag = magnitude_of(natural[c][j]);
          if (chosen[k]) continue;
          if (best < 0 || mag < best_mag) {
            best = k;
            best_mag = mag;
          }
        }
        chosen[best] = 1;
      }
    }

    for (int k = 0; k < edges; k++) {
      int c = st.view.col[r][k], j = (i + st.view.shift[r][k]) & MASK;
      if (!chosen[k]) continue;
      if (c < MS_KB && DGN_Z * c + j >= info_bits) continue;
      st.q[c][j] = erased(pp, st.q[c][j]);
    }
  }
}

/* DECODE */
static void decode(const dgn_ms_params_t *par, const dgn_ms_pp_t *pp, const dgn_code_t *code,
                   int s, int m, int p, int stage, int nimg, const uint8_t *const images[],
                   uint32_t llr, int cap, int offset, uint8_t *out, uint8_t *hard,
                   dgn_ms_result_t *res) {
  static int8_t channel[8 * DGN_IMAGE_BYTES_4K];
  static uint8_t decided[DGN_IMAGE_BYTES_4K];
  static int8_t natural[DGN_NB_MAX][DGN_Z];
  int len = dgn_image_bytes(code, s, m, p);
  int info_bits = 8 * (s + m), parity_bits = DGN_Z * code->mb - p;
  int converged, t = 0, weight = 0;
  int group_rows[DGN_GROUPS][ROWS_MAX / DGN_GROUPS];

  if (code->kb != MS_KB) {
    fprintf(stderr, "dgn_ms_model: KB %d is not modelled, only the 4 KiB codeword\n", code->kb);
    abort();
  }

  st.par = par;
  st.offset = offset;
  st.ties = 0;
  st.limit_kept = 0;
  pp_input_valid = 0;
  dgn_rng_seed(&st.order_rng, par->order_seed);
  for (int a = 0; a <= par->app_max; a++) st.code_of[a] = (int8_t)dgn_ms_code(par, a);
  view_build(&st.view, code, s, m);
  memset(res, 0, sizeof(*res));
  res->edges = st.view.edges;

  trace_info_bits = info_bits;
  trace_parity_bits = parity_bits;
  trace.turns_total = trace.posterior_clips = trace.q_clips = trace.turns = 0;

  /* stage */
  dgn_ms_channel(par, len, stage, nimg, images, llr, channel);
  load_channel(channel, info_bits, parity_bits);
  for (int r = 0; r < st.view.rows; r++) st.fresh[r] = 1;
  for (int r = 0; r < st.view.rows; r++) group_rows[r % DGN_GROUPS][r / DGN_GROUPS] = r;
  converged = iterate(cap, group_rows, &t, &weight, &res->check_passes);

  /* suspect list */
  list_count = converged ? 0 : weight > DGN_MS_PP_LIST_MAX ? -1 : weight;
  for (int n = 0; n < list_count; n++) {
    list_row[n] = pass_row[n];
    list_bit[n] = pass_bit[n];
  }

  /* post-processor */
  if (pp && !converged && weight > 0 && weight <= pp->wmax && weight <= DGN_MS_PP_LIST_MAX) {
    int more = 0;
    res->pp = 1;
    res->pp_weight = weight;
    if (pp->mode == DGN_MS_PP_ERASE) {
      if (pp->erase_least > 0) natural_posteriors(natural);
      load_channel(channel, info_bits, parity_bits);
      erase_list(pp, (const int8_t (*)[DGN_Z])natural, info_bits);
      memset(pp_input, 0, sizeof(pp_input));
      for (int c = 0; c < MS_KB + st.view.mb; c++)
        if (column_active(&st.view, c)) memcpy(pp_input[c], st.q[c], DGN_Z);
      pp_input_valid = 1;
      for (int r = 0; r < st.view.rows; r++) st.fresh[r] = 1;
    }
    converged = iterate(pp->cap, group_rows, &more, &weight, &res->check_passes);
    res->pp_iterations = more;
    t = (cap < 1 ? 1 : cap) + more;
  }

  /* decisions in natural column order */
  decisions(decided, len, info_bits, parity_bits);
  if (hard) memcpy(hard, decided, (size_t)len);
  for (int index = 0; converged && index < 8 * len; index++) {
    int decision = (decided[index / 8] >> (index % 8)) & 1;
    if (decision != ((images[0][index / 8] >> (index % 8)) & 1)) res->corrected++;
    if (index >= info_bits) continue;
    if (decision)
      out[index / 8] |= (uint8_t)(1u << (index % 8));
    else
      out[index / 8] &= (uint8_t)~(1u << (index % 8));
  }

  res->converged = converged;
  res->iterations = t;
  res->synd_weight = converged ? 0 : weight;
  last_ties = st.ties;
  last_limit_kept = st.limit_kept;
  if (trace.out && trace.turns_total)
    fprintf(trace.out, "first sign turn: iteration %d, row %d, column %d, bit %d: Q %d where the "
            "unsaturated value is %d; %ld turns in all\n", trace.first_iteration, trace.first_row,
            trace.first_col, trace.first_lane, trace.first_real, trace.first_shadow, trace.turns_total);
}

void dgn_ms_decode_params(const dgn_ms_params_t *par, const dgn_code_t *code, int s, int m,
                          int p, int stage, int nimg, const uint8_t *const images[],
                          uint32_t llr, int cap, int offset, uint8_t *out, uint8_t *hard,
                          dgn_ms_result_t *res) {
  decode(par, NULL, code, s, m, p, stage, nimg, images, llr, cap, offset, out, hard, res);
}

void dgn_ms_decode_pp_params(const dgn_ms_params_t *par, const dgn_ms_pp_t *pp,
                             const dgn_code_t *code, int s, int m, int p, int stage, int nimg,
                             const uint8_t *const images[], uint32_t llr, int cap, int offset,
                             uint8_t *out, uint8_t *hard, dgn_ms_result_t *res) {
  decode(par, pp, code, s, m, p, stage, nimg, images, llr, cap, offset, out, hard, res);
}

static const dgn_ms_params_t *spec_params(void) {
  static dgn_ms_params_t spec;
  static int ready;
  if (!ready) {
    dgn_ms_params_spec(&spec);
    ready = 1;
  }
  return &spec;
}

void dgn_ms_decode(const dgn_code_t *code, int s, int m, int p, int stage, int nimg,
                   const uint8_t *const images[], uint32_t llr, int cap, int offset,
                   uint8_t *out, dgn_ms_result_t *res) {
  decode(spec_params(), NULL, code, s, m, p, stage, nimg, images, llr, cap, offset, out, NULL, res);
}

void dgn_ms_decode_pp(const dgn_code_t *code, int s, int m, int p, int stage, int nimg,
                      const uint8_t *const images[], uint32_t llr, int cap, int offset,
                      int pp_wmax, int pp_cap, uint8_t *out, dgn_ms_result_t *res) {
  dgn_ms_pp_t pp = {pp_wmax, pp_cap, DGN_MS_PP_ERASE, DGN_MS_PP_ERASE_MAG, 0};
  decode(spec_params(), pp_wmax > 0 ? &pp : NULL, code, s, m, p, stage, nimg, images, llr, cap,
         offset, out, NULL, res);
}
