// Min-sum engine: one job stage from its image reads to its response.

`include "dgn_assert.svh"

module dgn_ms_decoder
  import dgn_pkg::*;
(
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

    // Code table
    output logic                        ct_req_valid_o,
    output logic           [SLOT_W-1:0] ct_req_slot_o,
    output logic           [ COL_W-1:0] ct_req_col_o,
    input  logic                        ct_req_ready_i,
    input  dgn_col_circs_t              ct_rsp_circs_i,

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

    output logic busy_o
);

  localparam int unsigned OUT_CREDITS = 4;  // decision FIFO entries and sequencer credits
  localparam int unsigned FIFO_COUNT_W = $clog2(OUT_CREDITS + 1);
  localparam int unsigned BYTE_IDX_W = $clog2(COL_BYTES);
  localparam int unsigned QWORD_W = 64;
  localparam int unsigned QWORDS = Z / QWORD_W;
  localparam int unsigned TAIL_W = 2;  // quadwords of a partial column
  localparam int unsigned LIST_ENTRY_W = 64;
  localparam int unsigned LIST_ENTRIES = IMAGES_MAX - 1;  // images 1 to 4
  localparam int unsigned LIST_IDX_W = $clog2(LIST_ENTRIES);
  localparam int unsigned IMG_ADDR_W = AXI_ADDR_W - BYTE_IDX_W;  // aligned address bits
  localparam int unsigned SPAN_W = IMG_ADDR_W + 2;  // signed beat count, holds DST - L
  localparam int unsigned OPEN_W = 2;  // read transfers in flight, two at most
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = Z / CHUNK_W;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_W + 1);
  localparam int unsigned COL_COUNT_W = $clog2(Z + 1);
  localparam logic [COL_W-1:0] ColP0 = COL_W'(KB);

  // Fields of the command kept for the whole stage
  typedef struct packed {
    logic [TAG_W-1:0]                       tag;
    logic [MB_W-1:0]                        mb;
    dgn_geom_t                              geom;
    logic [AXI_ADDR_W-1:0]                  img0;
    logic [AXI_ADDR_W-1:0]                  dst;
    logic [31:0]                            crc;
    logic [LLR_ENTRIES-1:0][LLR_CODE_W-1:0] llr;
    logic [ITER_W-1:0]                      cap;
    logic [MS_OFFSET_W-1:0]                 offset;
  } job_t;

  typedef enum logic [3:0] {
    IDLE,
    LIST,    // image list read
    CHECK,   // images 1 to NIMG - 1, one a cycle
    INPUT,   // image reads into Q
    DECODE,
    OUTPUT,  // decisions to the destination
    COUNT,   // image 0 again beside the decisions
    FINISH,  // every transfer drains
    RESPOND
  } state_e;

  // INTAKE
  state_e                    state_q;
  state_e                    state_d;
  job_t                      cmd_q;
  logic                      accept;
  logic                      list_needed;
  logic                      hard_q;
  logic   [      NIMG_W-1:0] nimg_q;
  logic   [       COL_W-1:0] last_info_q;
  logic   [       COL_W-1:0] last_parity_q;
  logic   [XFER_BEATS_W-1:0] image_beats_q;
  logic   [      TAIL_W-1:0] tail;

  assign cmd_ready_o = state_q == IDLE;
  assign accept = cmd_valid_i && cmd_ready_o;
  assign list_needed = (cmd_i.stage == STAGE_SOFT) && (cmd_i.nimg > NIMG_W'(1));
  assign tail = cmd_q.geom.mq[TAIL_W-1:0];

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
          mb: cmd_i.code.mb,
          geom: cmd_i.geom,
          img0: cmd_i.img0,
          dst: cmd_i.dst,
          crc: cmd_i.crc,
          llr: cmd_i.llr,
          cap: cmd_i.cap,
          offset: cmd_i.offset
      };
      hard_q <= cmd_i.stage != STAGE_SOFT;
      nimg_q <= (cmd_i.stage == STAGE_SOFT) ? cmd_i.nimg : NIMG_W'(1);
      last_info_q <= info_cols(cmd_i.geom) - COL_W'(1);
      last_parity_q <= ColP0 + COL_W'(cmd_i.code.mb) - COL_W'(1);
      image_beats_q <= XFER_BEATS_W'((image_bytes(
          cmd_i.geom, cmd_i.code.mb
      ) + IMAGE_LEN_W'(COL_BYTES - 1)) >> BYTE_IDX_W);
    end
  end

  // ABORT
  logic aborted_q;
  logic abort_hit;
  logic abort_at_accept;

  assign abort_hit = abort_tag_valid_i && (abort_tag_i == cmd_q.tag)
      && (state_q != IDLE) && (state_q != RESPOND);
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

  // SUB-UNIT WIRES
  logic                                                  view_done;
  logic                                                  decode_pulse;
  logic                                                  decode_done;
  dgn_ms_result_t                                        seq_result;
  logic                                                  out_pass;
  logic                                                  out_all;
  logic                                                  out_pass_done;
  logic                                                  out_free;
  logic                                                  seq_busy;
  logic             [        EDGE_W:0]                   seq_edges;
  logic                                                  op_valid;
  dgn_ms_op_t                                            op;
  logic                                                  wb_valid;
  logic             [       COL_W-1:0]                   wb_col;
  logic                                                  row_done_valid;
  dgn_ms_row_done_t                                      row_done;
  logic                                                  dec_valid;
  logic             [       COL_W-1:0]                   dec_col;
  logic             [           Z-1:0]                   dec_bits;
  logic                                                  app_re;
  logic             [     Z*APP_W-1:0]                   app_rdata;
  logic                                                  app_we;
  logic             [     Z*APP_W-1:0]                   app_wdata;
  logic                                                  datapath_idle;

  // IMAGE LIST
  // Images 1 to 4 are checked one a cycle against the destination once the list is in. Both
  // ranges start on a beat boundary, so the bounds are kept in beats.
  logic             [LIST_ENTRIES-1:0][  IMG_ADDR_W-1:0] list_addr_q;
  logic             [LIST_ENTRIES-1:0]                   list_bad_q;
  logic             [LIST_ENTRIES-1:0][LIST_ENTRY_W-1:0] list_entry;
  logic             [      NIMG_W-1:0]                   check_idx_q;
  logic             [  LIST_IDX_W-1:0]                   check_entry;
  logic             [    IMG_ADDR_W:0]                   dst_last_q;
  logic signed      [      SPAN_W-1:0]                   dst_low_q;
  logic                                                  list_beat;
  logic             [  IMG_ADDR_W-1:0]                   check_addr;
  logic                                                  check_below_end;
  logic                                                  check_above_low;
  logic                                                  check_bad;
  logic                                                  check_last;
  logic                                                  bad_desc_q;

  assign list_beat = (state_q == LIST) && rd_beat_valid_i;
  assign check_entry = LIST_IDX_W'(check_idx_q - NIMG_W'(1));
  assign check_addr = list_addr_q[check_entry];
  assign check_below_end = {1'b0, check_addr} <= dst_last_q;
  assign check_above_low = $signed({2'b0, check_addr}) > dst_low_q;
  assign check_bad = list_bad_q[check_entry] || (check_below_end && check_above_low);
  assign check_last = check_idx_q == nimg_q - NIMG_W'(1);

  assign list_entry = rd_beat_i.data;

  // The destination bounds settle two cycles after intake, well before the list returns, so
  // they need no enable.
  always_ff @(posedge clk_i) begin
    if (list_beat) begin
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
      if (list_beat) begin
        for (int j = 0; j < LIST_ENTRIES; j++) begin
          list_bad_q[j] <= (list_entry[j][BYTE_IDX_W-1:0] != '0)
              || (list_entry[j][LIST_ENTRY_W-1:AXI_ADDR_W] != '0);
        end
      end
      if (state_q == CHECK) begin
        check_idx_q <= check_idx_q + NIMG_W'(1);
        bad_desc_q  <= check_bad;
      end
    end
  end

  // READ REQUESTS
  // An image is requested once every earlier image has started its pass, so at most one
  // transfer waits behind the running pass.
  logic                       rd_req_valid_q;
  dgn_xfer_t                  rd_req_q;
  logic      [    OPEN_W-1:0] rd_open_q;
  logic      [    NIMG_W-1:0] img_req_q;
  logic      [    NIMG_W-1:0] img_pass_q;
  logic                       pass_active_q;
  logic                       pass_count_q;
  logic                       rd_err_q;
  logic                       reads_stopped;
  logic                       issue_image;
  logic                       start_pass;
  logic                       count_start_q;
  logic      [LIST_IDX_W-1:0] image_entry;
  logic      [AXI_ADDR_W-1:0] image_addr;
  logic                       rd_req_fire;
  logic                       rd_last_fire;

  assign reads_stopped = aborted_q || rd_err_q;
  assign issue_image = (state_q == INPUT) && !rd_req_valid_q && (img_req_q < nimg_q)
      && (img_req_q == img_pass_q) && !reads_stopped;
  assign start_pass = (state_q == INPUT) && !pass_active_q && (img_pass_q < img_req_q);
  assign image_entry = LIST_IDX_W'(img_req_q - NIMG_W'(1));
  assign image_addr = (img_req_q == '0) ? cmd_q.img0
      : {list_addr_q[image_entry], {BYTE_IDX_W{1'b0}}};
  assign rd_req_fire = rd_req_valid_q && rd_req_ready_i;
  assign rd_last_fire = rd_beat_valid_i && rd_beat_ready_o && rd_beat_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_q <= 1'b0;
      rd_req_q       <= '0;
      rd_open_q      <= '0;
      img_req_q      <= '0;
    end else begin
      if (accept && list_needed) begin
        rd_req_valid_q <= 1'b1;
        rd_req_q       <= '{addr: cmd_i.imglist, beats: XFER_BEATS_W'(1)};
      end else if (issue_image) begin
        rd_req_valid_q <= 1'b1;
        rd_req_q       <= '{addr: image_addr, beats: image_beats_q};
      end else if (count_start_q) begin
        rd_req_valid_q <= 1'b1;
        rd_req_q       <= '{addr: cmd_q.img0, beats: image_beats_q};
      end else if (rd_req_ready_i) begin
        rd_req_valid_q <= 1'b0;
      end
      rd_open_q <= rd_open_q + OPEN_W'(rd_req_fire) - OPEN_W'(rd_last_fire);
      if (accept) begin
        img_req_q <= '0;
      end else if (issue_image) begin
        img_req_q <= img_req_q + NIMG_W'(1);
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
  logic     take_count;
  logic     pass_first_q;
  logic     pass_last_q;
  logic     fifo_valid;

  assign rmi_start = start_pass || count_start_q;
  assign rd_beat_ready_o = (state_q == LIST) || rmi_beat_ready;
  assign col_ready = !pass_count_q || fifo_valid;
  assign take_input = col_valid && !pass_count_q;
  assign take_count = col_valid && pass_count_q && fifo_valid;

  dgn_rate_match_in u_rate_match_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (rmi_start),
      .geom_i      (cmd_q.geom),
      .mb_i        (cmd_q.mb),
      .parity_i    (1'b1),
      .beat_valid_i(rd_beat_valid_i && (state_q != LIST)),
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
      end else if (start_pass) begin
        img_pass_q    <= img_pass_q + NIMG_W'(1);
        pass_active_q <= 1'b1;
        pass_first_q  <= img_pass_q == '0;
        pass_last_q   <= img_pass_q == nimg_q - NIMG_W'(1);
      end else if (count_start_q) begin
        pass_active_q <= 1'b1;
        pass_count_q  <= 1'b1;
      end else if (col_valid && col_ready && col.last) begin
        pass_active_q <= 1'b0;
      end
      if ((col_valid && col_ready && col.err) || (list_beat && rd_beat_i.err)) begin
        rd_err_q <= 1'b1;
      end
    end
  end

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

  assign app_re = take_input && !pass_first_q;
  assign app_we = stage_valid_q;

  dgn_soft_combine u_soft_combine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (stage_valid_q),
      .hard_i       (hard_q),
      .first_i      (stage_first_q),
      .last_i       (stage_last_q),
      .llr_i        (cmd_q.llr),
      .partial_i    (stage_partial_q),
      .tail_i       (tail),
      .last_parity_i(stage_parity_q),
      .pq_i         (cmd_q.geom.pq),
      .bits_i       (stage_bits_q),
      .word_i       (app_rdata),
      .word_o       (app_wdata)
  );

  logic inputs_done;

  assign inputs_done = !pass_active_q && !stage_valid_q && !rd_req_valid_q
      && (img_pass_q == img_req_q) && ((img_req_q == nimg_q) || reads_stopped);

  // DECODE
  logic           decode_sent_q;
  dgn_ms_result_t result_q;
  logic           decode_good;

  assign decode_pulse = (state_q == DECODE) && !decode_sent_q && !aborted_q && view_done
      && !seq_busy && datapath_idle;
  assign decode_good = seq_result.converged && !seq_result.aborted && !aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_sent_q <= 1'b0;
      result_q      <= '0;
    end else begin
      if (accept) begin
        decode_sent_q <= 1'b0;
        result_q      <= '0;
      end else if (decode_pulse) begin
        decode_sent_q <= 1'b1;
      end
      if (decode_done) begin
        result_q <= seq_result;
      end
    end
  end

  // DECISION COLUMNS
  // The datapath cannot stall its decisions, and the sequencer issues an output op only
  // against a free entry here.
  logic                    fifo_in_ready;
  logic [           Z-1:0] fifo_bits;
  logic                    fifo_pop;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic                    out_phase_q;
  logic                    out_start_q;
  logic                    rmo_col_ready;
  logic                    out_pop;
  logic [       COL_W-1:0] pop_col_q;
  logic                    pop_last_info;

  assign out_pop = out_phase_q && fifo_valid && rmo_col_ready;
  assign fifo_pop = out_pop || take_count;
  assign pop_last_info = pop_col_q == last_info_q;
  assign out_free = fifo_pop;

  dgn_fifo #(
      .WIDTH(Z),
      .DEPTH(OUT_CREDITS)
  ) u_decisions (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (dec_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (dec_bits),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_bits),
      .count_o    (fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_col_q <= '0;
    end else if (out_start_q || count_start_q) begin
      pop_col_q <= '0;
    end else if (fifo_pop) begin
      pop_col_q <= pop_last_info ? ColP0 : pop_col_q + COL_W'(1);
    end
  end

  // OUTPUT PASS
  dgn_col_t               out_col;
  logic                   wr_req_valid_q;
  logic                   wr_open_q;
  logic                   wr_err_q;
  logic                   rmo_beat_valid;
  logic     [CRC_LAT-1:0] crc_settle_q;
  logic     [       31:0] crc;
  logic                   output_enter;

  assign output_enter = (state_q == DECODE) && decode_done && decode_good;

  always_comb begin
    out_col      = '0;
    out_col.data = fifo_bits;
    out_col.col  = pop_col_q;
    out_col.last = pop_last_info;
  end

  dgn_rate_match_out u_rate_match_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (out_start_q),
      .geom_i      (cmd_q.geom),
      .mb_i        (cmd_q.mb),
      .parity_i    (1'b0),
      .col_valid_i (fifo_valid && out_phase_q),
      .col_i       (out_col),
      .col_ready_o (rmo_col_ready),
      .beat_valid_o(rmo_beat_valid),
      .beat_o      (wr_beat_o),
      .beat_ready_i(wr_beat_ready_i && !wr_req_valid_q)
  );

  dgn_crc32 u_crc32 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .init_i  (out_pop && (pop_col_q == '0)),
      .valid_i (out_pop),
      .data_i  (fifo_bits),
      .qwords_i((pop_last_info && (tail != '0)) ? {1'b0, tail} : 3'(QWORDS)),
      .crc_o   (crc)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_start_q    <= 1'b0;
      out_phase_q    <= 1'b0;
      wr_req_valid_q <= 1'b0;
      wr_open_q      <= 1'b0;
      wr_err_q       <= 1'b0;
      crc_settle_q   <= '0;
    end else begin
      out_start_q  <= output_enter;
      crc_settle_q <= {crc_settle_q[CRC_LAT-2:0], out_pop && pop_last_info};
      if (output_enter) begin
        out_phase_q <= 1'b1;
      end else if (out_pop && pop_last_info) begin
        out_phase_q <= 1'b0;
      end
      if (output_enter) begin
        wr_req_valid_q <= 1'b1;
      end else if (wr_req_ready_i) begin
        wr_req_valid_q <= 1'b0;
      end
      if (output_enter) begin
        wr_open_q <= 1'b1;
      end else if (wr_rsp_valid_i) begin
        wr_open_q <= 1'b0;
      end
      if (accept) begin
        wr_err_q <= 1'b0;
      end else if (wr_rsp_valid_i && wr_rsp_ready_o && wr_rsp_err_i) begin
        wr_err_q <= 1'b1;
      end
    end
  end

  assign wr_req_valid_o  = wr_req_valid_q;
  assign wr_req_o        = '{addr: cmd_q.dst, beats: XFER_BEATS_W'(last_info_q) + XFER_BEATS_W'(1)};
  assign wr_beat_valid_o = rmo_beat_valid && !wr_req_valid_q;
  assign wr_rsp_ready_o  = wr_open_q;

  // COUNT PASS
  // Stored bits whose decision differs from image 0, over three pipeline stages.
  logic [                Z-1:0]                    stored;
  logic [           CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_ones;
  logic [           CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_count_q;
  logic [      COL_COUNT_W-1:0]                    col_count;
  logic [      COL_COUNT_W-1:0]                    col_count_q;
  logic [                  1:0]                    count_valid_q;
  logic [                  1:0]                    count_last_q;
  logic                                            count_done_q;
  logic [CORRECTED_COUNT_W-1:0]                    corrected_q;
  logic                                            count_partial;
  logic                                            count_parity;

  assign count_partial = (col.col == last_info_q) && (tail != '0);
  assign count_parity  = col.col == last_parity_q;

  always_comb begin
    for (int b = 0; b < Z; b++) begin
      stored[b] = !(count_partial && ((b / QWORD_W) >= int'(tail)))
          && !(count_parity && (((Z - 1 - b) / 8) < int'(cmd_q.geom.pq)));
    end
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_ones[c] = '0;
      for (int b = 0; b < CHUNK_W; b++) begin
        chunk_ones[c] = chunk_ones[c] + CHUNK_COUNT_W'((col.data[c*CHUNK_W+b]
            ^ fifo_bits[c*CHUNK_W+b]) && stored[c*CHUNK_W+b]);
      end
    end
    col_count = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      col_count = col_count + COL_COUNT_W'(chunk_count_q[c]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_count) begin
      chunk_count_q <= chunk_ones;
    end
    if (count_valid_q[0]) begin
      col_count_q <= col_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= '0;
      count_last_q  <= '0;
      count_done_q  <= 1'b0;
      corrected_q   <= '0;
    end else begin
      count_valid_q <= {count_valid_q[0], take_count};
      count_last_q  <= {count_last_q[0], take_count && col.last};
      if (accept || count_start_q) begin
        count_done_q <= 1'b0;
        corrected_q  <= '0;
      end else begin
        if (count_valid_q[1]) begin
          corrected_q <= corrected_q + CORRECTED_COUNT_W'(col_count_q);
        end
        if (count_last_q[1]) begin
          count_done_q <= 1'b1;
        end
      end
    end
  end

  // STAGE CONTROL
  logic drained;

  assign drained = (rd_open_q == '0) && !rd_req_valid_q && !pass_active_q && !stage_valid_q
      && !wr_open_q && (crc_settle_q == '0) && view_done;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      IDLE: begin
        if (accept) begin
          state_d = list_needed ? LIST : INPUT;
        end
      end
      LIST: begin
        if (list_beat) begin
          state_d = (rd_beat_i.err || aborted_q) ? FINISH : CHECK;
        end
      end
      CHECK: begin
        if (check_bad || aborted_q) begin
          state_d = FINISH;
        end else if (check_last) begin
          state_d = INPUT;
        end
      end
      INPUT: begin
        if (inputs_done) begin
          state_d = reads_stopped ? FINISH : DECODE;
        end
      end
      DECODE: begin
        if (decode_done) begin
          state_d = decode_good ? OUTPUT : FINISH;
        end else if (aborted_q && !decode_sent_q) begin
          state_d = FINISH;
        end
      end
      OUTPUT: begin
        if (!out_phase_q) begin
          state_d = aborted_q ? FINISH : COUNT;
        end
      end
      COUNT: begin
        if (count_done_q) begin
          state_d = FINISH;
        end
      end
      FINISH: begin
        if (drained) begin
          state_d = RESPOND;
        end
      end
      RESPOND: begin
        if (rsp_ready_i) begin
          state_d = IDLE;
        end
      end
      default: begin
        state_d = IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= IDLE;
      count_start_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      count_start_q <= (state_q == OUTPUT) && (state_d == COUNT);
    end
  end

  assign out_pass = out_start_q || count_start_q;
  assign out_all  = count_start_q;
  assign busy_o   = state_q != IDLE;

  // RESPONSE
  dgn_job_rsp_t rsp_q;
  dgn_job_rsp_t rsp_d;

  always_comb begin
    rsp_d     = '0;
    rsp_d.tag = cmd_q.tag;
    if (bad_desc_q) begin
      rsp_d.status = ST_BAD_DESC;
    end else if (aborted_q || result_q.aborted) begin
      rsp_d.status = ST_ABORTED;
    end else if (rd_err_q) begin
      rsp_d.status = ST_READ_ERROR;
    end else if (!result_q.converged) begin
      rsp_d.status      = ST_UNCORRECTABLE;
      rsp_d.iterations  = result_q.iterations;
      rsp_d.synd_weight = result_q.synd_weight;
    end else if (wr_err_q) begin
      rsp_d.status = ST_WRITE_ERROR;
    end else begin
      rsp_d.status     = (crc == cmd_q.crc) ? ST_OK : ST_CRC_MISMATCH;
      rsp_d.iterations = result_q.iterations;
      rsp_d.corrected  = corrected_q;
      rsp_d.crc        = crc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if ((state_q == FINISH) && drained) begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_valid_o = state_q == RESPOND;
  assign rsp_o       = rsp_q;

  // SEQUENCER AND DATAPATH
  dgn_layer_seq #(
      .OUT_CREDITS(OUT_CREDITS)
  ) u_layer_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (accept),
      .slot_i          (cmd_i.slot),
      .mb_i            (cmd_i.code.mb),
      .geom_i          (cmd_i.geom),
      .cap_i           (cmd_i.cap),
      .view_done_o     (view_done),
      .decode_i        (decode_pulse),
      .decode_done_o   (decode_done),
      .result_o        (seq_result),
      .out_pass_i      (out_pass),
      .out_all_i       (out_all),
      .out_pass_done_o (out_pass_done),
      .out_free_i      (out_free),
      .abort_i         (aborted_q && (state_q == DECODE)),
      .busy_o          (seq_busy),
      .edges_o         (seq_edges),
      .ct_req_valid_o  (ct_req_valid_o),
      .ct_req_slot_o   (ct_req_slot_o),
      .ct_req_col_o    (ct_req_col_o),
      .ct_req_ready_i  (ct_req_ready_i),
      .ct_rsp_circs_i  (ct_rsp_circs_i),
      .op_valid_o      (op_valid),
      .op_o            (op),
      .wb_valid_i      (wb_valid),
      .wb_col_i        (wb_col),
      .row_done_valid_i(row_done_valid),
      .row_done_i      (row_done)
  );

  dgn_ms_datapath u_datapath (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .offset_i        (cmd_q.offset),
      .op_valid_i      (op_valid),
      .op_i            (op),
      .wb_valid_o      (wb_valid),
      .wb_col_o        (wb_col),
      .row_done_valid_o(row_done_valid),
      .row_done_o      (row_done),
      .out_valid_o     (dec_valid),
      .out_col_o       (dec_col),
      .out_bits_o      (dec_bits),
      .app_re_i        (app_re),
      .app_raddr_i     (col.col),
      .app_rdata_o     (app_rdata),
      .app_we_i        (app_we),
      .app_waddr_i     (stage_col_q),
      .app_wdata_i     (app_wdata),
      .idle_o          (datapath_idle)
  );

  logic unused_signals;
  assign unused_signals = ^{out_pass_done, seq_edges, fifo_count, dec_col};

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(CmdReadyKnown_A, cmd_ready_o)
  `DGN_ASSERT_KNOWN(RspValidKnown_A, rsp_valid_o)
  `DGN_ASSERT_KNOWN(RdReqValidKnown_A, rd_req_valid_o)
  `DGN_ASSERT_KNOWN(WrReqValidKnown_A, wr_req_valid_o)
  `DGN_ASSERT_KNOWN(WrBeatValidKnown_A, wr_beat_valid_o)
  `DGN_ASSERT_HANDSHAKE(CmdHandshake_A, cmd_valid_i, cmd_ready_o, cmd_i)
  `DGN_ASSERT_HANDSHAKE(RspHandshake_A, rsp_valid_o, rsp_ready_i, rsp_o)
  `DGN_ASSERT_HANDSHAKE(RdReqHandshake_A, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `DGN_ASSERT_HANDSHAKE(WrReqHandshake_A, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `DGN_ASSERT_HANDSHAKE(WrBeatHandshake_A, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o)

  // Transfers
  `DGN_ASSERT(RdOpenBound_A, rd_open_q <= OPEN_W'(2))
  `DGN_ASSERT(RdBeatExpected_A, rd_beat_valid_i |-> (rd_open_q != '0))
  `DGN_ASSERT(RdReqBeats_A, rd_req_valid_o |-> (rd_req_o.beats != '0))
  `DGN_ASSERT(WrRspExpected_A, wr_rsp_valid_i |-> wr_open_q)
  `DGN_ASSERT(ResponseAfterDrain_A,
              rsp_valid_o |-> ((rd_open_q == '0) && !rd_req_valid_o && !wr_open_q))

  // Passes
  `DGN_ASSERT_NEVER(DecisionOverflow_A, dec_valid && !fifo_in_ready)
  `DGN_ASSERT_NEVER(AppWriteWhileBusy_A, app_we && !datapath_idle)
  `DGN_ASSERT_NEVER(RateMatchStartBusy_A, rmi_start && pass_active_q)
  `DGN_ASSERT(CountPairsColumns_A, take_count |-> (col.col == pop_col_q))
  `DGN_ASSERT(DecodeAfterView_A, decode_pulse |-> view_done)
  `DGN_ASSERT(
      FailedAtCap_A,
      (decode_done && !seq_result.converged && !seq_result.aborted) |-> (seq_result.iterations == ITER_COUNT_W'(cmd_q.cap)))
  `DGN_ASSERT(DecodeDoneExpected_A, decode_done |-> ((state_q == DECODE) && decode_sent_q))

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
    end else if (out_start_q || count_start_q) begin
      push_col_q <= '0;
    end else if (dec_valid) begin
      push_col_q <= (push_col_q == last_info_q) ? ColP0 : push_col_q + COL_W'(1);
    end
  end

  `DGN_ASSERT(DecisionOrder_A, dec_valid |-> (dec_col == push_col_q))
`endif

  `DGN_COVER(BadImageList_C, (state_q == CHECK) && check_bad)
  `DGN_COVER(ListReadError_C, list_beat && rd_beat_i.err)
  `DGN_COVER(ImageReadError_C, take_input && col.err)
  `DGN_COVER(AbortInInput_C, abort_hit && (state_q == INPUT))
  `DGN_COVER(AbortInDecode_C, abort_hit && (state_q == DECODE))
  `DGN_COVER(AbortInOutput_C, abort_hit && (state_q == OUTPUT))
  `DGN_COVER(WriteError_C, wr_rsp_valid_i && wr_rsp_err_i)
  `DGN_COVER(DecisionsFull_C, !fifo_in_ready)
  `DGN_COVER(CrcMismatch_C, rsp_valid_o && (rsp_o.status == ST_CRC_MISMATCH))
  `DGN_COVER(Uncorrectable_C, rsp_valid_o && (rsp_o.status == ST_UNCORRECTABLE))

endmodule
