// Checks that a changed copy of the flipping core drives its syndrome sets, the flip plane and the results exactly as the core does.
`include "dgn_assert.svh"

module dgn_bf_core_equiv_formal
  import dgn_pkg::*;
#(
    parameter bit CHECK_LANES = 1'b1  // lanes and the outputs they drive
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   start_i,
    input logic                                   estimate_i,
    input logic                                   set_i,
    input logic           [    SLOT_W-1:0]        slot_i,
    input logic           [      MB_W-1:0]        mb_i,
    input dgn_geom_t                              geom_i,
    input logic           [BF_SCHED_W-1:0]        thresholds_i,
    input logic           [    ITER_W-1:0]        cap_i,
    input logic                                   syn_clear_i,
    input logic                                   syn_ld_valid_i,
    input logic                                   syn_ld_set_i,
    input dgn_col_circs_t                         syn_ld_circs_i,
    input logic           [         Z-1:0]        syn_ld_data_i,
    input dgn_col_circs_t [  BF_LANES-1:0]        ref_circs_i,     // code table answer to the core
    input dgn_col_circs_t [  BF_LANES-1:0]        mut_circs_i,     // and to the copy
    input logic           [  BF_LANES-1:0][Z-1:0] ref_fp_data_i,   // flip plane read data
    input logic           [  BF_LANES-1:0][Z-1:0] mut_fp_data_i
);

  // CORE AND CHANGED COPY
  logic                            ref_busy;
  logic                            ref_done;
  logic                            ref_converged;
  logic [ ITER_COUNT_W-1:0]        ref_iterations;
  logic [SYND_WEIGHT_W-1:0]        ref_synd_weight;
  logic [       SLOT_W-1:0]        ref_ct_slot;
  logic [    BF_WORD_W-1:0]        ref_ct_word;
  logic                            ref_syn_set;
  logic                            ref_fp_clear;
  logic [    BF_WORD_W-1:0]        ref_fp_rd_word;
  logic                            ref_fp_wr_valid;
  logic [    BF_WORD_W-1:0]        ref_fp_wr_word;
  logic [     BF_LANES-1:0][Z-1:0] ref_fp_wr_flips;

  logic                            mut_busy;
  logic                            mut_done;
  logic                            mut_converged;
  logic [ ITER_COUNT_W-1:0]        mut_iterations;
  logic [SYND_WEIGHT_W-1:0]        mut_synd_weight;
  logic [       SLOT_W-1:0]        mut_ct_slot;
  logic [    BF_WORD_W-1:0]        mut_ct_word;
  logic                            mut_syn_set;
  logic                            mut_fp_clear;
  logic [    BF_WORD_W-1:0]        mut_fp_rd_word;
  logic                            mut_fp_wr_valid;
  logic [    BF_WORD_W-1:0]        mut_fp_wr_word;
  logic [     BF_LANES-1:0][Z-1:0] mut_fp_wr_flips;

  dgn_bf_core u_ref (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .estimate_i    (estimate_i),
      .set_i         (set_i),
      .slot_i        (slot_i),
      .mb_i          (mb_i),
      .geom_i        (geom_i),
      .thresholds_i  (thresholds_i),
      .cap_i         (cap_i),
      .busy_o        (ref_busy),
      .done_o        (ref_done),
      .converged_o   (ref_converged),
      .iterations_o  (ref_iterations),
      .synd_weight_o (ref_synd_weight),
      .ct_bf_slot_o  (ref_ct_slot),
      .ct_bf_word_o  (ref_ct_word),
      .ct_bf_circs_i (ref_circs_i),
      .syn_clear_i   (syn_clear_i),
      .syn_ld_valid_i(syn_ld_valid_i),
      .syn_ld_set_i  (syn_ld_set_i),
      .syn_ld_circs_i(syn_ld_circs_i),
      .syn_ld_data_i (syn_ld_data_i),
      .syn_set_o     (ref_syn_set),
      .fp_clear_o    (ref_fp_clear),
      .fp_rd_word_o  (ref_fp_rd_word),
      .fp_rd_data_i  (ref_fp_data_i),
      .fp_wr_valid_o (ref_fp_wr_valid),
      .fp_wr_word_o  (ref_fp_wr_word),
      .fp_wr_flips_o (ref_fp_wr_flips)
  );

  dgn_bf_core_mutant u_mut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .estimate_i    (estimate_i),
      .set_i         (set_i),
      .slot_i        (slot_i),
      .mb_i          (mb_i),
      .geom_i        (geom_i),
      .thresholds_i  (thresholds_i),
      .cap_i         (cap_i),
      .busy_o        (mut_busy),
      .done_o        (mut_done),
      .converged_o   (mut_converged),
      .iterations_o  (mut_iterations),
      .synd_weight_o (mut_synd_weight),
      .ct_bf_slot_o  (mut_ct_slot),
      .ct_bf_word_o  (mut_ct_word),
      .ct_bf_circs_i (mut_circs_i),
      .syn_clear_i   (syn_clear_i),
      .syn_ld_valid_i(syn_ld_valid_i),
      .syn_ld_set_i  (syn_ld_set_i),
      .syn_ld_circs_i(syn_ld_circs_i),
      .syn_ld_data_i (syn_ld_data_i),
      .syn_set_o     (mut_syn_set),
      .fp_clear_o    (mut_fp_clear),
      .fp_rd_word_o  (mut_fp_rd_word),
      .fp_rd_data_i  (mut_fp_data_i),
      .fp_wr_valid_o (mut_fp_wr_valid),
      .fp_wr_word_o  (mut_fp_wr_word),
      .fp_wr_flips_o (mut_fp_wr_flips)
  );

  // PROPERTIES
  // Results to the decoder
  logic prop_results;
  // Syndrome set controls and set select
  logic prop_syndrome;
  // Flip plane controls, the word only with a write
  logic prop_plane_write;
  // Row updates and flips, which the lanes drive
  logic prop_update;
  // Code table slot
  logic prop_slot;
  // Read words once busy, the flip plane's from the cycle after the clear
  logic prop_read_word;

  assign prop_results = ref_busy == mut_busy && ref_done == mut_done
      && ref_converged == mut_converged && ref_iterations == mut_iterations
      && ref_synd_weight == mut_synd_weight;
  assign prop_syndrome = u_ref.syn_active == u_mut.syn_active && ref_syn_set == mut_syn_set
      && u_ref.syn_set_q == u_mut.syn_set_q && u_ref.syn_valid == u_mut.syn_valid;
  assign prop_plane_write = ref_fp_clear == mut_fp_clear && ref_fp_wr_valid == mut_fp_wr_valid
      && (!ref_fp_wr_valid || ref_fp_wr_word == mut_fp_wr_word);
  assign prop_update = u_ref.syn_update == u_mut.syn_update && ref_fp_wr_flips == mut_fp_wr_flips;
  assign prop_slot = ref_ct_slot == mut_ct_slot;
  assign prop_read_word = !ref_busy
      || (ref_ct_word == mut_ct_word && (ref_fp_clear || ref_fp_rd_word == mut_fp_rd_word));

`ifdef FORMAL
  // Reset in the first cycle, read addresses of the cycle before
  logic f_started_q = 1'b0;
  logic f_ct_same_q = 1'b0;
  logic f_fp_same_q = 1'b0;
  logic f_ct_same;
  logic f_fp_same;

  assign f_ct_same = ref_ct_slot == mut_ct_slot && ref_ct_word == mut_ct_word;
  assign f_fp_same = ref_fp_rd_word == mut_fp_rd_word;

  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
    f_ct_same_q <= f_ct_same;
    f_fp_same_q <= f_fp_same;
  end

  // The two copies read the same code table and flip plane, whose contents depend only on
  // writes that the properties hold equal. Read data is otherwise free, and agrees only
  // where both copies asked for the same word in this cycle and the one before, which
  // covers a read latency of zero or one cycle.
  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
    end
    if (f_ct_same_q && f_ct_same) begin
      assume (ref_circs_i == mut_circs_i);
    end
    if (f_fp_same_q && f_fp_same) begin
      assume (ref_fp_data_i == mut_fp_data_i);
    end
  end

  // The syndrome sets of both copies are cut out, and both read the same free view. The
  // sets take the same loader inputs, so the view is equal as long as the set controls and
  // row updates are, which the properties check.
  always_comb begin
    assume (u_ref.syndrome == u_mut.syndrome && u_ref.row_nonzero == u_mut.row_nonzero);
  end

  // The weight count reads the set through the view of lane 0, which is a free output when
  // the lanes are cut out. The view depends only on the set and on the lane's circulants and
  // group select, so it is equal where those are, which weight_lane_h checks in the count.
  always_comb begin
    if (u_ref.lane_circs[0] == u_mut.lane_circs[0]
        && u_ref.lane_view_group[0] == u_mut.lane_view_group[0]) begin
      assume (u_ref.lane_view[0] == u_mut.lane_view[0]);
    end
  end

  always_ff @(posedge clk_i) begin
    results_f : assert (prop_results);
    syndrome_f : assert (prop_syndrome);
    plane_write_f : assert (prop_plane_write);
    if (CHECK_LANES) begin
      update_f : assert (prop_update);
    end
    slot_f : assert (prop_slot);
    read_word_f : assert (prop_read_word);

    // Induction helpers: the copies' state agrees wherever it is used
    job_h :
    assert (u_ref.set_q == u_mut.set_q && u_ref.slot_q == u_mut.slot_q
        && u_ref.mb_q == u_mut.mb_q && u_ref.n_info_q == u_mut.n_info_q
        && u_ref.tail_bytes_q == u_mut.tail_bytes_q && u_ref.pq_q == u_mut.pq_q
        && u_ref.thresholds_q == u_mut.thresholds_q && u_ref.cap_q == u_mut.cap_q
        && u_ref.syn_set_q == u_mut.syn_set_q);
    control_h :
    assert (u_ref.state_q == u_mut.state_q && u_ref.iter_q == u_mut.iter_q
        && u_ref.threshold_q == u_mut.threshold_q && u_ref.drain_q == u_mut.drain_q
        && u_ref.weight_row_q == u_mut.weight_row_q && u_ref.nonzero_q == u_mut.nonzero_q
        && u_ref.converged_q == u_mut.converged_q && u_ref.dec_valid_q == u_mut.dec_valid_q
        && u_ref.wb_valid_q == u_mut.wb_valid_q && u_ref.row_pop_valid_q == u_mut.row_pop_valid_q
        && u_ref.pop_row_valid_q == u_mut.pop_row_valid_q && u_ref.weight_q == u_mut.weight_q);
    weight_h :
    assert ((!u_ref.pop_row_valid_q || u_ref.pop_row_q == u_mut.pop_row_q)
        && (!u_ref.row_pop_valid_q || u_ref.row_pop_q == u_mut.row_pop_q));
    weight_lane_h :
    assert (!u_ref.weight_borrow || (u_ref.lane_circs[0] == u_mut.lane_circs[0]
        && u_ref.lane_view_group[0] == u_mut.lane_view_group[0]));
    word_h : assert (!u_ref.busy_o || u_ref.word_q == u_mut.word_q);
    fetch_h :
    assert (!u_ref.dec_valid_q || (u_ref.dec_word_q == u_mut.dec_word_q
        && u_ref.lane_active_q == u_mut.lane_active_q
        && u_ref.lane_threshold_q == u_mut.lane_threshold_q
        && u_ref.lane_stored_q == u_mut.lane_stored_q
        && u_ref.lane_punct_q == u_mut.lane_punct_q));
    write_back_h : assert (!u_ref.wb_valid_q || u_ref.wb_word_q == u_mut.wb_word_q);
    reads_h : assert (!u_ref.dec_valid_q || (f_ct_same_q && f_ct_same && f_fp_same_q && f_fp_same));
  end

  for (genvar l = 0; l < BF_LANES && CHECK_LANES; l++) begin : g_lane_h
    always_ff @(posedge clk_i) begin
      lane_h :
      assert (u_ref.g_lane[l].u_lane.valid_q == u_mut.g_lane[l].u_lane.valid_q
          && (!u_ref.g_lane[l].u_lane.valid_q
          || (u_ref.g_lane[l].u_lane.flips_q == u_mut.g_lane[l].u_lane.flips_q
          && u_ref.g_lane[l].u_lane.circs_q == u_mut.g_lane[l].u_lane.circs_q)));
    end
  end
`endif

  // CONCURRENT FORM
  `DGN_ASSERT(Results_A, prop_results)
  `DGN_ASSERT(Syndrome_A, prop_syndrome)
  `DGN_ASSERT(PlaneWrite_A, prop_plane_write)
  `DGN_ASSERT(Update_A, prop_update)
  `DGN_ASSERT(Slot_A, prop_slot)
  `DGN_ASSERT(ReadWord_A, prop_read_word)

endmodule
