// Write side of the AXI manager: burst buffers, AW and W issue, B routing.

`include "dgn_assert.svh"

module dgn_axi_wr
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Clients
    input  logic       [WR_CLIENTS-1:0] wr_req_valid_i,
    input  dgn_xfer_t  [WR_CLIENTS-1:0] wr_req_i,
    output logic       [WR_CLIENTS-1:0] wr_req_ready_o,
    input  logic       [WR_CLIENTS-1:0] wr_beat_valid_i,
    input  dgn_wbeat_t [WR_CLIENTS-1:0] wr_beat_i,
    output logic       [WR_CLIENTS-1:0] wr_beat_ready_o,
    input  logic                        enc_stream_i,     // encoder offers its beats one a cycle
    input  logic                        enc_tail_i,       // encoder's last source beats are due
    output logic                        enc_clear_o,      // W has few beats left ahead of the tail
    output logic       [WR_CLIENTS-1:0] wr_rsp_valid_o,
    output logic       [WR_CLIENTS-1:0] wr_rsp_err_o,
    input  logic       [WR_CLIENTS-1:0] wr_rsp_ready_i,

    // Error event slot
    output dgn_axi_err_t err_o,
    input  logic         err_take_i,
    output logic         idle_o,

    // AW channel
    output logic [  AXI_ID_W-1:0] aw_id_o,
    output logic [AXI_ADDR_W-1:0] aw_addr_o,
    output logic [           7:0] aw_len_o,
    output logic                  aw_valid_o,
    input  logic                  aw_ready_i,

    // W channel
    output logic [AXI_DATA_W-1:0] w_data_o,
    output logic [AXI_STRB_W-1:0] w_strb_o,
    output logic                  w_last_o,
    output logic                  w_valid_o,
    input  logic                  w_ready_i,

    // B channel
    input  logic [AXI_ID_W-1:0] b_id_i,
    input  logic [         1:0] b_resp_i,
    input  logic                b_valid_i,
    output logic                b_ready_o
);

  localparam int unsigned BEAT_BYTES_W = $clog2(AXI_DATA_W / 8);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_BYTES_W;
  localparam int unsigned LEN_W = $clog2(AXI_MAX_BURST);
  localparam int unsigned SPAN_W = LEN_W + 1;  // 0..16 beats
  localparam int unsigned FREE_W = SPAN_W + 1;  // -15..16 beats
  localparam int unsigned EARLY_BEATS = (ENC_STREAM_GAPS > 0) ? ENC_STREAM_GAPS : 1;
  localparam int unsigned CLIENT_W = $clog2(WR_CLIENTS);
  localparam int unsigned COUNT_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int unsigned INFO_W = BEAT_ADDR_W + 1;  // burst address, final burst flag
  localparam int unsigned BEAT_W = AXI_DATA_W + AXI_STRB_W;
  localparam int unsigned BUFFER_DEPTH = AXI_MAX_BURST;
  localparam int unsigned ORDER_W = CLIENT_W + LEN_W;
  localparam int unsigned ORDER_DEPTH = 4;  // bursts granted and not yet through W
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned OTHER_W = $clog2(ORDER_DEPTH * AXI_MAX_BURST + 1);
  localparam int unsigned ENC_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned B_SLICE_W = AXI_ID_W + 2;
  localparam int unsigned B_SLICE_DEPTH = 2;
  localparam int unsigned SLICE_COUNT_W = $clog2(B_SLICE_DEPTH + 1);
  localparam int unsigned PRIORITY[WR_CLIENTS] = '{WR_FAST, WR_CPL, WR_ENC, WR_MS};
  // Encoder bursts stay within ENC_WR_WINDOW beats, so that a stream at one beat a cycle on an
  // otherwise idle W keeps at most ENC_WR_WINDOW + 1 beats buffered, which W carries ahead of
  // the parity.
  localparam int unsigned WINDOW[WR_CLIENTS] = '{
      WR_ENC: ENC_WR_WINDOW,
      default: AXI_MAX_BURST
  };
  localparam logic [WR_CLIENTS-1:0] WAIT_CLIENTS = (WR_CLIENTS'(1) << WR_CPL)
                                                   | (WR_CLIENTS'(1) << WR_MS);

  logic run_q;

  // Burst issue and buffers
  logic [WR_CLIENTS-1:0][LEN_W-1:0] split_len;
  logic [WR_CLIENTS-1:0] grant;
  logic [WR_CLIENTS-1:0] burst_ready;
  logic [WR_CLIENTS-1:0] hold;
  logic wait_grant;
  logic wait_full;
  logic order_room;
  logic [WR_CLIENTS-1:0] xfer_open;
  logic [WR_CLIENTS-1:0] xfer_last;
  logic grant_any;
  logic [CLIENT_W-1:0] grant_client;
  logic [LEN_W-1:0] grant_len;
  logic [CLIENT_W-1:0] aw_client;
  logic [WR_CLIENTS-1:0] info_valid;
  logic issue_idle;
  logic [WR_CLIENTS-1:0] buffer_ready;
  logic [WR_CLIENTS-1:0] buffer_valid;
  logic [WR_CLIENTS-1:0][BEAT_W-1:0] buffer_data;
  logic [WR_CLIENTS-1:0] buffer_pop;
  logic [WR_CLIENTS-1:0] buffer_push;
  logic signed [FREE_W-1:0] free_beats_d[WR_CLIENTS];
  logic signed [FREE_W-1:0] free_beats_q[WR_CLIENTS];  // buffered, less granted
  logic [WR_CLIENTS-1:0] burst_full;
  logic enc_early;
  logic [ENC_COUNT_W-1:0] enc_count;

  // Encoder tail
  logic enc_final_grant;
  logic enc_lock_q;
  logic enc_lock;
  logic [WR_CLIENTS-1:0] only;
  logic other_grant;
  logic other_load;
  logic [OTHER_W-1:0] other_d;
  logic [OTHER_W-1:0] other_q;  // other clients' beats granted, not yet in the W register
  logic [OTHER_W:0] backlog;
  logic enc_clear_q;

  // W order queue and W register
  logic order_ready;
  logic order_valid;
  logic [ORDER_W-1:0] order_data;
  logic [ORDER_COUNT_W-1:0] order_count;
  logic [CLIENT_W-1:0] w_client;
  logic [LEN_W-1:0] w_len;
  logic w_free;
  logic w_load;
  logic w_final;
  logic [LEN_W-1:0] w_beat_q;
  logic [BEAT_W-1:0] w_select;
  logic w_valid_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_STRB_W-1:0] w_strb_q;
  logic w_last_q;

  // B slice and responses
  logic slice_ready;
  logic [SLICE_COUNT_W-1:0] slice_count;
  logic slice_valid;
  logic [B_SLICE_W-1:0] slice_data;
  logic [AXI_ID_W-1:0] head_id;
  logic [1:0] head_resp;
  logic [CLIENT_W-1:0] head_client;
  logic [INFO_W-1:0] head_info;
  logic head_final;
  logic head_err;
  logic rsp_room;
  logic b_pop;
  logic [WR_CLIENTS-1:0] xfer_err_d;
  logic [WR_CLIENTS-1:0] xfer_err_q;
  logic [WR_CLIENTS-1:0] rsp_valid_d;
  logic [WR_CLIENTS-1:0] rsp_valid_q;
  logic [WR_CLIENTS-1:0] rsp_err_d;
  logic [WR_CLIENTS-1:0] rsp_err_q;
  dgn_axi_err_t err_d;
  dgn_axi_err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // PER-CLIENT BUFFER
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_client
    logic [$clog2(BUFFER_DEPTH+1)-1:0] buffer_count;

    dgn_fifo #(
        .WIDTH(BEAT_W),
        .DEPTH(BUFFER_DEPTH)
    ) u_buffer (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (wr_beat_valid_i[c] && run_q),
        .in_ready_o (buffer_ready[c]),
        .in_data_i  ({wr_beat_i[c].data, wr_beat_i[c].strb}),
        .out_valid_o(buffer_valid[c]),
        .out_ready_i(buffer_pop[c]),
        .out_data_o (buffer_data[c]),
        .count_o    (buffer_count)
    );

    assign wr_beat_ready_o[c] = buffer_ready[c] && run_q;
    assign buffer_push[c] = wr_beat_valid_i[c] && wr_beat_ready_o[c];

    if (c == WR_ENC) begin : g_count
      assign enc_count = buffer_count;
    end

    `DGN_ASSERT(FreeBeatsBound_A, free_beats_q[c] <= $signed(FREE_W'(buffer_count)))
    if (c == WR_ENC) begin : g_early
      `DGN_ASSERT(FreeBeatsFloor_A, free_beats_q[c] > -$signed(FREE_W'(AXI_MAX_BURST)))
    end else begin : g_whole
      `DGN_ASSERT(FreeBeatsFloor_A, free_beats_q[c] >= 0)
    end
    `DGN_ASSERT_HANDSHAKE(BeatHandshake_A, wr_beat_valid_i[c], wr_beat_ready_o[c], wr_beat_i[c])
    `DGN_ASSERT_HANDSHAKE(RspHandshake_A, wr_rsp_valid_o[c], wr_rsp_ready_i[c], wr_rsp_err_o[c])
  end

  // BUFFERED BEATS NOT YET GRANTED
  // The count goes below zero while an encoder burst is granted ahead of its data.
  always_comb begin
    for (int unsigned c = 0; c < WR_CLIENTS; c++) begin
      free_beats_d[c] = free_beats_q[c] + $signed(FREE_W'(buffer_push[c]))
                        - $signed({FREE_W{grant[c]}} & (FREE_W'(split_len[c]) + FREE_W'(1)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < WR_CLIENTS; c++) begin
        free_beats_q[c] <= '0;
      end
    end else begin
      free_beats_q <= free_beats_d;
    end
  end

  // BURST ISSUE
  // A burst competes once its whole data sits in the buffer. An encoder burst also competes
  // while the encoder streams and ENC_STREAM_GAPS of its beats are buffered, because those
  // cover every cycle in which the rest of its beats can lag behind W.
  always_comb begin
    for (int unsigned c = 0; c < WR_CLIENTS; c++) begin
      burst_full[c] = free_beats_q[c] > $signed(FREE_W'(split_len[c]));
    end
  end

  assign enc_early = enc_stream_i && (free_beats_q[WR_ENC] >= $signed(FREE_W'(EARLY_BEATS)));

  always_comb begin
    burst_ready = burst_full;
    burst_ready[WR_ENC] = burst_full[WR_ENC] || enc_early;
  end

  // Min-sum bursts wait while the fast path has anything to write, so that none queues on W
  // between two of its bursts.
  always_comb begin
    hold = '0;
    hold[WR_MS] = wr_req_valid_i[WR_FAST] || xfer_open[WR_FAST] || free_beats_q[WR_FAST] != '0;
  end

  assign order_room = 32'(order_count) < ORDER_DEPTH;

  // ENCODER TAIL
  // From the tail until the encoder's last burst is granted, no other burst is granted, so
  // W drains the others' bursts and then carries only the encoder's beats up to its parity.
  // The tail flag drops when the encoder's last beat is buffered, which can come before that
  // grant, so the lock is held in a flop of its own. A lock starts only while no burst has
  // waited MS_WAIT cycles, so that a waiting burst meets at most one lock even while the
  // memory holds AW.
  assign enc_final_grant = grant[WR_ENC] && xfer_last[WR_ENC];
  assign enc_lock = enc_lock_q || (enc_tail_i && xfer_open[WR_ENC] && !wait_full);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_lock_q <= 1'b0;
    end else begin
      enc_lock_q <= enc_lock && !enc_final_grant;
    end
  end
  assign only = enc_lock ? (WR_CLIENTS'(1) << WR_ENC) : '0;

  // The clear bounds the beats that W carries ahead of the encoder's last source beats, its own
  // and those of other bursts already granted. One beat more than a stream keeps buffered lets
  // a single write of another client, such as the completion of the previous encode, pass
  // without a hold.
  assign other_grant = grant_any && !grant[WR_ENC];
  assign other_load = w_load && (w_client != CLIENT_W'(WR_ENC));
  assign other_d = other_q + ({OTHER_W{other_grant}} & (OTHER_W'(grant_len) + OTHER_W'(1)))
                   - OTHER_W'(other_load);
  assign backlog = (OTHER_W + 1)'(other_d) + (OTHER_W + 1)'(enc_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_q     <= '0;
      enc_clear_q <= 1'b0;
    end else begin
      other_q     <= other_d;
      enc_clear_q <= enc_lock && (32'(backlog) <= ENC_TAIL_BEATS);
    end
  end

  assign enc_clear_o = enc_clear_q;

  dgn_axi_issue #(
      .CLIENTS     (WR_CLIENTS),
      .PRIORITY    (PRIORITY),
      .WINDOW_BEATS(WINDOW),
      .WAIT_CLIENTS(WAIT_CLIENTS)
  ) u_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (wr_req_valid_i),
      .req_i        (wr_req_i),
      .req_ready_o  (wr_req_ready_o),
      .split_len_o  (split_len),
      .grant_o      (grant),
      .open_o       (xfer_open),
      .last_o       (xfer_last),
      .burst_ready_i(burst_ready),
      .hold_i       (hold),
      .only_i       (only),
      .issue_en_i   (order_room),
      .wait_grant_o (wait_grant),
      .wait_full_o  (wait_full),
      .a_id_o       (aw_id_o),
      .a_addr_o     (aw_addr_o),
      .a_len_o      (aw_len_o),
      .a_valid_o    (aw_valid_o),
      .a_ready_i    (aw_ready_i),
      .a_client_o   (aw_client),
      .burst_done_i (b_pop),
      .head_client_i(head_client),
      .head_info_o  (head_info),
      .info_valid_o (info_valid),
      .idle_o       (issue_idle)
  );

  // GRANTED BURST
  always_comb begin
    grant_client = '0;
    grant_len = '0;
    for (int unsigned c = 0; c < WR_CLIENTS; c++) begin
      grant_client |= {CLIENT_W{grant[c]}} & CLIENT_W'(c);
      grant_len |= {LEN_W{grant[c]}} & split_len[c];
    end
  end

  assign grant_any = |grant;

  // W ORDER QUEUE
  // A burst enters when it is granted and loaded into the AW register, which is also the AW
  // order. Its data is buffered or on its way from the encoder, so W never waits for AWREADY.
  dgn_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (grant_any),
      .in_ready_o (order_ready),
      .in_data_i  ({grant_client, grant_len}),
      .out_valid_o(order_valid),
      .out_ready_i(w_load && w_final),
      .out_data_o (order_data),
      .count_o    (order_count)
  );

  assign {w_client, w_len} = order_data;

  // W REGISTER
  assign w_free = !w_valid_q || w_ready_i;
  assign w_load = order_valid && w_free && buffer_valid[w_client];
  assign w_final = (w_beat_q == w_len);

  always_comb begin
    buffer_pop = '0;
    buffer_pop[w_client] = w_load;
    w_select = '0;
    for (int unsigned c = 0; c < WR_CLIENTS; c++) begin
      w_select |= {BEAT_W{w_client == CLIENT_W'(c)}} & buffer_data[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
      w_beat_q  <= '0;
      w_strb_q  <= '0;
    end else if (w_free) begin
      w_valid_q <= w_load;
      if (w_load) begin
        w_last_q <= w_final;
        w_beat_q <= w_final ? '0 : w_beat_q + LEN_W'(1);
        w_strb_q <= w_select[AXI_STRB_W-1:0];
      end
    end
  end

  // Data flops have no reset to save area. WDATA is read only with WVALID high.
  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data_q <= w_select[BEAT_W-1:AXI_STRB_W];
    end
  end

  assign w_valid_o = w_valid_q;
  assign w_data_o  = w_data_q;
  assign w_strb_o  = w_strb_q;
  assign w_last_o  = w_last_q;

  // B SLICE
  dgn_fifo #(
      .WIDTH(B_SLICE_W),
      .DEPTH(B_SLICE_DEPTH)
  ) u_b_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (b_valid_i && run_q),
      .in_ready_o (slice_ready),
      .in_data_i  ({b_id_i, b_resp_i}),
      .out_valid_o(slice_valid),
      .out_ready_i(b_pop),
      .out_data_o (slice_data),
      .count_o    (slice_count)
  );

  assign b_ready_o = slice_ready && run_q;
  assign {head_id, head_resp} = slice_data;
  assign head_client = head_id[AXI_ID_W-1-:CLIENT_W];
  assign head_final = head_info[0];
  assign head_err = head_resp[1];

  // RESPONSES
  // The final burst of a transfer waits until the client's response register is free.
  assign rsp_room = !rsp_valid_q[head_client] || wr_rsp_ready_i[head_client];
  assign b_pop = slice_valid && !err_q.valid && (!head_final || rsp_room);

  always_comb begin
    xfer_err_d = xfer_err_q;
    rsp_valid_d = rsp_valid_q & ~wr_rsp_ready_i;
    rsp_err_d = rsp_err_q;
    err_d = err_q;
    if (err_take_i) begin
      err_d.valid = 1'b0;
    end
    if (b_pop) begin
      if (head_final) begin
        xfer_err_d[head_client]  = 1'b0;
        rsp_valid_d[head_client] = 1'b1;
        rsp_err_d[head_client]   = xfer_err_q[head_client] || head_err;
      end else begin
        xfer_err_d[head_client] = xfer_err_q[head_client] || head_err;
      end
      if (head_err) begin
        err_d.valid  = 1'b1;
        err_d.write  = 1'b1;
        err_d.client = head_client;
        err_d.resp   = head_resp;
        err_d.addr   = {head_info[INFO_W-1:1], BEAT_BYTES_W'(0)};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_err_q  <= '0;
      rsp_valid_q <= '0;
      rsp_err_q   <= '0;
      err_q       <= '0;
    end else begin
      xfer_err_q  <= xfer_err_d;
      rsp_valid_q <= rsp_valid_d;
      rsp_err_q   <= rsp_err_d;
      err_q       <= err_d;
    end
  end

  assign wr_rsp_valid_o = rsp_valid_q;
  assign wr_rsp_err_o = rsp_err_q;
  assign err_o = err_q;
  assign idle_o = issue_idle && (buffer_valid == '0) && (rsp_valid_q == '0) && !err_q.valid;

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(WValidKnown_A, w_valid_o)
  `DGN_ASSERT_KNOWN(WStrbKnown_A, {w_strb_o, w_last_o})
  `DGN_ASSERT(WDataKnown_A, w_valid_o |-> !$isunknown(w_data_o))
  `DGN_ASSERT_KNOWN(BReadyKnown_A, b_ready_o)
  `DGN_ASSERT_KNOWN(RspValidKnown_A, wr_rsp_valid_o)
  `DGN_ASSERT_HANDSHAKE(WHandshake_A, w_valid_o, w_ready_i, {w_data_o, w_strb_o, w_last_o})
  `DGN_ASSERT_HANDSHAKE(BHandshake_A, b_valid_i, b_ready_o, {b_id_i, b_resp_i})
  `DGN_ASSERT(OrderNoOverflow_A, grant_any |-> order_ready)
  `DGN_ASSERT(BufferHasBeat_A,
              (order_valid && w_free && (w_client != CLIENT_W'(WR_ENC))) |-> buffer_valid[w_client])
  `DGN_ASSERT(SliceHasRecord_A, slice_valid |-> info_valid[head_client])
  `DGN_ASSERT(SliceIdForm_A, slice_valid |-> (head_id[AXI_ID_W-CLIENT_W-1:0] == '0))
  `DGN_ASSERT(SliceCountBound_A, int'(slice_count) <= B_SLICE_DEPTH)
  `DGN_ASSERT(ErrNotLost_A, (err_q.valid && !err_take_i) |=> err_q.valid)
  `DGN_ASSERT(OtherCountBound_A, 32'(other_q) <= 32'(order_count) * AXI_MAX_BURST)
  `DGN_ASSERT(LockOnlyEncoder_A, enc_lock |-> !other_grant)
  `DGN_ASSERT(LockInTransfer_A, enc_lock |-> xfer_open[WR_ENC])

  `DGN_COVER(OrderFull_C, !order_ready)
  `DGN_COVER(RspStall_C, slice_valid && head_final && !rsp_room)
  `DGN_COVER(MinSumHeldForFastPath_C, burst_ready[WR_MS] && xfer_open[WR_MS] && hold[WR_MS])
  `DGN_COVER(MinSumWaitGrant_C, wait_grant && grant[WR_MS])
  `DGN_COVER(CompletionWaitGrant_C, wait_grant && grant[WR_CPL])
  `DGN_COVER(EncoderEarlyGrant_C, grant[WR_ENC] && !burst_full[WR_ENC])
  `DGN_COVER(FastBehindEarlyEncoder_C, grant[WR_FAST] && (free_beats_q[WR_ENC] < 0))
  `DGN_COVER(TailDrainsOther_C, enc_lock && (other_q != '0))
  `DGN_COVER(TailOtherAtLimit_C, enc_lock && (other_d != '0) && (32'(backlog) == ENC_TAIL_BEATS))
  `DGN_COVER(LockAfterTail_C, enc_lock && !enc_tail_i)
  `DGN_COVER(TailWaitsForWaitGrant_C, enc_tail_i && xfer_open[WR_ENC] && !enc_lock)
  `DGN_COVER(EncoderBeatWait_C,
             order_valid && w_free && (w_client == CLIENT_W'(WR_ENC)) && !buffer_valid[WR_ENC])

`ifndef SYNTHESIS
  // Independent record of AW and W bursts in bus order, for the W and B checks
  localparam int unsigned SHADOW_DEPTH = AXI_MAX_OUTSTANDING;
  localparam int unsigned SHADOW_W = $clog2(SHADOW_DEPTH);
  localparam int unsigned SEQ_W = SHADOW_W + 2;

  logic [SHADOW_DEPTH-1:0][         7:0] shadow_len_q;  // AWLEN by burst number
  logic [SHADOW_DEPTH-1:0][CLIENT_W-1:0] shadow_client_q;
  logic [SHADOW_DEPTH-1:0][         7:0] shadow_w_len_q;  // W beats minus one
  logic [       SEQ_W-1:0]               aw_seq_q;  // AW bursts accepted
  logic [       SEQ_W-1:0]               w_seq_q;  // W bursts completed
  logic [       SEQ_W-1:0]               seq_gap;
  logic [    SHADOW_W-1:0]               aw_index;
  logic [    SHADOW_W-1:0]               w_index;
  logic                                  aw_known;  // AW of the burst on W accepted
  logic                                  w_ahead;  // W of the burst on AW completed
  logic [             7:0]               shadow_beat_q;
  logic                                  aw_fire;
  logic                                  w_fire;
  logic                                  w_done;
  logic                                  aw_len_fits;  // AWLEN against the W beats so far
  logic [  WR_CLIENTS-1:0][ COUNT_W-1:0] open_q;
  logic [    CLIENT_W-1:0]               b_client;

  assign aw_fire = aw_valid_o && aw_ready_i;
  assign w_fire = w_valid_o && w_ready_i;
  assign w_done = w_fire && w_last_o;
  assign b_client = b_id_i[AXI_ID_W-1-:CLIENT_W];
  assign seq_gap = aw_seq_q - w_seq_q;
  assign aw_index = aw_seq_q[SHADOW_W-1:0];
  assign w_index = w_seq_q[SHADOW_W-1:0];
  assign aw_known = !seq_gap[SEQ_W-1] && (seq_gap != '0);
  assign w_ahead = seq_gap[SEQ_W-1];

  // AW accepted while W of the same burst is under way
  assign aw_len_fits = w_done ? (aw_len_o == shadow_beat_q)
                              : (aw_len_o >= shadow_beat_q + 8'(w_fire));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_len_q    <= '0;
      shadow_client_q <= '0;
      shadow_w_len_q  <= '0;
      aw_seq_q        <= '0;
      w_seq_q         <= '0;
      shadow_beat_q   <= '0;
      open_q          <= '0;
    end else begin
      if (aw_fire) begin
        shadow_len_q[aw_index] <= aw_len_o;
        shadow_client_q[aw_index] <= aw_client;
        aw_seq_q <= aw_seq_q + SEQ_W'(1);
      end
      if (w_fire) begin
        shadow_beat_q <= w_last_o ? 8'd0 : shadow_beat_q + 8'd1;
      end
      if (w_done) begin
        shadow_w_len_q[w_index] <= shadow_beat_q;
        w_seq_q <= w_seq_q + SEQ_W'(1);
      end

      // A burst can be answered once both its AW and its last W beat are accepted.
      for (int unsigned c = 0; c < WR_CLIENTS; c++) begin
        open_q[c] <= open_q[c]
                     + COUNT_W'(aw_fire && (w_ahead || ((seq_gap == '0) && w_done))
                                && (aw_client == CLIENT_W'(c)))
                     + COUNT_W'(w_done && aw_known && (shadow_client_q[w_index] == CLIENT_W'(c)))
                     - COUNT_W'(b_valid_i && b_ready_o && (b_client == CLIENT_W'(c)));
      end
    end
  end

  // W burst order and lengths against AW
  `DGN_ASSERT(WLastExact_A,
              (w_valid_o && aw_known) |-> (w_last_o == (shadow_beat_q == shadow_len_q[w_index])))
  `DGN_ASSERT(AwLenAfterW_A, (aw_fire && w_ahead) |-> (aw_len_o == shadow_w_len_q[aw_index]))
  `DGN_ASSERT(AwLenDuringW_A, (aw_fire && (seq_gap == '0)) |-> aw_len_fits)

  // W runs ahead only of the AW that is presented, at most one burst
  `DGN_ASSERT(WLeadsPresentedAw_A, (w_valid_o && !aw_known) |-> (aw_valid_o && (seq_gap == '0)))
  `DGN_ASSERT(WAheadBound_A, w_ahead |-> (aw_valid_o && (seq_gap == '1)))

  // AW runs ahead of W by the order queue and the W register
  `DGN_ASSERT(AwAheadBound_A, !w_ahead |-> (int'(seq_gap) <= ORDER_DEPTH + 1))

  `DGN_ASSERT(BIdOutstanding_A,
              b_valid_i |-> ((b_id_i[AXI_ID_W-CLIENT_W-1:0] == '0) && (open_q[b_client] != '0)))

  `DGN_COVER(WBeforeAw_C, w_valid_o && !aw_known)
  `DGN_COVER(WDoneBeforeAw_C, w_ahead)
`endif

endmodule
