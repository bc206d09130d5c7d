// AXI4 subordinate memory with latency, backpressure, reordering and error injection.
module tb_axi_mem
  import dgn_pkg::*;
  import tb_axi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [  AXI_ID_W-1:0] awid_i,
    input  logic [AXI_ADDR_W-1:0] awaddr_i,
    input  logic [           7:0] awlen_i,
    input  logic [           2:0] awsize_i,
    input  logic [           1:0] awburst_i,
    input  logic                  awlock_i,
    input  logic [           3:0] awcache_i,
    input  logic [           2:0] awprot_i,
    input  logic [           3:0] awqos_i,
    input  logic                  awvalid_i,
    output logic                  awready_o,

    input  logic [AXI_DATA_W-1:0] wdata_i,
    input  logic [AXI_STRB_W-1:0] wstrb_i,
    input  logic                  wlast_i,
    input  logic                  wvalid_i,
    output logic                  wready_o,

    output logic [AXI_ID_W-1:0] bid_o,
    output logic [         1:0] bresp_o,
    output logic                bvalid_o,
    input  logic                bready_i,

    input  logic [  AXI_ID_W-1:0] arid_i,
    input  logic [AXI_ADDR_W-1:0] araddr_i,
    input  logic [           7:0] arlen_i,
    input  logic [           2:0] arsize_i,
    input  logic [           1:0] arburst_i,
    input  logic                  arlock_i,
    input  logic [           3:0] arcache_i,
    input  logic [           2:0] arprot_i,
    input  logic [           3:0] arqos_i,
    input  logic                  arvalid_i,
    output logic                  arready_o,

    output logic [  AXI_ID_W-1:0] rid_o,
    output logic [AXI_DATA_W-1:0] rdata_o,
    output logic [           1:0] rresp_o,
    output logic                  rlast_o,
    output logic                  rvalid_o,
    input  logic                  rready_i
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  typedef struct packed {
    addr_t       addr;
    logic [7:0]  len;
    logic [7:0]  beat;
    logic [1:0]  resp;  // write bursts: response decided at AW
    logic [63:0] due;
  } burst_t;

  typedef struct packed {
    line_t data;
    mask_t strb;
    logic  last;
  } wbeat_t;

  longint unsigned                             cycle;
  burst_t                                      rd_queue   [IDS] [$];
  burst_t                                      b_queue    [IDS] [$];
  burst_t                                      aw_queue   [  $];
  logic            [             AXI_ID_W-1:0] aw_id_queue[  $];
  wbeat_t                                      w_queue    [  $];
  int unsigned                                 rd_open;
  int unsigned                                 wr_open;
  int unsigned                                 ms_open;
  int unsigned                                 aw_count;
  int unsigned                                 w_started;
  bit                                          w_in_burst;
  bit                                          aw_waits;
  int unsigned                                 aw_every = 1;  // AWREADY at most once in so many cycles
  int unsigned                                 aw_rest;
  int unsigned                                 w_early;
  int                                          r_current;

  // Previous-cycle view for the stability checks
  logic                                        ar_hold;
  logic            [AXI_ID_W+AXI_ADDR_W+8-1:0] ar_prev;
  logic                                        aw_hold;
  logic            [AXI_ID_W+AXI_ADDR_W+8-1:0] aw_prev;
  logic                                        w_hold;
  logic            [  AXI_DATA_W+AXI_STRB_W:0] w_prev;

  function automatic bit chance(input int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  initial begin
    void'($value$plusargs("AW_WAIT_PERCENT=%d", aw_wait_pct));
  end

  function automatic void check_address(
      input string channel, input logic [AXI_ID_W-1:0] id, input addr_t addr, input logic [7:0] len,
      input logic [2:0] size, input logic [1:0] burst, input logic lock, input logic [3:0] cache,
      input logic [2:0] prot, input logic [3:0] qos);
    if (id[AXI_ID_W-3:0] != '0) fail($sformatf("%s: ID %0h has nonzero low bits", channel, id));
    if (addr % BEAT_BYTES != 0) fail($sformatf("%s: address %0h not beat aligned", channel, addr));
    if (32'(len) >= AXI_MAX_BURST) fail($sformatf("%s: length %0d beats", channel, len + 1));
    if ((addr / BOUNDARY) != ((addr + (addr_t'(len) + 1) * BEAT_BYTES - 1) / BOUNDARY)) begin
      fail($sformatf("%s: burst at %0h of %0d beats crosses 512 bytes", channel, addr, len + 1));
    end
    if ((channel == "AW") && (32'(id[AXI_ID_W-1-:2]) == WR_ENC)
        && ((addr / 256) != ((addr + (addr_t'(len) + 1) * BEAT_BYTES - 1) / 256))) begin
      fail($sformatf("AW: encoder burst at %0h of %0d beats crosses 256 bytes", addr, len + 1));
    end
    if (size != 3'd5) fail($sformatf("%s: size %0d", channel, size));
    if (burst != 2'b01) fail($sformatf("%s: burst type %0d", channel, burst));
    if (lock || (cache != 4'b0011) || (prot != 3'd0) || (qos != 4'd0)) begin
      fail($sformatf(
           "%s: attributes lock %0d cache %0h prot %0h qos %0h", channel, lock, cache, prot, qos));
    end
  endfunction

  // STABILITY OF MANAGER OUTPUTS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold <= 1'b0;
      aw_hold <= 1'b0;
      w_hold  <= 1'b0;
    end else begin
      if (ar_hold && (!arvalid_i || (ar_prev != {arid_i, araddr_i, arlen_i}))) begin
        fail("AR changed or dropped before ARREADY");
      end
      if (aw_hold && (!awvalid_i || (aw_prev != {awid_i, awaddr_i, awlen_i}))) begin
        fail("AW changed or dropped before AWREADY");
      end
      if (w_hold && (!wvalid_i || (w_prev != {wdata_i, wstrb_i, wlast_i}))) begin
        fail("W changed or dropped before WREADY");
      end
      ar_hold <= arvalid_i && !arready_o;
      ar_prev <= {arid_i, araddr_i, arlen_i};
      aw_hold <= awvalid_i && !awready_o;
      aw_prev <= {awid_i, awaddr_i, awlen_i};
      w_hold  <= wvalid_i && !wready_o;
      w_prev  <= {wdata_i, wstrb_i, wlast_i};
    end
  end

  // READ SIDE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (rd_queue[i]) rd_queue[i].delete();
      rd_open   = 0;
      ms_open   = 0;
      r_current = -1;
      arready_o <= 1'b0;
      rvalid_o  <= 1'b0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= '0;
      rlast_o   <= 1'b0;
    end else begin
      burst_t burst;
      int     pick;
      int     ready_ids  [$];
      logic   next_valid;

      // Address accept
      if (arvalid_i && arready_o) begin
        check_address("AR", arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i,
                      arprot_i, arqos_i);
        burst.addr = araddr_i;
        burst.len  = arlen_i;
        burst.beat = '0;
        burst.resp = AXI_RESP_OKAY;
        burst.due  = cycle + 64'(read_latency) + 64'($urandom_range(read_jitter));
        rd_queue[arid_i].push_back(burst);
        ar_log.push_back(arid_i);
        rd_open++;
        if (rd_open > AXI_MAX_OUTSTANDING) fail($sformatf("%0d read bursts outstanding", rd_open));
        if (rd_open > rd_outstanding_max) rd_outstanding_max = rd_open;
        if (arid_i[AXI_ID_W-1-:2] == 2'(RD_MS)) begin
          ms_open++;
          if (ms_open > MS_RD_MAX_OUTSTANDING) begin
            fail($sformatf("%0d min-sum read bursts outstanding", ms_open));
          end
          if (ms_open > ms_outstanding_max) ms_outstanding_max = ms_open;
        end
      end
      arready_o <= chance(ar_ready_pct);

      // Beat accepted
      next_valid = rvalid_o;
      if (rvalid_o && rready_i) begin
        next_valid = 1'b0;
        if (rd_queue[rid_o][0].beat == rd_queue[rid_o][0].len) begin
          void'(rd_queue[rid_o].pop_front());
          rd_open--;
          if (rid_o[AXI_ID_W-1-:2] == 2'(RD_MS)) ms_open--;
          r_current = -1;
        end else begin
          rd_queue[rid_o][0].beat++;
        end
      end

      // Next beat, any ID whose head burst is due
      ready_ids.delete();
      if (!next_valid && chance(r_valid_pct)) begin
        for (int i = 0; i < IDS; i++) begin
          if ((rd_queue[i].size() != 0) && (rd_queue[i][0].due <= cycle)) ready_ids.push_back(i);
        end
        if (ready_ids.size() != 0) begin
          pick = ready_ids[$urandom_range(ready_ids.size()-1)];
          if (!r_interleave && (r_current >= 0)) begin
            pick = r_current;
          end
          burst     = rd_queue[pick][0];
          r_current = pick;
          rvalid_o <= 1'b1;
          rid_o    <= AXI_ID_W'(pick);
          rdata_o  <= mem_read(burst.addr + addr_t'(burst.beat) * BEAT_BYTES);
          rresp_o  <= resp_at(1'b0, burst.addr + addr_t'(burst.beat) * BEAT_BYTES);
          rlast_o  <= (burst.beat == burst.len);
          next_valid = 1'b1;
        end
      end
      if (!next_valid) begin
        rvalid_o <= 1'b0;
      end
    end
  end

  // WRITE SIDE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (b_queue[i]) b_queue[i].delete();
      aw_queue.delete();
      aw_id_queue.delete();
      w_queue.delete();
      wr_open    = 0;
      aw_count   = 0;
      w_started  = 0;
      w_in_burst = 1'b0;
      w_early    = 0;
      aw_waits   = chance(aw_wait_pct);
      aw_rest    = 0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= '0;
    end else begin
      burst_t      burst;
      int          pick;
      int          ready_ids  [$];
      logic        next_valid;
      addr_t       addr;
      addr_t       line;
      wbeat_t      beat;
      int unsigned w_seen;

      // W may lead its AW, but only for bursts granted: AWs accepted and the one presented
      w_seen = w_started + 32'(wvalid_i && !w_in_burst);
      if (w_seen > aw_count + 32'(awvalid_i)) begin
        fail($sformatf(
             "W burst %0d offered with %0d AW bursts accepted and AWVALID %0d",
             w_seen,
             aw_count,
             awvalid_i
             ));
      end

      // Address accept
      if (aw_rest != 0) aw_rest--;
      if (awvalid_i && awready_o) begin
        check_address("AW", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i,
                      awprot_i, awqos_i);
        burst.addr = awaddr_i;
        burst.len  = awlen_i;
        burst.beat = '0;
        burst.resp = AXI_RESP_OKAY;
        burst.due  = '0;
        for (int k = 0; k <= int'(awlen_i); k++) begin
          if (burst.resp == AXI_RESP_OKAY) begin
            burst.resp = resp_at(1'b1, awaddr_i + addr_t'(k) * BEAT_BYTES);
          end
        end
        aw_queue.push_back(burst);
        aw_id_queue.push_back(awid_i);
        aw_log.push_back(awid_i);
        aw_count++;
        wr_open++;
        if (wr_open > AXI_MAX_OUTSTANDING) fail($sformatf("%0d write bursts outstanding", wr_open));
        if (wr_open > wr_outstanding_max) wr_outstanding_max = wr_open;
        aw_waits = chance(aw_wait_pct);
        aw_rest  = aw_every - 1;
      end
      awready_o <= chance(aw_ready_pct) && (!aw_waits || (w_seen > aw_count)) && (aw_rest == 0);

      // Data accept, before or after the burst's AW
      if (wvalid_i && wready_o) begin
        w_queue.push_back('{data: wdata_i, strb: wstrb_i, last: wlast_i});
        if (!w_in_burst) w_started++;
        if (!w_in_burst && (aw_queue.size() == 0)) w_early++;
        w_in_burst = !wlast_i;
      end
      wready_o <= chance(w_ready_pct);

      // W beats paired with AW bursts in order
      while ((aw_queue.size() != 0) && (w_queue.size() != 0)) begin
        beat  = w_queue.pop_front();
        burst = aw_queue[0];
        addr  = burst.addr + addr_t'(burst.beat) * BEAT_BYTES;
        line  = addr / BEAT_BYTES;
        if (beat.last != (burst.beat == burst.len)) begin
          fail($sformatf(
               "WLAST %0d on beat %0d of a %0d-beat burst", beat.last, burst.beat, burst.len + 1));
        end
        if ((burst.resp == AXI_RESP_OKAY) && (beat.strb != '0)) begin
          if (!mem_data.exists(line)) begin
            mem_data[line] = '0;
            mem_mask[line] = '0;
          end
          mem_data[line] = merge(mem_data[line], beat.data, beat.strb);
          mem_mask[line] = mem_mask[line] | beat.strb;
        end
        if (burst.beat == burst.len) begin
          burst.due = cycle + 64'(write_latency) + 64'($urandom_range(write_jitter));
          b_queue[aw_id_queue[0]].push_back(burst);
          void'(aw_queue.pop_front());
          void'(aw_id_queue.pop_front());
        end else begin
          aw_queue[0].beat++;
        end
      end

      // Response accepted
      next_valid = bvalid_o;
      if (bvalid_o && bready_i) begin
        void'(b_queue[bid_o].pop_front());
        wr_open--;
        next_valid = 1'b0;
      end

      // Next response, any ID whose head is due
      ready_ids.delete();
      if (!next_valid && chance(b_valid_pct)) begin
        for (int i = 0; i < IDS; i++) begin
          if ((b_queue[i].size() != 0) && (b_queue[i][0].due <= cycle)) ready_ids.push_back(i);
        end
        if (ready_ids.size() != 0) begin
          pick = ready_ids[$urandom_range(ready_ids.size()-1)];
          bvalid_o <= 1'b1;
          bid_o    <= AXI_ID_W'(pick);
          bresp_o  <= b_queue[pick][0].resp;
          next_valid = 1'b1;
        end
      end
      if (!next_valid) begin
        bvalid_o <= 1'b0;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

endmodule
