// Check-node unit of the min-sum engine: row state, edge signs, messages and minimum finding.

`include "dgn_assert.svh"

module dgn_ms_cnu
  import dgn_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [MS_OFFSET_W-1:0] offset_i,

    // Message of the column's last writer, selected at issue and valid the next cycle
    input  logic                            wr_sel_i,
    input  logic                            wr_valid_i,
    input  logic [ROW_W-1:0]                wr_row_i,
    input  logic [POS_W-1:0]                wr_pos_i,
    output logic [    Z-1:0][APP_MAG_W-1:0] wr_mag_o,
    output logic [    Z-1:0]                wr_sign_o,   // row sign product, Q sign not applied

    // Old message of the op's own row, selected one cycle ahead of its use
    input  logic                             old_sel_i,
    input  logic                             old_valid_i,  // ITER op of a row that is not fresh
    input  logic [ ROW_W-1:0]                old_row_i,
    input  logic [ POS_W-1:0]                old_pos_i,
    input  logic [EDGE_W-1:0]                old_edge_i,
    output logic [     Z-1:0][APP_MAG_W-1:0] old_mag_o,
    output logic [     Z-1:0]                old_sign_o,

    // New value of an edge, ITER ops only
    input logic                         upd_valid_i,
    input logic                         upd_first_i,
    input logic                         upd_last_i,
    input logic [ ROW_W-1:0]            upd_row_i,
    input logic [ POS_W-1:0]            upd_pos_i,
    input logic [EDGE_W-1:0]            upd_edge_i,
    input logic [     Z-1:0][APP_W-1:0] upd_q_i
);

  localparam logic [MSG_CODE_W-1:0] CodeMax = MSG_CODE_W'(MSG_CODES - 1);
  localparam logic [POS_W-1:0] PosNone = '1;

  // MESSAGE TABLE
  // Offset applied once for all lanes, so each message unit only indexes the table.
  logic [MSG_CODES-1:0][APP_MAG_W-1:0] table_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < MSG_CODES; c++) begin
      if (MS_DEQUANT[c] > APP_MAG_W'(offset_i)) begin
        table_q[c] <= MS_DEQUANT[c] - APP_MAG_W'(offset_i);
      end else begin
        table_q[c] <= '0;
      end
    end
  end

  // ROW STATE
  logic [MB_MAX-1:0][Z-1:0][MSG_CODE_W-1:0] min1_q;
  logic [MB_MAX-1:0][Z-1:0][MSG_CODE_W-1:0] min2_q;
  logic [MB_MAX-1:0][Z-1:0][     POS_W-1:0] pos_q;
  logic [MB_MAX-1:0][Z-1:0]                 sign_q;

  // MESSAGE UNITS
  // The writer's row and the op's own row differ in the same cycle, so there are two units.
  logic [     Z-1:0]                        es_rdata;

  dgn_ms_msg u_writer_msg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .min1_i    (min1_q),
      .min2_i    (min2_q),
      .pos_i     (pos_q),
      .sign_i    (sign_q),
      .table_i   (table_q),
      .sel_i     (wr_sel_i),
      .valid_i   (wr_valid_i),
      .row_i     (wr_row_i),
      .edge_pos_i(wr_pos_i),
      .flip_i    ('0),
      .mag_o     (wr_mag_o),
      .sign_o    (wr_sign_o)
  );

  dgn_ms_msg u_old_msg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .min1_i    (min1_q),
      .min2_i    (min2_q),
      .pos_i     (pos_q),
      .sign_i    (sign_q),
      .table_i   (table_q),
      .sel_i     (old_sel_i),
      .valid_i   (old_valid_i),
      .row_i     (old_row_i),
      .edge_pos_i(old_pos_i),
      .flip_i    (es_rdata),
      .mag_o     (old_mag_o),
      .sign_o    (old_sign_o)
  );

  // EDGE SIGNS
  logic [Z-1:0] upd_sign;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      upd_sign[i] = upd_q_i[i][APP_W-1];
    end
  end

  dgn_ram_1r1w #(
      .DEPTH  (EDGES_MAX),
      .WIDTH  (Z),
      .TAIL_RF(1'b0)
  ) u_edge_signs (
      .clk_i  (clk_i),
      .we_i   (upd_valid_i),
      .waddr_i(upd_edge_i),
      .wdata_i(upd_sign),
      .re_i   (old_sel_i && old_valid_i),
      .raddr_i(old_edge_i),
      .rdata_o(es_rdata)
  );

  // MINIMUM UPDATE
  logic [Z-1:0][MSG_CODE_W-1:0] acc_min1_q;
  logic [Z-1:0][MSG_CODE_W-1:0] acc_min2_q;
  logic [Z-1:0][     POS_W-1:0] acc_pos_q;
  logic [Z-1:0]                 acc_sign_q;
  logic [Z-1:0][MSG_CODE_W-1:0] acc_min1_d;
  logic [Z-1:0][MSG_CODE_W-1:0] acc_min2_d;
  logic [Z-1:0][     POS_W-1:0] acc_pos_d;
  logic [Z-1:0]                 acc_sign_d;

  // Code of |Q'|: the largest i with MS_QUANT_EDGE[i] <= |Q'|
  function automatic logic [MSG_CODE_W-1:0] quantize(input logic [APP_W-1:0] value);
    logic [ APP_MAG_W-1:0] magnitude;
    logic [MSG_CODE_W-1:0] code;
    magnitude = value[APP_W-1] ? APP_MAG_W'(-value) : value[APP_MAG_W-1:0];
    code = '0;
    for (int c = 1; c < MSG_CODES; c++) begin
      if (magnitude >= MS_QUANT_EDGE[c]) begin
        code = MSG_CODE_W'(c);
      end
    end
    return code;
  endfunction

  // A row starts from code 15 at position 63 with MIN2 = 15. A real edge always ranks
  // below that start, because position 63 exists only in a row that also has position 0.
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic [MSG_CODE_W-1:0] code;
      logic [MSG_CODE_W-1:0] min1;
      logic [MSG_CODE_W-1:0] min2;
      logic [POS_W-1:0] pos;
      logic sign;
      logic below;

      code = quantize(upd_q_i[i]);
      min1 = upd_first_i ? CodeMax : acc_min1_q[i];
      min2 = upd_first_i ? CodeMax : acc_min2_q[i];
      pos = upd_first_i ? PosNone : acc_pos_q[i];
      sign = upd_first_i ? 1'b0 : acc_sign_q[i];

      below = (code < min1) || ((code == min1) && (upd_pos_i < pos));
      acc_min1_d[i] = below ? code : min1;
      acc_pos_d[i] = below ? upd_pos_i : pos;
      acc_min2_d[i] = below ? min1 : ((code < min2) ? code : min2);
      acc_sign_d[i] = sign ^ upd_sign[i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_valid_i) begin
      acc_min1_q <= acc_min1_d;
      acc_min2_q <= acc_min2_d;
      acc_pos_q  <= acc_pos_d;
      acc_sign_q <= acc_sign_d;
    end
  end

  // COMMIT
  // Row state is data: the fresh marks and last writers keep any row from being read before
  // its first commit, so it needs no reset.
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < MB_MAX; r++) begin
      if (upd_valid_i && upd_last_i && (upd_row_i == ROW_W'(r))) begin
        min1_q[r] <= acc_min1_d;
        min2_q[r] <= acc_min2_d;
        pos_q[r]  <= acc_pos_d;
        sign_q[r] <= acc_sign_d;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [Z-1:0] lane_ordered;
  logic [Z-1:0] lane_in_range;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      lane_ordered[i]  = (acc_min1_q[i] <= acc_min2_q[i]);
      lane_in_range[i] = (upd_q_i[i] != {1'b1, {APP_MAG_W{1'b0}}});
    end
  end
`endif

  `DGN_ASSERT(OldEdgeInRange_A, (old_sel_i && old_valid_i) |-> (int'(old_edge_i) < EDGES_MAX))
  `DGN_ASSERT(UpdateRowInRange_A, upd_valid_i |-> (int'(upd_row_i) < MB_MAX))
  `DGN_ASSERT(UpdateEdgeInRange_A, upd_valid_i |-> (int'(upd_edge_i) < EDGES_MAX))
  `DGN_ASSERT(UpdateSaturated_A, upd_valid_i |-> (&lane_in_range))
  `DGN_ASSERT(MinimaOrdered_A, upd_valid_i |=> (&lane_ordered))
  `DGN_ASSERT_KNOWN(ControlKnown_A, {wr_sel_i, old_sel_i, upd_valid_i})
  `DGN_ASSERT_KNOWN(UpdateKnown_A, !upd_valid_i || !$isunknown(upd_q_i))
  `DGN_COVER(CommitAllMax_C, upd_valid_i && upd_last_i && (acc_min1_d == {Z{CodeMax}}))
  `DGN_COVER(OldAndUpdateTogether_C, old_sel_i && old_valid_i && upd_valid_i)

endmodule
