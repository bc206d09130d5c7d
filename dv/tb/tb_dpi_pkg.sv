package tb_dpi_pkg;

  // C MODEL
  import "DPI-C" function void dgn_dpi_code_reset(input int slot);
  import "DPI-C" function void dgn_dpi_code_cfg(
    input int slot,
    input int mb,
    input int m,
    input int x
  );
  import "DPI-C" function void dgn_dpi_code_circ(
    input int slot,
    input int col,
    input int group,
    input int row_idx,
    input int shift
  );
  import "DPI-C" function int dgn_dpi_code_get_cfg(input int slot);
  import "DPI-C" function int dgn_dpi_code_get_circ(
    input int slot,
    input int col,
    input int group
  );
  import "DPI-C" function int dgn_dpi_code_check(input int slot);
  import "DPI-C" function int dgn_dpi_image_bytes(
    input int slot,
    input int s,
    input int m,
    input int p
  );
  import "DPI-C" function int dgn_dpi_crc32(
    input byte unsigned buffer[],
    input int len
  );
  import "DPI-C" function int dgn_dpi_xor(
    input int nsrc,
    input byte unsigned sources[],
    input int len,
    output byte unsigned out[]
  );
  import "DPI-C" function void dgn_dpi_encode(
    input int slot,
    input int s,
    input int m,
    input int p,
    input byte unsigned info[],
    output byte unsigned image[]
  );
  import "DPI-C" function void dgn_dpi_bf_decode(
    input int slot,
    input int s,
    input int m,
    input int p,
    input byte unsigned image[],
    input int sched,
    input int cap,
    output byte unsigned out[],
    output int converged,
    output int iterations,
    output int corrected,
    output int synd_weight
  );
  import "DPI-C" function int dgn_dpi_syndrome_weight(
    input int slot,
    input int s,
    input int m,
    input int p,
    input byte unsigned image[]
  );
  import "DPI-C" function void dgn_dpi_channel_seed(input int seed);
  import "DPI-C" function int dgn_dpi_channel_hard(
    inout byte unsigned image[],
    input int len,
    input int ber_ppb
  );
  import "DPI-C" function void dgn_dpi_channel_vt(
    input byte unsigned image[],
    input int len,
    input int sigma_milli,
    input int step_milli,
    input int reads
  );
  import "DPI-C" function void dgn_dpi_channel_vt_image(
    input int read,
    output byte unsigned image[],
    input int len
  );
  import "DPI-C" function void dgn_dpi_channel_levels(
    input byte unsigned image[],
    input int len,
    input int sigma_milli,
    input int d0_milli,
    input int d1_milli,
    input int t0_milli,
    input int step_milli,
    input int reads
  );
  import "DPI-C" function int dgn_dpi_levels_best(
    input int sigma_milli,
    input int d0_milli,
    input int d1_milli
  );
  import "DPI-C" function int dgn_dpi_channel_llr(
    input int sigma_milli,
    input int step_milli,
    input int reads,
    input int hard_app
  );

  // TRANSACTION-LEVEL MODEL
  import "DPI-C" function void dgn_dpi_tlm_reset();
  import "DPI-C" function void dgn_dpi_tlm_slot_enable(
    input int slot,
    input int enabled
  );
  import "DPI-C" function void dgn_dpi_tlm_set_bf_cap(input int cap);
  import "DPI-C" function void dgn_dpi_tlm_set_ms_cap(input int cap);
  import "DPI-C" function void dgn_dpi_tlm_set_ms_offset(input int offset);
  import "DPI-C" function void dgn_dpi_tlm_set_sched(
    input int n,
    input int value
  );
  import "DPI-C" function void dgn_dpi_tlm_set_pp(
    input int wmax,
    input int cap
  );
  import "DPI-C" function void dgn_dpi_tlm_set_cq(
    input longint base,
    input int entries
  );
  import "DPI-C" function void dgn_dpi_tlm_mem_write(
    input longint addr,
    input byte unsigned buffer[],
    input int len
  );
  import "DPI-C" function void dgn_dpi_tlm_error_range(
    input longint lo,
    input longint hi,
    input int write
  );
  import "DPI-C" function void dgn_dpi_tlm_error_range_reread(
    input longint lo,
    input longint hi
  );
  import "DPI-C" function void dgn_dpi_tlm_error_range_count(
    input longint lo,
    input longint hi
  );
  import "DPI-C" function void dgn_dpi_tlm_error_clear();
  import "DPI-C" function int dgn_dpi_tlm_submit(
    input longint addr,
    input int index
  );
  import "DPI-C" function void dgn_dpi_tlm_abort(
    input int cid,
    input int must
  );
  import "DPI-C" function int dgn_dpi_tlm_predict(
    input longint addr,
    output int stage,
    output int iterations
  );
  import "DPI-C" function int dgn_dpi_tlm_predict_pp(
    input longint addr,
    output int stage,
    output int iterations,
    output int pp,
    output int pp_weight,
    output int syndrome
  );
  import "DPI-C" function void dgn_dpi_tlm_drop_unfinished();
  import "DPI-C" function int dgn_dpi_tlm_write_allowed(input longint addr);
  import "DPI-C" function int dgn_dpi_tlm_job_dst(
    input int cid,
    output longint addr,
    output int len
  );
  import "DPI-C" function int dgn_dpi_tlm_cpl_dst(
    input byte unsigned cqe[],
    output longint addr,
    output int len
  );
  import "DPI-C" function int dgn_dpi_tlm_job_src(
    input int cid,
    output longint addr,
    output int len
  );
  import "DPI-C" function int dgn_dpi_tlm_job_reads(
    input int cid,
    input int k,
    output longint addr,
    output int len
  );
  import "DPI-C" function int dgn_dpi_tlm_job_read_count(input int cid);
  import "DPI-C" function int dgn_tlm_jobs_with_cid(input int cid);
  import "DPI-C" function int dgn_tlm_job_ranges(
    input int cid,
    input int n,
    output longint src,
    output int src_len,
    output longint dst,
    output int dst_len
  );
  import "DPI-C" function int dgn_dpi_tlm_complete(
    input byte unsigned cqe[],
    input byte unsigned dst[],
    input int dst_len,
    input int sq_tail,
    input int sq_entries
  );
  import "DPI-C" function int dgn_dpi_tlm_outstanding();
  import "DPI-C" function void dgn_dpi_tlm_stats_clear();
  import "DPI-C" function void dgn_dpi_tlm_stat_bounds(
    input int which,
    output int lo,
    output int hi
  );
  import "DPI-C" function int dgn_dpi_tlm_expected_status(input int cid);
  import "DPI-C" function int dgn_dpi_tlm_expected_record(
    input int cid,
    output byte unsigned record[]
  );
  import "DPI-C" function int dgn_dpi_tlm_checked();
  import "DPI-C" function int dgn_dpi_tlm_errors();

  // POST-PROCESSOR CASES
  import "DPI-C" function int dgn_dpi_pp_case(
    input string file,
    input string name,
    output int params[]
  );
  import "DPI-C" function longint dgn_dpi_pp_case_search(
    input string file,
    input string name,
    input string fields,
    input int want,
    input int tries,
    output int params[]
  );
  import "DPI-C" function string dgn_dpi_pp_case_line();
  import "DPI-C" function void dgn_dpi_pp_case_info(output byte unsigned info[]);
  import "DPI-C" function void dgn_dpi_pp_case_image(
    input int k,
    output byte unsigned image[]
  );
  import "DPI-C" function void dgn_dpi_pp_case_out(output byte unsigned out[]);
  import "DPI-C" function int dgn_dpi_pp_case_list(
    output int rows[],
    output int bits[]
  );
  import "DPI-C" function int dgn_dpi_pp_case_wrong_bits();
  import "DPI-C" function int dgn_dpi_pp_case_limit_kept();

  localparam int unsigned IMAGE_MAX = 4800;
  localparam int unsigned READS_MAX = 5;

endpackage
