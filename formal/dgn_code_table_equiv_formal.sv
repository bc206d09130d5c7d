// Checks that a changed copy of the code table answers exactly as the table does.
`include "dgn_assert.svh"

module dgn_code_table_equiv_formal
  import dgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ct_req_valid_i,
    input dgn_ct_req_t ct_req_i,
    input logic use_inc_valid_i,
    input logic [SLOT_W-1:0] use_inc_slot_i,
    input logic use_dec_valid_i,
    input logic [SLOT_W-1:0] use_dec_slot_i,
    input logic ld_req_valid_i,
    input logic [SLOT_W-1:0] ld_slot_i,
    input logic [COL_W-1:0] ld_col_i,
    input logic ld_plane_i,
    input logic enc_req_valid_i,
    input logic [SLOT_W-1:0] enc_slot_i,
    input logic [COL_W-1:0] enc_col_i,
    input logic ms_req_valid_i,
    input logic [SLOT_W-1:0] ms_slot_i,
    input logic [COL_W-1:0] ms_col_i,
    input logic bf_plane_i,
    input logic [SLOT_W-1:0] bf_slot_i,
    input logic [BF_WORD_W-1:0] bf_word_i
);

  // TABLE AND CHANGED COPY
  logic ref_ct_rsp_valid;
  dgn_ct_rsp_t ref_ct_rsp;
  dgn_slot_cfg_t [SLOTS-1:0] ref_slot_cfg;
  dgn_slot_status_t [SLOTS-1:0] ref_slot_status;
  logic ref_slot_event;
  logic ref_ld_req_ready;
  dgn_col_circs_t ref_ld_circs;
  logic ref_enc_req_ready;
  dgn_col_circs_t ref_enc_circs;
  logic ref_ms_req_ready;
  dgn_col_circs_t ref_ms_circs;
  dgn_col_circs_t [BF_LANES-1:0] ref_bf_circs;

  logic mut_ct_rsp_valid;
  dgn_ct_rsp_t mut_ct_rsp;
  dgn_slot_cfg_t [SLOTS-1:0] mut_slot_cfg;
  dgn_slot_status_t [SLOTS-1:0] mut_slot_status;
  logic mut_slot_event;
  logic mut_ld_req_ready;
  dgn_col_circs_t mut_ld_circs;
  logic mut_enc_req_ready;
  dgn_col_circs_t mut_enc_circs;
  logic mut_ms_req_ready;
  dgn_col_circs_t mut_ms_circs;
  dgn_col_circs_t [BF_LANES-1:0] mut_bf_circs;

  dgn_code_table u_ref (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ct_req_valid_i(ct_req_valid_i),
      .ct_req_i(ct_req_i),
      .use_inc_valid_i(use_inc_valid_i),
      .use_inc_slot_i(use_inc_slot_i),
      .use_dec_valid_i(use_dec_valid_i),
      .use_dec_slot_i(use_dec_slot_i),
      .ld_req_valid_i(ld_req_valid_i),
      .ld_slot_i(ld_slot_i),
      .ld_col_i(ld_col_i),
      .ld_plane_i(ld_plane_i),
      .enc_req_valid_i(enc_req_valid_i),
      .enc_slot_i(enc_slot_i),
      .enc_col_i(enc_col_i),
      .ms_req_valid_i(ms_req_valid_i),
      .ms_slot_i(ms_slot_i),
      .ms_col_i(ms_col_i),
      .bf_plane_i(bf_plane_i),
      .bf_slot_i(bf_slot_i),
      .bf_word_i(bf_word_i),
      .ct_rsp_valid_o(ref_ct_rsp_valid),
      .ct_rsp_o(ref_ct_rsp),
      .slot_cfg_o(ref_slot_cfg),
      .slot_status_o(ref_slot_status),
      .slot_event_o(ref_slot_event),
      .ld_req_ready_o(ref_ld_req_ready),
      .ld_circs_o(ref_ld_circs),
      .enc_req_ready_o(ref_enc_req_ready),
      .enc_circs_o(ref_enc_circs),
      .ms_req_ready_o(ref_ms_req_ready),
      .ms_circs_o(ref_ms_circs),
      .bf_circs_o(ref_bf_circs)
  );

  dgn_code_table_mutant u_mut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ct_req_valid_i(ct_req_valid_i),
      .ct_req_i(ct_req_i),
      .use_inc_valid_i(use_inc_valid_i),
      .use_inc_slot_i(use_inc_slot_i),
      .use_dec_valid_i(use_dec_valid_i),
      .use_dec_slot_i(use_dec_slot_i),
      .ld_req_valid_i(ld_req_valid_i),
      .ld_slot_i(ld_slot_i),
      .ld_col_i(ld_col_i),
      .ld_plane_i(ld_plane_i),
      .enc_req_valid_i(enc_req_valid_i),
      .enc_slot_i(enc_slot_i),
      .enc_col_i(enc_col_i),
      .ms_req_valid_i(ms_req_valid_i),
      .ms_slot_i(ms_slot_i),
      .ms_col_i(ms_col_i),
      .bf_plane_i(bf_plane_i),
      .bf_slot_i(bf_slot_i),
      .bf_word_i(bf_word_i),
      .ct_rsp_valid_o(mut_ct_rsp_valid),
      .ct_rsp_o(mut_ct_rsp),
      .slot_cfg_o(mut_slot_cfg),
      .slot_status_o(mut_slot_status),
      .slot_event_o(mut_slot_event),
      .ld_req_ready_o(mut_ld_req_ready),
      .ld_circs_o(mut_ld_circs),
      .enc_req_ready_o(mut_enc_req_ready),
      .enc_circs_o(mut_enc_circs),
      .ms_req_ready_o(mut_ms_req_ready),
      .ms_circs_o(mut_ms_circs),
      .bf_circs_o(mut_bf_circs)
  );
  // PROPERTIES
  // Responses, slot configuration, status and events
  logic prop_slots;
  // Request readies
  logic prop_ready;
  // Column views to the loader, encoder, min-sum view and flipping core
  logic prop_circs;

  assign prop_slots = ref_ct_rsp_valid == mut_ct_rsp_valid && ref_ct_rsp == mut_ct_rsp
      && ref_slot_cfg == mut_slot_cfg && ref_slot_status == mut_slot_status
      && ref_slot_event == mut_slot_event;
  assign prop_ready = ref_ld_req_ready == mut_ld_req_ready
      && ref_enc_req_ready == mut_enc_req_ready && ref_ms_req_ready == mut_ms_req_ready;
  assign prop_circs = ref_ld_circs == mut_ld_circs && ref_enc_circs == mut_enc_circs
      && ref_ms_circs == mut_ms_circs && ref_bf_circs == mut_bf_circs;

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
      assume (u_ref.read_tail_q == u_mut.read_tail_q && u_ref.ld_slot_q == u_mut.ld_slot_q
          && u_ref.ld_col_q == u_mut.ld_col_q && u_ref.ld_plane_q == u_mut.ld_plane_q
          && u_ref.enc_slot_q == u_mut.enc_slot_q && u_ref.enc_col_q == u_mut.enc_col_q
          && u_ref.ms_slot_q == u_mut.ms_slot_q && u_ref.ms_col_q == u_mut.ms_col_q
          && u_ref.bf_info_q == u_mut.bf_info_q && u_ref.bf_parity_q == u_mut.bf_parity_q);
    end
  end

  // The table memories and the flipping core's copies are black boxes with free read data.
  // Each pair sees the same writes and reads (storage_h, copy_h), so it is given the same data.
  always_comb begin
    assume (u_ref.main_rdata == u_mut.main_rdata && u_ref.tail_rdata == u_mut.tail_rdata
        && u_ref.copy_rdata == u_mut.copy_rdata);
  end

  always_ff @(posedge clk_i) begin
    slots_f : assert (prop_slots);
    ready_f : assert (prop_ready);
    circs_f : assert (prop_circs);

    storage_h :
    assert (u_ref.main_we == u_mut.main_we && u_ref.tail_we == u_mut.tail_we
        && (!(u_ref.main_we || u_ref.tail_we) || (u_ref.apb_req_q.slot == u_mut.apb_req_q.slot
        && u_ref.apb_req_q.col == u_mut.apb_req_q.col
        && u_ref.merge_entries == u_mut.merge_entries))
        && u_ref.main_re == u_mut.main_re && u_ref.tail_re == u_mut.tail_re
        && (!(u_ref.main_re || u_ref.tail_re)
        || (u_ref.port_slot == u_mut.port_slot && u_ref.port_col == u_mut.port_col)));
    copy_h :
    assert (u_ref.copy_we == u_mut.copy_we && (!u_ref.copy_we
        || (u_ref.ld_plane_q == u_mut.ld_plane_q && u_ref.ld_col_q == u_mut.ld_col_q
        && u_ref.port_entries == u_mut.port_entries)));

    // Induction helpers: every register agrees, except that the written reduction may differ
    // while the walk is idle (state zero), where nothing reads it
    slot_h :
    assert (u_ref.cfg_q == u_mut.cfg_q && u_ref.enabled_q == u_mut.enabled_q
        && u_ref.checking_q == u_mut.checking_q && u_ref.rejected_q == u_mut.rejected_q
        && u_ref.err_q == u_mut.err_q && u_ref.use_q == u_mut.use_q
        && u_ref.written_q == u_mut.written_q && u_ref.slot_event_q == u_mut.slot_event_q);
    window_h :
    assert (u_ref.apb_pending_q == u_mut.apb_pending_q && u_ref.apb_rsp_q == u_mut.apb_rsp_q
        && u_ref.apb_req_q == u_mut.apb_req_q && u_ref.apb_written_q == u_mut.apb_written_q
        && u_ref.ct_rsp_valid_q == u_mut.ct_rsp_valid_q && u_ref.ct_rsp_q == u_mut.ct_rsp_q
        && u_ref.side_hold_q == u_mut.side_hold_q && u_ref.window_turn_q == u_mut.window_turn_q);
    check_h :
    assert (u_ref.check_state_q == u_mut.check_state_q
        && u_ref.check_slot_q == u_mut.check_slot_q && u_ref.check_col_q == u_mut.check_col_q
        && u_ref.walk_rsp_q == u_mut.walk_rsp_q && u_ref.stage_valid_q == u_mut.stage_valid_q
        && u_ref.stage_entries_q == u_mut.stage_entries_q
        && u_ref.row_count_q == u_mut.row_count_q && u_ref.row_err_q == u_mut.row_err_q);
    written_h : assert (u_ref.check_state_q == '0 || u_ref.slot_written_q == u_mut.slot_written_q);
    client_h :
    assert (u_ref.read_tail_q == u_mut.read_tail_q && u_ref.ld_slot_q == u_mut.ld_slot_q
        && u_ref.ld_col_q == u_mut.ld_col_q && u_ref.ld_plane_q == u_mut.ld_plane_q
        && u_ref.ld_rsp_read_q == u_mut.ld_rsp_read_q
        && u_ref.enc_slot_q == u_mut.enc_slot_q && u_ref.enc_col_q == u_mut.enc_col_q
        && u_ref.ms_slot_q == u_mut.ms_slot_q && u_ref.ms_col_q == u_mut.ms_col_q
        && u_ref.bf_info_q == u_mut.bf_info_q && u_ref.bf_parity_q == u_mut.bf_parity_q);
  end
`endif

  // CONCURRENT FORM
  `DGN_ASSERT(Slots_A, prop_slots)
  `DGN_ASSERT(Ready_A, prop_ready)
  `DGN_ASSERT(Circs_A, prop_circs)

endmodule
