// Checks that protected code-table slots take no write, that use counts never wrap, and the
// read port bounds of the enable walk and the window.
`include "dgn_assert.svh"

module dgn_code_table_formal
  import dgn_pkg::*;
#(
    parameter bit CHECK_SLOTS = 1'b1,  // write protection and use counts
    parameter bit CHECK_PORT  = 1'b1   // read port bounds
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        ct_req_valid_i,
    input dgn_ct_req_t                 ct_req_i,
    input logic                        use_inc_valid_i,
    input logic        [   SLOT_W-1:0] use_inc_slot_i,
    input logic                        use_dec_valid_i,
    input logic        [   SLOT_W-1:0] use_dec_slot_i,
    input logic                        ld_req_valid_i,
    input logic        [   SLOT_W-1:0] ld_slot_i,
    input logic        [    COL_W-1:0] ld_col_i,
    input logic                        ld_plane_i,
    input logic                        enc_req_valid_i,
    input logic        [   SLOT_W-1:0] enc_slot_i,
    input logic        [    COL_W-1:0] enc_col_i,
    input logic                        ms_req_valid_i,
    input logic        [   SLOT_W-1:0] ms_slot_i,
    input logic        [    COL_W-1:0] ms_col_i,
    input logic                        bf_plane_i,
    input logic        [   SLOT_W-1:0] bf_slot_i,
    input logic        [BF_WORD_W-1:0] bf_word_i
);

  // Port bounds of the interface specification. The request reaches the table one cycle after
  // the APB setup phase, and PREADY follows the response by a cycle, so 37 wait states leave
  // 36 cycles from request to response.
  localparam int unsigned RESPONSE_MAX = 36;
  localparam int unsigned WALK_WAIT_MAX = 33;
  localparam int unsigned FORCE_SPAN = 17;
  localparam int unsigned COUNT_W = 6;

  logic ct_rsp_valid;
  dgn_ct_rsp_t ct_rsp;
  dgn_slot_cfg_t [SLOTS-1:0] slot_cfg;
  dgn_slot_status_t [SLOTS-1:0] slot_status;

  dgn_code_table u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ct_req_valid_i (ct_req_valid_i),
      .ct_req_i       (ct_req_i),
      .ct_rsp_valid_o (ct_rsp_valid),
      .ct_rsp_o       (ct_rsp),
      .slot_cfg_o     (slot_cfg),
      .slot_status_o  (slot_status),
      .slot_event_o   (),
      .use_inc_valid_i(use_inc_valid_i),
      .use_inc_slot_i (use_inc_slot_i),
      .use_dec_valid_i(use_dec_valid_i),
      .use_dec_slot_i (use_dec_slot_i),
      .ld_req_valid_i (ld_req_valid_i),
      .ld_slot_i      (ld_slot_i),
      .ld_col_i       (ld_col_i),
      .ld_plane_i     (ld_plane_i),
      .ld_req_ready_o (),
      .ld_circs_o     (),
      .enc_req_valid_i(enc_req_valid_i),
      .enc_slot_i     (enc_slot_i),
      .enc_col_i      (enc_col_i),
      .enc_req_ready_o(),
      .enc_circs_o    (),
      .ms_req_valid_i (ms_req_valid_i),
      .ms_slot_i      (ms_slot_i),
      .ms_col_i       (ms_col_i),
      .ms_req_ready_o (),
      .ms_circs_o     (),
      .bf_plane_i     (bf_plane_i),
      .bf_slot_i      (bf_slot_i),
      .bf_word_i      (bf_word_i),
      .bf_circs_o     ()
  );

  // REFERENCE
  // Request outstanding until its response, the use counts in a wider integer, and the state
  // of the cycle before.
  logic outstanding_q;
  logic [SLOTS-1:0][SLOT_USE_W:0] use_ref_q;
  logic before_q;  // out of reset at the last edge too
  logic [SLOTS-1:0] protected_q;
  dgn_slot_cfg_t [SLOTS-1:0] cfg_before_q;
  logic [COUNT_W-1:0] response_age_q;
  logic [COUNT_W-1:0] walk_age_q;
  logic [COUNT_W-1:0] force_gap_q;
  logic [SLOTS-1:0] protected_now;
  logic table_write;
  logic [SLOT_W-1:0] table_slot;

  assign table_write = u_dut.main_we || u_dut.tail_we;
  assign table_slot  = u_dut.apb_req_q.slot;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      protected_now[s] = slot_status[s].enabled || slot_status[s].checking
          || (slot_status[s].use_count != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q  <= 1'b0;
      use_ref_q      <= '0;
      before_q       <= 1'b0;
      protected_q    <= '0;
      cfg_before_q   <= '0;
      response_age_q <= '0;
      walk_age_q     <= '0;
      force_gap_q    <= COUNT_W'(FORCE_SPAN);
    end else begin
      if (ct_req_valid_i) begin
        outstanding_q <= 1'b1;
      end else if (ct_rsp_valid) begin
        outstanding_q <= 1'b0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        use_ref_q[s] <= use_ref_q[s] + (SLOT_USE_W + 1)'(use_inc_valid_i && use_inc_slot_i == s)
            - (SLOT_USE_W + 1)'(use_dec_valid_i && use_dec_slot_i == s);
      end
      before_q     <= 1'b1;
      protected_q  <= protected_now;
      cfg_before_q <= slot_cfg;
      if (ct_req_valid_i) begin
        response_age_q <= COUNT_W'(1);
      end else if (!outstanding_q) begin
        response_age_q <= '0;
      end else if (response_age_q != '1) begin
        response_age_q <= response_age_q + 1'b1;
      end
      if (!u_dut.walk_req || u_dut.grant_walk) begin
        walk_age_q <= '0;
      end else if (walk_age_q != '1) begin
        walk_age_q <= walk_age_q + 1'b1;
      end
      if (u_dut.side_force) begin
        force_gap_q <= '0;
      end else if (force_gap_q != COUNT_W'(FORCE_SPAN)) begin
        force_gap_q <= force_gap_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  // No table write to a slot that is enabled, checking or in use
  logic prop_window;
  // SLOT_CFG of such a slot keeps its value into the next cycle
  logic prop_cfg;
  // Every use count is the increments less the decrements, within 0 to TAGS
  logic prop_use;
  // A window access is answered at most RESPONSE_MAX cycles after its request
  logic prop_response;
  // A walk read waits at most WALK_WAIT_MAX cycles
  logic prop_walk;
  // Forced port cycles lie at least FORCE_SPAN cycles apart
  logic prop_force;

  always_comb begin
    prop_window = !table_write || !protected_now[table_slot];
    prop_cfg = 1'b1;
    prop_use = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (before_q && protected_q[s] && slot_cfg[s] != cfg_before_q[s]) begin
        prop_cfg = 1'b0;
      end
      if ({1'b0, slot_status[s].use_count} != use_ref_q[s] || use_ref_q[s] > TAGS) begin
        prop_use = 1'b0;
      end
    end
  end

  assign prop_response = !outstanding_q || (int'(response_age_q) <= RESPONSE_MAX);
  assign prop_walk = int'(walk_age_q) <= WALK_WAIT_MAX;
  assign prop_force = !u_dut.side_force || (int'(force_gap_q) >= FORCE_SPAN - 1);

`ifdef FORMAL
  logic f_started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
  end

  // Reset in the first cycle. Inputs within the handshakes that the code table asserts.
  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
    end
    if (ct_req_valid_i) begin
      assume (!outstanding_q);
      assume (ct_req_i.kind inside {CT_WINDOW, CT_CFG, CT_CTRL});
      assume (ct_req_i.kind != CT_WINDOW || ct_req_i.col < COL_W'(KB));
    end
    if (use_inc_valid_i) begin
      assume (slot_status[use_inc_slot_i].enabled);
      assume (slot_status[use_inc_slot_i].use_count < SLOT_USE_W'(TAGS)
          || (use_dec_valid_i && use_dec_slot_i == use_inc_slot_i));
    end
    if (use_dec_valid_i) begin
      assume (slot_status[use_dec_slot_i].use_count != '0
          || (use_inc_valid_i && use_inc_slot_i == use_dec_slot_i));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (CHECK_SLOTS) begin
        window_f : assert (prop_window);
        cfg_f : assert (prop_cfg);
        use_f : assert (prop_use);
      end
      if (CHECK_PORT) begin
        response_f : assert (prop_response);
        walk_f : assert (prop_walk);
        force_f : assert (prop_force);
      end
    end
  end
`endif

endmodule
