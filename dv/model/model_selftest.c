#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgn_model.h"
#include "dgn_tlm.h"

#include "dgn_check.h"

/* INDEPENDENT SYNDROME */
/* Check equations evaluated straight on the byte image of a full, unpunctured codeword. */
static int image_bit(const dgn_code_t *code, int s, int m, const uint8_t *image, int col,
                     int bit) {
  int byte;
  if (col < code->kb) {
    byte = 32 * col + bit / 8;
    if (byte >= s + m) return 0;
    return (image[byte] >> (bit & 7)) & 1;
  }
  if (col >= code->kb + code->mb) return 0;
  byte = s + m + 32 * (col - code->kb) + bit / 8;
  return (image[byte] >> (bit & 7)) & 1;
}

static int syndrome_independent(const dgn_code_t *code, int s, int m, const uint8_t *image) {
  int kb = code->kb, mb = code->mb;
  int weight = 0;
  for (int r = 0; r < mb; r++)
    for (int i = 0; i < DGN_Z; i++) {
      int v = 0;
      for (int c = 0; c < kb; c++) {
        int g = r % 4;
        if (4 * code->row_idx[c][g] + g == r)
          v ^= image_bit(code, s, m, image, c, (i + code->shift[c][g]) % DGN_Z);
      }
      if (r == 0 || r == mb - 1) v ^= image_bit(code, s, m, image, kb, (i + code->x) % DGN_Z);
      if (r == code->m) v ^= image_bit(code, s, m, image, kb, i);
      if (r >= 1) v ^= image_bit(code, s, m, image, kb + r, i);
      if (r + 1 <= mb - 1) v ^= image_bit(code, s, m, image, kb + r + 1, i);
      weight += v;
    }
  return weight;
}

