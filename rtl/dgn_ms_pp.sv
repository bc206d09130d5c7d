// Post-processor of the min-sum pass pipeline: suspect list of a list pass and the erase mask.

`include "dgn_assert.svh"

module dgn_ms_pp
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // List capture
    input  logic                 list_i,      // list pass running, the list clears as it begins
    input  logic                 row_end_i,   // last op of a check row in the write stage
    input  logic [    ROW_W-1:0] row_i,
    input  logic [        Z-1:0] checks_i,    // the row's checks, held until its next row starts
    output logic                 busy_o,

    // Erase
    input  logic                 op_valid_i,
    input  logic [  SHIFT_W-1:0] op_shift_i,
    input  logic                 erase_i,     // erase op in the write stage
    input  logic [    ROW_W-1:0] erase_row_i,
    input  logic [    COL_W-1:0] erase_col_i,
    input  logic [    COL_W-1:0] partial_col_i,
    input  logic [MQ_TAIL_W-1:0] partial_tail_i,  // quadwords of the partial column, 0 when whole
    output logic [        Z-1:0] erase_mask_o
);

  localparam int unsigned WriteStage = 4;
  localparam int unsigned LaneW = $clog2(Z);
  localparam int unsigned CountW = $clog2(PP_LIST + 1);
  localparam int unsigned Part = 16;  // lanes of one part of the lowest-set search
  localparam int unsigned Parts = Z / Part;
  localparam int unsigned PartW = $clog2(Part);
  localparam int unsigned QwordLanes = 64;
  localparam int unsigned Quads = Z / QwordLanes;

  // LIST
  logic [PP_LIST-1:0][ROW_W-1:0] entry_row_q;
  logic [PP_LIST-1:0][LaneW-1:0] entry_bit_q;
  logic [CountW-1:0] count_q;
  logic list_q;
  logic list_begin;

  assign list_begin = list_i && !list_q;

  // EXTRACTION
  // One check a cycle, the lowest one above the last taken.
  logic busy_q;
  logic taken_q;  // a check of this row is in the list
  logic [ROW_W-1:0] take_row_q;
  logic [LaneW-1:0] last_q;
  logic [Z-1:0] candidate;
  logic [Parts-1:0] part_any;
  logic [PartW-1:0] part_pick;
  logic [Part-1:0] part_bits;
  logic [PartW-1:0] lane_pick;
  logic found;
  logic take;

  always_comb begin
    for (int j = 0; j < Z; j++) begin
      candidate[j] = checks_i[j] && (!taken_q || (LaneW'(j) > last_q));
    end
    for (int p = 0; p < Parts; p++) begin
      part_any[p] = |candidate[p*Part+:Part];
    end
    part_pick = '0;
    for (int p = Parts - 1; p >= 0; p--) begin
      if (part_any[p]) begin
        part_pick = PartW'(p);
      end
    end
    part_bits = candidate[part_pick*Part+:Part];
    lane_pick = '0;
    for (int b = Part - 1; b >= 0; b--) begin
      if (part_bits[b]) begin
        lane_pick = PartW'(b);
      end
    end
  end

  assign found = |part_any;
  assign take  = busy_q && found && (count_q != CountW'(PP_LIST));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q     <= 1'b0;
      busy_q     <= 1'b0;
      taken_q    <= 1'b0;
      take_row_q <= '0;
      last_q     <= '0;
      count_q    <= '0;
    end else begin
      list_q <= list_i;
      if (list_i && row_end_i) begin
        busy_q     <= |checks_i;
        taken_q    <= 1'b0;
        take_row_q <= row_i;
      end else if (busy_q) begin
        busy_q  <= take;
        taken_q <= 1'b1;
        last_q  <= {part_pick, lane_pick};
      end
      if (list_begin) begin
        count_q <= '0;
      end else if (take) begin
        count_q <= count_q + CountW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < PP_LIST; e++) begin
      if (take && (count_q == CountW'(e))) begin
        entry_row_q[e] <= take_row_q;
        entry_bit_q[e] <= {part_pick, lane_pick};
      end
    end
  end

  assign busy_o = busy_q;

  // ERASE MASK
  // Lane j of the column holds check bit j - s of the row, so entry (r, i) clears lane i + s.
  // The shift rides along the pass pipeline, and the mask is built in the write stage from
  // the list, the row and the column, so no 256-bit mask is staged.
  logic [WriteStage:1][SHIFT_W-1:0] shift_q;
  logic [PP_LIST-1:0] entry_hit;
  logic [PP_LIST-1:0][LaneW-1:0] entry_lane;
  logic [Z-1:0] listed;
  logic [Z-1:0] kept;
  logic partial;
  logic [Quads-1:0] quad_kept;  // quadwords at and past the tail

  always_ff @(posedge clk_i) begin
    if (op_valid_i) begin
      shift_q[1] <= op_shift_i;
    end
    for (int k = 2; k <= WriteStage; k++) begin
      shift_q[k] <= shift_q[k-1];
    end
  end

  always_comb begin
    for (int e = 0; e < PP_LIST; e++) begin
      entry_hit[e]  = (CountW'(e) < count_q) && (entry_row_q[e] == erase_row_i);
      entry_lane[e] = entry_bit_q[e] + LaneW'(shift_q[WriteStage]);
    end
  end

  // Shortened lanes of the partial column keep their +63.
  assign partial = (erase_col_i == partial_col_i) && (partial_tail_i != '0);
  assign quad_kept = partial ? ~((Quads'(1) << partial_tail_i) - Quads'(1)) : '0;

  for (genvar j = 0; j < Z; j++) begin : g_lane
    logic [PP_LIST-1:0] lane_hit;

    for (genvar e = 0; e < PP_LIST; e++) begin : g_entry
      assign lane_hit[e] = entry_hit[e] && (entry_lane[e] == LaneW'(j));
    end

    assign listed[j] = |lane_hit;
    assign kept[j]   = quad_kept[j/QwordLanes];
  end

  assign erase_mask_o = erase_i ? (listed & ~kept) : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checks the list pass found, against the entries taken
  int unsigned found_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q <= 0;
    end else if (list_begin) begin
      found_q <= 0;
    end else if (list_i && row_end_i) begin
      found_q <= found_q + $countones(checks_i);
    end
  end

  logic unique_entries;

  always_comb begin
    unique_entries = 1'b1;
    for (int e = 0; e < PP_LIST; e++) begin
      for (int f = e + 1; f < PP_LIST; f++) begin
        if ((CountW'(f) < count_q) && (entry_row_q[e] == entry_row_q[f])
            && (entry_bit_q[e] == entry_bit_q[f])) begin
          unique_entries = 1'b0;
        end
      end
    end
  end
`endif

  `DGN_ASSERT_KNOWN(BusyKnown_A, busy_o)
  `DGN_ASSERT(EntriesUnique_A, unique_entries)
  `DGN_ASSERT_NEVER(ListOverflow_A, busy_q && found && (count_q == CountW'(PP_LIST)))
  `DGN_ASSERT_NEVER(RowEndWhileBusy_A, row_end_i && busy_q)
  `DGN_ASSERT(ListComplete_A, (list_q && !list_i) |-> (!busy_q && (32'(count_q) == found_q)))
  `DGN_ASSERT_NEVER(EraseInList_A, erase_i && list_i)

  `DGN_COVER(RowOfSeveralChecks_C, take && taken_q)
  `DGN_COVER(ListFull_C, list_q && !list_i && (count_q == CountW'(PP_LIST)))
  `DGN_COVER(ShortenedLaneKept_C, erase_i && |(listed & kept))

endmodule
