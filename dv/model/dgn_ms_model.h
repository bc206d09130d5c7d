#ifndef DGN_MS_MODEL_H
#define DGN_MS_MODEL_H

#include <stdint.h>

#include "dgn_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define DGN_MS_STAGE_HARD 1
#define DGN_MS_STAGE_SOFT 2
#define DGN_MS_LLR_ENTRIES 8
#define DGN_MS_CODES 16

/* Values of the specification */
#define DGN_MS_APP_BITS 7
#define DGN_MS_SCALE 8.0
#define DGN_MS_OFFSET_RESET 2
#define DGN_MS_CAP_RESET 30
#define DGN_MS_MSG_LIMIT 15 /* largest dequantized minimum */

typedef struct {
  int converged;   /* 1 when the check pass found a zero syndrome */
  int iterations;  /* ITERATIONS of the stage */
  int corrected;   /* stored bits whose decision differs from image 0 (0 unless converged) */
  int synd_weight; /* SYNDROME: 0 when converged, the final weight at the cap */
  int edges;       /* E of the release bound: edges of the job's code view */
  int check_passes;
  int pp;            /* 1 when the post-processor ran */
  int pp_weight;     /* syndrome weight that started it, 0 otherwise */
  int pp_iterations; /* re-decode iterations, 0 otherwise */
} dgn_ms_result_t;

/* Bit-exact min-sum stage of the interface specification, section "Min-sum path".
   images[0..nimg-1] are stored images of dgn_image_bytes(code, s, m, p) bytes, llr holds
   the eight 4-bit channel codes (entry e in bits 4e+3:4e of the descriptor), stage is
   DGN_MS_STAGE_HARD (image 0 alone) or DGN_MS_STAGE_SOFT. out receives the S + M decoded
   bytes when the stage converged and is left unchanged otherwise. */
void dgn_ms_decode(const dgn_code_t *code, int s, int m, int p, int stage, int nimg,
                   const uint8_t *const images[], uint32_t llr, int cap, int offset,
                   uint8_t *out, dgn_ms_result_t *res);

/* PARAMETRIC DECODER */
/* The specified decoder is the instance with app_bits 7, scale 8 and soft-bit minima. A
   linear minima code spaces its 15 bin edges evenly up to the top soft-bit edge and keeps
   the top soft-bit value, as the linear LLR quantizer of the soft-bit paper does. */
typedef struct {
  int app_bits;                          /* APP width with sign, saturation at 2^(app_bits-1) - 1 */
  double scale;                          /* APP units per unit of LLR */
  int linear_minima;                     /* 0: soft-bit minima code, 1: linear */
  int app_max;
  int llr_mag[DGN_MS_LLR_ENTRIES];       /* channel magnitude of index j */
  int dequant[DGN_MS_CODES];             /* value of minima code i */
  int dequant_full[DGN_MS_CODES];        /* the same before any limit */
  int quant_edge[DGN_MS_CODES];          /* smallest magnitude of minima code i */
  uint64_t order_seed;                   /* 0: natural order, else shuffled rows and edges */
  int sat_rule;                          /* DGN_MS_SAT_* */
} dgn_ms_params_t;

/* Saturation rules of a pass. CLIP saturates the posterior sat(Q + R_writer) and then
   sat(posterior - R_old). WIDE keeps the posterior one bit wider, so only the stored Q
   saturates. HOLD saturates as CLIP, but a posterior that reached the limit is stored as it
   is, without the old message subtracted. */
#define DGN_MS_SAT_CLIP 0
#define DGN_MS_SAT_WIDE 1
#define DGN_MS_SAT_HOLD 2

/* Tables from the formulas of the specification, rounded half up and clipped at app_max */
void dgn_ms_params_init(dgn_ms_params_t *par, int app_bits, double scale, int linear_minima);

/* The specified instance: the tables at 7 bits and scale 8, minima limited to
   DGN_MS_MSG_LIMIT */
void dgn_ms_params_spec(dgn_ms_params_t *par);

/* Dequantized minima limited to at most limit */
void dgn_ms_params_limit(dgn_ms_params_t *par, int limit);

/* A candidate of the saturation study, from the decoder of release 1.3 (soft-bit minima
   without a limit, saturated twice a pass): "clip" is that decoder, "wide" and "hold" change
   its rule, "limitN" limits its dequantized minima to N, and a limit and a rule may be joined
   by "+". "limit15" is the specified instance. Returns 0, or -1 for another name. */
int dgn_ms_params_candidate(dgn_ms_params_t *par, const char *name);

/* TRACE */
/* Per-iteration trace of the next decodes against the sent stored image, printed to out, or
   off with out NULL. Beside the decoder it keeps every column's Q without saturation, built
   from the same messages, and counts the updates whose sign differs from it. */
