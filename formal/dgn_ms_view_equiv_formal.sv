// Checks that a changed copy of the min-sum view answers exactly as the view does.
`include "dgn_assert.svh"

module dgn_ms_view_equiv_formal
  import dgn_pkg::*;
#(
    localparam int unsigned BankDepth = KB + 2 * ROWS_PER_GROUP_MAX + 1,
    localparam int unsigned BankAddrW = $clog2(BankDepth),
    localparam int unsigned RowCountW = POS_W + 1,
    localparam int unsigned GroupW    = $clog2(GROUPS)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           start_i,
    input logic           [   SLOT_W-1:0] slot_i,
    input logic           [     MB_W-1:0] mb_i,
    input logic           [    COL_W-1:0] n_info_i,
    input logic                           rd_en_i,
    input logic           [   GroupW-1:0] rd_group_i,
    input logic           [BankAddrW-1:0] rd_addr_i,
    input logic                           ct_req_ready_i,
    input dgn_col_circs_t                 ct_rsp_circs_i
);

  // VIEW AND CHANGED COPY
  logic                              ref_done;
  logic [   EDGE_W:0]                ref_edges;
  logic [ MB_MAX-1:0][RowCountW-1:0] ref_row_count;
  logic [  COL_W-1:0]                ref_rd_col;
  logic [SHIFT_W-1:0]                ref_rd_shift;
  logic                              ref_ct_valid;
  logic [ SLOT_W-1:0]                ref_ct_slot;
  logic [  COL_W-1:0]                ref_ct_col;

  logic                              mut_done;
  logic [   EDGE_W:0]                mut_edges;
  logic [ MB_MAX-1:0][RowCountW-1:0] mut_row_count;
  logic [  COL_W-1:0]                mut_rd_col;
  logic [SHIFT_W-1:0]                mut_rd_shift;
  logic                              mut_ct_valid;
  logic [ SLOT_W-1:0]                mut_ct_slot;
  logic [  COL_W-1:0]                mut_ct_col;

  dgn_ms_view u_ref (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .slot_i        (slot_i),
      .mb_i          (mb_i),
      .n_info_i      (n_info_i),
      .done_o        (ref_done),
      .edges_o       (ref_edges),
      .row_count_o   (ref_row_count),
      .rd_en_i       (rd_en_i),
      .rd_group_i    (rd_group_i),
      .rd_addr_i     (rd_addr_i),
      .rd_col_o      (ref_rd_col),
      .rd_shift_o    (ref_rd_shift),
      .ct_req_valid_o(ref_ct_valid),
      .ct_req_slot_o (ref_ct_slot),
      .ct_req_col_o  (ref_ct_col),
      .ct_req_ready_i(ct_req_ready_i),
      .ct_rsp_circs_i(ct_rsp_circs_i)
  );

  dgn_ms_view_mutant u_mut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .slot_i        (slot_i),
      .mb_i          (mb_i),
      .n_info_i      (n_info_i),
      .done_o        (mut_done),
      .edges_o       (mut_edges),
      .row_count_o   (mut_row_count),
      .rd_en_i       (rd_en_i),
      .rd_group_i    (rd_group_i),
      .rd_addr_i     (rd_addr_i),
      .rd_col_o      (mut_rd_col),
      .rd_shift_o    (mut_rd_shift),
      .ct_req_valid_o(mut_ct_valid),
      .ct_req_slot_o (mut_ct_slot),
      .ct_req_col_o  (mut_ct_col),
      .ct_req_ready_i(ct_req_ready_i),
      .ct_rsp_circs_i(ct_rsp_circs_i)
  );

  // BUILD SEEN SINCE RESET
  logic built_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      built_q <= 1'b0;
    end else if (start_i) begin
      built_q <= 1'b1;
    end
  end

  // PROPERTIES
  // Done, row counts, edge reads and table requests
  logic prop_outputs;
  // Edge count once a build has started
  logic prop_edges;
  // Edge count from reset on, which only the strict task checks
  logic prop_edges_reset;

  assign prop_outputs = ref_done == mut_done && ref_row_count == mut_row_count
      && ref_rd_col == mut_rd_col && ref_rd_shift == mut_rd_shift
      && ref_ct_valid == mut_ct_valid && ref_ct_slot == mut_ct_slot && ref_ct_col == mut_ct_col;
  assign prop_edges = !built_q || ref_edges == mut_edges;
  assign prop_edges_reset = ref_edges == mut_edges;

`ifdef FORMAL
  logic f_started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
  end

  // Reset in the first cycle. Flops without a reset power up alike in both copies, as they
  // would in one simulation of each.
  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
      assume (u_ref.rsp_col_q == u_mut.rsp_col_q && u_ref.circ_q == u_mut.circ_q
          && u_ref.circ_col_q == u_mut.circ_col_q && u_ref.rd_group_q == u_mut.rd_group_q);
    end
  end

  // The banks are black boxes with free read data. Each pair sees the same writes and reads
  // (bank_h, with the state and inputs), so it is given the same data.
  always_comb begin
    assume (u_ref.bank_rdata == u_mut.bank_rdata);
  end

  always_ff @(posedge clk_i) begin
`ifdef EDGES_FROM_RESET
    edges_reset_f : assert (prop_edges_reset);
`endif
    outputs_f : assert (prop_outputs);
    edges_f : assert (prop_edges);
    bank_h : assert (u_ref.place_addr == u_mut.place_addr);

    // Induction helpers: every register but the edge count agrees
    state_h :
    assert (u_ref.state_q == u_mut.state_q && u_ref.start_q == u_mut.start_q
        && u_ref.req_active_q == u_mut.req_active_q && u_ref.req_col_q == u_mut.req_col_q
        && u_ref.rsp_valid_q == u_mut.rsp_valid_q && u_ref.circ_valid_q == u_mut.circ_valid_q
        && u_ref.rsp_col_q == u_mut.rsp_col_q && u_ref.circ_q == u_mut.circ_q
        && u_ref.circ_col_q == u_mut.circ_col_q && u_ref.rd_group_q == u_mut.rd_group_q);
    count_h :
    assert (u_ref.count_q == u_mut.count_q && u_ref.next_q == u_mut.next_q
        && u_ref.group_sum_q == u_mut.group_sum_q && u_ref.step_q == u_mut.step_q);
  end
`endif

  // CONCURRENT FORM
  `DGN_ASSERT(Outputs_A, prop_outputs)
  `DGN_ASSERT(Edges_A, prop_edges)

endmodule
