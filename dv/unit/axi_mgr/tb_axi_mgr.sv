// Unit testbench of the AXI manager against a reordering, error-injecting memory.
module tb_axi_mgr;
  import dgn_pkg::*;
  import tb_axi_pkg::*;

  localparam longint unsigned STALL_LIMIT = 20000;  // cycles without any handshake
  localparam longint unsigned CYCLE_LIMIT = 1500000;
  localparam longint unsigned DRAIN_LIMIT = 200000;

  localparam addr_t READ_BASE = 40'h10_0000_0000;
  localparam addr_t WRITE_BASE = 40'h20_0000_0000;
  localparam addr_t CLIENT_STRIDE = 40'h00_1000_0000;
  localparam addr_t READ_SPAN = 40'h00_0004_0000;  // random reads stay inside this window

  typedef struct packed {
    addr_t       addr;
    int unsigned beats;
    int unsigned beat;   // next beat to check
    logic        err;    // expected write response error
    int unsigned seq;
  } xfer_t;

  typedef struct packed {
    line_t       data;
    mask_t       strb;
    logic        last;
    int unsigned seq;
  } wbeat_t;

  typedef struct packed {
    addr_t      addr;
    logic [1:0] resp;
  } err_event_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT WIRING
  logic         [RD_CLIENTS-1:0] rd_req_valid;
  dgn_xfer_t    [RD_CLIENTS-1:0] rd_req;
  logic         [RD_CLIENTS-1:0] rd_req_ready;
  logic         [RD_CLIENTS-1:0] rd_beat_valid;
  dgn_rbeat_t                    rd_beat;
  logic         [RD_CLIENTS-1:0] rd_beat_ready;
  logic         [WR_CLIENTS-1:0] wr_req_valid;
  dgn_xfer_t    [WR_CLIENTS-1:0] wr_req;
  logic         [WR_CLIENTS-1:0] wr_req_ready;
  logic         [WR_CLIENTS-1:0] wr_beat_valid;
  dgn_wbeat_t   [WR_CLIENTS-1:0] wr_beat;
  logic         [WR_CLIENTS-1:0] wr_beat_ready;
  logic         [WR_CLIENTS-1:0] wr_rsp_valid;
  logic         [WR_CLIENTS-1:0] wr_rsp_err;
  logic         [WR_CLIENTS-1:0] wr_rsp_ready;
  dgn_axi_err_t                  axi_err;
  logic                          idle;

  logic         [  AXI_ID_W-1:0] awid;
  logic         [AXI_ADDR_W-1:0] awaddr;
  logic         [           7:0] awlen;
  logic         [           2:0] awsize;
  logic         [           1:0] awburst;
  logic                          awlock;
  logic         [           3:0] awcache;
  logic         [           2:0] awprot;
  logic         [           3:0] awqos;
  logic                          awvalid;
  logic                          awready;
  logic         [AXI_DATA_W-1:0] wdata;
  logic         [AXI_STRB_W-1:0] wstrb;
  logic                          wlast;
  logic                          wvalid;
  logic                          wready;
  logic         [  AXI_ID_W-1:0] bid;
  logic         [           1:0] bresp;
  logic                          bvalid;
  logic                          bready;
  logic         [  AXI_ID_W-1:0] arid;
  logic         [AXI_ADDR_W-1:0] araddr;
  logic         [           7:0] arlen;
  logic         [           2:0] arsize;
  logic         [           1:0] arburst;
  logic                          arlock;
  logic         [           3:0] arcache;
  logic         [           2:0] arprot;
  logic         [           3:0] arqos;
  logic                          arvalid;
  logic                          load_soon = 1'b0;  // fast-path loader lookahead
  logic                          enc_stream;  // encoder beats one a cycle
  logic                          enc_tail = 1'b0;  // encoder's last source beats due
  logic                          enc_clear;
  logic                          arready;
  logic         [  AXI_ID_W-1:0] rid;
  logic         [AXI_DATA_W-1:0] rdata;
  logic         [           1:0] rresp;
  logic                          rlast;
  logic                          rvalid;
  logic                          rready;

  dgn_axi_mgr u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_i       (rd_req),
      .rd_req_ready_o (rd_req_ready),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_o      (rd_beat),
      .rd_beat_ready_i(rd_beat_ready),
      .load_soon_i    (load_soon),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_i       (wr_req),
      .wr_req_ready_o (wr_req_ready),
      .wr_beat_valid_i(wr_beat_valid),
      .wr_beat_i      (wr_beat),
      .wr_beat_ready_o(wr_beat_ready),
      .enc_stream_i   (enc_stream),
      .enc_tail_i     (enc_tail),
      .enc_clear_o    (enc_clear),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_err_o   (wr_rsp_err),
      .wr_rsp_ready_i (wr_rsp_ready),
      .err_o          (axi_err),
      .idle_o         (idle),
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

  // CLIENT STATE
  xfer_t rd_todo[RD_CLIENTS][$];
  xfer_t rd_open[RD_CLIENTS][$];
  xfer_t wr_todo[WR_CLIENTS][$];
  wbeat_t wbeat_todo[WR_CLIENTS][$];
  xfer_t wr_open[WR_CLIENTS][$];
  err_event_t err_expected[2][RD_CLIENTS][$];
  int unsigned wr_seq[WR_CLIENTS];
  int unsigned wr_accepted[WR_CLIENTS];
  int unsigned wr_pushed[WR_CLIENTS];  // beats handed to the manager
  int unsigned wr_retired[WR_CLIENTS];  // beats of answered transfers
  addr_t wr_next[WR_CLIENTS];

  // Client knobs
  int unsigned req_pct = 60;
  int unsigned rd_ready_pct = 80;
  int unsigned wbeat_pct = 80;
  int unsigned rsp_ready_pct = 70;
  int unsigned data_lead = 1;  // transfers whose beats may precede their request
  bit hold_req = 1'b0;
  // Encoder stream: 0 off, 1 the last stream_tail beats of a transfer one a cycle as the
  // encoder offers them, 2 the same beats with gaps, which the encoder never leaves
  int unsigned stream_mode = 0;
  int unsigned stream_tail = 20;
  // Encoder tail (phase enc-tail). With tail_arm set, the encoder client acts as the encoder
  // does around its last source beats: it holds its beats back once tail_at of them are left
  // (or, with tail_by_cycle, until cycle tail_cycle), raises enc_tail, hands over tail_free more
  // beats and then holds the rest until it has seen enc_clear high under the tail (the encoder
  // takes its third-last source beat then), and drops enc_tail with its last beat. Its stream
  // flag stays low until then, because the encoder raises it only after its last source beat.
  bit tail_arm = 1'b0;
  int unsigned tail_at = ENC_TAIL_SRC + ENC_TAIL_LEAD;
  bit tail_by_cycle = 1'b0;
  longint unsigned tail_cycle = 0;
  int unsigned tail_free = 0;
  bit tail_cleared;  // enc_clear seen under the tail
  int unsigned tail_pushed;  // beats handed over under the tail

  // Statistics
  int unsigned rd_xfers, wr_xfers, rd_beats, wr_beats_sent, err_events, rd_err_beats, wr_err_rsps;
  int unsigned early_grants;  // encoder bursts granted before all their beats were buffered
  int unsigned enc_w_waits;  // cycles the W register waited for an encoder beat
  longint unsigned enc_last_push;  // cycle the last beat of an encoder transfer was handed over
  longint unsigned enc_tail_max;  // cycles from there to its W beat on the bus
  longint unsigned cycle;
  longint unsigned last_progress;

  // STIMULUS HELPERS
  function automatic void queue_read(input int c, input addr_t addr, input int unsigned beats);
    addr_t             a;
    int unsigned       left;
    int unsigned       n;
    logic        [1:0] first;
    logic        [1:0] resp;
    rd_todo[c].push_back('{addr: addr, beats: beats, beat: 0, err: 1'b0, seq: 0});
    a    = addr;
    left = beats;
    while (left != 0) begin
      n     = burst_beats(a, left);
      first = AXI_RESP_OKAY;
      for (int unsigned k = 0; k < n; k++) begin
        resp = resp_at(1'b0, a + addr_t'(k) * BEAT_BYTES);
        if (!first[1] && resp[1]) first = resp;
      end
      if (first[1]) err_expected[0][c].push_back('{addr: a, resp: first});
      a    = a + addr_t'(n) * BEAT_BYTES;
      left = left - n;
    end
  endfunction

  // strb_mode 0: full beats, 1: random strobes, 2: full beats with a partial final beat
  function automatic void queue_write(input int c, input addr_t addr, input int unsigned beats,
                                      input int strb_mode);
    addr_t             a;
    addr_t             line;
    int unsigned       left;
    int unsigned       n;
    int unsigned       index;
    logic        [1:0] first;
    logic        [1:0] resp;
    logic              any_err;
    wbeat_t            beat;
    index   = 0;
    any_err = 1'b0;
    a       = addr;
    left    = beats;
    while (left != 0) begin
      n     = burst_beats(a, left, write_window(c));
      first = AXI_RESP_OKAY;
      for (int unsigned k = 0; k < n; k++) begin
        resp = resp_at(1'b1, a + addr_t'(k) * BEAT_BYTES);
        if (!first[1] && resp[1]) first = resp;
      end
      if (first[1]) begin
        err_expected[1][c].push_back('{addr: a, resp: first});
        any_err = 1'b1;
      end
      for (int unsigned k = 0; k < n; k++) begin
        for (int w = 0; w < AXI_DATA_W / 32; w++) beat.data[32*w+:32] = $urandom;
        case (strb_mode)
          1: beat.strb = mask_t'($urandom);
          2:
          beat.strb = (index == beats - 1) ? mask_t'((64'd1 << (1 + $urandom_range(30))) - 1) : '1;
          default: beat.strb = '1;
        endcase
        beat.last = (index == beats - 1);
        beat.seq  = wr_seq[c];
        wbeat_todo[c].push_back(beat);
        // Error bursts are not stored by the memory, so they leave no trace in the shadow.
        line = (a + addr_t'(k) * BEAT_BYTES) / BEAT_BYTES;
        if (!first[1] && (beat.strb != '0)) begin
          if (!shadow_data.exists(line)) begin
            shadow_data[line] = '0;
            shadow_mask[line] = '0;
          end
          if ((shadow_mask[line] & beat.strb) != '0) begin
            fail($sformatf("testbench wrote line %0h twice", line));
          end
          shadow_data[line] = merge(shadow_data[line], beat.data, beat.strb);
          shadow_mask[line] = shadow_mask[line] | beat.strb;
        end
        index++;
      end
      a    = a + addr_t'(n) * BEAT_BYTES;
      left = left - n;
    end
    wr_todo[c].push_back('{addr: addr, beats: beats, beat: 0, err: any_err, seq: wr_seq[c]});
    wr_seq[c]++;
  endfunction

  // Next free write address of a client, with a random offset inside a 512-byte window
  function automatic addr_t alloc_write(input int c, input int unsigned beats, input bit aligned);
    addr_t a;
    a = wr_next[c];
    if (!aligned) a = a + addr_t'($urandom_range(32'(WINDOW_BEATS) - 1)) * BEAT_BYTES;
    wr_next[c] = (a + addr_t'(beats) * BEAT_BYTES + BOUNDARY - 1) / BOUNDARY * BOUNDARY;
    return a;
  endfunction

  function automatic addr_t random_read_addr(input int c);
    return READ_BASE + CLIENT_STRIDE * addr_t'(c) +
        addr_t'($urandom_range(int'(READ_SPAN / BEAT_BYTES) - 1)) * BEAT_BYTES;
  endfunction

  function automatic int unsigned random_beats();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 45) return $urandom_range(1, 16);
    if (pick < 80) return $urandom_range(17, 64);
    return $urandom_range(65, 255);
  endfunction

  function automatic int unsigned head_xfer_beats(input int c);
    int unsigned n;
    n = 0;
    while ((n < wbeat_todo[c].size()) && (wbeat_todo[c][n].seq == wbeat_todo[c][0].seq)) n++;
    return n;
  endfunction

  function automatic bit chance(input int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic bit traffic_done();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if ((rd_todo[c].size() != 0) || (rd_open[c].size() != 0)) return 1'b0;
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if ((wr_todo[c].size() != 0) || (wbeat_todo[c].size() != 0)) return 1'b0;
      if (wr_open[c].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void compare_line(input addr_t line);
    logic has_mem;
    logic has_shadow;
    has_mem    = mem_data.exists(line);
    has_shadow = shadow_data.exists(line);
    if (has_mem != has_shadow) begin
      fail($sformatf(
           "line %0h: memory %s written, shadow %s",
           line * BEAT_BYTES,
           has_mem ? "is" : "not",
           has_shadow ? "is" : "not"
           ));
    end else if (has_mem) begin
      if (mem_mask[line] != shadow_mask[line]) begin
        fail($sformatf(
             "line %0h: strobes %h, expected %h",
             line * BEAT_BYTES,
             mem_mask[line],
             shadow_mask[line]
             ));
      end else if (merge(
              '0, mem_data[line], mem_mask[line]
          ) != merge(
              '0, shadow_data[line], shadow_mask[line]
          )) begin
        fail($sformatf("line %0h: data differs from the bytes written", line * BEAT_BYTES));
      end
    end
  endfunction

  function automatic void compare_memory();
    foreach (shadow_data[line]) compare_line(line);
    foreach (mem_data[line]) begin
      if (!shadow_data.exists(line)) compare_line(line);
    end
  endfunction

  function automatic void clear_clients();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_todo[c].delete();
      rd_open[c].delete();
      err_expected[0][c].delete();
      err_expected[1][c].delete();
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_todo[c].delete();
      wbeat_todo[c].delete();
      wr_open[c].delete();
      wr_seq[c]      = 0;
      wr_accepted[c] = 0;
      wr_pushed[c]   = 0;
      wr_retired[c]  = 0;
    end
    mem_data.delete();
    mem_mask.delete();
    shadow_data.delete();
    shadow_mask.delete();
  endfunction

  // CLIENTS AND CHECKERS
  logic       [RD_CLIENTS-1:0] beat_hold;
  dgn_rbeat_t                  beat_prev;
  logic       [WR_CLIENTS-1:0] rsp_hold;
  logic       [WR_CLIENTS-1:0] rsp_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid  <= '0;
      rd_req        <= '0;
      rd_beat_ready <= '0;
      wr_req_valid  <= '0;
      wr_req        <= '0;
      wr_beat_valid <= '0;
      wr_beat       <= '0;
      enc_stream    <= 1'b0;
      wr_rsp_ready  <= '0;
      enc_tail      <= 1'b0;
      beat_hold     <= '0;
      rsp_hold      <= '0;
    end else begin
      bit    busy;
      bit    stream_next;
      bit    tail;
      bit    enc_hold;
      bit    enc_last_now;
      bit    tail_next;
      xfer_t x;
      addr_t a;
      logic [1:0] resp;

      // Idle must stay low while the clients wait on anything
      busy = 1'b0;
      for (int c = 0; c < RD_CLIENTS; c++) busy |= (rd_open[c].size() != 0);
      for (int c = 0; c < WR_CLIENTS; c++) begin
        busy |= (wr_open[c].size() != 0) || (wr_pushed[c] != wr_retired[c]);
      end
      if (busy && idle) fail("idle_o high with transfers in flight");
      if (idle && (arvalid || awvalid || wvalid)) fail("idle_o high with a valid address or data");

      // Client handshake stability
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (beat_hold[c] && (!rd_beat_valid[c] || (rd_beat != beat_prev))) begin
          fail($sformatf("read client %0d: beat dropped or changed before ready", c));
        end
      end
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (rsp_hold[c] && (!wr_rsp_valid[c] || (wr_rsp_err[c] != rsp_prev[c]))) begin
          fail($sformatf("write client %0d: response dropped or changed before ready", c));
        end
      end
      beat_hold <= rd_beat_valid & ~rd_beat_ready;
      beat_prev <= rd_beat;
      rsp_hold  <= wr_rsp_valid & ~wr_rsp_ready;
      rsp_prev  <= wr_rsp_err;

      // Error events
      if (axi_err.valid) begin
        err_events++;
        if (err_expected[axi_err.write][axi_err.client].size() == 0) begin
          fail($sformatf(
               "unexpected error event: write %0d client %0d addr %0h resp %0d",
               axi_err.write,
               axi_err.client,
               axi_err.addr,
               axi_err.resp
               ));
        end else begin
          err_event_t e;
          e = err_expected[axi_err.write][axi_err.client].pop_front();
          if ((e.addr != axi_err.addr) || (e.resp != axi_err.resp)) begin
            fail($sformatf(
                 "error event write %0d client %0d: addr %0h resp %0d, expected %0h %0d",
                 axi_err.write,
                 axi_err.client,
                 axi_err.addr,
                 axi_err.resp,
                 e.addr,
                 e.resp
                 ));
          end
        end
      end

      // Read beats
      if ($countones(rd_beat_valid) > 1) fail("rd_beat_valid_o not one-hot");
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (rd_beat_valid[c] && rd_beat_ready[c]) begin
          if (rd_open[c].size() == 0) begin
            fail($sformatf("read client %0d: beat with no transfer open", c));
          end else begin
            x    = rd_open[c][0];
            a    = x.addr + addr_t'(x.beat) * BEAT_BYTES;
            resp = resp_at(1'b0, a);
            rd_beats++;
            if (resp[1]) rd_err_beats++;
            if (rd_beat.err != resp[1]) begin
              fail($sformatf(
                   "read client %0d beat %0h: err %0d, expected %0d", c, a, rd_beat.err, resp[1]));
            end
            if (!resp[1] && (rd_beat.data != shadow_read(a))) begin
              fail($sformatf("read client %0d beat %0h: data mismatch", c, a));
            end
            if (rd_beat.last != (x.beat == x.beats - 1)) begin
              fail($sformatf(
                   "read client %0d beat %0h: last %0d on beat %0d of %0d",
                   c,
                   a,
                   rd_beat.last,
                   x.beat,
                   x.beats
                   ));
            end
            if (x.beat == x.beats - 1) begin
              void'(rd_open[c].pop_front());
            end else begin
              rd_open[c][0].beat++;
            end
          end
        end
      end

      // Write responses, with the memory checked against the shadow at that point
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (wr_rsp_valid[c] && wr_rsp_ready[c]) begin
          if (wr_open[c].size() == 0) begin
            fail($sformatf("write client %0d: response with no transfer open", c));
          end else begin
            x = wr_open[c].pop_front();
            if (wr_rsp_err[c]) wr_err_rsps++;
            if (wr_rsp_err[c] != x.err) begin
              fail($sformatf(
                   "write client %0d transfer %0h: err %0d, expected %0d",
                   c,
                   x.addr,
                   wr_rsp_err[c],
                   x.err
                   ));
            end
            for (int unsigned k = 0; k < x.beats; k++) begin
              compare_line((x.addr + addr_t'(k) * BEAT_BYTES) / BEAT_BYTES);
            end
            wr_retired[c] += x.beats;
          end
        end
      end

      // Read requests and beat backpressure
      for (int c = 0; c < RD_CLIENTS; c++) begin
        logic valid_next;
        valid_next = rd_req_valid[c];
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          rd_open[c].push_back(rd_todo[c].pop_front());
          rd_xfers++;
          valid_next = 1'b0;
        end
        if (!valid_next && !hold_req && (rd_todo[c].size() != 0) && chance(req_pct)) begin
          valid_next = 1'b1;
          rd_req[c].addr  <= rd_todo[c][0].addr;
          rd_req[c].beats <= XFER_BEATS_W'(rd_todo[c][0].beats);
        end
        rd_req_valid[c]  <= valid_next;
        rd_beat_ready[c] <= chance(rd_ready_pct);
      end

      // Write requests, beats and response backpressure
      for (int c = 0; c < WR_CLIENTS; c++) begin
        logic valid_next;
        valid_next = wr_req_valid[c];
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          wr_open[c].push_back(wr_todo[c].pop_front());
          wr_accepted[c]++;
          wr_xfers++;
          valid_next = 1'b0;
        end
        if (!valid_next && !hold_req && (wr_todo[c].size() != 0) && chance(req_pct)) begin
          valid_next = 1'b1;
          wr_req[c].addr  <= wr_todo[c][0].addr;
          wr_req[c].beats <= XFER_BEATS_W'(wr_todo[c][0].beats);
        end
        wr_req_valid[c] <= valid_next;

        valid_next = wr_beat_valid[c];
        stream_next = (c == WR_ENC) && enc_stream;
        enc_last_now = 1'b0;
        if (wr_beat_valid[c] && wr_beat_ready[c]) begin
          wbeat_t done;
          done = wbeat_todo[c].pop_front();
          wr_pushed[c]++;
          wr_beats_sent++;
          valid_next = 1'b0;
          if ((c == WR_ENC) && done.last) begin
            stream_next   = 1'b0;
            enc_last_push = cycle;
            enc_last_now  = 1'b1;
          end
          if ((c == WR_ENC) && tail_arm && enc_tail) tail_pushed++;
        end
        // Encoder tail: beats held back for the flag, then for a clear channel
        enc_hold = 1'b0;
        if ((c == WR_ENC) && tail_arm) begin
          if (enc_tail && enc_clear) tail_cleared = 1'b1;
          if (!enc_tail) enc_hold = (wbeat_todo[c].size() <= tail_at);
          else enc_hold = !tail_cleared && (tail_pushed >= tail_free);
        end
        // The stream flag rises with a beat of an accepted transfer and then holds a beat in
        // every cycle up to the transfer's last one (mode 1).
        tail = (c == WR_ENC) && (stream_mode != 0) && (wbeat_todo[c].size() != 0)
               && (wbeat_todo[c][0].seq < wr_accepted[c])
               && (stream_next || (head_xfer_beats(c) <= stream_tail))
               && !(tail_arm && !tail_cleared);
        if (!valid_next && (wbeat_todo[c].size() != 0) && !enc_hold
            && (wbeat_todo[c][0].seq < wr_accepted[c] + data_lead)
            && ((tail && stream_mode == 1) || chance(wbeat_pct))) begin
          valid_next = 1'b1;
          wr_beat[c].data <= wbeat_todo[c][0].data;
          wr_beat[c].strb <= wbeat_todo[c][0].strb;
          wr_beat[c].last <= wbeat_todo[c][0].last;
        end
        wr_beat_valid[c] <= valid_next;
        wr_rsp_ready[c]  <= chance(rsp_ready_pct);
        if (c == WR_ENC) enc_stream <= tail && (stream_next || valid_next);
        // The tail flag rises once the transfer is accepted, as the encoder's does, and drops
        // with the transfer's last beat, so it is low from the cycle after that handshake.
        if (c == WR_ENC) begin
          tail_next = enc_tail;
          if (enc_last_now) begin
            tail_next = 1'b0;
            tail_arm  = 1'b0;
          end else if (tail_arm && !enc_tail && (wbeat_todo[c].size() != 0)
                       && (wbeat_todo[c][0].seq < wr_accepted[c])
                       && (tail_by_cycle ? (cycle + 1 >= tail_cycle)
                                         : (wbeat_todo[c].size() <= tail_at))) begin
            tail_next    = 1'b1;
            tail_pushed  = 0;
            tail_cleared = 1'b0;
          end
          enc_tail <= tail_next;
        end
      end
    end
  end

  // ENCODER STREAM RECORDS
  longint unsigned last_w_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_wr.grant[WR_ENC] && !u_dut.u_wr.burst_full[WR_ENC]) early_grants++;
      if (u_dut.u_wr.order_valid && u_dut.u_wr.w_free && (u_dut.u_wr.w_client == WR_ENC)
          && !u_dut.u_wr.buffer_valid[WR_ENC]) begin
        enc_w_waits++;
      end
      if (wvalid && wready) last_w_cycle = cycle;
    end
  end

  // ENCODER TAIL CHECKS
  // From the client ports and the AXI bus only, never from inside the manager.
  //
  // Grant and address: the address register loads in the cycle of the grant, and a grant needs
  // the register free (empty, or its address taken in that cycle). So an address first
  // presented in cycle t (valid now, and not valid-and-waiting in t-1) was granted in cycle t-1,
  // and every grant shows up that way. The AW order is the grant order.
  //
  // Bursts left: a transfer accepted in cycle t (request handshake) has its bursts (split by
  // the testbench with the same window rule) open from t+1 until the cycle of the grant of its
  // last one, which is known in the cycle that burst's AW is first presented.
  //
  // (a) Lock. The manager's lock is
  //   lock(t) = lock_q(t) || (enc_tail(t) && encoder bursts left(t) && !wait_full(t)),
  //   lock_q(t) = lock(t-1) && !(encoder's final grant in t-1),
  // where wait_full is "a completion or min-sum burst has waited MS_WAIT cycles". The
  // testbench knows wait_full exactly in the wait-bound cases of phase enc-tail, where it works
  // out the cycle the count fills; everywhere else it checks that no such count can be full
  // while enc_tail is high (no completion or min-sum burst has been open for MS_WAIT cycles),
  // so wait_full is 0 there. If the lock starts in cycle t_l (t_r, the tail's first cycle,
  // unless a count is full then), the first grant it holds back is the one in t_l, whose AW
  // appears in t_l+1; the AW that appears in t_l was granted in t_l-1, before the lock, and may
  // belong to anyone. The last grant it covers is the encoder's final one in t_f, whose AW
  // appears in t_f+1, and from t_f+1 on anyone may be granted again (AW in t_f+2). So every AW
  // first presented in [t_l+1, t_f+1] must be the encoder's, also after enc_tail has dropped
  // (its last beat handed over before that final grant). Checked as: no AW of another client
  // first presented in t while lock(t-1).
  //
  // W bookkeeping: W carries the bursts in AW order, and a burst's first beat reaches W two
  // cycles after its grant at the earliest, so the beat on W belongs to the oldest burst whose
  // AW has appeared and that W has not finished. The beat on W is the one in the W register.
  //
  // (b) and (c) enc_clear. The manager registers, in cycle t-1,
  //   enc_clear(t) = lock(t-1) && (other(t-1) + buf(t-1) <= ENC_TAIL_BEATS),
  // where other(t-1) counts the beats of other clients' bursts granted up to t-1, the grant of
  // t-1 included, less those of their beats loaded into the W register up to t-1, and buf(t-1)
  // counts the encoder's beats in its write buffer in t-1. At the bus:
  //   other(t-1) = beats of every other client's burst whose AW has appeared by t, less their
  //     beats through W before t, less one if the beat on W in t is another client's (WVALID in
  //     t, so it sits in the W register; a beat is loaded only as the one before it is taken).
  //   buf(u) = encoder beats handed over before u, less encoder beats through W before u, less
  //     one if the beat on W in u is the encoder's: the buffer holds what was handed over and
  //     not yet loaded, and loaded beats are through W or in the W register.
  // Both terms are exact, so no weaker bound is needed. (b) enc_clear(t) high needs lock(t-1)
  // and other(t-1) + buf(t-1) <= ENC_TAIL_BEATS; (c) enc_clear(t) must be high whenever both
  // hold. Both are checked in every cycle of every phase. The cycles under the lock with other
  // clients' beats in a backlog of exactly ENC_TAIL_BEATS, or one more, are counted, because in
  // those enc_clear depends on counting the other clients' beats exactly. As a coarse bound on
  // top, every tail sees enc_clear within TAIL_CLEAR_LIMIT cycles of its start.
  localparam longint unsigned TAIL_CLEAR_LIMIT = 1000;

  typedef struct {
    int unsigned client;
    int unsigned len;   // AWLEN
    int unsigned sent;  // beats through W
  } wt_burst_t;

  typedef struct {
    longint unsigned pres;  // cycle first presented on AW
    longint unsigned hs;    // cycle taken, 0 before
    int unsigned     client;
    bit              enc_final;
  } aw_rec_t;

  wt_burst_t       wt_bursts[$];  // AW presented, W not finished, in AW order
  aw_rec_t         aw_recs[$];
  bit              aw_rec_on = 1'b0;
  bit              wt_known;  // a previous cycle out of reset is recorded
  bit              aw_pend_q;  // AW valid and not taken in the previous cycle
  int              enc_wr_left;  // encoder write bursts accepted, not yet granted
  int              wait_left[WR_CLIENTS];  // bursts accepted, not yet granted, per client
  longint unsigned wait_since[WR_CLIENTS];  // cycle from which the next of them can wait
  int unsigned     enc_handed;  // encoder beats handed over
  int unsigned     enc_through;  // encoder beats through W
  int              enc_buf_q;  // buf(t-1)
  int unsigned     backlog_at_limit;  // cycles under the lock with other beats, backlog ENC_TAIL_BEATS
  int unsigned     backlog_over_limit;  // the same, backlog ENC_TAIL_BEATS + 1
  bit              lock_q_tb;  // lock(t-1)
  bit              lock_q2_tb;  // lock(t-2)
  int              lock_first_other;  // other(t) and buf(t) of the last lock's first cycle t
  int              lock_first_buf;
  bit              lock_first_clear;  // enc_clear in the cycle after it
  bit              tail_q_tb;  // enc_tail(t-1)
  int unsigned     tail_errs[4];
  // Tail records: tails, with bursts left at the start, begun with another client's burst not
  // yet drained, dropped before the encoder's final grant, that saw enc_clear
  int unsigned     tails, tails_locked, tails_behind, tails_early_drop, tails_cleared;
  longint unsigned tail_start;
  longint unsigned tail_clear_max;  // cycles from a tail's start to enc_clear
  bit              tail_clear_seen;
  int              wait_client = -1;  // handshakes recorded for the wait-bound case
  longint unsigned wait_req_cycle;
  longint unsigned wait_beat_cycle;
  longint unsigned wait_due = 0;  // cycle its wait count is full, 0 while unknown
  bit              wait_granted;  // its burst granted

  function automatic int unsigned count_bursts(input addr_t addr, input int unsigned beats,
                                               input addr_t window);
    int unsigned n;
    int unsigned k;
    n = 0;
    while (beats != 0) begin
      k     = burst_beats(addr, beats, window);
      addr  = addr + addr_t'(k) * BEAT_BYTES;
      beats = beats - k;
      n++;
    end
    return n;
  endfunction

  // Each kind of failure is printed a few times and counted always
  function automatic void tail_fail(input int kind, input string msg);
    if (tail_errs[kind] < 5) fail(msg);
    else errors++;
    tail_errs[kind]++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_bursts.delete();
      wt_known    = 1'b0;
      aw_pend_q   = 1'b0;
      enc_wr_left = 0;
      wait_left   = '{default: 0};
      wait_since  = '{default: 0};
      enc_handed  = 0;
      enc_through = 0;
      enc_buf_q   = 0;
      lock_q_tb   = 1'b0;
      lock_q2_tb  = 1'b0;
      tail_q_tb   = 1'b0;
    end else begin
      bit          new_aw;
      bit          enc_final;
      bit          lock_hold;
      bit          lock_now;
      bit          w_enc;
      bit          want_clear;
      bit          wait_full;
      int          enc_buf;
      int          other_beats;
      int          backlog;
      int unsigned client;

      // AW first presented in this cycle: its grant was in the previous one
      new_aw    = awvalid && !aw_pend_q;
      enc_final = 1'b0;
      if (new_aw) begin
        client = 32'(awid[AXI_ID_W-1-:2]);
        if (client == WR_ENC) begin
          if (enc_wr_left <= 0) tail_fail(0, $sformatf("cycle %0d: encoder AW with no burst left", cycle));
          enc_wr_left--;
          enc_final = (enc_wr_left == 0);
        end else if (lock_q_tb) begin
          tail_fail(1, $sformatf(
                    "cycle %0d: AW of client %0d granted in cycle %0d, under the encoder tail (begun in cycle %0d, enc_tail now %0d) before the encoder's last burst",
                    cycle, client, cycle - 1, tail_start, enc_tail));
        end
        if (client == WR_CPL || client == WR_MS) begin
          wait_left[client]--;
          wait_since[client] = cycle;
        end
        if (int'(client) == wait_client) wait_granted = 1'b1;
        wt_bursts.push_back('{client: client, len: 32'(awlen), sent: 0});
        if (aw_rec_on) begin
          aw_recs.push_back('{pres: cycle, hs: 0, client: client, enc_final: enc_final});
        end
      end
      if (aw_rec_on && awvalid && awready && (aw_recs.size() != 0) && (aw_recs[$].hs == 0)) begin
        aw_recs[$].hs = cycle;
      end
      aw_pend_q = awvalid && !awready;

      // The lock as specified, in this cycle. A wait count is full only in the wait-bound case
      // that names it; elsewhere none can be full while the tail is up.
      wait_full = (wait_due != 0) && (cycle >= wait_due) && !wait_granted;
      if (enc_tail && (wait_due == 0)) begin
        foreach (wait_left[c]) begin
          if ((wait_left[c] > 0) && (cycle >= wait_since[c] + MS_WAIT)) begin
            tail_fail(0, $sformatf("cycle %0d: enc_tail high while a wait count of client %0d may be full",
                                   cycle, c));
          end
        end
      end
      lock_hold = lock_q_tb && !enc_final;
      lock_now  = lock_hold || (enc_tail && (enc_wr_left > 0) && !wait_full);

      // enc_clear against other(t-1) and buf(t-1)
      other_beats = 0;
      foreach (wt_bursts[i]) begin
        if (wt_bursts[i].client != WR_ENC) begin
          other_beats += int'(wt_bursts[i].len + 1 - wt_bursts[i].sent);
        end
      end
      if (wvalid && (wt_bursts.size() == 0)) tail_fail(0, $sformatf("cycle %0d: W beat before its AW", cycle));
      w_enc = wvalid && (wt_bursts.size() != 0) && (wt_bursts[0].client == WR_ENC);
      if (wvalid && !w_enc) other_beats--;
      enc_buf = int'(enc_handed) - int'(enc_through) - int'(w_enc);
      backlog = other_beats + enc_buf_q;
      want_clear = lock_q_tb && (backlog <= int'(ENC_TAIL_BEATS));
      if (wt_known && enc_clear && !want_clear) begin
        tail_fail(2, $sformatf(
                  "cycle %0d: enc_clear high with the lock %0s in the cycle before and a backlog of %0d beats then, %0d of other clients and %0d of the encoder",
                  cycle, lock_q_tb ? "on" : "off", backlog, other_beats, enc_buf_q));
      end
      if (wt_known && !enc_clear && want_clear) begin
        tail_fail(3, $sformatf(
                  "cycle %0d: enc_clear low with the lock on in the cycle before and a backlog of %0d beats then, %0d of other clients and %0d of the encoder",
                  cycle, backlog, other_beats, enc_buf_q));
      end
      if (wt_known && lock_q_tb && (other_beats > 0)) begin
        if (backlog == int'(ENC_TAIL_BEATS)) backlog_at_limit++;
        if (backlog == int'(ENC_TAIL_BEATS) + 1) backlog_over_limit++;
      end
      if (lock_q_tb && !lock_q2_tb) begin
        lock_first_other = other_beats;
        lock_first_buf   = enc_buf_q;
        lock_first_clear = enc_clear;
      end
      wt_known  = 1'b1;
      enc_buf_q = enc_buf;

      // Tail records and the coarse bound on enc_clear
      if (enc_tail && !tail_q_tb) begin
        tails++;
        tail_start      = cycle;
        tail_clear_seen = 1'b0;
        if (enc_wr_left > 0) tails_locked++;
        if (other_beats != 0) tails_behind++;
      end
      if (enc_tail && enc_clear && !tail_clear_seen) begin
        tail_clear_seen = 1'b1;
        tails_cleared++;
        if (cycle - tail_start > tail_clear_max) tail_clear_max = cycle - tail_start;
      end
      if (enc_tail && !tail_clear_seen && (cycle - tail_start == TAIL_CLEAR_LIMIT)) begin
        tail_fail(3, $sformatf("enc_clear not seen in %0d cycles of the tail begun in cycle %0d",
                               TAIL_CLEAR_LIMIT, tail_start));
      end
      if (!enc_tail && tail_q_tb && lock_hold) tails_early_drop++;
      tail_q_tb  = enc_tail;
      lock_q2_tb = lock_q_tb;
      lock_q_tb  = lock_now;

      // Handshakes of this cycle
      if (wvalid && wready && (wt_bursts.size() != 0)) begin
        if (wt_bursts[0].client == WR_ENC) enc_through++;
        wt_bursts[0].sent++;
        if (wt_bursts[0].sent == wt_bursts[0].len + 1) void'(wt_bursts.pop_front());
      end
      if (wr_beat_valid[WR_ENC] && wr_beat_ready[WR_ENC]) enc_handed++;
      if (wr_req_valid[WR_ENC] && wr_req_ready[WR_ENC]) begin
        enc_wr_left += int'(count_bursts(wr_req[WR_ENC].addr, 32'(wr_req[WR_ENC].beats),
                                         write_window(WR_ENC)));
      end
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if ((c == WR_CPL || c == WR_MS) && wr_req_valid[c] && wr_req_ready[c]) begin
          if (wait_left[c] == 0) wait_since[c] = cycle + 1;
          wait_left[c] += int'(count_bursts(wr_req[c].addr, 32'(wr_req[c].beats), WINDOW_BEATS));
        end
      end
      if (wait_client >= 0) begin
        if (wr_req_valid[wait_client] && wr_req_ready[wait_client]) wait_req_cycle = cycle;
        if (wr_beat_valid[wait_client] && wr_beat_ready[wait_client]) wait_beat_cycle = cycle;
      end
    end
  end

  // WAIT-BOUND RECORDS
  // Handshakes of the watched channel, in cycles from the start of a run
  bit                  watch_on = 1'b0;
  bit                  watch_write;
  longint unsigned     watch_start;
  longint unsigned     ms_req_rel;  // min-sum request handshake
  longint unsigned     ms_beat_rel[$];  // min-sum write beats handed over
  longint unsigned     ms_a_rel[$];  // min-sum AR or AW handshakes
  int unsigned         ms_past_fast;  // of them, granted while the fast path requested
  longint unsigned     fast_a_rel[$];  // fast-path AR or AW handshakes
  longint unsigned     fast_beat_rel[$];  // fast-path R or W beats
  longint unsigned     fast_low_rel[$];  // cycles with no fast-path request
  longint unsigned     w_rel[$];  // W beats and the W burst of each
  int unsigned         w_burst[$];
  int unsigned         w_bursts;
  logic [AXI_ID_W-1:0] aw_ids[$];
  bit                  fast_req_prev;
  longint unsigned     cpl_req_rel[$];  // completion write requests, beats and AW handshakes
  longint unsigned     cpl_beat_rel[$];
  longint unsigned     cpl_a_rel[$];
  int unsigned         cpl_past_fast;
  longint unsigned     aw_rel[$];  // every AW handshake

  // The address register puts a grant on the bus a cycle later, so with the memory's ready
  // always high the grant cycle is the cycle before the handshake.
  always @(posedge clk) begin
    if (watch_on && rst_n) begin
      longint unsigned     rel;
      bit                  fast_req;
      bit                  a_fire;
      logic [AXI_ID_W-1:0] a_id;
      rel      = cycle - watch_start;
      fast_req = watch_write ? wr_req_valid[WR_FAST] : rd_req_valid[RD_LOAD];
      a_fire   = watch_write ? (awvalid && awready) : (arvalid && arready);
      a_id     = watch_write ? awid : arid;
      if (watch_write) begin
        if (wr_req_valid[WR_MS] && wr_req_ready[WR_MS]) ms_req_rel = rel;
        if (wr_beat_valid[WR_MS] && wr_beat_ready[WR_MS]) ms_beat_rel.push_back(rel);
        if (wr_req_valid[WR_CPL] && wr_req_ready[WR_CPL]) cpl_req_rel.push_back(rel);
        if (wr_beat_valid[WR_CPL] && wr_beat_ready[WR_CPL]) cpl_beat_rel.push_back(rel);
        if (awvalid && awready && (awid == AXI_ID_W'(WR_CPL << 2))) begin
          cpl_a_rel.push_back(rel);
          if (fast_req_prev) cpl_past_fast++;
        end
        if (awvalid && awready) begin
          aw_ids.push_back(awid);
          aw_rel.push_back(rel);
        end
        if (wvalid && wready) begin
          w_rel.push_back(rel);
          w_burst.push_back(w_bursts);
          if (wlast) w_bursts++;
        end
      end else begin
        if (rd_req_valid[RD_MS] && rd_req_ready[RD_MS]) ms_req_rel = rel;
        if (rvalid && rready && (rid == AXI_ID_W'(RD_LOAD << 2))) fast_beat_rel.push_back(rel);
      end
      if (a_fire && (a_id == AXI_ID_W'((watch_write ? WR_MS : RD_MS) << 2))) begin
        ms_a_rel.push_back(rel);
        if (fast_req_prev) ms_past_fast++;
      end
      if (a_fire && (a_id == AXI_ID_W'((watch_write ? WR_FAST : RD_LOAD) << 2))) begin
        fast_a_rel.push_back(rel);
      end
      if (!fast_req) fast_low_rel.push_back(rel);
      fast_req_prev = fast_req;
    end
  end

  // RESET VALUES
  always @(posedge clk) begin
    if (!rst_n) begin
      if (arvalid || awvalid || wvalid || rready || bready) begin
        fail("AXI valid or ready high in reset");
      end
      if ((rd_req_ready != '0) || (rd_beat_valid != '0) || (wr_req_ready != '0)
          || (wr_beat_ready != '0) || (wr_rsp_valid != '0) || axi_err.valid) begin
        fail("client valid or ready high in reset");
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ((arvalid && arready) || (awvalid && awready) || (wvalid && wready) || (rvalid && rready)
        || (bvalid && bready) || ((rd_req_valid & rd_req_ready) != '0)
        || ((wr_beat_valid & wr_beat_ready) != '0) || !rst_n) begin
      last_progress <= cycle;
    end
    if (cycle - last_progress > STALL_LIMIT) begin
      $fatal(1, "watchdog: no handshake for %0d cycles at cycle %0d", STALL_LIMIT, cycle);
    end
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "watchdog: cycle limit %0d reached", CYCLE_LIMIT);
    end
  end

  // PHASES
  task automatic drain(input string name);
    longint unsigned start;
    int unsigned     quiet;
    start = cycle;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      quiet = (traffic_done() && idle) ? quiet + 1 : 0;
      if (cycle - start > DRAIN_LIMIT) begin
        $fatal(1, "phase %s did not drain in %0d cycles", name, DRAIN_LIMIT);
      end
    end
    if (u_mem.rd_open != 0 || u_mem.wr_open != 0) begin
      fail($sformatf("phase %s: bursts still open at the memory while idle_o is high", name));
    end
    if (u_mem.w_queue.size() != 0) begin
      fail($sformatf("phase %s: %0d W beats left without an AW", name, u_mem.w_queue.size()));
    end
    for (int w = 0; w < 2; w++) begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (err_expected[w][c].size() != 0) begin
          fail($sformatf(
               "phase %s: %0d error events of write %0d client %0d never reported",
               name,
               err_expected[w][c].size(),
               w,
               c
               ));
          err_expected[w][c].delete();
        end
      end
    end
    compare_memory();
    $display("[%0d] phase %s done in %0d cycles, errors so far %0d", cycle, name, cycle - start,
             errors);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_clients();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic void set_bus_knobs(input int unsigned ready_pct, input int unsigned valid_pct);
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct  = ready_pct;
    r_valid_pct  = valid_pct;
    b_valid_pct  = valid_pct;
  endfunction

  task automatic phase_single();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      for (int i = 0; i < 6; i++) queue_read(c, random_read_addr(c), 1);
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      for (int i = 0; i < 6; i++) queue_write(c, alloc_write(c, 1, 1'b0), 1, i % 3);
    end
    drain("single");
  endtask

  // Every AWREADY waits for the WVALID of its burst, as AXI4 allows a subordinate to do
  task automatic phase_aw_waits();
    int unsigned saved  [6];
    int unsigned early;
    int unsigned bursts;
    saved = '{aw_wait_pct, ar_ready_pct, aw_ready_pct, w_ready_pct, r_valid_pct, b_valid_pct};
    aw_wait_pct = 100;
    u_mem.aw_waits = 1'b1;
    set_bus_knobs(100, 100);
    early  = u_mem.w_early;
    bursts = 0;
    for (int c = 0; c < WR_CLIENTS; c++) begin
      for (int i = 0; i < 3; i++) begin
        int unsigned n;
        int unsigned left;
        addr_t       a;
        n = (i == 0) ? 1 : (i == 1) ? 40 : 16;
        a = alloc_write(c, n, i == 2);
        queue_write(c, a, n, i);
        left = n;
        while (left != 0) begin
          left -= burst_beats(a + addr_t'(n - left) * BEAT_BYTES, left, write_window(c));
          bursts++;
        end
      end
    end
    drain("aw-waits-for-w");

    // With W always ready, every burst starts on W before its AW is accepted.
    if (u_mem.w_early - early != bursts) begin
      fail($sformatf("%0d of %0d W bursts started before their AW", u_mem.w_early - early, bursts));
    end

    set_bus_knobs(40, 70);
    for (int c = 0; c < WR_CLIENTS; c++) begin
      int unsigned n;
      n = random_beats();
      queue_write(c, alloc_write(c, n, 1'b0), n, $urandom_range(2));
    end
    for (int c = 0; c < RD_CLIENTS; c++) queue_read(c, random_read_addr(c), random_beats());
    drain("aw-waits-for-w-slow");
    aw_wait_pct  = saved[0];
    ar_ready_pct = saved[1];
    aw_ready_pct = saved[2];
    w_ready_pct  = saved[3];
    r_valid_pct  = saved[4];
    b_valid_pct  = saved[5];
  endtask

  task automatic phase_4k();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      queue_read(c, READ_BASE + CLIENT_STRIDE * c + 40'h1000 - 40'h40, 40);
      queue_read(c, READ_BASE + CLIENT_STRIDE * c + 40'h3000 - 40'h1E0, 200);
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      addr_t a;
      a = (wr_next[c] + 40'h1000) & ~addr_t'(40'hFFF);
      queue_write(c, a - 40'h60, 40, 0);
      wr_next[c] = a + 40'h1000;
      queue_write(c, a + 40'h1000 - 40'h20, 9, 2);
      wr_next[c] = a + 40'h2000;
    end
    drain("4k-crossing");
  endtask

  task automatic phase_long();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      queue_read(c, random_read_addr(c), 255);
      queue_read(c, READ_BASE + CLIENT_STRIDE * c, 255);
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      queue_write(c, alloc_write(c, 255, 1'b0), 255, 0);
      queue_write(c, alloc_write(c, 255, 1'b1), 255, 2);
    end
    drain("255-beat");
  endtask

  task automatic phase_strobes();
    for (int c = 0; c < WR_CLIENTS; c++) begin
      for (int i = 0; i < 4; i++) begin
        int unsigned n;
        n = $urandom_range(1, 40);
        queue_write(c, alloc_write(c, n, 1'b0), n, 1);
        queue_write(c, alloc_write(c, n, 1'b0), n, 2);
      end
    end
    drain("strobes");
  endtask

  // Transfers of three bursts with one error beat in the first, middle or last burst
  task automatic phase_errors();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      addr_t base;
      base = READ_BASE + CLIENT_STRIDE * c + 40'h8_0000;
      for (int b = 0; b < 3; b++) begin
        addr_t xfer;
        xfer = base + addr_t'(b) * 40'h1000;
        err_ranges.push_back('{write: 1'b0, base: xfer + addr_t'(b) * 40'h200 + 40'h60,
                             limit: xfer + addr_t'(b) * 40'h200 + 40'h80,
                             resp: (b == 1) ? AXI_RESP_DECERR : AXI_RESP_SLVERR});
      end
      // Two error beats in one burst: the first one's response is reported
      err_ranges.push_back('{write: 1'b0, base: base + 40'h3020, limit: base + 40'h3040,
                           resp: AXI_RESP_DECERR});
      err_ranges.push_back('{write: 1'b0, base: base + 40'h3040, limit: base + 40'h3060,
                           resp: AXI_RESP_SLVERR});
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      addr_t base;
      base = (wr_next[c] + 40'hFFF) & ~addr_t'(40'hFFF);
      for (int b = 0; b < 3; b++) begin
        addr_t xfer;
        xfer = base + addr_t'(b) * 40'h1000;
        err_ranges.push_back('{write: 1'b1, base: xfer + addr_t'(b) * 40'h200 + 40'h1E0,
                             limit: xfer + addr_t'(b) * 40'h200 + 40'h200,
                             resp: (b == 2) ? AXI_RESP_DECERR : AXI_RESP_SLVERR});
      end
      wr_next[c] = base + 40'h4000;
    end
    for (int c = 0; c < RD_CLIENTS; c++) begin
      addr_t base;
      base = READ_BASE + CLIENT_STRIDE * c + 40'h8_0000;
      for (int b = 0; b < 3; b++) queue_read(c, base + addr_t'(b) * 40'h1000, 48);
      queue_read(c, base + 40'h3000, 4);
      queue_read(c, base + 40'h3000, 16);
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      addr_t base;
      base = wr_next[c] - 40'h4000;
      for (int b = 0; b < 3; b++) queue_write(c, base + addr_t'(b) * 40'h1000, 48, 0);
      queue_write(c, base + 40'h3000, 20, 0);
    end
    drain("errors");
    err_ranges.delete();
  endtask

  // Error responses on every burst of both directions, so read and write events collide
  task automatic phase_error_storm();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      addr_t base;
      base = READ_BASE + CLIENT_STRIDE * c + 40'h10_0000;
      err_ranges.push_back('{write: 1'b0, base: base, limit: base + 40'h1000,
                           resp: c[0] ? AXI_RESP_SLVERR : AXI_RESP_DECERR});
      for (int i = 0; i < 24; i++) begin
        queue_read(c, base + addr_t'($urandom_range(127)) * BEAT_BYTES, $urandom_range(1, 3));
      end
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      addr_t base;
      base = (wr_next[c] + 40'hFFF) & ~addr_t'(40'hFFF);
      wr_next[c] = base;
      err_ranges.push_back('{write: 1'b1, base: base, limit: base + 40'h4000,
                           resp: c[1] ? AXI_RESP_SLVERR : AXI_RESP_DECERR});
      for (int i = 0; i < 24; i++) queue_write(c, alloc_write(c, 1, 1'b0), 1, 0);
    end
    read_latency = 4;
    set_bus_knobs(100, 100);
    drain("error-storm");
    err_ranges.delete();
    read_latency = 80;
    set_bus_knobs(70, 80);
  endtask

  task automatic phase_ms_cap();
    read_latency = 150;
    ms_outstanding_max = 0;
    for (int i = 0; i < 4; i++) begin
      queue_read(RD_MS, random_read_addr(RD_MS), 64);
      queue_read(RD_LOAD, random_read_addr(RD_LOAD), 64);
    end
    drain("ms-cap");
    if (ms_outstanding_max != MS_RD_MAX_OUTSTANDING) begin
      fail($sformatf(
           "min-sum reader reached %0d bursts outstanding, expected exactly %0d",
           ms_outstanding_max,
           MS_RD_MAX_OUTSTANDING
           ));
    end
    read_latency = 80;
  endtask

  task automatic phase_limits();
    int unsigned saved_rsp;
    read_latency       = 200;
    write_latency      = 200;
    rd_outstanding_max = 0;
    wr_outstanding_max = 0;
    saved_rsp          = rsp_ready_pct;
    set_bus_knobs(100, 100);
    for (int c = 0; c < RD_CLIENTS; c++) queue_read(c, random_read_addr(c), 255);
    for (int c = 0; c < WR_CLIENTS; c++) begin
      for (int i = 0; i < 4; i++) queue_write(c, alloc_write(c, 64, 1'b1), 64, 0);
    end
    drain("limits");
    if (rd_outstanding_max != AXI_MAX_OUTSTANDING) begin
      fail($sformatf(
           "read bursts outstanding peaked at %0d, expected %0d",
           rd_outstanding_max,
           AXI_MAX_OUTSTANDING
           ));
    end
    if (wr_outstanding_max != AXI_MAX_OUTSTANDING) begin
      fail($sformatf(
           "write bursts outstanding peaked at %0d, expected %0d",
           wr_outstanding_max,
           AXI_MAX_OUTSTANDING
           ));
    end
    read_latency  = 80;
    write_latency = 4;
    rsp_ready_pct = saved_rsp;
    set_bus_knobs(70, 80);
  endtask

  // All clients wait with AR or AW held off, then drain in priority order
  task automatic phase_priority();
    logic [AXI_ID_W-1:0] expect_ar[$];
    logic [AXI_ID_W-1:0] expect_aw[$];
    int unsigned saved_req;
    saved_req    = req_pct;
    req_pct      = 100;
    hold_req     = 1'b1;
    ar_ready_pct = 0;
    aw_ready_pct = 0;
    ar_log.delete();
    aw_log.delete();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      queue_read(c, READ_BASE + CLIENT_STRIDE * c + 40'h1_0000, 32);
    end
    for (int c = 0; c < WR_CLIENTS; c++) queue_write(c, alloc_write(c, 16, 1'b1), 16, 0);
    repeat (60) @(posedge clk);
    hold_req = 1'b0;
    repeat (60) @(posedge clk);
    set_bus_knobs(100, 80);
    drain("priority");
    expect_ar = '{4'h4, 4'h4, 4'h0, 4'h0, 4'hC, 4'hC, 4'h8, 4'h8};
    // The encoder's 16 beats go out as two bursts of its 256-byte window
    expect_aw = '{4'h0, 4'hC, 4'h8, 4'h8, 4'h4};
    if (ar_log != expect_ar) fail($sformatf("AR order %p, expected %p", ar_log, expect_ar));
    if (aw_log != expect_aw) fail($sformatf("AW order %p, expected %p", aw_log, expect_aw));
    set_bus_knobs(70, 80);
    req_pct = saved_req;
  endtask

  // Min-sum bursts wait for the loader's lookahead, an outstanding ring fetch and an open
  // fast-path write
  task automatic phase_fast_first();
    longint unsigned ring_last = 0;
    longint unsigned ms_first = 0;
    int unsigned saved_req;
    int unsigned saved_wbeat;
    int unsigned saved_lead;
    saved_req   = req_pct;
    saved_wbeat = wbeat_pct;
    saved_lead  = data_lead;
    req_pct     = 100;
    set_bus_knobs(100, 100);

    // the lookahead is a design input, so it changes away from the clock edge
    ar_log.delete();
    @(negedge clk);
    load_soon = 1'b1;
    queue_read(RD_MS, random_read_addr(RD_MS), 32);
    repeat (300) @(posedge clk);
    if (ar_log.size() != 0) fail("min-sum read issued while the loader may start a sector");
    @(negedge clk);
    load_soon = 1'b0;
    drain("fast-first-soon");

    read_latency = 150;
    hold_req = 1'b1;
    queue_read(RD_RING, random_read_addr(RD_RING), 16);
    queue_read(RD_MS, random_read_addr(RD_MS), 16);
    repeat (4) @(posedge clk);
    hold_req = 1'b0;
    fork
      begin
        while (ms_first == 0) begin
          @(posedge clk);
          if (rvalid && rready && rlast && rid == AXI_ID_W'(RD_RING << 2)) ring_last = cycle;
          if (arvalid && arready && arid == AXI_ID_W'(RD_MS << 2)) ms_first = cycle;
        end
      end
    join_none
    drain("fast-first-ring");
    if (ring_last == 0 || ms_first <= ring_last) begin
      fail($sformatf("min-sum AR in cycle %0d, ring fetch's last beat in cycle %0d", ms_first,
                     ring_last));
    end
    read_latency = 80;

    // The fast path's data trickles in, so its bursts are ready far apart
    aw_log.delete();
    wbeat_pct = 30;
    data_lead = 1;
    hold_req  = 1'b1;
    queue_write(WR_MS, alloc_write(WR_MS, 16, 1'b1), 16, 0);
    queue_write(WR_FAST, alloc_write(WR_FAST, 64, 1'b1), 64, 0);
    repeat (100) @(posedge clk);
    hold_req = 1'b0;
    drain("fast-first-write");
    if (aw_log != '{4'h0, 4'h0, 4'h0, 4'h0, 4'h4}) begin
      fail($sformatf("AW order %p, expected the four fast-path bursts first", aw_log));
    end
    wbeat_pct = saved_wbeat;
    data_lead = saved_lead;
    req_pct   = saved_req;
    set_bus_knobs(70, 80);
  endtask

  task automatic phase_read_after_write();
    addr_t a;
    a = alloc_write(WR_ENC, 70, 1'b0);
    queue_write(WR_ENC, a, 70, 1);
    drain("raw-write");
    queue_read(RD_LOAD, a, 70);
    queue_read(RD_RING, a + 40'h40, 3);
    drain("raw-read");
  endtask

  // Encoder transfers whose tail streams, alone with W always ready, then beside fast-path
  // writes with W backpressure and error responses, then with gaps in the stream
  task automatic phase_enc_stream();
    int unsigned saved[4];
    int unsigned early;
    int unsigned waits;
    saved = '{req_pct, wbeat_pct, data_lead, rsp_ready_pct};
    req_pct     = 100;
    wbeat_pct   = 100;
    data_lead   = 0;
    stream_mode = 1;
    set_bus_knobs(100, 100);
    early = early_grants;
    waits = enc_w_waits;
    enc_tail_max = 0;
    for (int i = 0; i < 12; i++) begin
      int unsigned n;
      n = (i < 4) ? 16 + 4 * i : random_beats();
      // A burst that waited to be full keeps W behind by its length, so the stream covers
      // the whole transfer here.
      stream_tail = n;
      queue_write(WR_ENC, alloc_write(WR_ENC, n, i % 2 == 0), n, i % 3);
      drain("enc-stream-alone");
      if (last_w_cycle - enc_last_push > enc_tail_max) enc_tail_max = last_w_cycle - enc_last_push;
    end
    $display("encoder stream: last W beat at most %0d cycles after the last beat handed over",
             enc_tail_max);
    if (enc_tail_max > 2 + ENC_STREAM_GAPS) begin
      fail($sformatf("last encoder W beat %0d cycles after its beat was handed over",
                     enc_tail_max));
    end

    set_bus_knobs(60, 70);
    wbeat_pct = 70;
    data_lead = 1;
    rsp_ready_pct = 60;
    for (int i = 0; i < 8; i++) begin
      int unsigned n;
      addr_t       a;
      n = random_beats();
      a = alloc_write(WR_ENC, n, 1'b0);
      if (i % 3 == 1) begin
        err_ranges.push_back('{write: 1'b1, base: a + addr_t'(n - 1) * BEAT_BYTES,
                             limit: a + addr_t'(n) * BEAT_BYTES,
                             resp: (i == 4) ? AXI_RESP_DECERR : AXI_RESP_SLVERR});
      end
      stream_tail = $urandom_range(3, 40);
      queue_write(WR_ENC, a, n, $urandom_range(2));
      n = random_beats();
      queue_write(WR_FAST, alloc_write(WR_FAST, n, 1'b0), n, 0);
      n = $urandom_range(1, 40);
      queue_write(WR_MS, alloc_write(WR_MS, n, 1'b0), n, 0);
    end
    drain("enc-stream-mixed");
    if (early_grants == early) fail("no encoder burst was granted ahead of its data");
    if (enc_w_waits != waits) begin
      fail($sformatf("W waited %0d cycles for a streaming encoder", enc_w_waits - waits));
    end

    // A client that breaks the stream costs W cycles but no data.
    stream_mode = 2;
    wbeat_pct   = 40;
    set_bus_knobs(100, 100);
    for (int i = 0; i < 10; i++) begin
      int unsigned n;
      n = $urandom_range(20, 80);
      stream_tail = $urandom_range(16, 40);
      queue_write(WR_ENC, alloc_write(WR_ENC, n, 1'b0), n, $urandom_range(2));
      if (i % 2 == 1) begin
        n = random_beats();
        queue_write(WR_FAST, alloc_write(WR_FAST, n, 1'b0), n, 0);
      end
    end
    drain("enc-stream-gaps");
    if (enc_w_waits == waits) fail("W never waited for a gap in the encoder's stream");
    $display("encoder stream: %0d early grants, W waited %0d cycles on gaps", early_grants - early,
             enc_w_waits - waits);

    stream_mode   = 0;
    req_pct       = saved[0];
    wbeat_pct     = saved[1];
    data_lead     = saved[2];
    rsp_ready_pct = saved[3];
    set_bus_knobs(70, 80);
  endtask

  // ENCODER TAIL
  // An encoder transfer competes with fast-path, completion and min-sum writes, and its client
  // raises enc_tail part-way through, as the encoder does before its last source beats: once
  // 1, 2, 3, 5, 9, 17 or 33 (then random) of its beats are left to hand over. It then holds
  // its beats until it has seen enc_clear under the tail, and drops the flag with its last
  // beat. Every fourth case stops AWREADY from two beats before the end until after the last
  // beat, so the flag drops well before the encoder's final burst is granted and only the
  // manager's own lock keeps the other clients' waiting bursts back. In every case the flag
  // can also drop before that grant, since the final burst waits for its last beat. The checks
  // (a) to (c) run in ENCODER TAIL CHECKS at all times; here the cases are counted, so that
  // the phase fails if it did not make them.
  //
  // (d) Wait bound: the fast path fills every AW slot (the memory takes an AW every third
  // cycle), so a completion or min-sum burst goes only by its wait count, and the encoder's
  // transfer is starved just as well. The count fills MS_WAIT cycles after the burst is ready,
  // worked out from its handshakes as in phase_wait_completion. The encoder raises enc_tail
  // either 12 cycles before that, so that the count fills under the lock, or in the very cycle
  // it fills. In the first case the lock holds the waiting burst back: it must be the next AW
  // after the encoder's last one, granted in the cycle that AW is taken. In the second case a
  // lock starts only once no count is full, so the waiting burst must be the first AW after
  // the tail begins, and the lock then starts in the cycle after its grant (check (a) with
  // wait_full known exactly). Each case runs about 27,000 cycles.
  task automatic enc_tail_wait_case(input int unsigned c, input int unsigned lead);
    string           name;
    longint unsigned due;
    int              fin;
    int              w;
    int              first;
    name = $sformatf("enc-tail-wait-%0s-%0s", (c == WR_MS) ? "minsum" : "completion",
                     (lead != 0) ? "under-lock" : "full-at-tail");
    wait_bus_setup();
    stream_mode    = 0;
    u_mem.aw_every = 3;
    aw_recs.delete();
    aw_rec_on       = 1'b1;
    wait_req_cycle  = 0;
    wait_beat_cycle = 0;
    wait_due        = 0;
    wait_granted    = 1'b0;
    wait_client     = int'(c);
    queue_fast(1'b1, MS_WAIT + 400);
    repeat (40) @(negedge clk);
    tail_at       = ENC_TAIL_SRC + ENC_TAIL_LEAD;
    tail_free     = 0;
    tail_by_cycle = 1'b1;
    tail_cycle    = '1;
    tail_cleared  = 1'b0;
    tail_pushed   = 0;
    tail_arm      = 1'b1;
    queue_write(WR_ENC, alloc_write(WR_ENC, 20, 1'b1), 20, 0);
    queue_write(c, alloc_write(c, 1, 1'b0), 1, 0);
    while (wait_req_cycle == 0 || wait_beat_cycle == 0) @(negedge clk);
    // Ready from the cycle after both its request and its beat are handed over; the count is
    // full MS_WAIT cycles later
    due = ((wait_req_cycle > wait_beat_cycle) ? wait_req_cycle : wait_beat_cycle) + 1 + MS_WAIT;
    wait_due   = due;
    tail_cycle = due - lead;
    drain(name);
    aw_rec_on      = 1'b0;
    wait_client    = -1;
    wait_due       = 0;
    tail_by_cycle  = 1'b0;
    u_mem.aw_every = 1;

    fin   = -1;
    w     = -1;
    first = -1;
    foreach (aw_recs[i]) begin
      if (aw_recs[i].enc_final && aw_recs[i].pres > tail_cycle) fin = i;
      if (aw_recs[i].client == c) w = i;
      if (first < 0 && aw_recs[i].pres > tail_cycle) first = i;
    end
    if (tail_start != tail_cycle) begin
      fail($sformatf("%s: enc_tail rose in cycle %0d, expected %0d", name, tail_start,
                     tail_cycle));
    end else if (fin < 0 || w < 0) begin
      fail($sformatf("%s: %0s", name, (fin < 0) ? "no final encoder AW after the tail"
                                                 : "no AW of the waiting burst"));
    end else if (aw_recs[w].pres <= tail_cycle) begin
      fail($sformatf("%s: waiting burst granted in cycle %0d, before the tail of cycle %0d",
                     name, aw_recs[w].pres - 1, tail_cycle));
    end else if (lead != 0) begin
      if (aw_recs[fin].pres <= due) begin
        fail($sformatf("%s: encoder's last grant in cycle %0d, before the count was full in %0d",
                       name, aw_recs[fin].pres - 1, due));
      end else if (w != fin + 1 || aw_recs[w].pres != aw_recs[fin].hs + 1) begin
        fail($sformatf(
             "%s: waiting burst on AW in cycle %0d (AW %0d), encoder's last AW taken in cycle %0d (AW %0d)",
             name, aw_recs[w].pres, w, aw_recs[fin].hs, fin));
      end else begin
        $display("%s: tail in cycle %0d, count full in %0d, encoder's last AW taken in %0d, waiting burst on AW in %0d",
                 name, tail_cycle, due, aw_recs[fin].hs, aw_recs[w].pres);
      end
    end else begin
      if (w != first || w > fin) begin
        fail($sformatf(
             "%s: waiting burst on AW in cycle %0d (AW %0d), first AW after the tail %0d, encoder's last %0d",
             name, aw_recs[w].pres, w, first, fin));
      end else begin
        $display("%s: count full and tail in cycle %0d, waiting burst on AW in %0d, encoder's last AW in %0d",
                 name, due, aw_recs[w].pres, aw_recs[fin].pres);
      end
    end
    aw_recs.delete();
  endtask

  // (e) Backlog at the limit: the encoder hands over a beat in every cycle with its stream flag
  // low, so that its full bursts keep ENC_WR_WINDOW + 1 beats in its buffer, and a completion
  // write of one or two beats is queued behind one of its bursts. The tail rises in the cycle
  // after that write's AW appears, so the lock begins two cycles after the grant, before any of
  // the write's beats is loaded into the W register. One beat makes a backlog of exactly
  // ENC_TAIL_BEATS, and enc_clear must be high in the cycle after the lock's first; two make one
  // beat more, and enc_clear must be low then.
  task automatic enc_tail_backlog_case(input int unsigned beats);
    string       name;
    int unsigned settled;
    name = $sformatf("enc-tail-backlog-%0d", beats);
    wait_bus_setup();
    stream_mode   = 0;
    tail_at       = 0;
    tail_free     = ENC_TAIL_LEAD;
    tail_by_cycle = 1'b1;
    tail_cycle    = '1;
    tail_cleared  = 1'b0;
    tail_pushed   = 0;
    tail_arm      = 1'b1;
    queue_write(WR_ENC, alloc_write(WR_ENC, 64, 1'b1), 64, 0);

    // Third encoder AW, once the stream has settled
    settled = 0;
    while (settled < 3) begin
      @(negedge clk);
      if (awvalid && awready && (awid == AXI_ID_W'(WR_ENC << 2))) settled++;
    end
    queue_write(WR_CPL, alloc_write(WR_CPL, beats, 1'b1), beats, 0);
    while (!(awvalid && (awid == AXI_ID_W'(WR_CPL << 2)))) @(negedge clk);
    tail_cycle = cycle + 1;
    drain(name);
    tail_by_cycle = 1'b0;

    if (tail_start != tail_cycle) begin
      fail($sformatf("%s: enc_tail rose in cycle %0d, expected %0d", name, tail_start,
                     tail_cycle));
    end else if ((lock_first_other != int'(beats))
                 || (lock_first_buf != int'(ENC_WR_WINDOW) + 1)) begin
      fail($sformatf("%s: lock began with other clients' beats %0d and encoder's beats %0d, expected %0d and %0d",
                     name, lock_first_other, lock_first_buf, beats, ENC_WR_WINDOW + 1));
    end else if (lock_first_clear != (beats + ENC_WR_WINDOW + 1 <= ENC_TAIL_BEATS)) begin
      fail($sformatf("%s: enc_clear %0d after the lock's first cycle, with a backlog of %0d",
                     name, lock_first_clear, beats + ENC_WR_WINDOW + 1));
    end else begin
      $display("%s: lock in cycle %0d, other clients' beats %0d, encoder's beats %0d, enc_clear %0d in the next cycle",
               name, tail_start, lock_first_other, lock_first_buf, lock_first_clear);
    end
  endtask

  task automatic phase_enc_tail();
    localparam int unsigned FIRST_AT[7] = '{1, 2, 3, 5, 9, 17, 33};
    localparam int unsigned CASES = 24;
    int unsigned saved_mode;
    int unsigned saved_tail;
    int unsigned base[7];
    wait_bus_save();
    saved_mode = stream_mode;
    saved_tail = stream_tail;
    base = '{tails, tails_locked, tails_behind, tails_early_drop, tails_cleared, backlog_at_limit,
             backlog_over_limit};
    tail_clear_max = 0;
    for (int i = 0; i < CASES; i++) begin
      int unsigned n;
      int unsigned at;
      bit          stall;
      at    = (i < 7) ? FIRST_AT[i] : $urandom_range(1, 40);
      stall = (i % 4 == 0);
      req_pct       = 100;
      data_lead     = 1;
      wbeat_pct     = $urandom_range(60, 100);
      rsp_ready_pct = $urandom_range(50, 100);
      set_bus_knobs($urandom_range(50, 100), $urandom_range(60, 100));
      stream_mode = i % 2;
      stream_tail = $urandom_range(4, 24);
      // The others first, so that their bursts are on W or waiting when the tail begins
      for (int k = 0; k < 2; k++) begin
        int unsigned m;
        m = random_beats();
        queue_write(WR_FAST, alloc_write(WR_FAST, m, 1'b0), m, 0);
        m = $urandom_range(1, 4);
        queue_write(WR_CPL, alloc_write(WR_CPL, m, 1'b0), m, $urandom_range(2));
        m = $urandom_range(1, 40);
        queue_write(WR_MS, alloc_write(WR_MS, m, 1'b0), m, 0);
      end
      n = at + $urandom_range(4, 90);
      queue_write(WR_ENC, alloc_write(WR_ENC, n, i % 3 == 0), n, $urandom_range(2));
      tail_free     = $urandom_range(0, (at > 3) ? 3 : at - 1);
      tail_at       = at;
      tail_by_cycle = 1'b0;
      tail_cleared  = 1'b0;
      tail_pushed   = 0;
      tail_arm      = 1'b1;
      if (stall) begin
        fork
          begin
            int unsigned saved_aw;
            int unsigned guard;
            while (tail_arm && !(enc_tail && tail_cleared && wbeat_todo[WR_ENC].size() <= 2)) begin
              @(negedge clk);
            end
            saved_aw     = aw_ready_pct;
            aw_ready_pct = 0;
            guard        = 0;
            while (tail_arm && guard < 40) begin
              @(negedge clk);
              guard++;
            end
            repeat (8) @(negedge clk);
            aw_ready_pct = saved_aw;
          end
        join_none
      end
      drain($sformatf("enc-tail-%0d", i));
      if (tails != base[0] + i + 1) begin
        fail($sformatf("enc-tail-%0d: enc_tail raised %0d times, expected once", i,
                       tails - base[0] - i));
      end
    end
    $display("enc-tail: %0d tails, %0d with encoder bursts left, %0d begun with others' bursts to drain, %0d dropped before the encoder's last grant, %0d saw enc_clear, at most %0d cycles after the tail began",
             tails - base[0], tails_locked - base[1], tails_behind - base[2],
             tails_early_drop - base[3], tails_cleared - base[4], tail_clear_max);
    if (tails_locked - base[1] != CASES) fail("enc-tail: a tail began with no encoder burst left");
    if (tails_behind - base[2] < CASES / 4) begin
      fail("enc-tail: too few tails began with other clients' bursts still to drain");
    end
    if (tails_early_drop - base[3] < CASES / 4) begin
      fail("enc-tail: too few tails dropped before the encoder's last grant");
    end
    if (tails_cleared - base[4] != CASES) fail("enc-tail: a tail ended without enc_clear");
    $display("enc-tail: %0d cycles under the lock with other clients' beats in a backlog of %0d, %0d with one more",
             backlog_at_limit - base[5], ENC_TAIL_BEATS, backlog_over_limit - base[6]);

    enc_tail_wait_case(WR_MS, 12);
    enc_tail_wait_case(WR_CPL, 12);
    enc_tail_wait_case(WR_MS, 0);
    enc_tail_wait_case(WR_CPL, 0);

    base[5] = backlog_at_limit;
    base[6] = backlog_over_limit;
    enc_tail_backlog_case(1);
    enc_tail_backlog_case(2);
    $display("enc-tail-backlog: %0d cycles under the lock with other clients' beats in a backlog of %0d, %0d with one more",
             backlog_at_limit - base[5], ENC_TAIL_BEATS, backlog_over_limit - base[6]);
    if ((backlog_at_limit == base[5]) || (backlog_over_limit == base[6])) begin
      fail("enc-tail-backlog: a backlog at the limit or one above it was not reached");
    end
    wait_bus_restore();
    stream_mode = saved_mode;
    stream_tail = saved_tail;
  endtask

  task automatic phase_random(input string name, input int unsigned per_client);
    // A few error ranges inside the random read and write windows
    for (int c = 0; c < RD_CLIENTS; c++) begin
      addr_t a;
      a = random_read_addr(c);
      err_ranges.push_back('{write: 1'b0, base: a, limit: a + 40'h40,
                           resp: chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR});
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      addr_t a;
      a = wr_next[c] + addr_t'($urandom_range(0, 200)) * BEAT_BYTES;
      err_ranges.push_back('{write: 1'b1, base: a, limit: a + 40'h20,
                           resp: chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR});
    end
    for (int i = 0; i < per_client; i++) begin
      for (int c = 0; c < RD_CLIENTS; c++) queue_read(c, random_read_addr(c), random_beats());
      for (int c = 0; c < WR_CLIENTS; c++) begin
        int unsigned n;
        n = random_beats();
        queue_write(c, alloc_write(c, n, 1'b0), n, $urandom_range(2));
      end
    end
    drain(name);
    err_ranges.delete();
  endtask

  // WAIT BOUND
  int unsigned knobs_saved[$];
  bit          interleave_saved;

  task automatic wait_bus_save();
    knobs_saved = '{read_latency, read_jitter, write_latency, write_jitter, aw_wait_pct,
                    req_pct, rd_ready_pct, wbeat_pct, rsp_ready_pct, data_lead, ar_ready_pct,
                    aw_ready_pct, w_ready_pct, r_valid_pct, b_valid_pct};
    interleave_saved = r_interleave;
  endtask

  task automatic wait_bus_restore();
    {read_latency, read_jitter, write_latency, write_jitter, aw_wait_pct} =
        {knobs_saved[0], knobs_saved[1], knobs_saved[2], knobs_saved[3], knobs_saved[4]};
    {req_pct, rd_ready_pct, wbeat_pct, rsp_ready_pct, data_lead} =
        {knobs_saved[5], knobs_saved[6], knobs_saved[7], knobs_saved[8], knobs_saved[9]};
    {ar_ready_pct, aw_ready_pct, w_ready_pct, r_valid_pct, b_valid_pct} =
        {knobs_saved[10], knobs_saved[11], knobs_saved[12], knobs_saved[13], knobs_saved[14]};
    r_interleave = interleave_saved;
  endtask

  // Bus settings under which every grant reaches the bus in the next cycle and the fast path's
  // traffic is the same in every run
  task automatic wait_bus_setup();
    read_latency   = 8;
    read_jitter    = 0;
    write_latency  = 4;
    write_jitter   = 0;
    aw_wait_pct    = 0;
    u_mem.aw_waits = 1'b0;
    r_interleave   = 1'b0;
    req_pct        = 100;
    rd_ready_pct   = 100;
    wbeat_pct      = 100;
    rsp_ready_pct  = 100;
    data_lead      = 1;
    set_bus_knobs(100, 100);
  endtask

  task automatic watch_begin(input bit write);
    ms_a_rel.delete();
    fast_a_rel.delete();
    fast_beat_rel.delete();
    fast_low_rel.delete();
    w_rel.delete();
    w_burst.delete();
    aw_ids.delete();
    ms_beat_rel.delete();
    cpl_req_rel.delete();
    cpl_beat_rel.delete();
    cpl_a_rel.delete();
    aw_rel.delete();
    cpl_past_fast = 0;
    w_bursts      = 0;
    ms_past_fast  = 0;
    ms_req_rel    = 0;
    fast_req_prev = 1'b0;
    @(negedge clk);
    watch_write = write;
    watch_start = cycle;
    watch_on    = 1'b1;
  endtask

  // Fast-path W beats, known once every W burst has its AW
  task automatic watch_end();
    watch_on = 1'b0;
    if (watch_write) begin
      foreach (w_rel[i]) begin
        if (aw_ids[w_burst[i]] == AXI_ID_W'(WR_FAST << 2)) fast_beat_rel.push_back(w_rel[i]);
      end
    end
  endtask

  function automatic int unsigned ms_granted_by(input longint unsigned rel);
    int unsigned n;
    n = 0;
    foreach (ms_a_rel[i]) n += int'(ms_a_rel[i] <= rel);
    return n;
  endfunction

  // Single-beat fast-path transfers, one burst every other cycle, so that the fast path's
  // request never drops while any are left
  task automatic queue_fast(input bit write, input int unsigned count);
    for (int i = 0; i < count; i++) begin
      if (write) queue_write(WR_FAST, alloc_write(WR_FAST, 1, 1'b0), 1, 0);
      else queue_read(RD_LOAD, random_read_addr(RD_LOAD), 1);
    end
  endtask

  task automatic queue_ms(input bit write, input int unsigned beats);
    if (write) queue_write(WR_MS, alloc_write(WR_MS, beats, 1'b1), beats, 0);
    else queue_read(RD_MS, READ_BASE + CLIENT_STRIDE * RD_MS + 40'h2_0000, beats);
  endtask

  // The fast path requests in every cycle while a two-burst min-sum transfer waits. Each
  // min-sum burst goes first once it has waited MS_WAIT cycles, and the fast path loses that
  // burst only, against a run of the same traffic without it.
  task automatic phase_wait_saturated(input bit write);
    string           name;
    int unsigned     fast_count;
    longint unsigned alone_a[$];
    longint unsigned alone_beat[$];
    longint unsigned ready_rel;
    longint unsigned want_rel;
    longint unsigned last_ms;
    name       = write ? "wait-bound-write" : "wait-bound-read";
    fast_count = 2 * MS_WAIT + 400;
    wait_bus_setup();

    watch_begin(write);
    queue_fast(write, fast_count);
    drain({name, "-alone"});
    watch_end();
    alone_a    = fast_a_rel;
    alone_beat = fast_beat_rel;

    watch_begin(write);
    queue_fast(write, fast_count);
    queue_ms(write, 2 * AXI_MAX_BURST);
    drain(name);
    watch_end();

    // A burst is ready from the cycle after its request or the previous burst's grant, and a
    // write burst also from the cycle after its last beat is handed over. The count reaches
    // MS_WAIT that many cycles later, and the grant goes out on the bus in the next cycle.
    if (ms_a_rel.size() != 2 || (write && ms_beat_rel.size() != 2 * AXI_MAX_BURST)) begin
      fail($sformatf("%s: %0d min-sum bursts on the bus, expected 2", name, ms_a_rel.size()));
    end else begin
      for (int b = 0; b < 2; b++) begin
        ready_rel = (b == 0) ? ms_req_rel + 1 : ms_a_rel[0];
        if (write && (ms_beat_rel[AXI_MAX_BURST*(b+1)-1] + 1 > ready_rel)) begin
          ready_rel = ms_beat_rel[AXI_MAX_BURST*(b+1)-1] + 1;
        end
        want_rel = ready_rel + MS_WAIT + 1;
        if (ms_a_rel[b] != want_rel) begin
          fail($sformatf("%s: min-sum burst %0d in cycle %0d, expected %0d", name, b, ms_a_rel[b],
                         want_rel));
        end
      end
      last_ms = ms_a_rel[1];
      foreach (fast_low_rel[i]) begin
        if (fast_low_rel[i] > 0 && fast_low_rel[i] < last_ms) begin
          fail($sformatf("%s: fast-path request low in cycle %0d", name, fast_low_rel[i]));
          break;
        end
      end
    end
    if (ms_past_fast != 2) begin
      fail($sformatf("%s: %0d min-sum bursts went past the fast path, expected 2", name,
                     ms_past_fast));
    end

    // Only one burst goes first: the fast path keeps the channel between the two
    if (ms_a_rel.size() == 2) begin
      int unsigned between;
      between = 0;
      foreach (fast_a_rel[i]) begin
        between += int'(fast_a_rel[i] > ms_a_rel[0] && fast_a_rel[i] < ms_a_rel[1]);
      end
      if (between < MS_WAIT / 2 - 8) begin
        fail($sformatf("%s: %0d fast-path bursts between the min-sum bursts", name, between));
      end
    end

    // The fast path's loss: one address slot and one burst of beats per min-sum burst
    if (fast_a_rel.size() != alone_a.size() || fast_beat_rel.size() != alone_beat.size()) begin
      fail($sformatf("%s: %0d fast-path bursts and %0d beats, alone %0d and %0d", name,
                     fast_a_rel.size(), fast_beat_rel.size(), alone_a.size(), alone_beat.size()));
    end else begin
      int unsigned worst_a;
      int unsigned worst_beat;
      worst_a    = 0;
      worst_beat = 0;
      foreach (fast_a_rel[i]) begin
        int unsigned late;
        late = int'(fast_a_rel[i] - alone_a[i]);
        if (fast_a_rel[i] < alone_a[i]) begin
          fail($sformatf("%s: fast-path burst %0d earlier than alone", name, i));
          break;
        end
        if (!write && late > ms_granted_by(fast_a_rel[i])) begin
          fail($sformatf("%s: fast-path burst %0d late by %0d cycles after %0d min-sum bursts",
                         name, i, late, ms_granted_by(fast_a_rel[i])));
          break;
        end
        if (late > worst_a) worst_a = late;
      end
      foreach (fast_beat_rel[i]) begin
        int unsigned late;
        late = int'(fast_beat_rel[i] - alone_beat[i]);
        if (fast_beat_rel[i] < alone_beat[i]) begin
          fail($sformatf("%s: fast-path beat %0d earlier than alone", name, i));
          break;
        end
        if (late > (AXI_MAX_BURST + 1) * ms_granted_by(fast_beat_rel[i] + 1)) begin
          fail($sformatf("%s: fast-path beat %0d late by %0d cycles after %0d min-sum bursts",
                         name, i, late, ms_granted_by(fast_beat_rel[i] + 1)));
          break;
        end
        if (late > worst_beat) worst_beat = late;
      end
      $display("%s: min-sum bursts in cycles %0d and %0d, fast path late by up to %0d on %s",
               name, ms_a_rel[0], ms_a_rel[1], worst_a, write ? "AW" : "AR");
      $display("%s: fast path late by up to %0d on %s", name, worst_beat, write ? "W" : "R");
    end
  endtask

  // Fast-path busy periods shorter than MS_WAIT with gaps between them: a three-burst
  // min-sum transfer goes in the gaps only, as without the wait bound.
  task automatic phase_wait_gaps(input bit write);
    string name;
    name = write ? "wait-gaps-write" : "wait-gaps-read";
    wait_bus_setup();
    read_latency = 40;
    watch_begin(write);
    queue_ms(write, 3 * AXI_MAX_BURST);
    for (int period = 0; period < 4; period++) begin
      queue_fast(write, MS_WAIT / 4);
      while (write ? (wr_todo[WR_FAST].size() != 0 || wr_req_valid[WR_FAST])
                   : (rd_todo[RD_LOAD].size() != 0 || rd_req_valid[RD_LOAD])) begin
        @(negedge clk);
      end
      repeat (30) @(negedge clk);
    end
    drain(name);
    watch_end();
    if (ms_a_rel.size() != 3) begin
      fail($sformatf("%s: %0d min-sum bursts on the bus, expected 3", name, ms_a_rel.size()));
    end else if (ms_a_rel[0] < MS_WAIT / 2) begin
      fail($sformatf("%s: first min-sum burst in cycle %0d, inside the first busy period", name,
                     ms_a_rel[0]));
    end
    if (ms_past_fast != 0) begin
      fail($sformatf("%s: %0d min-sum bursts went past a fast-path request", name, ms_past_fast));
    end
    $display("%s: min-sum bursts in cycles %p", name, ms_a_rel);
  endtask

  // Completion writes have the same bound. The memory takes an AW at most every third cycle,
  // so that the fast path, one single-beat burst after another, has a burst ready whenever the
  // channel can take one. Two completion writes and a one-beat min-sum burst wait, and each goes
  // first once it has waited MS_WAIT cycles. The first completion and the min-sum burst are ready
  // in the same cycle, so the completion, the higher client, goes first and the min-sum burst
  // takes the next grant.
  task automatic phase_wait_completion();
    string           name;
    int unsigned     fast_count;
    longint unsigned alone_a[$];
    longint unsigned alone_beat[$];
    longint unsigned ready[3];  // completions 0 and 1, min-sum burst
    longint unsigned want[3];
    longint unsigned got[3];
    int              slot;
    name       = "wait-bound-completion";
    fast_count = MS_WAIT + 400;
    wait_bus_setup();
    u_mem.aw_every = 3;

    watch_begin(1'b1);
    queue_fast(1'b1, fast_count);
    drain({name, "-alone"});
    watch_end();
    alone_a    = fast_a_rel;
    alone_beat = fast_beat_rel;

    watch_begin(1'b1);
    queue_fast(1'b1, fast_count);
    repeat (40) @(negedge clk);
    queue_write(WR_CPL, alloc_write(WR_CPL, 1, 1'b0), 1, 0);
    queue_write(WR_CPL, alloc_write(WR_CPL, 1, 1'b0), 1, 0);
    queue_ms(1'b1, 1);
    drain(name);
    watch_end();
    u_mem.aw_every = 1;

    if (cpl_a_rel.size() != 2 || cpl_req_rel.size() != 2 || cpl_beat_rel.size() != 2 ||
        ms_a_rel.size() != 1 || ms_beat_rel.size() != 1) begin
      fail($sformatf("%s: %0d completion and %0d min-sum bursts on the bus, expected 2 and 1",
                     name, cpl_a_rel.size(), ms_a_rel.size()));
      return;
    end

    // A burst is ready once its request and its beat are handed over, as in the min-sum runs.
    // Its count is full MS_WAIT cycles later, it is granted at the next AW handshake, which
    // frees the address register, and goes out at the handshake after that. The min-sum burst
    // full in the same cycle as the completion goes one handshake later.
    for (int b = 0; b < 2; b++) begin
      ready[b] = (cpl_req_rel[b] > cpl_beat_rel[b] ? cpl_req_rel[b] : cpl_beat_rel[b]) + 1;
      got[b]   = cpl_a_rel[b];
    end
    ready[2] = (ms_req_rel > ms_beat_rel[0] ? ms_req_rel : ms_beat_rel[0]) + 1;
    got[2]   = ms_a_rel[0];
    if (ready[2] != ready[0]) begin
      fail($sformatf("%s: min-sum burst ready in cycle %0d, the first completion in %0d", name,
                     ready[2], ready[0]));
    end
    for (int b = 0; b < 3; b++) begin
      slot = -1;
      foreach (aw_rel[i]) begin
        if (slot < 0 && aw_rel[i] >= ready[b] + MS_WAIT) slot = i;
      end
      slot += (b == 2) ? 2 : 1;
      want[b] = (slot > 0 && slot < aw_rel.size()) ? aw_rel[slot] : 0;
      if (got[b] != want[b]) begin
        fail($sformatf("%s: %s in cycle %0d, ready in %0d, expected in %0d", name,
                       b == 2 ? "min-sum burst" : $sformatf("completion write %0d", b), got[b],
                       ready[b], want[b]));
      end
    end
    if (cpl_past_fast != 2 || ms_past_fast != 1) begin
      fail($sformatf("%s: %0d completion and %0d min-sum bursts went past the fast path", name,
                     cpl_past_fast, ms_past_fast));
    end

    // The fast path requests throughout and loses only the AW slots of the three grants
    foreach (fast_low_rel[i]) begin
      if (fast_low_rel[i] > 40 && fast_low_rel[i] < got[1]) begin
        fail($sformatf("%s: fast-path request low in cycle %0d", name, fast_low_rel[i]));
        break;
      end
    end
    if (fast_a_rel.size() != alone_a.size() || fast_beat_rel.size() != alone_beat.size()) begin
      fail($sformatf("%s: %0d fast-path bursts and %0d beats, alone %0d and %0d", name,
                     fast_a_rel.size(), fast_beat_rel.size(), alone_a.size(), alone_beat.size()));
    end else begin
      int unsigned worst;
      worst = 0;
      foreach (fast_a_rel[i]) begin
        int unsigned forced;
        int unsigned late;
        forced = 0;
        foreach (got[b]) forced += int'(got[b] < fast_a_rel[i]);
        late = int'(fast_a_rel[i] - alone_a[i]);
        if (fast_a_rel[i] < alone_a[i] || late > 3 * forced) begin
          fail($sformatf("%s: fast-path burst %0d late by %0d cycles after %0d forced grants",
                         name, i, int'(fast_a_rel[i]) - int'(alone_a[i]), forced));
          break;
        end
        if (late > worst) worst = late;
      end
      $display("%s: completion writes in cycles %0d and %0d, min-sum burst in %0d, fast path late by up to %0d on AW",
               name, got[0], got[1], got[2], worst);
    end
  endtask

  // Reset in mid-traffic, then requests raised in the first cycle after reset
  task automatic phase_reset();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      for (int i = 0; i < 4; i++) queue_read(c, random_read_addr(c), random_beats());
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      for (int i = 0; i < 4; i++) begin
        int unsigned n;
        n = random_beats();
        queue_write(c, alloc_write(c, n, 1'b0), n, 0);
      end
    end
    repeat (400 + $urandom_range(400)) @(posedge clk);
    apply_reset(3);
    drain("reset");
  endtask

  // Requests queued during reset are raised by the clients on the first clock edge after it
  task automatic phase_after_reset();
    int unsigned saved_req;
    saved_req = req_pct;
    req_pct   = 100;
    @(negedge clk);
    rst_n = 1'b0;
    clear_clients();
    queue_read(RD_RING, random_read_addr(RD_RING), 5);
    queue_write(WR_CPL, alloc_write(WR_CPL, 1, 1'b0), 1, 0);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (!rd_req_valid[RD_RING] || !wr_req_valid[WR_CPL]) begin
      fail("requests not raised in the first cycle after reset");
    end
    req_pct = saved_req;
    drain("after-reset");
  endtask

  initial begin
    // Falling edge at 1 so the asynchronous reset acts on any start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycle         = 0;
    last_progress = 0;
    for (int c = 0; c < WR_CLIENTS; c++) wr_next[c] = WRITE_BASE + CLIENT_STRIDE * addr_t'(c);
    clear_clients();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    phase_single();
    phase_aw_waits();
    phase_4k();
    phase_long();
    phase_strobes();
    phase_errors();
    phase_error_storm();
    phase_ms_cap();
    phase_limits();
    phase_priority();
    phase_fast_first();
    phase_read_after_write();
    phase_enc_stream();
    phase_enc_tail();
    phase_random("random-a", 30);
    r_interleave = 1'b0;
    req_pct      = 100;
    rd_ready_pct = 100;
    wbeat_pct    = 100;
    data_lead    = 0;
    set_bus_knobs(100, 100);
    phase_random("random-full", 20);
    r_interleave  = 1'b1;
    req_pct       = 40;
    rd_ready_pct  = 50;
    wbeat_pct     = 60;
    rsp_ready_pct = 40;
    data_lead     = 1;
    set_bus_knobs(40, 50);
    phase_random("random-slow", 15);
    wait_bus_save();
    phase_wait_saturated(1'b0);
    phase_wait_saturated(1'b1);
    phase_wait_gaps(1'b0);
    phase_wait_gaps(1'b1);
    phase_wait_completion();
    wait_bus_restore();
    phase_reset();
    phase_after_reset();

    $display("reads %0d transfers %0d beats (%0d err), writes %0d transfers %0d beats (%0d err)",
             rd_xfers, rd_beats, rd_err_beats, wr_xfers, wr_beats_sent, wr_err_rsps);
    $display("error events %0d, peak outstanding read %0d write %0d", err_events,
             rd_outstanding_max, wr_outstanding_max);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
