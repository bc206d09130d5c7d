// Burst issue shared by both AXI directions: split, fixed-priority grant, address register.

`include "dgn_assert.svh"

module dgn_axi_issue
  import dgn_pkg::*;
#(
    parameter int unsigned CLIENTS = 4,
    parameter int unsigned PRIORITY[CLIENTS],  // clients, highest first
    parameter int unsigned INFO_DEPTH[CLIENTS] = '{default: AXI_MAX_OUTSTANDING},
    parameter int unsigned WINDOW_BEATS[CLIENTS] = '{default: AXI_MAX_BURST},  // burst window
    parameter int unsigned WAIT_CLIENT = CLIENTS - 1,  // lowest client, its wait is bounded
    parameter logic [CLIENTS-1:0] WAIT_CLIENTS = CLIENTS'(1) << WAIT_CLIENT,  // waits bounded
    localparam int unsigned BEAT_BYTES_W = $clog2(AXI_DATA_W / 8),
    localparam int unsigned INFO_W = AXI_ADDR_W - BEAT_BYTES_W + 1,
    localparam int unsigned LEN_W = $clog2(AXI_MAX_BURST),
    localparam int unsigned CLIENT_W = $clog2(CLIENTS)
) (
    input logic clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Clients
    input  logic      [CLIENTS-1:0] req_valid_i,
    input  dgn_xfer_t [CLIENTS-1:0] req_i,
    output logic      [CLIENTS-1:0] req_ready_o,

    // Bursts
    output logic [CLIENTS-1:0][LEN_W-1:0] split_len_o,
    output logic [CLIENTS-1:0]            grant_o,
    output logic [CLIENTS-1:0]            open_o,         // bursts of an accepted transfer remain
    output logic [CLIENTS-1:0]            last_o,         // the burst split off is the transfer's last
    input  logic [CLIENTS-1:0]            burst_ready_i,  // direction's own condition
    input  logic [CLIENTS-1:0]            hold_i,         // held back below its priority
    input  logic [CLIENTS-1:0]            only_i,         // when set, the only clients granted
    input  logic                          issue_en_i,
    output logic                          wait_grant_o,   // grant forced by the wait bound
    output logic                          wait_full_o,    // a burst has waited MS_WAIT cycles

    // Address channel
    output logic [  AXI_ID_W-1:0] a_id_o,
    output logic [AXI_ADDR_W-1:0] a_addr_o,
    output logic [           7:0] a_len_o,
    output logic                  a_valid_o,
    input  logic                  a_ready_i,
    output logic [  CLIENT_W-1:0] a_client_o,

    // Outstanding burst records
    input  logic                burst_done_i,
    input  logic [CLIENT_W-1:0] head_client_i,
    output logic [  INFO_W-1:0] head_info_o,    // burst address, final burst flag
    output logic [ CLIENTS-1:0] info_valid_o,
    output logic                idle_o
);

  localparam int unsigned COUNT_W = $clog2(AXI_MAX_OUTSTANDING + 1);

  // Burst splitters
  logic [   CLIENTS-1:0]                 split_valid;
  logic [   CLIENTS-1:0][AXI_ADDR_W-1:0] split_addr;
  logic [   CLIENTS-1:0][     LEN_W-1:0] split_len;
  logic [   CLIENTS-1:0]                 split_last;

  // Outstanding burst records
  logic [   CLIENTS-1:0]                 info_ready;
  logic [   CLIENTS-1:0]                 info_valid;
  logic [   CLIENTS-1:0][    INFO_W-1:0] info_data;
  logic [   CLIENTS-1:0]                 info_pop;

  // Arbitration and address register
  logic [   CLIENTS-1:0]                 allowed;
  logic [   CLIENTS-1:0]                 eligible;
  logic [   CLIENTS-1:0]                 winner;
  logic [   CLIENTS-1:0]                 grant;
  logic                                  issue_ok;
  logic                                  grant_any;
  logic                                  a_free;
  logic [  CLIENT_W-1:0]                 grant_client;
  logic [AXI_ADDR_W-1:0]                 grant_addr;
  logic [     LEN_W-1:0]                 grant_len;
  logic                                  a_valid_q;
  logic [  CLIENT_W-1:0]                 a_client_q;
  logic [AXI_ADDR_W-1:0]                 a_addr_q;
  logic [     LEN_W-1:0]                 a_len_q;
  logic [   COUNT_W-1:0]                 count_d;
  logic [   COUNT_W-1:0]                 count_q;

  // Wait bound
  logic [   CLIENTS-1:0]                 wait_ready;
  logic [   CLIENTS-1:0]                 wait_full;
  logic [   CLIENTS-1:0]                 wait_first;  // full count that takes the next grant
  logic [   CLIENTS-1:0][ MS_WAIT_W-1:0] wait_d;
  logic [   CLIENTS-1:0][ MS_WAIT_W-1:0] wait_q;

  // PER-CLIENT SPLIT AND RECORDS
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    localparam int unsigned DEPTH = INFO_DEPTH[c];

    logic [$clog2(DEPTH+1)-1:0] info_count;

    dgn_burst_split #(
        .WINDOW_BEATS(WINDOW_BEATS[c])
    ) u_split (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_valid_i  (req_valid_i[c]),
        .req_i        (req_i[c]),
        .req_ready_o  (req_ready_o[c]),
        .burst_valid_o(split_valid[c]),
        .burst_addr_o (split_addr[c]),
        .burst_len_o  (split_len[c]),
        .burst_last_o (split_last[c]),
        .burst_take_i (grant[c])
    );

    dgn_fifo #(
        .WIDTH(INFO_W),
        .DEPTH(DEPTH)
    ) u_info (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (grant[c]),
        .in_ready_o (info_ready[c]),
        .in_data_i  ({split_addr[c][AXI_ADDR_W-1:BEAT_BYTES_W], split_last[c]}),
        .out_valid_o(info_valid[c]),
        .out_ready_i(info_pop[c]),
        .out_data_o (info_data[c]),
        .count_o    (info_count)
    );

    `DGN_ASSERT(InfoCountBound_A, int'(info_count) <= DEPTH)

    if (DEPTH < AXI_MAX_OUTSTANDING) begin : g_capped
      `DGN_COVER(CapReached_C, split_valid[c] && !info_ready[c])
    end
  end

  assign split_len_o = split_len;
  assign open_o = split_valid;
  assign last_o = split_last;
  assign info_valid_o = info_valid;

  // ARBITRATION
  assign allowed = (only_i == '0) ? '1 : only_i;
  assign eligible = split_valid & info_ready & burst_ready_i & ~hold_i & allowed;
  assign a_free = !a_valid_q || a_ready_i;

  // A burst of a bounded client that has waited MS_WAIT cycles takes the next grant alone,
  // past the priorities and its hold-back, but not past only_i. Of two such bursts the higher
  // client goes first.
  always_comb begin
    wait_first = '0;
    for (int unsigned i = 0; i < CLIENTS; i++) begin
      if (wait_full[PRIORITY[i]] && allowed[PRIORITY[i]] && (wait_first == '0)) begin
        wait_first[PRIORITY[i]] = 1'b1;
      end
    end
  end

  always_comb begin
    winner = '0;
    if (wait_first != '0) begin
      winner = wait_first;
    end else begin
      for (int unsigned i = 0; i < CLIENTS; i++) begin
        if (eligible[PRIORITY[i]] && (winner == '0)) begin
          winner[PRIORITY[i]] = 1'b1;
        end
      end
    end
  end

  assign issue_ok = a_free && issue_en_i && (count_q < COUNT_W'(AXI_MAX_OUTSTANDING));
  assign grant = issue_ok ? winner : '0;
  assign grant_any = |grant;
  assign grant_o = grant;
  assign wait_grant_o = (grant & wait_full) != '0;
  assign wait_full_o = wait_full != '0;

  // WAIT BOUND
  // Counts the cycles in which a bounded client has a burst it could issue but for the other
  // clients and its hold-back, and restarts on its grant or once it has none.
  assign wait_ready = WAIT_CLIENTS & split_valid & info_ready & burst_ready_i;

  always_comb begin
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      wait_full[c] = (wait_q[c] == MS_WAIT_W'(MS_WAIT));
      wait_d[c] = wait_q[c];
      if (!wait_ready[c] || grant[c]) begin
        wait_d[c] = '0;
      end else if (!wait_full[c]) begin
        wait_d[c] = wait_q[c] + MS_WAIT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_d;
    end
  end

  always_comb begin
    grant_client = '0;
    grant_addr   = '0;
    grant_len    = '0;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      grant_client |= {CLIENT_W{grant[c]}} & CLIENT_W'(c);
      grant_addr |= {AXI_ADDR_W{grant[c]}} & split_addr[c];
      grant_len |= {LEN_W{grant[c]}} & split_len[c];
    end
  end

  // ADDRESS REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (a_free) begin
      a_valid_q <= grant_any;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_client_q <= '0;
      a_addr_q   <= '0;
      a_len_q    <= '0;
    end else if (grant_any) begin
      a_client_q <= grant_client;
      a_addr_q   <= grant_addr;
      a_len_q    <= grant_len;
    end
  end

  assign a_valid_o = a_valid_q;
  assign a_id_o = {a_client_q, (AXI_ID_W - CLIENT_W)'(0)};
  assign a_addr_o = a_addr_q;
  assign a_len_o = 8'(a_len_q);
  assign a_client_o = a_client_q;

  // OUTSTANDING COUNT
  always_comb begin
    count_d = count_q;
    if (grant_any && !burst_done_i) begin
      count_d = count_q + COUNT_W'(1);
    end else if (!grant_any && burst_done_i) begin
      count_d = count_q - COUNT_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // RECORD RETIREMENT
  always_comb begin
    info_pop = '0;
    info_pop[head_client_i] = burst_done_i;
  end

  assign head_info_o = info_data[head_client_i];
  assign idle_o = (count_q == '0) && (split_valid == '0);

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(AValidKnown_A, a_valid_o)
  `DGN_ASSERT_HANDSHAKE(AHandshake_A, a_valid_o, a_ready_i, {a_id_o, a_addr_o, a_len_o})
  `DGN_ASSERT(CountBound_A, count_q <= COUNT_W'(AXI_MAX_OUTSTANDING))
  `DGN_ASSERT(AInWindow_A,
              a_valid_o |-> (int'(a_addr_o[BEAT_BYTES_W+:LEN_W]) + int'(a_len_o) < AXI_MAX_BURST))

  `DGN_COVER(AllOutstanding_C, count_q == COUNT_W'(AXI_MAX_OUTSTANDING))

  // A waiting burst stays ready until it is granted, so a full count always has one to send.
  `DGN_ASSERT(WaitReadyHeld_A, (wait_full & ~wait_ready) == '0)
  `DGN_ASSERT(WaitOnlyBounded_A, (wait_full & ~WAIT_CLIENTS) == '0)
  `DGN_ASSERT(WaitGrantAlone_A, ((wait_full & allowed) != '0) |-> ((grant & ~wait_first) == '0))
  `DGN_ASSERT(WaitGrantNext_A, (((wait_full & allowed) != '0) && issue_ok) |-> (grant == wait_first))
  `DGN_ASSERT(OnlyAllowed_A, (grant & ~allowed) == '0)
  `DGN_COVER(WaitPastOnly_C, (wait_full & ~allowed) != '0)
  `DGN_COVER(WaitGrant_C, wait_grant_o)

`ifndef SYNTHESIS
  // A ready burst is granted within MS_WAIT + N cycles, where N counts the cycles in which the
  // channel could not take a burst: the address register held by a low ready, all bursts
  // outstanding, issue disabled (the W order queue full), a higher bounded client going first
  // after its own wait, or only_i leaving the client out. With none of these, N = 0 and the
  // grant comes in the cycle the count reaches MS_WAIT, with the address valid a cycle later.
  for (genvar c = 0; c < CLIENTS; c++) begin : g_wait_check
    if (WAIT_CLIENTS[c]) begin : g_bounded
      int unsigned ready_age_q;
      int unsigned ready_blocked_q;
      logic        blocked;

      assign blocked = !issue_ok || (wait_full[c] && !wait_first[c]) || !allowed[c];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ready_age_q     <= 0;
          ready_blocked_q <= 0;
        end else if (!wait_ready[c] || grant[c]) begin
          ready_age_q     <= 0;
          ready_blocked_q <= 0;
        end else begin
          ready_age_q     <= ready_age_q + 1;
          ready_blocked_q <= ready_blocked_q + int'(blocked);
        end
      end

      `DGN_ASSERT(WaitBound_A, wait_ready[c] |-> (ready_age_q <= MS_WAIT + ready_blocked_q))
    end
  end
`endif

endmodule
