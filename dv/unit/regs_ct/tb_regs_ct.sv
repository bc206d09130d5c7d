// Unit testbench of the register file and the code table, wired as in dgn_top.
module tb_regs_ct;
  import dgn_pkg::*;
  import dgn_code_rom_pkg::*;

  localparam int unsigned ENTRY_W = ROW_IDX_W + SHIFT_W;
  localparam int unsigned MAX_ROWS = 32;  // 3-bit row index, four groups
  localparam int unsigned COLS_MAX = 256;
  localparam int unsigned PORT_COLS = KB + MB_MAX;  // columns a column port may name
  localparam int unsigned CHECK_TIMEOUT = 1000;
  // Code-table read port bounds of the interface specification
  localparam int unsigned APB_WAIT_MAX = 37;  // wait states of a window access
  localparam int unsigned WALK_WAIT_MAX = 33;  // cycles a walk read waits for the port
  localparam int unsigned PORT_LOSS_SPAN = 17;  // one cycle taken from the data path at most
  localparam int unsigned IDLE_WINDOW_WAIT = 4;
  localparam int unsigned PORT_HOLD = 16;  // waiting cycles before the walk or window goes first
  // A lone window access under full load goes first after the hold, never before
  localparam int unsigned LONE_WINDOW_WAIT = IDLE_WINDOW_WAIT + PORT_HOLD;
  localparam int unsigned CANCEL_QUIET = 100;  // cycles checked after a walk cancel

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;

  initial rst_n = 1'b0;  // an edge at time zero, so the resets run before the first clock

  always #5 clk = ~clk;

  // APB
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // ENGINE SIDE STUBS
  dgn_cfg_t cfg;
  logic resume;
  logic stat_clr;
  logic abort_valid;
  logic [CID_W-1:0] abort_cid;
  dgn_eng_status_t eng_status = '0;
  dgn_eng_events_t eng_events = '0;
  dgn_stats_t stats = '0;
  dgn_axi_err_t axi_err = '0;
  logic axi_idle = 1'b1;
  logic irq;

  logic ct_req_valid;
  dgn_ct_req_t ct_req;
  logic ct_rsp_valid;
  dgn_ct_rsp_t ct_rsp;
  dgn_slot_cfg_t [SLOTS-1:0] slot_cfg;
  dgn_slot_status_t [SLOTS-1:0] slot_status;
  logic slot_event;
  logic use_inc_valid = 1'b0;
  logic [1:0] use_inc_slot = '0;
  logic use_dec_valid = 1'b0;
  logic [1:0] use_dec_slot = '0;
  logic bf_plane = 1'b0;
  logic [1:0] bf_slot = '0;
  logic [BF_WORD_W-1:0] bf_word = '0;
  dgn_col_circs_t [BF_LANES-1:0] bf_circs;
  logic ld_req_valid = 1'b0;
  logic [1:0] ld_slot = '0;
  logic [COL_W-1:0] ld_col = '0;
  logic ld_plane = 1'b0;
  logic ld_req_ready;
  dgn_col_circs_t ld_circs;
  logic enc_req_valid = 1'b0;
  logic [1:0] enc_slot = '0;
  logic [COL_W-1:0] enc_col = '0;
  logic enc_req_ready;
  dgn_col_circs_t enc_circs;
  logic ms_req_valid = 1'b0;
  logic [1:0] ms_slot = '0;
  logic [COL_W-1:0] ms_col = '0;
  logic ms_req_ready;
  dgn_col_circs_t ms_circs;

  // DUT
  dgn_regs u_regs (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .paddr_i       (paddr),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (pprot),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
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
      .irq_o         (irq)
  );

  dgn_code_table u_code_table (
      .clk_i          (clk),
      .rst_ni         (rst_n),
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
      .ld_req_valid_i (ld_req_valid),
      .ld_slot_i      (ld_slot),
      .ld_col_i       (ld_col),
      .ld_plane_i     (ld_plane),
      .ld_req_ready_o (ld_req_ready),
      .ld_circs_o     (ld_circs),
      .enc_req_valid_i(enc_req_valid),
      .enc_slot_i     (enc_slot),
      .enc_col_i      (enc_col),
      .enc_req_ready_o(enc_req_ready),
      .enc_circs_o    (enc_circs),
      .ms_req_valid_i (ms_req_valid),
      .ms_slot_i      (ms_slot),
      .ms_col_i       (ms_col),
      .ms_req_ready_o (ms_req_ready),
      .ms_circs_o     (ms_circs),
      .bf_plane_i     (bf_plane),
      .bf_slot_i      (bf_slot),
      .bf_word_i      (bf_word),
      .bf_circs_o     (bf_circs)
  );

  // CHECKING
  int errors = 0;
  int checks = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // PULSE MONITORS
  int n_abort = 0;
  int n_resume = 0;
  int n_stat_clr = 0;
  int n_en_rise = 0;
  int n_slot_event = 0;
  logic [CID_W-1:0] last_abort_cid;

  always @(posedge clk) begin
    if (rst_n) begin
      if (abort_valid) begin
        n_abort++;
        last_abort_cid = abort_cid;
      end
      if (resume) n_resume++;
      if (stat_clr) n_stat_clr++;
      if (cfg.en_rise) n_en_rise++;
      if (slot_event) n_slot_event++;
    end
  end

  // APB DRIVER
  int last_waits;  // wait states of the last access
  // Inputs change at the falling edge, so the design samples them at the next rising edge.
  task automatic apb_access(input logic [APB_ADDR_W-1:0] addr, input bit write,
                            input logic [31:0] data, input logic [3:0] strb,
                            output logic [31:0] rdata, output bit err);
    int waits;
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = addr;
    pwrite  = write;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      @(negedge clk);
      waits++;
      if (waits > 4 * APB_WAIT_MAX) begin
        $fatal(1, "APB access to %h never completed", addr);
      end
    end
    check(waits <= APB_WAIT_MAX, $sformatf(
          "APB access to %h: %0d wait states, bound %0d", addr, waits, APB_WAIT_MAX));
    last_waits = waits;
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  bit exp_written[SLOTS][KB];  // window column written since reset

  task automatic wr(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data, input bit want_err);
    logic [31:0] rdata;
    bit err;
    apb_access(addr, 1'b1, data, 4'hF, rdata, err);
    check(err == want_err, $sformatf(
          "write %h = %h: PSLVERR %0b, want %0b", addr, data, err, want_err));
    if (!err && addr >= REG_CT_WINDOW && 32'(addr) < 32'(REG_CT_WINDOW) + SLOTS * CT_SLOT_STRIDE)
    begin
      exp_written[(32'(addr) - REG_CT_WINDOW) / CT_SLOT_STRIDE]
                 [((32'(addr) - REG_CT_WINDOW) % CT_SLOT_STRIDE) / 16] = 1'b1;
    end
  endtask

  task automatic rd(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit err;
    apb_access(addr, 1'b0, '0, 4'h0, data, err);
    check(!err, $sformatf("read %h: PSLVERR", addr));
  endtask

  task automatic rd_check(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] want);
    logic [31:0] data;
    rd(addr, data);
    check(data == want, $sformatf("read %h = %h, want %h", addr, data, want));
  endtask

  task automatic rd_err(input logic [APB_ADDR_W-1:0] addr);
    logic [31:0] data;
    bit err;
    apb_access(addr, 1'b0, '0, 4'h0, data, err);
    check(err && data == '0, $sformatf(
          "read %h: PSLVERR %0b data %h, want error and 0", addr, err, data));
  endtask

  task automatic idle_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // EXPECTED CODE TABLE
  int exp_mb[SLOTS];
  int exp_m[SLOTS];
  int exp_x[SLOTS];
  int exp_idx[SLOTS][KB][GROUPS];
  int exp_shift[SLOTS][KB][GROUPS];

  // SLOT_CFG resets to 0 and the table to unknown contents with no column written.
  function automatic void expect_reset_table();
    for (int s = 0; s < SLOTS; s++) begin
      exp_mb[s] = 0;
      exp_m[s]  = 0;
      exp_x[s]  = 0;
      for (int c = 0; c < KB; c++) exp_written[s][c] = 1'b0;
    end
  endfunction

  // The state that the default load below leaves: MB 12, 16 and 20, and slot 3 all zero
  function automatic void expect_default_table();
    for (int s = 0; s < SLOTS; s++) begin
      exp_mb[s] = (s < DEFAULT_SLOTS) ? int'(DEFAULT_CFG[s].mb) : 0;
      exp_m[s]  = (s < DEFAULT_SLOTS) ? int'(DEFAULT_CFG[s].m) : 0;
      exp_x[s]  = (s < DEFAULT_SLOTS) ? int'(DEFAULT_CFG[s].x) : 0;
      for (int c = 0; c < KB; c++) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (s < DEFAULT_SLOTS) begin
            exp_idx[s][c][g]   = int'(DEFAULT_TABLE[s][c][g][ENTRY_W-1:SHIFT_W]);
            exp_shift[s][c][g] = int'(DEFAULT_TABLE[s][c][g][SHIFT_W-1:0]);
          end else begin
            exp_idx[s][c][g]   = 0;
            exp_shift[s][c][g] = 0;
          end
        end
      end
    end
  endfunction

  // Base matrix entry of row r, column c: shift, or -1 where the block is zero.
  function automatic int base_entry(input int s, input int r, input int c);
    int j;
    if (c < KB) begin
      if (exp_idx[s][c][r%GROUPS] * GROUPS + r % GROUPS == r) return exp_shift[s][c][r%GROUPS];
      return -1;
    end
    j = c - KB;
    if (j >= exp_mb[s]) return -1;
    if (j == 0) begin
      if (r == exp_m[s]) return 0;
      if (r == 0 || r == exp_mb[s] - 1) return exp_x[s];
      return -1;
    end
    if (r == j - 1 || r == j) return 0;
    return -1;
  endfunction

  // Circulants of one column sorted into the lanes of their row groups
  function automatic dgn_col_circs_t expected_circs(input int s, input int c);
    dgn_col_circs_t circs;
    int e;
    circs = '0;
    for (int r = 0; r < MAX_ROWS; r++) begin
      e = base_entry(s, r, c);
      if (e >= 0) begin
        circs[r%GROUPS].valid = 1'b1;
        circs[r%GROUPS].row   = ROW_W'(r);
        circs[r%GROUPS].shift = SHIFT_W'(e);
      end
    end
    return circs;
  endfunction

  // Outcome of the enable check, from the whole base matrix
  function automatic dgn_slot_err_e expected_check(input int s);
    int weight;
    int mb;
    int m;
    mb = exp_mb[s];
    m  = exp_m[s];
    for (int c = 0; c < KB; c++) begin
      if (!exp_written[s][c]) return SLOT_ERR_UNWRITTEN;
    end
    if (!(mb == 12 || mb == 16 || mb == 20)) return SLOT_ERR_MB;
    if (m < 1 || m > mb - 2 || !(m % 4 == 1 || m % 4 == 2)) return SLOT_ERR_M;
    for (int c = 0; c < KB; c++) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (exp_idx[s][c][g] * GROUPS + g >= mb) return SLOT_ERR_ROW;
      end
    end
    for (int r = 0; r < mb; r++) begin
      weight = 0;
      for (int c = 0; c < KB + mb; c++) begin
        if (base_entry(s, r, c) >= 0) weight++;
      end
      if (weight > ROW_WEIGHT_MAX) return SLOT_ERR_WEIGHT;
    end
    return SLOT_ERR_NONE;
  endfunction

  // TABLE ACCESS THROUGH APB
  function automatic logic [APB_ADDR_W-1:0] window_addr(input int s, input int c, input int g);
    return APB_ADDR_W'(32'(REG_CT_WINDOW) + 32'(CT_SLOT_STRIDE) * s + 4 * (4 * c + g));
  endfunction

  function automatic logic [31:0] cfg_word(input int mb, input int m, input int x);
    return 32'(mb) | (32'(m) << SLOT_CFG_M_LSB) | (32'(x) << SLOT_CFG_X_LSB);
  endfunction

  function automatic logic [31:0] window_word(input int s, input int c, input int g);
    return 32'(exp_shift[s][c][g]) | (32'(exp_idx[s][c][g]) << SHIFT_W);
  endfunction

  task automatic write_slot(input int s);
    wr(APB_ADDR_W'(REG_SLOT_CFG0 + 4 * s), cfg_word(exp_mb[s], exp_m[s], exp_x[s]), 1'b0);
    for (int c = 0; c < KB; c++) begin
      for (int g = 0; g < GROUPS; g++) begin
        wr(window_addr(s, c, g), 32'(exp_shift[s][c][g]) | (32'(exp_idx[s][c][g]) << SHIFT_W),
           1'b0);
      end
    end
  endtask

  task automatic load_default_table();
    expect_default_table();
    for (int s = 0; s < SLOTS; s++) write_slot(s);
  endtask

  task automatic read_slot(input int s);
    logic [31:0] data;
    rd(APB_ADDR_W'(REG_SLOT_CFG0 + 4 * s), data);
    check(data == cfg_word(exp_mb[s], exp_m[s], exp_x[s]), $sformatf(
          "slot %0d cfg %h, want %h", s, data, cfg_word(exp_mb[s], exp_m[s], exp_x[s])));
    for (int c = 0; c < KB; c++) begin
      for (int g = 0; g < GROUPS; g++) begin
        rd(window_addr(s, c, g), data);
        check(data == (32'(exp_shift[s][c][g]) | (32'(exp_idx[s][c][g]) << SHIFT_W)), $sformatf(
              "slot %0d col %0d group %0d: window %h", s, c, g, data));
      end
    end
  endtask

  task automatic wait_check_done(input int s, input int timeout = CHECK_TIMEOUT);
    int cycles;
    cycles = 0;
    while (slot_status[s].checking) begin
      @(negedge clk);
      cycles++;
      if (cycles > timeout) $fatal(1, "slot %0d check never finished", s);
    end
  endtask

  // Start the enable check and compare its outcome with the expected verdict.
  task automatic enable_slot(input int s);
    dgn_slot_err_e want;
    logic [31:0] data;
    int events;
    want   = expected_check(s);
    events = n_slot_event;
    wr(APB_ADDR_W'(REG_SLOT_CTRL0 + 4 * s), 32'd1, 1'b0);
    rd(APB_ADDR_W'(REG_SLOT_STATUS0 + 4 * s), data);
    check(data[SLOT_CHECKING_BIT] || (n_slot_event != events), $sformatf(
          "slot %0d: CHECKING not seen", s));
    wait_check_done(s);
    idle_cycles(2);
    check(n_slot_event == events + 1, $sformatf(
          "slot %0d: %0d slot events", s, n_slot_event - events));
    rd(APB_ADDR_W'(REG_SLOT_STATUS0 + 4 * s), data);
    check(data[SLOT_ENABLED_BIT] == (want == SLOT_ERR_NONE), $sformatf(
          "slot %0d: ENABLED %0b, want verdict %s", s, data[0], want.name()));
    check(data[SLOT_REJECTED_BIT] == (want != SLOT_ERR_NONE), $sformatf(
          "slot %0d: REJECTED %0b, want verdict %s", s, data[2], want.name()));
    check(data[SLOT_ERR_LSB+:3] == want, $sformatf(
          "slot %0d: ERR %0d, want %0d (%s)", s, data[SLOT_ERR_LSB+:3], want, want.name()));
    rd_check(APB_ADDR_W'(REG_SLOT_CTRL0 + 4 * s), 32'(want == SLOT_ERR_NONE));
  endtask

  task automatic disable_slot(input int s);
    wr(APB_ADDR_W'(REG_SLOT_CTRL0 + 4 * s), 32'd0, 1'b0);
    check(!slot_status[s].enabled && !slot_status[s].checking, $sformatf("slot %0d not disabled", s
          ));
  endtask

  // Random matrix whose info rows all lie below MB
  function automatic void random_code(input int s, input int mb);
    int m;
    exp_mb[s] = mb;
    do m = 1 + int'($urandom_range(mb - 3)); while (!(m % 4 == 1 || m % 4 == 2));
    exp_m[s] = m;
    exp_x[s] = int'($urandom_range(255));
    for (int c = 0; c < KB; c++) begin
      for (int g = 0; g < GROUPS; g++) begin
        exp_idx[s][c][g]   = int'($urandom_range(mb / GROUPS - 1));
        exp_shift[s][c][g] = int'($urandom_range(255));
      end
    end
  endfunction

  // Matrix with a chosen number of group-0 info circulants in row `row`.
  function automatic void weighted_code(input int s, input int mb, input int m, input int row,
                                        input int count);
    int g;
    int rows;
    exp_mb[s] = mb;
    exp_m[s] = m;
    exp_x[s] = 17;
    rows = mb / GROUPS;
    g = row % GROUPS;
    for (int c = 0; c < KB; c++) begin
      for (int h = 0; h < GROUPS; h++) begin
        exp_idx[s][c][h]   = c % rows;
        exp_shift[s][c][h] = (c * 5 + h) % 256;
      end
      // count columns in the row, the rest spread over the other rows of its group
      if (c < count) exp_idx[s][c][g] = row / GROUPS;
      else exp_idx[s][c][g] = (row / GROUPS + 1 + c % (rows - 1)) % rows;
    end
  endfunction

  // READ PORTS AGAINST THE BASE MATRIX
  // The loader fills plane p's copy while the encoder and min-sum ports read beside it at
  // lower priority. Each accepted request is checked in the next cycle.
  task automatic compare_ports(input int s);
    dgn_col_circs_t want;
    for (int p = 0; p < 2; p++) begin
      int ld_next = 0;
      int enc_next = 0;
      int ms_next = 0;
      int ld_taken = -1;
      int enc_taken = -1;
      int ms_taken = -1;
      int ld_stall_seen = 0;
      while (ld_next < PORT_COLS || enc_next < KB || ms_next < PORT_COLS || ld_taken >= 0
             || enc_taken >= 0 || ms_taken >= 0) begin
        @(negedge clk);
        if (ld_taken >= 0) begin
          want = expected_circs(s, ld_taken);
          check(ld_circs == want, $sformatf("slot %0d ld col %0d: %h, want %h", s, ld_taken,
                                            ld_circs, want));
        end
        if (enc_taken >= 0) begin
          want = expected_circs(3 - s, enc_taken);
          check(enc_circs == want, $sformatf("slot %0d enc col %0d: %h, want %h", 3 - s,
                                             enc_taken, enc_circs, want));
        end
        if (ms_taken >= 0) begin
          want = expected_circs(s ^ 1, ms_taken);
          check(ms_circs == want, $sformatf("slot %0d ms col %0d: %h, want %h", s ^ 1, ms_taken,
                                            ms_circs, want));
        end
        ld_req_valid  = (ld_next < PORT_COLS) && ($urandom_range(3) != 0);
        ld_slot       = 2'(s);
        ld_col        = COL_W'(ld_next);
        ld_plane      = 1'(p);
        enc_req_valid = enc_next < KB;
        enc_slot      = 2'(3 - s);
        enc_col       = COL_W'(enc_next);
        ms_req_valid  = ms_next < PORT_COLS;
        ms_slot       = 2'(s ^ 1);
        ms_col        = COL_W'(ms_next);
        #1;
        check(ld_req_ready, "loader request held");
        if (ms_req_valid && !ms_req_ready) ld_stall_seen++;
        ld_taken  = (ld_req_valid && ld_req_ready) ? ld_next : -1;
        enc_taken = (enc_req_valid && enc_req_ready) ? enc_next : -1;
        ms_taken  = (ms_req_valid && ms_req_ready) ? ms_next : -1;
        if (ld_taken >= 0) ld_next++;
        if (enc_taken >= 0) enc_next++;
        if (ms_taken >= 0) ms_next++;
      end
      ld_req_valid  = 1'b0;
      enc_req_valid = 1'b0;
      ms_req_valid  = 1'b0;
      check(ld_stall_seen > 0, "the min-sum port never waited for a higher client");

      for (int w = 0; w < 32; w++) begin
        bf_plane = 1'(p);
        bf_slot  = 2'(s);
        bf_word  = BF_WORD_W'(w);
        @(negedge clk);
        for (int l = 0; l < BF_LANES; l++) begin
          want = expected_circs(s, w * BF_LANES + l);
          check(bf_circs[l] == want, $sformatf("slot %0d plane %0d bf word %0d lane %0d: %h, want %h",
                                               s, p, w, l, bf_circs[l], want));
        end
      end
    end
  endtask

  // RESET
  // The first setup phase goes out together with the reset release.
  task automatic reset_then_access(input logic [APB_ADDR_W-1:0] addr, input bit write,
                                   input logic [31:0] data, output logic [31:0] rdata,
                                   output bit err);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    idle_cycles(3);
    check(!pready && !pslverr && !irq, "PREADY, PSLVERR or irq high in reset");
    rst_n = 1'b1;
    apb_access(addr, write, data, 4'hF, rdata, err);
    expect_reset_table();
  endtask

  // PP_CTRL and its counters, at the offsets of the specification
  localparam logic [APB_ADDR_W-1:0] PP_CTRL_ADDR = 16'h007C;
  localparam logic [APB_ADDR_W-1:0] STAT_PP_RUNS_ADDR = 16'h0118;
  localparam logic [APB_ADDR_W-1:0] STAT_PP_RESCUES_ADDR = 16'h011C;
  localparam int STAT_REGS = 8;  // STAT_DECODES to STAT_PP_RESCUES

  // TESTS
  task automatic test_reset_values();
    rd_check(REG_VERSION, 32'h0001_0003);  // release 1.3, as the register map gives it
    rd_check(REG_CTRL, 32'h0);
    rd_check(REG_STATUS, 32'h1);  // idle
    rd_check(REG_IRQ_STATUS, 32'h0);
    rd_check(REG_IRQ_ENABLE, 32'h0);
    rd_check(REG_IRQ_CLEAR, 32'h0);
    rd_check(REG_SQ_BASE_LO, 32'h0);
    rd_check(REG_SQ_BASE_HI, 32'h0);
    rd_check(REG_SQ_SIZE, 32'h0);
    rd_check(REG_SQ_TAIL, 32'h0);
    rd_check(REG_SQ_HEAD, 32'h0);
    rd_check(REG_CQ_BASE_LO, 32'h0);
    rd_check(REG_CQ_BASE_HI, 32'h0);
    rd_check(REG_CQ_SIZE, 32'h0);
    rd_check(REG_CQ_HEAD, 32'h0);
    rd_check(REG_CQ_TAIL, 32'h0);
    rd_check(REG_ABORT_CID, 32'h0);
    rd_check(REG_ABORT_STATUS, 32'h0);
    rd_check(REG_BF_ITER_CAP, 32'd20);
    rd_check(REG_MS_ITER_CAP, 32'd30);
    rd_check(REG_MS_OFFSET, 32'd2);
    rd_check(REG_BF_SCHED0, 32'(BF_SCHED0_RESET));
    rd_check(REG_BF_SCHED0 + 16'h4, 32'(BF_SCHED1_RESET));
    rd_check(REG_BF_SCHED0 + 16'h8, 32'(BF_SCHED2_RESET));
    rd_check(REG_BF_SCHED0 + 16'hC, 32'(BF_SCHED3_RESET));
    for (int s = 0; s < SLOTS; s++) begin
      rd_check(APB_ADDR_W'(REG_SLOT_CTRL0 + 4 * s), 32'h0);
      rd_check(APB_ADDR_W'(REG_SLOT_STATUS0 + 4 * s), 32'h0);
      rd_check(APB_ADDR_W'(REG_SLOT_CFG0 + 4 * s), cfg_word(exp_mb[s], exp_m[s], exp_x[s]));
    end
    for (int r = 0; r < STAT_REGS; r++) rd_check(APB_ADDR_W'(REG_STAT_DECODES + 4 * r), 32'h0);
    rd_check(PP_CTRL_ADDR, 32'(PP_CAP_RESET) << 8);
    rd_check(REG_ERR_ADDR_LO, 32'h0);
    rd_check(REG_ERR_ADDR_HI, 32'h0);
    rd_check(REG_ERR_INFO, 32'h0);
    rd_check(REG_ERR_COUNT, 32'h0);
    check(cfg.bf_cap == 6'd20 && cfg.ms_cap == 6'd30 && cfg.ms_offset == 4'd2 && !cfg.en,
          "cfg_o reset values");
    check(cfg.pp_wmax == 5'd0 && cfg.pp_cap == 6'd30, $sformatf(
          "cfg_o PP_CTRL after reset: WMAX %0d CAP %0d, want 0 and 30", cfg.pp_wmax, cfg.pp_cap));
    check(cfg.sched == {BF_SCHED3_RESET, BF_SCHED2_RESET, BF_SCHED1_RESET, BF_SCHED0_RESET},
          "cfg_o schedules after reset");

    // No column is written after reset, so an enable is refused without a walk.
    for (int s = 0; s < SLOTS; s++) enable_slot(s);
    check(slot_status[0].err == SLOT_ERR_UNWRITTEN, "enable after reset not refused as unwritten");
    load_default_table();
    for (int s = 0; s < SLOTS; s++) read_slot(s);
  endtask

  task automatic rw_check(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] mask);
    logic [31:0] value;
    value = $urandom;
    if (addr == REG_BF_ITER_CAP || addr == REG_MS_ITER_CAP) value[0] = 1'b1;
    wr(addr, value, 1'b0);
    rd_check(addr, value & mask);
  endtask

  task automatic test_rw_registers();
    logic [31:0] value;
    for (int i = 0; i < 4; i++) begin
      rw_check(REG_IRQ_ENABLE, 32'h1F);
      rw_check(REG_SQ_BASE_LO, 32'hFFFF_FFC0);
      rw_check(REG_SQ_BASE_HI, 32'hFF);
      rw_check(REG_SQ_SIZE, 32'hFFF);
      rw_check(REG_CQ_BASE_LO, 32'hFFFF_FFF0);
      rw_check(REG_CQ_BASE_HI, 32'hFF);
      rw_check(REG_CQ_SIZE, 32'hFFF);
      rw_check(REG_BF_ITER_CAP, 32'h3F);
      rw_check(REG_MS_ITER_CAP, 32'h3F);
      rw_check(REG_MS_OFFSET, 32'hF);
      for (int n = 0; n < BF_SCHEDS; n++) rw_check(APB_ADDR_W'(REG_BF_SCHED0 + 4 * n), 32'hFF_FFFF);
    end

    // cfg_o follows the registers
    wr(REG_SQ_BASE_LO, 32'h1234_5678, 1'b0);
    wr(REG_SQ_BASE_HI, 32'h0000_00AB, 1'b0);
    wr(REG_CQ_BASE_LO, 32'h8765_4321, 1'b0);
    wr(REG_CQ_BASE_HI, 32'h0000_00CD, 1'b0);
    wr(REG_SQ_SIZE, 32'd63, 1'b0);
    wr(REG_CQ_SIZE, 32'd4095, 1'b0);
    wr(REG_SQ_TAIL, 32'd63, 1'b0);
    wr(REG_CQ_HEAD, 32'd4095, 1'b0);
    rd_check(REG_SQ_TAIL, 32'd63);
    rd_check(REG_CQ_HEAD, 32'd4095);
    wr(REG_BF_ITER_CAP, 32'd7, 1'b0);
    wr(REG_MS_ITER_CAP, 32'd63, 1'b0);
    wr(REG_MS_OFFSET, 32'd9, 1'b0);
    for (int n = 0; n < BF_SCHEDS; n++) begin
      wr(APB_ADDR_W'(REG_BF_SCHED0 + 4 * n), 32'h11_1111 * (n + 1), 1'b0);
    end
    // Held values stay put on every clock, not only on the cycles a read samples
    for (int c = 0; c < 8; c++) begin
      @(negedge clk);
      check(cfg.bf_cap == 6'd7 && cfg.ms_cap == 6'd63 && cfg.ms_offset == 4'd9,
            $sformatf("cfg caps and offset held, clock %0d", c));
    end
    check(cfg.sq_base == 40'hAB_1234_5640, $sformatf("cfg sq_base %h", cfg.sq_base));
    check(cfg.cq_base == 40'hCD_8765_4320, $sformatf("cfg cq_base %h", cfg.cq_base));
    check(cfg.sq_size == 12'd63 && cfg.cq_size == 12'd4095, "cfg ring sizes");
    check(cfg.sq_tail == 12'd63 && cfg.cq_head == 12'd4095, "cfg doorbells");
    check(cfg.bf_cap == 6'd7 && cfg.ms_cap == 6'd63 && cfg.ms_offset == 4'd9, "cfg caps");
    for (int n = 0; n < BF_SCHEDS; n++) begin
      check(cfg.sched[n] == BF_SCHED_W'(32'h11_1111 * (n + 1)), $sformatf("cfg sched %0d", n));
    end

    // Enable restarts the doorbells and pulses en_rise once
    value = 32'(n_en_rise);
    wr(REG_CTRL, 32'h1, 1'b0);
    check(n_en_rise == int'(value) + 1, "en_rise pulses");
    check(cfg.en && cfg.sq_tail == '0 && cfg.cq_head == '0, "doorbells restart at enable");
    rd_check(REG_CTRL, 32'h1);
    rd_check(REG_STATUS, 32'h5);
    rd_check(REG_SQ_TAIL, 32'h0);
    rd_check(REG_CQ_HEAD, 32'h0);
    wr(REG_SQ_TAIL, 32'd12, 1'b0);
    wr(REG_CQ_HEAD, 32'd34, 1'b0);
    wr(REG_CTRL, 32'h1, 1'b0);  // already enabled: no restart
    check(n_en_rise == int'(value) + 1 && cfg.sq_tail == 12'd12 && cfg.cq_head == 12'd34,
          "writing EN=1 while enabled restarts nothing");

    // RESUME and STAT_CLR are single pulses and read back as zero
    value = 32'(n_resume);
    wr(REG_CTRL, 32'h3, 1'b0);
    check(n_resume == int'(value) + 1, "resume pulse");
    value = 32'(n_stat_clr);
    wr(REG_CTRL, 32'h5, 1'b0);
    check(n_stat_clr == int'(value) + 1, "stat_clr pulse");
    rd_check(REG_CTRL, 32'h1);
    wr(REG_CTRL, 32'h0, 1'b0);
    rd_check(REG_STATUS, 32'h1);
  endtask

  task automatic test_slverr();
    logic [31:0] data;
    bit err;

    // Unmapped and unaligned addresses
    rd_err(16'h000C);
    rd_err(16'h001C);
    rd_err(16'h0034);
    rd_err(16'h0090);
    rd_err(16'h0130);
    rd_err(16'h0200);
    rd_err(16'h1000);
    rd_err(16'h3FFC);
    rd_err(16'h8000);
    rd_err(16'hFFFC);
    rd_err(16'h0005);
    rd_err(16'h4002);
    rd_err(window_addr(0, KB, 0));
    rd_err(window_addr(3, 255, 3));
    wr(16'h000C, 32'h1, 1'b1);
    wr(16'h0200, 32'h1, 1'b1);
    wr(window_addr(3, KB, 1), 32'h1, 1'b1);

    // Read-only registers
    wr(REG_VERSION, 32'h0, 1'b1);
    rd_check(REG_VERSION, VERSION_VALUE);
    wr(REG_STATUS, 32'hFFFF_FFFF, 1'b1);
    wr(REG_IRQ_STATUS, 32'h1F, 1'b1);
    wr(REG_SQ_HEAD, 32'h1, 1'b1);
    wr(REG_CQ_TAIL, 32'h1, 1'b1);
    wr(REG_ABORT_STATUS, 32'h1, 1'b1);
    wr(REG_SLOT_STATUS0 + 16'h4, 32'h1, 1'b1);
    for (int r = 0; r < STAT_REGS; r++) wr(APB_ADDR_W'(REG_STAT_DECODES + 4 * r), 32'h1, 1'b1);
    for (int r = 0; r < 4; r++) wr(APB_ADDR_W'(REG_ERR_ADDR_LO + 4 * r), 32'h1, 1'b1);
    check(n_abort == 0, "write to ABORT_STATUS started an abort");

    // Partial strobes change nothing
    wr(REG_MS_OFFSET, 32'h5, 1'b0);
    apb_access(REG_MS_OFFSET, 1'b1, 32'hA, 4'h7, data, err);
    check(err, "PSTRB 7 on a write: no PSLVERR");
    apb_access(REG_MS_OFFSET, 1'b1, 32'hA, 4'h0, data, err);
    check(err, "PSTRB 0 on a write: no PSLVERR");
    rd_check(REG_MS_OFFSET, 32'h5);
    apb_access(window_addr(3, 5, 2), 1'b1, 32'h7FF, 4'hE, data, err);
    check(err, "PSTRB E on a window write: no PSLVERR");
    rd_check(window_addr(3, 5, 2), 32'(exp_shift[3][5][2]) | (32'(exp_idx[3][5][2]) << SHIFT_W));
    apb_access(REG_SLOT_CTRL0, 1'b1, 32'h1, 4'h1, data, err);
    check(err && !slot_status[0].checking, "PSTRB 1 on SLOT_CTRL: no PSLVERR or a check started");

    // Zero iteration caps
    wr(REG_BF_ITER_CAP, 32'd9, 1'b0);
    wr(REG_BF_ITER_CAP, 32'd0, 1'b1);
    wr(REG_BF_ITER_CAP, 32'h40, 1'b1);  // field is zero
    rd_check(REG_BF_ITER_CAP, 32'd9);
    wr(REG_MS_ITER_CAP, 32'd0, 1'b1);
    rd_check(REG_MS_ITER_CAP, 32'(MS_ITER_CAP_RESET));

    // Doorbells above the ring size
    wr(REG_SQ_SIZE, 32'd15, 1'b0);
    wr(REG_CQ_SIZE, 32'd31, 1'b0);
    wr(REG_SQ_TAIL, 32'd15, 1'b0);
    wr(REG_SQ_TAIL, 32'd16, 1'b1);
    rd_check(REG_SQ_TAIL, 32'd15);
    wr(REG_CQ_HEAD, 32'd31, 1'b0);
    wr(REG_CQ_HEAD, 32'd32, 1'b1);
    rd_check(REG_CQ_HEAD, 32'd31);

    // Ring base and size are locked while enabled
    wr(REG_SQ_BASE_LO, 32'h1000, 1'b0);
    wr(REG_CTRL, 32'h1, 1'b0);
    wr(REG_SQ_BASE_LO, 32'h2000, 1'b1);
    wr(REG_SQ_BASE_HI, 32'h1, 1'b1);
    wr(REG_SQ_SIZE, 32'd3, 1'b1);
    wr(REG_CQ_BASE_LO, 32'h2000, 1'b1);
    wr(REG_CQ_BASE_HI, 32'h1, 1'b1);
    wr(REG_CQ_SIZE, 32'd3, 1'b1);
    rd_check(REG_SQ_BASE_LO, 32'h1000);
    rd_check(REG_SQ_SIZE, 32'd15);
    rd_check(REG_CQ_SIZE, 32'd31);
    wr(REG_SQ_TAIL, 32'd3, 1'b0);  // doorbells stay writable
    wr(REG_CTRL, 32'h0, 1'b0);
    wr(REG_SQ_SIZE, 32'd3, 1'b0);

    // Enable while the engine or the AXI manager is busy
    eng_status.idle = 1'b0;
    wr(REG_CTRL, 32'h1, 1'b1);
    rd_check(REG_STATUS, 32'h0);
    wr(REG_CTRL, 32'h4, 1'b0);  // STAT_CLR alone is fine
    eng_status.idle = 1'b1;
    axi_idle = 1'b0;
    wr(REG_CTRL, 32'h7, 1'b1);
    check(!cfg.en, "EN set while AXI busy");
    axi_idle = 1'b1;
    wr(REG_CTRL, 32'h1, 1'b0);
    eng_status.idle = 1'b0;
    wr(REG_CTRL, 32'h1, 1'b0);  // no rise, so no check
    wr(REG_CTRL, 32'h0, 1'b0);  // disable is always allowed
    eng_status.idle = 1'b1;
  endtask

  task automatic test_abort();
    int aborts;

    // The engine answers after two cycles: not found, so PENDING
    aborts = n_abort;
    wr(REG_ABORT_CID, 32'hABCD_1234, 1'b0);
    check(n_abort == aborts + 1 && last_abort_cid == 16'h1234, "abort pulse and CID");
    // no answer yet from the engine: the next write must wait
    wr(REG_ABORT_CID, 32'h5555, 1'b1);
    eng_status.abort_pending = 1'b1;
    eng_status.abort_cid = 16'h1234;
    rd_check(REG_ABORT_STATUS, 32'h1234_0001);
    wr(REG_ABORT_CID, 32'h5555, 1'b1);
    check(n_abort == aborts + 1, "abort refused while pending still pulsed");

    // Decision: found at fetch
    @(negedge clk);
    eng_status.abort_pending = 1'b0;
    eng_status.abort_found = 1'b1;
    eng_events.abort_done = 1'b1;
    @(negedge clk);
    eng_events.abort_done = 1'b0;
    rd_check(REG_ABORT_STATUS, 32'h1234_0002);
    wr(REG_ABORT_CID, 32'h7777, 1'b0);
    check(n_abort == aborts + 2 && last_abort_cid == 16'h7777, "second abort");

    // The engine decides in the cycle the next setup arrives
    eng_status.abort_found = 1'b0;
    fork
      begin
        eng_events.abort_done = 1'b1;
        eng_status.abort_late = 1'b1;
        @(negedge clk);
        eng_events.abort_done = 1'b0;
      end
      begin
        wr(REG_ABORT_CID, 32'h8888, 1'b0);
      end
    join
    check(n_abort == aborts + 3, "abort accepted in the decision cycle");
    @(negedge clk);
    eng_events.abort_done = 1'b1;
    @(negedge clk);
    eng_events.abort_done = 1'b0;
    eng_status.abort_late = 1'b0;
  endtask

  task automatic test_irq();
    logic [31:0] data;
    wr(REG_IRQ_CLEAR, 32'h1F, 1'b0);
    wr(REG_IRQ_ENABLE, 32'h0, 1'b0);
    rd_check(REG_IRQ_STATUS, 32'h0);

    // Each cause sets its own bit
    for (int b = 0; b < 4; b++) begin
      @(negedge clk);
      eng_events = dgn_eng_events_t'(4'b1000 >> b);
      @(negedge clk);
      eng_events = '0;
    end
    rd_check(REG_IRQ_STATUS, 32'h0F);
    idle_cycles(3);
    check(!irq, "irq with causes masked");

    wr(REG_IRQ_ENABLE, 32'h02, 1'b0);
    idle_cycles(2);
    check(irq, "irq missing for HALT");
    wr(REG_IRQ_CLEAR, 32'h02, 1'b0);
    idle_cycles(2);
    check(!irq, "irq still high after clear");
    rd_check(REG_IRQ_STATUS, 32'h0D);

    // An event during its own clear stays
    fork
      begin
        eng_events.cpl = 1'b1;
        @(negedge clk);
        eng_events.cpl = 1'b0;
      end
      wr(REG_IRQ_CLEAR, 32'h01, 1'b0);
    join
    rd(REG_IRQ_STATUS, data);
    check(data[IRQ_CPL_BIT], "CPL event lost while its clear was written");
    wr(REG_IRQ_CLEAR, 32'h1F, 1'b0);
    rd_check(REG_IRQ_STATUS, 32'h0);
    wr(REG_IRQ_ENABLE, 32'h1F, 1'b0);
  endtask

  task automatic test_err_log();
    logic [31:0] data;
    wr(REG_CTRL, 32'h4, 1'b0);
    rd_check(REG_ERR_COUNT, 32'h0);

    // A data write error
    @(negedge clk);
    axi_err = '{
        valid: 1'b1,
        write: 1'b1,
        client: 2'(WR_FAST),
        resp: AXI_RESP_SLVERR,
        addr: 40'h12_3456_7880
    };
    @(negedge clk);
    axi_err = '0;
    rd_check(REG_ERR_ADDR_LO, 32'h3456_7880);
    rd_check(REG_ERR_ADDR_HI, 32'h12);
    rd_check(REG_ERR_INFO, 32'h0000_0100 | (WR_FAST << 3) | 32'h4 | 32'h2);
    rd_check(REG_ERR_COUNT, 32'h1);

    // The log holds between errors: read again one clock later
    idle_cycles(1);
    rd_check(REG_ERR_ADDR_LO, 32'h3456_7880);
    rd_check(REG_ERR_ADDR_HI, 32'h12);

    // A completion write error logs the halt CID, which the engine shows a cycle later
    @(negedge clk);
    axi_err = '{
        valid: 1'b1,
        write: 1'b1,
        client: 2'(WR_CPL),
        resp: AXI_RESP_DECERR,
        addr: 40'h00_0000_1000
    };
    @(negedge clk);
    axi_err = '0;
    eng_status.halted = 1'b1;
    eng_status.halt_cid = 16'hBEEF;
    idle_cycles(2);
    rd_check(REG_ERR_INFO, 32'hBEEF_0100 | (WR_CPL << 3) | 32'h4 | 32'h3);
    rd_check(REG_ERR_COUNT, 32'h2);
    rd_check(REG_STATUS, 32'h3);

    // A data error while halted carries no CID
    @(negedge clk);
    axi_err = '{
        valid: 1'b1,
        write: 1'b0,
        client: 2'(RD_LOAD),
        resp: AXI_RESP_SLVERR,
        addr: 40'h00_0000_2000
    };
    @(negedge clk);
    axi_err = '0;
    rd_check(REG_ERR_INFO, 32'h0000_0100 | (RD_LOAD << 3) | 32'h2);
    eng_status.halted = 1'b0;

    // Statistics pass through, STAT_CLR empties the log
    stats = '{
        decodes: 32'd11,
        corrected: 32'd12,
        uncorr: 32'd13,
        crc_fail: 32'd14,
        bits: 32'd15,
        iters: 32'd16,
        pp_runs: 32'd17,
        pp_rescues: 32'd18
    };
    for (int r = 0; r < STAT_REGS; r++) begin
      rd_check(APB_ADDR_W'(REG_STAT_DECODES + 4 * r), 32'(11 + r));
    end
    stats = '0;
    wr(REG_CTRL, 32'h4, 1'b0);
    rd_check(REG_ERR_COUNT, 32'h0);
    rd_check(REG_ERR_INFO, 32'h0);
    rd_check(REG_ERR_ADDR_LO, 32'h0);

    // The count saturates
    @(negedge clk);
    for (int i = 0; i < 5; i++) begin
      axi_err = '{
          valid: 1'b1,
          write: 1'b0,
          client: 2'(RD_ENC),
          resp: AXI_RESP_SLVERR,
          addr: 40'(i * 32)
      };
      @(negedge clk);
    end
    axi_err = '0;
    rd(REG_ERR_COUNT, data);
    check(data == 32'd5, $sformatf("ERR_COUNT %0d, want 5", data));
    wr(REG_CTRL, 32'h4, 1'b0);
  endtask

  task automatic test_window_and_protection();
    logic [31:0] data;
    int sample_c;
    int sample_g;

    // Slot 3 is disabled and unused: write a whole matrix and read it back
    random_code(3, 16);
    write_slot(3);
    read_slot(3);
    check(slot_cfg[3] == dgn_slot_cfg_t'{mb: 5'(exp_mb[3]), m: 5'(exp_m[3]), x: 8'(exp_x[3])},
          "slot_cfg_o of slot 3");

    // Enabled slot refuses writes
    enable_slot(0);
    sample_c = int'($urandom_range(KB - 1));
    sample_g = int'($urandom_range(GROUPS - 1));
    wr(window_addr(0, sample_c, sample_g), 32'h7FF ^ (32'(exp_shift[0][sample_c][sample_g])), 1'b1);
    wr(REG_SLOT_CFG0, cfg_word(20, 13, 1), 1'b1);
    wr(REG_SLOT_CTRL0, 32'h1, 1'b1);  // already enabled
    read_slot(0);

    // Disabled but in use: refused too. Jobs take a use count only while the slot is enabled.
    @(negedge clk);
    use_inc_valid = 1'b1;
    use_inc_slot  = 2'd0;
    @(negedge clk);
    use_inc_valid = 1'b0;
    disable_slot(0);
    rd_check(REG_SLOT_STATUS0, 32'h0000_0100);
    wr(window_addr(0, sample_c, sample_g), 32'h0, 1'b1);
    wr(REG_SLOT_CFG0, cfg_word(20, 13, 1), 1'b1);
    read_slot(0);

    // Enable with a use count is allowed, then disable and release
    enable_slot(0);
    disable_slot(0);
    @(negedge clk);
    use_dec_valid = 1'b1;
    use_dec_slot  = 2'd0;
    @(negedge clk);
    use_dec_valid = 1'b0;
    rd_check(REG_SLOT_STATUS0, 32'h0);
    exp_shift[0][sample_c][sample_g] = 'h5A;
    wr(window_addr(0, sample_c, sample_g),
       32'h5A | (32'(exp_idx[0][sample_c][sample_g]) << SHIFT_W), 1'b0);
    read_slot(0);

    // While checking, slot writes are refused
    wr(REG_SLOT_CTRL0 + 16'h8, 32'h1, 1'b0);
    check(slot_status[2].checking, "slot 2 not checking");
    wr(window_addr(2, 0, 0), 32'h0, 1'b1);
    wr(REG_SLOT_CFG0 + 16'h8, 32'h0, 1'b1);
    wr(REG_SLOT_CTRL0 + 16'h8, 32'h1, 1'b1);
    wait_check_done(2);
    check(slot_status[2].enabled, "default slot 2 rejected");
    disable_slot(2);
  endtask

  task automatic test_use_counts();
    enable_slot(1);
    enable_slot(2);

    // Fill slot 1 to 64, with increments and decrements in the same cycle on the way
    for (int i = 0; i < TAGS; i++) begin
      @(negedge clk);
      use_inc_valid = 1'b1;
      use_inc_slot  = 2'd1;
      use_dec_valid = (i % 3 == 2);
      use_dec_slot  = 2'd1;
      @(negedge clk);
      use_inc_valid = 1'b0;
      use_dec_valid = 1'b0;
      if (i % 3 == 2) begin
        @(negedge clk);
        use_inc_valid = 1'b1;
        @(negedge clk);
        use_inc_valid = 1'b0;
      end
    end
    rd_check(REG_SLOT_STATUS0 + 16'h4, (32'(TAGS) << SLOT_USE_LSB) | (32'd1 << SLOT_ENABLED_BIT));
    // Both on different slots in one cycle
    @(negedge clk);
    use_inc_valid = 1'b1;
    use_inc_slot  = 2'd2;
    use_dec_valid = 1'b1;
    use_dec_slot  = 2'd1;
    @(negedge clk);
    use_inc_valid = 1'b0;
    use_dec_valid = 1'b0;
    check(slot_status[1].use_count == 7'(TAGS - 1) && slot_status[2].use_count == 7'd1,
          "use counts after a mixed cycle");
    for (int i = 0; i < TAGS - 1; i++) begin
      use_dec_valid = 1'b1;
      use_dec_slot  = 2'd1;
      @(negedge clk);
    end
    use_dec_slot = 2'd2;
    @(negedge clk);
    use_dec_valid = 1'b0;
    check(slot_status[1].use_count == '0 && slot_status[2].use_count == '0,
          "use counts back to zero");
    disable_slot(1);
    disable_slot(2);
  endtask

  // Enable over an unwritten column, a write behind the walk, and a warm reset
  task automatic test_unwritten_column();
    int missing;
    logic [31:0] data;
    logic [31:0] old_word;
    bit err;
    expect_default_table();
    for (int s = 0; s < SLOTS; s++) begin
      for (int c = 0; c < KB; c++) exp_written[s][c] = 1'b0;
    end
    exp_mb[3] = exp_mb[0];
    exp_m[3]  = exp_m[0];
    exp_x[3]  = exp_x[0];
    exp_idx[3] = exp_idx[0];
    exp_shift[3] = exp_shift[0];
    missing = $urandom_range(KB - 1);
    wr(REG_SLOT_CFG0 + 16'hC, cfg_word(exp_mb[3], exp_m[3], exp_x[3]), 1'b0);
    for (int c = 0; c < KB; c++) begin
      if (c == missing) continue;
      for (int g = 0; g < GROUPS; g++) begin
        wr(window_addr(3, c, g), 32'(exp_shift[3][c][g]) | (32'(exp_idx[3][c][g]) << SHIFT_W),
           1'b0);
      end
    end
    check(expected_check(3) == SLOT_ERR_UNWRITTEN, "model misses the unwritten column");
    enable_slot(3);
    check(slot_status[3].err == SLOT_ERR_UNWRITTEN, $sformatf(
          "column %0d unwritten: ERR %0d", missing, slot_status[3].err));

    // One group of the missing column counts as a write of the column.
    for (int g = 0; g < GROUPS; g++) begin
      wr(window_addr(3, missing, g), 32'(exp_shift[3][missing][g])
         | (32'(exp_idx[3][missing][g]) << SHIFT_W), 1'b0);
    end

    // A window write to column 0 after the walk has passed it is refused.
    rd(window_addr(3, 0, 1), old_word);
    wr(REG_SLOT_CTRL0 + 16'hC, 32'd1, 1'b0);
    idle_cycles(4);
    check(slot_status[3].checking, "slot 3 check ended before the window write");
    wr(window_addr(3, 0, 1), old_word ^ 32'h1, 1'b1);
    wait_check_done(3);
    check(slot_status[3].enabled, "slot 3 not enabled once every column is written");
    rd_check(window_addr(3, 0, 1), old_word);
    disable_slot(3);

    // A warm reset forgets the written columns, not the contents.
    reset_then_access(REG_VERSION, 1'b0, '0, data, err);
    check(!err, "read after warm reset refused");
    wr(REG_SLOT_CFG0 + 16'hC, cfg_word(exp_mb[0], exp_m[0], exp_x[0]), 1'b0);
    exp_mb[3] = exp_mb[0];
    exp_m[3]  = exp_m[0];
    exp_x[3]  = exp_x[0];
    enable_slot(3);
    check(slot_status[3].err == SLOT_ERR_UNWRITTEN, "enable after warm reset not refused");
  endtask

  task automatic test_enable_checks();
    int mbs[3] = '{12, 16, 20};
    int bad_mb[5] = '{0, 13, 8, 24, 31};
    int bad_m[6] = '{0, 15, 4, 7, 17, 31};
    int good_m[2] = '{1, 14};
    int events;

    // Defaults pass
    for (int s = 0; s < DEFAULT_SLOTS; s++) begin
      enable_slot(s);
      compare_ports(s);
      disable_slot(s);
    end

    // Random valid matrices in slot 3, ports compared with the base matrix
    for (int i = 0; i < 3; i++) begin
      random_code(3, mbs[i]);
      write_slot(3);
      enable_slot(3);
      compare_ports(3);
      disable_slot(3);
    end

    // Bad MB
    foreach (bad_mb[i]) begin
      exp_mb[3] = bad_mb[i];
      wr(REG_SLOT_CFG0 + 16'hC, cfg_word(exp_mb[3], exp_m[3], exp_x[3]), 1'b0);
      enable_slot(3);
    end

    // Bad m: 0, MB-1, m mod 4 = 0 and 3, and past MB
    random_code(3, 16);
    write_slot(3);
    foreach (bad_m[i]) begin
      exp_m[3] = bad_m[i];
      wr(REG_SLOT_CFG0 + 16'hC, cfg_word(exp_mb[3], exp_m[3], exp_x[3]), 1'b0);
      enable_slot(3);
    end
    foreach (good_m[i]) begin
      exp_m[3] = good_m[i];
      wr(REG_SLOT_CFG0 + 16'hC, cfg_word(exp_mb[3], exp_m[3], exp_x[3]), 1'b0);
      enable_slot(3);
      disable_slot(3);
    end

    // A row index at or past MB/4, first and last column
    exp_idx[3][0][2] = 4;
    wr(window_addr(3, 0, 2), 32'(exp_shift[3][0][2]) | (32'd4 << SHIFT_W), 1'b0);
    enable_slot(3);
    exp_idx[3][0][2] = 0;
    wr(window_addr(3, 0, 2), 32'(exp_shift[3][0][2]), 1'b0);
    exp_idx[3][KB-1][3] = 7;
    wr(window_addr(3, KB - 1, 3), 32'(exp_shift[3][KB-1][3]) | (32'd7 << SHIFT_W), 1'b0);
    enable_slot(3);
    // MB is checked old_word rows
    exp_mb[3] = 14;
    wr(REG_SLOT_CFG0 + 16'hC, cfg_word(exp_mb[3], exp_m[3], exp_x[3]), 1'b0);
    enable_slot(3);
    // m is checked old_word rows
    exp_mb[3] = 16;
    exp_m[3]  = 8;
    wr(REG_SLOT_CFG0 + 16'hC, cfg_word(exp_mb[3], exp_m[3], exp_x[3]), 1'b0);
    enable_slot(3);

    // Row weights at and past 64, on a plain row and on row m
    weighted_code(3, 12, 5, 0, 62);
    write_slot(3);
    enable_slot(3);
    disable_slot(3);
    weighted_code(3, 12, 5, 0, 63);
    write_slot(3);
    enable_slot(3);
    weighted_code(3, 12, 5, 5, 61);
    write_slot(3);
    enable_slot(3);
    disable_slot(3);
    weighted_code(3, 12, 5, 5, 62);
    write_slot(3);
    enable_slot(3);
    weighted_code(3, 12, 6, 11, 63);
    write_slot(3);
    enable_slot(3);
    weighted_code(3, 20, 13, 19, 80);
    write_slot(3);
    enable_slot(3);

    // EN=0 during a check cancels it without an event
    random_code(3, 12);
    write_slot(3);
    events = n_slot_event;
    wr(REG_SLOT_CTRL0 + 16'hC, 32'h1, 1'b0);
    wr(REG_SLOT_CTRL0 + 16'hC, 32'h0, 1'b0);
    idle_cycles(200);
    check(n_slot_event == events && !slot_status[3].enabled && !slot_status[3].checking,
          "cancelled check still finished");

    // Checks queue behind each other and window reads hold the walk
    wr(REG_SLOT_CTRL0 + 16'hC, 32'h1, 1'b0);
    wr(REG_SLOT_CTRL0 + 16'h0, 32'h1, 1'b0);
    check(slot_status[3].checking && slot_status[0].checking, "two checks not queued");
    for (int i = 0; i < 40; i++)
      rd_check(window_addr(1, i, i % 4),
               32'(exp_shift[1][i][i%4]) | (32'(exp_idx[1][i][i%4]) << 8));
    wait_check_done(0);
    wait_check_done(3);
    check(slot_status[0].enabled && slot_status[3].enabled == (expected_check(3) == SLOT_ERR_NONE),
          "queued checks gave wrong verdicts");
    compare_ports(3);
    disable_slot(0);
    disable_slot(3);
  endtask

  // DATA-PATH LOAD
  // While stream_on is set, the loader asks for a column of slot 1 in three cycles of four and
  // the encoder (slot 2) and min-sum view (slot 0) ask every cycle, so every port cycle has a
  // data-path request. Every answer is compared with the base matrix, and a cycle in which no
  // data-path request is granted counts as lost.
  bit stream_on = 1'b0;
  bit stream_driving = 1'b0;
  int stream_cycle;
  int lost_cycles;
  int lost_close;  // lost cycles less than PORT_LOSS_SPAN after the one before
  int last_lost;
  int last_ld_held;  // last cycle with the loader's request held
  int ctrl_cycle;  // last SLOT_CTRL write on the table request
  int ctrl_phase;  // its cycles since the lost cycle before it
  int ld_next_col;
  int enc_next_col;
  int ms_next_col;
  int ld_answer;
  int enc_answer;
  int ms_answer;

  always @(negedge clk) begin
    if (stream_on) begin
      if (!stream_driving) begin
        stream_driving = 1'b1;
        ld_answer      = -1;
        enc_answer     = -1;
        ms_answer      = -1;
      end
      if (ld_answer >= 0) begin
        check(ld_circs == expected_circs(1, ld_answer), $sformatf(
              "streamed ld col %0d: %h", ld_answer, ld_circs));
      end
      if (enc_answer >= 0) begin
        check(enc_circs == expected_circs(2, enc_answer), $sformatf(
              "streamed enc col %0d: %h", enc_answer, enc_circs));
      end
      if (ms_answer >= 0) begin
        check(ms_circs == expected_circs(0, ms_answer), $sformatf(
              "streamed ms col %0d: %h", ms_answer, ms_circs));
      end
      ld_req_valid  = ($urandom_range(3) != 0);
      ld_slot       = 2'd1;
      ld_col        = COL_W'(ld_next_col);
      ld_plane      = 1'b0;
      enc_req_valid = 1'b1;
      enc_slot      = 2'd2;
      enc_col       = COL_W'(enc_next_col);
      ms_req_valid  = 1'b1;
      ms_slot       = 2'd0;
      ms_col        = COL_W'(ms_next_col);
      #1;
      ld_answer  = (ld_req_valid && ld_req_ready) ? ld_next_col : -1;
      enc_answer = enc_req_ready ? enc_next_col : -1;
      ms_answer  = ms_req_ready ? ms_next_col : -1;
      if (ld_answer >= 0) ld_next_col = (ld_next_col + 1) % KB;
      if (enc_answer >= 0) enc_next_col = (enc_next_col + 1) % KB;
      if (ms_answer >= 0) ms_next_col = (ms_next_col + 1) % KB;
      if (ld_req_valid && !ld_req_ready) last_ld_held = stream_cycle;
      if (ct_req_valid && ct_req.write && ct_req.kind == CT_CTRL) begin
        ctrl_cycle = stream_cycle;
        ctrl_phase = stream_cycle - last_lost;
      end
      if (ld_answer < 0 && enc_answer < 0 && ms_answer < 0) begin
        lost_cycles++;
        if (stream_cycle - last_lost < PORT_LOSS_SPAN) lost_close++;
        last_lost = stream_cycle;
      end
      stream_cycle++;
    end else if (stream_driving) begin
      // The encoder keeps a held request until it is granted.
      ld_req_valid = 1'b0;
      ms_req_valid = 1'b0;
      if (enc_answer >= 0) begin
        check(enc_circs == expected_circs(2, enc_answer), $sformatf(
              "streamed enc col %0d: %h", enc_answer, enc_circs));
      end
      if (enc_req_valid && enc_answer < 0) begin
        #1;
        enc_answer = enc_req_ready ? enc_next_col : -1;
      end else begin
        stream_driving = 1'b0;
        enc_req_valid  = 1'b0;
      end
    end
  end

  // Window accesses and an enable walk beside a data path that requests every cycle
  task automatic test_port_bound();
    logic [31:0] data;
    int waits_max;
    int waits_min;
    int reads;
    int start;
    int cycles;

    // Idle port
    rd_check(window_addr(2, 3, 1), window_word(2, 3, 1));
    check(last_waits == IDLE_WINDOW_WAIT, $sformatf(
          "window read on an idle port: %0d wait states", last_waits));

    stream_cycle = 0;
    lost_cycles  = 0;
    lost_close   = 0;
    last_lost    = -int'(PORT_LOSS_SPAN);
    ld_next_col  = 0;
    enc_next_col = 0;
    ms_next_col  = 0;
    stream_on    = 1'b1;
    idle_cycles(20);

    // Window reads with no walk
    waits_min = APB_WAIT_MAX;
    waits_max = 0;
    for (int i = 0; i < 24; i++) begin
      rd_check(window_addr(2, 5 * i, i % 4), window_word(2, 5 * i, i % 4));
      waits_min = (last_waits < waits_min) ? last_waits : waits_min;
      waits_max = (last_waits > waits_max) ? last_waits : waits_max;
    end
    check(waits_min > IDLE_WINDOW_WAIT, $sformatf(
          "window read under load waited only %0d cycles", waits_min));
    $display("window reads under load, no walk: %0d to %0d wait states", waits_min, waits_max);

    // Window writes to a disabled, unused slot, read back later
    for (int c = 0; c < 8; c++) begin
      exp_shift[3][c][1] = (exp_shift[3][c][1] + 1) % 256;
      wr(window_addr(3, c, 1), window_word(3, c, 1), 1'b0);
    end

    // Enable walks of slots 0 and 2, queued, with window reads beside them
    waits_max = 0;
    reads = 0;
    start = stream_cycle;
    wr(REG_SLOT_CTRL0, 32'h1, 1'b0);
    wr(REG_SLOT_CTRL0 + 16'h8, 32'h1, 1'b0);
    while (slot_status[0].checking || slot_status[2].checking) begin
      idle_cycles($urandom_range(PORT_LOSS_SPAN));
      rd_check(window_addr(1, reads % KB, reads % 4), window_word(1, reads % KB, reads % 4));
      waits_max = (last_waits > waits_max) ? last_waits : waits_max;
      reads++;
    end
    cycles = stream_cycle - start;
    check(slot_status[0].enabled && slot_status[2].enabled, "walks under load failed");
    check(reads > KB / 2, $sformatf("only %0d window reads during the walks", reads));
    check(cycles <= 2 * KB * (WALK_WAIT_MAX + 1) + 2 * APB_WAIT_MAX, $sformatf(
          "two walks under load took %0d cycles", cycles));
    $display(
        "two walks under load: %0d cycles, %0d window reads beside them, at most %0d wait states",
        cycles, reads, waits_max);
    disable_slot(0);
    disable_slot(2);

    // Walk alone under load
    start = stream_cycle;
    wr(REG_SLOT_CTRL0, 32'h1, 1'b0);
    wait_check_done(0, KB * (WALK_WAIT_MAX + 1) + 2 * APB_WAIT_MAX);
    cycles = stream_cycle - start;
    check(slot_status[0].enabled, "slot 0 not enabled by the walk alone under load");
    $display("walk alone under load: %0d cycles", cycles);
    disable_slot(0);

    stream_on = 1'b0;
    idle_cycles(2);
    check(lost_cycles > 0, "no data-path cycle was taken");
    check(lost_close == 0, $sformatf("%0d lost data-path cycles too close", lost_close));
    $display("data path lost %0d of %0d cycles", lost_cycles, stream_cycle);

    // A window read beside a walk on an idle port waits for one walk read at most
    wr(REG_SLOT_CTRL0, 32'h1, 1'b0);
    waits_max = 0;
    while (slot_status[0].checking) begin
      rd_check(window_addr(2, 7, 2), window_word(2, 7, 2));
      waits_max = (last_waits > waits_max) ? last_waits : waits_max;
    end
    check(waits_max <= IDLE_WINDOW_WAIT + 1, $sformatf(
          "window read beside a walk on an idle port waited %0d cycles", waits_max));
    check(slot_status[0].enabled, "slot 0 not enabled");
    disable_slot(0);
    for (int c = 0; c < 8; c++) begin
      rd_check(window_addr(3, c, 1), window_word(3, c, 1));
    end
  endtask

  // An enable walk under load cancelled at every phase of the forced-cycle period
  task automatic test_walk_cancel();
    logic [31:0] data;
    int events;
    int lost;
    int cycles;
    int waits_min;
    int waits_max;
    bit [PORT_HOLD:0] phases;  // waiting cycles before the cancel, 0 to PORT_HOLD

    stream_cycle = 0;
    lost_cycles  = 0;
    lost_close   = 0;
    last_lost    = -int'(PORT_LOSS_SPAN);
    last_ld_held = -1;
    ld_next_col  = 0;
    enc_next_col = 0;
    ms_next_col  = 0;
    stream_on    = 1'b1;
    idle_cycles(20);
    wr(REG_IRQ_CLEAR, 32'h1F, 1'b0);

    phases = '0;
    waits_min = APB_WAIT_MAX;
    waits_max = 0;
    for (int k = 0; k <= PORT_HOLD; k++) begin
      events = n_slot_event;
      wr(REG_SLOT_CTRL0, 32'h1, 1'b0);
      // A forced walk grant is a lost data-path cycle.
      lost = lost_cycles;
      cycles = 0;
      while (lost_cycles == lost && cycles < 4 * PORT_LOSS_SPAN) begin
        @(negedge clk);
        cycles++;
      end
      check(lost_cycles != lost, $sformatf("offset %0d: walk never forced", k));
      idle_cycles(k);
      check(slot_status[0].checking, $sformatf("offset %0d: walk ended before the cancel", k));
      ctrl_cycle = -1;
      wr(REG_SLOT_CTRL0, 32'h0, 1'b0);
      check(ctrl_cycle >= 0 && ctrl_phase >= 1 && ctrl_phase <= PORT_HOLD + 1, $sformatf(
            "offset %0d: cancel at cycle %0d, %0d after a lost cycle", k, ctrl_cycle, ctrl_phase));
      if (ctrl_phase >= 1 && ctrl_phase <= PORT_HOLD + 1) phases[ctrl_phase-1] = 1'b1;

      rd(REG_SLOT_STATUS0, data);
      check(!data[SLOT_ENABLED_BIT] && !data[SLOT_CHECKING_BIT] && !data[SLOT_REJECTED_BIT],
            $sformatf("offset %0d: SLOT_STATUS %h after the cancel", k, data));
      rd_check(REG_SLOT_CTRL0, 32'h0);
      rd(REG_IRQ_STATUS, data);
      check(!data[IRQ_SLOT_BIT], $sformatf("offset %0d: SLOT interrupt after the cancel", k));

      // No walk or window request now, so the data path is never held.
      while (stream_cycle <= ctrl_cycle + CANCEL_QUIET) @(negedge clk);
      check(n_slot_event == events, $sformatf("offset %0d: slot event after the cancel", k));
      check(last_lost <= ctrl_cycle, $sformatf(
            "offset %0d: data path lost cycle %0d, cancel at %0d", k, last_lost, ctrl_cycle));
      check(last_ld_held <= ctrl_cycle, $sformatf(
            "offset %0d: loader held in cycle %0d, cancel at %0d", k, last_ld_held, ctrl_cycle));

      // A later window read waits the full hold, no count left from the walk
      idle_cycles(k);
      rd_check(window_addr(2, 7 * k, k % 4), window_word(2, 7 * k, k % 4));
      check(last_waits == LONE_WINDOW_WAIT, $sformatf(
            "offset %0d: window read after the cancel waited %0d cycles, want %0d", k, last_waits,
            LONE_WINDOW_WAIT));
      waits_min = (last_waits < waits_min) ? last_waits : waits_min;
      waits_max = (last_waits > waits_max) ? last_waits : waits_max;
    end
    check(&phases, $sformatf("cancel phases seen %b, want all %0d", phases, PORT_HOLD + 1));

    stream_on = 1'b0;
    idle_cycles(2);
    check(lost_close == 0, $sformatf("%0d lost data-path cycles too close", lost_close));
    $display("walk cancelled at %0d phases under load: later window reads %0d to %0d wait states",
             $countones(phases), waits_min, waits_max);
    $display("data path lost %0d of %0d cycles beside the cancelled walks", lost_cycles,
             stream_cycle);
  endtask

  // PP_CTRL: WMAX 0 to 16, CAP 1 to 63, written only while disabled and idle
  int pp_refused[4];  // enabled, busy, WMAX, CAP

  function automatic logic [31:0] pp_word(input int wmax, input int cap);
    return (32'(cap) << 8) | 32'(wmax);
  endfunction

  task automatic pp_check_held(input int wmax, input int cap, input string what);
    rd_check(PP_CTRL_ADDR, pp_word(wmax, cap));
    check(int'(cfg.pp_wmax) == wmax && int'(cfg.pp_cap) == cap, $sformatf(
          "%s: cfg_o WMAX %0d CAP %0d, want %0d and %0d", what, cfg.pp_wmax, cfg.pp_cap, wmax,
          cap));
  endtask

  task automatic test_pp_ctrl();
    int wmax;
    int cap;
    logic [31:0] data;
    bit err;

    // Reserved bits are ignored, both limits are taken
    wr(PP_CTRL_ADDR, 32'hFFFF_C7E3, 1'b0);
    pp_check_held(3, 7, "reserved bits");
    wr(PP_CTRL_ADDR, pp_word(16, 63), 1'b0);
    pp_check_held(16, 63, "WMAX 16, CAP 63");
    wr(PP_CTRL_ADDR, pp_word(0, 1), 1'b0);
    pp_check_held(0, 1, "WMAX 0, CAP 1");
    wr(PP_CTRL_ADDR, pp_word(9, 30), 1'b0);
    pp_check_held(9, 30, "WMAX 9, CAP 30");

    // Each reason alone fails the write with PSLVERR and changes nothing
    wr(PP_CTRL_ADDR, pp_word(17, 20), 1'b1);
    pp_check_held(9, 30, "WMAX 17");
    wr(PP_CTRL_ADDR, pp_word(31, 20), 1'b1);
    pp_check_held(9, 30, "WMAX 31");
    wr(PP_CTRL_ADDR, pp_word(4, 0), 1'b1);
    pp_check_held(9, 30, "CAP 0");
    wr(PP_CTRL_ADDR, 32'h0000_C004, 1'b1);  // CAP field 0, bits 15:14 set
    pp_check_held(9, 30, "CAP field 0");
    wr(REG_CTRL, 32'h1, 1'b0);
    wr(PP_CTRL_ADDR, pp_word(4, 20), 1'b1);
    pp_check_held(9, 30, "CTRL.EN = 1");
    wr(REG_CTRL, 32'h0, 1'b0);
    eng_status.idle = 1'b0;
    wr(PP_CTRL_ADDR, pp_word(4, 20), 1'b1);
    pp_check_held(9, 30, "engine busy");
    eng_status.idle = 1'b1;
    axi_idle = 1'b0;
    wr(PP_CTRL_ADDR, pp_word(4, 20), 1'b1);
    pp_check_held(9, 30, "AXI busy");
    axi_idle = 1'b1;
    apb_access(PP_CTRL_ADDR, 1'b1, pp_word(4, 20), 4'h3, data, err);
    check(err, "PSTRB 3 on PP_CTRL: no PSLVERR");
    pp_check_held(9, 30, "PSTRB 3");
    wr(PP_CTRL_ADDR, pp_word(4, 20), 1'b0);
    pp_check_held(4, 20, "write once idle again");

    // Random writes in random engine states against the rule
    for (int n = 0; n < 200; n++) begin
      bit en;
      bit busy;
      bit want_err;
      logic [31:0] value;
      int old_wmax;
      int old_cap;
      old_wmax = int'(cfg.pp_wmax);
      old_cap = int'(cfg.pp_cap);
      en = ($urandom_range(3) == 0);
      busy = ($urandom_range(3) == 0);
      value = $urandom;
      if ($urandom_range(1)) value[4:0] = 5'($urandom_range(16));
      if ($urandom_range(1)) value[13:8] = 6'($urandom_range(63, 1));
      else if ($urandom_range(7) == 0) value[13:8] = '0;
      wmax = int'(value[4:0]);
      cap = int'(value[13:8]);
      if (en) wr(REG_CTRL, 32'h1, 1'b0);
      if (busy) begin
        if ($urandom_range(1)) eng_status.idle = 1'b0;
        else axi_idle = 1'b0;
      end
      want_err = en || busy || wmax > 16 || cap == 0;
      if (en) pp_refused[0]++;
      else if (busy) pp_refused[1]++;
      if (wmax > 16) pp_refused[2]++;
      if (cap == 0) pp_refused[3]++;
      wr(PP_CTRL_ADDR, value, want_err);
      eng_status.idle = 1'b1;
      axi_idle = 1'b1;
      if (en) wr(REG_CTRL, 32'h0, 1'b0);
      if (want_err) pp_check_held(old_wmax, old_cap, $sformatf("refused write %0d", n));
      else pp_check_held(wmax, cap, $sformatf("write %0d", n));
    end
    check(pp_refused[0] > 0 && pp_refused[1] > 0 && pp_refused[2] > 0 && pp_refused[3] > 0,
          $sformatf("PP_CTRL refusals %p, want each reason", pp_refused));

    // The counters are read-only and pass the statistics through, saturated values included
    stats = '0;
    stats.pp_runs = 32'hFFFF_FFFF;
    stats.pp_rescues = 32'h1234_5678;
    rd_check(STAT_PP_RUNS_ADDR, 32'hFFFF_FFFF);
    rd_check(STAT_PP_RESCUES_ADDR, 32'h1234_5678);
    wr(STAT_PP_RUNS_ADDR, 32'h0, 1'b1);
    wr(STAT_PP_RESCUES_ADDR, 32'h0, 1'b1);
    rd_check(STAT_PP_RUNS_ADDR, 32'hFFFF_FFFF);
    stats = '0;
    rd_check(STAT_PP_RUNS_ADDR, 32'h0);
    rd_check(STAT_PP_RESCUES_ADDR, 32'h0);

    wr(PP_CTRL_ADDR, pp_word(0, int'(PP_CAP_RESET)), 1'b0);
    $display("PP_CTRL: refused for enable %0d, busy %0d, WMAX %0d, CAP %0d times", pp_refused[0],
             pp_refused[1], pp_refused[2], pp_refused[3]);
  endtask

  // MAIN
  initial begin
    logic [31:0] data;
    bit err;

    eng_status.idle = 1'b1;
    expect_reset_table();
    reset_then_access(REG_VERSION, 1'b0, '0, data, err);
    check(!err && data == VERSION_VALUE, $sformatf("first read after reset: %h err %0b", data, err
          ));
    test_reset_values();
    test_rw_registers();

    // A write in the first cycle after reset takes effect
    reset_then_access(REG_IRQ_ENABLE, 1'b1, 32'h15, data, err);
    check(!err, "first write after reset refused");
    rd_check(REG_IRQ_ENABLE, 32'h15);
    reset_then_access(window_addr(3, 7, 1), 1'b1, 32'h3AB, data, err);
    check(!err, "first window write after reset refused");
    exp_idx[3][7][1]   = 3;
    exp_shift[3][7][1] = 'hAB;
    rd_check(window_addr(3, 7, 1), 32'h3AB);
    // The first write to a column clears its other groups.
    rd_check(window_addr(3, 7, 0), 32'h0);
    rd_check(window_addr(3, 7, 3), 32'h0);
    test_unwritten_column();
    load_default_table();

    test_slverr();
    test_pp_ctrl();
    test_abort();
    test_irq();
    test_err_log();
    test_window_and_protection();
    test_use_counts();
    test_enable_checks();
    test_port_bound();
    test_walk_cancel();

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
