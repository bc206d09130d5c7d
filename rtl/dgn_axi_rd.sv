// Read side of the AXI manager: burst issue on AR and beat routing from R.

`include "dgn_assert.svh"

module dgn_axi_rd
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Clients
    input  logic       [RD_CLIENTS-1:0] rd_req_valid_i,
    input  dgn_xfer_t  [RD_CLIENTS-1:0] rd_req_i,
    output logic       [RD_CLIENTS-1:0] rd_req_ready_o,
    output logic       [RD_CLIENTS-1:0] rd_beat_valid_o,
    output dgn_rbeat_t                  rd_beat_o,
    input  logic       [RD_CLIENTS-1:0] rd_beat_ready_i,
    input  logic                        load_soon_i,

    // Error event slot
    output dgn_axi_err_t err_o,
    input  logic         err_take_i,
    output logic         idle_o,

    // AR channel
    output logic [  AXI_ID_W-1:0] ar_id_o,
    output logic [AXI_ADDR_W-1:0] ar_addr_o,
    output logic [           7:0] ar_len_o,
    output logic                  ar_valid_o,
    input  logic                  ar_ready_i,

    // R channel
    input  logic [  AXI_ID_W-1:0] r_id_i,
    input  logic [AXI_DATA_W-1:0] r_data_i,
    input  logic [           1:0] r_resp_i,
    input  logic                  r_last_i,
    input  logic                  r_valid_i,
    output logic                  r_ready_o
);

  localparam int unsigned BEAT_BYTES_W = $clog2(AXI_DATA_W / 8);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_BYTES_W;
  localparam int unsigned CLIENT_W = $clog2(RD_CLIENTS);
  localparam int unsigned COUNT_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int unsigned INFO_W = BEAT_ADDR_W + 1;  // burst address, final burst flag
  localparam int unsigned R_SLICE_W = AXI_ID_W + AXI_DATA_W + 2 + 1;
  localparam int unsigned R_SLICE_DEPTH = AXI_R_SLICE_DEPTH;
  localparam int unsigned SLICE_COUNT_W = $clog2(R_SLICE_DEPTH + 1);
  localparam int unsigned PRIORITY[RD_CLIENTS] = '{RD_LOAD, RD_RING, RD_ENC, RD_MS};
  // The min-sum reader is capped by the depth of its record queue.
  localparam int unsigned INFO_DEPTH[RD_CLIENTS] = '{
      RD_MS: MS_RD_MAX_OUTSTANDING,
      default: AXI_MAX_OUTSTANDING
  };

  logic                                  run_q;

  // Burst issue
  logic         [   RD_CLIENTS-1:0]      xfer_open;
  logic         [   RD_CLIENTS-1:0]      hold;
  logic                                  wait_grant;
  logic         [   RD_CLIENTS-1:0]      info_valid;
  logic         [     CLIENT_W-1:0]      ar_client;
  logic                                  issue_idle;

  // R slice
  logic                                  slice_ready;
  logic         [SLICE_COUNT_W-1:0]      slice_count;
  logic                                  slice_valid;
  logic         [    R_SLICE_W-1:0]      slice_data;
  logic         [     AXI_ID_W-1:0]      head_id;
  logic         [   AXI_DATA_W-1:0]      head_data;
  logic         [              1:0]      head_resp;
  logic                                  head_last;
  logic         [     CLIENT_W-1:0]      head_client;
  logic         [       INFO_W-1:0]      head_info;
  logic                                  beat_offer;
  logic                                  beat_pop;
  logic                                  beat_err;
  logic                                  burst_done;

  // Error tracking
  logic         [   RD_CLIENTS-1:0]      seen_d;
  logic         [   RD_CLIENTS-1:0]      seen_q;
  logic         [   RD_CLIENTS-1:0][1:0] seen_resp_d;
  logic         [   RD_CLIENTS-1:0][1:0] seen_resp_q;
  dgn_axi_err_t                          err_d;
  dgn_axi_err_t                          err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // BURST ISSUE
  // Min-sum bursts wait while the loader or the ring fetch that feeds it has reads open, or while
  // the loader can start a sector soon. Most memories answer in order, so a min-sum burst issued
  // just ahead of the loader would delay the fast path by its beats.
  always_comb begin
    hold = '0;
    hold[RD_MS] = rd_req_valid_i[RD_LOAD] || xfer_open[RD_LOAD] || rd_req_valid_i[RD_RING]
                  || xfer_open[RD_RING] || info_valid[RD_RING] || load_soon_i;
  end

  dgn_axi_issue #(
      .CLIENTS    (RD_CLIENTS),
      .PRIORITY   (PRIORITY),
      .INFO_DEPTH (INFO_DEPTH),
      .WAIT_CLIENT(RD_MS)
  ) u_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (rd_req_valid_i),
      .req_i        (rd_req_i),
      .req_ready_o  (rd_req_ready_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .split_len_o  (),
      .grant_o      (),
      .open_o       (xfer_open),
      .last_o       (),
      .wait_full_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .burst_ready_i('1),
      .hold_i       (hold),
      .only_i       ('0),
      .issue_en_i   (1'b1),
      .wait_grant_o (wait_grant),
      .a_id_o       (ar_id_o),
      .a_addr_o     (ar_addr_o),
      .a_len_o      (ar_len_o),
      .a_valid_o    (ar_valid_o),
      .a_ready_i    (ar_ready_i),
      .a_client_o   (ar_client),
      .burst_done_i (burst_done),
      .head_client_i(head_client),
      .head_info_o  (head_info),
      .info_valid_o (info_valid),
      .idle_o       (issue_idle)
  );

  // R SLICE
  dgn_fifo #(
      .WIDTH(R_SLICE_W),
      .DEPTH(R_SLICE_DEPTH)
  ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (r_valid_i && run_q),
      .in_ready_o (slice_ready),
      .in_data_i  ({r_id_i, r_data_i, r_resp_i, r_last_i}),
      .out_valid_o(slice_valid),
      .out_ready_i(beat_pop),
      .out_data_o (slice_data),
      .count_o    (slice_count)
  );

  assign r_ready_o = slice_ready && run_q;
  assign {head_id, head_data, head_resp, head_last} = slice_data;
  assign head_client = head_id[AXI_ID_W-1-:CLIENT_W];

  // BEAT ROUTING
  // A full error slot holds the beats back, so no error event is ever dropped.
  assign beat_offer = slice_valid && !err_q.valid;
  assign beat_pop = beat_offer && rd_beat_ready_i[head_client];
  assign beat_err = head_resp[1];
  assign burst_done = beat_pop && head_last;

  always_comb begin
    rd_beat_valid_o = '0;
    rd_beat_valid_o[head_client] = beat_offer;
  end

  assign rd_beat_o.data = head_data;
  assign rd_beat_o.err  = beat_err;
  assign rd_beat_o.last = head_last && head_info[0];

  // ERROR EVENTS
  always_comb begin
    seen_d      = seen_q;
    seen_resp_d = seen_resp_q;
    err_d       = err_q;
    if (err_take_i) begin
      err_d.valid = 1'b0;
    end
    if (beat_pop) begin
      if (head_last) begin
        seen_d[head_client] = 1'b0;
        if (seen_q[head_client] || beat_err) begin
          err_d.valid  = 1'b1;
          err_d.write  = 1'b0;
          err_d.client = head_client;
          err_d.resp   = seen_q[head_client] ? seen_resp_q[head_client] : head_resp;
          err_d.addr   = {head_info[INFO_W-1:1], BEAT_BYTES_W'(0)};
        end
      end else if (beat_err && !seen_q[head_client]) begin
        seen_d[head_client]      = 1'b1;
        seen_resp_d[head_client] = head_resp;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q      <= '0;
      seen_resp_q <= '0;
      err_q       <= '0;
    end else begin
      seen_q      <= seen_d;
      seen_resp_q <= seen_resp_d;
      err_q       <= err_d;
    end
  end

  assign err_o  = err_q;
  assign idle_o = issue_idle && !err_q.valid;

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(RReadyKnown_A, r_ready_o)
  `DGN_ASSERT_KNOWN(BeatValidKnown_A, rd_beat_valid_o)
  `DGN_ASSERT_HANDSHAKE(RHandshake_A, r_valid_i, r_ready_o, {r_id_i, r_data_i, r_resp_i, r_last_i})
  `DGN_ASSERT(BeatValidOneHot_A, $onehot0(rd_beat_valid_o))
  `DGN_ASSERT(SliceHasRecord_A, slice_valid |-> info_valid[head_client])
  `DGN_ASSERT(SliceIdForm_A, slice_valid |-> (head_id[AXI_ID_W-CLIENT_W-1:0] == '0))
  `DGN_ASSERT(SliceCountBound_A, int'(slice_count) <= R_SLICE_DEPTH)
  `DGN_ASSERT(ErrNotLost_A, (err_q.valid && !err_take_i) |=> err_q.valid)

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_client_assert
    `DGN_ASSERT_HANDSHAKE(BeatHandshake_A, rd_beat_valid_o[c], rd_beat_ready_i[c], rd_beat_o)
  end

  `DGN_COVER(ErrorEvent_C, err_q.valid)
  `DGN_COVER(MinSumHeldForLoader_C, xfer_open[RD_MS] && load_soon_i)
  `DGN_COVER(MinSumHeldForRing_C, xfer_open[RD_MS] && info_valid[RD_RING] && !load_soon_i)
  `DGN_COVER(MinSumWaitGrant_C, wait_grant)

`ifndef SYNTHESIS
  // Bursts accepted on AR whose RLAST has not arrived, per client
  logic [RD_CLIENTS-1:0][COUNT_W-1:0] open_q;
  logic [  CLIENT_W-1:0]              r_client;

  assign r_client = r_id_i[AXI_ID_W-1-:CLIENT_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int unsigned c = 0; c < RD_CLIENTS; c++) begin
        open_q[c] <= open_q[c]
                     + COUNT_W'(ar_valid_o && ar_ready_i && (ar_client == CLIENT_W'(c)))
                     - COUNT_W'(r_valid_i && r_ready_o && r_last_i && (r_client == CLIENT_W'(c)));
      end
    end
  end

  `DGN_ASSERT(RIdOutstanding_A,
              r_valid_i |-> ((r_id_i[AXI_ID_W-CLIENT_W-1:0] == '0) && (open_q[r_client] != '0)))
`endif

endmodule
