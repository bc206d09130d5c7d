#define _POSIX_C_SOURCE 200809L

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>
#include <unistd.h>

#include "dgn_bp.h"
#include "dgn_channel.h"
#include "dgn_model.h"
#include "dgn_ms_model.h"
#include "workers.h"

#define SLOT 1
#define SECTOR 4096
#define META 64
#define READS 5
#define CAP 30
#define TARGET_FER 1e-2
#define TARGET_GAP_DB 0.25
#define POINTS_MAX 16
#define CONFIGS_MAX 200
#define WORKERS_MAX 64
#define RUN_MS 1
#define RUN_BP 2

/* Defaults chosen from the sweep: channel entries at this many APP units per unit of LLR,
   and MS_OFFSET */
#define DEFAULT_GAIN 1.0
#define DEFAULT_OFFSET 2

/* Largest gap to BP at FER 1e-2 that meets the soft-path target. --gap can only lower it,
   to show that a miss fails the run. */
static double target_gap = TARGET_GAP_DB;

/* DECODER CONFIGURATIONS */
typedef struct {
  dgn_ms_params_t par;
  double gain; /* APP units per unit of LLR when the channel table is chosen */
  int offset;
  int spec;    /* decode through dgn_ms_decode itself */
  char name[96];
} config_t;

typedef struct {
  long frames, errors, iterations;
} tally_t;

static config_t configs[CONFIGS_MAX];
static int n_configs;

static void config_add(int app_bits, double scale, int linear, double gain, int offset) {
  config_t *c = &configs[n_configs++];
  dgn_ms_params_init(&c->par, app_bits, scale, linear);
  c->gain = gain;
  c->offset = offset;
  c->spec = 0;
  snprintf(c->name, sizeof(c->name), "APP %d, scale %.0f, %s, gain %.2f, offset %d",
           app_bits, scale, linear ? "linear" : "soft-bit", gain, offset);
}

/* The built decoder, minima limit included */
static void config_add_spec(double gain, int offset) {
  config_t *c = &configs[n_configs++];
  dgn_ms_params_spec(&c->par);
  c->gain = gain;
  c->offset = offset;
  c->spec = 1;
  snprintf(c->name, sizeof(c->name), "specified, minima limit %d, gain %.2f, offset %d",
           DGN_MS_MSG_LIMIT, gain, offset);
}

/* 1 when a candidate decodes exactly as the built decoder */
static int config_is_spec(const config_t *c) {
  dgn_ms_params_t spec;
  dgn_ms_params_spec(&spec);
  return memcmp(&spec, &c->par, sizeof(spec)) == 0;
}

/* The specified widths under a candidate rule of the saturation study */
static void config_add_candidate(const char *rule, double gain, int offset) {
  config_t *c = &configs[n_configs];
  if (n_configs == CONFIGS_MAX || dgn_ms_params_candidate(&c->par, rule) != 0) {
    fprintf(stderr, "candidate %s: unknown or too many configurations\n", rule);
    exit(2);
  }
  n_configs++;
  c->gain = gain;
  c->offset = offset;
  c->spec = 0;
  snprintf(c->name, sizeof(c->name), "%s, gain %.2f, offset %d", rule, gain, offset);
}

/* FRAMES */
typedef struct {
  dgn_code_t code;
  int len;
  uint8_t *info, *image, *reads[DGN_READS_MAX], *out, *hard, *region;
  double *llr;
} frame_t;

static void frame_init(frame_t *f) {
  dgn_code_default(SLOT, &f->code);
  f->len = dgn_image_bytes(&f->code, SECTOR, META, 0);
  f->info = malloc(SECTOR + META);
  f->image = malloc((size_t)f->len);
  for (int k = 0; k < DGN_READS_MAX; k++) f->reads[k] = malloc((size_t)f->len);
  f->out = malloc(SECTOR + META);
  f->hard = malloc((size_t)f->len);
  f->region = malloc(8 * (size_t)f->len);
  f->llr = malloc(sizeof(double) * 8 * (size_t)f->len);
}

static int ms_frame(const config_t *c, frame_t *f, const dgn_vt_t *vt, long *iterations) {
  uint32_t llr = dgn_vt_llr_table(vt, c->gain, c->par.llr_mag);
  dgn_ms_result_t res;
  if (c->spec)
    dgn_ms_decode(&f->code, SECTOR, META, 0, DGN_MS_STAGE_SOFT, READS,
                  (const uint8_t *const *)f->reads, llr, CAP, c->offset, f->out, &res);
  else
    dgn_ms_decode_params(&c->par, &f->code, SECTOR, META, 0, DGN_MS_STAGE_SOFT, READS,
                         (const uint8_t *const *)f->reads, llr, CAP, c->offset, f->out, NULL, &res);
  *iterations += res.iterations;
  return !res.converged || memcmp(f->out, f->info, SECTOR + META) != 0;
}