/* DUMP FOR THE PYTHON CHECK */
static void dump_case(FILE *f, const dgn_code_t *code, int s, int m, int p, const uint8_t *image,
                      int len, uint32_t crc) {
  fprintf(f, "{\"kb\": %d, \"mb\": %d, \"m\": %d, \"x\": %d, \"row_idx\": [", code->kb, code->mb,
          code->m, code->x);
  for (int c = 0; c < code->kb; c++)
    fprintf(f, "%s[%d, %d, %d, %d]", c ? ", " : "", code->row_idx[c][0], code->row_idx[c][1],
            code->row_idx[c][2], code->row_idx[c][3]);
  fprintf(f, "], \"shift\": [");
  for (int c = 0; c < code->kb; c++)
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
  static uint8_t info[DGN_INFO_BYTES_MAX], image[DGN_IMAGE_BYTES_MAX], full[DGN_IMAGE_BYTES_MAX];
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
  static uint8_t info[DGN_INFO_BYTES_MAX], image[DGN_IMAGE_BYTES_MAX], out[DGN_INFO_BYTES_MAX];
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
/* Largest sector of the code's size, 4 KiB + 64 B or 8 KiB + 128 B */
static void run_ber_code(dgn_rng_t *rng, const dgn_code_t *code, const char *sched, int frames,
                         double ber, int p) {
  static uint8_t info[DGN_INFO_BYTES_MAX], image[DGN_IMAGE_BYTES_MAX], out[DGN_INFO_BYTES_MAX];
  uint8_t thr[8];
  dgn_bf_result_t res;
  int wide = code->kb == DGN_KB_8K;
  int s = wide ? 8192 : 4096, m = wide ? 128 : 64, len;
  int conv = 0, miscorrect = 0, it_sum = 0, it_max = 0, err_sum = 0;
  for (int k = 0; k < 8; k++) thr[k] = (uint8_t)(sched[k] - '0');
  len = dgn_image_bytes(code, s, m, p);
  for (int f = 0; f < frames; f++) {
    random_bytes(rng, info, s + m);
    dgn_encode(code, s, m, p, info, image);
    err_sum += dgn_channel_hard(image, len, ber, rng);
    dgn_bf_decode(code, s, m, p, image, thr, 20, out, &res);
    CHECK(res.converged == (res.synd_weight == 0), "converged flag disagrees with weight");
    CHECK(res.converged ? res.iterations <= 20 : res.iterations == 20, "iterations %d", res.iterations);
    if (res.converged) {
      conv++;
      it_sum += res.iterations;
      if (res.iterations > it_max) it_max = res.iterations;
      if (memcmp(out, info, (size_t)(s + m)) != 0) miscorrect++;
    }
  }
  printf("%sMB %2d schedule %s P %3d BER %.0e: %d/%d converged (%.2f%%), mean iterations %.2f, max %d, "
         "mean errors %.1f, miscorrected %d\n",
         wide ? "8 KiB + 128 B, " : "", code->mb, sched, p, ber, conv, frames, 100.0 * conv / frames,
         conv ? (double)it_sum / conv : 0.0, it_max, (double)err_sum / frames, miscorrect);
}

static void run_ber(dgn_rng_t *rng, int slot, const char *sched, int frames, double ber, int p) {
  dgn_code_t code;
  dgn_code_default(slot, &code);
  run_ber_code(rng, &code, sched, frames, ber, p);
}

/* 8 KIB CODEWORD */
static void test_code_8k(FILE *dump, dgn_rng_t *rng) {
  static const int geometry[][3] = {
      {8192, 128, 0}, {8192, 128, 256}, {512, 0, 256}, {4096, 64, 0}, {4096, 64, 256}};
  static uint8_t info[DGN_INFO_BYTES_MAX], image[DGN_IMAGE_BYTES_MAX], full[DGN_IMAGE_BYTES_MAX];
  static uint8_t out[DGN_INFO_BYTES_MAX];
  uint8_t thr[8];
  dgn_bf_result_t res;
  dgn_code_t code, code_4k;
  int cases = 0;
  dgn_sched_unpack(0x6DB6E4u, thr);

  for (int k = 0; k < DGN_DEFAULT_CODES_8K; k++) {
    int s = 8192, m = 128, len;
    dgn_code_default_8k(k, &code);
    CHECK(code.kb == DGN_KB_8K && code.mb == 24 + 8 * k, "8 KiB code %d: KB %d MB %d", k, code.kb,
          code.mb);
    CHECK(dgn_code_check(&code) == 0, "8 KiB code %d rejected (%d)", k, dgn_code_check(&code));
    CHECK(dgn_info_bytes(&code) == 8320, "8 KiB code %d: information part %d", k,
          dgn_info_bytes(&code));

    /* encoder at the listed geometries, then a clean decode */
    for (int n = 0; n < (int)(sizeof(geometry) / sizeof(geometry[0])); n++) {
      int wt, wt_full;
      s = geometry[n][0];
      m = geometry[n][1];
      int p = geometry[n][2];
      len = dgn_image_bytes(&code, s, m, p);
      CHECK(dgn_geometry_ok(&code, s, m, p), "MB %d S %d M %d P %d: geometry refused", code.mb, s,
            m, p);
      CHECK(len == s + m + 32 * code.mb - p / 8, "MB %d S %d M %d P %d: length %d", code.mb, s, m,
            p, len);
      random_bytes(rng, info, s + m);
      dgn_encode(&code, s, m, p, info, image);
      dgn_encode(&code, s, m, 0, info, full);
      wt = dgn_syndrome_weight(&code, s, m, p, image);
      wt_full = syndrome_independent(&code, s, m, full);
      CHECK(wt == 0, "MB %d S %d M %d P %d: syndrome weight %d", code.mb, s, m, p, wt);
      CHECK(wt_full == 0, "MB %d S %d M %d: independent syndrome weight %d", code.mb, s, m, wt_full);
      CHECK(memcmp(image, full, (size_t)len) == 0, "MB %d P %d: image is not a prefix", code.mb, p);
      CHECK(memcmp(image, info, (size_t)(s + m)) == 0, "MB %d: info part not systematic", code.mb);
      dgn_bf_decode(&code, s, m, p, image, thr, 20, out, &res);
      CHECK(res.converged && res.iterations == 0 && res.corrected == 0 &&
                memcmp(out, info, (size_t)(s + m)) == 0,
            "MB %d S %d M %d P %d clean: conv %d it %d corr %d", code.mb, s, m, p, res.converged,
            res.iterations, res.corrected);
      if (dump) {
        dump_case(dump, &code, s, m, p, image, len, dgn_crc32(info, s + m));
        dump_case(dump, &code, s, m, 0, full, dgn_image_bytes(&code, s, m, 0), dgn_crc32(info, s + m));
      }
      cases++;
    }

    /* one error in column 200, past the 4 KiB code, and one in the last parity column, as in
       the 4 KiB edge case: iterations 1 and 3 */
    s = 8192;
    m = 128;
    len = dgn_image_bytes(&code, s, m, 0);
    random_bytes(rng, info, s + m);
    dgn_encode(&code, s, m, 0, info, image);
    image[32 * 200 + 5] ^= 0x04;
    image[len - 1] ^= 0x01;
    dgn_bf_decode(&code, s, m, 0, image, thr, 20, out, &res);
    CHECK(res.converged && res.iterations == 3 && res.corrected == 2 &&
              memcmp(out, info, (size_t)(s + m)) == 0,
          "MB %d two errors: conv %d it %d corr %d", code.mb, res.converged, res.iterations,
          res.corrected);

    /* Two errors in information columns past the 4 KiB code that share one check, so each
       has three unsatisfied checks: neither may flip under threshold 4, and both flip once
       the schedule reaches 3. A column counted as parity would flip at once. */
    {
      int c1 = 200, j1 = 77, g = 1, r = code.row_idx[c1][g], i = (j1 - code.shift[c1][g] + DGN_Z) % DGN_Z;
      int c2 = DGN_KB_8K - 1, j2;
      while (c2 == c1 || code.row_idx[c2][g] != r) c2--;
      j2 = (i + code.shift[c2][g]) % DGN_Z;
      dgn_encode(&code, s, m, 0, info, image);
      image[32 * c1 + j1 / 8] ^= (uint8_t)(1u << (j1 % 8));
      image[32 * c2 + j2 / 8] ^= (uint8_t)(1u << (j2 % 8));
      CHECK(dgn_syndrome_weight(&code, s, m, 0, image) == 6, "MB %d columns %d and %d: weight %d",
            code.mb, c1, c2, dgn_syndrome_weight(&code, s, m, 0, image));
      dgn_bf_decode(&code, s, m, 0, image, thr, 2, out, &res);
      CHECK(!res.converged && res.corrected == 0, "MB %d columns %d and %d at cap 2: conv %d corr %d",
            code.mb, c1, c2, res.converged, res.corrected);
      dgn_bf_decode(&code, s, m, 0, image, thr, 20, out, &res);
      CHECK(res.converged && res.iterations >= 3 && res.corrected == 2 &&
                memcmp(out, info, (size_t)(s + m)) == 0,
            "MB %d columns %d and %d: conv %d it %d corr %d", code.mb, c1, c2, res.converged,
            res.iterations, res.corrected);
      dgn_encode(&code, s, m, 0, info, image);
      image[32 * 200 + 5] ^= 0x04;
      image[len - 1] ^= 0x01;
    }

    /* estimate weights and ones past 16 bits */
    {
      const uint8_t *images[2] = {image, full};
      dgn_est_t est;
      memcpy(full, image, (size_t)len);
      image[32 * 200 + 5] ^= 0x04;
      image[len - 1] ^= 0x01;
      dgn_estimate(&code, s, m, 0, 2, images, &est);
      CHECK(est.stored == 8 * len && est.ones[0] == dgn_ones(image, len) &&
                est.ones[1] == dgn_ones(full, len) && est.weight[0] == 0 && est.weight[1] == 6,
            "MB %d estimate: stored %d ones %d %d weights %d %d", code.mb, est.stored, est.ones[0],
            est.ones[1], est.weight[0], est.weight[1]);
      CHECK(est.part == 0x3 && est.first == 0 && est.last == 0 && est.least == 0,
            "MB %d estimate: part %x first %d least %d", code.mb, est.part, est.first, est.least);
    }
  }

  /* geometry and code rules of the two sizes */
  dgn_code_default(1, &code_4k);
  dgn_code_default_8k(1, &code);
  CHECK(dgn_geometry_ok(&code_4k, 4096, 64, 256) && !dgn_geometry_ok(&code_4k, 4608, 0, 0) &&
            !dgn_geometry_ok(&code_4k, 4096, 72, 0),
        "4 KiB geometry limits");
  CHECK(dgn_geometry_ok(&code, 8192, 128, 256) && !dgn_geometry_ok(&code, 8704, 0, 0) &&
            !dgn_geometry_ok(&code, 8192, 136, 0) && !dgn_geometry_ok(&code, 8192, 128, 264) &&
            !dgn_geometry_ok(&code, 1000, 0, 0),
        "8 KiB geometry limits");
  code.mb = 16;
  CHECK(dgn_code_check(&code) == 1, "MB 16 accepted on an 8 KiB code");
  code_4k.kb = DGN_KB_8K;
  CHECK(dgn_code_check(&code_4k) == 1, "MB 16 accepted with KB 260");
  code_4k.kb = 0;
  CHECK(dgn_code_check(&code_4k) == 1, "KB 0 accepted");
  printf("8 KiB: %d geometries of three codes checked for zero syndrome\n", cases);
}

/* ESTIMATE RECORD */
static uint32_t record_dw(const uint8_t *record, int k) {
  const uint8_t *b = record + 4 * k;
  return (uint32_t)b[0] | (uint32_t)b[1] << 8 | (uint32_t)b[2] << 16 | (uint32_t)b[3] << 24;
}

/* Decision from given weights, every image with ones half the stored bits unless told */
static dgn_est_t est_given(int nimg, const int weight[5], const int ones[5]) {
  dgn_est_t est;
  memset(&est, 0, sizeof(est));
  est.nimg = nimg;
  est.mb = 16;
  est.stored = 8 * 4672;
  for (int k = 0; k < nimg; k++) {
    est.weight[k] = weight[k];
    est.ones[k] = ones ? ones[k] : est.stored / 2;
  }
  dgn_est_decide(&est);
  return est;
}

static void est_expect(const char *name, const dgn_est_t *est, int first, int last, int edge_lo,
                       int edge_hi, int few, int count, int part, int offset, int least) {
  CHECK(est->first == first && est->last == last && est->edge_lo == edge_lo &&
            est->edge_hi == edge_hi && est->few == few && est->count == count &&
            est->part == part && est->offset == offset && est->least == least,
        "%s: first %d last %d edges %d %d few %d count %d part %x offset %d least %d", name,
        est->first, est->last, est->edge_lo, est->edge_hi, est->few, est->count, est->part,
        est->offset, est->least);
}

static void test_estimate_decide(void) {
  static const int flat[5] = {0, 0, 0, 0, 0}, falling[5] = {9, 3, 0, 0, 0};
  static const int down[5] = {50, 20, 10, 30, 60}, up[5] = {60, 30, 10, 20, 50};
  static const int half_up[5] = {90, 14, 1, 4, 70}, half_down[5] = {70, 4, 1, 14, 90};
  static const int steep[5] = {300, 100, 10, 12, 40}, tie[5] = {40, 7, 7, 9, 30};
  dgn_est_t est;
  uint8_t record[32];
  int ones[5];

  /* E2 */
  est = est_given(5, flat, NULL);
  est_expect("E2 0,0,0,0,0", &est, 0, 4, 1, 1, 0, 5, 0x1F, 0, 0);
  CHECK(dgn_est_position(&est) == 2.0, "E2 flat position %g", dgn_est_position(&est));
  est = est_given(5, falling, NULL);
  est_expect("E2 9,3,0,0,0", &est, 2, 4, 0, 1, 0, 5, 0x1F, 0, 0);

  /* parabola at both signs, and halves rounded away from zero */
  est = est_given(5, down, NULL);
  est_expect("parabola 50,20,10,30,60", &est, 2, 2, 0, 0, 0, 5, 0x1F, -1, 10);
  CHECK(dgn_est_position(&est) == 1.875, "negative offset position %g", dgn_est_position(&est));
  est = est_given(5, up, NULL);
  est_expect("parabola 60,30,10,20,50", &est, 2, 2, 0, 0, 0, 5, 0x1F, 1, 10);
  est = est_given(5, half_up, NULL);
  est_expect("parabola N/D = +2.5", &est, 2, 2, 0, 0, 0, 5, 0x1F, 3, 1);
  est = est_given(5, half_down, NULL);
  est_expect("parabola N/D = -2.5", &est, 2, 2, 0, 0, 0, 5, 0x1F, -3, 1);
  est = est_given(5, steep, NULL);
  est_expect("parabola near +4", &est, 2, 2, 0, 0, 0, 5, 0x1F, 4, 10);
  est = est_given(5, tie, NULL);
  est_expect("tie 40,7,7,9,30", &est, 1, 2, 0, 0, 0, 5, 0x1F, 0, 7);
  CHECK(dgn_est_position(&est) == 1.5, "tie position %g", dgn_est_position(&est));

  /* COUNT 0: every image outside the ones band */
  for (int k = 0; k < 5; k++) ones[k] = 0;
  est = est_given(5, down, ones);
  est_expect("COUNT 0", &est, 0, 0, 0, 0, 1, 0, 0, 0, DGN_EST_NO_WEIGHT);

  /* one image */
  est = est_given(1, down, NULL);
  est_expect("one image", &est, 0, 0, 1, 1, 1, 1, 0x01, 0, 50);

  /* E1: images 3 and 4 read almost all zero, with weight 0 */
  {
    int w[5] = {40, 20, 10, 0, 0};
    for (int k = 0; k < 5; k++) ones[k] = k < 3 ? 8 * 4672 / 2 : 5;
    est = est_given(5, w, ones);
    est_expect("E1 sweep past a level", &est, 2, 2, 0, 1, 0, 3, 0x07, 0, 10);
  }

  /* band and weight limit at their bounds: 3/8 and 5/8 of B in, one past out, 112 MB out */
  {
    int b = 8 * 4672;
    int o[5] = {3 * b / 8, 3 * b / 8 - 1, 5 * b / 8, 5 * b / 8 + 1, b / 2};
    int w[5] = {100, 100, 100, 100, 112 * 16};
    est = est_given(5, w, o);
    CHECK(est.part == 0x05 && est.count == 2 && est.few == 1, "band bounds: part %x", est.part);
    w[4] = 112 * 16 - 1;
    est = est_given(5, w, o);
    CHECK(est.part == 0x15, "weight limit minus one: part %x", est.part);
  }

  /* images past NIMG never take part and read as zero */
  est = est_given(3, down, NULL);
  est_expect("three images", &est, 2, 2, 0, 1, 0, 3, 0x07, 0, 10);

  /* record layout, dword by dword */
  est = est_given(5, down, NULL);
  dgn_est_pack(&est, record);
  for (int k = 0; k < 5; k++)
    CHECK(record_dw(record, k) == ((uint32_t)down[k] | (uint32_t)(8 * 4672 / 2) << 16),
          "record dword %d %08x", k, record_dw(record, k));
  CHECK(record_dw(record, 5) == (2u | 2u << 4 | 5u << 12 | 0x1Fu << 16 | 0xFFu << 24),
        "record dword 5 %08x", record_dw(record, 5));
  CHECK(record_dw(record, 6) == (37376u | 10u << 16), "record dword 6 %08x", record_dw(record, 6));
  CHECK(record_dw(record, 7) == 0, "record dword 7 %08x", record_dw(record, 7));
  est = est_given(5, flat, NULL);
  dgn_est_pack(&est, record);
  CHECK(record_dw(record, 5) == (4u << 4 | 1u << 8 | 1u << 9 | 5u << 12 | 0x1Fu << 16),
        "E2 record dword 5 %08x", record_dw(record, 5));
  est = est_given(1, down, NULL);
  dgn_est_pack(&est, record);
  CHECK(record_dw(record, 1) == 0 && record_dw(record, 4) == 0 &&
            record_dw(record, 5) == (1u << 8 | 1u << 9 | 1u << 10 | 1u << 12 | 1u << 16),
        "one-image record dwords 1 %08x 5 %08x", record_dw(record, 1), record_dw(record, 5));
  for (int k = 0; k < 5; k++) ones[k] = 0;
  est = est_given(5, down, ones);
  dgn_est_pack(&est, record);
  CHECK(record_dw(record, 5) == 1u << 10 && record_dw(record, 6) == (37376u | 0x1FFFu << 16),
        "COUNT 0 record dwords 5 %08x 6 %08x", record_dw(record, 5), record_dw(record, 6));
  printf("estimate: decision cases checked\n");
}

/* Weight added to a clean image by one flipped bit: 4 in a data column, 3 in the first parity
   column and 2 in the others. A flip whose checks meet earlier ones is undone and the next bit
   is tried. */
static void flip_pieces(const dgn_code_t *code, int s, int m, int p, uint8_t *image,
                        const int *pieces, int count) {
  int len = dgn_image_bytes(code, s, m, p);
  for (int n = 0; n < count; n++) {
    int before = dgn_syndrome_weight(code, s, m, p, image);
    for (int tries = 0; tries < 64; tries++) {
      int byte = pieces[n] == 4 ? 37 * (tries + n) : s + m + (pieces[n] == 3 ? 0 : 64) + tries;
      uint8_t bit = (uint8_t)(1u << ((tries + 3 * n) % 8));
      if (byte >= len) break;
      image[byte] ^= bit;
      if (dgn_syndrome_weight(code, s, m, p, image) == before + pieces[n]) break;
      image[byte] ^= bit;
    }
  }
}

static void test_estimate_images(dgn_rng_t *rng) {
  static uint8_t info[DGN_INFO_BYTES_MAX], store[5][DGN_IMAGE_BYTES_MAX], out[DGN_INFO_BYTES_MAX];
  const uint8_t *images[5];
  uint8_t thr[8];
  dgn_code_t code;
  dgn_est_t est;
  dgn_bf_result_t res;
  dgn_sched_unpack(0x6DB6E4u, thr);
  for (int k = 0; k < 5; k++) images[k] = store[k];

  for (int slot = 0; slot < 3; slot++) {
    int s = 4096, m = 64, p = slot == 1 ? 256 : 0;
    int len;
    dgn_code_default(slot, &code);
    len = dgn_image_bytes(&code, s, m, p);
    random_bytes(rng, info, s + m);
    dgn_encode(&code, s, m, p, info, store[0]);
    for (int k = 1; k < 5; k++) memcpy(store[k], store[0], (size_t)len);

    /* E2 from images: clean reads, then weights 9 and 3 by flipped bits */
    dgn_estimate(&code, s, m, p, 5, images, &est);
    est_expect("E2 clean images", &est, 0, 4, 1, 1, 0, 5, 0x1F, 0, 0);
    CHECK(est.stored == 8 * len && est.ones[0] == dgn_ones(store[0], len), "stored bits %d", est.stored);
    {
      static const int nine[3] = {4, 3, 2}, three[1] = {3};
      flip_pieces(&code, s, m, p, store[0], nine, 3);
      flip_pieces(&code, s, m, p, store[1], three, 1);
    }
    dgn_estimate(&code, s, m, p, 5, images, &est);
    CHECK(est.weight[0] == 9 && est.weight[1] == 3, "slot %d flipped weights %d %d", slot,
          est.weight[0], est.weight[1]);
    est_expect("E2 9,3,0,0,0 images", &est, 2, 4, 0, 1, 0, 5, 0x1F, 0, 0);

    /* the weight is the one a bit-flipping stage starts from */
    dgn_channel_hard(store[2], len, 2e-3, rng);
    dgn_bf_decode(&code, s, m, p, store[2], thr, 0, out, &res);
    dgn_estimate(&code, s, m, p, 5, images, &est);
    CHECK(est.weight[2] == res.synd_weight && res.iterations == 0,
          "slot %d weight %d, bit flipping starts from %d", slot, est.weight[2], res.synd_weight);

    /* E1: an all-zero read weighs 0 and must not win */
    memcpy(store[2], store[3], (size_t)len);
    memset(store[3], 0, (size_t)len);
    memset(store[4], 0, (size_t)len);
    dgn_estimate(&code, s, m, p, 5, images, &est);
    CHECK(est.weight[3] == 0 && est.ones[3] == 0, "all-zero image weight %d", est.weight[3]);
    est_expect("E1 all-zero reads", &est, 2, 2, 0, 1, 0, 3, 0x07, 0, 0);
  }
  printf("estimate: images of three codes checked\n");
}

/* Estimates through the transaction-level model: descriptor checks, the list, completions */
static void put64(uint8_t *b, uint64_t v) {
  for (int k = 0; k < 8; k++) b[k] = (uint8_t)(v >> (8 * k));
}

static void est_entry(uint8_t e[64], int cid, int slot, int nimg, int size, int mq, int pq,
                      uint64_t img0, uint64_t list, uint64_t dst) {
  memset(e, 0, 64);
  e[0] = 3;
  e[2] = (uint8_t)cid;
  e[3] = (uint8_t)(cid >> 8);
  e[4] = (uint8_t)slot;
  e[5] = (uint8_t)(nimg << 4);
  e[8] = (uint8_t)(size | mq << 4);
  e[9] = (uint8_t)pq;
  put64(e + 16, img0);
  put64(e + 24, list);
  put64(e + 32, dst);
}

static int tlm_predict_entry(const uint8_t e[64]) {
  int stage, iterations;
  dgn_tlm_mem_write(0x100000, e, 64);
  return dgn_tlm_predict(0x100000, &stage, &iterations);
}

static void test_estimate_tlm(dgn_rng_t *rng) {
  static uint8_t info[DGN_INFO_BYTES_MAX], image[DGN_IMAGE_BYTES_MAX];
  uint64_t img[5], list = 0x300000, dst = 0x400000;
  uint8_t e[64], entry[32], record[32], cqe[16];
  dgn_code_t *code;
  dgn_est_t est;
  const uint8_t *images[5];
  static uint8_t store[5][DGN_IMAGE_BYTES_MAX];
  int s = 2048, m = 16, p = 64, len, st;

  dgn_tlm_reset();
  for (int slot = 0; slot < 4; slot++) dgn_tlm_slot_enable(slot, slot < 3);
  code = dgn_tlm_code(1);
  len = dgn_image_bytes(code, s, m, p);
  random_bytes(rng, info, s + m);
  dgn_encode(code, s, m, p, info, image);
  memset(entry, 0xEE, sizeof(entry));
  for (int k = 0; k < 5; k++) {
    img[k] = 0x200000 + 0x2000 * (uint64_t)k;
    memcpy(store[k], image, (size_t)len);
    dgn_channel_hard(store[k], len, 1e-3 * (k + 1), rng);
    dgn_tlm_mem_write(img[k], store[k], len);
    images[k] = store[k];
    if (k) put64(entry + 8 * (k - 1), img[k]);
  }
  dgn_tlm_mem_write(list, entry, 32);

  /* a good estimate and its completion */
  est_entry(e, 7, 1, 5, 3, 2, 8, img[0], list, dst);
  dgn_tlm_mem_write(0x100000, e, 64);
  CHECK(dgn_tlm_submit(0x100000, 0) == 0, "submit");
  CHECK(dgn_tlm_expected_record(7, record), "no expected record");
  dgn_estimate(code, s, m, p, 5, images, &est);
  {
    uint8_t want[32];
    dgn_est_pack(&est, want);
    CHECK(memcmp(want, record, 32) == 0, "TLM record differs from the model's");
  }
  memset(cqe, 0, sizeof(cqe));
  cqe[0] = 7;
  cqe[2] = 8;
  cqe[3] = 0x80;
  cqe[6] = (uint8_t)est.least;
  cqe[7] = (uint8_t)(est.least >> 8);
  cqe[12] = 1;
  CHECK(dgn_tlm_complete(cqe, record, 32, 1, 16) == 0, "good estimate completion refused");
  /* the same completion with one record bit wrong, and with OK, must be refused */
  printf("estimate: two refused completions follow\n");
  CHECK(dgn_tlm_submit(0x100000, 1) == 1, "submit again");
  record[20] ^= 0x01;
  cqe[12] = 2;
  CHECK(dgn_tlm_complete(cqe, record, 32, 2, 16) != 0, "wrong record accepted");
  record[20] ^= 0x01;
  CHECK(dgn_tlm_submit(0x100000, 2) == 2, "submit a third time");
  cqe[2] = 0;
  cqe[12] = 3;
  CHECK(dgn_tlm_complete(cqe, record, 32, 3, 16) != 0, "estimate completing OK accepted");

  /* descriptor checks at fetch */
  est_entry(e, 8, 1, 0, 3, 2, 8, img[0], list, dst);
  CHECK(tlm_predict_entry(e) == DGN_ST_BAD_DESC, "NIMG 0");
  est_entry(e, 8, 1, 6, 3, 2, 8, img[0], list, dst);
  CHECK(tlm_predict_entry(e) == DGN_ST_BAD_DESC, "NIMG 6");
  est_entry(e, 8, 1, 5, 3, 9, 8, img[0], list, dst);
  CHECK(tlm_predict_entry(e) == DGN_ST_BAD_DESC, "MQ 9");
  est_entry(e, 8, 1, 5, 3, 2, 33, img[0], list, dst);
  CHECK(tlm_predict_entry(e) == DGN_ST_BAD_DESC, "PQ 33");
  est_entry(e, 8, 1, 5, 3, 2, 8, img[0], list + 8, dst);
  CHECK(tlm_predict_entry(e) == DGN_ST_BAD_DESC, "list unaligned");
  est_entry(e, 8, 1, 1, 3, 2, 8, img[0], list + 8, dst);
  st = tlm_predict_entry(e);
  CHECK(st == DGN_ST_ESTIMATED, "one image ignores the list: %d", st);
  est_entry(e, 8, 1, 5, 3, 2, 8, img[0], list, img[0] + (uint64_t)len - 32);
  CHECK(tlm_predict_entry(e) == DGN_ST_BAD_DESC, "record overlaps image 0");
  est_entry(e, 8, 1, 5, 3, 2, 8, img[0], list, img[0] + 32 * (uint64_t)((len + 31) / 32));
  CHECK(tlm_predict_entry(e) == DGN_ST_ESTIMATED, "record just past image 0");
  est_entry(e, 8, 1, 5, 3, 2, 8, img[0], list, list);
  CHECK(tlm_predict_entry(e) == DGN_ST_BAD_DESC, "record on the list");
  est_entry(e, 8, 1, 1, 3, 2, 8, img[0], dst, dst);
  CHECK(tlm_predict_entry(e) == DGN_ST_ESTIMATED, "record on an unused list");
  est_entry(e, 8, 3, 5, 3, 2, 8, img[0], list, dst);
  CHECK(tlm_predict_entry(e) == DGN_ST_BAD_SLOT, "disabled slot");
  est_entry(e, 8, 3, 0, 3, 2, 8, img[0], list, dst);
  CHECK(tlm_predict_entry(e) == DGN_ST_BAD_DESC, "BAD_DESC before BAD_SLOT");

  /* list entries: the record inside image 2, then an entry past NIMG that is ignored */
  put64(entry + 8, dst - 64);
  dgn_tlm_mem_write(list, entry, 32);
  est_entry(e, 8, 1, 5, 3, 2, 8, img[0], list, dst);
  CHECK(tlm_predict_entry(e) == DGN_ST_BAD_DESC, "record inside image 2");
  est_entry(e, 8, 1, 2, 3, 2, 8, img[0], list, dst);
  CHECK(tlm_predict_entry(e) == DGN_ST_ESTIMATED, "entry past NIMG checked");
  put64(entry + 8, img[2]);
  dgn_tlm_mem_write(list, entry, 32);

  /* error responses: the list, image 3, the record */
  dgn_tlm_error_range(list, list + 32, 0);
  est_entry(e, 8, 1, 5, 3, 2, 8, img[0], list, dst);
  CHECK(tlm_predict_entry(e) == DGN_ST_READ_ERROR, "list read error");
  dgn_tlm_error_clear();
  dgn_tlm_error_range(img[3] + 64, img[3] + 96, 0);
  CHECK(tlm_predict_entry(e) == DGN_ST_READ_ERROR, "image 3 read error");
  est_entry(e, 8, 1, 3, 3, 2, 8, img[0], list, dst);
  CHECK(tlm_predict_entry(e) == DGN_ST_ESTIMATED, "image 3 unused");
  dgn_tlm_error_clear();
  dgn_tlm_error_range(dst, dst + 32, 1);
  CHECK(tlm_predict_entry(e) == DGN_ST_WRITE_ERROR, "record write error");
  dgn_tlm_reset();
  printf("estimate: transaction-level cases checked\n");
}

int main(int argc, char **argv) {
  dgn_rng_t rng, rng_8k;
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
  dgn_rng_seed(&rng_8k, 8);

  test_crc();
  test_encode(dump, &rng);
  test_decode_edges(&rng);
  test_estimate_decide();
  test_estimate_images(&rng);
  test_estimate_tlm(&rng);
  test_code_8k(dump, &rng_8k);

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

  /* rate 0.890 at 8 KiB under schedule 0, on its own generator so the lines above keep theirs */
  {
    dgn_code_t code;
    dgn_code_default_8k(1, &code);
    run_ber_code(&rng_8k, &code, "44333333", frames, 1e-3, 0);
  }

  if (dump) fclose(dump);
  printf("%d passed, %d failed\n", failures ? 0 : 1, failures ? 1 : 0);
  return failures ? 1 : 0;
}
