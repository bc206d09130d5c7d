// Encoder that streams data and metadata to the destination and appends the parity.
module dgn_encoder
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Jobs
    input  logic         cmd_valid_i,
    input  dgn_enc_cmd_t cmd_i,
    output logic         cmd_ready_o,
    output logic         rsp_valid_o,
    output dgn_job_rsp_t rsp_o,
    input  logic         rsp_ready_i,

    // Code table
    output logic           [      1:0] ct_slot_o,
    output logic           [COL_W-1:0] ct_col_o,
    input  dgn_col_circs_t             ct_circs_i,

    // Read client
    output logic       rd_req_valid_o,
    output dgn_xfer_t  rd_req_o,
    input  logic       rd_req_ready_i,
    input  logic       rd_beat_valid_i,
    input  dgn_rbeat_t rd_beat_i,
    output logic       rd_beat_ready_o,

    // Write client
    output logic       wr_req_valid_o,
    output dgn_xfer_t  wr_req_o,
    input  logic       wr_req_ready_i,
    output logic       wr_beat_valid_o,
    output dgn_wbeat_t wr_beat_o,
    input  logic       wr_beat_ready_i,
    input  logic       wr_rsp_valid_i,
    input  logic       wr_rsp_err_i,
    output logic       wr_rsp_ready_o
);

  `include "dgn_assert.svh"

  localparam int unsigned LEN_W = 13;
  localparam int unsigned BYTE_IDX_W = $clog2(COL_BYTES);
  localparam int unsigned QWORDS = Z / 64;

  typedef enum logic [2:0] {
    IDLE,
    INFO,     // information columns stream through
    SUM,      // p0 is taken from the row sums
    PARITY0,  // p0 goes out and back into its rows
    HEAD,     // p1 is taken from row 0
    PARITY,   // p1 to p(MB-1) go out
    DRAIN,    // waiting for the write response
    RESPOND
  } state_e;

  // JOB
  state_e       state_q;
  dgn_enc_cmd_t cmd_q;
  logic         rd_req_pending_q;
  logic         wr_req_pending_q;
  logic         rd_err_q;
  logic         wr_err_q;
  logic         accept;

  assign cmd_ready_o = state_q == IDLE;
  assign accept      = cmd_valid_i && cmd_ready_o;

  logic [LEN_W-1:0] image_len;
  logic [COL_W-1:0] cmd_info_cols;

  assign image_len = image_bytes(cmd_q.geom, cmd_q.code.mb);
  assign cmd_info_cols = info_cols(cmd_q.geom);

  assign rd_req_valid_o = rd_req_pending_q;
  assign rd_req_o.addr = cmd_q.src;
  assign rd_req_o.beats = XFER_BEATS_W'(cmd_info_cols);
  assign wr_req_valid_o = wr_req_pending_q;
  assign wr_req_o.addr = cmd_q.dst;
  assign wr_req_o.beats = XFER_BEATS_W'((image_len + LEN_W'(COL_BYTES - 1)) >> BYTE_IDX_W);

  // INPUT SIDE
  logic     in_col_valid;
  dgn_col_t in_col;
  logic     in_col_ready;

  dgn_rate_match_in u_rate_match_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (accept),
      .geom_i      (cmd_i.geom),
      .mb_i        (cmd_i.code.mb),
      .parity_i    (1'b0),
      .beat_valid_i(rd_beat_valid_i),
      .beat_i      (rd_beat_i),
      .beat_ready_o(rd_beat_ready_o),
      .col_valid_o (in_col_valid),
      .col_o       (in_col),
      .col_ready_i (in_col_ready)
  );

  // COLUMN STAGE
  // The column waits here one cycle for its circulants from the code table.
  logic             col_valid_q;
  dgn_col_t         col_q;
  logic             col_fire;
  logic             out_col_ready;
  logic             in_fire;
  logic     [Z-1:0] sum;
  logic     [Z-1:0] head;
  logic     [Z-1:0] next_head;
  logic             parity_last;

  assign col_fire     = col_valid_q && out_col_ready;
  assign in_col_ready = (state_q == INFO) && (!col_valid_q || col_fire);
  assign in_fire      = in_col_valid && in_col_ready;
  assign parity_last  = col_q.col == COL_W'(KB - 1) + COL_W'(cmd_q.code.mb);

  assign ct_slot_o    = cmd_q.slot;
  assign ct_col_o     = in_fire ? in_col.col : col_q.col;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_valid_q <= 1'b0;
    end else begin
      unique case (state_q)
        INFO: begin
          if (in_fire) begin
            col_valid_q <= 1'b1;
          end else if (col_fire) begin
            col_valid_q <= 1'b0;
          end
        end
        SUM, HEAD: begin
          col_valid_q <= 1'b1;
        end
        PARITY0: begin
          if (col_fire) begin
            col_valid_q <= 1'b0;
          end
        end
        PARITY: begin
          if (col_fire && parity_last) begin
            col_valid_q <= 1'b0;
          end
        end
        default: begin
          col_valid_q <= 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      INFO: begin
        if (in_fire) begin
          col_q <= in_col;
        end
      end
      SUM: begin
        col_q.data <= sum;
        col_q.col  <= COL_W'(KB);
        col_q.err  <= 1'b0;
        col_q.last <= 1'b0;
      end
      HEAD: begin
        col_q.data <= head;
        col_q.col  <= COL_W'(KB + 1);
        col_q.err  <= 1'b0;
        col_q.last <= 1'b0;
      end
      PARITY: begin
        if (col_fire) begin
          col_q.data <= next_head;
          col_q.col  <= col_q.col + COL_W'(1);
          col_q.last <= col_q.col + COL_W'(1) == COL_W'(KB - 1) + COL_W'(cmd_q.code.mb);
        end
      end
      default: begin
      end
    endcase
  end

  // ACCUMULATORS
  dgn_col_circs_t       p0_circs;
  dgn_col_circs_t       add_circs;
  logic           [1:0] m_group;

  assign m_group = cmd_q.code.m[1:0];

  always_comb begin
    p0_circs = '0;
    p0_circs[0] = '{valid: 1'b1, row: '0, shift: cmd_q.code.x};
    p0_circs[m_group] = '{valid: 1'b1, row: cmd_q.code.m, shift: '0};
    p0_circs[GROUPS-1] = '{valid: 1'b1, row: cmd_q.code.mb - 5'd1, shift: cmd_q.code.x};
    add_circs = (state_q == PARITY0) ? p0_circs : ct_circs_i;
  end

  dgn_enc_accum u_accum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (accept),
      .add_valid_i(col_fire && (state_q == INFO || state_q == PARITY0)),
      .add_data_i (col_q.data),
      .add_circs_i(add_circs),
      .step_i     (col_fire && state_q == PARITY),
      .sum_o      (sum),
      .head_o     (head),
      .next_head_o(next_head)
  );

  // CRC OF DATA AND METADATA
  logic [ 2:0] crc_qwords;
  logic [31:0] crc;

  assign crc_qwords = (in_col.last && cmd_q.geom.mq[1:0] != 2'd0) ? {1'b0, cmd_q.geom.mq[1:0]}
                                                                  : 3'(QWORDS);

  dgn_crc32 u_crc32 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .init_i  (accept),
      .valid_i (in_fire),
      .data_i  (in_col.data),
      .qwords_i(crc_qwords),
      .crc_o   (crc)
  );

  // OUTPUT SIDE
  dgn_col_t   out_col;
  logic       out_beat_valid;
  dgn_wbeat_t out_beat;
  logic       out_beat_ready;

  dgn_rate_match_out u_rate_match_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (accept),
      .geom_i      (cmd_i.geom),
      .mb_i        (cmd_i.code.mb),
      .parity_i    (1'b1),
      .col_valid_i (col_valid_q),
      .col_i       (out_col),
      .col_ready_o (out_col_ready),
      .beat_valid_o(out_beat_valid),
      .beat_o      (out_beat),
      .beat_ready_i(out_beat_ready)
  );

  // The last information column is not the last of the image.
  always_comb begin
    out_col      = col_q;
    out_col.last = (state_q == PARITY) && parity_last;
  end

  // After a read error the rest of the transfer goes out with no byte
  // enabled. The mask only changes between beats to keep the payload stable.
  logic strb_kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strb_kill_q <= 1'b0;
    end else if (accept) begin
      strb_kill_q <= 1'b0;
    end else if (!wr_beat_valid_o || wr_beat_ready_i) begin
      strb_kill_q <= rd_err_q;
    end
  end

  assign wr_beat_valid_o = out_beat_valid && !wr_req_pending_q;
  assign out_beat_ready  = wr_beat_ready_i && !wr_req_pending_q;
  always_comb begin
    wr_beat_o = out_beat;
    if (strb_kill_q) begin
      wr_beat_o.strb = '0;
    end
  end

  assign wr_rsp_ready_o = state_q == DRAIN;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= IDLE;
      cmd_q            <= '0;
      rd_req_pending_q <= 1'b0;
      wr_req_pending_q <= 1'b0;
      rd_err_q         <= 1'b0;
      wr_err_q         <= 1'b0;
    end else begin
      if (rd_req_valid_o && rd_req_ready_i) begin
        rd_req_pending_q <= 1'b0;
      end
      if (wr_req_valid_o && wr_req_ready_i) begin
        wr_req_pending_q <= 1'b0;
      end
      if (in_fire && in_col.err) begin
        rd_err_q <= 1'b1;
      end
      unique case (state_q)
        IDLE: begin
          if (accept) begin
            state_q          <= INFO;
            cmd_q            <= cmd_i;
            rd_req_pending_q <= 1'b1;
            wr_req_pending_q <= 1'b1;
            rd_err_q         <= 1'b0;
            wr_err_q         <= 1'b0;
          end
        end
        INFO: begin
          if (col_fire && col_q.last) begin
            state_q <= SUM;
          end
        end
        SUM: begin
          state_q <= PARITY0;
        end
        PARITY0: begin
          if (col_fire) begin
            state_q <= HEAD;
          end
        end
        HEAD: begin
          state_q <= PARITY;
        end
        PARITY: begin
          if (col_fire && parity_last) begin
            state_q <= DRAIN;
          end
        end
        DRAIN: begin
          if (wr_rsp_valid_i) begin
            state_q  <= RESPOND;
            wr_err_q <= wr_rsp_err_i;
          end
        end
        RESPOND: begin
          if (rsp_ready_i) begin
            state_q <= IDLE;
          end
        end
        default: begin
          state_q <= IDLE;
        end
      endcase
    end
  end

  // RESPONSE
  always_comb begin
    rsp_o = '0;
    rsp_o.tag = cmd_q.tag;
    if (rd_err_q) begin
      rsp_o.status = ST_READ_ERROR;
    end else if (wr_err_q) begin
      rsp_o.status = ST_WRITE_ERROR;
    end else begin
      rsp_o.status = ST_OK;
      rsp_o.crc    = crc;
    end
  end
  assign rsp_valid_o = state_q == RESPOND;

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(StateKnown_A, state_q)
  `DGN_ASSERT_KNOWN(CmdReadyKnown_A, cmd_ready_o)
  `DGN_ASSERT_KNOWN(RspValidKnown_A, rsp_valid_o)
  `DGN_ASSERT_KNOWN(RdReqValidKnown_A, rd_req_valid_o)
  `DGN_ASSERT_KNOWN(WrReqValidKnown_A, wr_req_valid_o)
  `DGN_ASSERT_KNOWN(WrBeatValidKnown_A, wr_beat_valid_o)
  `DGN_ASSERT_KNOWN(WrRspReadyKnown_A, wr_rsp_ready_o)
  `DGN_ASSERT_HANDSHAKE(CmdHandshake_A, cmd_valid_i, cmd_ready_o, cmd_i)
  `DGN_ASSERT_HANDSHAKE(RspHandshake_A, rsp_valid_o, rsp_ready_i, rsp_o)
  `DGN_ASSERT_HANDSHAKE(RdReqHandshake_A, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `DGN_ASSERT_HANDSHAKE(WrReqHandshake_A, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `DGN_ASSERT_HANDSHAKE(WrBeatHandshake_A, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o)
  `DGN_ASSERT(RspOnlyAfterWrite_A, wr_rsp_valid_i |-> state_q == DRAIN)
  `DGN_ASSERT_NEVER(ReadBeatWithoutJob_A, rd_beat_valid_i && state_q == IDLE)
  `DGN_ASSERT(ParityClosure_A, (col_fire && state_q == PARITY && parity_last) |-> (next_head == '0))

  `DGN_COVER(ReadError_C, rsp_valid_o && rsp_o.status == ST_READ_ERROR)
  `DGN_COVER(WriteError_C, rsp_valid_o && rsp_o.status == ST_WRITE_ERROR)
  `DGN_COVER(InfoStall_C, col_valid_q && !out_col_ready && state_q == INFO)

endmodule