static int bp_frame(frame_t *f, const dgn_vt_t *vt, long *iterations) {
  int it, ok;
  dgn_vt_regions((const uint8_t *const *)f->reads, READS, f->len, f->region);
  dgn_vt_channel_llr(vt, f->region, f->len, f->llr);
  ok = dgn_bp_decode_llr(&f->code, SECTOR, META, 0, f->llr, CAP, f->hard, &it);
  *iterations += it;
  return !ok || memcmp(f->hard, f->image, (size_t)f->len) != 0;
}

/* PARALLEL RUN */
/* Frame k of point p comes from its own seed, so the tallies do not depend on the number
   of workers. Each worker adds into its own slice of a shared map. */
static tally_t (*tallies)[POINTS_MAX][CONFIGS_MAX + 1];

typedef struct {
  int workers, points, frames;
  const double *sigma;
  const int *what;
} run_t;

static void worker(int id, void *arg) {
  const run_t *r = arg;
  const double *sigma = r->sigma;
  const int *what = r->what;
  int workers = r->workers, points = r->points, frames = r->frames;
  frame_t f;
  frame_init(&f);
  for (int p = 0; p < points; p++) {
    dgn_vt_t vt;
    dgn_vt_init(&vt, sigma[p], READS);
    for (int k = id; k < frames; k += workers) {
      dgn_rng_t rng;
      tally_t *t = tallies[id][p];
      dgn_rng_seed(&rng, 0x5EED0000ull + 100000ull * (uint64_t)p + (uint64_t)k);
      for (int b = 0; b < SECTOR + META; b++) f.info[b] = (uint8_t)dgn_rng_next(&rng);
      dgn_encode(&f.code, SECTOR, META, 0, f.info, f.image);
      dgn_vt_read(&vt, f.image, f.len, &rng, f.reads);
      for (int c = 0; c < n_configs && (what[p] & RUN_MS); c++) {
        t[c].frames++;
        t[c].errors += ms_frame(&configs[c], &f, &vt, &t[c].iterations);
      }
      if (what[p] & RUN_BP) {
        t[n_configs].frames++;
        t[n_configs].errors += bp_frame(&f, &vt, &t[n_configs].iterations);
      }
    }
  }
}

static void run(const double *sigma, const int *what, int points, int frames) {
  long cores = sysconf(_SC_NPROCESSORS_ONLN);
  int workers = cores < 1 ? 1 : cores > WORKERS_MAX ? WORKERS_MAX : (int)cores;
  const char *env = getenv("MS_WORKERS");
  run_t r = {0, points, frames, sigma, what};

  if (env && atoi(env) > 0 && atoi(env) < workers) workers = atoi(env);
  r.workers = workers;
  tallies = shared_zeroed(sizeof(*tallies) * (size_t)workers);
  printf("%d workers\n", workers);
  fork_workers(workers, worker, &r);
  for (int id = 1; id < workers; id++)
    for (int p = 0; p < points; p++)
      for (int c = 0; c <= n_configs; c++) {
        tallies[0][p][c].frames += tallies[id][p][c].frames;
        tallies[0][p][c].errors += tallies[id][p][c].errors;
        tallies[0][p][c].iterations += tallies[id][p][c].iterations;
      }
}

/* CURVES */
static double rate(void) {
  dgn_code_t code;
  dgn_code_default(SLOT, &code);
  return 8.0 * (SECTOR + META) / (8.0 * (SECTOR + META) + DGN_Z * code.mb);
}

/* Eb/N0 where the curve crosses the target, interpolated in log FER between the two
   points around it; NAN when the points do not bracket it */
static double crossing(const double *sigma, int points, int c) {
  for (int p = 0; p + 1 < points; p++) {
    const tally_t *a = &tallies[0][p][c], *b;
    double fer_a, fer_b, x_a, x_b;
    int q = p + 1;
    while (q < points && tallies[0][q][c].frames == 0) q++;
    if (a->frames == 0 || q == points) continue;
    b = &tallies[0][q][c];
    fer_a = (double)a->errors / a->frames;
    fer_b = (double)b->errors / b->frames;
    x_a = dgn_vt_ebn0(sigma[p], rate());
    x_b = dgn_vt_ebn0(sigma[q], rate());
    /* points run from low to high noise, so FER rises */
    if (fer_a <= TARGET_FER && fer_b >= TARGET_FER) {
      if (fer_a == 0) fer_a = 0.5 / a->frames;
      if (fer_b == fer_a) return x_a;
      return x_a + (x_b - x_a) * (log(TARGET_FER) - log(fer_a)) / (log(fer_b) - log(fer_a));
    }
  }
  return NAN;
}

