// Runs the formal harnesses on random stimulus so their concurrent assertions see traffic.
module formal_sim_tb;
  import dgn_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned BEAT_BYTES_W = $clog2(AXI_DATA_W / 8);

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // BURST SPLITTER, RANDOM AND ALWAYS-GIVEN GRANT
  logic      bs_valid;
  dgn_xfer_t bs_req;
  logic      bs_take;
  logic      bg_valid;
  dgn_xfer_t bg_req;
  logic      bs_free_q;  // request taken or absent at the last edge
  logic      bg_free_q;
  int        bs_done;

  dgn_burst_split_formal #(
      .GRANT_ALWAYS(1'b0)
  ) u_bs (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(bs_valid),
      .req_i      (bs_req),
      .take_i     (bs_take)
  );

  dgn_burst_split_formal #(
      .GRANT_ALWAYS(1'b1)
  ) u_bs_grant (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(bg_valid),
      .req_i      (bg_req),
      .take_i     (1'b0)
  );

  // FIFOS OF FOUR AND THREE WORDS
  logic       ff_flush;
  logic       ff_in_valid;
  logic [7:0] ff_in_data;
  logic       ff_out_ready;
  logic       ff_mark;
  int         ff_followed;

  dgn_fifo_formal #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_fifo4 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (ff_flush),
      .in_valid_i (ff_in_valid),
      .in_data_i  (ff_in_data),
      .out_ready_i(ff_out_ready),
      .mark_i     (ff_mark)
  );

  dgn_fifo_formal #(
      .WIDTH(8),
      .DEPTH(3)
  ) u_fifo3 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (ff_flush),
      .in_valid_i (ff_in_valid),
      .in_data_i  (ff_in_data),
      .out_ready_i(ff_out_ready),
      .mark_i     (ff_mark)
  );

  // JOB TABLE
  logic             jt_alloc;
  logic             jt_done;
  logic [CID_W-1:0] jt_cid;
  logic             jt_commit;
  logic [TAG_W-1:0] jt_commit_tag;
  logic             jt_retire;
  logic [TAG_W-1:0] jt_retire_tag;
  logic             jt_abort;
  logic [CID_W-1:0] jt_abort_cid;
  logic [TAG_W-1:0] jt_watch;
  int               jt_watched;
  int               jt_full;

  dgn_job_table_formal u_jt (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .en_rise_i     (1'b0),
      .entry_cid_i   (jt_cid),
      .alloc_valid_i (jt_alloc),
      .alloc_slot_i  (2'(jt_cid)),
      .alloc_use_i   (jt_cid[2]),
      .alloc_done_i  (jt_done),
      .alloc_more_i  (jt_cid[3]),
      .commit_valid_i(jt_commit),
      .commit_tag_i  (jt_commit_tag),
      .dispatched_i  ('0),
      .retire_valid_i(jt_retire),
      .retire_tag_i  (jt_retire_tag),
      .abort_valid_i (jt_abort),
      .abort_cid_i   (jt_abort_cid),
      .sq_head_i     ('0),
      .sq_tail_i     ('0),
      .watch_tag_i   (jt_watch)
  );

  // SUBMISSION FETCH, XOR ENTRIES AT THE EDGES OF THEIR RULES
  localparam logic [63:0] SPACE_END = 64'(1) << AXI_ADDR_W;
  localparam int unsigned RING_ENTRIES = 8;

  logic                           sf_req_ready;
  logic                           sf_beat_valid;
  dgn_rbeat_t                     sf_beat;
  logic                           sf_entry_ready;
  logic                           sf_hold;
  logic          [RING_IDX_W-1:0] sf_tail;
  dgn_slot_cfg_t [     SLOTS-1:0] sf_slot_cfg;
  logic          [AXI_DATA_W-1:0] sf_upper;  // second beat of the entry being sent
  logic                           sf_free_q;  // beat taken or absent at the last edge
  logic                           sf_odd_q;  // the first beat of an entry was taken
  int                             sf_due_q;  // beats requested and not yet taken
  int                             sf_accepted;
  int                             sf_refused;
  int                             sf_top;
  int                             sf_overlap;

  dgn_sq_fetch_formal u_fetch (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .en_i           (1'b1),
      .en_rise_i      (1'b0),
      .sq_base_i      (AXI_ADDR_W'(40'h00_0010_0000)),
      .sq_size_i      (RING_IDX_W'(RING_ENTRIES - 1)),
      .sq_tail_i      (sf_tail),
      .halted_i       (1'b0),
      .req_hold_i     (sf_hold),
      .tags_free_i    ((TAG_W + 1)'(TAGS)),
      .slot_cfg_i     (sf_slot_cfg),
      .rd_req_ready_i (sf_req_ready),
      .rd_beat_valid_i(sf_beat_valid),
      .rd_beat_i      (sf_beat),
      .entry_ready_i  (sf_entry_ready)
  );

  // MIN-SUM ENGINE WITH STAND-INS FOR THE SEQUENCER AND DATAPATH
  // The stand-ins at the end of this file take the place of the cut modules of the proof. The
  // decisions are all zero, so the output CRC of a geometry repeats and a later command can
  // carry it.
  logic                  ms_cmd_valid;
  dgn_ms_cmd_t           ms_cmd;
  logic                  ms_rsp_ready;
  logic                  ms_abort_valid;
  logic [     TAG_W-1:0] ms_abort_tag;
  logic                  ms_rd_req_ready;
  logic                  ms_rd_beat_valid;
  dgn_rbeat_t            ms_rd_beat;
  logic                  ms_wr_req_ready;
  logic                  ms_wr_beat_ready;
  logic                  ms_wr_rsp_valid;
  logic                  ms_wr_rsp_err;
  int                    ms_rd_due[4];  // beats of each open read, oldest at ms_rd_head
  int                    ms_rd_head;
  int                    ms_rd_count;
  logic                  ms_wr_last_q;  // last write beat taken, response due
  logic                  ms_free_q;  // command taken or absent at the last edge
  logic [1:0][8:0][31:0] ms_crc_seen;  // output CRC by size and MQ
  logic [1:0][8:0]       ms_crc_known;
  int                    ms_pp_rescued;
  int                    ms_pp_failed;
  int                    ms_pp_off;
  int                    ms_ok;

  dgn_ms_decoder_formal u_ms (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cmd_valid_i      (ms_cmd_valid),
      .cmd_i            (ms_cmd),
      .rsp_ready_i      (ms_rsp_ready),
      .abort_tag_valid_i(ms_abort_valid),
      .abort_tag_i      (ms_abort_tag),
      .ct_req_ready_i   (1'b0),
      .ct_rsp_circs_i   ('0),
      .rd_req_ready_i   (ms_rd_req_ready),
      .rd_beat_valid_i  (ms_rd_beat_valid),
      .rd_beat_i        (ms_rd_beat),
      .wr_req_ready_i   (ms_wr_req_ready),
      .wr_beat_ready_i  (ms_wr_beat_ready),
      .wr_rsp_valid_i   (ms_wr_rsp_valid),
      .wr_rsp_err_i     (ms_wr_rsp_err)
  );

  // A hard stage of 1 or 2 KiB, often with PP set and a small PP_WMAX
  function automatic dgn_ms_cmd_t ms_command(input logic [1:0][8:0][31:0] crc_seen,
                                             input logic [1:0][8:0] crc_known);
    dgn_ms_cmd_t cmd;
    cmd               = '0;
    cmd.tag           = TAG_W'($urandom);
    cmd.slot          = SLOT_W'($urandom);
    cmd.code.mb       = MB_W'(4 * $urandom_range(3, 5));
    cmd.geom.size     = SIZE_W'($urandom_range(1));
    cmd.geom.mq       = MQ_W'($urandom_range(MQ_MAX));
    cmd.geom.pq       = PQ_W'($urandom_range(8));
    cmd.stage         = STAGE_HARD;
    cmd.nimg          = NIMG_W'(1);
    cmd.check         = 1'b1;
    cmd.img0          = {8'($urandom), 20'($urandom), 12'h0};
    cmd.dst           = {8'($urandom), 20'($urandom), 12'h0};
    cmd.crc           = $urandom;
    if (crc_known[cmd.geom.size][cmd.geom.mq] && $urandom_range(3) != 0) begin
      cmd.crc = crc_seen[cmd.geom.size][cmd.geom.mq];
    end
    cmd.llr           = {LLR_ENTRIES{LLR_CODE_W'($urandom)}};
    cmd.cap           = ITER_W'($urandom_range(1, 63));
    cmd.offset        = MS_OFFSET_W'($urandom);
    cmd.pp            = $urandom_range(3) != 0;
    cmd.pp_wmax       = PP_WEIGHT_W'($urandom_range(PP_LIST));
    cmd.pp_cap        = ITER_W'($urandom_range(1, 63));
    return cmd;
  endfunction

  // Aligned address of a buffer of the given bytes, ending at or below 2^40, often at the top
  function automatic logic [63:0] buffer_at(input int unsigned bytes);
    logic [63:0] top;
    logic [63:0] address;
    top = (SPACE_END - 64'(bytes)) & ~64'(31);
    address = {24'h0, 8'($urandom), 32'($urandom)} & ~64'(31);
    if ($urandom_range(2) == 0 || address > top) begin
      address = top - 64'(32 * $urandom_range(1) * $urandom_range(3));
    end
    return address;
  endfunction

  // One submission entry: mostly an XOR job that meets its rules or breaks exactly one
  function automatic logic [2*AXI_DATA_W-1:0] fetch_entry();
    logic        [15:0][31:0] dw;
    logic        [63:0]       img0;
    logic        [63:0]       dst;
    logic        [63:0]       list;
    int unsigned              size;
    int unsigned              mq;
    int unsigned              nsrc;
    int unsigned              bytes;
    int unsigned              broken;
    for (int i = 0; i < 16; i++) begin
      dw[i] = $urandom;
    end
    if ($urandom_range(7) == 0) begin
      dw[0][7:0] = 8'($urandom_range(5));
      return dw;
    end
    size = $urandom_range(7);
    mq   = $urandom_range(8);
    nsrc = ($urandom_range(3) == 0) ? 64 : $urandom_range(2, 64);
    if ($urandom_range(7) == 0) begin
      nsrc = 1;
    end
    bytes = 512 * (size + 1) + 8 * mq;
    img0  = buffer_at(bytes);
    case ($urandom_range(
        3
    ))
      0: dst = img0;
      1: begin
        dst = img0 + 64'(32 * $urandom_range(1, 8));
        if (dst > SPACE_END - 64'(bytes)) begin
          dst = buffer_at(bytes);
        end
      end
      default: dst = buffer_at(bytes);
    endcase
    list   = ($urandom_range(3) == 0) ? dst : buffer_at(8 * (nsrc - 1));

    // Break one rule
    broken = $urandom_range(19);
    case (broken)
      0: nsrc = 0;
      1: nsrc = $urandom_range(65, 127);
      2: mq = $urandom_range(9, 15);
      3: img0[4:0] = 5'($urandom_range(1, 31));
      4: dst[4:0] = 5'($urandom_range(1, 31));
      5: list[4:0] = 5'($urandom_range(1, 31));
      6: img0[63:40] = 24'($urandom_range(1, 2 ** 24 - 1));
      7: dst[63:40] = 24'($urandom_range(1, 2 ** 24 - 1));
      8: list[63:40] = 24'($urandom_range(1, 2 ** 24 - 1));
      9: img0 = ((SPACE_END - 64'(bytes)) & ~64'(31)) + 64'(32 * $urandom_range(1, 4));
      10: dst = ((SPACE_END - 64'(bytes)) & ~64'(31)) + 64'(32 * $urandom_range(1, 4));
      11: list = ((SPACE_END - 64'(8 * (nsrc - 1))) & ~64'(31)) + 64'(32 * $urandom_range(1, 2));
      default: ;
    endcase
    if ((broken == 5 || broken == 8 || broken == 11) && nsrc == 1) begin
      nsrc = 2;
    end

    dw[0][7:0] = OP_XOR;
    dw[1][31:24] = {dw[1][31], 7'(nsrc)};
    dw[2][2:0] = 3'(size);
    dw[2][7:4] = 4'(mq);
    {dw[5], dw[4]} = img0;
    {dw[7], dw[6]} = list;
    {dw[9], dw[8]} = dst;
    return dw;
  endfunction

  // Random pick among the set bits of a mask
  function automatic logic pick(input logic [TAGS-1:0] mask, output logic [TAG_W-1:0] tag);
    int n;
    int k;
    n = $countones(mask);
    if (n == 0) begin
      return 1'b0;
    end
    k = $urandom_range(n - 1);
    for (int t = 0; t < TAGS; t++) begin
      if (mask[t]) begin
        if (k == 0) begin
          tag = TAG_W'(t);
          return 1'b1;
        end
        k--;
      end
    end
    return 1'b0;
  endfunction

  // STIMULUS
  initial begin
    logic [TAG_W-1:0] tag;
    logic [ TAGS-1:0] open_tags;
    int               fill;
    rst_n          = 1'b0;
    bs_valid       = 1'b0;
    bs_req         = '0;
    bs_take        = 1'b0;
    bg_valid       = 1'b0;
    bg_req         = '0;
    ff_flush       = 1'b0;
    ff_in_valid    = 1'b0;
    ff_in_data     = '0;
    ff_out_ready   = 1'b0;
    ff_mark        = 1'b0;
    jt_alloc       = 1'b0;
    jt_done        = 1'b0;
    jt_cid         = '0;
    jt_commit      = 1'b0;
    jt_commit_tag  = '0;
    jt_retire      = 1'b0;
    jt_retire_tag  = '0;
    jt_abort       = 1'b0;
    jt_abort_cid   = '0;
    jt_watch       = TAG_W'($urandom);
    sf_req_ready   = 1'b0;
    sf_beat_valid  = 1'b0;
    sf_beat        = '0;
    sf_upper       = '0;
    sf_entry_ready = 1'b0;
    sf_hold        = 1'b0;
    sf_tail        = '0;
    sf_slot_cfg    = '0;
    ms_cmd_valid   = 1'b0;
    ms_cmd         = '0;
    ms_rsp_ready   = 1'b0;
    ms_abort_valid = 1'b0;
    ms_abort_tag   = '0;
    ms_rd_req_ready  = 1'b0;
    ms_wr_req_ready  = 1'b0;
    ms_wr_beat_ready = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Phases that fill or drain the job table
      fill = (cycle / 500) % 2;
      @(posedge clk);
      #1;
      // Splitter: a request is held until it is taken
      if (bs_free_q) begin
        bs_valid = ($urandom_range(3) != 0);
        bs_req.addr = {8'($urandom), 32'($urandom)};
        bs_req.addr[BEAT_BYTES_W-1:0] = '0;
        bs_req.beats = ($urandom_range(3) == 0) ? XFER_BEATS_W'($urandom_range(1, 255)) :
            XFER_BEATS_W'($urandom_range(1, 40));
      end
      bs_take = ($urandom_range(2) != 0);
      if (bg_free_q) begin
        bg_valid = ($urandom_range(3) != 0);
        bg_req.addr = {8'($urandom), 32'($urandom)};
        bg_req.addr[BEAT_BYTES_W-1:0] = '0;
        bg_req.beats = XFER_BEATS_W'($urandom_range(1, 255));
      end

      // FIFOs
      ff_flush = ($urandom_range(199) == 0);
      ff_in_valid = ($urandom_range(2) != 0);
      ff_in_data = 8'($urandom);
      ff_out_ready = ($urandom_range(2) != 0);
      ff_mark = ($urandom_range(3) == 0);

      // Job table: the engine's rules for commit and retire
      jt_cid = CID_W'($urandom);
      jt_alloc = u_jt.free_valid && ($urandom_range(9) < (fill ? 8 : 3));
      jt_done = ($urandom_range(7) == 0);
      open_tags = u_jt.held_q & ~u_jt.done_q;
      jt_commit = pick(open_tags, tag) && ($urandom_range(9) < (fill ? 2 : 6));
      jt_commit_tag = tag;
      jt_retire = pick(u_jt.held_q & u_jt.done_q, tag) && ($urandom_range(9) < (fill ? 2 : 6));
      jt_retire_tag = tag;
      jt_abort = !u_jt.u_dut.abort_pending_o && !jt_alloc && ($urandom_range(15) == 0);
      jt_abort_cid = jt_cid;

      // Fetch: beats only for requested entries, each held until taken
      sf_req_ready = ($urandom_range(2) != 0);
      sf_entry_ready = ($urandom_range(3) != 0);
      sf_hold = ($urandom_range(15) == 0);
      sf_tail = RING_IDX_W'((u_fetch.u_dut.head_q + RING_IDX_W'(RING_ENTRIES - 1)) % RING_ENTRIES);
      sf_slot_cfg = {SLOTS{dgn_slot_cfg_t'($urandom)}};
      if (sf_free_q) begin
        sf_beat_valid = (sf_due_q != 0) && ($urandom_range(3) != 0);
        if (sf_beat_valid && !sf_odd_q) begin
          {sf_upper, sf_beat.data} = fetch_entry();
        end else if (sf_beat_valid) begin
          sf_beat.data = sf_upper;
        end
        sf_beat.err  = 1'b0;
        sf_beat.last = sf_odd_q && (sf_due_q == 1);
      end

      // Min-sum engine: a command is held until taken, aborts are rare
      if (ms_free_q) begin
        ms_cmd_valid = ($urandom_range(7) == 0);
        ms_cmd = ms_command(ms_crc_seen, ms_crc_known);
      end
      ms_rsp_ready = ($urandom_range(2) != 0);
      ms_abort_valid = ($urandom_range(4999) == 0);
      ms_abort_tag = ($urandom_range(3) == 0) ? TAG_W'($urandom) : u_ms.u_dut.u_shell.job.tag;
      ms_rd_req_ready = ($urandom_range(2) != 0) && (ms_rd_count < 4);
      ms_wr_req_ready = ($urandom_range(2) != 0);
      ms_wr_beat_ready = ($urandom_range(3) != 0);
    end
    $display("splitter transfers %0d, followed FIFO words %0d, watched commits %0d, table full %0d",
             bs_done, ff_followed, jt_watched, jt_full);
    $display("XOR entries accepted %0d, refused %0d, ending at 2^40 %0d, overlapping %0d",
             sf_accepted, sf_refused, sf_top, sf_overlap);
    $display("min-sum OK %0d, rescued %0d, failed after PP %0d, PP set and not run %0d", ms_ok,
             ms_pp_rescued, ms_pp_failed, ms_pp_off);
    if (bs_done == 0 || ff_followed == 0 || jt_watched == 0 || jt_full == 0 || sf_accepted == 0 ||
        sf_refused == 0 || sf_top == 0 || sf_overlap == 0 || ms_ok == 0 || ms_pp_rescued == 0 ||
        ms_pp_failed == 0 || ms_pp_off == 0) begin
      $error("stimulus reached too little");
    end else begin
      $display("PASS");
    end
    $finish;
  end

  // TRAFFIC COUNTS
  always_ff @(posedge clk) begin
    bs_free_q <= !bs_valid || u_bs.req_ready;
    bg_free_q <= !bg_valid || u_bs_grant.req_ready;
    sf_free_q <= !sf_beat_valid || u_fetch.rd_beat_ready;
    ms_free_q <= !ms_cmd_valid || u_ms.cmd_ready;
    if (!rst_n) begin
      bs_done     <= 0;
      ff_followed <= 0;
      jt_watched  <= 0;
      jt_full     <= 0;
      sf_odd_q    <= 1'b0;
      sf_due_q    <= 0;
      sf_accepted <= 0;
      sf_refused  <= 0;
      sf_top      <= 0;
      sf_overlap  <= 0;
    end else begin
      bs_done <= bs_done + int'(u_bs.burst_take && u_bs.burst_last);
      ff_followed <= ff_followed + int'(u_fifo4.follow_q && u_fifo4.pop && (u_fifo4.ahead_q == '0));
      jt_watched <= jt_watched + int'(jt_commit && jt_commit_tag == jt_watch && u_jt.watch_held_q);
      jt_full <= jt_full + int'(&u_jt.held_q);
      if (sf_beat_valid && u_fetch.rd_beat_ready) begin
        sf_odd_q <= !sf_odd_q;
      end
      sf_due_q <= sf_due_q + (u_fetch.rd_req_valid && sf_req_ready ? int'(u_fetch.rd_req.beats) : 0) -
          int'(sf_beat_valid && u_fetch.rd_beat_ready);
      if (u_fetch.pop && u_fetch.head_xor) begin
        sf_accepted <= sf_accepted + int'(!u_fetch.entry_bad);
        sf_refused <= sf_refused + int'(u_fetch.entry_bad);
        sf_top <= sf_top + int'(!u_fetch.entry_bad && u_fetch.head.img0 + 64'(512) *
            (64'(u_fetch.head.size) + 1) + 64'(8) * 64'(u_fetch.head.mq) == SPACE_END);
        sf_overlap <= sf_overlap + int'(!u_fetch.entry_bad && u_fetch.head.dst == u_fetch.head.img0);
      end
    end
  end

  // MIN-SUM MEMORY AND COUNTS
  // Reads return their beats in order, each held until taken. A write is answered after its last
  // beat. One read in 4,000 and one write in 200 fails.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ms_rd_head       <= 0;
      ms_rd_count      <= 0;
      ms_rd_beat_valid <= 1'b0;
      ms_rd_beat       <= '0;
      ms_wr_last_q     <= 1'b0;
      ms_wr_rsp_valid  <= 1'b0;
      ms_wr_rsp_err    <= 1'b0;
      ms_crc_known     <= '0;
      ms_crc_seen      <= '0;
      ms_pp_rescued    <= 0;
      ms_pp_failed     <= 0;
      ms_pp_off        <= 0;
      ms_ok            <= 0;
    end else begin
      automatic int head  = ms_rd_head;
      automatic int count = ms_rd_count;
      if (ms_rd_beat_valid && u_ms.rd_beat_ready) begin
        ms_rd_due[head] <= ms_rd_due[head] - 1;
        if (ms_rd_due[head] == 1) begin
          head  = (head + 1) % 4;
          count = count - 1;
        end
      end
      if (u_ms.rd_req_valid && ms_rd_req_ready) begin
        ms_rd_due[(ms_rd_head + ms_rd_count) % 4] <= int'(u_ms.rd_req.beats);
        count = count + 1;
      end
      ms_rd_head  <= head;
      ms_rd_count <= count;
      if (!ms_rd_beat_valid || u_ms.rd_beat_ready) begin
        automatic int left = (head == ms_rd_head) ? ms_rd_due[head] - int'(ms_rd_beat_valid)
            : ms_rd_due[head];
        ms_rd_beat_valid     <= (count != 0) && (ms_rd_count != 0 || head != ms_rd_head)
            && (left > 0) && ($urandom_range(3) != 0);
        ms_rd_beat.data      <= {(AXI_DATA_W / 32){$urandom}};
        ms_rd_beat.err       <= ($urandom_range(3999) == 0);
        ms_rd_beat.last      <= (left == 1);
      end

      if (u_ms.wr_beat_valid && ms_wr_beat_ready && u_ms.wr_beat.last) begin
        ms_wr_last_q <= 1'b1;
      end
      if (ms_wr_rsp_valid) begin
        ms_wr_rsp_valid <= 1'b0;
      end else if (ms_wr_last_q && u_ms.wr_rsp_ready && ($urandom_range(3) == 0)) begin
        ms_wr_rsp_valid <= 1'b1;
        ms_wr_rsp_err   <= ($urandom_range(199) == 0);
        ms_wr_last_q    <= 1'b0;
      end

      if (u_ms.rsp_valid && ms_rsp_ready) begin
        if (u_ms.rsp.status inside {ST_OK, ST_CRC_MISMATCH}) begin
          ms_crc_seen[u_ms.u_dut.u_shell.job.geom.size[0]][u_ms.u_dut.u_shell.job.geom.mq]
              <= u_ms.rsp.crc;
          ms_crc_known[u_ms.u_dut.u_shell.job.geom.size[0]][u_ms.u_dut.u_shell.job.geom.mq]
              <= 1'b1;
        end
        ms_ok         <= ms_ok + int'(u_ms.rsp.status == ST_OK);
        ms_pp_rescued <= ms_pp_rescued + int'(u_ms.rsp.pp && (u_ms.rsp.status == ST_OK));
        ms_pp_failed  <= ms_pp_failed + int'(u_ms.rsp.pp && (u_ms.rsp.status == ST_UNCORRECTABLE));
        ms_pp_off     <= ms_pp_off + int'(u_ms.pp_h && !u_ms.rsp.pp
            && (u_ms.rsp.status == ST_UNCORRECTABLE));
      end
    end
  end

endmodule

// Stand-in for the layer sequencer: a view after each start, a free result after each decode
// and the output ops of a pass in column order against the decision credits
module dgn_layer_seq
  import dgn_pkg::*;
#(
    parameter int unsigned OUT_CREDITS = 4,
    parameter int unsigned WINDOW = 4,
    localparam int unsigned CreditW = $clog2(OUT_CREDITS + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  logic           [SLOT_W-1:0] slot_i,
    input  logic           [  MB_W-1:0] mb_i,
    input  dgn_geom_t                   geom_i,
    input  logic           [ITER_W-1:0] cap_i,
    output logic                        view_done_o,
    input  logic                        decode_i,
    output logic                        decode_done_o,
    output dgn_ms_result_t              result_o,
    input  logic                        out_pass_i,
    input  logic                        out_all_i,
    output logic                        out_pass_done_o,
    input  logic                        out_free_i,
    input  logic                        abort_i,
    output logic                        busy_o,
    output logic           [  EDGE_W:0] edges_o,
    input  dgn_ms_op_e                  pass_i,
    output logic                        list_o,
    input  logic                        list_busy_i,
    output logic                        ct_req_valid_o,
    output logic           [SLOT_W-1:0] ct_req_slot_o,
    output logic           [ COL_W-1:0] ct_req_col_o,
    input  logic                        ct_req_ready_i,
    input  dgn_col_circs_t              ct_rsp_circs_i,
    output logic                        op_valid_o,
    output dgn_ms_op_t                  op_o,
    input  logic                        wb_valid_i,
    input  logic           [ COL_W-1:0] wb_col_i,
    input  logic                        row_done_valid_i,
    input  dgn_ms_row_done_t            row_done_i
);

  localparam logic [COL_W-1:0] ColP0 = COL_W'(KB);

  logic          [        4:0] view_wait_q;
  logic                        view_done_q;
  logic          [  MB_W-1:0] mb_q;
  logic          [ COL_W-1:0] n_info_q;
  logic                        decoding_q;
  logic          [        3:0] decode_wait_q;
  logic                        abort_q;
  dgn_ms_result_t              result_q;
  logic          [SYND_WEIGHT_W-1:0] failed_weight_q;  // the list pass reports it again
  logic          [SYND_WEIGHT_W-1:0] failed_weight;
  dgn_ms_op_e                  pass_q;
  logic          [ ITER_W-1:0] cap_q;
  logic                        done_q;
  logic                        out_q;
  logic                        out_all_q;
  logic          [ COL_W-1:0] out_col_q;
  logic          [ CreditW-1:0] credits_q;
  logic                        out_issue;
  logic                        out_last;

  assign out_issue = out_q && (credits_q != '0);
  assign out_last  = out_all_q ? (out_col_q == ColP0 + COL_W'(mb_q) - COL_W'(1))
                               : (out_col_q == n_info_q - COL_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_wait_q     <= '0;
      view_done_q     <= 1'b0;
      mb_q            <= '0;
      n_info_q        <= '0;
      decoding_q      <= 1'b0;
      decode_wait_q   <= '0;
      abort_q         <= 1'b0;
      result_q        <= '0;
      failed_weight_q <= '0;
      pass_q          <= MS_OP_ITER;
      cap_q           <= '0;
      done_q          <= 1'b0;
      out_q           <= 1'b0;
      out_all_q       <= 1'b0;
      out_col_q       <= '0;
      credits_q       <= CreditW'(OUT_CREDITS);
    end else begin
      // View
      if (start_i) begin
        view_wait_q <= 5'($urandom_range(1, 20));
        view_done_q <= 1'b0;
        mb_q        <= mb_i;
        n_info_q    <= info_cols(geom_i);
      end else if (view_wait_q != '0) begin
        view_wait_q <= view_wait_q - 5'd1;
        view_done_q <= view_wait_q == 5'd1;
      end

      // Decode
      done_q <= 1'b0;
      if (decode_i) begin
        decoding_q    <= 1'b1;
        decode_wait_q <= 4'($urandom_range(1, 12));
        abort_q       <= 1'b0;
        pass_q        <= pass_i;
        cap_q         <= cap_i;
      end else if (decoding_q && (decode_wait_q != '0)) begin
        decode_wait_q <= decode_wait_q - 4'd1;
        abort_q       <= abort_q || abort_i;
      end else if (decoding_q) begin
        decoding_q       <= 1'b0;
        done_q           <= 1'b1;
        result_q         <= '0;
        result_q.aborted <= abort_q || abort_i;
        if (pass_q == MS_OP_ITER && $urandom_range(1) == 0) begin
          result_q.converged  <= 1'b1;
          result_q.iterations <= ITER_COUNT_W'($urandom_range(1, int'(cap_q)));
        end else if (pass_q == MS_OP_ITER) begin
          failed_weight        = SYND_WEIGHT_W'($urandom_range(1, 20));
          result_q.iterations  <= ITER_COUNT_W'(cap_q);
          result_q.synd_weight <= failed_weight;
          failed_weight_q      <= failed_weight;
        end else if (pass_q == MS_OP_CHECK) begin
          result_q.synd_weight <= failed_weight_q;
        end
      end

      // Output ops
      if (!out_q && out_pass_i) begin
        out_q     <= 1'b1;
        out_all_q <= out_all_i;
        out_col_q <= '0;
      end else if (out_issue) begin
        out_q     <= !out_last;
        out_col_q <= (out_col_q == n_info_q - COL_W'(1)) ? ColP0 : out_col_q + COL_W'(1);
      end
      if (start_i) begin
        credits_q <= CreditW'(OUT_CREDITS);
      end else begin
        credits_q <= credits_q - CreditW'(out_issue) + CreditW'(out_free_i);
      end
    end
  end

  always_comb begin
    op_o      = '0;
    op_o.kind = MS_OP_OUT;
    op_o.col  = out_col_q;
  end

  assign view_done_o     = view_done_q;
  assign decode_done_o   = done_q;
  assign result_o        = result_q;
  assign busy_o          = decoding_q || done_q || out_q;
  assign out_pass_done_o = out_issue && out_last;
  assign edges_o         = '0;
  assign list_o          = 1'b0;
  assign ct_req_valid_o  = 1'b0;
  assign ct_req_slot_o   = '0;
  assign ct_req_col_o    = '0;
  assign op_valid_o      = out_issue;

  logic unused_inputs;
  assign unused_inputs = ^{slot_i, list_busy_i, ct_req_ready_i, ct_rsp_circs_i, wb_valid_i, wb_col_i,
                           row_done_valid_i, row_done_i};

endmodule

// Stand-in for the min-sum datapath: all-zero decisions a cycle after their op, free APP data
module dgn_ms_datapath
  import dgn_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic     [MS_OFFSET_W-1:0]   offset_i,
    input  logic                         op_valid_i,
    input  dgn_ms_op_t                   op_i,
    output logic                         wb_valid_o,
    output logic     [      COL_W-1:0]   wb_col_o,
    output logic                         row_done_valid_o,
    output dgn_ms_row_done_t             row_done_o,
    output logic                         out_valid_o,
    output logic     [      COL_W-1:0]   out_col_o,
    output logic     [          Z-1:0]   out_bits_o,
    input  logic                         app_re_i,
    input  logic     [      COL_W-1:0]   app_raddr_i,
    output logic     [APP_COUNTS_W-1:0]  app_rdata_o,
    input  logic                         app_we_i,
    input  logic     [      COL_W-1:0]   app_waddr_i,
    input  logic     [    Z*APP_W-1:0]   app_wdata_i,
    output logic                         idle_o,
    input  logic                         list_i,
    output logic                         list_busy_o,
    input  logic     [      COL_W-1:0]   partial_col_i,
    input  logic     [  MQ_TAIL_W-1:0]   partial_tail_i
);

  logic             out_valid_q;
  logic [COL_W-1:0] out_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_col_q   <= '0;
    end else begin
      out_valid_q <= op_valid_i && (op_i.kind == MS_OP_OUT);
      out_col_q   <= op_i.col;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int word = 0; word < APP_COUNTS_W / 32; word++) begin
      app_rdata_o[word*32+:32] <= $urandom;
    end
  end

  assign wb_valid_o       = 1'b0;
  assign wb_col_o         = '0;
  assign row_done_valid_o = 1'b0;
  assign row_done_o       = '0;
  assign out_valid_o      = out_valid_q;
  assign out_col_o        = out_col_q;
  assign out_bits_o       = '0;
  assign idle_o           = 1'b1;
  assign list_busy_o      = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{offset_i, app_re_i, app_raddr_i, app_we_i, app_waddr_i, app_wdata_i, list_i,
                           partial_col_i, partial_tail_i};

endmodule
