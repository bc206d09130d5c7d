#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgn_model.h"

static int failures;

#define CHECK(cond, ...)            \
  do {                              \
    if (!(cond)) {                  \
      failures++;                   \
      printf("FAIL: " __VA_ARGS__); \
      printf("\n");                 \
    }                               \
  } while (0)

/* INDEPENDENT SYNDROME */
/* Check equations evaluated straight on the byte image of a full, unpunctured codeword. */
static int image_bit(int s, int m, int mb, const uint8_t *image, int col, int bit) {
  int byte;
  if (col < DGN_KB) {
    byte = 32 * col + bit / 8;
    if (byte >= s + m) return 0;
    return (image[byte] >> (bit & 7)) & 1;
  }
  if (col >= DGN_KB + mb) return 0;
  byte = s + m + 32 * (col - DGN_KB) + bit / 8;
  return (image[byte] >> (bit & 7)) & 1;
}

static int syndrome_independent(const dgn_code_t *code, int s, int m, const uint8_t *image) {
  int mb = code->mb;
  int weight = 0;
  for (int r = 0; r < mb; r++)
    for (int i = 0; i < DGN_Z; i++) {
      int v = 0;
      for (int c = 0; c < DGN_KB; c++) {
        int g = r % 4;
        if (4 * code->row_idx[c][g] + g == r)
          v ^= image_bit(s, m, mb, image, c, (i + code->shift[c][g]) % DGN_Z);
      }
      if (r == 0 || r == mb - 1) v ^= image_bit(s, m, mb, image, DGN_KB, (i + code->x) % DGN_Z);
      if (r == code->m) v ^= image_bit(s, m, mb, image, DGN_KB, i);
      if (r >= 1) v ^= image_bit(s, m, mb, image, DGN_KB + r, i);
      if (r + 1 <= mb - 1) v ^= image_bit(s, m, mb, image, DGN_KB + r + 1, i);
      weight += v;
    }
  return weight;
}

/* DUMP FOR THE PYTHON CHECK */
static void dump_case(FILE *f, const dgn_code_t *code, int s, int m, int p, const uint8_t *image,
                      int len, uint32_t crc) {
  fprintf(f, "{\"mb\": %d, \"m\": %d, \"x\": %d, \"row_idx\": [", code->mb, code->m, code->x);
  for (int c = 0; c < DGN_KB; c++)
    fprintf(f, "%s[%d, %d, %d, %d]", c ? ", " : "", code->row_idx[c][0], code->row_idx[c][1],
            code->row_idx[c][2], code->row_idx[c][3]);
  fprintf(f, "], \"shift\": [");
  for (int c = 0; c < DGN_KB; c++)
    fprintf(f, "%s[%d, %d, %d, %d]", c ? ", " : "", code->shift[c][0], code->shift[c][1],
            code->shift[c][2], code->shift[c][3]);
  fprintf(f, "], \"s\": %d, \"meta\": %d, \"p\": %d, \"crc\": %u, \"image\": \"", s, m, p, crc);
  for (int b = 0; b < len; b++) fprintf(f, "%02x", image[b]);
  fprintf(f, "\"}\n");
}

static void random_bytes(dgn_rng_t *rng, uint8_t *buf, int len) {
  for (int b = 0; b < len; b++) buf[b] = (uint8_t)dgn_rng_next(rng);
}

/* CRC */
static void test_crc(void) {
  static const uint8_t digits[] = "123456789";
  uint8_t zeros[64];
  memset(zeros, 0, sizeof(zeros));
  CHECK(dgn_crc32(digits, 9) == 0xCBF43926u, "crc32 check value %08x", dgn_crc32(digits, 9));
  CHECK(dgn_crc32(zeros, 0) == 0, "crc32 of nothing");
  CHECK(dgn_crc32(zeros, 32) == 0x190A55ADu, "crc32 of 32 zeros %08x", dgn_crc32(zeros, 32));
  CHECK(dgn_crc32_update(dgn_crc32(digits, 4), digits + 4, 5) == 0xCBF43926u, "crc32 chaining");
}

