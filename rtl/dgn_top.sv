// Dungun-LDPC codec instance: registers, job engine, AXI manager, fast path, encoder and min-sum engine.

`include "dgn_assert.svh"

module dgn_top
  import dgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 subordinate
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [          31:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [          31:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // AXI4 manager, write address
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

    // write data
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,

    // write response
    input  logic [AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,

    // read address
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

    // read data
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,

    output logic irq_o
);

  // REGISTERS TO UNITS
  dgn_cfg_t                          cfg;
  logic                              resume;
  logic                              stat_clr;
  logic                              abort_valid;
  logic             [     CID_W-1:0] abort_cid;
  dgn_eng_status_t                   eng_status;
  dgn_eng_events_t                   eng_events;
  dgn_stats_t                        stats;
  dgn_axi_err_t                      axi_err;
  logic                              axi_idle;

  // CODE TABLE
  logic                              ct_req_valid;
  dgn_ct_req_t                       ct_req;
  logic                              ct_rsp_valid;
  dgn_ct_rsp_t                       ct_rsp;
  dgn_slot_cfg_t    [     SLOTS-1:0] slot_cfg;
  dgn_slot_status_t [     SLOTS-1:0] slot_status;
  logic                              slot_event;
  logic                              use_inc_valid;
  logic             [    SLOT_W-1:0] use_inc_slot;
  logic                              use_dec_valid;
  logic             [    SLOT_W-1:0] use_dec_slot;
  logic                              ct_bf_plane;
  logic             [    SLOT_W-1:0] ct_bf_slot;
  logic             [ BF_WORD_W-1:0] ct_bf_word;
  dgn_col_circs_t   [  BF_LANES-1:0] ct_bf_circs;
  logic                              ct_ld_req_valid;
  logic             [    SLOT_W-1:0] ct_ld_slot;
  logic             [     COL_W-1:0] ct_ld_col;
  logic                              ct_ld_plane;
  logic                              ct_ld_req_ready;
  dgn_col_circs_t                    ct_ld_circs;
  logic                              ct_enc_req_valid;
  logic             [    SLOT_W-1:0] ct_enc_slot;
  logic             [     COL_W-1:0] ct_enc_col;
  logic                              ct_enc_req_ready;
  dgn_col_circs_t                    ct_enc_circs;
  logic                              ct_ms_valid;
  logic             [    SLOT_W-1:0] ct_ms_slot;
  logic             [     COL_W-1:0] ct_ms_col;
  logic                              ct_ms_ready;
  dgn_col_circs_t                    ct_ms_circs;

  // JOBS
  logic                              fp_cmd_valid;
  dgn_fp_cmd_t                       fp_cmd;
  logic                              fp_cmd_ready;
  logic                              fp_rsp_valid;
  dgn_job_rsp_t                      fp_rsp;
  logic                              fp_rsp_ready;
  logic                              enc_cmd_valid;
  dgn_enc_cmd_t                      enc_cmd;
  logic                              enc_cmd_ready;
  logic                              enc_rsp_valid;
  dgn_job_rsp_t                      enc_rsp;
  logic                              enc_rsp_ready;
  logic                              enc_wr_stream;
  logic                              enc_wr_tail;
  logic                              enc_wr_clear;
  logic                              ms_cmd_valid;
  dgn_ms_cmd_t                       ms_cmd;
  logic                              ms_cmd_ready;
  logic                              ms_rsp_valid;
  dgn_job_rsp_t                      ms_rsp;
  logic                              ms_rsp_ready;
  logic                              ms_rsp_xor;
  logic                              ms_xor_commit;
  logic                              ms_busy;
  logic                              abort_tag_valid;
  logic             [     TAG_W-1:0] abort_tag;

  // DECODER TO RESULT WRITER
  logic                              wr_job_valid;
  dgn_wr_job_t                       wr_job;
  logic                              wr_job_ready;
  logic                              col_rd_valid;
  logic             [     COL_W-1:0] col_rd_col;
  logic             [         Z-1:0] col_data;
  logic             [         Z-1:0] col_flips;
  logic                              wr_done;
  logic                              load_soon;

  // AXI CLIENTS
  logic             [RD_CLIENTS-1:0] rd_req_valid;
  dgn_xfer_t        [RD_CLIENTS-1:0] rd_req;
  logic             [RD_CLIENTS-1:0] rd_req_ready;
  logic             [RD_CLIENTS-1:0] rd_beat_valid;
  dgn_rbeat_t                        rd_beat;
  logic             [RD_CLIENTS-1:0] rd_beat_ready;
  logic             [WR_CLIENTS-1:0] wr_req_valid;
  dgn_xfer_t        [WR_CLIENTS-1:0] wr_req;
  logic             [WR_CLIENTS-1:0] wr_req_ready;
  logic             [WR_CLIENTS-1:0] wr_beat_valid;
  dgn_wbeat_t       [WR_CLIENTS-1:0] wr_beat;
  logic             [WR_CLIENTS-1:0] wr_beat_ready;
  logic             [WR_CLIENTS-1:0] wr_rsp_valid;
  logic             [WR_CLIENTS-1:0] wr_rsp_err;
  logic             [WR_CLIENTS-1:0] wr_rsp_ready;

  // REGISTERS
  dgn_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .paddr_i       (paddr_i),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .cfg_o         (cfg),
      .resume_o      (resume),
      .stat_clr_o    (stat_clr),
      .abort_valid_o (abort_valid),
      .abort_cid_o   (abort_cid),
      .eng_status_i  (eng_status),
      .eng_events_i  (eng_events),
      .ct_req_valid_o(ct_req_valid),
      .ct_req_o      (ct_req),
      .ct_rsp_valid_i(ct_rsp_valid),
      .ct_rsp_i      (ct_rsp),
      .slot_status_i (slot_status),
      .slot_event_i  (slot_event),
      .stats_i       (stats),
      .axi_err_i     (axi_err),
      .axi_idle_i    (axi_idle),
      .irq_o         (irq_o)
  );

  // CODE TABLE
  dgn_code_table u_code_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ct_req_valid_i (ct_req_valid),
      .ct_req_i       (ct_req),
      .ct_rsp_valid_o (ct_rsp_valid),
      .ct_rsp_o       (ct_rsp),
      .slot_cfg_o     (slot_cfg),
      .slot_status_o  (slot_status),
      .slot_event_o   (slot_event),
      .use_inc_valid_i(use_inc_valid),
      .use_inc_slot_i (use_inc_slot),
      .use_dec_valid_i(use_dec_valid),
      .use_dec_slot_i (use_dec_slot),
      .ld_req_valid_i (ct_ld_req_valid),
      .ld_slot_i      (ct_ld_slot),
      .ld_col_i       (ct_ld_col),
      .ld_plane_i     (ct_ld_plane),
      .ld_req_ready_o (ct_ld_req_ready),
      .ld_circs_o     (ct_ld_circs),
      .enc_req_valid_i(ct_enc_req_valid),
      .enc_slot_i     (ct_enc_slot),
      .enc_col_i      (ct_enc_col),
      .enc_req_ready_o(ct_enc_req_ready),
      .enc_circs_o    (ct_enc_circs),
      .ms_req_valid_i (ct_ms_valid),
      .ms_slot_i      (ct_ms_slot),
      .ms_col_i       (ct_ms_col),
      .ms_req_ready_o (ct_ms_ready),
      .ms_circs_o     (ct_ms_circs),
      .bf_plane_i     (ct_bf_plane),
      .bf_slot_i      (ct_bf_slot),
      .bf_word_i      (ct_bf_word),
      .bf_circs_o     (ct_bf_circs)
  );

  // JOB ENGINE
  dgn_job_engine u_job_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .resume_i         (resume),
      .abort_valid_i    (abort_valid),
      .abort_cid_i      (abort_cid),
      .status_o         (eng_status),
      .events_o         (eng_events),
      .axi_idle_i       (axi_idle),
      .slot_cfg_i       (slot_cfg),
      .slot_status_i    (slot_status),
      .use_inc_valid_o  (use_inc_valid),
      .use_inc_slot_o   (use_inc_slot),
      .use_dec_valid_o  (use_dec_valid),
      .use_dec_slot_o   (use_dec_slot),
      .rd_req_valid_o   (rd_req_valid[RD_RING]),
      .rd_req_o         (rd_req[RD_RING]),
      .rd_req_ready_i   (rd_req_ready[RD_RING]),
      .rd_beat_valid_i  (rd_beat_valid[RD_RING]),
      .rd_beat_i        (rd_beat),
      .rd_beat_ready_o  (rd_beat_ready[RD_RING]),
      .wr_req_valid_o   (wr_req_valid[WR_CPL]),
      .wr_req_o         (wr_req[WR_CPL]),
      .wr_req_ready_i   (wr_req_ready[WR_CPL]),
      .wr_beat_valid_o  (wr_beat_valid[WR_CPL]),
      .wr_beat_o        (wr_beat[WR_CPL]),
      .wr_beat_ready_i  (wr_beat_ready[WR_CPL]),
      .wr_rsp_valid_i   (wr_rsp_valid[WR_CPL]),
      .wr_rsp_err_i     (wr_rsp_err[WR_CPL]),
      .wr_rsp_ready_o   (wr_rsp_ready[WR_CPL]),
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

  // FAST PATH
  dgn_bf_decoder u_bf_decoder (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (fp_cmd_valid),
      .cmd_i            (fp_cmd),
      .cmd_ready_o      (fp_cmd_ready),
      .abort_tag_valid_i(abort_tag_valid),
      .abort_tag_i      (abort_tag),
      .rd_req_valid_o   (rd_req_valid[RD_LOAD]),
      .rd_req_o         (rd_req[RD_LOAD]),
      .rd_req_ready_i   (rd_req_ready[RD_LOAD]),
      .rd_beat_valid_i  (rd_beat_valid[RD_LOAD]),
      .rd_beat_i        (rd_beat),
      .rd_beat_ready_o  (rd_beat_ready[RD_LOAD]),
      .ct_bf_plane_o    (ct_bf_plane),
      .ct_bf_slot_o     (ct_bf_slot),
      .ct_bf_word_o     (ct_bf_word),
      .ct_bf_circs_i    (ct_bf_circs),
      .ct_ld_req_valid_o(ct_ld_req_valid),
      .ct_ld_slot_o     (ct_ld_slot),
      .ct_ld_col_o      (ct_ld_col),
      .ct_ld_plane_o    (ct_ld_plane),
      .ct_ld_req_ready_i(ct_ld_req_ready),
      .ct_ld_circs_i    (ct_ld_circs),
      .wr_job_valid_o   (wr_job_valid),
      .wr_job_o         (wr_job),
      .wr_job_ready_i   (wr_job_ready),
      .col_rd_valid_i   (col_rd_valid),
      .col_rd_col_i     (col_rd_col),
      .col_data_o       (col_data),
      .col_flips_o      (col_flips),
      .wr_done_i        (wr_done),
      .rd_soon_o        (load_soon)
  );

  dgn_result_writer u_result_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (wr_job_valid),
      .job_i          (wr_job),
      .job_ready_o    (wr_job_ready),
      .col_rd_valid_o (col_rd_valid),
      .col_rd_col_o   (col_rd_col),
      .col_data_i     (col_data),
      .col_flips_i    (col_flips),
      .done_o         (wr_done),
      .wr_req_valid_o (wr_req_valid[WR_FAST]),
      .wr_req_o       (wr_req[WR_FAST]),
      .wr_req_ready_i (wr_req_ready[WR_FAST]),
      .wr_beat_valid_o(wr_beat_valid[WR_FAST]),
      .wr_beat_o      (wr_beat[WR_FAST]),
      .wr_beat_ready_i(wr_beat_ready[WR_FAST]),
      .wr_rsp_valid_i (wr_rsp_valid[WR_FAST]),
      .wr_rsp_err_i   (wr_rsp_err[WR_FAST]),
      .wr_rsp_ready_o (wr_rsp_ready[WR_FAST]),
      .rsp_valid_o    (fp_rsp_valid),
      .rsp_o          (fp_rsp),
      .rsp_ready_i    (fp_rsp_ready),
      .stat_clr_i     (stat_clr),
      .ms_stat_valid_i(ms_rsp_valid),
      .ms_stat_ready_i(ms_rsp_ready),
      .ms_stat_rsp_i  (ms_rsp),
      .ms_stat_xor_i  (ms_rsp_xor),
      .stats_o        (stats)
  );

  // ENCODER
  dgn_encoder u_encoder (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (enc_cmd_valid),
      .cmd_i          (enc_cmd),
      .cmd_ready_o    (enc_cmd_ready),
      .ct_req_valid_o (ct_enc_req_valid),
      .ct_slot_o      (ct_enc_slot),
      .ct_col_o       (ct_enc_col),
      .ct_req_ready_i (ct_enc_req_ready),
      .ct_circs_i     (ct_enc_circs),
      .rd_req_valid_o (rd_req_valid[RD_ENC]),
      .rd_req_o       (rd_req[RD_ENC]),
      .rd_req_ready_i (rd_req_ready[RD_ENC]),
      .rd_beat_valid_i(rd_beat_valid[RD_ENC]),
      .rd_beat_i      (rd_beat),
      .rd_beat_ready_o(rd_beat_ready[RD_ENC]),
      .wr_req_valid_o (wr_req_valid[WR_ENC]),
      .wr_req_o       (wr_req[WR_ENC]),
      .wr_req_ready_i (wr_req_ready[WR_ENC]),
      .wr_beat_valid_o(wr_beat_valid[WR_ENC]),
      .wr_beat_o      (wr_beat[WR_ENC]),
      .wr_beat_ready_i(wr_beat_ready[WR_ENC]),
      .wr_stream_o    (enc_wr_stream),
      .wr_tail_o      (enc_wr_tail),
      .wr_clear_i     (enc_wr_clear),
      .wr_rsp_valid_i (wr_rsp_valid[WR_ENC]),
      .wr_rsp_err_i   (wr_rsp_err[WR_ENC]),
      .wr_rsp_ready_o (wr_rsp_ready[WR_ENC]),
      .rsp_valid_o    (enc_rsp_valid),
      .rsp_o          (enc_rsp),
      .rsp_ready_i    (enc_rsp_ready)
  );

  // MIN-SUM ENGINE
  dgn_ms_decoder u_ms_decoder (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (ms_cmd_valid),
      .cmd_i            (ms_cmd),
      .cmd_ready_o      (ms_cmd_ready),
      .rsp_valid_o      (ms_rsp_valid),
      .rsp_o            (ms_rsp),
      .rsp_ready_i      (ms_rsp_ready),
      .abort_tag_valid_i(abort_tag_valid),
      .abort_tag_i      (abort_tag),
      .rsp_xor_o        (ms_rsp_xor),
      .xor_commit_o     (ms_xor_commit),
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
      .busy_o           (ms_busy)
  );

  // The job engine tracks every stage by its tag, so the engine's busy flag has no reader here.
  logic unused_ms_busy;
  assign unused_ms_busy = ms_busy;

  // AXI MANAGER
  dgn_axi_mgr u_axi_mgr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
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
      .enc_stream_i   (enc_wr_stream),
      .enc_tail_i     (enc_wr_tail),
      .enc_clear_o    (enc_wr_clear),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_err_o   (wr_rsp_err),
      .wr_rsp_ready_i (wr_rsp_ready),
      .err_o          (axi_err),
      .idle_o         (axi_idle),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awqos_o  (m_axi_awqos_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o (m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arqos_o  (m_axi_arqos_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  // ASSERTIONS
  // Port controls known out of reset
  `DGN_ASSERT_KNOWN(AwValidKnown_A, m_axi_awvalid_o)
  `DGN_ASSERT_KNOWN(WValidKnown_A, m_axi_wvalid_o)
  `DGN_ASSERT_KNOWN(BReadyKnown_A, m_axi_bready_o)
  `DGN_ASSERT_KNOWN(ArValidKnown_A, m_axi_arvalid_o)
  `DGN_ASSERT_KNOWN(RReadyKnown_A, m_axi_rready_o)
  `DGN_ASSERT_KNOWN(IrqKnown_A, irq_o)
  `DGN_ASSERT(ApbRspKnown_A, psel_i |-> !$isunknown({pready_o, pslverr_o}))

  // AXI requests and write data hold until accepted
  `DGN_ASSERT_HANDSHAKE(AwHandshake_A, m_axi_awvalid_o, m_axi_awready_i, {
                        m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o,
                        m_axi_awburst_o, m_axi_awlock_o, m_axi_awcache_o, m_axi_awprot_o,
                        m_axi_awqos_o})
  `DGN_ASSERT_HANDSHAKE(WHandshake_A, m_axi_wvalid_o, m_axi_wready_i, {
                        m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o})
  `DGN_ASSERT_HANDSHAKE(ArHandshake_A, m_axi_arvalid_o, m_axi_arready_i, {
                        m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o,
                        m_axi_arburst_o, m_axi_arlock_o, m_axi_arcache_o, m_axi_arprot_o,
                        m_axi_arqos_o})

endmodule