static void print_crossing(double x) {
  if (isnan(x))
    printf("%9s", "n/a");
  else
    printf("%9.3f", x);
}

static void print_table(const double *sigma, int points, int with_bp) {
  double bp = with_bp ? crossing(sigma, points, n_configs) : NAN;

  printf("\n%-56s", "decoder");
  for (int p = 0; p < points; p++) printf(" %7.3fdB", dgn_vt_ebn0(sigma[p], rate()));
  printf(" %9s %7s\n", "FER 1e-2", "gap dB");
  for (int c = 0; c <= n_configs - !with_bp; c++) {
    double x = crossing(sigma, points, c);
    printf("%-48s", c < n_configs ? configs[c].name : "floating-point BP");
    for (int p = 0; p < points; p++)
      if (tallies[0][p][c].frames)
        printf(" %9.4f", (double)tallies[0][p][c].errors / tallies[0][p][c].frames);
      else
        printf(" %9s", "-");
    printf(" ");
    print_crossing(x);
    if (!isnan(x) && !isnan(bp) && c < n_configs)
      printf(" %7.3f", x - bp);
    printf("\n");
  }
  fflush(stdout);
}

/* SWEEP */
static int sweep(int frames) {
  const double sigma[] = {0.450, 0.460, 0.470, 0.480, 0.490};
  const int points = (int)(sizeof(sigma) / sizeof(sigma[0]));
  const double gains[] = {0.5, 1.0, 2.0, 4.0, 8.0};

  /* specified widths: channel gain and offset */
  for (int g = 0; g < 5; g++)
    for (int offset = 0; offset <= 4; offset++) config_add(7, 8.0, 0, gains[g], offset);
  /* APP width and minima code */
  for (int bits = 5; bits <= 8; bits++)
    for (int linear = 0; linear <= 1; linear++)
      config_add(bits, 8.0, linear, DEFAULT_GAIN, DEFAULT_OFFSET);
  /* tables at a smaller scale, channel at the same scale */
  for (int scale = 2; scale <= 4; scale *= 2)
    for (int offset = 0; offset <= 2; offset++) config_add(7, scale, 0, scale, offset);

  printf("Precision sweep: rate %.4f, S = %d B, M = %d B, %d reads, cap %d, %d frames a point\n",
         rate(), SECTOR, META, READS, CAP, frames);
  {
    int what[POINTS_MAX];
    for (int p = 0; p < points; p++) what[p] = RUN_MS | RUN_BP;
    run(sigma, what, points, frames);
  }
  print_table(sigma, points, 1);
  return 0;
}

/* SOFT-PATH TARGET */
/* Each decoder runs only at the points around its own crossing, because BP costs most */
static const double target_sigma[] = {0.4700, 0.4725, 0.4750, 0.4775, 0.4800, 0.4850};
#define TARGET_POINTS ((int)(sizeof(target_sigma) / sizeof(target_sigma[0])))

/* Prints the gap of one curve and returns 1 when it misses the target or a crossing is
   not bracketed */
static int judge_gap(double ms, double bp) {
  if (isnan(ms) || isnan(bp)) {
    printf("not bracketed (%s%s%s), target %.3f dB: missed", isnan(ms) ? "min-sum" : "",
           isnan(ms) && isnan(bp) ? " and " : "", isnan(bp) ? "BP" : "", target_gap);
    return 1;
  }
  printf("%.3f dB, target %.3f dB: %s", ms - bp, target_gap, ms - bp <= target_gap ? "met" : "missed");
  return ms - bp > target_gap;
}

static void print_fer(const tally_t *t) {
  if (t->frames)
    printf(" %9.4f %6.1f", (double)t->errors / t->frames, (double)t->iterations / t->frames);
  else
    printf(" %9s %6s", "-", "-");
}

