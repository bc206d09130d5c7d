// Follows one job at a time through the fast-path result writer and checks its response.
`include "dgn_assert.svh"

module dgn_result_writer_check
  import dgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic             follow_i,  // follow the job accepted now, when none is followed
    input logic             accept_i,
    input dgn_wr_job_t      job_i,
    input logic             col_rd_valid_i,
    input logic [COL_W-1:0] col_rd_col_i,
    input logic [     31:0] crc_i,  // output of the CRC unit

    input logic         rsp_valid_i,
    input dgn_job_rsp_t rsp_i,
    input logic         rsp_ready_i,

    output logic             following_o,
    output logic [TAG_W-1:0] tag_o
);

  localparam int unsigned CRC_DELAY = BF_RD_LAT + CRC_LAT;  // last read to its CRC

  logic                 start;
  logic                 done;
  logic                 watch_rsp;
  logic                 last_read;
  logic                 new_job;
  logic [     TAGS-1:0] inside_q;  // accepted, response not yet taken
  logic                 open_q;  // an estimate whose last image is still to come
  logic [    TAG_W-1:0] open_tag_q;
  logic [   NIMG_W-1:0] open_idx_q;
  logic                 following_q;
  logic [    TAG_W-1:0] tag_q;
  logic                 estimate_q;
  logic                 converged_q;
  logic [         31:0] expected_q;
  logic                 reading_q;  // its information columns are being read
  logic [    COL_W-1:0] last_col_q;
  logic [CRC_DELAY-1:0] crc_due_q;
  logic                 crc_seen_q;
  logic [         31:0] crc_seen_value_q;

  // A converged job is read from the acceptance on, and no other job is accepted until its
  // last column is read, so the reads that follow belong to it.
  assign start     = follow_i && accept_i && !following_q;
  assign watch_rsp = following_q && rsp_valid_i && rsp_i.tag == tag_q;
  assign done      = watch_rsp && rsp_ready_i;
  assign last_read = reading_q && col_rd_valid_i && col_rd_col_i == last_col_q;
  assign new_job   = !job_i.estimate || job_i.img_idx == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= '0;
    end else begin
      if (rsp_valid_i && rsp_ready_i) begin
        inside_q[rsp_i.tag] <= 1'b0;
      end
      if (accept_i) begin
        inside_q[job_i.tag] <= 1'b1;
      end
    end
  end

  // Images of the estimate being taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      open_tag_q <= '0;
      open_idx_q <= '0;
    end else if (accept_i) begin
      open_q     <= job_i.estimate && !job_i.img_last;
      open_tag_q <= job_i.tag;
      open_idx_q <= job_i.img_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      following_q      <= 1'b0;
      tag_q            <= '0;
      estimate_q       <= 1'b0;
      converged_q      <= 1'b0;
      expected_q       <= '0;
      reading_q        <= 1'b0;
      last_col_q       <= '0;
      crc_due_q        <= '0;
      crc_seen_q       <= 1'b0;
      crc_seen_value_q <= '0;
    end else begin
      crc_due_q <= {crc_due_q[CRC_DELAY-2:0], last_read};
      if (last_read) begin
        reading_q <= 1'b0;
      end
      if (crc_due_q[CRC_DELAY-1]) begin
        crc_seen_q       <= 1'b1;
        crc_seen_value_q <= crc_i;
      end
      if (done) begin
        following_q <= 1'b0;
      end
      if (start) begin
        following_q <= 1'b1;
        tag_q       <= job_i.tag;
        estimate_q  <= job_i.estimate;
        converged_q <= job_i.result == BF_CONVERGED && !job_i.estimate;
        expected_q  <= job_i.crc;
        reading_q   <= job_i.result == BF_CONVERGED && !job_i.estimate;
        last_col_q  <= info_cols(job_i.geom) - COL_W'(1);
        crc_due_q   <= '0;
        crc_seen_q  <= 1'b0;
      end
    end
  end

  assign following_o = following_q;
  assign tag_o       = tag_q;

  // PROPERTIES
  logic prop_ok;
  logic prop_inside;
  logic prop_kind;
  logic prop_tag;
  logic prop_images;

  // OK only for a converged job whose data gave the CRC of its descriptor
  assign prop_ok = !(watch_rsp && rsp_i.status == ST_OK) ||
      (converged_q && crc_seen_q && crc_seen_value_q == expected_q && rsp_i.synd_weight == '0);
  // A response only for a job inside the writer, and for an estimate only after its last image
  assign prop_inside = !rsp_valid_i ||
      (inside_q[rsp_i.tag] && !(open_q && rsp_i.tag == open_tag_q));
  // ESTIMATED only for an estimate, and OK never for one
  assign prop_kind = !watch_rsp || (estimate_q ? rsp_i.status != ST_OK
                                               : rsp_i.status != ST_ESTIMATED);
  // The engine lends a tag to one job at a time
  assign prop_tag = !(accept_i && new_job && inside_q[job_i.tag]);
  // The images of an estimate come back to back from image 0
  assign prop_images = !accept_i || (open_q ? job_i.estimate && job_i.tag == open_tag_q &&
                                             job_i.img_idx == open_idx_q + NIMG_W'(1)
                                           : new_job);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (prop_tag);
      assume (prop_images);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ok_f : assert (prop_ok);
      inside_f : assert (prop_inside);
      kind_f : assert (prop_kind);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ok_c : cover (done && rsp_i.status == ST_OK);
      mismatch_c : cover (done && rsp_i.status == ST_CRC_MISMATCH);
      estimated_c : cover (done && rsp_i.status == ST_ESTIMATED);
    end
  end
`endif

  // CONCURRENT FORM
  `DGN_ASSERT(OkOnlyClean_A, prop_ok)
  `DGN_ASSERT(RspInside_A, prop_inside)
  `DGN_ASSERT(JobKind_A, prop_kind)
  `DGN_ASSERT(OneJobPerTag_A, prop_tag)
  `DGN_ASSERT(EstimateImages_A, prop_images)
  `DGN_COVER(FollowedOk_C, done && rsp_i.status == ST_OK)
  `DGN_COVER(FollowedMismatch_C, done && rsp_i.status == ST_CRC_MISMATCH)
  `DGN_COVER(FollowedEstimated_C, done && rsp_i.status == ST_ESTIMATED)

endmodule
