// Min-sum command intake, image list check and input passes into the APP memory.

`include "dgn_assert.svh"

module dgn_ms_intake
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Stage control
    input  dgn_ms_state_e state_i,
    input  logic          count_start_i,
    input  logic          committed_i,
    input  logic          reread_i,        // the stage's input passes run again
    output logic          list_needed_o,
    output logic          list_beat_o,
    output logic          check_bad_o,
    output logic          check_last_o,
    output logic          inputs_done_o,
    output logic          reads_stopped_o,
    output logic          reads_idle_o,
    output logic          aborted_o,
    output logic          bad_desc_o,
    output logic          rd_err_o,

    // Command
    input  logic                    cmd_valid_i,
    input  dgn_ms_cmd_t             cmd_i,
    input  logic                    abort_tag_valid_i,
    input  logic        [TAG_W-1:0] abort_tag_i,
    output dgn_ms_job_t             job_o,
    output logic        [COL_W-1:0] last_info_o,
    output logic        [COL_W-1:0] last_parity_o,

    // Read client
    output logic       rd_req_valid_o,
    output dgn_xfer_t  rd_req_o,
    input  logic       rd_req_ready_i,
    input  logic       rd_beat_valid_i,
    input  dgn_rbeat_t rd_beat_i,
    output logic       rd_beat_ready_o,

    // Image columns of the count pass
    output logic     col_valid_o,
    output dgn_col_t col_o,
    output logic     pass_count_o,
    input  logic     decisions_valid_i,

    // APP memory
    output logic                    app_re_o,
    output logic [       COL_W-1:0] app_raddr_o,
    input  logic [APP_COUNTS_W-1:0] app_rdata_i,
    output logic                    app_we_o,
    output logic [       COL_W-1:0] app_waddr_o,
    output logic [     Z*APP_W-1:0] app_wdata_o
);

  localparam int unsigned BYTE_IDX_W = $clog2(COL_BYTES);
  localparam int unsigned TAIL_W = 2;  // quadwords of a partial column
  localparam int unsigned LIST_ENTRY_W = 64;
  localparam int unsigned LIST_ENTRIES = IMAGES_MAX - 1;  // images 1 to 4
  localparam int unsigned LIST_IDX_W = $clog2(LIST_ENTRIES);
  localparam int unsigned IMG_ADDR_W = AXI_ADDR_W - BYTE_IDX_W;  // aligned address bits
  localparam int unsigned SPAN_W = IMG_ADDR_W + 2;  // signed beat count, holds DST - L
  localparam int unsigned OPEN_W = 2;  // read transfers in flight, three at most
  localparam logic [COL_W-1:0] ColP0 = COL_W'(KB);

  // INTAKE
  dgn_ms_job_t                    cmd_q;
  logic                           accept;
  logic                           list_needed;
  logic                           xor_cmd;
  logic                           xor_list;
  logic                           abort_at_accept;
  dgn_geom_t                      cmd_geom;
  logic        [        MB_W-1:0] cmd_mb;
  logic                           hard_q;
  logic        [ SRC_COUNT_W-1:0] nimg_q;  // images, or the sources of an XOR job
  logic        [       COL_W-1:0] last_info_q;
  logic        [       COL_W-1:0] last_parity_q;
  logic        [XFER_BEATS_W-1:0] image_beats_q;
  logic        [      TAIL_W-1:0] tail;
  logic                           list_step;
  logic        [  IMG_ADDR_W-1:0] list_next;

  assign accept = cmd_valid_i && (state_i == MS_IDLE);
  assign list_needed = (cmd_i.stage == STAGE_SOFT) && (cmd_i.nimg > NIMG_W'(1));
  assign xor_cmd = cmd_i.stage == STAGE_XOR;
  assign xor_list = xor_cmd && (cmd_i.nsrc > SRC_COUNT_W'(1)) && !abort_at_accept;
  assign tail = cmd_q.geom.mq[TAIL_W-1:0];

  // An XOR job reads information bytes only
  always_comb begin
    cmd_geom = cmd_i.geom;
    cmd_mb   = cmd_i.code.mb;
    if (xor_cmd) begin
      cmd_geom.pq = '0;
      cmd_mb      = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q         <= '0;
      hard_q        <= 1'b0;
      nimg_q        <= '0;
      last_info_q   <= '0;
      last_parity_q <= '0;
      image_beats_q <= '0;
    end else if (accept) begin
      cmd_q <= '{
          tag: cmd_i.tag,
          slot: cmd_i.slot,
          mb: cmd_mb,
          geom: cmd_geom,
          img0: cmd_i.img0,
          dst: cmd_i.dst,
          crc: cmd_i.crc,
          llr: cmd_i.llr,
          cap: cmd_i.cap,
          offset: cmd_i.offset,
          xor_job: xor_cmd,
          check: !xor_cmd || cmd_i.check
      };
      hard_q <= cmd_i.stage == STAGE_HARD;
      if (xor_cmd) begin
        nimg_q <= cmd_i.nsrc;
      end else begin
        nimg_q <= (cmd_i.stage == STAGE_SOFT) ? SRC_COUNT_W'(cmd_i.nimg) : SRC_COUNT_W'(1);
      end
      last_info_q <= info_cols(cmd_i.geom) - COL_W'(1);
      last_parity_q <= ColP0 + COL_W'(cmd_mb) - COL_W'(1);
      image_beats_q <= XFER_BEATS_W'((image_bytes(
          cmd_geom, cmd_mb
      ) + IMAGE_LEN_W'(COL_BYTES - 1)) >> BYTE_IDX_W);
    end else if (list_step) begin
      cmd_q.img0 <= {list_next, {BYTE_IDX_W{1'b0}}};
    end
  end

  assign list_needed_o = list_needed;
  assign job_o         = cmd_q;
  assign last_info_o   = last_info_q;
  assign last_parity_o = last_parity_q;

  // ABORT
  logic aborted_q;
  logic abort_hit;

  assign abort_hit = abort_tag_valid_i && (abort_tag_i == cmd_q.tag)
      && (state_i != MS_IDLE) && (state_i != MS_RESPOND) && !committed_i;
  assign abort_at_accept = abort_tag_valid_i && (abort_tag_i == cmd_i.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
    end else if (accept) begin
      aborted_q <= abort_at_accept;
    end else if (abort_hit) begin
      aborted_q <= 1'b1;
    end
  end

  assign aborted_o = aborted_q;

  // IMAGE LIST
  // Images 1 to 4 are checked one a cycle against the destination once the list is in. Both
  // ranges start on a beat boundary, so the bounds are kept in beats.
  logic        [LIST_ENTRIES-1:0][  IMG_ADDR_W-1:0] list_addr_q;
  logic        [LIST_ENTRIES-1:0]                   list_bad_q;
  logic        [LIST_ENTRIES-1:0][LIST_ENTRY_W-1:0] list_entry;
  logic        [      NIMG_W-1:0]                   check_idx_q;
  logic        [  LIST_IDX_W-1:0]                   check_entry;
  logic        [    IMG_ADDR_W:0]                   dst_last_q;
  logic signed [      SPAN_W-1:0]                   dst_low_q;
  logic                                             list_beat;
  logic                                             list_take;
  logic        [  IMG_ADDR_W-1:0]                   check_addr;
  logic                                             check_below_end;
  logic                                             check_above_low;
  logic                                             check_bad;
  logic                                             check_last;
  logic                                             bad_desc_q;
  logic                                             xor_list_beat;
  logic                                             entries_bad;

  assign list_beat = (state_i == MS_LIST) && rd_beat_valid_i;
  assign list_take = list_beat || xor_list_beat;
  assign check_entry = LIST_IDX_W'(check_idx_q - NIMG_W'(1));
  assign check_addr = list_addr_q[check_entry];
  assign check_below_end = {1'b0, check_addr} <= dst_last_q;
  assign check_above_low = $signed({2'b0, check_addr}) > dst_low_q;
  assign check_bad = list_bad_q[check_entry] || (check_below_end && check_above_low);
  assign check_last = SRC_COUNT_W'(check_idx_q) == nimg_q - SRC_COUNT_W'(1);

  assign list_entry = rd_beat_i.data;

  // The destination bounds settle two cycles after intake, well before the list returns, so
  // they need no enable.
  always_ff @(posedge clk_i) begin
    if (list_take) begin
      for (int j = 0; j < LIST_ENTRIES; j++) begin
        list_addr_q[j] <= list_entry[j][AXI_ADDR_W-1:BYTE_IDX_W];
      end
    end
    dst_last_q <= {1'b0, cmd_q.dst[AXI_ADDR_W-1:BYTE_IDX_W]} + (IMG_ADDR_W + 1)'(last_info_q);
    dst_low_q <= $signed(
        {2'b0, cmd_q.dst[AXI_ADDR_W-1:BYTE_IDX_W]}
    ) - $signed(
        SPAN_W'(image_beats_q)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_bad_q  <= '0;
      check_idx_q <= '0;
      bad_desc_q  <= 1'b0;
    end else begin
      if (accept) begin
        check_idx_q <= NIMG_W'(1);
        bad_desc_q  <= 1'b0;
      end
      if (list_take) begin
        for (int j = 0; j < LIST_ENTRIES; j++) begin
          list_bad_q[j] <= (list_entry[j][BYTE_IDX_W-1:0] != '0)
              || (list_entry[j][LIST_ENTRY_W-1:AXI_ADDR_W] != '0);
        end
      end
      if (state_i == MS_CHECK) begin
        check_idx_q <= check_idx_q + NIMG_W'(1);
        bad_desc_q  <= check_bad;
      end
      if (entries_bad) begin
        bad_desc_q <= 1'b1;
      end
    end
  end

  assign list_beat_o  = list_beat;
  assign check_bad_o  = check_bad;
  assign check_last_o = check_last;
  assign bad_desc_o   = bad_desc_q;

  // READ REQUESTS
  // An image is requested once every earlier image has started its pass, so at most one
  // transfer waits behind the running pass. The transfers of an XOR job follow each other
  // and the read client caps them at two bursts. Each is presented only while the client
  // can take it at once, because a request cannot be withdrawn and an abort must stop
  // every source not yet taken.
  logic                        rd_req_valid_q;
  dgn_xfer_t                   rd_req_q;
  logic      [     OPEN_W-1:0] rd_open_q;
  logic      [SRC_COUNT_W-1:0] img_req_q;
  logic      [SRC_COUNT_W-1:0] img_pass_q;
  logic                        pass_active_q;
  logic                        pass_count_q;
  logic                        rd_err_q;
  logic                        reads_stopped;
  logic                        req_free;
  logic                        issue_image;
  logic                        issue_list;
  logic                        issue_source;
  logic                        start_pass;
  logic      [ LIST_IDX_W-1:0] image_entry;
  logic      [ AXI_ADDR_W-1:0] image_addr;
  logic                        rd_req_fire;
  logic                        rd_last_fire;

  // START SETTLE
  // A job aborted while it waited in the queue is announced to the engine up to two cycles
  // after its hand-over, so no read is requested before then and the abort stops them all.
  logic      [            1:0] settle_q;
  logic                        list0_q;  // the first list beat waits for the settle
  logic                        settled;

  assign settled = settle_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
      list0_q  <= 1'b0;
    end else if (accept) begin
      settle_q <= '1;
      list0_q  <= list_needed || xor_list;
    end else begin
      settle_q <= settle_q >> 1;
      if (settled) begin
        list0_q <= 1'b0;
      end
    end
  end

  assign reads_stopped = aborted_q || rd_err_q || bad_desc_q;
  assign req_free = (state_i == MS_INPUT) && !rd_req_valid_q && (img_req_q < nimg_q)
      && !reads_stopped && (rd_req_ready_i || !cmd_q.xor_job) && settled && !list0_q;
  assign issue_image = req_free && (img_req_q == img_pass_q) && !cmd_q.xor_job;
  assign start_pass = (state_i == MS_INPUT) && !pass_active_q && (img_pass_q < img_req_q);
  assign image_entry = LIST_IDX_W'(img_req_q - SRC_COUNT_W'(1));
  assign image_addr = (img_req_q == '0) ? cmd_q.img0
      : {list_addr_q[image_entry], {BYTE_IDX_W{1'b0}}};
  assign rd_req_fire = rd_req_valid_q && rd_req_ready_i;
  assign rd_last_fire = rd_beat_valid_i && rd_beat_ready_o && rd_beat_i.last;

  // XOR SOURCES
  logic list_head;
  logic list_room;

  dgn_ms_sources u_sources (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (accept),
      .list_first_i   (xor_list),
      .xor_job_i      (cmd_q.xor_job),
      .nsrc_i         (nimg_q),
      .source_beats_i (image_beats_q),
      .reads_stopped_i(reads_stopped),
      .req_free_i     (req_free),
      .src_req_i      (img_req_q),
      .list_ptr_i     (cmd_q.img0[AXI_ADDR_W-1:BYTE_IDX_W]),
      .req_addr_i     (rd_req_q.addr[AXI_ADDR_W-1:BYTE_IDX_W]),
      .req_beats_i    (rd_req_q.beats),
      .req_fire_i     (rd_req_fire),
      .issue_list_o   (issue_list),
      .issue_source_o (issue_source),
      .list_step_o    (list_step),
      .list_next_o    (list_next),
      .open_i         (rd_open_q),
      .beat_valid_i   (rd_beat_valid_i),
      .beat_i         (rd_beat_i),
      .last_fire_i    (rd_last_fire),
      .list_head_o    (list_head),
      .list_ready_o   (list_room),
      .list_take_o    (xor_list_beat),
      .entries_bad_o  (entries_bad)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_q <= 1'b0;
      rd_req_q       <= '0;
      rd_open_q      <= '0;
      img_req_q      <= '0;
    end else begin
      if (accept && (list_needed || xor_list)) begin
        rd_req_q <= '{addr: cmd_i.imglist, beats: XFER_BEATS_W'(1)};
      end else if (list0_q && settled) begin
        // A soft stage's list is read even after an abort, because its state waits for it
        rd_req_valid_q <= !(cmd_q.xor_job && reads_stopped);
      end else if (issue_image || issue_source) begin
        rd_req_valid_q <= 1'b1;
        rd_req_q       <= '{addr: image_addr, beats: image_beats_q};
      end else if (issue_list) begin
        rd_req_valid_q <= 1'b1;
        rd_req_q       <= '{addr: cmd_q.img0, beats: XFER_BEATS_W'(1)};
      end else if (count_start_i) begin
        rd_req_valid_q <= 1'b1;
        rd_req_q       <= '{addr: cmd_q.img0, beats: image_beats_q};
      end else if (rd_req_ready_i) begin
        rd_req_valid_q <= 1'b0;
      end
      rd_open_q <= rd_open_q + OPEN_W'(rd_req_fire) - OPEN_W'(rd_last_fire);
      if (accept || reread_i) begin
        img_req_q <= '0;
      end else if (issue_image || issue_source) begin
        img_req_q <= img_req_q + SRC_COUNT_W'(1);
      end
    end
  end

  assign rd_req_valid_o = rd_req_valid_q;
  assign rd_req_o       = rd_req_q;

  // IMAGE COLUMNS
  logic     rmi_beat_ready;
  logic     rmi_start;
  logic     col_valid;
  dgn_col_t col;
  logic     col_ready;
  logic     take_input;
  logic     pass_first_q;
  logic     pass_last_q;

  assign rmi_start = start_pass || count_start_i;
  assign rd_beat_ready_o = (state_i == MS_LIST) || (list_head ? list_room : rmi_beat_ready);
  assign col_ready = !pass_count_q || decisions_valid_i;
  assign take_input = col_valid && !pass_count_q;

  dgn_rate_match_in u_rate_match_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (rmi_start),
      .geom_i      (cmd_q.geom),
      .mb_i        (cmd_q.mb),
      .parity_i    (!cmd_q.xor_job),
      .beat_valid_i(rd_beat_valid_i && (state_i != MS_LIST) && !list_head),
      .beat_i      (rd_beat_i),
      .beat_ready_o(rmi_beat_ready),
      .col_valid_o (col_valid),
      .col_o       (col),
      .col_ready_i (col_ready)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      img_pass_q    <= '0;
      pass_active_q <= 1'b0;
      pass_count_q  <= 1'b0;
      pass_first_q  <= 1'b0;
      pass_last_q   <= 1'b0;
      rd_err_q      <= 1'b0;
    end else begin
      if (accept) begin
        img_pass_q   <= '0;
        pass_count_q <= 1'b0;
        rd_err_q     <= 1'b0;
      end else if (reread_i) begin
        img_pass_q <= '0;
      end else if (start_pass) begin
        img_pass_q    <= img_pass_q + SRC_COUNT_W'(1);
        pass_active_q <= 1'b1;
        pass_first_q  <= img_pass_q == '0;
        pass_last_q   <= (img_pass_q == nimg_q - SRC_COUNT_W'(1)) && !cmd_q.xor_job;
      end else if (count_start_i) begin
        pass_active_q <= 1'b1;
        pass_count_q  <= 1'b1;
      end else if (col_valid && col_ready && col.last) begin
        pass_active_q <= 1'b0;
      end
      if ((col_valid && col_ready && col.err) || (list_take && rd_beat_i.err)) begin
        rd_err_q <= 1'b1;
      end
    end
  end

  assign col_valid_o     = col_valid;
  assign col_o           = col;
  assign pass_count_o    = pass_count_q;
  assign reads_stopped_o = reads_stopped;
  assign rd_err_o        = rd_err_q;

  // SOFT COMBINING
  // A column reads its stored count here and writes the new word the cycle after.
  logic             stage_valid_q;
  logic [COL_W-1:0] stage_col_q;
  logic [    Z-1:0] stage_bits_q;
  logic             stage_first_q;
  logic             stage_last_q;
  logic             stage_partial_q;
  logic             stage_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q   <= 1'b0;
      stage_col_q     <= '0;
      stage_first_q   <= 1'b0;
      stage_last_q    <= 1'b0;
      stage_partial_q <= 1'b0;
      stage_parity_q  <= 1'b0;
    end else begin
      stage_valid_q <= take_input;
      if (take_input) begin
        stage_col_q     <= col.col;
        stage_first_q   <= pass_first_q;
        stage_last_q    <= pass_last_q;
        stage_partial_q <= (col.col == last_info_q) && (tail != '0);
        stage_parity_q  <= col.col == last_parity_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_input) begin
      stage_bits_q <= col.data;
    end
  end

  assign app_re_o    = take_input && !pass_first_q;
  assign app_raddr_o = col.col;
  assign app_we_o    = stage_valid_q;
  assign app_waddr_o = stage_col_q;

  dgn_soft_combine u_soft_combine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (stage_valid_q),
      .hard_i       (hard_q),
      .xor_i        (cmd_q.xor_job),
      .first_i      (stage_first_q),
      .last_i       (stage_last_q),
      .llr_i        (cmd_q.llr),
      .partial_i    (stage_partial_q),
      .tail_i       (tail),
      .last_parity_i(stage_parity_q),
      .pq_i         (cmd_q.geom.pq),
      .bits_i       (stage_bits_q),
      .counts_i     (app_rdata_i),
      .word_o       (app_wdata_o)
  );

  // PASSES DRAINED
  assign inputs_done_o = !pass_active_q && !stage_valid_q && !rd_req_valid_q
      && (img_pass_q == img_req_q) && ((img_req_q == nimg_q) || reads_stopped);
  assign reads_idle_o = (rd_open_q == '0) && !rd_req_valid_q && !pass_active_q && !stage_valid_q;

  logic unused_signals;
  assign unused_signals = ^{cmd_i.slot, cmd_i.pp, cmd_i.pp_wmax, cmd_i.pp_cap};

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(RdReqValidKnown_A, rd_req_valid_o)
  `DGN_ASSERT_HANDSHAKE(RdReqHandshake_A, rd_req_valid_o, rd_req_ready_i, rd_req_o)

  // Transfers
  `DGN_ASSERT(RdOpenBound_A, rd_open_q <= (cmd_q.xor_job ? OPEN_W'(3) : OPEN_W'(2)))
  `DGN_ASSERT(RdBeatExpected_A, rd_beat_valid_i |-> (rd_open_q != '0))
  `DGN_ASSERT(RdReqBeats_A, rd_req_valid_o |-> (rd_req_o.beats != '0))
  `DGN_ASSERT(ReadsDrainedAtResponse_A,
              (state_i == MS_RESPOND) |-> ((rd_open_q == '0) && !rd_req_valid_o))
  `DGN_ASSERT(AcceptReadsIdle_A, accept |-> ((rd_open_q == '0) && !rd_req_valid_q))
  `DGN_ASSERT(XorOutputReadsDone_A, (cmd_q.xor_job && (state_i == MS_OUTPUT)) |-> (rd_open_q == '0))

`ifndef SYNTHESIS
  // Each beat goes to the oldest open transfer, which gets exactly its beat count.
  localparam int unsigned TRACK_W = 2;
  logic [  2**TRACK_W-1:0][XFER_BEATS_W-1:0] track_beats_q;
  logic [  2**TRACK_W-1:0]                   track_list_q;
  logic [     TRACK_W-1:0]                   track_head_q;
  logic [     TRACK_W-1:0]                   track_tail_q;
  logic [XFER_BEATS_W-1:0]                   track_done_q;
  logic                                      beat_fire;

  assign beat_fire = rd_beat_valid_i && rd_beat_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_beats_q <= '0;
      track_list_q  <= '0;
      track_head_q  <= '0;
      track_tail_q  <= '0;
      track_done_q  <= '0;
    end else begin
      if (rd_req_fire) begin
        track_beats_q[track_tail_q] <= rd_req_q.beats;
        track_list_q[track_tail_q]  <= cmd_q.xor_job && (rd_req_q.beats == XFER_BEATS_W'(1));
        track_tail_q                <= track_tail_q + TRACK_W'(1);
      end
      if (beat_fire && rd_beat_i.last) begin
        track_head_q <= track_head_q + TRACK_W'(1);
        track_done_q <= '0;
      end else if (beat_fire) begin
        track_done_q <= track_done_q + XFER_BEATS_W'(1);
      end
    end
  end

  `DGN_ASSERT(
      BeatOfOldestTransfer_A,
      beat_fire |-> ((track_head_q != track_tail_q) && (rd_beat_i.last == (track_done_q + XFER_BEATS_W'(1) == track_beats_q[track_head_q]))))
  `DGN_ASSERT(BeatToItsReader_A,
              (beat_fire && cmd_q.xor_job) |-> (list_head == track_list_q[track_head_q]))
`endif

  // Passes
  `DGN_ASSERT_NEVER(RateMatchStartBusy_A, rmi_start && pass_active_q)

  `DGN_COVER(BadImageList_C, (state_i == MS_CHECK) && check_bad)
  `DGN_COVER(ListReadError_C, list_beat && rd_beat_i.err)
  `DGN_COVER(ImageReadError_C, take_input && col.err)
  `DGN_COVER(AbortInInput_C, abort_hit && (state_i == MS_INPUT))
  `DGN_COVER(AbortInDecode_C, abort_hit && (state_i == MS_DECODE))
  `DGN_COVER(AbortInOutput_C, abort_hit && (state_i == MS_OUTPUT))
  `DGN_ASSERT(RereadIdle_A, reread_i |-> (reads_idle_o && !cmd_q.xor_job))

  // XOR jobs
  `DGN_COVER(FirstSourceWritten_C, app_we_o && cmd_q.xor_job && stage_first_q)
  `DGN_COVER(SourceXoredInPlace_C, app_we_o && cmd_q.xor_job && !stage_first_q)
  `DGN_ASSERT(ReadAfterSettle_A, rd_req_valid_o |-> settled)
  `DGN_COVER(AbortInSettle_C, abort_hit && !settled)
  `DGN_COVER(XorAbortReadsInFlight_C, abort_hit && cmd_q.xor_job && (rd_open_q != '0))

endmodule
