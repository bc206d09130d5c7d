#ifndef PP_CASES_H
#define PP_CASES_H

#include <stdint.h>

#include "dgn_model.h"
#include "dgn_ms_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* A frame of the post-processor cases is one line of key=value fields after the case
   name, for example

     rescue_hard mb=16 s=4096 m=64 p=0 stage=1 nimg=1 ber=0.0035 sigma=0 seed=0xc45e0002
       llr=0xa2b98013 cap=10 offset=2 pp_wmax=16 pp_cap=30 w=16 pp=1 outcome=rescue
       iterations=16

   on one line. The data and the channel come from one generator seeded with seed: the
   S + M data bytes first, then the channel draws, hard errors at ber on image 0
   (stage 1) or nimg reads of the two-level Gaussian channel at sigma (stage 2). w, pp,
   outcome and iterations are the expected result of the bit-exact model. outcome is one
   of none (the post-processor did not run), rescue (it converged to the sent data),
   wrong (it converged to other data) and fail (the re-decode failed).

   An optional field chain=j1:j2:... flips, after the channel and in every image, bit j of
   p0 and bit (j - x) mod 256 of p1 to p(MB-1) for each lane j listed. Each lane leaves
   check bit j of row m unsatisfied and every other check as it was, because every other
   row meets two of the flips at the same check bit. */

#define DGN_PP_NAME_MAX 32
#define DGN_PP_CHAIN_MAX 16

enum { DGN_PP_NONE, DGN_PP_RESCUE, DGN_PP_WRONG, DGN_PP_FAIL };

typedef struct {
  char name[DGN_PP_NAME_MAX];
  int mb, s, m, p, stage, nimg;
  double ber, sigma;
  uint64_t seed;
  uint32_t llr;
  int cap, offset, pp_wmax, pp_cap;
  int chain_lanes, chain[DGN_PP_CHAIN_MAX];
  int w, pp, outcome, iterations; /* expected */
} dgn_pp_case_t;

/* Parses a line into pc. Returns 1 for a case, 0 for a comment or blank line and -1 for a
   malformed line. The expected fields may be missing, and are then -1. */
int dgn_pp_case_parse(const char *line, dgn_pp_case_t *pc);

/* Writes the line of pc, without a newline, into buf of size bytes */
void dgn_pp_case_format(const dgn_pp_case_t *pc, char *buf, int size);

/* Default matrix slot of a code with mb block rows (20, 16 or 12), or -1 */
int dgn_pp_slot(int mb);

/* Data and channel images of the case. info receives S + M bytes and image k its stored
   image of dgn_image_bytes bytes (k below nimg, image 0 alone for stage 1). The encoded
   image goes to sent when not NULL. Returns the stored image length, or -1 when the
   geometry is not one of the code's or a chain bit is punctured. */
int dgn_pp_case_frame(const dgn_pp_case_t *pc, dgn_code_t *code, uint8_t *info,
                      uint8_t *const images[], uint8_t *sent);

/* Frame and model result of the case. out holds the S + M decoded bytes when res
   converged and is untouched otherwise. Returns the outcome code. */
int dgn_pp_case_run(const dgn_pp_case_t *pc, dgn_code_t *code, uint8_t *info,
                    uint8_t *const images[], uint8_t *out, dgn_ms_result_t *res);

/* Information bits that the case's stage decides wrong at its end, converged or not, or -1
   when the frame does not build or the decode disagrees with dgn_pp_case_run */
int dgn_pp_case_wrong_bits(const dgn_pp_case_t *pc);

/* Flips the chain of lane j in a stored image of s + m information bytes and p punctured
   bits. Returns -1, with the image untouched, when one of its bits is punctured. */
int dgn_pp_chain_flip(const dgn_code_t *code, int s, int m, int p, int lane, uint8_t *image);

/* FLAT FORM FOR DPI-C */
/* Indices of the params array of dgn_pp_case_build */
enum {
  DGN_PP_MB, DGN_PP_S, DGN_PP_M, DGN_PP_P, DGN_PP_STAGE, DGN_PP_NIMG, DGN_PP_LLR,
  DGN_PP_CAP, DGN_PP_OFFSET, DGN_PP_WMAX, DGN_PP_PPCAP, DGN_PP_LEN,
  /* model result */
  DGN_PP_CONVERGED, DGN_PP_ITERATIONS, DGN_PP_SYNDROME, DGN_PP_CORRECTED, DGN_PP_PP,
  DGN_PP_WEIGHT, DGN_PP_PP_ITERATIONS, DGN_PP_OUTCOME,
  DGN_PP_PARAMS
};

/* Rebuilds the case of line: info (DGN_INFO_BYTES_4K), images (DGN_READS_MAX images, image
   k at offset k x DGN_IMAGE_BYTES_4K), out (the model's decoded bytes when it converged,
   else untouched) and params (DGN_PP_PARAMS entries, LLR as its 32-bit pattern).
   Returns 0 when the model's result matches the expected w, pp, outcome and iterations
   of the line, 1 on a mismatch and -1 for a malformed line. */
int dgn_pp_case_build(const char *line, uint8_t *info, uint8_t *images, uint8_t *out,
                      int *params);

#ifdef __cplusplus
}
#endif

#endif
