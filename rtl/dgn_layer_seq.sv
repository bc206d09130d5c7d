// Layer sequencer of the min-sum decoder with its hazard scoreboard and termination.

`include "dgn_assert.svh"

module dgn_layer_seq
  import dgn_pkg::*;
#(
    parameter int unsigned OUT_CREDITS = 4,  // entries of the shell's decision FIFO
    parameter int unsigned WINDOW = 4,  // lookahead over the unissued edges of a row
    localparam int unsigned CreditW = $clog2(OUT_CREDITS + 1)
) (
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Stage control
    input  logic                        start_i,
    input  logic           [SLOT_W-1:0] slot_i,
    input  logic           [  MB_W-1:0] mb_i,
    input  dgn_geom_t                   geom_i,
    input  logic           [ITER_W-1:0] cap_i,
    output logic                        view_done_o,
    input  logic                        decode_i,
    output logic                        decode_done_o,
    output dgn_ms_result_t              result_o,
    input  logic                        out_pass_i,
    input  logic                        out_all_i,
    output logic                        out_pass_done_o,
    input  logic                        out_free_i,
    input  logic                        abort_i,
    output logic                        busy_o,
    output logic           [  EDGE_W:0] edges_o,
    input  dgn_ms_op_e                  pass_i,       // ITER decode, CHECK list or ERASE pass
    output logic                        list_o,
    input  logic                        list_busy_i,

    // Code table
    output logic                        ct_req_valid_o,
    output logic           [SLOT_W-1:0] ct_req_slot_o,
    output logic           [ COL_W-1:0] ct_req_col_o,
    input  logic                        ct_req_ready_i,
    input  dgn_col_circs_t              ct_rsp_circs_i,

    // Datapath
    output logic                         op_valid_o,
    output dgn_ms_op_t                   op_o,
    input  logic                         wb_valid_i,
    input  logic             [COL_W-1:0] wb_col_i,
    input  logic                         row_done_valid_i,
    input  dgn_ms_row_done_t             row_done_i
);

  localparam int unsigned GroupEdgesMax = KB + 2 * ROWS_PER_GROUP_MAX + 1;
  localparam int unsigned BankAddrW = $clog2(GroupEdgesMax);
  localparam int unsigned RowCountW = POS_W + 1;
  localparam int unsigned GroupW = $clog2(GROUPS);
  localparam int unsigned SlotW = (WINDOW > 1) ? $clog2(WINDOW) : 1;
  localparam int unsigned FillW = $clog2(WINDOW + 1);
  localparam int unsigned RowsOutW = $clog2(MB_MAX + 1);
  localparam logic [COL_W-1:0] ColP0 = COL_W'(KB);
  localparam logic [GroupW-1:0] LastGroup = GroupW'(GROUPS - 1);
  localparam logic [CreditW-1:0] CreditsFull = CreditW'(OUT_CREDITS);

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_PASS,
    SEQ_DRAIN,
    SEQ_OUT
  } seq_state_e;

  seq_state_e state_q;

  // READS BY COMPARE
  // Row and column numbers are wider than the 20-row and 150-column arrays they index, so every
  // read selects by compare and cannot pass the end of its array.
  function automatic logic [MB_MAX-1:0] row_onehot(input logic [ROW_W-1:0] row);
    return MB_MAX'(1) << row;
  endfunction

  function automatic logic [NB_MAX-1:0] col_onehot(input logic [COL_W-1:0] col);
    return NB_MAX'(1) << col;
  endfunction

  function automatic logic row_bit(input logic [MB_MAX-1:0] bits, input logic [ROW_W-1:0] row);
    return |(bits & row_onehot(row));
  endfunction

  function automatic logic col_bit(input logic [NB_MAX-1:0] bits, input logic [COL_W-1:0] col);
    return |(bits & col_onehot(col));
  endfunction

  function automatic logic [RowCountW-1:0] count_of(input logic [MB_MAX-1:0][RowCountW-1:0] counts,
                                                    input logic [ROW_W-1:0] row);
    logic [RowCountW-1:0] value;
    value = '0;
    for (int r = 0; r < MB_MAX; r++) begin
      value |= counts[r] & {RowCountW{row == ROW_W'(r)}};
    end
    return value;
  endfunction

  // STAGE SETUP
  logic [SLOT_W-1:0] slot_q;
  logic [MB_W-1:0] mb_q;
  logic [COL_W-1:0] n_info_q;
  logic [ITER_W-1:0] cap_q;
  logic build_q;
  logic view_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q   <= '0;
      mb_q     <= '0;
      n_info_q <= '0;
      cap_q    <= '0;
      build_q  <= 1'b0;
    end else begin
      if (start_i) begin
        slot_q   <= slot_i;
        mb_q     <= mb_i;
        n_info_q <= info_cols(geom_i);
        cap_q    <= cap_i;
        build_q  <= 1'b1;
      end else if (view_done) begin
        build_q <= 1'b0;
      end
    end
  end

  // CODE VIEW
  logic [MB_MAX-1:0][RowCountW-1:0] row_count;
  logic view_rd_en;
  logic [GroupW-1:0] view_rd_group;
  logic [BankAddrW-1:0] view_rd_addr;
  logic [COL_W-1:0] view_col;
  logic [SHIFT_W-1:0] view_shift;

  dgn_ms_view #(
      .BANK_DEPTH(GroupEdgesMax)
  ) u_view (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .slot_i        (slot_q),
      .mb_i          (mb_q),
      .n_info_i      (n_info_q),
      .done_o        (view_done),
      .edges_o       (edges_o),
      .row_count_o   (row_count),
      .rd_en_i       (view_rd_en),
      .rd_group_i    (view_rd_group),
      .rd_addr_i     (view_rd_addr),
      .rd_col_o      (view_col),
      .rd_shift_o    (view_shift),
      .ct_req_valid_o(ct_req_valid_o),
      .ct_req_slot_o (ct_req_slot_o),
      .ct_req_col_o  (ct_req_col_o),
      .ct_req_ready_i(ct_req_ready_i),
      .ct_rsp_circs_i(ct_rsp_circs_i)
  );

  assign view_done_o = view_done;

  // DATAPATH EVENTS
  // Write-backs and row commits are registered here, so they free an issue one cycle later
  // than the datapath allows and no input reaches the window select.
  logic wb_valid_q;
  logic [COL_W-1:0] wb_col_q;
  logic row_done_valid_q;
  dgn_ms_row_done_t row_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q       <= 1'b0;
      row_done_valid_q <= 1'b0;
    end else begin
      wb_valid_q       <= wb_valid_i;
      row_done_valid_q <= row_done_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_col_q   <= wb_col_i;
    row_done_q <= row_done_i;
  end

  // SCOREBOARD AND LAST WRITERS
  logic [NB_MAX-1:0] col_pending_q;
  logic [MB_MAX-1:0] row_pending_q;
  logic [MB_MAX-1:0] fresh_q;
  logic [NB_MAX-1:0] writer_valid_q;
  logic [NB_MAX-1:0][ROW_W-1:0] writer_row_q;
  logic [NB_MAX-1:0][SHIFT_W-1:0] writer_shift_q;
  logic [NB_MAX-1:0][POS_W-1:0] writer_pos_q;

  logic row_done_iter;
  assign row_done_iter = row_done_valid_q && (row_done_q.kind == MS_OP_ITER);

  // Issue of this cycle, registered into op_o. An erase op keeps its column pending until
  // its write-back, as a decode op does, but leaves no writer.
  logic issue;
  logic issue_iter;
  logic issue_write;
  dgn_ms_op_t issue_op;
  dgn_ms_writer_t issue_writer;  // what the issued op leaves as the column's writer

  assign issue_writer = '{
          valid: 1'b1,
          row: issue_op.row,
          shift: issue_op.shift,
          pos: issue_op.pos
      };

  // A write-back or commit seen this cycle frees its column or row for this cycle's issue.
  logic [NB_MAX-1:0] wb_mask;
  logic [NB_MAX-1:0] issue_col_mask;
  logic [NB_MAX-1:0] issue_writer_mask;
  logic [MB_MAX-1:0] done_row_mask;
  logic [MB_MAX-1:0] start_row_mask;
  logic [NB_MAX-1:0] col_pending_now;
  logic [MB_MAX-1:0] row_pending_now;

  assign wb_mask = wb_valid_q ? col_onehot(wb_col_q) : '0;
  assign issue_col_mask = issue_write ? col_onehot(issue_op.col) : '0;
  assign issue_writer_mask = issue_iter ? col_onehot(issue_op.col) : '0;
  assign done_row_mask = row_done_iter ? row_onehot(row_done_q.row) : '0;
  assign start_row_mask = (issue_iter && issue_op.row_first) ? row_onehot(issue_op.row) : '0;
  assign col_pending_now = col_pending_q & ~wb_mask;
  assign row_pending_now = row_pending_q & ~done_row_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_pending_q  <= '0;
      row_pending_q  <= '0;
      fresh_q        <= '0;
      writer_valid_q <= '0;
    end else begin
      col_pending_q <= col_pending_now | issue_col_mask;
      row_pending_q <= row_pending_now | start_row_mask;
      if (start_i) begin
        fresh_q        <= '1;
        writer_valid_q <= '0;
      end else begin
        fresh_q        <= fresh_q & ~done_row_mask;
        writer_valid_q <= writer_valid_q | issue_writer_mask;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NB_MAX; c++) begin
      if (issue_writer_mask[c]) begin
        writer_row_q[c]   <= issue_op.row;
        writer_shift_q[c] <= issue_op.shift;
        writer_pos_q[c]   <= issue_op.pos;
      end
    end
  end

  // One read port on the writers, shared by the load stage and the output pass
  logic [COL_W-1:0] writer_rd_col;
  dgn_ms_writer_t writer_rd;
  logic out_active;
  logic [COL_W-1:0] out_col_q;

  assign writer_rd_col = out_active ? out_col_q : view_col;

  // A column without a writer reads as all zero, so shift 0 reaches the datapath.
  always_comb begin
    writer_rd = '0;
    for (int c = 0; c < NB_MAX; c++) begin
      writer_rd |= {writer_valid_q[c], writer_row_q[c], writer_shift_q[c], writer_pos_q[c]}
          & {$bits(dgn_ms_writer_t) {writer_valid_q[c] && (writer_rd_col == COL_W'(c))}};
    end
  end

  // PASS CONTROL
  dgn_ms_op_e pass_kind_q;
  logic pass_start;
  dgn_ms_op_e pass_start_kind;
  logic pass_stop;  // abort at a row boundary
  logic abort_seen_q;
  logic abort_req;
  logic [RowsOutW-1:0] rows_out_q;
  logic single_q;  // a list or erase pass, which ends the decode by itself
  logic list_q;
  logic list_busy_q;
  logic row_gate;

  assign abort_req = abort_i || abort_seen_q;

  // FETCH
  // Rows of a group sit one after the other in its bank, so the fetch walks each bank from
  // address 0 and the running count of fetched edges is the edge-sign address.
  logic fetch_active_q;
  logic [GroupW-1:0] fetch_group_q;
  logic [ROW_W-1:0] fetch_row_q;
  logic [POS_W-1:0] fetch_pos_q;
  logic [BankAddrW-1:0] fetch_addr_q;
  logic [EDGE_W-1:0] fetch_edge_q;
  logic [RowCountW-1:0] fetch_count;
  logic fetch_row_end;
  logic fetch;

  logic load_valid_q;
  logic [ROW_W-1:0] load_row_q;
  logic [POS_W-1:0] load_pos_q;
  logic [EDGE_W-1:0] load_edge_q;
  logic [RowCountW-1:0] load_count_q;

  logic [FillW-1:0] fill_q;

  assign fetch_count = count_of(row_count, fetch_row_q);
  assign fetch_row_end = (RowCountW'(fetch_pos_q) + RowCountW'(1) == fetch_count);
  assign fetch = fetch_active_q && (32'(fill_q) + 32'(load_valid_q) < WINDOW);
  assign view_rd_en = fetch;
  assign view_rd_group = fetch_group_q;
  assign view_rd_addr = fetch_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
      fetch_group_q  <= '0;
      fetch_row_q    <= '0;
      fetch_pos_q    <= '0;
      fetch_addr_q   <= '0;
      fetch_edge_q   <= '0;
    end else if (pass_start) begin
      fetch_active_q <= 1'b1;
      fetch_group_q  <= '0;
      fetch_row_q    <= '0;
      fetch_pos_q    <= '0;
      fetch_addr_q   <= '0;
      fetch_edge_q   <= '0;
    end else if (pass_stop) begin
      fetch_active_q <= 1'b0;
    end else if (fetch) begin
      fetch_edge_q <= fetch_edge_q + EDGE_W'(1);
      fetch_addr_q <= fetch_addr_q + BankAddrW'(1);
      fetch_pos_q  <= fetch_pos_q + POS_W'(1);
      if (fetch_row_end) begin
        fetch_pos_q <= '0;
        if (fetch_row_q + ROW_W'(GROUPS) < ROW_W'(mb_q)) begin
          fetch_row_q <= fetch_row_q + ROW_W'(GROUPS);
        end else begin
          fetch_group_q  <= fetch_group_q + GroupW'(1);
          fetch_row_q    <= ROW_W'(fetch_group_q) + ROW_W'(1);
          fetch_addr_q   <= '0;
          fetch_active_q <= (fetch_group_q != LastGroup);
        end
      end
    end
  end

  // LOAD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= fetch && !pass_stop && !pass_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      load_row_q   <= fetch_row_q;
      load_pos_q   <= fetch_pos_q;
      load_edge_q  <= fetch_edge_q;
      load_count_q <= fetch_count;
    end
  end

  // The entry takes its column's writer and pending bit as of this cycle's issue, and the
  // window keeps both current afterwards.
  dgn_ms_op_t load_op;
  logic load_busy;
  logic load_hit;

  assign load_hit = issue_write && (issue_op.col == view_col);

  always_comb begin
    load_op          = '0;
    load_op.col      = view_col;
    load_op.row      = load_row_q;
    load_op.shift    = view_shift;
    load_op.pos      = load_pos_q;
    load_op.edge_idx = load_edge_q;
    load_op.fresh    = row_bit(fresh_q, load_row_q);
    load_op.writer   = (load_hit && issue_iter) ? issue_writer : writer_rd;
    load_busy        = load_hit || col_bit(col_pending_now, view_col);
  end

  // WINDOW
  // Entries stay in fetch order from slot 0, so the first eligible slot is the lowest position
  // and the head slot names the row being issued.
  dgn_ms_op_t [WINDOW-1:0] entry_q;
  logic [WINDOW-1:0][RowCountW-1:0] entry_count_q;  // edges of the entry's row
  logic [WINDOW-1:0] busy_q;
  logic [WINDOW-1:0] eligible;
  logic [SlotW-1:0] pick;
  logic [ROW_W-1:0] head_row;
  logic row_open_q;
  logic [RowCountW-1:0] row_left_q;
  logic can_issue;

  assign head_row = entry_q[0].row;

  for (genvar i = 0; i < WINDOW; i++) begin : g_eligible
    logic in_row;
    logic col_ready;
    logic writer_ready;

    assign in_row = (32'(fill_q) > i) && (entry_q[i].row == head_row);
    assign col_ready = !busy_q[i] || (wb_valid_q && (wb_col_q == entry_q[i].col));
    assign writer_ready = !entry_q[i].writer.valid || !row_bit(
        row_pending_now, entry_q[i].writer.row
    );
    assign eligible[i] = in_row && col_ready && writer_ready;
  end

  always_comb begin
    pick = '0;
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (eligible[i]) begin
        pick = SlotW'(i);
      end
    end
  end

  // A new row starts only when it is not pending itself, and never once an abort is seen. A
  // list pass runs its rows one at a time, each after the datapath has listed the last.
  assign row_gate = list_q && ((rows_out_q != '0) || list_busy_q);
  assign can_issue = (state_q == SEQ_PASS) && (fill_q != '0) && (row_open_q || (!row_bit(
      row_pending_now, head_row
  ) && !abort_req && !row_gate));
  assign issue = can_issue && (|eligible);
  assign issue_iter = issue && (pass_kind_q == MS_OP_ITER);
  assign issue_write = issue && (pass_kind_q inside {MS_OP_ITER, MS_OP_ERASE});
  assign pass_stop = (state_q == SEQ_PASS) && abort_req && !row_open_q;

  always_comb begin
    issue_op = entry_q[pick];
    issue_op.kind = pass_kind_q;
    issue_op.row_first = !row_open_q;
    issue_op.row_last = row_open_q ?
        (row_left_q == RowCountW'(1)) : (entry_count_q[0] == RowCountW'(1));
  end

  // Issue removes its slot and the entries behind it move up; the load joins at the end.
  dgn_ms_op_t [WINDOW-1:0] entry_upd;
  logic [WINDOW-1:0] busy_upd;
  logic [FillW-1:0] fill_after;

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      entry_upd[i] = entry_q[i];
      busy_upd[i]  = busy_q[i];
      if (issue_write && (entry_q[i].col == issue_op.col)) begin
        if (issue_iter) begin
          entry_upd[i].writer = issue_writer;
        end
        busy_upd[i] = 1'b1;
      end else if (wb_valid_q && (wb_col_q == entry_q[i].col)) begin
        busy_upd[i] = 1'b0;
      end
    end
    fill_after = fill_q - FillW'(issue);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      busy_q <= '0;
    end else if (pass_start || pass_stop) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_after + FillW'(load_valid_q);
      for (int i = 0; i < WINDOW; i++) begin
        if (issue && (i >= 32'(pick)) && (i + 1 < WINDOW)) begin
          busy_q[i] <= busy_upd[i+1];
        end else begin
          busy_q[i] <= busy_upd[i];
        end
      end
      if (load_valid_q) begin
        busy_q[SlotW'(fill_after)] <= load_busy;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WINDOW; i++) begin
      if (issue && (i >= 32'(pick)) && (i + 1 < WINDOW)) begin
        entry_q[i]       <= entry_upd[i+1];
        entry_count_q[i] <= entry_count_q[i+1];
      end else begin
        entry_q[i] <= entry_upd[i];
      end
    end
    if (load_valid_q) begin
      entry_q[SlotW'(fill_after)]       <= load_op;
      entry_count_q[SlotW'(fill_after)] <= load_count_q;
    end
  end

  // ROW TRACKING

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_open_q <= 1'b0;
      row_left_q <= '0;
      rows_out_q <= '0;
    end else begin
      if (issue) begin
        row_open_q <= !issue_op.row_last;
        row_left_q <= (row_open_q ? row_left_q : entry_count_q[0]) - RowCountW'(1);
      end
      rows_out_q <= rows_out_q + RowsOutW'(issue && issue_op.row_last)
                    - RowsOutW'(row_done_valid_q);
    end
  end

  // TERMINATION
  logic [ITER_W-1:0] iter_q;
  logic iter_weight_q;  // some read-time check of the iteration was not zero
  logic [SYND_WEIGHT_W-1:0] check_weight_q;
  logic drained;
  logic finish;
  dgn_ms_result_t finish_result;
  logic at_cap;

  assign drained = (state_q == SEQ_DRAIN) && (rows_out_q == '0) && !(|col_pending_q)
      && !(list_q && list_busy_q);
  assign at_cap  = (iter_q >= cap_q);

  always_comb begin
    pass_start      = 1'b0;
    pass_start_kind = MS_OP_ITER;
    finish          = 1'b0;
    finish_result   = '0;
    if (state_q == SEQ_IDLE && decode_i) begin
      pass_start      = 1'b1;
      pass_start_kind = pass_i;
    end else if (drained) begin
      if (abort_req) begin
        finish                = 1'b1;
        finish_result.aborted = 1'b1;
      end else if (single_q) begin
        finish                    = 1'b1;
        finish_result.synd_weight = check_weight_q;
      end else if (pass_kind_q == MS_OP_ITER) begin
        pass_start = 1'b1;
        if (!iter_weight_q || at_cap) begin
          pass_start_kind = MS_OP_CHECK;
        end
      end else if (check_weight_q == '0) begin
        finish                   = 1'b1;
        finish_result.converged  = 1'b1;
        finish_result.iterations = ITER_COUNT_W'(iter_q);
      end else if (at_cap) begin
        finish                    = 1'b1;
        finish_result.iterations  = ITER_COUNT_W'(iter_q);
        finish_result.synd_weight = check_weight_q;
      end else begin
        pass_start = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_kind_q    <= MS_OP_ITER;
      iter_q         <= '0;
      iter_weight_q  <= 1'b0;
      check_weight_q <= '0;
      abort_seen_q   <= 1'b0;
      single_q       <= 1'b0;
      list_q         <= 1'b0;
      list_busy_q    <= 1'b0;
    end else begin
      list_busy_q <= list_busy_i;
      if (state_q == SEQ_IDLE && decode_i) begin
        single_q <= pass_i != MS_OP_ITER;
        list_q   <= pass_i == MS_OP_CHECK;
      end
      if (pass_start) begin
        pass_kind_q    <= pass_start_kind;
        iter_weight_q  <= 1'b0;
        check_weight_q <= '0;
        if (state_q == SEQ_IDLE) begin
          iter_q <= ITER_W'(1);
        end else if (pass_start_kind == MS_OP_ITER) begin
          iter_q <= iter_q + ITER_W'(1);
        end
      end else if (row_done_valid_q) begin
        if (row_done_q.kind == MS_OP_ITER) begin
          iter_weight_q <= iter_weight_q || (row_done_q.synd_weight != '0);
        end else if (row_done_q.kind == MS_OP_CHECK) begin
          check_weight_q <= check_weight_q + SYND_WEIGHT_W'(row_done_q.synd_weight);
        end
      end
      if (state_q == SEQ_PASS || state_q == SEQ_DRAIN) begin
        abort_seen_q <= abort_req && !finish;
      end else begin
        abort_seen_q <= 1'b0;
      end
    end
  end

  // OUTPUT PASS
  logic out_all_q;
  logic [CreditW-1:0] credits_q;
  logic out_issue;
  logic out_last;
  logic out_stop;

  assign out_active = (state_q == SEQ_OUT);
  assign out_stop = out_active && abort_i;
  assign out_issue = out_active && !abort_i && (credits_q != '0);
  assign out_last = out_all_q ? (out_col_q == ColP0 + COL_W'(mb_q) - COL_W'(1))
                              : (out_col_q == n_info_q - COL_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_all_q <= 1'b0;
      out_col_q <= '0;
    end else if (state_q == SEQ_IDLE && out_pass_i) begin
      out_all_q <= out_all_i;
      out_col_q <= '0;
    end else if (out_issue) begin
      out_col_q <= (out_col_q == n_info_q - COL_W'(1)) ? ColP0 : out_col_q + COL_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CreditsFull;
    end else if (start_i) begin
      credits_q <= CreditsFull;
    end else begin
      credits_q <= credits_q - CreditW'(out_issue) + CreditW'(out_free_i);
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_IDLE;
    end else begin
      unique case (state_q)
        SEQ_IDLE: begin
          if (decode_i) begin
            state_q <= SEQ_PASS;
          end else if (out_pass_i) begin
            state_q <= SEQ_OUT;
          end
        end
        SEQ_PASS: begin
          if (pass_stop || (!fetch_active_q && !load_valid_q && fill_q == '0)) begin
            state_q <= SEQ_DRAIN;
          end
        end
        SEQ_DRAIN: begin
          if (finish) begin
            state_q <= SEQ_IDLE;
          end else if (pass_start) begin
            state_q <= SEQ_PASS;
          end
        end
        SEQ_OUT: begin
          if (out_stop || (out_issue && out_last)) begin
            state_q <= SEQ_IDLE;
          end
        end
      endcase
    end
  end

  // OUTPUTS
  dgn_ms_op_t out_op;

  always_comb begin
    out_op        = '0;
    out_op.kind   = MS_OP_OUT;
    out_op.col    = out_col_q;
    out_op.writer = writer_rd;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_o      <= 1'b0;
      decode_done_o   <= 1'b0;
      out_pass_done_o <= 1'b0;
      result_o        <= '0;
    end else begin
      op_valid_o      <= issue || out_issue;
      decode_done_o   <= finish;
      out_pass_done_o <= out_stop || (out_issue && out_last);
      if (finish) begin
        result_o <= finish_result;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue || out_issue) begin
      op_o <= out_issue ? out_op : issue_op;
    end
  end

  assign busy_o = (build_q && !view_done) || (state_q != SEQ_IDLE);
  assign list_o = list_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The scoreboard's own view of the issued column, independent of the window's copies
  dgn_ms_writer_t writer_at_issue;
  logic head_waits_writer;
  logic [WINDOW-1:0] forward_hit;
  logic data_op;

  always_comb begin
    writer_at_issue = '0;
    for (int c = 0; c < NB_MAX; c++) begin
      if (writer_valid_q[c] && (issue_op.col == COL_W'(c))) begin
        writer_at_issue = '{
            valid: 1'b1,
            row: writer_row_q[c],
            shift: writer_shift_q[c],
            pos: writer_pos_q[c]
        };
      end
    end
  end
  assign head_waits_writer = can_issue && !issue && !busy_q[0] && entry_q[0].writer.valid
      && row_bit(
      row_pending_now, entry_q[0].writer.row
  );
  assign data_op = op_valid_o && (op_o.kind != MS_OP_OUT);

  for (genvar i = 0; i < WINDOW; i++) begin : g_forward_hit
    assign forward_hit[i] = issue_iter && (32'(fill_q) > i) && (SlotW'(i) != pick)
        && (entry_q[i].col == issue_op.col);
  end

  // Issued ops open and close rows in pairs, with exactly the row's edge count in between.
  logic check_open_q;
  logic [ROW_W-1:0] check_row_q;
  logic [RowCountW-1:0] check_ops_q;
  logic [RowCountW-1:0] check_ops;

  assign check_ops = op_o.row_first ? RowCountW'(1) : check_ops_q + RowCountW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_open_q <= 1'b0;
      check_row_q  <= '0;
      check_ops_q  <= '0;
    end else if (data_op) begin
      check_open_q <= !op_o.row_last;
      check_row_q  <= op_o.row;
      check_ops_q  <= check_ops;
    end
  end

  // Cycles since decode_i, against the release bound of a stage that fails at the cap
  int unsigned decode_cycles_q;
  int unsigned release_bound;
  logic decoding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_cycles_q <= 0;
      decoding_q      <= 1'b0;
    end else if (decode_i) begin
      decode_cycles_q <= 0;
      decoding_q      <= 1'b1;
    end else if (decoding_q) begin
      decode_cycles_q <= decode_cycles_q + 1;
      decoding_q      <= !decode_done_o;
    end
  end

  assign release_bound = 32'(cap_q) * 2 * (32'(edges_o) + MS_ROW_BOUND * 32'(mb_q)) + 256;

  // Cycles of a stage with the post-processor, from its decode to the end of the re-decode,
  // without the re-read between the list pass and the erase pass. The re-decode's cap is
  // known from the restart on, and until then the least cap stands in for it.
  int unsigned pp_cycles_q;
  int unsigned pp_bound;
  logic pp_timing_q;
  logic pp_listed_q;  // the stage's list pass has started
  logic pp_reread_q;
  logic pp_redecode_q;
  logic [ITER_W-1:0] stage_cap_q;
  logic [ITER_W-1:0] pp_cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pp_cycles_q   <= 0;
      pp_timing_q   <= 1'b0;
      pp_listed_q   <= 1'b0;
      pp_reread_q   <= 1'b0;
      pp_redecode_q <= 1'b0;
      stage_cap_q   <= '0;
      pp_cap_q      <= '0;
    end else begin
      if (decode_i && (pass_i == MS_OP_ITER) && !pp_listed_q) begin
        pp_cycles_q <= 0;
        pp_timing_q <= 1'b1;
        stage_cap_q <= cap_q;
        pp_cap_q    <= ITER_W'(1);
      end else if (pp_timing_q && !pp_reread_q) begin
        pp_cycles_q <= pp_cycles_q + 1;
      end
      if (decode_i && (pass_i == MS_OP_CHECK)) begin
        pp_listed_q <= 1'b1;
      end
      if (decode_i && pp_listed_q) begin
        pp_reread_q <= 1'b0;
        pp_redecode_q <= pass_i == MS_OP_ITER;
      end
      if (start_i) begin
        pp_cap_q <= cap_i;
        // A second start without a decode between ends the stage that stopped in its re-read.
        if (pp_listed_q && !pp_reread_q) begin
          pp_reread_q <= 1'b1;
        end else begin
          pp_timing_q   <= 1'b0;
          pp_listed_q   <= 1'b0;
          pp_reread_q   <= 1'b0;
          pp_redecode_q <= 1'b0;
        end
      end
      if (decode_done_o && pp_listed_q && (pp_redecode_q || result_o.aborted)) begin
        pp_timing_q   <= 1'b0;
        pp_listed_q   <= 1'b0;
        pp_redecode_q <= 1'b0;
      end
    end
  end

  assign pp_bound = (32'(stage_cap_q) + 32'(pp_cap_q) + 1) * 2
      * (32'(edges_o) + MS_ROW_BOUND * 32'(mb_q)) + 512;

  // The erase pass and the re-decode after it start from fresh rows and no last writers.
  logic rows_fresh;

  always_comb begin
    rows_fresh = 1'b1;
    for (int r = 0; r < MB_MAX; r++) begin
      if ((ROW_W'(r) < ROW_W'(mb_q)) && !fresh_q[r]) begin
        rows_fresh = 1'b0;
      end
    end
  end
`endif

  `DGN_ASSERT_KNOWN(OpValidKnown_A, op_valid_o)
  `DGN_ASSERT_KNOWN(DoneKnown_A, {decode_done_o, out_pass_done_o, view_done_o, busy_o})
  `DGN_ASSERT(OpKnown_A, op_valid_o |-> !$isunknown(op_o))
  `DGN_ASSERT(DecodeWhenReady_A, decode_i |-> view_done_o && (state_q == SEQ_IDLE) && !out_pass_i)
  `DGN_ASSERT(OutPassWhenReady_A, out_pass_i |-> view_done_o && (state_q == SEQ_IDLE))
  `DGN_ASSERT(StartWhenIdle_A, start_i |-> (state_q == SEQ_IDLE))
  `DGN_ASSERT(CapNotZero_A, start_i |-> (cap_i != '0))
  `DGN_ASSERT(WriteBackPending_A, wb_valid_q |-> col_bit(col_pending_q, wb_col_q))
  `DGN_ASSERT(RowDonePending_A, row_done_iter |-> row_bit(row_pending_q, row_done_q.row))
  `DGN_ASSERT(RowDoneExpected_A, row_done_valid_q |-> (rows_out_q != '0))

  // Indices of the compare-selected reads
  `DGN_ASSERT(FetchRowInRange_A, fetch_active_q |-> (fetch_row_q < ROW_W'(mb_q)))
  `DGN_ASSERT(LoadColInRange_A, load_valid_q |-> (int'(view_col) < NB_MAX))
  `DGN_ASSERT(HeadRowInRange_A, (fill_q != '0) |-> (head_row < ROW_W'(mb_q)))
  `DGN_ASSERT(WriteBackColInRange_A, wb_valid_q |-> (int'(wb_col_q) < NB_MAX))
  `DGN_ASSERT(RowDoneRowInRange_A, row_done_valid_q |-> (row_done_q.row < ROW_W'(mb_q)))
  `DGN_ASSERT(OutColInRange_A, out_active |-> (int'(out_col_q) < NB_MAX))
  for (genvar i = 0; i < WINDOW; i++) begin : g_window_assert
    `DGN_ASSERT(
        WriterRowInRange_A,
        ((int'(fill_q) > i) && entry_q[i].writer.valid) |-> (entry_q[i].writer.row < ROW_W'(mb_q)))
  end

  // Scoreboard
  `DGN_ASSERT(IssueColNotPending_A, issue |-> !col_bit(col_pending_now, issue_op.col))
  `DGN_ASSERT(IssueWriterNotPending_A, issue |-> !writer_at_issue.valid || !row_bit(
                                       row_pending_now, writer_at_issue.row))
  `DGN_ASSERT(IssueWriterCurrent_A, issue |-> (issue_op.writer == writer_at_issue))
  `DGN_ASSERT(RowStartNotPending_A, (issue && issue_op.row_first) |-> !row_bit(row_pending_now,
                                                                               issue_op.row))
  `DGN_ASSERT(WindowOrdered_A, issue |-> (issue_op.row == head_row))
  `DGN_ASSERT(HeadCountCurrent_A, issue |-> (entry_count_q[0] == count_of(row_count, head_row)))
  `DGN_ASSERT(FreshCurrent_A, issue |-> (issue_op.fresh == row_bit(fresh_q, head_row)))
  `DGN_ASSERT(FillInRange_A, int'(fill_q) <= WINDOW)

  // Rows of a pass
  `DGN_ASSERT(RowFirstOpensRow_A, data_op |-> (op_o.row_first == !check_open_q))
  `DGN_ASSERT(RowOpsContiguous_A, (data_op && check_open_q) |-> (op_o.row == check_row_q))
  `DGN_ASSERT(RowOpsComplete_A, (data_op && op_o.row_last) |-> (check_ops == count_of(row_count,
                                                                                      op_o.row)))
  `DGN_ASSERT(NoRowOpenAtDone_A, decode_done_o |-> !check_open_q)
  `DGN_ASSERT(ReleaseBound_A, decoding_q |-> (decode_cycles_q <= release_bound))
  `DGN_ASSERT(PostProcessBound_A,
              (pp_timing_q && pp_listed_q && !pp_reread_q) |-> (pp_cycles_q <= pp_bound))

  // Post-processor passes
  `DGN_ASSERT(EraseFromFresh_A, (decode_i && ((pass_i == MS_OP_ERASE) || (pass_kind_q == MS_OP_ERASE)))
                               |-> (rows_fresh && (writer_valid_q == '0)))
  `DGN_ASSERT(PassKindLegal_A, decode_i |-> (pass_i inside {MS_OP_ITER, MS_OP_CHECK, MS_OP_ERASE}))
  `DGN_ASSERT(ListRowsAlone_A, (issue && issue_op.row_first && list_q) |-> (rows_out_q == '0))
  `DGN_ASSERT(EraseNoWriter_A, (issue && (pass_kind_q == MS_OP_ERASE)) |-> !issue_op.writer.valid)
  `DGN_ASSERT(EraseKeepsFresh_A, (pass_kind_q == MS_OP_ERASE) |-> !row_done_iter)

  // Output credits
  `DGN_ASSERT(CreditsInRange_A, credits_q <= CreditsFull)
  `DGN_ASSERT(CreditFreeExpected_A, out_free_i |-> (credits_q != CreditsFull) || out_issue)
  `DGN_ASSERT(OutOpHasCredit_A, out_issue |-> (credits_q != '0))
  `DGN_ASSERT(OutOpShiftZero_A, (op_valid_o && op_o.kind == MS_OP_OUT) |-> (op_o.shift == '0))
  `DGN_ASSERT(OutOpInNoRow_A,
              (op_valid_o && op_o.kind == MS_OP_OUT) |-> !op_o.row_first && !op_o.row_last)

  `DGN_COVER(LaterEdgeFirst_C, issue && (pick != '0))
  `DGN_COVER(RowWaitedOnWriter_C, head_waits_writer)
  `DGN_COVER(WindowForward_C, |forward_hit)
  `DGN_COVER(LoadForward_C, load_valid_q && load_hit)
  `DGN_COVER(CheckPass_C, pass_start && (pass_start_kind == MS_OP_CHECK))
  `DGN_COVER(OutOfCredits_C, out_active && (credits_q == '0))
  `DGN_COVER(AbortInPass_C, pass_stop)
  `DGN_COVER(AbortInListPass_C, pass_stop && list_q)
  `DGN_COVER(AbortInErasePass_C, pass_stop && (pass_kind_q == MS_OP_ERASE))
  `DGN_COVER(ListRowWaits_C, (state_q == SEQ_PASS) && list_q && (fill_q != '0) && !row_open_q
                             && (rows_out_q == '0) && list_busy_q)

endmodule
