#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "dgn_bp.h"
#include "dgn_channel.h"
#include "dgn_model.h"

#define PI 3.14159265358979323846
#define CAP 30
#define READS 5
#define STEP_PER_SIGMA 0.5
#define SECTOR 4096
#define META 64

#include "dgn_check.h"

/* TEST BENCH */
typedef struct {
  dgn_code_t code;
  int s, m, p, len;
  uint8_t *info, *image, *images[DGN_READS_MAX], *region, *hard_llr, *hard_softbit;
  double *llr;
} bench_t;

typedef struct {
  int frames, raw_errors, errors_llr, errors_softbit, mismatches;
  long iterations_llr, iterations_softbit;
} tally_t;

static void bench_init(bench_t *bench, int slot, int s, int m, int p) {
  dgn_code_default(slot, &bench->code);
  bench->s = s;
  bench->m = m;
  bench->p = p;
  bench->len = dgn_image_bytes(&bench->code, s, m, p);
  bench->info = malloc((size_t)(s + m));
  bench->image = malloc((size_t)bench->len);
  for (int k = 0; k < DGN_READS_MAX; k++) bench->images[k] = malloc((size_t)bench->len);
  bench->region = malloc((size_t)(8 * bench->len));
  bench->hard_llr = malloc((size_t)bench->len);
  bench->hard_softbit = malloc((size_t)bench->len);
  bench->llr = malloc(sizeof(double) * (size_t)(8 * bench->len));
}

static void bench_free(bench_t *bench) {
  free(bench->info);
  free(bench->image);
  for (int k = 0; k < DGN_READS_MAX; k++) free(bench->images[k]);
  free(bench->region);
  free(bench->hard_llr);
  free(bench->hard_softbit);
  free(bench->llr);
}

static int popcount8(uint8_t v) {
  int n = 0;
  for (; v; v &= (uint8_t)(v - 1)) n++;
  return n;
}

/* Random sector through the encoder and the threshold-voltage channel; returns raw errors of read 0 */
static int frame_send(bench_t *bench, const dgn_vt_t *vt, dgn_rng_t *rng) {
  int raw = 0;
  for (int b = 0; b < bench->s + bench->m; b++) bench->info[b] = (uint8_t)dgn_rng_next(rng);
  dgn_encode(&bench->code, bench->s, bench->m, bench->p, bench->info, bench->image);
  dgn_vt_read(vt, bench->image, bench->len, rng, bench->images);
  dgn_vt_regions((const uint8_t *const *)bench->images, vt->reads, bench->len, bench->region);
  dgn_vt_channel_llr(vt, bench->region, bench->len, bench->llr);
  for (int b = 0; b < bench->len; b++) raw += popcount8(bench->images[0][b] ^ bench->image[b]);
  return raw;
}

static void frame_decode(bench_t *bench, int cap, tally_t *tally) {
  int iterations_llr, iterations_softbit;
  int ok_llr = dgn_bp_decode_llr(&bench->code, bench->s, bench->m, bench->p, bench->llr, cap,
                                 bench->hard_llr, &iterations_llr);
  int ok_softbit = dgn_bp_decode_softbit(&bench->code, bench->s, bench->m, bench->p, bench->llr,
                                         cap, bench->hard_softbit, &iterations_softbit);
  size_t len = (size_t)bench->len;

  tally->frames++;
  tally->errors_llr += !ok_llr || memcmp(bench->hard_llr, bench->image, len) != 0;
  tally->errors_softbit += !ok_softbit || memcmp(bench->hard_softbit, bench->image, len) != 0;
  tally->mismatches += ok_llr != ok_softbit || iterations_llr != iterations_softbit ||
                       memcmp(bench->hard_llr, bench->hard_softbit, len) != 0;
  tally->iterations_llr += iterations_llr;
  tally->iterations_softbit += iterations_softbit;
}

static tally_t run_point(bench_t *bench, double sigma, int frames, uint64_t seed) {
  dgn_vt_t vt = {sigma, STEP_PER_SIGMA * sigma, READS};
  dgn_rng_t rng;
  tally_t tally;

  memset(&tally, 0, sizeof(tally));
  dgn_rng_seed(&rng, seed);
  for (int f = 0; f < frames; f++) {
    tally.raw_errors += frame_send(bench, &vt, &rng);
    frame_decode(bench, CAP, &tally);
  }
  return tally;
}

