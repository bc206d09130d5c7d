// Checks the layer sequencer's issue order and its release bound against a free code view.
`include "dgn_assert.svh"

module dgn_layer_seq_formal
  import dgn_pkg::*;
#(
    parameter bit PROGRESS = 1'b0,  // datapath at its fixed latency, release bound checked
    parameter int unsigned WINDOW = 4,
    parameter int unsigned MB_SIZE = 0,  // block rows of every stage, 0 for any supported count
    parameter int unsigned ROW_EDGES = ROW_WEIGHT_MAX,  // most edges of one row
    parameter int unsigned CAP = 0,  // iteration cap of every stage, 0 for any cap
    localparam int unsigned RowCountW = POS_W + 1,
    localparam int unsigned CapMax = (CAP != 0) ? CAP : (1 << ITER_W) - 1,
    // Cycle counts up to the largest release bound of this size
    localparam int unsigned MbMax = (MB_SIZE != 0) ? MB_SIZE : MB_MAX,
    localparam int unsigned BoundMax = CapMax * 2 * MbMax * (ROW_EDGES + MS_ROW_BOUND) + 256,
    localparam int unsigned CyclesW = $clog2(BoundMax + 2)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              start_i,
    input logic             [    SLOT_W-1:0] slot_i,
    input logic             [      MB_W-1:0] mb_i,
    input dgn_geom_t                         geom_i,
    input logic             [    ITER_W-1:0] cap_i,
    input logic                              decode_i,
    input logic                              out_pass_i,
    input logic                              out_all_i,
    input logic                              out_free_i,
    input logic                              abort_i,
    input logic                              wb_valid_i,
    input logic             [     COL_W-1:0] wb_col_i,
    input logic                              row_done_valid_i,
    input dgn_ms_row_done_t                  row_done_i,
    input logic             [ROW_SYND_W-1:0] synd_weight_i
);

  // Fixed latency of the datapath from issue to write-back and ITER commit, and to CHECK commit
  localparam int unsigned WbLatency = 4;
  localparam int unsigned CheckLatency = 6;
  // Encoding of the sequencer's states
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StatePass = 2'd1;
  localparam logic [1:0] StateDrain = 2'd2;
  localparam logic [1:0] StateOut = 2'd3;

  logic                   view_done;
  logic                   decode_done;
  dgn_ms_result_t         result;
  logic                   out_pass_done;
  logic                   busy;
  logic [       EDGE_W:0] edges;
  logic                   ct_req_valid;
  logic [     SLOT_W-1:0] ct_req_slot;
  logic [      COL_W-1:0] ct_req_col;
  logic                   op_valid;
  dgn_ms_op_t             op;
  logic                   wb_valid;
  logic [      COL_W-1:0] wb_col;
  logic                   row_done_valid;
  dgn_ms_row_done_t       row_done;

  dgn_layer_seq #(
      .WINDOW(WINDOW)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .slot_i          (slot_i),
      .mb_i            (mb_i),
      .geom_i          (geom_i),
      .cap_i           (cap_i),
      .view_done_o     (view_done),
      .decode_i        (decode_i),
      .decode_done_o   (decode_done),
      .result_o        (result),
      .out_pass_i      (out_pass_i),
      .out_all_i       (out_all_i),
      .out_pass_done_o (out_pass_done),
      .out_free_i      (out_free_i),
      .abort_i         (abort_i),
      .busy_o          (busy),
      .edges_o         (edges),
      .pass_i          (MS_OP_ITER),
      /* verilator lint_off PINCONNECTEMPTY */
      .list_o          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .list_busy_i     (1'b0),
      .ct_req_valid_o  (ct_req_valid),
      .ct_req_slot_o   (ct_req_slot),
      .ct_req_col_o    (ct_req_col),
      .ct_req_ready_i  (1'b1),
      .ct_rsp_circs_i  ('0),
      .op_valid_o      (op_valid),
      .op_o            (op),
      .wb_valid_i      (wb_valid),
      .wb_col_i        (wb_col),
      .row_done_valid_i(row_done_valid),
      .row_done_i      (row_done)
  );

  // The view is a black box with free outputs, read here through the sequencer's own nets.
  logic [MB_MAX-1:0][RowCountW-1:0] row_count;
  logic [COL_W-1:0] view_col;

  assign row_count = u_dut.row_count;
  assign view_col = u_dut.view_col;

  function automatic logic col_bit(input logic [NB_MAX-1:0] bits, input logic [COL_W-1:0] col);
    return |(bits & (NB_MAX'(1) << col));
  endfunction

  function automatic logic row_bit(input logic [MB_MAX-1:0] bits, input logic [ROW_W-1:0] row);
    return |(bits & (MB_MAX'(1) << row));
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

  function automatic logic mb_allowed(input logic [MB_W-1:0] mb);
    return (MB_SIZE != 0) ? (mb == MB_W'(MB_SIZE))
        : ((mb[GROUP_W-1:0] == '0) && (mb >= MB_W'(GROUPS)) && (mb <= MB_W'(MB_MAX)));
  endfunction

  // STAGE REFERENCE
  logic started_q;  // a build was started since reset
  logic start_q;
  logic done_q;
  logic [MB_W-1:0] mb_q;
  logic [ITER_W-1:0] cap_q;
  logic [MB_MAX-1:0][RowCountW-1:0] count_q;
  logic decoding_q;
  logic decoded_q;  // a decode since the last build
  logic out_q;
  logic [2:0] fifo_q;  // output ops not yet freed by the shell

  logic data_op;
  logic out_op;
  logic iter_op;

  assign data_op = op_valid && (op.kind != MS_OP_OUT);
  assign out_op  = op_valid && (op.kind == MS_OP_OUT);
  assign iter_op = op_valid && (op.kind == MS_OP_ITER);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      start_q    <= 1'b0;
      done_q     <= 1'b0;
      mb_q       <= '0;
      cap_q      <= '0;
      count_q    <= '0;
      decoding_q <= 1'b0;
      decoded_q  <= 1'b0;
      out_q      <= 1'b0;
      fifo_q     <= '0;
    end else begin
      started_q <= started_q || start_i;
      start_q   <= start_i;
      done_q    <= view_done;
      count_q   <= row_count;
      if (start_i) begin
        mb_q  <= mb_i;
        cap_q <= cap_i;
      end
      decoding_q <= decode_i || (decoding_q && !decode_done);
      decoded_q  <= !start_i && (decoded_q || decode_i);
      out_q      <= out_pass_i || (out_q && !out_pass_done);
      fifo_q     <= fifo_q + 3'(out_op) - 3'(out_free_i);
    end
  end

  // SCOREBOARD REFERENCE
  logic [NB_MAX-1:0] col_wait_q;  // ITER op issued, write-back not yet returned
  logic [MB_MAX-1:0] row_wait_q;  // first ITER op issued, commit not yet returned
  logic [MB_MAX-1:0] commit_wait_q;  // last op issued, commit not yet returned
  logic [MB_MAX-1:0] commit_check_q;  // that row's ops were CHECK ops
  logic [NB_MAX-1:0] writer_valid_q;
  logic [NB_MAX-1:0][ROW_W-1:0] writer_row_q;

  logic [NB_MAX-1:0] op_col_mask;
  logic [MB_MAX-1:0] op_row_mask;
  logic [NB_MAX-1:0] wb_col_mask;
  logic [MB_MAX-1:0] done_row_mask;

  assign op_col_mask = iter_op ? (NB_MAX'(1) << op.col) : '0;
  assign op_row_mask = data_op ? (MB_MAX'(1) << op.row) : '0;
  assign wb_col_mask = wb_valid ? (NB_MAX'(1) << wb_col) : '0;
  assign done_row_mask = row_done_valid ? (MB_MAX'(1) << row_done.row) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_wait_q     <= '0;
      row_wait_q     <= '0;
      commit_wait_q  <= '0;
      commit_check_q <= '0;
      writer_valid_q <= '0;
    end else begin
      col_wait_q <= (col_wait_q & ~wb_col_mask) | op_col_mask;
      row_wait_q <= (row_wait_q & ~(row_done.kind == MS_OP_ITER ? done_row_mask : '0))
                    | ((iter_op && op.row_first) ? op_row_mask : '0);
      commit_wait_q <= (commit_wait_q & ~done_row_mask) | (op.row_last ? op_row_mask : '0);
      if (data_op && op.row_last) begin
        commit_check_q <= (commit_check_q & ~op_row_mask)
                          | ((op.kind == MS_OP_CHECK) ? op_row_mask : '0);
      end
      if (start_i) begin
        writer_valid_q <= '0;
      end else begin
        writer_valid_q <= writer_valid_q | op_col_mask;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NB_MAX; c++) begin
      if (op_col_mask[c]) begin
        writer_row_q[c] <= op.row;
      end
    end
  end

  logic writer_valid;
  logic [ROW_W-1:0] writer_row;

  always_comb begin
    writer_valid = 1'b0;
    writer_row   = '0;
    for (int c = 0; c < NB_MAX; c++) begin
      if (op.col == COL_W'(c)) begin
        writer_valid = writer_valid_q[c];
        writer_row   = writer_row_q[c];
      end
    end
  end

  // ROW REFERENCE
  logic open_q;
  logic [ROW_W-1:0] open_row_q;
  dgn_ms_op_e open_kind_q;
  logic [RowCountW-1:0] open_ops_q;

  logic [RowCountW-1:0] op_count;
  logic [RowCountW-1:0] ops_after;

  assign op_count = count_of(row_count, op.row);
  assign ops_after = (op.row_first ? '0 : open_ops_q) + RowCountW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      open_row_q  <= '0;
      open_kind_q <= MS_OP_ITER;
      open_ops_q  <= '0;
    end else if (data_op) begin
      open_q      <= !op.row_last;
      open_row_q  <= op.row;
      open_kind_q <= op.kind;
      open_ops_q  <= ops_after;
    end
  end

  // RELEASE BOUND
  logic [CyclesW-1:0] cycles_q;
  logic [31:0] release_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
    end else if (decode_i) begin
      cycles_q <= '0;
    end else if (decoding_q && !decode_done && (cycles_q != '1)) begin
      cycles_q <= cycles_q + CyclesW'(1);
    end
  end

  // The decode's cycles are its ops and its stalls. Each stall is charged to the next row to
  // close, or to the release after the last one.
  logic [CyclesW-1:0] ops_q;  // data ops since decode_i
  logic [CyclesW-1:0] closed_q;  // rows closed since decode_i
  logic [CyclesW-1:0] stall_q;  // cycles without an op since the last row closed
  logic [CyclesW-1:0] prev_ops_q;  // ops of the passes before this one
  logic [CyclesW-1:0] prev_closed_q;
  logic [ITER_W:0] passes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ops_q         <= '0;
      closed_q      <= '0;
      stall_q       <= '0;
      prev_ops_q    <= '0;
      prev_closed_q <= '0;
      passes_q      <= '0;
    end else if (decode_i) begin
      ops_q         <= '0;
      closed_q      <= '0;
      stall_q       <= '0;
      prev_ops_q    <= '0;
      prev_closed_q <= '0;
      passes_q      <= (ITER_W + 1)'(1);
    end else if (decoding_q && !decode_done) begin
      ops_q    <= ops_q + CyclesW'(data_op);
      closed_q <= closed_q + CyclesW'(data_op && op.row_last);
      if (data_op && op.row_last) begin
        stall_q <= '0;
      end else if (!data_op && (stall_q != '1)) begin
        stall_q <= stall_q + CyclesW'(1);
      end
      if (u_dut.pass_start) begin
        prev_ops_q    <= ops_q;
        prev_closed_q <= closed_q;
        passes_q      <= passes_q + (ITER_W + 1)'(1);
      end
    end
  end

  // A fixed cap and row count are folded into the bound, which keeps multipliers out of the proof.
  assign release_bound = ((CAP != 0) ? CAP : 32'(cap_q)) * 2
      * (32'(edges) + MS_ROW_BOUND * ((MB_SIZE != 0) ? MB_SIZE : 32'(mb_q))) + 256;

  // DATAPATH AT ITS FIXED LATENCY
  logic [CheckLatency:1] lat_valid_q;
  dgn_ms_op_t [CheckLatency:1] lat_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_valid_q <= '0;
    end else begin
      lat_valid_q <= {lat_valid_q[CheckLatency-1:1], data_op};
    end
  end

  always_ff @(posedge clk_i) begin
    lat_op_q <= {lat_op_q[CheckLatency-1:1], op};
  end

  logic fixed_wb_valid;
  logic fixed_iter_done;
  logic fixed_check_done;
  dgn_ms_row_done_t fixed_row_done;

  assign fixed_wb_valid = lat_valid_q[WbLatency] && (lat_op_q[WbLatency].kind == MS_OP_ITER);
  assign fixed_iter_done = fixed_wb_valid && lat_op_q[WbLatency].row_last;
  assign fixed_check_done = lat_valid_q[CheckLatency] && lat_op_q[CheckLatency].row_last
      && (lat_op_q[CheckLatency].kind == MS_OP_CHECK);

  always_comb begin
    fixed_row_done = '0;
    fixed_row_done.synd_weight = synd_weight_i;
    if (fixed_iter_done) begin
      fixed_row_done.kind = MS_OP_ITER;
      fixed_row_done.row  = lat_op_q[WbLatency].row;
    end else begin
      fixed_row_done.kind = MS_OP_CHECK;
      fixed_row_done.row  = lat_op_q[CheckLatency].row;
    end
  end

  assign wb_valid       = PROGRESS ? fixed_wb_valid : wb_valid_i;
  assign wb_col         = PROGRESS ? lat_op_q[WbLatency].col : wb_col_i;
  assign row_done_valid = PROGRESS ? (fixed_iter_done || fixed_check_done) : row_done_valid_i;
  assign row_done       = PROGRESS ? fixed_row_done : row_done_i;

  // VIEW READS
  // Columns read so far for the row in the load stage, named by the sequencer's own fetch, whose
  // rows the row properties check
  logic [NB_MAX-1:0] row_cols_q;
  logic [ROW_W-1:0] row_cols_row_q;
  logic [NB_MAX-1:0] load_col_mask;

  assign load_col_mask = NB_MAX'(1) << view_col;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_cols_q     <= '0;
      row_cols_row_q <= '0;
    end else if (u_dut.load_valid_q) begin
      row_cols_q     <= ((u_dut.load_pos_q == '0) ? '0 : row_cols_q) | load_col_mask;
      row_cols_row_q <= u_dut.load_row_q;
    end
  end

  // PROPERTIES
  // No op goes to a column whose ITER write-back is still out
  logic prop_col;
  // No op goes to a column whose last writer row has not committed
  logic prop_writer;
  // A row starts only when it is not pending itself
  logic prop_row_start;
  // Ops of a row are contiguous, and the last closes the row after the row's edge count
  logic prop_row_first;
  logic prop_row_same;
  logic prop_row_last;
  // A stage releases within cap x 2 x (E + 16 MB) + 256 cycles of decode_i
  logic prop_progress;

  assign prop_col = !op_valid || !col_bit(col_wait_q, op.col);
  assign prop_writer = !op_valid || !writer_valid || !row_bit(row_wait_q, writer_row);
  assign prop_row_start = !(data_op && op.row_first) || !row_bit(row_wait_q, op.row);
  assign prop_row_first = !data_op || (op.row_first == !open_q);
  assign prop_row_same = !(data_op && open_q)
      || ((op.row == open_row_q) && (op.kind == open_kind_q));
  assign prop_row_last = !data_op || (op.row_last == (ops_after == op_count));
  assign prop_progress = !decoding_q || (32'(cycles_q) <= release_bound);

  // The RTL's scoreboard assertions, restated on its own nets
  logic prop_issue_col;
  logic prop_issue_writer;
  logic prop_issue_row;

  logic issue_writer_valid;
  logic [ROW_W-1:0] issue_writer_row;

  always_comb begin
    issue_writer_valid = 1'b0;
    issue_writer_row   = '0;
    for (int c = 0; c < NB_MAX; c++) begin
      if (u_dut.issue_op.col == COL_W'(c)) begin
        issue_writer_valid = u_dut.writer_valid_q[c];
        issue_writer_row   = u_dut.writer_row_q[c];
      end
    end
  end

  assign prop_issue_col = !u_dut.issue || !col_bit(u_dut.col_pending_now, u_dut.issue_op.col);
  assign prop_issue_writer = !u_dut.issue || !issue_writer_valid
      || !row_bit(u_dut.row_pending_now, issue_writer_row);
  assign prop_issue_row = !(u_dut.issue && u_dut.issue_op.row_first)
      || !row_bit(u_dut.row_pending_now, u_dut.issue_op.row);

  logic [ROW_W-1:0] now_row;  // open row, counting this cycle's op
  logic [RowCountW-1:0] now_ops;
  dgn_ms_op_e now_kind;

  assign now_row  = data_op ? op.row : open_row_q;
  assign now_ops  = data_op ? ops_after : open_ops_q;
  assign now_kind = data_op ? op.kind : open_kind_q;

  // HELPERS
  // The sequencer's scoreboard, writers, row count and window against the reference. They hold
  // in every reachable state and make the properties inductive.
  logic [NB_MAX-1:0] wb_seen_mask;  // write-back registered in the sequencer this cycle
  logic [MB_MAX-1:0] done_seen_mask;
  logic [MB_MAX-1:0] first_mask;
  logic [$clog2(MB_MAX+1)-1:0] commits_out;
  logic help_col;
  logic help_row;
  logic help_rows_out;
  logic help_writer;
  logic help_open;
  logic help_left;
  logic help_idle;
  logic help_load;
  logic help_stage;
  logic help_pass;
  logic [WINDOW-1:0] help_entry;
  logic [MB_MAX-1:0] pass_rows_q;  // rows closed in this pass

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_rows_q <= '0;
    end else if (u_dut.pass_start) begin
      pass_rows_q <= '0;
    end else if (data_op && op.row_last) begin
      pass_rows_q <= pass_rows_q | op_row_mask;
    end
  end

  // Budget of the release bound
  logic [CyclesW-1:0] pass_ops;  // ops of this pass, from the rows it closed and the open row
  logic [CyclesW-1:0] pass_closed;
  logic help_budget;
  logic help_passes;
  logic help_latency;

  always_comb begin
    pass_ops    = open_q ? CyclesW'(open_ops_q) : '0;
    pass_closed = '0;
    for (int r = 0; r < MB_MAX; r++) begin
      if (pass_rows_q[r]) begin
        pass_ops    = pass_ops + CyclesW'(row_count[r]);
        pass_closed = pass_closed + CyclesW'(1);
      end
    end
  end

  assign help_budget = !decoding_q || decode_done
      || ((32'(cycles_q) <= 32'(ops_q) + MS_ROW_BOUND * 32'(closed_q) + 32'(stall_q))
          && (ops_q == prev_ops_q + pass_ops) && (closed_q == prev_closed_q + pass_closed)
          && (!open_q || (open_ops_q < count_of(row_count, open_row_q)))
          && ((pass_rows_q >> mb_q) == '0)
          && (32'(prev_ops_q) <= 32'(edges) * (32'(passes_q) - 1))
          && (32'(prev_closed_q) <= 32'(mb_q) * (32'(passes_q) - 1)));
  assign help_passes = !decoding_q || decode_done
      || ((u_dut.iter_q != '0) && (u_dut.iter_q <= cap_q) && (passes_q != '0)
          && (32'(passes_q) + 32'(u_dut.pass_kind_q == MS_OP_ITER) <= 2 * 32'(u_dut.iter_q)));

  // With the datapath at its fixed latency, every wait of the scoreboard is an op in its pipeline.
  always_comb begin
    logic [NB_MAX-1:0] cols;
    logic [MB_MAX-1:0] rows;
    cols = '0;
    rows = '0;
    for (int k = 1; k <= CheckLatency; k++) begin
      if (lat_valid_q[k] && (lat_op_q[k].kind == MS_OP_ITER) && (k <= WbLatency)) begin
        cols |= NB_MAX'(1) << lat_op_q[k].col;
        if (lat_op_q[k].row_last) begin
          rows |= MB_MAX'(1) << lat_op_q[k].row;
        end
      end
      if (lat_valid_q[k] && (lat_op_q[k].kind == MS_OP_CHECK) && lat_op_q[k].row_last) begin
        rows |= MB_MAX'(1) << lat_op_q[k].row;
      end
    end
    help_latency = !PROGRESS || ((col_wait_q == cols) && (commit_wait_q == rows));
  end

  // Columns of one row are distinct, so the open row never waits on itself as a writer.
  logic [NB_MAX-1:0] open_cols_q;  // columns issued by the open row
  logic [NB_MAX-1:0] open_cols;
  logic help_distinct;
  logic help_writer_self;

  always_ff @(posedge clk_i) begin
    if (data_op) begin
      open_cols_q <= (op.row_first ? '0 : open_cols_q) | (NB_MAX'(1) << op.col);
    end
  end

  assign open_cols = data_op ? ((op.row_first ? '0 : open_cols_q) | (NB_MAX'(1) << op.col))
                             : open_cols_q;

  // Columns of a row in the window, with the open row's issued ones
  function automatic logic [NB_MAX-1:0] row_cols(input logic [ROW_W-1:0] row);
    logic [NB_MAX-1:0] cols;
    cols = (u_dut.row_open_q && (row == now_row)) ? open_cols : '0;
    for (int i = 0; i < WINDOW; i++) begin
      if ((32'(u_dut.fill_q) > i) && (u_dut.entry_q[i].row == row)) begin
        cols |= NB_MAX'(1) << u_dut.entry_q[i].col;
      end
    end
    return cols;
  endfunction

  logic [NB_MAX-1:0] cols_after;
  logic [ROW_W-1:0] cols_row_after;

  assign cols_after = u_dut.load_valid_q
      ? (((u_dut.load_pos_q == '0) ? '0 : row_cols_q) | load_col_mask) : row_cols_q;
  assign cols_row_after = u_dut.load_valid_q ? u_dut.load_row_q : row_cols_row_q;

  always_comb begin
    help_distinct = 1'b1;
    for (int i = 0; i < WINDOW; i++) begin
      if (32'(u_dut.fill_q) > i) begin
        for (int j = 0; j < i; j++) begin
          help_distinct &= (u_dut.entry_q[j].row != u_dut.entry_q[i].row)
              || (u_dut.entry_q[j].col != u_dut.entry_q[i].col);
        end
        help_distinct &= !(u_dut.row_open_q && (u_dut.entry_q[i].row == now_row)
                           && col_bit(open_cols, u_dut.entry_q[i].col));
      end
    end
    if (u_dut.load_valid_q) begin
      if (u_dut.load_pos_q == '0) begin
        help_distinct &= (row_cols(u_dut.load_row_q) == '0);
      end else begin
        help_distinct &= (row_cols_row_q == u_dut.load_row_q)
            && ((row_cols(u_dut.load_row_q) & ~row_cols_q) == '0);
      end
    end
    if (u_dut.fetch_active_q) begin
      if (u_dut.fetch_pos_q == '0) begin
        help_distinct &= (row_cols(u_dut.fetch_row_q) == '0)
            && !(u_dut.load_valid_q && (u_dut.load_row_q == u_dut.fetch_row_q));
      end else begin
        help_distinct &= (cols_row_after == u_dut.fetch_row_q)
            && ((row_cols(u_dut.fetch_row_q) & ~cols_after) == '0);
      end
    end
  end

  // In the first iteration of a stage every writer is a row of this pass.
  always_comb begin
    help_writer_self = 1'b1;
    if (!decoded_q) begin
      help_writer_self &= (u_dut.writer_valid_q == '0);
    end
    if (((u_dut.state_q == StatePass) || (u_dut.state_q == StateDrain))
        && (u_dut.pass_kind_q == MS_OP_ITER) && (u_dut.iter_q == ITER_W'(1))) begin
      for (int c = 0; c < NB_MAX; c++) begin
        help_writer_self &= !u_dut.writer_valid_q[c]
            || row_bit(pass_rows_q | ((data_op && op.row_last) ? op_row_mask : '0),
                       u_dut.writer_row_q[c])
            || (u_dut.row_open_q && (u_dut.writer_row_q[c] == now_row) && open_cols[c]);
      end
    end
  end

  // Rows sit in the window, the load stage and the fetch in pass order: group by group, and by
  // row within a group.
  function automatic logic [ROW_W-1:0] order(input logic [ROW_W-1:0] row);
    return {row[GROUP_W-1:0], row[ROW_W-1:GROUP_W]};
  endfunction

  logic help_order;
  logic [ROW_W-1:0] tail_order;  // last row in fetch order so far
  logic tail_valid;
  logic [ROW_W-1:0] front_order;  // first row not yet closed
  logic front_valid;

  always_comb begin
    help_order = 1'b1;
    tail_valid = u_dut.row_open_q;
    tail_order = order(now_row);
    for (int i = 0; i < WINDOW; i++) begin
      if (32'(u_dut.fill_q) > i) begin
        help_order &= !tail_valid || (tail_order <= order(u_dut.entry_q[i].row));
        tail_valid = 1'b1;
        tail_order = order(u_dut.entry_q[i].row);
      end
    end
    if (u_dut.load_valid_q) begin
      help_order &= !tail_valid || (tail_order <= order(u_dut.load_row_q));
      tail_valid = 1'b1;
      tail_order = order(u_dut.load_row_q);
    end
    if (u_dut.fetch_active_q) begin
      help_order &= !tail_valid || (tail_order <= order(u_dut.fetch_row_q));
    end
    front_valid = u_dut.row_open_q || (u_dut.fill_q != '0) || u_dut.load_valid_q
        || u_dut.fetch_active_q;
    front_order = u_dut.row_open_q ? order(now_row)
        : (u_dut.fill_q != '0) ? order(u_dut.entry_q[0].row)
        : u_dut.load_valid_q ? order(u_dut.load_row_q) : order(u_dut.fetch_row_q);
  end

  // Rows ahead of the issue were not closed in this pass, and every commit still out belongs to a
  // row closed in it.
  always_comb begin
    help_pass = ((commit_wait_q & ~pass_rows_q) == '0)
        && (!u_dut.load_valid_q || !row_bit(pass_rows_q, u_dut.load_row_q))
        && (!u_dut.fetch_active_q || !row_bit(pass_rows_q, u_dut.fetch_row_q))
        && (!u_dut.row_open_q || !row_bit(pass_rows_q, now_row));
    for (int i = 0; i < WINDOW; i++) begin
      help_pass &= (32'(u_dut.fill_q) <= i) || !row_bit(pass_rows_q, u_dut.entry_q[i].row);
    end
    for (int r = 0; r < MB_MAX; r++) begin
      help_pass &= !pass_rows_q[r] || !front_valid || (order(ROW_W'(r)) < front_order);
    end
  end

  assign wb_seen_mask = u_dut.wb_valid_q ? (NB_MAX'(1) << u_dut.wb_col_q) : '0;
  assign done_seen_mask = (u_dut.row_done_valid_q && (u_dut.row_done_q.kind == MS_OP_ITER))
      ? (MB_MAX'(1) << u_dut.row_done_q.row) : '0;
  assign first_mask = (iter_op && op.row_first) ? op_row_mask : '0;

  always_comb begin
    commits_out = $bits(commits_out)'(data_op && op.row_last)
        + $bits(commits_out)'(u_dut.row_done_valid_q);
    for (int r = 0; r < MB_MAX; r++) begin
      commits_out = commits_out + $bits(commits_out)'(commit_wait_q[r]);
    end
  end

  assign help_col = (u_dut.col_pending_q == (col_wait_q | op_col_mask | wb_seen_mask));
  assign help_row = (u_dut.row_pending_q == (row_wait_q | first_mask | done_seen_mask));
  assign help_rows_out = (u_dut.rows_out_q == commits_out);

  always_comb begin
    help_writer = 1'b1;
    for (int c = 0; c < NB_MAX; c++) begin
      if (u_dut.writer_valid_q[c] != (writer_valid_q[c] || op_col_mask[c])) begin
        help_writer = 1'b0;
      end
      if (u_dut.writer_valid_q[c]
          && (u_dut.writer_row_q[c] != (op_col_mask[c] ? op.row : writer_row_q[c]))) begin
        help_writer = 1'b0;
      end
    end
  end

  assign help_open = (u_dut.row_open_q == (data_op ? !op.row_last : open_q))
      && (!u_dut.row_open_q || ((u_dut.state_q == StatePass) && (u_dut.pass_kind_q == now_kind)
                                && ((u_dut.fill_q == '0) || (u_dut.entry_q[0].row == now_row))))
      && (!data_op || (op.kind == u_dut.pass_kind_q))
      && ((row_wait_q & ~commit_wait_q & ~(open_q ? (MB_MAX'(1) << open_row_q) : '0)) == '0)
      && ((commit_wait_q & ~commit_check_q & ~row_wait_q) == '0)
      && (((commit_wait_q & commit_check_q) == '0) || (u_dut.pass_kind_q == MS_OP_CHECK))
      && ((row_wait_q == '0) || (u_dut.pass_kind_q == MS_OP_ITER))
      && (!open_q || !row_bit(commit_wait_q, open_row_q))
      && (!open_q || (open_kind_q != MS_OP_ITER) || row_bit(row_wait_q, open_row_q));
  // Edges of a row not yet issued, in the window, the load stage and ahead of the fetch
  function automatic logic [RowCountW-1:0] unissued(input logic [ROW_W-1:0] row);
    logic [RowCountW-1:0] edges;
    edges = RowCountW'(u_dut.load_valid_q && (u_dut.load_row_q == row));
    for (int i = 0; i < WINDOW; i++) begin
      edges = edges + RowCountW'((32'(u_dut.fill_q) > i) && (u_dut.entry_q[i].row == row));
    end
    if (u_dut.fetch_active_q && (u_dut.fetch_row_q == row)) begin
      edges = edges + count_of(row_count, row) - RowCountW'(u_dut.fetch_pos_q);
    end
    return edges;
  endfunction

  // Rows in flight other than the open one have every edge still ahead of the issue.
  function automatic logic whole(input logic present, input logic [ROW_W-1:0] row);
    return !present || (u_dut.row_open_q && (row == now_row))
        || (count_of(row_count, row) == unissued(row));
  endfunction

  always_comb begin
    help_left = (!u_dut.row_open_q
                 || ((u_dut.row_left_q + now_ops == count_of(row_count, now_row))
                     && (u_dut.row_left_q == unissued(now_row))))
        && whole(u_dut.load_valid_q, u_dut.load_row_q)
        && whole(u_dut.fetch_active_q, u_dut.fetch_row_q)
        && (!u_dut.fetch_active_q
            || ((RowCountW'(u_dut.fetch_pos_q) < count_of(row_count, u_dut.fetch_row_q))
                && (u_dut.fetch_row_q < ROW_W'(mb_q))
                && (u_dut.fetch_row_q[GROUP_W-1:0] == u_dut.fetch_group_q)))
        && (!u_dut.load_valid_q || (u_dut.load_row_q < ROW_W'(mb_q)));
    for (int i = 0; i < WINDOW; i++) begin
      help_left &= whole(32'(u_dut.fill_q) > i, u_dut.entry_q[i].row);
      help_left &= (32'(u_dut.fill_q) <= i) || (u_dut.entry_q[i].row < ROW_W'(mb_q));
    end
  end
  assign help_idle = (((u_dut.state_q != StateIdle) && (u_dut.state_q != StateOut))
                      || ((col_wait_q == '0) && (commit_wait_q == '0) && (row_wait_q == '0)
                          && !open_q && !data_op && !u_dut.wb_valid_q && !u_dut.row_done_valid_q))
      && ((u_dut.state_q == StatePass)
          || ((u_dut.fill_q == '0) && !u_dut.fetch_active_q && !u_dut.load_valid_q
              && !u_dut.row_open_q));
  assign help_stage = ((CAP == 0) || !started_q || (32'(cap_q) == CAP))
      && ((u_dut.pass_kind_q == MS_OP_ITER) || (u_dut.pass_kind_q == MS_OP_CHECK))
      && (!op_valid || (op.kind == MS_OP_ITER) || (op.kind == MS_OP_CHECK)
          || (op.kind == MS_OP_OUT))
      && (!started_q || (mb_allowed(mb_q) && (cap_q != '0) && (u_dut.mb_q == mb_q)
                                       && (u_dut.cap_q == cap_q)))
      && ((u_dut.state_q == StateIdle)
                       || (view_done && done_q && !start_q && started_q))
      && (((u_dut.state_q != StatePass) && (u_dut.state_q != StateDrain))
          || (decoding_q && !out_q && !decode_done))
      && ((u_dut.state_q != StateOut) || (out_q && !decoding_q && !out_pass_done));
  assign help_load = (32'(u_dut.fill_q) <= WINDOW)
      && (!u_dut.load_valid_q || (u_dut.load_count_q == count_of(row_count, u_dut.load_row_q)));

  for (genvar i = 0; i < WINDOW; i++) begin : g_help_entry
    logic valid_writer;
    logic [ROW_W-1:0] seq_writer_row;
    always_comb begin
      valid_writer = 1'b0;
      seq_writer_row = '0;
      for (int c = 0; c < NB_MAX; c++) begin
        if (u_dut.entry_q[i].col == COL_W'(c)) begin
          valid_writer = u_dut.writer_valid_q[c];
          seq_writer_row = u_dut.writer_row_q[c];
        end
      end
    end
    assign help_entry[i] = (32'(u_dut.fill_q) <= i)
        || ((int'(u_dut.entry_q[i].col) < NB_MAX)
            && (u_dut.busy_q[i] == col_bit(u_dut.col_pending_q, u_dut.entry_q[i].col))
            && (u_dut.entry_q[i].writer.valid == valid_writer)
            && (!valid_writer || (u_dut.entry_q[i].writer.row == seq_writer_row))
            && (u_dut.entry_count_q[i] == count_of(row_count, u_dut.entry_q[i].row)));
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic f_started_q = 1'b0;
  always_ff @(posedge clk_i) begin
    f_started_q <= 1'b1;
  end

  localparam int unsigned GroupEdgesMax = KB + 2 * ROWS_PER_GROUP_MAX + 1;

  logic [EDGE_W:0] edge_sum;
  logic [GROUPS-1:0][EDGE_W:0] group_edges;


  always_comb begin
    edge_sum = '0;
    group_edges = '0;
    for (int r = 0; r < MB_MAX; r++) begin
      edge_sum = edge_sum + (EDGE_W + 1)'(row_count[r]);
      group_edges[r%GROUPS] = group_edges[r%GROUPS] + (EDGE_W + 1)'(row_count[r]);
    end
  end

  always_comb begin
    if (!f_started_q) begin
      assume (!rst_ni);
    end

    // Stage control as the decoder drives it
    if (start_i) begin
      assume (!decoding_q && !out_q && !decode_i && !out_pass_i && (fifo_q == '0));
      assume (mb_allowed(mb_i));
      assume ((cap_i != '0) && ((CAP == 0) || (32'(cap_i) == CAP)));
    end
    if (decode_i) begin
      assume (view_done && !decoding_q && !out_q && !out_pass_i);
      // The min-sum decoder builds the view for every stage it decodes.
      if (PROGRESS) begin
        assume (!decoded_q);
      end
    end
    if (out_pass_i) begin
      assume (view_done && !decoding_q && !out_q);
    end
    if (out_free_i) begin
      assume (fifo_q != '0);
    end

    // The view: done from some cycle after a start until the next, with fixed row counts
    if (!started_q || start_q) begin
      assume (!view_done);
    end
    if (done_q && !start_q) begin
      assume (view_done && (row_count == count_q));
    end
    if (view_done) begin
      for (int g = 0; g < GROUPS; g++) begin
        assume (32'(group_edges[g]) <= GroupEdgesMax);
      end
      for (int r = 0; r < MB_MAX; r++) begin
        assume ((row_count[r] != '0) == (ROW_W'(r) < ROW_W'(mb_q)));
        assume (32'(row_count[r]) <= ROW_EDGES);
      end
      assume (edges == edge_sum);
    end
    if (u_dut.load_valid_q) begin
      assume (int'(view_col) < NB_MAX);
    end
    if (PROGRESS && u_dut.load_valid_q && (u_dut.load_pos_q != '0)) begin
      assume (!col_bit(row_cols_q, view_col));
    end

    // Write-backs of outstanding ITER ops, commits of rows whose last op has issued
    if (!PROGRESS) begin
      if (wb_valid_i) begin
        assume (col_bit(col_wait_q, wb_col_i));
      end
      if (row_done_valid_i) begin
        assume (row_bit(commit_wait_q, row_done_i.row));
        assume (row_done_i.kind == (row_bit(commit_check_q, row_done_i.row) ? MS_OP_CHECK
                                                                             : MS_OP_ITER));
      end
    end
  end

  // Each property on its own, as the proof engines take them
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      col_f : assert (prop_col);
      writer_f : assert (prop_writer);
      row_start_f : assert (prop_row_start);
      row_first_f : assert (prop_row_first);
      row_same_f : assert (prop_row_same);
      row_last_f : assert (prop_row_last);
      issue_col_f : assert (prop_issue_col);
      issue_writer_f : assert (prop_issue_writer);
      issue_row_f : assert (prop_issue_row);
      // Lemmas
      help_col_f : assert (help_col);
      help_row_f : assert (help_row);
      help_rows_out_f : assert (help_rows_out);
      help_writer_f : assert (help_writer);
      help_open_f : assert (help_open);
      help_left_f : assert (help_left);
      help_idle_f : assert (help_idle);
      help_load_f : assert (help_load);
      help_stage_f : assert (help_stage);
      help_pass_f : assert (help_pass);
      help_order_f : assert (help_order);
      help_entry_f : assert (&help_entry);
      help_latency_f : assert (help_latency);
      if (PROGRESS) begin
        progress_f : assert (prop_progress);
        stall_f : assert (!decoding_q || decode_done || (32'(stall_q) <= MS_ROW_BOUND));
        help_budget_f : assert (help_budget);
        help_passes_f : assert (help_passes);
        help_distinct_f : assert (help_distinct);
        help_writer_self_f : assert (help_writer_self);
      end
    end
  end
`endif

endmodule
