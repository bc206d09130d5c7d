#include "dgn_bp.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

/* TANNER GRAPH */
typedef struct {
  dgn_code_t code;
  int s, m, p, valid;
  int n_var, n_check, n_edge, max_degree;
  int *check_start; /* n_check + 1 */
  int *check_var;   /* edges in check order */
  int *var_start;   /* n_var + 1 */
  int *var_edge;    /* edges of each variable */
  int *stored;      /* stored bit index, -1 when punctured */
} graph_t;

static graph_t graph;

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
  rows[0] = c - kb - 1;
  shifts[0] = 0;
  rows[1] = c - kb;
  shifts[1] = 0;
  return 2;
}

static void graph_free(void) {
  free(graph.check_start);
  free(graph.check_var);
  free(graph.var_start);
  free(graph.var_edge);
  free(graph.stored);
  memset(&graph, 0, sizeof(graph));
}

/* Shortened bits are left out of the graph. A known zero has tanh(inf/2) = 1, so it changes
   no check message and never needs a message of its own. */
static void graph_build(const dgn_code_t *code, int s, int m, int p) {
  static int var_of[DGN_NB_MAX][DGN_Z];
  static int row_cols[DGN_MB_MAX][DGN_NB_MAX * 4];
  static int row_shifts[DGN_MB_MAX][DGN_NB_MAX * 4];
  int row_count[DGN_MB_MAX];
  int kb = code->kb, mb = code->mb, nb = kb + code->mb, info_bits = 8 * (s + m);
  int edge;

  if (graph.valid && graph.s == s && graph.m == m && graph.p == p &&
      memcmp(&graph.code, code, sizeof(*code)) == 0)
    return;
  graph_free();
  graph.code = *code;
  graph.s = s;
  graph.m = m;
  graph.p = p;

  /* variables */
  graph.stored = malloc(sizeof(int) * (size_t)(nb * DGN_Z));
  for (int c = 0; c < nb; c++)
    for (int j = 0; j < DGN_Z; j++) {
      int bit = DGN_Z * (c < kb ? c : c - kb) + j;
      var_of[c][j] = -1;
      if (c < kb && bit >= info_bits) continue;
      var_of[c][j] = graph.n_var;
      if (c < kb)
        graph.stored[graph.n_var] = bit;
      else
        graph.stored[graph.n_var] = bit < DGN_Z * mb - p ? info_bits + bit : -1;
      graph.n_var++;
    }

  /* circulants by row */
  memset(row_count, 0, sizeof(row_count));
  for (int c = 0; c < nb; c++) {
    int rows[4], shifts[4];
    int w = column_circulants(code, c, rows, shifts);
    for (int k = 0; k < w; k++) {
      row_cols[rows[k]][row_count[rows[k]]] = c;
      row_shifts[rows[k]][row_count[rows[k]]] = shifts[k];
      row_count[rows[k]]++;
    }
  }

  /* edges in check order */
  graph.n_check = mb * DGN_Z;
  graph.n_edge = 0;
  for (int r = 0; r < mb; r++) graph.n_edge += DGN_Z * row_count[r];
  graph.check_start = malloc(sizeof(int) * (size_t)(graph.n_check + 1));
  graph.check_var = malloc(sizeof(int) * (size_t)graph.n_edge);
  edge = 0;
  for (int r = 0; r < mb; r++)
    for (int i = 0; i < DGN_Z; i++) {
      int check = DGN_Z * r + i;
      graph.check_start[check] = edge;
      for (int k = 0; k < row_count[r]; k++) {
        int v = var_of[row_cols[r][k]][(i + row_shifts[r][k]) % DGN_Z];
        if (v >= 0) graph.check_var[edge++] = v;
      }
      if (edge - graph.check_start[check] > graph.max_degree)
        graph.max_degree = edge - graph.check_start[check];
    }
  graph.check_start[graph.n_check] = edge;
  graph.n_edge = edge;

  /* edges by variable */
  graph.var_start = calloc((size_t)graph.n_var + 1, sizeof(int));
  graph.var_edge = malloc(sizeof(int) * (size_t)graph.n_edge);
  for (int e = 0; e < graph.n_edge; e++) graph.var_start[graph.check_var[e] + 1]++;
  for (int v = 0; v < graph.n_var; v++) graph.var_start[v + 1] += graph.var_start[v];
  {
    int *fill = malloc(sizeof(int) * (size_t)graph.n_var);
    memcpy(fill, graph.var_start, sizeof(int) * (size_t)graph.n_var);
    for (int e = 0; e < graph.n_edge; e++) graph.var_edge[fill[graph.check_var[e]]++] = e;
    free(fill);
  }
  graph.valid = 1;
}