/* HARD-ERROR CHANNEL */
static void test_hard_channel(void) {
  const double ber[2] = {1e-3, 1e-2};
  uint8_t buffer[4672];
  dgn_rng_t rng;

  dgn_rng_seed(&rng, 11);
  for (int k = 0; k < 2; k++) {
    long flipped = 0, counted = 0;
    double bits = 0, expected, margin;
    for (int f = 0; f < 100; f++) {
      memset(buffer, 0, sizeof(buffer));
      flipped += dgn_channel_hard(buffer, (int)sizeof(buffer), ber[k], &rng);
      for (size_t b = 0; b < sizeof(buffer); b++) counted += popcount8(buffer[b]);
      bits += 8.0 * sizeof(buffer);
    }
    expected = ber[k] * bits;
    margin = 5.0 * sqrt(expected * (1.0 - ber[k]));
    printf("hard channel: ber %.0e, %.0f bits, %ld errors (expected %.0f +- %.0f)\n", ber[k], bits,
           counted, expected, margin);
    CHECK(flipped == counted, "hard channel reports %ld flips but %ld bits changed", flipped, counted);
    CHECK(fabs(counted - expected) <= margin, "hard channel ber %.0e: %ld errors", ber[k], counted);
  }
}

/* THRESHOLD-VOLTAGE CHANNEL */
/* Simpson integration of the cell density, independent of the erfc form in the model */
static double density_integral(double low, double high, double mean, double sigma) {
  const int steps = 20000;
  double width, sum;
  if (low < mean - 14 * sigma) low = mean - 14 * sigma;
  if (high > mean + 14 * sigma) high = mean + 14 * sigma;
  if (high <= low) return 0.0;
  width = (high - low) / steps;
  sum = 0.0;
  for (int k = 0; k <= steps; k++) {
    double x = (low + k * width - mean) / sigma;
    double weight = (k == 0 || k == steps) ? 1.0 : (k % 2 ? 4.0 : 2.0);
    sum += weight * exp(-0.5 * x * x);
  }
  return sum * width / 3.0 / (sigma * sqrt(2.0 * PI));
}

static void test_region_llr(void) {
  dgn_vt_t vt = {0.49, STEP_PER_SIGMA * 0.49, READS};
  double llr[DGN_REGIONS_MAX], prob0[DGN_REGIONS_MAX], prob1[DGN_REGIONS_MAX];
  double sum0 = 0, sum1 = 0;
  double edges[DGN_REGIONS_MAX + 1] = {INFINITY, 2 * vt.step, vt.step, 0, -vt.step, -2 * vt.step,
                                       -INFINITY};

  dgn_vt_region_llr(&vt, llr);
  dgn_vt_region_prob(&vt, 0, prob0);
  dgn_vt_region_prob(&vt, 1, prob1);
  printf("region llr (sigma %.3f, step %.3f):", vt.sigma, vt.step);
  for (int r = 0; r <= READS; r++) printf(" %.4f", llr[r]);
  printf("\n");

  for (int r = 0; r <= READS; r++) {
    double zero = density_integral(edges[r + 1], edges[r], 1.0, vt.sigma);
    double one = density_integral(edges[r + 1], edges[r], -1.0, vt.sigma);
    sum0 += prob0[r];
    sum1 += prob1[r];
    CHECK(fabs(llr[r] - log(zero / one)) < 1e-6, "region %d llr %.9f, integral gives %.9f", r,
          llr[r], log(zero / one));
    CHECK(fabs(llr[r] + llr[READS - r]) < 1e-9, "region llr not antisymmetric at %d", r);
    if (r > 0) CHECK(llr[r] < llr[r - 1], "region llr not decreasing at %d", r);
  }
  CHECK(fabs(sum0 - 1) < 1e-12 && fabs(sum1 - 1) < 1e-12, "region probabilities sum to %.15f, %.15f",
        sum0, sum1);

  /* three reads use thresholds 0, -d and +d */
  vt.reads = 3;
  dgn_vt_region_llr(&vt, llr);
  CHECK(fabs(llr[0] + llr[3]) < 1e-9 && fabs(llr[1] + llr[2]) < 1e-9 && llr[1] > 0,
        "three-read region llr %.4f %.4f %.4f %.4f", llr[0], llr[1], llr[2], llr[3]);
}

