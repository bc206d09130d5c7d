#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../../model/dgn_channel.h"
#include "../../model/dgn_ms_model.h"
#include "../../model/dgn_model.h"
#include "../../model/pp_cases.h"

/* Verilator builds this file as C++, and the DPI names must stay unmangled */
#ifdef __cplusplus
extern "C" {
#endif

#define TB_JOBS 512
#define TB_IMAGES 5
#define TB_KIND_HARD 0
#define TB_KIND_VT 1
#define TB_KIND_ERASED 2
#define TB_KIND_CHAIN 3

typedef struct {
  int slot, s, m, p, nimg, len;
  uint32_t llr;
  uint32_t crc_info;
  uint32_t crc_out;
  uint8_t image[TB_IMAGES][DGN_IMAGE_BYTES_4K + DGN_COL_BYTES];
  uint8_t out[DGN_INFO_BYTES_4K];
  int input_weight; /* syndrome weight of image 0 */
  dgn_ms_result_t res;
} tb_job_t;

static tb_job_t jobs[TB_JOBS];

/* Post-processor settings of the next jobs built (WMAX 0: off), and the frame variant mixed
   into the seed of a job so that a search can try other frames for the same job */
static int pp_wmax, pp_cap = 30, variant;

void tb_ms_set_pp(int wmax, int cap) {
  pp_wmax = wmax;
  pp_cap = cap;
}

void tb_ms_variant(int v) { variant = v; }

static void run_model(tb_job_t *job, const dgn_code_t *code, int stage, int cap, int offset) {
  const uint8_t *images[TB_IMAGES];
  for (int k = 0; k < TB_IMAGES; k++) images[k] = job->image[k];
  memset(job->out, 0, sizeof(job->out));
  memset(&job->res, 0, sizeof(job->res));
  dgn_ms_decode_pp(code, job->s, job->m, job->p, stage, job->nimg, images, job->llr, cap, offset,
                   pp_wmax, pp_cap, job->out, &job->res);
  job->crc_out = job->res.converged ? dgn_crc32(job->out, job->s + job->m) : 0;
}

static const int llr_mag[DGN_MS_LLR_ENTRIES] = {1, 3, 5, 8, 10, 13, 18, 27};

/* Channel values at one APP unit per unit of LLR, the gain of the model's own tables */
#define TB_GAIN 1.0

/* Entries the stage never reads keep random values */
static uint32_t unused_entries(int reads, dgn_rng_t *rng) {
  uint32_t used = 0x00FFFFFFu >> (4 * (5 - (reads < 5 ? reads : 5)));
  return (uint32_t)dgn_rng_next(rng) & 0x00FFFFFFu & ~used;
}

static uint32_t llr_table_vt(double sigma, int reads, dgn_rng_t *rng) {
  dgn_vt_t vt;
  dgn_vt_init(&vt, sigma, reads);
  return dgn_vt_llr_table(&vt, TB_GAIN, llr_mag) | unused_entries(reads, rng);
}

/* Hard stage at magnitude index 3, as the model's own tests use it. Independent hard reads
   of the soft stage count 4 units per read that agrees with 0, less per read of 1. */
static uint32_t llr_table_hard(int reads, dgn_rng_t *rng) {
  uint32_t table = unused_entries(reads, rng);
  for (int r = 0; r <= reads && r < 6; r++)
    table |= dgn_llr_code(4.0 * (reads - 2 * r), llr_mag) << (4 * r);
  return table | 0x3u << 24 | 0xBu << 28;
}

/* Builds job id and runs the model on it. kind 0: images with independent hard errors at
   noise ppm; 1: threshold-voltage reads at sigma = noise / 1e6; 2: erased sector; 3: clean
   images with the parity chain of lane noise flipped. llr_mode 1 replaces the table by a
   random one. Returns the stored image length, or -1 when a chain bit is punctured. */
int tb_ms_new_job(int id, int slot, int s, int m, int p, int stage, int nimg, int kind, int noise,
                  int llr_mode, int cap, int offset, int seed) {
  static uint8_t info[DGN_INFO_BYTES_4K];
  static uint8_t clean[DGN_IMAGE_BYTES_4K];
  uint8_t *reads[TB_IMAGES];
  dgn_code_t code;
  dgn_rng_t rng;
  tb_job_t *job = &jobs[id % TB_JOBS];
  double level = (double)noise * 1e-6;

  dgn_code_default(slot, &code);
  dgn_rng_seed(&rng, (uint64_t)(uint32_t)seed * 0x100000001ull + (uint64_t)(uint32_t)id +
                         ((uint64_t)(uint32_t)variant << 40));
  job->slot = slot;
  job->nimg = nimg;
  job->s = s;
  job->m = m;
  job->p = p;
  job->len = dgn_image_bytes(&code, s, m, p);
  for (int b = 0; b < s + m; b++) info[b] = (uint8_t)dgn_rng_next(&rng);
  job->crc_info = dgn_crc32(info, s + m);
  memset(clean, 0, sizeof(clean));
  dgn_encode(&code, s, m, p, info, clean);

  /* Bytes past the image in its last beat are read and must be ignored */
  for (int k = 0; k < TB_IMAGES; k++) {
    for (int b = 0; b < (int)sizeof(job->image[k]); b++)
      job->image[k][b] = (uint8_t)dgn_rng_next(&rng);
    memcpy(job->image[k], clean, (size_t)job->len);
    reads[k] = job->image[k];
  }

  if (kind == TB_KIND_VT) {
    dgn_vt_t vt;
    dgn_vt_init(&vt, level, nimg);
    dgn_vt_read(&vt, clean, job->len, &rng, reads);
    job->llr = llr_table_vt(level, nimg, &rng);
  } else if (kind == TB_KIND_ERASED) {
    for (int k = 0; k < nimg; k++) dgn_channel_erased(job->image[k], job->len);
    job->llr = llr_table_hard(nimg, &rng);
  } else if (kind == TB_KIND_CHAIN) {
    for (int k = 0; k < nimg; k++)
      if (dgn_pp_chain_flip(&code, s, m, p, noise, job->image[k]) < 0) return -1;
    job->llr = llr_table_hard(nimg, &rng);
  } else {
    for (int k = 0; k < nimg; k++)
      if (level > 0) dgn_channel_hard(job->image[k], job->len, level, &rng);
    job->llr = llr_table_hard(nimg, &rng);
  }
  if (llr_mode == 1) job->llr = (uint32_t)dgn_rng_next(&rng);
  job->input_weight = dgn_syndrome_weight(&code, s, m, p, job->image[0]);

  run_model(job, &code, stage, cap, offset);
  return job->len;
}

/* Job id on the images and LLR table of job source, decoded as another stage */
int tb_ms_copy_job(int id, int source, int stage, int cap, int offset) {
  dgn_code_t code;
  tb_job_t *job = &jobs[id % TB_JOBS];
  int slot = jobs[source % TB_JOBS].slot;

  if (job != &jobs[source % TB_JOBS]) *job = jobs[source % TB_JOBS];
  dgn_code_default(slot, &code);
  run_model(job, &code, stage, cap, offset);
  return job->len;
}

/* A listed check of the last decode reaches a shortened bit of the partial column */
static int erases_shortened(int slot, int s, int m) {
  int row[DGN_MS_PP_LIST_MAX], bit[DGN_MS_PP_LIST_MAX];
  int count = dgn_ms_last_list(row, bit, DGN_MS_PP_LIST_MAX);
  int info_bits = 8 * (s + m), c = dgn_info_cols(s, m) - 1;
  dgn_code_t code;

  if (info_bits % DGN_Z == 0) return 0;
  dgn_code_default(slot, &code);
  for (int n = 0; n < count; n++)
    for (int g = 0; g < DGN_GROUPS; g++)
      if (4 * code.row_idx[c][g] + g == row[n] &&
          ((bit[n] + code.shift[c][g]) & (DGN_Z - 1)) >= info_bits % DGN_Z)
        return 1;
  return 0;
}

/* Searches frame variants of job id for one whose post-processed decode has the property
   want: 0 rescued, 1 failed again, 2 failed with weight WMAX + 1 (not triggered), 3 erased a
   shortened bit of the partial column, 4 ran, 5 ran from a weight of 16. Returns the
   variant, or -1 after tries frames; the job then holds the last frame tried. */
int tb_ms_pp_find(int id, int slot, int s, int m, int p, int stage, int nimg, int kind, int noise,
                  int cap, int offset, int seed, int want, int tries) {
  for (int v = 1; v <= tries; v++) {
    const dgn_ms_result_t *res = &jobs[id % TB_JOBS].res;
    int ok;
    variant = v;
    tb_ms_new_job(id, slot, s, m, p, stage, nimg, kind, noise, 0, cap, offset, seed);
    switch (want) {
      case 0: ok = res->pp && res->converged; break;
      case 1: ok = res->pp && !res->converged; break;
      case 2: ok = !res->converged && res->synd_weight == pp_wmax + 1; break;
      case 3: ok = res->pp && erases_shortened(slot, s, m); break;
      case 4: ok = res->pp; break;
      default: ok = res->pp && res->pp_weight == DGN_MS_PP_LIST_MAX; break;
    }
    if (ok) {
      variant = 0;
      return v;
    }
  }
  variant = 0;
  return -1;
}

/* Little-endian word w of image k, including the bytes past its end */
int tb_ms_image_word(int id, int k, int w) {
  const uint8_t *byte = &jobs[id % TB_JOBS].image[k % TB_IMAGES][4 * w];
  return (int)((uint32_t)byte[0] | (uint32_t)byte[1] << 8 | (uint32_t)byte[2] << 16 |
               (uint32_t)byte[3] << 24);
}

int tb_ms_out_byte(int id, int b) { return jobs[id % TB_JOBS].out[b]; }

int tb_ms_llr(int id) { return (int)jobs[id % TB_JOBS].llr; }

/* what: 0 converged, 1 iterations, 2 corrected, 3 syndrome weight, 4 edges, 5 check
   passes, 6 CRC of the decoded bytes, 7 CRC of the encoded information, 8 the post-processor
   ran, 9 its starting weight, 10 its iterations, 11 syndrome weight of image 0 */
int tb_ms_expect(int id, int what) {
  const tb_job_t *job = &jobs[id % TB_JOBS];
  switch (what) {
    case 0: return job->res.converged;
    case 1: return job->res.iterations;
    case 2: return job->res.corrected;
    case 3: return job->res.synd_weight;
    case 4: return job->res.edges;
    case 5: return job->res.check_passes;
    case 6: return (int)job->crc_out;
    case 8: return job->res.pp;
    case 9: return job->res.pp_weight;
    case 10: return job->res.pp_iterations;
    case 11: return job->input_weight;
    default: return (int)job->crc_info;
  }
}

/* SLOT_CFG value and window word of the default matrix of a slot */
int tb_ms_code_cfg(int slot) {
  dgn_code_t code;
  dgn_code_default(slot, &code);
  return code.mb | (code.m << 8) | (code.x << 16);
}

int tb_ms_code_word(int slot, int col, int group) {
  dgn_code_t code;
  dgn_code_default(slot, &code);
  return code.shift[col][group] | (code.row_idx[col][group] << 8);
}

/* XOR jobs. The sources of the job being planned stay here until the next one; each job
   keeps only its expected bytes and CRC, computed here from the sources alone. */
#define TB_XOR_SOURCES 64
#define TB_XOR_BYTES (DGN_INFO_BYTES_4K + DGN_COL_BYTES)

static uint8_t xor_src[TB_XOR_SOURCES][TB_XOR_BYTES];
static uint8_t xor_out[TB_JOBS][DGN_INFO_BYTES_4K];
static uint32_t xor_crc[TB_JOBS];

void tb_xor_new_job(int id, int len, int nsrc, int seed) {
  dgn_rng_t rng;
  uint8_t *out = xor_out[id % TB_JOBS];
  dgn_rng_seed(&rng, (uint64_t)(uint32_t)seed * 0x100000001ull + 0x5A5A0000ull + (uint64_t)id);
  /* Bytes past the end of a source in its last beat are read and must be ignored */
  for (int k = 0; k < nsrc && k < TB_XOR_SOURCES; k++)
    for (int b = 0; b < TB_XOR_BYTES; b++) xor_src[k][b] = (uint8_t)dgn_rng_next(&rng);
  memset(out, 0, DGN_INFO_BYTES_4K);
  for (int k = 0; k < nsrc && k < TB_XOR_SOURCES; k++)
    for (int b = 0; b < len; b++) out[b] ^= xor_src[k][b];
  xor_crc[id % TB_JOBS] = dgn_crc32(out, len);
}

/* Little-endian word w of source k of the job last planned */
int tb_xor_source_word(int k, int w) {
  const uint8_t *byte = &xor_src[k % TB_XOR_SOURCES][4 * w];
  return (int)((uint32_t)byte[0] | (uint32_t)byte[1] << 8 | (uint32_t)byte[2] << 16 |
               (uint32_t)byte[3] << 24);
}

int tb_xor_out_byte(int id, int b) { return xor_out[id % TB_JOBS][b]; }

int tb_xor_crc(int id) { return (int)xor_crc[id % TB_JOBS]; }

#ifdef __cplusplus
}
#endif
