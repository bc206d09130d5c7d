#include <stdint.h>
#include <string.h>

#include "../../model/dgn_model.h"

/* Verilator builds this file as C++, and the DPI names must stay unmangled */
#ifdef __cplusplus
extern "C" {
#endif

#define TB_JOBS 256

typedef struct {
  int slot, s, m, p, len, n_info;
  uint8_t image[DGN_IMAGE_BYTES_4K];
  uint8_t out[DGN_INFO_BYTES_4K];
  dgn_bf_result_t res;
} tb_job_t;

static tb_job_t jobs[TB_JOBS];

/* Builds job id: random information bytes, encoding, channel errors and the model's decode.
   kind 0: hard errors at ber_ppm per million stored bits; 1: erased sector (all ones). */
int tb_bf_new_job(int id, int slot, int s, int m, int p, int kind, int ber_ppm, int seed,
                  int sched, int cap) {
  static uint8_t info[DGN_INFO_BYTES_4K];
  dgn_code_t code;
  dgn_rng_t rng;
  uint8_t thresholds[DGN_BF_SCHED_LEN];
  tb_job_t *job = &jobs[id % TB_JOBS];

  dgn_code_default(slot, &code);
  dgn_rng_seed(&rng, (uint64_t)(uint32_t)seed * 0x100000001ull + (uint64_t)id);
  job->slot = slot;
  job->s = s;
  job->m = m;
  job->p = p;
  job->len = dgn_image_bytes(&code, s, m, p);
  job->n_info = dgn_info_cols(s, m);
  for (int b = 0; b < s + m; b++) info[b] = (uint8_t)dgn_rng_next(&rng);
  memset(job->image, 0, sizeof(job->image));
  dgn_encode(&code, s, m, p, info, job->image);
  if (kind == 1)
    dgn_channel_erased(job->image, job->len);
  else if (ber_ppm > 0)
    dgn_channel_hard(job->image, job->len, (double)ber_ppm * 1e-6, &rng);
  dgn_sched_unpack((uint32_t)sched, thresholds);
  dgn_bf_decode(&code, s, m, p, job->image, thresholds, cap, job->out, &job->res);
  return job->len;
}

int tb_bf_image_byte(int id, int b) { return jobs[id % TB_JOBS].image[b]; }

int tb_bf_out_byte(int id, int b) { return jobs[id % TB_JOBS].out[b]; }

/* what: 0 converged, 1 iterations, 2 corrected, 3 syndrome weight */
int tb_bf_expect(int id, int what) {
  const dgn_bf_result_t *res = &jobs[id % TB_JOBS].res;
  switch (what) {
    case 0: return res->converged;
    case 1: return res->iterations;
    case 2: return res->corrected;
    default: return res->synd_weight;
  }
}

/* Estimate of a stored image, from the model's syndrome after the punctured start and a
   count of the 1 bits in the stored bytes. what: 0 syndrome weight, 1 ones. */
int tb_bf_estimate_expect(int id, int what) {
  const tb_job_t *job = &jobs[id % TB_JOBS];
  dgn_code_t code;
  int ones = 0;
  if (what == 0) {
    dgn_code_default(job->slot, &code);
    return dgn_syndrome_weight(&code, job->s, job->m, job->p, job->image);
  }
  for (int b = 0; b < job->len; b++) ones += __builtin_popcount(job->image[b]);
  return ones;
}

int tb_bf_code_mb(int slot) {
  dgn_code_t code;
  dgn_code_default(slot, &code);
  return code.mb;
}

#ifdef __cplusplus
}
#endif