/* ENCODER */
static void test_encode(FILE *dump, dgn_rng_t *rng) {
  static uint8_t info[DGN_INFO_BYTES], image[DGN_IMAGE_BYTES_MAX], full[DGN_IMAGE_BYTES_MAX];
  int cases = 0;
  for (int slot = 0; slot < 3; slot++) {
    dgn_code_t code;
    dgn_code_default(slot, &code);
    CHECK(dgn_code_check(&code) == 0, "default slot %d rejected (%d)", slot, dgn_code_check(&code));
    for (int n = 0; n < 40; n++) {
      int size = n < 8 ? n : (int)(dgn_rng_next(rng) % 8);
      int mq = n < 9 ? n : (int)(dgn_rng_next(rng) % 9);
      int pq = n == 0 ? 32 : n == 1 ? 0 : (int)(dgn_rng_next(rng) % 33);
      int s = 512 * (size + 1), m = 8 * mq, p = 8 * pq;
      int len = dgn_image_bytes(&code, s, m, p);
      int wt, wt_full;
      random_bytes(rng, info, s + m);
      dgn_encode(&code, s, m, p, info, image);
      dgn_encode(&code, s, m, 0, info, full);
      wt = dgn_syndrome_weight(&code, s, m, p, image);
      wt_full = syndrome_independent(&code, s, m, full);
      CHECK(wt == 0, "slot %d S %d M %d P %d: syndrome weight %d", slot, s, m, p, wt);
      CHECK(wt_full == 0, "slot %d S %d M %d: independent syndrome weight %d", slot, s, m, wt_full);
      CHECK(memcmp(image, full, (size_t)len) == 0, "slot %d P %d: image is not a prefix", slot, p);
      CHECK(memcmp(image, info, (size_t)(s + m)) == 0, "slot %d: info part not systematic", slot);
      if (dump && n < 4) {
        dump_case(dump, &code, s, m, p, image, len, dgn_crc32(info, s + m));
        dump_case(dump, &code, s, m, 0, full, dgn_image_bytes(&code, s, m, 0), dgn_crc32(info, s + m));
      }
      cases++;
    }
  }
  printf("encoder: %d geometries checked for zero syndrome\n", cases);
}

/* DECODER EDGE CASES */
static void test_decode_edges(dgn_rng_t *rng) {
  static uint8_t info[DGN_INFO_BYTES], image[DGN_IMAGE_BYTES_MAX], out[DGN_INFO_BYTES];
  uint8_t thr[8];
  dgn_bf_result_t res;
  dgn_code_t code;
  dgn_sched_unpack(0x6DB6E4u, thr); /* 4, 4, then 3 */
  CHECK(thr[0] == 4 && thr[1] == 4 && thr[2] == 3 && thr[7] == 3, "schedule unpack");
  for (int slot = 0; slot < 3; slot++) {
    int s = 4096, m = 64, p = 256;
    int len;
    dgn_code_default(slot, &code);
    len = dgn_image_bytes(&code, s, m, p);

    /* clean image */
    random_bytes(rng, info, s + m);
    dgn_encode(&code, s, m, p, info, image);
    dgn_bf_decode(&code, s, m, p, image, thr, 20, out, &res);
    CHECK(res.converged && res.iterations == 0 && res.corrected == 0 && res.synd_weight == 0,
          "slot %d clean: conv %d it %d corr %d", slot, res.converged, res.iterations, res.corrected);
    CHECK(memcmp(out, info, (size_t)(s + m)) == 0, "slot %d clean: output differs", slot);

    /* clean image, no puncturing */
    dgn_encode(&code, s, m, 0, info, image);
    dgn_bf_decode(&code, s, m, 0, image, thr, 20, out, &res);
    CHECK(res.converged && res.iterations == 0, "slot %d clean unpunctured", slot);

    /* one error in data, one in parity: the data bit flips in iteration 1 (T = 4), the
       weight-2 parity bit needs T - 1 <= 2, so it flips in iteration 3 (T = 3) */
    image[100] ^= 0x10;
    image[dgn_image_bytes(&code, s, m, 0) - 1] ^= 0x01;
    dgn_bf_decode(&code, s, m, 0, image, thr, 20, out, &res);
    CHECK(res.converged && res.iterations == 3 && res.corrected == 2 &&
              memcmp(out, info, (size_t)(s + m)) == 0,
          "slot %d two errors: conv %d it %d corr %d", slot, res.converged, res.iterations,
          res.corrected);

    /* erased sector */
    dgn_channel_erased(image, len);
    dgn_bf_decode(&code, s, m, p, image, thr, 20, out, &res);
    printf("erased sector slot %d: converged %d iterations %d corrected %d syndrome %d\n", slot,
           res.converged, res.iterations, res.corrected, res.synd_weight);
    CHECK(res.converged || res.iterations == 20, "slot %d erased: stopped early unconverged", slot);

    /* shortest sector, partial last column */
    s = 512;
    m = 8;
    random_bytes(rng, info, s + m);
    dgn_encode(&code, s, m, 0, info, image);
    image[3] ^= 0x80;
    dgn_bf_decode(&code, s, m, 0, image, thr, 20, out, &res);
    CHECK(res.converged && res.corrected == 1 && memcmp(out, info, (size_t)(s + m)) == 0,
          "slot %d short: conv %d corr %d", slot, res.converged, res.corrected);

    /* shortest sector, full puncturing, clean */
    dgn_encode(&code, s, m, 256, info, image);
    dgn_bf_decode(&code, s, m, 256, image, thr, 20, out, &res);
    CHECK(res.converged && res.iterations == 0 && memcmp(out, info, (size_t)(s + m)) == 0,
          "slot %d short punctured clean", slot);
  }
}

