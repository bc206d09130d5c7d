// AXI4 manager shared by the ring, loader, encoder and writer clients.

`include "dgn_assert.svh"

module dgn_axi_mgr
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Read clients
    input  logic       [RD_CLIENTS-1:0] rd_req_valid_i,
    input  dgn_xfer_t  [RD_CLIENTS-1:0] rd_req_i,
    output logic       [RD_CLIENTS-1:0] rd_req_ready_o,
    output logic       [RD_CLIENTS-1:0] rd_beat_valid_o,
    output dgn_rbeat_t                  rd_beat_o,
    input  logic       [RD_CLIENTS-1:0] rd_beat_ready_i,
    input  logic                        load_soon_i,  // fast-path loader reads soon

    // Write clients
    input  logic       [WR_CLIENTS-1:0] wr_req_valid_i,
    input  dgn_xfer_t  [WR_CLIENTS-1:0] wr_req_i,
    output logic       [WR_CLIENTS-1:0] wr_req_ready_o,
    input  logic       [WR_CLIENTS-1:0] wr_beat_valid_i,
    input  dgn_wbeat_t [WR_CLIENTS-1:0] wr_beat_i,
    output logic       [WR_CLIENTS-1:0] wr_beat_ready_o,
    input  logic                        enc_stream_i,     // encoder offers its beats one a cycle
    input  logic                        enc_tail_i,       // encoder's last source beats are due
    output logic                        enc_clear_o,      // W has few beats left ahead of the tail
    output logic       [WR_CLIENTS-1:0] wr_rsp_valid_o,
    output logic       [WR_CLIENTS-1:0] wr_rsp_err_o,
    input  logic       [WR_CLIENTS-1:0] wr_rsp_ready_i,

    // Status
    output dgn_axi_err_t err_o,
    output logic         idle_o,

    // Write address
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awlock_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic [           3:0] m_axi_awqos_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,

    // Write data
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,

    // Write response
    input  logic [AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,

    // Read address
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arlock_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic [           3:0] m_axi_arqos_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,

    // Read data
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o
);

  // Fixed burst attributes
  localparam logic [2:0] AXI_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;  // normal non-cacheable bufferable

  dgn_axi_err_t rd_err;
  dgn_axi_err_t wr_err;
  logic         rd_err_take;
  logic         wr_err_take;
  logic         rd_idle;
  logic         wr_idle;

  // READ SIDE
  dgn_axi_rd u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_i       (rd_req_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_beat_valid_o(rd_beat_valid_o),
      .rd_beat_o      (rd_beat_o),
      .rd_beat_ready_i(rd_beat_ready_i),
      .load_soon_i    (load_soon_i),
      .err_o          (rd_err),
      .err_take_i     (rd_err_take),
      .idle_o         (rd_idle),
      .ar_id_o        (m_axi_arid_o),
      .ar_addr_o      (m_axi_araddr_o),
      .ar_len_o       (m_axi_arlen_o),
      .ar_valid_o     (m_axi_arvalid_o),
      .ar_ready_i     (m_axi_arready_i),
      .r_id_i         (m_axi_rid_i),
      .r_data_i       (m_axi_rdata_i),
      .r_resp_i       (m_axi_rresp_i),
      .r_last_i       (m_axi_rlast_i),
      .r_valid_i      (m_axi_rvalid_i),
      .r_ready_o      (m_axi_rready_o)
  );

  assign m_axi_arsize_o  = AXI_SIZE;
  assign m_axi_arburst_o = AXI_BURST_INCR;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = AXI_CACHE;
  assign m_axi_arprot_o  = 3'b000;
  assign m_axi_arqos_o   = 4'd0;

  // WRITE SIDE
  dgn_axi_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_i       (wr_req_i),
      .wr_req_ready_o (wr_req_ready_o),
      .wr_beat_valid_i(wr_beat_valid_i),
      .wr_beat_i      (wr_beat_i),
      .wr_beat_ready_o(wr_beat_ready_o),
      .enc_stream_i   (enc_stream_i),
      .enc_tail_i     (enc_tail_i),
      .enc_clear_o    (enc_clear_o),
      .wr_rsp_valid_o (wr_rsp_valid_o),
      .wr_rsp_err_o   (wr_rsp_err_o),
      .wr_rsp_ready_i (wr_rsp_ready_i),
      .err_o          (wr_err),
      .err_take_i     (wr_err_take),
      .idle_o         (wr_idle),
      .aw_id_o        (m_axi_awid_o),
      .aw_addr_o      (m_axi_awaddr_o),
      .aw_len_o       (m_axi_awlen_o),
      .aw_valid_o     (m_axi_awvalid_o),
      .aw_ready_i     (m_axi_awready_i),
      .w_data_o       (m_axi_wdata_o),
      .w_strb_o       (m_axi_wstrb_o),
      .w_last_o       (m_axi_wlast_o),
      .w_valid_o      (m_axi_wvalid_o),
      .w_ready_i      (m_axi_wready_i),
      .b_id_i         (m_axi_bid_i),
      .b_resp_i       (m_axi_bresp_i),
      .b_valid_i      (m_axi_bvalid_i),
      .b_ready_o      (m_axi_bready_o)
  );

  assign m_axi_awsize_o = AXI_SIZE;
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = AXI_CACHE;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_awqos_o = 4'd0;

  // ERROR EVENTS
  // Reads go first. A read slot cannot refill in the cycle after it drains, so a waiting
  // write event is sent then.
  assign rd_err_take = rd_err.valid;
  assign wr_err_take = wr_err.valid && !rd_err.valid;
  assign err_o = rd_err.valid ? rd_err : wr_err;

  assign idle_o = rd_idle && wr_idle;

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(ErrValidKnown_A, err_o.valid)
  `DGN_ASSERT_KNOWN(IdleKnown_A, idle_o)
  `DGN_ASSERT(IdleQuiet_A, idle_o |-> !(m_axi_arvalid_o || m_axi_awvalid_o || m_axi_wvalid_o))
  `DGN_ASSERT(ErrBothServed_A, (rd_err.valid && wr_err.valid) |=> !rd_err.valid)
  `DGN_COVER(ErrCollision_C, rd_err.valid && wr_err.valid)

endmodule
