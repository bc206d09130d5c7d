// Completion queue of finished jobs and the completion ring writer.

`include "dgn_assert.svh"

module dgn_cq_writer
  import dgn_pkg::*;
#(
    parameter int unsigned WINDOW = 4  // completion writes in flight
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring registers
    input logic                  en_rise_i,
    input logic [AXI_ADDR_W-1:0] cq_base_i,
    input logic [RING_IDX_W-1:0] cq_size_i,
    input logic [RING_IDX_W-1:0] cq_head_i,
    input logic [RING_IDX_W-1:0] sq_head_i,
    input logic                  halted_i,

    // Finished jobs in finishing order
    input logic                     push_valid_i,
    input dgn_job_rsp_t             push_rsp_i,
    input logic         [CID_W-1:0] push_cid_i,
    input dgn_stage_e               push_stage_i,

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

    // Completion written
    output logic                    retire_valid_o,
    output logic        [TAG_W-1:0] retire_tag_o,
    output dgn_status_e             retire_status_o,

    // Completion write failed
    output logic             err_o,
    output logic [CID_W-1:0] err_cid_o,

    output logic [RING_IDX_W-1:0] tail_o,
    output logic                  phase_o,
    output logic                  busy_o
);

  localparam int unsigned PTR_W = TAG_W + 1;
  localparam int unsigned ENTRY_W = $bits(dgn_stage_e) + CID_W + $bits(dgn_job_rsp_t);
  localparam int unsigned FLIGHT_W = TAG_W + CID_W + $bits(dgn_status_e);
  localparam int unsigned FLIGHT_COUNT_W = $clog2(WINDOW + 1);
  localparam int unsigned HALF_STRB = AXI_STRB_W / 2;

  // QUEUE POINTERS
  logic         [         PTR_W-1:0] push_ptr_d;
  logic         [         PTR_W-1:0] push_ptr_q;
  logic         [         PTR_W-1:0] issue_ptr_d;
  logic         [         PTR_W-1:0] issue_ptr_q;
  logic         [         PTR_W-1:0] retire_ptr_d;  // oldest entry not yet written
  logic         [         PTR_W-1:0] retire_ptr_q;
  logic         [         PTR_W-1:0] queued;

  // RING POSITIONS
  logic         [    RING_IDX_W-1:0] tail_d;
  logic         [    RING_IDX_W-1:0] tail_q;
  logic                              phase_d;
  logic                              phase_q;
  logic         [    RING_IDX_W-1:0] issue_idx_d;
  logic         [    RING_IDX_W-1:0] issue_idx_q;
  logic                              issue_phase_d;
  logic                              issue_phase_q;
  logic         [    RING_IDX_W-1:0] issue_idx_next;
  logic                              ring_full;
  logic                              retry_d;  // a write failed, reissue from the retire pointer
  logic                              retry_q;
  logic                              replay_d;  // reissuing entries written before
  logic                              replay_q;
  logic         [         PTR_W-1:0] replay_end_d;
  logic         [         PTR_W-1:0] replay_end_q;
  logic                              rewind;

  // ISSUE PIPELINE
  logic                              issue;
  logic         [    AXI_ADDR_W-5:0] entry_line;  // 16-byte entry address
  logic                              read_valid_q;
  logic                              read_phase_q;
  logic                              read_upper_q;
  logic         [    AXI_ADDR_W-1:0] read_addr_q;
  logic         [       ENTRY_W-1:0] read_data;
  logic         [         CID_W-1:0] read_cid;
  dgn_stage_e                        read_stage;
  dgn_job_rsp_t                      read_rsp;
  dgn_cqe_t                          cqe;

  logic                              req_valid_d;
  logic                              req_valid_q;
  logic                              beat_valid_d;
  logic                              beat_valid_q;
  logic         [    AXI_ADDR_W-1:0] req_addr_q;
  dgn_wbeat_t                        beat_q;

  // WRITES IN FLIGHT
  logic                              flight_ready;
  logic                              flight_valid;
  logic         [      FLIGHT_W-1:0] flight_data;
  logic         [         TAG_W-1:0] flight_tag;
  logic         [         CID_W-1:0] flight_cid;
  dgn_status_e                       flight_status;
  logic         [FLIGHT_COUNT_W-1:0] flight_count;
  logic                              rsp_ok;
  logic                              rsp_err;

  // ENTRY STORE
  dgn_ram_1r1w #(
      .DEPTH  (TAGS),
      .WIDTH  (ENTRY_W),
      .TAIL_RF(1)
  ) u_entry_ram (
      .clk_i  (clk_i),
      .we_i   (push_valid_i),
      .waddr_i(push_ptr_q[TAG_W-1:0]),
      .wdata_i({push_stage_i, push_cid_i, push_rsp_i}),
      .re_i   (issue),
      .raddr_i(issue_ptr_q[TAG_W-1:0]),
      .rdata_o(read_data)
  );

  assign queued = push_ptr_q - retire_ptr_q;

  // ISSUE
  // One completion is read and loaded at a time, and the window keeps several in flight.
  assign issue_idx_next = (issue_idx_q == cq_size_i) ? '0 : issue_idx_q + 1'b1;
  assign ring_full = issue_idx_next == cq_head_i && !replay_q;
  assign issue = issue_ptr_q != push_ptr_q && !halted_i && !retry_q && !ring_full &&
      !en_rise_i && !read_valid_q && !req_valid_q && !beat_valid_q && flight_ready;
  assign entry_line = cq_base_i[AXI_ADDR_W-1:4] + (AXI_ADDR_W - 4)'(issue_idx_q);

  // Reissue once every write in flight has answered. Writes behind a failed one may have
  // landed and been consumed already, so software can hold the head past the tail. Those
  // entries are replayed without the full check, because each slot was free when the
  // entry was first written and holds nothing else since.
  assign rewind = retry_q && !halted_i && !read_valid_q && !req_valid_q && !beat_valid_q &&
      !flight_valid;

  always_comb begin
    issue_ptr_d   = issue_ptr_q;
    issue_idx_d   = issue_idx_q;
    issue_phase_d = issue_phase_q;
    if (issue) begin
      issue_ptr_d = issue_ptr_q + 1'b1;
      issue_idx_d = issue_idx_next;
      if (issue_idx_next == '0) begin
        issue_phase_d = !issue_phase_q;
      end
    end
    replay_d     = replay_q;
    replay_end_d = replay_end_q;
    if (issue && issue_ptr_d == replay_end_q) begin
      replay_d = 1'b0;
    end
    if (rewind) begin
      issue_ptr_d   = retire_ptr_q;
      issue_idx_d   = tail_q;
      issue_phase_d = phase_q;
      replay_d      = 1'b1;
      if (!replay_q) begin
        replay_end_d = issue_ptr_q;
      end
    end
    if (en_rise_i) begin
      issue_idx_d   = '0;
      issue_phase_d = 1'b1;
    end
  end

  // ENTRY FORMAT
  assign {read_stage, read_cid, read_rsp} = read_data;

  always_comb begin
    cqe             = '0;
    cqe.cid         = read_cid;
    cqe.status      = read_rsp.status;
    cqe.stage       = read_stage;
    cqe.phase       = read_phase_q;
    cqe.corrected   = read_rsp.corrected;
    cqe.synd_weight = read_rsp.synd_weight;
    cqe.crc         = read_rsp.crc;
    cqe.sq_head     = sq_head_i;
    cqe.iterations  = read_rsp.iterations;
    cqe.pp          = read_rsp.pp;
    cqe.pp_weight   = read_rsp.pp_weight;
  end

  // WRITE REQUEST AND BEAT
  always_comb begin
    req_valid_d  = req_valid_q && !wr_req_ready_i;
    beat_valid_d = beat_valid_q && !wr_beat_ready_i;
    if (read_valid_q) begin
      req_valid_d  = 1'b1;
      beat_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_phase_q <= issue_phase_q;
      read_upper_q <= entry_line[0];
      read_addr_q  <= {entry_line[AXI_ADDR_W-5:1], 5'b0};
    end
    if (read_valid_q) begin
      req_addr_q <= read_addr_q;
      beat_q <= '{
          data: {cqe, cqe},
          strb:
          read_upper_q
          ?
          {{HALF_STRB{1'b1}}, {HALF_STRB{1'b0}}}
          : {
          {HALF_STRB{1'b0}}
          ,
          {HALF_STRB{1'b1}}
          },
          last: 1'b1
      };
    end
  end

  assign wr_req_valid_o  = req_valid_q;
  assign wr_req_o        = '{addr: req_addr_q, beats: XFER_BEATS_W'(1)};
  assign wr_beat_valid_o = beat_valid_q;
  assign wr_beat_o       = beat_q;
  assign wr_rsp_ready_o  = 1'b1;

  // WRITES IN FLIGHT
  dgn_fifo #(
      .WIDTH(FLIGHT_W),
      .DEPTH(WINDOW)
  ) u_flight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_valid_q),
      .in_ready_o (flight_ready),
      .in_data_i  ({read_rsp.tag, read_cid, read_rsp.status}),
      .out_valid_o(flight_valid),
      .out_ready_i(wr_rsp_valid_i),
      .out_data_o (flight_data),
      .count_o    (flight_count)
  );

  assign flight_tag    = flight_data[FLIGHT_W-1-:TAG_W];
  assign flight_cid    = flight_data[$bits(dgn_status_e)+:CID_W];
  assign flight_status = dgn_status_e'(flight_data[$bits(dgn_status_e)-1:0]);

  // RESPONSES
  // After a failed write the answers of the writes behind it are dropped, and those
  // entries are written again after the retry.
  assign rsp_ok  = wr_rsp_valid_i && !wr_rsp_err_i && !retry_q;
  assign rsp_err = wr_rsp_valid_i && wr_rsp_err_i && !retry_q;

  always_comb begin
    push_ptr_d   = push_ptr_q + PTR_W'(push_valid_i);
    retire_ptr_d = retire_ptr_q + PTR_W'(rsp_ok);
    tail_d       = tail_q;
    phase_d      = phase_q;
    retry_d      = retry_q;
    if (rsp_ok) begin
      tail_d = (tail_q == cq_size_i) ? '0 : tail_q + 1'b1;
      if (tail_q == cq_size_i) begin
        phase_d = !phase_q;
      end
    end
    if (rsp_err) begin
      retry_d = 1'b1;
    end
    if (rewind) begin
      retry_d = 1'b0;
    end
    if (en_rise_i) begin
      tail_d  = '0;
      phase_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_ptr_q    <= '0;
      issue_ptr_q   <= '0;
      retire_ptr_q  <= '0;
      tail_q        <= '0;
      phase_q       <= 1'b1;
      issue_idx_q   <= '0;
      issue_phase_q <= 1'b1;
      retry_q       <= 1'b0;
      replay_q      <= 1'b0;
      replay_end_q  <= '0;
      read_valid_q  <= 1'b0;
      req_valid_q   <= 1'b0;
      beat_valid_q  <= 1'b0;
    end else begin
      push_ptr_q    <= push_ptr_d;
      issue_ptr_q   <= issue_ptr_d;
      retire_ptr_q  <= retire_ptr_d;
      tail_q        <= tail_d;
      phase_q       <= phase_d;
      issue_idx_q   <= issue_idx_d;
      issue_phase_q <= issue_phase_d;
      retry_q       <= retry_d;
      replay_q      <= replay_d;
      replay_end_q  <= replay_end_d;
      read_valid_q  <= issue;
      req_valid_q   <= req_valid_d;
      beat_valid_q  <= beat_valid_d;
    end
  end

  // OUTPUTS
  assign retire_valid_o  = rsp_ok;
  assign retire_tag_o    = flight_tag;
  assign retire_status_o = flight_status;
  assign err_o           = rsp_err;
  assign err_cid_o       = flight_cid;
  assign tail_o          = tail_q;
  assign phase_o         = phase_q;
  assign busy_o          = queued != '0 || flight_valid;

  // The base register holds whole entries
  logic unused_base;
  assign unused_base = ^cq_base_i[3:0];

  // ASSERTIONS
  `DGN_ASSERT_HANDSHAKE(WrReqStable_A, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `DGN_ASSERT_HANDSHAKE(WrBeatStable_A, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o)
  `DGN_ASSERT_KNOWN(WrReqValidKnown_A, wr_req_valid_o)
  `DGN_ASSERT_KNOWN(WrBeatValidKnown_A, wr_beat_valid_o)
  `DGN_ASSERT(QueueNoOverflow_A, push_valid_i |-> queued < PTR_W'(TAGS))
  `DGN_ASSERT(IssueBehindPush_A, PTR_W'(issue_ptr_q - retire_ptr_q) <= queued)
  `DGN_ASSERT(ReplayBehindPush_A, replay_q |-> PTR_W'(replay_end_q - issue_ptr_q) <= queued)
  `DGN_ASSERT(NoIssueWhenHalted_A, issue |-> !halted_i)
  `DGN_ASSERT(RspExpected_A, wr_rsp_valid_i |-> flight_valid)
  `DGN_ASSERT(FlightRoom_A, read_valid_q |-> flight_ready)
  `DGN_ASSERT(FlightBound_A, int'(flight_count) <= WINDOW)
  `DGN_ASSERT(TailInRing_A, tail_q <= cq_size_i || queued == '0)
  `DGN_ASSERT(BeatCarriesCqe_A, wr_beat_valid_o |-> wr_beat_o.last && $countones(wr_beat_o.strb)
                                == CQE_BYTES)
  `DGN_ASSERT(PpOnDecodeStage_A, read_valid_q && cqe.pp |-> cqe.stage != STAGE_BF && cqe.status inside {ST_OK, ST_CRC_MISMATCH, ST_UNCORRECTABLE})
  `DGN_COVER(RingFullStall_C, issue_ptr_q != push_ptr_q && ring_full && !halted_i)
  `DGN_COVER(PhaseWrap_C, rsp_ok && tail_q == cq_size_i)
  `DGN_COVER(WriteRetry_C, rewind)
  `DGN_COVER(ReplayPastHead_C, replay_q && issue_idx_next == cq_head_i && issue)
  `DGN_COVER(WindowFull_C, !flight_ready)

endmodule
