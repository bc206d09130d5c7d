// Message unit: one row's check-to-variable message in every lane, from the committed row state.
`include "dgn_assert.svh"

module dgn_ms_msg
  import dgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Committed row state and the offset message table
    input logic [   MB_MAX-1:0][        Z-1:0][MSG_CODE_W-1:0] min1_i,
    input logic [   MB_MAX-1:0][        Z-1:0][MSG_CODE_W-1:0] min2_i,
    input logic [   MB_MAX-1:0][        Z-1:0][     POS_W-1:0] pos_i,
    input logic [   MB_MAX-1:0][        Z-1:0]                 sign_i,
    input logic [MSG_CODES-1:0][APP_MAG_W-1:0]                 table_i,

    // Selection, registered; the message follows in the next cycle
    input logic             sel_i,
    input logic             valid_i,
    input logic [ROW_W-1:0] row_i,
    input logic [POS_W-1:0] edge_pos_i,
    input logic [    Z-1:0] flip_i,      // edge signs, in the cycle of the message

    output logic [Z-1:0][APP_MAG_W-1:0] mag_o,
    output logic [Z-1:0]                sign_o  // 0 when not valid
);

  // ROW SELECT
  // Decoded row enables feed an AND-OR tree per lane.
  logic [MB_MAX-1:0] row_hit;
  logic [Z-1:0][MSG_CODE_W-1:0] code_d;
  logic [Z-1:0] sign_d;

  always_comb begin
    for (int r = 0; r < MB_MAX; r++) begin
      row_hit[r] = (row_i == ROW_W'(r));
    end
    for (int i = 0; i < Z; i++) begin
      code_d[i] = '0;
      sign_d[i] = 1'b0;
      for (int r = 0; r < MB_MAX; r++) begin
        if (row_hit[r]) begin
          code_d[i] = code_d[i] | ((pos_i[r][i] == edge_pos_i) ? min2_i[r][i] : min1_i[r][i]);
          sign_d[i] = sign_d[i] | sign_i[r][i];
        end
      end
    end
  end

  // SELECTED STATE
  logic [Z-1:0][MSG_CODE_W-1:0] code_q;
  logic [Z-1:0] sign_q;
  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (sel_i) begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_i) begin
      code_q <= code_d;
      sign_q <= sign_d;
    end
  end

  // MESSAGE
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      mag_o[i]  = valid_q ? table_i[code_q[i]] : '0;
      sign_o[i] = valid_q && (sign_q[i] ^ flip_i[i]);
    end
  end

  // ASSERTIONS
  `DGN_ASSERT(RowInRange_A, (sel_i && valid_i) |-> (32'(row_i) < MB_MAX))
  `DGN_ASSERT_KNOWN(SelectKnown_A, sel_i)
  `DGN_ASSERT_KNOWN(ValidKnown_A, !sel_i || !$isunknown(valid_i))
  `DGN_ASSERT_KNOWN(MessageKnown_A, !valid_q || !$isunknown(mag_o))

endmodule
