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

typedef struct {
  int converged;   /* 1 when the check pass found a zero syndrome */
  int iterations;  /* ITERATIONS of the stage */
  int corrected;   /* stored bits whose decision differs from image 0 (0 unless converged) */
  int synd_weight; /* SYNDROME: 0 when converged, the final weight at the cap */
  int edges;       /* E of the release bound: edges of the job's code view */
  int check_passes;
} dgn_ms_result_t;

/* Bit-exact min-sum stage of the interface specification, section "Min-sum path".
   images[0..nimg-1] are stored images of dgn_image_bytes(code, s, m, p) bytes, llr holds
   the eight 4-bit channel codes (entry e in bits 4e+3:4e of the descriptor), stage is
   DGN_MS_STAGE_HARD (image 0 alone) or DGN_MS_STAGE_SOFT. out receives the S + M decoded
   bytes when the stage converged and is left unchanged otherwise. */
void dgn_ms_decode(const dgn_code_t *code, int s, int m, int p, int stage, int nimg,
                   const uint8_t *const images[], uint32_t llr, int cap, int offset,
                   uint8_t *out, dgn_ms_result_t *res);

#ifdef __cplusplus
}
#endif

#endif
