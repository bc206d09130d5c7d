// Register reads and completion entries are checked field by field, so parts of them stay unused.
/* verilator lint_off UNUSEDSIGNAL */
`include "dgn_assert.svh"

module tb_top;
  import dgn_pkg::*;
  import tb_dpi_pkg::*;

  // CLOCK AND RESET
  logic clk_i;
  initial clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic mem_rst_ni = 1'b1;
  bit   mem_follows_reset = 1'b1;
  always #1 clk_i = ~clk_i;

  // Reset is asserted by an edge at time 0. A reset that is merely low from the start gives
  // an asynchronous reset no event, and the flops would keep their random start state until
  // the first clock edge.
  initial begin
    rst_ni <= 1'b0;
    mem_rst_ni <= 1'b0;
  end
  logic mem_rst_ni_eff;
  assign mem_rst_ni_eff = mem_follows_reset ? rst_ni : mem_rst_ni;

  longint unsigned cycle;
  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // DUT PORTS
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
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
  logic irq;

  dgn_top u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .paddr_i        (paddr),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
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
    .m_axi_rready_o (rready),
    .irq_o          (irq)
  );

  tb_buffer_mem u_mem (
    .clk_i    (clk_i),
    .rst_ni   (mem_rst_ni_eff),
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

  tb_flash_ctrl u_flash ();

  // PORT CHECKS
  int unsigned errors = 0;

  function automatic void fail(string what);
    errors++;
    $error("tb: %s", what);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (pready || pslverr || arvalid || awvalid || wvalid || rready || bready || irq)
        fail("an output is active in reset");
    end else if ($isunknown({pready, arvalid, awvalid, wvalid, rready, bready, irq})) begin
      fail("a control output is unknown out of reset");
    end
  end

  // AXI EVENT COUNTS
  // Handshakes per client (ID[3:2]), so a test can wait for a job to reach a given phase
  typedef enum int {
    EV_AR,
    EV_RLAST,
    EV_AW,
    EV_WLAST,
    EV_B
  } axi_event_e;
  int unsigned axi_events[5][4];
  longint unsigned axi_event_cycle[5][4];  // cycle of the latest event

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (arvalid && arready) begin
        axi_events[EV_AR][arid[3:2]]++;
        axi_event_cycle[EV_AR][arid[3:2]] = cycle;
      end
      if (rvalid && rready && rlast) begin
        axi_events[EV_RLAST][rid[3:2]]++;
        axi_event_cycle[EV_RLAST][rid[3:2]] = cycle;
      end
      if (awvalid && awready) begin
        axi_events[EV_AW][awid[3:2]]++;
        axi_event_cycle[EV_AW][awid[3:2]] = cycle;
      end
      if (bvalid && bready) begin
        axi_events[EV_B][bid[3:2]]++;
        axi_event_cycle[EV_B][bid[3:2]] = cycle;
      end
    end
  end

  // W carries no ID, so its bursts are matched to AW in order. A memory that takes WLAST ahead
  // of its AW leaves the burst to be counted at that AW.
  int w_owner[$];
  int unsigned w_early = 0;  // W bursts done whose AW is still to come
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      w_owner.delete();
      w_early = 0;
    end else begin
      if (awvalid && awready) w_owner.push_back(int'(awid[3:2]));
      if (wvalid && wready && wlast) w_early++;
      while (w_early > 0 && w_owner.size() > 0) begin
        automatic int owner = w_owner.pop_front();
        w_early--;
        axi_events[EV_WLAST][owner]++;
        axi_event_cycle[EV_WLAST][owner] = cycle;
      end
    end
  end

  // Min-sum read bursts that fall in the watched ranges (a job's images), matched to their last
  // beat through the order of one ID, so a test can tell a stage's first reads from a re-read
  logic [AXI_ADDR_W-1:0] watch_ms_addr[$];
  longint unsigned watch_lo[$];
  longint unsigned watch_hi[$];
  int unsigned watch_ar = 0;
  int unsigned watch_rlast = 0;
  longint unsigned watch_ar_cycle[$];
  longint unsigned watch_rlast_cycle[$];

  function automatic bit watched(longint unsigned addr);
    foreach (watch_lo[i]) if (addr >= watch_lo[i] && addr < watch_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void watch_clear();
    watch_lo.delete();
    watch_hi.delete();
    watch_ar = 0;
    watch_rlast = 0;
    watch_ar_cycle.delete();
    watch_rlast_cycle.delete();
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_ms_addr.delete();
    end else begin
      if (arvalid && arready && arid[3:2] == 2'(RD_MS)) begin
        watch_ms_addr.push_back(araddr);
        if (watched(64'(araddr))) begin
          watch_ar++;
          watch_ar_cycle.push_back(cycle);
        end
      end
      if (rvalid && rready && rlast && rid[3:2] == 2'(RD_MS) && watch_ms_addr.size() > 0) begin
        automatic logic [AXI_ADDR_W-1:0] addr = watch_ms_addr.pop_front();
        if (watched(64'(addr))) begin
          watch_rlast++;
          watch_rlast_cycle.push_back(cycle);
        end
      end
    end
  end

  task automatic wait_axi(input axi_event_e kind, input int client, input int unsigned count = 1,
                          input int unsigned limit = 100000);
    int unsigned target = axi_events[kind][client] + count;
    int unsigned n = 0;
    while (axi_events[kind][client] < target) begin
      @(posedge clk_i);
      n++;
      if (n > limit) begin
        fail($sformatf("AXI event %0d of client %0d not seen in %0d cycles", kind, client, limit));
        break;
      end
    end
  endtask

  // APB DRIVER
  bit apb_busy = 1'b0;
  // Window accesses wait for the code table's read port, which streaming loads and a
  // min-sum view build can hold for several hundred cycles.
  int unsigned apb_timeout = 4096;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata_out,
                            output bit err, input bit no_wait = 1'b0);
    int waited = 0;
    while (apb_busy) @(posedge clk_i);
    apb_busy = 1'b1;
    if (!no_wait) @(posedge clk_i);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= strb;
    pprot <= 3'($urandom);
    @(posedge clk_i);
    penable <= 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
      if (waited > apb_timeout) begin
        fail($sformatf("APB access to %h timed out", addr));
        break;
      end
    end while (!pready);
    rdata_out = prdata;
    err = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    apb_busy = 1'b0;
  endtask

  // expect_err 2: either outcome is allowed
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input int expect_err = 0);
    logic [31:0] unused;
    bit err;
    apb_access(1'b1, addr, data, 4'hF, unused, err);
    if (expect_err != 2 && int'(err) != expect_err)
      fail($sformatf("write %h to %h: PSLVERR %0d, expected %0d", data, addr, err, expect_err));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb_access(1'b0, addr, '0, 4'h0, data, err);
    if (err) fail($sformatf("read of %h failed", addr));
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] mask,
                            input logic [31:0] value, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) != (value & mask))
      fail($sformatf("%s: register %h reads %h, expected %h under mask %h", what, addr, data,
                     value, mask));
  endtask

  // Unmapped or misaligned address: both directions fail and a read returns 0
  task automatic reg_expect_unmapped(input logic [15:0] addr);
    logic [31:0] data;
    bit err;
    apb_access(1'b0, addr, '0, 4'h0, data, err);
    if (!err || data != 0) fail($sformatf("read of unmapped %h: PSLVERR %0d, data %h", addr, err, data));
    apb_access(1'b1, addr, 32'hFFFF_FFFF, 4'hF, data, err);
    if (!err) fail($sformatf("write to unmapped %h did not fail", addr));
  endtask

  task automatic reg_poll(input logic [15:0] addr, input logic [31:0] mask,
                          input logic [31:0] value, input int unsigned limit, input string what);
    logic [31:0] data;
    int unsigned n = 0;
    forever begin
      reg_read(addr, data);
      if ((data & mask) == (value & mask)) break;
      n++;
      if (n > limit) begin
        fail($sformatf("%s: %h stays %h, waiting for %h under %h", what, addr, data, value, mask));
        break;
      end
      repeat (4) @(posedge clk_i);
    end
  endtask

  // MEMORY HELPERS
  byte unsigned info_buf[IMAGE_MAX];
  byte unsigned image_buf[IMAGE_MAX];
  byte unsigned out_buf[IMAGE_MAX];
  byte unsigned sqe_buf[64];
  byte unsigned cqe_buf[16];
  longint unsigned data_next = 64'h00_4000_0000;

  function automatic void mem_put(longint unsigned addr, ref byte unsigned buffer[IMAGE_MAX],
                                  input int len);
    for (int i = 0; i < len; i++) u_mem.write_byte(addr + 64'(i), buffer[i]);
    dgn_dpi_tlm_mem_write(addr, buffer, len);
  endfunction

  function automatic void mem_put_sqe(longint unsigned addr);
    for (int i = 0; i < 64; i++) u_mem.write_byte(addr + 64'(i), sqe_buf[i]);
    dgn_dpi_tlm_mem_write(addr, sqe_buf, 64);
  endfunction

  function automatic void mem_fill_random(longint unsigned addr, int len);
    for (int i = 0; i < len; i++) image_buf[i] = 8'($urandom);
    mem_put(addr, image_buf, len);
  endfunction

  // 32-byte aligned buffers at random offsets so bursts start anywhere in a 512-byte block
  function automatic longint unsigned alloc(int len);
    longint unsigned addr = data_next + 32 * $urandom_range(15);
    data_next = (addr + 64'(len) + 63) & ~64'd31;
    return addr;
  endfunction

  // DESCRIPTORS
  typedef struct {
    int opcode;
    int cid;
    int slot;
    int first;
    int last;
    int nimg;
    int sched;
    int size;
    int mq;
    int pq;
    int pp;
    logic [31:0] crc;
    longint unsigned img0;
    longint unsigned imglist;
    longint unsigned dst;
    logic [31:0] llr;
  } sqe_t;

  function automatic void sqe_pack(sqe_t e);
    logic [511:0] v = '0;
    v[7:0] = 8'(e.opcode);
    v[15:8] = 8'($urandom);  // reserved, ignored
    v[31:16] = 16'(e.cid);
    v[33:32] = 2'(e.slot);
    v[37:36] = 2'(e.first);
    v[41:40] = 2'(e.last);
    v[46:44] = 3'(e.nimg);
    v[49:48] = 2'(e.sched);
    v[52] = e.pp != 0;
    v[66:64] = 3'(e.size);
    v[71:68] = 4'(e.mq);
    v[77:72] = 6'(e.pq);
    v[127:96] = e.crc;
    v[191:128] = e.img0;
    v[255:192] = e.imglist;
    v[319:256] = e.dst;
    v[351:320] = e.llr;
    v[511:352] = {5{32'($urandom)}};  // reserved dwords, ignored
    for (int i = 0; i < 64; i++) sqe_buf[i] = v[8*i+:8];
  endfunction

  int next_cid = 1;

  function automatic int new_cid();
    next_cid = (next_cid + 1) & 32'hFFFF;
    return next_cid;
  endfunction

  typedef enum int {
    IMG_CHANNEL,
    IMG_ERASED,
    IMG_CLEAN
  } img_kind_e;

  // Decode job: random sector, encoded and read by the flash controller with hard errors
  function automatic sqe_t make_decode(int slot, int size, int mq, int pq, int ber_ppb,
                                       img_kind_e kind = IMG_CHANNEL, int sched = 0);
    sqe_t e;
    int s = 512 * (size + 1), m = 8 * mq, p = 8 * pq;
    int len = dgn_dpi_image_bytes(slot, s, m, p);
    for (int b = 0; b < s + m; b++) info_buf[b] = 8'($urandom);
    e.crc = dgn_dpi_crc32(info_buf, s + m);
    dgn_dpi_encode(slot, s, m, p, info_buf, image_buf);
    u_flash.program_page(image_buf, len);
    if (kind == IMG_ERASED) u_flash.read_erased(1);
    else if (kind == IMG_CHANNEL) void'(u_flash.read_hard(ber_ppb));
    else u_flash.read_clean(1);
    u_flash.place(e.img0, e.imglist);
    e.dst = alloc(s + m);
    mem_fill_random(e.dst, s + m);
    e.opcode = int'(OP_DECODE);
    e.cid = new_cid();
    e.slot = slot;
    e.first = 0;
    e.last = 0;
    e.nimg = 1;
    e.sched = sched;
    e.size = size;
    e.mq = mq;
    e.pq = pq;
    e.llr = $urandom;
    return e;
  endfunction

  // Decode job through the stages FIRST to LAST. The controller reads the page nimg times at
  // shifted thresholds with noise sigma (thousandths of the cell distance to threshold 0), and
  // the LLR table follows that noise. The noise is given for MB 16 and shifted for the other
  // rates, so that one figure gives about the same stage outcome at every rate.
  function automatic sqe_t make_stages(int slot, int size, int mq, int pq, int first, int last,
                                       int nimg, int sigma_milli, img_kind_e kind = IMG_CHANNEL,
                                       int sched = 0);
    sqe_t e;
    int s = 512 * (size + 1), m = 8 * mq, p = 8 * pq;
    int len = dgn_dpi_image_bytes(slot, s, m, p);
    int mb = dgn_dpi_code_get_cfg(slot) & 32'h1F;
    sigma_milli += mb == 12 ? -30 : mb == 20 ? 20 : 0;
    for (int b = 0; b < s + m; b++) info_buf[b] = 8'($urandom);
    e.crc = dgn_dpi_crc32(info_buf, s + m);
    dgn_dpi_encode(slot, s, m, p, info_buf, image_buf);
    u_flash.program_page(image_buf, len);
    if (kind == IMG_ERASED) u_flash.read_erased(nimg);
    else if (kind == IMG_CHANNEL) u_flash.read_vt(sigma_milli, sigma_milli / 2, nimg);
    else u_flash.read_clean(nimg);
    u_flash.place(e.img0, e.imglist);
    e.dst = alloc(s + m);
    mem_fill_random(e.dst, s + m);
    e.opcode = int'(OP_DECODE);
    e.cid = new_cid();
    e.slot = slot;
    e.first = first;
    e.last = last;
    e.nimg = nimg;
    e.sched = sched;
    e.size = size;
    e.mq = mq;
    e.pq = pq;
    e.llr = u_flash.llr_table(nimg);
    return e;
  endfunction

  function automatic sqe_t make_encode(int slot, int size, int mq, int pq);
    sqe_t e;
    int s = 512 * (size + 1), m = 8 * mq, p = 8 * pq;
    int len = dgn_dpi_image_bytes(slot, s, m, p);
    for (int b = 0; b < s + m; b++) info_buf[b] = 8'($urandom);
    e.img0 = alloc(s + m);
    mem_put(e.img0, info_buf, s + m);
    e.dst = alloc(len);
    mem_fill_random(e.dst, len);
    e.opcode = int'(OP_ENCODE);
    e.cid = new_cid();
    e.slot = slot;
    e.first = $urandom_range(3);  // ignored by encode
    e.last = $urandom_range(3);
    e.nimg = $urandom_range(7);
    e.sched = $urandom_range(3);
    e.size = size;
    e.mq = mq;
    e.pq = pq;
    e.crc = $urandom;
    e.imglist = 64'($urandom);
    e.llr = $urandom;
    return e;
  endfunction

  // RINGS
  longint unsigned sq_base = 64'h00_1000_0000;
  longint unsigned cq_base = 64'h00_2000_0000;
  int sq_entries = 256;
  int cq_entries = 256;
  int sq_tail = 0;
  int cq_head = 0;
  bit cq_phase = 1'b1;
  int submitted = 0;
  int completed = 0;
  bit consumer_pause = 1'b0;
  bit consumer_doorbell = 1'b1;
  longint unsigned last_cpl_cycle = 0;
  int status_count[16];
  int cpl_status[int];  // latest completion status by CID
  int cpl_stage[int];
  longint unsigned cpl_cycle[int];
  logic [31:0] desc_crc[int];  // CRC field of the latest entry by CID
  int desc_opcode[int];
  int desc_pp[int];  // PP and FIRST of the latest entry by CID
  int desc_first[int];
  logic [127:0] cpl_entry[int];  // latest completion entry by CID
  int stage_count[3];  // decodes completed at each stage, other than ABORTED
  int corrected_checked = 0;  // OK decodes whose syndrome and CRC were checked

  // Estimate records and outcomes seen in completions, for the cover points at the end
  typedef enum int {
    EST_COV_EDGE_LO,
    EST_COV_EDGE_HI,
    EST_COV_FEW,
    EST_COV_TIE,
    EST_COV_OFFSET_POS,
    EST_COV_OFFSET_NEG,
    EST_COV_LIST_ERROR,
    EST_COVS
  } est_cov_e;
  logic [EST_COVS-1:0][31:0] est_cov = '0;  // packed, so that the cover points can take $past
  bit est_list_error[int];  // estimates given an error response on their image list
  int est_records_checked = 0;

  // Entry placed at the tail and checked by the model; the doorbell is separate
  function automatic int queue_entry(sqe_t e);
    longint unsigned addr = sq_base + 64 * sq_tail;
    sqe_pack(e);
    mem_put_sqe(addr);
    void'(dgn_dpi_tlm_submit(addr, sq_tail));
    desc_crc[e.cid] = e.crc;
    desc_opcode[e.cid] = e.opcode;
    desc_pp[e.cid] = e.pp;
    desc_first[e.cid] = e.first;
    sq_tail = (sq_tail + 1) % sq_entries;
    submitted++;
    return e.cid;
  endfunction

  task automatic ring_doorbell();
    reg_write(REG_SQ_TAIL, 32'(sq_tail));
  endtask

  task automatic submit(sqe_t e);
    void'(queue_entry(e));
    ring_doorbell();
  endtask

  function automatic void cq_clear();
    for (int i = 0; i < 16 * cq_entries; i++) u_mem.write_byte(cq_base + 64'(i), 8'h00);
  endfunction

  task automatic rings_setup(int sq_n, int cq_n);
    sq_entries = sq_n;
    cq_entries = cq_n;
    reg_write(REG_SQ_BASE_LO, 32'(sq_base));
    reg_write(REG_SQ_BASE_HI, 32'(sq_base >> 32));
    reg_write(REG_SQ_SIZE, 32'(sq_n - 1));
    reg_write(REG_CQ_BASE_LO, 32'(cq_base));
    reg_write(REG_CQ_BASE_HI, 32'(cq_base >> 32));
    reg_write(REG_CQ_SIZE, 32'(cq_n - 1));
    dgn_dpi_tlm_set_cq(cq_base, cq_n);
    cq_clear();
  endtask

  task automatic engine_enable();
    cq_clear();
    sq_tail = 0;
    cq_head = 0;
    cq_phase = 1'b1;
    reg_write(REG_CTRL, 32'h1);
  endtask

  // Stop fetching and wait until nothing is in flight
  task automatic engine_drain();
    reg_write(REG_CTRL, 32'h0);
    reg_poll(REG_STATUS, 32'h1, 32'h1, 20000, "drain");
  endtask

  // COMPLETION CONSUMER
  task automatic take_completion();
    logic [31:0] dw0;
    longint dst_addr;
    int dst_len;
    int cid;
    int status;
    longint unsigned addr = cq_base + 16 * cq_head;
    for (int i = 0; i < 16; i++) cqe_buf[i] = u_mem.read_byte(addr + 64'(i));
    dw0 = {cqe_buf[3], cqe_buf[2], cqe_buf[1], cqe_buf[0]};
    cid = int'(dw0[15:0]);
    status = int'(dw0[19:16]);
    begin
      longint src_addr;
      int src_len;
      int jobs = dgn_tlm_jobs_with_cid(cid);
      if (jobs > 1) begin
        // Several jobs share the CID: the one completing must have drained, whichever it is
        bit drained = 1'b0;
        for (int n = 0; n < jobs; n++) begin
          void'(dgn_tlm_job_ranges(cid, n, src_addr, src_len, dst_addr, dst_len));
          if (!(src_len > 0 && u_mem.range_busy(src_addr, src_addr + src_len)) &&
              !(dst_len > 0 && u_mem.range_busy(dst_addr, dst_addr + dst_len)))
            drained = 1'b1;
        end
        if (!drained)
          fail($sformatf("CID %0d completed while each of its %0d jobs has an access outstanding",
                         cid, jobs));
      end else begin
        // every read its stages issued: images 0 to 4, the image list, and an XOR job's
        // sources past the fifth
        for (int k = 0; k < dgn_dpi_tlm_job_read_count(cid); k++) begin
          if (dgn_dpi_tlm_job_reads(cid, k, src_addr, src_len) != 0 &&
              u_mem.range_busy(src_addr, src_addr + src_len))
            fail($sformatf("CID %0d completed with a read of its %s still outstanding", cid,
                           k == READS_MAX ? "image list" : k < READS_MAX ?
                           $sformatf("image %0d", k) : $sformatf("source %0d", k - 1)));
        end
        if (dgn_dpi_tlm_job_src(cid, src_addr, src_len) != 0 && src_len > 0 &&
            u_mem.range_busy(src_addr, src_addr + src_len))
          fail($sformatf("CID %0d completed with a read of its source still outstanding", cid));
      end
    end
    if (dgn_dpi_tlm_cpl_dst(cqe_buf, dst_addr, dst_len) != 0) begin
      if (dgn_tlm_jobs_with_cid(cid) == 1 && dst_len > 0 &&
          u_mem.range_busy(dst_addr, dst_addr + dst_len))
        fail($sformatf("CID %0d completed with a write to its destination outstanding", cid));
      for (int i = 0; i < dst_len && i < IMAGE_MAX; i++) out_buf[i] = u_mem.read_byte(dst_addr + 64'(i));
    end else begin
      dst_len = 0;
    end
    // A decode completes as corrected only with a zero syndrome and a CRC that passes, seen in
    // the entry and in the bytes written
    if (status == int'(ST_OK) && desc_opcode.exists(cid) && desc_opcode[cid] == int'(OP_DECODE) &&
        dgn_tlm_jobs_with_cid(cid) == 1) begin
      logic [31:0] written = 32'(dgn_dpi_crc32(out_buf, dst_len));
      logic [31:0] field = {cqe_buf[11], cqe_buf[10], cqe_buf[9], cqe_buf[8]};
      logic [12:0] syndrome = {cqe_buf[7][4:0], cqe_buf[6]};
      if (syndrome != 0 || field != desc_crc[cid] || written != desc_crc[cid])
        fail($sformatf("CID %0d completed OK with syndrome %0d, CRC field %h, CRC of the data %h, descriptor CRC %h",
                       cid, syndrome, field, written, desc_crc[cid]));
      corrected_checked++;
    end
    if (dgn_dpi_tlm_complete(cqe_buf, out_buf, dst_len, sq_tail, sq_entries) != 0)
      fail($sformatf("completion of CID %0d at CQ index %0d disagrees with the model", cid,
                     cq_head));
    if (desc_opcode.exists(cid) && desc_opcode[cid] == int'(OP_ESTIMATE)) est_cover(status);
    if (desc_opcode.exists(cid) && desc_opcode[cid] == int'(OP_DECODE)) pp_cover(status);
    for (int b = 0; b < 16; b++) cpl_entry[cid][8*b+:8] = cqe_buf[b];
    status_count[status & 15]++;
    cpl_status[cid] = status;
    cpl_stage[cid] = int'(dw0[21:20]);
    cpl_cycle[cid] = cycle;
    if (status != int'(ST_ABORTED) && desc_opcode.exists(cid) &&
        desc_opcode[cid] == int'(OP_DECODE) && dw0[21:20] != 2'd3)
      stage_count[dw0[21:20]]++;
    completed++;
    last_cpl_cycle = cycle;
    cq_head = (cq_head + 1) % cq_entries;
    if (cq_head == 0) cq_phase = ~cq_phase;
  endtask

  // Flags of an estimate record that the model has just checked, read back from memory
  function automatic void est_cover(int status);
    dgn_est_record_t record;
    int cid = int'({cqe_buf[1], cqe_buf[0]});
    if (status == int'(ST_READ_ERROR) && est_list_error.exists(cid)) est_cov[EST_COV_LIST_ERROR] += 1;
    if (status != int'(ST_ESTIMATED)) return;
    for (int b = 0; b < 32; b++) record[8*b+:8] = out_buf[b];
    est_records_checked++;
    if (record.edge_lo) est_cov[EST_COV_EDGE_LO] += 1;
    if (record.edge_hi) est_cov[EST_COV_EDGE_HI] += 1;
    if (record.few) est_cov[EST_COV_FEW] += 1;
    if (record.count != 0 && record.last > record.first) est_cov[EST_COV_TIE] += 1;
    if ($signed(record.offset) > 0) est_cov[EST_COV_OFFSET_POS] += 1;
    if ($signed(record.offset) < 0) est_cov[EST_COV_OFFSET_NEG] += 1;
  endfunction

  // Post-processor outcomes seen in decode completions, for the cover points at the end
  typedef enum int {
    PP_COV_RESCUE,
    PP_COV_FAIL,
    PP_COV_WRONG,
    PP_COV_HELD,
    PP_COV_ESCALATED,
    PP_COV_W16,
    PP_COV_ERROR,
    PP_COV_ABORTED,
    PP_COVS
  } pp_cov_e;
  logic [PP_COVS-1:0][31:0] pp_cov = '0;
  int pp_expected[int];  // the model's PP for a job that a post-processor test submitted
  int pp_runs_seen = 0;

  // Suspect list of the engine, taken at the first erase op after each list pass
  int pp_rtl_lists = 0;
  int pp_rtl_count = 0;
  int pp_rtl_row[PP_LIST];
  int pp_rtl_bit[PP_LIST];
  int pp_rtl_one_row = 0;  // lists of two or more entries, all in one row
  bit pp_rtl_armed = 1'b0;

`ifndef GATE_LEVEL
  always @(posedge clk_i) begin
    if (u_dut.u_ms_decoder.u_datapath.u_pass.u_pp.list_i) begin
      pp_rtl_armed <= 1'b1;
    end else if (pp_rtl_armed && u_dut.u_ms_decoder.u_datapath.u_pass.u_pp.erase_i) begin
      automatic bit one_row = 1'b1;
      pp_rtl_armed <= 1'b0;
      pp_rtl_count = int'(u_dut.u_ms_decoder.u_datapath.u_pass.u_pp.count_q);
      for (int e = 0; e < PP_LIST; e++) begin
        pp_rtl_row[e] = int'(u_dut.u_ms_decoder.u_datapath.u_pass.u_pp.entry_row_q[e]);
        pp_rtl_bit[e] = int'(u_dut.u_ms_decoder.u_datapath.u_pass.u_pp.entry_bit_q[e]);
        if (e < pp_rtl_count && pp_rtl_row[e] != pp_rtl_row[0]) one_row = 1'b0;
      end
      if (one_row && pp_rtl_count > 1) pp_rtl_one_row++;
      pp_rtl_lists++;
    end
  end
