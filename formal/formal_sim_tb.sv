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
    end
    $display("splitter transfers %0d, followed FIFO words %0d, watched commits %0d, table full %0d",
             bs_done, ff_followed, jt_watched, jt_full);
    $display("XOR entries accepted %0d, refused %0d, ending at 2^40 %0d, overlapping %0d",
             sf_accepted, sf_refused, sf_top, sf_overlap);
    if (bs_done == 0 || ff_followed == 0 || jt_watched == 0 || jt_full == 0 || sf_accepted == 0 ||
        sf_refused == 0 || sf_top == 0 || sf_overlap == 0) begin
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

endmodule
