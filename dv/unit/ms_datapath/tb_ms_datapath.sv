// Unit testbench of the min-sum pass pipeline against a per-lane model of the fixed-point rules.
module tb_ms_datapath;
  import dgn_pkg::*;

  // MODEL TABLES
  // Written out from the interface so that the check does not share the package constants.
  localparam int Dequant[16] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 11, 13, 14, 15, 15, 15, 15};
  localparam int QuantEdge[16] = '{0, 1, 2, 3, 4, 5, 6, 8, 9, 10, 12, 13, 16, 18, 22, 27};
  localparam int Lanes = 256;
  localparam int Columns = 150;
  localparam int Rows = 20;
  localparam int Edges = 561;
  localparam int RowEdgesMax = 64;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [MS_OFFSET_W-1:0] offset = '0;
  logic op_valid = 1'b0;
  dgn_ms_op_t op = '0;
  logic wb_valid;
  logic [COL_W-1:0] wb_col;
  logic row_done_valid;
  dgn_ms_row_done_t row_done;
  logic out_valid;
  logic [COL_W-1:0] out_col;
  logic [Z-1:0] out_bits;
  logic app_re = 1'b0;
  logic [COL_W-1:0] app_raddr = '0;
  logic [APP_COUNTS_W-1:0] app_rdata;
  logic app_we = 1'b0;
  logic [COL_W-1:0] app_waddr = '0;
  logic [Z*APP_W-1:0] app_wdata = '0;
  logic idle;

  always #5 clk = ~clk;

  dgn_ms_datapath dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .offset_i        (offset),
      .op_valid_i      (op_valid),
      .op_i            (op),
      .wb_valid_o      (wb_valid),
      .wb_col_o        (wb_col),
      .row_done_valid_o(row_done_valid),
      .row_done_o      (row_done),
      .out_valid_o     (out_valid),
      .out_col_o       (out_col),
      .out_bits_o      (out_bits),
      .app_re_i        (app_re),
      .app_raddr_i     (app_raddr),
      .app_rdata_o     (app_rdata),
      .app_we_i        (app_we),
      .app_waddr_i     (app_waddr),
      .app_wdata_i     (app_wdata),
      .idle_o          (idle),
      .list_i          (1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .list_busy_o     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .partial_col_i   ('0),
      .partial_tail_i  ('0)
  );

  // The port returns only the count fields, so the full word is read at the memory.
  logic [Z*APP_W-1:0] app_word;
  assign app_word = dut.u_pass.app_rdata;

  // MODEL STATE
  int q_model[Columns][Lanes];
  bit writer_valid[Columns];
  int writer_row[Columns];
  int writer_shift[Columns];
  int writer_pos[Columns];
  int min1_model[Rows][Lanes];
  int min2_model[Rows][Lanes];
  int pos_model[Rows][Lanes];
  bit sign_model[Rows][Lanes];
  bit es_model[Edges][Lanes];
  bit fresh[Rows];
  int model_offset;

  // Edges of the row in progress
  int row_codes[RowEdgesMax][Lanes];
  int row_positions[RowEdgesMax];
  bit row_signs[RowEdgesMax][Lanes];
  int row_count;
  bit syndrome[Lanes];

  // Code of the current stage
  int stage_cols[$];
  int edge_col[Rows][$];
  int edge_shift[Rows][$];
  int edge_index[Rows][$];

  // Expected events and sequencer view
  int exp_wb_col[$];
  logic [Z-1:0][APP_W-1:0] exp_wb_data[$];
  int exp_out_col[$];
  logic [Z-1:0] exp_out_bits[$];
  dgn_ms_op_e exp_done_kind[$];
  int exp_done_row[$];
  int exp_done_weight[$];
  bit col_pending[Columns];
  bit row_pending[Rows];
  int bubble_percent;
  int errors = 0;
  int checked_events = 0;
  int zero_rows = 0;

  function automatic int sat(input int v);
    if (v > 63) return 63;
    if (v < -63) return -63;
    return v;
  endfunction

  function automatic int quant(input int v);
    int a;
    int code;
    a = (v < 0) ? -v : v;
    code = 0;
    for (int c = 0; c < 16; c++) begin
      if (QuantEdge[c] <= a) code = c;
    end
    return code;
  endfunction

  function automatic int message_magnitude(input int code);
    int m;
    m = Dequant[code] - model_offset;
    return (m < 0) ? 0 : m;
  endfunction

  function automatic int to_int(input logic [APP_W-1:0] v);
    return v[APP_W-1] ? int'(v) - 128 : int'(v);
  endfunction

  // Spec form of the committed state: smallest code, lowest position holding it, smallest
  // code of the other edges, sign product
  task automatic commit_row(input int row);
    for (int i = 0; i < Lanes; i++) begin
      int best;
      int best_pos;
      int second;
      bit sign;
      best = 16;
      best_pos = RowEdgesMax;
      for (int k = 0; k < row_count; k++) begin
        if (row_codes[k][i] < best
            || (row_codes[k][i] == best && row_positions[k] < best_pos)) begin
          best = row_codes[k][i];
          best_pos = row_positions[k];
        end
      end
      second = 15;
      sign   = 1'b0;
      for (int k = 0; k < row_count; k++) begin
        if (row_positions[k] != best_pos && row_codes[k][i] < second) second = row_codes[k][i];
        sign ^= row_signs[k][i];
      end
      min1_model[row][i] = best;
      min2_model[row][i] = second;
      pos_model[row][i]  = best_pos;
      sign_model[row][i] = sign;
    end
    fresh[row] = 1'b0;
  endtask

  // Applies one op to the model and queues the events it must produce
  task automatic model_op(input dgn_ms_op_t o);
    int l[Lanes];
    int l_rot[Lanes];
    int amount;
    int weight;
    logic [Z-1:0][APP_W-1:0] wb_data;
    logic [Z-1:0] bits;

    for (int i = 0; i < Lanes; i++) begin
      int q;
      int r;
      q = q_model[o.col][i];
      r = 0;
      if (o.writer.valid) begin
        int code;
        code = (pos_model[o.writer.row][i] == int'(o.writer.pos))
            ? min2_model[o.writer.row][i] : min1_model[o.writer.row][i];
        r = message_magnitude(code);
        if (sign_model[o.writer.row][i] ^ (q < 0)) r = -r;
      end
      l[i] = sat(q + r);
    end
    amount = (int'(o.shift) - (o.writer.valid ? int'(o.writer.shift) : 0) + 256) % 256;
    for (int i = 0; i < Lanes; i++) begin
      l_rot[i] = l[(i+amount)%Lanes];
      bits[i]  = (l_rot[i] < 0);
    end

    if (o.kind == MS_OP_OUT) begin
      exp_out_col.push_back(int'(o.col));
      exp_out_bits.push_back(bits);
      return;
    end

    if (o.row_first) begin
      row_count = 0;
      for (int i = 0; i < Lanes; i++) syndrome[i] = 1'b0;
    end
    for (int i = 0; i < Lanes; i++) syndrome[i] ^= bits[i];

    if (o.kind == MS_OP_ITER) begin
      for (int i = 0; i < Lanes; i++) begin
        int r_old;
        int qn;
        r_old = 0;
        if (!o.fresh) begin
          int code;
          code = (pos_model[o.row][i] == int'(o.pos)) ? min2_model[o.row][i] : min1_model[o.row][i];
          r_old = message_magnitude(code);
          if (sign_model[o.row][i] ^ es_model[o.edge_idx][i]) r_old = -r_old;
        end
        qn = sat(l_rot[i] - r_old);
        row_codes[row_count][i] = quant(qn);
        row_signs[row_count][i] = (qn < 0);
        es_model[o.edge_idx][i] = (qn < 0);
        q_model[o.col][i] = qn;
        wb_data[i] = APP_W'(qn);
      end
      row_positions[row_count] = int'(o.pos);
      row_count++;
      writer_valid[o.col] = 1'b1;
      writer_row[o.col]   = int'(o.row);
      writer_shift[o.col] = int'(o.shift);
      writer_pos[o.col]   = int'(o.pos);
      exp_wb_col.push_back(int'(o.col));
      exp_wb_data.push_back(wb_data);
    end

    if (o.row_last) begin
      weight = 0;
      for (int i = 0; i < Lanes; i++) begin
        weight += int'(syndrome[i]);
      end
      exp_done_kind.push_back(o.kind);
      exp_done_row.push_back(int'(o.row));
      exp_done_weight.push_back(weight);
      if (weight == 0) zero_rows++;
      if (o.kind == MS_OP_ITER) commit_row(int'(o.row));
    end
  endtask

  // SEQUENCER STAND-IN
  function automatic bit blocked(input dgn_ms_op_t o);
    if (col_pending[o.col]) return 1'b1;
    if (writer_valid[o.col] && row_pending[writer_row[o.col]]) return 1'b1;
    if (o.row_first && row_pending[o.row]) return 1'b1;
    return 1'b0;
  endfunction

  // Checks this cycle's events, which clear pending marks for the next cycle
  task automatic observe();
    if (wb_valid) begin
      checked_events++;
      if (exp_wb_col.size() == 0) begin
        $error("unexpected write-back of column %0d", wb_col);
        errors++;
      end else begin
        int c;
        logic [Z-1:0][APP_W-1:0] d;
        c = exp_wb_col.pop_front();
        d = exp_wb_data.pop_front();
        if (int'(wb_col) != c || dut.u_pass.update_q !== d) begin
          $error("write-back column %0d (expected %0d) data mismatch %0b", wb_col, c,
                 dut.u_pass.update_q !== d);
          errors++;
        end
      end
      col_pending[wb_col] = 1'b0;
    end
    if (out_valid) begin
      checked_events++;
      if (exp_out_col.size() == 0) begin
        $error("unexpected output of column %0d", out_col);
        errors++;
      end else begin
        int c;
        logic [Z-1:0] b;
        c = exp_out_col.pop_front();
        b = exp_out_bits.pop_front();
        if (int'(out_col) != c || out_bits !== b) begin
          $error("output column %0d (expected %0d): bits %h expected %h", out_col, c, out_bits, b);
          errors++;
        end
      end
    end
    if (row_done_valid) begin
      checked_events++;
      if (exp_done_row.size() == 0) begin
        $error("unexpected row done of row %0d", row_done.row);
        errors++;
      end else begin
        dgn_ms_op_e k;
        int r;
        int w;
        bit ok;
        k  = exp_done_kind.pop_front();
        r  = exp_done_row.pop_front();
        w  = exp_done_weight.pop_front();
        ok = (row_done.kind == k) && (int'(row_done.row) == r);
        if (k == MS_OP_ITER) ok = ok && ((row_done.synd_weight == '0) == (w == 0));
        else ok = ok && (int'(row_done.synd_weight) == w);
        if (!ok) begin
          $error("row done %s row %0d weight %0d, expected %s row %0d weight %0d",
                 row_done.kind.name(), row_done.row, row_done.synd_weight, k.name(), r, w);
          errors++;
        end
      end
      if (row_done.kind == MS_OP_ITER) row_pending[row_done.row] = 1'b0;
    end
  endtask

  task automatic issue(input dgn_ms_op_t o);
    // Writer fields of a column without a writer are left random: the datapath must ignore them.
    o.writer.valid = writer_valid[o.col];
    o.writer.row = ROW_W'(writer_valid[o.col] ? writer_row[o.col] : $urandom_range(Rows - 1));
    o.writer.shift = SHIFT_W'(writer_valid[o.col] ? writer_shift[o.col] : $urandom_range(255));
    o.writer.pos = POS_W'(writer_valid[o.col] ? writer_pos[o.col] : $urandom_range(63));
    o.fresh = fresh[o.row];
    op_valid = 1'b1;
    op = o;
    model_op(o);
    if (o.kind == MS_OP_ITER) begin
      col_pending[o.col] = 1'b1;
      if (o.row_first) row_pending[o.row] = 1'b1;
    end
  endtask

  task automatic run_ops(ref dgn_ms_op_t ops[$]);
    while (ops.size() != 0) begin
      @(negedge clk);
      op_valid = 1'b0;
      if (!blocked(ops[0]) && ($urandom_range(99) >= bubble_percent)) begin
        issue(ops.pop_front());
      end
      observe();
    end
  endtask

  task automatic drain();
    do begin
      @(negedge clk);
      op_valid = 1'b0;
      observe();
    end while (!idle);
    if (exp_wb_col.size() != 0 || exp_out_col.size() != 0 || exp_done_row.size() != 0) begin
      $error("events missing after drain: %0d write-backs, %0d outputs, %0d rows",
             exp_wb_col.size(), exp_out_col.size(), exp_done_row.size());
      errors++;
    end
  endtask

  // PASSES
  task automatic row_ops(input dgn_ms_op_e kind, input int row, ref dgn_ms_op_t ops[$]);
    int order[$];
    int n;
    n = edge_col[row].size();
    for (int k = 0; k < n; k++) order.push_back(k);
    order.shuffle();
    for (int j = 0; j < n; j++) begin
      dgn_ms_op_t o;
      int k;
      int pos;
      k   = order[j];
      // Position: rank of the column among the row's edges
      pos = 0;
      for (int m = 0; m < n; m++) begin
        if (edge_col[row][m] < edge_col[row][k]) pos++;
      end
      o = '0;
      o.kind = kind;
      o.col = COL_W'(edge_col[row][k]);
      o.row = ROW_W'(row);
      o.shift = SHIFT_W'(edge_shift[row][k]);
      o.pos = POS_W'(pos);
      o.edge_idx = EDGE_W'(edge_index[row][k]);
      o.row_first = (j == 0);
      o.row_last = (j == n - 1);
      ops.push_back(o);
    end
  endtask

  task automatic iteration(input int rows_per_group);
    dgn_ms_op_t ops[$];
    for (int g = 0; g < GROUPS; g++) begin
      int rows[$];
      for (int j = 0; j < rows_per_group; j++) rows.push_back(g + GROUPS * j);
      rows.shuffle();
      foreach (rows[j]) begin
        if (edge_col[rows[j]].size() != 0) row_ops(MS_OP_ITER, rows[j], ops);
      end
    end
    run_ops(ops);
  endtask

  task automatic check_pass(input int rows_per_group);
    dgn_ms_op_t ops[$];
    for (int r = 0; r < GROUPS * rows_per_group; r++) begin
      if (edge_col[r].size() != 0) row_ops(MS_OP_CHECK, r, ops);
    end
    run_ops(ops);
    drain();
  endtask

  task automatic out_pass();
    dgn_ms_op_t ops[$];
    foreach (stage_cols[j]) begin
      dgn_ms_op_t o;
      o = '0;
      o.kind = MS_OP_OUT;
      o.col = COL_W'(stage_cols[j]);
      ops.push_back(o);
    end
    run_ops(ops);
    drain();
  endtask

  // Direct port: write every column of the stage, then read back through the passes
  // A uniform column holds one value in every lane, so rows see equal checks in all lanes and
  // rows with an even number of negative columns have a zero syndrome.
  task automatic load_columns(input int low, input int high, input bit uniform);
    foreach (stage_cols[j]) begin
      logic [Z*APP_W-1:0] word;
      int column_value;
      column_value = $urandom_range(high, low);
      if ($urandom_range(1)) column_value = -column_value;
      for (int i = 0; i < Lanes; i++) begin
        int v;
        v = $urandom_range(high, low);
        if ($urandom_range(1)) v = -v;
        if (uniform) v = column_value;
        q_model[stage_cols[j]][i] = v;
        word[i*APP_W+:APP_W] = APP_W'(v);
      end
      @(negedge clk);
      app_we = 1'b1;
      app_waddr = COL_W'(stage_cols[j]);
      app_wdata = word;
      observe();
    end
    @(negedge clk);
    app_we = 1'b0;
    observe();
  endtask

  task automatic compare_columns();
    foreach (stage_cols[j]) begin
      @(negedge clk);
      app_re = 1'b1;
      app_raddr = COL_W'(stage_cols[j]);
      observe();
      @(negedge clk);
      app_re = 1'b0;
      observe();
      for (int i = 0; i < Lanes; i++) begin
        if (to_int(app_word[i*APP_W+:APP_W]) != q_model[stage_cols[j]][i]) begin
          $error("column %0d lane %0d holds %0d, expected %0d", stage_cols[j], i, to_int(
                 app_word[i*APP_W+:APP_W]), q_model[stage_cols[j]][i]);
          errors++;
          break;
        end
        if (app_rdata[i*REGION_W+:REGION_W] !== app_word[i*APP_W+:REGION_W]) begin
          $error("column %0d lane %0d reads count field %0d at the port, %0d in the memory",
                 stage_cols[j], i, app_rdata[i*REGION_W+:REGION_W],
                 app_word[i*APP_W+:REGION_W]);
          errors++;
          break;
        end
      end
    end
  endtask

  // One stage: columns with one circulant per group, rows g, g + 4, ... of each group
  task automatic run_stage(input int n_cols, input int rows_per_group, input int iterations,
                           input int low, input int high, input bit uniform);
    int pool[$];
    int edge_pool[$];
    stage_cols.delete();
    for (int c = 0; c < Columns; c++) pool.push_back(c);
    pool.shuffle();
    for (int j = 0; j < n_cols; j++) stage_cols.push_back(pool[j]);
    for (int e = 0; e < Edges; e++) edge_pool.push_back(e);
    edge_pool.shuffle();
    for (int r = 0; r < Rows; r++) begin
      edge_col[r].delete();
      edge_shift[r].delete();
      edge_index[r].delete();
      fresh[r] = 1'b1;
    end
    foreach (stage_cols[j]) begin
      writer_valid[stage_cols[j]] = 1'b0;
      for (int g = 0; g < GROUPS; g++) begin
        int r;
        r = g + GROUPS * $urandom_range(rows_per_group - 1);
        edge_col[r].push_back(stage_cols[j]);
        edge_shift[r].push_back($urandom_range(Lanes - 1));
        edge_index[r].push_back(edge_pool.pop_front());
      end
    end

    model_offset = $urandom_range(15);
    offset = MS_OFFSET_W'(model_offset);
    bubble_percent = $urandom_range(40);
    $display("stage: %0d columns, %0d rows a group, %0d iterations, offset %0d, bubbles %0d%%",
             n_cols, rows_per_group, iterations, model_offset, bubble_percent);

    load_columns(low, high, uniform);
    for (int t = 0; t < iterations; t++) begin
      iteration(rows_per_group);
    end
    drain();
    check_pass(rows_per_group);
    out_pass();
    compare_columns();
  endtask

  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Small rows, some with one edge, across the whole channel range
    run_stage(16, 5, 4, 0, 63, 1'b0);
    // Full rows of 64 edges near saturation, where whole lanes keep code 15
    run_stage(64, 1, 3, 30, 63, 1'b0);
    // Weak channel values, small codes
    run_stage(24, 3, 5, 0, 6, 1'b0);
    // Mixed
    run_stage(40, 2, 3, 0, 63, 1'b0);
    // Uniform columns, zero and nonzero row checks
    run_stage(20, 3, 4, 10, 40, 1'b1);
    run_stage(32, 2, 3, 1, 63, 1'b1);

    if (errors == 0 && checked_events > 0) begin
      $display("PASS tb_ms_datapath: %0d events checked, %0d rows with a zero check",
               checked_events, zero_rows);
    end else begin
      $display("FAIL tb_ms_datapath: %0d errors, %0d events checked", errors, checked_events);
    end
    $finish;
  end

endmodule
