// Fast-path result writer with the output stream, CRC check and responses.

`include "dgn_assert.svh"

module dgn_result_writer
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Decoder
    input  logic                    job_valid_i,
    input  dgn_wr_job_t             job_i,
    output logic                    job_ready_o,
    output logic                    col_rd_valid_o,
    output logic        [COL_W-1:0] col_rd_col_o,
    input  logic        [    Z-1:0] col_data_i,
    input  logic        [    Z-1:0] col_flips_i,
    output logic                    done_o,

    // Write client
    output logic       wr_req_valid_o,
    output dgn_xfer_t  wr_req_o,
    input  logic       wr_req_ready_i,
    output logic       wr_beat_valid_o,
    output dgn_wbeat_t wr_beat_o,
    input  logic       wr_beat_ready_i,
    input  logic       wr_rsp_valid_i,
    input  logic       wr_rsp_err_i,
    output logic       wr_rsp_ready_o,

    // Job engine
    output logic         rsp_valid_o,
    output dgn_job_rsp_t rsp_o,
    input  logic         rsp_ready_i,
    input  logic         stat_clr_i,
    output dgn_stats_t   stats_o,

    // Min-sum results as the job engine takes them
    input logic         ms_stat_valid_i,
    input logic         ms_stat_ready_i,
    input dgn_job_rsp_t ms_stat_rsp_i,
    input logic         ms_stat_xor_i  // an XOR job's response, never counted
);

  localparam int unsigned COL_BUF_DEPTH = 4;  // covers the read latency and the credit return
  localparam int unsigned CREDIT_W = $clog2(COL_BUF_DEPTH + 1);
  localparam int unsigned JOB_DEPTH = 2;  // jobs between intake and response
  localparam int unsigned QWORDS = Z / 64;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = Z / CHUNK_W;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_W + 1);
  localparam int unsigned COL_COUNT_W = $clog2(Z + 1);
  localparam int unsigned BEAT_DWORDS = AXI_DATA_W / 32;

  typedef struct packed {
    logic [TAG_W-1:0]         tag;
    logic                     estimate;
    dgn_bf_result_e           result;
    logic [ITER_COUNT_W-1:0]  iterations;
    logic [SYND_WEIGHT_W-1:0] synd_weight;
    logic [31:0]              crc;
  } track_t;

  typedef struct packed {
    logic                  record;  // an estimate record, one beat
    dgn_geom_t             geom;
    logic [AXI_ADDR_W-1:0] dst;
  } out_job_t;

  typedef struct packed {
    logic [31:0]                  crc;
    logic [CORRECTED_COUNT_W-1:0] corrected;
  } result_t;

  typedef struct packed {
    logic [Z-1:0]     data;
    logic [COL_W-1:0] col;
    logic             last;
  } buffered_col_t;

  typedef struct packed {
    logic                   valid;
    logic                   parity;         // counted only, never written
    logic                   first;
    logic                   last_info;
    logic                   last;           // final read of the job
    logic [2:0]             qwords;
    logic [COL_BYTES_W-1:0] punctured;      // bytes to mask at the top of this column
  } read_tag_t;

  // INTAKE
  logic             converged;
  logic             accept;
  logic             decode_accept;
  logic             read_start;
  logic             est_image_ready;
  logic             issuing_q;
  logic             issue_parity_q;
  logic [COL_W-1:0] issue_col_q;
  logic [COL_W-1:0] issue_last_q;
  logic [COL_W-1:0] issue_parity_last_q;
  logic [      1:0] issue_tail_q;
  logic [ PQ_W-1:0] issue_pq_q;
  logic             track_in_ready;
  logic             out_job_in_ready;

  // Every report waits while the estimator holds a record that has not gone out. A ready
  // that looked at the estimate bit would let decodes pass, but it would add a path from the
  // decoder's port to its ready, and the record leaves right after the streams queued ahead.
  assign job_ready_o   = !issuing_q && track_in_ready && out_job_in_ready && est_image_ready;
  assign converged     = job_i.result == BF_CONVERGED;
  assign accept        = job_valid_i && job_ready_o;
  assign decode_accept = accept && !job_i.estimate;
  assign read_start    = decode_accept && converged;

  // ESTIMATES
  // The images of one estimate arrive back to back from image 0. Each is taken at once and
  // its plane released, and the last one decides the outcome: ABORTED before READ_ERROR,
  // and a record only when neither was reported.
  logic            est_accept;
  logic            est_finish;
  logic            est_aborted;
  logic            est_read_err;
  logic            est_record;
  logic            est_aborted_q;
  logic            est_read_err_q;
  logic            est_record_valid;
  logic            est_record_ready;
  dgn_est_record_t est_record_data;
  dgn_bf_result_e  est_result;

  assign est_accept   = accept && job_i.estimate;
  assign est_finish   = est_accept && job_i.img_last;
  assign est_aborted  = job_i.result == BF_ABORTED || (job_i.img_idx != '0 && est_aborted_q);
  assign est_read_err = job_i.result == BF_READ_ERR || (job_i.img_idx != '0 && est_read_err_q);
  assign est_record   = est_finish && !est_aborted && !est_read_err;
  assign est_result   = est_aborted ? BF_ABORTED : (est_read_err ? BF_READ_ERR : BF_CONVERGED);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_aborted_q  <= 1'b0;
      est_read_err_q <= 1'b0;
    end else if (est_accept) begin
      est_aborted_q  <= est_aborted;
      est_read_err_q <= est_read_err;
    end
  end

  dgn_estimator u_estimator (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .image_valid_i (est_accept),
      .image_ready_o (est_image_ready),
      .image_idx_i   (job_i.img_idx),
      .image_last_i  (job_i.img_last),
      .image_drop_i  (est_aborted || est_read_err),
      .image_weight_i(job_i.synd_weight),
      .image_ones_i  (job_i.ones),
      .mb_i          (job_i.mb),
      .geom_i        (job_i.geom),
      .record_valid_o(est_record_valid),
      .record_o      (est_record_data),
      .record_ready_i(est_record_ready)
  );

  // COLUMN READS
  // An information column is read only against a free buffer entry, counted
  // from issue to pop, because the planes cannot stall their read data. The
  // parity columns follow for the corrected-bit count alone and need no entry.
  logic [CREDIT_W-1:0] credits_used_q;
  logic                buf_pop;
  logic                issue;
  logic                issue_info;

  assign issue = issuing_q && (issue_parity_q || credits_used_q < CREDIT_W'(COL_BUF_DEPTH));
  assign issue_info = issue && !issue_parity_q;
  assign col_rd_valid_o = issue;
  assign col_rd_col_o = issue_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q           <= 1'b0;
      issue_parity_q      <= 1'b0;
      issue_col_q         <= '0;
      issue_last_q        <= '0;
      issue_parity_last_q <= '0;
      issue_tail_q        <= '0;
      issue_pq_q          <= '0;
      credits_used_q      <= '0;
    end else begin
      if (read_start) begin
        issuing_q           <= 1'b1;
        issue_parity_q      <= 1'b0;
        issue_col_q         <= '0;
        issue_last_q        <= info_cols(job_i.geom) - COL_W'(1);
        issue_parity_last_q <= COL_W'(KB) + COL_W'(job_i.mb) - COL_W'(1);
        issue_tail_q        <= job_i.geom.mq[1:0];
        issue_pq_q          <= job_i.geom.pq;
      end else if (issue) begin
        issue_col_q <= issue_col_q + COL_W'(1);
        if (!issue_parity_q && issue_col_q == issue_last_q) begin
          issue_parity_q <= 1'b1;
          issue_col_q    <= COL_W'(KB);
        end
        if (issue_parity_q && issue_col_q == issue_parity_last_q) begin
          issuing_q <= 1'b0;
        end
      end
      credits_used_q <= credits_used_q + CREDIT_W'(issue_info) - CREDIT_W'(buf_pop);
    end
  end

  // RETURN PATH
  read_tag_t [BF_RD_LAT-1:0] read_tag_q;
  read_tag_t                 issue_tag;
  read_tag_t                 ret;

  always_comb begin
    issue_tag.valid = issue;
    issue_tag.parity = issue_parity_q;
    issue_tag.first = !issue_parity_q && issue_col_q == '0;
    issue_tag.last_info = !issue_parity_q && issue_col_q == issue_last_q;
    issue_tag.last = issue_parity_q && issue_col_q == issue_parity_last_q;
    issue_tag.qwords = (issue_col_q == issue_last_q && issue_tail_q != 2'd0)
                     ? {1'b0, issue_tail_q} : 3'(QWORDS);
    issue_tag.punctured = issue_tag.last ? issue_pq_q : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q <= '0;
    end else begin
      read_tag_q[0] <= issue_tag;
      for (int i = 1; i < BF_RD_LAT; i++) begin
        read_tag_q[i] <= read_tag_q[i-1];
      end
    end
  end
  assign ret = read_tag_q[BF_RD_LAT-1];

  // Column buffer
  buffered_col_t                               buf_in;
  buffered_col_t                               buf_out;
  logic                                        buf_in_ready;
  logic                                        buf_out_valid;
  logic                                        out_col_ready;
  logic          [                  COL_W-1:0] ret_col_q;
  logic          [$clog2(COL_BUF_DEPTH+1)-1:0] buf_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_col_q <= '0;
    end else if (ret.valid && !ret.parity) begin
      ret_col_q <= ret.last_info ? '0 : ret_col_q + COL_W'(1);
    end
  end

  assign buf_in = '{data: col_data_i, col: ret_col_q, last: ret.last_info};

  dgn_fifo #(
      .WIDTH($bits(buffered_col_t)),
      .DEPTH(COL_BUF_DEPTH)
  ) u_col_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ret.valid && !ret.parity),
      .in_ready_o (buf_in_ready),
      .in_data_i  (buf_in),
      .out_valid_o(buf_out_valid),
      .out_ready_i(out_col_ready),
      .out_data_o (buf_out),
      .count_o    (buf_count)
  );

  assign buf_pop = buf_out_valid && out_col_ready;

  // The plane is free once its last column has come back. The decoder frees an estimate
  // image's plane as the image is taken, so it gets no release here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= ret.valid && ret.last;
    end
  end

  // CRC and corrected-bit count
  logic [31:0] crc;

  dgn_crc32 u_crc32 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .init_i  (ret.valid && ret.first),
      .valid_i (ret.valid && !ret.parity),
      .data_i  (col_data_i),
      .qwords_i(ret.qwords),
      .crc_o   (crc)
  );

  logic [CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_count_q;
  logic [COL_COUNT_W-1:0] col_count_q;
  logic [CORRECTED_COUNT_W-1:0] corrected_q;
  logic [1:0] count_valid_q;
  logic [1:0] count_first_q;
  logic [CRC_LAT:0] ret_last_q;  // final read, delayed
  logic [CRC_LAT-1:0] ret_info_last_q;  // last information column, delayed
  logic [31:0] crc_hold_q;
  logic [COL_COUNT_W-1:0] col_count;
  logic [CORRECTED_COUNT_W:0] corrected_sum;

  always_comb begin
    col_count = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      col_count = col_count + COL_COUNT_W'(chunk_count_q[c]);
    end
    corrected_sum = (count_first_q[1] ? '0 : {1'b0, corrected_q}) + (CORRECTED_COUNT_W + 1)'(col_count_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= '0;
      count_first_q <= '0;
      ret_last_q    <= '0;
      ret_info_last_q <= '0;
      corrected_q   <= '0;
    end else begin
      ret_info_last_q <= {ret_info_last_q[CRC_LAT-2:0], ret.valid && ret.last_info};
      count_valid_q <= {count_valid_q[0], ret.valid};
      count_first_q <= {count_first_q[0], ret.valid && ret.first};
      ret_last_q    <= {ret_last_q[CRC_LAT-1:0], ret.valid && ret.last};
      if (count_valid_q[1]) begin
        corrected_q <= corrected_sum[CORRECTED_COUNT_W] ? '1 : corrected_sum[CORRECTED_COUNT_W-1:0];
      end
    end
  end

  logic [CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_ones;
  logic [     Z-1:0]                    stored_flips;

  // Punctured bits sit at the top of the last parity column and are not stored.
  always_comb begin
    for (int b = 0; b < Z; b++) begin
      stored_flips[b] = col_flips_i[b] && (b < Z - 8 * int'(ret.punctured));
    end
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_ones[c] = '0;
      for (int b = 0; b < CHUNK_W; b++) begin
        chunk_ones[c] = chunk_ones[c] + CHUNK_COUNT_W'(stored_flips[c*CHUNK_W+b]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ret.valid) begin
      for (int c = 0; c < CHUNKS; c++) begin
        chunk_count_q[c] <= chunk_ones[c];
      end
    end
    if (count_valid_q[0]) begin
      col_count_q <= col_count;
    end
    if (ret_info_last_q[CRC_LAT-1]) begin
      crc_hold_q <= crc;
    end
  end

  // Results in write order
  result_t result_in;
  result_t result_out;
  logic    result_in_ready;
  logic    result_out_valid;
  logic    result_pop;
  logic [$clog2(JOB_DEPTH+1)-1:0] result_count;

  assign result_in = '{crc: crc_hold_q, corrected: corrected_q};

  dgn_fifo #(
      .WIDTH($bits(result_t)),
      .DEPTH(JOB_DEPTH)
  ) u_results (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ret_last_q[CRC_LAT]),
      .in_ready_o (result_in_ready),
      .in_data_i  (result_in),
      .out_valid_o(result_out_valid),
      .out_ready_i(result_pop),
      .out_data_o (result_out),
      .count_o    (result_count)
  );

  // OUTPUT CONTEXT
  out_job_t                             out_job_in;
  out_job_t                             out_job;
  logic                                 out_job_valid;
  logic                                 out_start;
  logic                                 out_busy_q;
  logic                                 wr_req_pending_q;
  logic                                 out_beat_valid;
  logic                                 wr_beat_fire;
  logic       [$clog2(JOB_DEPTH+1)-1:0] out_job_count;
  logic       [       XFER_BEATS_W-1:0] out_job_beats;
  logic       [       XFER_BEATS_W-1:0] out_beats_q;
  logic       [       XFER_BEATS_W-1:0] out_beat_count_q;
  logic       [         AXI_ADDR_W-1:0] out_dst_q;
  logic                                 out_record_q;
  logic       [        BEAT_DWORDS-1:0] beat_record_q;  // copies of out_record_q, one a dword
  dgn_col_t                             out_col;
  dgn_wbeat_t                           stream_beat;

  assign out_job_in = '{record: job_i.estimate, geom: job_i.geom, dst: job_i.dst};

  dgn_fifo #(
      .WIDTH($bits(out_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_out_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_start || est_record),
      .in_ready_o (out_job_in_ready),
      .in_data_i  (out_job_in),
      .out_valid_o(out_job_valid),
      .out_ready_i(out_start),
      .out_data_o (out_job),
      .count_o    (out_job_count)
  );

  // A job's stream starts after the previous one has left, and its request
  // goes out with the start. A record waits for the estimator and holds the context
  // for its one beat only, so the decode behind it is not kept waiting for the response.
  assign out_start = out_job_valid && !out_busy_q && (!out_job.record || est_record_valid);
  assign out_job_beats = out_job.record ? XFER_BEATS_W'(1) : XFER_BEATS_W'(info_cols(out_job.geom));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_busy_q       <= 1'b0;
      wr_req_pending_q <= 1'b0;
      out_beats_q      <= '0;
      out_beat_count_q <= '0;
      out_dst_q        <= '0;
      out_record_q     <= 1'b0;
      beat_record_q    <= '0;
    end else begin
      if (out_start) begin
        out_busy_q       <= 1'b1;
        wr_req_pending_q <= 1'b1;
        out_dst_q        <= out_job.dst;
        out_beats_q      <= out_job_beats;
        out_beat_count_q <= '0;
        out_record_q     <= out_job.record;
        beat_record_q    <= {BEAT_DWORDS{out_job.record}};
      end else begin
        if (wr_req_valid_o && wr_req_ready_i) begin
          wr_req_pending_q <= 1'b0;
        end
        if (wr_beat_fire) begin
          out_beat_count_q <= out_beat_count_q + XFER_BEATS_W'(1);
          if (wr_beat_o.last) begin
            out_busy_q <= 1'b0;
          end
        end
      end
    end
  end

  assign wr_req_valid_o = wr_req_pending_q;
  assign wr_req_o       = '{addr: out_dst_q, beats: out_beats_q};

  always_comb begin
    out_col      = '0;
    out_col.data = buf_out.data;
    out_col.col  = buf_out.col;
    out_col.last = buf_out.last;
  end

  dgn_rate_match_out u_rate_match_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (out_start && !out_job.record),
      .geom_i      (out_job.geom),
      .mb_i        ('0),
      .parity_i    (1'b0),
      .col_valid_i (buf_out_valid && out_busy_q && !out_record_q),
      .col_i       (out_col),
      .col_ready_o (out_col_ready),
      .beat_valid_o(out_beat_valid),
      .beat_o      (stream_beat),
      .beat_ready_i(wr_beat_ready_i && !wr_req_pending_q && !out_record_q)
  );

  // The beat select drives every data and strobe bit, so each dword takes its own copy of it
  // to keep the buffer tree off the output's share of the period.
  always_comb begin
    wr_beat_o      = stream_beat;
    wr_beat_o.last = out_record_q ? 1'b1 : stream_beat.last;
    for (int d = 0; d < BEAT_DWORDS; d++) begin
      if (beat_record_q[d]) begin
        wr_beat_o.data[32*d+:32] = est_record_data[32*d+:32];
        wr_beat_o.strb[4*d+:4]   = '1;
      end
    end
  end

  assign wr_beat_valid_o  = (out_record_q ? out_busy_q : out_beat_valid) && !wr_req_pending_q;
  assign wr_beat_fire     = wr_beat_valid_o && wr_beat_ready_i;
  assign est_record_ready = wr_beat_fire && out_record_q;

  // Least weights of the records written, for their responses
  logic                           least_valid;
  logic                           least_pop;
  logic [      SYND_WEIGHT_W-1:0] least_out;
  logic                           least_in_ready;
  logic [$clog2(JOB_DEPTH+1)-1:0] least_count;

  dgn_fifo #(
      .WIDTH(SYND_WEIGHT_W),
      .DEPTH(JOB_DEPTH)
  ) u_least (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (est_record_ready),
      .in_ready_o (least_in_ready),
      .in_data_i  (est_record_data.least),
      .out_valid_o(least_valid),
      .out_ready_i(least_pop),
      .out_data_o (least_out),
      .count_o    (least_count)
  );

  // RESPONSES
  track_t                                 track_in;
  track_t                                 track;
  logic                                   track_valid;
  logic                                   track_pop;
  logic                                   head_ready;
  logic                                   rsp_valid_q;
  logic                                   rsp_estimate_q;
  dgn_job_rsp_t                           rsp_q;
  dgn_job_rsp_t                           rsp_d;
  logic         [$clog2(JOB_DEPTH+1)-1:0] track_count;

  assign track_in = '{
          tag: job_i.tag,
          estimate: job_i.estimate,
          result: job_i.estimate ? est_result : job_i.result,
          iterations: job_i.iterations,
          synd_weight: job_i.synd_weight,
          crc: job_i.crc
      };

  dgn_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(JOB_DEPTH)
  ) u_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (decode_accept || est_finish),
      .in_ready_o (track_in_ready),
      .in_data_i  (track_in),
      .out_valid_o(track_valid),
      .out_ready_i(track_pop),
      .out_data_o (track),
      .count_o    (track_count)
  );

  // A converged job or an estimate record answers once its write is acknowledged.
  always_comb begin
    head_ready = track_valid;
    if (track.result == BF_CONVERGED) begin
      head_ready = track_valid && wr_rsp_valid_i
                 && (track.estimate ? least_valid : result_out_valid);
    end
  end

  assign track_pop      = head_ready && (!rsp_valid_q || rsp_ready_i);
  assign result_pop     = track_pop && track.result == BF_CONVERGED && !track.estimate;
  assign least_pop      = track_pop && track.result == BF_CONVERGED && track.estimate;
  assign wr_rsp_ready_o = track_pop && track.result == BF_CONVERGED;

  always_comb begin
    rsp_d     = '0;
    rsp_d.tag = track.tag;
    if (track.estimate) begin
      unique case (track.result)
        BF_CONVERGED: begin
          if (wr_rsp_err_i) begin
            rsp_d.status = ST_WRITE_ERROR;
          end else begin
            rsp_d.status      = ST_ESTIMATED;
            rsp_d.synd_weight = least_out;
          end
        end
        BF_READ_ERR: begin
          rsp_d.status = ST_READ_ERROR;
        end
        default: begin
          rsp_d.status = ST_ABORTED;
        end
      endcase
    end else begin
      unique case (track.result)
        BF_CONVERGED: begin
          if (wr_rsp_err_i) begin
            rsp_d.status = ST_WRITE_ERROR;
          end else begin
            rsp_d.status      = (result_out.crc == track.crc) ? ST_OK : ST_CRC_MISMATCH;
            rsp_d.iterations  = track.iterations;
            rsp_d.corrected   = result_out.corrected;
            rsp_d.synd_weight = track.synd_weight;
            rsp_d.crc         = result_out.crc;
          end
        end
        BF_FAILED: begin
          rsp_d.status      = ST_UNCORRECTABLE;
          rsp_d.iterations  = track.iterations;
          rsp_d.synd_weight = track.synd_weight;
        end
        BF_READ_ERR: begin
          rsp_d.status = ST_READ_ERROR;
        end
        default: begin
          rsp_d.status = ST_ABORTED;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q    <= 1'b0;
      rsp_q          <= '0;
      rsp_estimate_q <= 1'b0;
    end else if (track_pop) begin
      rsp_valid_q    <= 1'b1;
      rsp_q          <= rsp_d;
      rsp_estimate_q <= track.estimate;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  // STATISTICS
  dgn_result_stats u_stats (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fp_take_i      (rsp_valid_q && rsp_ready_i),
      .fp_estimate_i  (rsp_estimate_q),
      .fp_rsp_i       (rsp_q),
      .ms_stat_valid_i(ms_stat_valid_i),
      .ms_stat_ready_i(ms_stat_ready_i),
      .ms_stat_rsp_i  (ms_stat_rsp_i),
      .ms_stat_xor_i  (ms_stat_xor_i),
      .stat_clr_i     (stat_clr_i),
      .stats_o        (stats_o)
  );

  logic unused_counts;
  assign unused_counts = ^{
    buf_count, result_count, out_job_count, track_count, least_count, least_in_ready, job_i.plane
  };

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(JobReadyKnown_A, job_ready_o)
  `DGN_ASSERT_KNOWN(ColRdValidKnown_A, col_rd_valid_o)
  `DGN_ASSERT_KNOWN(DoneKnown_A, done_o)
  `DGN_ASSERT_KNOWN(WrReqValidKnown_A, wr_req_valid_o)
  `DGN_ASSERT_KNOWN(WrBeatValidKnown_A, wr_beat_valid_o)
  `DGN_ASSERT_KNOWN(WrRspReadyKnown_A, wr_rsp_ready_o)
  `DGN_ASSERT_KNOWN(RspValidKnown_A, rsp_valid_o)
  `DGN_ASSERT_HANDSHAKE(JobHandshake_A, job_valid_i, job_ready_o, job_i)
  `DGN_ASSERT_HANDSHAKE(WrReqHandshake_A, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `DGN_ASSERT_HANDSHAKE(WrBeatHandshake_A, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o)
  `DGN_ASSERT_HANDSHAKE(RspHandshake_A, rsp_valid_o, rsp_ready_i, rsp_o)
  `DGN_ASSERT(CreditsBound_A, credits_used_q <= CREDIT_W'(COL_BUF_DEPTH))
  `DGN_ASSERT_NEVER(ColumnOverflow_A, ret.valid && !ret.parity && !buf_in_ready)
  `DGN_ASSERT_NEVER(ResultOverflow_A, ret_last_q[CRC_LAT] && !result_in_ready)
  `DGN_ASSERT(
      BeatCount_A,
      wr_beat_fire |-> (out_beat_count_q < out_beats_q && wr_beat_o.last == (out_beat_count_q == out_beats_q - XFER_BEATS_W'(1))))
  `DGN_ASSERT(StartAfterLastBeat_A, out_start |-> !out_busy_q)
  `DGN_ASSERT(WrRspOnlyWhenExpected_A, wr_rsp_valid_i |-> track_valid)

  // Converged jobs still owed a done
  logic [1:0] done_owed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_owed_q <= '0;
    end else begin
      done_owed_q <= done_owed_q + 2'(decode_accept && converged) - 2'(done_o);
    end
  end
  `DGN_ASSERT(DoneOncePerJob_A, done_o |-> done_owed_q != '0)

  `DGN_ASSERT_NEVER(ReadOnEstimate_A, est_accept && issue)
  `DGN_ASSERT(EstimateNeverOk_A, rsp_valid_o && rsp_estimate_q |-> rsp_o.status != ST_OK)
  `DGN_ASSERT(DecodeNeverEstimated_A,
              rsp_valid_o && !rsp_estimate_q |-> rsp_o.status != ST_ESTIMATED)
  `DGN_ASSERT(BeatSelectCopies_A, beat_record_q == {BEAT_DWORDS{out_record_q}})
  `DGN_ASSERT(RecordBeatHeld_A, out_busy_q && out_record_q |-> est_record_valid)
  `DGN_ASSERT_NEVER(LeastOverflow_A, est_record_ready && !least_in_ready)
  `DGN_ASSERT(RecordLeast_A, least_pop |-> least_valid)

  `DGN_COVER(BufferFull_C, credits_used_q == CREDIT_W'(COL_BUF_DEPTH) && issuing_q)
  `DGN_COVER(AcceptWhileWaiting_C, accept && track_valid && track.result == BF_CONVERGED)
  `DGN_COVER(CrcMismatch_C, track_pop && rsp_d.status == ST_CRC_MISMATCH)
  `DGN_COVER(WriteError_C, track_pop && rsp_d.status == ST_WRITE_ERROR)
  `DGN_COVER(Estimated_C, track_pop && rsp_d.status == ST_ESTIMATED)
  `DGN_COVER(EstimateWriteError_C, track_pop && track.estimate && rsp_d.status == ST_WRITE_ERROR)
  `DGN_COVER(EstimateReadError_C, track_pop && track.estimate && rsp_d.status == ST_READ_ERROR)
  `DGN_COVER(EstimateAborted_C, track_pop && track.estimate && rsp_d.status == ST_ABORTED)
  `DGN_COVER(RecordWaitsForEstimator_C,
             out_job_valid && out_job.record && !out_busy_q && !est_record_valid)
  `DGN_COVER(ReportAfterRecord_C, $past(est_record_ready) && accept)

endmodule
