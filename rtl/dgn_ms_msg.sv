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
  // The rows are padded to a power of two so that the select is a plain mux tree, and the
  // position compare follows the select so that each lane has one comparator.
  localparam int unsigned RowSlots = 2 ** ROW_W;

  logic [RowSlots-1:0][         Z-1:0][MSG_CODE_W-1:0] min1_rows;
  logic [RowSlots-1:0][         Z-1:0][MSG_CODE_W-1:0] min2_rows;
  logic [RowSlots-1:0][         Z-1:0][     POS_W-1:0] pos_rows;
  logic [RowSlots-1:0][         Z-1:0]                 sign_rows;
  logic [       Z-1:0][MSG_CODE_W-1:0]                 code_d;
  logic [       Z-1:0]                                 sign_d;

  for (genvar r = 0; r < RowSlots; r++) begin : g_row
    if (r < MB_MAX) begin : g_used
      assign min1_rows[r] = min1_i[r];
      assign min2_rows[r] = min2_i[r];
      assign pos_rows[r]  = pos_i[r];
      assign sign_rows[r] = sign_i[r];
    end else begin : g_spare
      assign min1_rows[r] = '0;
      assign min2_rows[r] = '0;
      assign pos_rows[r]  = '0;
      assign sign_rows[r] = '0;
    end
  end

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      code_d[i] = (pos_rows[row_i][i] == edge_pos_i) ? min2_rows[row_i][i] : min1_rows[row_i][i];
      sign_d[i] = sign_rows[row_i][i];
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
  `DGN_ASSERT(RowInRange_A, (sel_i && valid_i) |-> (int'(row_i) < MB_MAX))
  `DGN_ASSERT_KNOWN(SelectKnown_A, sel_i)
  `DGN_ASSERT_KNOWN(ValidKnown_A, !sel_i || !$isunknown(valid_i))
  `DGN_ASSERT_KNOWN(MessageKnown_A, !valid_q || !$isunknown(mag_o))

endmodule
