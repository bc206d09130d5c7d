#ifndef DGN_BP_H
#define DGN_BP_H

#include <stdint.h>

#include "dgn_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Both domains clip variable-to-check messages at this LLR magnitude, so they run the same
   algorithm and differ only in rounding. Above it a double soft bit no longer resolves 1 - |T|. */
#define DGN_BP_LLR_CLIP 25.0

/* channel_llr has one LLR per stored bit (bit k of image byte b at index 8b+k), positive
   toward 0. Shortened bits are known zeros and punctured bits start as erasures. hard_out
   receives the decoded stored image (dgn_image_bytes bytes). The return value is 1 when the
   syndrome reached zero, and iterations is 0 when the channel decisions already satisfy it. */
int dgn_bp_decode_llr(const dgn_code_t *code, int s, int m, int p, const double *channel_llr,
                      int cap, uint8_t *hard_out, int *iterations);

int dgn_bp_decode_softbit(const dgn_code_t *code, int s, int m, int p, const double *channel_llr,
                          int cap, uint8_t *hard_out, int *iterations);

#ifdef __cplusplus
}
#endif

#endif
