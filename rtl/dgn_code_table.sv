// Code table with four slots, per-slot write protection, enable check and column views.
module dgn_code_table
  import dgn_pkg::*;
  import dgn_code_rom_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Register access
    input  logic        ct_req_valid_i,
    input  dgn_ct_req_t ct_req_i,
    output logic        ct_rsp_valid_o,
    output dgn_ct_rsp_t ct_rsp_o,

    // Slot state
    output dgn_slot_cfg_t    [ SLOTS-1:0] slot_cfg_o,
    output dgn_slot_status_t [ SLOTS-1:0] slot_status_o,
    output logic                          slot_event_o,
    input  logic                          use_inc_valid_i,
    input  logic             [SLOT_W-1:0] use_inc_slot_i,
    input  logic                          use_dec_valid_i,
    input  logic             [SLOT_W-1:0] use_dec_slot_i,

    // Flipping core word port
    input  logic           [   SLOT_W-1:0] bf_slot_i,
    input  logic           [BF_WORD_W-1:0] bf_word_i,
    output dgn_col_circs_t [ BF_LANES-1:0] bf_circs_o,

    // Loader column port
    input  logic           [SLOT_W-1:0] ld_slot_i,
    input  logic           [ COL_W-1:0] ld_col_i,
    output dgn_col_circs_t              ld_circs_o,

    // Encoder column port
    input  logic           [SLOT_W-1:0] enc_slot_i,
    input  logic           [ COL_W-1:0] enc_col_i,
    output dgn_col_circs_t              enc_circs_o,

    // Min-sum view build port
    input  logic                        ms_req_valid_i,
    input  logic           [SLOT_W-1:0] ms_slot_i,
    input  logic           [ COL_W-1:0] ms_col_i,
    output logic                        ms_req_ready_o,
    output dgn_col_circs_t              ms_circs_o
);

  `include "dgn_assert.svh"

  localparam int unsigned ENTRY_W = ROW_IDX_W + SHIFT_W;
  localparam int unsigned WORD_COLS = BF_LANES * (2 ** BF_WORD_W);  // every word a port can name
  localparam int unsigned COUNT_W = 6;  // row weight counter, saturates
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int unsigned WEIGHT_W = 7;
  // Every parity row holds two dual-diagonal circulants, and row m one more from p0.
  localparam logic [WEIGHT_W-1:0] PARITY_ROW_WEIGHT = 7'd2;

  typedef logic [ENTRY_W-1:0] entry_t;  // {row index within group, shift}
  typedef entry_t [GROUPS-1:0] col_entries_t;
  typedef col_entries_t [KB-1:0] slot_table_t;

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_WALK,
    CHECK_DRAIN,
    CHECK_DONE
  } check_state_e;

  // RESET IMAGE
  function automatic slot_table_t [SLOTS-1:0] table_reset();
    slot_table_t [SLOTS-1:0] image;
    for (int s = 0; s < SLOTS; s++) begin
      image[s] = (s < DEFAULT_SLOTS) ? DEFAULT_TABLE[s] : '0;
    end
    return image;
  endfunction

  function automatic dgn_slot_cfg_t [SLOTS-1:0] cfg_reset();
    dgn_slot_cfg_t [SLOTS-1:0] image;
    for (int s = 0; s < SLOTS; s++) begin
      image[s] = (s < DEFAULT_SLOTS) ? DEFAULT_CFG[s] : '0;
    end
    return image;
  endfunction

  localparam slot_table_t [SLOTS-1:0] TABLE_RESET = table_reset();
  localparam dgn_slot_cfg_t [SLOTS-1:0] CFG_RESET = cfg_reset();

  // COLUMN VIEW
  // Info columns come from the table, parity columns from MB, m and x.
  function automatic dgn_col_circs_t column_view(
      input logic [COL_W-1:0] col, input col_entries_t entries, input dgn_slot_cfg_t cfg);
    dgn_col_circs_t circs;
    logic [COL_W-1:0] parity;
    logic [ROW_W-1:0] row;
    circs  = '0;
    parity = col - COL_W'(KB);
    if (col < COL_W'(KB)) begin
      for (int g = 0; g < GROUPS; g++) begin
        circs[g].valid = 1'b1;
        circs[g].row   = {entries[g][ENTRY_W-1:SHIFT_W], 2'(g)};
        circs[g].shift = entries[g][SHIFT_W-1:0];
      end
    end else if (parity < COL_W'(cfg.mb)) begin
      if (parity == '0) begin
        circs[0] = '{valid: 1'b1, row: '0, shift: cfg.x};
        row = cfg.mb - 1'b1;
        circs[row[1:0]] = '{valid: 1'b1, row: row, shift: cfg.x};
        circs[cfg.m[1:0]] = '{valid: 1'b1, row: cfg.m, shift: '0};
      end else begin
        row = parity[ROW_W-1:0];
        circs[row[1:0]] = '{valid: 1'b1, row: row, shift: '0};
        row = row - 1'b1;
        circs[row[1:0]] = '{valid: 1'b1, row: row, shift: '0};
      end
    end
    return circs;
  endfunction

  // STATE
  slot_table_t [SLOTS-1:0] table_q;
  dgn_slot_cfg_t [SLOTS-1:0] cfg_q;
  logic [SLOTS-1:0] enabled_d;
  logic [SLOTS-1:0] enabled_q;
  logic [SLOTS-1:0] checking_d;
  logic [SLOTS-1:0] checking_q;
  logic [SLOTS-1:0] rejected_d;
  logic [SLOTS-1:0] rejected_q;
  dgn_slot_err_e [SLOTS-1:0] err_d;
  dgn_slot_err_e [SLOTS-1:0] err_q;
  logic [SLOTS-1:0][SLOT_USE_W-1:0] use_d;
  logic [SLOTS-1:0][SLOT_USE_W-1:0] use_q;

  logic ct_rsp_valid_q;
  dgn_ct_rsp_t ct_rsp_d;
  dgn_ct_rsp_t ct_rsp_q;

  check_state_e check_state_d;
  check_state_e check_state_q;
  logic [SLOT_W-1:0] check_slot_d;
  logic [SLOT_W-1:0] check_slot_q;
  logic [COL_W-1:0] check_col_d;
  logic [COL_W-1:0] check_col_q;
  logic stage_valid_d;
  logic stage_valid_q;
  col_entries_t stage_entries_d;
  col_entries_t stage_entries_q;
  logic [MB_MAX-1:0][COUNT_W-1:0] row_count_d;
  logic [MB_MAX-1:0][COUNT_W-1:0] row_count_q;
  logic row_err_d;
  logic row_err_q;
  logic slot_event_d;
  logic slot_event_q;

  dgn_col_circs_t [BF_LANES-1:0] bf_circs_d;
  dgn_col_circs_t [BF_LANES-1:0] bf_circs_q;
  dgn_col_circs_t ld_circs_d;
  dgn_col_circs_t ld_circs_q;
  dgn_col_circs_t enc_circs_d;
  dgn_col_circs_t enc_circs_q;
  dgn_col_circs_t ms_circs_d;
  dgn_col_circs_t ms_circs_q;

  // REQUEST DECODE
  logic window_read;
  logic window_write;
  logic cfg_write;
  logic ctrl_write;
  logic slot_protected;
  logic [SLOTS-1:0] check_start;
  logic [SLOTS-1:0] slot_disable;

  assign slot_protected = enabled_q[ct_req_i.slot] || checking_q[ct_req_i.slot]
      || (use_q[ct_req_i.slot] != '0);

  assign window_read = ct_req_valid_i && !ct_req_i.write && (ct_req_i.kind == CT_WINDOW);
  assign window_write = ct_req_valid_i && ct_req_i.write && (ct_req_i.kind == CT_WINDOW)
      && !slot_protected;
  assign cfg_write = ct_req_valid_i && ct_req_i.write && (ct_req_i.kind == CT_CFG)
      && !slot_protected;
  assign ctrl_write = ct_req_valid_i && ct_req_i.write && (ct_req_i.kind == CT_CTRL);

  always_comb begin
    check_start  = '0;
    slot_disable = '0;
    if (ctrl_write) begin
      if (!ct_req_i.wdata[0]) begin
        slot_disable[ct_req_i.slot] = 1'b1;
      end else if (!enabled_q[ct_req_i.slot] && !checking_q[ct_req_i.slot]) begin
        check_start[ct_req_i.slot] = 1'b1;
      end
    end
  end

  // SHARED COLUMN PORT
  // Window reads take the port ahead of the enable check, which then holds for a cycle.
  logic [SLOT_W-1:0] port_slot;
  logic [COL_W-1:0] port_col;
  col_entries_t port_entries;

  assign port_slot = window_read ? ct_req_i.slot : check_slot_q;
  assign port_col = window_read ? ct_req_i.col : check_col_q;
  assign port_entries = (port_col < COL_W'(KB)) ? table_q[port_slot][port_col] : '0;

  // RESPONSE
  always_comb begin
    ct_rsp_d = '0;
    unique case (ct_req_i.kind)
      CT_WINDOW: begin
        if (ct_req_i.write) begin
          ct_rsp_d.err = slot_protected;
        end else begin
          ct_rsp_d.rdata = 32'(port_entries[ct_req_i.group]);
        end
      end
      CT_CFG: begin
        if (ct_req_i.write) begin
          ct_rsp_d.err = slot_protected;
        end else begin
          ct_rsp_d.rdata[SLOT_CFG_MB_LSB+:MB_W]   = cfg_q[ct_req_i.slot].mb;
          ct_rsp_d.rdata[SLOT_CFG_M_LSB+:ROW_W]   = cfg_q[ct_req_i.slot].m;
          ct_rsp_d.rdata[SLOT_CFG_X_LSB+:SHIFT_W] = cfg_q[ct_req_i.slot].x;
        end
      end
      CT_CTRL: begin
        if (ct_req_i.write) begin
          ct_rsp_d.err = ct_req_i.wdata[0]
              && (enabled_q[ct_req_i.slot] || checking_q[ct_req_i.slot]);
        end else begin
          ct_rsp_d.rdata[0] = enabled_q[ct_req_i.slot];
        end
      end
      default: begin
        ct_rsp_d.err = 1'b1;
      end
    endcase
  end

  // ENABLE CHECK WALK
  logic [MB_W-1:0] check_mb;
  logic [ROW_W-1:0] check_m;
  logic [ROW_IDX_W-1:0] check_rows_per_group;
  logic mb_ok;
  logic m_ok;
  logic weight_ok;
  dgn_slot_err_e check_err;
  logic check_cancel;
  logic check_done;
  logic [ROW_IDX_W-1:0] index;
  logic [WEIGHT_W-1:0] weight;

  assign check_mb = cfg_q[check_slot_q].mb;
  assign check_m = cfg_q[check_slot_q].m;
  assign check_rows_per_group = check_mb[4:2];
  assign check_cancel = !checking_q[check_slot_q] || slot_disable[check_slot_q];

  always_comb begin
    check_state_d   = check_state_q;
    check_slot_d    = check_slot_q;
    check_col_d     = check_col_q;
    stage_valid_d   = 1'b0;
    stage_entries_d = stage_entries_q;
    row_count_d     = row_count_q;
    row_err_d       = row_err_q;
    check_done      = 1'b0;
    index           = '0;

    // Count the column read last cycle
    if (stage_valid_q) begin
      for (int g = 0; g < GROUPS; g++) begin
        index = stage_entries_q[g][ENTRY_W-1:SHIFT_W];
        if (index >= check_rows_per_group) begin
          row_err_d = 1'b1;
        end
        for (int i = 0; i < ROWS_PER_GROUP_MAX; i++) begin
          if (index == ROW_IDX_W'(i) && row_count_d[GROUPS*i+g] != COUNT_MAX) begin
            row_count_d[GROUPS*i+g] = row_count_d[GROUPS*i+g] + 1'b1;
          end
        end
      end
    end

    unique case (check_state_q)
      CHECK_IDLE: begin
        for (int s = SLOTS - 1; s >= 0; s--) begin
          if (checking_q[s]) begin
            check_state_d = CHECK_WALK;
            check_slot_d  = SLOT_W'(s);
          end
        end
        check_col_d = '0;
        row_count_d = '0;
        row_err_d   = 1'b0;
      end
      CHECK_WALK: begin
        if (!window_read) begin
          stage_valid_d   = 1'b1;
          stage_entries_d = port_entries;
          check_col_d     = check_col_q + 1'b1;
          if (check_col_q == COL_W'(KB - 1)) begin
            check_col_d   = '0;
            check_state_d = CHECK_DRAIN;
          end
        end
      end
      CHECK_DRAIN: begin
        check_state_d = CHECK_DONE;
      end
      CHECK_DONE: begin
        check_done    = 1'b1;
        check_state_d = CHECK_IDLE;
      end
      default: begin
        check_state_d = CHECK_IDLE;
      end
    endcase

    if (check_state_q != CHECK_IDLE && check_cancel) begin
      check_state_d = CHECK_IDLE;
      check_col_d   = '0;
      stage_valid_d = 1'b0;
      check_done    = 1'b0;
    end
  end

  // Verdict, first failing rule wins
  always_comb begin
    mb_ok = (check_mb == 5'd12) || (check_mb == 5'd16) || (check_mb == 5'd20);
    m_ok = (check_m != '0) && (check_m <= check_mb - 5'd2)
        && ((check_m[1:0] == 2'd1) || (check_m[1:0] == 2'd2));
    weight_ok = 1'b1;
    weight = '0;
    for (int r = 0; r < MB_MAX; r++) begin
      weight = WEIGHT_W'(row_count_q[r]) + PARITY_ROW_WEIGHT + WEIGHT_W'(check_m == ROW_W'(r));
      if ((ROW_W'(r) < check_mb) && (weight > WEIGHT_W'(ROW_WEIGHT_MAX))) begin
        weight_ok = 1'b0;
      end
    end
    if (!mb_ok) begin
      check_err = SLOT_ERR_MB;
    end else if (!m_ok) begin
      check_err = SLOT_ERR_M;
    end else if (row_err_q) begin
      check_err = SLOT_ERR_ROW;
    end else if (!weight_ok) begin
      check_err = SLOT_ERR_WEIGHT;
    end else begin
      check_err = SLOT_ERR_NONE;
    end
  end

  assign slot_event_d = check_done;

  // SLOT STATE
  always_comb begin
    enabled_d  = enabled_q;
    checking_d = checking_q;
    rejected_d = rejected_q;
    err_d      = err_q;

    if (check_done) begin
      checking_d[check_slot_q] = 1'b0;
      enabled_d[check_slot_q]  = (check_err == SLOT_ERR_NONE);
      rejected_d[check_slot_q] = (check_err != SLOT_ERR_NONE);
      err_d[check_slot_q]      = check_err;
    end

    for (int s = 0; s < SLOTS; s++) begin
      if (check_start[s]) begin
        checking_d[s] = 1'b1;
        rejected_d[s] = 1'b0;
        err_d[s]      = SLOT_ERR_NONE;
      end
      if (slot_disable[s]) begin
        enabled_d[s]  = 1'b0;
        checking_d[s] = 1'b0;
      end
    end
  end

  // Use counts
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      use_d[s] = use_q[s] + SLOT_USE_W'(use_inc_valid_i && (use_inc_slot_i == SLOT_W'(s)))
          - SLOT_USE_W'(use_dec_valid_i && (use_dec_slot_i == SLOT_W'(s)));
    end
  end

  // READ PORTS
  col_entries_t [SLOTS-1:0][WORD_COLS-1:0] word_table;
  col_entries_t [BF_LANES-1:0] bf_entries;
  col_entries_t ld_entries;
  col_entries_t enc_entries;
  col_entries_t ms_entries;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      word_table[s][KB-1:0] = table_q[s];
      word_table[s][WORD_COLS-1:KB] = '0;
    end
  end

  assign bf_entries  = word_table[bf_slot_i][BF_LANES*bf_word_i+:BF_LANES];

  assign ld_entries  = (ld_col_i < COL_W'(KB)) ? table_q[ld_slot_i][ld_col_i] : '0;
  assign enc_entries = (enc_col_i < COL_W'(KB)) ? table_q[enc_slot_i][enc_col_i] : '0;
  assign ms_entries  = (ms_col_i < COL_W'(KB)) ? table_q[ms_slot_i][ms_col_i] : '0;

  always_comb begin
    for (int l = 0; l < BF_LANES; l++) begin
      bf_circs_d[l] = column_view({bf_word_i, 3'(l)}, bf_entries[l], cfg_q[bf_slot_i]);
    end
  end

  assign ld_circs_d  = column_view(ld_col_i, ld_entries, cfg_q[ld_slot_i]);
  assign enc_circs_d = column_view(enc_col_i, enc_entries, cfg_q[enc_slot_i]);
  assign ms_circs_d  = column_view(ms_col_i, ms_entries, cfg_q[ms_slot_i]);

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= TABLE_RESET;
      cfg_q   <= CFG_RESET;
    end else begin
      if (window_write) begin
        table_q[ct_req_i.slot][ct_req_i.col][ct_req_i.group] <= ct_req_i.wdata[ENTRY_W-1:0];
      end
      if (cfg_write) begin
        cfg_q[ct_req_i.slot].mb <= ct_req_i.wdata[SLOT_CFG_MB_LSB+:MB_W];
        cfg_q[ct_req_i.slot].m  <= ct_req_i.wdata[SLOT_CFG_M_LSB+:ROW_W];
        cfg_q[ct_req_i.slot].x  <= ct_req_i.wdata[SLOT_CFG_X_LSB+:SHIFT_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q       <= '0;
      checking_q      <= '0;
      rejected_q      <= '0;
      err_q           <= '{default: SLOT_ERR_NONE};
      use_q           <= '0;
      ct_rsp_valid_q  <= 1'b0;
      ct_rsp_q        <= '0;
      check_state_q   <= CHECK_IDLE;
      check_slot_q    <= '0;
      check_col_q     <= '0;
      stage_valid_q   <= 1'b0;
      stage_entries_q <= '0;
      row_count_q     <= '0;
      row_err_q       <= 1'b0;
      slot_event_q    <= 1'b0;
      bf_circs_q      <= '0;
      ld_circs_q      <= '0;
      enc_circs_q     <= '0;
      ms_circs_q      <= '0;
    end else begin
      enabled_q       <= enabled_d;
      checking_q      <= checking_d;
      rejected_q      <= rejected_d;
      err_q           <= err_d;
      use_q           <= use_d;
      ct_rsp_valid_q  <= ct_req_valid_i;
      ct_rsp_q        <= ct_rsp_d;
      check_state_q   <= check_state_d;
      check_slot_q    <= check_slot_d;
      check_col_q     <= check_col_d;
      stage_valid_q   <= stage_valid_d;
      stage_entries_q <= stage_entries_d;
      row_count_q     <= row_count_d;
      row_err_q       <= row_err_d;
      slot_event_q    <= slot_event_d;
      bf_circs_q      <= bf_circs_d;
      ld_circs_q      <= ld_circs_d;
      enc_circs_q     <= enc_circs_d;
      if (ms_req_valid_i) begin
        ms_circs_q <= ms_circs_d;
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_status_o[s].enabled   = enabled_q[s];
      slot_status_o[s].checking  = checking_q[s];
      slot_status_o[s].rejected  = rejected_q[s];
      slot_status_o[s].err       = err_q[s];
      slot_status_o[s].use_count = use_q[s];
    end
  end

  assign slot_cfg_o     = cfg_q;
  assign slot_event_o   = slot_event_q;
  assign ct_rsp_valid_o = ct_rsp_valid_q;
  assign ct_rsp_o       = ct_rsp_q;
  assign bf_circs_o     = bf_circs_q;
  assign ld_circs_o     = ld_circs_q;
  assign enc_circs_o    = enc_circs_q;
  assign ms_req_ready_o = 1'b1;
  assign ms_circs_o     = ms_circs_q;

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(CtReqValidKnown, ct_req_valid_i)
  `DGN_ASSERT_KNOWN(UseValidKnown, {use_inc_valid_i, use_dec_valid_i})
  `DGN_ASSERT_KNOWN(SlotStatusKnown, slot_status_o)
  `DGN_ASSERT_KNOWN(SlotEventKnown, slot_event_o)
  `DGN_ASSERT_KNOWN(CtRspValidKnown, ct_rsp_valid_o)
  `DGN_ASSERT(MsColumnInCode_A, ms_req_valid_i |-> (ms_col_i < COL_W'(NB_MAX)))

  // One request at a time: the response leaves the cycle after its request.
  `DGN_ASSERT(OneRequest, ct_req_valid_i |-> !ct_rsp_valid_o)
  `DGN_ASSERT(RequestKnownKind, ct_req_valid_i |-> ct_req_i.kind != 2'd3)
  `DGN_ASSERT(WindowColumnInRange,
              (ct_req_valid_i && ct_req_i.kind == CT_WINDOW) |-> (ct_req_i.col < COL_W'(KB)))

  `DGN_ASSERT(
      UseIncBelowMax,
      use_inc_valid_i |-> (use_q[use_inc_slot_i] < SLOT_USE_W'(TAGS)) || (use_dec_valid_i && use_dec_slot_i == use_inc_slot_i))
  `DGN_ASSERT(
      UseDecAboveZero,
      use_dec_valid_i |-> (use_q[use_dec_slot_i] != '0) || (use_inc_valid_i && use_inc_slot_i == use_dec_slot_i))
  `DGN_ASSERT(
      UseCountRange,
      use_q[0] <= SLOT_USE_W'(TAGS) && use_q[1] <= SLOT_USE_W'(TAGS) && use_q[2] <= SLOT_USE_W'(TAGS) && use_q[3] <= SLOT_USE_W'(TAGS))

  `DGN_ASSERT(CheckingNotEnabled, (checking_q & enabled_q) == '0)
  `DGN_ASSERT(CheckColumnInRange, check_col_q < COL_W'(KB))
  `DGN_ASSERT(CheckSlotChecking, check_state_q == CHECK_WALK |-> checking_q[check_slot_q])
  `DGN_ASSERT(NoWriteUnderCheck, (window_write || cfg_write) |-> !checking_q[ct_req_i.slot])
  `DGN_ASSERT(EventOnlyAfterCheck, slot_event_q |-> $past(check_state_q == CHECK_DONE))

  `DGN_COVER(CheckPassed, check_done && check_err == SLOT_ERR_NONE)
  `DGN_COVER(CheckRejected, check_done && check_err != SLOT_ERR_NONE)
  `DGN_COVER(CheckHeldByWindowRead, check_state_q == CHECK_WALK && window_read)
  `DGN_COVER(CheckCancelled, check_state_q != CHECK_IDLE && check_cancel)
  `DGN_COVER(UseIncDecSameSlot,
             use_inc_valid_i && use_dec_valid_i && use_inc_slot_i == use_dec_slot_i)

endmodule
