// Job engine against a memory model of both rings and simple unit responders.
module tb_job_engine;
  import dgn_pkg::*;

  localparam logic [AXI_ADDR_W-1:0] SQ_BASE = 40'h00_0100_0040;
  localparam logic [AXI_ADDR_W-1:0] CQ_BASE = 40'h00_0200_0010;
  localparam logic [AXI_ADDR_W-1:0] IMG_BASE = 40'h10_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] DST_BASE = 40'h20_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] LIST_BASE = 40'h30_0000_0000;
  localparam int STAGES = 3;
  localparam int TIMEOUT = 200000;

  // Descriptor kinds
  typedef enum int {
    K_ENC,
    K_DEC,
    K_DEC_ADJACENT,
    K_MIN_SUM,
    K_BAD_OPCODE,
    K_BAD_MQ,
    K_BAD_PQ,
    K_BAD_ALIGN,
    K_BAD_HIGH,
    K_BAD_OVERLAP,
    K_BAD_NIMG,
    K_BAD_SOFT_ONE,
    K_BAD_ORDER,
    K_BAD_LIST,
    K_BAD_SLOT,
    K_EST,            // list read and images
    K_EST_ONE,        // one image, no list
    K_EST_LIST_ERR,   // list read fails
    K_EST_ENTRY_BAD,  // a list entry fails its checks
    K_EST_BAD_NIMG,
    K_EST_BAD_LIST,
    K_EST_REC_IMG0,   // record overlaps image 0
    K_EST_REC_LIST,   // record overlaps the list
    K_EST_BAD_SLOT,
    K_XOR,            // good XOR job
    K_XOR_EDGE,       // a buffer or the list ends exactly at or just below 2^40
    K_XOR_BAD_NSRC,
    K_XOR_BAD_MQ,
    K_XOR_BAD_ALIGN,
    K_XOR_BAD_HIGH,
    K_XOR_END_HIGH,   // source 0 or destination ends above 2^40
    K_XOR_BAD_LIST,   // list not aligned or with a bit in 63:40
    K_XOR_LIST_HIGH,  // list ends above 2^40
    K_KINDS
  } kind_e;

  localparam int IMG_STRIDE = 'h2000;  // image k of an estimate at IMG0 + k * IMG_STRIDE
  localparam longint ADDR_TOP = 64'h100_0000_0000;  // 2^40
  localparam int XOR_READ_MIN = 20;  // cycles of the shortest read phase, 16 beats and a latency

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  dgn_cfg_t cfg;
  dgn_cfg_t cfg_dut;
  logic [RING_IDX_W-1:0] sw_cq_head;
  logic resume;
  logic abort_valid;
  logic [CID_W-1:0] abort_cid;
  dgn_eng_status_t status;
  dgn_eng_events_t events;
  dgn_slot_cfg_t [SLOTS-1:0] slot_cfg;
  dgn_slot_status_t [SLOTS-1:0] slot_status;
  logic use_inc_valid;
  logic [1:0] use_inc_slot;
  logic use_dec_valid;
  logic [1:0] use_dec_slot;
  logic rd_req_valid;
  dgn_xfer_t rd_req;
  logic rd_req_ready;
  logic rd_beat_valid;
  dgn_rbeat_t rd_beat;
  logic rd_beat_ready;
  logic wr_req_valid;
  dgn_xfer_t wr_req;
  logic wr_req_ready;
  logic wr_beat_valid;
  dgn_wbeat_t wr_beat;
  logic wr_beat_ready;
  logic wr_rsp_valid;
  logic wr_rsp_err;
  logic wr_rsp_ready;
  logic fp_cmd_valid;
  dgn_fp_cmd_t fp_cmd;
  logic fp_cmd_ready;
  logic fp_rsp_valid;
  dgn_job_rsp_t fp_rsp;
  logic fp_rsp_ready;
  logic enc_cmd_valid;
  dgn_enc_cmd_t enc_cmd;
  logic enc_cmd_ready;
  logic enc_rsp_valid;
  dgn_job_rsp_t enc_rsp;
  logic enc_rsp_ready;
  logic ms_cmd_valid;
  dgn_ms_cmd_t ms_cmd;
  logic ms_cmd_ready;
  logic ms_rsp_valid;
  dgn_job_rsp_t ms_rsp;
  logic ms_rsp_ready;
  logic ms_xor_commit;
  logic abort_tag_valid;
  logic [TAG_W-1:0] abort_tag;

  // KNOBS
  int ring_ready_pct;  // rd_req_ready
  int beat_gap_max;
  bit ring_hold;
  int unit_ready_pct;
  int unit_delay_max;
  bit fp_hold;
  bit fp_rsp_hold;
  bit enc_hold;
  bit enc_rsp_hold;
  bit ms_hold;
  bit ms_rsp_hold;
  int ms_hold_stage;  // results of this stage are held
  bit ignore_abort;  // units return their normal result after an abort
  int fail_pct;  // chance that a decode stage fails
  int wr_ready_pct;
  int b_delay_max;
  bit cpl_hold;
  bit consume_en;
  int consume_delay_max;
  bit auto_resume;
  longint sq_err_line;  // a read of this line fails once
  int cpl_err_write;  // this completion write fails once
  int cpl_err_b_delay;  // response delay of the failing write, or -1 for random
  bit resume_request;  // resume the next halt once
  int est_pct;  // estimates among the good jobs of a mix
  bit list_hold;  // list beats and all beats behind them wait
  int fp_image_stop;  // the fast path stops taking commands after this many images, or 0
  int xor_pct;  // XOR jobs among the jobs of a mix
  bit xor_commit_hold;  // the min-sum model holds an XOR job before its output pass
  bit xor_rsp_hold;  // and its answer after the output pass has begun

  // Post-processor flags seen on commands and completions
  int pp_cmds_hard;
  int pp_cmds_soft;
  int pp_cmds_below_last;  // stages of a PP decode below its LAST stage
  int pp_cpl;
  int pp_cpl_ok;
  int pp_cpl_masked;  // PP answered with a status that does not show it

  // SCOREBOARD
  // Each decode draws the outcome of every stage at submission. The completion is the
  // outcome of the first stage from FIRST that does not fail, or of LAST.
  typedef int outcome_t[STAGES];
  dgn_sqe_t desc_by_cid[int];
  outcome_t outcome[int];
  logic [ITER_W-1:0] want_ms_cap[int];
  logic [MS_OFFSET_W-1:0] want_ms_offset[int];
  int next_stage[int];  // stage the next command of the job must carry, or -1
  int expect_stage[int];
  int seen_status[int];
  int expect_status[int];
  int expect_alt[int];  // second allowed status, or -1
  int seen[int];
  bit fetch_done[int];  // completes at fetch
  int want_abort_stage[int];  // stage of an ABORTED completion, where a test fixes it
  int cid_jobs[int];  // jobs submitted with one CID, where more than one
  int submitted;
  int consumed;
  int errors;
  int next_cid;
  int use_count[SLOTS];
  int cpl_events;
  int data_err_events;
  int halt_events;
  int abort_events;
  int data_err_expected;
  int last_fp_cid;
  int last_enc_cid;
  int last_now_cid;
  logic [CID_W-1:0] last_halt_cid;
  int halt_cid_expected;
  int unit_responses;
  int beat_stall_run;  // cycles a ring beat has waited
  int beat_stall_max;

  // ESTIMATES
  bit is_est[int];
  bit list_done[int];  // completes at the dispatch after its list read
  logic [AXI_ADDR_W-1:0] est_img[int][IMAGES_MAX];
  logic [SYND_WEIGHT_W-1:0] est_weight[int];
  int est_images[int];  // images handed to the fast path
  int list_reads[int];  // list reads issued
  int list_cid[longint];  // owner of a list line
  dgn_status_e list_status[int];
  bit list_err_line[longint];
  int est_completed;
  int est_estimated;
  int est_list_errors;
  int est_entry_bad;
  int list_read_count;
  int list_behind_fetch;  // list reads issued with fetch beats still due

  // XOR JOBS
  bit is_xor[int];
  int xor_cid_by_addr[string];  // good XOR jobs by source 0 and destination
  bit xor_committed[int];  // the model began the output pass
  int xor_accepted;
  int xor_commits;
  int xor_abort_at_commit;  // aborts written in the cycle of a commit pulse
  bit xor_held;  // the model waits at the commit for xor_commit_hold to drop
  int ms_order[$];  // CIDs of the min-sum commands in hand-over order

  // MEMORY
  logic [AXI_DATA_W-1:0] mem[longint];
  int sw_tail;
  int cq_pos;
  bit cq_phase;

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  function automatic logic [AXI_DATA_W-1:0] mem_read(longint line);
    if (mem.exists(line)) return mem[line];
    return '0;
  endfunction

  // CLOCK AND DUT
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  dgn_job_engine u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg_dut),
      .resume_i         (resume),
      .abort_valid_i    (abort_valid),
      .abort_cid_i      (abort_cid),
      .status_o         (status),
      .events_o         (events),
      .axi_idle_i       (1'b1),
      .slot_cfg_i       (slot_cfg),
      .slot_status_i    (slot_status),
      .use_inc_valid_o  (use_inc_valid),
      .use_inc_slot_o   (use_inc_slot),
      .use_dec_valid_o  (use_dec_valid),
      .use_dec_slot_o   (use_dec_slot),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_o         (rd_req),
      .rd_req_ready_i   (rd_req_ready),
      .rd_beat_valid_i  (rd_beat_valid),
      .rd_beat_i        (rd_beat),
      .rd_beat_ready_o  (rd_beat_ready),
      .wr_req_valid_o   (wr_req_valid),
      .wr_req_o         (wr_req),
      .wr_req_ready_i   (wr_req_ready),
      .wr_beat_valid_o  (wr_beat_valid),
      .wr_beat_o        (wr_beat),
      .wr_beat_ready_i  (wr_beat_ready),
      .wr_rsp_valid_i   (wr_rsp_valid),
      .wr_rsp_err_i     (wr_rsp_err),
      .wr_rsp_ready_o   (wr_rsp_ready),
      .fp_cmd_valid_o   (fp_cmd_valid),
      .fp_cmd_o         (fp_cmd),
      .fp_cmd_ready_i   (fp_cmd_ready),
      .fp_rsp_valid_i   (fp_rsp_valid),
      .fp_rsp_i         (fp_rsp),
      .fp_rsp_ready_o   (fp_rsp_ready),
      .enc_cmd_valid_o  (enc_cmd_valid),
      .enc_cmd_o        (enc_cmd),
      .enc_cmd_ready_i  (enc_cmd_ready),
      .enc_rsp_valid_i  (enc_rsp_valid),
      .enc_rsp_i        (enc_rsp),
      .enc_rsp_ready_o  (enc_rsp_ready),
      .ms_cmd_valid_o   (ms_cmd_valid),
      .ms_cmd_o         (ms_cmd),
      .ms_cmd_ready_i   (ms_cmd_ready),
      .ms_rsp_valid_i   (ms_rsp_valid),
      .ms_rsp_i         (ms_rsp),
      .ms_rsp_ready_o   (ms_rsp_ready),
      .ms_xor_commit_i  (ms_xor_commit),
      .abort_tag_valid_o(abort_tag_valid),
      .abort_tag_o      (abort_tag)
  );

  // Software owns the completion head doorbell
  always_comb begin
    cfg_dut         = cfg;
    cfg_dut.cq_head = sw_cq_head;
  end

  // CODE TABLE STAND-IN
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_cfg[s]              = '{mb: 5'(12 + 4 * s), m: 5'd5, x: 8'(17 * s + 3)};
      slot_status[s]           = '0;
      slot_status[s].enabled   = (s != 3);
      slot_status[s].use_count = 7'(use_count[s]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (use_inc_valid) use_count[use_inc_slot] <= use_count[use_inc_slot] + 1;
      if (use_dec_valid) begin
        if (use_count[use_dec_slot] + (use_inc_valid && use_inc_slot == use_dec_slot ? 1 : 0)
            <= 0) begin
          fail($sformatf("use count of slot %0d below zero", use_dec_slot));
        end
        use_count[use_dec_slot] <= use_count[use_dec_slot] - 1 +
            ((use_inc_valid && use_inc_slot == use_dec_slot) ? 1 : 0);
      end
      if (use_inc_valid && slot_status[use_inc_slot].enabled == 1'b0) begin
        fail("use count taken on a disabled slot");
      end
    end
  end

  // DESCRIPTOR BUILDER
  function automatic int info_len(dgn_sqe_t d);
    return 512 * (int'(d.size) + 1) + 8 * int'(d.mq);
  endfunction

  function automatic int image_len(dgn_sqe_t d);
    return info_len(d) + 32 * int'(slot_cfg[d.slot].mb) - int'(d.pq);
  endfunction

  function automatic dgn_sqe_t make_desc(int cid, kind_e kind, output int expected);
    dgn_sqe_t d;
    d        = '0;
    d.cid    = 16'(cid);
    d.opcode = (kind == K_ENC) ? OP_ENCODE : OP_DECODE;
    d.slot   = 2'($urandom_range(2));
    d.size   = 3'($urandom_range(7));
    d.mq     = 4'($urandom_range(MQ_MAX));
    d.pq     = 6'($urandom_range(PQ_MAX));
    d.nimg   = 3'($urandom_range(IMAGES_MAX, 1));
    d.first  = 2'd0;
    d.last   = 2'($urandom_range(2));
    d.sched  = 2'($urandom_range(3));
    d.crc    = $urandom();
    d.img0   = 64'(IMG_BASE + (AXI_ADDR_W'(cid) << 16));
    d.dst    = 64'(DST_BASE + (AXI_ADDR_W'(cid) << 16));
    d.llr    = $urandom();
    d.pp     = 1'($urandom_range(1));
    d.dw11   = $urandom();  // reserved dwords are ignored
    if (kind == K_MIN_SUM) begin
      d.first = 2'($urandom_range(2, 1));
      d.last  = 2'($urandom_range(2, int'(d.first)));
    end
    if (d.last == 2'd2 && d.nimg == 3'd1) d.nimg = 3'($urandom_range(IMAGES_MAX, 2));
    // The list of a one-image job is never read and takes any value
    if (d.nimg == 3'd1) d.imglist = {$urandom(), $urandom()};
    else d.imglist = 64'(LIST_BASE + (AXI_ADDR_W'(cid) << 6));
    expected = ST_OK;
    case (kind)
      K_ENC, K_DEC, K_MIN_SUM: ;
      K_DEC_ADJACENT: d.dst = d.img0 + 64'(((image_len(d) + 31) / 32) * 32);
      K_BAD_OPCODE: begin
        d.opcode = 8'($urandom_range(4, 255));  // 3 is the estimate
        expected   = ST_BAD_DESC;
      end
      K_BAD_MQ: begin
        d.mq   = 4'($urandom_range(9, 15));
        expected = ST_BAD_DESC;
      end
      K_BAD_PQ: begin
        d.pq   = 6'($urandom_range(33, 63));
        expected = ST_BAD_DESC;
      end
      K_BAD_ALIGN: begin
        if ($urandom_range(1)) d.img0[3] = 1'b1;
        else d.dst[4] = 1'b1;
        expected = ST_BAD_DESC;
      end
      K_BAD_HIGH: begin
        if ($urandom_range(1)) d.img0[50] = 1'b1;
        else d.dst[63] = 1'b1;
        expected = ST_BAD_DESC;
      end
      K_BAD_OVERLAP: begin
        d.dst  = d.img0 + 64'(32 * $urandom_range((image_len(d) - 1) / 32));
        expected = ST_BAD_DESC;
      end
      K_BAD_NIMG: begin
        d.nimg = $urandom_range(1) ? 3'd0 : 3'($urandom_range(6, 7));
        expected = ST_BAD_DESC;
      end
      K_BAD_SOFT_ONE: begin
        d.first = 2'($urandom_range(2));
        d.last = 2'd2;
        d.nimg = 3'd1;
        expected = ST_BAD_DESC;
      end
      K_BAD_ORDER: begin
        d.first = 2'd2;
        d.last  = $urandom_range(1) ? 2'd1 : 2'd3;
        d.nimg  = 3'd3;
        expected  = ST_BAD_DESC;
      end
      K_BAD_LIST: begin
        d.nimg    = 3'($urandom_range(IMAGES_MAX, 2));
        d.imglist = $urandom_range(1) ? 64'h10 : 64'h100_0000_0000;
        expected    = ST_BAD_DESC;
      end
      K_BAD_SLOT: begin
        d.slot = 2'd3;
        expected = ST_BAD_SLOT;
      end
      default: ;
    endcase
    if (kind >= K_EST) make_estimate(d, kind, expected);
    return d;
  endfunction

  // Estimate fields, its list in memory and the outcome of its list step
  function automatic void make_estimate(ref dgn_sqe_t d, input kind_e kind, ref int expected);
    int cid;
    int lines;  // lines of a stored image
    logic [63:0] entries[IMAGES_MAX-1];
    longint list_line;
    cid = int'(d.cid);
    d.opcode = OP_ESTIMATE;
    d.first = 2'($urandom_range(3));  // FIRST, LAST, SCHED, CRC and LLR are ignored
    d.last = 2'($urandom_range(3));
    d.nimg = (kind == K_EST_ONE) ? 3'd1 : 3'($urandom_range(IMAGES_MAX, 2));
    // Whole lines at times, so an image can end exactly where the record starts
    if ($urandom_range(2) == 0) begin
      d.mq = 4'(4 * $urandom_range(2));
      d.pq = $urandom_range(1) ? 6'd0 : 6'd32;
    end
    lines = (image_len(d) + 31) / 32;
    is_est[cid] = 1'b1;
    list_done[cid] = 1'b0;
    est_images[cid] = 0;
    list_reads[cid] = 0;
    est_weight[cid] = 13'($urandom());
    expected = ST_OK;

    // The record beside image 0, which is no overlap
    if (kind inside {K_EST, K_EST_ONE} && $urandom_range(3) == 0) begin
      d.dst = $urandom_range(1) ? d.img0 + 64'(32 * lines) : d.img0 - 64'(32);
    end

    // Images 1 to 4 apart from each other, at times right beside the record
    est_img[cid][0] = d.img0[AXI_ADDR_W-1:0];
    for (int k = 1; k < IMAGES_MAX; k++) begin
      est_img[cid][k] = d.img0[AXI_ADDR_W-1:0] + AXI_ADDR_W'(k * IMG_STRIDE);
    end
    if (d.nimg > 3'd1 && $urandom_range(2) == 0) begin
      int k;
      k = $urandom_range(int'(d.nimg) - 1, 1);
      if ($urandom_range(1)) est_img[cid][k] = d.dst[AXI_ADDR_W-1:0] + AXI_ADDR_W'(32);
      else est_img[cid][k] = d.dst[AXI_ADDR_W-1:0] - AXI_ADDR_W'(32 * lines);
    end
    if (d.nimg == 3'd1) d.imglist = {$urandom(), $urandom()};
    else d.imglist = 64'(LIST_BASE + (AXI_ADDR_W'(cid) << 6));
    for (int j = 0; j < IMAGES_MAX - 1; j++) begin
      if (j + 1 < int'(d.nimg)) entries[j] = 64'(est_img[cid][j+1]);
      else entries[j] = {$urandom(), $urandom()};  // past NIMG - 1, ignored
    end

    case (kind)
      K_EST_LIST_ERR: begin
        list_done[cid] = 1'b1;
        list_status[cid] = ST_READ_ERROR;
      end
      K_EST_ENTRY_BAD: begin
        int j;
        j = $urandom_range(int'(d.nimg) - 2);
        case ($urandom_range(2))
          0: entries[j][$urandom_range(4)] = 1'b1;
          1: entries[j][$urandom_range(63, AXI_ADDR_W)] = 1'b1;
          default:
          entries[j] = 64'(d.dst[AXI_ADDR_W-1:0] - AXI_ADDR_W'(32 * $urandom_range(lines - 1)));
        endcase
        list_done[cid] = 1'b1;
        list_status[cid] = ST_BAD_DESC;
      end
      K_EST_BAD_NIMG: begin
        d.nimg = $urandom_range(1) ? 3'd0 : 3'($urandom_range(6, 7));
        if ($urandom_range(3) == 0) d.slot = 2'd3;  // BAD_DESC wins over BAD_SLOT
        expected = ST_BAD_DESC;
      end
      K_EST_BAD_LIST: begin
        d.imglist[$urandom_range(1) ? $urandom_range(4) : $urandom_range(63, AXI_ADDR_W)] = 1'b1;
        if ($urandom_range(3) == 0) d.slot = 2'd3;
        expected = ST_BAD_DESC;
      end
      K_EST_REC_IMG0: begin
        d.dst = d.img0 + 64'(32 * $urandom_range(lines - 1));
        expected = ST_BAD_DESC;
      end
      K_EST_REC_LIST: begin
        d.imglist = d.dst;
        expected = ST_BAD_DESC;
      end
      K_EST_BAD_SLOT: begin
        d.slot = 2'd3;
        expected = ST_BAD_SLOT;
      end
      default: ;
    endcase

    // The list in memory, never read unless the entry passes its fetch checks
    if (d.nimg > 3'd1 && expected == ST_OK) begin
      list_line = longint'(d.imglist[AXI_ADDR_W-1:0] >> 5);
      mem[list_line] = {entries[3], entries[2], entries[1], entries[0]};
      list_cid[list_line] = cid;
      if (kind == K_EST_LIST_ERR) list_err_line[list_line] = 1'b1;
    end
  endfunction

  // XOR descriptor of a kind. Fields the job ignores take any value, slot 3 (disabled)
  // included.
  function automatic string xor_key(logic [AXI_ADDR_W-1:0] img0, logic [AXI_ADDR_W-1:0] dst);
    return $sformatf("%h_%h", img0, dst);
  endfunction

  // Start of the last aligned buffer of len bytes that ends at or below 2^40, and of one
  // that ends above it
  function automatic longint top_fit(int len);
    return (ADDR_TOP - longint'(len)) & ~longint'(31);
  endfunction

  function automatic longint top_over(int len);
    longint fit;
    fit = top_fit(len);
    return fit + 32 * longint'($urandom_range(int'((ADDR_TOP - 32 - fit) / 32), 1));
  endfunction

  function automatic dgn_sqe_t make_xor(int cid, kind_e kind, output int expected);
    dgn_sqe_t d;
    int top_pick;  // edge case: source 0, destination or list at the top
    top_pick = $urandom_range(2);
    d        = '0;
    d.cid    = 16'(cid);
    d.opcode = OP_XOR;
    d.slot   = 2'($urandom_range(3));
    d.first  = 2'($urandom_range(3));
    d.last   = 2'($urandom_range(3));
    d.nimg   = 3'($urandom_range(7));
    d.sched  = 2'($urandom_range(3));
    d.pq     = 6'($urandom_range(63));
    d.llr    = $urandom();
    d.pp     = 1'($urandom_range(1));
    d.dw11   = $urandom();
    d.size   = 3'($urandom_range(7));
    d.mq     = 4'($urandom_range(MQ_MAX));
    d.crc    = $urandom();
    d.check  = 1'($urandom_range(1));
    d.nsrc   = 7'($urandom_range(XOR_SOURCES_MAX, 1));
    if ($urandom_range(3) == 0) d.nsrc = $urandom_range(1) ? 7'd1 : 7'(XOR_SOURCES_MAX);
    d.img0 = 64'(IMG_BASE + (AXI_ADDR_W'(cid) << 16));
    d.dst  = 64'(DST_BASE + (AXI_ADDR_W'(cid) << 16));
    if ($urandom_range(3) == 0) d.dst = d.img0;  // no overlap check
    expected = ST_OK;
    case (kind)
      K_XOR_EDGE: begin
        d.mq   = 4'(4 * $urandom_range(2));  // S + M whole lines, so the end can be 2^40
        // A list of 4k entries can end exactly at 2^40, others end just below
        d.nsrc = 7'($urandom_range(XOR_SOURCES_MAX, 2));
        if ($urandom_range(1)) d.nsrc = 7'(4 * $urandom_range(XOR_SOURCES_MAX / 4 - 1) + 1);
        if (top_pick == 0) d.img0 = 64'(top_fit(info_len(d)));
        if (top_pick == 1) d.dst = 64'(top_fit(info_len(d)));
      end
      K_XOR_BAD_NSRC: begin
        d.nsrc = $urandom_range(1) ? 7'd0 : 7'($urandom_range(127, XOR_SOURCES_MAX + 1));
        expected = ST_BAD_DESC;
      end
      K_XOR_BAD_MQ: begin
        d.mq = 4'($urandom_range(15, MQ_MAX + 1));
        expected = ST_BAD_DESC;
      end
      K_XOR_BAD_ALIGN: begin
        if ($urandom_range(1)) d.img0[$urandom_range(4)] = 1'b1;
        else d.dst[$urandom_range(4)] = 1'b1;
        expected = ST_BAD_DESC;
      end
      K_XOR_BAD_HIGH: begin
        if ($urandom_range(1)) d.img0[$urandom_range(63, AXI_ADDR_W)] = 1'b1;
        else d.dst[$urandom_range(63, AXI_ADDR_W)] = 1'b1;
        expected = ST_BAD_DESC;
      end
      K_XOR_END_HIGH: begin
        if ($urandom_range(1)) d.img0 = 64'(top_over(info_len(d)));
        else d.dst = 64'(top_over(info_len(d)));
        expected = ST_BAD_DESC;
      end
      K_XOR_BAD_LIST: begin
        d.nsrc = 7'($urandom_range(XOR_SOURCES_MAX, 2));
        expected = ST_BAD_DESC;
      end
      K_XOR_LIST_HIGH: begin
        // A list of five entries or fewer fits below 2^40 from every aligned start
        d.nsrc = 7'($urandom_range(XOR_SOURCES_MAX, 6));
        expected = ST_BAD_DESC;
      end
      default: ;
    endcase

    // The list of a one-source job is never read and takes any value
    if (d.nsrc == 7'd1) d.imglist = {$urandom(), $urandom()};
    else d.imglist = 64'(LIST_BASE + (AXI_ADDR_W'(cid) << 10));
    if (kind == K_XOR_EDGE && top_pick == 2) d.imglist = 64'(top_fit(8 * (int'(d.nsrc) - 1)));
    if (kind == K_XOR_BAD_LIST) begin
      if ($urandom_range(1)) d.imglist[$urandom_range(4)] = 1'b1;
      else d.imglist[$urandom_range(63, AXI_ADDR_W)] = 1'b1;
    end
    if (kind == K_XOR_LIST_HIGH) d.imglist = 64'(top_over(8 * (int'(d.nsrc) - 1)));
    if (expected == ST_OK) begin
      xor_cid_by_addr[xor_key(d.img0[AXI_ADDR_W-1:0], d.dst[AXI_ADDR_W-1:0])] = cid;
    end
    return d;
  endfunction

  // Outcome of an XOR job in the min-sum engine. CRC_MISMATCH needs CHECK.
  function automatic int draw_xor_status(bit check);
    int pick;
    pick = $urandom_range(99);
    if (pick < 55) return ST_OK;
    if (pick < 70) return check ? ST_CRC_MISMATCH : ST_OK;
    if (pick < 80) return ST_READ_ERROR;
    if (pick < 90) return ST_WRITE_ERROR;
    return ST_BAD_DESC;  // a list entry failed its check
  endfunction

  // The engine's answer: the CRC of the written bytes where there are any, zero counts
  function automatic dgn_job_rsp_t xor_rsp(logic [TAG_W-1:0] tag, int cid);
    dgn_job_rsp_t r;
    r        = '0;
    r.tag    = tag;
    r.status = dgn_status_e'(outcome[cid][0]);
    if (r.status inside {ST_OK, ST_CRC_MISMATCH}) r.crc = {16'(cid), 16'hC3A5};
    return r;
  endfunction

  // Outcomes that reach the output pass and its commit
  function automatic bit xor_writes(int cid);
    return outcome[cid][0] inside {ST_OK, ST_CRC_MISMATCH, ST_WRITE_ERROR};
  endfunction

  function automatic bit xor_job(int cid);
    return is_xor.exists(cid) && is_xor[cid];
  endfunction

  // UNIT RESULTS
  function automatic int draw_status(bit encode, int stage);
    int pick;
    pick = $urandom_range(99);
    if (encode) return (pick < 8) ? ST_READ_ERROR : ((pick < 16) ? ST_WRITE_ERROR : ST_OK);
    if (pick < fail_pct) return ST_UNCORRECTABLE;
    pick = $urandom_range(99);
    if (pick < 60) return ST_OK;
    if (pick < 75) return ST_CRC_MISMATCH;
    if (pick < 85) return ST_READ_ERROR;
    if (pick < 95) return ST_WRITE_ERROR;
    return (stage == STAGE_SOFT) ? ST_BAD_DESC : ST_OK;
  endfunction

  function automatic void draw_outcome(int cid, bit encode);
    outcome_t o;
    for (int s = 0; s < STAGES; s++) o[s] = draw_status(encode, s);
    if (is_est.exists(cid) && is_est[cid]) begin
      int pick;
      pick = $urandom_range(99);
      o[0] = (pick < 80) ? ST_ESTIMATED : ((pick < 90) ? ST_READ_ERROR : ST_WRITE_ERROR);
    end
    outcome[cid] = o;
  endfunction

  // Stage whose result the job completes with
  function automatic int final_stage(int cid);
    dgn_sqe_t d;
    d = desc_by_cid[cid];
    if (d.opcode != OP_DECODE) return 0;
    for (int s = int'(d.first); s < int'(d.last); s++) begin
      if (outcome[cid][s] != ST_UNCORRECTABLE) return s;
    end
    return int'(d.last);
  endfunction

  // A decode with PP post-processes on its LAST stage when that is a min-sum stage
  function automatic bit stage_pp(int cid, int stage);
    dgn_sqe_t d;
    d = desc_by_cid[cid];
    return d.opcode == OP_DECODE && d.pp && stage != 0 && stage == int'(d.last);
  endfunction

  // Whether the model's post-processor starts on a stage that may run it, and its weight
  function automatic bit pp_started(int cid, int stage);
    return (cid * 5 + stage) % 4 != 0;
  endfunction

  function automatic logic [PP_WEIGHT_W-1:0] pp_weight_of(int cid);
    return PP_WEIGHT_W'(1 + cid % PP_LIST);
  endfunction

  function automatic dgn_job_rsp_t unit_rsp(logic [TAG_W-1:0] tag, int cid, bit encode,
                                            int stage);
    dgn_job_rsp_t r;
    r        = '0;
    r.tag    = tag;
    r.status = dgn_status_e'(outcome[cid][stage]);
    if (r.status inside {ST_OK, ST_CRC_MISMATCH, ST_UNCORRECTABLE}) begin
      r.iterations  = encode ? 8'd0 : 8'((cid + 17 * stage) % 64);
      r.corrected   = encode ? 16'd0 : 16'(cid * 3 + stage);
      r.synd_weight = encode ? 13'd0 : 13'(cid + 1000 * stage);
      r.crc         = {16'(cid), 14'(~cid), 2'(stage)};
    end
    // The model flags PP on every status of a post-processing stage, read and write errors
    // of the re-read included, and the completion must show it on three of them only.
    if (!encode && stage_pp(cid, stage) && pp_started(cid, stage)) begin
      r.pp        = 1'b1;
      r.pp_weight = pp_weight_of(cid);
    end
    return r;
  endfunction

  // Result of an estimate as the result writer answers it. Half of them carry counts that the
  // completion must not show.
  function automatic dgn_job_rsp_t est_rsp(logic [TAG_W-1:0] tag, int cid);
    dgn_job_rsp_t r;
    r        = '0;
    r.tag    = tag;
    r.status = dgn_status_e'(outcome[cid][0]);
    if (r.status == ST_ESTIMATED) begin
      r.synd_weight = est_weight[cid];
      if ($urandom_range(1)) begin
        r.iterations = 8'($urandom_range(255, 1));
        r.corrected  = 16'($urandom_range(65535, 1));
        r.crc        = $urandom();
      end
    end
    return r;
  endfunction

  // SOFTWARE: SUBMISSION
  function automatic int ring_next(int index, int size);
    return (index == size) ? 0 : index + 1;
  endfunction

  task automatic submit_desc(dgn_sqe_t d, int expected, int alt);
    longint line;
    while (ring_next(
        sw_tail, int'(cfg.sq_size)
    ) == int'(status.sq_head)) begin
      @(posedge clk);
      cfg.sq_tail <= RING_IDX_W'(sw_tail);
    end
    line                       = longint'((SQ_BASE + AXI_ADDR_W'(sw_tail * SQE_BYTES)) >> 5);
    mem[line]                  = d[255:0];
    mem[line+1]                = d[511:256];
    desc_by_cid[int'(d.cid)]   = d;
    expect_status[int'(d.cid)] = expected;
    expect_alt[int'(d.cid)]    = alt;
    seen[int'(d.cid)]          = 0;
    want_ms_cap[int'(d.cid)]   = cfg.ms_cap;
    want_ms_offset[int'(d.cid)] = cfg.ms_offset;
    if (!outcome.exists(int'(d.cid))) draw_outcome(int'(d.cid), d.opcode == OP_ENCODE);
    fetch_done[int'(d.cid)] = expected != ST_OK;
    if (!is_est.exists(int'(d.cid))) begin
      is_est[int'(d.cid)] = 1'b0;
      list_done[int'(d.cid)] = 1'b0;
    end
    if (expected == ST_OK && list_done[int'(d.cid)]) begin
      expect_stage[int'(d.cid)]  = 0;
      expect_status[int'(d.cid)] = list_status[int'(d.cid)];
      next_stage[int'(d.cid)]    = -1;
    end else if (expected == ST_OK) begin
      expect_stage[int'(d.cid)]  = final_stage(int'(d.cid));
      expect_status[int'(d.cid)] = outcome[int'(d.cid)][expect_stage[int'(d.cid)]];
      next_stage[int'(d.cid)]    = int'(d.first);
    end else begin
      expect_stage[int'(d.cid)] = 0;
      next_stage[int'(d.cid)]   = -1;
    end
    submitted++;
    sw_tail = ring_next(sw_tail, int'(cfg.sq_size));
  endtask

  task automatic ring_doorbell();
    @(posedge clk);
    cfg.sq_tail <= RING_IDX_W'(sw_tail);
  endtask

  task automatic submit(kind_e kind, output int cid);
    dgn_sqe_t d;
    int       expected;
    cid = next_cid++;
    d   = make_desc(cid, kind, expected);
    submit_desc(d, expected, -1);
  endtask

  // Decode with given stages and outcomes
  task automatic submit_stages(int first, int last, int s0, int s1, int s2, output int cid);
    dgn_sqe_t d;
    int       expected;
    cid = next_cid++;
    d = make_desc(cid, K_DEC, expected);
    d.first = 2'(first);
    d.last = 2'(last);
    if (last == 2) begin
      d.nimg    = 3'($urandom_range(IMAGES_MAX, 2));
      d.imglist = 64'(LIST_BASE + (AXI_ADDR_W'(cid) << 6));
    end
    outcome[cid] = '{s0, s1, s2};
    submit_desc(d, expected, -1);
  endtask

  // Estimate of a kind with at least min_nimg images
  task automatic submit_est(kind_e kind, int min_nimg, output int cid);
    dgn_sqe_t d;
    int       expected;
    cid = next_cid++;
    do d = make_desc(cid, kind, expected); while (int'(d.nimg) < min_nimg);
    submit_desc(d, expected, -1);
  endtask

  // XOR job of a kind, with the outcome drawn or given (-1 to draw)
  task automatic submit_xor(kind_e kind, int status, output int cid);
    dgn_sqe_t d;
    int       expected;
    cid = next_cid++;
    d = make_xor(cid, kind, expected);
    if (status == ST_CRC_MISMATCH) d.check = 1'b1;
    is_xor[cid] = 1'b1;
    xor_committed[cid] = 1'b0;
    want_abort_stage[cid] = 0;
    outcome[cid] = '{(status < 0) ? draw_xor_status(d.check) : status, ST_OK, ST_OK};
    submit_desc(d, expected, -1);
    if (expected == ST_OK) next_stage[cid] = STAGE_XOR;
  endtask

  task automatic submit_mix(int count, int bad_pct);
    int cid;
    for (int n = 0; n < count; n++) begin
      kind_e kind;
      if (int'($urandom_range(99)) < xor_pct) begin
        if (int'($urandom_range(99)) < bad_pct) begin
          kind = kind_e'($urandom_range(K_XOR_BAD_NSRC, K_XOR_LIST_HIGH));
        end else begin
          kind = kind_e'($urandom_range(K_XOR, K_XOR_EDGE));
        end
        submit_xor(kind, -1, cid);
        if ($urandom_range(3) == 0) ring_doorbell();
        continue;
      end
      if (int'($urandom_range(99)) < bad_pct) begin
        if (int'($urandom_range(99)) < est_pct) kind = kind_e'($urandom_range(K_EST_LIST_ERR, K_EST_BAD_SLOT));
        else kind = kind_e'($urandom_range(K_MIN_SUM, K_BAD_SLOT));
      end else if (int'($urandom_range(99)) < est_pct) begin
        kind = kind_e'($urandom_range(K_EST, K_EST_ONE));
      end else begin
        kind = kind_e'($urandom_range(K_ENC, K_DEC_ADJACENT));
      end
      submit(kind, cid);
      if ($urandom_range(3) == 0) ring_doorbell();
    end
    ring_doorbell();
  endtask

  // SOFTWARE: COMPLETIONS
  always @(posedge clk) begin : consumer
    dgn_cqe_t cqe;
    logic [AXI_DATA_W-1:0] data;
    longint addr;
    if (rst_n && consume_en && ($urandom_range(consume_delay_max) == 0)) begin
      addr = longint'(CQ_BASE) + 16 * cq_pos;
      data = mem_read(addr >> 5);
      cqe  = addr[4] ? data[255:128] : data[127:0];
      if (cqe.phase == cq_phase) begin
        check_cqe(cqe);
        consumed++;
        cq_pos = ring_next(cq_pos, int'(cfg.cq_size));
        if (cq_pos == 0) cq_phase = !cq_phase;
      end
    end
    sw_cq_head <= RING_IDX_W'(cq_pos);
  end

  task automatic check_cqe(dgn_cqe_t cqe);
    int cid;
    int status;
    bit encode;
    bit now;
    dgn_job_rsp_t r;
    cid = int'(cqe.cid);
    if (!expect_status.exists(cid)) begin
      fail($sformatf("completion for unknown CID %0d", cid));
      return;
    end
    seen[cid]++;
    if (seen[cid] > (cid_jobs.exists(cid) ? cid_jobs[cid] : 1)) begin
      fail($sformatf("CID %0d completed %0d times", cid, seen[cid]));
    end
    status = int'(cqe.status);
    if (status != expect_status[cid] && status != expect_alt[cid]) begin
      fail($sformatf("CID %0d status %0d, expected %0d", cid, status, expect_status[cid]));
    end
    seen_status[cid] = status;
    if (cqe.rsvd0 != '0 || cqe.rsvd0b != '0 || cqe.rsvd1 != '0 || cqe.rsvd2 != '0 ||
        cqe.rsvd3 != '0) begin
      fail($sformatf("CID %0d reserved fields set", cid));
    end
    if (int'(cqe.sq_head) > int'(cfg.sq_size)) fail("sq_head outside the ring");
    encode = desc_by_cid[cid].opcode == OP_ENCODE;
    now = status == ST_ABORTED || fetch_done[cid] || list_done[cid];
    if (is_est[cid]) check_est_cqe(cid, status);

    // An aborted job gives the stage it had reached, or 0 when the abort met it at fetch
    if (status == ST_ABORTED && want_abort_stage.exists(cid)) begin
      if (int'(cqe.stage) != want_abort_stage[cid]) begin
        fail($sformatf("CID %0d aborted at stage %0d, expected %0d", cid, cqe.stage,
                       want_abort_stage[cid]));
      end
    end else if (status == ST_ABORTED) begin
      if (cqe.stage != 2'd0 &&
          (int'(cqe.stage) < int'(desc_by_cid[cid].first) || int'(cqe.stage) > expect_stage[cid])) begin
        fail($sformatf("CID %0d aborted at stage %0d", cid, cqe.stage));
      end
    end else if (int'(cqe.stage) != expect_stage[cid]) begin
      fail($sformatf("CID %0d stage %0d, expected %0d", cid, cqe.stage, expect_stage[cid]));
    end
    if (now) begin
      r = '0;
      r.status = dgn_status_e'(status);
    end else if (is_est[cid]) begin
      r = '0;
      r.status = dgn_status_e'(status);
      if (status == ST_ESTIMATED) r.synd_weight = est_weight[cid];
    end else if (xor_job(cid)) begin
      r = xor_rsp('0, cid);
    end else begin
      r = unit_rsp('0, cid, encode, expect_stage[cid]);
    end
    if (r.pp && !(dgn_status_e'(status) inside {ST_OK, ST_CRC_MISMATCH, ST_UNCORRECTABLE})) begin
      r.pp        = 1'b0;
      r.pp_weight = '0;
      pp_cpl_masked++;
    end
    if (cqe.iterations != r.iterations || cqe.corrected != r.corrected ||
        cqe.synd_weight != r.synd_weight || cqe.crc != r.crc) begin
      fail($sformatf("CID %0d result fields differ", cid));
    end
    if (cqe.pp != r.pp || cqe.pp_weight != r.pp_weight) begin
      fail($sformatf("CID %0d status %0d stage %0d: PP %0d weight %0d, expected %0d and %0d", cid,
                     status, cqe.stage, cqe.pp, cqe.pp_weight, r.pp, r.pp_weight));
    end
    if (cqe.pp) pp_cpl++;
    if (cqe.pp && status == ST_OK) pp_cpl_ok++;
    if (status == ST_READ_ERROR || status == ST_WRITE_ERROR) data_err_expected++;

    // Completions of one source keep submission order
    if (now && list_done[cid] && status != ST_ABORTED) begin
      // ends at the fast-path head, in no order with the other sources
    end else if (now) begin
      if (status != ST_ABORTED && cid < last_now_cid) fail("immediate completions out of order");
      if (status != ST_ABORTED) last_now_cid = cid;
    end else if (xor_job(cid)) begin
      // finishes in min-sum order, in no order with the other units
    end else if (encode) begin
      if (cid < last_enc_cid) fail("encoder completions out of order");
      last_enc_cid = cid;
    end else if (expect_stage[cid] == 0) begin
      if (cid < last_fp_cid) fail("fast-path completions out of order");
      last_fp_cid = cid;
    end
  endtask

  // Images and list reads behind an estimate's completion
  task automatic check_est_cqe(int cid, int status);
    int nimg;
    int want_lists;
    nimg = int'(desc_by_cid[cid].nimg);
    est_completed++;
    if (status == ST_ESTIMATED) est_estimated++;
    if (list_done[cid] && status == ST_READ_ERROR) est_list_errors++;
    if (list_done[cid] && status == ST_BAD_DESC) est_entry_bad++;
    if (status == ST_OK) fail($sformatf("estimate CID %0d completed OK", cid));
    if (fetch_done[cid] || list_done[cid]) begin
      if (est_images[cid] != 0) begin
        fail($sformatf("estimate CID %0d handed %0d images, none expected", cid, est_images[cid]));
      end
    end else if (status != ST_ABORTED && est_images[cid] != nimg) begin
      fail($sformatf("estimate CID %0d handed %0d of %0d images", cid, est_images[cid], nimg));
    end else if (status == ST_ABORTED && est_images[cid] != 0 && est_images[cid] != nimg) begin
      fail($sformatf("aborted estimate CID %0d handed %0d of %0d images", cid, est_images[cid],
                     nimg));
    end
    want_lists = (fetch_done[cid] || nimg == 1) ? 0 : 1;
    if (list_reads[cid] > want_lists || (status != ST_ABORTED && list_reads[cid] != want_lists)) begin
      fail($sformatf("estimate CID %0d: %0d list reads, expected %0d", cid, list_reads[cid],
                     want_lists));
    end
    if (est_images[cid] != 0 && list_reads[cid] != want_lists) begin
      fail($sformatf("estimate CID %0d handed images without its list", cid));
    end
  endtask

  // RING READ RESPONDER
  dgn_xfer_t read_queue[$];
  int        read_beat;
  int        read_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      rd_beat_valid <= 1'b0;
      rd_beat       <= '0;
      read_queue.delete();
      read_beat = 0;
      read_wait = 0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        if (rd_req.beats == 8'd1) begin
          list_read(rd_req.addr);
          if (read_queue.size() != 0) list_behind_fetch++;
        end else begin
          if (rd_req.addr[5:0] != '0) fail("ring read not entry aligned");
          if (rd_req.beats == 0 || rd_req.beats[0]) fail("ring read of partial entries");
        end
        read_queue.push_back(rd_req);
      end
      rd_req_ready <= !ring_hold && (int'($urandom_range(99)) < ring_ready_pct);

      if (rd_beat_valid && rd_beat_ready) begin
        rd_beat_valid <= 1'b0;
        read_beat++;
        if (read_beat == int'(read_queue[0].beats)) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end
        read_wait = $urandom_range(beat_gap_max);
      end else if (!rd_beat_valid && read_queue.size() != 0 &&
                   !(list_hold && read_queue[0].beats == 8'd1)) begin
        if (read_wait > 0) begin
          read_wait--;
        end else begin
          longint line;
          line = longint'(read_queue[0].addr >> 5) + read_beat;
          rd_beat_valid <= 1'b1;
          rd_beat.data  <= mem_read(line);
          rd_beat.last  <= (read_beat + 1 == int'(read_queue[0].beats));
          rd_beat.err   <= (line == sq_err_line) ||
              (read_queue[0].beats == 8'd1 && list_err_line.exists(line));
          if (line == sq_err_line) sq_err_line = -1;
        end
      end
    end
  end

  task automatic list_read(logic [AXI_ADDR_W-1:0] addr);
    longint line;
    int cid;
    line = longint'(addr >> 5);
    list_read_count++;
    if (addr[4:0] != '0) fail($sformatf("list read at %h not aligned", addr));
    if (!list_cid.exists(line)) begin
      fail($sformatf("list read at %h, no estimate has its list there", addr));
      return;
    end
    cid = list_cid[line];
    list_reads[cid]++;
    if (est_images[cid] != 0) fail($sformatf("list of CID %0d read after its images", cid));
  endtask

  // Longest wait of a ring beat, which shows the entry pipeline full
  always @(posedge clk) begin
    if (rst_n && rd_beat_valid && !rd_beat_ready) begin
      beat_stall_run++;
      if (beat_stall_run > beat_stall_max) beat_stall_max = beat_stall_run;
    end else begin
      beat_stall_run = 0;
    end
  end

  // COMPLETION WRITE RESPONDER
  typedef struct {
    int index;
    int cid;
    bit phase;
    bit failed;
  } cpl_write_t;

  dgn_xfer_t  req_queue    [$];
  dgn_wbeat_t beat_queue   [$];
  bit         b_queue      [$];
  int         b_wait       [$];
  int         cpl_writes;
  cpl_write_t cpl_log      [$];

  // First failed write of the retry test and the writes that landed behind it
  cpl_write_t failed_write;
  cpl_write_t landed_writes[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_ready  <= 1'b0;
      wr_beat_ready <= 1'b0;
      wr_rsp_valid  <= 1'b0;
      wr_rsp_err    <= 1'b0;
      req_queue.delete();
      beat_queue.delete();
      b_queue.delete();
      b_wait.delete();
      cpl_writes = 0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        req_queue.push_back(wr_req);
        if (wr_req.beats != 8'd1) fail("completion write is not one beat");
      end
      if (wr_beat_valid && wr_beat_ready) begin
        beat_queue.push_back(wr_beat);
      end
      if (req_queue.size() != 0 && beat_queue.size() != 0) begin
        apply_cpl_write(req_queue.pop_front(), beat_queue.pop_front());
      end
      wr_req_ready  <= !cpl_hold && (int'($urandom_range(99)) < wr_ready_pct);
      wr_beat_ready <= !cpl_hold && (int'($urandom_range(99)) < wr_ready_pct);

      if (wr_rsp_valid && wr_rsp_ready) begin
        wr_rsp_valid <= 1'b0;
      end else if (!wr_rsp_valid && b_queue.size() != 0) begin
        if (b_wait[0] > 0) begin
          b_wait[0]--;
        end else begin
          wr_rsp_valid <= 1'b1;
          wr_rsp_err   <= b_queue.pop_front();
          void'(b_wait.pop_front());
        end
      end
    end
  end

  task automatic apply_cpl_write(dgn_xfer_t req, dgn_wbeat_t beat);
    longint line;
    bit upper;
    bit fails;
    int index;
    logic [AXI_DATA_W-1:0] data;
    dgn_cqe_t cqe;
    dgn_cqe_t old;
    line  = longint'(req.addr >> 5);
    upper = beat.strb == {16'hFFFF, 16'h0000};
    fails = cpl_writes == cpl_err_write;
    if (req.addr[4:0] != '0) fail("completion write not beat aligned");
    if (!upper && beat.strb != {16'h0000, 16'hFFFF}) fail("completion strobe not a half beat");
    if (!beat.last) fail("completion beat without last");
    index = int'(((longint'(req.addr) + (upper ? 16 : 0)) - longint'(CQ_BASE)) / 16);
    if (index < 0 || index > int'(cfg.cq_size)) fail($sformatf("completion index %0d", index));
    data = mem_read(line);
    cqe  = upper ? beat.data[255:128] : beat.data[127:0];
    old  = upper ? data[255:128] : data[127:0];

    // An entry software has not consumed may only be written again with the same result
    if (old.cid != '0 && old.phase == ((index >= cq_pos) ? cq_phase : !cq_phase)) begin
      if (old.cid != cqe.cid || old.status != cqe.status || old.phase != cqe.phase) begin
        fail($sformatf("completion ring entry %0d overwritten before it was consumed", index));
      end
    end

    // A failed write leaves memory as it was
    if (!fails) begin
      if (upper) data[255:128] = cqe;
      else data[127:0] = cqe;
      mem[line] = data;
    end else begin
      halt_cid_expected = int'(cqe.cid);
      cpl_err_write     = -1;
    end
    cpl_log.push_back('{index: index, cid: int'(cqe.cid), phase: cqe.phase, failed: fails});
    b_queue.push_back(fails);
    if (fails && cpl_err_b_delay >= 0) b_wait.push_back(cpl_err_b_delay);
    else b_wait.push_back($urandom_range(b_delay_max));
    cpl_writes++;
  endtask

  // UNIT RESPONDERS
  typedef struct {
    logic [TAG_W-1:0] tag;
    int cid;
    int wait_cycles;
    bit aborted;
    int images_left;  // estimate images still to come
  } unit_job_t;

  unit_job_t fp_jobs     [   $];
  unit_job_t enc_jobs    [   $];
  bit        tag_in_unit [TAGS];
  int        fp_accepted;
  int        enc_accepted;
  bit        next_image_due;  // the next image of an estimate must be offered now
  dgn_fp_cmd_t next_image;
  int        est_announced_midway;  // aborts announced to the fast path between images

  // One image of an estimate, in order, with the fields of its descriptor
  task automatic check_est_image(output int cid);
    dgn_sqe_t d;
    dgn_geom_t geom_expected;
    int k;
    cid = -1;
    k = int'(fp_cmd.img_idx);
    if (k == 0) begin
      foreach (est_img[c]) begin
        if (est_img[c][0] == fp_cmd.img0 && !fetch_done[c] && is_est[c] && est_images[c] == 0 &&
            seen[c] == 0) begin
          cid = c;
        end
      end
    end else if (fp_jobs.size() != 0 && fp_jobs[$].tag == fp_cmd.tag) begin
      cid = fp_jobs[$].cid;
    end
    if (cid < 0) begin
      fail($sformatf("estimate image %0d at %h of no estimate", k, fp_cmd.img0));
      return;
    end
    d = desc_by_cid[cid];
    geom_expected = '{size: d.size, mq: d.mq, pq: d.pq};
    if (k == 0 && tag_in_unit[fp_cmd.tag]) fail($sformatf("tag %0d handed out twice", fp_cmd.tag));
    if (list_done[cid]) fail($sformatf("estimate CID %0d with a failed list reached the fast path", cid));
    if (k != est_images[cid]) fail($sformatf("estimate CID %0d image %0d after %0d", cid, k, est_images[cid]));
    if (fp_cmd.img0 != est_img[cid][k] || fp_cmd.dst != d.dst[AXI_ADDR_W-1:0] ||
        fp_cmd.slot != d.slot || fp_cmd.geom != geom_expected || fp_cmd.code != slot_cfg[d.slot] ||
        fp_cmd.img_last != (k + 1 == int'(d.nimg)) || fp_cmd.crc != d.crc ||
        fp_cmd.cap != cfg.bf_cap || fp_cmd.thresholds != cfg.sched[d.sched]) begin
      fail($sformatf("estimate CID %0d image %0d fields differ", cid, k));
    end
    est_images[cid]++;
  endtask

  task automatic check_cmd(logic [TAG_W-1:0] tag, logic [AXI_ADDR_W-1:0] img0,
                           logic [AXI_ADDR_W-1:0] dst, logic [1:0] slot, dgn_geom_t geom,
                           dgn_slot_cfg_t code, bit encode, int stage, output int cid);
    dgn_sqe_t  d;
    dgn_geom_t geom_expected;
    cid = int'((img0 - IMG_BASE) >> 16);
    if (!desc_by_cid.exists(cid)) begin
      fail($sformatf("command for unknown job at %h", img0));
      return;
    end
    d = desc_by_cid[cid];
    geom_expected = '{size: d.size, mq: d.mq, pq: d.pq};
    if (tag_in_unit[tag]) fail($sformatf("tag %0d handed out twice", tag));
    if (img0 != d.img0[AXI_ADDR_W-1:0] || dst != d.dst[AXI_ADDR_W-1:0] || slot != d.slot ||
        geom != geom_expected || code != slot_cfg[d.slot] ||
        encode != (d.opcode == OP_ENCODE)) begin
      fail($sformatf("command fields of CID %0d differ", cid));
    end
    if (fetch_done[cid]) fail($sformatf("CID %0d reached a unit", cid));
    if (!encode && next_stage[cid] != stage) begin
      fail($sformatf("CID %0d got stage %0d, expected %0d", cid, stage, next_stage[cid]));
    end
    next_stage[cid] = -1;
  endtask

  // The next stage a job may run after a unit result
  function automatic void stage_result(int cid, int stage, dgn_status_e status);
    if (status == ST_UNCORRECTABLE && stage < int'(desc_by_cid[cid].last)) begin
      next_stage[cid] = stage + 1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_cmd_ready  <= 1'b0;
      enc_cmd_ready <= 1'b0;
      fp_rsp_valid  <= 1'b0;
      enc_rsp_valid <= 1'b0;
      fp_rsp        <= '0;
      enc_rsp       <= '0;
      fp_jobs.delete();
      enc_jobs.delete();
      fp_accepted = 0;
      enc_accepted = 0;
      unit_responses = 0;
      next_image_due = 1'b0;
      for (int t = 0; t < TAGS; t++) tag_in_unit[t] = 1'b0;
    end else begin
      // abort broadcast
      if (abort_tag_valid) begin
        foreach (fp_jobs[j]) begin
          if (fp_jobs[j].tag == abort_tag) begin
            if (fp_jobs[j].images_left != 0 && !fp_jobs[j].aborted) est_announced_midway++;
            fp_jobs[j].aborted = 1'b1;
          end
        end
        foreach (enc_jobs[j]) if (enc_jobs[j].tag == abort_tag) enc_jobs[j].aborted = 1'b1;
      end

      // The images of an estimate follow each other in consecutive offers
      if (next_image_due) begin
        if (!fp_cmd_valid || !fp_cmd.estimate || fp_cmd.tag != next_image.tag ||
            fp_cmd.img_idx != next_image.img_idx + 1'b1) begin
          fail($sformatf("estimate tag %0d: image %0d not followed at once by the next",
                         next_image.tag, next_image.img_idx));
        end
        next_image_due = 1'b0;
      end

      // commands
      if (fp_cmd_valid && fp_cmd_ready && fp_cmd.estimate) begin
        unit_job_t job;
        check_est_image(job.cid);
        if (fp_cmd.img_idx == '0) begin
          job.tag = fp_cmd.tag;
          job.wait_cycles = $urandom_range(unit_delay_max);
          job.aborted = 1'b0;
          job.images_left = int'(desc_by_cid.exists(job.cid) ? desc_by_cid[job.cid].nimg : 1) - 1;
          tag_in_unit[fp_cmd.tag] = 1'b1;
          fp_jobs.push_back(job);
          fp_accepted++;
        end else if (fp_jobs.size() != 0 && fp_jobs[$].tag == fp_cmd.tag) begin
          fp_jobs[$].images_left--;
        end
        if (!fp_cmd.img_last) begin
          next_image_due = 1'b1;
          next_image = fp_cmd;
        end
      end else if (fp_cmd_valid && fp_cmd_ready) begin
        unit_job_t job;
        if (fp_jobs.size() != 0 && fp_jobs[$].images_left != 0) begin
          fail("fast-path command between the images of an estimate");
        end
        job.images_left = 0;
        job.tag = fp_cmd.tag;
        check_cmd(fp_cmd.tag, fp_cmd.img0, fp_cmd.dst, fp_cmd.slot, fp_cmd.geom, fp_cmd.code, 1'b0,
                  0, job.cid);
        if (desc_by_cid.exists(job.cid)) begin
          if (fp_cmd.crc != desc_by_cid[job.cid].crc || fp_cmd.cap != cfg.bf_cap ||
              fp_cmd.thresholds != cfg.sched[desc_by_cid[job.cid].sched]) begin
            fail($sformatf("fast-path parameters of CID %0d differ", job.cid));
          end
        end
        job.wait_cycles = $urandom_range(unit_delay_max);
        job.aborted = 1'b0;
        tag_in_unit[fp_cmd.tag] = 1'b1;
        fp_jobs.push_back(job);
        fp_accepted++;
      end
      if (enc_cmd_valid && enc_cmd_ready) begin
        unit_job_t job;
        enc_accepted++;
        job.images_left = 0;
        job.tag = enc_cmd.tag;
        check_cmd(enc_cmd.tag, enc_cmd.src, enc_cmd.dst, enc_cmd.slot, enc_cmd.geom, enc_cmd.code,
                  1'b1, 0, job.cid);
        job.wait_cycles = $urandom_range(unit_delay_max);
        job.aborted = 1'b0;
        tag_in_unit[enc_cmd.tag] = 1'b1;
        enc_jobs.push_back(job);
      end
      fp_cmd_ready  <= !fp_hold && (int'($urandom_range(99)) < unit_ready_pct) &&
          !(fp_image_stop != 0 && fp_jobs.size() != 0 && fp_jobs[$].images_left != 0 &&
            est_images[fp_jobs[$].cid] >= fp_image_stop);
      enc_cmd_ready <= !enc_hold && (int'($urandom_range(99)) < unit_ready_pct);

      // responses in command order
      if (fp_rsp_valid && fp_rsp_ready) begin
        fp_rsp_valid <= 1'b0;
        tag_in_unit[fp_rsp.tag] = 1'b0;
        unit_responses++;
      end else if (!fp_rsp_valid && fp_jobs.size() != 0 && !fp_rsp_hold &&
                   fp_jobs[0].images_left == 0) begin
        if (fp_jobs[0].wait_cycles > 0 && !fp_jobs[0].aborted) begin
          fp_jobs[0].wait_cycles--;
        end else begin
          unit_job_t job;
          job = fp_jobs.pop_front();
          fp_rsp_valid <= 1'b1;
          if (is_est[job.cid]) fp_rsp <= est_rsp(job.tag, job.cid);
          else fp_rsp <= unit_rsp(job.tag, job.cid, 1'b0, 0);
          if (job.aborted && !ignore_abort) fp_rsp.status <= ST_ABORTED;
          else stage_result(job.cid, 0, dgn_status_e'(outcome[job.cid][0]));
        end
      end
      if (enc_rsp_valid && enc_rsp_ready) begin
        enc_rsp_valid <= 1'b0;
        tag_in_unit[enc_rsp.tag] = 1'b0;
        unit_responses++;
      end else if (!enc_rsp_valid && enc_jobs.size() != 0 && !enc_rsp_hold) begin
        if (enc_jobs[0].wait_cycles > 0 && !enc_jobs[0].aborted) begin
          enc_jobs[0].wait_cycles--;
        end else begin
          unit_job_t job;
          job = enc_jobs.pop_front();
          enc_rsp_valid <= 1'b1;
          enc_rsp <= unit_rsp(job.tag, job.cid, 1'b1, 0);
          if (job.aborted) enc_rsp.status <= ST_ABORTED;
        end
      end
    end
  end

  // MIN-SUM ENGINE MODEL
  // One stage at a time: the command is taken only while no stage runs.
  unit_job_t ms_job;
  bit        ms_job_pp;  // its command asked for the post-processor
  bit        ms_job_valid;
  int        ms_job_stage;
  int        ms_accepted[STAGES+1];  // STAGE_XOR last
  int        ms_rsp_abort_cycles;  // abort requested in the cycle a stage answers

  // The exact command of an XOR job: the fields it uses, zero in the others
  task automatic check_xor_cmd(output int cid);
    dgn_sqe_t d;
    dgn_ms_cmd_t want;
    string key;
    key = xor_key(ms_cmd.img0, ms_cmd.dst);
    cid = -1;
    if (!xor_cid_by_addr.exists(key)) begin
      fail($sformatf("XOR command for no XOR job (IMG0 %h, DST %h)", ms_cmd.img0, ms_cmd.dst));
      return;
    end
    cid = xor_cid_by_addr[key];
    d = desc_by_cid[cid];
    want = '0;
    want.tag = ms_cmd.tag;
    want.geom = '{size: d.size, mq: d.mq, pq: '0};
    want.stage = STAGE_XOR;
    want.nsrc = d.nsrc;
    want.check = d.check;
    want.img0 = d.img0[AXI_ADDR_W-1:0];
    want.imglist = {d.imglist[AXI_ADDR_W-1:5], 5'b0};  // the line of the list
    want.dst = d.dst[AXI_ADDR_W-1:0];
    want.crc = d.crc;
    if (ms_cmd != want) begin
      fail($sformatf("XOR command of CID %0d: %p, expected %p", cid, ms_cmd, want));
    end
    if (tag_in_unit[ms_cmd.tag]) fail($sformatf("tag %0d handed out twice", ms_cmd.tag));
    if (fetch_done[cid]) fail($sformatf("CID %0d reached a unit", cid));
    if (next_stage[cid] != STAGE_XOR) fail($sformatf("XOR CID %0d handed over twice", cid));
    next_stage[cid] = -1;
  endtask

  task automatic check_ms_cmd(output int cid);
    dgn_sqe_t d;
    if (ms_cmd.stage == STAGE_XOR) begin
      check_xor_cmd(cid);
      return;
    end
    check_cmd(ms_cmd.tag, ms_cmd.img0, ms_cmd.dst, ms_cmd.slot, ms_cmd.geom, ms_cmd.code, 1'b0,
              int'(ms_cmd.stage), cid);
    if (!desc_by_cid.exists(cid)) return;
    d = desc_by_cid[cid];
    if (!(ms_cmd.stage inside {STAGE_HARD, STAGE_SOFT})) fail("min-sum command of stage 0");
    if (ms_cmd.crc != d.crc || ms_cmd.llr != d.llr || ms_cmd.nimg != d.nimg ||
        ms_cmd.cap != want_ms_cap[cid] || ms_cmd.offset != want_ms_offset[cid] ||
        (d.nimg > 3'd1 && ms_cmd.imglist != d.imglist[AXI_ADDR_W-1:0])) begin
      fail($sformatf("min-sum parameters of CID %0d differ", cid));
    end
    if (ms_cmd.pp != stage_pp(cid, int'(ms_cmd.stage))) begin
      fail($sformatf("CID %0d stage %0d (LAST %0d, PP %0d): command PP %0d", cid, ms_cmd.stage,
                     d.last, d.pp, ms_cmd.pp));
    end
    if (ms_cmd.pp_wmax != cfg.pp_wmax || ms_cmd.pp_cap != cfg.pp_cap) begin
      fail($sformatf("CID %0d: PP_CTRL %0d/%0d in the command, %0d/%0d in the register", cid,
                     ms_cmd.pp_wmax, ms_cmd.pp_cap, cfg.pp_wmax, cfg.pp_cap));
    end
    if (ms_cmd.pp && ms_cmd.stage == STAGE_HARD) pp_cmds_hard++;
    if (ms_cmd.pp && ms_cmd.stage == STAGE_SOFT) pp_cmds_soft++;
    if (d.pp && d.opcode == OP_DECODE && int'(ms_cmd.stage) < int'(d.last)) pp_cmds_below_last++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_cmd_ready <= 1'b0;
      ms_rsp_valid <= 1'b0;
      ms_rsp       <= '0;
      ms_xor_commit <= 1'b0;
      xor_held = 1'b0;
      ms_job_valid = 1'b0;
      ms_job_stage = 0;
      ms_rsp_abort_cycles = 0;
      for (int s = 0; s <= STAGES; s++) ms_accepted[s] = 0;
    end else begin
      if (abort_tag_valid && ms_job_valid && ms_job.tag == abort_tag) ms_job.aborted = 1'b1;
      if (abort_valid && ms_rsp_valid && ms_rsp_ready) ms_rsp_abort_cycles++;
      if (abort_valid && ms_xor_commit) xor_abort_at_commit++;
      ms_xor_commit <= 1'b0;

      if (ms_cmd_valid && ms_cmd_ready) begin
        if (ms_job_valid) fail("second min-sum stage handed over before the first answered");
        xor_held = 1'b0;
        ms_job.tag = ms_cmd.tag;
        ms_job_pp = ms_cmd.pp;
        check_ms_cmd(ms_job.cid);
        ms_job.wait_cycles = $urandom_range(unit_delay_max);
        if (ms_cmd.stage == STAGE_XOR) ms_job.wait_cycles += XOR_READ_MIN;
        ms_job.aborted = 1'b0;
        ms_job_stage = int'(ms_cmd.stage);
        ms_job_valid = 1'b1;
        tag_in_unit[ms_cmd.tag] = 1'b1;
        ms_accepted[ms_job_stage]++;
        ms_order.push_back(ms_job.cid);
      end

      if (ms_rsp_valid && ms_rsp_ready) begin
        ms_rsp_valid <= 1'b0;
        tag_in_unit[ms_rsp.tag] = 1'b0;
        ms_job_valid = 1'b0;
        unit_responses++;
      end else if (!ms_rsp_valid && ms_job_valid && !ms_rsp_hold && ms_job_stage == STAGE_XOR) begin
        // XOR job: reads, then the output pass with its commit pulse, then the answer. An
        // abort announced before the pulse ends it as ABORTED, one after it is ignored.
        if (!xor_committed[ms_job.cid]) begin
          if (ms_job.aborted && !ignore_abort) begin
            ms_rsp_valid <= 1'b1;
            ms_rsp <= '{tag: ms_job.tag, status: ST_ABORTED, default: '0};
          end else if (ms_job.wait_cycles > 0) begin
            ms_job.wait_cycles--;
          end else if (!xor_writes(ms_job.cid)) begin
            ms_rsp_valid <= 1'b1;
            ms_rsp <= xor_rsp(ms_job.tag, ms_job.cid);
          end else if (!xor_commit_hold) begin
            ms_xor_commit <= 1'b1;
            xor_committed[ms_job.cid] = 1'b1;
            xor_commits++;
            xor_held = 1'b0;
            ms_job.wait_cycles = $urandom_range(unit_delay_max);
          end else begin
            xor_held = 1'b1;
          end
        end else if (!xor_rsp_hold) begin
          if (ms_job.wait_cycles > 0) begin
            ms_job.wait_cycles--;
          end else begin
            ms_rsp_valid <= 1'b1;
            ms_rsp <= xor_rsp(ms_job.tag, ms_job.cid);
          end
        end
      end else if (!ms_rsp_valid && ms_job_valid && !ms_rsp_hold && ms_job_stage != ms_hold_stage) begin
        if (ms_job.wait_cycles > 0 && !ms_job.aborted) begin
          ms_job.wait_cycles--;
        end else begin
          dgn_job_rsp_t answer;
          answer = unit_rsp(ms_job.tag, ms_job.cid, 1'b0, ms_job_stage);
          if (!ms_job_pp) begin
            answer.pp        = 1'b0;
            answer.pp_weight = '0;
          end
          ms_rsp_valid <= 1'b1;
          ms_rsp <= answer;
          if (ms_job.aborted && !ignore_abort) begin
            ms_rsp <= '{tag: ms_job.tag, status: ST_ABORTED, default: '0};
          end else begin
            stage_result(ms_job.cid, ms_job_stage, dgn_status_e'(outcome[ms_job.cid][ms_job_stage]));
          end
        end
      end
      ms_cmd_ready <= !ms_hold && !ms_job_valid && (int'($urandom_range(99)) < unit_ready_pct);
    end
  end

  // Cycles in which all three units take a command or offer a result
  int all_cmds;
  int all_rsps;
  always @(posedge clk) begin
    if (rst_n && fp_cmd_valid && fp_cmd_ready && enc_cmd_valid && enc_cmd_ready && ms_cmd_valid &&
        ms_cmd_ready) begin
      all_cmds++;
    end
    if (rst_n && fp_rsp_valid && enc_rsp_valid && ms_rsp_valid) all_rsps++;
  end

  // ENCODE DISPATCH TIMING
  // With only encode jobs in flight, a queued job is popped in the cycle after both its entry
  // and the acceptance of the previous command, the store is read for one cycle and the
  // command register is loaded in the next. Each command must therefore be presented exactly
  // three cycles after the later of the two. A job entering behind it must not delay it.
  localparam int EncDispatchCycles = 3;
  bit enc_timing_on;
  int enc_timing_checks;
  int enc_timing_waits;  // commands that waited for the previous one
  int enc_entry_cycle[TAGS];
  int enc_fire_cycle;
  int tb_cycle;
  bit enc_presented;

  always @(posedge clk) begin
    tb_cycle++;
    if (!rst_n || !enc_timing_on) begin
      enc_fire_cycle = -EncDispatchCycles;
      enc_presented  = 1'b0;
    end else begin
      if (u_dut.u_dispatch.push_valid_i && u_dut.u_dispatch.push_encode_i) begin
        enc_entry_cycle[u_dut.u_dispatch.push_cmd_i.tag] = tb_cycle;
      end
      if (enc_cmd_valid && !enc_presented) begin
        int entry;
        int due;
        entry = enc_entry_cycle[enc_cmd.tag];
        due = ((entry > enc_fire_cycle) ? entry : enc_fire_cycle) + EncDispatchCycles;
        if (enc_fire_cycle > entry) enc_timing_waits++;
        if (tb_cycle != due) begin
          fail($sformatf(
               "encode dispatch: tag %0d at cycle %0d, due at %0d (entry %0d, previous taken %0d)",
               enc_cmd.tag, tb_cycle, due, entry, enc_fire_cycle));
        end
        enc_timing_checks++;
        enc_presented = 1'b1;
      end
      if (enc_cmd_valid && enc_cmd_ready) begin
        enc_fire_cycle = tb_cycle;
        enc_presented  = 1'b0;
      end
    end
  end

  // Min-sum entries held back by a response that may escalate
  int entry_push_waits;
  always @(posedge clk) begin
    if (rst_n && u_dut.entry_valid && u_dut.entry_ms && !u_dut.entry_now &&
        !u_dut.ms_push_ready) begin
      entry_push_waits++;
    end
  end

  // EVENTS AND RESUME
  always @(posedge clk) begin
    if (rst_n) begin
      if (events.cpl) cpl_events++;
      if (events.data_err) data_err_events++;
      if (events.abort_done) abort_events++;
      if (events.halt) begin
        halt_events++;
        if (!status.halted) fail("halt event without HALTED");
        last_halt_cid = status.halt_cid;
      end
    end
  end

  initial begin : resumer
    resume = 1'b0;
    forever begin
      @(posedge clk);
      if (status.halted && (auto_resume || resume_request)) begin
        resume_request = 1'b0;
        repeat ($urandom_range(50, 10)) @(posedge clk);
        resume <= 1'b1;
        @(posedge clk);
        resume <= 1'b0;
      end
    end
  end

  // SEQUENCE HELPERS
  task automatic wait_done(string name);
    int cycles;
    cycles = 0;
    while ((consumed != submitted || !status.idle) && cycles < TIMEOUT) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= TIMEOUT) begin
      fail($sformatf("%s: timed out, %0d of %0d completions", name, consumed, submitted));
    end
    repeat (4) @(posedge clk);
    if (cpl_events != consumed) begin
      fail($sformatf("%s: %0d CPL events for %0d completions", name, cpl_events, consumed));
    end
    if (data_err_events != data_err_expected) begin
      fail($sformatf(
           "%s: %0d DATA_ERR events, expected %0d", name, data_err_events, data_err_expected));
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (use_count[s] != 0) fail($sformatf("%s: slot %0d use count %0d", name, s, use_count[s]));
    end
    if (status.busy_tags != '0) fail($sformatf("%s: tags still busy", name));
    if (int'(status.cq_tail) != cq_pos) fail($sformatf("%s: CQ tail differs", name));
    $display("%s: %0d completions checked", name, consumed);
  endtask

  task automatic do_abort(int cid);
    while (status.abort_pending) @(posedge clk);
    @(posedge clk);
    abort_valid <= 1'b1;
    abort_cid   <= 16'(cid);
    @(posedge clk);
    abort_valid <= 1'b0;
  endtask

  task automatic wait_cycles_until(int limit, ref bit flag);
    for (int n = 0; n < limit && !flag; n++) @(posedge clk);
  endtask

  task automatic expect_abort(string name, bit pending, bit found, bit not_found, bit late);
    @(posedge clk);
    if (status.abort_pending != pending || status.abort_found != found ||
        status.abort_not_found != not_found || status.abort_late != late) begin
      fail($sformatf(
           "%s: abort status P%0d F%0d N%0d L%0d",
           name,
           status.abort_pending,
           status.abort_found,
           status.abort_not_found,
           status.abort_late
           ));
    end
  endtask

  task automatic wait_status(int limit);
    for (int n = 0; n < limit && status.abort_pending; n++) @(posedge clk);
  endtask

  // Stop, wait for idle and start again with new ring sizes
  task automatic restart_rings(int sq_size, int cq_size);
    @(posedge clk);
    cfg.en <= 1'b0;
    for (int n = 0; n < 100 && !status.idle; n++) @(posedge clk);
    if (!status.idle) fail("not idle before restart");
    cfg.sq_size <= 12'(sq_size);
    cfg.cq_size <= 12'(cq_size);
    cfg.sq_tail <= '0;
    cfg.en      <= 1'b1;
    cfg.en_rise <= 1'b1;
    sw_tail  = 0;
    cq_pos   = 0;
    cq_phase = 1'b1;
    mem.delete();
    @(posedge clk);
    cfg.en_rise <= 1'b0;
    @(posedge clk);
    if (status.sq_head != '0 || status.cq_tail != '0 || !status.cq_phase) begin
      fail("ring pointers not restarted");
    end
  endtask

  // HALT AND REPLAY HELPERS
  task automatic wait_halt(string name, int count);
    for (int n = 0; n < 5000 && halt_events < count; n++) @(posedge clk);
    if (halt_events != count)
      fail($sformatf("%s: %0d halt events, expected %0d", name, halt_events, count));
  endtask

  // Every completion write issued before the halt has landed and been answered
  task automatic drain_cpl_writes(string name);
    int quiet;
    quiet = 0;
    for (int n = 0; n < 5000 && quiet < 8; n++) begin
      @(posedge clk);
      if (req_queue.size() == 0 && beat_queue.size() == 0 && b_queue.size() == 0 &&
          !wr_rsp_valid && !wr_req_valid && !wr_beat_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (quiet < 8) fail($sformatf("%s: completion writes did not drain", name));
  endtask

  task automatic check_halted(string name, int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(posedge clk);
      if (!status.halted) fail($sformatf("%s: halt ended without a resume", name));
      if (status.idle) fail($sformatf("%s: idle while a completion waits", name));
      if (wr_req_valid) fail($sformatf("%s: completion written while halted", name));
    end
    if (int'(status.halt_cid) != halt_cid_expected) begin
      fail($sformatf("%s: halt CID %0d, expected %0d", name, status.halt_cid, halt_cid_expected));
    end
  endtask

  function automatic bit same_entry(cpl_write_t a, cpl_write_t b);
    return a.index == b.index && a.cid == b.cid && a.phase == b.phase;
  endfunction

  // The retry goes to the failed slot, then the landed entries are written again as they were
  task automatic check_replay(string name, int start, bit retry_fails);
    cpl_write_t retry;
    if (cpl_log.size() <= start) begin
      fail($sformatf("%s: no retry after the resume", name));
      return;
    end
    retry = cpl_log[start];
    if (!same_entry(retry, failed_write) || retry.failed != retry_fails) begin
      fail($sformatf(
           "%s: retry wrote CID %0d phase %0d to slot %0d, expected CID %0d phase %0d slot %0d",
           name,
           retry.cid,
           retry.phase,
           retry.index,
           failed_write.cid,
           failed_write.phase,
           failed_write.index
           ));
    end
    for (int j = start + 1; j < cpl_log.size() && j - start - 1 < landed_writes.size(); j++) begin
      if (!same_entry(cpl_log[j], landed_writes[j-start-1]) || cpl_log[j].failed) begin
        fail($sformatf("%s: replay of slot %0d differs", name, landed_writes[j-start-1].index));
      end
    end
  endtask

  // MIN-SUM HELPERS
  task automatic wait_ms_stage(int cid, int stage);
    for (int n = 0; n < 5000 && !(ms_job_valid && ms_job.cid == cid && ms_job_stage == stage); n++)
      @(posedge clk);
    if (!(ms_job_valid && ms_job.cid == cid && ms_job_stage == stage)) begin
      fail($sformatf("CID %0d never ran stage %0d", cid, stage));
    end
  endtask

  task automatic wait_fetched(int count);
    for (int n = 0; n < 5000 && !(int'(status.busy_tags) == count && int'(status.sq_head) == sw_tail);
         n++)
      @(posedge clk);
    if (int'(status.busy_tags) != count) fail($sformatf("%0d jobs not fetched", count));
  endtask

  // Abort in the cycle a held stage result is taken, one cycle before (-1) or after it
  task automatic abort_at_answer(int cid, int offset);
    while (status.abort_pending) @(posedge clk);
    @(posedge clk);
    ms_hold_stage <= -1;
    if (offset < 0) begin
      abort_valid <= 1'b1;
      abort_cid   <= 16'(cid);
    end
    @(posedge clk);
    if (offset < 0) begin
      abort_valid <= 1'b0;
    end else begin
      repeat (offset) @(posedge clk);
      abort_valid <= 1'b1;
      abort_cid   <= 16'(cid);
      @(posedge clk);
      abort_valid <= 1'b0;
    end
  endtask

  task automatic defaults();
    ring_ready_pct    = 60;
    beat_gap_max      = 3;
    ring_hold         = 1'b0;
    unit_ready_pct    = 50;
    unit_delay_max    = 40;
    fp_hold           = 1'b0;
    fp_rsp_hold       = 1'b0;
    enc_hold          = 1'b0;
    enc_rsp_hold      = 1'b0;
    ms_hold           = 1'b0;
    ms_rsp_hold       = 1'b0;
    ms_hold_stage     = -1;
    ignore_abort      = 1'b0;
    fail_pct          = 40;
    wr_ready_pct      = 60;
    b_delay_max       = 20;
    cpl_hold          = 1'b0;
    consume_en        = 1'b1;
    consume_delay_max = 3;
    auto_resume       = 1'b1;
    sq_err_line       = -1;
    cpl_err_write     = -1;
    cpl_err_b_delay   = -1;
    est_pct           = 25;
    list_hold         = 1'b0;
    fp_image_stop     = 0;
    xor_pct           = 10;
    xor_commit_hold   = 1'b0;
    xor_rsp_hold      = 1'b0;
  endtask

  // TESTS
  initial begin : main
    int cid;
    int a;
    int b;
    int c;
    int seed;
    int responses;
    int start;
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom_range(1_000_000, 1));
    void'($urandom(seed));
    defaults();
    errors            = 0;
    submitted         = 0;
    consumed          = 0;
    next_cid          = 1;
    sw_tail           = 0;
    cq_pos            = 0;
    cq_phase          = 1'b1;
    cpl_events        = 0;
    data_err_events   = 0;
    data_err_expected = 0;
    halt_events       = 0;
    abort_events      = 0;
    halt_cid_expected = -1;
    last_fp_cid       = 0;
    last_enc_cid      = 0;
    last_now_cid      = 0;
    unit_responses    = 0;
    beat_stall_max    = 0;
    resume_request    = 1'b0;
    est_completed     = 0;
    est_estimated     = 0;
    est_list_errors   = 0;
    est_entry_bad     = 0;
    list_read_count   = 0;
    list_behind_fetch = 0;
    est_announced_midway = 0;
    for (int s = 0; s < SLOTS; s++) use_count[s] = 0;
    abort_valid = 1'b0;
    abort_cid   = '0;
    cfg         = '0;
    cfg.sq_base = SQ_BASE;
    cfg.sq_size = 12'd15;
    cfg.cq_base = CQ_BASE;
    cfg.cq_size = 12'd6;
    cfg.bf_cap  = 6'd20;
    cfg.ms_cap  = 6'd30;
    cfg.sched   = {BF_SCHED3_RESET, BF_SCHED2_RESET, BF_SCHED1_RESET, BF_SCHED0_RESET};
    cfg.pp_wmax = PP_WEIGHT_W'($urandom_range(PP_LIST));
    cfg.pp_cap  = ITER_W'($urandom_range(63, 1));
    rst_n       = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!status.idle) fail("not idle after reset");
    cfg.en      <= 1'b1;
    cfg.en_rise <= 1'b1;
    @(posedge clk);
    cfg.en_rise <= 1'b0;

    // Mixed traffic with every descriptor fault
    submit_mix(120, 40);
    wait_done("mixed");

    if (ms_accepted[STAGE_HARD] == 0 || ms_accepted[STAGE_SOFT] == 0) begin
      fail("mixed: min-sum stages not exercised");
    end

    // PP_CTRL changes only while the engine is idle
    cfg.pp_wmax <= PP_WEIGHT_W'($urandom_range(PP_LIST));
    cfg.pp_cap  <= ITER_W'($urandom_range(63, 1));

    // Estimates of every kind beside decodes and encodes
    est_pct = 70;
    submit_mix(80, 40);
    wait_done("estimates");
    for (int n = 0; n < 30; n++) begin
      submit_est(kind_e'($urandom_range(K_EST, K_EST_BAD_SLOT)), 1, cid);
      if ($urandom_range(2) == 0) ring_doorbell();
    end
    ring_doorbell();
    wait_done("estimates of every kind");
    defaults();

    // The encoder and min-sum take their jobs while a list read waits for its beat
    begin
      int enc_before;
      int ms_before;
      enc_hold  = 1'b1;
      ms_hold   = 1'b1;
      list_hold = 1'b1;
      for (int n = 0; n < 3; n++) begin
        submit(K_ENC, cid);
        submit_stages(1, 1, ST_OK, ST_OK, ST_OK, cid);
      end
      submit_est(K_EST, 2, a);
      ring_doorbell();
      wait_fetched(7);
      for (int n = 0; n < 2000 && list_reads[a] == 0; n++) @(posedge clk);
      if (list_reads[a] != 1) fail("list beside other units: no list read");
      enc_before = enc_accepted;
      ms_before  = ms_accepted[STAGE_HARD];
      enc_hold   = 1'b0;
      ms_hold    = 1'b0;
      for (int n = 0; n < 3000 && (enc_accepted - enc_before < 3 ||
                                   ms_accepted[STAGE_HARD] - ms_before < 3); n++) begin
        @(posedge clk);
      end
      if (enc_accepted - enc_before != 3 || ms_accepted[STAGE_HARD] - ms_before != 3) begin
        fail($sformatf("list beside other units: %0d encodes and %0d min-sum stages dispatched",
                       enc_accepted - enc_before, ms_accepted[STAGE_HARD] - ms_before));
      end
      if (est_images[a] != 0) fail("list beside other units: image before the list returned");
      list_hold = 1'b0;
      wait_done("list beside other units");
    end

    // Abort of an estimate queued behind a decode: it ends at the head with no list read
    fp_hold = 1'b1;
    submit_stages(0, 0, ST_OK, ST_OK, ST_OK, b);
    submit_est(K_EST, 2, a);
    ring_doorbell();
    wait_fetched(2);
    expect_status[a] = ST_ABORTED;
    do_abort(a);
    expect_abort("abort of a queued estimate", 1'b0, 1'b1, 1'b0, 1'b0);
    fp_hold = 1'b0;
    wait_done("abort of a queued estimate");
    if (list_reads[a] != 0 || est_images[a] != 0) fail("aborted queued estimate read its list");

    // Abort while the list read is out, for a list that is good, fails or has a bad entry
    for (int k = 0; k < 3; k++) begin
      list_hold = 1'b1;
      submit_est((k == 0) ? K_EST : ((k == 1) ? K_EST_LIST_ERR : K_EST_ENTRY_BAD), 2, a);
      ring_doorbell();
      for (int n = 0; n < 2000 && list_reads[a] == 0; n++) @(posedge clk);
      repeat ($urandom_range(5)) @(posedge clk);
      expect_status[a] = ST_ABORTED;
      do_abort(a);
      expect_abort("abort during the list read", 1'b0, 1'b1, 1'b0, 1'b0);
      repeat (20) @(posedge clk);
      if (seen[a] != 0) fail("abort during the list read: completed before the read returned");
      list_hold = 1'b0;
      wait_done("abort during the list read");
      if (est_images[a] != 0) fail("abort during the list read: images handed over");
    end

    // Abort swept across the commit of a failed list read, which completes at the dispatch
    // in a cycle with no unit response. Before the commit it is FOUND and the job ABORTED.
    // After it the job completes as READ_ERROR, and the abort is LATE, or NOT_FOUND once
    // the tag is free.
    ring_ready_pct = 100;
    beat_gap_max   = 0;
    begin
      int found_count;
      int late_count;
      found_count = 0;
      late_count  = 0;
      for (int offset = 0; offset <= 10; offset++) begin
        list_hold = 1'b1;
        submit_est(K_EST_LIST_ERR, 2, a);
        expect_alt[a] = ST_ABORTED;
        ring_doorbell();
        for (int n = 0; n < 2000 && list_reads[a] == 0; n++) @(posedge clk);
        repeat (4) @(posedge clk);
        while (status.abort_pending) @(posedge clk);
        list_hold <= 1'b0;
        repeat (offset) @(posedge clk);
        abort_valid <= 1'b1;
        abort_cid   <= 16'(a);
        @(posedge clk);
        abort_valid <= 1'b0;
        wait_done("abort at a list read error");
        wait_status(200);
        if ((seen_status[a] == ST_ABORTED) != status.abort_found ||
            (seen_status[a] != ST_ABORTED) != (status.abort_late || status.abort_not_found)) begin
          fail($sformatf("abort at a list read error, offset %0d: status %0d, FOUND %0d LATE %0d NOT_FOUND %0d",
                         offset, seen_status[a], status.abort_found, status.abort_late,
                         status.abort_not_found));
        end
        if (seen_status[a] == ST_ABORTED) found_count++;
        else late_count++;
      end
      if (found_count == 0 || late_count == 0) begin
        fail($sformatf("abort at a list read error: %0d FOUND and %0d after the commit over the sweep",
                       found_count, late_count));
      end
    end
    defaults();

    // Abort between the images, answered as aborted or not by the fast path
    for (int ignore = 0; ignore < 2; ignore++) begin
      int nimg;
      int announced;
      ignore_abort  = ignore[0];
      fp_image_stop = $urandom_range(2, 1);
      submit_est(K_EST, 3, a);
      nimg = int'(desc_by_cid[a].nimg);
      outcome[a][0] = ST_ESTIMATED;
      ring_doorbell();
      for (int n = 0; n < 3000 && est_images[a] < fp_image_stop; n++) @(posedge clk);
      if (est_images[a] != fp_image_stop) fail("abort between images: images not held");
      repeat (10) @(posedge clk);
      announced = est_announced_midway;
      expect_status[a] = ST_ABORTED;
      do_abort(a);
      expect_abort("abort between images", 1'b0, 1'b1, 1'b0, 1'b0);
      repeat (5) @(posedge clk);
      if (est_announced_midway == announced) fail("abort between images: not announced");
      fp_image_stop = 0;
      wait_done("abort between images");
      if (est_images[a] != nimg) fail("abort between images: not every image handed over");
    end
    ignore_abort = 1'b0;

    // Abort once every image is handed over, with the response held
    for (int ignore = 0; ignore < 2; ignore++) begin
      ignore_abort = ignore[0];
      fp_rsp_hold  = 1'b1;
      submit_est(kind_e'($urandom_range(K_EST, K_EST_ONE)), 1, a);
      outcome[a][0] = ST_ESTIMATED;
      ring_doorbell();
      for (int n = 0; n < 3000 && est_images[a] != int'(desc_by_cid[a].nimg); n++) @(posedge clk);
      repeat (10) @(posedge clk);
      expect_status[a] = ST_ABORTED;
      do_abort(a);
      expect_abort("abort after the images", 1'b0, 1'b1, 1'b0, 1'b0);
      fp_rsp_hold = 1'b0;
      wait_done("abort after the images");
    end
    ignore_abort = 1'b0;

    // Abort of an estimate not yet fetched, and a late one after its response
    ring_hold = 1'b1;
    submit_est(K_EST, 2, a);
    ring_doorbell();
    repeat (10) @(posedge clk);
    expect_status[a] = ST_ABORTED;
    do_abort(a);
    expect_abort("abort of an unfetched estimate", 1'b1, 1'b0, 1'b0, 1'b0);
    ring_hold = 1'b0;
    wait_status(2000);
    expect_abort("abort of an unfetched estimate", 1'b0, 1'b1, 1'b0, 1'b0);
    wait_done("abort of an unfetched estimate");
    if (list_reads[a] != 0 || est_images[a] != 0) fail("aborted unfetched estimate read data");
    cpl_hold = 1'b1;
    submit_est(K_EST, 2, a);
    outcome[a][0] = ST_ESTIMATED;
    expect_status[a] = ST_ESTIMATED;
    ring_doorbell();
    for (int n = 0; n < 3000 && !(fp_rsp_valid && fp_rsp_ready && fp_rsp.status == ST_ESTIMATED);
         n++)
      @(posedge clk);
    repeat (3) @(posedge clk);
    do_abort(a);
    expect_abort("late abort of an estimate", 1'b0, 1'b0, 1'b0, 1'b1);
    cpl_hold = 1'b0;
    wait_done("late abort of an estimate");
    defaults();

    // Min-sum first stages, escalation through the stages and LAST limiting it
    begin
      int cases[17][5];
      int want_ms;
      int ms_before;
      cases = '{
          '{1, 1, ST_OK, ST_OK, ST_OK},
          '{1, 1, ST_OK, ST_UNCORRECTABLE, ST_OK},
          '{1, 2, ST_OK, ST_UNCORRECTABLE, ST_OK},
          '{1, 2, ST_OK, ST_UNCORRECTABLE, ST_UNCORRECTABLE},
          '{1, 2, ST_OK, ST_CRC_MISMATCH, ST_OK},
          '{2, 2, ST_OK, ST_OK, ST_OK},
          '{2, 2, ST_OK, ST_OK, ST_BAD_DESC},
          '{0, 0, ST_UNCORRECTABLE, ST_OK, ST_OK},
          '{0, 1, ST_UNCORRECTABLE, ST_UNCORRECTABLE, ST_OK},
          '{0, 1, ST_UNCORRECTABLE, ST_OK, ST_OK},
          '{0, 2, ST_OK, ST_OK, ST_OK},
          '{0, 2, ST_UNCORRECTABLE, ST_OK, ST_OK},
          '{0, 2, ST_UNCORRECTABLE, ST_UNCORRECTABLE, ST_OK},
          '{0, 2, ST_UNCORRECTABLE, ST_UNCORRECTABLE, ST_UNCORRECTABLE},
          '{0, 2, ST_UNCORRECTABLE, ST_READ_ERROR, ST_OK},
          '{0, 2, ST_UNCORRECTABLE, ST_UNCORRECTABLE, ST_WRITE_ERROR},
          '{0, 2, ST_CRC_MISMATCH, ST_OK, ST_OK}
      };
      want_ms = 0;
      ms_before = ms_accepted[STAGE_HARD] + ms_accepted[STAGE_SOFT];
      for (int round = 0; round < 3; round++) begin
        for (int k = 0; k < 17; k++) begin
          submit_stages(cases[k][0], cases[k][1], cases[k][2], cases[k][3], cases[k][4], cid);
          for (int st = (cases[k][0] > 1) ? cases[k][0] : 1; st <= expect_stage[cid]; st++) begin
            want_ms++;
          end
          if ($urandom_range(2) == 0) ring_doorbell();
        end
        ring_doorbell();
        wait_done("stages");
      end
      if (ms_accepted[STAGE_HARD] + ms_accepted[STAGE_SOFT] - ms_before != want_ms) begin
        fail($sformatf("stages: %0d min-sum commands, expected %0d",
                       ms_accepted[STAGE_HARD] + ms_accepted[STAGE_SOFT] - ms_before, want_ms));
      end
    end

    // Min-sum cap and offset are those of the fetch, not of later register writes
    cfg.ms_cap    <= 6'd13;
    cfg.ms_offset <= 4'd5;
    repeat (2) @(posedge clk);
    ms_hold = 1'b1;
    for (int n = 0; n < 3; n++) submit_stages(1, 2, ST_OK, ST_UNCORRECTABLE, ST_OK, cid);
    for (int n = 0; n < 3; n++) submit_stages(0, 1, ST_UNCORRECTABLE, ST_OK, ST_OK, cid);
    ring_doorbell();
    wait_fetched(6);
    for (int n = 0; n < 2000 && unit_responses - responses < 3; n++) @(posedge clk);
    cfg.ms_cap    <= 6'd41;
    cfg.ms_offset <= 4'd11;
    repeat (20) @(posedge clk);
    ms_hold = 1'b0;
    wait_done("ms capture");
    submit_stages(2, 2, ST_OK, ST_OK, ST_OK, cid);
    ring_doorbell();
    wait_done("ms capture after write");
    cfg.ms_cap    <= MS_ITER_CAP_RESET;
    cfg.ms_offset <= MS_OFFSET_RESET;
    @(posedge clk);

    // Abort while each stage runs. The units may still return their own result, and the
    // job must complete as ABORTED at that stage without going on.
    for (int st = 0; st < STAGES; st++) begin
      int ms_before;
      ignore_abort = 1'b1;
      if (st == 0) fp_rsp_hold = 1'b1;
      else ms_hold_stage = st;
      submit_stages(0, 2, ST_UNCORRECTABLE, ST_UNCORRECTABLE, ST_OK, a);
      ring_doorbell();
      if (st == 0) begin
        for (int n = 0; n < 2000 && fp_jobs.size() == 0; n++) @(posedge clk);
      end else begin
        wait_ms_stage(a, st);
      end
      ms_before = ms_accepted[STAGE_HARD] + ms_accepted[STAGE_SOFT];
      expect_status[a]    = ST_ABORTED;
      want_abort_stage[a] = st;
      do_abort(a);
      expect_abort("abort running stage", 1'b0, 1'b1, 1'b0, 1'b0);
      repeat (5) @(posedge clk);
      if (st == 0 && !fp_jobs[0].aborted) fail("abort not broadcast to the fast path");
      if (st != 0 && !ms_job.aborted) fail("abort not broadcast to the min-sum engine");
      fp_rsp_hold   = 1'b0;
      ms_hold_stage = -1;
      wait_done("abort running stage");
      if (ms_accepted[STAGE_HARD] + ms_accepted[STAGE_SOFT] != ms_before) begin
        fail($sformatf("aborted job went on from stage %0d", st));
      end
    end
    ignore_abort = 1'b0;

    // Abort while the job waits in the min-sum queue, as a min-sum first job and after
    // bit flipping has failed
    for (int first = 1; first >= 0; first--) begin
      ms_hold = 1'b1;
      responses = unit_responses;
      submit_stages(first, 2, ST_UNCORRECTABLE, ST_OK, ST_OK, a);
      ring_doorbell();
      wait_fetched(1);
      for (int n = 0; n < 2000 && first == 0 && unit_responses == responses; n++) @(posedge clk);
      repeat (10) @(posedge clk);
      expect_status[a]    = ST_ABORTED;
      want_abort_stage[a] = 1;
      do_abort(a);
      expect_abort("abort in min-sum queue", 1'b0, 1'b1, 1'b0, 1'b0);
      ms_hold = 1'b0;
      wait_done("abort in min-sum queue");
    end

    // Abort in the cycle a stage result is taken, a cycle ms_before and a cycle after, for a
    // result that ends the job and for one that escalates
    unit_delay_max = 0;
    for (int escalates = 0; escalates < 2; escalates++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        int met;
        ms_hold_stage = 1;
        submit_stages(1, escalates ? 2 : 1, ST_OK, escalates ? ST_UNCORRECTABLE : ST_OK, ST_OK, a);
        ring_doorbell();
        wait_ms_stage(a, 1);
        repeat (3) @(posedge clk);
        met = ms_rsp_abort_cycles;
        if (escalates || offset < 0) begin
          expect_status[a] = ST_ABORTED;
          want_abort_stage[a] = (escalates && offset >= 0) ? 2 : 1;
        end else begin
          expect_alt[a] = ST_ABORTED;
          want_abort_stage[a] = 1;
        end
        abort_at_answer(a, offset);
        wait_done("abort at result");
        if (offset == 0 && ms_rsp_abort_cycles == met) fail("abort missed the result cycle");
        if ((seen_status[a] == ST_ABORTED) != status.abort_found ||
            (seen_status[a] != ST_ABORTED) != status.abort_late) begin
          fail($sformatf("abort at result %0d: status %0d with FOUND %0d LATE %0d", offset,
                         seen_status[a], status.abort_found, status.abort_late));
        end
      end
    end
    defaults();

    // XOR job in the min-sum queue among decode stages: a min-sum first decode, the XOR job,
    // a soft first decode, then a decode whose bit-flipping stage fails while they wait. The
    // XOR job takes no use count. Its slot is drawn from all four, so across the XOR runs
    // some name the disabled slot 3, where a use count would also trip the slot check.
    begin
      int want_order[$];
      int held_uses;
      ms_hold = 1'b1;
      ms_order.delete();
      submit_stages(1, 1, ST_OK, ST_OK, ST_OK, a);
      submit_xor(K_XOR, ST_OK, b);
      submit_stages(2, 2, ST_OK, ST_OK, ST_OK, c);
      submit_stages(0, 1, ST_UNCORRECTABLE, ST_OK, ST_OK, cid);
      ring_doorbell();
      wait_fetched(4);
      for (int n = 0; n < 2000 && next_stage[cid] != STAGE_HARD; n++) @(posedge clk);
      repeat (5) @(posedge clk);
      if (next_stage[cid] != STAGE_HARD) fail("XOR in queue: the bit-flipping stage did not fail");
      held_uses = 0;
      for (int s = 0; s < SLOTS; s++) held_uses += use_count[s];
      if (held_uses != 3) begin
        fail($sformatf("XOR in queue: %0d use counts held, expected 3", held_uses));
      end
      ms_hold = 1'b0;
      wait_done("XOR in the min-sum queue");
      want_order = '{a, b, c, cid};
      if (ms_order != want_order) begin
        fail($sformatf("XOR in queue: min-sum order %p, expected %p", ms_order, want_order));
      end
    end

    // Every outcome of an XOR job, with the source and list ends at the top of the
    // address space, and one source with a list address that is never read
    for (int n = 0; n < 40; n++) begin
      int status;
      status = (n < 15) ? n % 5 : -1;
      status = (status == 1) ? ST_CRC_MISMATCH : (status == 2) ? ST_READ_ERROR :
          (status == 3) ? ST_WRITE_ERROR : (status == 4) ? ST_BAD_DESC : status;
      submit_xor((n % 2 == 0) ? K_XOR : K_XOR_EDGE, status, cid);
      if ($urandom_range(2) == 0) ring_doorbell();
    end
    ring_doorbell();
    wait_done("XOR outcomes");

    // Each fetch check of an XOR job, with one completion each and nothing handed over. A
    // pending abort wins over the checks.
    begin
      int xor_before;
      xor_before = ms_accepted[STAGE_XOR];
      for (int k = K_XOR_BAD_NSRC; k <= K_XOR_LIST_HIGH; k++) begin
        for (int n = 0; n < 6; n++) submit_xor(kind_e'(k), -1, cid);
      end
      ring_doorbell();
      wait_done("XOR fetch checks");
      if (ms_accepted[STAGE_XOR] != xor_before) begin
        fail("XOR fetch checks: a bad entry reached min-sum");
      end
      ring_hold = 1'b1;
      submit_xor(kind_e'($urandom_range(K_XOR_BAD_NSRC, K_XOR_LIST_HIGH)), -1, a);
      ring_doorbell();
      repeat (10) @(posedge clk);
      expect_status[a] = ST_ABORTED;
      do_abort(a);
      expect_abort("abort of a bad XOR entry", 1'b1, 1'b0, 1'b0, 1'b0);
      ring_hold = 1'b0;
      wait_status(2000);
      expect_abort("abort of a bad XOR entry", 1'b0, 1'b1, 1'b0, 1'b0);
      wait_done("abort of a bad XOR entry");
    end

    // Abort of an XOR job waiting in the min-sum queue: handed over, told of the abort, no
    // output pass
    ms_hold = 1'b1;
    submit_stages(1, 1, ST_OK, ST_OK, ST_OK, b);
    submit_xor(K_XOR, ST_OK, a);
    ring_doorbell();
    wait_fetched(2);
    repeat (10) @(posedge clk);
    expect_status[a] = ST_ABORTED;
    do_abort(a);
    expect_abort("abort of a queued XOR job", 1'b0, 1'b1, 1'b0, 1'b0);
    ms_hold = 1'b0;
    wait_done("abort of a queued XOR job");
    if (xor_committed[a]) fail("abort of a queued XOR job: output pass begun");

    // Abort of a running XOR job before and after its output pass begins
    for (int after = 0; after < 2; after++) begin
      xor_commit_hold = !after[0];
      xor_rsp_hold    = after[0];
      submit_xor(K_XOR, $urandom_range(1) ? ST_OK : ST_WRITE_ERROR, a);
      ring_doorbell();
      wait_ms_stage(a, STAGE_XOR);
      if (after) begin
        for (int n = 0; n < 2000 && !xor_committed[a]; n++) @(posedge clk);
        if (!xor_committed[a]) fail("abort after the XOR commit: no output pass");
      end
      repeat (5) @(posedge clk);
      if (!after) expect_status[a] = ST_ABORTED;
      do_abort(a);
      if (after) expect_abort("abort after the XOR commit", 1'b0, 1'b0, 1'b0, 1'b1);
      else expect_abort("abort before the XOR commit", 1'b0, 1'b1, 1'b0, 1'b0);
      xor_commit_hold = 1'b0;
      xor_rsp_hold    = 1'b0;
      wait_done(after ? "abort after the XOR commit" : "abort before the XOR commit");
      if (!after && xor_committed[a]) fail("abort before the XOR commit: output pass begun");
    end

    // Abort swept across the commit pulse. FOUND with ABORTED, or LATE with the normal
    // completion, and ABORT_STATUS always agrees with the completion.
    begin
      int found_count;
      int late_count;
      int met;
      found_count = 0;
      late_count  = 0;
      met         = xor_abort_at_commit;
      unit_delay_max = 0;
      for (int offset = -1; offset <= 4; offset++) begin
        xor_commit_hold = 1'b1;
        submit_xor(K_XOR, ST_OK, a);
        expect_alt[a] = ST_ABORTED;
        ring_doorbell();
        wait_ms_stage(a, STAGE_XOR);
        for (int n = 0; n < 2000 && !xor_held; n++) @(posedge clk);
        if (!xor_held) fail("abort at the XOR commit: the job never reached its output pass");
        while (status.abort_pending) @(posedge clk);
        if (offset < 0) begin
          abort_valid <= 1'b1;
          abort_cid   <= 16'(a);
          @(posedge clk);
          abort_valid <= 1'b0;
        end
        xor_commit_hold <= 1'b0;
        repeat (offset) @(posedge clk);
        if (offset >= 0) begin
          abort_valid <= 1'b1;
          abort_cid   <= 16'(a);
          @(posedge clk);
          abort_valid <= 1'b0;
        end
        wait_done("abort at the XOR commit");
        wait_status(200);
        if ((seen_status[a] == ST_ABORTED) != status.abort_found ||
            (seen_status[a] != ST_ABORTED) != status.abort_late) begin
          fail($sformatf("abort at the XOR commit, offset %0d: status %0d, FOUND %0d LATE %0d",
                         offset, seen_status[a], status.abort_found, status.abort_late));
        end
        if (seen_status[a] == ST_ABORTED) found_count++;
        else late_count++;
      end
      $display("abort at the XOR commit: %0d FOUND, %0d LATE, %0d in the pulse cycle", found_count,
               late_count, xor_abort_at_commit - met);
      if (found_count == 0 || late_count == 0 || xor_abort_at_commit == met) begin
        fail("abort at the XOR commit: the sweep missed an outcome or the pulse cycle");
      end
    end
    defaults();

    // Min-sum entries fetched while bit-flipping failures escalate into the same queue
    unit_delay_max = 0;
    unit_ready_pct = 100;
    ring_ready_pct = 100;
    beat_gap_max   = 0;
    fp_rsp_hold    = 1'b1;
    for (int n = 0; n < 16; n++) submit_stages(0, 1, ST_UNCORRECTABLE, ST_OK, ST_OK, cid);
    ring_doorbell();
    for (int n = 0; n < 2000 && fp_jobs.size() != 16; n++) @(posedge clk);
    ring_hold = 1'b1;
    for (int n = 0; n < 12; n++) submit_stages(1, 1, ST_OK, ST_OK, ST_OK, cid);
    ring_doorbell();
    repeat (10) @(posedge clk);
    entry_push_waits = 0;
    fp_rsp_hold      = 1'b0;
    ring_hold        = 1'b0;
    wait_done("min-sum entries with escalations");
    if (entry_push_waits == 0) fail("no min-sum entry waited for an escalation");
    defaults();

    // All three units take a command in one cycle and answer in one cycle
    unit_delay_max = 0;
    unit_ready_pct = 100;
    fp_hold        = 1'b1;
    enc_hold       = 1'b1;
    ms_hold        = 1'b1;
    for (int n = 0; n < 2; n++) begin
      submit_stages(0, 0, ST_OK, ST_OK, ST_OK, cid);
      submit(K_ENC, cid);
      submit_stages(1, 1, ST_OK, ST_OK, ST_OK, cid);
    end
    ring_doorbell();
    wait_fetched(6);
    repeat (10) @(posedge clk);
    all_cmds = 0;
    all_rsps = 0;
    fp_hold  = 1'b0;
    enc_hold = 1'b0;
    ms_hold  = 1'b0;
    wait_done("three units");
    if (all_cmds == 0 || all_rsps == 0) begin
      fail($sformatf("three units: %0d cycles with three commands, %0d with three results",
                     all_cmds, all_rsps));
    end
    defaults();

    // Encode jobs back to back, with the encoder taking every command at once and then at
    // random, so that the dispatcher frees its command register in cycles in which the next
    // job enters
    enc_timing_waits = 0;
    for (int pass = 0; pass < 2; pass++) begin
      restart_rings(40, 40);
      ring_ready_pct    = 100;
      beat_gap_max      = 0;
      unit_ready_pct    = (pass == 0) ? 100 : 50;
      unit_delay_max    = 0;
      consume_delay_max = 0;
      enc_timing_checks = 0;
      enc_timing_on     = 1'b1;
      for (int n = 0; n < 30; n++) submit(K_ENC, cid);
      ring_doorbell();
      wait_done("encode dispatch timing");
      enc_timing_on = 1'b0;
      if (enc_timing_checks != 30) begin
        fail($sformatf("encode dispatch timing: %0d of 30 commands checked", enc_timing_checks));
      end
      defaults();
    end
    if (enc_timing_waits == 0) fail("encode dispatch timing: no command waited for another");

    // More jobs than tags with slow units
    restart_rings(99, 99);
    unit_delay_max    = 200;
    unit_ready_pct    = 20;
    consume_delay_max = 0;
    submit_mix(90, 0);
    for (int n = 0; n < 2000 && status.busy_tags != 7'(TAGS); n++) @(posedge clk);
    if (status.busy_tags != 7'(TAGS)) fail("tags did not fill");

    wait_done("tags");
    defaults();

    // Completion ring full: software stops reading
    restart_rings(15, 6);
    consume_en = 1'b0;
    submit_mix(30, 30);
    repeat (3000) @(posedge clk);
    if (int'(status.cq_tail) != ((cq_pos + int'(cfg.cq_size)) % (int'(cfg.cq_size) + 1))) begin
      fail("completion ring not filled to one below the head");
    end
    consume_en = 1'b1;
    wait_done("cq full");

    // Abort of queued jobs
    fp_hold = 1'b1;
    submit(K_DEC, a);
    submit(K_DEC, b);
    submit(K_DEC, c);
    ring_doorbell();
    for (int n = 0; n < 500 && status.busy_tags != 7'd3; n++) @(posedge clk);
    expect_status[b] = ST_ABORTED;
    do_abort(b);
    expect_abort("abort queued", 1'b0, 1'b1, 1'b0, 1'b0);
    expect_status[a] = ST_ABORTED;
    do_abort(a);
    expect_abort("abort presented", 1'b0, 1'b1, 1'b0, 1'b0);
    fp_hold = 1'b0;
    wait_done("abort queued");

    // Abort of a job inside the unit
    fp_rsp_hold = 1'b1;
    submit(K_DEC, a);
    ring_doorbell();
    for (int n = 0; n < 500 && fp_jobs.size() == 0; n++) @(posedge clk);
    expect_status[a] = ST_ABORTED;
    do_abort(a);
    expect_abort("abort in unit", 1'b0, 1'b1, 1'b0, 1'b0);
    repeat (5) @(posedge clk);
    if (fp_jobs.size() != 1 || !fp_jobs[0].aborted) fail("abort was not broadcast to the unit");
    fp_rsp_hold = 1'b0;
    wait_done("abort in unit");

    // Two jobs with one CID, both aborted by one request
    begin
      dgn_sqe_t twin;
      int expected;
      fp_hold = 1'b1;
      submit_stages(0, 1, ST_UNCORRECTABLE, ST_OK, ST_OK, a);
      b = next_cid++;
      twin = make_desc(b, K_DEC, expected);
      twin.first = 2'd0;
      twin.last = 2'd0;
      outcome[b] = '{ST_OK, ST_OK, ST_OK};
      submit_desc(twin, ST_OK, -1);
      // The twin is known by its addresses to the unit model and by CID a to the ring
      twin.cid = 16'(a);
      mem[longint'((SQ_BASE + AXI_ADDR_W'(((sw_tail + int'(cfg.sq_size)) % (int'(cfg.sq_size) + 1)) *
                                          SQE_BYTES)) >> 5)] = twin[255:0];
      desc_by_cid[b] = twin;
      cid_jobs[a] = 2;
      ring_doorbell();
      wait_fetched(2);
      expect_status[a] = ST_ABORTED;
      want_abort_stage[a] = 0;
      do_abort(a);
      expect_abort("abort of two jobs", 1'b0, 1'b1, 1'b0, 1'b0);
      fp_hold = 1'b0;
      wait_done("abort of two jobs");
      if (seen[a] != 2) fail($sformatf("abort of two jobs: %0d completions", seen[a]));
    end

    // Late abort: response taken, completion not yet written
    cpl_hold = 1'b1;
    submit(K_ENC, a);
    ring_doorbell();
    for (int n = 0; n < 2000 && !(enc_rsp_valid && enc_rsp_ready); n++) @(posedge clk);
    repeat (3) @(posedge clk);
    do_abort(a);
    expect_abort("abort late", 1'b0, 1'b0, 1'b0, 1'b1);
    cpl_hold = 1'b0;
    wait_done("abort late");

    // Abort of an entry not yet fetched
    ring_hold = 1'b1;
    submit(K_DEC, a);
    submit(K_ENC, b);
    submit(K_DEC, c);
    ring_doorbell();
    repeat (10) @(posedge clk);
    expect_status[b] = ST_ABORTED;
    do_abort(b);
    expect_abort("abort unfetched", 1'b1, 1'b0, 1'b0, 1'b0);
    ring_hold = 1'b0;
    wait_status(2000);
    expect_abort("abort unfetched", 1'b0, 1'b1, 1'b0, 1'b0);
    wait_done("abort unfetched");

    // Abort that finds nothing
    ring_hold = 1'b1;
    submit(K_DEC, a);
    ring_doorbell();
    repeat (10) @(posedge clk);
    do_abort(16'hFFFF);
    expect_abort("abort not found", 1'b1, 1'b0, 1'b0, 1'b0);
    ring_hold = 1'b0;
    wait_status(2000);
    expect_abort("abort not found", 1'b0, 1'b0, 1'b1, 1'b0);
    wait_done("abort not found");
    do_abort(16'hFFFE);
    repeat (3) @(posedge clk);
    expect_abort("abort empty ring", 1'b0, 1'b0, 1'b1, 1'b0);

    // Aborts racing random traffic: any of the two outcomes is allowed
    for (int n = 0; n < 40; n++) begin
      if ($urandom_range(2) == 0) submit_est(kind_e'($urandom_range(K_EST, K_EST_ENTRY_BAD)), 1, a);
      else submit(kind_e'($urandom_range(K_ENC, K_DEC)), a);
      if ($urandom_range(1)) begin
        expect_alt[a] = ST_ABORTED;
        ring_doorbell();
        repeat ($urandom_range(60)) @(posedge clk);
        do_abort(a);
      end
    end
    ring_doorbell();
    wait_done("abort race");

    // Read error on a submission entry, then resume
    halt_events = 0;
    sq_err_line = longint'((SQ_BASE + AXI_ADDR_W'(((sw_tail + 3) % (int'(cfg.sq_size) + 1)) *
                                                  SQE_BYTES)) >> 5) + 1;
    submit_mix(12, 20);
    wait_done("ring read error");
    if (halt_events != 1) fail($sformatf("ring read error: %0d halt events", halt_events));
    if (last_halt_cid != '0) fail("ring read error: halt CID not zero");

    // Completion write error, then resume
    halt_events   = 0;
    cpl_err_write = cpl_writes + 4;
    submit_mix(16, 20);
    wait_done("completion write error");
    if (halt_events != 1) fail($sformatf("completion write error: %0d halt events", halt_events));
    if (int'(last_halt_cid) != halt_cid_expected) begin
      fail($sformatf("halt CID %0d, expected %0d", last_halt_cid, halt_cid_expected));
    end

    // Entry pipeline full behind a stream of unit responses
    // Entries that complete at fetch wait for a cycle without a unit response. Responses
    // held in both units and released together give no such cycle for about 40 cycles.
    restart_rings(63, 63);
    unit_delay_max = 0;
    unit_ready_pct = 100;
    ring_ready_pct = 100;
    beat_gap_max   = 0;
    fp_rsp_hold    = 1'b1;
    enc_rsp_hold   = 1'b1;
    for (int n = 0; n < 20; n++) begin
      submit(K_DEC, cid);
      submit(K_ENC, cid);
    end
    ring_doorbell();
    for (int n = 0; n < 5000 && fp_jobs.size() + enc_jobs.size() != 40; n++) @(posedge clk);
    if (fp_jobs.size() != 20 || enc_jobs.size() != 20)
      fail("entry stall: jobs held short of the units");
    ring_hold = 1'b1;
    for (int n = 0; n < 12; n++) submit(kind_e'($urandom_range(K_MIN_SUM, K_BAD_SLOT)), cid);
    ring_doorbell();
    repeat (10) @(posedge clk);
    beat_stall_max = 0;
    fp_rsp_hold    = 1'b0;
    enc_rsp_hold   = 1'b0;
    ring_hold      = 1'b0;

    // An abort that meets a waiting entry matches nothing and stays pending
    for (int n = 0; n < 2000 && !(u_dut.entry_valid && u_dut.entry_wait); n++) @(posedge clk);
    if (!(u_dut.entry_valid && u_dut.entry_wait)) fail("entry stall: no entry waits");
    abort_valid <= 1'b1;
    abort_cid   <= 16'hFFF0;
    @(posedge clk);
    abort_valid <= 1'b0;
    expect_abort("abort with a waiting entry", 1'b1, 1'b0, 1'b0, 1'b0);
    wait_done("entry stall");
    wait_status(2000);
    expect_abort("abort with a waiting entry", 1'b0, 1'b0, 1'b1, 1'b0);
    $display("entry stall: ring beats held up to %0d cycles", beat_stall_max);
    if (beat_stall_max < 3) fail("entry stall: the entry pipeline never filled");
    defaults();

    // Completion write that fails again on its retry, with the replay across the ring wrap
    restart_rings(31, 7);
    submit_mix(6, 0);
    wait_done("write retry setup");
    auto_resume       = 1'b0;
    consume_delay_max = 0;
    wr_ready_pct      = 100;
    b_delay_max       = 0;
    halt_events       = 0;
    cpl_hold          = 1'b1;
    responses         = unit_responses;
    for (int n = 0; n < 10; n++) submit(kind_e'($urandom_range(K_ENC, K_DEC)), cid);
    ring_doorbell();
    for (int n = 0; n < 5000 && unit_responses - responses != 10; n++) @(posedge clk);
    if (unit_responses - responses != 10) fail("write retry: jobs did not finish");

    // First failure: a late error response lets the window fill behind it
    start           = cpl_log.size();
    cpl_err_write   = cpl_writes;
    cpl_err_b_delay = 30;
    cpl_hold        = 1'b0;
    wait_halt("write retry", 1);
    drain_cpl_writes("write retry");
    failed_write = cpl_log[start];
    if (!failed_write.failed || failed_write.index != cq_pos || failed_write.phase != cq_phase) begin
      fail("write retry: the failed write is not the next completion");
    end
    landed_writes.delete();
    for (int j = start + 1; j < cpl_log.size(); j++) begin
      int index;
      index = (failed_write.index + j - start) % (int'(cfg.cq_size) + 1);
      if (cpl_log[j].failed || cpl_log[j].index != index ||
          cpl_log[j].phase != ((index >= failed_write.index) ? cq_phase : !cq_phase)) begin
        fail($sformatf(
             "write retry: write behind the failed one went to slot %0d phase %0d",
             cpl_log[j].index,
             cpl_log[j].phase
             ));
      end
      landed_writes.push_back(cpl_log[j]);
    end
    if (landed_writes.size() < 2)
      fail("write retry: fewer than two writes landed behind the failure");
    check_halted("write retry", 30);

    // Second failure on the retry, before the replay has rewritten every landed entry
    start           = cpl_log.size();
    cpl_err_write   = cpl_writes;
    cpl_err_b_delay = 0;
    resume_request  = 1'b1;
    wait_halt("write retry", 2);
    drain_cpl_writes("write retry");
    check_replay("first replay", start, 1'b1);
    if (cpl_log.size() - start - 1 >= landed_writes.size()) begin
      fail("write retry: the replay ended before its retry failed");
    end
    check_halted("write retry", 30);

    // The second replay writes slower than software reads, so the head passes the tail
    start          = cpl_log.size();
    wr_ready_pct   = 25;
    resume_request = 1'b1;
    wait_done("write retry");
    check_replay("second replay", start, 1'b0);
    if (cpl_log.size() - start != 10) begin
      fail($sformatf(
           "write retry: %0d writes after the last resume, expected 10", cpl_log.size() - start));
    end
    for (int j = start; j < cpl_log.size(); j++) begin
      int index;
      index = (failed_write.index + j - start) % (int'(cfg.cq_size) + 1);
      if (cpl_log[j].failed || cpl_log[j].index != index) begin
        fail($sformatf(
             "write retry: write %0d after the resume went to slot %0d, expected %0d",
             j - start,
             cpl_log[j].index,
             index
             ));
      end
    end
    if (halt_events != 2) fail($sformatf("write retry: %0d halt events", halt_events));
    if (int'(last_halt_cid) != failed_write.cid) begin
      fail($sformatf("write retry: halt CID %0d, expected %0d", last_halt_cid, failed_write.cid));
    end
    defaults();
    restart_rings(15, 6);

    // Final soak with everything random
    wr_ready_pct   = 30;
    ring_ready_pct = 30;
    unit_delay_max = 10;
    submit_mix(200, 25);
    wait_done("soak");

    $display("min-sum stages run: %0d hard, %0d soft, %0d XOR jobs (%0d output passes)",
             ms_accepted[STAGE_HARD], ms_accepted[STAGE_SOFT], ms_accepted[STAGE_XOR],
             xor_commits);
    $display("estimates: %0d completed, %0d ESTIMATED, %0d list reads (%0d behind fetch beats),",
             est_completed, est_estimated, list_read_count, list_behind_fetch);
    $display("  %0d list read errors, %0d bad list entries, %0d aborts announced between images",
             est_list_errors, est_entry_bad, est_announced_midway);
    if (est_estimated == 0 || est_list_errors == 0 || est_entry_bad == 0 ||
        list_behind_fetch == 0) begin
      fail("estimates: a kind of outcome never occurred");
    end
    $display("post-processor: %0d hard and %0d soft commands with PP, %0d stages below LAST,",
             pp_cmds_hard, pp_cmds_soft, pp_cmds_below_last);
    $display("  %0d completions with PP (%0d OK), %0d PP answers not shown", pp_cpl, pp_cpl_ok,
             pp_cpl_masked);
    if (pp_cmds_hard == 0 || pp_cmds_soft == 0 || pp_cmds_below_last == 0 || pp_cpl == 0 ||
        pp_cpl_ok == 0 || pp_cpl_masked == 0) begin
      fail("post-processor: a kind of command or completion never occurred");
    end
    if (errors == 0) $display("PASS tb_job_engine seed %0d", seed);
    else $error("FAIL tb_job_engine: %0d errors", errors);
    $finish;
  end

  // Progress report with +verbose
  initial begin : progress
    if ($test$plusargs("verbose")) begin
      forever begin
        repeat (5000) @(posedge clk);
        $display("%0t: submitted %0d consumed %0d busy %0d head %0d tail %0d cq %0d halted %0d",
                 $time, submitted, consumed, status.busy_tags, status.sq_head, cfg.sq_tail,
                 status.cq_tail, status.halted);
      end
    end
  end

  initial begin : watchdog
    #(4 * TIMEOUT * 10);
    $error("watchdog expired");
    $finish;
  end

endmodule
