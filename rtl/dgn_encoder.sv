// Encoder that streams data and metadata to the destination and appends the parity.

`include "dgn_assert.svh"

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
    output logic                        ct_req_valid_o,
    output logic           [SLOT_W-1:0] ct_slot_o,
    output logic           [ COL_W-1:0] ct_col_o,
    input  logic                        ct_req_ready_i,
    input  dgn_col_circs_t              ct_circs_i,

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
    output logic       wr_stream_o,      // every beat left follows one a cycle
    output logic       wr_tail_o,        // the last source beats wait for a clear channel
    input  logic       wr_clear_i,       // W has few beats left ahead of the tail
    input  logic       wr_rsp_valid_i,
    input  logic       wr_rsp_err_i,
    output logic       wr_rsp_ready_o
);

  localparam int unsigned BYTE_IDX_W = $clog2(COL_BYTES);
  localparam int unsigned QWORDS = Z / 64;
  // Jobs held from command to response. With two, a finished job waits for
  // its write response while the next one's source read is out and it
  // encodes. The response queue holds every job, so a finishing job never
  // waits for room and the read beats never wait on a response.
  localparam int unsigned JOBS_MAX = 2;
  localparam int unsigned JOBS_W = $clog2(JOBS_MAX + 1);

  typedef enum logic [2:0] {
    IDLE,
    INFO,     // information columns stream through
    SUM,      // p0 is taken from the row sums
    PARITY0,  // p0 goes out and back into its rows
    HEAD,     // p1 is taken from row 0
    PARITY    // p1 to p(MB-1) go out
  } state_e;

  // Command fields kept while a job encodes and writes
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    dgn_slot_cfg_t         code;
    dgn_geom_t             geom;
    logic [AXI_ADDR_W-1:0] dst;
  } job_t;

  // Finished job waiting for its write response
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [31:0]      crc;
    logic             rd_err;
  } done_t;

  // COMMAND AND READ AHEAD
  // The source read of the next job goes out once the current job has read all
  // of its columns. Beats that arrive before the column pipeline takes the job
  // wait at the head of the shared read data path, because the input rate
  // matcher only takes the beats of its own job. Holding the request until the
  // current job leaves INFO bounds that wait to its parity columns, so the
  // fast path's read data is never held for a whole sector.
  state_e                    state_q;
  logic                      next_valid_q;
  dgn_enc_cmd_t              next_cmd_q;
  logic                      rd_req_pending_q;
  logic         [JOBS_W-1:0] jobs_q;
  logic                      accept;
  logic                      start;
  logic                      rsp_fire;

  assign cmd_ready_o    = !next_valid_q && (jobs_q != JOBS_W'(JOBS_MAX));
  assign accept         = cmd_valid_i && cmd_ready_o;

  assign rd_req_valid_o = rd_req_pending_q && (state_q != INFO);
  assign rd_req_o.addr  = next_cmd_q.src;
  assign rd_req_o.beats = XFER_BEATS_W'(info_cols(next_cmd_q.geom));

  // JOB
  job_t cmd_q;
  logic wr_req_pending_q;
  logic out_pending_q;  // beats of the job not yet with the write client
  logic rd_err_q;

  // The write request of a job follows the last beat of the one before.
  assign start = next_valid_q && !rd_req_pending_q && (state_q == IDLE) && !out_pending_q;

  logic [IMAGE_LEN_W-1:0] image_len;

  assign image_len = image_bytes(cmd_q.geom, cmd_q.code.mb);

  assign wr_req_valid_o = wr_req_pending_q;
  assign wr_req_o.addr = cmd_q.dst;
  assign wr_req_o.beats = XFER_BEATS_W'((image_len + IMAGE_LEN_W'(COL_BYTES - 1)) >> BYTE_IDX_W);

  // SOURCE TAIL
  // The source beat ENC_TAIL_SRC from the end is taken only once the write side has been clear
  // for a cycle under the tail. The R slice then keeps the last beat off the port until this
  // one is taken, so W has at most ENC_TAIL_BEATS beats to carry ahead of ours when the last
  // beat arrives, and nothing else is granted until our last burst. The tail starts
  // ENC_TAIL_LEAD beats ahead of the gate, so that a stream on a clear channel never waits.
  logic [COL_W-1:0] src_left_q;
  logic             tail_zone;
  logic             src_zone;
  logic             src_gate;
  logic             src_open_q;
  logic             src_hold;
  logic             src_ready;
  logic             src_take;
  logic             tail_q;

  assign tail_zone = (state_q == INFO) && (32'(src_left_q) <= ENC_TAIL_SRC + ENC_TAIL_LEAD);
  assign src_zone = (state_q == INFO) && (32'(src_left_q) <= ENC_TAIL_SRC);
  assign src_gate = (state_q == INFO) && (32'(src_left_q) == ENC_TAIL_SRC);
  assign src_hold = src_gate && !src_open_q;
  assign rd_beat_ready_o = src_ready && !src_hold;
  assign src_take = rd_beat_valid_i && rd_beat_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_left_q <= '0;
      src_open_q <= 1'b0;
      tail_q     <= 1'b0;
    end else begin
      if (start) begin
        src_left_q <= info_cols(next_cmd_q.geom);
      end else if (src_take) begin
        src_left_q <= src_left_q - COL_W'(1);
      end
      src_open_q <= tail_q && wr_clear_i;
      if (wr_beat_valid_o && wr_beat_ready_i && wr_beat_o.last) begin
        tail_q <= 1'b0;
      end else if (tail_zone) begin
        tail_q <= 1'b1;
      end
    end
  end

  assign wr_tail_o = tail_q;

  // INPUT SIDE
  logic     in_col_valid;
  dgn_col_t in_col;
  logic     in_col_ready;

  dgn_rate_match_in u_rate_match_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .geom_i      (next_cmd_q.geom),
      .mb_i        (next_cmd_q.code.mb),
      .parity_i    (1'b0),
      .beat_valid_i(rd_beat_valid_i && !src_hold),
      .beat_i      (rd_beat_i),
      .beat_ready_o(src_ready),
      .col_valid_o (in_col_valid),
      .col_o       (in_col),
      .col_ready_i (in_col_ready)
  );

  // CIRCULANTS AHEAD OF THE DATA
  logic           [COL_W-1:0] start_n_info;
  logic                       circs_valid;
  dgn_col_circs_t             circs;
  dgn_col_circs_t             circs_q;
  logic                       in_fire;

  assign start_n_info = info_cols(next_cmd_q.geom);

  dgn_ct_prefetch u_prefetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .slot_i        (next_cmd_q.slot),
      .n_info_i      (start_n_info),
      .last_col_i    (start_n_info - COL_W'(1)),
      .pop_i         (in_fire),
      .head_valid_o  (circs_valid),
      .head_o        (circs),
      .ct_req_valid_o(ct_req_valid_o),
      .ct_slot_o     (ct_slot_o),
      .ct_col_o      (ct_col_o),
      .ct_req_ready_i(ct_req_ready_i),
      .ct_circs_i    (ct_circs_i)
  );

  // COLUMN STAGE
  logic             col_valid_q;
  dgn_col_t         col_q;
  logic             col_fire;
  logic             out_col_ready;
  logic     [Z-1:0] sum;
  logic     [Z-1:0] head;
  logic     [Z-1:0] next_head;
  logic             parity_last;

  assign col_fire     = col_valid_q && out_col_ready;
  assign in_col_ready = (state_q == INFO) && (!col_valid_q || col_fire) && circs_valid;
  assign in_fire      = in_col_valid && in_col_ready;
  assign parity_last  = col_q.col == COL_W'(KB - 1) + COL_W'(cmd_q.code.mb);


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
          col_q   <= in_col;
          circs_q <= circs;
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
    add_circs = (state_q == PARITY0) ? p0_circs : circs_q;
  end

  dgn_enc_accum u_accum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (start),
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
      .init_i  (start),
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
      .start_i     (start),
      .geom_i      (next_cmd_q.geom),
      .mb_i        (next_cmd_q.code.mb),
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
    end else if (start) begin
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

  // OUTPUT STREAM
  // Once the last information column is in the output stage, the beats left come one a cycle
  // apart from at most ENC_STREAM_GAPS cycles (the SUM and HEAD bubbles and a held partial
  // column), so the write side may start their AXI bursts before they are buffered.
  logic stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= 1'b0;
    end else if (wr_beat_valid_o && wr_beat_ready_i && wr_beat_o.last) begin
      stream_q <= 1'b0;
    end else if (state_q == INFO && col_fire && col_q.last) begin
      stream_q <= 1'b1;
    end
  end

  assign wr_stream_o = stream_q;

  // RESPONSE QUEUE
  // Write responses of the client return in job order, so each one belongs to
  // the head of the queue.
  logic               done_push;
  logic               done_room;
  done_t              done_in;
  logic               done_valid;
  done_t              done_head;
  logic  [JOBS_W-1:0] done_count;
  logic               head_written_q;
  logic               head_wr_err_q;

  assign done_push = col_fire && (state_q == PARITY) && parity_last;
  assign done_in   = '{tag: cmd_q.tag, crc: crc, rd_err: rd_err_q};

  dgn_fifo #(
      .WIDTH($bits(done_t)),
      .DEPTH(JOBS_MAX)
  ) u_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (done_push),
      .in_ready_o (done_room),
      .in_data_i  (done_in),
      .out_valid_o(done_valid),
      .out_ready_i(rsp_fire),
      .out_data_o (done_head),
      .count_o    (done_count)
  );

  assign wr_rsp_ready_o = done_valid && !head_written_q;
  assign rsp_valid_o    = head_written_q;
  assign rsp_fire       = rsp_valid_o && rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_written_q <= 1'b0;
      head_wr_err_q  <= 1'b0;
    end else if (wr_rsp_valid_i && wr_rsp_ready_o) begin
      head_written_q <= 1'b1;
      head_wr_err_q  <= wr_rsp_err_i;
    end else if (rsp_fire) begin
      head_written_q <= 1'b0;
    end
  end

  always_comb begin
    rsp_o = '0;
    rsp_o.tag = done_head.tag;
    if (done_head.rd_err) begin
      rsp_o.status = ST_READ_ERROR;
    end else if (head_wr_err_q) begin
      rsp_o.status = ST_WRITE_ERROR;
    end else begin
      rsp_o.status = ST_OK;
      rsp_o.crc    = done_head.crc;
    end
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q     <= 1'b0;
      next_cmd_q       <= '0;
      rd_req_pending_q <= 1'b0;
      jobs_q           <= '0;
    end else begin
      if (rd_req_valid_o && rd_req_ready_i) begin
        rd_req_pending_q <= 1'b0;
      end
      if (start) begin
        next_valid_q <= 1'b0;
      end
      if (accept) begin
        next_valid_q     <= 1'b1;
        next_cmd_q       <= cmd_i;
        rd_req_pending_q <= 1'b1;
      end
      jobs_q <= jobs_q + JOBS_W'(accept) - JOBS_W'(rsp_fire);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= IDLE;
      cmd_q            <= '0;
      wr_req_pending_q <= 1'b0;
      out_pending_q    <= 1'b0;
      rd_err_q         <= 1'b0;
    end else begin
      if (wr_req_valid_o && wr_req_ready_i) begin
        wr_req_pending_q <= 1'b0;
      end
      if (wr_beat_valid_o && wr_beat_ready_i && wr_beat_o.last) begin
        out_pending_q <= 1'b0;
      end
      if (in_fire && in_col.err) begin
        rd_err_q <= 1'b1;
      end
      unique case (state_q)
        IDLE: begin
          if (start) begin
            state_q <= INFO;
            cmd_q <= '{
                tag: next_cmd_q.tag,
                code: next_cmd_q.code,
                geom: next_cmd_q.geom,
                dst: next_cmd_q.dst
            };
            wr_req_pending_q <= 1'b1;
            out_pending_q <= 1'b1;
            rd_err_q <= 1'b0;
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
            state_q <= IDLE;
          end
        end
        default: begin
          state_q <= IDLE;
        end
      endcase
    end
  end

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
  `DGN_ASSERT(RspOnlyAfterWrite_A, wr_rsp_valid_i |-> (done_count > JOBS_W'(head_written_q)))
  `DGN_ASSERT(ReadBeatWithoutJob_A,
              rd_beat_valid_i |-> (state_q == INFO || (next_valid_q && !rd_req_pending_q)))
  `DGN_ASSERT(ParityClosure_A, (col_fire && state_q == PARITY && parity_last) |-> (next_head == '0))
  `DGN_ASSERT_NEVER(DoneOverflow_A, done_push && !done_room)
  `DGN_ASSERT(RspFromQueue_A, rsp_valid_o |-> done_valid)
  `DGN_ASSERT(JobsAccounted_A,
              jobs_q == JOBS_W'(next_valid_q) + JOBS_W'(state_q != IDLE) + done_count)
  `DGN_ASSERT_NEVER(StartWithBeatsOut_A, start && (out_pending_q || out_beat_valid))
  `DGN_ASSERT_KNOWN(WrStreamKnown_A, wr_stream_o)
  `DGN_ASSERT(StreamInTransfer_A, wr_stream_o |-> (out_pending_q && !wr_req_pending_q))
  `DGN_ASSERT(TailInTransfer_A, wr_tail_o |-> (out_pending_q && !wr_req_pending_q))
  `DGN_ASSERT(TailBeatOpen_A, (src_take && src_gate) |-> (tail_q && src_open_q))
  `DGN_ASSERT(TailBeforeLast_A, (src_take && src_zone) |-> tail_q)
  `DGN_ASSERT(SourceCount_A, src_take |-> (state_q == INFO && src_left_q != '0))

  `DGN_COVER(ReadError_C, rsp_valid_o && rsp_o.status == ST_READ_ERROR)
  `DGN_COVER(WriteError_C, rsp_valid_o && rsp_o.status == ST_WRITE_ERROR)
  `DGN_COVER(InfoStall_C, col_valid_q && !out_col_ready && state_q == INFO)
  `DGN_COVER(ReadAhead_C, rd_req_valid_o && rd_req_ready_i && state_q != IDLE)
  `DGN_COVER(WriteResponseWhileEncoding_C, wr_rsp_valid_i && wr_rsp_ready_o && state_q != IDLE)
  `DGN_COVER(QueueFull_C, done_count == JOBS_W'(JOBS_MAX))
  `DGN_COVER(StreamStall_C, wr_stream_o && !wr_beat_ready_i)
  `DGN_COVER(TailWaitsClear_C, src_gate && tail_q && rd_beat_valid_i && !src_open_q)

`ifndef SYNTHESIS
  // Tags in command order, to check that responses keep it
  logic              order_room;
  logic              order_valid;
  logic [ TAG_W-1:0] order_tag;
  logic [JOBS_W-1:0] order_count;

  dgn_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(JOBS_MAX)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept),
      .in_ready_o (order_room),
      .in_data_i  (cmd_i.tag),
      .out_valid_o(order_valid),
      .out_ready_i(rsp_fire),
      .out_data_o (order_tag),
      .count_o    (order_count)
  );

  `DGN_ASSERT(OrderRoom_A, accept |-> order_room)
  `DGN_ASSERT(OrderCount_A, order_count == jobs_q)
  `DGN_ASSERT(RspInOrder_A, rsp_valid_o |-> (order_valid && rsp_o.tag == order_tag))

  // Cycles of the stream without a beat offered
  int unsigned stream_gaps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_gaps_q <= 0;
    end else if (!wr_stream_o) begin
      stream_gaps_q <= 0;
    end else if (!wr_beat_valid_o) begin
      stream_gaps_q <= stream_gaps_q + 1;
    end
  end

  `DGN_ASSERT(StreamGaps_A, (wr_stream_o && !wr_beat_valid_o) |-> (stream_gaps_q < ENC_STREAM_GAPS))
  `DGN_COVER(StreamAllGaps_C, wr_stream_o && !wr_beat_valid_o
                              && (stream_gaps_q == ENC_STREAM_GAPS - 1))
`endif

endmodule
