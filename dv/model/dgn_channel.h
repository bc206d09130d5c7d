#ifndef DGN_CHANNEL_H
#define DGN_CHANNEL_H

#include <stdint.h>

#include "dgn_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define DGN_READS_MAX 5
#define DGN_REGIONS_MAX (DGN_READS_MAX + 1)
#define DGN_VT_STEP_PER_SIGMA 0.5

/* A cell storing 0 sits at +1 and a cell storing 1 at -1 (erased cells read 1). A read
   returns 1 when the cell lies below its threshold. Reads 0 to 4 use thresholds 0, -d, +d,
   -2d and +2d, and the region of a bit is the number of reads that returned 1. */
typedef struct {
  double sigma; /* noise standard deviation */
  double step;  /* threshold step d */
  int reads;    /* 1 to 5 */
} dgn_vt_t;

double dgn_gauss(dgn_rng_t *rng);

double dgn_vt_threshold(const dgn_vt_t *vt, int read);

/* Probability of each region 0..reads for a stored bit value */
void dgn_vt_region_prob(const dgn_vt_t *vt, int bit, double prob[DGN_REGIONS_MAX]);

/* Exact LLR of each region 0..reads, positive toward 0 */
void dgn_vt_region_llr(const dgn_vt_t *vt, double llr[DGN_REGIONS_MAX]);

/* Reads a stored image of len bytes into vt->reads hard images of the same layout */
void dgn_vt_read(const dgn_vt_t *vt, const uint8_t *image, int len, dgn_rng_t *rng,
                 uint8_t *const images[]);

/* Region of every stored bit (index 8b+k) from count images */
void dgn_vt_regions(const uint8_t *const images[], int count, int len, uint8_t *region);

/* Channel LLR of every stored bit from its region */
void dgn_vt_channel_llr(const dgn_vt_t *vt, const uint8_t *region, int len, double *llr);

/* DRIFTED LEVELS */
/* Cells storing 0 sit at +1 + d0 and cells storing 1 at -1 + d1, with noise sigma. Read k
   compares every cell with threshold[k], and a cell below it reads 1. */
typedef struct {
  double sigma, d0, d1;
} dgn_levels_t;

void dgn_levels_read(const dgn_levels_t *lv, const double *threshold, int reads,
                     const uint8_t *image, int len, dgn_rng_t *rng, uint8_t *const images[]);

/* Raw bit error rate of one read at threshold t, zeros and ones equally likely */
double dgn_levels_ber(const dgn_levels_t *lv, double t);

/* Threshold of least raw bit error rate */
double dgn_levels_best(const dgn_levels_t *lv);

/* Channel of a noise level with the threshold step at DGN_VT_STEP_PER_SIGMA */
void dgn_vt_init(dgn_vt_t *vt, double sigma, int reads);

/* Eb/N0 in dB of a noise level at a code rate, and back */
double dgn_vt_ebn0(double sigma, double rate);
double dgn_vt_sigma(double ebn0_db, double rate);

/* 4-bit channel code (sign in bit 3, magnitude index in bits 2:0) whose value
   mag[index], negated for sign 1, lies nearest to value; ties take the smaller magnitude */
unsigned dgn_llr_code(double value, const int mag[8]);

/* LLR table of a noise level: entry r is the code of region r's exact LLR times scale for
   r = 0 to vt->reads, and entries 6 and 7 those of a single read at threshold 0 */
uint32_t dgn_vt_llr_table(const dgn_vt_t *vt, double scale, const int mag[8]);

#ifdef __cplusplus
}
#endif

#endif
