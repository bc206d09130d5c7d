// Checks the fetch's verdict on XOR entries against the specification's rules.
`include "dgn_assert.svh"

module dgn_sq_fetch_formal
  import dgn_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           en_i,
    input logic                           en_rise_i,
    input logic          [AXI_ADDR_W-1:0] sq_base_i,
    input logic          [RING_IDX_W-1:0] sq_size_i,
    input logic          [RING_IDX_W-1:0] sq_tail_i,
    input logic                           halted_i,
    input logic                           req_hold_i,
    input logic          [       TAG_W:0] tags_free_i,
    input dgn_slot_cfg_t [     SLOTS-1:0] slot_cfg_i,
    input logic                           rd_req_ready_i,
    input logic                           rd_beat_valid_i,
    input dgn_rbeat_t                     rd_beat_i,
    input logic                           entry_ready_i
);

  localparam int unsigned QUEUE_DEPTH = 4;  // the fetch holds at most three entries
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned WIDE_W = 65;  // addresses and ends without overflow
  localparam logic [WIDE_W-1:0] SPACE_END = WIDE_W'(1) << 40;

  logic                       rd_req_valid;
  dgn_xfer_t                  rd_req;
  logic                       rd_beat_ready;
  logic                       entry_valid;
  logic      [     CID_W-1:0] entry_cid;
  logic                       entry_encode;
  logic                       entry_estimate;
  logic                       entry_xor;
  logic                       entry_bad;
  logic      [    NIMG_W-1:0] entry_nimg;
  logic      [    SLOT_W-1:0] entry_slot;
  dgn_geom_t                  entry_geom;
  logic      [AXI_ADDR_W-1:0] entry_img0;
  logic      [AXI_ADDR_W-1:0] entry_dst;
  logic      [          31:0] entry_crc;
  logic      [AXI_ADDR_W-1:0] entry_imglist;
  logic      [          31:0] entry_llr;

  dgn_sq_fetch u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .en_i            (en_i),
      .en_rise_i       (en_rise_i),
      .sq_base_i       (sq_base_i),
      .sq_size_i       (sq_size_i),
      .sq_tail_i       (sq_tail_i),
      .halted_i        (halted_i),
      .req_hold_i      (req_hold_i),
      .tags_free_i     (tags_free_i),
      .slot_cfg_i      (slot_cfg_i),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_o        (rd_req),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_beat_valid_i (rd_beat_valid_i),
      .rd_beat_i       (rd_beat_i),
      .rd_beat_ready_o (rd_beat_ready),
      .entry_valid_o   (entry_valid),
      .entry_cid_o     (entry_cid),
      .entry_encode_o  (entry_encode),
      .entry_estimate_o(entry_estimate),
      .entry_xor_o     (entry_xor),
      .entry_bad_o     (entry_bad),
      .entry_first_o   (),
      .entry_last_o    (),
      .entry_nimg_o    (entry_nimg),
      .entry_slot_o    (entry_slot),
      .entry_sched_o   (),
      .entry_geom_o    (entry_geom),
      .entry_img0_o    (entry_img0),
      .entry_dst_o     (entry_dst),
      .entry_crc_o     (entry_crc),
      .entry_imglist_o (entry_imglist),
      .entry_llr_o     (entry_llr),
      .entry_ready_i   (entry_ready_i),
      .head_o          (),
      .err_o           (),
      .busy_o          (),
      .beats_out_o     ()
  );

  // REFERENCE ENTRY
  // Fields by dword and bit as the submission entry lists them
  typedef struct packed {
    logic [7:0]  opcode;
    logic [15:0] cid;
    logic [6:0]  nsrc;
    logic        check;
    logic [2:0]  size;
    logic [3:0]  mq;
    logic [5:0]  pq;
    logic [63:0] img0;
    logic [63:0] imglist;
    logic [63:0] dst;
  } entry_t;

  function automatic entry_t fields(input logic [2*AXI_DATA_W-1:0] raw);
    logic [15:0][31:0] dw;
    entry_t e;
    dw        = raw;
    e.opcode  = dw[0][7:0];
    e.cid     = dw[0][31:16];
    e.nsrc    = dw[1][30:24];
    e.check   = dw[1][31];
    e.size    = dw[2][2:0];
    e.mq      = dw[2][7:4];
    e.pq      = dw[2][13:8];
    e.img0    = {dw[5], dw[4]};
    e.imglist = {dw[7], dw[6]};
    e.dst     = {dw[9], dw[8]};
    return e;
  endfunction

  // S + M bytes of a source or of the destination
  function automatic logic [WIDE_W-1:0] buffer_bytes(input entry_t e);
    return WIDE_W'(512) * (WIDE_W'(e.size) + WIDE_W'(1)) + WIDE_W'(8) * WIDE_W'(e.mq);
  endfunction

  function automatic logic misplaced(input logic [63:0] address);
    return address[4:0] != '0 || address[63:40] != '0;
  endfunction

  function automatic logic ends_high(input logic [63:0] address, input logic [WIDE_W-1:0] bytes);
    return WIDE_W'(address) + bytes > SPACE_END;
  endfunction

  // XOR RULES
  function automatic logic count_broken(input entry_t e);
    return e.nsrc == '0 || e.nsrc > 7'd64;
  endfunction

  function automatic logic mq_broken(input entry_t e);
    return e.mq > 4'd8;
  endfunction

  function automatic logic align_broken(input entry_t e);
    return misplaced(e.img0) || misplaced(e.dst) || (e.nsrc > 7'd1 && misplaced(e.imglist));
  endfunction

  function automatic logic ends_broken(input entry_t e);
    return ends_high(e.img0, buffer_bytes(e)) || ends_high(e.dst, buffer_bytes(e)) ||
        (e.nsrc > 7'd1 && ends_high(e.imglist, WIDE_W'(8) * (WIDE_W'(e.nsrc) - WIDE_W'(1))));
  endfunction

  function automatic logic xor_refused(input entry_t e);
    return count_broken(e) || mq_broken(e) || align_broken(e) || ends_broken(e);
  endfunction

  // ENTRIES IN FLIGHT
  // Two beats make an entry, and the entries leave in the order they arrived.
  logic                     beat_fire;
  logic                     push;
  logic                     pop;
  logic                     half_q;
  logic   [ AXI_DATA_W-1:0] first_q;
  entry_t                   pushed;
  entry_t [QUEUE_DEPTH-1:0] queue_q;
  logic   [    QUEUE_W-1:0] count_q;
  entry_t                   head;

  assign beat_fire = rd_beat_valid_i && rd_beat_ready;
  assign push      = beat_fire && half_q;
  assign pop       = entry_valid && entry_ready_i;
  assign pushed    = fields({rd_beat_i.data, first_q});
  assign head      = queue_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q  <= 1'b0;
      first_q <= '0;
      queue_q <= '0;
      count_q <= '0;
    end else begin
      if (beat_fire) begin
        half_q <= !half_q;
        if (!half_q) begin
          first_q <= rd_beat_i.data;
        end
      end
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (pop) begin
          queue_q[i] <= (i + 1 < QUEUE_DEPTH) ? queue_q[i+1] : '0;
        end
        if (push && 32'(count_q) - 32'(pop) == i) begin
          queue_q[i] <= pushed;
        end
      end
      count_q <= count_q + QUEUE_W'(push) - QUEUE_W'(pop);
    end
  end

  // PROPERTIES
  logic          head_xor;
  dgn_xor_word_t out_word;
  logic          prop_count;
  logic          prop_mq;
  logic          prop_align;
  logic          prop_ends;
  logic          prop_accept;
  logic          prop_fields;

  assign head_xor = entry_valid && head.opcode == OP_XOR;
  assign out_word = dgn_xor_word_t'(entry_llr);

  // NSRC 0 or above 64 is refused
  assign prop_count = !(head_xor && count_broken(head)) || entry_bad;
  // MQ above 8 is refused
  assign prop_mq = !(head_xor && mq_broken(head)) || entry_bad;
  // IMG0, DST and a list in use are 32-byte aligned and below 2^40
  assign prop_align = !(head_xor && align_broken(head)) || entry_bad;
  // Both buffers and a list in use end at or below 2^40
  assign prop_ends = !(head_xor && ends_broken(head)) || entry_bad;
  // Nothing else refuses an XOR entry: no overlap check, and PQ and the slot are not looked at
  assign prop_accept = !(head_xor && !xor_refused(head)) || !entry_bad;
  // Every entry leaves in order with its kind and CID, and an XOR entry with what its job reads
  assign prop_fields = !entry_valid || (count_q != '0 && entry_cid == head.cid &&
      entry_encode == (head.opcode == OP_ENCODE) && entry_estimate == (head.opcode == OP_ESTIMATE) &&
      entry_xor == (head.opcode == OP_XOR) && (!entry_xor || (entry_img0 == head.img0[AXI_ADDR_W-1:0] &&
      entry_dst == head.dst[AXI_ADDR_W-1:0] && entry_imglist == head.imglist[AXI_ADDR_W-1:0] &&
      entry_geom.size == head.size && entry_geom.mq == head.mq && out_word.nsrc == head.nsrc &&
      out_word.check == head.check)));

`ifdef FORMAL
  // Reset in the first cycle
  logic f_started_q = 1'b0;
  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
  end

  // Read errors drop and refetch entries, which this harness does not follow
  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
    end
    assume (!rd_beat_i.err);
  end

  // HELPERS
  // Each stage holds its entry of the queue, with the XOR word in place of the LLR word and,
  // in the second stage, the verdict that the third stage will register.
  function automatic entry_t staged(input dgn_sqe_t q);
    entry_t e;
    e = '{
        opcode: q.opcode,
        cid: q.cid,
        nsrc: q.nsrc,
        check: q.check,
        size: q.size,
        mq: q.mq,
        pq: q.pq,
        img0: q.img0,
        imglist: q.imglist,
        dst: q.dst
    };
    return e;
  endfunction

  function automatic logic word_kept(input dgn_sqe_t q);
    dgn_xor_word_t word;
    word = dgn_xor_word_t'(q.llr);
    return q.opcode != OP_XOR || (word.nsrc == q.nsrc && word.check == q.check);
  endfunction

  logic   [QUEUE_W-1:0] s2_at;
  logic   [QUEUE_W-1:0] s1_at;
  entry_t               s2_entry;
  entry_t               s1_entry;

  assign s2_at    = QUEUE_W'(u_dut.s3_valid_q);
  assign s1_at    = QUEUE_W'(u_dut.s3_valid_q) + QUEUE_W'(u_dut.s2_valid_q);
  assign s2_entry = queue_q[s2_at];
  assign s1_entry = queue_q[s1_at];

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      count_f : assert (prop_count);
      mq_f : assert (prop_mq);
      align_f : assert (prop_align);
      ends_f : assert (prop_ends);
      accept_f : assert (prop_accept);
      fields_f : assert (prop_fields);

      beat_h :
      assert (half_q == u_dut.beat_odd_q && !u_dut.drop_q && (!half_q || u_dut.low_q == first_q));
      count_h :
      assert (count_q == QUEUE_W'(u_dut.s1_valid_q) + QUEUE_W'(u_dut.s2_valid_q) +
                        QUEUE_W'(u_dut.s3_valid_q));
      s1_h :
      assert (!u_dut.s1_valid_q || (staged(u_dut.s1_q) == s1_entry && word_kept(u_dut.s1_q)));
      s2_h :
      assert (!u_dut.s2_valid_q || (staged(
          u_dut.s2_q
      ) == s2_entry && word_kept(
          u_dut.s2_q
      ) && (s2_entry.opcode != OP_XOR || (u_dut.s2_fmt_bad_q || u_dut.s2_ends_high) == xor_refused(
          s2_entry
      ))));
    end
  end

  // The specification's edge cases reach the output
  logic accepted;
  logic refused;
  assign accepted = head_xor && !entry_bad;
  assign refused  = head_xor && entry_bad;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      overlap_c :
      cover (accepted && head.dst == head.img0 && head.nsrc > 7'd1 && head.imglist == head.dst);
      source_end_c : cover (accepted && WIDE_W'(head.img0) + buffer_bytes(head) == SPACE_END);
      list_end_c :
      cover (accepted && head.nsrc > 7'd1 &&
                          WIDE_W'(head.imglist) + WIDE_W'(8) * (WIDE_W'(head.nsrc) - 1) == SPACE_END);
      full_list_c :
      cover (accepted && head.nsrc == 7'd64 &&
                           WIDE_W'(head.imglist) + WIDE_W'(8 * 63) > SPACE_END - WIDE_W'(32));
      pq_c : cover (accepted && head.pq > 6'd32);
      ends_only_c :
      cover (refused && !count_broken(head) && !mq_broken(head) && !align_broken(head));
      three_c : cover (count_q == QUEUE_W'(3) && pop);
    end
  end
`endif

  // CONCURRENT FORM
  `DGN_ASSERT(XorCount_A, prop_count)
  `DGN_ASSERT(XorMq_A, prop_mq)
  `DGN_ASSERT(XorAlign_A, prop_align)
  `DGN_ASSERT(XorEnds_A, prop_ends)
  `DGN_ASSERT(XorAccept_A, prop_accept)
  `DGN_ASSERT(EntryFields_A, prop_fields)

  logic unused_outputs;
  assign unused_outputs = ^{rd_req_valid, rd_req, entry_nimg, entry_slot, entry_crc, entry_geom.pq};

endmodule
