// Shared state of the AXI manager testbench: knobs, error map, memory and shadow.
package tb_axi_pkg;
  import dgn_pkg::*;

  typedef logic [AXI_ADDR_W-1:0] addr_t;

  localparam addr_t BEAT_BYTES = addr_t'(AXI_STRB_W);
  localparam addr_t WINDOW_BEATS = addr_t'(AXI_BURST_BOUNDARY) / BEAT_BYTES;
  localparam addr_t BOUNDARY = addr_t'(AXI_BURST_BOUNDARY);
  typedef logic [AXI_DATA_W-1:0] line_t;
  typedef logic [AXI_STRB_W-1:0] mask_t;

  // SUBORDINATE KNOBS
  int unsigned read_latency = 80;  // cycles from AR handshake to the first R beat
  int unsigned read_jitter = 24;  // extra random latency per burst
  int unsigned write_latency = 4;  // cycles from WLAST to B
  int unsigned write_jitter = 24;
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned aw_wait_pct = 50;  // write bursts whose AWREADY waits for their WVALID
  int unsigned w_ready_pct = 75;
  int unsigned r_valid_pct = 80;
  int unsigned b_valid_pct = 70;
  bit r_interleave = 1'b1;  // switch IDs between beats, not only between bursts

  // ERROR MAP
  typedef struct packed {
    logic       write;
    addr_t      base;
    addr_t      limit;  // exclusive
    logic [1:0] resp;
  } err_range_t;

  err_range_t err_ranges[$];

  function automatic logic [1:0] resp_at(input logic write, input addr_t addr);
    foreach (err_ranges[i]) begin
      if ((err_ranges[i].write == write) && (addr >= err_ranges[i].base)
          && (addr < err_ranges[i].limit)) begin
        return err_ranges[i].resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  // Reference burst rule: INCR bursts inside aligned windows, 512 bytes for reads and for most
  // write clients, 256 bytes for the encoder's writes
  function automatic int unsigned burst_beats(input addr_t addr, input int unsigned left,
                                              input addr_t window = WINDOW_BEATS);
    int unsigned room;
    room = 32'(window - (addr / BEAT_BYTES) % window);
    return (left < room) ? left : room;
  endfunction

  function automatic addr_t write_window(input int c);
    return (c == WR_ENC) ? addr_t'(ENC_WR_WINDOW) : WINDOW_BEATS;
  endfunction

  // MEMORY CONTENTS
  // Lines never written read as a pattern derived from their address.
  function automatic line_t pattern(input addr_t addr);
    line_t        value;
    logic  [63:0] seed;
    seed = 64'(addr / BEAT_BYTES) * 64'h9E37_79B9_7F4A_7C15;
    for (int k = 0; k < AXI_DATA_W / 32; k++) begin
      value[32*k+:32] = seed[63:32] ^ seed[31:0] ^ (32'(k) * 32'h85EB_CA6B);
      seed = {seed[50:0], seed[63:51]} + 64'h632B_E59B_D9B4_E019;
    end
    return value;
  endfunction

  function automatic line_t merge(input line_t base, input line_t data, input mask_t mask);
    line_t value;
    value = base;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (mask[b]) value[8*b+:8] = data[8*b+:8];
    end
    return value;
  endfunction

  // Written by the subordinate model only, keyed by line address
  line_t mem_data[addr_t];
  mask_t mem_mask[addr_t];

  // Written by the checker only, from the bytes the clients sent
  line_t shadow_data[addr_t];
  mask_t shadow_mask[addr_t];

  // Bus log written by the subordinate model
  logic [AXI_ID_W-1:0] ar_log[$];
  logic [AXI_ID_W-1:0] aw_log[$];
  int unsigned rd_outstanding_max;
  int unsigned wr_outstanding_max;
  int unsigned ms_outstanding_max;

  int unsigned errors;

  function automatic void fail(input string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic line_t mem_read(input addr_t addr);
    addr_t line;
    line = addr / BEAT_BYTES;
    if (mem_data.exists(line)) return merge(pattern(addr), mem_data[line], mem_mask[line]);
    return pattern(addr);
  endfunction

  function automatic line_t shadow_read(input addr_t addr);
    addr_t line;
    line = addr / BEAT_BYTES;
    if (shadow_data.exists(line)) begin
      return merge(pattern(addr), shadow_data[line], shadow_mask[line]);
    end
    return pattern(addr);
  endfunction

endpackage
