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
    rst_n         = 1'b0;
    bs_valid      = 1'b0;
    bs_req        = '0;
    bs_take       = 1'b0;
    bg_valid      = 1'b0;
    bg_req        = '0;
    ff_flush      = 1'b0;
    ff_in_valid   = 1'b0;
    ff_in_data    = '0;
    ff_out_ready  = 1'b0;
    ff_mark       = 1'b0;
    jt_alloc      = 1'b0;
    jt_done       = 1'b0;
    jt_cid        = '0;
    jt_commit     = 1'b0;
    jt_commit_tag = '0;
    jt_retire     = 1'b0;
    jt_retire_tag = '0;
    jt_abort      = 1'b0;
    jt_abort_cid  = '0;
    jt_watch      = TAG_W'($urandom);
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
    end
    $display("splitter transfers %0d, followed FIFO words %0d, watched commits %0d, table full %0d",
             bs_done, ff_followed, jt_watched, jt_full);
    if (bs_done == 0 || ff_followed == 0 || jt_watched == 0 || jt_full == 0) begin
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
    if (!rst_n) begin
      bs_done     <= 0;
      ff_followed <= 0;
      jt_watched  <= 0;
      jt_full     <= 0;
    end else begin
      bs_done <= bs_done + int'(u_bs.burst_take && u_bs.burst_last);
      ff_followed <= ff_followed + int'(u_fifo4.follow_q && u_fifo4.pop && (u_fifo4.ahead_q == '0));
      jt_watched <= jt_watched + int'(jt_commit && jt_commit_tag == jt_watch && u_jt.watch_held_q);
      jt_full <= jt_full + int'(&u_jt.held_q);
    end
  end

endmodule
