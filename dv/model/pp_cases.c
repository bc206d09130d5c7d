#define _POSIX_C_SOURCE 200809L

#include "pp_cases.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dgn_channel.h"

static const char *const outcome_names[] = {"none", "rescue", "wrong", "fail"};

/* PARSE AND FORMAT */
static int outcome_code(const char *word) {
  for (int k = 0; k < 4; k++)
    if (strcmp(word, outcome_names[k]) == 0) return k;
  return -2;
}

/* Lanes j1:j2:..., each below DGN_Z and none twice, because two flips of a bit cancel */
static int parse_chain(const char *value, dgn_pp_case_t *pc) {
  const char *p = value;
  pc->chain_lanes = 0;
  while (1) {
    char *end;
    long lane = strtol(p, &end, 10);
    if (end == p || lane < 0 || lane >= DGN_Z || pc->chain_lanes == DGN_PP_CHAIN_MAX) return -1;
    for (int k = 0; k < pc->chain_lanes; k++)
      if (pc->chain[k] == lane) return -1;
    pc->chain[pc->chain_lanes++] = (int)lane;
    if (*end == '\0') return 0;
    if (*end != ':') return -1;
    p = end + 1;
  }
}

int dgn_pp_case_parse(const char *line, dgn_pp_case_t *pc) {
  char copy[1024], *save = NULL, *word;
  int fields = 0;

  while (*line == ' ' || *line == '\t') line++;
  if (*line == '\0' || *line == '\n' || *line == '#') return 0;
  if (strlen(line) >= sizeof(copy)) return -1;
  strcpy(copy, line);

  memset(pc, 0, sizeof(*pc));
  pc->w = pc->pp = pc->outcome = pc->iterations = -1;
  word = strtok_r(copy, " \t\r\n", &save);
  if (!word || strlen(word) >= DGN_PP_NAME_MAX) return -1;
  strcpy(pc->name, word);

  while ((word = strtok_r(NULL, " \t\r\n", &save)) != NULL) {
    char *value = strchr(word, '='), *end;
    long number;
    if (!value) return -1;
    *value++ = '\0';
    if (strcmp(word, "ber") == 0) {
      pc->ber = strtod(value, &end);
    } else if (strcmp(word, "sigma") == 0) {
      pc->sigma = strtod(value, &end);
    } else if (strcmp(word, "seed") == 0) {
      pc->seed = strtoull(value, &end, 0);
      fields |= 1 << 10;
    } else if (strcmp(word, "llr") == 0) {
      pc->llr = (uint32_t)strtoul(value, &end, 0);
      fields |= 1 << 11;
    } else if (strcmp(word, "outcome") == 0) {
      pc->outcome = outcome_code(value);
      if (pc->outcome < 0) return -1;
      end = value + strlen(value);
    } else if (strcmp(word, "chain") == 0) {
      if (parse_chain(value, pc) < 0) return -1;
      end = value + strlen(value);
    } else {
      static const char *const keys[] = {"mb", "s", "m", "p", "stage", "nimg", "cap", "offset",
                                         "pp_wmax", "pp_cap", "w", "pp", "iterations"};
      int *slots[] = {&pc->mb, &pc->s, &pc->m, &pc->p, &pc->stage, &pc->nimg, &pc->cap,
                      &pc->offset, &pc->pp_wmax, &pc->pp_cap, &pc->w, &pc->pp, &pc->iterations};
      int k;
      for (k = 0; k < 13; k++)
        if (strcmp(word, keys[k]) == 0) break;
      if (k == 13) return -1;
      number = strtol(value, &end, 0);
      *slots[k] = (int)number;
      if (k < 10) fields |= 1 << k;
    }
    if (end == value || *end != '\0') return -1;
  }
  if (fields != (1 << 12) - 1 || dgn_pp_slot(pc->mb) < 0) return -1;
  if (pc->stage != DGN_MS_STAGE_HARD && pc->stage != DGN_MS_STAGE_SOFT) return -1;
  if (pc->nimg < 1 || pc->nimg > DGN_READS_MAX) return -1;
  return 1;
}