static int syndrome_zero(const uint8_t *hard) {
  for (int check = 0; check < graph.n_check; check++) {
    int parity = 0;
    for (int e = graph.check_start[check]; e < graph.check_start[check + 1]; e++)
      parity ^= hard[graph.check_var[e]];
    if (parity) return 0;
  }
  return 1;
}

static double clip(double llr) {
  if (llr > DGN_BP_LLR_CLIP) return DGN_BP_LLR_CLIP;
  if (llr < -DGN_BP_LLR_CLIP) return -DGN_BP_LLR_CLIP;
  return llr;
}

/* phi(x) = -log(tanh(x/2)), its own inverse; phi(0) = inf and phi(inf) = 0 */
static double phi(double x) { return log1p(2.0 / expm1(x)); }

/* Most messages sit at the clip once a frame settles, so phi of the clip is kept */
static double phi_input(double magnitude, double phi_clip) {
  return magnitude == DGN_BP_LLR_CLIP ? phi_clip : phi(magnitude);
}

/* CHECK UPDATES */
/* Extrinsic sums and products use prefix and suffix terms instead of dividing out or
   subtracting the own edge, because an erased edge makes the total infinite or zero. */
static void check_pass_llr(const double *to_check, double *to_var, double *prefix, double *suffix,
                           double *term) {
  double phi_clip = phi(DGN_BP_LLR_CLIP);

  for (int check = 0; check < graph.n_check; check++) {
    int first = graph.check_start[check];
    int degree = graph.check_start[check + 1] - first;
    int negative = 0;

    for (int k = 0; k < degree; k++) {
      double x = to_check[first + k];
      negative ^= x < 0;
      term[k] = phi_input(fabs(x), phi_clip);
    }
    prefix[0] = 0.0;
    for (int k = 0; k < degree; k++) prefix[k + 1] = prefix[k] + term[k];
    suffix[degree] = 0.0;
    for (int k = degree - 1; k >= 0; k--) suffix[k] = suffix[k + 1] + term[k];

    for (int k = 0; k < degree; k++) {
      double magnitude = phi(prefix[k] + suffix[k + 1]);
      int sign = negative ^ (to_check[first + k] < 0);
      to_var[first + k] = sign ? -magnitude : magnitude;
    }
  }
}

static void check_pass_softbit(const double *to_check, double *to_var, double *prefix,
                               double *suffix) {
  for (int check = 0; check < graph.n_check; check++) {
    int first = graph.check_start[check];
    int degree = graph.check_start[check + 1] - first;

    prefix[0] = 1.0;
    for (int k = 0; k < degree; k++) prefix[k + 1] = prefix[k] * to_check[first + k];
    suffix[degree] = 1.0;
    for (int k = degree - 1; k >= 0; k--) suffix[k] = suffix[k + 1] * to_check[first + k];

    for (int k = 0; k < degree; k++) to_var[first + k] = prefix[k] * suffix[k + 1];
  }
}