static void test_vt_channel(void) {
  const double sigma = 0.49;
  const int frames = 20;
  dgn_vt_t vt = {sigma, STEP_PER_SIGMA * sigma, READS};
  double prob[2][DGN_REGIONS_MAX], threshold[DGN_READS_MAX];
  long histogram[2][DGN_REGIONS_MAX], bits[2] = {0, 0}, raw = 0, disorder = 0;
  double expected_raw, margin;
  bench_t bench;
  dgn_rng_t rng;

  bench_init(&bench, 1, SECTOR, META, 0);
  dgn_rng_seed(&rng, 21);
  memset(histogram, 0, sizeof(histogram));
  dgn_vt_region_prob(&vt, 0, prob[0]);
  dgn_vt_region_prob(&vt, 1, prob[1]);
  for (int k = 0; k < READS; k++) threshold[k] = dgn_vt_threshold(&vt, k);

  for (int f = 0; f < frames; f++) {
    raw += frame_send(&bench, &vt, &rng);
    for (int i = 0; i < 8 * bench.len; i++) {
      int stored = (bench.image[i / 8] >> (i % 8)) & 1;
      histogram[stored][bench.region[i]]++;
      bits[stored]++;

      /* a read that returned 1 implies 1 from every read at a higher threshold */
      for (int j = 0; j < READS; j++)
        for (int k = 0; k < READS; k++)
          if (threshold[j] < threshold[k] && ((bench.images[j][i / 8] >> (i % 8)) & 1) &&
              !((bench.images[k][i / 8] >> (i % 8)) & 1))
            disorder++;
    }
  }

  expected_raw = (bits[0] + bits[1]) * 0.5 * erfc(1.0 / sigma / sqrt(2.0));
  margin = 5.0 * sqrt(expected_raw);
  printf("vt channel: sigma %.3f, %ld bits, read 0 raw errors %ld (expected %.0f +- %.0f)\n", sigma,
         bits[0] + bits[1], raw, expected_raw, margin);
  CHECK(fabs(raw - expected_raw) <= margin, "vt channel raw errors %ld", raw);
  CHECK(disorder == 0, "%ld reads out of threshold order", disorder);

  for (int stored = 0; stored < 2; stored++) {
    printf("regions of stored %d:", stored);
    for (int r = 0; r <= READS; r++) printf(" %ld", histogram[stored][r]);
    printf("\n");
    for (int r = 0; r <= READS; r++) {
      double expected = bits[stored] * prob[stored][r];
      CHECK(fabs(histogram[stored][r] - expected) <= 5.0 * sqrt(expected) + 1,
            "stored %d region %d: %ld cells, expected %.0f", stored, r, histogram[stored][r],
            expected);
    }
  }

  /* histograms move monotonically from the 0 side to the 1 side */
  for (int r = 1; r <= READS; r++) {
    CHECK(histogram[0][r] <= histogram[0][r - 1], "stored 0 histogram rises at region %d", r);
    CHECK(histogram[1][r] >= histogram[1][r - 1], "stored 1 histogram falls at region %d", r);
    CHECK((double)histogram[0][r] / histogram[1][r] <
              (double)histogram[0][r - 1] / histogram[1][r - 1],
          "measured likelihood ratio not decreasing at region %d", r);
  }
  bench_free(&bench);
}

static void test_vt_layout(void) {
  dgn_vt_t vt = {1e-3, STEP_PER_SIGMA * 1e-3, READS};
  bench_t bench;
  dgn_rng_t rng;
  int same = 1;

  bench_init(&bench, 1, 512, 0, 256);
  dgn_rng_seed(&rng, 31);
  frame_send(&bench, &vt, &rng);
  CHECK(bench.len == 512 + 32 * 16 - 32, "punctured image length %d", bench.len);
  for (int k = 0; k < READS; k++) same &= memcmp(bench.images[k], bench.image, (size_t)bench.len) == 0;
  CHECK(same, "noiseless reads differ from the stored image");
  bench_free(&bench);
}

