// Code table with four slots in a RAM, written bits, enable check, one shared read port and
// the flipping core's copies per channel plane.

`include "dgn_assert.svh"

module dgn_code_table
  import dgn_pkg::*;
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

    // Loader column port, also fills the copy of its plane
    input  logic                        ld_req_valid_i,
    input  logic           [SLOT_W-1:0] ld_slot_i,
    input  logic           [ COL_W-1:0] ld_col_i,
    input  logic                        ld_plane_i,
    output logic                        ld_req_ready_o,
    output dgn_col_circs_t              ld_circs_o,

    // Encoder column port
    input  logic                        enc_req_valid_i,
    input  logic           [SLOT_W-1:0] enc_slot_i,
    input  logic           [ COL_W-1:0] enc_col_i,
    output logic                        enc_req_ready_o,
    output dgn_col_circs_t              enc_circs_o,

    // Min-sum column port
    input  logic                        ms_req_valid_i,
    input  logic           [SLOT_W-1:0] ms_slot_i,
    input  logic           [ COL_W-1:0] ms_col_i,
    output logic                        ms_req_ready_o,
    output dgn_col_circs_t              ms_circs_o,

    // Flipping core word port, read from the copy of a channel plane
    input  logic                           bf_plane_i,
    input  logic           [   SLOT_W-1:0] bf_slot_i,
    input  logic           [BF_WORD_W-1:0] bf_word_i,
    output dgn_col_circs_t [ BF_LANES-1:0] bf_circs_o
);


  localparam int unsigned ENTRY_W = ROW_IDX_W + SHIFT_W;
  localparam int unsigned ENTRIES_W = GROUPS * ENTRY_W;
  localparam int unsigned LANE_W = $clog2(BF_LANES);
  localparam int unsigned MAIN_COLS = 128;  // columns 0 to 127 of every slot sit in macros
  localparam int unsigned MAIN_COL_W = $clog2(MAIN_COLS);
  localparam int unsigned MAIN_DEPTH = SLOTS * MAIN_COLS;
  localparam int unsigned TAIL_COLS = KB - MAIN_COLS;  // columns 128 and 129 sit in flops
  localparam int unsigned TAIL_COL_W = $clog2(TAIL_COLS);
  localparam int unsigned TAIL_DEPTH = SLOTS * TAIL_COLS;
  localparam int unsigned COUNT_W = 6;  // row weight counter, saturates
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int unsigned WEIGHT_W = 7;
  // Every parity row holds two dual-diagonal circulants, and row m one more from p0.
  localparam logic [WEIGHT_W-1:0] PARITY_ROW_WEIGHT = 2;
  localparam int unsigned PORT_HOLD_W = $clog2(CT_PORT_HOLD + 1);
  // Row m lies at least two rows below MB, in the second or third row of its group.
  localparam int unsigned M_BELOW_MB = 2;
  localparam logic [GROUP_W-1:0] M_GROUP_LOW = 1;
  localparam logic [GROUP_W-1:0] M_GROUP_HIGH = 2;

  typedef logic [ENTRY_W-1:0] entry_t;  // {row index within group, shift}
  typedef entry_t [GROUPS-1:0] col_entries_t;

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_WALK,
    CHECK_DRAIN,
    CHECK_DONE
  } check_state_e;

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
        circs[g].row   = {entries[g][ENTRY_W-1:SHIFT_W], GROUP_W'(g)};
        circs[g].shift = entries[g][SHIFT_W-1:0];
      end
    end else if (parity < COL_W'(cfg.mb)) begin
      if (parity == '0) begin
        circs[0] = '{valid: 1'b1, row: '0, shift: cfg.x};
        row = cfg.mb - 1'b1;
        circs[row[GROUP_W-1:0]] = '{valid: 1'b1, row: row, shift: cfg.x};
        circs[cfg.m[GROUP_W-1:0]] = '{valid: 1'b1, row: cfg.m, shift: '0};
      end else begin
        row = parity[ROW_W-1:0];
        circs[row[GROUP_W-1:0]] = '{valid: 1'b1, row: row, shift: '0};
        row = row - 1'b1;
        circs[row[GROUP_W-1:0]] = '{valid: 1'b1, row: row, shift: '0};
      end
    end
    return circs;
  endfunction

  // STATE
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
  logic [SLOTS-1:0][KB-1:0] written_q;  // column written since reset

  logic ct_rsp_valid_d;
  logic ct_rsp_valid_q;
  dgn_ct_rsp_t ct_rsp_d;
  dgn_ct_rsp_t ct_rsp_q;

  check_state_e check_state_d;
  check_state_e check_state_q;
  logic [SLOT_W-1:0] check_slot_d;
  logic [SLOT_W-1:0] check_slot_q;
  logic [COL_W-1:0] check_col_d;
  logic [COL_W-1:0] check_col_q;
  logic walk_rsp_q;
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

  // REQUEST DECODE
  logic window_access;
  logic cfg_write;
  logic ctrl_write;
  logic slot_protected;
  logic [SLOTS-1:0] check_start;
  logic [SLOTS-1:0] slot_disable;

  assign slot_protected = enabled_q[ct_req_i.slot] || checking_q[ct_req_i.slot]
      || (use_q[ct_req_i.slot] != '0);

  // Window reads and allowed window writes wait for the read port, the rest answer at once.
  assign window_access = ct_req_valid_i && (ct_req_i.kind == CT_WINDOW)
      && (!ct_req_i.write || !slot_protected);
  assign cfg_write = ct_req_valid_i && ct_req_i.write && (ct_req_i.kind == CT_CFG)
      && !slot_protected;
  assign ctrl_write = ct_req_valid_i && ct_req_i.write && (ct_req_i.kind == CT_CTRL);

  always_comb begin
    check_start  = '0;
    slot_disable = '0;
    if (ctrl_write) begin
      if (!ct_req_i.wdata[SLOT_CTRL_EN_BIT]) begin
        slot_disable[ct_req_i.slot] = 1'b1;
      end else if (!enabled_q[ct_req_i.slot] && !checking_q[ct_req_i.slot]) begin
        check_start[ct_req_i.slot] = 1'b1;
      end
    end
  end

  // WINDOW ACCESS
  // A window write reads its column, merges its group and writes the column back the next
  // cycle. The first write to a column after reset merges into zeros, so no group of a
  // written column is left undefined.
  logic apb_pending_q;
  logic apb_rsp_q;
  logic apb_written_q;  // column written before, looked up on arrival to keep it off the merge
  /* verilator lint_off UNUSEDSIGNAL */
  dgn_ct_req_t apb_req_q;  // the kind is always CT_WINDOW here
  /* verilator lint_on UNUSEDSIGNAL */

  // READ PORT
  // Loader, encoder and min-sum view in that order, then the enable walk and the window,
  // which take turns. Once the walk or the window has waited CT_PORT_HOLD cycles without a
  // grant, the next cycle is theirs. Parity columns are built from SLOT_CFG without a read,
  // so their requests are always ready.
  logic ld_want;
  logic enc_want;
  logic ms_want;
  logic ld_read;
  logic enc_read;
  logic ms_read;
  logic walk_req;
  logic side_wait;
  logic side_force;
  logic side_free;
  logic window_first;
  logic grant_walk;
  logic grant_apb;
  logic port_read;
  logic [SLOT_W-1:0] port_slot;
  logic [COL_W-1:0] port_col;
  logic [PORT_HOLD_W-1:0] side_hold_d;
  logic [PORT_HOLD_W-1:0] side_hold_q;
  logic window_turn_d;
  logic window_turn_q;

  assign ld_want = ld_req_valid_i && (ld_col_i < COL_W'(KB));
  assign enc_want = enc_req_valid_i && (enc_col_i < COL_W'(KB));
  assign ms_want = ms_req_valid_i && (ms_col_i < COL_W'(KB));
  assign side_wait = walk_req || apb_pending_q;
  assign side_force = side_wait && (side_hold_q == PORT_HOLD_W'(CT_PORT_HOLD));

  assign ld_read = ld_want && !side_force;
  assign enc_read = enc_want && !ld_want && !side_force;
  assign ms_read = ms_want && !ld_want && !enc_want && !side_force;
  assign side_free = !ld_read && !enc_read && !ms_read;
  assign window_first = apb_pending_q && (!walk_req || window_turn_q);
  assign grant_apb = side_free && window_first;
  assign grant_walk = side_free && walk_req && !window_first;
  assign port_read = ld_read || enc_read || ms_read || grant_walk || grant_apb;

  assign ld_req_ready_o = (ld_col_i >= COL_W'(KB)) || !side_force;
  assign enc_req_ready_o = (enc_col_i >= COL_W'(KB)) || (!ld_want && !side_force);
  assign ms_req_ready_o = (ms_col_i >= COL_W'(KB)) || (!ld_want && !enc_want && !side_force);

  always_comb begin
    if (grant_walk || grant_apb || !side_wait) begin
      side_hold_d = '0;
    end else begin
      side_hold_d = side_hold_q + 1'b1;
    end
  end

  always_comb begin
    window_turn_d = window_turn_q;
    if (grant_walk) begin
      window_turn_d = 1'b1;
    end else if (grant_apb) begin
      window_turn_d = 1'b0;
    end
  end

  always_comb begin
    if (ld_read) begin
      port_slot = ld_slot_i;
      port_col  = ld_col_i;
    end else if (enc_read) begin
      port_slot = enc_slot_i;
      port_col  = enc_col_i;
    end else if (ms_read) begin
      port_slot = ms_slot_i;
      port_col  = ms_col_i;
    end else if (grant_walk) begin
      port_slot = check_slot_q;
      port_col  = check_col_q;
    end else begin
      port_slot = apb_req_q.slot;
      port_col  = apb_req_q.col;
    end
  end

  // STORAGE
  logic main_re;
  logic tail_re;
  logic main_we;
  logic tail_we;
  logic read_tail_q;
  logic [ENTRIES_W-1:0] main_rdata;
  logic [ENTRIES_W-1:0] tail_rdata;
  col_entries_t port_entries;
  col_entries_t merge_entries;
  logic apb_write;

  assign main_re   = port_read && (port_col < COL_W'(MAIN_COLS));
  assign tail_re   = port_read && (port_col >= COL_W'(MAIN_COLS));
  assign apb_write = apb_rsp_q && apb_req_q.write;
  assign main_we   = apb_write && (apb_req_q.col < COL_W'(MAIN_COLS));
  assign tail_we   = apb_write && (apb_req_q.col >= COL_W'(MAIN_COLS));

  always_comb begin
    merge_entries = apb_written_q ? port_entries : '0;
    merge_entries[apb_req_q.group] = apb_req_q.wdata[ENTRY_W-1:0];
  end

  dgn_ram_1r1w #(
      .DEPTH   (MAIN_DEPTH),
      .WIDTH   (ENTRIES_W),
      .SMALL_RF(1'b1)
  ) u_main (
      .clk_i  (clk_i),
      .we_i   (main_we),
      .waddr_i({apb_req_q.slot, apb_req_q.col[MAIN_COL_W-1:0]}),
      .wdata_i(merge_entries),
      .re_i   (main_re),
      .raddr_i({port_slot, port_col[MAIN_COL_W-1:0]}),
      .rdata_o(main_rdata)
  );

  dgn_ram_1r1w #(
      .DEPTH(TAIL_DEPTH),
      .WIDTH(ENTRIES_W)
  ) u_tail (
      .clk_i  (clk_i),
      .we_i   (tail_we),
      .waddr_i({apb_req_q.slot, apb_req_q.col[TAIL_COL_W-1:0]}),
      .wdata_i(merge_entries),
      .re_i   (tail_re),
      .raddr_i({port_slot, port_col[TAIL_COL_W-1:0]}),
      .rdata_o(tail_rdata)
  );

  assign port_entries = read_tail_q ? tail_rdata : main_rdata;

  // COLUMN RESPONSES
  // Each client keeps the column it asked for, and its view is built on the read data of the
  // next cycle.
  logic [SLOT_W-1:0] ld_slot_q;
  logic [COL_W-1:0] ld_col_q;
  logic ld_plane_q;
  logic ld_rsp_read_q;
  logic [SLOT_W-1:0] enc_slot_q;
  logic [COL_W-1:0] enc_col_q;
  logic [SLOT_W-1:0] ms_slot_q;
  logic [COL_W-1:0] ms_col_q;

  always_ff @(posedge clk_i) begin
    if (port_read) begin
      read_tail_q <= (port_col >= COL_W'(MAIN_COLS));
    end
    if (ld_req_valid_i && ld_req_ready_o) begin
      ld_slot_q  <= ld_slot_i;
      ld_col_q   <= ld_col_i;
      ld_plane_q <= ld_plane_i;
    end
    if (enc_req_valid_i && enc_req_ready_o) begin
      enc_slot_q <= enc_slot_i;
      enc_col_q  <= enc_col_i;
    end
    if (ms_req_valid_i && ms_req_ready_o) begin
      ms_slot_q <= ms_slot_i;
      ms_col_q  <= ms_col_i;
    end
  end

  assign ld_circs_o  = column_view(ld_col_q, port_entries, cfg_q[ld_slot_q]);
  assign enc_circs_o = column_view(enc_col_q, port_entries, cfg_q[enc_slot_q]);
  assign ms_circs_o  = column_view(ms_col_q, port_entries, cfg_q[ms_slot_q]);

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
  logic slot_written_q;  // every column of the checked slot written

  assign check_mb = cfg_q[check_slot_q].mb;
  assign check_m = cfg_q[check_slot_q].m;
  assign check_rows_per_group = check_mb[MB_W-1:GROUP_W];
  assign check_cancel = !checking_q[check_slot_q] || slot_disable[check_slot_q];
  // Written bits of a checking slot cannot change, so they are reduced a cycle early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_written_q <= 1'b0;
    end else begin
      slot_written_q <= &written_q[check_slot_d];
    end
  end

  assign walk_req = (check_state_q == CHECK_WALK) && slot_written_q;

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

    // Stage the column read last cycle, count the one staged before it
    if (walk_rsp_q && check_state_q != CHECK_IDLE) begin
      stage_valid_d   = 1'b1;
      stage_entries_d = port_entries;
    end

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
        // A slot with an unwritten column is rejected without a walk.
        if (!slot_written_q) begin
          check_state_d = CHECK_DRAIN;
        end else if (grant_walk) begin
          check_col_d = check_col_q + 1'b1;
          if (check_col_q == COL_W'(KB - 1)) begin
            check_col_d   = '0;
            check_state_d = CHECK_DRAIN;
          end
        end
      end
      CHECK_DRAIN: begin
        if (!walk_rsp_q && !stage_valid_q) begin
          check_state_d = CHECK_DONE;
        end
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
    mb_ok = (check_mb == MB_W'(MB_MIN)) || (check_mb == MB_W'(MB_MIDDLE))
        || (check_mb == MB_W'(MB_MAX));
    m_ok = (check_m != '0) && (check_m <= check_mb - MB_W'(M_BELOW_MB))
        && ((check_m[GROUP_W-1:0] == M_GROUP_LOW) || (check_m[GROUP_W-1:0] == M_GROUP_HIGH));
    weight_ok = 1'b1;
    weight = '0;
    for (int r = 0; r < MB_MAX; r++) begin
      weight = WEIGHT_W'(row_count_q[r]) + PARITY_ROW_WEIGHT + WEIGHT_W'(check_m == ROW_W'(r));
      if ((ROW_W'(r) < check_mb) && (weight > WEIGHT_W'(ROW_WEIGHT_MAX))) begin
        weight_ok = 1'b0;
      end
    end
    if (!slot_written_q) begin
      check_err = SLOT_ERR_UNWRITTEN;
    end else if (!mb_ok) begin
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

  // RESPONSE
  always_comb begin
    ct_rsp_d = '0;
    if (apb_rsp_q) begin
      if (!apb_req_q.write) begin
        ct_rsp_d.rdata = APB_DATA_W'(port_entries[apb_req_q.group]);
      end
    end else begin
      unique case (ct_req_i.kind)
        CT_WINDOW: begin
          ct_rsp_d.err = 1'b1;  // only refused writes answer here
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
            ct_rsp_d.err = ct_req_i.wdata[SLOT_CTRL_EN_BIT]
                && (enabled_q[ct_req_i.slot] || checking_q[ct_req_i.slot]);
          end else begin
            ct_rsp_d.rdata[SLOT_CTRL_EN_BIT] = enabled_q[ct_req_i.slot];
          end
        end
        default: begin
          ct_rsp_d.err = 1'b1;
        end
      endcase
    end
  end

  assign ct_rsp_valid_d = (ct_req_valid_i && !window_access) || apb_rsp_q;

  // FLIPPING CORE COPIES
  // Parity lanes are built from SLOT_CFG a cycle early, so the core sees a register or a
  // plain read bit behind one select.
  logic copy_we;
  logic [BF_LANES-1:0] bf_info_d;
  logic [BF_LANES-1:0] bf_info_q;
  dgn_col_circs_t [BF_LANES-1:0] bf_parity_d;
  dgn_col_circs_t [BF_LANES-1:0] bf_parity_q;
  col_entries_t [BF_LANES-1:0] copy_rdata;

  assign copy_we = ld_rsp_read_q;

  dgn_code_copy u_copy (
      .clk_i   (clk_i),
      .we_i    (copy_we),
      .wplane_i(ld_plane_q),
      .wcol_i  (ld_col_q),
      .wdata_i (port_entries),
      .rplane_i(bf_plane_i),
      .rword_i (bf_word_i),
      .rdata_o (copy_rdata)
  );

  always_comb begin
    for (int l = 0; l < BF_LANES; l++) begin
      bf_info_d[l]   = {bf_word_i, LANE_W'(l)} < COL_W'(KB);
      bf_parity_d[l] = column_view({bf_word_i, LANE_W'(l)}, '0, cfg_q[bf_slot_i]);
      bf_circs_o[l]  = bf_info_q[l] ? column_view('0, copy_rdata[l], '0) : bf_parity_q[l];
    end
  end

  always_ff @(posedge clk_i) begin
    bf_info_q   <= bf_info_d;
    bf_parity_q <= bf_parity_d;
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (cfg_write) begin
      cfg_q[ct_req_i.slot].mb <= ct_req_i.wdata[SLOT_CFG_MB_LSB+:MB_W];
      cfg_q[ct_req_i.slot].m  <= ct_req_i.wdata[SLOT_CFG_M_LSB+:ROW_W];
      cfg_q[ct_req_i.slot].x  <= ct_req_i.wdata[SLOT_CFG_X_LSB+:SHIFT_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (apb_write) begin
      written_q[apb_req_q.slot][apb_req_q.col] <= 1'b1;
    end
  end

  // A column past the slot reads as unwritten, so the index never passes the array
  logic request_written;

  assign request_written = |(written_q[ct_req_i.slot] & (KB'(1) << ct_req_i.col));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_pending_q <= 1'b0;
      apb_rsp_q     <= 1'b0;
      apb_req_q     <= '0;
      apb_written_q <= 1'b0;
      ld_rsp_read_q <= 1'b0;
      walk_rsp_q    <= 1'b0;
      side_hold_q   <= '0;
      window_turn_q <= 1'b0;
    end else begin
      if (window_access) begin
        apb_pending_q <= 1'b1;
        apb_req_q     <= ct_req_i;
        apb_written_q <= request_written;
      end else if (grant_apb) begin
        apb_pending_q <= 1'b0;
      end
      apb_rsp_q     <= grant_apb;
      ld_rsp_read_q <= ld_read;
      walk_rsp_q    <= grant_walk;
      side_hold_q   <= side_hold_d;
      window_turn_q <= window_turn_d;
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
    end else begin
      enabled_q       <= enabled_d;
      checking_q      <= checking_d;
      rejected_q      <= rejected_d;
      err_q           <= err_d;
      use_q           <= use_d;
      ct_rsp_valid_q  <= ct_rsp_valid_d;
      ct_rsp_q        <= ct_rsp_d;
      check_state_q   <= check_state_d;
      check_slot_q    <= check_slot_d;
      check_col_q     <= check_col_d;
      stage_valid_q   <= stage_valid_d;
      stage_entries_q <= stage_entries_d;
      row_count_q     <= row_count_d;
      row_err_q       <= row_err_d;
      slot_event_q    <= slot_event_d;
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

  // ASSERTIONS
`ifndef SYNTHESIS
  // Port wait bounds. A walk read or window access may see the other granted once first.
  localparam int unsigned SIDE_WAIT_MAX = 2 * CT_PORT_HOLD + 1;
  int unsigned apb_held_q;
  int unsigned walk_held_q;
  int unsigned force_gap_q;  // cycles since the last forced grant

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_held_q  <= 0;
      walk_held_q <= 0;
      force_gap_q <= CT_PORT_HOLD;
    end else begin
      apb_held_q  <= (apb_pending_q && !grant_apb) ? apb_held_q + 1 : 0;
      walk_held_q <= (walk_req && !grant_walk) ? walk_held_q + 1 : 0;
      if (side_force) begin
        force_gap_q <= 0;
      end else if (force_gap_q < CT_PORT_HOLD) begin
        force_gap_q <= force_gap_q + 1;
      end
    end
  end
