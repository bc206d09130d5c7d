// Min-sum shell: stage control, input passes, output and count passes, and the response.

`include "dgn_assert.svh"

module dgn_ms_shell
  import dgn_pkg::*;
#(
    parameter int unsigned OUT_CREDITS = 4  // decision FIFO entries and sequencer credits
) (
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Job engine
    input  logic                     cmd_valid_i,
    input  dgn_ms_cmd_t              cmd_i,
    output logic                     cmd_ready_o,
    output logic                     rsp_valid_o,
    output dgn_job_rsp_t             rsp_o,
    input  logic                     rsp_ready_i,
    input  logic                     abort_tag_valid_i,
    input  logic         [TAG_W-1:0] abort_tag_i,
    output logic                     rsp_xor_o,
    output logic                     xor_commit_o,

    // Read client
    output logic       rd_req_valid_o,
    output dgn_xfer_t  rd_req_o,
    input  logic       rd_req_ready_i,
    input  logic       rd_beat_valid_i,
    input  dgn_rbeat_t rd_beat_i,
    output logic       rd_beat_ready_o,

    // Write client
    output logic       wr_req_valid_o,
    output dgn_xfer_t  wr_req_o,
    input  logic       wr_req_ready_i,
    output logic       wr_beat_valid_o,
    output dgn_wbeat_t wr_beat_o,
    input  logic       wr_beat_ready_i,
    input  logic       wr_rsp_valid_i,
    input  logic       wr_rsp_err_i,
    output logic       wr_rsp_ready_o,

    // Layer sequencer
    output logic                        seq_start_o,
    output logic           [SLOT_W-1:0] seq_slot_o,
    output logic           [  MB_W-1:0] seq_mb_o,
    output dgn_geom_t                   seq_geom_o,
    output logic           [ITER_W-1:0] seq_cap_o,
    input  logic                        seq_view_done_i,
    output logic                        seq_decode_o,
    output dgn_ms_op_e                  seq_pass_o,
    input  logic                        seq_decode_done_i,
    input  dgn_ms_result_t              seq_result_i,
    output logic                        seq_out_pass_o,
    output logic                        seq_out_all_o,
    output logic                        seq_out_free_o,
    output logic                        seq_abort_o,
    input  logic                        seq_busy_i,

    // Datapath
    output logic [ MS_OFFSET_W-1:0] offset_o,
    input  logic                    dec_valid_i,
    input  logic [       COL_W-1:0] dec_col_i,
    input  logic [           Z-1:0] dec_bits_i,
    output logic                    app_re_o,
    output logic [       COL_W-1:0] app_raddr_o,
    input  logic [APP_COUNTS_W-1:0] app_rdata_i,
    output logic                    app_we_o,
    output logic [       COL_W-1:0] app_waddr_o,
    output logic [     Z*APP_W-1:0] app_wdata_o,
    input  logic                    datapath_idle_i,
    output logic [    COL_W-1:0]    partial_col_o,
    output logic [MQ_TAIL_W-1:0]    partial_tail_o,

    output logic busy_o
);

  localparam logic [COL_W-1:0] ColP0 = COL_W'(KB);

  // SUB-UNIT WIRES
  dgn_ms_state_e             state_q;
  dgn_ms_state_e             state_d;
  logic                      accept;
  logic                      list_needed;
  dgn_ms_job_t               job;
  logic          [COL_W-1:0] last_info;
  logic          [COL_W-1:0] last_parity;
  logic                      aborted;
  logic                      list_beat;
  logic                      check_bad;
  logic                      check_last;
  logic                      bad_desc;
  logic                      rd_err;
  logic                      reads_stopped;
  logic                      inputs_done;
  logic                      reads_idle;
  logic                      col_valid;
  dgn_col_t                  col;
  logic                      pass_count;
  logic                      decisions_valid;
  logic                      out_start;
  logic                      out_phase;
  logic                      count_done;
  logic                      writes_idle;
  logic                      count_start_q;
  logic                      decode_pulse;
  logic                      xor_cmd;
  logic                      xor_enter;
  logic                      committed_q;
  logic                      out_free;
  logic                      dec_room;
  logic                      app_re;
  logic          [COL_W-1:0] app_raddr;
  logic                      dec_valid;
  logic          [    Z-1:0] dec_bits;
  logic                      reread;
  dgn_ms_op_e                pass_q;  // the sequencer pass of the stage's next decode
  logic                      pp_ran_q;
  logic          [PP_WEIGHT_W-1:0] pp_weight_q;

  assign cmd_ready_o = state_q == MS_IDLE;
  assign accept = cmd_valid_i && cmd_ready_o;
  assign xor_cmd = cmd_i.stage == STAGE_XOR;

  // INTAKE AND INPUT PASSES
  dgn_ms_intake u_intake (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .state_i          (state_q),
      .count_start_i    (count_start_q),
      .committed_i      (xor_enter || committed_q),
      .reread_i         (reread),
      .list_needed_o    (list_needed),
      .list_beat_o      (list_beat),
      .check_bad_o      (check_bad),
      .check_last_o     (check_last),
      .inputs_done_o    (inputs_done),
      .reads_stopped_o  (reads_stopped),
      .reads_idle_o     (reads_idle),
      .aborted_o        (aborted),
      .bad_desc_o       (bad_desc),
      .rd_err_o         (rd_err),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_i            (cmd_i),
      .abort_tag_valid_i(abort_tag_valid_i),
      .abort_tag_i      (abort_tag_i),
      .job_o            (job),
      .last_info_o      (last_info),
      .last_parity_o    (last_parity),
      .rd_req_valid_o   (rd_req_valid_o),
      .rd_req_o         (rd_req_o),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_beat_valid_i  (rd_beat_valid_i),
      .rd_beat_i        (rd_beat_i),
      .rd_beat_ready_o  (rd_beat_ready_o),
      .col_valid_o      (col_valid),
      .col_o            (col),
      .pass_count_o     (pass_count),
      .decisions_valid_i(decisions_valid),
      .app_re_o         (app_re),
      .app_raddr_o      (app_raddr),
      .app_rdata_i      (app_rdata_i),
      .app_we_o         (app_we_o),
      .app_waddr_o      (app_waddr_o),
      .app_wdata_o      (app_wdata_o)
  );

  // DECODE
  logic decode_sent_q;
  logic decode_good;
  logic output_enter;
  logic pass_done;
  logic pass_next;

  assign decode_pulse = (state_q == MS_DECODE) && !decode_sent_q && !aborted && seq_view_done_i
      && !seq_busy_i && datapath_idle_i;
  assign decode_good = seq_result_i.converged && !seq_result_i.aborted && !aborted;
  assign output_enter = (state_q == MS_DECODE) && seq_decode_done_i && decode_good
      && (pass_q == MS_OP_ITER);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_sent_q <= 1'b0;
    end else if (accept) begin
      decode_sent_q <= 1'b0;
    end else if (decode_pulse) begin
      decode_sent_q <= 1'b1;
    end else if (pass_next || reread) begin
      decode_sent_q <= 1'b0;
    end
  end

  // POST-PROCESSOR
  // A last stage that fails at its cap with a small weight lists its unsatisfied checks, reads
  // its images again with the sequencer restarted, erases the listed checks' bits and decodes
  // once more.
  logic [PP_WEIGHT_W-1:0] pp_wmax_q;  // 0 when the stage does not post-process
  logic [     ITER_W-1:0] pp_cap_q;
  logic                   pp_start;
  logic                   pass_stopped;

  assign pass_done = (state_q == MS_DECODE) && seq_decode_done_i;
  assign pass_stopped = aborted || seq_result_i.aborted;
  assign pp_start = pass_done && (pass_q == MS_OP_ITER) && !pp_ran_q && !pass_stopped
      && !seq_result_i.converged && (seq_result_i.synd_weight != '0)
      && (seq_result_i.synd_weight <= SYND_WEIGHT_W'(pp_wmax_q));
  assign reread = pass_done && (pass_q == MS_OP_CHECK) && !pass_stopped;
  assign pass_next = pp_start || (pass_done && (pass_q == MS_OP_ERASE) && !pass_stopped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pp_wmax_q   <= '0;
      pp_cap_q    <= '0;
      pass_q      <= MS_OP_ITER;
      pp_ran_q    <= 1'b0;
      pp_weight_q <= '0;
    end else begin
      if (accept) begin
        pp_wmax_q   <= (cmd_i.pp && !xor_cmd) ? cmd_i.pp_wmax : '0;
        pp_cap_q    <= cmd_i.pp_cap;
        pass_q      <= MS_OP_ITER;
        pp_ran_q    <= 1'b0;
        pp_weight_q <= '0;
      end else if (pp_start) begin
        pass_q      <= MS_OP_CHECK;
        pp_ran_q    <= 1'b1;
        pp_weight_q <= PP_WEIGHT_W'(seq_result_i.synd_weight);
      end else if (reread) begin
        pass_q <= MS_OP_ERASE;
      end else if (pass_next) begin
        pass_q <= MS_OP_ITER;
      end
    end
  end

  // XOR JOB
  // Its output pass commits the job, so aborts are ignored from that cycle on. The
  // accumulator columns go from the APP memory straight into the decision FIFO. A read is
  // issued only while two entries are free, because the previous read may still be due.
  logic             out_read;
  logic             out_push_q;
  logic [COL_W-1:0] out_col_q;
  logic [COL_W-1:0] out_col_d;
  logic             out_left_q;  // XOR output pass with columns left to read
  logic             out_left_d;

  assign xor_enter = (state_q == MS_INPUT) && job.xor_job && inputs_done && !reads_stopped;
  assign out_read  = out_left_q && dec_room;

  always_comb begin
    out_col_d = out_col_q;
    if (accept) begin
      out_col_d = '0;
    end else if (out_read) begin
      out_col_d = out_col_q + COL_W'(1);
    end
  end

  // The column compare is made a cycle ahead, so that the read enable and address of the
  // APP memory leave the shell a few gates after registers. The job and last_info hold while
  // the next state is MS_OUTPUT, because a command is accepted only in MS_IDLE.
  assign out_left_d = (state_d == MS_OUTPUT) && job.xor_job && (out_col_d <= last_info);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= 1'b0;
      out_push_q  <= 1'b0;
      out_col_q   <= '0;
      out_left_q  <= 1'b0;
    end else begin
      if (accept) begin
        committed_q <= 1'b0;
      end else if (xor_enter) begin
        committed_q <= 1'b1;
      end
      out_push_q <= out_read;
      out_col_q  <= out_col_d;
      out_left_q <= out_left_d;
    end
  end

  always_comb begin
    dec_bits = dec_bits_i;
    if (out_push_q) begin
      for (int lane = 0; lane < Z; lane++) begin
        dec_bits[lane] = app_rdata_i[lane*REGION_W];
      end
    end
  end

  assign dec_valid   = dec_valid_i || out_push_q;
  assign app_re_o    = app_re || out_read;
  assign app_raddr_o = out_read ? out_col_q : app_raddr;

  // OUTPUT AND COUNT PASSES
  logic drained;

  assign drained = reads_idle && writes_idle && (seq_view_done_i || job.xor_job);

  dgn_ms_output #(
      .OUT_CREDITS(OUT_CREDITS)
  ) u_output (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .state_i          (state_q),
      .cmd_valid_i      (cmd_valid_i),
      .drained_i        (drained),
      .output_start_i   (output_enter || xor_enter),
      .count_start_i    (count_start_q),
      .out_start_o      (out_start),
      .out_phase_o      (out_phase),
      .out_free_o       (out_free),
      .dec_room_o       (dec_room),
      .count_done_o     (count_done),
      .writes_idle_o    (writes_idle),
      .last_info_i      (last_info),
      .last_parity_i    (last_parity),
      .job_i            (job),
      .aborted_i        (aborted),
      .bad_desc_i       (bad_desc),
      .rd_err_i         (rd_err),
      .decode_done_i    (seq_decode_done_i),
      .result_i         (seq_result_i),
      .pp_i             (pp_ran_q),
      .pp_weight_i      (pp_weight_q),
      .dec_valid_i      (dec_valid),
      .dec_bits_i       (dec_bits),
      .col_valid_i      (col_valid),
      .col_i            (col),
      .pass_count_i     (pass_count),
      .decisions_valid_o(decisions_valid),
      .wr_req_valid_o   (wr_req_valid_o),
      .wr_req_o         (wr_req_o),
      .wr_req_ready_i   (wr_req_ready_i),
      .wr_beat_valid_o  (wr_beat_valid_o),
      .wr_beat_o        (wr_beat_o),
      .wr_beat_ready_i  (wr_beat_ready_i),
      .wr_rsp_valid_i   (wr_rsp_valid_i),
      .wr_rsp_err_i     (wr_rsp_err_i),
      .wr_rsp_ready_o   (wr_rsp_ready_o),
      .rsp_o            (rsp_o)
  );

  // STAGE CONTROL
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      MS_IDLE: begin
        if (accept) begin
          state_d = list_needed ? MS_LIST : MS_INPUT;
        end
      end
      MS_LIST: begin
        if (list_beat) begin
          state_d = (rd_beat_i.err || aborted) ? MS_FINISH : MS_CHECK;
        end
      end
      MS_CHECK: begin
        if (check_bad || aborted) begin
          state_d = MS_FINISH;
        end else if (check_last) begin
          state_d = MS_INPUT;
        end
      end
      MS_INPUT: begin
        if (inputs_done) begin
          if (reads_stopped) begin
            state_d = MS_FINISH;
          end else begin
            state_d = job.xor_job ? MS_OUTPUT : MS_DECODE;
          end
        end
      end
      MS_DECODE: begin
        if (reread) begin
          state_d = MS_INPUT;
        end else if (pass_next) begin
          state_d = MS_DECODE;
        end else if (seq_decode_done_i) begin
          state_d = (decode_good && (pass_q == MS_OP_ITER)) ? MS_OUTPUT : MS_FINISH;
        end else if (aborted && !decode_sent_q) begin
          state_d = MS_FINISH;
        end
      end
      MS_OUTPUT: begin
        if (!out_phase) begin
          state_d = (aborted || job.xor_job) ? MS_FINISH : MS_COUNT;
        end
      end
      MS_COUNT: begin
        if (count_done) begin
          state_d = MS_FINISH;
        end
      end
      MS_FINISH: begin
        if (drained) begin
          state_d = MS_RESPOND;
        end
      end
      MS_RESPOND: begin
        if (rsp_ready_i) begin
          state_d = MS_IDLE;
        end
      end
      default: begin
        state_d = MS_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= MS_IDLE;
      count_start_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      count_start_q <= (state_q == MS_OUTPUT) && (state_d == MS_COUNT);
    end
  end

  assign busy_o       = state_q != MS_IDLE;
  assign rsp_xor_o    = job.xor_job;
  assign xor_commit_o = xor_enter;
  assign rsp_valid_o  = state_q == MS_RESPOND;

  // SEQUENCER START
  // The sequencer starts the cycle after acceptance from the held command, so its start does
  // not wait on the command's fields in the cycle they arrive.
  logic seq_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_start_q <= 1'b0;
    end else begin
      seq_start_q <= (accept && !xor_cmd) || reread;
    end
  end

  // SEQUENCER AND DATAPATH
  // An XOR job leaves the sequencer idle.
  assign seq_start_o    = seq_start_q;
  assign seq_slot_o     = job.slot;
  assign seq_mb_o       = job.mb;
  assign seq_geom_o     = job.geom;
  assign seq_cap_o      = pp_ran_q ? pp_cap_q : job.cap;
  assign seq_decode_o   = decode_pulse;
  assign seq_pass_o     = pass_q;
  assign seq_out_pass_o = (out_start && !job.xor_job) || count_start_q;
  assign seq_out_free_o = out_free && !job.xor_job;
  assign seq_out_all_o  = count_start_q;
  assign seq_abort_o    = aborted && (state_q == MS_DECODE);
  assign offset_o       = job.offset;
  assign partial_col_o  = last_info;
  assign partial_tail_o = job.geom.mq[MQ_TAIL_W-1:0];

  logic unused_signals;
  assign unused_signals = ^{dec_col_i};

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(CmdReadyKnown_A, cmd_ready_o)
  `DGN_ASSERT_KNOWN(RspValidKnown_A, rsp_valid_o)
  `DGN_ASSERT_HANDSHAKE(CmdHandshake_A, cmd_valid_i, cmd_ready_o, cmd_i)
  `DGN_ASSERT_HANDSHAKE(RspHandshake_A, rsp_valid_o, rsp_ready_i, rsp_o)

  // Passes
  `DGN_ASSERT_NEVER(AppWriteWhileBusy_A, app_we_o && !datapath_idle_i)
  `DGN_ASSERT(DecodeAfterView_A, decode_pulse |-> seq_view_done_i)
  `DGN_ASSERT(
      FailedAtCap_A,
      (seq_decode_done_i && !seq_result_i.converged && !seq_result_i.aborted && (pass_q == MS_OP_ITER)) |-> (seq_result_i.iterations == ITER_COUNT_W'(pp_ran_q ? pp_cap_q : job.cap)))
  `DGN_ASSERT(DecodeDoneExpected_A, seq_decode_done_i |-> ((state_q == MS_DECODE) && decode_sent_q))

  // One response per command
  logic owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
    end else if (accept) begin
      owed_q <= 1'b1;
    end else if (rsp_valid_o && rsp_ready_i) begin
      owed_q <= 1'b0;
    end
  end

  `DGN_ASSERT(ResponseOwed_A, rsp_valid_o |-> owed_q)
  `DGN_ASSERT_NEVER(AcceptWhileOwed_A, accept && owed_q)

