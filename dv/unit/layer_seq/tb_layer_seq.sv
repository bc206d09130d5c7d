// Layer sequencer against a datapath model of fixed latencies and held orders, a code-table
// port and scripted weights.
module tb_layer_seq;
  import dgn_pkg::*;

`ifdef TB_WINDOW
  localparam int unsigned Window = `TB_WINDOW;
`else
  localparam int unsigned Window = 4;
`endif
  localparam int unsigned OutCredits = 4;
  localparam int unsigned RowCountW = POS_W + 1;
  localparam int unsigned Ring = 64;
  localparam int unsigned Timeout = 200000;

  logic clk;
  logic rst_n;
  int   cycle = 0;
  int   errors = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic start;
  logic [SLOT_W-1:0] slot;
  logic [MB_W-1:0] mb_in;
  dgn_geom_t geom;
  logic [ITER_W-1:0] cap_in;
  logic view_done;
  logic decode;
  logic decode_done;
  dgn_ms_result_t result;
  logic out_pass;
  logic out_all;
  logic out_pass_done;
  logic out_free;
  logic abort;
  logic busy;
  logic [EDGE_W:0] edges;
  logic ct_req_valid;
  logic [SLOT_W-1:0] ct_req_slot;
  logic [COL_W-1:0] ct_req_col;
  logic ct_req_ready;
  dgn_col_circs_t ct_rsp_circs;
  logic op_valid;
  dgn_ms_op_t op;
  logic wb_valid;
  logic [COL_W-1:0] wb_col;
  logic row_done_valid;
  dgn_ms_row_done_t row_done;

  dgn_layer_seq #(
      .OUT_CREDITS(OutCredits),
      .WINDOW     (Window)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .start_i         (start),
      .slot_i          (slot),
      .mb_i            (mb_in),
      .geom_i          (geom),
      .cap_i           (cap_in),
      .view_done_o     (view_done),
      .decode_i        (decode),
      .decode_done_o   (decode_done),
      .result_o        (result),
      .out_pass_i      (out_pass),
      .out_all_i       (out_all),
      .out_pass_done_o (out_pass_done),
      .out_free_i      (out_free),
      .abort_i         (abort),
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
      .ct_req_ready_i  (ct_req_ready),
      .ct_rsp_circs_i  (ct_rsp_circs),
      .op_valid_o      (op_valid),
      .op_o            (op),
      .wb_valid_i      (wb_valid),
      .wb_col_i        (wb_col),
      .row_done_valid_i(row_done_valid),
      .row_done_i      (row_done)
  );

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // CODE
  int mb;
  int m;
  int x;
  int n_info;
  int cur_slot;
  int info_row  [KB][GROUPS];  // row index within the group
  int info_shift[KB][GROUPS];

  function automatic dgn_col_circs_t circs_of(int col);
    dgn_col_circs_t c;
    int p;
    int r;
    c = '0;
    if (col < KB) begin
      for (int g = 0; g < GROUPS; g++) begin
        c[g].valid = 1'b1;
        c[g].row   = ROW_W'(GROUPS * info_row[col][g] + g);
        c[g].shift = SHIFT_W'(info_shift[col][g]);
      end
    end else begin
      p = col - KB;
      if (p == 0) begin
        c[0] = '{valid: 1'b1, row: '0, shift: SHIFT_W'(x)};
        r = mb - 1;
        c[r%GROUPS] = '{valid: 1'b1, row: ROW_W'(r), shift: SHIFT_W'(x)};
        c[m%GROUPS] = '{valid: 1'b1, row: ROW_W'(m), shift: '0};
      end else begin
        c[p%GROUPS] = '{valid: 1'b1, row: ROW_W'(p), shift: '0};
        c[(p-1)%GROUPS] = '{valid: 1'b1, row: ROW_W'(p - 1), shift: '0};
      end
    end
    return c;
  endfunction

  // Shapes of the information part
  typedef enum int {
    CODE_RANDOM,
    CODE_CRAFTED,
    CODE_LONE
  } code_shape_e;

  // Expected view: edges of each row in column order
  int row_n[MB_MAX];
  int row_col[MB_MAX][ROW_WEIGHT_MAX];
  int row_shift[MB_MAX][ROW_WEIGHT_MAX];
  int row_seq[MB_MAX];  // rows of a pass in order
  int total_edges;

  task automatic make_code(int new_mb, int new_size, int new_mq, code_shape_e shape);
    int weight[MB_MAX];
    int k;
    dgn_col_circs_t c;
    mb = new_mb;
    geom.size = SIZE_W'(new_size);
    geom.mq = MQ_W'(new_mq);
    geom.pq = PQ_W'($urandom_range(0, PQ_MAX));
    n_info = int'(info_cols(geom));
    // m mod 4 is 1 or 2
    do m = $urandom_range(1, mb - 2); while (m % GROUPS != 1 && m % GROUPS != 2);
    x = $urandom_range(0, Z - 1);
    for (int r = 0; r < MB_MAX; r++) weight[r] = 0;
    for (int col = 0; col < KB; col++) begin
      for (int g = 0; g < GROUPS; g++) begin
        // rows of one group stay under the row weight limit with room for three parity edges
        do k = $urandom_range(0, mb / GROUPS - 1); while (weight[GROUPS*k+g] >= ROW_WEIGHT_MAX - 3);
        if (shape != CODE_RANDOM) begin
          // The last info column ends the last rows of groups 1 and 2 and alone starts the first
          // row of group 3, which the last row of group 2 otherwise hardly touches. That row then
          // waits on its writer while the first edges of the next row are in the window.
          if (col == n_info - 1) k = (g == 3) ? 0 : (g == 0) ? k : mb / GROUPS - 1;
          else if (g == 3 && k == 0) k = 1;
          else if (g == 2 && k == mb / GROUPS - 1) k = 0;
          // The lone shape gives the last row of group 1 that column alone too, so the rows
          // between the two last rows never wait on the first of them.
          else if (shape == CODE_LONE && g == 1 && k == mb / GROUPS - 1) k = 0;
        end
        if (col < n_info) weight[GROUPS*k+g]++;
        info_row[col][g]   = k;
        info_shift[col][g] = $urandom_range(0, Z - 1);
      end
    end
    for (int r = 0; r < MB_MAX; r++) row_n[r] = 0;
    total_edges = 0;
    for (int col = 0; col < KB + mb; col++) begin
      if (col >= n_info && col < KB) continue;
      c = circs_of(col);
      for (int g = 0; g < GROUPS; g++) begin
        if (c[g].valid) begin
          row_col[c[g].row][row_n[c[g].row]]   = col;
          row_shift[c[g].row][row_n[c[g].row]] = int'(c[g].shift);
          row_n[c[g].row]++;
          total_edges++;
        end
      end
    end
    k = 0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int r = g; r < mb; r += GROUPS) begin
        row_seq[k] = r;
        k++;
      end
    end
  endtask

  // CODE TABLE PORT
  int ready_pct = 100;

  always @(posedge clk) begin
    ct_req_ready <= ($urandom_range(1, 100) <= ready_pct);
    if (ct_req_valid && ct_req_ready) begin
      if (int'(ct_req_slot) != cur_slot) fail("code table request names another slot");
      ct_rsp_circs <= circs_of(int'(ct_req_col));
    end else begin
      ct_rsp_circs <= 'x;
    end
  end

  // DATAPATH MODEL
  int wb_lat = 8;
  int row_lat = 4;
  logic ring_wb_valid[Ring];
  int ring_wb_col[Ring];
  logic ring_rd_valid[Ring];
  dgn_ms_row_done_t ring_rd[Ring];
  int in_flight_wb = 0;
  int in_flight_rd = 0;

  // Held orders, drawn per pass. Some write-backs are held until their row has committed and a
  // later row that takes the column has started. The commits of the last row of each group and
  // of one more row are held, each until the sequencer idles with every other write-back in,
  // and the later commits wait behind them.
  int mix_pct = 0;
  bit hold_wb = 1'b0;
  bit hold_rd = 1'b0;
  int held_col[$];
  int held_row[$];
  bit held_done[$];  // the row committed
  bit held_want[$];  // a later row with the column started
  int held_due[$];  // -1 while held
  dgn_ms_row_done_t rd_q[$];
  int rd_due[$];  // -1 while held
  int hold_idle = 20;
  int hold_pos;  // pass order of the held commit
  int hold_lat;  // added commit latency of a pass with held commits
  int last_op_cycle = 0;
  int late_wb = 0;  // write-backs after their row's commit
  int held_rd = 0;  // commits held until idle

  // Directed passes take their held orders from a plan instead of the draw.
  typedef enum int {
    PLAN_RANDOM,
    PLAN_FIRST_ROW,  // commits from the first row of the pass on held until idle
    PLAN_LAST_ROWS,  // commits of the last row of each group held until idle
    PLAN_LOAD  // commit of the last row of group 1 late, write-backs of group 2's last row held
  } hold_plan_e;

  hold_plan_e plan = PLAN_RANDOM;
  hold_plan_e plan_q[$];
  int plan_cycles_q[$];  // idle cycles before a held commit goes, or the late commit's latency
  int late_lat;

  // Model state
  bit col_pending[NB_MAX];
  bit row_pending[MB_MAX];
  bit fresh[MB_MAX];
  dgn_ms_writer_t writer[NB_MAX];

  // Pass tracking
  dgn_ms_op_e exp_kind;
  int exp_iter;
  int seq_idx;
  bit row_open;
  int open_row;
  bit pos_seen[ROW_WEIGHT_MAX];
  int ops_in_row;
  int edge_map[MB_MAX][ROW_WEIGHT_MAX];
  bit edge_used[EDGES_MAX];
  bit map_valid;
  int pass_rows_done;  // row_done events of the current pass delivered
  bit pass_issued;  // every row of the pass issued
  bit iter_nonzero;
  int check_sum;
  bit decoding;
  bit exp_done;
  dgn_ms_result_t exp_result;
  int cap;

  // Scripted weights
  int p_iter_zero = 30;
  int p_check_zero = 50;
  bit abort_mode;
  int abort_at;
  bit abort_on_op = 1'b0;  // abort once the first op is out instead of at abort_at
  int abort_cycle;
  int decode_start;
  int pass_first_cycle;
  dgn_ms_op_e pass_first_kind;
  int iter_cycles_sum;
  int iter_cycles_n;
  int out_of_order = 0;
  int stall_cycles = 0;

  // Output pass tracking
  bit out_running;
  int out_exp_col;
  bit out_exp_all;
  int fifo_count = 0;
  int pop_pct = 50;
  bit out_abort_mode;
  int out_abort_cycle;

  task automatic pass_begin(dgn_ms_op_e kind, int iter);
    int pick;
    exp_kind = kind;
    exp_iter = iter;
    seq_idx = 0;
    row_open = 1'b0;
    pass_rows_done = 0;
    pass_issued = 1'b0;
    iter_nonzero = 1'b0;
    check_sum = 0;
    if (plan_q.size() != 0) begin
      plan = plan_q.pop_front();
      if (plan == PLAN_LOAD) late_lat = plan_cycles_q.pop_front();
      else hold_idle = plan_cycles_q.pop_front();
      hold_wb  = 1'b0;
      hold_rd  = 1'b1;
      hold_pos = (plan == PLAN_FIRST_ROW) ? 0 : mb - 1;  // the last row ends group 3 anyway
      hold_lat = 0;
    end else begin
      plan = PLAN_RANDOM;
      // of the held passes, 2 in 5 hold write-backs, 1 in 5 commits and 2 in 5 both
      pick = $urandom_range(1, 100);
      hold_wb = (pick <= mix_pct) && (pick % 5 != 2);
      hold_rd = (pick <= mix_pct) && (pick % 5 >= 2);
      hold_pos = $urandom_range(0, mb - 1);
      hold_lat = $urandom_range(0, 20);
    end
  endtask

  // Every row_done of the finished pass is in, so the next step is known.
  task automatic pass_end();
    if (exp_kind == MS_OP_ITER) begin
      if (!iter_nonzero || exp_iter == cap) pass_begin(MS_OP_CHECK, exp_iter);
      else pass_begin(MS_OP_ITER, exp_iter + 1);
    end else if (check_sum == 0) begin
      exp_done = 1'b1;
      exp_result = '{
          converged: 1'b1,
          aborted: 1'b0,
          iterations: ITER_COUNT_W'(exp_iter),
          synd_weight: '0
      };
    end else if (exp_iter == cap) begin
      exp_done = 1'b1;
      exp_result = '{
          converged: 1'b0,
          aborted: 1'b0,
          iterations: ITER_COUNT_W'(cap),
          synd_weight: SYND_WEIGHT_W'(check_sum)
      };
    end else begin
      pass_begin(MS_OP_ITER, exp_iter + 1);
    end
  endtask

  function automatic bit rd_held(int idx);
    if (plan == PLAN_LOAD) return 1'b0;
    return idx == hold_pos || (idx + 1) % (mb / GROUPS) == 0;
  endfunction

  function automatic int row_weight(dgn_ms_op_e kind, int iter);
    if (kind == MS_OP_ITER) begin
      return ($urandom_range(1, 100) <= p_iter_zero) ? 0 : $urandom_range(0, 3);
    end
    return ($urandom_range(1, 100) <= p_check_zero) ? 0 : $urandom_range(0, 256);
  endfunction

  // Weights are drawn per pass so that a zero pass is zero in every row.
  bit pass_zero;

  always @(posedge clk) begin
    dgn_ms_row_done_t rd;
    int slot_next;
    bit wb_held;

    // Op of this cycle against the model as it stood before this cycle's events
    if (rst_n && op_valid) begin
      last_op_cycle = cycle;
      if (op.kind == MS_OP_OUT) begin
        if (!out_running) fail("output op outside an output pass");
        if (int'(op.col) != out_exp_col)
          fail($sformatf("output op col %0d, expected %0d", op.col, out_exp_col));
        if (op.shift != '0) fail("output op with a shift");
        if (op.row_first || op.row_last) fail("output op marks a row");
        if (op.writer != writer[op.col]) fail("output op writer differs");
        fifo_count++;
        if (fifo_count > OutCredits) fail("output op without a credit");
        if (out_abort_mode && cycle > out_abort_cycle) fail("output op after abort");
        if (out_exp_col == n_info - 1) out_exp_col = out_exp_all ? KB : -1;
        else out_exp_col++;
        if (out_pass_done != (out_exp_col < 0 || out_exp_col == KB + mb))
          fail("out_pass_done not with the last op");
      end else begin
        if (!decoding) fail("decode op outside a decode");
        if (op.kind != exp_kind)
          fail($sformatf("op kind %0d, expected %0d (iter %0d)", op.kind, exp_kind, exp_iter));
        if (op.row_first) begin
          if (row_open) fail("row_first inside an open row");
          if (seq_idx >= mb) fail("row beyond the pass");
          else if (int'(op.row) != row_seq[seq_idx])
            fail($sformatf("row %0d started, expected %0d", op.row, row_seq[seq_idx]));
          if (row_pending[op.row]) fail("row started while pending");
          if (abort_mode && cycle > abort_cycle) fail("row started after abort");
          if (seq_idx == 0) begin
            if (in_flight_wb != 0 || in_flight_rd != 0)
              fail("pass started before the previous one drained");
            if (pass_first_cycle >= 0 && pass_first_kind == MS_OP_ITER) begin
              iter_cycles_sum += cycle - pass_first_cycle;
              iter_cycles_n++;
            end
            pass_first_cycle = cycle;
            pass_first_kind  = exp_kind;
          end
          for (int i = 0; i < held_col.size(); i++) begin
            if (held_row[i] == int'(op.row)) continue;
            for (int p = 0; p < row_n[op.row]; p++)
            if (row_col[op.row][p] == held_col[i]) held_want[i] = 1'b1;
          end
          row_open   = 1'b1;
          open_row   = int'(op.row);
          ops_in_row = 0;
          for (int p = 0; p < ROW_WEIGHT_MAX; p++) pos_seen[p] = 1'b0;
        end else if (!row_open || int'(op.row) != open_row) begin
          fail("op outside its open row");
        end
        if (int'(op.pos) >= row_n[op.row]) fail("position beyond the row");
        else begin
          if (pos_seen[op.pos]) fail("edge issued twice in a row");
          for (int p = 0; p < int'(op.pos); p++)
          if (!pos_seen[p]) begin
            out_of_order++;
            break;
          end
          pos_seen[op.pos] = 1'b1;
          if (int'(op.col) != row_col[op.row][op.pos])
            fail($sformatf(
                 "row %0d pos %0d col %0d, expected %0d",
                 op.row,
                 op.pos,
                 op.col,
                 row_col[op.row][op.pos]
                 ));
          if (int'(op.shift) != row_shift[op.row][op.pos]) fail("edge shift differs");
          if (int'(op.edge_idx) >= total_edges) fail("edge index beyond E");
          if (!map_valid) begin
            if (edge_used[op.edge_idx]) fail("edge index used twice");
            edge_used[op.edge_idx]   = 1'b1;
            edge_map[op.row][op.pos] = int'(op.edge_idx);
          end else if (edge_map[op.row][op.pos] != int'(op.edge_idx)) begin
            fail("edge index changed between passes");
          end
        end
        if (col_pending[op.col]) fail($sformatf("op to pending column %0d", op.col));
        if (writer[op.col].valid && row_pending[writer[op.col].row])
          fail("op while the writer row is pending");
        if (op.writer != writer[op.col]) fail("op writer differs");
        if (op.fresh != fresh[op.row]) fail("fresh bit differs");
        ops_in_row++;
        if (op.row_last != (ops_in_row == row_n[op.row])) fail("row_last misplaced");
      end
    end

    // Events the design saw this cycle
    if (rst_n && wb_valid) begin
      if (!col_pending[wb_col]) fail("model write-back to an idle column");
      col_pending[wb_col] = 1'b0;
      in_flight_wb--;
    end
    if (rst_n && row_done_valid) begin
      in_flight_rd--;
      if (row_done.kind == MS_OP_ITER) begin
        row_pending[row_done.row] = 1'b0;
        fresh[row_done.row] = 1'b0;
        for (int i = 0; i < held_row.size(); i++)
        if (held_row[i] == int'(row_done.row)) held_done[i] = 1'b1;
        iter_nonzero |= (row_done.synd_weight != '0);
      end else begin
        check_sum += int'(row_done.synd_weight);
      end
      pass_rows_done++;
      if (pass_issued && pass_rows_done == mb && !abort) pass_end();
    end

    // Effects of this cycle's op
    if (rst_n && op_valid && op.kind != MS_OP_OUT) begin
      if (op.kind == MS_OP_ITER) begin
        col_pending[op.col] = 1'b1;
        writer[op.col] = '{valid: 1'b1, row: op.row, shift: op.shift, pos: op.pos};
        if (op.row_first) row_pending[op.row] = 1'b1;
        // a row with a held commit returns its write-backs on time
        if (plan == PLAN_LOAD) wb_held = (int'(op.row) == mb - 2);
        else wb_held = hold_wb && !(hold_rd && rd_held(seq_idx)) && $urandom_range(1, 100) <= 50;
        if (wb_held) begin
          held_col.push_back(int'(op.col));
          held_row.push_back(int'(op.row));
          held_done.push_back(1'b0);
          held_want.push_back(1'b0);
          held_due.push_back(-1);
        end else begin
          slot_next = (cycle + wb_lat) % Ring;
          if (ring_wb_valid[slot_next]) fail("testbench write-back ring collision");
          ring_wb_valid[slot_next] = 1'b1;
          ring_wb_col[slot_next]   = int'(op.col);
        end
        in_flight_wb++;
      end
      if (op.row_last) begin
        row_open = 1'b0;
        if (seq_idx == 0)
          pass_zero = ($urandom_range(
              1, 100
          ) <= (op.kind == MS_OP_ITER ? p_iter_zero : p_check_zero));
        rd.kind = op.kind;
        rd.row = op.row;
        rd.synd_weight = pass_zero ? '0 : ROW_SYND_W'(row_weight(op.kind, exp_iter));
        // one row of a nonzero pass is nonzero for sure
        if (!pass_zero && seq_idx == 0 && rd.synd_weight == '0) rd.synd_weight = ROW_SYND_W'(1);
        if (hold_rd || rd_q.size() != 0) begin
          // commits stay in row order behind the held one
          rd_q.push_back(rd);
          if (hold_rd && rd_held(seq_idx)) rd_due.push_back(-1);
          else if (plan == PLAN_LOAD && int'(op.row) == mb - 3) rd_due.push_back(cycle + late_lat);
          else rd_due.push_back(cycle + row_lat + hold_lat);
        end else begin
          slot_next = (cycle + row_lat) % Ring;
          if (ring_rd_valid[slot_next]) fail("testbench row_done ring collision");
          ring_rd_valid[slot_next] = 1'b1;
          ring_rd[slot_next] = rd;
        end
        in_flight_rd++;
        seq_idx++;
        if (seq_idx == mb) pass_issued = 1'b1;
      end
    end

    // Events of the next cycle
    slot_next = (cycle + 1) % Ring;
    wb_valid <= ring_wb_valid[slot_next];
    wb_col <= COL_W'(ring_wb_col[slot_next]);
    row_done_valid <= ring_rd_valid[slot_next];
    row_done <= ring_rd[slot_next];
    // a held write-back goes a few cycles after both, or once the sequencer idles after the commit
    for (int i = 0; i < held_col.size(); i++) begin
      if (held_due[i] < 0 && held_done[i] && held_want[i])
        held_due[i] = cycle + $urandom_range(0, 6);
      if (held_due[i] < 0 && held_done[i] && cycle - last_op_cycle >= 8) held_due[i] = cycle + 1;
    end
    if (!ring_wb_valid[slot_next]) begin
      for (int i = 0; i < held_col.size(); i++) begin
        if (held_due[i] >= 0 && held_due[i] <= cycle + 1) begin
          wb_valid <= 1'b1;
          wb_col   <= COL_W'(held_col[i]);
          late_wb++;
          held_col.delete(i);
          held_row.delete(i);
          held_done.delete(i);
          held_want.delete(i);
          held_due.delete(i);
          break;
        end
      end
    end
    // a held commit goes once the sequencer idles with every write-back in
    if (rd_q.size() != 0 && rd_due[0] < 0 && in_flight_wb == held_col.size()
        && cycle - last_op_cycle >= hold_idle) begin
      rd_due[0] = cycle + 1;
      held_rd++;
      if (plan == PLAN_RANDOM) hold_idle = $urandom_range(4, 40);
    end
    if (!ring_rd_valid[slot_next] && rd_q.size() != 0 && rd_due[0] >= 0 && rd_due[0] <= cycle + 1)
    begin
      row_done_valid <= 1'b1;
      row_done <= rd_q.pop_front();
      void'(rd_due.pop_front());
    end
    ring_wb_valid[slot_next] = 1'b0;
    ring_rd_valid[slot_next] = 1'b0;

    // Decision FIFO of the shell
    out_free <= 1'b0;
    if (fifo_count > 0 && $urandom_range(1, 100) <= pop_pct) begin
      out_free <= 1'b1;
      fifo_count--;
    end

    if (decode && !view_done) fail("decode before the view is done");
    if (busy && !decoding && !out_running && view_done) fail("busy while idle");
  end

  // STIMULUS
  task automatic new_stage(int new_slot, int new_mb, int new_size, int new_mq, code_shape_e shape);
    int t0;
    int limit;
    // drain the decision FIFO so the credits restart full
    while (fifo_count > 0) @(posedge clk);
    repeat (2) @(negedge clk);
    cur_slot = new_slot;
    make_code(new_mb, new_size, new_mq, shape);
    for (int c = 0; c < NB_MAX; c++) writer[c] = '0;
    for (int r = 0; r < MB_MAX; r++) fresh[r] = 1'b1;
    map_valid = 1'b0;
    for (int e = 0; e < EDGES_MAX; e++) edge_used[e] = 1'b0;
    @(negedge clk);
    start = 1'b1;
    slot = SLOT_W'(new_slot);
    mb_in = MB_W'(mb);
    cap_in = ITER_W'(cap);
    t0 = cycle;
    @(negedge clk);
    start = 1'b0;
    slot  = 'x;
    mb_in = 'x;
    while (!view_done) begin
      @(negedge clk);
      if (cycle - t0 > 5000) begin
        fail("view build hangs");
        return;
      end
    end
    limit = 2 * (n_info + mb) + 16;
    if (ready_pct == 100 && cycle - t0 > limit)
      fail($sformatf("view build took %0d cycles, limit %0d", cycle - t0, limit));
    if (int'(edges) != total_edges) fail($sformatf("E = %0d, expected %0d", edges, total_edges));
  endtask

  task automatic run_decode(bit with_abort);
    int t0;
    int bound;
    @(negedge clk);
    decoding = 1'b1;
    exp_done = 1'b0;
    abort_mode = with_abort;
    abort_cycle = 1 << 30;
    pass_first_cycle = -1;
    if (!map_valid) for (int e = 0; e < EDGES_MAX; e++) edge_used[e] = 1'b0;
    pass_begin(MS_OP_ITER, 1);
    decode = 1'b1;
    t0 = cycle;
    decode_start = cycle;
    @(negedge clk);
    decode = 1'b0;
    while (!decode_done) begin
      if (with_abort && !abort && (abort_on_op ? op_valid : cycle - t0 == abort_at)) begin
        abort = 1'b1;
        abort_cycle = cycle;
      end
      @(negedge clk);
      if (!map_valid && pass_issued) map_valid = 1'b1;
      if (cycle - t0 > Timeout) begin
        fail("decode hangs");
        return;
      end
    end
    bound = cap * 2 * (total_edges + MS_ROW_BOUND * mb) + 256;
    if (with_abort && abort) begin
      if (!result.aborted) fail("abort not reported");
      if (in_flight_wb != 0 || in_flight_rd != 0)
        fail("decode_done before the issued work completed");
      if (row_open) fail("aborted inside a row");
    end else begin
      if (!exp_done) fail("decode_done before the expected end");
      else if (result != exp_result)
        fail($sformatf(
             "result c%0d a%0d it%0d w%0d, expected c%0d it%0d w%0d",
             result.converged,
             result.aborted,
             result.iterations,
             result.synd_weight,
             exp_result.converged,
             exp_result.iterations,
             exp_result.synd_weight
             ));
      if (!result.converged && cycle - t0 > bound) fail("release bound exceeded");
      if (in_flight_wb != 0 || in_flight_rd != 0) fail("decode_done with work in flight");
    end
    abort = 1'b0;
    decoding = 1'b0;
    @(negedge clk);
    if (op_valid) fail("op after decode_done");
  endtask

  task automatic run_out(bit all, bit with_abort);
    int t0;
    @(negedge clk);
    out_running = 1'b1;
    out_exp_col = 0;
    out_exp_all = all;
    out_abort_mode = with_abort;
    out_abort_cycle = 1 << 30;
    out_pass = 1'b1;
    out_all = all;
    t0 = cycle;
    @(negedge clk);
    out_pass = 1'b0;
    out_all  = 1'bx;
    while (!out_pass_done) begin
      if (with_abort && cycle - t0 == 30) begin
        abort = 1'b1;
        out_abort_cycle = cycle;
      end
      @(negedge clk);
      if (cycle - t0 > Timeout) begin
        fail("output pass hangs");
        return;
      end
    end
    // the last op goes through the checker at the next edge
    @(negedge clk);
    if (!with_abort && out_exp_col >= 0 && out_exp_col != KB + mb) fail("output pass ended early");
    if (with_abort && cycle > out_abort_cycle + 4) fail("output pass abort was late");
    abort = 1'b0;
    out_running = 1'b0;
    @(negedge clk);
    if (op_valid) fail("op after the output pass");
  endtask

  // DIRECTED CASES
  // Stage settings shared by the directed cases: the shortest code, prompt write-backs and
  // commits, and no random holds.
  task automatic directed_stage(int new_slot, int new_mq, code_shape_e shape, int new_cap);
    cap = new_cap;
    wb_lat = 2;
    row_lat = 4;
    ready_pct = 100;
    pop_pct = 50;
    p_iter_zero = 0;
    p_check_zero = 0;
    mix_pct = 0;
    new_stage(new_slot, 12, 0, new_mq, shape);
  endtask

  task automatic directed_cases();
    int between;  // edges of the rows between the last rows of groups 1 and 2
    int held_before;

    // ROW START AFTER A NEW BUILD
    // Each column of a pending row still names that row as its writer, or was written since by a
    // row that waited for the commit, so within one build the writer check hides the row check.
    // A build clears the writers. The decode before it is aborted in its first row, and that
    // row's commit is held until the sequencer has idled for longer than a build takes.
    directed_stage(0, 0, CODE_RANDOM, 2);
    plan_q.push_back(PLAN_FIRST_ROW);
    plan_cycles_q.push_back(200);
    held_before = held_rd;
    abort_on_op = 1'b1;
    run_decode(1'b1);
    abort_on_op = 1'b0;
    if (held_rd == held_before) fail("directed abort: no commit held");
    directed_stage(1, 1, CODE_RANDOM, 2);
    run_decode(1'b0);

    // WINDOW ENTRIES OF THE NEXT ROW
    // In the lone code the last row of group 2 shares its one information column with the last
    // row of group 1 and with row 3, the next row of the pass. The first pass holds the commits of
    // the last rows of each group until the window is full, so the entry of row 3 is in the
    // window when the column issues and must take the new writer. The later passes return the
    // commit of the last row of group 1 late, with the write-backs of the last row of group 2
    // held. Its latency steps across the cycles the rows between take, so that in one pass the
    // column issues in the cycle the entry of row 3 loads.
    directed_stage(2, 0, CODE_LONE, 9);
    plan_q.push_back(PLAN_LAST_ROWS);
    plan_cycles_q.push_back(12);
    between = 0;
    for (int r = 2; r < mb - 2; r += GROUPS) between += row_n[r];
    for (int d = -3; d <= 4; d++) begin
      plan_q.push_back(PLAN_LOAD);
      plan_cycles_q.push_back(between + d);
    end
    run_decode(1'b0);
  endtask

  initial begin
    int seed;
    int stages;
    int sizes  [3];
    sizes = '{12, 16, 20};
    start = 1'b0;
    decode = 1'b0;
    out_pass = 1'b0;
    out_all = 1'b0;
    abort = 1'b0;
    slot = '0;
    mb_in = '0;
    geom = '0;
    cap_in = '0;
    cur_slot = 0;
    out_running = 1'b0;
    decoding = 1'b0;
    iter_cycles_sum = 0;
    iter_cycles_n = 0;
    for (int i = 0; i < Ring; i++) begin
      ring_wb_valid[i] = 1'b0;
      ring_rd_valid[i] = 1'b0;
    end
    for (int c = 0; c < NB_MAX; c++) col_pending[c] = 1'b0;
    for (int r = 0; r < MB_MAX; r++) row_pending[r] = 1'b0;
    if (!$value$plusargs("stages=%d", stages)) stages = 40;
    // a falling edge, so that a random start state is reset
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    directed_cases();

    for (int s = 0; s < stages && errors == 0; s++) begin
      int size;
      int mq;
      bit short_code;
      // The first stage takes the largest code. Every other stage is the most shortened one,
      // whose short rows put the last row of a group and the first of the next in the window
      // together.
      short_code = (s % 2 == 1);
      size = (s == 0) ? 7 : short_code ? 0 : $urandom_range(0, 7);
      mq = (s == 0) ? 8 : short_code ? $urandom_range(0, 1) : $urandom_range(0, MQ_MAX);
      cap = (s == 2) ? 63 : $urandom_range(1, 6);
      wb_lat = short_code ? $urandom_range(8, 20) : $urandom_range(2, 14);
      row_lat = short_code ? $urandom_range(4, 16) : $urandom_range(1, 16);
      ready_pct = (s % 3 == 2) ? 60 : 100;
      pop_pct = $urandom_range(10, 90);
      p_iter_zero = (s % 4 == 0) ? 0 : $urandom_range(10, 80);
      p_check_zero = (s % 4 == 0) ? 0 : $urandom_range(20, 80);
      mix_pct = (s % 3 == 0) ? 0 : 80;
      new_stage($urandom_range(0, SLOTS - 1), sizes[short_code?$urandom_range(0, 1
                ) : $urandom_range(0, 2)], size, mq,
                (short_code && (s % 4 == 3)) ? CODE_CRAFTED : CODE_RANDOM);
      if (errors != 0) break;
      for (int d = 0; d < 3; d++) begin
        bit with_abort;
        with_abort = (d == 2) && (s % 2 == 1);
        abort_at   = $urandom_range(1, 3 * total_edges);
        run_decode(with_abort);
        if (errors != 0) break;
        run_out($urandom_range(0, 1), (s % 5 == 3) && (d == 1));
        if (errors != 0) break;
      end
      if (errors != 0) break;
    end

    $display("window %0d: %0d stages, %0d out-of-order issues, mean ITER pass %0d cycles", Window,
             stages, out_of_order, (iter_cycles_n != 0) ? iter_cycles_sum / iter_cycles_n : 0);
    $display("%0d write-backs after their row's commit, %0d commits held until idle", late_wb,
             held_rd);
    if (out_of_order == 0) fail("no edge ever issued ahead of a blocked one");
    if (stages > 2 && late_wb == 0) fail("no write-back after its row's commit");
    if (stages > 2 && held_rd == 0) fail("no commit held until idle");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
