// Pass pipeline of the layered min-sum engine with its APP memory and shifter.

`include "dgn_assert.svh"

module dgn_ms_pass
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [MS_OFFSET_W-1:0] offset_i,  // checked for stability only

    input logic       op_valid_i,
    input dgn_ms_op_t op_i,

    output logic                         wb_valid_o,
    output logic             [COL_W-1:0] wb_col_o,
    output logic                         row_done_valid_o,
    output dgn_ms_row_done_t             row_done_o,
    output logic                         out_valid_o,
    output logic             [COL_W-1:0] out_col_o,
    output logic             [    Z-1:0] out_bits_o,

    input  logic                    app_re_i,
    input  logic [       COL_W-1:0] app_raddr_i,
    output logic [APP_COUNTS_W-1:0] app_rdata_o,
    input  logic                    app_we_i,
    input  logic [       COL_W-1:0] app_waddr_i,
    input  logic [     Z*APP_W-1:0] app_wdata_i,
    output logic                    idle_o,

    // Check-node unit
    input  logic [     Z-1:0][APP_MAG_W-1:0] wr_mag_i,
    input  logic [     Z-1:0]                wr_sign_i,
    output logic                             old_sel_o,
    output logic                             old_valid_o,
    output logic [ ROW_W-1:0]                old_row_o,
    output logic [ POS_W-1:0]                old_pos_o,
    output logic [EDGE_W-1:0]                old_edge_o,
    input  logic [     Z-1:0][APP_MAG_W-1:0] old_mag_i,
    input  logic [     Z-1:0]                old_sign_i,
    output logic                             upd_valid_o,
    output logic                             upd_first_o,
    output logic                             upd_last_o,
    output logic [ ROW_W-1:0]                upd_row_o,
    output logic [ POS_W-1:0]                upd_pos_o,
    output logic [EDGE_W-1:0]                upd_edge_o,
    output logic [     Z-1:0][    APP_W-1:0] upd_q_o,

    // Post-processor
    input  logic                 list_i,          // list pass of the sequencer
    output logic                 list_busy_o,     // a row's checks are still being listed
    input  logic [    COL_W-1:0] partial_col_i,   // n_info - 1
    input  logic [MQ_TAIL_W-1:0] partial_tail_i   // its quadwords, 0 when whole
);

  // Stage k holds an op k cycles after issue. Stage 1 adds the writer message, stages 2 and 3
  // rotate, stage 3 also subtracts the old message, and stage 4 writes back and commits.
  localparam int unsigned Stages = 4;
  localparam int unsigned RotateStage = 2;
  localparam int unsigned WriteStage = 4;
  localparam int unsigned PopGroup = 16;
  localparam int unsigned PopGroups = Z / PopGroup;
  localparam int unsigned PopPartW = $clog2(PopGroup + 1);

  localparam logic signed [APP_W:0] AppMax = (APP_W + 1)'(APP_MAX);
  localparam logic signed [APP_W:0] AppMin = -(APP_W + 1)'(APP_MAX);

  // Sum of a Q value and a signed message, clamped to -63..63. Both sums are formed ahead of the
  // late sign, and each needs a clamp on one side only.
  function automatic logic [APP_W-1:0] add_sat(
      input logic [APP_W-1:0] value, input logic [APP_MAG_W-1:0] magnitude, input logic negative);
    logic signed [APP_W:0] plus;
    logic signed [APP_W:0] minus;
    logic [APP_W-1:0] plus_sat;
    logic [APP_W-1:0] minus_sat;
    plus = $signed({value[APP_W-1], value}) + $signed({2'b00, magnitude});
    minus = $signed({value[APP_W-1], value}) - $signed({2'b00, magnitude});
    plus_sat = (plus > AppMax) ? AppMax[APP_W-1:0] : plus[APP_W-1:0];
    minus_sat = (minus < AppMin) ? AppMin[APP_W-1:0] : minus[APP_W-1:0];
    return negative ? minus_sat : plus_sat;
  endfunction

  // STAGE CONTROL
  logic [Stages:1] valid_q;
  dgn_ms_op_e [Stages:1] kind_q;
  logic [Stages:1][COL_W-1:0] col_q;
  logic [Stages:1][ROW_W-1:0] row_q;
  logic [Stages:1][POS_W-1:0] pos_q;
  logic [Stages:1][EDGE_W-1:0] edge_q;
  logic [Stages:1] fresh_q;
  logic [Stages:1] first_q;
  logic [Stages:1] last_q;
  logic [RotateStage:1][SHIFT_W-1:0] amount_q;

  logic [SHIFT_W-1:0] amount;

  // Rotation from the writer's order into the op row's order. An erase op leaves Q in the
  // column's own order.
  always_comb begin
    amount = op_i.shift - (op_i.writer.valid ? op_i.writer.shift : '0);
    if (op_i.kind == MS_OP_ERASE) begin
      amount = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int k = 1; k <= Stages; k++) begin
        kind_q[k] <= MS_OP_ITER;
      end
      fresh_q <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q[1] <= op_valid_i;
      if (op_valid_i) begin
        kind_q[1]  <= op_i.kind;
        fresh_q[1] <= op_i.fresh;
        first_q[1] <= op_i.row_first;
        last_q[1]  <= op_i.row_last;
      end
      for (int k = 2; k <= Stages; k++) begin
        valid_q[k] <= valid_q[k-1];
        if (valid_q[k-1]) begin
          kind_q[k]  <= kind_q[k-1];
          fresh_q[k] <= fresh_q[k-1];
          first_q[k] <= first_q[k-1];
          last_q[k]  <= last_q[k-1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_i) begin
      col_q[1]    <= op_i.col;
      row_q[1]    <= op_i.row;
      pos_q[1]    <= op_i.pos;
      edge_q[1]   <= op_i.edge_idx;
      amount_q[1] <= amount;
    end
    for (int k = 2; k <= Stages; k++) begin
      if (valid_q[k-1]) begin
        col_q[k]  <= col_q[k-1];
        row_q[k]  <= row_q[k-1];
        pos_q[k]  <= pos_q[k-1];
        edge_q[k] <= edge_q[k-1];
      end
    end
    for (int k = 2; k <= RotateStage; k++) begin
      if (valid_q[k-1]) begin
        amount_q[k] <= amount_q[k-1];
      end
    end
  end

  // APP MEMORY
  // The input passes own the port while no op is in flight.
  logic app_re;
  logic [COL_W-1:0] app_raddr;
  logic [Z-1:0][APP_W-1:0] app_rdata;
  logic app_we;
  logic [COL_W-1:0] app_waddr;
  logic [Z-1:0][APP_W-1:0] app_wdata;
  logic [Z-1:0][APP_W-1:0] update_q;
  logic [Z-1:0][APP_W-1:0] write_q;
  logic [Z-1:0] erase_mask;

  // An erased bit keeps its channel sign at magnitude PP_ERASE_MAG, and a punctured bit stays 0.
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      write_q[i] = update_q[i];
      if (erase_mask[i] && (update_q[i] != '0)) begin
        write_q[i] = update_q[i][APP_W-1] ? -APP_W'(PP_ERASE_MAG) : APP_W'(PP_ERASE_MAG);
      end
    end
  end

  assign app_re    = op_valid_i || app_re_i;
  assign app_raddr = op_valid_i ? op_i.col : app_raddr_i;
  assign app_we    = wb_valid_o || app_we_i;
  assign app_waddr = wb_valid_o ? col_q[WriteStage] : app_waddr_i;
  assign app_wdata = wb_valid_o ? write_q : app_wdata_i;

  dgn_app_mem u_app_mem (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (app_re),
      .raddr_i(app_raddr),
      .rdata_o(app_rdata),
      .we_i   (app_we),
      .waddr_i(app_waddr),
      .wdata_i(app_wdata)
  );

  // Only the count fields go back to the input passes.
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      app_rdata_o[i*REGION_W+:REGION_W] = app_rdata[i][REGION_W-1:0];
    end
  end

  // CHECK-NODE UNIT
  logic update_valid;
  logic erase_valid;

  assign update_valid = valid_q[WriteStage] && (kind_q[WriteStage] == MS_OP_ITER);
  assign erase_valid  = valid_q[WriteStage] && (kind_q[WriteStage] == MS_OP_ERASE);

  assign old_sel_o    = valid_q[RotateStage];
  assign old_valid_o  = kind_q[RotateStage] == MS_OP_ITER && !fresh_q[RotateStage];
  assign old_row_o    = row_q[RotateStage];
  assign old_pos_o    = pos_q[RotateStage];
  assign old_edge_o   = edge_q[RotateStage];
  assign upd_valid_o  = update_valid;
  assign upd_first_o  = first_q[WriteStage];
  assign upd_last_o   = last_q[WriteStage];
  assign upd_row_o    = row_q[WriteStage];
  assign upd_pos_o    = pos_q[WriteStage];
  assign upd_edge_o   = edge_q[WriteStage];
  assign upd_q_o      = update_q;

  // MESSAGE LIMIT
  logic [Z-1:0] writer_limited;
  logic [Z-1:0] old_limited;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      writer_limited[i] = int'(wr_mag_i[i]) <= MS_MSG_LIMIT;
      old_limited[i]    = int'(old_mag_i[i]) <= MS_MSG_LIMIT;
    end
  end

  // WRITER MESSAGE
  // The writer's edge sign is the sign of the stored Q itself.
  logic [Z-1:0][APP_W-1:0] posterior_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int i = 0; i < Z; i++) begin
        posterior_q[i] <= add_sat(app_rdata[i], wr_mag_i[i], wr_sign_i[i] ^ app_rdata[i][APP_W-1]);
      end
    end
  end

  // ROTATION
  logic [Z-1:0][APP_W-1:0] rotated;
  logic rotated_valid;

  dgn_circ_shift #(
      .LANES     (Z),
      .WIDTH     (APP_W),
      .STAGES    (1),
      .OUT_LEVELS(3)
  ) u_circ_shift (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_q[RotateStage]),
      .amount_i(amount_q[RotateStage]),
      .data_i  (posterior_q),
      .valid_o (rotated_valid),
      .data_o  (rotated)
  );

  // OLD MESSAGE AND SYNDROME
  // Non-ITER ops get old message 0, so stage 4 holds the rotated posterior for them.
  logic [Z-1:0] hard;
  logic [Z-1:0] synd_q;
  logic [Z-1:0] synd_d;
  logic nonzero_q;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      hard[i] = rotated[i][APP_W-1];
    end
    synd_d = first_q[3] ? hard : (synd_q ^ hard);
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      for (int i = 0; i < Z; i++) begin
        update_q[i] <= add_sat(rotated[i], old_mag_i[i], !old_sign_i[i]);
      end
    end
    if (valid_q[3] && (kind_q[3] != MS_OP_OUT)) begin
      synd_q <= synd_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonzero_q <= 1'b0;
    end else if (valid_q[3]) begin
      nonzero_q <= |synd_d;
    end
  end

  // WRITE-BACK AND OUTPUT
  logic iter_done;
  logic erase_done;
  logic check_last;

  assign wb_valid_o  = update_valid || erase_valid;
  assign wb_col_o    = col_q[WriteStage];
  assign out_valid_o = valid_q[WriteStage] && (kind_q[WriteStage] == MS_OP_OUT);
  assign out_col_o   = col_q[WriteStage];

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      out_bits_o[i] = update_q[i][APP_W-1];
    end
  end

  assign iter_done = update_valid && last_q[WriteStage];
  assign erase_done = erase_valid && last_q[WriteStage];
  assign check_last = valid_q[WriteStage] && (kind_q[WriteStage] == MS_OP_CHECK)
                      && last_q[WriteStage];

  // CHECK WEIGHT
  // The syndrome register still holds the finished row while its last op is in stage 4.
  logic [PopGroups-1:0][PopPartW-1:0] part_q;
  logic [PopGroups-1:0][PopPartW-1:0] part_d;
  logic [ROW_SYND_W-1:0] weight_d;
  logic [ROW_SYND_W-1:0] weight_q;
  logic [ROW_W-1:0] part_row_q;
  logic [ROW_W-1:0] weight_row_q;
  logic part_valid_q;
  logic weight_valid_q;

  always_comb begin
    for (int g = 0; g < PopGroups; g++) begin
      part_d[g] = '0;
      for (int b = 0; b < PopGroup; b++) begin
        part_d[g] = part_d[g] + PopPartW'(synd_q[g*PopGroup+b]);
      end
    end
    weight_d = '0;
    for (int g = 0; g < PopGroups; g++) begin
      weight_d = weight_d + ROW_SYND_W'(part_q[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q   <= 1'b0;
      weight_valid_q <= 1'b0;
    end else begin
      part_valid_q   <= check_last;
      weight_valid_q <= part_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_last) begin
      part_q     <= part_d;
      part_row_q <= row_q[WriteStage];
    end
    if (part_valid_q) begin
      weight_q     <= weight_d;
      weight_row_q <= part_row_q;
    end
  end

  // ROW DONE
  assign row_done_valid_o = iter_done || erase_done || weight_valid_q;

  always_comb begin
    if (iter_done) begin
      row_done_o.kind        = MS_OP_ITER;
      row_done_o.row         = row_q[WriteStage];
      row_done_o.synd_weight = ROW_SYND_W'(nonzero_q);
    end else if (erase_done) begin
      row_done_o.kind        = MS_OP_ERASE;
      row_done_o.row         = row_q[WriteStage];
      row_done_o.synd_weight = '0;
    end else begin
      row_done_o.kind        = MS_OP_CHECK;
      row_done_o.row         = weight_row_q;
      row_done_o.synd_weight = weight_q;
    end
  end

  assign idle_o = !(|valid_q) && !part_valid_q && !weight_valid_q;

  // POST-PROCESSOR
  dgn_ms_pp u_pp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .list_i        (list_i),
      .row_end_i     (check_last),
      .row_i         (row_q[WriteStage]),
      .checks_i      (synd_q),
      .busy_o        (list_busy_o),
      .op_valid_i    (op_valid_i),
      .op_shift_i    (op_i.shift),
      .erase_i       (erase_valid),
      .erase_row_i   (row_q[WriteStage]),
      .erase_col_i   (col_q[WriteStage]),
      .partial_col_i (partial_col_i),
      .partial_tail_i(partial_tail_i),
      .erase_mask_o  (erase_mask)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Rows of a pass arrive whole and one at a time. OUT ops belong to no row.
  logic row_op;
  logic row_open_q;
  logic [ROW_W-1:0] open_row_q;
  dgn_ms_op_e open_kind_q;

  assign row_op = op_valid_i && (op_i.kind != MS_OP_OUT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_open_q  <= 1'b0;
      open_row_q  <= '0;
      open_kind_q <= MS_OP_ITER;
    end else if (row_op) begin
      row_open_q <= !op_i.row_last;
      if (op_i.row_first) begin
        open_row_q  <= op_i.row;
        open_kind_q <= op_i.kind;
      end
    end
  end

  // ITER and ERASE ops in stages 1 to 4 whose write-back or commit is still ahead
  logic col_in_flight;
  logic writer_in_flight;
  logic row_in_flight;

  always_comb begin
    col_in_flight = 1'b0;
    writer_in_flight = 1'b0;
    row_in_flight = 1'b0;
    for (int k = 1; k <= Stages; k++) begin
      if (valid_q[k] && (kind_q[k] == MS_OP_ERASE)) begin
        col_in_flight = col_in_flight || (col_q[k] == op_i.col);
      end
      if (valid_q[k] && kind_q[k] == MS_OP_ITER) begin
        col_in_flight = col_in_flight || (col_q[k] == op_i.col);
        writer_in_flight = writer_in_flight || (row_q[k] == op_i.writer.row);
        row_in_flight = row_in_flight || (row_q[k] == op_i.row);
      end
    end
  end
`endif

  `DGN_ASSERT_KNOWN(OpValidKnown_A, op_valid_i)
  `DGN_ASSERT_KNOWN(OpKnown_A, !op_valid_i || !$isunknown(op_i))
  `DGN_ASSERT(OpKindLegal_A, op_valid_i |-> (op_i.kind inside {MS_OP_ITER, MS_OP_CHECK, MS_OP_OUT,
                                                               MS_OP_ERASE}))
  `DGN_ASSERT(OpRowInRange_A, op_valid_i |-> (int'(op_i.row) < MB_MAX))
  `DGN_ASSERT(OpColInRange_A, op_valid_i |-> (int'(op_i.col) < NB_MAX))
  `DGN_ASSERT(RowStartsWithFirst_A, (row_op && !row_open_q) |-> op_i.row_first)
  `DGN_ASSERT(RowFirstOnlyOnce_A, (row_op && row_open_q) |-> !op_i.row_first)
  `DGN_ASSERT(RowOpsContiguous_A,
              (row_op && row_open_q) |-> (op_i.row == open_row_q && op_i.kind == open_kind_q))
  `DGN_ASSERT_NEVER(OutOpInsideRow_A, op_valid_i && (op_i.kind == MS_OP_OUT) && row_open_q)
  `DGN_ASSERT_NEVER(ColumnPending_A, op_valid_i && col_in_flight)
  `DGN_ASSERT_NEVER(WriterRowPending_A, op_valid_i && op_i.writer.valid && writer_in_flight)
  `DGN_ASSERT_NEVER(RowStartPending_A, row_op && op_i.row_first && row_in_flight)
  `DGN_ASSERT_NEVER(AppReadWhileBusy_A, app_re_i && (op_valid_i || !idle_o))
  `DGN_ASSERT_NEVER(AppWriteWhileBusy_A, app_we_i && (op_valid_i || !idle_o))
  `DGN_ASSERT(OffsetStableInFlight_A, !idle_o |-> $stable(offset_i))
  `DGN_ASSERT(WriterMessageLimited_A, valid_q[1] |-> (&writer_limited))
  `DGN_ASSERT(OldMessageLimited_A, valid_q[3] |-> (&old_limited))
  `DGN_ASSERT(ShifterInStep_A, rotated_valid == valid_q[3])
  `DGN_ASSERT_NEVER(RowDoneCollision_A, (iter_done || erase_done) && weight_valid_q)
  `DGN_ASSERT(EraseOpPlain_A, (op_valid_i && (op_i.kind == MS_OP_ERASE)) |-> !op_i.writer.valid)
  `DGN_ASSERT(EraseOnlyInErase_A, (|erase_mask) |-> erase_valid)
  `DGN_ASSERT(EventsOneHot_A, $onehot0({wb_valid_o, out_valid_o}))
  `DGN_ASSERT(IterWeightFlag_A, iter_done |-> (row_done_o.synd_weight <= ROW_SYND_W'(1)))
  `DGN_ASSERT_KNOWN(EventsKnown_A, {wb_valid_o, row_done_valid_o, out_valid_o, idle_o})
  `DGN_ASSERT_KNOWN(OutBitsKnown_A, !out_valid_o || !$isunknown(out_bits_o))
  `DGN_ASSERT_KNOWN(RowDoneKnown_A, !row_done_valid_o || !$isunknown(row_done_o))
  `DGN_COVER(BackToBackRows_C, row_op && op_i.row_last ##1 row_op && op_i.row_first)
  `DGN_COVER(SingleOpRow_C, row_op && op_i.row_first && op_i.row_last)
  `DGN_COVER(WriterRightAfterCommit_C,
             iter_done ##1 op_valid_i && op_i.writer.valid && op_i.writer.row == $past
             (row_q[WriteStage]))
  `DGN_COVER(ColumnRightAfterWriteBack_C, wb_valid_o ##1 op_valid_i && op_i.col == $past
                                          (col_q[WriteStage]))

endmodule
