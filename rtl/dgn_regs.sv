// APB4 register file with interrupts, doorbells and the AXI error log.

`include "dgn_assert.svh"

module dgn_regs
  import dgn_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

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

    // Job engine
    output dgn_cfg_t                    cfg_o,
    output logic                        resume_o,
    output logic                        stat_clr_o,
    output logic                        abort_valid_o,
    output logic            [CID_W-1:0] abort_cid_o,
    input  dgn_eng_status_t             eng_status_i,
    input  dgn_eng_events_t             eng_events_i,

    // Code table
    output logic                         ct_req_valid_o,
    output dgn_ct_req_t                  ct_req_o,
    input  logic                         ct_rsp_valid_i,
    input  dgn_ct_rsp_t                  ct_rsp_i,
    input  dgn_slot_status_t [SLOTS-1:0] slot_status_i,
    input  logic                         slot_event_i,

    // Statistics and AXI
    input dgn_stats_t   stats_i,
    input dgn_axi_err_t axi_err_i,
    input logic         axi_idle_i,

    output logic irq_o
);

  localparam int unsigned WINDOW_SLOT_LSB = $clog2(CT_SLOT_STRIDE);
  localparam int unsigned ERR_COUNT_W = 32;
  localparam logic [3:0] FULL_STRB = 4'hF;

  // PP_CTRL and its statistics
  localparam logic [15:0] REG_PP_CTRL = 16'h007C;
  localparam logic [15:0] REG_STAT_PP_RUNS = 16'h0118;
  localparam logic [15:0] REG_STAT_PP_RESCUES = 16'h011C;
  localparam int unsigned PP_CTRL_WMAX_LSB = 0;
  localparam int unsigned PP_CTRL_CAP_LSB = 8;

  typedef enum logic {
    APB_IDLE,
    APB_TABLE
  } apb_state_e;

  // STATE
  apb_state_e apb_state_d;
  apb_state_e apb_state_q;
  logic pready_d;
  logic pready_q;
  logic pslverr_d;
  logic pslverr_q;
  logic [31:0] prdata_d;
  logic [31:0] prdata_q;
  logic ct_req_valid_d;
  logic ct_req_valid_q;
  dgn_ct_req_t ct_req_d;
  dgn_ct_req_t ct_req_q;

  logic ctrl_en_d;
  logic ctrl_en_q;
  logic en_rise_d;
  logic en_rise_q;
  logic resume_d;
  logic resume_q;
  logic stat_clr_d;
  logic stat_clr_q;
  logic [AXI_ADDR_W-1:SQ_BASE_LO_LSB] sq_base_d;
  logic [AXI_ADDR_W-1:SQ_BASE_LO_LSB] sq_base_q;
  logic [RING_IDX_W-1:0] sq_size_d;
  logic [RING_IDX_W-1:0] sq_size_q;
  logic [RING_IDX_W-1:0] sq_tail_d;
  logic [RING_IDX_W-1:0] sq_tail_q;
  logic [AXI_ADDR_W-1:CQ_BASE_LO_LSB] cq_base_d;
  logic [AXI_ADDR_W-1:CQ_BASE_LO_LSB] cq_base_q;
  logic [RING_IDX_W-1:0] cq_size_d;
  logic [RING_IDX_W-1:0] cq_size_q;
  logic [RING_IDX_W-1:0] cq_head_d;
  logic [RING_IDX_W-1:0] cq_head_q;
  logic [ITER_W-1:0] bf_cap_d;
  logic [ITER_W-1:0] bf_cap_q;
  logic [ITER_W-1:0] ms_cap_d;
  logic [ITER_W-1:0] ms_cap_q;
  logic [3:0] ms_offset_d;
  logic [3:0] ms_offset_q;
  logic [BF_SCHEDS-1:0][BF_SCHED_W-1:0] sched_d;
  logic [BF_SCHEDS-1:0][BF_SCHED_W-1:0] sched_q;
  logic [PP_WEIGHT_W-1:0] pp_wmax_d;
  logic [PP_WEIGHT_W-1:0] pp_wmax_q;
  logic [ITER_W-1:0] pp_cap_d;
  logic [ITER_W-1:0] pp_cap_q;

  logic [IRQ_CAUSES-1:0] irq_status_d;
  logic [IRQ_CAUSES-1:0] irq_status_q;
  logic [IRQ_CAUSES-1:0] irq_enable_d;
  logic [IRQ_CAUSES-1:0] irq_enable_q;
  logic irq_q;

  logic abort_valid_d;
  logic abort_valid_q;
  logic [CID_W-1:0] abort_cid_d;
  logic [CID_W-1:0] abort_cid_q;
  logic abort_busy_d;
  logic abort_busy_q;

  logic err_valid_d;
  logic err_valid_q;
  logic [AXI_ADDR_W-1:0] err_addr_d;
  logic [AXI_ADDR_W-1:0] err_addr_q;
  logic [1:0] err_resp_d;
  logic [1:0] err_resp_q;
  logic err_write_d;
  logic err_write_q;
  logic [1:0] err_client_d;
  logic [1:0] err_client_q;
  logic [CID_W-1:0] err_cid_d;
  logic [CID_W-1:0] err_cid_q;
  logic [ERR_COUNT_W-1:0] err_count_d;
  logic [ERR_COUNT_W-1:0] err_count_q;

  // APB SETUP
  logic setup;
  logic idle_all;
  logic strb_ok;
  logic abort_blocked;
  logic [PP_WEIGHT_W-1:0] pp_wmax_write;
  logic [ITER_W-1:0] pp_cap_write;
  logic pp_ctrl_busy;
  logic pp_wmax_bad;
  logic pp_cap_bad;

  assign setup = psel_i && !penable_i && (apb_state_q == APB_IDLE);
  assign idle_all = eng_status_i.idle && axi_idle_i;
  assign strb_ok = (pstrb_i == FULL_STRB);

  // The engine may take a cycle or more to show PENDING, so an accepted abort blocks the
  // next one until the engine reports a decision or PENDING.
  assign abort_blocked = eng_status_i.abort_pending || (abort_busy_q && !eng_events_i.abort_done);

  // PP_CTRL is written only while the engine is disabled and idle, so every job sees one value
  assign pp_wmax_write = pwdata_i[PP_CTRL_WMAX_LSB+:PP_WEIGHT_W];
  assign pp_cap_write = pwdata_i[PP_CTRL_CAP_LSB+:ITER_W];
  assign pp_ctrl_busy = ctrl_en_q || !idle_all;
  assign pp_wmax_bad = pp_wmax_write > PP_WEIGHT_W'(PP_LIST);
  assign pp_cap_bad = pp_cap_write == '0;

  // ADDRESS DECODE
  logic aligned;
  logic [1:0] array_index;
  logic window_sel;
  logic sched_sel;
  logic slot_ctrl_sel;
  logic slot_status_sel;
  logic slot_cfg_sel;
  logic [COL_W-1:0] window_col;

  assign aligned = (paddr_i[1:0] == 2'b00);
  assign array_index = paddr_i[3:2];
  assign window_col = paddr_i[11:4];
  assign window_sel = (paddr_i[APB_ADDR_W-1:WINDOW_SLOT_LSB+2]
      == REG_CT_WINDOW[APB_ADDR_W-1:WINDOW_SLOT_LSB+2]);
  assign sched_sel = (paddr_i[APB_ADDR_W-1:4] == REG_BF_SCHED0[APB_ADDR_W-1:4]);
  assign slot_ctrl_sel = (paddr_i[APB_ADDR_W-1:4] == REG_SLOT_CTRL0[APB_ADDR_W-1:4]);
  assign slot_status_sel = (paddr_i[APB_ADDR_W-1:4] == REG_SLOT_STATUS0[APB_ADDR_W-1:4]);
  assign slot_cfg_sel = (paddr_i[APB_ADDR_W-1:4] == REG_SLOT_CFG0[APB_ADDR_W-1:4]);

  logic mapped;
  logic read_only;
  logic field_err;
  logic table_sel;
  dgn_ct_kind_e table_kind;
  logic [31:0] read_data;

  always_comb begin
    mapped     = aligned;
    read_only  = 1'b0;
    field_err  = 1'b0;
    table_sel  = 1'b0;
    table_kind = CT_WINDOW;
    read_data  = '0;

    if (window_sel) begin
      mapped    = aligned && (window_col < COL_W'(KB));
      table_sel = 1'b1;
    end else if (slot_ctrl_sel) begin
      table_sel  = 1'b1;
      table_kind = CT_CTRL;
    end else if (slot_cfg_sel) begin
      table_sel  = 1'b1;
      table_kind = CT_CFG;
    end else if (slot_status_sel) begin
      read_only = 1'b1;
      read_data[SLOT_ENABLED_BIT] = slot_status_i[array_index].enabled;
      read_data[SLOT_CHECKING_BIT] = slot_status_i[array_index].checking;
      read_data[SLOT_REJECTED_BIT] = slot_status_i[array_index].rejected;
      read_data[SLOT_ERR_LSB+:3] = slot_status_i[array_index].err;
      read_data[SLOT_USE_LSB+:SLOT_USE_W] = slot_status_i[array_index].use_count;
    end else if (sched_sel) begin
      read_data[BF_SCHED_W-1:0] = sched_q[array_index];
    end else begin
      case (paddr_i)
        REG_VERSION: begin
          read_only = 1'b1;
          read_data = VERSION_VALUE;
        end
        REG_CTRL: begin
          read_data[CTRL_EN_BIT] = ctrl_en_q;
          field_err = pwdata_i[CTRL_EN_BIT] && !ctrl_en_q && !idle_all;
        end
        REG_STATUS: begin
          read_only = 1'b1;
          read_data[STATUS_IDLE_BIT] = idle_all;
          read_data[STATUS_HALTED_BIT] = eng_status_i.halted;
          read_data[STATUS_ENABLED_BIT] = ctrl_en_q;
          read_data[STATUS_BUSY_TAGS_LSB+:TAG_COUNT_W] = eng_status_i.busy_tags;
        end
        REG_IRQ_STATUS: begin
          read_only = 1'b1;
          read_data[IRQ_CAUSES-1:0] = irq_status_q;
        end
        REG_IRQ_ENABLE: begin
          read_data[IRQ_CAUSES-1:0] = irq_enable_q;
        end
        REG_IRQ_CLEAR: begin
        end
        REG_SQ_BASE_LO: begin
          read_data[31:SQ_BASE_LO_LSB] = sq_base_q[31:SQ_BASE_LO_LSB];
          field_err = ctrl_en_q;
        end
        REG_SQ_BASE_HI: begin
          read_data[AXI_ADDR_W-33:0] = sq_base_q[AXI_ADDR_W-1:32];
          field_err = ctrl_en_q;
        end
        REG_SQ_SIZE: begin
          read_data[RING_IDX_W-1:0] = sq_size_q;
          field_err = ctrl_en_q;
        end
        REG_SQ_TAIL: begin
          read_data[RING_IDX_W-1:0] = sq_tail_q;
          field_err = (pwdata_i[RING_IDX_W-1:0] > sq_size_q);
        end
        REG_SQ_HEAD: begin
          read_only = 1'b1;
          read_data[RING_IDX_W-1:0] = eng_status_i.sq_head;
        end
        REG_CQ_BASE_LO: begin
          read_data[31:CQ_BASE_LO_LSB] = cq_base_q[31:CQ_BASE_LO_LSB];
          field_err = ctrl_en_q;
        end
        REG_CQ_BASE_HI: begin
          read_data[AXI_ADDR_W-33:0] = cq_base_q[AXI_ADDR_W-1:32];
          field_err = ctrl_en_q;
        end
        REG_CQ_SIZE: begin
          read_data[RING_IDX_W-1:0] = cq_size_q;
          field_err = ctrl_en_q;
        end
        REG_CQ_HEAD: begin
          read_data[RING_IDX_W-1:0] = cq_head_q;
          field_err = (pwdata_i[RING_IDX_W-1:0] > cq_size_q);
        end
        REG_CQ_TAIL: begin
          read_only = 1'b1;
          read_data[RING_IDX_W-1:0] = eng_status_i.cq_tail;
          read_data[CQ_TAIL_PHASE_BIT] = eng_status_i.cq_phase;
        end
        REG_ABORT_CID: begin
          field_err = abort_blocked;
        end
        REG_ABORT_STATUS: begin
          read_only = 1'b1;
          read_data[ABORT_PENDING_BIT] = eng_status_i.abort_pending;
          read_data[ABORT_FOUND_BIT] = eng_status_i.abort_found;
          read_data[ABORT_NOT_FOUND_BIT] = eng_status_i.abort_not_found;
          read_data[ABORT_LATE_BIT] = eng_status_i.abort_late;
          read_data[ABORT_CID_LSB+:CID_W] = eng_status_i.abort_cid;
        end
        REG_BF_ITER_CAP: begin
          read_data[ITER_W-1:0] = bf_cap_q;
          field_err = (pwdata_i[ITER_W-1:0] == '0);
        end
        REG_MS_ITER_CAP: begin
          read_data[ITER_W-1:0] = ms_cap_q;
          field_err = (pwdata_i[ITER_W-1:0] == '0);
        end
        REG_MS_OFFSET: begin
          read_data[3:0] = ms_offset_q;
        end
        REG_PP_CTRL: begin
          read_data[PP_CTRL_WMAX_LSB+:PP_WEIGHT_W] = pp_wmax_q;
          read_data[PP_CTRL_CAP_LSB+:ITER_W] = pp_cap_q;
          field_err = pp_ctrl_busy || pp_wmax_bad || pp_cap_bad;
        end
        REG_STAT_DECODES: begin
          read_only = 1'b1;
          read_data = stats_i.decodes;
        end
        REG_STAT_CORRECTED: begin
          read_only = 1'b1;
          read_data = stats_i.corrected;
        end
        REG_STAT_UNCORR: begin
          read_only = 1'b1;
          read_data = stats_i.uncorr;
        end
        REG_STAT_CRC_FAIL: begin
          read_only = 1'b1;
          read_data = stats_i.crc_fail;
        end
        REG_STAT_BITS: begin
          read_only = 1'b1;
          read_data = stats_i.bits;
        end
        REG_STAT_ITERS: begin
          read_only = 1'b1;
          read_data = stats_i.iters;
        end
        REG_STAT_PP_RUNS: begin
          read_only = 1'b1;
          read_data = stats_i.pp_runs;
        end
        REG_STAT_PP_RESCUES: begin
          read_only = 1'b1;
          read_data = stats_i.pp_rescues;
        end
        REG_ERR_ADDR_LO: begin
          read_only = 1'b1;
          read_data = err_addr_q[31:0];
        end
        REG_ERR_ADDR_HI: begin
          read_only = 1'b1;
          read_data[AXI_ADDR_W-33:0] = err_addr_q[AXI_ADDR_W-1:32];
        end
        REG_ERR_INFO: begin
          read_only = 1'b1;
          read_data[ERR_INFO_RESP_LSB+:2] = err_resp_q;
          read_data[ERR_INFO_WRITE_BIT] = err_write_q;
          read_data[ERR_INFO_CLIENT_LSB+:2] = err_client_q;
          read_data[ERR_INFO_VALID_BIT] = err_valid_q;
          read_data[ERR_INFO_CID_LSB+:CID_W] = err_cid_q;
        end
        REG_ERR_COUNT: begin
          read_only = 1'b1;
          read_data = err_count_q;
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  // WRITE ACCEPT
  logic reg_write;
  logic write_ok;
  logic table_start;

  assign reg_write = setup && pwrite_i && !table_sel;
  assign write_ok = reg_write && mapped && !read_only && strb_ok && !field_err;
  assign table_start = setup && table_sel && mapped && (!pwrite_i || strb_ok);

  // APB RESPONSE
  always_comb begin
    apb_state_d    = apb_state_q;
    pready_d       = 1'b0;
    pslverr_d      = 1'b0;
    prdata_d       = '0;
    ct_req_valid_d = 1'b0;
    ct_req_d       = ct_req_q;

    if (table_start) begin
      ct_req_valid_d = 1'b1;
      ct_req_d.write = pwrite_i;
      ct_req_d.kind  = table_kind;
      ct_req_d.slot  = (table_kind == CT_WINDOW) ? paddr_i[WINDOW_SLOT_LSB+:SLOT_W] : array_index;
      ct_req_d.col   = window_col;
      ct_req_d.group = paddr_i[3:2];
      ct_req_d.wdata = pwdata_i;
      apb_state_d    = APB_TABLE;
    end else if (setup) begin
      pready_d  = 1'b1;
      pslverr_d = pwrite_i ? !write_ok : !mapped;
      prdata_d  = (!pwrite_i && mapped) ? read_data : '0;
    end else if ((apb_state_q == APB_TABLE) && ct_rsp_valid_i) begin
      pready_d    = 1'b1;
      pslverr_d   = ct_rsp_i.err;
      prdata_d    = ct_req_q.write ? '0 : ct_rsp_i.rdata;
      apb_state_d = APB_IDLE;
    end
  end

  // CONTROL AND RING REGISTERS
  always_comb begin
    ctrl_en_d     = ctrl_en_q;
    en_rise_d     = 1'b0;
    resume_d      = 1'b0;
    stat_clr_d    = 1'b0;
    sq_base_d     = sq_base_q;
    sq_size_d     = sq_size_q;
    sq_tail_d     = sq_tail_q;
    cq_base_d     = cq_base_q;
    cq_size_d     = cq_size_q;
    cq_head_d     = cq_head_q;
    bf_cap_d      = bf_cap_q;
    ms_cap_d      = ms_cap_q;
    ms_offset_d   = ms_offset_q;
    pp_wmax_d     = pp_wmax_q;
    pp_cap_d      = pp_cap_q;
    sched_d       = sched_q;
    irq_enable_d  = irq_enable_q;
    abort_valid_d = 1'b0;
    abort_cid_d   = abort_cid_q;

    if (write_ok) begin
      if (sched_sel) begin
        sched_d[array_index] = pwdata_i[BF_SCHED_W-1:0];
      end
      case (paddr_i)
        REG_CTRL: begin
          ctrl_en_d  = pwdata_i[CTRL_EN_BIT];
          en_rise_d  = pwdata_i[CTRL_EN_BIT] && !ctrl_en_q;
          resume_d   = pwdata_i[CTRL_RESUME_BIT];
          stat_clr_d = pwdata_i[CTRL_STAT_CLR_BIT];
          if (pwdata_i[CTRL_EN_BIT] && !ctrl_en_q) begin
            sq_tail_d = '0;
            cq_head_d = '0;
          end
        end
        REG_IRQ_ENABLE: irq_enable_d = pwdata_i[IRQ_CAUSES-1:0];
        REG_SQ_BASE_LO: sq_base_d[31:SQ_BASE_LO_LSB] = pwdata_i[31:SQ_BASE_LO_LSB];
        REG_SQ_BASE_HI: sq_base_d[AXI_ADDR_W-1:32] = pwdata_i[AXI_ADDR_W-33:0];
        REG_SQ_SIZE: sq_size_d = pwdata_i[RING_IDX_W-1:0];
        REG_SQ_TAIL: sq_tail_d = pwdata_i[RING_IDX_W-1:0];
        REG_CQ_BASE_LO: cq_base_d[31:CQ_BASE_LO_LSB] = pwdata_i[31:CQ_BASE_LO_LSB];
        REG_CQ_BASE_HI: cq_base_d[AXI_ADDR_W-1:32] = pwdata_i[AXI_ADDR_W-33:0];
        REG_CQ_SIZE: cq_size_d = pwdata_i[RING_IDX_W-1:0];
        REG_CQ_HEAD: cq_head_d = pwdata_i[RING_IDX_W-1:0];
        REG_ABORT_CID: begin
          abort_valid_d = 1'b1;
          abort_cid_d   = pwdata_i[CID_W-1:0];
        end
        REG_BF_ITER_CAP: bf_cap_d = pwdata_i[ITER_W-1:0];
        REG_MS_ITER_CAP: ms_cap_d = pwdata_i[ITER_W-1:0];
        REG_MS_OFFSET: ms_offset_d = pwdata_i[3:0];
        REG_PP_CTRL: begin
          pp_wmax_d = pp_wmax_write;
          pp_cap_d  = pp_cap_write;
        end
        default: begin
        end
      endcase
    end
  end

  assign abort_busy_d = abort_valid_d
      || (abort_busy_q && !eng_events_i.abort_done && !eng_status_i.abort_pending);

  // INTERRUPTS
  logic [IRQ_CAUSES-1:0] irq_set;
  logic [IRQ_CAUSES-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CPL_BIT] = eng_events_i.cpl;
    irq_set[IRQ_HALT_BIT] = eng_events_i.halt;
    irq_set[IRQ_DATA_ERR_BIT] = eng_events_i.data_err;
    irq_set[IRQ_ABORT_BIT] = eng_events_i.abort_done;
    irq_set[IRQ_SLOT_BIT] = slot_event_i;
  end

  assign irq_clear = (write_ok && (paddr_i == REG_IRQ_CLEAR)) ? pwdata_i[IRQ_CAUSES-1:0] : '0;

  // An event in the cycle of its clear stays set, to avoid losing it.
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  // ERROR LOG
  logic err_cpl;

  // Only a failed completion write logs the engine's halt CID. Ring reads carry no CID, and
  // an estimate's list read goes through the ring client without halting the engine.
  assign err_cpl = axi_err_i.write && axi_err_i.client == 2'(WR_CPL);

  always_comb begin
    err_valid_d  = err_valid_q;
    err_addr_d   = err_addr_q;
    err_resp_d   = err_resp_q;
    err_write_d  = err_write_q;
    err_client_d = err_client_q;
    err_cid_d    = err_cid_q;
    err_count_d  = err_count_q;

    if (stat_clr_q) begin
      err_valid_d  = 1'b0;
      err_addr_d   = '0;
      err_resp_d   = '0;
      err_write_d  = 1'b0;
      err_client_d = '0;
      err_cid_d    = '0;
      err_count_d  = '0;
    end

    if (axi_err_i.valid) begin
      err_valid_d  = 1'b1;
      err_addr_d   = axi_err_i.addr;
      err_resp_d   = axi_err_i.resp;
      err_write_d  = axi_err_i.write;
      err_client_d = axi_err_i.client;
      err_cid_d    = err_cpl ? eng_status_i.halt_cid : '0;
      if (err_count_d != '1) begin
        err_count_d = err_count_d + 1'b1;
      end
    end else if (err_valid_d && eng_status_i.halted) begin
      // The engine sets its halt CID after the error response, so follow it while halted.
      if (err_write_d && err_client_d == 2'(WR_CPL)) begin
        err_cid_d = eng_status_i.halt_cid;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q    <= APB_IDLE;
      pready_q       <= 1'b0;
      pslverr_q      <= 1'b0;
      prdata_q       <= '0;
      ct_req_valid_q <= 1'b0;
      ct_req_q       <= '0;
      ctrl_en_q      <= 1'b0;
      en_rise_q      <= 1'b0;
      resume_q       <= 1'b0;
      stat_clr_q     <= 1'b0;
      sq_base_q      <= '0;
      sq_size_q      <= '0;
      sq_tail_q      <= '0;
      cq_base_q      <= '0;
      cq_size_q      <= '0;
      cq_head_q      <= '0;
      bf_cap_q       <= BF_ITER_CAP_RESET;
      ms_cap_q       <= MS_ITER_CAP_RESET;
      ms_offset_q    <= MS_OFFSET_RESET;
      pp_wmax_q      <= PP_WMAX_RESET;
      pp_cap_q       <= PP_CAP_RESET;
      sched_q        <= {BF_SCHED3_RESET, BF_SCHED2_RESET, BF_SCHED1_RESET, BF_SCHED0_RESET};
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
      irq_q          <= 1'b0;
      abort_valid_q  <= 1'b0;
      abort_cid_q    <= '0;
      abort_busy_q   <= 1'b0;
      err_valid_q    <= 1'b0;
      err_addr_q     <= '0;
      err_resp_q     <= '0;
      err_write_q    <= 1'b0;
      err_client_q   <= '0;
      err_cid_q      <= '0;
      err_count_q    <= '0;
    end else begin
      apb_state_q    <= apb_state_d;
      pready_q       <= pready_d;
      pslverr_q      <= pslverr_d;
      prdata_q       <= prdata_d;
      ct_req_valid_q <= ct_req_valid_d;
      ct_req_q       <= ct_req_d;
      ctrl_en_q      <= ctrl_en_d;
      en_rise_q      <= en_rise_d;
      resume_q       <= resume_d;
      stat_clr_q     <= stat_clr_d;
      sq_base_q      <= sq_base_d;
      sq_size_q      <= sq_size_d;
      sq_tail_q      <= sq_tail_d;
      cq_base_q      <= cq_base_d;
      cq_size_q      <= cq_size_d;
      cq_head_q      <= cq_head_d;
      bf_cap_q       <= bf_cap_d;
      ms_cap_q       <= ms_cap_d;
      ms_offset_q    <= ms_offset_d;
      pp_wmax_q      <= pp_wmax_d;
      pp_cap_q       <= pp_cap_d;
      sched_q        <= sched_d;
      irq_status_q   <= irq_status_d;
      irq_enable_q   <= irq_enable_d;
      irq_q          <= |(irq_status_q & irq_enable_q);
      abort_valid_q  <= abort_valid_d;
      abort_cid_q    <= abort_cid_d;
      abort_busy_q   <= abort_busy_d;
      err_valid_q    <= err_valid_d;
      err_addr_q     <= err_addr_d;
      err_resp_q     <= err_resp_d;
      err_write_q    <= err_write_d;
      err_client_q   <= err_client_d;
      err_cid_q      <= err_cid_d;
      err_count_q    <= err_count_d;
    end
  end

  // OUTPUTS
  assign prdata_o       = prdata_q;
  assign pready_o       = pready_q;
  assign pslverr_o      = pslverr_q;
  assign ct_req_valid_o = ct_req_valid_q;
  assign ct_req_o       = ct_req_q;
  assign resume_o       = resume_q;
  assign stat_clr_o     = stat_clr_q;
  assign abort_valid_o  = abort_valid_q;
  assign abort_cid_o    = abort_cid_q;
  assign irq_o          = irq_q;

  always_comb begin
    cfg_o           = '0;
    cfg_o.en        = ctrl_en_q;
    cfg_o.en_rise   = en_rise_q;
    cfg_o.sq_base   = {sq_base_q, SQ_BASE_LO_LSB'(0)};
    cfg_o.sq_size   = sq_size_q;
    cfg_o.sq_tail   = sq_tail_q;
    cfg_o.cq_base   = {cq_base_q, CQ_BASE_LO_LSB'(0)};
    cfg_o.cq_size   = cq_size_q;
    cfg_o.cq_head   = cq_head_q;
    cfg_o.bf_cap    = bf_cap_q;
    cfg_o.ms_cap    = ms_cap_q;
    cfg_o.ms_offset = ms_offset_q;
    cfg_o.sched     = sched_q;
    cfg_o.pp_wmax   = pp_wmax_q;
    cfg_o.pp_cap    = pp_cap_q;
  end

  // PPROT carries no meaning for this block.
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A window access waits for the code-table port, after four cycles of request and response.
  localparam int unsigned APB_WAIT_MAX = 2 * CT_PORT_HOLD + 5;
  int unsigned apb_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_wait_q <= 0;
    end else begin
      apb_wait_q <= (psel_i && penable_i && !pready_o) ? apb_wait_q + 1 : 0;
    end
  end
`endif

  `DGN_ASSERT_KNOWN(PselKnown_A, psel_i)
  `DGN_ASSERT(ApbControlKnown_A, psel_i |-> !$isunknown({penable_i, pwrite_i, paddr_i}))
  `DGN_ASSERT_KNOWN(PreadyKnown_A, pready_o)
  `DGN_ASSERT_KNOWN(PslverrKnown_A, pslverr_o)
  `DGN_ASSERT_KNOWN(IrqKnown_A, irq_o)
  `DGN_ASSERT_KNOWN(CtReqValidKnown_A, ct_req_valid_o)
  `DGN_ASSERT_KNOWN(PulsesKnown_A, {abort_valid_o, resume_o, stat_clr_o, cfg_o.en_rise})

  // APB protocol
  `DGN_ASSERT(ApbEnableAfterSetup_A, (psel_i && penable_i) |-> $past
                                     (psel_i && (!penable_i || !pready_o)))
  `DGN_ASSERT(ApbEnableNeedsSelect_A, penable_i |-> psel_i)
  `DGN_ASSERT_HANDSHAKE(ApbHold_A, psel_i, penable_i && pready_o, {paddr_i, pwrite_i, pwdata_i,
                                                                   pstrb_i})
  `DGN_ASSERT(ApbReadyInAccess_A, pready_o |-> (psel_i && penable_i))
  `DGN_ASSERT(ApbWaitBound_A, apb_wait_q <= APB_WAIT_MAX)

  // One code-table request at a time
  `DGN_ASSERT(TableRequestWaits_A, ct_req_valid_o |-> (apb_state_q == APB_TABLE))
  `DGN_ASSERT(TableRequestPulse_A, ct_req_valid_o |=> !ct_req_valid_o)
  `DGN_ASSERT(TableResponseExpected_A,
              ct_rsp_valid_i |-> ((apb_state_q == APB_TABLE) && !ct_req_valid_o))

  `DGN_ASSERT(EnRiseWithEn_A, cfg_o.en_rise |-> cfg_o.en)
  `DGN_ASSERT(TailInRing_A, $rose(cfg_o.en) |-> (cfg_o.sq_tail == '0 && cfg_o.cq_head == '0))
  `DGN_ASSERT(BfCapNonZero_A, bf_cap_q != '0)
  `DGN_ASSERT(MsCapNonZero_A, ms_cap_q != '0)

  `DGN_ASSERT(PpCtrlWhileIdle_A,
              (pp_wmax_d != pp_wmax_q || pp_cap_d != pp_cap_q) |-> !ctrl_en_q && idle_all)
  `DGN_ASSERT(PpWmaxInRange_A, pp_wmax_q <= PP_WEIGHT_W'(PP_LIST))
  `DGN_ASSERT(PpCapNonZero_A, pp_cap_q != '0)

  `DGN_COVER(PpCtrlWritten_C, write_ok && paddr_i == REG_PP_CTRL)
  `DGN_COVER(PpCtrlRefusedEnabled_C, reg_write && paddr_i == REG_PP_CTRL && ctrl_en_q)
  `DGN_COVER(PpCtrlRefusedBusy_C, reg_write && paddr_i == REG_PP_CTRL && !ctrl_en_q && !idle_all)
  `DGN_COVER(PpCtrlRefusedWmax_C,
             reg_write && paddr_i == REG_PP_CTRL && !pp_ctrl_busy && pp_wmax_bad && !pp_cap_bad)
  `DGN_COVER(PpCtrlRefusedCap_C,
             reg_write && paddr_i == REG_PP_CTRL && !pp_ctrl_busy && !pp_wmax_bad && pp_cap_bad)

  `DGN_COVER(TableWait_C, (apb_state_q == APB_TABLE) && !ct_rsp_valid_i)
  `DGN_COVER(WriteRefused_C, pready_o && pslverr_o && pwrite_i)
  `DGN_COVER(IrqRaised_C, $rose(irq_o))
  `DGN_COVER(AbortRefused_C, setup && pwrite_i && (paddr_i == REG_ABORT_CID) && abort_blocked)
  `DGN_COVER(ErrorDuringHalt_C, axi_err_i.valid && eng_status_i.halted)

endmodule