`endif

  function automatic void pp_cover(int status);
    int cid = int'({cqe_buf[1], cqe_buf[0]});
    bit pp = cqe_buf[2][6];
    int stage = int'(cqe_buf[2][5:4]);
    int weight = int'(cqe_buf[15][4:0]);
    if (pp) pp_runs_seen++;
    if (pp && status == int'(ST_OK)) pp_cov[PP_COV_RESCUE] += 1;
    if (pp && status == int'(ST_UNCORRECTABLE)) pp_cov[PP_COV_FAIL] += 1;
    if (pp && status == int'(ST_CRC_MISMATCH)) pp_cov[PP_COV_WRONG] += 1;
    if (!pp && status == int'(ST_UNCORRECTABLE) && desc_pp.exists(cid) && desc_pp[cid] != 0 &&
        stage > 0)
      pp_cov[PP_COV_HELD] += 1;
    if (pp && desc_first.exists(cid) && desc_first[cid] < stage) pp_cov[PP_COV_ESCALATED] += 1;
    if (pp && weight == 16) pp_cov[PP_COV_W16] += 1;
    if (pp_expected.exists(cid) && pp_expected[cid] != 0) begin
      if (status == int'(ST_READ_ERROR) || status == int'(ST_WRITE_ERROR)) pp_cov[PP_COV_ERROR] += 1;
    end
    // An aborted completion carries PP = 0, so the abort of a post-processor test's job is
    // known by the descriptor's PP flag.
    if (status == int'(ST_ABORTED) && pp_expected.exists(cid) && desc_pp.exists(cid) &&
        desc_pp[cid] != 0)
      pp_cov[PP_COV_ABORTED] += 1;
  endfunction

  initial begin
    forever begin
      @(posedge clk_i);
      if (rst_ni && !consumer_pause) begin
        automatic int taken = 0;
        while (u_mem.read_byte(cq_base + 16 * cq_head + 3) >> 7 == 8'(cq_phase) && taken < 8) begin
          take_completion();
          taken++;
        end
        if (taken > 0 && consumer_doorbell) reg_write(REG_CQ_HEAD, 32'(cq_head));
      end
    end
  end

  // Waits until every submitted job has its completion
  task automatic wait_all(input int unsigned limit = 2000000);
    longint unsigned start = cycle;
    while (dgn_dpi_tlm_outstanding() != 0) begin
      @(posedge clk_i);
      if (cycle - start > 64'(limit)) begin
        fail($sformatf("%0d jobs still without completion after %0d cycles",
                       dgn_dpi_tlm_outstanding(), limit));
        break;
      end
    end
  endtask

  // WATCHDOG
  longint unsigned watchdog = 5000000;
  initial begin
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    wait (cycle > watchdog);
    $fatal(1, "tb: watchdog expired after %0d cycles", watchdog);
  end

  // SETUP
  task automatic do_reset(input int cycles = 8);
    dgn_dpi_tlm_stats_clear();
    u_mem.clear_error_log();
    rst_ni <= 1'b0;
    mem_rst_ni <= 1'b0;
    repeat (cycles) @(posedge clk_i);
    rst_ni <= 1'b1;
    mem_rst_ni <= 1'b1;
    @(posedge clk_i);
  endtask

  task automatic slot_enable(int slot, bit expect_ok = 1'b1);
    logic [31:0] status;
    int unsigned n = 0;
    reg_write(REG_SLOT_CTRL0 + 16'(4 * slot), 32'h1);
    do begin
      repeat (8) @(posedge clk_i);
      reg_read(REG_SLOT_STATUS0 + 16'(4 * slot), status);
      n++;
    end while (status[SLOT_CHECKING_BIT] && n < 200);
    if (status[SLOT_ENABLED_BIT] != expect_ok)
      fail($sformatf("slot %0d enable: status %h", slot, status));
    dgn_dpi_tlm_slot_enable(slot, int'(status[SLOT_ENABLED_BIT]));
  endtask

  // The table has no reset image: load the model's default matrix of a slot through the
  // window, leaving out one column if asked.
  task automatic slot_load_default(int slot, int skip_col = -1);
    dgn_dpi_code_reset(slot);
    reg_write(REG_SLOT_CFG0 + 16'(4 * slot), 32'(dgn_dpi_code_get_cfg(slot)));
    for (int c = 0; c < KB; c++) begin
      if (c == skip_col) continue;
      for (int g = 0; g < 4; g++) begin
        reg_write(REG_CT_WINDOW + 16'(CT_SLOT_STRIDE * slot) + 16'(4 * (4 * c + g)),
                  32'(dgn_dpi_code_get_circ(slot, c, g)));
      end
    end
  endtask

  task automatic slots_default_setup();
    for (int s = 0; s < 3; s++) begin
      slot_load_default(s);
      slot_enable(s);
    end
  endtask

  task automatic slot_disable(int slot);
    reg_write(REG_SLOT_CTRL0 + 16'(4 * slot), 32'h0);
    dgn_dpi_tlm_slot_enable(slot, 0);
  endtask

  task automatic standard_setup();
    do_reset();
    reg_expect(REG_VERSION, '1, VERSION_VALUE, "version");
    slots_default_setup();
    rings_setup(256, 256);
    engine_enable();
  endtask

  task automatic memory_profile(int latency, int ready, int valid);
    u_mem.read_latency = latency;
    u_mem.ready_percent = ready;
    u_mem.valid_percent = valid;
  endtask

  // Every ready high, each R burst offered read_latency cycles after its AR and each B
  // write_latency cycles after its last W beat
  task automatic memory_fixed(int read_latency, int write_latency);
    memory_profile(read_latency, 100, 100);
    u_mem.write_latency = write_latency;
    u_mem.aw_wait_percent = 0;
    u_mem.wlast_after_aw = 1'b0;
    u_mem.interleave = 1'b0;
    u_mem.reorder = 1'b0;
    u_mem.in_order = 1'b1;
    u_mem.read_hold = '0;
    u_mem.ar_every = 1;
    u_mem.r_every = 1;
    u_mem.aw_every = 1;
    u_mem.w_every = 1;
  endtask

  // Statistics against the bounds kept by the model
  task automatic stats_check();
    string names[6] = '{"STAT_DECODES", "STAT_CORRECTED", "STAT_UNCORR", "STAT_CRC_FAIL",
                        "STAT_BITS", "STAT_ITERS"};
    for (int k = 0; k < 6; k++) begin
      logic [31:0] value;
      int lo;
      int hi;
      dgn_dpi_tlm_stat_bounds(k, lo, hi);
      reg_read(REG_STAT_DECODES + 16'(4 * k), value);
      if (value < 32'(lo) || value > 32'(hi))
        fail($sformatf("%s reads %0d, expected %0d..%0d", names[k], value, lo, hi));
    end
  endtask

  // ERR_* registers against the failing bursts the memory handed out
  task automatic err_log_check();
    logic [31:0] info;
    reg_expect(REG_ERR_COUNT, '1, 32'(u_mem.err_responses), "failing burst count");
    reg_read(REG_ERR_INFO, info);
    if (u_mem.err_responses == 0) begin
      if (info != 0) fail($sformatf("ERR_INFO %h with no failing burst", info));
    end else begin
      if (info[ERR_INFO_VALID_BIT] != 1'b1 || info[1:0] != u_mem.err_last_resp ||
          info[ERR_INFO_WRITE_BIT] != u_mem.err_last_write ||
          info[4:3] != u_mem.err_last_id[3:2])
        fail($sformatf("ERR_INFO %h, the latest failing burst was %s resp %0d id %h", info,
                       u_mem.err_last_write ? "B" : "R", u_mem.err_last_resp, u_mem.err_last_id));
      if (!(u_mem.err_last_write && u_mem.err_last_id[3:2] == 2'(WR_CPL)) && info[31:16] != 0)
        fail($sformatf("ERR_INFO %h holds a CID for an error outside a completion write", info));
      reg_expect(REG_ERR_ADDR_LO, '1, u_mem.err_last_addr[31:0], "ERR_ADDR_LO");
      reg_expect(REG_ERR_ADDR_HI, '1, 32'(u_mem.err_last_addr[39:32]), "ERR_ADDR_HI");
    end
  endtask

  // Statistics and error log clear, engine left as it is
  task automatic stat_clear();
    logic [31:0] ctrl;
    reg_read(REG_CTRL, ctrl);
    reg_write(REG_CTRL, ctrl | 32'h4);
    dgn_dpi_tlm_stats_clear();
    u_mem.clear_error_log();
  endtask

  // WAIT-BOUND GRANTS
  // Under the conditions of the fast-path target no min-sum burst may wait MS_WAIT cycles
  // (interface specification, Min-sum wait bound), so the throughput tests fail on any
  // grant that the bound forced. The netlist has no such signal, so gate-level runs skip it.
  int unsigned wait_grants[2] = '{0, 0};  // read, write

`ifndef GATE_LEVEL
  always @(posedge clk_i) begin
    if (u_dut.u_axi_mgr.u_rd.wait_grant) wait_grants[0]++;
    if (u_dut.u_axi_mgr.u_wr.wait_grant) wait_grants[1]++;
  end
