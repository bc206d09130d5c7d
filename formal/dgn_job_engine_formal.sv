// Checks that every job of the job engine completes once, under abort and escalation.
`include "dgn_assert.svh"

module dgn_job_engine_formal
  import dgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dgn_cfg_t                      cfg_i,
    input logic                          resume_i,
    input logic                          abort_valid_i,
    input logic     [         CID_W-1:0] abort_cid_i,
    input logic                          axi_idle_i,
    input dgn_slot_cfg_t    [SLOTS-1:0] slot_cfg_i,
    input dgn_slot_status_t [SLOTS-1:0] slot_status_i,

    input logic       rd_req_ready_i,
    input logic       rd_beat_valid_i,
    input dgn_rbeat_t rd_beat_i,

    input logic         fp_cmd_ready_i,
    input logic         fp_rsp_valid_i,
    input dgn_job_rsp_t fp_rsp_i,
    input logic         enc_cmd_ready_i,
    input logic         enc_rsp_valid_i,
    input dgn_job_rsp_t enc_rsp_i,
    input logic         ms_cmd_ready_i,
    input logic         ms_rsp_valid_i,
    input dgn_job_rsp_t ms_rsp_i,
    input logic         ms_xor_commit_i
);

  localparam int unsigned DEPTH = TAGS;  // every dispatch queue holds all tags, a power of two
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COPY_W = $clog2(3 * DEPTH + 5);  // every queue entry and register
  // Identifiers are only compared, so one value more than tags gives every pattern of matches
  // between an abort and the jobs in flight.
  localparam int unsigned CID_VALUES = TAGS + 1;

  dgn_eng_status_t status;
  logic            fp_cmd_valid;
  dgn_fp_cmd_t     fp_cmd;
  logic            fp_rsp_ready;
  logic            enc_cmd_valid;
  dgn_enc_cmd_t    enc_cmd;
  logic            enc_rsp_ready;
  logic            ms_cmd_valid;
  dgn_ms_cmd_t     ms_cmd;
  logic            ms_rsp_ready;
  logic            use_inc;
  logic            use_dec;

  // The fetch, the completion writer and the descriptor store are cut out, so the entries,
  // the retirements and the descriptor words are free. The ring read port is free as well,
  // so image lists return in any cycle with any data or error.
  dgn_job_engine u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .resume_i         (resume_i),
      .abort_valid_i    (abort_valid_i),
      .abort_cid_i      (abort_cid_i),
      .status_o         (status),
      .events_o         (),
      .axi_idle_i       (axi_idle_i),
      .slot_cfg_i       (slot_cfg_i),
      .slot_status_i    (slot_status_i),
      .use_inc_valid_o  (use_inc),
      .use_inc_slot_o   (),
      .use_dec_valid_o  (use_dec),
      .use_dec_slot_o   (),
      .rd_req_valid_o   (),
      .rd_req_o         (),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_beat_valid_i  (rd_beat_valid_i),
      .rd_beat_i        (rd_beat_i),
      .rd_beat_ready_o  (),
      .wr_req_valid_o   (),
      .wr_req_o         (),
      .wr_req_ready_i   (1'b1),
      .wr_beat_valid_o  (),
      .wr_beat_o        (),
      .wr_beat_ready_i  (1'b1),
      .wr_rsp_valid_i   (1'b0),
      .wr_rsp_err_i     (1'b0),
      .wr_rsp_ready_o   (),
      .fp_cmd_valid_o   (fp_cmd_valid),
      .fp_cmd_o         (fp_cmd),
      .fp_cmd_ready_i   (fp_cmd_ready_i),
      .fp_rsp_valid_i   (fp_rsp_valid_i),
      .fp_rsp_i         (fp_rsp_i),
      .fp_rsp_ready_o   (fp_rsp_ready),
      .enc_cmd_valid_o  (enc_cmd_valid),
      .enc_cmd_o        (enc_cmd),
      .enc_cmd_ready_i  (enc_cmd_ready_i),
      .enc_rsp_valid_i  (enc_rsp_valid_i),
      .enc_rsp_i        (enc_rsp_i),
      .enc_rsp_ready_o  (enc_rsp_ready),
      .ms_cmd_valid_o   (ms_cmd_valid),
      .ms_cmd_o         (ms_cmd),
      .ms_cmd_ready_i   (ms_cmd_ready_i),
      .ms_rsp_valid_i   (ms_rsp_valid_i),
      .ms_rsp_i         (ms_rsp_i),
      .ms_rsp_ready_o   (ms_rsp_ready),
      .ms_xor_commit_i  (ms_xor_commit_i),
      .abort_tag_valid_o(),
      .abort_tag_o      ()
  );

  // SHADOW OF EVERY TAG
  logic [TAGS-1:0]            busy_s;
  logic [TAGS-1:0]            done_s;
  logic [TAGS-1:0]            queued_s;
  logic [TAGS-1:0]            at_fp_s;
  logic [TAGS-1:0]            at_enc_s;
  logic [TAGS-1:0]            at_ms_s;
  logic [TAGS-1:0]            aborted_s;
  logic [TAGS-1:0][CID_W-1:0] cid_s;
  logic [TAGS-1:0]            est_s;
  logic [TAGS-1:0][NIMG_W-1:0] nimg_s;
  logic [TAGS-1:0][NIMG_W-1:0] sent_s;
  logic [TAGS-1:0]            xor_s;
  logic [TAGS-1:0]            locked_s;

  dgn_job_engine_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .free_valid_i   (u_dut.free_valid),
      .free_tag_i     (u_dut.free_tag),
      .alloc_i        (u_dut.alloc),
      .alloc_now_i    (u_dut.entry_now),
      .alloc_cid_i    (u_dut.entry_cid),
      .alloc_est_i    (u_dut.entry_estimate),
      .alloc_nimg_i   (u_dut.entry_nimg),
      .alloc_xor_i    (u_dut.entry_xor),
      .use_inc_i      (use_inc),
      .use_dec_i      (use_dec),
      .abort_valid_i  (abort_valid_i),
      .abort_cid_i    (abort_cid_i),
      .fp_start_i     (fp_cmd_valid && fp_cmd_ready_i),
      .fp_start_tag_i (fp_cmd.tag),
      .fp_start_est_i (fp_cmd.estimate),
      .fp_start_idx_i (fp_cmd.img_idx),
      .fp_start_last_i(fp_cmd.img_last),
      .enc_start_i    (enc_cmd_valid && enc_cmd_ready_i),
      .enc_start_tag_i(enc_cmd.tag),
      .ms_start_i     (ms_cmd_valid && ms_cmd_ready_i),
      .ms_start_tag_i (ms_cmd.tag),
      .fp_rsp_valid_i (fp_rsp_valid_i && fp_rsp_ready),
      .fp_rsp_i       (fp_rsp_i),
      .enc_rsp_valid_i(enc_rsp_valid_i),
      .enc_rsp_ready_i(enc_rsp_ready),
      .enc_rsp_i      (enc_rsp_i),
      .ms_rsp_valid_i (ms_rsp_valid_i),
      .ms_rsp_ready_i (ms_rsp_ready),
      .ms_rsp_i       (ms_rsp_i),
      .xor_commit_i   (ms_xor_commit_i),
      .xor_commit_tag_i(u_dut.ms_tag),
      .est_done_i     (u_dut.est_take),
      .est_done_tag_i (u_dut.est_done_tag),
      .est_done_status_i(u_dut.est_done_status),
      .escalate_i     (u_dut.escalate),
      .push_valid_i   (u_dut.push_valid),
      .push_tag_i     (u_dut.push_rsp.tag),
      .push_status_i  (u_dut.push_rsp.status),
      .push_stage_i   (u_dut.push_stage),
      .retire_valid_i (u_dut.retire_valid),
      .retire_tag_i   (u_dut.retire_tag),
      .queued_i       (u_dut.queued),
      .busy_o         (busy_s),
      .done_o         (done_s),
      .queued_o       (queued_s),
      .at_fp_o        (at_fp_s),
      .at_enc_o       (at_enc_s),
      .at_ms_o        (at_ms_s),
      .aborted_o      (aborted_s),
      .cid_o          (cid_s),
      .est_o          (est_s),
      .nimg_o         (nimg_s),
      .sent_o         (sent_s),
      .xor_o          (xor_s),
      .locked_o       (locked_s)
  );

  // CORRECTED ONLY FROM A STAGE
  // A completion is OK only as the response of a unit that said OK, which for a decode is a
  // decoder stage and otherwise the encoder. The engine's OkFromStage_A states it in
  // simulation.
  logic prop_ok;
  assign prop_ok = !(u_dut.push_valid && u_dut.push_rsp.status == ST_OK) ||
      (fp_rsp_valid_i ? fp_rsp_i.status == ST_OK && fp_rsp_i.tag == u_dut.push_rsp.tag :
       ms_rsp_valid_i ? ms_rsp_i.status == ST_OK && ms_rsp_i.tag == u_dut.push_rsp.tag :
       enc_rsp_valid_i && enc_rsp_i.status == ST_OK && enc_rsp_i.tag == u_dut.push_rsp.tag);

  // JOBS HELD BY THE DISPATCH
  // Copies of each tag in the three queues, the descriptor read and the command registers.
  // The count of all of them is checked in simulation too, the copies only here.
  logic [DEPTH-1:0]            fp_live;
  logic [DEPTH-1:0]            enc_live;
  logic [DEPTH-1:0]            ms_live;
  logic [DEPTH-1:0][TAG_W-1:0] fp_entry;
  logic [DEPTH-1:0][TAG_W-1:0] enc_entry;
  logic [DEPTH-1:0][TAG_W-1:0] ms_entry;
  logic [ TAGS-1:0]            held_once;
  logic                        room;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      fp_live[i] = PTR_W'(PTR_W'(i) - u_dut.u_dispatch.u_fp_queue.rd_ptr_q) <
          u_dut.u_dispatch.u_fp_queue.count_q;
      enc_live[i] = PTR_W'(PTR_W'(i) - u_dut.u_dispatch.u_enc_queue.rd_ptr_q) <
          u_dut.u_dispatch.u_enc_queue.count_q;
      ms_live[i] = PTR_W'(PTR_W'(i) - u_dut.u_dispatch.u_ms_queue.rd_ptr_q) <
          u_dut.u_dispatch.u_ms_queue.count_q;
      fp_entry[i] = u_dut.u_dispatch.u_fp_queue.mem_q[i];
      enc_entry[i] = u_dut.u_dispatch.u_enc_queue.mem_q[i];
      ms_entry[i] = u_dut.u_dispatch.u_ms_queue.mem_q[i][TAG_W:1];
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      logic [COPY_W-1:0] copies;
      copies =
          COPY_W'(u_dut.u_dispatch.read_valid_q && u_dut.u_dispatch.read_tag_q == TAG_W'(t)) +
          COPY_W'(u_dut.u_dispatch.fp_valid_q && fp_cmd.tag == TAG_W'(t) &&
                  !(fp_cmd.estimate && fp_cmd.img_idx != '0)) +
          COPY_W'(u_dut.u_dispatch.est_state_q != '0 &&
                  fp_cmd.tag == TAG_W'(t)) +
          COPY_W'(u_dut.u_dispatch.enc_valid_q && enc_cmd.tag == TAG_W'(t)) +
          COPY_W'(u_dut.u_dispatch.ms_valid_q && ms_cmd.tag == TAG_W'(t));
      for (int i = 0; i < DEPTH; i++) begin
        copies = copies + COPY_W'(fp_live[i] && fp_entry[i] == TAG_W'(t)) +
            COPY_W'(enc_live[i] && enc_entry[i] == TAG_W'(t)) +
            COPY_W'(ms_live[i] && ms_entry[i] == TAG_W'(t));
      end
      held_once[t] = copies == COPY_W'(queued_s[t]);
    end
  end

  // Every job entering a queue finds room, as the dispatch's queue room assertions state
  // in simulation
  assign room = !(u_dut.u_dispatch.fp_push && !u_dut.u_dispatch.fp_push_ready) &&
      !(u_dut.u_dispatch.enc_push && !u_dut.u_dispatch.enc_push_ready) &&
      !(u_dut.u_dispatch.ms_push && !u_dut.u_dispatch.ms_push_ready);

`ifdef FORMAL
  // Reset in the first cycle
  logic f_started_q = 1'b0;
  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
  end

  // A new abort only once the previous one has been decided, as the registers refuse it
  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
    end
    if (abort_valid_i) begin
      assume (!status.abort_pending);
    end
    assume (abort_cid_i < CID_W'(CID_VALUES));
    assume (u_dut.entry_cid < CID_W'(CID_VALUES));

    // An entry has one opcode, and an estimate that passed its checks has one to five
    // images. The store returns the estimate mark and image count written for the tag, and
    // to min-sum the XOR mark (LAST = 3).
    assume (!(u_dut.entry_encode && u_dut.entry_estimate));
    assume (!(u_dut.entry_xor && (u_dut.entry_encode || u_dut.entry_estimate)));
    if (u_dut.alloc_dispatch && u_dut.entry_estimate) begin
      assume (u_dut.entry_nimg != '0 && u_dut.entry_nimg <= NIMG_W'(IMAGES_MAX));
    end
    if (u_dut.u_dispatch.read_valid_q) begin
      assume (u_dut.u_dispatch.read_desc.estimate == est_s[u_dut.u_dispatch.read_tag_q]);
      if (u_dut.u_dispatch.read_unit_q == 2'd2) begin
        assume (u_dut.u_dispatch.read_xor == xor_s[u_dut.u_dispatch.read_tag_q]);
      end
      if (est_s[u_dut.u_dispatch.read_tag_q]) begin
        assume (u_dut.u_dispatch.read_desc.nimg == nimg_s[u_dut.u_dispatch.read_tag_q]);
      end
    end
  end

  // The estimate at the fast-path head, in the list step (state not idle, encoded 0) or
  // between its images, agrees with the checker
  logic est_step;
  logic est_kept;
  logic fp_kept;
  logic [TAGS-1:0] midway_s;
  always_comb begin
    est_step = u_dut.u_dispatch.est_state_q != '0;
    est_kept = !est_step || (est_s[fp_cmd.tag] && u_dut.u_dispatch.est_nimg_q == nimg_s[fp_cmd.tag] &&
                             sent_s[fp_cmd.tag] == '0 && fp_cmd.estimate && fp_cmd.img_idx == '0 &&
                             fp_cmd.img_last == (nimg_s[fp_cmd.tag] == NIMG_W'(1)));
    fp_kept = !u_dut.u_dispatch.fp_valid_q || (fp_cmd.estimate == est_s[fp_cmd.tag] &&
        (fp_cmd.estimate ?
         fp_cmd.img_idx == sent_s[fp_cmd.tag] && fp_cmd.img_idx < nimg_s[fp_cmd.tag] &&
         u_dut.u_dispatch.est_nimg_q == nimg_s[fp_cmd.tag] &&
         fp_cmd.img_last == (fp_cmd.img_idx + 1'b1 == nimg_s[fp_cmd.tag]) &&
         (fp_cmd.img_idx == '0 || at_fp_s[fp_cmd.tag]) :
         fp_cmd.img_idx == '0 && fp_cmd.img_last));
    for (int t = 0; t < TAGS; t++) begin
      midway_s[t] = busy_s[t] && est_s[t] && sent_s[t] != '0 && sent_s[t] != nimg_s[t];
    end
  end

  // Images handed over: none while queued, some while at the fast path, never more than NIMG
  logic [TAGS-1:0] sent_kept;
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      sent_kept[t] = !(busy_s[t] && est_s[t]) ||
          (nimg_s[t] != '0 && nimg_s[t] <= NIMG_W'(IMAGES_MAX) && sent_s[t] <= nimg_s[t] &&
           (!queued_s[t] || sent_s[t] == '0) && (!at_fp_s[t] || sent_s[t] != '0));
    end
  end

  // Estimates stay on the fast-path side
  logic est_side;
  always_comb begin
    est_side = (est_s & (at_enc_s | at_ms_s)) == '0 &&
        !(u_dut.u_dispatch.enc_valid_q && est_s[enc_cmd.tag]) &&
        !(u_dut.u_dispatch.ms_valid_q && est_s[ms_cmd.tag]) &&
        !(u_dut.u_dispatch.read_valid_q && u_dut.u_dispatch.read_unit_q != '0 &&
          est_s[u_dut.u_dispatch.read_tag_q]);
    for (int i = 0; i < DEPTH; i++) begin
      if ((enc_live[i] && est_s[enc_entry[i]]) || (ms_live[i] && est_s[ms_entry[i]])) begin
        est_side = 1'b0;
      end
    end
  end

  // XOR jobs stay on the min-sum side, hold no use count, and run as XOR commands that
  // never escalate
  logic xor_side;
  logic xor_run;
  always_comb begin
    xor_side = (xor_s & (at_fp_s | at_enc_s | est_s)) == '0 &&
        (xor_s & u_dut.u_job_table.holds_use_q) == '0 &&
        !(u_dut.u_dispatch.fp_valid_q && xor_s[fp_cmd.tag]) &&
        !(u_dut.u_dispatch.enc_valid_q && xor_s[enc_cmd.tag]) &&
        !(u_dut.u_dispatch.est_state_q != '0 && xor_s[fp_cmd.tag]) &&
        !(u_dut.u_dispatch.read_valid_q && u_dut.u_dispatch.read_unit_q != 2'd2 &&
          xor_s[u_dut.u_dispatch.read_tag_q]);
    for (int i = 0; i < DEPTH; i++) begin
      if ((fp_live[i] && xor_s[fp_entry[i]]) || (enc_live[i] && xor_s[enc_entry[i]])) begin
        xor_side = 1'b0;
      end
    end
    xor_run = (!u_dut.u_dispatch.ms_busy_q ||
               (xor_s[u_dut.u_dispatch.run_tag_q] ==
                (u_dut.u_dispatch.run_stage_q == STAGE_XOR) &&
                !(xor_s[u_dut.u_dispatch.run_tag_q] && u_dut.u_dispatch.run_more_q))) &&
        (!u_dut.u_dispatch.ms_valid_q ||
         (xor_s[ms_cmd.tag] == (ms_cmd.stage == STAGE_XOR) &&
          !(xor_s[ms_cmd.tag] && u_dut.u_dispatch.ms_more_q))) &&
        (locked_s & ~(xor_s & (at_ms_s | done_s))) == '0;
  end

  logic [TAGS-1:0] ms_run;
  logic [TAGS-1:0] cid_kept;
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      cid_kept[t] = !busy_s[t] || u_dut.u_job_table.cid_q[t] == cid_s[t];
    end
    ms_run = '0;
    if (u_dut.u_dispatch.ms_busy_q) begin
      ms_run[u_dut.u_dispatch.run_tag_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ok_f : assert (prop_ok);
      held_h : assert (&held_once);
      room_f : assert (room);

      // Induction helpers: the table and the dispatch agree with the shadow
      busy_h : assert (u_dut.u_job_table.busy_q == busy_s);
      committed_h : assert (u_dut.u_job_table.committed_q == (done_s | locked_s));
      aborted_h : assert (u_dut.u_job_table.aborted_q == aborted_s);
      free_h : assert (u_dut.u_job_table.free_valid_q == !(&busy_s));
      free_tag_h : assert (!u_dut.u_job_table.free_valid_q ||
                           !busy_s[u_dut.u_job_table.free_tag_q]);
      ms_run_h : assert (ms_run == at_ms_s);
      est_h : assert (est_kept);
      fp_cmd_h : assert (fp_kept);
      est_side_h : assert (est_side);
      sent_h : assert (&sent_kept);
      midway_h : assert (midway_s == '0 || (u_dut.u_dispatch.fp_valid_q &&
                                           midway_s == TAGS'(1) << fp_cmd.tag));
      cid_h : assert (&cid_kept);
      xor_side_h : assert (xor_side);
      xor_run_h : assert (xor_run);
      fp_ptr_h : assert (u_dut.u_dispatch.u_fp_queue.wr_ptr_q == PTR_W'(
          (int'(u_dut.u_dispatch.u_fp_queue.rd_ptr_q) +
           int'(u_dut.u_dispatch.u_fp_queue.count_q)) % DEPTH));
      enc_ptr_h : assert (u_dut.u_dispatch.u_enc_queue.wr_ptr_q == PTR_W'(
          (int'(u_dut.u_dispatch.u_enc_queue.rd_ptr_q) +
           int'(u_dut.u_dispatch.u_enc_queue.count_q)) % DEPTH));
      ms_ptr_h : assert (u_dut.u_dispatch.u_ms_queue.wr_ptr_q == PTR_W'(
          (int'(u_dut.u_dispatch.u_ms_queue.rd_ptr_q) +
           int'(u_dut.u_dispatch.u_ms_queue.count_q)) % DEPTH));
      fp_count_h : assert (u_dut.u_dispatch.u_fp_queue.count_q <= DEPTH);
      enc_count_h : assert (u_dut.u_dispatch.u_enc_queue.count_q <= DEPTH);
      ms_count_h : assert (u_dut.u_dispatch.u_ms_queue.count_q <= DEPTH);
    end
  end

  // Reachability: an aborted job at its commit, an escalation, all tags busy, a tag taken
  // again, a queued job handed over after its abort, a list read, its error, a bad list, an
  // abort met during the list read, and an estimate answered ESTIMATED
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      aborted_commit_c : cover (u_dut.push_valid && u_dut.commit_valid && u_dut.commit_aborted);
      escalate_soft_c : cover (u_dut.escalate && u_dut.rsp_from_ms);
      all_busy_c : cover (&busy_s);
      reuse_c : cover (u_dut.retire_valid && u_dut.alloc && u_dut.entry_now);
      aborted_start_c : cover (ms_cmd_valid && ms_cmd_ready_i && aborted_s[ms_cmd.tag]);
      list_read_c : cover (u_dut.list_fire);
      list_error_c : cover (u_dut.est_take && u_dut.est_done_status == ST_READ_ERROR);
      list_bad_c : cover (u_dut.est_take && u_dut.est_done_status == ST_BAD_DESC);
      list_abort_c : cover (u_dut.list_wait && u_dut.est_aborted);
      estimated_c : cover (u_dut.push_valid && u_dut.push_rsp.status == ST_ESTIMATED);
      xor_ok_c : cover (u_dut.push_valid && u_dut.commit_valid && xor_s[u_dut.commit_tag] &&
                        locked_s[u_dut.commit_tag] && u_dut.push_rsp.status == ST_OK);
      xor_late_c : cover (abort_valid_i && u_dut.u_job_table.late_hit != '0 &&
                          (u_dut.u_job_table.late_hit & ~locked_s) == '0);
      xor_at_commit_c : cover (abort_valid_i && ms_xor_commit_i &&
                               u_dut.u_job_table.cid_q[u_dut.ms_tag] == abort_cid_i);
      xor_aborted_c : cover (u_dut.push_valid && u_dut.commit_valid && xor_s[u_dut.commit_tag] &&
                             aborted_s[u_dut.commit_tag]);
    end
  end
`endif

endmodule
