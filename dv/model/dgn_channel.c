#include "dgn_channel.h"

#include <math.h>

#define PI 3.14159265358979323846

/* GAUSSIAN NOISE */
double dgn_gauss(dgn_rng_t *rng) {
  double u1 = 1.0 - dgn_rng_uniform(rng);
  double u2 = dgn_rng_uniform(rng);
  return sqrt(-2.0 * log(u1)) * cos(2.0 * PI * u2);
}

/* THRESHOLDS AND REGIONS */
double dgn_vt_threshold(const dgn_vt_t *vt, int read) {
  static const int multiple[DGN_READS_MAX] = {0, -1, 1, -2, 2};
  return multiple[read] * vt->step;
}

/* Upper tail of the standard normal */
static double tail(double x) { return 0.5 * erfc(x / sqrt(2.0)); }

/* P(low <= v < high) for v ~ N(mean, sigma), taken on the side of the mean that avoids
   subtracting two values near 1 */
static double interval(double low, double high, double mean, double sigma) {
  double a = (low - mean) / sigma, b = (high - mean) / sigma;
  if (a >= 0) return tail(a) - tail(b);
  return tail(-b) - tail(-a);
}

static void region_bounds(const dgn_vt_t *vt, int region, double *low, double *high) {
  double sorted[DGN_READS_MAX];
  int n = vt->reads;

  for (int k = 0; k < n; k++) sorted[k] = dgn_vt_threshold(vt, k);
  for (int k = 1; k < n; k++)
    for (int j = k; j > 0 && sorted[j - 1] > sorted[j]; j--) {
      double swap = sorted[j];
      sorted[j] = sorted[j - 1];
      sorted[j - 1] = swap;
    }

  /* region r holds the cells below exactly r thresholds */
  *low = region < n ? sorted[n - region - 1] : -INFINITY;
  *high = region > 0 ? sorted[n - region] : INFINITY;
}

void dgn_vt_region_prob(const dgn_vt_t *vt, int bit, double prob[DGN_REGIONS_MAX]) {
  double mean = bit ? -1.0 : 1.0;
  for (int r = 0; r <= vt->reads; r++) {
    double low, high;
    region_bounds(vt, r, &low, &high);
    prob[r] = interval(low, high, mean, vt->sigma);
  }
}

void dgn_vt_region_llr(const dgn_vt_t *vt, double llr[DGN_REGIONS_MAX]) {
  double zero[DGN_REGIONS_MAX], one[DGN_REGIONS_MAX];
  dgn_vt_region_prob(vt, 0, zero);
  dgn_vt_region_prob(vt, 1, one);
  for (int r = 0; r <= vt->reads; r++) llr[r] = log(zero[r]) - log(one[r]);
}

/* READS */
void dgn_vt_read(const dgn_vt_t *vt, const uint8_t *image, int len, dgn_rng_t *rng,
                 uint8_t *const images[]) {
  double threshold[DGN_READS_MAX];

  for (int k = 0; k < vt->reads; k++) threshold[k] = dgn_vt_threshold(vt, k);
  for (int b = 0; b < len; b++) {
    uint8_t byte[DGN_READS_MAX] = {0};
    for (int j = 0; j < 8; j++) {
      double cell = ((image[b] >> j) & 1 ? -1.0 : 1.0) + vt->sigma * dgn_gauss(rng);
      for (int k = 0; k < vt->reads; k++)
        if (cell < threshold[k]) byte[k] |= (uint8_t)(1u << j);
    }
    for (int k = 0; k < vt->reads; k++) images[k][b] = byte[k];
  }
}

void dgn_vt_regions(const uint8_t *const images[], int count, int len, uint8_t *region) {
  for (int b = 0; b < len; b++)
    for (int j = 0; j < 8; j++) {
      int ones = 0;
      for (int k = 0; k < count; k++) ones += (images[k][b] >> j) & 1;
      region[8 * b + j] = (uint8_t)ones;
    }
}

void dgn_vt_channel_llr(const dgn_vt_t *vt, const uint8_t *region, int len, double *llr) {
  double table[DGN_REGIONS_MAX];
  dgn_vt_region_llr(vt, table);
  for (int i = 0; i < 8 * len; i++) llr[i] = table[region[i]];
}

/* DRIFTED LEVELS */
void dgn_levels_read(const dgn_levels_t *lv, const double *threshold, int reads,
                     const uint8_t *image, int len, dgn_rng_t *rng, uint8_t *const images[]) {
  for (int b = 0; b < len; b++) {
    uint8_t byte[DGN_READS_MAX] = {0};
    for (int j = 0; j < 8; j++) {
      double cell = ((image[b] >> j) & 1 ? -1.0 + lv->d1 : 1.0 + lv->d0) + lv->sigma * dgn_gauss(rng);
      for (int k = 0; k < reads; k++)
        if (cell < threshold[k]) byte[k] |= (uint8_t)(1u << j);
    }
    for (int k = 0; k < reads; k++) images[k][b] = byte[k];
  }
}

double dgn_levels_ber(const dgn_levels_t *lv, double t) {
  return 0.5 * tail((1.0 + lv->d0 - t) / lv->sigma) + 0.5 * tail((t + 1.0 - lv->d1) / lv->sigma);
}

/* The derivative of the error rate is the difference of the two level densities, which are
   equal exactly halfway between the levels when both have the same sigma. */
double dgn_levels_best(const dgn_levels_t *lv) { return 0.5 * ((1.0 + lv->d0) + (-1.0 + lv->d1)); }

/* NOISE LEVELS */
void dgn_vt_init(dgn_vt_t *vt, double sigma, int reads) {
  vt->sigma = sigma;
  vt->step = DGN_VT_STEP_PER_SIGMA * sigma;
  vt->reads = reads;
}

double dgn_vt_ebn0(double sigma, double rate) { return 10.0 * log10(1.0 / (2.0 * rate * sigma * sigma)); }

double dgn_vt_sigma(double ebn0_db, double rate) {
  return sqrt(1.0 / (2.0 * rate * pow(10.0, ebn0_db / 10.0)));
}

/* LLR TABLE */
unsigned dgn_llr_code(double value, const int mag[8]) {
  unsigned best = 0;
  double best_error = INFINITY;
  for (unsigned j = 0; j < 8; j++) {
    double error = fabs(fabs(value) - mag[j]);
    if (error < best_error) {
      best_error = error;
      best = j;
    }
  }
  return value < 0 ? best | 8u : best;
}

uint32_t dgn_vt_llr_table(const dgn_vt_t *vt, double scale, const int mag[8]) {
  double llr[DGN_REGIONS_MAX];
  dgn_vt_t single = *vt;
  uint32_t table = 0;

  dgn_vt_region_llr(vt, llr);
  for (int r = 0; r <= vt->reads; r++) table |= dgn_llr_code(scale * llr[r], mag) << (4 * r);

  single.reads = 1;
  dgn_vt_region_llr(&single, llr);
  table |= dgn_llr_code(scale * llr[0], mag) << 24;
  table |= dgn_llr_code(scale * llr[1], mag) << 28;
  return table;
}
