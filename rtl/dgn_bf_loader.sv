// Fast-path loader: reads image 0, fills a channel plane and builds its syndrome on the fly.

`include "dgn_assert.svh"

module dgn_bf_loader
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Jobs
    input  logic        cmd_valid_i,
    input  dgn_fp_cmd_t cmd_i,
    output logic        cmd_ready_o,
    input  logic        plane_free_i,
    output logic        plane_o,
    output logic        start_o,
    output logic        busy_o,
    output logic        done_o,
    output logic        done_err_o,

    // Ones of the stored image, per plane
    input  logic                       count_i,
    output logic [1:0][EST_ONES_W-1:0] ones_o,
    output logic [1:0]                 ones_pending_o, // a column count still to be added

    // Read client
    output logic       rd_req_valid_o,
    output dgn_xfer_t  rd_req_o,
    input  logic       rd_req_ready_i,
    input  logic       rd_beat_valid_i,
    input  dgn_rbeat_t rd_beat_i,
    output logic       rd_beat_ready_o,

    // Code table
    output logic                        ct_ld_req_valid_o,
    output logic           [SLOT_W-1:0] ct_ld_slot_o,
    output logic           [ COL_W-1:0] ct_ld_col_o,
    input  logic                        ct_ld_req_ready_i,
    input  dgn_col_circs_t              ct_ld_circs_i,

    // Channel plane write
    output logic             ch_we_o,
    output logic [COL_W-1:0] ch_waddr_o,
    output logic [    Z-1:0] ch_wdata_o,

    // Syndrome builder
    output logic                   syn_clear_o,
    output logic                   syn_valid_o,
    output dgn_col_circs_t         syn_circs_o,
    output logic           [Z-1:0] syn_data_o
);

  localparam logic [COL_W-1:0] ColP0 = COL_W'(KB);

  // JOB ACCEPT
  logic busy_q;
  logic plane_q;
  logic accept;

  assign cmd_ready_o = !busy_q && plane_free_i;
  assign accept      = cmd_valid_i && cmd_ready_o;

  logic [ IMAGE_LEN_W-1:0] image_len;
  logic [XFER_BEATS_W-1:0] image_beats;
  logic [       COL_W-1:0] n_info;

  assign image_len   = image_bytes(cmd_i.geom, cmd_i.code.mb);
  assign image_beats = XFER_BEATS_W'((image_len + IMAGE_LEN_W'(COL_BYTES - 1)) >> 5);
  assign n_info      = info_cols(cmd_i.geom);

  // READ REQUEST
  logic      req_pending_q;
  dgn_xfer_t req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pending_q <= 1'b0;
      req_q         <= '0;
    end else if (accept) begin
      req_pending_q <= 1'b1;
      req_q.addr    <= cmd_i.img0;
      req_q.beats   <= image_beats;
    end else if (rd_req_ready_i) begin
      req_pending_q <= 1'b0;
    end
  end

  assign rd_req_valid_o = req_pending_q;
  assign rd_req_o       = req_q;

  // RATE MATCHING
  logic     col_valid;
  dgn_col_t col;
  logic     col_ready;

  dgn_rate_match_in u_rate_match (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (accept),
      .geom_i      (cmd_i.geom),
      .mb_i        (cmd_i.code.mb),
      .parity_i    (1'b1),
      .beat_valid_i(rd_beat_valid_i),
      .beat_i      (rd_beat_i),
      .beat_ready_o(rd_beat_ready_o),
      .col_valid_o (col_valid),
      .col_o       (col),
      .col_ready_i (col_ready)
  );

  // CIRCULANTS AHEAD OF THE DATA
  logic           circs_valid;
  dgn_col_circs_t circs;
  logic           take;

  dgn_ct_prefetch u_prefetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (accept),
      .slot_i        (cmd_i.slot),
      .n_info_i      (n_info),
      .last_col_i    (ColP0 + COL_W'(cmd_i.code.mb) - COL_W'(1)),
      .pop_i         (take),
      .head_valid_o  (circs_valid),
      .head_o        (circs),
      .ct_req_valid_o(ct_ld_req_valid_o),
      .ct_slot_o     (ct_ld_slot_o),
      .ct_col_o      (ct_ld_col_o),
      .ct_req_ready_i(ct_ld_req_ready_i),
      .ct_circs_i    (ct_ld_circs_i)
  );

  // COLUMN INTAKE
  logic [COL_W-1:0] n_info_q;
  logic [COL_W-1:0] col_idx_q;
  logic             err_q;

  assign col_ready = busy_q && circs_valid;
  assign take      = col_valid && col_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_info_q  <= '0;
      col_idx_q <= '0;
      err_q     <= 1'b0;
    end else if (accept) begin
      n_info_q  <= n_info;
      col_idx_q <= '0;
      err_q     <= 1'b0;
    end else if (take) begin
      err_q <= err_q || col.err;
      if (col_idx_q == n_info_q - COL_W'(1)) begin
        col_idx_q <= ColP0;
      end else begin
        col_idx_q <= col_idx_q + COL_W'(1);
      end
    end
  end

  assign ch_we_o    = take;
  assign ch_waddr_o = col_idx_q;
  assign ch_wdata_o = col.data;

  // SYNDROME STAGE
  logic                   stage_valid_q;
  logic                   stage_last_q;
  logic           [Z-1:0] stage_data_q;
  dgn_col_circs_t         stage_circs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_last_q  <= 1'b0;
    end else begin
      stage_valid_q <= take;
      stage_last_q  <= take && col.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      stage_data_q  <= col.data;
      stage_circs_q <= circs;
    end
  end

  assign syn_clear_o = accept;
  assign syn_valid_o = stage_valid_q;
  assign syn_circs_o = stage_circs_q;
  assign syn_data_o  = stage_data_q;

  // ONES OF THE STORED IMAGE
  // Counted on the columns, where shortened and punctured bytes are already zero and bytes
  // past the image never arrive. Each plane keeps its own count, cleared when its load starts,
  // and the last column's quarter counts land in it one cycle after the load ends.
  localparam int unsigned Planes = 2;
  localparam int unsigned Quarters = 4;
  localparam int unsigned QuarterW = Z / Quarters;
  localparam int unsigned QuarterPopW = $clog2(QuarterW) + 1;
  localparam int unsigned ColPopW = $clog2(Z) + 1;

  logic                                 count_valid_q;
  logic                                 count_plane_q;
  logic [Quarters-1:0][QuarterPopW-1:0] quarter_pop_q;
  logic [Quarters-1:0][QuarterPopW-1:0] quarter_pop_d;
  logic [ ColPopW-1:0]                  col_pop;
  logic [  Planes-1:0][ EST_ONES_W-1:0] ones_q;

  always_comb begin
    for (int q = 0; q < Quarters; q++) begin
      quarter_pop_d[q] = '0;
      for (int j = 0; j < QuarterW; j++) begin
        quarter_pop_d[q] = quarter_pop_d[q] + QuarterPopW'(stage_data_q[q*QuarterW+j]);
      end
    end
    col_pop = '0;
    for (int q = 0; q < Quarters; q++) begin
      col_pop = col_pop + ColPopW'(quarter_pop_q[q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      count_plane_q <= 1'b0;
    end else begin
      count_valid_q <= stage_valid_q && count_i;
      if (stage_valid_q && count_i) begin
        count_plane_q <= plane_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q && count_i) begin
      quarter_pop_q <= quarter_pop_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ones_q <= '0;
    end else begin
      for (int p = 0; p < Planes; p++) begin
        if (accept && plane_q == 1'(p)) begin
          ones_q[p] <= '0;
        end else if (count_valid_q && count_plane_q == 1'(p)) begin
          ones_q[p] <= ones_q[p] + EST_ONES_W'(col_pop);
        end
      end
    end
  end

  assign ones_o = ones_q;
  always_comb begin
    for (int p = 0; p < Planes; p++) begin
      ones_pending_o[p] = count_valid_q && count_plane_q == 1'(p);
    end
  end

  // JOB STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      plane_q <= 1'b0;
    end else if (accept) begin
      busy_q <= 1'b1;
    end else if (stage_last_q) begin
      busy_q  <= 1'b0;
      plane_q <= !plane_q;
    end
  end

  assign plane_o    = plane_q;
  assign start_o    = accept;
  assign busy_o     = busy_q;
  assign done_o     = stage_last_q;
  assign done_err_o = err_q;

  // ASSERTIONS
  `DGN_ASSERT_HANDSHAKE(RdReqStable_A, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `DGN_ASSERT_HANDSHAKE(CmdStable_A, cmd_valid_i, cmd_ready_o, cmd_i)
  `DGN_ASSERT(ColumnOrder_A, take |-> col.col == col_idx_q)
  `DGN_ASSERT(ColumnInCode_A, take |-> col_idx_q < ColP0 + COL_W'(MB_MAX))
  `DGN_ASSERT(BeatsLegal_A, accept |-> image_beats != '0)
  `DGN_ASSERT_NEVER(ColumnWhenIdle_A, col_valid && !busy_q)
  `DGN_ASSERT_KNOWN(RdReqValidKnown_A, rd_req_valid_o)
  `DGN_ASSERT_KNOWN(ChannelWriteKnown_A, ch_we_o)
  `DGN_ASSERT_NEVER(CountIntoStartingPlane_A, accept && count_valid_q && count_plane_q == plane_q)
  `DGN_COVER(ReadErrorColumn_C, take && col.err)
  `DGN_COVER(PartialTail_C, accept && cmd_i.geom.mq[MQ_TAIL_W-1:0] != '0)

endmodule
