// Checks that the job table lends each tag to one job at a time and offers every free tag.
`include "dgn_assert.svh"

module dgn_job_table_formal
  import dgn_pkg::*;
#(
    parameter bit CHECK_OWN   = 1'b1,  // ownership properties
    parameter bit CHECK_COUNT = 1'b1,  // busy count
    parameter bit CHECK_CID   = 1'b1   // identifier property
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  en_rise_i,
    input logic [     CID_W-1:0] entry_cid_i,
    input logic                  alloc_valid_i,
    input logic [           1:0] alloc_slot_i,
    input logic                  alloc_use_i,
    input logic                  alloc_done_i,
    input logic                  alloc_more_i,
    input logic                  commit_valid_i,
    input logic [     TAG_W-1:0] commit_tag_i,
    input logic                  xor_commit_i = 1'b0,  // free in the proof
    input logic [     TAG_W-1:0] xor_commit_tag_i = '0,
    input logic [      TAGS-1:0] dispatched_i,
    input logic                  retire_valid_i,
    input logic [     TAG_W-1:0] retire_tag_i,
    input logic                  abort_valid_i,
    input logic [     CID_W-1:0] abort_cid_i,
    input logic [RING_IDX_W-1:0] sq_head_i,
    input logic [RING_IDX_W-1:0] sq_tail_i,
    input logic [     TAG_W-1:0] watch_tag_i      // tag whose job identifier is followed
);

  logic             free_valid;
  logic [TAG_W-1:0] free_tag;
  logic [CID_W-1:0] commit_cid;
  logic [  TAG_W:0] busy_count;

  dgn_job_table u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .en_rise_i        (en_rise_i),
      .free_valid_o     (free_valid),
      .free_tag_o       (free_tag),
      .entry_cid_i      (entry_cid_i),
      .pending_hit_o    (),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_slot_i     (alloc_slot_i),
      .alloc_use_i      (alloc_use_i),
      .alloc_done_i     (alloc_done_i),
      .alloc_more_i     (alloc_more_i),
      .xor_commit_i     (xor_commit_i),
      .xor_commit_tag_i (xor_commit_tag_i),
      .commit_valid_i   (commit_valid_i),
      .commit_tag_i     (commit_tag_i),
      .commit_cid_o     (commit_cid),
      .commit_aborted_o (),
      .commit_more_o    (),
      .dispatched_i     (dispatched_i),
      .lookup_tag_i     (watch_tag_i),
      .lookup_aborted_o (),
      .retire_valid_i   (retire_valid_i),
      .retire_tag_i     (retire_tag_i),
      .retire_use_o     (),
      .retire_slot_o    (),
      .abort_valid_i    (abort_valid_i),
      .abort_cid_i      (abort_cid_i),
      .sq_head_i        (sq_head_i),
      .sq_tail_i        (sq_tail_i),
      .abort_tag_valid_o(),
      .abort_tag_o      (),
      .abort_event_o    (),
      .abort_pending_o  (),
      .abort_found_o    (),
      .abort_not_found_o(),
      .abort_late_o     (),
      .abort_cid_o      (),
      .busy_count_o     (busy_count)
  );

  // REFERENCE OWNERSHIP
  // The abort and dispatch inputs stay free: they do not touch the tag ownership.
  logic [ TAGS-1:0] held_q;  // lent to a job, not yet retired
  logic [ TAGS-1:0] done_q;  // job result committed
  logic [ TAGS-1:0] early_q;  // XOR result committed, its response still due
  logic [ TAGS-1:0] alloc_mask;
  logic [ TAGS-1:0] commit_mask;
  logic [ TAGS-1:0] xor_mask;
  logic [ TAGS-1:0] retire_mask;
  logic [  TAG_W:0] held_count;
  logic [TAG_W-1:0] lowest_free;
  logic             watch_held_q;
  logic [CID_W-1:0] watch_cid_q;

  assign alloc_mask  = alloc_valid_i ? TAGS'(1) << free_tag : '0;
  assign commit_mask = commit_valid_i ? TAGS'(1) << commit_tag_i : '0;
  assign xor_mask    = xor_commit_i ? TAGS'(1) << xor_commit_tag_i : '0;
  assign retire_mask = retire_valid_i ? TAGS'(1) << retire_tag_i : '0;

  always_comb begin
    held_count  = '0;
    lowest_free = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      held_count = held_count + (TAG_W + 1)'(held_q[t]);
      if (!held_q[t]) begin
        lowest_free = TAG_W'(t);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      done_q       <= '0;
      early_q      <= '0;
      watch_held_q <= 1'b0;
      watch_cid_q  <= '0;
    end else begin
      held_q <= (held_q | alloc_mask) & ~retire_mask;
      early_q <= (early_q | xor_mask) & ~commit_mask & ~retire_mask;
      done_q <= ((done_q | commit_mask | xor_mask) & ~retire_mask & ~alloc_mask)
                | (alloc_done_i ? alloc_mask : '0);
      if (alloc_valid_i && free_tag == watch_tag_i) begin
        watch_held_q <= 1'b1;
        watch_cid_q  <= entry_cid_i;
      end else if (retire_valid_i && retire_tag_i == watch_tag_i) begin
        watch_held_q <= 1'b0;
      end
    end
  end

  // PROPERTIES
  // The offered tag is never one a job still holds
  logic prop_exclusive;
  // A tag is offered whenever one is free, so a freed tag is allocatable again
  logic prop_offered;
  // The offered tag is the lowest free one
  logic prop_lowest;
  // The busy count is the number of held tags
  logic prop_count;
  // A commit reads back the identifier of the job that holds the tag
  logic prop_cid;

  assign prop_exclusive = !free_valid || !held_q[free_tag];
  assign prop_offered = (free_valid == !(&held_q));
  assign prop_lowest = !free_valid || (free_tag == lowest_free);
  assign prop_count = (busy_count == held_count);
  assign prop_cid = !(commit_valid_i && commit_tag_i == watch_tag_i && watch_held_q) ||
      (commit_cid == watch_cid_q);

`ifdef FORMAL
  // Reset in the first cycle, one followed tag
  logic             f_started_q = 1'b0;
  logic [TAG_W-1:0] f_watch_q;
  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
    f_watch_q   <= watch_tag_i;
  end

  // Inputs as the job engine drives them
  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_tag_i == f_watch_q);
    end
    if (alloc_valid_i) begin
      assume (free_valid);
    end
    if (commit_valid_i) begin
      assume (held_q[commit_tag_i] && (!done_q[commit_tag_i] || early_q[commit_tag_i]));
    end
    if (xor_commit_i) begin
      assume (held_q[xor_commit_tag_i] && !done_q[xor_commit_tag_i] &&
              !(commit_valid_i && commit_tag_i == xor_commit_tag_i));
    end
    if (retire_valid_i) begin
      assume (held_q[retire_tag_i] && done_q[retire_tag_i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Induction helpers: the table's own state matches the reference
      busy_h : assert (u_dut.busy_q == held_q);
      committed_h : assert (u_dut.committed_q == done_q);
      if (CHECK_OWN) begin
        exclusive_f : assert (prop_exclusive);
        offered_f : assert (prop_offered);
        lowest_f : assert (prop_lowest);
      end
      if (CHECK_COUNT) begin
        count_f : assert (prop_count);
      end
      if (CHECK_CID) begin
        // The offered tag is free, so an allocation keeps the followed identifier
        exclusive_h : assert (prop_exclusive);
        cid_f : assert (prop_cid);
        cid_h : assert (!watch_held_q || u_dut.cid_q[watch_tag_i] == watch_cid_q);
      end
    end
  end
`endif

  // CONCURRENT FORM
  `DGN_ASSERT(Exclusive_A, free_valid |-> !held_q[free_tag])
  `DGN_ASSERT(Offered_A, free_valid == !(&held_q))
  `DGN_ASSERT(Lowest_A, free_valid |-> free_tag == lowest_free)
  `DGN_ASSERT(Count_A, busy_count == held_count)
  `DGN_ASSERT(
      Cid_A,
      commit_valid_i && commit_tag_i == watch_tag_i && watch_held_q |-> commit_cid == watch_cid_q)
  `DGN_COVER(WatchedCommit_C, commit_valid_i && commit_tag_i == watch_tag_i && watch_held_q)

endmodule