void dgn_ms_trace(void *out, const uint8_t *sent);

/* Every update of one bit (column, natural lane) printed by the trace, or none with col -1 */
void dgn_ms_trace_watch(int col, int lane);

/* Magnitude code: the largest i with quant_edge[i] <= magnitude */
int dgn_ms_code(const dgn_ms_params_t *par, int magnitude);

/* Value of a 4-bit channel code in APP units */
int dgn_ms_llr_value(const dgn_ms_params_t *par, unsigned code);

/* Channel value of every stored bit (index 8b+k of the image) after the input passes */
void dgn_ms_channel(const dgn_ms_params_t *par, int len, int stage, int nimg,
                    const uint8_t *const images[], uint32_t llr, int8_t *value);

/* dgn_ms_decode with a parameter set. hard, when not NULL, receives the final decisions
   of the stored image (dgn_image_bytes bytes) whether or not the stage converged. */
void dgn_ms_decode_params(const dgn_ms_params_t *par, const dgn_code_t *code, int s, int m,
                          int p, int stage, int nimg, const uint8_t *const images[],
                          uint32_t llr, int cap, int offset, uint8_t *out, uint8_t *hard,
                          dgn_ms_result_t *res);

/* POST-PROCESSOR */
#define DGN_MS_PP_WMAX_MAX 16
#define DGN_MS_PP_CAP_MAX 63
#define DGN_MS_PP_LIST_MAX 16
#define DGN_MS_PP_ERASE_MAG 3 /* magnitude an erased bit keeps, with its channel sign */

/* The stage with the post-processor. A stage that fails at its cap with final weight w,
   0 < w <= pp_wmax, re-reads the channel, sets every bit of each unsatisfied check of its
   last check pass to DGN_MS_PP_ERASE_MAG with its channel sign (a punctured bit stays 0, a
   shortened bit +63) and decodes again for up to pp_cap iterations. iterations is then
   the cap plus the re-decode's iterations. pp_wmax = 0 gives dgn_ms_decode's result. */
void dgn_ms_decode_pp(const dgn_code_t *code, int s, int m, int p, int stage, int nimg,
                      const uint8_t *const images[], uint32_t llr, int cap, int offset,
                      int pp_wmax, int pp_cap, uint8_t *out, dgn_ms_result_t *res);

/* Rule variants for experiments. DGN_MS_PP_ERASE with erase_value DGN_MS_PP_ERASE_MAG and
   erase_least 0 is the specified rule; erase_value 0 erases to 0. DGN_MS_PP_CONTINUE runs pp_cap further iterations from the failed
   stage's state without a re-read, as a control. */
#define DGN_MS_PP_ERASE 0
#define DGN_MS_PP_CONTINUE 1

typedef struct {
  int wmax, cap;
  int mode;
  int erase_value; /* erased bits take this magnitude with their channel sign */
  int erase_least; /* 0: every bit of a listed check, n: its n bits of least posterior magnitude */
} dgn_ms_pp_t;

/* dgn_ms_decode_pp with a parameter set and a rule variant. hard as for
   dgn_ms_decode_params, from the re-decode when the post-processor ran. */
void dgn_ms_decode_pp_params(const dgn_ms_params_t *par, const dgn_ms_pp_t *pp,
                             const dgn_code_t *code, int s, int m, int p, int stage, int nimg,
                             const uint8_t *const images[], uint32_t llr, int cap, int offset,
                             uint8_t *out, uint8_t *hard, dgn_ms_result_t *res);

/* Suspect list of the last decode's failed stage: row and check bit of each unsatisfied
   check, in row order then bit order. Returns the count (up to max entries written), 0 when
   the stage converged, or -1 when the weight passed DGN_MS_PP_LIST_MAX. */
int dgn_ms_last_list(int *row, int *bit, int max);

/* Q of every column after the erase of the last post-processed decode, column c bit j at
   q[DGN_Z * c + j] for c below DGN_KB_4K + MB, inactive columns 0. Returns 1 when the
   post-processor ran in that decode, else 0 and q is left unchanged. */
int dgn_ms_last_pp_input(int8_t *q);

/* CHECK-NODE FOLD */
/* New row state of one check bit, built edge by edge in any order */
typedef struct {
  int min1, min2, pos, sign;
} dgn_ms_fold_t;

void dgn_ms_fold_init(dgn_ms_fold_t *fold);
void dgn_ms_fold_edge(dgn_ms_fold_t *fold, int code, int position, int sign);

/* Row states with MIN1 equal to MIN2 seen by the last decode, over all commits */
long dgn_ms_last_ties(void);

/* Posteriors of the last decode's iterations that the minima without their limit would have
   driven past the APP limit, where the limited minima kept them within it */
long dgn_ms_last_limit_kept(void);

#ifdef __cplusplus
}
#endif

#endif
