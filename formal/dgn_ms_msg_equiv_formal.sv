// Checks that a changed copy of the message unit gives the same message as the unit for rows in range.
`include "dgn_assert.svh"

module dgn_ms_msg_equiv_formal
  import dgn_pkg::*;
(
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic [   MB_MAX-1:0][        Z-1:0][MSG_CODE_W-1:0] min1_i,
    input logic [   MB_MAX-1:0][        Z-1:0][MSG_CODE_W-1:0] min2_i,
    input logic [   MB_MAX-1:0][        Z-1:0][     POS_W-1:0] pos_i,
    input logic [   MB_MAX-1:0][        Z-1:0]                 sign_i,
    input logic [MSG_CODES-1:0][APP_MAG_W-1:0]                 table_i,
    input logic                                                 sel_i,
    input logic                                                 valid_i,
    input logic [    ROW_W-1:0]                                 row_i,
    input logic [    POS_W-1:0]                                 edge_pos_i,
    input logic [        Z-1:0]                                 flip_i
);

  // UNIT AND CHANGED COPY
  logic [Z-1:0][APP_MAG_W-1:0] ref_mag;
  logic [Z-1:0]                ref_sign;
  logic [Z-1:0][APP_MAG_W-1:0] mut_mag;
  logic [Z-1:0]                mut_sign;

  dgn_ms_msg u_ref (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .min1_i    (min1_i),
      .min2_i    (min2_i),
      .pos_i     (pos_i),
      .sign_i    (sign_i),
      .table_i   (table_i),
      .sel_i     (sel_i),
      .valid_i   (valid_i),
      .row_i     (row_i),
      .edge_pos_i(edge_pos_i),
      .flip_i    (flip_i),
      .mag_o     (ref_mag),
      .sign_o    (ref_sign)
  );

  dgn_ms_msg_mutant u_mut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .min1_i    (min1_i),
      .min2_i    (min2_i),
      .pos_i     (pos_i),
      .sign_i    (sign_i),
      .table_i   (table_i),
      .sel_i     (sel_i),
      .valid_i   (valid_i),
      .row_i     (row_i),
      .edge_pos_i(edge_pos_i),
      .flip_i    (flip_i),
      .mag_o     (mut_mag),
      .sign_o    (mut_sign)
  );

  // PROPERTIES
  logic prop_message;

  assign prop_message = ref_mag == mut_mag && ref_sign == mut_sign;

`ifdef FORMAL
  logic f_started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
  end

  // A valid selection names a row below MB_MAX. The unit's own RowInRange_A states this, and
  // both callers in the check-node unit meet it: the old-message row is the op row, which the
  // datapath's OpRowInRange_A bounds, and the writer row is the row of an earlier op.
  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
    end
    if (sel_i && valid_i) begin
      assume (32'(row_i) < MB_MAX);
    end
  end

  always_ff @(posedge clk_i) begin
    message_f : assert (prop_message);

    // Induction helper: the selected state agrees while it is shown
    selected_h :
    assert (u_ref.valid_q == u_mut.valid_q
        && (!u_ref.valid_q || (u_ref.code_q == u_mut.code_q && u_ref.sign_q == u_mut.sign_q)));
  end
`endif

  // CONCURRENT FORM
  `DGN_ASSERT(Message_A, prop_message)

endmodule
