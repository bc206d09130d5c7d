// Checks that the fast-path result writer reports OK only for a converged job whose CRC matched.
`include "dgn_assert.svh"

module dgn_result_writer_formal
  import dgn_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               job_valid_i,
    input dgn_wr_job_t        job_i,
    input logic [    Z-1:0]   col_data_i,
    input logic [    Z-1:0]   col_flips_i,
    input logic               wr_req_ready_i,
    input logic               wr_beat_ready_i,
    input logic               wr_rsp_valid_i,
    input logic               wr_rsp_err_i,
    input logic               rsp_ready_i,
    input logic               stat_clr_i,
    input logic               ms_stat_valid_i,
    input logic               ms_stat_ready_i,
    input dgn_job_rsp_t       ms_stat_rsp_i,
    input logic               ms_stat_xor_i,
    input logic               follow_i       // follow the job accepted now
);

  logic               job_ready;
  logic               col_rd_valid;
  logic [  COL_W-1:0] col_rd_col;
  logic               rsp_valid;
  dgn_job_rsp_t       rsp;

  // The CRC unit and the output stream are cut out, so the CRC of the data is free.
  dgn_result_writer u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (job_valid_i),
      .job_i          (job_i),
      .job_ready_o    (job_ready),
      .col_rd_valid_o (col_rd_valid),
      .col_rd_col_o   (col_rd_col),
      .col_data_i     (col_data_i),
      .col_flips_i    (col_flips_i),
      .done_o         (),
      .wr_req_valid_o (),
      .wr_req_o       (),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_beat_valid_o(),
      .wr_beat_o      (),
      .wr_beat_ready_i(wr_beat_ready_i),
      .wr_rsp_valid_i (wr_rsp_valid_i),
      .wr_rsp_err_i   (wr_rsp_err_i),
      .wr_rsp_ready_o (),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .rsp_ready_i    (rsp_ready_i),
      .stat_clr_i     (stat_clr_i),
      .stats_o        (),
      .ms_stat_valid_i(ms_stat_valid_i),
      .ms_stat_ready_i(ms_stat_ready_i),
      .ms_stat_rsp_i  (ms_stat_rsp_i),
      .ms_stat_xor_i  (ms_stat_xor_i)
  );

  dgn_result_writer_check u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .follow_i      (follow_i),
      .accept_i      (job_valid_i && job_ready),
      .job_i         (job_i),
      .col_rd_valid_i(col_rd_valid),
      .col_rd_col_i  (col_rd_col),
      .crc_i         (u_dut.crc),
      .rsp_valid_i   (rsp_valid),
      .rsp_i         (rsp),
      .rsp_ready_i   (rsp_ready_i),
      .following_o   (),
      .tag_o         ()
  );

`ifdef FORMAL
  // Reset in the first cycle. The CRC is only copied and compared, so four values give
  // every pattern of matches among the jobs the writer holds.
  logic f_started_q = 1'b0;
  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
  end

  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
    end
    assume (u_dut.crc < 32'd4);
    assume (job_i.crc < 32'd4);
    if (job_valid_i && job_i.result == BF_CONVERGED) begin
      assume (job_i.synd_weight == '0);
    end
    // Descriptors are checked before decoding: 12, 16 or 20 parity rows, at most 64 B of
    // metadata
    if (job_valid_i) begin
      assume (job_i.mb == MB_W'(12) || job_i.mb == MB_W'(16) || job_i.mb == MB_W'(20));
      assume (job_i.geom.mq <= MQ_W'(MQ_MAX));
    end
  end

  // INDUCTION HELPERS
  // Entries of the response and result queues as the writer lays them out
  typedef struct packed {
    logic [TAG_W-1:0]         tag;
    logic                     estimate;
    dgn_bf_result_e           result;
    logic [ITER_COUNT_W-1:0]  iterations;
    logic [SYND_WEIGHT_W-1:0] synd_weight;
    logic [31:0]              crc;
  } track_t;

  typedef struct packed {
    logic [31:0]                  crc;
    logic [CORRECTED_COUNT_W-1:0] corrected;
  } result_t;

  localparam int unsigned JOBS = 2;

  track_t  [JOBS-1:0] track;  // oldest first
  result_t [JOBS-1:0] result;
  logic    [JOBS-1:0] track_live;
  logic    [JOBS-1:0] track_watched;
  logic    [JOBS-1:0] track_decode;  // converged decodes, each with a result entry
  logic    [     1:0] converged_ahead;  // converged jobs ahead of the followed one
  logic    [     1:0] results;
  logic    [     1:0] converged_live;
  logic               watched_live;
  logic               distinct;
  logic               tags_inside;
  logic               entry_kept;
  logic               open_clear;
  logic               rsp_kept;

  logic               following;
  logic [TAG_W-1:0]   watch_tag;
  logic [CRC_LAT+BF_RD_LAT-1:0] info_marks;  // last information reads on their way
  logic [       2:0]            last_marks;  // final reads whose result is not yet queued
  logic                         fresh;  // followed and converged, CRC not yet taken
  logic                         taken;  // CRC taken, result not yet queued
  assign following = u_check.following_q;
  assign watch_tag = u_check.tag_q;

  always_comb begin
    for (int k = 0; k < JOBS; k++) begin
      track[k] = track_t'(u_dut.u_track.mem_q[1'(k) + u_dut.u_track.rd_ptr_q]);
      result[k] = result_t'(u_dut.u_results.mem_q[1'(k) + u_dut.u_results.rd_ptr_q]);
      track_live[k] = 2'(k) < u_dut.u_track.count_q;
      track_watched[k] = following && track_live[k] && track[k].tag == watch_tag;
      track_decode[k] = track_live[k] && track[k].result == BF_CONVERGED && !track[k].estimate;
    end
    results = u_dut.u_results.count_q;
    converged_live = 2'(track_decode[0]) + 2'(track_decode[1]);
    watched_live = |track_watched;
    converged_ahead = '0;
    if (track_watched[1]) begin
      converged_ahead = 2'(track_decode[0]);
    end
    distinct = !(track_live[1] && track[0].tag == track[1].tag) &&
        !(u_dut.rsp_valid_q && track_live[0] && track[0].tag == u_dut.rsp_q.tag) &&
        !(u_dut.rsp_valid_q && track_live[1] && track[1].tag == u_dut.rsp_q.tag);
    tags_inside = (!track_live[0] || u_check.inside_q[track[0].tag]) &&
        (!track_live[1] || u_check.inside_q[track[1].tag]) &&
        (!u_dut.rsp_valid_q || u_check.inside_q[u_dut.rsp_q.tag]);
    // An estimate still taking images has no entry and no response yet
    open_clear = !u_check.open_q ||
        (!(track_live[0] && track[0].tag == u_check.open_tag_q) &&
         !(track_live[1] && track[1].tag == u_check.open_tag_q) &&
         !(u_dut.rsp_valid_q && u_dut.rsp_q.tag == u_check.open_tag_q) &&
         u_check.inside_q[u_check.open_tag_q]);
    for (int k = 0; k < BF_RD_LAT; k++) begin
      info_marks[k] = u_dut.read_tag_q[k].valid && u_dut.read_tag_q[k].last_info;
    end
    info_marks[BF_RD_LAT+:CRC_LAT] = u_dut.ret_info_last_q;
    last_marks = '0;
    for (int k = 0; k < BF_RD_LAT; k++) begin
      last_marks = last_marks + 3'(u_dut.read_tag_q[k].valid && u_dut.read_tag_q[k].last);
    end
    for (int k = 0; k <= CRC_LAT; k++) begin
      last_marks = last_marks + 3'(u_dut.ret_last_q[k]);
    end
    fresh = watched_live && u_check.converged_q && !u_check.crc_seen_q;
    taken = watched_live && u_check.converged_q && u_check.crc_seen_q &&
        results <= converged_ahead;
    entry_kept = 1'b1;
    for (int k = 0; k < JOBS; k++) begin
      if (track_watched[k]) begin
        entry_kept = entry_kept && track[k].estimate == u_check.estimate_q &&
            (u_check.estimate_q || (track[k].crc == u_check.expected_q &&
             (track[k].result == BF_CONVERGED) == u_check.converged_q &&
             (track[k].result != BF_CONVERGED || track[k].synd_weight == '0)));
      end
    end
    // The followed job's response, once made, is of its own kind
    rsp_kept = !(following && u_dut.rsp_valid_q && u_dut.rsp_q.tag == watch_tag) ||
        u_dut.rsp_estimate_q == u_check.estimate_q;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      track_ptr_h : assert (u_dut.u_track.wr_ptr_q ==
                            1'(u_dut.u_track.rd_ptr_q + u_dut.u_track.count_q[0]));
      result_ptr_h : assert (u_dut.u_results.wr_ptr_q ==
                             1'(u_dut.u_results.rd_ptr_q + u_dut.u_results.count_q[0]));
      track_count_h : assert (u_dut.u_track.count_q <= 2'(JOBS));
      result_count_h : assert (u_dut.u_results.count_q <= 2'(JOBS));
      distinct_h : assert (distinct);
      inside_h : assert (tags_inside);
      following_h : assert (!following || u_check.inside_q[watch_tag]);
      owed_h : assert (!following || watched_live ||
                       (u_dut.rsp_valid_q && u_dut.rsp_q.tag == watch_tag) ||
                       (u_check.open_q && u_check.open_tag_q == watch_tag));
      open_h : assert (open_clear);
      followed_open_h : assert (!(following && u_check.open_q &&
                                  u_check.open_tag_q == watch_tag) || u_check.estimate_q);
      // An estimate reads no columns
      estimate_h : assert (!u_check.estimate_q ||
                           (!u_check.converged_q && !u_check.reading_q &&
                            u_check.crc_due_q == '0 && !u_check.crc_seen_q));
      entry_h : assert (entry_kept);
      rsp_kind_h : assert (rsp_kept);
      // The followed job's result sits behind those of the converged jobs ahead of it
      pairing_h : assert (!(watched_live && u_check.converged_q && results > converged_ahead) ||
                          (u_check.crc_seen_q &&
                           result[converged_ahead].crc == u_check.crc_seen_value_q));
      hold_h : assert (!(watched_live && u_check.converged_q && u_check.crc_seen_q &&
                         results <= converged_ahead) ||
                       u_dut.crc_hold_q == u_check.crc_seen_value_q);
      // Phases of the followed job: columns read, CRC due, CRC taken
      phase_h : assert (
          (!u_check.reading_q || (u_check.crc_due_q == '0 && !u_check.crc_seen_q)) &&
          (u_check.crc_due_q == '0 || !u_check.crc_seen_q) &&
          (u_check.crc_due_q & (u_check.crc_due_q - 1'b1)) == '0 &&
          (!(u_check.reading_q || u_check.crc_due_q != '0 || u_check.crc_seen_q) ||
           u_check.converged_q) &&
          (!(u_check.reading_q || u_check.crc_due_q != '0) || watched_live) &&
          (!(watched_live && u_check.converged_q) ||
           (u_check.reading_q || u_check.crc_due_q != '0 || u_check.crc_seen_q)));
      issue_h : assert (!u_dut.issuing_q ||
                        (u_dut.issue_last_q < COL_W'(KB) &&
                         (u_dut.issue_parity_last_q == COL_W'(KB + 11) ||
                          u_dut.issue_parity_last_q == COL_W'(KB + 15) ||
                          u_dut.issue_parity_last_q == COL_W'(KB + 19)) &&
                         (u_dut.issue_parity_q ?
                          u_dut.issue_col_q >= COL_W'(KB) &&
                          u_dut.issue_col_q <= u_dut.issue_parity_last_q :
                          u_dut.issue_col_q <= u_dut.issue_last_q)));
      reading_h : assert (!(following && u_check.reading_q) ||
                          (u_dut.issuing_q && !u_dut.issue_parity_q &&
                           u_dut.issue_last_q == u_check.last_col_q &&
                           u_dut.issue_col_q <= u_check.last_col_q && info_marks == '0));
      due_h : assert (!(following && u_check.crc_due_q != '0) ||
                      (info_marks == u_check.crc_due_q && u_dut.issuing_q &&
                       u_dut.issue_parity_q));
      // Converged jobs in order: results queued, final reads on their way, the job reading
      count_h : assert (3'(converged_live) == 3'(results) + last_marks + 3'(u_dut.issuing_q));
      fresh_h : assert (!fresh ||
                        (u_dut.issuing_q && 3'(results) + last_marks == 3'(converged_ahead)));
      quiet_h : assert (!taken || info_marks == '0);
      // A job taken after the followed one has read a column at most for each stage
      // that the followed job's final read has passed since
      next_h : assert (!(taken && u_dut.issuing_q && !u_dut.issue_parity_q) ||
                       (u_dut.read_tag_q[0].valid && u_dut.read_tag_q[0].last &&
                        u_dut.issue_col_q == '0) ||
                       (u_dut.read_tag_q[1].valid && u_dut.read_tag_q[1].last &&
                        u_dut.issue_col_q <= COL_W'(1)) ||
                       (u_dut.ret_last_q[0] && u_dut.issue_col_q <= COL_W'(2)) ||
                       (u_dut.ret_last_q[1] && u_dut.issue_col_q <= COL_W'(3)) ||
                       (u_dut.ret_last_q[2] && u_dut.issue_col_q <= COL_W'(4)));
    end
  end
`endif

endmodule
