// Descriptor store, the in-order job queues to the fast path, the encoder and min-sum, and the
// image-list step of estimates.

`include "dgn_assert.svh"

module dgn_job_dispatch
  import dgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dgn_slot_cfg_t [SLOTS-1:0] slot_cfg_i,

    // New job
    input logic        push_valid_i,
    input logic        push_encode_i,
    input logic        push_ms_i,      // first stage is min-sum, or an XOR job
    input dgn_fp_cmd_t push_cmd_i,
    input dgn_ms_cmd_t push_ms_cmd_i,  // stage holds FIRST
    input dgn_stage_e  push_last_i,    // STAGE_XOR marks an XOR job
    input logic        push_pp_i,      // a decode with PP set

    // PP_CTRL, constant while any job is held
    input logic [PP_WEIGHT_W-1:0] pp_wmax_i,
    input logic [     ITER_W-1:0] pp_cap_i,

    // Job moving to the next stage
    input logic                   esc_valid_i,
    input logic       [TAG_W-1:0] esc_tag_i,
    input dgn_stage_e             esc_stage_i,

    // Fast path
    output logic        fp_cmd_valid_o,
    output dgn_fp_cmd_t fp_cmd_o,
    input  logic        fp_cmd_ready_i,

    // Image list of the estimate at the fast-path head, one beat on the ring client
    output logic                        list_req_valid_o,
    output logic       [AXI_ADDR_W-1:0] list_req_addr_o,
    input  logic                        list_req_ready_i,
    output logic                        list_wait_o,        // read accepted, beat not yet taken
    input  logic                        list_beat_valid_i,
    input  dgn_rbeat_t                  list_beat_i,

    // Estimate ending here with no image handed over
    output logic                    est_done_valid_o,
    output logic        [TAG_W-1:0] est_done_tag_o,
    output dgn_status_e             est_done_status_o,
    input  logic                    est_done_ready_i,
    output logic        [TAG_W-1:0] est_tag_o,          // abort lookup
    input  logic                    est_aborted_i,

    // Encoder
    output logic         enc_cmd_valid_o,
    output dgn_enc_cmd_t enc_cmd_o,
    input  logic         enc_cmd_ready_i,

    // Min-sum engine, one stage in flight
    output logic                    ms_cmd_valid_o,
    output dgn_ms_cmd_t             ms_cmd_o,
    input  logic                    ms_cmd_ready_i,
    input  logic                    ms_rsp_fire_i,
    output dgn_stage_e              ms_stage_o,      // stage in flight
    output logic                    ms_more_o,       // its failure goes to the soft stage
    output logic                    ms_pp_o,         // its command had PP
    output logic        [TAG_W-1:0] ms_tag_o,

    output logic [TAGS-1:0] dispatched_o,
    output logic [ TAG_W:0] queued_o
);

  localparam int unsigned COUNT_W = $clog2(TAGS + 1);
  localparam int unsigned LINE_LSB = 5;  // addresses are 32-byte aligned after the checks
  localparam int unsigned LINE_W = AXI_ADDR_W - LINE_LSB;
  localparam int unsigned MS_ENTRY_W = TAG_W + 1;

  // The tag is the store address and the code comes from the slot, which cannot change
  // while the job holds its use count.
  typedef struct packed {
    logic [SLOT_W-1:0]                      slot;
    dgn_geom_t                              geom;
    logic [LINE_W-1:0]                      img0;
    logic [LINE_W-1:0]                      dst;
    logic [31:0]                            crc;
    logic [BF_SCHED_W-1:0]                  thresholds;
    logic [ITER_W-1:0]                      bf_cap;
    dgn_stage_e                             last;
    logic [NIMG_W-1:0]                      nimg;
    logic [LINE_W-1:0]                      imglist;
    logic [LLR_ENTRIES-1:0][LLR_CODE_W-1:0] llr;
    logic [ITER_W-1:0]                      ms_cap;
    logic [MS_OFFSET_W-1:0]                 ms_offset;
    logic                                   estimate;
    logic                                   pp;
  } desc_t;

  // Stored word. It fills the register-file slices exactly, so the estimate mark is kept as
  // LAST = STAGE_XOR to leave room for PP. LAST of an estimate means nothing, and an XOR job
  // never reaches the fast-path queue, so the mark is read on the fast-path side only.
  typedef struct packed {
    logic [SLOT_W-1:0]                      slot;
    dgn_geom_t                              geom;
    logic [LINE_W-1:0]                      img0;
    logic [LINE_W-1:0]                      dst;
    logic [31:0]                            crc;
    logic [BF_SCHED_W-1:0]                  thresholds;
    logic [ITER_W-1:0]                      bf_cap;
    dgn_stage_e                             last;  // STAGE_XOR on an XOR job and an estimate
    logic [NIMG_W-1:0]                      nimg;
    logic [LINE_W-1:0]                      imglist;
    logic [LLR_ENTRIES-1:0][LLR_CODE_W-1:0] llr;
    logic [ITER_W-1:0]                      ms_cap;
    logic [MS_OFFSET_W-1:0]                 ms_offset;
    logic                                   pp;
  } store_t;

  typedef enum logic [1:0] {
    UNIT_FP  = 2'd0,
    UNIT_ENC = 2'd1,
    UNIT_MS  = 2'd2
  } unit_e;

  // Image-list step of an estimate. One estimate at a time holds the fast-path command
  // register, so no other command reaches the fast path before its last image.
  typedef enum logic [2:0] {
    EST_IDLE,
    EST_START,       // aborted while queued, one image, or a list to read
    EST_LIST,        // list read requested
    EST_WAIT,        // list beat due
    EST_CHECK,       // list entries, one a cycle
    EST_READ_ERROR,
    EST_BAD_DESC,
    EST_ABORTED
  } est_state_e;

  localparam int unsigned STORE_W = $bits(store_t);
  localparam int unsigned LIST_ENTRIES = IMAGES_MAX - 1;
  localparam int unsigned LIST_IDX_W = $clog2(LIST_ENTRIES);
  localparam int unsigned ENTRY_BITS = 64;
  localparam int unsigned NEAR_W = 8;  // line distance below 256 decided by the low bits
  localparam int unsigned XOR_LLR_ENTRIES = (SRC_COUNT_W + LLR_CODE_W) / LLR_CODE_W;  // NSRC, CHECK

  // TAG QUEUES
  logic                             fp_push;
  logic                             enc_push;
  logic                             ms_push;
  logic                             fp_push_ready;
  logic                             enc_push_ready;
  logic                             ms_push_ready;
  logic          [  MS_ENTRY_W-1:0] ms_push_entry;
  logic                             fp_head_valid;
  logic                             enc_head_valid;
  logic                             ms_head_valid;
  logic          [       TAG_W-1:0] fp_head_tag;
  logic          [       TAG_W-1:0] enc_head_tag;
  logic          [       TAG_W-1:0] ms_head_tag;
  logic                             ms_head_soft;
  logic                             fp_pop;
  logic                             enc_pop;
  logic                             ms_pop;
  logic          [     COUNT_W-1:0] fp_count;
  logic          [     COUNT_W-1:0] enc_count;
  logic          [     COUNT_W-1:0] ms_count;

  // DESCRIPTOR READ
  store_t                           push_store;
  logic                             fp_slot_free;
  logic                             enc_slot_free;
  logic                             ms_slot_free;
  logic                             read_valid_d;
  logic                             read_valid_q;
  unit_e                            read_unit_d;
  unit_e                            read_unit_q;
  logic          [       TAG_W-1:0] read_tag_d;
  logic          [       TAG_W-1:0] read_tag_q;
  logic                             read_soft_q;
  logic          [     STORE_W-1:0] read_data;
  store_t                           read_store;
  desc_t                            read_desc;
  dgn_slot_cfg_t                    read_code;
  logic                             read_fp;
  logic                             read_enc;
  logic                             read_ms;
  logic                             read_xor;
  dgn_ms_cmd_t                      ms_next;
  dgn_xor_word_t                    ms_xor_word;

  // COMMAND REGISTERS
  logic                             fp_valid_d;
  logic                             fp_valid_q;
  logic                             enc_valid_d;
  logic                             enc_valid_q;
  logic                             ms_valid_d;
  logic                             ms_valid_q;
  dgn_fp_cmd_t                      fp_cmd_q;
  dgn_enc_cmd_t                     enc_cmd_q;
  dgn_ms_cmd_t                      ms_cmd_q;
  logic                             ms_more_q;
  logic                             ms_pp;
  logic                             fp_fire;
  logic                             enc_fire;
  logic                             ms_fire;

  // ESTIMATE STEP
  est_state_e                       est_state_d;
  est_state_e                       est_state_q;
  logic          [      NIMG_W-1:0] est_nimg_q;
  logic          [      LINE_W-1:0] list_q         [LIST_ENTRIES];  // images 1 to 4, or the list
  logic          [  LIST_IDX_W-1:0] check_idx_q;
  logic                             list_bad_d;
  logic                             list_bad_q;
  logic                             read_est;
  logic                             est_issue;
  logic                             fp_next_image;
  logic          [LIST_ENTRIES-1:0] entry_used;
  logic          [LIST_ENTRIES-1:0] entry_fmt_bad;
  logic                             check_last;
  logic          [ IMAGE_LEN_W-1:0] image_len;
  logic          [      LINE_W-1:0] check_line;
  logic          [        NEAR_W:0] near_low;
  logic                             near;
  logic                             entry_overlap;

  // MIN-SUM STAGE IN FLIGHT
  logic                             ms_busy_d;
  logic                             ms_busy_q;
  logic          [       TAG_W-1:0] run_tag_q;
  dgn_stage_e                       run_stage_q;
  logic                             run_more_q;
  logic                             run_pp_q;

  assign fp_push  = push_valid_i && !push_encode_i && !push_ms_i;
  assign enc_push = push_valid_i && push_encode_i;
  assign ms_push  = (push_valid_i && push_ms_i) || esc_valid_i;

  // A job moving on takes the min-sum queue port, and the engine keeps new min-sum jobs
  // out of that cycle.
  always_comb begin
    if (esc_valid_i) begin
      ms_push_entry = {esc_tag_i, esc_stage_i == STAGE_SOFT};
    end else begin
      ms_push_entry = {push_cmd_i.tag, push_ms_cmd_i.stage == STAGE_SOFT};
    end
  end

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

  dgn_fifo #(
      .WIDTH(MS_ENTRY_W),
      .DEPTH(TAGS)
  ) u_ms_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ms_push),
      .in_ready_o (ms_push_ready),
      .in_data_i  (ms_push_entry),
      .out_valid_o(ms_head_valid),
      .out_ready_i(ms_pop),
      .out_data_o ({ms_head_tag, ms_head_soft}),
      .count_o    (ms_count)
  );

  // DESCRIPTOR STORE
  always_comb begin
    push_store            = '0;
    push_store.slot       = push_cmd_i.slot;
    push_store.geom       = push_cmd_i.geom;
    push_store.img0       = push_cmd_i.img0[AXI_ADDR_W-1:LINE_LSB];
    push_store.dst        = push_cmd_i.dst[AXI_ADDR_W-1:LINE_LSB];
    push_store.crc        = push_cmd_i.crc;
    push_store.thresholds = push_cmd_i.thresholds;
    push_store.bf_cap     = push_cmd_i.cap;
    push_store.last       = push_cmd_i.estimate ? STAGE_XOR : push_last_i;
    push_store.nimg       = push_ms_cmd_i.nimg;
    push_store.imglist    = push_ms_cmd_i.imglist[AXI_ADDR_W-1:LINE_LSB];
    push_store.llr        = push_ms_cmd_i.llr;
    push_store.ms_cap     = push_ms_cmd_i.cap;
    push_store.ms_offset  = push_ms_cmd_i.offset;
    push_store.pp         = push_pp_i;
  end

  dgn_ram_1r1w #(
      .DEPTH  (TAGS),
      .WIDTH  (STORE_W),
      .TAIL_RF(1)
  ) u_desc_ram (
      .clk_i  (clk_i),
      .we_i   (push_valid_i),
      .waddr_i(push_cmd_i.tag),
      .wdata_i(push_store),
      .re_i   (read_valid_d),
      .raddr_i(read_tag_d),
      .rdata_o(read_data)
  );

  // QUEUE HEAD READ
  // The store returns the old word when a tag is read in the cycle it is written, so a
  // queue head that is being written this cycle waits one cycle.
  assign read_fp = read_valid_q && read_unit_q == UNIT_FP;
  assign read_enc = read_valid_q && read_unit_q == UNIT_ENC;
  assign read_ms = read_valid_q && read_unit_q == UNIT_MS;
  assign fp_slot_free = !fp_valid_q && !read_fp && est_state_q == EST_IDLE;
  assign enc_slot_free = !enc_valid_q && !read_enc;
  assign ms_slot_free = !ms_valid_q && !read_ms;
  assign fp_pop = fp_head_valid && fp_slot_free && !(push_valid_i && push_cmd_i.tag == fp_head_tag);
  assign enc_pop       = enc_head_valid && enc_slot_free && !fp_pop &&
      !(push_valid_i && push_cmd_i.tag == enc_head_tag);
  assign ms_pop = ms_head_valid && ms_slot_free && !fp_pop && !enc_pop &&
      !(push_valid_i && push_cmd_i.tag == ms_head_tag);

  always_comb begin
    read_valid_d = fp_pop || enc_pop || ms_pop;
    read_unit_d  = UNIT_MS;
    read_tag_d   = ms_head_tag;
    if (fp_pop) begin
      read_unit_d = UNIT_FP;
      read_tag_d  = fp_head_tag;
    end else if (enc_pop) begin
      read_unit_d = UNIT_ENC;
      read_tag_d  = enc_head_tag;
    end
  end

  assign read_store = store_t'(read_data);

  always_comb begin
    read_desc = '{
        slot: read_store.slot,
        geom: read_store.geom,
        img0: read_store.img0,
        dst: read_store.dst,
        crc: read_store.crc,
        thresholds: read_store.thresholds,
        bf_cap: read_store.bf_cap,
        last: read_store.last,
        nimg: read_store.nimg,
        imglist: read_store.imglist,
        llr: read_store.llr,
        ms_cap: read_store.ms_cap,
        ms_offset: read_store.ms_offset,
        estimate: read_unit_q == UNIT_FP && read_store.last == STAGE_XOR,
        pp: read_store.pp
    };
  end

  assign read_code = slot_cfg_i[read_desc.slot];
  assign read_xor = read_desc.last == STAGE_XOR;

  // COMMAND REGISTERS
  assign fp_fire = fp_valid_q && fp_cmd_ready_i;
  assign enc_fire = enc_valid_q && enc_cmd_ready_i;
  assign ms_fire = ms_cmd_valid_o && ms_cmd_ready_i;

  // An estimate image that is not the last is followed at once by the next one.
  assign fp_next_image = fp_cmd_q.estimate && !fp_cmd_q.img_last;

  always_comb begin
    fp_valid_d  = fp_valid_q && !(fp_cmd_ready_i && !fp_next_image);
    enc_valid_d = enc_valid_q && !enc_cmd_ready_i;
    ms_valid_d  = ms_valid_q && !ms_fire;
    if ((read_fp && !read_desc.estimate) || est_issue) begin
      fp_valid_d = 1'b1;
    end
    if (read_enc) begin
      enc_valid_d = 1'b1;
    end
    if (read_ms) begin
      ms_valid_d = 1'b1;
    end
  end

  // The next min-sum command waits in its register until the stage in flight has answered,
  // so the stage and its escalation rule are known when the response arrives.
  always_comb begin
    ms_busy_d = ms_busy_q;
    if (ms_rsp_fire_i) begin
      ms_busy_d = 1'b0;
    end
    if (ms_fire) begin
      ms_busy_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_unit_q  <= UNIT_FP;
      fp_valid_q   <= 1'b0;
      enc_valid_q  <= 1'b0;
      ms_valid_q   <= 1'b0;
      ms_busy_q    <= 1'b0;
      run_stage_q  <= STAGE_BF;
      run_more_q   <= 1'b0;
      run_pp_q     <= 1'b0;
    end else begin
      read_valid_q <= read_valid_d;
      read_unit_q  <= read_unit_d;
      fp_valid_q   <= fp_valid_d;
      enc_valid_q  <= enc_valid_d;
      ms_valid_q   <= ms_valid_d;
      ms_busy_q    <= ms_busy_d;
      if (ms_fire) begin
        run_stage_q <= ms_cmd_q.stage;
        run_more_q  <= ms_more_q;
        run_pp_q    <= ms_cmd_q.pp;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_d) begin
      read_tag_q  <= read_tag_d;
      read_soft_q <= ms_head_soft;
    end
    if (ms_fire) begin
      run_tag_q <= ms_cmd_q.tag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_fp) begin
      fp_cmd_q <= '{
          tag: read_tag_q,
          slot: read_desc.slot,
          code: read_code,
          geom: read_desc.geom,
          img0: {read_desc.img0, LINE_LSB'(0)},
          dst: {read_desc.dst, LINE_LSB'(0)},
          crc: read_desc.crc,
          thresholds: read_desc.thresholds,
          cap: read_desc.bf_cap,
          estimate: read_desc.estimate,
          img_idx: '0,
          img_last: !read_desc.estimate || read_desc.nimg == NIMG_W'(1)
      };
    end else if (fp_fire && fp_next_image) begin
      fp_cmd_q.img0     <= {list_q[LIST_IDX_W'(fp_cmd_q.img_idx)], LINE_LSB'(0)};
      fp_cmd_q.img_idx  <= fp_cmd_q.img_idx + 1'b1;
      fp_cmd_q.img_last <= fp_cmd_q.img_idx + NIMG_W'(2) == est_nimg_q;
    end
    if (read_enc) begin
      enc_cmd_q <= '{
          tag: read_tag_q,
          slot: read_desc.slot,
          code: read_code,
          geom: read_desc.geom,
          src: {read_desc.img0, LINE_LSB'(0)},
          dst: {read_desc.dst, LINE_LSB'(0)}
      };
    end
    if (read_ms) begin
      ms_cmd_q  <= ms_next;
      ms_more_q <= !read_soft_q && read_desc.last == STAGE_SOFT;
    end
  end

  // MIN-SUM COMMAND
  // An XOR job gets the fields it uses and zero in the others, PQ included. Its NSRC and
  // CHECK stay in the LLR word of the register and are moved to their fields at the output.
  // Only the job's LAST stage may post-process, so the hard stage of a soft job does not.
  assign ms_pp = read_desc.pp && read_desc.last == (read_soft_q ? STAGE_SOFT : STAGE_HARD);

  always_comb begin
    ms_next = '{
        tag: read_tag_q,
        slot: read_desc.slot,
        code: read_code,
        geom: read_desc.geom,
        stage: read_soft_q ? STAGE_SOFT : STAGE_HARD,
        nimg: read_desc.nimg,
        nsrc: '0,
        check: 1'b0,
        img0: {read_desc.img0, LINE_LSB'(0)},
        imglist: {read_desc.imglist, LINE_LSB'(0)},
        dst: {read_desc.dst, LINE_LSB'(0)},
        crc: read_desc.crc,
        llr: read_desc.llr,
        cap: read_desc.ms_cap,
        offset: read_desc.ms_offset,
        pp: ms_pp,
        pp_wmax: pp_wmax_i,
        pp_cap: pp_cap_i
    };
    if (read_xor) begin
      ms_next.slot    = '0;
      ms_next.code    = '0;
      ms_next.geom.pq = '0;
      ms_next.stage   = STAGE_XOR;
      ms_next.nimg    = '0;
      ms_next.cap     = '0;
      ms_next.offset  = '0;
      ms_next.pp      = 1'b0;
      ms_next.pp_wmax = '0;
      ms_next.pp_cap  = '0;
    end
  end

  // The fetch clears the rest of the LLR word of an XOR job, so only NSRC and CHECK are
  // masked here.
  assign ms_xor_word = dgn_xor_word_t'(ms_cmd_q.llr);

  // PP_CTRL rides in the command register, so the command leaves from a register and no
  // path runs from the register unit through this one to the min-sum engine.
  always_comb begin
    ms_cmd_o = ms_cmd_q;
    if (ms_cmd_q.stage == STAGE_XOR) begin
      ms_cmd_o.nsrc = ms_xor_word.nsrc;
      ms_cmd_o.check = ms_xor_word.check;
      ms_cmd_o.llr[XOR_LLR_ENTRIES-1:0] = '0;
    end
  end

  // ESTIMATE STEP
  assign read_est = read_fp && read_desc.estimate;

  // List entries in use and their address format
  always_comb begin
    for (int j = 0; j < LIST_ENTRIES; j++) begin
      entry_used[j] = NIMG_W'(j + 1) < est_nimg_q;
      entry_fmt_bad[j] = list_beat_i.data[j*ENTRY_BITS+:LINE_LSB] != '0 ||
          list_beat_i.data[j*ENTRY_BITS+AXI_ADDR_W+:ENTRY_BITS-AXI_ADDR_W] != '0;
    end
  end

  // Record against the image of one entry
  // The record [DST, DST + 32) meets the image [A, A + L) when A <= DST and 32 (DST - A) < L.
  // L is under 256 lines, so the line distance is decided from the low eight bits once the
  // high bits are equal, or one apart with a borrow. The high bits are widened by one so an
  // image in the top lines of the address space does not wrap onto a record at the bottom.
  assign image_len = image_bytes(fp_cmd_q.geom, fp_cmd_q.code.mb);
  assign check_line = list_q[check_idx_q];
  assign near_low = {1'b0, fp_cmd_q.dst[LINE_LSB+:NEAR_W]} - {1'b0, check_line[NEAR_W-1:0]};
  assign near = near_low[NEAR_W] ?
      {1'b0, fp_cmd_q.dst[AXI_ADDR_W-1:LINE_LSB+NEAR_W]} ==
      {1'b0, check_line[LINE_W-1:NEAR_W]} + 1'b1 :
      fp_cmd_q.dst[AXI_ADDR_W-1:LINE_LSB+NEAR_W] == check_line[LINE_W-1:NEAR_W];
  assign entry_overlap = near && {near_low[NEAR_W-1:0], LINE_LSB'(0)} < image_len;
  assign check_last = NIMG_W'(check_idx_q) + NIMG_W'(2) == est_nimg_q;

  always_comb begin
    est_state_d = est_state_q;
    est_issue   = 1'b0;
    list_bad_d  = list_bad_q;
    unique case (est_state_q)
      EST_IDLE: begin
        if (read_est) begin
          est_state_d = EST_START;
        end
      end
      EST_START: begin
        if (est_aborted_i) begin
          est_state_d = EST_ABORTED;
        end else if (est_nimg_q == NIMG_W'(1)) begin
          est_issue   = 1'b1;
          est_state_d = EST_IDLE;
        end else begin
          est_state_d = EST_LIST;
        end
      end
      EST_LIST: begin
        if (list_req_ready_i) begin
          est_state_d = EST_WAIT;
        end
      end
      EST_WAIT: begin
        if (list_beat_valid_i) begin
          est_state_d = list_beat_i.err ? EST_READ_ERROR : EST_CHECK;
          list_bad_d  = |(entry_fmt_bad & entry_used);
        end
      end
      EST_CHECK: begin
        list_bad_d = list_bad_q || entry_overlap;
        if (check_last) begin
          if (list_bad_d) begin
            est_state_d = EST_BAD_DESC;
          end else if (est_aborted_i) begin
            est_state_d = EST_ABORTED;
          end else begin
            est_issue   = 1'b1;
            est_state_d = EST_IDLE;
          end
        end
      end
      default: begin
        if (est_done_ready_i) begin
          est_state_d = EST_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_state_q <= EST_IDLE;
      est_nimg_q  <= '0;
      check_idx_q <= '0;
      list_bad_q  <= 1'b0;
    end else begin
      est_state_q <= est_state_d;
      list_bad_q  <= list_bad_d;
      if (read_est) begin
        est_nimg_q  <= read_desc.nimg;
        check_idx_q <= '0;
      end else if (est_state_q == EST_CHECK) begin
        check_idx_q <= check_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_est) begin
      list_q[0] <= read_desc.imglist;
    end else if (est_state_q == EST_WAIT && list_beat_valid_i) begin
      for (int j = 0; j < LIST_ENTRIES; j++) begin
        list_q[j] <= list_beat_i.data[j*ENTRY_BITS+LINE_LSB+:LINE_W];
      end
    end
  end

  assign list_req_valid_o = est_state_q == EST_LIST;
  assign list_req_addr_o  = {list_q[0], LINE_LSB'(0)};
  assign list_wait_o      = est_state_q == EST_WAIT;
  assign est_done_valid_o = est_state_q inside {EST_READ_ERROR, EST_BAD_DESC, EST_ABORTED};
  assign est_done_tag_o   = fp_cmd_q.tag;
  assign est_tag_o        = fp_cmd_q.tag;

  always_comb begin
    unique case (est_state_q)
      EST_READ_ERROR: est_done_status_o = ST_READ_ERROR;
      EST_BAD_DESC:   est_done_status_o = ST_BAD_DESC;
      default:        est_done_status_o = ST_ABORTED;
    endcase
  end

  // OUTPUTS
  assign fp_cmd_valid_o = fp_valid_q;
  assign fp_cmd_o = fp_cmd_q;
  assign enc_cmd_valid_o = enc_valid_q;
  assign enc_cmd_o = enc_cmd_q;
  assign ms_cmd_valid_o = ms_valid_q && !ms_busy_q;
  assign ms_stage_o = run_stage_q;
  assign ms_more_o = run_more_q;
  assign ms_pp_o = run_pp_q;
  assign ms_tag_o = run_tag_q;
  assign dispatched_o    = (fp_fire ? TAGS'(1) << fp_cmd_q.tag : '0) |
      (enc_fire ? TAGS'(1) << enc_cmd_q.tag : '0) | (ms_fire ? TAGS'(1) << ms_cmd_q.tag : '0);
  // An estimate counts as queued until its first image is handed over
  assign queued_o        = (TAG_W + 1)'(fp_count) + (TAG_W + 1)'(enc_count) +
      (TAG_W + 1)'(ms_count) + (TAG_W + 1)'(read_valid_q) +
      (TAG_W + 1)'(fp_valid_q && !(fp_cmd_q.estimate && fp_cmd_q.img_idx != '0)) +
      (TAG_W + 1)'(enc_valid_q) + (TAG_W + 1)'(ms_valid_q) + (TAG_W + 1)'(est_state_q != EST_IDLE);

  // Fields that the store does not keep: the tag is its address, the code comes from the
  // slot, FIRST travels in the queue, checked addresses are aligned, and NSRC and CHECK
  // ride in the LLR word.
  logic unused_push;
  assign unused_push = ^{push_cmd_i.code, push_cmd_i.img_idx, push_cmd_i.img_last, push_cmd_i.img0[LINE_LSB-1:0],
                         push_cmd_i.dst[LINE_LSB-1:0], push_ms_cmd_i.tag, push_ms_cmd_i.slot,
                         push_ms_cmd_i.code, push_ms_cmd_i.geom, push_ms_cmd_i.img0,
                         push_ms_cmd_i.imglist[LINE_LSB-1:0], push_ms_cmd_i.dst,
                         push_ms_cmd_i.crc, push_ms_cmd_i.nsrc, push_ms_cmd_i.check,
                         push_ms_cmd_i.pp, push_ms_cmd_i.pp_wmax, push_ms_cmd_i.pp_cap,
                         ms_xor_word.rsvd, fp_push_ready, enc_push_ready, ms_push_ready,
                         list_beat_i.last};

  // ASSERTIONS
  `DGN_ASSERT_HANDSHAKE(FpCmdStable_A, fp_cmd_valid_o, fp_cmd_ready_i, fp_cmd_o)
  `DGN_ASSERT_HANDSHAKE(EncCmdStable_A, enc_cmd_valid_o, enc_cmd_ready_i, enc_cmd_o)
  `DGN_ASSERT_HANDSHAKE(MsCmdStable_A, ms_cmd_valid_o, ms_cmd_ready_i, ms_cmd_o)
  `DGN_ASSERT_KNOWN(FpCmdValidKnown_A, fp_cmd_valid_o)
  `DGN_ASSERT_KNOWN(EncCmdValidKnown_A, enc_cmd_valid_o)
  `DGN_ASSERT_KNOWN(MsCmdValidKnown_A, ms_cmd_valid_o)
  `DGN_ASSERT(FpQueueRoom_A, fp_push |-> fp_push_ready)
  `DGN_ASSERT(EncQueueRoom_A, enc_push |-> enc_push_ready)
  `DGN_ASSERT(MsQueueRoom_A, ms_push |-> ms_push_ready)
  `DGN_ASSERT_NEVER(MsPushTwice_A, esc_valid_i && push_valid_i && push_ms_i)
  `DGN_ASSERT(MsFirstStage_A, push_valid_i && push_ms_i |-> push_ms_cmd_i.stage != STAGE_BF)
  `DGN_ASSERT(EscStage_A, esc_valid_i |-> esc_stage_i != STAGE_BF)
  `DGN_ASSERT(QueuedBound_A, queued_o <= (TAG_W + 1)'(TAGS))
  `DGN_ASSERT(FpLoadFree_A, read_fp |-> !fp_valid_q)
  `DGN_ASSERT(EncLoadFree_A, read_enc |-> !enc_valid_q)
  `DGN_ASSERT(MsLoadFree_A, read_ms |-> !ms_valid_q)
  `DGN_ASSERT(MsRspInFlight_A, ms_rsp_fire_i |-> ms_busy_q)
  `DGN_ASSERT(MsMoreOnlyHard_A, ms_busy_q && run_more_q |-> run_stage_q == STAGE_HARD)
  `DGN_ASSERT(XorNeverSoft_A, read_ms && read_xor |-> !read_soft_q)
  `DGN_ASSERT(
      XorCmdFields_A,
      ms_cmd_valid_o && ms_cmd_o.stage == STAGE_XOR |-> ms_cmd_o.slot == '0 && ms_cmd_o.code == '0 && ms_cmd_o.geom.pq == '0 && ms_cmd_o.nimg == '0 && ms_cmd_o.llr == '0 && ms_cmd_o.cap == '0 && ms_cmd_o.offset == '0 && !ms_more_q)
  `DGN_ASSERT(MsPpOnLastStage_A,
              ms_cmd_valid_o && ms_cmd_o.pp |-> ms_cmd_o.stage inside {STAGE_HARD, STAGE_SOFT} && !ms_more_q)
  `DGN_ASSERT(MsPpRunOnLastStage_A, ms_busy_q && run_pp_q |-> run_stage_q != STAGE_XOR && !run_more_q)
  `DGN_ASSERT(PpOnlyDecode_A,
              push_valid_i && push_pp_i |-> !push_encode_i && !push_cmd_i.estimate && push_last_i != STAGE_XOR)
  `DGN_ASSERT(EstimateOnFastPath_A, push_valid_i && push_cmd_i.estimate |-> !push_encode_i && !push_ms_i)
  `DGN_ASSERT(FastPathDecodeLast_A,
              push_valid_i && !push_encode_i && !push_ms_i && !push_cmd_i.estimate |-> push_last_i != STAGE_XOR)
  `DGN_COVER(MsPpCommand_C, ms_fire && ms_cmd_o.pp)
  `DGN_COVER(MsPpSoftCommand_C, ms_fire && ms_cmd_o.pp && ms_cmd_o.stage == STAGE_SOFT)
  `DGN_COVER(MsPpHeldBelowLast_C, read_ms && read_desc.pp && !ms_pp)
  `DGN_COVER(XorAfterStage_C, ms_fire && ms_cmd_q.stage == STAGE_XOR && run_stage_q != STAGE_XOR)
  `DGN_ASSERT(MsRunTag_A,
              ms_busy_q && esc_valid_i && esc_stage_i == STAGE_SOFT |-> esc_tag_i == run_tag_q)
  `DGN_COVER(BothDispatch_C, fp_fire && enc_fire)
  `DGN_COVER(AllDispatch_C, fp_fire && enc_fire && ms_fire)
  `DGN_COVER(FpBackpressure_C, fp_cmd_valid_o && !fp_cmd_ready_i)
  `DGN_COVER(MsCmdWaitsForStage_C, ms_valid_q && ms_busy_q)
  `DGN_COVER(MsEscalationQueued_C, esc_valid_i && ms_head_valid)

  // Estimates
  `DGN_ASSERT_HANDSHAKE(ListReqStable_A, list_req_valid_o, list_req_ready_i, list_req_addr_o)
  `DGN_ASSERT_HANDSHAKE(EstDoneStable_A, est_done_valid_o, est_done_ready_i, {est_done_tag_o,
                                                                              est_done_status_o})
  `DGN_ASSERT_KNOWN(ListReqValidKnown_A, list_req_valid_o)
  `DGN_ASSERT_KNOWN(EstDoneValidKnown_A, est_done_valid_o)
  `DGN_ASSERT(ListBeatExpected_A, list_beat_valid_i |-> est_state_q == EST_WAIT)
  `DGN_ASSERT(ListOnlyForImages_A, list_req_valid_o |-> est_nimg_q > NIMG_W'(1))
  `DGN_ASSERT(EstHoldsFastPath_A, est_state_q != EST_IDLE |-> !fp_valid_q && !read_fp)
  `DGN_ASSERT(
      EstImageInRange_A,
      fp_cmd_valid_o && fp_cmd_o.estimate |-> fp_cmd_o.img_idx < est_nimg_q && fp_cmd_o.img_last == (fp_cmd_o.img_idx + NIMG_W'(1) == est_nimg_q))
  `DGN_ASSERT(DecodeOneImage_A,
              fp_cmd_valid_o && !fp_cmd_o.estimate |-> fp_cmd_o.img_last && fp_cmd_o.img_idx == '0)
  `DGN_ASSERT(
      EstImagesBackToBack_A,
      fp_fire && fp_next_image |=> fp_cmd_valid_o && fp_cmd_o.estimate && fp_cmd_o.tag == $past
      (fp_cmd_o.tag) && fp_cmd_o.img_idx == $past(fp_cmd_o.img_idx) + NIMG_W'(1))
  `DGN_COVER(ListRead_C, list_req_valid_o && list_req_ready_i)
  `DGN_COVER(ListReadWaits_C, list_req_valid_o && !list_req_ready_i)
  `DGN_COVER(ListReadError_C, list_beat_valid_i && list_beat_i.err)
  `DGN_COVER(ListAbort_C, est_state_q == EST_WAIT && est_aborted_i)
  `DGN_COVER(
      ListEntryFormat_C,
      est_state_q == EST_WAIT && list_beat_valid_i && !list_beat_i.err && |(entry_fmt_bad & entry_used))
  `DGN_COVER(ListEntryOverlap_C, est_state_q == EST_CHECK && entry_overlap && !list_bad_q)
  `DGN_COVER(EstAbortedQueued_C, est_state_q == EST_START && est_aborted_i)
  `DGN_COVER(EstFiveImages_C, fp_fire && fp_cmd_o.estimate && fp_cmd_o.img_idx == NIMG_W'(4))
  `DGN_COVER(EstDoneWaits_C, est_done_valid_o && !est_done_ready_i)

endmodule