/* VARIABLE UPDATES */
static void var_pass_llr(const double *channel, const double *to_var, double *to_check,
                         uint8_t *hard) {
  for (int v = 0; v < graph.n_var; v++) {
    double total = channel[v];
    for (int k = graph.var_start[v]; k < graph.var_start[v + 1]; k++)
      total += to_var[graph.var_edge[k]];
    hard[v] = total < 0;
    for (int k = graph.var_start[v]; k < graph.var_start[v + 1]; k++) {
      int e = graph.var_edge[k];
      to_check[e] = clip(total - to_var[e]);
    }
  }
}

static void var_pass_softbit(const double *channel, const double *to_var, double *to_check,
                             uint8_t *hard, double *term) {
  for (int v = 0; v < graph.n_var; v++) {
    int first = graph.var_start[v];
    int degree = graph.var_start[v + 1] - first;
    double total = channel[v];
    for (int k = 0; k < degree; k++) {
      term[k] = 2.0 * atanh(to_var[graph.var_edge[first + k]]);
      total += term[k];
    }
    hard[v] = total < 0;
    for (int k = 0; k < degree; k++)
      to_check[graph.var_edge[first + k]] = tanh(0.5 * clip(total - term[k]));
  }
}

/* DECODER */
static int bp_decode(int softbit, const dgn_code_t *code, int s, int m, int p,
                     const double *channel_llr, int cap, uint8_t *hard_out, int *iterations) {
  double *channel, *to_check, *to_var, *prefix, *suffix, *term;
  uint8_t *hard;
  int converged, t = 0, len;

  graph_build(code, s, m, p);
  channel = malloc(sizeof(double) * (size_t)graph.n_var);
  hard = malloc((size_t)graph.n_var);
  to_check = malloc(sizeof(double) * (size_t)graph.n_edge);
  to_var = malloc(sizeof(double) * (size_t)graph.n_edge);
  prefix = malloc(sizeof(double) * (size_t)(graph.max_degree + 1));
  suffix = malloc(sizeof(double) * (size_t)(graph.max_degree + 1));
  term = malloc(sizeof(double) * (size_t)(graph.max_degree + 1));

  /* channel values and first messages */
  for (int v = 0; v < graph.n_var; v++) {
    channel[v] = graph.stored[v] >= 0 ? channel_llr[graph.stored[v]] : 0.0;
    hard[v] = channel[v] < 0;
    for (int k = graph.var_start[v]; k < graph.var_start[v + 1]; k++) {
      double llr = clip(channel[v]);
      to_check[graph.var_edge[k]] = softbit ? tanh(0.5 * llr) : llr;
    }
  }
  converged = syndrome_zero(hard);

  /* flooding iterations */
  while (!converged && t < cap) {
    t++;
    if (softbit) {
      check_pass_softbit(to_check, to_var, prefix, suffix);
      var_pass_softbit(channel, to_var, to_check, hard, term);
    } else {
      check_pass_llr(to_check, to_var, prefix, suffix, term);
      var_pass_llr(channel, to_var, to_check, hard);
    }
    converged = syndrome_zero(hard);
  }

  /* decoded stored image */
  len = dgn_image_bytes(code, s, m, p);
  memset(hard_out, 0, (size_t)len);
  for (int v = 0; v < graph.n_var; v++)
    if (graph.stored[v] >= 0 && hard[v])
      hard_out[graph.stored[v] / 8] |= (uint8_t)(1u << (graph.stored[v] % 8));
  *iterations = t;

  free(channel);
  free(hard);
  free(to_check);
  free(to_var);
  free(prefix);
  free(suffix);
  free(term);
  return converged;
}

int dgn_bp_decode_llr(const dgn_code_t *code, int s, int m, int p, const double *channel_llr,
                      int cap, uint8_t *hard_out, int *iterations) {
  return bp_decode(0, code, s, m, p, channel_llr, cap, hard_out, iterations);
}

int dgn_bp_decode_softbit(const dgn_code_t *code, int s, int m, int p, const double *channel_llr,
                          int cap, uint8_t *hard_out, int *iterations) {
  return bp_decode(1, code, s, m, p, channel_llr, cap, hard_out, iterations);
}
