// Row view of the min-sum code, built from the code table by a counting sort.

`include "dgn_assert.svh"

module dgn_ms_view
  import dgn_pkg::*;
#(
    parameter  int unsigned BANK_DEPTH = KB + 2 * ROWS_PER_GROUP_MAX + 1,  // edges of one group
    localparam int unsigned BankAddrW  = $clog2(BANK_DEPTH),
    localparam int unsigned RowCountW  = POS_W + 1,
    localparam int unsigned GroupW     = $clog2(GROUPS)
) (
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Build, from inputs that hold their values from the cycle after start_i
    input  logic                             start_i,
    input  logic [SLOT_W-1:0]                slot_i,
    input  logic [  MB_W-1:0]                mb_i,
    input  logic [ COL_W-1:0]                n_info_i,
    output logic                             done_o,
    output logic [  EDGE_W:0]                edges_o,
    output logic [MB_MAX-1:0][RowCountW-1:0] row_count_o,

    // Edge read, data the cycle after rd_en_i
    input  logic                 rd_en_i,
    input  logic [   GroupW-1:0] rd_group_i,
    input  logic [BankAddrW-1:0] rd_addr_i,
    output logic [    COL_W-1:0] rd_col_o,
    output logic [  SHIFT_W-1:0] rd_shift_o,

    // Code table
    output logic                        ct_req_valid_o,
    output logic           [SLOT_W-1:0] ct_req_slot_o,
    output logic           [ COL_W-1:0] ct_req_col_o,
    input  logic                        ct_req_ready_i,
    input  dgn_col_circs_t              ct_rsp_circs_i
);

  // The view is kept in flops as four group banks of 141 x 16 bits (9,024 bits for the 561
  // edges). The place pass writes one edge into every group in the same cycle at unrelated
  // addresses, which a register file macro with one write port and no write mask cannot take.
  // Packing four edges into a 64-bit macro word would need a staging word per row (20 x 64
  // bits) and a write queue on top of the 128 x 64 macro and its flop tail, which is more
  // storage than the flops.
  localparam int unsigned EntryW = COL_W + SHIFT_W;
  localparam int unsigned RowsPerGroupW = $clog2(ROWS_PER_GROUP_MAX);
  localparam logic [COL_W-1:0] ColP0 = COL_W'(KB);
  localparam logic [RowsPerGroupW-1:0] LastStep = RowsPerGroupW'(ROWS_PER_GROUP_MAX - 1);

  typedef enum logic [2:0] {
    VIEW_IDLE,
    VIEW_COUNT,
    VIEW_PREFIX,
    VIEW_PLACE,
    VIEW_DONE
  } view_state_e;

  view_state_e state_d;
  view_state_e state_q;

  // COLUMN REQUESTS
  logic [COL_W-1:0] req_col_q;
  logic req_active_q;
  logic req_fire;
  logic req_last;
  logic req_start;

  assign ct_req_valid_o = req_active_q;
  assign ct_req_slot_o  = slot_i;
  assign ct_req_col_o   = req_col_q;
  assign req_fire       = req_active_q && ct_req_ready_i;
  assign req_last       = (req_col_q == ColP0 + COL_W'(mb_i) - COL_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_active_q <= 1'b0;
      req_col_q    <= '0;
    end else if (start_i) begin
      req_active_q <= 1'b0;
    end else if (req_start) begin
      req_active_q <= 1'b1;
      req_col_q    <= (n_info_i == '0) ? ColP0 : '0;
    end else if (req_fire) begin
      req_active_q <= !req_last;
      req_col_q    <= (req_col_q == n_info_i - COL_W'(1)) ? ColP0 : req_col_q + COL_W'(1);
    end
  end

  // RESPONSE STAGES
  // The table's data is registered once before the row compares and the bank write decode.
  logic rsp_valid_q;
  logic [COL_W-1:0] rsp_col_q;
  logic circ_valid_q;
  logic [COL_W-1:0] circ_col_q;
  dgn_col_circs_t circ_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      circ_valid_q <= 1'b0;
    end else begin
      rsp_valid_q  <= req_fire && !start_i;
      circ_valid_q <= rsp_valid_q && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      rsp_col_q <= req_col_q;
    end
    if (rsp_valid_q) begin
      circ_q     <= ct_rsp_circs_i;
      circ_col_q <= rsp_col_q;
    end
  end

  logic passes_idle;
  assign passes_idle = !req_active_q && !rsp_valid_q && !circ_valid_q;

  // ROW COUNTS AND PLACEMENT POINTERS
  // Row r = 4k + g is counted from entry g of a column only, so every row has one adder.
  logic [MB_MAX-1:0][RowCountW-1:0] count_q;
  logic [MB_MAX-1:0][BankAddrW-1:0] next_q;
  logic [GROUPS-1:0][BankAddrW-1:0] group_sum_q;
  logic [RowsPerGroupW-1:0] step_q;
  logic [EDGE_W:0] edges_q;
  logic [MB_MAX-1:0] row_hit;

  // Rows of one group by prefix step, selected by compare so no read passes row 19
  logic [GROUPS-1:0][RowCountW-1:0] step_count;
  logic [GROUPS-1:0][BankAddrW-1:0] place_addr;

  always_comb begin
    step_count = '0;
    place_addr = '0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int k = 0; k < ROWS_PER_GROUP_MAX; k++) begin
        step_count[g] |= count_q[GROUPS*k+g] & {RowCountW{step_q == RowsPerGroupW'(k)}};
        place_addr[g] |= next_q[GROUPS*k+g]
            & {BankAddrW{circ_q[g].row[ROW_W-1:GroupW] == (ROW_W - GroupW)'(k)}};
      end
    end
  end

  for (genvar r = 0; r < MB_MAX; r++) begin : g_row_hit
    assign row_hit[r] = circ_valid_q && circ_q[r%GROUPS].valid
                        && (circ_q[r%GROUPS].row == ROW_W'(r));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (start_i) begin
      count_q <= '0;
    end else if (state_q == VIEW_COUNT) begin
      for (int r = 0; r < MB_MAX; r++) begin
        if (row_hit[r]) begin
          count_q[r] <= count_q[r] + RowCountW'(1);
        end
      end
    end
  end

  // Prefix sums run one row of every group a cycle, then the place pass advances each row's
  // pointer from its start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q      <= '0;
      group_sum_q <= '0;
      step_q      <= '0;
    end else if (start_i) begin
      group_sum_q <= '0;
      step_q      <= '0;
    end else if (state_q == VIEW_PREFIX) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int k = 0; k < ROWS_PER_GROUP_MAX; k++) begin
          if (step_q == RowsPerGroupW'(k)) begin
            next_q[GROUPS*k+g] <= group_sum_q[g];
          end
        end
        group_sum_q[g] <= group_sum_q[g] + BankAddrW'(step_count[g]);
      end
      step_q <= step_q + RowsPerGroupW'(1);
    end else if (state_q == VIEW_PLACE) begin
      for (int r = 0; r < MB_MAX; r++) begin
        if (row_hit[r]) begin
          next_q[r] <= next_q[r] + BankAddrW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q <= '0;
    end else if (start_i) begin
      edges_q <= '0;
    end else if (state_q == VIEW_PLACE) begin
      edges_q <= (EDGE_W + 1)'(group_sum_q[0]) + (EDGE_W + 1)'(group_sum_q[1])
                 + (EDGE_W + 1)'(group_sum_q[2]) + (EDGE_W + 1)'(group_sum_q[3]);
    end
  end

  // STATE
  // The count pass starts its requests the cycle after start_i, once the held inputs are valid.
  logic start_q;

  always_comb begin
    state_d   = state_q;
    req_start = 1'b0;
    unique case (state_q)
      VIEW_IDLE: begin
      end
      VIEW_COUNT: begin
        if (start_q) begin
          req_start = 1'b1;
        end else if (passes_idle) begin
          state_d = VIEW_PREFIX;
        end
      end
      VIEW_PREFIX: begin
        if (step_q == LastStep) begin
          state_d   = VIEW_PLACE;
          req_start = 1'b1;
        end
      end
      VIEW_PLACE: begin
        if (passes_idle) begin
          state_d = VIEW_DONE;
        end
      end
      VIEW_DONE: begin
      end
      default: state_d = VIEW_IDLE;
    endcase
    if (start_i) begin
      state_d   = VIEW_COUNT;
      req_start = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= VIEW_IDLE;
      start_q <= 1'b0;
    end else begin
      state_q <= state_d;
      start_q <= start_i;
    end
  end

  assign done_o      = (state_q == VIEW_DONE);
  assign edges_o     = edges_q;
  assign row_count_o = count_q;

  // GROUP BANKS
  logic [GROUPS-1:0][EntryW-1:0] bank_rdata;
  logic [GroupW-1:0] rd_group_q;

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_group_q <= rd_group_i;
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_bank
    dgn_ram_1r1w #(
        .DEPTH  (BANK_DEPTH),
        .WIDTH  (EntryW),
        .TAIL_RF(1'b0)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   ((state_q == VIEW_PLACE) && circ_valid_q && circ_q[g].valid),
        .waddr_i(place_addr[g]),
        .wdata_i({circ_col_q, circ_q[g].shift}),
        .re_i   (rd_en_i && (rd_group_i == GroupW'(g))),
        .raddr_i(rd_addr_i),
        .rdata_o(bank_rdata[g])
    );
  end

  assign rd_col_o   = bank_rdata[rd_group_q][EntryW-1:SHIFT_W];
  assign rd_shift_o = bank_rdata[rd_group_q][SHIFT_W-1:0];

  // ASSERTIONS
  logic col_active;
  logic mb_supported;
  assign mb_supported = (mb_i[1:0] == '0) && (mb_i >= MB_W'(GROUPS)) && (mb_i <= MB_W'(MB_MAX));
  assign col_active = (ct_req_col_o < n_info_i)
      || (ct_req_col_o >= ColP0 && ct_req_col_o < ColP0 + COL_W'(mb_i));

  `DGN_ASSERT_HANDSHAKE(CtReqHeld_A, ct_req_valid_o, ct_req_ready_i, {ct_req_slot_o, ct_req_col_o})
  `DGN_ASSERT_KNOWN(CtReqValidKnown_A, ct_req_valid_o)
  `DGN_ASSERT(CtColActive_A, ct_req_valid_o |-> col_active)
  `DGN_ASSERT(CtRspKnown_A, rsp_valid_q |-> !$isunknown(ct_rsp_circs_i))
  `DGN_ASSERT(MbSupported_A, (state_q != VIEW_IDLE) |-> mb_supported)
  `DGN_ASSERT(EdgesFit_A, done_o |-> (edges_q <= (EDGE_W + 1)'(EDGES_MAX)))
  `DGN_ASSERT(ReadWhenDone_A, rd_en_i |-> done_o)
  `DGN_ASSERT(ReadInView_A, rd_en_i |-> (int'(rd_addr_i) < BANK_DEPTH))
  `DGN_ASSERT(StepInRange_A, (state_q == VIEW_PREFIX) |-> (int'(step_q) < ROWS_PER_GROUP_MAX))
  `DGN_COVER(TableStall_C, ct_req_valid_o && !ct_req_ready_i)

  for (genvar g = 0; g < GROUPS; g++) begin : g_group_assert
    `DGN_ASSERT(RowInGroup_A,
                (circ_valid_q && circ_q[g].valid) |-> (circ_q[g].row[GroupW-1:0] == GroupW'(g)))
    `DGN_ASSERT(RowBelowMb_A, (circ_valid_q && circ_q[g].valid) |-> (circ_q[g].row < ROW_W'(mb_i)))
  end

  // Every row of the code has its two parity edges, so the fetch never meets an empty row.
  for (genvar r = 0; r < MB_MAX; r++) begin : g_row_assert
    `DGN_ASSERT(RowWeightFits_A, done_o |-> (count_q[r] <= RowCountW'(ROW_WEIGHT_MAX)))
    `DGN_ASSERT(RowNotEmpty_A, done_o |-> ((count_q[r] != '0) == (ROW_W'(r) < ROW_W'(mb_i))))
  end

endmodule