/* DIRECTED DECODES */
static void test_directed(void) {
  const int geometry[3][3] = {{SECTOR, META, 0}, {SECTOR, META, 256}, {512, 0, 256}};
  const double sigma[3] = {0.30, 0.45, 0.60};

  for (int g = 0; g < 3; g++) {
    bench_t bench;
    dgn_rng_t rng;
    dgn_vt_t vt = {sigma[g], STEP_PER_SIGMA * sigma[g], READS};
    tally_t tally;

    bench_init(&bench, 1, geometry[g][0], geometry[g][1], geometry[g][2]);
    dgn_rng_seed(&rng, 41 + (uint64_t)g);
    memset(&tally, 0, sizeof(tally));
    for (int f = 0; f < 3; f++) {
      tally.raw_errors += frame_send(&bench, &vt, &rng);
      frame_decode(&bench, CAP, &tally);
    }
    printf("directed S=%d M=%d P=%d sigma %.2f: raw errors %d, errors %d/%d, mean iterations %.1f/%.1f\n",
           bench.s, bench.m, bench.p, vt.sigma, tally.raw_errors, tally.errors_llr,
           tally.errors_softbit, (double)tally.iterations_llr / tally.frames,
           (double)tally.iterations_softbit / tally.frames);
    CHECK(tally.errors_llr == 0 && tally.errors_softbit == 0 && tally.mismatches == 0,
          "directed S=%d M=%d P=%d: frame errors %d/%d, mismatches %d", bench.s, bench.m, bench.p,
          tally.errors_llr, tally.errors_softbit, tally.mismatches);
    CHECK(tally.raw_errors > 0 && tally.iterations_llr > 0, "directed case decoded nothing");
    bench_free(&bench);
  }

  /* error-free channel values satisfy the syndrome at once */
  {
    bench_t bench;
    dgn_rng_t rng;
    dgn_vt_t vt = {0.05, STEP_PER_SIGMA * 0.05, READS};
    tally_t tally;
    bench_init(&bench, 1, SECTOR, META, 0);
    dgn_rng_seed(&rng, 51);
    memset(&tally, 0, sizeof(tally));
    frame_send(&bench, &vt, &rng);
    frame_decode(&bench, CAP, &tally);
    CHECK(tally.errors_llr == 0 && tally.errors_softbit == 0 && tally.iterations_llr == 0 &&
              tally.iterations_softbit == 0,
          "clean frame: errors %d/%d, iterations %ld/%ld", tally.errors_llr, tally.errors_softbit,
          tally.iterations_llr, tally.iterations_softbit);
    bench_free(&bench);
  }
}

/* AGREEMENT AND FRAME-ERROR TABLE */
static void test_sweep(int table_frames, int agreement_frames) {
  const double sigma[] = {0.475, 0.480, 0.485, 0.4875, 0.490, 0.495};
  const int points = (int)(sizeof(sigma) / sizeof(sigma[0]));
  const int agreement[2] = {2, 4};
  bench_t bench;
  double rate;

  bench_init(&bench, 1, SECTOR, META, 0);
  rate = 8.0 * (SECTOR + META) / (8.0 * (SECTOR + META) + DGN_Z * bench.code.mb);
  printf("\nBP frame errors, rate %.4f, %d reads, step %.2f sigma, cap %d\n", rate, READS,
         STEP_PER_SIGMA, CAP);
  printf("%7s %8s %9s %7s %9s %9s %9s %9s %10s %8s\n", "sigma", "Eb/N0dB", "raw BER", "frames",
         "FE llr", "FE soft", "FER llr", "FER soft", "iters l/s", "differ");

  for (int k = 0; k < points; k++) {
    int checked = k == agreement[0] || k == agreement[1];
    int frames = checked ? agreement_frames : table_frames;
    clock_t start = clock();
    tally_t t = run_point(&bench, sigma[k], frames, 1000 + (uint64_t)k);
    double seconds = (double)(clock() - start) / CLOCKS_PER_SEC;
    double ebn0 = 10.0 * log10(1.0 / (2.0 * rate * sigma[k] * sigma[k]));

    printf("%7.4f %8.3f %9.2e %7d %9d %9d %9.3f %9.3f %4.1f/%4.1f %8d  (%.0f s)\n", sigma[k], ebn0,
           t.raw_errors / (8.0 * bench.len * t.frames), t.frames, t.errors_llr, t.errors_softbit,
           (double)t.errors_llr / t.frames, (double)t.errors_softbit / t.frames,
           (double)t.iterations_llr / t.frames, (double)t.iterations_softbit / t.frames,
           t.mismatches, seconds);
    fflush(stdout);

    /* identical decisions and iterations on at least 99% of frames, frame errors within 2 */
    if (checked) {
      CHECK(100 * t.mismatches <= t.frames, "sigma %.4f: %d of %d frames differ", sigma[k],
            t.mismatches, t.frames);
      CHECK(abs(t.errors_llr - t.errors_softbit) <= 2, "sigma %.4f: frame errors %d vs %d",
            sigma[k], t.errors_llr, t.errors_softbit);
    }
  }
  bench_free(&bench);
}

int main(int argc, char **argv) {
  int table_frames = argc > 1 ? atoi(argv[1]) : 40;
  int agreement_frames = argc > 2 ? atoi(argv[2]) : 150;

  test_hard_channel();
  test_region_llr();
  test_vt_channel();
  test_vt_layout();
  test_directed();
  test_sweep(table_frames, agreement_frames);

  printf("\n%s: %d failure(s)\n", failures ? "FAILED" : "PASSED", failures);
  return failures ? 1 : 0;
}