`endif

  // ENCODER TAIL HOLD
  // An encoder tail may hold the write channel for ENC_TAIL_HOLD cycles, not counting those
  // in which the memory holds AW or W, all write bursts are outstanding, or the encoder
  // waits for a source beat (interface specification, Min-sum wait bound).
  localparam int ENC_TAIL_HOLD = 128;
  int enc_tail_cycles = 0;
  int enc_tail_worst = 0;
  int enc_tails = 0;

`ifndef GATE_LEVEL
  always @(posedge clk_i) begin
    automatic bit held = (awvalid && !awready) || (wvalid && !wready)
                         || (u_dut.u_axi_mgr.u_wr.u_issue.count_q == AXI_MAX_OUTSTANDING)
                         || (u_dut.u_encoder.src_left_q != 0 && !u_dut.rd_beat_valid[RD_ENC]);
    automatic int cycles = enc_tail_cycles + int'(!held);
    if (!rst_ni || !u_dut.u_axi_mgr.u_wr.enc_lock) begin
      enc_tail_cycles <= 0;
    end else begin
      if (enc_tail_cycles == 0) enc_tails <= enc_tails + 1;
      enc_tail_cycles <= cycles;
      if (cycles > enc_tail_worst) enc_tail_worst <= cycles;
      if (cycles == ENC_TAIL_HOLD + 1)
        fail($sformatf("an encoder tail held the write channel for more than %0d cycles",
                       ENC_TAIL_HOLD));
    end
  end
