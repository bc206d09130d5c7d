// Descriptor store and the in-order job queues to the fast path and the encoder.
`include "dgn_assert.svh"

module dgn_job_dispatch
  import dgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // New job
    input logic        push_valid_i,
    input logic        push_encode_i,
    input dgn_fp_cmd_t push_cmd_i,

    // Fast path
    output logic        fp_cmd_valid_o,
    output dgn_fp_cmd_t fp_cmd_o,
    input  logic        fp_cmd_ready_i,

    // Encoder
    output logic         enc_cmd_valid_o,
    output dgn_enc_cmd_t enc_cmd_o,
    input  logic         enc_cmd_ready_i,

    output logic [TAGS-1:0] dispatched_o,
    output logic [ TAG_W:0] queued_o
);

  localparam int unsigned CMD_W = $bits(dgn_fp_cmd_t);
  localparam int unsigned COUNT_W = $clog2(TAGS + 1);

  // TAG QUEUES
  logic                       fp_push;
  logic                       enc_push;
  logic                       fp_push_ready;
  logic                       enc_push_ready;
  logic                       fp_head_valid;
  logic                       enc_head_valid;
  logic         [  TAG_W-1:0] fp_head_tag;
  logic         [  TAG_W-1:0] enc_head_tag;
  logic                       fp_pop;
  logic                       enc_pop;
  logic         [COUNT_W-1:0] fp_count;
  logic         [COUNT_W-1:0] enc_count;

  // DESCRIPTOR READ
  logic                       fp_slot_free;
  logic                       enc_slot_free;
  logic                       read_valid_d;
  logic                       read_valid_q;
  logic                       read_encode_d;
  logic                       read_encode_q;
  logic         [  TAG_W-1:0] read_tag;
  logic         [  CMD_W-1:0] read_data;
  dgn_fp_cmd_t                read_cmd;

  // COMMAND REGISTERS
  logic                       fp_valid_d;
  logic                       fp_valid_q;
  logic                       enc_valid_d;
  logic                       enc_valid_q;
  dgn_fp_cmd_t                fp_cmd_q;
  dgn_enc_cmd_t               enc_cmd_q;
  logic                       fp_fire;
  logic                       enc_fire;

  assign fp_push  = push_valid_i && !push_encode_i;
  assign enc_push = push_valid_i && push_encode_i;

  dgn_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_fp_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fp_push),
      .in_ready_o (fp_push_ready),
      .in_data_i  (push_cmd_i.tag),
      .out_valid_o(fp_head_valid),
      .out_ready_i(fp_pop),
      .out_data_o (fp_head_tag),
      .count_o    (fp_count)
  );

  dgn_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_enc_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (enc_push),
      .in_ready_o (enc_push_ready),
      .in_data_i  (push_cmd_i.tag),
      .out_valid_o(enc_head_valid),
      .out_ready_i(enc_pop),
      .out_data_o (enc_head_tag),
      .count_o    (enc_count)
  );

  // DESCRIPTOR STORE
  dgn_ram_1r1w #(
      .DEPTH  (TAGS),
      .WIDTH  (CMD_W),
      .TAIL_RF(1)
  ) u_desc_ram (
      .clk_i  (clk_i),
      .we_i   (push_valid_i),
      .waddr_i(push_cmd_i.tag),
      .wdata_i(push_cmd_i),
      .re_i   (fp_pop || enc_pop),
      .raddr_i(read_tag),
      .rdata_o(read_data)
  );

  // QUEUE HEAD READ
  // The store returns the old word when a tag is read in the cycle it is written, so a
  // queue head that is being written this cycle waits one cycle.
  assign fp_slot_free = !fp_valid_q && !(read_valid_q && !read_encode_q);
  assign enc_slot_free = !enc_valid_q && !(read_valid_q && read_encode_q);
  assign fp_pop = fp_head_valid && fp_slot_free && !(push_valid_i && push_cmd_i.tag == fp_head_tag);
  assign enc_pop       = enc_head_valid && enc_slot_free && !fp_pop &&
      !(push_valid_i && push_cmd_i.tag == enc_head_tag);
  assign read_tag = fp_pop ? fp_head_tag : enc_head_tag;
  assign read_valid_d = fp_pop || enc_pop;
  assign read_encode_d = enc_pop;
  assign read_cmd = dgn_fp_cmd_t'(read_data);

  // COMMAND REGISTERS
  assign fp_fire = fp_valid_q && fp_cmd_ready_i;
  assign enc_fire = enc_valid_q && enc_cmd_ready_i;

  always_comb begin
    fp_valid_d  = fp_valid_q && !fp_cmd_ready_i;
    enc_valid_d = enc_valid_q && !enc_cmd_ready_i;
    if (read_valid_q && !read_encode_q) begin
      fp_valid_d = 1'b1;
    end
    if (read_valid_q && read_encode_q) begin
      enc_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      read_encode_q <= 1'b0;
      fp_valid_q    <= 1'b0;
      enc_valid_q   <= 1'b0;
    end else begin
      read_valid_q  <= read_valid_d;
      read_encode_q <= read_encode_d;
      fp_valid_q    <= fp_valid_d;
      enc_valid_q   <= enc_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q && !read_encode_q) begin
      fp_cmd_q <= read_cmd;
    end
    if (read_valid_q && read_encode_q) begin
      enc_cmd_q <= '{
          tag: read_cmd.tag,
          slot: read_cmd.slot,
          code: read_cmd.code,
          geom: read_cmd.geom,
          src: read_cmd.img0,
          dst: read_cmd.dst
      };
    end
  end

  // OUTPUTS
  assign fp_cmd_valid_o = fp_valid_q;
  assign fp_cmd_o = fp_cmd_q;
  assign enc_cmd_valid_o = enc_valid_q;
  assign enc_cmd_o = enc_cmd_q;
  assign dispatched_o    = (fp_fire ? TAGS'(1) << fp_cmd_q.tag : '0) |
      (enc_fire ? TAGS'(1) << enc_cmd_q.tag : '0);
  assign queued_o        = (TAG_W + 1)'(fp_count) + (TAG_W + 1)'(enc_count) +
      (TAG_W + 1)'(read_valid_q) + (TAG_W + 1)'(fp_valid_q) + (TAG_W + 1)'(enc_valid_q);

  // ASSERTIONS
  `DGN_ASSERT_HANDSHAKE(FpCmdStable, fp_cmd_valid_o, fp_cmd_ready_i, fp_cmd_o)
  `DGN_ASSERT_HANDSHAKE(EncCmdStable, enc_cmd_valid_o, enc_cmd_ready_i, enc_cmd_o)
  `DGN_ASSERT_KNOWN(FpCmdValidKnown, fp_cmd_valid_o)
  `DGN_ASSERT_KNOWN(EncCmdValidKnown, enc_cmd_valid_o)
  `DGN_ASSERT(FpQueueRoom, fp_push |-> fp_push_ready)
  `DGN_ASSERT(EncQueueRoom, enc_push |-> enc_push_ready)
  `DGN_ASSERT(QueuedBound, queued_o <= (TAG_W + 1)'(TAGS))
  `DGN_ASSERT(FpLoadFree, read_valid_q && !read_encode_q |-> !fp_valid_q)
  `DGN_ASSERT(EncLoadFree, read_valid_q && read_encode_q |-> !enc_valid_q)
  `DGN_COVER(BothDispatch, fp_fire && enc_fire)
  `DGN_COVER(FpBackpressure, fp_cmd_valid_o && !fp_cmd_ready_i)

endmodule