`ifndef SYNTHESIS
  // Decisions arrive in column order
  logic [COL_W-1:0] push_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_col_q <= '0;
    end else if (out_start || count_start_q) begin
      push_col_q <= '0;
    end else if (dec_valid_i) begin
      push_col_q <= (push_col_q == last_info) ? ColP0 : push_col_q + COL_W'(1);
    end
  end

  `DGN_ASSERT(DecisionOrder_A, dec_valid_i |-> (dec_col_i == push_col_q))
`endif

  // XOR jobs
  `DGN_ASSERT(XorColumnsLeft_A,
              out_left_q == ((state_q == MS_OUTPUT) && job.xor_job && (out_col_q <= last_info)))
  `DGN_ASSERT_NEVER(XorAppReadClash_A, out_read && app_re)
  `DGN_ASSERT(XorCommitOnce_A, xor_commit_o |-> !committed_q)
  `DGN_ASSERT(XorNoSequencer_A, job.xor_job |-> !(seq_decode_o || seq_out_pass_o || seq_out_free_o))
  `DGN_ASSERT(XorAbortIgnored_A, (committed_q && (state_q != MS_IDLE)) |-> !aborted)
  `DGN_ASSERT(XorOutputIdle_A, (out_read || out_push_q) |-> (datapath_idle_i && !dec_valid_i))

  `DGN_COVER(CrcMismatch_C, rsp_valid_o && (rsp_o.status == ST_CRC_MISMATCH))

  // Post-processor
  logic abort_new;

  assign abort_new = abort_tag_valid_i && (abort_tag_i == job.tag) && !aborted;

  `DGN_ASSERT(PpWeightLimit_A,
              (accept && cmd_i.pp && !xor_cmd) |-> (cmd_i.pp_wmax <= PP_WEIGHT_W'(PP_LIST)))
  `DGN_ASSERT(PpCapNotZero_A,
              (accept && cmd_i.pp && !xor_cmd && (cmd_i.pp_wmax != '0)) |-> (cmd_i.pp_cap != '0))
  `DGN_ASSERT(ListHoldsWeight_A, (pass_done && (pass_q == MS_OP_CHECK) && !seq_result_i.aborted)
                                 |-> (seq_result_i.synd_weight == SYND_WEIGHT_W'(pp_weight_q)))
  `DGN_ASSERT(PpOnlyOnce_A, pp_start |-> !pp_ran_q)
  `DGN_ASSERT(PpNotXor_A, pp_ran_q |-> !job.xor_job)
  `DGN_ASSERT(RspPpFields_A, (rsp_valid_o && !rsp_o.pp) |-> (rsp_o.pp_weight == '0))
  `DGN_COVER(PpTrigger_C, pp_start)
  `DGN_COVER(PpRescued_C, rsp_valid_o && rsp_o.pp && (rsp_o.status == ST_OK))
  `DGN_COVER(PpFailed_C, rsp_valid_o && rsp_o.pp && (rsp_o.status == ST_UNCORRECTABLE))
  `DGN_COVER(PpCrcMismatch_C, rsp_valid_o && rsp_o.pp && (rsp_o.status == ST_CRC_MISMATCH))
  `DGN_COVER(PpAbortInList_C, abort_new && (state_q == MS_DECODE) && (pass_q == MS_OP_CHECK))
  `DGN_COVER(PpAbortInReread_C, abort_new && (state_q == MS_INPUT) && pp_ran_q)
  `DGN_COVER(PpAbortInErase_C, abort_new && (state_q == MS_DECODE) && (pass_q == MS_OP_ERASE))
  `DGN_COVER(PpAbortInRedecode_C,
             abort_new && (state_q == MS_DECODE) && (pass_q == MS_OP_ITER) && pp_ran_q)
  `DGN_COVER(XorAbortAfterCommit_C,
             committed_q && (state_q == MS_OUTPUT) && abort_tag_valid_i && (abort_tag_i == job.tag))
  `DGN_COVER(Uncorrectable_C, rsp_valid_o && (rsp_o.status == ST_UNCORRECTABLE))

endmodule
