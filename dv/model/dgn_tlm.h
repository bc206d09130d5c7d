#ifndef DGN_TLM_H
#define DGN_TLM_H

#include <stdint.h>

#include "dgn_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Completion statuses */
enum {
  DGN_ST_OK = 0,
  DGN_ST_UNCORRECTABLE = 1,
  DGN_ST_CRC_MISMATCH = 2,
  DGN_ST_ABORTED = 3,
  DGN_ST_READ_ERROR = 4,
  DGN_ST_WRITE_ERROR = 5,
  DGN_ST_BAD_DESC = 6,
  DGN_ST_BAD_SLOT = 7,
  DGN_ST_ESTIMATED = 8
};

/* Opcodes */
enum { DGN_OP_ENCODE = 1, DGN_OP_DECODE = 2, DGN_OP_ESTIMATE = 3, DGN_OP_XOR = 4 };

/* Forget every job, error range and byte placed in memory */
void dgn_tlm_reset(void);

/* Register and code-table state that a job captures at fetch */
dgn_code_t *dgn_tlm_code(int slot);
void dgn_tlm_slot_enable(int slot, int enabled);
void dgn_tlm_set_bf_cap(int cap);
void dgn_tlm_set_ms_cap(int cap);
void dgn_tlm_set_ms_offset(int offset);
void dgn_tlm_set_sched(int n, uint32_t value);
void dgn_tlm_set_pp(int wmax, int cap); /* PP_CTRL */
void dgn_tlm_set_cq(uint64_t base, int entries);

/* Bytes the testbench placed in buffer memory */
void dgn_tlm_mem_write(uint64_t addr, const uint8_t *buf, int len);
void dgn_tlm_mem_read(uint64_t addr, uint8_t *buf, int len);

/* Error responses the memory returns for [lo, hi) */
void dgn_tlm_error_range(uint64_t lo, uint64_t hi, int write);
/* Error responses on [lo, hi) for the post-processor's re-read of the images only, for a test
   that arms the memory once the stage's first reads have passed */
void dgn_tlm_error_range_reread(uint64_t lo, uint64_t hi);
/* Error responses on [lo, hi) for the count pass of a converged min-sum stage only, the read
   of image 0 after the output pass */
void dgn_tlm_error_range_count(uint64_t lo, uint64_t hi);
void dgn_tlm_error_clear(void);

/* Submission entry at addr, ring index; returns the job number (0..) or -1 */
int dgn_tlm_submit(uint64_t addr, int index);

/* Outcome of the entry at addr without submitting it: returns the status and gives the last
   stage run and its iterations */
int dgn_tlm_predict(uint64_t addr, int *stage, int *iterations);

/* The same with the post-processor of the last stage (whether it ran, and PP_WEIGHT of the
   completion) and the final syndrome weight */
int dgn_tlm_predict_pp(uint64_t addr, int *stage, int *iterations, int *pp, int *pp_weight,
                       int *syndrome);

/* Abort of a CID: every unfinished job with that CID may (must=0) or must (must=1) abort */
void dgn_tlm_abort(int cid, int must);

/* Reset of the block: unfinished jobs are dropped */
void dgn_tlm_drop_unfinished(void);

/* A byte the block wrote: 1 when it lies in a range the block may write */
int dgn_tlm_write_allowed(uint64_t addr);

/* Destination of the oldest unfinished job with this CID */
int dgn_tlm_job_dst(int cid, uint64_t *addr, int *len);

/* Destination of the unfinished job that a completion entry belongs to */
int dgn_tlm_cpl_dst(const uint8_t cqe[16], uint64_t *addr, int *len);

/* Source (image 0 or encode input) of the oldest unfinished job with this CID */
int dgn_tlm_job_src(int cid, uint64_t *addr, int *len);

/* Read k of the oldest unfinished decode, estimate or XOR job with this CID, 0 when there is
   no such read. A decode or an estimate has images 0 to 4 as far as its stages read them and
   the image list at 5. An XOR job has sources 0 to 4 at k = 0 to 4, the list beats it may
   have read as one range at 5, and source q > 4 at k = q + 1, each as far as the job may
   have read before it failed. */
int dgn_tlm_job_reads(int cid, int k, uint64_t *addr, int *len);

/* Bound on k for dgn_tlm_job_reads of the oldest unfinished job with this CID */
int dgn_tlm_job_read_count(int cid);

/* Unfinished jobs with this CID; several only when software reuses a CID */
int dgn_tlm_jobs_with_cid(int cid);

/* Source and destination of the n-th oldest unfinished job with this CID; 0 when none.
   Called from the testbench as a DPI import, hence the plain C types. */
int dgn_tlm_job_ranges(int cid, int n, long long *src, int *src_len, long long *dst,
                       int *dst_len);

/* Check one completion entry and the destination bytes now in memory; returns errors found */
int dgn_tlm_complete(const uint8_t cqe[16], const uint8_t *dst, int dst_len, int sq_tail,
                     int sq_entries);

/* Jobs submitted and not yet completed */
int dgn_tlm_outstanding(void);

/* Expected status of the oldest unfinished job with this CID, or -1 */
int dgn_tlm_expected_status(int cid);

/* Expected record of the oldest unfinished estimate with this CID that completes as
   ESTIMATED; 0 when there is none */
int dgn_tlm_expected_record(int cid, uint8_t record[DGN_EST_RECORD_BYTES]);

/* Statistics registers in address order, as bounds: an ABORTED completion may or may not
   count the results of its stages */
enum {
  DGN_STAT_DECODES = 0,
  DGN_STAT_CORRECTED,
  DGN_STAT_UNCORR,
  DGN_STAT_CRC_FAIL,
  DGN_STAT_BITS,
  DGN_STAT_ITERS,
  DGN_STAT_PP_RUNS,
  DGN_STAT_PP_RESCUES,
  DGN_STATS
};
void dgn_tlm_stats_clear(void);
void dgn_tlm_stats_bounds(int which, uint32_t *lo, uint32_t *hi);

/* Totals: completions checked, errors found */
int dgn_tlm_checked(void);
int dgn_tlm_errors(void);

#ifdef __cplusplus
}
#endif

#endif
