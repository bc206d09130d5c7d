#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgn_channel.h"
#include "dgn_model.h"

#define SECTOR 4096
#define META 64
#define READS 5
#define SIGMA 0.35
#define STEP 0.1  /* threshold step, with the two levels 2 apart */
#define FIRST_THRESHOLD (-2 * STEP)
#define CHECK_FRAMES 20
#define SWEEP_FRAMES 1000

/* The sweep samples the weight curve once a step. Taking the least-weight read alone leaves
   at most half a step when that read is the nearer of the two that bracket the best
   threshold, so the refined estimate must do better than half a step on average. Its offset
   is at most half a step, so it stays within one step whenever the least weight comes from
   either bracketing read. */
#define MEAN_BOUND 0.5
#define WORST_BOUND 1.0

/* DRIFT POINTS */
/* Level shifts in the units of the channel model. The best threshold of each stays inside
   the sweep, between its first and last read. */
typedef struct {
  double d0, d1;
} drift_t;

static const drift_t drifts[] = {
    {0.00, 0.00}, {-0.06, -0.02}, {0.05, 0.08}, {-0.15, -0.05}, {0.12, 0.18}, {-0.20, 0.04},
};
#define DRIFTS ((int)(sizeof(drifts) / sizeof(drifts[0])))

typedef struct {
  int frames, few, edge, refined;
  double sum, worst, best_steps, best_ber;
} point_t;

static void run_point(int slot, const drift_t *drift, int frames, dgn_rng_t *rng, point_t *pt) {
  static uint8_t info[DGN_INFO_BYTES_4K], image[DGN_IMAGE_BYTES_4K];
  static uint8_t store[READS][DGN_IMAGE_BYTES_4K];
  uint8_t *reads[READS];
  const uint8_t *images[READS];
  double threshold[READS];
  dgn_levels_t lv = {SIGMA, drift->d0, drift->d1};
  dgn_code_t code;
  double best = dgn_levels_best(&lv);
  int len;

  dgn_code_default(slot, &code);
  len = dgn_image_bytes(&code, SECTOR, META, 0);
  for (int k = 0; k < READS; k++) {
    threshold[k] = FIRST_THRESHOLD + k * STEP;
    reads[k] = store[k];
    images[k] = store[k];
  }
  memset(pt, 0, sizeof(*pt));
  pt->best_steps = (best - FIRST_THRESHOLD) / STEP;
  pt->best_ber = dgn_levels_ber(&lv, best);

  for (int f = 0; f < frames; f++) {
    dgn_est_t est;
    double error;
    for (int b = 0; b < SECTOR + META; b++) info[b] = (uint8_t)dgn_rng_next(rng);
    dgn_encode(&code, SECTOR, META, 0, info, image);
    dgn_levels_read(&lv, threshold, READS, image, len, rng, reads);
    dgn_estimate(&code, SECTOR, META, 0, READS, images, &est);
    error = fabs(dgn_est_position(&est) - pt->best_steps);
    pt->frames++;
    pt->sum += error;
    if (error > pt->worst) pt->worst = error;
    pt->few += est.few;
    pt->edge += est.edge_lo || est.edge_hi;
    pt->refined += est.offset != 0;
  }
}

int main(int argc, char **argv) {
  const char *mode = argc > 1 ? argv[1] : "check";
  int frames = argc > 2 ? atoi(argv[2]) : 0;
  int failures = 0;
  double all_sum = 0, all_worst = 0;
  long all_frames = 0;
  dgn_rng_t rng;

  if (strcmp(mode, "check") && strcmp(mode, "sweep")) {
    fprintf(stderr, "usage: %s check|sweep [frames]\n", argv[0]);
    return 2;
  }
  if (frames <= 0) frames = strcmp(mode, "check") ? SWEEP_FRAMES : CHECK_FRAMES;
  dgn_rng_seed(&rng, 7);
  printf("sigma %.3f, step %.3f, reads at %.2f + k x step for k = 0..4, %d frames a point\n",
         SIGMA, STEP, FIRST_THRESHOLD, frames);

  for (int slot = 0; slot < 3; slot++) {
    dgn_code_t code;
    dgn_code_default(slot, &code);
    for (int d = 0; d < DRIFTS; d++) {
      dgn_levels_t lv = {SIGMA, drifts[d].d0, drifts[d].d1};
      double best = dgn_levels_best(&lv);
      point_t pt;
      double mean;

      /* the best threshold must be a minimum of the exact error rate */
      if (!(dgn_levels_ber(&lv, best) < dgn_levels_ber(&lv, best - 1e-3) &&
            dgn_levels_ber(&lv, best) < dgn_levels_ber(&lv, best + 1e-3))) {
        printf("FAIL: threshold %.4f is not the least error rate of drift %d\n", best, d);
        failures++;
      }

      run_point(slot, &drifts[d], frames, &rng, &pt);
      mean = pt.sum / pt.frames;
      printf("MB %2d d0 %+.2f d1 %+.2f: best threshold %+.3f (%.2f steps from read 0, raw BER %.2e), "
             "mean error %.3f steps, worst %.3f, refined %d, at an edge %d, FEW %d\n",
             code.mb, drifts[d].d0, drifts[d].d1, best, pt.best_steps, pt.best_ber, mean, pt.worst,
             pt.refined, pt.edge, pt.few);
      if (mean >= MEAN_BOUND || pt.worst >= WORST_BOUND) {
        printf("FAIL: MB %d drift %d: mean %.3f and worst %.3f steps, bounds %.2f and %.2f\n",
               code.mb, d, mean, pt.worst, MEAN_BOUND, WORST_BOUND);
        failures++;
      }
      all_sum += pt.sum;
      all_frames += pt.frames;
      if (pt.worst > all_worst) all_worst = pt.worst;
    }
  }
  printf("all points: %ld frames, mean error %.3f steps, worst %.3f\n", all_frames,
         all_sum / all_frames, all_worst);
  printf("%s est_track %s\n", failures ? "FAIL" : "PASS", mode);
  return failures ? 1 : 0;
}
