// Tag state of the jobs in flight and the abort match.

`include "dgn_assert.svh"

module dgn_job_table
  import dgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic en_rise_i,

    // Allocation
    output logic              free_valid_o,
    output logic [ TAG_W-1:0] free_tag_o,
    input  logic [ CID_W-1:0] entry_cid_i,
    output logic              pending_hit_o,  // entry matches the latched abort
    input  logic              alloc_valid_i,
    input  logic [SLOT_W-1:0] alloc_slot_i,
    input  logic              alloc_use_i,    // takes a slot use count
    input  logic              alloc_done_i,   // completes at once
    input  logic              alloc_more_i,   // a bit-flipping failure escalates

    // XOR job whose output pass begins, committed ahead of its response
    input logic             xor_commit_i,
    input logic [TAG_W-1:0] xor_commit_tag_i,

    // Unit response, committed unless it escalates
    input  logic             commit_valid_i,
    input  logic [TAG_W-1:0] commit_tag_i,
    output logic [CID_W-1:0] commit_cid_o,
    output logic             commit_aborted_o,
    output logic             commit_more_o,

    // Tags handed to a unit this cycle
    input logic [TAGS-1:0] dispatched_i,

    // Abort mark of the estimate at the fast-path head
    input  logic [TAG_W-1:0] lookup_tag_i,
    output logic             lookup_aborted_o,

    // Retirement after the completion write
    input  logic              retire_valid_i,
    input  logic [ TAG_W-1:0] retire_tag_i,
    output logic              retire_use_o,
    output logic [SLOT_W-1:0] retire_slot_o,

    // Abort
    input  logic                  abort_valid_i,
    input  logic [     CID_W-1:0] abort_cid_i,
    input  logic [RING_IDX_W-1:0] sq_head_i,
    input  logic [RING_IDX_W-1:0] sq_tail_i,
    output logic                  abort_tag_valid_o,
    output logic [     TAG_W-1:0] abort_tag_o,
    output logic                  abort_event_o,
    output logic                  abort_pending_o,
    output logic                  abort_found_o,
    output logic                  abort_not_found_o,
    output logic                  abort_late_o,
    output logic [     CID_W-1:0] abort_cid_o,

    output logic [TAG_W:0] busy_count_o
);

  // Lowest set bit of a tag mask
  function automatic logic [TAG_W-1:0] lowest_tag(input logic [TAGS-1:0] mask);
    logic [TAG_W-1:0] index;
    index = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (mask[t]) begin
        index = TAG_W'(t);
      end
    end
    return index;
  endfunction

  // PER-TAG STATE
  logic [      TAGS-1:0]             busy_d;
  logic [      TAGS-1:0]             busy_q;
  logic [      TAGS-1:0]             committed_d;
  logic [      TAGS-1:0]             committed_q;  // result fixed, abort is late
  logic [      TAGS-1:0]             aborted_d;
  logic [      TAGS-1:0]             aborted_q;
  logic [      TAGS-1:0]             holds_use_d;
  logic [      TAGS-1:0]             holds_use_q;
  logic [      TAGS-1:0]             more_q;  // LAST above bit flipping
  logic [      TAGS-1:0]             broadcast_d;
  logic [      TAGS-1:0]             broadcast_q;  // aborted, not yet announced
  logic [      TAGS-1:0][ CID_W-1:0] cid_q;
  logic [      TAGS-1:0][SLOT_W-1:0] slot_q;
  logic [       TAG_W:0]             busy_count_d;
  logic [       TAG_W:0]             busy_count_q;

  // FREE TAG
  logic                              free_valid_d;
  logic                              free_valid_q;
  logic [     TAG_W-1:0]             free_tag_d;
  logic [     TAG_W-1:0]             free_tag_q;  // lowest tag that is not busy
  logic [      TAGS-1:0]             kept_busy;
  logic [      TAGS-1:0]             taken_busy;

  logic [      TAGS-1:0]             alloc_mask;
  logic [      TAGS-1:0]             commit_mask;
  logic [      TAGS-1:0]             xor_mask;
  logic [      TAGS-1:0]             fixed_mask;  // committed this cycle
  logic [      TAGS-1:0]             retire_mask;
  logic [      TAGS-1:0]             announce_mask;

  // ABORT STATE
  logic                              pending_d;
  logic                              pending_q;
  logic                              found_d;
  logic                              found_q;
  logic                              not_found_d;
  logic                              not_found_q;
  logic                              late_d;
  logic                              late_q;
  logic                              event_d;
  logic                              event_q;
  logic [     CID_W-1:0]             abort_cid_d;
  logic [     CID_W-1:0]             abort_cid_q;
  logic [RING_IDX_W-1:0]             pending_tail_d;
  logic [RING_IDX_W-1:0]             pending_tail_q;
  logic                              announce_valid_d;
  logic                              announce_valid_q;
  logic [     TAG_W-1:0]             announce_tag_d;
  logic [     TAG_W-1:0]             announce_tag_q;

  logic [      TAGS-1:0]             cid_hit;
  logic [      TAGS-1:0]             open_hit;
  logic [      TAGS-1:0]             late_hit;
  logic                              pending_fire;

  // ALLOCATION
  assign free_valid_o     = free_valid_q;
  assign free_tag_o       = free_tag_q;
  assign pending_hit_o    = pending_q && entry_cid_i == abort_cid_q;
  assign pending_fire     = alloc_valid_i && pending_hit_o;

  assign alloc_mask       = alloc_valid_i ? TAGS'(1) << free_tag_o : '0;
  assign commit_mask      = commit_valid_i ? TAGS'(1) << commit_tag_i : '0;
  assign xor_mask         = xor_commit_i ? TAGS'(1) << xor_commit_tag_i : '0;
  assign fixed_mask       = commit_mask | xor_mask;
  assign retire_mask      = retire_valid_i ? TAGS'(1) << retire_tag_i : '0;

  assign commit_cid_o     = cid_q[commit_tag_i];
  assign commit_aborted_o = aborted_q[commit_tag_i];
  assign commit_more_o    = more_q[commit_tag_i];
  assign retire_use_o     = holds_use_q[retire_tag_i];
  assign retire_slot_o    = slot_q[retire_tag_i];
  assign lookup_aborted_o = aborted_q[lookup_tag_i];

  // ABORT MATCH
  // A response accepted or an XOR output pass begun in the abort cycle is committed first, so
  // that abort is late.
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      cid_hit[t] = busy_q[t] && cid_q[t] == abort_cid_i;
    end
  end

  assign open_hit = cid_hit & ~committed_q & ~fixed_mask;
  assign late_hit = cid_hit & ~open_hit;

  always_comb begin
    pending_d      = pending_q;
    found_d        = found_q;
    not_found_d    = not_found_q;
    late_d         = late_q;
    abort_cid_d    = abort_cid_q;
    pending_tail_d = pending_tail_q;
    event_d        = 1'b0;
    if (abort_valid_i) begin
      abort_cid_d    = abort_cid_i;
      pending_tail_d = sq_tail_i;
      pending_d      = 1'b0;
      found_d        = 1'b0;
      not_found_d    = 1'b0;
      late_d         = 1'b0;
      if (|open_hit) begin
        found_d = 1'b1;
        event_d = 1'b1;
      end else if (|late_hit) begin
        late_d  = 1'b1;
        event_d = 1'b1;
      end else begin
        pending_d = 1'b1;
      end
    end else if (pending_q) begin
      if (pending_fire) begin
        pending_d = 1'b0;
        found_d   = 1'b1;
        event_d   = 1'b1;
      end else if (sq_head_i == pending_tail_q || en_rise_i) begin
        pending_d   = 1'b0;
        not_found_d = 1'b1;
        event_d     = 1'b1;
      end
    end
  end

  // ABORT BROADCAST
  // One aborted tag is announced a cycle. A tag aborted while still queued is announced
  // again when it is handed to its unit.
  assign announce_valid_d = |broadcast_q;
  assign announce_tag_d   = lowest_tag(broadcast_q);
  assign announce_mask    = announce_valid_d ? TAGS'(1) << announce_tag_d : '0;

  // TAG STATE UPDATE
  always_comb begin
    busy_d      = (busy_q | alloc_mask) & ~retire_mask;
    committed_d = (committed_q | fixed_mask) & ~retire_mask;
    aborted_d   = aborted_q & ~retire_mask;
    holds_use_d = holds_use_q & ~retire_mask;
    broadcast_d = broadcast_q & ~announce_mask;
    if (abort_valid_i) begin
      aborted_d   = aborted_d | open_hit;
      broadcast_d = broadcast_d | open_hit;
    end
    broadcast_d = broadcast_d | (dispatched_i & aborted_q & ~committed_q);
    if (alloc_valid_i) begin
      committed_d = (committed_d & ~alloc_mask) | (alloc_done_i ? alloc_mask : '0);
      aborted_d   = aborted_d & ~alloc_mask;
      holds_use_d = (holds_use_d & ~alloc_mask) | (alloc_use_i ? alloc_mask : '0);
    end
    broadcast_d = broadcast_d & ~committed_d;
  end

  // NEXT FREE TAG
  // The free tag is registered, as a 64-bit search after the allocation is too slow for the
  // dispatch queues. Both outcomes of this cycle's allocation are searched, and the late
  // allocation only selects.
  assign kept_busy = busy_q & ~retire_mask;
  assign taken_busy = kept_busy | (TAGS'(1) << free_tag_q);
  assign free_valid_d = alloc_valid_i ? ~&taken_busy : ~&kept_busy;
  assign free_tag_d = alloc_valid_i ? lowest_tag(~taken_busy) : lowest_tag(~kept_busy);

  assign busy_count_d = busy_count_q + (TAG_W + 1)'(alloc_valid_i) - (TAG_W + 1)'(retire_valid_i);

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q           <= '0;
      committed_q      <= '0;
      aborted_q        <= '0;
      holds_use_q      <= '0;
      broadcast_q      <= '0;
      busy_count_q     <= '0;
      free_valid_q     <= 1'b1;
      free_tag_q       <= '0;
      pending_q        <= 1'b0;
      found_q          <= 1'b0;
      not_found_q      <= 1'b0;
      late_q           <= 1'b0;
      event_q          <= 1'b0;
      abort_cid_q      <= '0;
      pending_tail_q   <= '0;
      announce_valid_q <= 1'b0;
      announce_tag_q   <= '0;
    end else begin
      busy_q           <= busy_d;
      committed_q      <= committed_d;
      aborted_q        <= aborted_d;
      holds_use_q      <= holds_use_d;
      broadcast_q      <= broadcast_d;
      busy_count_q     <= busy_count_d;
      free_valid_q     <= free_valid_d;
      free_tag_q       <= free_tag_d;
      pending_q        <= pending_d;
      found_q          <= found_d;
      not_found_q      <= not_found_d;
      late_q           <= late_d;
      event_q          <= event_d;
      abort_cid_q      <= abort_cid_d;
      pending_tail_q   <= pending_tail_d;
      announce_valid_q <= announce_valid_d;
      announce_tag_q   <= announce_tag_d;
    end
  end

  // Identifiers are only read while the tag is busy
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      cid_q[free_tag_o]  <= entry_cid_i;
      slot_q[free_tag_o] <= alloc_slot_i;
      more_q[free_tag_o] <= alloc_more_i;
    end
  end

  // OUTPUTS
  assign abort_tag_valid_o = announce_valid_q;
  assign abort_tag_o       = announce_tag_q;
  assign abort_event_o     = event_q;
  assign abort_pending_o   = pending_q;
  assign abort_found_o     = found_q;
  assign abort_not_found_o = not_found_q;
  assign abort_late_o      = late_q;
  assign abort_cid_o       = abort_cid_q;
  assign busy_count_o      = busy_count_q;

`ifndef SYNTHESIS
  // XOR jobs committed ahead of their response, for the checks only
  logic [TAGS-1:0] xor_done_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xor_done_q <= '0;
    end else begin
      xor_done_q <= (xor_done_q | xor_mask) & ~commit_mask & ~retire_mask;
    end
  end
