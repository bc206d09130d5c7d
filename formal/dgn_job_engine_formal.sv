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

    input logic         fp_cmd_ready_i,
    input logic         fp_rsp_valid_i,
    input dgn_job_rsp_t fp_rsp_i,
    input logic         enc_cmd_ready_i,
    input logic         enc_rsp_valid_i,
    input dgn_job_rsp_t enc_rsp_i,
    input logic         ms_cmd_ready_i,
    input logic         ms_rsp_valid_i,
    input dgn_job_rsp_t ms_rsp_i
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

  // The fetch, the completion writer and the descriptor store are cut out, so the entries,
  // the retirements and the descriptor words are free.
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
      .use_inc_valid_o  (),
      .use_inc_slot_o   (),
      .use_dec_valid_o  (),
      .use_dec_slot_o   (),
      .rd_req_valid_o   (),
      .rd_req_o         (),
      .rd_req_ready_i   (1'b1),
      .rd_beat_valid_i  (1'b0),
      .rd_beat_i        ('0),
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

  dgn_job_engine_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .free_valid_i   (u_dut.free_valid),
      .free_tag_i     (u_dut.free_tag),
      .alloc_i        (u_dut.alloc),
      .alloc_now_i    (u_dut.entry_now),
      .alloc_cid_i    (u_dut.entry_cid),
      .abort_valid_i  (abort_valid_i),
      .abort_cid_i    (abort_cid_i),
      .fp_start_i     (fp_cmd_valid && fp_cmd_ready_i),
      .fp_start_tag_i (fp_cmd.tag),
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
      .escalate_i     (u_dut.escalate),
      .push_valid_i   (u_dut.push_valid),
      .push_tag_i     (u_dut.push_rsp.tag),
      .push_status_i  (u_dut.push_rsp.status),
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
      .cid_o          (cid_s)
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
          COPY_W'(u_dut.u_dispatch.fp_valid_q && fp_cmd.tag == TAG_W'(t)) +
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
      committed_h : assert (u_dut.u_job_table.committed_q == done_s);
      aborted_h : assert (u_dut.u_job_table.aborted_q == aborted_s);
      free_h : assert (u_dut.u_job_table.free_valid_q == !(&busy_s));
      free_tag_h : assert (!u_dut.u_job_table.free_valid_q ||
                           !busy_s[u_dut.u_job_table.free_tag_q]);
      ms_run_h : assert (ms_run == at_ms_s);
      cid_h : assert (&cid_kept);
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
  // again, a queued job handed over after its abort
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      aborted_commit_c : cover (u_dut.push_valid && u_dut.commit_valid && u_dut.commit_aborted);
      escalate_soft_c : cover (u_dut.escalate && u_dut.rsp_from_ms);
      all_busy_c : cover (&busy_s);
      reuse_c : cover (u_dut.retire_valid && u_dut.alloc && u_dut.entry_now);
      aborted_start_c : cover (ms_cmd_valid && ms_cmd_ready_i && aborted_s[ms_cmd.tag]);
    end
  end
`endif

endmodule
