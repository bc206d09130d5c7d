#ifndef DGN_MODEL_H
#define DGN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* CODE FAMILY */
#define DGN_Z 256
#define DGN_KB_4K 130 /* information block columns of the 4 KiB codeword */
#define DGN_KB_8K 260 /* and of the 8 KiB codeword */
#define DGN_KB_MAX DGN_KB_8K
#define DGN_MB_MAX 40
#define DGN_NB_MAX (DGN_KB_MAX + DGN_MB_MAX)
#define DGN_GROUPS 4
#define DGN_COL_BYTES 32
#define DGN_MB_MAX_4K 20
#define DGN_INFO_BYTES_4K (DGN_KB_4K * DGN_COL_BYTES)
#define DGN_INFO_BYTES_MAX (DGN_KB_MAX * DGN_COL_BYTES)
#define DGN_IMAGE_BYTES_4K (DGN_INFO_BYTES_4K + DGN_MB_MAX_4K * DGN_COL_BYTES)
#define DGN_IMAGE_BYTES_MAX (DGN_INFO_BYTES_MAX + DGN_MB_MAX * DGN_COL_BYTES)
#define DGN_BF_LANES 8
#define DGN_BF_WORDS ((DGN_NB_MAX + DGN_BF_LANES - 1) / DGN_BF_LANES)
#define DGN_BF_SCHED_LEN 8

typedef struct {
  int kb, mb, m, x;
  unsigned char row_idx[DGN_KB_MAX][4];
  unsigned char shift[DGN_KB_MAX][4];
} dgn_code_t;

typedef struct {
  int converged, iterations, corrected, synd_weight;
} dgn_bf_result_t;

/* Default matrices of slots 0..2 (reset contents of the code table). Every other slot
   reads as an empty 4 KiB code, because the code table of this release holds no other size. */
void dgn_code_default(int slot, dgn_code_t *code);

/* Default 8 KiB code k (MB 24, 32, 40 for k = 0..2) */
#define DGN_DEFAULT_CODES_8K 3
void dgn_code_default_8k(int k, dgn_code_t *code);

/* Slot enable check: 0 when accepted, else the SLOT_STATUS.ERR code */
int dgn_code_check(const dgn_code_t *code);

/* Geometry: s data bytes, m metadata bytes, p punctured bits */
int dgn_image_bytes(const dgn_code_t *code, int s, int m, int p);
int dgn_info_cols(int s, int m);
int dgn_info_bytes(const dgn_code_t *code);

/* 1 when s, m and p are a geometry of the code's size (sector, metadata and puncturing
   steps, and s + m within the information part) */
int dgn_geometry_ok(const dgn_code_t *code, int s, int m, int p);

uint32_t dgn_crc32(const uint8_t *buf, int len);
uint32_t dgn_crc32_update(uint32_t crc, const uint8_t *buf, int len);

void dgn_encode(const dgn_code_t *code, int s, int m, int p, const uint8_t *info,
                uint8_t *image);

void dgn_bf_decode(const dgn_code_t *code, int s, int m, int p, const uint8_t *image,
                   const uint8_t thresholds[8], int cap, uint8_t *out,
                   dgn_bf_result_t *res);

/* Weight of H*y after the punctured start (zero for every encoded image) */
int dgn_syndrome_weight(const dgn_code_t *code, int s, int m, int p, const uint8_t *image);

/* XOR JOBS */
#define DGN_XOR_SOURCES_MAX 64

/* Byte-wise XOR of nsrc buffers of len bytes into out, which may be source 0 but no other.
   Returns the CRC-32 of the result. */
uint32_t dgn_xor(int nsrc, const uint8_t *const sources[], int len, uint8_t *out);

/* READ-THRESHOLD ESTIMATE */
#define DGN_EST_IMAGES 5
#define DGN_EST_WEIGHT_PER_ROW 112 /* weight limit per block row, 7/16 of the checks */
#define DGN_EST_NO_WEIGHT 0x1FFF   /* LEAST when no image takes part */
#define DGN_EST_RECORD_BYTES 32

typedef struct {
  /* inputs */
  int nimg, mb, stored;
  int weight[DGN_EST_IMAGES], ones[DGN_EST_IMAGES];
  /* decision */
  int part, count, few, least, first, last, edge_lo, edge_hi, offset;
} dgn_est_t;

/* Ones among the len stored bytes of an image */
int dgn_ones(const uint8_t *image, int len);

/* Weights and ones of nimg images, then the decision */
void dgn_estimate(const dgn_code_t *code, int s, int m, int p, int nimg,
                  const uint8_t *const images[], dgn_est_t *est);

/* Decision from nimg, mb, stored, weight and ones alone */
void dgn_est_decide(dgn_est_t *est);

/* The 32-byte record, dword 0 first, little-endian */
void dgn_est_pack(const dgn_est_t *est, uint8_t record[DGN_EST_RECORD_BYTES]);

/* Estimated best threshold in steps from image 0 */
double dgn_est_position(const dgn_est_t *est);

/* BF_SCHEDn register value to the eight thresholds (entry t-1 in bits 3t-1:3t-3) */
void dgn_sched_unpack(uint32_t reg, uint8_t thresholds[8]);

/* CHANNEL MODEL */
typedef struct {
  uint64_t state;
} dgn_rng_t;

void dgn_rng_seed(dgn_rng_t *rng, uint64_t seed);
uint64_t dgn_rng_next(dgn_rng_t *rng);
double dgn_rng_uniform(dgn_rng_t *rng);

/* Hard errors at a raw bit error rate on every stored bit; returns the number flipped */
int dgn_channel_hard(uint8_t *image, int len, double ber, dgn_rng_t *rng);

/* Fully erased sector: every stored byte reads 0xFF */
void dgn_channel_erased(uint8_t *image, int len);

#ifdef __cplusplus
}
#endif

#endif