void dgn_pp_case_format(const dgn_pp_case_t *pc, char *buf, int size) {
  char chain[8 + 4 * DGN_PP_CHAIN_MAX] = "";
  int n = 0;

  /* a line without a chain keeps its old form */
  for (int k = 0; k < pc->chain_lanes; k++)
    n += snprintf(chain + n, sizeof(chain) - (size_t)n, "%s%d", k ? ":" : " chain=", pc->chain[k]);
  snprintf(buf, (size_t)size,
           "%s mb=%d s=%d m=%d p=%d stage=%d nimg=%d ber=%.6g sigma=%.6g seed=0x%llx%s "
           "llr=0x%08x cap=%d offset=%d pp_wmax=%d pp_cap=%d w=%d pp=%d outcome=%s "
           "iterations=%d",
           pc->name, pc->mb, pc->s, pc->m, pc->p, pc->stage, pc->nimg, pc->ber, pc->sigma,
           (unsigned long long)pc->seed, chain, (unsigned)pc->llr, pc->cap, pc->offset,
           pc->pp_wmax, pc->pp_cap, pc->w, pc->pp,
           pc->outcome >= 0 ? outcome_names[pc->outcome] : "none", pc->iterations);
}

/* FRAMES */
int dgn_pp_slot(int mb) {
  for (int slot = 0; slot < 3; slot++) {
    dgn_code_t code;
    dgn_code_default(slot, &code);
    if (code.mb == mb) return slot;
  }
  return -1;
}

int dgn_pp_chain_flip(const dgn_code_t *code, int s, int m, int p, int lane, uint8_t *image) {
  int stored = DGN_Z * code->mb - p;
  int shifted = ((lane - code->x) % DGN_Z + DGN_Z) % DGN_Z;

  if (lane >= stored) return -1;
  for (int q = 1; q < code->mb; q++)
    if (DGN_Z * q + shifted >= stored) return -1;
  image[s + m + lane / 8] ^= (uint8_t)(1u << (lane % 8));
  for (int q = 1; q < code->mb; q++)
    image[s + m + q * DGN_COL_BYTES + shifted / 8] ^= (uint8_t)(1u << (shifted % 8));
  return 0;
}

int dgn_pp_case_frame(const dgn_pp_case_t *pc, dgn_code_t *code, uint8_t *info,
                      uint8_t *const images[], uint8_t *sent) {
  static uint8_t image[DGN_IMAGE_BYTES_4K];
  int len, slot = dgn_pp_slot(pc->mb);
  dgn_rng_t rng;

  if (slot < 0 || pc->s + pc->m < 1 || pc->s + pc->m > DGN_INFO_BYTES_4K || pc->p < 0 ||
      pc->p > DGN_Z * pc->mb)
    return -1;
  dgn_code_default(slot, code);
  len = dgn_image_bytes(code, pc->s, pc->m, pc->p);
  if (len <= 0 || len > DGN_IMAGE_BYTES_4K) return -1;

  dgn_rng_seed(&rng, pc->seed);
  for (int b = 0; b < pc->s + pc->m; b++) info[b] = (uint8_t)dgn_rng_next(&rng);
  dgn_encode(code, pc->s, pc->m, pc->p, info, image);
  if (sent) memcpy(sent, image, (size_t)len);

  if (pc->stage == DGN_MS_STAGE_HARD) {
    memcpy(images[0], image, (size_t)len);
    dgn_channel_hard(images[0], len, pc->ber, &rng);
  } else {
    dgn_vt_t vt;
    dgn_vt_init(&vt, pc->sigma, pc->nimg);
    dgn_vt_read(&vt, image, len, &rng, images);
  }

  for (int k = 0; k < (pc->stage == DGN_MS_STAGE_HARD ? 1 : pc->nimg); k++)
    for (int n = 0; n < pc->chain_lanes; n++)
      if (dgn_pp_chain_flip(code, pc->s, pc->m, pc->p, pc->chain[n], images[k]) < 0) return -1;
  return len;
}

int dgn_pp_case_run(const dgn_pp_case_t *pc, dgn_code_t *code, uint8_t *info,
                    uint8_t *const images[], uint8_t *out, dgn_ms_result_t *res) {
  int nimg = pc->stage == DGN_MS_STAGE_HARD ? 1 : pc->nimg;

  if (dgn_pp_case_frame(pc, code, info, images, NULL) < 0) return -1;
  dgn_ms_decode_pp(code, pc->s, pc->m, pc->p, pc->stage, nimg, (const uint8_t *const *)images,
                   pc->llr, pc->cap, pc->offset, pc->pp_wmax, pc->pp_cap, out, res);
  if (!res->pp) return DGN_PP_NONE;
  if (!res->converged) return DGN_PP_FAIL;
  return memcmp(out, info, (size_t)(pc->s + pc->m)) == 0 ? DGN_PP_RESCUE : DGN_PP_WRONG;
}