`endif

  `DGN_ASSERT_KNOWN(CtReqValidKnown_A, ct_req_valid_i)
  `DGN_ASSERT_KNOWN(UseValidKnown_A, {use_inc_valid_i, use_dec_valid_i})
  `DGN_ASSERT_KNOWN(SlotStatusKnown_A, slot_status_o)
  `DGN_ASSERT_KNOWN(SlotEventKnown_A, slot_event_o)
  `DGN_ASSERT_KNOWN(CtRspValidKnown_A, ct_rsp_valid_o)

  // One request at a time: the next request follows the response of the one before.
  `DGN_ASSERT(OneRequest_A, ct_req_valid_i |-> !ct_rsp_valid_o && !apb_pending_q && !apb_rsp_q)
  `DGN_ASSERT(RequestKnownKind_A,
              ct_req_valid_i |-> ct_req_i.kind inside {CT_WINDOW, CT_CFG, CT_CTRL})
  `DGN_ASSERT(WindowColumnInRange_A,
              (ct_req_valid_i && ct_req_i.kind == CT_WINDOW) |-> (ct_req_i.col < COL_W'(KB)))

  `DGN_ASSERT(
      UseIncBelowMax_A,
      use_inc_valid_i |-> (use_q[use_inc_slot_i] < SLOT_USE_W'(TAGS)) || (use_dec_valid_i && use_dec_slot_i == use_inc_slot_i))
  `DGN_ASSERT(
      UseDecAboveZero_A,
      use_dec_valid_i |-> (use_q[use_dec_slot_i] != '0) || (use_inc_valid_i && use_inc_slot_i == use_dec_slot_i))
  `DGN_ASSERT(
      UseCountRange_A,
      use_q[0] <= SLOT_USE_W'(TAGS) && use_q[1] <= SLOT_USE_W'(TAGS) && use_q[2] <= SLOT_USE_W'(TAGS) && use_q[3] <= SLOT_USE_W'(TAGS))

  `DGN_ASSERT(CheckingNotEnabled_A, (checking_q & enabled_q) == '0)
  `DGN_ASSERT(CheckColumnInRange_A, check_col_q < COL_W'(KB))
  `DGN_ASSERT(CheckSlotChecking_A, check_state_q == CHECK_WALK |-> checking_q[check_slot_q])
  `DGN_ASSERT(NoWriteUnderCheck_A, cfg_write |-> !checking_q[ct_req_i.slot])
  `DGN_ASSERT(UseIncEnabled_A, use_inc_valid_i |-> enabled_q[use_inc_slot_i])

  // Slot protection and use counts, also proved in formal/dgn_code_table_formal.sv
`ifndef SYNTHESIS
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_assert
    logic use_inc_here;
    logic use_dec_here;
    assign use_inc_here = use_inc_valid_i && (use_inc_slot_i == SLOT_W'(s));
    assign use_dec_here = use_dec_valid_i && (use_dec_slot_i == SLOT_W'(s));
    `DGN_ASSERT(ProtectedCfgStable_A,
                (enabled_q[s] || checking_q[s] || (use_q[s] != '0)) |=> $stable(cfg_q[s]))
    `DGN_ASSERT(UseCountNoWrap_A,
                int'(use_d[s]) == int'(use_q[s]) + int'(use_inc_here) - int'(use_dec_here))
  end
`endif

  `DGN_ASSERT(
      WindowWriteUnprotected_A,
      apb_write |-> !enabled_q[apb_req_q.slot] && !checking_q[apb_req_q.slot] && (use_q[apb_req_q.slot] == '0))
  `DGN_ASSERT(OnePortRead_A, $onehot0({ld_read, enc_read, ms_read, grant_walk, grant_apb}))
  `DGN_ASSERT(WindowWaitBound_A, apb_held_q <= SIDE_WAIT_MAX)
  `DGN_ASSERT(WalkWaitBound_A, walk_held_q <= SIDE_WAIT_MAX)
  `DGN_ASSERT(ForcedGrantSpaced_A, side_force |-> (force_gap_q >= CT_PORT_HOLD))
  `DGN_ASSERT(ForcedGrantTaken_A, side_force |-> (grant_walk || grant_apb))
  `DGN_ASSERT(LoaderHeldOnlyByForce_A, (ld_req_valid_i && !ld_req_ready_o) |-> side_force)
  `DGN_ASSERT(CopyWriteInfoColumn_A, copy_we |-> ld_col_q < COL_W'(KB))
  `DGN_ASSERT(LoaderColumnInCode_A, ld_req_valid_i |-> ld_col_i < COL_W'(KB + MB_MAX))
  `DGN_ASSERT(EncoderInfoOnly_A, enc_req_valid_i |-> enc_col_i < COL_W'(KB))
  `DGN_ASSERT(MinSumColumnInCode_A, ms_req_valid_i |-> ms_col_i < COL_W'(KB + MB_MAX))
  `DGN_ASSERT_HANDSHAKE(EncoderRequestHeld_A, enc_req_valid_i, enc_req_ready_o, {enc_slot_i,
                                                                                 enc_col_i})
  `DGN_ASSERT(
      EnabledSlotWritten_A,
      (!enabled_q[0] || &written_q[0]) && (!enabled_q[1] || &written_q[1]) && (!enabled_q[2] || &written_q[2]) && (!enabled_q[3] || &written_q[3]))
  `DGN_ASSERT(LoaderCircsKnown_A, ld_rsp_read_q |-> !$isunknown(ld_circs_o))
  `DGN_ASSERT(EventOnlyAfterCheck_A, slot_event_q |-> $past(check_state_q == CHECK_DONE))

  `DGN_COVER(CheckPassed_C, check_done && check_err == SLOT_ERR_NONE)
  `DGN_COVER(CheckRejected_C, check_done && check_err != SLOT_ERR_NONE)
  `DGN_COVER(CheckHeldByPort_C, walk_req && !grant_walk)
  `DGN_COVER(WindowHeldByPort_C, apb_pending_q && !grant_apb)
  `DGN_COVER(WindowForced_C, side_force && grant_apb && ld_want)
  `DGN_COVER(WalkForced_C, side_force && grant_walk && ld_want)
  `DGN_COVER(WindowAfterWalkTurn_C, grant_apb && walk_req)
  `DGN_COVER(WalkAfterWindowTurn_C, grant_walk && apb_pending_q)
  `DGN_COVER(EncoderHeldByLoader_C, enc_req_valid_i && !enc_req_ready_o)
  `DGN_COVER(MinSumHeld_C, ms_req_valid_i && !ms_req_ready_o)
  `DGN_COVER(UnwrittenRejected_C, check_done && check_err == SLOT_ERR_UNWRITTEN)
  `DGN_COVER(WindowWriteMerged_C, apb_write && apb_written_q)
  `DGN_COVER(CheckCancelled_C, check_state_q != CHECK_IDLE && check_cancel)
  `DGN_COVER(UseIncDecSameSlot_C,
             use_inc_valid_i && use_dec_valid_i && use_inc_slot_i == use_dec_slot_i)

endmodule