`endif

  function automatic void check_no_wait_grant();
    $display("tb: wait-bound grants: %0d read, %0d write", wait_grants[0], wait_grants[1]);
    if (wait_grants[0] != 0 || wait_grants[1] != 0)
      fail("a min-sum burst waited MS_WAIT cycles under the fast-path target conditions");
  endfunction

  task automatic finish_checks();
    wait_all();
    engine_drain();
    stats_check();
    err_log_check();
    reg_expect(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), "submission head after the drain");
    reg_expect(REG_CQ_TAIL, 32'h1_0FFF, {15'd0, cq_phase, 4'd0, 12'(cq_head)},
               "completion tail after the drain");
    if (dgn_dpi_tlm_errors() != 0) fail($sformatf("%0d model mismatches", dgn_dpi_tlm_errors()));
    if (u_mem.errors != 0) fail($sformatf("%0d AXI protocol or write-range errors", u_mem.errors));
    if (completed != submitted)
      fail($sformatf("%0d completions for %0d submissions", completed, submitted));
    // nothing may complete twice, even well after the drain
    repeat (200) @(posedge clk_i);
    if (completed != submitted)
      fail($sformatf("%0d completions for %0d submissions after the drain", completed, submitted));
    if (enc_tails != 0)
      $display("tb: %0d encoder tails, the longest held the write channel %0d cycles, limit %0d",
               enc_tails, enc_tail_worst, ENC_TAIL_HOLD);
    $display("tb: decodes ending at stages 0, 1, 2: %0d %0d %0d, %0d OK decodes checked for syndrome and CRC",
             stage_count[0], stage_count[1], stage_count[2], corrected_checked);
    $display("tb: %0d jobs, %0d completions checked, status counts OK %0d UNC %0d CRC %0d ABT %0d RD %0d WR %0d BAD %0d SLOT %0d EST %0d",
             submitted, dgn_dpi_tlm_checked(), status_count[0], status_count[1], status_count[2],
             status_count[3], status_count[4], status_count[5], status_count[6], status_count[7],
             status_count[8]);
  endtask

  // Every job has released its slot once the block is idle, whatever the test did to it
  task automatic slot_use_check();
    logic [31:0] status;
    string counts = "";
    wait_all();
    reg_poll(REG_STATUS, 32'h1, 32'h1, 20000, "idle at the end of the test");
    for (int s = 0; s < SLOTS; s++) begin
      reg_read(REG_SLOT_STATUS0 + 16'(4 * s), status);
      counts = $sformatf("%s %0d", counts, status[14:8]);
      if (status[14:8] != 0)
        fail($sformatf("slot %0d ends the test with USE %0d (SLOT_STATUS %h)", s, status[14:8],
                       status));
    end
    $display("tb: slot use counts at the end:%s", counts);
  endtask

  `include "tb_tests.svh"
  `include "tb_tests_spec.svh"
  `include "tb_tests_ms.svh"
  `include "tb_tests_gate.svh"
  `include "tb_tests_est.svh"
  `include "tb_tests_xor.svh"
  `include "tb_tests_xor_load.svh"
  `include "tb_tests_pp.svh"

  // TEST SELECTION
  // Each test runs in an initial block of its own. Verilator inlines every task, and one block
  // that called all tests became a single coroutine too large for the C++ compiler.
  string test_name;
  int test_seed;
  bit test_started = 1'b0;
  bit test_finished = 1'b0;

`define TB_TEST(TASK, NAME) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      void'($urandom(test_seed)); \
      TASK(); \
      test_finished = 1'b1; \
    end \
  end

  `TB_TEST(test_smoke, "test_smoke")
  `TB_TEST(test_encode, "test_encode")
  `TB_TEST(test_decode, "test_decode")
  `TB_TEST(test_geometry, "test_geometry")
  `TB_TEST(test_erased, "test_erased")
  `TB_TEST(test_abort, "test_abort")
  `TB_TEST(test_slot, "test_slot")
  `TB_TEST(test_axi_err, "test_axi_err")
  `TB_TEST(test_cq_full, "test_cq_full")
  `TB_TEST(test_reg_midjob, "test_reg_midjob")
  `TB_TEST(test_crc_mismatch, "test_crc_mismatch")
  `TB_TEST(test_reset, "test_reset")
  `TB_TEST(test_bad_desc, "test_bad_desc")
  `TB_TEST(test_throughput, "test_throughput")
  `TB_TEST(test_ct_ram, "test_ct_ram")
  `TB_TEST(test_random, "test_random")
  `TB_TEST(test_one, "test_one")

  initial begin
    string known[] = '{"test_smoke", "test_encode", "test_decode", "test_geometry", "test_erased", "test_abort", "test_slot", "test_axi_err", "test_cq_full", "test_reg_midjob", "test_crc_mismatch", "test_reset", "test_bad_desc", "test_throughput", "test_ct_ram", "test_random", "test_one", "test_spec", "test_ms_hard", "test_ms_soft", "test_escalate", "test_ms_layer_share", "test_ms_erased", "test_ms_abort", "test_ms_slot", "test_ms_short", "test_ms_reset", "test_ms_random", "test_throughput_soft", "test_ct_window_wait", "test_gate_mix", "test_est_sweep", "test_est_past_level", "test_est_clean", "test_est_one", "test_est_errors", "test_est_err_after_halt", "test_est_geometry", "test_est_mix", "test_est_throughput", "test_xor_stripe", "test_xor_mismatch", "test_xor_sizes", "test_xor_errors", "test_xor_abort", "test_xor_bad", "test_xor_reorder", "test_ms_wait", "test_xor_random", "test_xor_reset", "test_pp_rescue", "test_pp_fail", "test_pp_off", "test_pp_limits", "test_pp_one_row", "test_pp_errors", "test_pp_random", "test_pp_reset", "test_pp_bound", "test_pp_escalate", "test_ms_chain", "test_pp_error_stats", "test_enc_latency", "test_enc_contend"};
    bit found = 1'b0;
    // Without +SEED the simulator's own seed picks one, so every seed of a run differs
    if (!$value$plusargs("SEED=%d", test_seed)) test_seed = int'($urandom_range(1_000_000, 1));
    dgn_dpi_tlm_reset();
    dgn_dpi_channel_seed(test_seed);
    for (int s = 0; s < 4; s++) dgn_dpi_code_reset(s);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "test_smoke";
    $display("tb: running %s, seed %0d", test_name, test_seed);
    foreach (known[i]) if (known[i] == test_name) found = 1'b1;
    if (found) begin
      test_started = 1'b1;
      wait (test_finished);
      slot_use_check();
    end else begin
      fail($sformatf("unknown test %s", test_name));
    end
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("tb: %s FAILED with %0d errors", test_name, errors);
      $display("0 passed, 1 failed");
      $fatal(1, "tb: %s failed", test_name);
    end
  end

  // Placed after the selection block, so the seeds of the other tests stay as they were
  `TB_TEST(test_spec, "test_spec")
  `TB_TEST(test_ms_hard, "test_ms_hard")
  `TB_TEST(test_ms_soft, "test_ms_soft")
  `TB_TEST(test_escalate, "test_escalate")
  `TB_TEST(test_ms_layer_share, "test_ms_layer_share")
  `TB_TEST(test_ms_erased, "test_ms_erased")
  `TB_TEST(test_ms_abort, "test_ms_abort")
  `TB_TEST(test_ms_slot, "test_ms_slot")
  `TB_TEST(test_ms_short, "test_ms_short")
  `TB_TEST(test_ms_reset, "test_ms_reset")
  `TB_TEST(test_ms_random, "test_ms_random")
  `TB_TEST(test_throughput_soft, "test_throughput_soft")
  `TB_TEST(test_ct_window_wait, "test_ct_window_wait")

  // Static processes of the window test, placed last for the same reason
  `include "tb_tests_ct.svh"
  `TB_TEST(test_gate_mix, "test_gate_mix")
  `TB_TEST(test_est_sweep, "test_est_sweep")
  `TB_TEST(test_est_past_level, "test_est_past_level")
  `TB_TEST(test_est_clean, "test_est_clean")
  `TB_TEST(test_est_one, "test_est_one")
  `TB_TEST(test_est_errors, "test_est_errors")
  `TB_TEST(test_est_geometry, "test_est_geometry")
  `TB_TEST(test_est_mix, "test_est_mix")
  `TB_TEST(test_est_throughput, "test_est_throughput")
  `TB_TEST(test_est_err_after_halt, "test_est_err_after_halt")
  `TB_TEST(test_xor_stripe, "test_xor_stripe")
  `TB_TEST(test_xor_mismatch, "test_xor_mismatch")
  `TB_TEST(test_xor_sizes, "test_xor_sizes")
  `TB_TEST(test_xor_errors, "test_xor_errors")
  `TB_TEST(test_xor_abort, "test_xor_abort")
  `TB_TEST(test_xor_bad, "test_xor_bad")
  `TB_TEST(test_xor_reorder, "test_xor_reorder")
  `TB_TEST(test_ms_wait, "test_ms_wait")
  `TB_TEST(test_xor_random, "test_xor_random")
  `TB_TEST(test_xor_reset, "test_xor_reset")
  `TB_TEST(test_pp_rescue, "test_pp_rescue")
  `TB_TEST(test_pp_fail, "test_pp_fail")
  `TB_TEST(test_pp_off, "test_pp_off")
  `TB_TEST(test_pp_limits, "test_pp_limits")
  `TB_TEST(test_pp_one_row, "test_pp_one_row")
  `TB_TEST(test_pp_errors, "test_pp_errors")
  `TB_TEST(test_pp_random, "test_pp_random")
  `TB_TEST(test_pp_reset, "test_pp_reset")
  `TB_TEST(test_pp_bound, "test_pp_bound")
  `TB_TEST(test_pp_escalate, "test_pp_escalate")
  `TB_TEST(test_ms_chain, "test_ms_chain")
  `TB_TEST(test_pp_error_stats, "test_pp_error_stats")
  `include "tb_tests_enc_latency.svh"
  `TB_TEST(test_enc_latency, "test_enc_latency")
  `include "tb_tests_enc_contend.svh"
  `TB_TEST(test_enc_contend, "test_enc_contend")

  // POST-PROCESSOR COVER POINTS
  `DGN_COVER(PpRescue_C, pp_cov[PP_COV_RESCUE] != $past(pp_cov[PP_COV_RESCUE]))
  `DGN_COVER(PpFailAgain_C, pp_cov[PP_COV_FAIL] != $past(pp_cov[PP_COV_FAIL]))
  `DGN_COVER(PpNotTriggered_C, pp_cov[PP_COV_HELD] != $past(pp_cov[PP_COV_HELD]))
  `DGN_COVER(PpAfterEscalation_C, pp_cov[PP_COV_ESCALATED] != $past(pp_cov[PP_COV_ESCALATED]))
  `DGN_COVER(PpWeight16_C, pp_cov[PP_COV_W16] != $past(pp_cov[PP_COV_W16]))
  `DGN_COVER(PpDataError_C, pp_cov[PP_COV_ERROR] != $past(pp_cov[PP_COV_ERROR]))
  `DGN_COVER(PpAborted_C, pp_cov[PP_COV_ABORTED] != $past(pp_cov[PP_COV_ABORTED]))
