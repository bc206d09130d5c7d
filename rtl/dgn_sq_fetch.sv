// Submission ring reader and descriptor checker.

`include "dgn_assert.svh"

module dgn_sq_fetch
  import dgn_pkg::*;
#(
    parameter int unsigned MAX_ENTRIES = 4  // entries per read transfer
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring registers
    input logic                           en_i,
    input logic                           en_rise_i,
    input logic          [AXI_ADDR_W-1:0] sq_base_i,
    input logic          [RING_IDX_W-1:0] sq_size_i,
    input logic          [RING_IDX_W-1:0] sq_tail_i,
    input logic                           halted_i,
    input logic                           req_hold_i,   // the image-list read takes the port
    input logic          [       TAG_W:0] tags_free_i,
    input dgn_slot_cfg_t [     SLOTS-1:0] slot_cfg_i,

    // Read client
    output logic       rd_req_valid_o,
    output dgn_xfer_t  rd_req_o,
    input  logic       rd_req_ready_i,
    input  logic       rd_beat_valid_i,
    input  dgn_rbeat_t rd_beat_i,
    output logic       rd_beat_ready_o,

    // Checked entry
    output logic                       entry_valid_o,
    output logic      [     CID_W-1:0] entry_cid_o,
    output logic                       entry_encode_o,
    output logic                       entry_estimate_o,
    output logic                       entry_xor_o,
    output logic                       entry_bad_o,
    output logic      [           1:0] entry_first_o,
    output logic      [           1:0] entry_last_o,
    output logic      [    NIMG_W-1:0] entry_nimg_o,
    output logic      [    SLOT_W-1:0] entry_slot_o,
    output logic      [           1:0] entry_sched_o,
    output logic                       entry_pp_o,
    output dgn_geom_t                  entry_geom_o,
    output logic      [AXI_ADDR_W-1:0] entry_img0_o,
    output logic      [AXI_ADDR_W-1:0] entry_dst_o,
    output logic      [          31:0] entry_crc_o,
    output logic      [AXI_ADDR_W-1:0] entry_imglist_o,
    output logic      [          31:0] entry_llr_o,
    input  logic                       entry_ready_i,

    output logic [RING_IDX_W-1:0] head_o,
    output logic                  err_o,
    output logic                  busy_o,
    output logic [     TAG_W+1:0] beats_out_o  // requested beats still to arrive
);

  localparam int unsigned BEATS_PER_ENTRY = SQE_BYTES / AXI_STRB_W;
  localparam int unsigned COUNT_W = $clog2(MAX_ENTRIES + 1);
  localparam int unsigned GAP_W = AXI_ADDR_W + 1;  // signed distance of two addresses
  localparam int unsigned GAP_LOW_W = 20;
  localparam int unsigned GAP_HIGH_W = GAP_W - GAP_LOW_W;
  localparam int unsigned LINE_LSB = 5;
  localparam int unsigned RECORD_BYTES = 32;
  localparam int unsigned LIST_ENTRY_BYTES = 8;
  localparam int unsigned END_LOW_W = IMAGE_LEN_W + 1;  // address bits a buffer length reaches

  // RING POINTERS AND CREDITS
  logic          [ RING_IDX_W-1:0] req_idx_d;
  logic          [ RING_IDX_W-1:0] req_idx_q;  // next entry to request
  logic          [ RING_IDX_W-1:0] head_d;
  logic          [ RING_IDX_W-1:0] head_q;  // next entry to hand over
  logic          [        TAG_W:0] fetch_entries_d;
  logic          [        TAG_W:0] fetch_entries_q;  // requested, not yet handed over
  logic                            drop_d;
  logic                            drop_q;  // discard beats after a read error
  logic                            req_valid_d;
  logic                            req_valid_q;
  dgn_xfer_t                       req_d;
  dgn_xfer_t                       req_q;

  logic                            tail_ahead;
  logic          [ RING_IDX_W-1:0] tail_gap;
  logic          [ RING_IDX_W-1:0] end_gap;
  logic          [        TAG_W:0] credit;
  logic          [    COUNT_W-1:0] req_count;
  logic                            req_load;
  logic                            req_fire;
  logic                            rewind;

  // BEAT COLLECTION
  logic                            beat_odd_d;
  logic                            beat_odd_q;
  logic          [ AXI_DATA_W-1:0] low_d;
  logic          [ AXI_DATA_W-1:0] low_q;
  logic                            beat_fire;
  logic                            beat_drop;
  logic                            entry_drop;
  logic                            s1_load;
  dgn_sqe_t                        s1_d;

  // PIPELINE
  logic                            s1_valid_q;
  logic                            s2_valid_q;
  logic                            s3_valid_q;
  logic                            s1_ready;
  logic                            s2_ready;
  logic                            s3_ready;
  logic                            stage_free;  // room for an entry whatever the engine takes
  dgn_sqe_t                        s1_q;
  dgn_sqe_t                        s2_q;
  dgn_sqe_t                        s3_q;
  logic                            s2_fmt_bad_q;
  logic          [IMAGE_LEN_W-1:0] s2_src_len_q;
  logic          [IMAGE_LEN_W-1:0] s2_dst_len_q;
  logic          [      GAP_W-1:0] s2_dst_gap_q;
  logic          [      GAP_W-1:0] s2_src_gap_q;
  logic                            s3_bad_q;
  logic                            s2_xor;
  dgn_xor_word_t                   s2_xor_word;
  logic          [IMAGE_LEN_W-1:0] s2_list_len;
  logic                            s2_ends_high;
  logic                            entry_fire;

  // Stage 1 checks
  logic                            s1_encode;
  logic                            s1_decode;
  logic                            s1_estimate;
  logic                            s1_xor;
  dgn_xor_word_t                   s1_xor_word;
  logic                            s1_xor_bad;
  logic                            s1_fmt_bad;
  logic                            s1_images_bad;
  logic                            s1_decode_bad;
  logic                            s1_estimate_bad;
  dgn_geom_t                       s1_geom;
  logic          [IMAGE_LEN_W-1:0] s1_info_len;
  logic          [IMAGE_LEN_W-1:0] s1_image_len;
  logic          [IMAGE_LEN_W-1:0] s1_dst_len;
  logic          [      GAP_W-1:0] s1_dst_gap;  // destination less source
  logic          [      GAP_W-1:0] s1_src_gap;  // source less destination
  logic                            s2_dst_in_src;
  logic                            s2_src_in_dst;
  logic                            s2_overlap;

  // Signed distance of two ring addresses
  // The upper half is formed for both borrows of the lower half and then selected, because
  // synthesis lays a plain 41-bit difference out as one ripple chain that misses the clock.
  function automatic logic [GAP_W-1:0] distance(input logic [AXI_ADDR_W-1:0] to,
                                                input logic [AXI_ADDR_W-1:0] from);
    logic [GAP_LOW_W:0] low;
    logic [GAP_HIGH_W-1:0] high_to;
    logic [GAP_HIGH_W-1:0] high_from;
    logic [GAP_HIGH_W-1:0] high_same;
    logic [GAP_HIGH_W-1:0] high_less;
    low = {1'b0, to[GAP_LOW_W-1:0]} - {1'b0, from[GAP_LOW_W-1:0]};
    high_to = GAP_HIGH_W'(to[AXI_ADDR_W-1:GAP_LOW_W]);
    high_from = GAP_HIGH_W'(from[AXI_ADDR_W-1:GAP_LOW_W]);
    high_same = high_to - high_from;
    high_less = high_to + ~high_from;
    return {low[GAP_LOW_W] ? high_less : high_same, low[GAP_LOW_W-1:0]};
  endfunction

  // Buffer of len bytes from a line ending above the address space
  // A length below 2^13 can only carry out of the low 14 bits when all higher bits are set.
  // Only the line of the base is taken, as an unaligned base fails its own check.
  function automatic logic ends_above(input logic [AXI_ADDR_W-1:LINE_LSB] line,
                                      input logic [IMAGE_LEN_W-1:0] len);
    logic [END_LOW_W:0] low_end;
    low_end = {1'b0, line[END_LOW_W-1:LINE_LSB], LINE_LSB'(0)} + (END_LOW_W + 1)'(len);
    return &line[AXI_ADDR_W-1:END_LOW_W] && low_end > (END_LOW_W + 1)'(2 ** END_LOW_W);
  endfunction

  // REQUEST
  assign tail_ahead = sq_tail_i > req_idx_q;
  assign tail_gap   = sq_tail_i - req_idx_q;
  assign end_gap    = sq_size_i - req_idx_q;
  assign credit     = tags_free_i - fetch_entries_q;

  // Entries to request: stop at the tail, at the ring end and at the free tags
  always_comb begin
    req_count = '0;
    for (int k = 1; k <= MAX_ENTRIES; k++) begin
      if ((!tail_ahead || tail_gap >= RING_IDX_W'(k)) && end_gap >= RING_IDX_W'(k - 1) &&
          credit >= (TAG_W + 1)'(k)) begin
        req_count = COUNT_W'(k);
      end
    end
  end

  assign req_load = !req_valid_q && en_i && !en_rise_i && !halted_i && !drop_q && !req_hold_i &&
      sq_tail_i != req_idx_q && req_count != '0;
  assign req_fire = req_valid_q && rd_req_ready_i;

  always_comb begin
    req_valid_d = req_valid_q;
    req_d       = req_q;
    req_idx_d   = req_idx_q;
    if (req_fire) begin
      req_valid_d = 1'b0;
    end
    if (req_load) begin
      req_valid_d = 1'b1;
      req_d.addr  = sq_base_i + AXI_ADDR_W'({req_idx_q, 6'b0});
      req_d.beats = XFER_BEATS_W'(req_count * BEATS_PER_ENTRY);
      if (end_gap == RING_IDX_W'(req_count - 1'b1)) begin
        req_idx_d = '0;
      end else begin
        req_idx_d = req_idx_q + RING_IDX_W'(req_count);
      end
    end
    if (rewind) begin
      req_idx_d = head_q;
    end
    if (en_rise_i) begin
      req_idx_d = '0;
    end
  end

  assign rd_req_valid_o  = req_valid_q;
  assign rd_req_o        = req_q;

  // BEATS
  // Beats pair up into entries because every transfer holds whole entries. An error on
  // the first half sets drop, which then discards the second half as well.
  // The second half is taken only while a check stage is empty, not on s1_ready, so the
  // ready leaves from flops and not through the allocation of the engine. A full pipeline
  // that moves on in this cycle costs one cycle of the read bus.
  assign stage_free      = !s1_valid_q || !s2_valid_q || !s3_valid_q;
  assign rd_beat_ready_o = drop_q || !beat_odd_q || stage_free;
  assign beat_fire       = rd_beat_valid_i && rd_beat_ready_o;
  assign beat_drop       = drop_q || rd_beat_i.err;
  assign entry_drop      = beat_fire && beat_odd_q && beat_drop;
  assign s1_load         = beat_fire && beat_odd_q && !beat_drop;
  assign err_o           = beat_fire && rd_beat_i.err && !drop_q;

  always_comb begin
    beat_odd_d = beat_odd_q;
    low_d      = low_q;
    drop_d     = drop_q;
    if (beat_fire) begin
      beat_odd_d = !beat_odd_q;
      if (!beat_odd_q) begin
        low_d = rd_beat_i.data;
      end
      if (rd_beat_i.err) begin
        drop_d = 1'b1;
      end
    end
    if (rewind) begin
      drop_d = 1'b0;
    end
  end

  // Retry from the failed entry once every beat in flight has been drained
  assign rewind = drop_q && !halted_i && fetch_entries_q == '0;

  // XOR jobs carry NSRC and CHECK in the LLR word from here on, which they do not use, so the
  // pipeline and the descriptor store keep no extra bits for them.
  always_comb begin
    s1_d = dgn_sqe_t'({rd_beat_i.data, low_q});
    if (s1_d.opcode == OP_XOR) begin
      s1_d.llr = dgn_xor_word_t'{rsvd: '0, check: s1_d.check, nsrc: s1_d.nsrc};
    end
  end

  // PIPELINE HANDSHAKES
  assign s3_ready = !s3_valid_q || entry_ready_i;
  assign s2_ready = !s2_valid_q || s3_ready;
  assign s1_ready = !s1_valid_q || s2_ready;
  assign entry_fire = s3_valid_q && entry_ready_i;

  // STAGE 1 FORMAT CHECKS
  assign s1_encode = s1_q.opcode == OP_ENCODE;
  assign s1_decode = s1_q.opcode == OP_DECODE;
  assign s1_estimate = s1_q.opcode == OP_ESTIMATE;
  assign s1_xor = s1_q.opcode == OP_XOR;
  assign s1_xor_word = dgn_xor_word_t'(s1_q.llr);
  assign s1_geom = '{size: s1_q.size, mq: s1_q.mq, pq: s1_q.pq};

  assign s1_images_bad = s1_q.nimg == '0 || s1_q.nimg > 3'(IMAGES_MAX) ||
      (s1_q.nimg > 3'd1 && (s1_q.imglist[4:0] != '0 || s1_q.imglist[63:AXI_ADDR_W] != '0));

  assign s1_decode_bad = s1_q.first == 2'd3 || s1_q.last == 2'd3 || s1_q.first > s1_q.last ||
      (s1_q.last == STAGE_SOFT && s1_q.nimg == 3'd1) || s1_images_bad;

  // Both addresses are aligned once the other checks pass, so the record and the list
  // overlap exactly when they name the same line.
  assign s1_estimate_bad = s1_images_bad || (s1_q.nimg > 3'd1 &&
      s1_q.dst[AXI_ADDR_W-1:LINE_LSB] == s1_q.imglist[AXI_ADDR_W-1:LINE_LSB]);

  assign s1_xor_bad = s1_xor_word.nsrc == '0 ||
      s1_xor_word.nsrc > SRC_COUNT_W'(XOR_SOURCES_MAX) || (s1_xor_word.nsrc > SRC_COUNT_W'(1) &&
      (s1_q.imglist[4:0] != '0 || s1_q.imglist[63:AXI_ADDR_W] != '0));

  // An XOR job ignores PQ
  assign s1_fmt_bad = !(s1_encode || s1_decode || s1_estimate || s1_xor) ||
      s1_q.mq > MQ_W'(MQ_MAX) || (!s1_xor && s1_q.pq > PQ_W'(PQ_MAX)) || s1_q.img0[4:0] != '0 ||
      s1_q.img0[63:AXI_ADDR_W] != '0 || s1_q.dst[4:0] != '0 || s1_q.dst[63:AXI_ADDR_W] != '0 ||
      (s1_decode && s1_decode_bad) || (s1_estimate && s1_estimate_bad) || (s1_xor && s1_xor_bad);

  // Lengths and distances for the overlap check
  // The ranges overlap when dst < img0 + src_len and img0 < dst + dst_len. Both are checked
  // as distances against lengths, so no wide sum waits on the length logic.
  assign s1_info_len = info_bytes(s1_geom);
  assign s1_image_len = image_bytes(s1_geom, slot_cfg_i[s1_q.slot].mb);
  assign s1_dst_len = s1_encode ? s1_image_len : s1_estimate ? IMAGE_LEN_W'(RECORD_BYTES) :
      s1_info_len;
  assign s1_dst_gap = distance(s1_q.dst[AXI_ADDR_W-1:0], s1_q.img0[AXI_ADDR_W-1:0]);
  assign s1_src_gap = distance(s1_q.img0[AXI_ADDR_W-1:0], s1_q.dst[AXI_ADDR_W-1:0]);

  // STAGE 2 OVERLAP
  assign s2_dst_in_src = $signed(s2_dst_gap_q) < $signed(GAP_W'(s2_src_len_q));
  assign s2_src_in_dst = $signed(s2_src_gap_q) < $signed(GAP_W'(s2_dst_len_q));
  assign s2_overlap = s2_dst_in_src && s2_src_in_dst;

  // STAGE 2 XOR BUFFER ENDS
  // An XOR job has no overlap check. Its sources, destination and list must end at or below
  // the top of the address space instead.
  assign s2_xor = s2_q.opcode == OP_XOR;
  assign s2_xor_word = dgn_xor_word_t'(s2_q.llr);
  assign s2_list_len = IMAGE_LEN_W'(s2_xor_word.nsrc - 1'b1) * IMAGE_LEN_W'(LIST_ENTRY_BYTES);
  assign s2_ends_high = ends_above(
      s2_q.img0[AXI_ADDR_W-1:LINE_LSB], s2_src_len_q
  ) || ends_above(
      s2_q.dst[AXI_ADDR_W-1:LINE_LSB], s2_src_len_q
  ) || (s2_xor_word.nsrc > SRC_COUNT_W'(1) && ends_above(
      s2_q.imglist[AXI_ADDR_W-1:LINE_LSB], s2_list_len
  ));

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_idx_q       <= '0;
      head_q          <= '0;
      fetch_entries_q <= '0;
      drop_q          <= 1'b0;
      req_valid_q     <= 1'b0;
      req_q           <= '0;
      beat_odd_q      <= 1'b0;
      s1_valid_q      <= 1'b0;
      s2_valid_q      <= 1'b0;
      s3_valid_q      <= 1'b0;
    end else begin
      req_idx_q       <= req_idx_d;
      head_q          <= head_d;
      fetch_entries_q <= fetch_entries_d;
      drop_q          <= drop_d;
      req_valid_q     <= req_valid_d;
      req_q           <= req_d;
      beat_odd_q      <= beat_odd_d;
      if (s1_ready) begin
        s1_valid_q <= s1_load;
      end
      if (s2_ready) begin
        s2_valid_q <= s1_valid_q;
      end
      if (s3_ready) begin
        s3_valid_q <= s2_valid_q;
      end
    end
  end

  // Datapath registers need no reset
  always_ff @(posedge clk_i) begin
    low_q <= low_d;
    if (s1_ready && s1_load) begin
      s1_q <= s1_d;
    end
    if (s2_ready && s1_valid_q) begin
      s2_q         <= s1_q;
      s2_fmt_bad_q <= s1_fmt_bad;
      s2_src_len_q <= (s1_encode || s1_xor) ? s1_info_len : s1_image_len;
      s2_dst_len_q <= s1_dst_len;
      s2_dst_gap_q <= s1_dst_gap;
      s2_src_gap_q <= s1_src_gap;
    end
    if (s3_ready && s2_valid_q) begin
      s3_q     <= s2_q;
      s3_bad_q <= s2_fmt_bad_q || (s2_xor ? s2_ends_high : s2_overlap);
    end
  end

  // HEAD AND ENTRY COUNT
  always_comb begin
    head_d          = head_q;
    fetch_entries_d = fetch_entries_q;
    if (entry_fire) begin
      head_d = (head_q == sq_size_i) ? '0 : head_q + 1'b1;
    end
    if (en_rise_i) begin
      head_d = '0;
    end
    fetch_entries_d = fetch_entries_q + (req_load ? (TAG_W + 1)'(req_count) : '0) -
        (TAG_W + 1)'(entry_fire) - (TAG_W + 1)'(entry_drop);
  end

  // OUTPUTS
  assign entry_valid_o    = s3_valid_q;
  assign entry_cid_o      = s3_q.cid;
  assign entry_encode_o   = s3_q.opcode == OP_ENCODE;
  assign entry_estimate_o = s3_q.opcode == OP_ESTIMATE;
  assign entry_xor_o      = s3_q.opcode == OP_XOR;
  assign entry_bad_o      = s3_bad_q;
  assign entry_first_o    = s3_q.first;
  assign entry_last_o     = s3_q.last;
  assign entry_nimg_o     = s3_q.nimg;
  assign entry_slot_o     = s3_q.slot;
  assign entry_sched_o    = s3_q.sched;
  assign entry_pp_o       = s3_q.pp;
  assign entry_geom_o     = '{size: s3_q.size, mq: s3_q.mq, pq: s3_q.pq};
  assign entry_img0_o     = s3_q.img0[AXI_ADDR_W-1:0];
  assign entry_dst_o      = s3_q.dst[AXI_ADDR_W-1:0];
  assign entry_crc_o      = s3_q.crc;
  assign entry_imglist_o  = s3_q.imglist[AXI_ADDR_W-1:0];
  assign entry_llr_o      = s3_q.llr;
  assign head_o           = head_q;
  assign busy_o           = fetch_entries_q != '0;

  // BEATS IN FLIGHT
  // Entries counted since their request and not yet in the pipeline or waiting to be
  // requested still have their beats on the bus, less the first half already taken.
  always_comb begin
    logic [TAG_W:0] staged;
    logic [TAG_W:0] unsent;
    logic [TAG_W:0] open_entries;
    staged = (TAG_W + 1)'(s1_valid_q) + (TAG_W + 1)'(s2_valid_q) + (TAG_W + 1)'(s3_valid_q);
    unsent = req_valid_q ? (TAG_W + 1)'(req_q.beats / BEATS_PER_ENTRY) : '0;
    open_entries = fetch_entries_q - staged - unsent;
    beats_out_o = {open_entries, 1'b0} - (TAG_W + 2)'(beat_odd_q);
  end

  // Fields the engine does not use, kept out of the final stage by synthesis
  logic unused_fields;
  assign unused_fields = ^{s3_q.dw15, s3_q.dw14, s3_q.dw13, s3_q.dw12, s3_q.dw11,
                           s3_q.dst[63:AXI_ADDR_W], s3_q.imglist[63:AXI_ADDR_W],
                           s3_q.img0[63:AXI_ADDR_W], s3_q.dw2_rsvd, s3_q.dw2_rsvd_b,
                           s3_q.check, s3_q.nsrc, s3_q.dw1_rsvd_d, s3_q.dw1_rsvd_c, s3_q.dw1_rsvd_b,
                           s3_q.dw1_rsvd_a2, s3_q.dw1_rsvd_a1, s3_q.dw1_rsvd_a0, s3_q.dw0_rsvd,
                           rd_beat_i.last};

  logic unused_xor_word;
  assign unused_xor_word = ^{s1_xor_word.rsvd, s1_xor_word.check, s2_xor_word.rsvd,
                             s2_xor_word.check};

  // ASSERTIONS
  `DGN_ASSERT_HANDSHAKE(RdReqStable_A, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `DGN_ASSERT_HANDSHAKE(EntryStable_A, entry_valid_o, entry_ready_i, {entry_cid_o, entry_bad_o,
                                                                      entry_img0_o, entry_dst_o})
  `DGN_ASSERT_KNOWN(RdReqValidKnown_A, rd_req_valid_o)
  `DGN_ASSERT_KNOWN(EntryValidKnown_A, entry_valid_o)
  `DGN_ASSERT_HANDSHAKE(EntryPpStable_A, entry_valid_o, entry_ready_i, entry_pp_o)
  `DGN_ASSERT(ReqBeatsEven_A, rd_req_valid_o |-> !rd_req_o.beats[0] && rd_req_o.beats != '0)
  `DGN_ASSERT(CreditHeld_A, fetch_entries_q <= tags_free_i)
  `DGN_ASSERT(NoFetchWhenHalted_A, req_load |-> !halted_i && en_i)
  `DGN_ASSERT(LastOnEntryEnd_A, beat_fire && rd_beat_i.last |-> beat_odd_q)
  `DGN_ASSERT(EntryLoadHasRoom_A, s1_load |-> s1_ready)
  `DGN_COVER(BeatHeldWhilePipelineMoves_C,
             rd_beat_valid_i && beat_odd_q && !drop_q && !stage_free && s1_ready)
  `DGN_ASSERT(BeatExpected_A, rd_beat_valid_i |-> fetch_entries_q != '0)
  `DGN_ASSERT(HeadInRing_A, en_i && !en_rise_i |-> head_q <= sq_size_i)
  `DGN_ASSERT(NoFetchOverList_A, req_load |-> !req_hold_i)

`ifndef SYNTHESIS
  // Beats requested on the bus and not yet taken, counted directly
  logic [TAG_W+1:0] beats_open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_open_q <= '0;
    end else begin
      beats_open_q <= beats_open_q + (req_fire ? (TAG_W + 2)'(req_q.beats) : '0) -
          (TAG_W + 2)'(beat_fire);
    end
  end
  `DGN_ASSERT(BeatsOutCounted_A, beats_out_o == beats_open_q)
`endif
  `DGN_COVER(FetchMany_C,
             req_fire && rd_req_o.beats == XFER_BEATS_W'(MAX_ENTRIES * BEATS_PER_ENTRY))
  `DGN_COVER(FetchWrap_C, req_load && req_idx_d == '0)
  `DGN_COVER(FetchRewind_C, rewind)
  `DGN_COVER(EntryOverlap_C, s3_ready && s2_valid_q && s2_overlap && !s2_fmt_bad_q)
  `DGN_COVER(EstimateListOverlap_C, s1_valid_q && s1_estimate && !s1_images_bad && s1_estimate_bad)
  `DGN_COVER(EstimateRecordOverlap_C,
             s3_ready && s2_valid_q && s2_overlap && !s2_fmt_bad_q && s2_q.opcode == OP_ESTIMATE)
  `DGN_COVER(XorEndsHigh_C, s3_ready && s2_valid_q && s2_xor && s2_ends_high && !s2_fmt_bad_q)
  `DGN_COVER(XorOverlapIgnored_C,
             s3_ready && s2_valid_q && s2_xor && s2_overlap && !s2_ends_high && !s2_fmt_bad_q)
  `DGN_ASSERT(
      XorWordInLlr_A,
      s1_valid_q && s1_xor |-> s1_xor_word.nsrc == s1_q.nsrc && s1_xor_word.check == s1_q.check)
  `DGN_COVER(FetchHeldForList_C, req_hold_i && !req_valid_q && sq_tail_i != req_idx_q)

endmodule
