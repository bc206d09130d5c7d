// Request order, list beats and beat routing of the sources of an XOR job.

`include "dgn_assert.svh"

module dgn_ms_sources
  import dgn_pkg::*;
#(
    localparam int unsigned ListIdxW = $clog2(LIST_BEAT_ENTRIES),
    localparam int unsigned ByteIdxW = $clog2(COL_BYTES),
    localparam int unsigned BeatAddrW = AXI_ADDR_W - ByteIdxW,
    localparam int unsigned OpenW = 2
) (
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Job
    input logic                    accept_i,
    input logic                    list_first_i,    // the command's first request is list beat 0
    input logic                    xor_job_i,
    input logic [ SRC_COUNT_W-1:0] nsrc_i,
    input logic [XFER_BEATS_W-1:0] source_beats_i,
    input logic                    reads_stopped_i,

    // Request register
    input  logic                    req_free_i,      // the register is free for the next transfer
    input  logic [ SRC_COUNT_W-1:0] src_req_i,       // sources requested so far
    input  logic [   BeatAddrW-1:0] list_ptr_i,      // next list beat
    input  logic [   BeatAddrW-1:0] req_addr_i,      // last transfer requested
    input  logic [XFER_BEATS_W-1:0] req_beats_i,
    input  logic                    req_fire_i,
    output logic                    issue_list_o,
    output logic                    issue_source_o,
    output logic                    list_step_o,     // the list pointer moves on a beat
    output logic [   BeatAddrW-1:0] list_next_o,

    // Read beats
    input  logic       [OpenW-1:0] open_i,        // read transfers open
    input  logic                   beat_valid_i,
    input  dgn_rbeat_t             beat_i,
    input  logic                   last_fire_i,
    output logic                   list_head_o,   // the next beat is a list beat's
    output logic                   list_ready_o,
    output logic                   list_take_o,
    output logic                   entries_bad_o
);

  localparam int unsigned ENTRY_W = 64;

  // REQUEST ORDER
  // List beat b holds the addresses of sources 4b+1 to 4b+4. It is requested just ahead of
  // source 4b, so it returns behind source 4b-1 and the next source never waits a read
  // latency for its address. Its entries overwrite the previous beat's only once source 4b
  // has taken the last of them.
  logic list_sent_q;  // the list beat of the next group of four is requested
  logic list_full_q;  // the held entries are the current list beat's
  logic list_due;
  logic group_start;

  assign group_start = src_req_i[ListIdxW-1:0] == '0;
  assign list_due = !list_sent_q && group_start && (src_req_i + SRC_COUNT_W'(1) < nsrc_i);
  assign issue_list_o = req_free_i && xor_job_i && list_due;
  assign issue_source_o = req_free_i && xor_job_i && !list_due
      && ((src_req_i == '0) || list_full_q);

  // The list pointer shares the image 0 register, which holds the first list beat's address
  // plus one beat from the request of source 0 on.
  assign list_step_o = issue_list_o || (issue_source_o && (src_req_i == '0));
  assign list_next_o = (issue_list_o ? list_ptr_i : req_addr_i) + BeatAddrW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_sent_q <= 1'b0;
      list_full_q <= 1'b0;
    end else begin
      if (accept_i) begin
        list_sent_q <= list_first_i;
      end else if (issue_list_o) begin
        list_sent_q <= 1'b1;
      end else if (issue_source_o) begin
        list_sent_q <= 1'b0;
      end
      if (accept_i) begin
        list_full_q <= 1'b0;
      end else if (list_take_o) begin
        list_full_q <= 1'b1;
      end else if (issue_source_o && group_start && (src_req_i != '0)) begin
        list_full_q <= 1'b0;
      end
    end
  end

  // BEAT ROUTING
  // Only one list beat is open at a time, so its place among the open transfers is enough
  // to route the beats. A list beat is the only one-beat transfer of an XOR job.
  logic             list_open_q;
  logic [OpenW-1:0] list_ahead_q;  // open transfers ahead of the list beat
  logic             list_fire;

  assign list_fire = req_fire_i && xor_job_i && (req_beats_i == XFER_BEATS_W'(1));
  assign list_head_o = list_open_q && (list_ahead_q == '0);
  assign list_ready_o = !list_full_q || reads_stopped_i;
  assign list_take_o = list_head_o && beat_valid_i && list_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_open_q  <= 1'b0;
      list_ahead_q <= '0;
    end else begin
      if (list_fire) begin
        list_open_q  <= 1'b1;
        list_ahead_q <= open_i - OpenW'(last_fire_i);
      end else if (last_fire_i) begin
        if (list_head_o) begin
          list_open_q <= 1'b0;
        end else if (list_open_q) begin
          list_ahead_q <= list_ahead_q - OpenW'(1);
        end
      end
    end
  end

  // ENTRY CHECKS
  // The arriving beat is the one ahead of source src_req_i, so src_req_i / 4 is its number.
  // Entries of a failed beat, and beats that come after the reads stopped, are not checked.
  logic [LIST_BEAT_ENTRIES-1:0][ENTRY_W-1:0] entry;

  assign entry = beat_i.data;

  always_comb begin
    entries_bad_o = 1'b0;
    for (int e = 0; e < LIST_BEAT_ENTRIES; e++) begin
      logic [SRC_COUNT_W-1:0] index;
      logic                   misplaced;
      logic                   past_end;
      index = {src_req_i[SRC_COUNT_W-1:ListIdxW], ListIdxW'(e)};
      misplaced = (entry[e][ByteIdxW-1:0] != '0) || (entry[e][ENTRY_W-1:AXI_ADDR_W] != '0);
      // The buffer ends above 2^40 only when it starts in the last 256 beats.
      past_end = (&entry[e][AXI_ADDR_W-1:ByteIdxW+XFER_BEATS_W])
          && (({1'b0, entry[e][ByteIdxW+:XFER_BEATS_W]} + {1'b0, source_beats_i})
              > (XFER_BEATS_W + 1)'(2 ** XFER_BEATS_W));
      if ((index + SRC_COUNT_W'(2) <= nsrc_i) && (misplaced || past_end)) begin
        entries_bad_o = 1'b1;
      end
    end
    if (!list_take_o || beat_i.err || reads_stopped_i) begin
      entries_bad_o = 1'b0;
    end
  end

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(ListHeadKnown_A, list_head_o)
  `DGN_ASSERT(ListInOpenReads_A, list_open_q |-> (list_ahead_q < open_i))
  `DGN_ASSERT_NEVER(TwoListBeatsOpen_A, list_fire && list_open_q)
  `DGN_ASSERT(ListBeatSingle_A, list_take_o |-> beat_i.last)
  `DGN_ASSERT(SourceAddressHeld_A, (issue_source_o && (src_req_i != '0)) |-> list_full_q)
  `DGN_ASSERT_NEVER(IssueBothKinds_A, issue_list_o && issue_source_o)

  `DGN_COVER(SourceFromLaterListBeat_C,
             issue_source_o && (src_req_i > SRC_COUNT_W'(LIST_BEAT_ENTRIES)))
  `DGN_COVER(ListBeatBehindSource_C, list_fire && (open_i != '0))
  `DGN_COVER(XorListReadError_C, list_take_o && beat_i.err)
  `DGN_COVER(XorBadListEntry_C, entries_bad_o)

endmodule