`ifndef GATE_LEVEL
  // The engine's list holds two or more checks, all of one row, as the erase pass begins
  `DGN_COVER(PpListOneRow_C, pp_rtl_one_row != $past(pp_rtl_one_row))
`endif

  // XOR AND WAIT-BOUND COVER POINTS
  `DGN_COVER(MsReadOvertakes_C, xor_cov[XOR_COV_MS_OVERTAKE] != $past(xor_cov[XOR_COV_MS_OVERTAKE]))
  `DGN_COVER(MsReadInterleaved_C, xor_cov[XOR_COV_MS_INTERLEAVE] != $past(xor_cov[XOR_COV_MS_INTERLEAVE]))
`ifndef GATE_LEVEL
  // Any min-sum read burst that the bound put first, as the read channel grants it
  `DGN_COVER(MsWaitBoundRead_C, u_dut.u_axi_mgr.u_rd.wait_grant)
`endif
  `DGN_COVER(MsWaitBoundWrite_C, xor_cov[XOR_COV_WAIT_WRITE] != $past(xor_cov[XOR_COV_WAIT_WRITE]))
  `DGN_COVER(XorResetReads_C, xor_cov[XOR_COV_RESET_READS] != $past(xor_cov[XOR_COV_RESET_READS]))
  `DGN_COVER(XorResetOutput_C, xor_cov[XOR_COV_RESET_OUTPUT] != $past(xor_cov[XOR_COV_RESET_OUTPUT]))

  // ESTIMATE COVER POINTS
  // Each fires in the cycle after take_completion counted a record or outcome.
  `DGN_COVER(EstEdgeLo_C, est_cov[EST_COV_EDGE_LO] != $past(est_cov[EST_COV_EDGE_LO]))
  `DGN_COVER(EstEdgeHi_C, est_cov[EST_COV_EDGE_HI] != $past(est_cov[EST_COV_EDGE_HI]))
  `DGN_COVER(EstFew_C, est_cov[EST_COV_FEW] != $past(est_cov[EST_COV_FEW]))
  `DGN_COVER(EstTieRun_C, est_cov[EST_COV_TIE] != $past(est_cov[EST_COV_TIE]))
  `DGN_COVER(EstOffsetPositive_C, est_cov[EST_COV_OFFSET_POS] != $past(est_cov[EST_COV_OFFSET_POS]))
  `DGN_COVER(EstOffsetNegative_C, est_cov[EST_COV_OFFSET_NEG] != $past(est_cov[EST_COV_OFFSET_NEG]))
  `DGN_COVER(EstListReadError_C, est_cov[EST_COV_LIST_ERROR] != $past(est_cov[EST_COV_LIST_ERROR]))

endmodule
/* verilator lint_on UNUSEDSIGNAL */