/* DECODER AT RAW BER */
static void run_ber(dgn_rng_t *rng, int slot, const char *sched, int frames, double ber, int p) {
  static uint8_t info[DGN_INFO_BYTES], image[DGN_IMAGE_BYTES_MAX], out[DGN_INFO_BYTES];
  uint8_t thr[8];
  dgn_code_t code;
  dgn_bf_result_t res;
  int s = 4096, m = 64, len;
  int conv = 0, miscorrect = 0, it_sum = 0, it_max = 0, err_sum = 0;
  dgn_code_default(slot, &code);
  for (int k = 0; k < 8; k++) thr[k] = (uint8_t)(sched[k] - '0');
  len = dgn_image_bytes(&code, s, m, p);
  for (int f = 0; f < frames; f++) {
    random_bytes(rng, info, s + m);
    dgn_encode(&code, s, m, p, info, image);
    err_sum += dgn_channel_hard(image, len, ber, rng);
    dgn_bf_decode(&code, s, m, p, image, thr, 20, out, &res);
    CHECK(res.converged == (res.synd_weight == 0), "converged flag disagrees with weight");
    CHECK(res.converged ? res.iterations <= 20 : res.iterations == 20, "iterations %d", res.iterations);
    if (res.converged) {
      conv++;
      it_sum += res.iterations;
      if (res.iterations > it_max) it_max = res.iterations;
      if (memcmp(out, info, (size_t)(s + m)) != 0) miscorrect++;
    }
  }
  printf("MB %2d schedule %s P %3d BER %.0e: %d/%d converged (%.2f%%), mean iterations %.2f, max %d, "
         "mean errors %.1f, miscorrected %d\n",
         code.mb, sched, p, ber, conv, frames, 100.0 * conv / frames,
         conv ? (double)it_sum / conv : 0.0, it_max, (double)err_sum / frames, miscorrect);
}

int main(int argc, char **argv) {
  dgn_rng_t rng;
  FILE *dump = NULL;
  int frames = 200;
  for (int a = 1; a < argc; a++) {
    if (!strcmp(argv[a], "--dump") && a + 1 < argc) {
      dump = fopen(argv[++a], "w");
      if (!dump) {
        printf("FAIL: cannot open %s\n", argv[a]);
        return 1;
      }
    } else if (!strcmp(argv[a], "--frames") && a + 1 < argc) {
      frames = atoi(argv[++a]);
    }
  }
  dgn_rng_seed(&rng, 1);

  test_crc();
  test_encode(dump, &rng);
  test_decode_edges(&rng);

  /* default schedule 0, then the others at rate 0.890 */
  /* reset schedules, thresholds of iterations 1..8 */
  for (int slot = 0; slot < 3; slot++) run_ber(&rng, slot, "44333333", frames, 1e-3, 0);
  run_ber(&rng, 1, "44333333", frames, 1e-3, 256);
  run_ber(&rng, 1, "43333333", frames, 1e-3, 0);
  run_ber(&rng, 1, "33333333", frames, 1e-3, 0);
  run_ber(&rng, 1, "44443333", frames, 1e-3, 0);

  /* alternating schedule that keeps weight-2 parity columns out of threshold 1 half the time */
  for (int slot = 0; slot < 3; slot++) run_ber(&rng, slot, "44343434", frames, 1e-3, 0);
  run_ber(&rng, 1, "44343434", frames, 1e-3, 256);

  if (dump) fclose(dump);
  printf("%d passed, %d failed\n", failures ? 0 : 1, failures ? 1 : 0);
  return failures ? 1 : 0;
}
