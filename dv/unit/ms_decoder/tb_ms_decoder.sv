// Unit testbench of the min-sum decoder behind the AXI manager, checked bit for bit against the C model.
module tb_ms_decoder;
  import dgn_pkg::*;
  import tb_axi_pkg::*;

  import "DPI-C" function int tb_ms_new_job(
    input int id,
    input int slot,
    input int s,
    input int m,
    input int p,
    input int stage,
    input int nimg,
    input int kind,
    input int noise,
    input int llr_mode,
    input int cap,
    input int offset,
    input int seed
  );
  import "DPI-C" function int tb_ms_copy_job(
    input int id,
    input int source,
    input int stage,
    input int cap,
    input int offset
  );
  import "DPI-C" function int tb_ms_image_word(
    input int id,
    input int k,
    input int w
  );
  import "DPI-C" function int tb_ms_out_byte(
    input int id,
    input int b
  );
  import "DPI-C" function int tb_ms_llr(input int id);
  import "DPI-C" function int tb_ms_code_cfg(input int slot);
  import "DPI-C" function int tb_ms_code_word(input int slot, input int col, input int group);
  import "DPI-C" function int tb_ms_expect(
    input int id,
    input int what
  );
  import "DPI-C" function void tb_xor_new_job(
    input int id,
    input int len,
    input int nsrc,
    input int seed
  );
  import "DPI-C" function int tb_xor_source_word(
    input int k,
    input int w
  );
  import "DPI-C" function int tb_xor_out_byte(
    input int id,
    input int b
  );
  import "DPI-C" function int tb_xor_crc(input int id);
  import "DPI-C" function void tb_ms_set_pp(
    input int wmax,
    input int cap
  );
  import "DPI-C" function void tb_ms_variant(input int v);
  import "DPI-C" function int tb_ms_pp_find(
    input int id,
    input int slot,
    input int s,
    input int m,
    input int p,
    input int stage,
    input int nimg,
    input int kind,
    input int noise,
    input int cap,
    input int offset,
    input int seed,
    input int want,
    input int tries
  );

  localparam int MaxJobs = 512;  // stages the C side holds
  localparam int IdleLimit = 10_000;  // cycles with no stage in flight
  localparam int unsigned AddrJobShift = 20;
  localparam longint unsigned ImageStride = 64'h2000;
  localparam longint unsigned ListOffset = 64'hC000;
  localparam longint unsigned DstOffset = 64'h1_0000;
  // XOR jobs: sources 8 KiB apart, then the list and the destination
  localparam longint unsigned SourceStride = 64'h2000;
  localparam longint unsigned XorListOffset = 64'h8_0000;
  localparam longint unsigned XorDstOffset = 64'hA_0000;
  localparam longint unsigned AddrTop = 64'h100_0000_0000;  // 2^40
  localparam int EdgeAddrId = (1 << (40 - AddrJobShift)) - 2;  // job key of the top MiB
  localparam int StageXor = 3;

  localparam int KindHard = 0;
  localparam int KindVt = 1;
  localparam int KindErased = 2;
  localparam int KindChain = 3;  // noise gives the chain's lane

  localparam int ExpConverged = 0;
  localparam int ExpIterations = 1;
  localparam int ExpCorrected = 2;
  localparam int ExpWeight = 3;
  localparam int ExpEdges = 4;
  localparam int ExpCheckPasses = 5;
  localparam int ExpCrcOut = 6;
  localparam int ExpCrcInfo = 7;
  localparam int ExpPp = 8;
  localparam int ExpPpWeight = 9;
  localparam int ExpPpIterations = 10;
  localparam int ExpInputWeight = 11;

  // Frames searched for by the post-processor cases
  localparam int WantRescued = 0;
  localparam int WantFailedAgain = 1;
  localparam int WantAboveWmax = 2;
  localparam int WantShortened = 3;
  localparam int WantRan = 4;
  localparam int WantFullList = 5;
  localparam int PpTries = 1500;

  typedef enum int {
    FaultNone,
    FaultReadError,  // arg: image with the failing beat, -1 for the image list
    FaultReadErrorCount,  // image 0 fails only once the input passes are done, arg 1: once
                          // the re-read of a hard stage is done too
    FaultWriteError,
    FaultBadList,  // arg: 0 image inside the destination, 1 misaligned, 2 above 40 bits,
                   // 3 image overlapping the destination's first beat
    FaultListEdge,  // arg: 0 image right after the destination, 1 right before it
    FaultAbortInput,
    FaultAbortDecode,  // arg: cycles after the last image beat
    FaultAbortOutput,
    FaultAbortCount,  // at the second read beat once the output has started
    FaultAbortRandom,  // arg: cycles after the command
    FaultReset,  // arg: cycles after the last image beat
    FaultResetOutput,  // at the first write request
    FaultResetRandom,  // arg: cycles after the command
    FaultAbortPp  // arg: post-processor phase, 0 list pass, 1 re-read, 2 erase, 3 re-decode
  } fault_e;

  typedef enum int {
    BusFast,
    BusRandom,
    BusSlow,
    BusStall,  // long latency and rare handshakes
    BusTimed  // fixed read latency (job arg), no waits: the conditions of the XOR engine time
  } bus_e;

  typedef struct {
    int id;
    int addr_id;  // job whose images are used
    string name;
    int slot;
    int s;
    int m;
    int p;
    int stage;
    int nimg;
    int kind;
    int noise;
    int cap;
    int offset;
    int len;
    int beats;
    logic [31:0] crc;
    logic [31:0] llr;
    fault_e fault;
    int arg;
    int bad_image;
    bus_e bus;
    bit wait_idle;  // sent only once every earlier job has answered
    bit no_gap;  // the next command follows at once
    bit timed;  // goes into the release-bound check and the cycle report
    logic [IMAGES_MAX-1:0][63:0] img;
    bit is_xor;
    int nsrc;
    bit check_crc;  // the command's CHECK bit
    bit alone;  // sent with nothing in flight, and nothing follows until it answers
    bit timed_xor;  // engine time measured against the bound
    longint unsigned src[XOR_SOURCES_MAX];
    longint unsigned list;
    longint unsigned dst;
    bit pp;  // the command's post-processor fields
    int pp_wmax;
    int pp_cap;
  } job_t;

  typedef struct {
    bit sent;
    int cmd_cycle;  // command presented
    int accept_cycle;
    int rd_beats_req;
    int rd_beats_got;
    int input_beats;
    int first_rd_cycle;
    int input_done_cycle;
    int wr_xfers;
    int wr_rsps;
    int wr_beats_req;
    int wr_beats_got;
    int first_wr_cycle;
    int rsp_cycle;
    int abort_cycle;
    int count_beats;  // read beats after the output started
    int next_src;  // XOR: next source and list beat expected on the read port
    int next_list;
    int commits;
    int commit_cycle;
    int ar_bursts;  // min-sum AR handshakes while the job held the engine
    int r_min;  // AR handshake to first R beat, shortest and longest among them
    int r_max;
    int reread_start;  // post-processor: the re-read's input passes
    int reread_cycles;
  } track_t;

  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    int done;
  } xfer_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic table_rst_n;  // the code table is a fixture here and keeps its matrices across the engine's resets

  initial clk = 1'b0;
  always #5 clk = !clk;

  // DUT SIGNALS
  logic           rsp_xor;
  logic           xor_commit;
  logic           cmd_valid;
  dgn_ms_cmd_t    cmd;
  logic           cmd_ready;
  logic           rsp_valid;
  dgn_job_rsp_t   rsp;
  logic           rsp_ready;
  logic           abort_tag_valid;
  logic [TAG_W-1:0] abort_tag;
  logic           ct_ms_valid;
  logic [SLOT_W-1:0] ct_ms_slot;
  logic [COL_W-1:0] ct_ms_col;
  logic           ct_ms_ready;
  dgn_col_circs_t ct_ms_circs;
  logic           busy;

  // Client ports of the manager, min-sum in its own slots
  logic [RD_CLIENTS-1:0] rd_req_valid;
  dgn_xfer_t [RD_CLIENTS-1:0] rd_req;
  logic [RD_CLIENTS-1:0] rd_req_ready;
  logic [RD_CLIENTS-1:0] rd_beat_valid;
  dgn_rbeat_t rd_beat;
  logic [RD_CLIENTS-1:0] rd_beat_ready;
  logic [WR_CLIENTS-1:0] wr_req_valid;
  dgn_xfer_t [WR_CLIENTS-1:0] wr_req;
  logic [WR_CLIENTS-1:0] wr_req_ready;
  logic [WR_CLIENTS-1:0] wr_beat_valid;
  dgn_wbeat_t [WR_CLIENTS-1:0] wr_beat;
  logic [WR_CLIENTS-1:0] wr_beat_ready;
  logic [WR_CLIENTS-1:0] wr_rsp_valid;
  logic [WR_CLIENTS-1:0] wr_rsp_err;
  logic [WR_CLIENTS-1:0] wr_rsp_ready;
  dgn_axi_err_t axi_err;
  logic axi_idle;

  // AXI bus
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // Code table
  logic ct_req_valid;
  dgn_ct_req_t ct_req;
  logic ct_rsp_valid;
  dgn_ct_rsp_t ct_rsp;
  dgn_slot_cfg_t [SLOTS-1:0] slot_cfg;
  dgn_slot_status_t [SLOTS-1:0] slot_status;
  logic slot_event;
  dgn_col_circs_t [BF_LANES-1:0] ct_bf_circs;
  dgn_col_circs_t ct_ld_circs;
  dgn_col_circs_t ct_enc_circs;
  logic ct_ld_ready;
  logic ct_enc_ready;
  logic unused_outputs;

  assign unused_outputs = ^{ct_ld_ready, ct_enc_ready, slot_status, ct_rsp, slot_event, ct_bf_circs, ct_ld_circs,
                            ct_enc_circs, axi_err, axi_idle, busy};

  // Other clients stay silent
  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd_idle
    if (c != RD_MS) begin : g_other
      assign rd_req_valid[c]  = 1'b0;
      assign rd_req[c]        = '0;
      assign rd_beat_ready[c] = 1'b1;
    end
  end
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_wr_idle
    if (c != WR_MS) begin : g_other
      assign wr_req_valid[c]  = 1'b0;
      assign wr_req[c]        = '0;
      assign wr_beat_valid[c] = 1'b0;
      assign wr_beat[c]       = '0;
      assign wr_rsp_ready[c]  = 1'b1;
    end
  end

  // DUT
  dgn_ms_decoder u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cmd_valid_i      (cmd_valid),
      .cmd_i            (cmd),
      .cmd_ready_o      (cmd_ready),
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .rsp_ready_i      (rsp_ready),
      .abort_tag_valid_i(abort_tag_valid),
      .abort_tag_i      (abort_tag),
      .rsp_xor_o        (rsp_xor),
      .xor_commit_o     (xor_commit),
      .ct_req_valid_o   (ct_ms_valid),
      .ct_req_slot_o    (ct_ms_slot),
      .ct_req_col_o     (ct_ms_col),
      .ct_req_ready_i   (ct_ms_ready),
      .ct_rsp_circs_i   (ct_ms_circs),
      .rd_req_valid_o   (rd_req_valid[RD_MS]),
      .rd_req_o         (rd_req[RD_MS]),
      .rd_req_ready_i   (rd_req_ready[RD_MS]),
      .rd_beat_valid_i  (rd_beat_valid[RD_MS]),
      .rd_beat_i        (rd_beat),
      .rd_beat_ready_o  (rd_beat_ready[RD_MS]),
      .wr_req_valid_o   (wr_req_valid[WR_MS]),
      .wr_req_o         (wr_req[WR_MS]),
      .wr_req_ready_i   (wr_req_ready[WR_MS]),
      .wr_beat_valid_o  (wr_beat_valid[WR_MS]),
      .wr_beat_o        (wr_beat[WR_MS]),
      .wr_beat_ready_i  (wr_beat_ready[WR_MS]),
      .wr_rsp_valid_i   (wr_rsp_valid[WR_MS]),
      .wr_rsp_err_i     (wr_rsp_err[WR_MS]),
      .wr_rsp_ready_o   (wr_rsp_ready[WR_MS]),
      .busy_o           (busy)
  );

  // CODE TABLE
  dgn_code_table u_code_table (
      .clk_i          (clk),
      .rst_ni         (table_rst_n),
      .ct_req_valid_i (ct_req_valid),
      .ct_req_i       (ct_req),
      .ct_rsp_valid_o (ct_rsp_valid),
      .ct_rsp_o       (ct_rsp),
      .slot_cfg_o     (slot_cfg),
      .slot_status_o  (slot_status),
      .slot_event_o   (slot_event),
      .use_inc_valid_i(1'b0),
      .use_inc_slot_i (2'd0),
      .use_dec_valid_i(1'b0),
      .use_dec_slot_i (2'd0),
      .ld_req_valid_i (1'b0),
      .ld_slot_i      (2'd0),
      .ld_col_i       ('0),
      .ld_plane_i     (1'b0),
      .ld_req_ready_o (ct_ld_ready),
      .ld_circs_o     (ct_ld_circs),
      .enc_req_valid_i(1'b0),
      .enc_slot_i     (2'd0),
      .enc_col_i      ('0),
      .enc_req_ready_o(ct_enc_ready),
      .enc_circs_o    (ct_enc_circs),
      .ms_req_valid_i (ct_ms_valid),
      .ms_slot_i      (ct_ms_slot),
      .ms_col_i       (ct_ms_col),
      .ms_req_ready_o (ct_ms_ready),
      .ms_circs_o     (ct_ms_circs),
      .bf_plane_i     (1'b0),
      .bf_slot_i      (2'd0),
      .bf_word_i      ('0),
      .bf_circs_o     (ct_bf_circs)
  );

  // AXI MANAGER AND MEMORY
  dgn_axi_mgr u_axi_mgr (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_i       (rd_req),
      .rd_req_ready_o (rd_req_ready),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_o      (rd_beat),
      .rd_beat_ready_i(rd_beat_ready),
      .load_soon_i    (1'b0),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_i       (wr_req),
      .wr_req_ready_o (wr_req_ready),
      .wr_beat_valid_i(wr_beat_valid),
      .wr_beat_i      (wr_beat),
      .wr_beat_ready_o(wr_beat_ready),
      .enc_stream_i   (1'b0),
      .enc_tail_i     (1'b0),
      .enc_clear_o    (),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_err_o   (wr_rsp_err),
      .wr_rsp_ready_i (wr_rsp_ready),
      .err_o          (axi_err),
      .idle_o         (axi_idle),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o (awlock),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awqos_o  (awqos),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arlock_o (arlock),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arqos_o  (arqos),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready)
  );

  tb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awlock_i (awlock),
      .awcache_i(awcache),
      .awprot_i (awprot),
      .awqos_i  (awqos),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arlock_i (arlock),
      .arcache_i(arcache),
      .arprot_i (arprot),
      .arqos_i  (arqos),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  // SCOREBOARD STATE
  job_t    plan          [$];
  job_t    sent          [$];
  job_t    jobs          [int];
  track_t  track         [int];
  int      active_by_addr[int];
  xfer_t   rd_xfers      [$];
  xfer_t   wr_xfers      [$];
  string   report_rows   [$];
  int      timed_cycles  [string];  // release cycles by MB, S + M and cap
  int      timed_edges   [string];
  int      next_id;
  int      planned;
  int      answered;
  int      cut_by_reset;
  int      resets;
  int      cycles;
  int      errors;
  int      checks;
  int      seed;
  int      reset_epoch;
  int      wr_rsp_owner  [$];
  int      next_offset = -1;  // offset of the next planned stage, random when negative
  bit      next_pp = 1'b0;  // post-processor fields of the next planned stage
  int      next_pp_wmax = 0;
  int      next_pp_cap = 30;
  bit      next_bad_crc = 1'b0;
  int      pp_bound_checks;
  int      pp_timed_planned;
  string   pp_rows       [$];
  int      abort_id = -1;  // job to abort
  int      abort_due;
  int      reset_due = -1;
  bit      reset_held;  // a stage that will be cut by reset is in flight
  int      aborts_effective;
  int      status_count  [8];
  int      bound_checks;
  int      timed_planned;
  int      gap_max;
  int      timed_cap;
  bit      report_only;
  string   test_name;
  string   test_cases    [$];  // cases of +test=, empty for all
  int      timed_latency = 20;
  int      xor_timed_checks;
  int      xor_timed_planned;
  string   xor_rows      [$];
  longint unsigned ms_ar_cycles[$];  // AR handshakes of min-sum bursts not yet answered
  bit      ms_r_first = 1'b1;

  function automatic int rand_range(input int lo, input int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic void fail(input string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // CASE SELECTION
  // +test= names one case, several separated by commas, or all. The random case plans the
  // +random= count of random stages, which all includes too.
  function automatic bit known_case(input string name);
    case (name)
      "rates", "soft", "geometry", "erased", "b2b", "bus", "faults", "release", "edges", "reset",
          "pp", "xor", "random", "chain", "pp_errors":
        return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void parse_cases(input string list);
    int start;
    start = 0;
    test_cases.delete();
    if (list == "all") return;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        test_cases.push_back(list.substr(start, i - 1));
        start = i + 1;
      end
    end
    foreach (test_cases[i]) begin
      if (!known_case(test_cases[i])) begin
        fail($sformatf("+test=%s: no case named '%s'", list, test_cases[i]));
      end
    end
  endfunction

  function automatic bit selected(input string name);
    if (test_cases.size() == 0) return 1'b1;
    foreach (test_cases[i]) if (test_cases[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  function automatic longint unsigned job_base(input int addr_id);
    return 64'(addr_id + 1) << AddrJobShift;
  endfunction

  function automatic int mb_of(input int slot);
    return 12 + 4 * slot;
  endfunction

  // MEMORY IMAGES
  function automatic void store_image(input int id, input int k, input longint unsigned addr,
                                      input int beats);
    for (int beat = 0; beat < beats; beat++) begin
      line_t line;
      for (int w = 0; w < AXI_DATA_W / 32; w++) begin
        line[32*w+:32] = 32'(tb_ms_image_word(id, k, 8 * beat + w));
      end
      mem_data[addr_t'(addr/BEAT_BYTES)+addr_t'(beat)] = line;
      mem_mask[addr_t'(addr/BEAT_BYTES)+addr_t'(beat)] = '1;
    end
  endfunction

  // Image list: the unused entries hold addresses that would fail every check
  function automatic void store_list(input job_t job);
    line_t line;
    for (int e = 0; e < 4; e++) begin
      if (e + 1 < job.nimg) line[64*e+:64] = job.img[e+1];
      else line[64*e+:64] = {32'hDEAD_0000 | 32'(e), 32'h0000_0013};
    end
    mem_data[addr_t'(job.list/BEAT_BYTES)] = line;
    mem_mask[addr_t'(job.list/BEAT_BYTES)] = '1;
  endfunction

  // JOB PLANS
  // Plans one stage and asks the model for its images and result.
  function automatic int add_job(input string name, input int slot, input int s, input int m,
                                 input int p, input int stage, input int nimg, input int kind,
                                 input int noise, input int cap, input fault_e fault = FaultNone,
                                 input int arg = 0, input bus_e bus = BusRandom,
                                 input int llr_mode = 0, input int source = -1);
    job_t job;
    longint unsigned base;
    if (next_id >= MaxJobs) $fatal(1, "more than %0d stages planned", MaxJobs);
    job.id = next_id;
    next_id++;
    job.addr_id = (source >= 0) ? source : job.id;
    job.name = name;
    job.slot = slot;
    job.s = s;
    job.m = m;
    job.p = p;
    job.stage = stage;
    job.nimg = nimg;
    job.kind = kind;
    job.noise = noise;
    job.cap = cap;
    job.offset = (next_offset >= 0) ? next_offset : int'(MS_OFFSET_RESET);
    next_offset = -1;
    job.fault = fault;
    job.arg = arg;
    job.bus = bus;
    job.wait_idle = (source >= 0) || (fault == FaultReset) || (fault == FaultResetOutput)
        || (fault == FaultResetRandom);
    job.no_gap = (bus == BusFast);
    job.timed = 1'b0;
    job.bad_image = -1;
    job.pp = next_pp;
    job.pp_wmax = next_pp_wmax;
    job.pp_cap = next_pp_cap;
    next_pp = 1'b0;
    next_pp_wmax = rand_range(0, 16);
    next_pp_cap = rand_range(1, 63);
    tb_ms_set_pp(job.pp ? job.pp_wmax : 0, job.pp_cap);
    if (source >= 0) begin
      job.len = tb_ms_copy_job(job.id, source, stage, cap, job.offset);
    end else begin
      job.len = tb_ms_new_job(job.id, slot, s, m, p, stage, nimg, kind, noise, llr_mode, cap,
                              job.offset, seed);
    end
    job.beats = (job.len + 31) / 32;
    job.llr = 32'(tb_ms_llr(job.id));
    // Most jobs carry the CRC of the data, a few a wrong one
    job.crc = 32'(tb_ms_expect(job.id, ExpCrcInfo));
    if (rand_range(0, 9) == 0 || next_bad_crc) job.crc = ~job.crc;
    next_bad_crc = 1'b0;

    base = job_base(job.addr_id);
    for (int k = 0; k < IMAGES_MAX; k++) job.img[k] = base + ImageStride * 64'(k);
    job.list = base + ListOffset;
    job.dst = job_base(job.id) + DstOffset;
    if (source >= 0) job.crc = jobs[source].crc;

    if (fault == FaultBadList) begin
      job.bad_image = rand_range(1, nimg - 1);
      case (arg)
        0: job.img[job.bad_image] = job.dst + 64'(32 * rand_range(0, (s + m) / 32 - 1));
        1: job.img[job.bad_image] = job.img[job.bad_image] + 64'(8 * rand_range(1, 3));
        2: job.img[job.bad_image] = job.img[job.bad_image] | (64'h1 << rand_range(40, 63));
        default: job.img[job.bad_image] = job.dst - 64'(32 * job.beats) + 64'(32);
      endcase
    end
    // Images that touch the destination without overlapping it
    if (fault == FaultListEdge) begin
      int edge_image;
      edge_image = rand_range(1, nimg - 1);
      if (arg == 0) job.img[edge_image] = job.dst + 64'((s + m + 31) / 32 * 32);
      else job.img[edge_image] = job.dst - 64'(32 * job.beats);
    end
    if (source < 0) begin
      for (int k = 0; k < nimg; k++) begin
        if (k != job.bad_image) store_image(job.id, k, job.img[k], job.beats);
      end
      store_list(job);
    end
    if (fault == FaultReadError) begin
      longint unsigned at;
      at = (arg < 0) ? job.list : job.img[arg] + 64'(32 * rand_range(0, job.beats - 1));
      err_ranges.push_back('{write: 1'b0, base: addr_t'(at), limit: addr_t'(at + 32),
                             resp: (rand_range(0, 1) != 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR});
    end
    if (fault == FaultWriteError) begin
      longint unsigned at;
      at = job.dst + 64'(32 * rand_range(0, (s + m - 1) / 32));
      err_ranges.push_back('{write: 1'b1, base: addr_t'(at), limit: addr_t'(at + 32),
                             resp: (rand_range(0, 1) != 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR});
    end
    jobs[job.id] = job;
    plan.push_back(job);
    planned++;
    return job.id;
  endfunction

  // Raw error rates in ppm: corrected at every rate, near the edge, and beyond it. Sectors
  // of 512 bytes have a far lower code rate and need the last one.
  localparam int BerGood = 5000;
  localparam int BerHigh = 7000;
  localparam int BerBad = 30000;
  localparam int BerBadShort = 150000;
  // Threshold-voltage noise (sigma in millionths): soft stage converges from two reads; hard
  // stage fails and five reads converge; nothing converges
  localparam int SigmaSoft = 380000;
  localparam int SigmaEscalate = 420000;
  localparam int SigmaBad = 700000;

  task automatic plan_rates();
    for (int slot = 0; slot < 3; slot++) begin
      void'(add_job("rate", slot, 4096, 64, 0, 1, 1, KindHard, BerGood, 30));
      void'(add_job("rate", slot, 4096, 0, 8 * rand_range(1, 32), 1, rand_range(1, 5), KindHard,
                    BerHigh, 12));
      void'(add_job("rate fail", slot, 4096, 64, 0, 1, 1, KindHard, BerBad, rand_range(2, 4)));
    end
  endtask

  task automatic plan_soft();
    for (int nimg = 2; nimg <= 5; nimg++) begin
      void'(add_job("soft", nimg % 3, 512 * rand_range(1, 8), 8 * rand_range(0, 8),
                    8 * rand_range(0, 32), 2, nimg, KindVt, SigmaSoft, 30));
    end
    void'(add_job("soft table", 1, 2048, 16, 64, 2, 3, KindVt, SigmaSoft, 20, FaultNone, 0,
                  BusRandom, 1));
    void'(add_job("soft hard-errors", 2, 4096, 64, 0, 2, 5, KindHard, BerHigh, 30));
    void'(add_job("soft fail", 0, 4096, 64, 0, 2, 4, KindVt, SigmaBad, 3));
  endtask

  task automatic plan_geometry();
    for (int slot = 0; slot < 3; slot++) begin
      void'(add_job("shortest", slot, 512, 0, 256, 1, 1, KindHard, BerGood, 30));
      void'(add_job("partial", slot, 512 * rand_range(1, 8), 8 * (slot + 1), 8 * rand_range(0, 32),
                    1, 2, KindHard, BerGood, 30));
      void'(add_job("partial soft", slot, 512 * rand_range(1, 8), 8 * (3 - slot),
                    8 * rand_range(0, 32), 2, 2, KindVt, SigmaSoft, 30));
    end
    void'(add_job("shortest soft", 1, 512, 0, 256, 2, 3, KindVt, SigmaSoft, 30));
    void'(add_job("partial", 0, 1024, 24 + 32, 8, 1, 1, KindHard, BerGood, 30));
  endtask

  task automatic plan_erased();
    void'(add_job("erased", 0, 4096, 64, 0, 1, 1, KindErased, 0, 4));
    void'(add_job("erased soft", 2, 2048, 0, 128, 2, 3, KindErased, 0, 4));
  endtask

  // Stages follow each other without a gap, and one job escalates from hard to soft.
  task automatic plan_back_to_back();
    int first;
    void'(add_job("b2b", 2, 512, 8, 0, 1, 1, KindHard, BerGood, 30, FaultNone, 0, BusFast));
    void'(add_job("b2b", 0, 4096, 64, 256, 2, 2, KindVt, SigmaSoft, 30, FaultNone, 0, BusFast));
    void'(add_job("b2b", 1, 1536, 40, 40, 1, 1, KindHard, BerGood, 30, FaultNone, 0, BusFast));
    first = add_job("escalate hard", 1, 4096, 64, 0, 1, 5, KindVt, SigmaEscalate, 4, FaultNone,
                    0, BusFast);
    void'(add_job("escalate soft", 1, 4096, 64, 0, 2, 5, KindVt, SigmaEscalate, 30, FaultNone, 0,
                  BusFast, 0, first));
  endtask

  task automatic plan_bus();
    void'(add_job("stalled bus", 1, 4096, 64, 0, 2, 3, KindVt, SigmaSoft, 30, FaultNone, 0,
                  BusStall));
    void'(add_job("stalled bus", 0, 1024, 24, 16, 1, 1, KindHard, BerGood, 30, FaultWriteError, 0,
                  BusStall));
    void'(add_job("slow bus", 0, 4096, 64, 0, 1, 1, KindHard, BerGood, 30, FaultNone, 0, BusSlow));
    void'(add_job("slow bus soft", 2, 2048, 32, 96, 2, 3, KindVt, SigmaSoft, 30, FaultNone, 0,
                  BusSlow));
    void'(add_job("fast bus", 1, 4096, 64, 0, 1, 1, KindHard, BerGood, 30, FaultNone, 0, BusFast));
  endtask

  task automatic plan_faults();
    void'(add_job("read error", 1, 4096, 64, 0, 1, 1, KindHard, BerGood, 30, FaultReadError, 0));
    void'(add_job("read error soft", 0, 2048, 16, 64, 2, 4, KindVt, SigmaSoft, 30, FaultReadError,
                  rand_range(1, 3)));
    void'(add_job("read error list", 2, 1024, 8, 8, 2, 2, KindVt, SigmaSoft, 30, FaultReadError,
                  -1));
    void'(add_job("write error", 2, 4096, 64, 0, 1, 1, KindHard, BerGood, 30, FaultWriteError));
    for (int variant = 0; variant < 3; variant++) begin
      void'(add_job("bad list", variant, 2048, 64, 0, 2, 3 + variant, KindVt, SigmaSoft, 30,
                    FaultBadList, variant));
    end
    void'(add_job("abort input", 0, 4096, 64, 0, 2, 3, KindVt, SigmaSoft, 30, FaultAbortInput, 0,
                  BusSlow));
    void'(add_job("abort decode", 1, 4096, 64, 0, 1, 1, KindHard, BerBad, 30, FaultAbortDecode,
                  rand_range(50, 400)));
    void'(add_job("abort output", 2, 4096, 64, 0, 1, 1, KindHard, BerGood, 30, FaultAbortOutput, 0,
                  BusSlow));
    void'(add_job("after aborts", 0, 512, 0, 0, 1, 1, KindHard, BerGood, 30));
  endtask

  task automatic plan_edges();
    int first;
    for (int variant = 0; variant < 2; variant++) begin
      void'(add_job("list edge", 2 - variant, 4096, 64, 0, 2, 2 + 2 * variant, KindVt, SigmaSoft, 30,
                    FaultListEdge, variant));
    end
    void'(add_job("bad list", 1, 4096, 64, 0, 2, 3, KindVt, SigmaSoft, 30, FaultBadList, 3));
    void'(add_job("cap 1", 0, 1024, 0, 0, 1, 1, KindHard, BerGood, 1));
    void'(add_job("cap 1 clean", 2, 2048, 8, 64, 1, 1, KindHard, 0, 1));
    // The same images converging exactly at the cap, and failing one iteration short of it
    first = add_job("cap source", 1, 4096, 64, 0, 1, 1, KindHard, BerHigh, 30);
    if (tb_ms_expect(first, ExpConverged) != 0 && tb_ms_expect(first, ExpIterations) > 1) begin
      void'(add_job("cap exact", 1, 4096, 64, 0, 1, 1, KindHard, BerHigh,
                    tb_ms_expect(first, ExpIterations), FaultNone, 0, BusRandom, 0, first));
      void'(add_job("cap short", 1, 4096, 64, 0, 1, 1, KindHard, BerHigh,
                    tb_ms_expect(first, ExpIterations) - 1, FaultNone, 0, BusRandom, 0, first));
    end
    next_offset = 15;
    void'(add_job("offset 15", 0, 4096, 64, 0, 2, 5, KindVt, SigmaSoft, 6));
    next_offset = 0;
    void'(add_job("offset 0", 2, 4096, 64, 0, 1, 1, KindHard, BerGood, 30));
    void'(add_job("abort count", 1, 2048, 64, 64, 1, 1, KindHard, BerGood, 30, FaultAbortCount, 0,
                  BusSlow));
    void'(add_job("read error count", 2, 4096, 64, 0, 1, 1, KindHard, BerGood, 30,
                  FaultReadErrorCount));
  endtask

  task automatic plan_reset();
    void'(add_job("reset", 1, 4096, 64, 0, 1, 1, KindHard, BerBad, 30, FaultReset,
                  rand_range(20, 600)));
    void'(add_job("after reset", 2, 2048, 24, 8, 2, 3, KindVt, SigmaSoft, 30));
    void'(add_job("after reset", 0, 512, 0, 256, 1, 1, KindHard, BerGood, 30));
    void'(add_job("reset output", 2, 4096, 64, 0, 1, 1, KindHard, BerGood, 30, FaultResetOutput, 0,
                  BusSlow));
    void'(add_job("after reset", 1, 4096, 64, 0, 2, 4, KindVt, SigmaSoft, 30));
  endtask

  // Failing stages at every rate, full size and the shortest sector
  task automatic plan_timed(input int cap);
    for (int slot = 0; slot < 3; slot++) begin
      int id;
      id = add_job("timed", slot, 4096, 64, 0, 1, 1, KindHard, BerBad, cap, FaultNone, 0, BusFast);
      jobs[id].timed = 1'b1;
      plan[plan.size()-1].timed = 1'b1;
      id = add_job("timed", slot, 512, 0, 256, 1, 1, KindHard, BerBadShort, cap, FaultNone, 0,
                   BusFast);
      jobs[id].timed = 1'b1;
      plan[plan.size()-1].timed = 1'b1;
      timed_planned += 2;
    end
  endtask

  task automatic plan_random(input int count);
    for (int k = 0; k < count; k++) begin
      int stage;
      int nimg;
      int roll;
      fault_e fault;
      int arg;
      stage = rand_range(1, 2);
      nimg = (stage == 2) ? rand_range(2, 5) : rand_range(1, 5);
      roll = rand_range(0, 19);
      fault = FaultNone;
      arg = 0;
      case (roll)
        0: begin
          fault = FaultReadError;
          arg = (stage == 2) ? rand_range(0, nimg - 1) : 0;
        end
        1: fault = FaultWriteError;
        2, 3: begin
          fault = FaultAbortRandom;
          arg = rand_range(0, 6000);
        end
        4: begin
          if (stage == 2) begin
            fault = FaultBadList;
            arg = rand_range(0, 3);
          end
        end
        5: begin
          if (stage == 2) begin
            fault = FaultListEdge;
            arg = rand_range(0, 1);
          end
        end
        6: begin
          fault = FaultResetRandom;
          arg = rand_range(0, 4000);
        end
        default: ;
      endcase
      if (rand_range(0, 3) == 0) next_offset = rand_range(0, 15);
      void'(add_job("random", rand_range(0, 2), 512 * rand_range(1, 8), 8 * rand_range(0, 8),
                    8 * rand_range(0, 32), stage, nimg, (stage == 2) ? KindVt : KindHard,
                    (stage == 2) ? SigmaSoft : BerGood, rand_range(1, 40), fault, arg,
                    bus_e'((rand_range(0, 9) == 0) ? 3 : rand_range(0, 2)),
                    (rand_range(0, 9) == 0) ? 1 : 0));
    end
  endtask

  // POST-PROCESSOR
  // A stage cap of 2 or 3 at a raw error rate near the edge leaves small final weights, and
  // the C side searches frames of the job for the outcome a case needs.
  localparam int BerPp = 6000;
  localparam int BerPpHighRate = 4500;  // rate 0.915
  localparam int BerPpShort = 30000;
  localparam int BerPpPunctured = 5000;
  localparam int PpTimedLane = 0;  // chain lane of the release bound at the largest re-decode cap
  localparam int SigmaPp = 480000;

  function automatic int ber_pp(input int slot);
    return (slot == 0) ? BerPpHighRate : BerPp;
  endfunction

  function automatic int add_pp_job(input string name, input int slot, input int s, input int m,
                                    input int p, input int stage, input int nimg, input int kind,
                                    input int noise, input int cap, input int wmax,
                                    input int pp_cap, input int want,
                                    input fault_e fault = FaultNone, input int arg = 0,
                                    input bit pp_flag = 1'b1, input bus_e bus = BusRandom,
                                    input int tries = PpTries);
    int v;
    tb_ms_set_pp(wmax, pp_cap);
    // A job whose frames all miss gives its id up to the next one, up to three times.
    v = -1;
    for (int attempt = 0; attempt < 4 && v < 0; attempt++) begin
      if (attempt > 0) next_id++;
      v = tb_ms_pp_find(next_id, slot, s, m, p, stage, nimg, kind, noise, cap,
                        int'(MS_OFFSET_RESET), seed, want, tries);
    end
    check(v > 0, $sformatf("%s: no frame of job %0d with outcome %0d in %0d tries", name, next_id,
                           want, tries));
    tb_ms_variant((v > 0) ? v : 0);
    next_pp = pp_flag;
    next_pp_wmax = wmax;
    next_pp_cap = pp_cap;
    add_pp_job = add_job(name, slot, s, m, p, stage, nimg, kind, noise, cap, fault, arg, bus);
    tb_ms_variant(0);
  endfunction

  task automatic plan_pp();
    int id;
    for (int slot = 0; slot < 3; slot++) begin
      void'(add_pp_job("pp rescued", slot, 4096, 64, 0, 1, 1, KindHard, ber_pp(slot), 3, 16, 30,
                       WantRescued));
      void'(add_pp_job("pp fails again", slot, 4096, 64, 0, 1, 1, KindHard, ber_pp(slot), 3, 16,
                       rand_range(1, 4), WantFailedAgain));
    end
    void'(add_pp_job("pp above WMAX", 1, 4096, 64, 0, 1, 1, KindHard, BerPp, 3, 7, 30,
                     WantAboveWmax));
    void'(add_pp_job("pp flag clear", 0, 4096, 64, 0, 1, 1, KindHard, BerPpHighRate, 3, 16, 30,
                     WantRescued, FaultNone, 0, 1'b0));
    void'(add_pp_job("pp shortened", 2, 512, 8, 0, 1, 1, KindHard, BerPpShort, 2, 16, 30,
                     WantShortened));
    void'(add_pp_job("pp punctured", 1, 4096, 64, 256, 1, 1, KindHard, BerPpPunctured, 3, 16, 30,
                     WantRan));
    void'(add_pp_job("pp soft", 2, 2048, 32, 64, 2, 3, KindVt, SigmaPp, 3, 16, 30, WantRan));
    next_bad_crc = 1'b1;
    void'(add_pp_job("pp crc mismatch", 1, 4096, 64, 0, 1, 1, KindHard, BerPp, 3, 16, 30,
                     WantRescued));
    void'(add_pp_job("pp full list", 1, 4096, 64, 0, 1, 1, KindHard, BerPp, 3, 16, 30,
                     WantFullList));
    void'(add_pp_job("pp back to back", 2, 4096, 64, 0, 1, 1, KindHard, BerPp, 3, 16, 30,
                     WantRan, FaultNone, 0, 1'b1, BusFast));
    void'(add_pp_job("pp read error", 2, 4096, 64, 0, 1, 1, KindHard, BerPp, 3, 16, 30, WantRan,
                     FaultReadErrorCount));
    for (int phase = 0; phase < 4; phase++) begin
      void'(add_pp_job($sformatf("pp abort %0d", phase), 1 + phase % 2, 4096, 64, 0, 1, 1,
                       KindHard, BerPp, 3, 16, 30, WantRan, FaultAbortPp, phase, 1'b1,
                       (phase == 1) ? BusSlow : BusRandom));
    end
    // The release bound at the largest re-decode cap on the rate-0.867 code. With the minima
    // limit a random frame whose re-decode fails at 63 iterations became too rare to search
    // for, so the case takes a parity chain, which the stage leaves at one check and the
    // re-decode does not clear.
    id = add_pp_job("pp timed", 2, 4096, 64, 0, 1, 1, KindChain, PpTimedLane, 3, 16, 63,
                    WantFailedAgain, FaultNone, 0, 1'b1, BusFast);
    jobs[id].timed = 1'b1;
    plan[plan.size()-1].timed = 1'b1;
    pp_timed_planned++;
  endtask

  // Errors after a rescue, in the count pass and in the output pass. They are planned after
  // every other case, so the draws of the others stay as they were.
  task automatic plan_pp_errors();
    void'(add_pp_job("pp count read error", 1, 4096, 64, 0, 1, 1, KindHard, BerPp, 3, 16, 30,
                     WantRescued, FaultReadErrorCount, 1));
    void'(add_pp_job("pp write error", 0, 4096, 64, 0, 1, 1, KindHard, BerPpHighRate, 3, 16, 30,
                     WantRescued, FaultWriteError));
  endtask

  // PARITY CHAIN
  // One chain on a clean rate-0.890 sector leaves a single unsatisfied check. The model gives
  // the outcome, and a stage that it expects to fail is held to the release bound.
  localparam int ChainLane = 0;

  function automatic void add_chain_job(input string name, input int lane, input int cap);
    int id;
    id = add_job(name, 1, 4096, 64, 0, 1, 1, KindChain, lane, cap);
    check(jobs[id].len > 0 && tb_ms_expect(id, ExpInputWeight) == 1,
          $sformatf("job %0d (%s): the chain at lane %0d gives image length %0d and %0d unsatisfied checks",
                    id, name, lane, jobs[id].len, tb_ms_expect(id, ExpInputWeight)));
    $display("job %0d %s: lane %0d cap %0d, the model expects converged %0d after %0d iterations, syndrome weight %0d",
             id, name, lane, cap, tb_ms_expect(id, ExpConverged), tb_ms_expect(id, ExpIterations),
             tb_ms_expect(id, ExpWeight));
    if (tb_ms_expect(id, ExpConverged) == 0) begin
      jobs[id].timed = 1'b1;
      plan[plan.size()-1].timed = 1'b1;
      timed_planned++;
    end
  endfunction

  task automatic plan_chain();
    add_chain_job("chain", ChainLane, int'(MS_ITER_CAP_RESET));
    add_chain_job("chain cap 5", ChainLane, 5);
    add_chain_job("chain drawn lane", rand_range(0, 255), int'(MS_ITER_CAP_RESET));
  endtask

  // XOR JOBS
  // Plans one XOR job: its sources go to memory at once, and the C side keeps their XOR and
  // its CRC. crc_mode 0 gives the command the right CRC, 1 a wrong one.
  function automatic int add_xor_job(input string name, input int s, input int m, input int nsrc,
                                     input bit check_crc, input int crc_mode,
                                     input fault_e fault = FaultNone, input int arg = 0,
                                     input bus_e bus = BusRandom, input bit dst_on_source = 1'b0);
    job_t job;
    longint unsigned base;
    int lines;
    if (next_id >= MaxJobs) $fatal(1, "more than %0d stages planned", MaxJobs);
    job.id = next_id;
    job.img = '0;
    job.llr = '0;
    job.kind = 0;
    job.noise = 0;
    job.cap = 0;
    job.offset = 0;
    job.p = 0;
    job.nimg = 0;
    job.wait_idle = 1'b0;
    job.timed = 1'b0;
    job.alone = 1'b0;
    job.timed_xor = 1'b0;
    next_id++;
    job.addr_id = job.id;
    job.name = name;
    job.is_xor = 1'b1;
    job.slot = job.id % SLOTS;
    job.s = s;
    job.m = m;
    job.stage = StageXor;
    job.nsrc = nsrc;
    job.check_crc = check_crc;
    job.len = s + m;
    job.beats = (s + m + 31) / 32;
    job.fault = fault;
    job.arg = arg;
    job.bus = bus;
    job.no_gap = (bus == BusFast);
    job.bad_image = -1;
    tb_xor_new_job(job.id, s + m, nsrc, seed);
    job.crc = 32'(tb_xor_crc(job.id));
    if (crc_mode != 0) job.crc = ~job.crc;

    base = job_base(job.id);
    for (int k = 0; k < nsrc; k++) begin
      job.src[k] = base + SourceStride * 64'(k) + 64'(32 * rand_range(0, 60));
    end
    job.list = base + XorListOffset + 64'(32 * rand_range(0, 15));
    job.dst = dst_on_source ? job.src[0] : base + XorDstOffset;
    job.img[0] = job.src[0];

    if (fault == FaultBadList) begin
      job.bad_image = rand_range(1, nsrc - 1);
      case (arg)
        0: job.src[job.bad_image] += 64'(8 * rand_range(1, 3));
        1: job.src[job.bad_image] |= 64'h1 << rand_range(40, 63);
        default: job.src[job.bad_image] = AddrTop - 64'(32 * job.beats) + 64'(32);
      endcase
    end
    // A source that ends exactly at 2^40 is legal
    if (fault == FaultListEdge) begin
      job.src[rand_range(1, nsrc - 1)] = AddrTop - 64'(32 * job.beats);
    end

    for (int k = 0; k < nsrc; k++) begin
      if (k == job.bad_image) continue;
      for (int beat = 0; beat < job.beats; beat++) begin
        line_t line;
        for (int w = 0; w < AXI_DATA_W / 32; w++) begin
          line[32*w+:32] = 32'(tb_xor_source_word(k, 8 * beat + w));
        end
        mem_data[addr_t'(job.src[k]/BEAT_BYTES)+addr_t'(beat)] = line;
        mem_mask[addr_t'(job.src[k]/BEAT_BYTES)+addr_t'(beat)] = '1;
      end
    end
    // Entries past NSRC - 2 in the last list beat would fail every check.
    lines = (nsrc + 2) / 4;
    for (int b = 0; b < lines; b++) begin
      line_t line;
      for (int e = 0; e < 4; e++) begin
        int j;
        j = 4 * b + e + 1;
        if (j < nsrc) line[64*e+:64] = job.src[j];
        else line[64*e+:64] = {32'hDEAD_0000 | 32'(e), 32'h0000_0013};
      end
      mem_data[addr_t'(job.list/BEAT_BYTES)+addr_t'(b)] = line;
      mem_mask[addr_t'(job.list/BEAT_BYTES)+addr_t'(b)] = '1;
    end

    if (fault == FaultReadError) begin
      longint unsigned at;
      // arg: failing source, or -1 - b for list beat b
      if (arg < 0) at = job.list + 64'(32 * (-1 - arg));
      else at = job.src[arg] + 64'(32 * rand_range(0, job.beats - 1));
      err_ranges.push_back('{write: 1'b0, base: addr_t'(at), limit: addr_t'(at + 32),
                             resp: (rand_range(0, 1) != 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR});
    end
    if (fault == FaultWriteError) begin
      longint unsigned at;
      at = job.dst + 64'(32 * rand_range(0, job.beats - 1));
      err_ranges.push_back('{write: 1'b1, base: addr_t'(at), limit: addr_t'(at + 32),
                             resp: (rand_range(0, 1) != 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR});
    end
    jobs[job.id] = job;
    plan.push_back(job);
    planned++;
    return job.id;
  endfunction

  function automatic int xor_list_beats(input int nsrc);
    return (nsrc + 2) / 4;
  endfunction

  task automatic plan_xor();
    int id;
    // Source counts and sizes, S + M both a multiple of 32 and not
    void'(add_xor_job("xor 1", 512, 0, 1, 1'b1, 0));
    void'(add_xor_job("xor 1 tail", 1024, 8, 1, 1'b1, 0));
    void'(add_xor_job("xor 2", 512, 24, 2, 1'b1, 0));
    void'(add_xor_job("xor 2", 2048, 64, 2, 1'b0, 1));
    void'(add_xor_job("xor 5", 2048, 40, 5, 1'b1, 0));
    void'(add_xor_job("xor 5 mismatch", 1536, 16, 5, 1'b1, 1));
    void'(add_xor_job("xor 6", 3584, 56, 6, 1'b1, 0, FaultNone, 0, BusFast));
    void'(add_xor_job("xor 9", 4096, 32, 9, 1'b0, 0, FaultNone, 0, BusFast));
    void'(add_xor_job("xor 64", 4096, 64, 64, 1'b1, 0));
    void'(add_xor_job("xor 64 unchecked", 4096, 48, 64, 1'b0, 1));
    void'(add_xor_job("xor 64 mismatch", 512, 8, 64, 1'b1, 1, FaultNone, 0, BusFast));
    void'(add_xor_job("xor 3 onto source 0", 2560, 48, 3, 1'b1, 0, FaultNone, 0, BusRandom, 1'b1));
    void'(add_xor_job("xor stalled bus", 1024, 24, 7, 1'b1, 0, FaultNone, 0, BusStall));
    void'(add_xor_job("xor legal edge", 2048, 8, 4, 1'b1, 0, FaultListEdge));

    // Read errors on a middle source and on list beats 0 and 1
    void'(add_xor_job("xor read error", 2048, 24, 7, 1'b1, 0, FaultReadError, rand_range(1, 5)));
    void'(add_xor_job("xor list error 0", 1024, 0, 3, 1'b1, 0, FaultReadError, -1));
    void'(add_xor_job("xor list error 1", 1024, 16, 10, 1'b1, 0, FaultReadError, -2));

    // Bad entries: misaligned, a bit in 63:40, the buffer ending above 2^40
    for (int variant = 0; variant < 3; variant++) begin
      void'(add_xor_job("xor bad entry", 512 * rand_range(1, 8), 8 * rand_range(0, 8),
                        rand_range(2, 12), 1'b1, 0, FaultBadList, variant));
    end
    void'(add_xor_job("xor write error", 3072, 8, 3, 1'b1, 0, FaultWriteError));

    // An abort with reads in flight, then a decode stage at once; an abort during the
    // output pass, which comes too late
    void'(add_xor_job("xor abort input", 4096, 64, 12, 1'b1, 0, FaultAbortInput, 0, BusSlow));
    void'(add_job("after xor abort", 1, 4096, 64, 0, 2, 3, KindVt, SigmaSoft, 30));
    void'(add_xor_job("xor abort output", 4096, 64, 5, 1'b1, 0, FaultAbortOutput, 0, BusSlow));
    void'(add_xor_job("xor abort input fast", 1024, 40, 20, 1'b1, 1, FaultAbortInput, 0,
                      BusFast));
    void'(add_job("after xor abort", 0, 512, 0, 0, 1, 1, KindHard, BerGood, 30, FaultNone, 0,
                  BusFast));
    void'(add_xor_job("xor after decode", 1536, 24, 4, 1'b1, 0, FaultNone, 0, BusFast));
    void'(add_xor_job("xor abort at start", 2048, 8, 9, 1'b1, 0, FaultAbortRandom, 0, BusSlow));
    void'(add_xor_job("xor abort early", 4096, 0, 3, 1'b1, 0, FaultAbortRandom, 40, BusFast));
    id = add_job("decode after xor", 2, 2048, 16, 64, 2, 4, KindVt, SigmaSoft, 30, FaultNone, 0,
                 BusFast);
  endtask

  task automatic plan_xor_random(input int count);
    for (int k = 0; k < count; k++) begin
      int roll;
      int nsrc;
      fault_e fault;
      int arg;
      nsrc = (rand_range(0, 3) == 0) ? rand_range(33, 64) : rand_range(1, 16);
      roll = rand_range(0, 9);
      fault = FaultNone;
      arg = 0;
      if (roll == 0) begin
        fault = FaultAbortRandom;
        arg = rand_range(0, 3000);
      end else if (roll == 1 && nsrc > 1) begin
        fault = FaultBadList;
        arg = rand_range(0, 2);
      end else if (roll == 2) begin
        fault = FaultReadError;
        arg = rand_range(0, nsrc - 1);
      end else if (roll == 3) begin
        fault = FaultWriteError;
      end
      void'(add_xor_job("xor random", 512 * rand_range(1, 8), 8 * rand_range(0, 8), nsrc,
                        rand_range(0, 1) != 0, rand_range(0, 3) == 0 ? 1 : 0, fault, arg,
                        bus_e'(rand_range(0, 2))));
    end
  endtask

  // Engine time at a fixed read latency, each job alone on the bus
  task automatic plan_xor_timed(input int latency);
    int sizes[4][3] = '{'{64, 4096, 64}, '{1, 512, 0}, '{5, 2048, 24}, '{16, 4096, 64}};
    foreach (sizes[i]) begin
      int id;
      id = add_xor_job("xor timed", sizes[i][1], sizes[i][2], sizes[i][0], 1'b1, 0, FaultNone,
                       latency, BusTimed);
      foreach (plan[p]) begin
        if (plan[p].id == id) begin
          plan[p].alone = 1'b1;
          plan[p].timed_xor = 1'b1;
          plan[p].wait_idle = 1'b1;
        end
      end
      jobs[id].alone = 1'b1;
      jobs[id].timed_xor = 1'b1;
      jobs[id].wait_idle = 1'b1;
      xor_timed_planned++;
    end
  endtask

  // BUS SETTINGS
  function automatic void set_bus(input bus_e bus);
    aw_wait_pct = (bus == BusTimed) ? 0 : 50;
    case (bus)
      BusTimed: begin
        read_latency = timed_latency;
        read_jitter = 0;
        write_latency = 2;
        write_jitter = 0;
        ar_ready_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        r_valid_pct = 100;
        b_valid_pct = 100;
      end
      BusFast: begin
        read_latency = 6;
        read_jitter = 0;
        write_latency = 2;
        write_jitter = 0;
        ar_ready_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        r_valid_pct = 100;
        b_valid_pct = 100;
      end
      BusSlow: begin
        read_latency = 150;
        read_jitter = 60;
        write_latency = 40;
        write_jitter = 40;
        ar_ready_pct = 40;
        aw_ready_pct = 40;
        w_ready_pct = 50;
        r_valid_pct = 50;
        b_valid_pct = 50;
      end
      BusStall: begin
        read_latency = 400;
        read_jitter = 200;
        write_latency = 200;
        write_jitter = 100;
        ar_ready_pct = 10;
        aw_ready_pct = 10;
        w_ready_pct = 15;
        r_valid_pct = 15;
        b_valid_pct = 10;
      end
      default: begin
        read_latency = 20;
        read_jitter = 30;
        write_latency = 4;
        write_jitter = 20;
        ar_ready_pct = 70;
        aw_ready_pct = 70;
        w_ready_pct = 75;
        r_valid_pct = 80;
        b_valid_pct = 70;
      end
    endcase
  endfunction

  // COMMAND DRIVER
  // Every driver assigns its outputs once a cycle, after the clock edge.
  function automatic dgn_ms_cmd_t make_cmd(input job_t job);
    dgn_ms_cmd_t value;
    value.tag = TAG_W'(job.addr_id);
    value.slot = SLOT_W'(job.slot);
    // From the model, because a reset of the engine also clears the table's SLOT_CFG while
    // its register files keep the matrix.
    value.code = dgn_slot_cfg_t'({MB_W'(tb_ms_code_cfg(job.slot)),
                                  ROW_W'(tb_ms_code_cfg(job.slot) >> 8),
                                  SHIFT_W'(tb_ms_code_cfg(job.slot) >> 16)});
    value.geom.size = SIZE_W'(job.s / 512 - 1);
    value.geom.mq = MQ_W'(job.m / 8);
    value.geom.pq = PQ_W'(job.p / 8);
    value.stage = dgn_stage_e'(job.stage);
    value.nimg = NIMG_W'(job.nimg);
    value.img0 = AXI_ADDR_W'(job.img[0]);
    value.imglist = AXI_ADDR_W'(job.list);
    value.dst = AXI_ADDR_W'(job.dst);
    value.crc = job.crc;
    value.llr = job.llr;
    value.cap = ITER_W'(job.cap);
    value.offset = MS_OFFSET_W'(job.offset);
    value.nsrc = '0;
    value.check = 1'b0;
    value.pp = job.pp;
    value.pp_wmax = PP_WEIGHT_W'(job.pp_wmax);
    value.pp_cap = ITER_W'(job.pp_cap);
    // An XOR job's slot, code, LLR table, cap, offset, NIMG and PQ mean nothing.
    if (job.is_xor) begin
      value.slot = SLOT_W'(job.id);
      value.code = dgn_slot_cfg_t'(18'(job.id * 7919));
      value.geom.pq = PQ_W'(job.id * 5);
      value.nimg = NIMG_W'(job.id);
      value.nsrc = SRC_COUNT_W'(job.nsrc);
      value.check = job.check_crc;
      value.imglist = AXI_ADDR_W'(job.list);
      value.img0 = AXI_ADDR_W'(job.src[0]);
      value.llr = 32'(job.id) * 32'h9E37_79B9;
      value.cap = ITER_W'(job.id);
      value.offset = MS_OFFSET_W'(job.id);
      value.pp = 1'b1;
      value.pp_wmax = PP_WEIGHT_W'(PP_LIST);
    end
    return value;
  endfunction

  function automatic void mark_sent(input job_t job);
    track_t entry;
    entry = '{default: 0};
    entry.sent = 1'b1;
    entry.cmd_cycle = cycles;
    entry.accept_cycle = -1;
    entry.first_rd_cycle = -1;
    entry.input_done_cycle = -1;
    entry.first_wr_cycle = -1;
    entry.rsp_cycle = -1;
    entry.abort_cycle = -1;
    entry.commit_cycle = -1;
    entry.r_min = -1;
    entry.reread_start = -1;
    entry.input_beats = job.beats * ((job.stage == 2) ? job.nimg : 1)
        + ((job.stage == 2 && job.nimg > 1) ? 1 : 0);
    if (job.is_xor) begin
      entry.input_beats = job.beats * job.nsrc + xor_list_beats(job.nsrc);
      if (job.fault == FaultListEdge) active_by_addr[EdgeAddrId] = job.id;
      if (job.bus == BusTimed) timed_latency = job.arg;
    end
    track[job.id] = entry;
    active_by_addr[job.addr_id] = job.id;
    active_by_addr[job.id] = job.id;
    if (job.fault == FaultReset || job.fault == FaultResetOutput || job.fault == FaultResetRandom) begin
      reset_held = 1'b1;
    end
    sent.push_back(job);
    set_bus(job.bus);
  endfunction

  int presented_id = -1;  // job on the command port
  int idle_hold = 0;  // no command before this cycle

  initial begin
    int gap;
    cmd_valid = 1'b0;
    cmd       = '0;
    gap       = 0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        cmd_valid <= 1'b0;
        gap = 0;
      end else if (!(cmd_valid && !cmd_ready)) begin
        logic send;
        send = 1'b0;
        if (cmd_valid && presented_id >= 0) begin
          track[presented_id].accept_cycle = cycles;
          if (jobs[presented_id].fault == FaultAbortRandom) begin
            abort_id  = presented_id;
            abort_due = cycles + jobs[presented_id].arg;
          end
          if (jobs[presented_id].fault == FaultResetRandom) begin
            reset_due = cycles + jobs[presented_id].arg;
          end
          presented_id = -1;
        end
        if (gap > 0) begin
          gap--;
        end else if (plan.size() != 0 && reset_due < 0 && !reset_held && cycles >= idle_hold
                     && !(plan[0].wait_idle && sent.size() != 0)
                     && !(sent.size() != 0 && sent[sent.size()-1].alone)) begin
          job_t job;
          job = plan.pop_front();
          cmd <= make_cmd(job);
          mark_sent(job);
          presented_id = job.id;
          send = 1'b1;
          gap = job.no_gap ? 0 : rand_range(0, gap_max);
        end
        cmd_valid <= send;
      end
    end
  end

  // RESPONSE READY AND ABORTS
  int rsp_hold = 0;

  initial begin
    rsp_ready       = 1'b0;
    abort_tag_valid = 1'b0;
    abort_tag       = '0;
    forever begin
      logic pulse;
      @(posedge clk);
      pulse = 1'b0;
      if (!rst_n) begin
        rsp_ready       <= 1'b0;
        abort_tag_valid <= 1'b0;
        continue;
      end
      if (abort_id >= 0 && cycles >= abort_due) begin
        // A stage that has answered or was cut by reset is not aborted any more
        if (track.exists(abort_id) && track[abort_id].rsp_cycle < 0) begin
          pulse = 1'b1;
          abort_tag <= TAG_W'(jobs[abort_id].addr_id);
          track[abort_id].abort_cycle = cycles;
        end
        abort_id = -1;
      end else if (sent.size() != 0 && $urandom_range(63) == 0) begin
        // A tag that no job in flight holds must change nothing
        pulse = 1'b1;
        abort_tag <= TAG_W'(sent[0].addr_id + TAGS / 2);
      end else if (sent.size() == 0 && plan.size() != 0 && $urandom_range(7) == 0) begin
        // Nor may an abort seen while idle reach the next stage with that tag. The command
        // waits two cycles, because an abort in the cycle of its acceptance may go either way.
        pulse = 1'b1;
        abort_tag <= TAG_W'(plan[0].addr_id);
        idle_hold = cycles + 2;
      end
      abort_tag_valid <= pulse;
      // Now and then the response waits for a long time
      if (rsp_hold > 0) begin
        rsp_hold--;
        rsp_ready <= 1'b0;
      end else if (rsp_valid && !rsp_ready && $urandom_range(15) == 0) begin
        rsp_hold = rand_range(20, 300);
        rsp_ready <= 1'b0;
      end else begin
        rsp_ready <= ($urandom_range(3) != 0);
      end
    end
  end

  // CODE TABLE LOAD AND ENABLE
  // The table has no reset image, so each slot gets the model's default matrix through the
  // register request port before its enable.
  task automatic table_write(input dgn_ct_kind_e kind, input int slot, input int col,
                             input int group, input logic [31:0] data);
    int unsigned wait_cycles = 0;
    @(posedge clk);
    ct_req_valid <= 1'b1;
    ct_req <= '{write: 1'b1, kind: kind, slot: SLOT_W'(slot), col: COL_W'(col),
                group: 2'(group), wdata: data};
    @(posedge clk);
    ct_req_valid <= 1'b0;
    while (!ct_rsp_valid && wait_cycles < 1000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (!ct_rsp_valid || ct_rsp.err) begin
      $error("code table write of slot %0d column %0d group %0d failed", slot, col, group);
      errors++;
    end
  endtask

  task automatic enable_slots();
    ct_req_valid <= 1'b0;
    for (int slot = 0; slot < 3; slot++) begin
      table_write(CT_CFG, slot, 0, 0, 32'(tb_ms_code_cfg(slot)));
      for (int col = 0; col < KB; col++) begin
        for (int group = 0; group < GROUPS; group++) begin
          table_write(CT_WINDOW, slot, col, group, 32'(tb_ms_code_word(slot, col, group)));
        end
      end
      table_write(CT_CTRL, slot, 0, 0, 32'h1);
    end
    repeat (4 * KB) @(posedge clk);
    for (int slot = 0; slot < 3; slot++) begin
      if (!slot_status[slot].enabled) begin
        $error("slot %0d not enabled after its load: status %p", slot, slot_status[slot]);
        errors++;
      end
    end
  endtask

  // MONITOR
  function automatic int job_at(input longint unsigned addr);
    int addr_id;
    addr_id = int'(addr >> AddrJobShift) - 1;
    if (addr >> 40 != 0 || !active_by_addr.exists(addr_id)) return -1;
    return active_by_addr[addr_id];
  endfunction

  function automatic bit inside_range(input longint unsigned lo, input longint unsigned hi,
                                      input longint unsigned range_lo,
                                      input longint unsigned range_hi);
    return lo >= range_lo && hi <= range_hi;
  endfunction

  function automatic void on_rd_req(input dgn_xfer_t xfer);
    int id;
    longint unsigned lo;
    longint unsigned hi;
    bit ok;
    lo = 64'(xfer.addr);
    hi = lo + 64'(32 * int'(xfer.beats));
    id = job_at(lo);
    check(xfer.beats != 0 && xfer.addr[4:0] == 0,
          $sformatf("read request at %h of %0d beats", xfer.addr, xfer.beats));
    if (id < 0) begin
      fail($sformatf("read request at %h outside every job", xfer.addr));
      return;
    end
    if (jobs[id].is_xor) begin
      xor_read_request(id, xfer);
      return;
    end
    ok = inside_range(lo, hi, jobs[id].img[0], jobs[id].img[0] + 64'(32 * jobs[id].beats));
    if (jobs[id].stage == 2) begin
      if (jobs[id].nimg > 1) ok |= inside_range(lo, hi, jobs[id].list, jobs[id].list + 32);
      for (int k = 1; k < jobs[id].nimg; k++) begin
        if (k != jobs[id].bad_image) begin
          ok |= inside_range(lo, hi, jobs[id].img[k], jobs[id].img[k] + 64'(32 * jobs[id].beats));
        end
      end
    end
    check(ok, $sformatf("job %0d (%s, stage %0d): read of %0d beats at %h outside its images",
                        id, jobs[id].name, jobs[id].stage, xfer.beats, xfer.addr));
    track[id].rd_beats_req += int'(xfer.beats);
    rd_xfers.push_back('{id: id, addr: lo, beats: int'(xfer.beats), done: 0});
  endfunction

  // The sources in order, with list beat b requested before source 4b + 1 needs it, none
  // past the bad entry and no list beat that holds no entry in use.
  function automatic void xor_read_request(input int id, input dgn_xfer_t xfer);
    job_t job;
    int j;
    int b;
    job = jobs[id];
    j = track[id].next_src;
    b = track[id].next_list;
    // An abort stops every request the client has not yet taken
    check(track[id].abort_cycle < 0 || track[id].commit_cycle >= 0
          || cycles <= track[id].abort_cycle + 3,
          $sformatf("job %0d (%s): read request at %h %0d cycles after the abort", id, job.name,
                    xfer.addr, cycles - track[id].abort_cycle));
    if (xfer.beats == 1) begin
      check(64'(xfer.addr) == job.list + 64'(32 * b) && b < xor_list_beats(job.nsrc),
            $sformatf("job %0d (%s): list read at %h, expected beat %0d of %0d at %h", id,
                      job.name, xfer.addr, b, xor_list_beats(job.nsrc), job.list + 64'(32 * b)));
      track[id].next_list++;
    end else begin
      check(j < job.nsrc && j != job.bad_image && int'(xfer.beats) == job.beats
            && 64'(xfer.addr) == job.src[j] && (j == 0 || (j - 1) / 4 < b),
            $sformatf("job %0d (%s): read of %0d beats at %h, expected source %0d of %0d at %h (%0d beats) after list beat %0d",
                      id, job.name, xfer.beats, xfer.addr, j, job.nsrc, job.src[j], job.beats,
                      (j - 1) / 4));
      track[id].next_src++;
    end
    track[id].rd_beats_req += int'(xfer.beats);
    rd_xfers.push_back('{id: id, addr: 64'(xfer.addr), beats: int'(xfer.beats), done: 0});
  endfunction

  function automatic void on_rd_beat(input dgn_rbeat_t beat);
    int id;
    if (rd_xfers.size() == 0) begin
      fail("read beat with no transfer outstanding");
      return;
    end
    id = rd_xfers[0].id;
    rd_xfers[0].done++;
    check(beat.last == (rd_xfers[0].done == rd_xfers[0].beats),
          $sformatf("job %0d: read beat %0d of %0d with last %0d", id, rd_xfers[0].done,
                    rd_xfers[0].beats, beat.last));
    if (rd_xfers[0].done == rd_xfers[0].beats) void'(rd_xfers.pop_front());
    if (track[id].first_rd_cycle < 0) track[id].first_rd_cycle = cycles;
    track[id].rd_beats_got++;
    if (track[id].rd_beats_got == track[id].input_beats) begin
      track[id].input_done_cycle = cycles;
      if (jobs[id].fault == FaultAbortDecode) begin
        abort_id  = id;
        abort_due = cycles + jobs[id].arg;
      end
      if (jobs[id].fault == FaultReset) reset_due = cycles + jobs[id].arg;
      if (jobs[id].fault == FaultReadErrorCount && jobs[id].arg == 0) begin
        err_ranges.push_back('{write: 1'b0, base: addr_t'(jobs[id].img[0]),
                               limit: addr_t'(jobs[id].img[0] + 32), resp: AXI_RESP_SLVERR});
      end
    end
    if (jobs[id].fault == FaultReadErrorCount && jobs[id].arg == 1
        && track[id].rd_beats_got == 2 * track[id].input_beats) begin
      err_ranges.push_back('{write: 1'b0, base: addr_t'(jobs[id].img[0]),
                             limit: addr_t'(jobs[id].img[0] + 32), resp: AXI_RESP_SLVERR});
    end
    if (jobs[id].fault == FaultAbortCount && track[id].first_wr_cycle >= 0) begin
      track[id].count_beats++;
      if (track[id].count_beats == 2) begin
        abort_id  = id;
        abort_due = cycles;
      end
    end
    if (jobs[id].fault == FaultAbortInput && track[id].rd_beats_got == 3) begin
      abort_id  = id;
      abort_due = cycles + rand_range(0, 20);
    end
  endfunction

  function automatic void on_wr_req(input dgn_xfer_t xfer);
    int id;
    longint unsigned lo;
    longint unsigned hi;
    lo = 64'(xfer.addr);
    hi = lo + 64'(32 * int'(xfer.beats));
    id = job_at(lo);
    if (id < 0 || lo < jobs[id].dst) begin
      fail($sformatf("write request at %h outside every destination", xfer.addr));
      return;
    end
    check(xfer.beats != 0 && xfer.addr[4:0] == 0 && inside_range(lo, hi, jobs[id].dst,
          jobs[id].dst + 64'((jobs[id].s + jobs[id].m + 31) / 32 * 32)),
          $sformatf("job %0d: write of %0d beats at %h outside its destination", id, xfer.beats,
                    xfer.addr));
    if (track[id].first_wr_cycle < 0) track[id].first_wr_cycle = cycles;
    if (jobs[id].is_xor) begin
      check(track[id].commits == 1,
            $sformatf("job %0d (%s): write with %0d commits", id, jobs[id].name,
                      track[id].commits));
    end
    track[id].wr_xfers++;
    wr_rsp_owner.push_back(id);
    track[id].wr_beats_req += int'(xfer.beats);
    wr_xfers.push_back('{id: id, addr: lo, beats: int'(xfer.beats), done: 0});
    if (jobs[id].fault == FaultAbortOutput && track[id].wr_xfers == 1) begin
      abort_id  = id;
      abort_due = cycles;
    end
    if (jobs[id].fault == FaultResetOutput && track[id].wr_xfers == 1) reset_due = cycles;
  endfunction

  function automatic void on_wr_beat(input dgn_wbeat_t beat);
    int id;
    longint unsigned at;
    longint unsigned end_at;
    logic [AXI_STRB_W-1:0] strb;
    if (wr_xfers.size() == 0) begin
      fail("write beat with no transfer outstanding");
      return;
    end
    id = wr_xfers[0].id;
    at = wr_xfers[0].addr + 64'(32 * wr_xfers[0].done);
    end_at = jobs[id].dst + 64'(jobs[id].s + jobs[id].m);
    for (int k = 0; k < AXI_STRB_W; k++) strb[k] = (at + 64'(k) < end_at);
    wr_xfers[0].done++;
    check(beat.strb == strb && beat.last == (wr_xfers[0].done == wr_xfers[0].beats),
          $sformatf("job %0d: write beat at %h with strobes %h last %0d, expected %h last %0d",
                    id, at, beat.strb, beat.last, strb, wr_xfers[0].done == wr_xfers[0].beats));
    if (wr_xfers[0].done == wr_xfers[0].beats) void'(wr_xfers.pop_front());
    track[id].wr_beats_got++;
  endfunction

  // Columns that the model's count includes in E, for the view build allowance
  function automatic int release_bound(input job_t job);
    return job.cap * 2 * (tb_ms_expect(job.id, ExpEdges) + MS_ROW_BOUND * mb_of(job.slot)) + 256;
  endfunction

  function automatic int pp_release_bound(input job_t job);
    return (job.cap + job.pp_cap + 1) * 2 * (tb_ms_expect(job.id, ExpEdges)
        + MS_ROW_BOUND * mb_of(job.slot)) + 512;
  endfunction

  function automatic int build_allowance(input job_t job);
    return 2 * ((job.s + job.m + 31) / 32 + mb_of(job.slot)) + 16;
  endfunction

  function automatic void check_destination(input job_t job);
    int bad;
    int unwritten;
    int first_bad;
    bad = 0;
    unwritten = 0;
    first_bad = -1;
    for (int b = 0; b < job.s + job.m; b++) begin
      addr_t line;
      int lane;
      logic [7:0] got;
      line = addr_t'((job.dst + 64'(b)) / 32);
      lane = int'((job.dst + 64'(b)) % 32);
      if (!mem_mask.exists(line) || !mem_mask[line][lane]) begin
        unwritten++;
        if (first_bad < 0) first_bad = b;
        continue;
      end
      got = mem_data[line][8*lane+:8];
      if (int'(got) != tb_ms_out_byte(job.id, b)) begin
        bad++;
        if (first_bad < 0) first_bad = b;
      end
    end
    check(bad == 0 && unwritten == 0,
          $sformatf("job %0d (%s): %0d bytes differ from the model and %0d unwritten, first at byte %0d (column %0d)",
                    job.id, job.name, bad, unwritten, first_bad, first_bad / 32));
  endfunction

  function automatic void check_xor_destination(input job_t job);
    int bad;
    int unwritten;
    int first_bad;
    bad = 0;
    unwritten = 0;
    first_bad = -1;
    for (int b = 0; b < job.s + job.m; b++) begin
      addr_t line;
      int lane;
      line = addr_t'((job.dst + 64'(b)) / 32);
      lane = int'((job.dst + 64'(b)) % 32);
      if (!mem_mask.exists(line) || !mem_mask[line][lane]) begin
        unwritten++;
        if (first_bad < 0) first_bad = b;
      end else if (int'(mem_data[line][8*lane+:8]) != tb_xor_out_byte(job.id, b)) begin
        bad++;
        if (first_bad < 0) first_bad = b;
      end
    end
    check(bad == 0 && unwritten == 0,
          $sformatf("job %0d (%s): %0d bytes differ from the XOR of the sources and %0d unwritten, first at byte %0d",
                    job.id, job.name, bad, unwritten, first_bad));
  endfunction

  function automatic void on_xor_rsp(input job_t job, input track_t state, input dgn_job_rsp_t got);
    dgn_status_e expected;
    dgn_status_e normal;
    bit either;
    logic [31:0] crc;
    crc = 32'(tb_xor_crc(job.id));
    if (job.fault == FaultBadList) normal = ST_BAD_DESC;
    else if (job.fault == FaultReadError) normal = ST_READ_ERROR;
    else if (job.fault == FaultWriteError) normal = ST_WRITE_ERROR;
    else if (!job.check_crc || crc == job.crc) normal = ST_OK;
    else normal = ST_CRC_MISMATCH;
    // The driver raises the abort one cycle before the engine sees it. An abort seen before
    // the commit cycle aborts the job, one seen with or after it is late.
    expected = normal;
    either = 1'b0;
    if (state.abort_cycle >= 0 && normal != ST_BAD_DESC) begin
      if (state.commit_cycle < 0 || state.abort_cycle + 1 < state.commit_cycle - 1) begin
        expected = ST_ABORTED;
      end else if (state.abort_cycle + 1 <= state.commit_cycle + 1) begin
        either = 1'b1;
      end
    end
    if (either && got.status == ST_ABORTED) expected = ST_ABORTED;
    // An abort seen in the cycle the response was decided may go either way
    if (expected == ST_ABORTED && state.rsp_cycle - state.abort_cycle <= 1 && got.status == normal) begin
      expected = normal;
    end
    if (expected == ST_ABORTED) aborts_effective++;
    check(got.status == expected,
          $sformatf("job %0d (%s, S %0d M %0d, %0d sources, check %0d): status %s, expected %s",
                    job.id, job.name, job.s, job.m, job.nsrc, job.check_crc, got.status.name(),
                    expected.name()));
    status_count[int'(got.status)]++;
    $display("%8d job %0d %s: S %0d M %0d sources %0d check %0d, %s, %0d cycles, %0d read beats, %0d write beats",
             cycles, job.id, job.name, job.s, job.m, job.nsrc, job.check_crc, got.status.name(),
             state.rsp_cycle - state.accept_cycle, state.rd_beats_got, state.wr_beats_got);

    if (expected == ST_OK || expected == ST_CRC_MISMATCH) begin
      check(got.iterations == 0 && got.corrected == 0 && got.synd_weight == 0 && got.crc == crc,
            $sformatf("job %0d (%s): iterations %0d corrected %0d syndrome %0d crc %h, expected 0 0 0 %h",
                      job.id, job.name, got.iterations, got.corrected, got.synd_weight, got.crc,
                      crc));
      check_xor_destination(job);
    end else begin
      check(got.iterations == 0 && got.corrected == 0 && got.synd_weight == 0 && got.crc == 0,
            $sformatf("job %0d (%s): %s with iterations %0d corrected %0d syndrome %0d crc %h",
                      job.id, job.name, got.status.name(), got.iterations, got.corrected,
                      got.synd_weight, got.crc));
    end

    // One commit exactly when the output pass ran, and writes only after it
    check(state.commits == ((expected == ST_OK || expected == ST_CRC_MISMATCH
                             || expected == ST_WRITE_ERROR) ? 1 : 0),
          $sformatf("job %0d (%s): %0d commits for status %s", job.id, job.name, state.commits,
                    expected.name()));
    check(state.commits == 1 || state.wr_xfers == 0,
          $sformatf("job %0d (%s): %0d write transfers for status %s", job.id, job.name,
                    state.wr_xfers, expected.name()));
    check(state.rd_beats_got == state.rd_beats_req && state.wr_rsps == state.wr_xfers
          && state.wr_beats_got == state.wr_beats_req,
          $sformatf("job %0d (%s): response with %0d of %0d read beats, %0d of %0d write beats and %0d of %0d write responses",
                    job.id, job.name, state.rd_beats_got, state.rd_beats_req, state.wr_beats_got,
                    state.wr_beats_req, state.wr_rsps, state.wr_xfers));
    // Every source up to the failing one was read, and none after it
    if (expected == ST_OK || expected == ST_CRC_MISMATCH || expected == ST_WRITE_ERROR) begin
      check(state.next_src == job.nsrc && state.next_list == xor_list_beats(job.nsrc),
            $sformatf("job %0d (%s): %0d sources and %0d list beats read of %0d and %0d",
                      job.id, job.name, state.next_src, state.next_list, job.nsrc,
                      xor_list_beats(job.nsrc)));
    end
    if (expected == ST_BAD_DESC) begin
      check(state.next_src <= job.bad_image,
            $sformatf("job %0d (%s): source %0d read past the bad entry of source %0d", job.id,
                      job.name, state.next_src - 1, job.bad_image));
    end

    if (job.timed_xor) begin
      int measured;
      int bound;
      int bursts_max;
      int bursts_per_source;
      // R is the memory's own latency, the shortest seen. A burst due while the previous one
      // still streams its beats sees a longer one.
      measured = state.rsp_cycle - state.accept_cycle;
      bound = (state.ar_bursts + 2) * (state.r_min + 24) + 2 * job.beats + 64;
      bursts_per_source = (job.beats + 15) / 16 + 1;
      bursts_max = job.nsrc * bursts_per_source + (job.nsrc - 1 + 3) / 4;
      check(state.ar_bursts <= bursts_max,
            $sformatf("job %0d: %0d read bursts, above %0d", job.id, state.ar_bursts, bursts_max));
      check(measured <= bound,
            $sformatf("job %0d (%0d sources, S+M %0d): engine time %0d cycles, bound %0d", job.id,
                      job.nsrc, job.s + job.m, measured, bound));
      xor_rows.push_back($sformatf("%6d %5d %4d %4d %4d %5d %8d %8d %6.1f%%", job.nsrc,
                                   job.s + job.m, job.beats, state.ar_bursts, state.r_min,
                                   state.r_max, measured, bound,
                                   100.0 * real'(measured) / real'(bound)));
      xor_timed_checks++;
    end
  endfunction

  function automatic void on_rsp(input dgn_job_rsp_t got);
    job_t job;
    track_t state;
    int converged;
    dgn_status_e expected;
    dgn_status_e normal;  // status without the abort
    bit writes_allowed;
    if (sent.size() == 0) begin
      fail($sformatf("response for tag %0d with no stage outstanding", got.tag));
      return;
    end
    job = sent.pop_front();
    state = track[job.id];
    answered++;
    // A stage that answered before its reset came releases the commands behind it
    if ((job.fault == FaultResetOutput || job.fault == FaultReset) && reset_due < 0) begin
      reset_held = 1'b0;
      $display("note: job %0d (%s) answered before its reset", job.id, job.name);
    end
    check(!$isunknown(got), $sformatf("job %0d: response has unknown bits", job.id));
    check(got.tag == TAG_W'(job.addr_id),
          $sformatf("job %0d: response tag %0d, expected %0d", job.id, got.tag, job.addr_id));
    if (job.is_xor) begin
      on_xor_rsp(job, state, got);
      return;
    end

    converged = tb_ms_expect(job.id, ExpConverged);
    if (job.fault == FaultBadList) normal = ST_BAD_DESC;
    else if (job.fault == FaultReadError) normal = ST_READ_ERROR;
    else if (job.fault == FaultReadErrorCount && job.arg == 0
             && (converged != 0 || tb_ms_expect(job.id, ExpPp) != 0))
      normal = ST_READ_ERROR;
    else if (job.fault == FaultReadErrorCount && job.arg == 1 && converged != 0
             && tb_ms_expect(job.id, ExpPp) != 0)
      normal = ST_READ_ERROR;
    else if (job.fault == FaultWriteError && converged != 0) normal = ST_WRITE_ERROR;
    else if (converged == 0) normal = ST_UNCORRECTABLE;
    else if (32'(tb_ms_expect(job.id, ExpCrcOut)) == job.crc) normal = ST_OK;
    else normal = ST_CRC_MISMATCH;
    expected = normal;
    if (state.abort_cycle >= 0) begin
      expected = ST_ABORTED;
      // An abort seen in the cycle the response was decided may go either way
      if (state.rsp_cycle - state.abort_cycle <= 1 && got.status == normal) expected = normal;
    end
    if (expected == ST_ABORTED) aborts_effective++;

    check(got.status == expected,
          $sformatf("job %0d (%s, slot %0d, S %0d M %0d P %0d, stage %0d, %0d images): status %s, expected %s",
                    job.id, job.name, job.slot, job.s, job.m, job.p, job.stage, job.nimg,
                    got.status.name(), expected.name()));
    status_count[int'(got.status)]++;
    $display("%8d job %0d %s: slot %0d S %0d M %0d P %0d stage %0d nimg %0d cap %0d, %s after %0d iterations, %0d cycles, %0d read beats, %0d write beats",
             cycles, job.id, job.name, job.slot, job.s, job.m, job.p, job.stage, job.nimg, job.cap,
             got.status.name(), got.iterations, cycles - state.accept_cycle, state.rd_beats_got,
             state.wr_beats_got);

    // Counts as the model gives them for the expected status
    if (expected == ST_OK || expected == ST_CRC_MISMATCH) begin
      check(int'(got.iterations) == tb_ms_expect(job.id, ExpIterations)
            && int'(got.corrected) == tb_ms_expect(job.id, ExpCorrected)
            && got.synd_weight == 0 && got.crc == 32'(tb_ms_expect(job.id, ExpCrcOut)),
            $sformatf("job %0d (%s): iterations %0d corrected %0d syndrome %0d crc %h, model %0d %0d 0 %h",
                      job.id, job.name, got.iterations, got.corrected, got.synd_weight, got.crc,
                      tb_ms_expect(job.id, ExpIterations), tb_ms_expect(job.id, ExpCorrected),
                      32'(tb_ms_expect(job.id, ExpCrcOut))));
      check_destination(job);
    end else if (expected == ST_UNCORRECTABLE) begin
      check(int'(got.iterations) == job.cap + tb_ms_expect(job.id, ExpPpIterations)
            && int'(got.iterations) == tb_ms_expect(job.id, ExpIterations) && got.corrected == 0
            && int'(got.synd_weight) == tb_ms_expect(job.id, ExpWeight) && got.crc == 0,
            $sformatf("job %0d (%s): iterations %0d corrected %0d syndrome %0d crc %h, model %0d 0 %0d 0",
                      job.id, job.name, got.iterations, got.corrected, got.synd_weight, got.crc,
                      tb_ms_expect(job.id, ExpIterations), tb_ms_expect(job.id, ExpWeight)));
    end else begin
      check(got.iterations == 0 && got.corrected == 0 && got.synd_weight == 0 && got.crc == 0,
            $sformatf("job %0d (%s): %s with iterations %0d corrected %0d syndrome %0d crc %h",
                      job.id, job.name, got.status.name(), got.iterations, got.corrected,
                      got.synd_weight, got.crc));
    end

    // Post-processor fields with the decode's counts. A read error after the input passes or a
    // write error still reports PP when the post-processor ran, so that the statistics count
    // it, and never its weight.
    if (expected == ST_OK || expected == ST_CRC_MISMATCH || expected == ST_UNCORRECTABLE) begin
      check(int'(got.pp) == tb_ms_expect(job.id, ExpPp)
            && int'(got.pp_weight) == tb_ms_expect(job.id, ExpPpWeight),
            $sformatf("job %0d (%s): PP %0d weight %0d, model %0d %0d", job.id, job.name, got.pp,
                      got.pp_weight, tb_ms_expect(job.id, ExpPp),
                      tb_ms_expect(job.id, ExpPpWeight)));
    end else if ((expected == ST_READ_ERROR && job.fault == FaultReadErrorCount)
                 || expected == ST_WRITE_ERROR) begin
      check(int'(got.pp) == tb_ms_expect(job.id, ExpPp) && got.pp_weight == '0,
            $sformatf("job %0d (%s): %s with PP %0d weight %0d, model PP %0d", job.id, job.name,
                      got.status.name(), got.pp, got.pp_weight, tb_ms_expect(job.id, ExpPp)));
    end else begin
      check(got.pp == 1'b0 && got.pp_weight == '0,
            $sformatf("job %0d (%s): %s with PP %0d weight %0d", job.id, job.name,
                      got.status.name(), got.pp, got.pp_weight));
    end
    if (job.pp) begin
      $display("%8d job %0d %s: post-processor %0d from weight %0d, %0d more iterations (model), WMAX %0d CAP %0d",
               cycles, job.id, job.name, tb_ms_expect(job.id, ExpPp),
               tb_ms_expect(job.id, ExpPpWeight), tb_ms_expect(job.id, ExpPpIterations),
               job.pp_wmax, job.pp_cap);
    end

    // Writes only for a decoded stage, and every burst drained before the response
    writes_allowed = (expected == ST_OK || expected == ST_CRC_MISMATCH
                      || expected == ST_WRITE_ERROR
                      || expected == ST_ABORTED
                      || (expected == ST_READ_ERROR && job.fault == FaultReadErrorCount));
    check(writes_allowed || state.wr_xfers == 0,
          $sformatf("job %0d (%s): %0d write transfers for status %s", job.id, job.name,
                    state.wr_xfers, expected.name()));
    check(state.rd_beats_got == state.rd_beats_req && state.wr_rsps == state.wr_xfers
          && state.wr_beats_got == state.wr_beats_req,
          $sformatf("job %0d (%s): response with %0d of %0d read beats, %0d of %0d write beats and %0d of %0d write responses",
                    job.id, job.name, state.rd_beats_got, state.rd_beats_req, state.wr_beats_got,
                    state.wr_beats_req, state.wr_rsps, state.wr_xfers));


    // Release of a post-processed stage, without the re-read's input passes
    if (job.timed && job.pp && expected == ST_UNCORRECTABLE && state.input_done_cycle >= 0) begin
      int measured;
      int bound;
      int allowance;
      measured = state.rsp_cycle - state.input_done_cycle - state.reread_cycles;
      bound = pp_release_bound(job);
      allowance = build_allowance(job);
      pp_rows.push_back($sformatf("%4d %5d %3d %4d %4d %5d %8d %8d %8d", mb_of(job.slot),
                                  job.s + job.m, job.cap, job.pp_cap,
                                  tb_ms_expect(job.id, ExpEdges),
                                  tb_ms_expect(job.id, ExpPpIterations), state.reread_cycles,
                                  measured, bound));
      check(state.reread_start >= 0 && measured <= bound + allowance,
            $sformatf("job %0d: post-processed release took %0d cycles, bound %0d + %0d", job.id,
                      measured, bound, allowance));
      pp_bound_checks++;
    end else if (job.timed && expected == ST_UNCORRECTABLE && state.input_done_cycle >= 0) begin
      int measured;
      int bound;
      int allowance;
      int edges;
      int passes;
      measured = state.rsp_cycle - state.input_done_cycle;
      bound = release_bound(job);
      allowance = build_allowance(job);
      edges = tb_ms_expect(job.id, ExpEdges);
      passes = tb_ms_expect(job.id, ExpCheckPasses);
      $display("release MB %0d S %0d M %0d P %0d cap %0d: %0d cycles, bound %0d (+%0d view build)",
               mb_of(job.slot), job.s, job.m, job.p, job.cap, measured, bound, allowance);
      check(measured <= bound + allowance,
            $sformatf("job %0d: release took %0d cycles, bound %0d + %0d", job.id, measured, bound,
                      allowance));
      bound_checks++;
      timed_cycles[$sformatf("%0d %0d %0d", mb_of(job.slot), job.s + job.m, job.cap)] = measured;
      timed_edges[$sformatf("%0d %0d %0d", mb_of(job.slot), job.s + job.m, job.cap)] = edges;
      begin
        real per_iteration;
        real per_pass;
        per_iteration = real'(measured) / tb_ms_expect(job.id, ExpIterations);
        per_pass = real'(measured) / (tb_ms_expect(job.id, ExpIterations) + passes);
        report_rows.push_back($sformatf("%4d %5d %3d %4d %5d %6d %7d %9.1f %9.1f %9.1f %9.1f",
                                        mb_of(job.slot), job.s + job.m, job.p, edges,
                                        tb_ms_expect(job.id, ExpIterations), passes, measured,
                                        per_iteration, per_iteration - edges, per_pass,
                                        per_pass - edges));
      end
    end
  endfunction

  bit rsp_wait = 1'b0;
  dgn_job_rsp_t rsp_held;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_req_valid[RD_MS] && rd_req_ready[RD_MS]) on_rd_req(rd_req[RD_MS]);
      if (rd_beat_valid[RD_MS] && rd_beat_ready[RD_MS]) on_rd_beat(rd_beat);
      if (wr_req_valid[WR_MS] && wr_req_ready[WR_MS]) on_wr_req(wr_req[WR_MS]);
      if (wr_beat_valid[WR_MS] && wr_beat_ready[WR_MS]) on_wr_beat(wr_beat[WR_MS]);
      if (wr_rsp_valid[WR_MS] && wr_rsp_ready[WR_MS]) begin
        if (wr_rsp_owner.size() != 0) begin
          int id;
          id = wr_rsp_owner.pop_front();
          track[id].wr_rsps++;
          check(!wr_rsp_err[WR_MS] || jobs[id].fault == FaultWriteError,
                $sformatf("job %0d: write response with an error", id));
        end else begin
          fail("write response with no write transfer outstanding");
        end
      end
      if (rsp_valid && sent.size() != 0 && track[sent[0].id].rsp_cycle < 0) begin
        track[sent[0].id].rsp_cycle = cycles;
      end
      // XOR commit and response flag, against the job that holds the engine
      if (xor_commit) begin
        if (sent.size() == 0 || !sent[0].is_xor) begin
          fail("XOR commit with no XOR job in the engine");
        end else begin
          track[sent[0].id].commits++;
          if (track[sent[0].id].commit_cycle < 0) track[sent[0].id].commit_cycle = cycles;
        end
      end
      if (rsp_valid && rsp_ready && sent.size() != 0) begin
        check(rsp_xor == sent[0].is_xor,
              $sformatf("job %0d (%s): response XOR flag %0d", sent[0].id, sent[0].name, rsp_xor));
      end
      // Read bursts and their latency, for the engine time of XOR jobs
      if (arvalid && arready && arid[AXI_ID_W-1-:2] == 2'(RD_MS)) begin
        ms_ar_cycles.push_back(64'(cycles));
        if (sent.size() != 0) track[sent[0].id].ar_bursts++;
      end
      if (rvalid && rready && rid[AXI_ID_W-1-:2] == 2'(RD_MS)) begin
        if (ms_r_first && ms_ar_cycles.size() != 0) begin
          int latency;
          latency = cycles - int'(ms_ar_cycles.pop_front());
          if (sent.size() != 0) begin
            if (latency > track[sent[0].id].r_max) track[sent[0].id].r_max = latency;
            if (track[sent[0].id].r_min < 0 || latency < track[sent[0].id].r_min) begin
              track[sent[0].id].r_min = latency;
            end
          end
        end
        ms_r_first = rlast;
      end
      if (rsp_valid && rsp_ready) on_rsp(rsp);
      if (rsp_wait) begin
        check(rsp_valid && rsp == rsp_held, "response dropped or changed before it was taken");
      end
      rsp_wait = rsp_valid && !rsp_ready;
      rsp_held = rsp;
    end else begin
      rsp_wait = 1'b0;
    end
  end

  // RESET IN MID-STAGE
  // The stage in flight is dropped, and the next command is valid in the first cycle after reset.
  initial begin
    forever begin
      @(posedge clk);
      if (reset_due >= 0 && cycles >= reset_due) begin
        @(negedge clk);
        rst_n = 1'b0;
        reset_epoch++;
        cut_by_reset += sent.size();
        resets++;
        sent.delete();
        ms_ar_cycles.delete();
        ms_r_first = 1'b1;
        presented_id = -1;
        rd_xfers.delete();
        wr_xfers.delete();
        wr_rsp_owner.delete();
        active_by_addr.delete();
        reset_held = 1'b0;
        abort_id = -1;
        repeat (3) @(negedge clk);
        reset_due = -1;
        if (plan.size() != 0) begin
          job_t job;
          job = plan.pop_front();
          cmd = make_cmd(job);
          cmd_valid = 1'b1;
          mark_sent(job);
          presented_id = job.id;
        end
        rst_n = 1'b1;
        $display("reset at cycle %0d, next command in the first cycle after it", cycles);
      end
    end
  end

  // POST-PROCESSOR PHASES
  // The re-read runs from the shell's restart to its return to the decode, and an abort of
  // a post-processor case lands a few cycles into its phase.
  typedef enum int {
    PhaseNone,
    PhaseList,
    PhaseReread,
    PhaseErase,
    PhaseRedecode
  } pp_phase_e;

  pp_phase_e pp_phase;
  pp_phase_e pp_phase_q = PhaseNone;

  always_comb begin
    pp_phase = PhaseNone;
    if (u_dut.u_shell.pp_ran_q) begin
      if (u_dut.u_shell.state_q == MS_INPUT) pp_phase = PhaseReread;
      else if (u_dut.u_shell.state_q == MS_DECODE) begin
        case (u_dut.u_shell.pass_q)
          MS_OP_CHECK: pp_phase = PhaseList;
          MS_OP_ERASE: pp_phase = PhaseErase;
          default: pp_phase = PhaseRedecode;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pp_phase_q <= PhaseNone;
    end else begin
      pp_phase_q <= pp_phase;
      if (sent.size() != 0 && pp_phase != pp_phase_q) begin
        int id;
        id = sent[0].id;
        if (pp_phase == PhaseReread) track[id].reread_start = cycles;
        if (pp_phase_q == PhaseReread) track[id].reread_cycles += cycles - track[id].reread_start;
        if (jobs[id].fault == FaultAbortPp && int'(pp_phase) == jobs[id].arg + 1) begin
          abort_id  = id;
          abort_due = cycles + ((pp_phase == PhaseRedecode) ? rand_range(10, 300)
                                                            : rand_range(0, 8));
        end
      end
    end
  end

  // MAIN
  always @(posedge clk) cycles <= cycles + 1;

  function automatic int job_budget(input job_t job);
    if (job.is_xor) return 1000 * (job.nsrc * (job.beats / 16 + 2) + 16) + 20_000;
    if (job.pp) begin
      return 4 * (pp_release_bound(job) + build_allowance(job)) + 800 * job.beats * (job.nimg + 1)
          + 20_000;
    end
    return 4 * (release_bound(job) + build_allowance(job)) + 400 * job.beats * (job.nimg + 1)
        + 20_000;
  endfunction

  initial begin
    int random_jobs;
    int xor_random_jobs;
    int watchdog;
    errors = 0;
    checks = 0;
    cycles = 0;
    next_id = 0;
    planned = 0;
    answered = 0;
    cut_by_reset = 0;
    resets = 0;
    reset_epoch = 0;
    abort_due = 0;
    aborts_effective = 0;
    reset_held = 1'b0;
    foreach (status_count[k]) status_count[k] = 0;
    bound_checks = 0;
    timed_planned = 0;
    ct_req_valid = 1'b0;
    ct_req = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom);
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("gap=%d", gap_max)) gap_max = 2;
    if (!$value$plusargs("random=%d", random_jobs)) random_jobs = 0;
    if (!$value$plusargs("xor_random=%d", xor_random_jobs)) xor_random_jobs = 12;
    if (!$value$plusargs("cap=%d", timed_cap)) timed_cap = 3;
    report_only = $test$plusargs("report");
    void'($urandom(seed));
    set_bus(BusRandom);

    // A random start state may hold rst_n at 0 already, so the reset needs a real falling edge.
    rst_n = 1'b1;
    table_rst_n = 1'b1;
    #1 rst_n = 1'b0;
    table_rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    table_rst_n <= 1'b1;
    enable_slots();
    repeat (200) @(posedge clk);
    for (int slot = 0; slot < 3; slot++) begin
      check(int'(slot_cfg[slot].mb) == mb_of(slot),
            $sformatf("slot %0d holds MB %0d", slot, slot_cfg[slot].mb));
    end

    if (report_only) begin
      test_name = "report";
      if (timed_cap <= 3) timed_cap = 20;
      plan_timed(timed_cap);
      plan_timed(3);
    end else begin
      parse_cases(test_name);
      if (selected("rates")) plan_rates();
      if (selected("soft")) plan_soft();
      if (selected("geometry")) plan_geometry();
      if (selected("erased")) plan_erased();
      if (selected("b2b")) plan_back_to_back();
      if (selected("bus")) plan_bus();
      if (selected("faults")) plan_faults();
      if (selected("release")) plan_timed(timed_cap);
      if (selected("edges")) plan_edges();
      if (selected("reset")) plan_reset();
      if (selected("pp")) plan_pp();
      if (selected("random")) plan_random(random_jobs);
      if (selected("xor")) begin
        plan_xor_timed(20);
        plan_xor_timed(80);
        plan_xor();
        plan_xor_random(xor_random_jobs);
      end
      if (selected("chain")) plan_chain();
      if (selected("pp_errors")) plan_pp_errors();
    end
    if (planned == 0) fail($sformatf("test %s plans no job", test_name));

    // One stage a time, so the watchdog follows the oldest stage in flight
    watchdog = 0;
    while (answered + cut_by_reset < planned) begin
      int oldest;
      @(posedge clk);
      oldest = (sent.size() != 0) ? sent[0].id : -1;
      if (oldest >= 0 && cycles - track[oldest].cmd_cycle > job_budget(jobs[oldest])) begin
        fail($sformatf("watchdog: job %0d (%s) has no response after %0d cycles", oldest,
                       jobs[oldest].name, cycles - track[oldest].cmd_cycle));
        break;
      end
      // Nothing in flight must not last: a command is due, or a reset is armed
      if (sent.size() == 0) watchdog++;
      else watchdog = 0;
      if (watchdog > IdleLimit) begin
        fail($sformatf("watchdog: no stage in flight for %0d cycles, %0d planned stages never sent",
                       IdleLimit, plan.size()));
        break;
      end
    end

    // No further response may follow
    repeat (500) @(posedge clk);

    // Every timed stage must fail at its cap, or its release goes unmeasured
    check(bound_checks == timed_planned,
          $sformatf("%0d of %0d timed stages failed at their cap and were held to the release bound",
                    bound_checks, timed_planned));

    if (report_rows.size() != 0) begin
      $display("cycles from the last image beat to the response of stages that fail at the cap");
      $display("  MB   S+M   P    E iters checks  cycles per-iter  stall/it  per-pass stall/pass");
      foreach (report_rows[i]) $display("%s", report_rows[i]);
    end

    // The difference of two caps on the same geometry leaves the cost of one iteration alone
    if (report_only) begin
      $display("cycles per iteration from the difference between cap %0d and cap 3", timed_cap);
      $display("  MB   S+M    E  per-iter  stall/it");
      for (int slot = 0; slot < 3; slot++) begin
        for (int short_sector = 0; short_sector < 2; short_sector++) begin
          string long_key;
          string short_key;
          int info;
          int edges;
          real per_iteration;
          info = short_sector ? 512 : 4160;
          long_key = $sformatf("%0d %0d %0d", mb_of(slot), info, timed_cap);
          short_key = $sformatf("%0d %0d 3", mb_of(slot), info);
          if (!timed_cycles.exists(long_key) || !timed_cycles.exists(short_key)) continue;
          edges = timed_edges[long_key];
          per_iteration = real'(timed_cycles[long_key] - timed_cycles[short_key]) / (timed_cap - 3);
          $display("%4d %5d %4d %9.1f %9.1f", mb_of(slot), info, edges, per_iteration,
                   per_iteration - edges);
        end
      end
    end
    check(xor_timed_checks == xor_timed_planned,
          $sformatf("%0d of %0d timed XOR jobs held to the engine time bound", xor_timed_checks,
                    xor_timed_planned));
    check(pp_bound_checks == pp_timed_planned,
          $sformatf("%0d of %0d timed post-processed stages failed again and were held to the bound",
                    pp_bound_checks, pp_timed_planned));
    if (pp_rows.size() != 0) begin
      $display("post-processed stages, cycles from the last image beat to the response without the re-read");
      $display("  MB   S+M cap ppcap    E ppits   reread   cycles    bound");
      foreach (pp_rows[i]) $display("%s", pp_rows[i]);
    end
    if (xor_rows.size() != 0) begin
      $display("XOR engine time from command to response, bound (K + 2)(R + 24) + 2B + 64");
      $display("  NSRC   S+M    B    K    R  Rmax   cycles    bound  of bound");
      foreach (xor_rows[i]) $display("%s", xor_rows[i]);
    end
    errors += int'(tb_axi_pkg::errors);
    $display(
        "tb_ms_decoder %s seed %0d: %0d of %0d stages answered (%0d OK, %0d CRC_MISMATCH, %0d UNCORRECTABLE, %0d ABORTED, %0d READ_ERROR, %0d WRITE_ERROR, %0d BAD_DESC), %0d aborts, %0d resets, %0d release bounds, %0d checks, %0d cycles, %0d errors",
        test_name, seed, answered, planned - cut_by_reset, status_count[ST_OK],
        status_count[ST_CRC_MISMATCH], status_count[ST_UNCORRECTABLE],
        status_count[ST_ABORTED], status_count[ST_READ_ERROR], status_count[ST_WRITE_ERROR],
        status_count[ST_BAD_DESC], aborts_effective, resets, bound_checks, checks, cycles, errors);
    if (errors != 0 || checks == 0 || answered + cut_by_reset < planned) $fatal(1, "FAIL tb_ms_decoder");
    $display("PASS tb_ms_decoder");
    $finish;
  end

endmodule