static int target(int frames, int check) {
  const int full_what[TARGET_POINTS] = {RUN_MS, RUN_MS, RUN_MS, RUN_MS, RUN_BP, RUN_BP};
  const double quick[] = {0.44, 0.49};
  const int quick_what[] = {RUN_MS | RUN_BP, RUN_MS | RUN_BP};
  const double *sigma = check ? quick : target_sigma;
  const int *what = check ? quick_what : full_what;
  int points = check ? 2 : TARGET_POINTS;
  struct timespec start;
  double seconds, bp, ms;
  int failures = 0;

  clock_gettime(CLOCK_MONOTONIC, &start);
  config_add_spec(DEFAULT_GAIN, DEFAULT_OFFSET);
  printf("Soft path: bit-exact min-sum (minima limit %d, offset %d, channel at %g units per LLR)\n"
         "against BP, rate %.4f, S = %d B, M = %d B, %d reads, cap %d, %d frames a point\n",
         DGN_MS_MSG_LIMIT, DEFAULT_OFFSET, DEFAULT_GAIN, rate(), SECTOR, META, READS, CAP, frames);
  run(sigma, what, points, frames);

  printf("\n%7s %9s %11s %9s %6s %9s %6s\n", "sigma", "Eb/N0 dB", "LLR table", "FER MS", "iter",
         "FER BP", "iter");
  for (int p = 0; p < points; p++) {
    dgn_vt_t vt;
    dgn_vt_init(&vt, sigma[p], READS);
    printf("%7.4f %9.3f  0x%08X", sigma[p], dgn_vt_ebn0(sigma[p], rate()),
           dgn_vt_llr_table(&vt, DEFAULT_GAIN, configs[0].par.llr_mag));
    print_fer(&tallies[0][p][0]);
    print_fer(&tallies[0][p][1]);
    printf("\n");
  }
  seconds = seconds_since(&start);

  if (check) {
    /* both converge at low noise, and the min-sum curve does not lie below BP */
    const tally_t *m0 = &tallies[0][0][0], *b0 = &tallies[0][0][1];
    const tally_t *m1 = &tallies[0][1][0], *b1 = &tallies[0][1][1];
    if (m0->errors || b0->errors) {
      printf("FAIL: frame errors at sigma %.2f (min-sum %ld, BP %ld)\n", sigma[0], m0->errors, b0->errors);
      failures++;
    }
    if (m1->errors < b1->errors || m1->errors == 0) {
      printf("FAIL: curves not ordered at sigma %.2f (min-sum %ld, BP %ld)\n", sigma[1], m1->errors, b1->errors);
      failures++;
    }
    printf("\n%s: %d failure(s), %.1f s\n", failures ? "FAILED" : "PASSED", failures, seconds);
    return failures ? 1 : 0;
  }

  ms = crossing(sigma, points, 0);
  bp = crossing(sigma, points, 1);
  printf("\nFER 1e-2 at Eb/N0: min-sum ");
  print_crossing(ms);
  printf(" dB, BP ");
  print_crossing(bp);
  printf(" dB, gap ");
  failures = judge_gap(ms, bp);
  printf("\nrun time %.0f s\n%s: soft-path target\n", seconds, failures ? "FAILED" : "PASSED");
  return failures;
}

/* SATURATION CANDIDATES */
/* The soft-path target of each candidate at the points of target(), with BP beside them.
   Only the built rule fails the run, and the other rules are a study. */
static int candidates_target(int frames, int n, char **names) {
  const double *full = target_sigma;
  int what[POINTS_MAX];
  double bp;
  struct timespec start;
  int built = 0, built_failures = 0, missed = 0;
  char missed_names[512] = "";

  clock_gettime(CLOCK_MONOTONIC, &start);
  n_configs = 0;
  for (int k = 0; k < n; k++) config_add_candidate(names[k], DEFAULT_GAIN, DEFAULT_OFFSET);
  printf("Saturation candidates, soft path: offset %d, channel at %g units per LLR, rate %.4f, "
         "S = %d B, M = %d B, %d reads, cap %d, %d frames a point\n",
         DEFAULT_OFFSET, DEFAULT_GAIN, rate(), SECTOR, META, READS, CAP, frames);
  for (int p = 0; p < TARGET_POINTS; p++) what[p] = RUN_MS | (p >= 4 ? RUN_BP : 0);
  run(full, what, TARGET_POINTS, frames);
  print_table(full, TARGET_POINTS, 1);
  bp = crossing(full, TARGET_POINTS, n_configs);
  for (int k = 0; k < n; k++) {
    double x = crossing(full, TARGET_POINTS, k);
    int is_spec = config_is_spec(&configs[k]);
    int failed;
    printf("candidate %-10s FER 1e-2 at ", names[k]);
    print_crossing(x);
    printf(" dB, BP ");
    print_crossing(bp);
    printf(" dB, gap ");
    failed = judge_gap(x, bp);
    printf("%s\n", is_spec ? " (built rule)" : "");
    built += is_spec;
    built_failures += is_spec && failed;
    if (failed && strlen(missed_names) + strlen(names[k]) + 2 < sizeof(missed_names)) {
      strcat(missed_names, " ");
      strcat(missed_names, names[k]);
    }
    missed += failed;
  }
  printf("run time %.0f s\n", seconds_since(&start));
  printf("rules that missed or were not bracketed:%s\n", missed ? missed_names : " none");
  if (!built) {
    printf("FAILED: the built rule (limit%d) is not among the candidates, so the soft-path target "
           "was not checked\n", DGN_MS_MSG_LIMIT);
    return 1;
  }
  printf("%s: soft-path target of the built rule\n", built_failures ? "FAILED" : "PASSED");
  return built_failures ? 1 : 0;
}

