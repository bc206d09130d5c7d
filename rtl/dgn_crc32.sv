// zlib CRC-32 over 32 bytes a cycle, in two pipeline stages.

`include "dgn_assert.svh"

module dgn_crc32
  import dgn_pkg::*;
(
    input  logic                  clk_i,
    // The assertions' disable iff reads rst_ni on the clock, which lint reports as mixed use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  init_i,
    input  logic                  valid_i,
    input  logic [AXI_DATA_W-1:0] data_i,
    input  logic [           2:0] qwords_i,
    output logic [          31:0] crc_o
);

  localparam int unsigned CRC_W = 32;
  localparam int unsigned QWORD_W = 64;
  localparam int unsigned QWORDS = AXI_DATA_W / QWORD_W;
  localparam logic [CRC_W-1:0] POLY = 32'hEDB8_8320;  // reflected 0x04C11DB7

  typedef logic [AXI_DATA_W-1:0][CRC_W-1:0] data_matrix_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;
  typedef state_matrix_t [QWORDS-1:0] state_matrices_t;

  // MATRICES
  function automatic logic [CRC_W-1:0] shift_zero(input logic [CRC_W-1:0] crc);
    return (crc >> 1) ^ (crc[0] ? POLY : '0);
  endfunction

  // Row i is the remainder left by a one in bit i of a full beat from state 0.
  function automatic data_matrix_t build_data_matrix();
    data_matrix_t matrix;
    logic [CRC_W-1:0] crc;
    crc = POLY;
    for (int i = AXI_DATA_W - 1; i >= 0; i--) begin
      matrix[i] = crc;
      crc = shift_zero(crc);
    end
    return matrix;
  endfunction

  // Entry n-1 moves the state over n zero quadwords.
  function automatic state_matrices_t build_state_matrices();
    state_matrices_t matrices;
    for (int j = 0; j < CRC_W; j++) begin
      logic [CRC_W-1:0] crc;
      crc = CRC_W'(1) << j;
      for (int n = 0; n < QWORDS; n++) begin
        for (int b = 0; b < QWORD_W; b++) begin
          crc = shift_zero(crc);
        end
        matrices[n][j] = crc;
      end
    end
    return matrices;
  endfunction

  localparam data_matrix_t DATA_MATRIX = build_data_matrix();
  localparam state_matrices_t STATE_MATRICES = build_state_matrices();

  // STAGE 1: DATA REMAINDER
  // A short last beat is moved to the top of the word. Leading zeros add
  // nothing to the data remainder, and the state is advanced by its own length.
  logic [AXI_DATA_W-1:0] aligned;
  logic [     CRC_W-1:0] data_crc;
  logic                  valid_q;
  logic                  init_q;
  logic [           1:0] length_q;  // quadwords - 1
  logic [     CRC_W-1:0] data_crc_q;

  always_comb begin
    unique case (qwords_i)
      3'd1: aligned = {data_i[QWORD_W-1:0], {3 * QWORD_W{1'b0}}};
      3'd2: aligned = {data_i[2*QWORD_W-1:0], {2 * QWORD_W{1'b0}}};
      3'd3: aligned = {data_i[3*QWORD_W-1:0], {QWORD_W{1'b0}}};
      default: aligned = data_i;
    endcase
    data_crc = '0;
    for (int i = 0; i < AXI_DATA_W; i++) begin
      data_crc = data_crc ^ (aligned[i] ? DATA_MATRIX[i] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      init_q   <= 1'b0;
      length_q <= '0;
    end else begin
      valid_q  <= valid_i;
      init_q   <= init_i;
      length_q <= 2'(qwords_i - 3'd1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      data_crc_q <= data_crc;
    end
  end

  // STAGE 2: STATE UPDATE
  logic [CRC_W-1:0] crc_q;
  logic [CRC_W-1:0] base;
  logic [CRC_W-1:0] advanced;

  always_comb begin
    base = init_q ? '1 : crc_q;
    advanced = '0;
    for (int j = 0; j < CRC_W; j++) begin
      advanced = advanced ^ (base[j] ? STATE_MATRICES[length_q][j] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '1;
    end else if (valid_q) begin
      crc_q <= advanced ^ data_crc_q;
    end else if (init_q) begin
      crc_q <= '1;
    end
  end

  assign crc_o = ~crc_q;

  // ASSERTIONS
  `DGN_ASSERT_KNOWN(InitKnown_A, init_i)
  `DGN_ASSERT_KNOWN(ValidKnown_A, valid_i)
  `DGN_ASSERT(QwordsRange_A, valid_i |-> (qwords_i != '0 && int'(qwords_i) <= QWORDS))
  `DGN_ASSERT(DataKnown_A, valid_i |-> !$isunknown(data_i))
  `DGN_ASSERT_KNOWN(CrcKnown_A, crc_o)

  `DGN_COVER(ShortBeat_C, valid_i && int'(qwords_i) != QWORDS)
  `DGN_COVER(InitWithData_C, valid_i && init_i)

endmodule