`endif

  // ASSERTIONS
  `DGN_ASSERT(AllocFreeTag_A, alloc_valid_i |-> free_valid_o && !busy_q[free_tag_o])
  `DGN_ASSERT(AllocNotInAbort_A, alloc_valid_i |-> !abort_valid_i)
  // The response of an XOR job follows its early commit
  `DGN_ASSERT(
      CommitOnce_A,
      commit_valid_i |-> busy_q[commit_tag_i] && (!committed_q[commit_tag_i] || xor_done_q[commit_tag_i]))
  `DGN_ASSERT(XorCommitOpen_A,
              xor_commit_i |-> busy_q[xor_commit_tag_i] && !committed_q[xor_commit_tag_i])
  `DGN_ASSERT_NEVER(XorCommitWithCommit_A,
                    xor_commit_i && commit_valid_i && xor_commit_tag_i == commit_tag_i)
  `DGN_ASSERT(RetireCommitted_A,
              retire_valid_i |-> busy_q[retire_tag_i] && committed_q[retire_tag_i])
  `DGN_ASSERT(RetireNotAllocated_A,
              !(alloc_valid_i && retire_valid_i && free_tag_o == retire_tag_i))
  `DGN_ASSERT(DispatchOpen_A, (dispatched_i & ~(busy_q & ~committed_q)) == '0)
  `DGN_ASSERT(AbortedOpen_A, (aborted_q & ~busy_q) == '0)
  `DGN_ASSERT(UseOnlyBusy_A, (holds_use_q & ~busy_q) == '0)
  `DGN_ASSERT(FreeValidMatches_A, free_valid_q == ~&busy_q)
  `DGN_ASSERT(FreeTagMatches_A, free_valid_q |-> free_tag_q == lowest_tag(~busy_q))
  `DGN_ASSERT(CountMatches_A, int'(busy_count_q) == $countones(busy_q))
  `DGN_ASSERT(AbortWhilePending_A, abort_valid_i |-> !pending_q)
  `DGN_ASSERT(OneAbortResult_A, $onehot0({pending_q, found_q, not_found_q, late_q}))
  `DGN_ASSERT_KNOWN(AnnounceKnown_A, abort_tag_valid_o)
  `DGN_COVER(AbortFound_C, abort_valid_i && |open_hit)
  `DGN_COVER(AbortLate_C, abort_valid_i && !(|open_hit) && |late_hit)
  `DGN_COVER(AbortSameCycleCommit_C, abort_valid_i && |(cid_hit & commit_mask))
  `DGN_COVER(AbortSameCycleXorCommit_C, abort_valid_i && |(cid_hit & xor_mask))
  `DGN_COVER(AbortAfterXorCommit_C, abort_valid_i && |(cid_hit & xor_done_q))
  `DGN_COVER(AbortPendingHit_C, pending_fire)
  `DGN_COVER(AbortNotFound_C, pending_q && !pending_fire && sq_head_i == pending_tail_q)
  `DGN_COVER(AbortMany_C, abort_valid_i && !$onehot0(open_hit))
  `DGN_COVER(AllTagsBusy_C, &busy_q)

endmodule