/* FER of each candidate by channel gain and offset at the two points of the sweep's table */
static void candidates_window(int frames, int n, char **names) {
  const double window[] = {0.450, 0.460, 0.470, 0.480, 0.490};
  const double gains[] = {0.5, 1.0, 2.0, 4.0, 8.0};
  int what[POINTS_MAX];
  struct timespec start;

  clock_gettime(CLOCK_MONOTONIC, &start);
  n_configs = 0;
  for (int k = 0; k < n; k++)
    for (int g = 0; g < 5; g++)
      for (int offset = 0; offset <= 4; offset++) config_add_candidate(names[k], gains[g], offset);
  printf("\nGain and offset window at %.3f dB and %.3f dB, %d frames a point\n",
         dgn_vt_ebn0(window[0], rate()), dgn_vt_ebn0(window[2], rate()), frames);
  for (int p = 0; p < 5; p++) what[p] = p == 0 || p == 2 ? RUN_MS : 0;
  run(window, what, 5, frames);
  for (int k = 0; k < n; k++) {
    printf("\ncandidate %s: FER at the two points by gain (rows) and offset 0 to 4\n", names[k]);
    for (int g = 0; g < 5; g++) {
      printf("gain %4.1f", gains[g]);
      for (int offset = 0; offset <= 4; offset++) {
        const tally_t *a = &tallies[0][0][25 * k + 5 * g + offset];
        const tally_t *b = &tallies[0][2][25 * k + 5 * g + offset];
        printf("  %.3f, %.3f", (double)a->errors / a->frames, (double)b->errors / b->frames);
      }
      printf("\n");
    }
  }
  printf("run time %.0f s\n", seconds_since(&start));
}

/* FRAMES 0 skips the target, WINDOW_FRAMES 0 the window */
static int candidates(int frames, int window_frames, int n, char **names) {
  int failures = 0;
  if (n * 25 > CONFIGS_MAX) {
    fprintf(stderr, "at most %d candidates\n", CONFIGS_MAX / 25);
    return 2;
  }
  if (frames > 0)
    failures = candidates_target(frames, n, names);
  else
    printf("Soft-path target not run (0 frames)\n");
  if (window_frames > 0) candidates_window(window_frames, n, names);
  return failures;
}

int main(int argc, char **argv) {
  const char *program = argv[0];
  const char *mode;
  int frames;

  if (argc > 2 && strcmp(argv[1], "--gap") == 0) {
    char *end;
    target_gap = strtod(argv[2], &end);
    if (*end != '\0' || !(target_gap >= 0.0 && target_gap <= TARGET_GAP_DB)) {
      fprintf(stderr, "--gap: %s is no gap in dB from 0 to %.2f\n", argv[2], TARGET_GAP_DB);
      return 2;
    }
    argc -= 2;
    argv += 2;
  }
  mode = argc > 1 ? argv[1] : "sweep";
  frames = argc > 2 ? atoi(argv[2]) : 0;

  if (strcmp(mode, "sweep") == 0) return sweep(frames > 0 ? frames : 300);
  if (strcmp(mode, "target") == 0) return target(frames > 0 ? frames : 3000, 0);
  if (strcmp(mode, "check") == 0) return target(frames > 0 ? frames : 4, 1);
  if (strcmp(mode, "candidates") == 0 && argc > 4)
    return candidates(frames, atoi(argv[3]), argc - 4, argv + 4);
  fprintf(stderr, "usage: %s [--gap DB] sweep|target|check [frames]\n"
          "       %s [--gap DB] candidates FRAMES WINDOW_FRAMES RULE... (0 frames skip a part)\n"
          "--gap lowers the soft-path target, %.2f dB by default\n", program, program, TARGET_GAP_DB);
  return 2;
}