/* The specified stage again, with its final decisions */
int dgn_pp_case_wrong_bits(const dgn_pp_case_t *pc) {
  static uint8_t info[DGN_INFO_BYTES_4K], out[DGN_INFO_BYTES_4K], hard[DGN_IMAGE_BYTES_4K];
  static uint8_t store[DGN_READS_MAX][DGN_IMAGE_BYTES_4K];
  uint8_t *images[DGN_READS_MAX];
  dgn_ms_pp_t rule = {pc->pp_wmax, pc->pp_cap, DGN_MS_PP_ERASE, DGN_MS_PP_ERASE_MAG, 0};
  dgn_ms_params_t par;
  dgn_ms_result_t res, again;
  dgn_code_t code;
  int nimg = pc->stage == DGN_MS_STAGE_HARD ? 1 : pc->nimg, wrong = 0;

  memset(&res, 0, sizeof(res));
  memset(&again, 0, sizeof(again));
  for (int k = 0; k < DGN_READS_MAX; k++) images[k] = store[k];
  if (dgn_pp_case_run(pc, &code, info, images, out, &res) < 0) return -1;
  dgn_ms_params_spec(&par);
  dgn_ms_decode_pp_params(&par, pc->pp_wmax > 0 ? &rule : NULL, &code, pc->s, pc->m, pc->p,
                          pc->stage, nimg, (const uint8_t *const *)images, pc->llr, pc->cap,
                          pc->offset, out, hard, &again);
  if (memcmp(&res, &again, sizeof(res)) != 0) return -1;
  for (int b = 0; b < 8 * (pc->s + pc->m); b++)
    wrong += ((hard[b / 8] ^ info[b / 8]) >> (b % 8)) & 1;
  return wrong;
}

/* FLAT FORM */
int dgn_pp_case_build(const char *line, uint8_t *info, uint8_t *images, uint8_t *out,
                      int *params) {
  static uint8_t decoded[DGN_INFO_BYTES_4K];
  uint8_t *image_list[DGN_READS_MAX];
  dgn_pp_case_t pc;
  dgn_code_t code;
  dgn_ms_result_t res;
  int outcome;

  if (dgn_pp_case_parse(line, &pc) != 1) return -1;
  for (int k = 0; k < DGN_READS_MAX; k++) image_list[k] = images + (size_t)k * DGN_IMAGE_BYTES_4K;
  memcpy(decoded, out, (size_t)(pc.s + pc.m));
  outcome = dgn_pp_case_run(&pc, &code, info, image_list, decoded, &res);
  if (outcome < 0) return -1;
  if (res.converged) memcpy(out, decoded, (size_t)(pc.s + pc.m));

  params[DGN_PP_MB] = pc.mb;
  params[DGN_PP_S] = pc.s;
  params[DGN_PP_M] = pc.m;
  params[DGN_PP_P] = pc.p;
  params[DGN_PP_STAGE] = pc.stage;
  params[DGN_PP_NIMG] = pc.stage == DGN_MS_STAGE_HARD ? 1 : pc.nimg;
  params[DGN_PP_LLR] = (int)pc.llr;
  params[DGN_PP_CAP] = pc.cap;
  params[DGN_PP_OFFSET] = pc.offset;
  params[DGN_PP_WMAX] = pc.pp_wmax;
  params[DGN_PP_PPCAP] = pc.pp_cap;
  params[DGN_PP_LEN] = dgn_image_bytes(&code, pc.s, pc.m, pc.p);
  params[DGN_PP_CONVERGED] = res.converged;
  params[DGN_PP_ITERATIONS] = res.iterations;
  params[DGN_PP_SYNDROME] = res.synd_weight;
  params[DGN_PP_CORRECTED] = res.corrected;
  params[DGN_PP_PP] = res.pp;
  params[DGN_PP_WEIGHT] = res.pp_weight;
  params[DGN_PP_PP_ITERATIONS] = res.pp_iterations;
  params[DGN_PP_OUTCOME] = outcome;

  /* w of the line is the stage's final weight, which the result holds only when PP ran */
  {
    int w = res.pp ? res.pp_weight : res.converged ? 0 : res.synd_weight;
    if (pc.w != w || pc.pp != res.pp || pc.outcome != outcome || pc.iterations != res.iterations)
      return 1;
  }
  return 0;
}
