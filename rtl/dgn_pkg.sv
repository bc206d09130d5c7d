// Shared parameters and types of the Dungun-LDPC codec.
package dgn_pkg;

  // CODE FAMILY
  localparam int unsigned Z = 256;  // circulant size
  localparam int unsigned KB = 130;  // information block columns
  localparam int unsigned MB_MIN = 12;  // parity block rows, smallest code
  localparam int unsigned MB_MIDDLE = 16;  // parity block rows, middle code
  localparam int unsigned MB_MAX = 20;  // parity block rows, largest code
  localparam int unsigned NB_MAX = KB + MB_MAX;
  localparam int unsigned GROUPS = 4;  // row groups
  localparam int unsigned GROUP_W = $clog2(GROUPS);  // group of a block row, its low bits
  localparam int unsigned ROWS_PER_GROUP_MAX = MB_MAX / GROUPS;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = 2;  // slot index
  localparam int unsigned ROW_W = 5;  // block row number 0..19
  localparam int unsigned MB_W = 5;  // parity block rows, up to 20
  localparam int unsigned ROW_IDX_W = 3;  // row index within a group
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned COL_W = 8;  // block column number 0..149
  localparam int unsigned ROW_WEIGHT_MAX = 64;
  localparam int unsigned CT_PORT_HOLD = 16;  // cycles before the walk or window goes first

  // Sector, metadata and puncturing limits
  localparam int unsigned INFO_BYTES = KB * Z / 8;  // 4160
  localparam int unsigned COL_BYTES = Z / 8;  // 32
  localparam int unsigned MQ_MAX = 8;  // metadata in 8-byte units
  localparam int unsigned PQ_MAX = 32;  // punctured bits in 8-bit units
  localparam int unsigned SIZE_W = 3;
  localparam int unsigned MQ_W = 4;  // 0..MQ_MAX
  localparam int unsigned MQ_TAIL_W = $clog2(COL_BYTES / 8);  // metadata units past a whole column
  localparam int unsigned PQ_W = 6;  // 0..PQ_MAX
  localparam int unsigned COL_BYTES_W = 6;  // 0..32 bytes of a column
  localparam int unsigned IMAGE_LEN_W = 13;  // stored image in bytes, up to 4800

  // Bit-flipping core
  localparam int unsigned BF_LANES = 8;  // block columns a cycle
  localparam int unsigned BF_WORDS = (NB_MAX + BF_LANES - 1) / BF_LANES;  // 19
  localparam int unsigned BF_WORD_W = 5;
  localparam int unsigned BF_PARITY_WORD = KB / BF_LANES;  // 16, first word with parity
  localparam int unsigned BF_SCHED_LEN = 8;
  localparam int unsigned BF_THR_W = 3;
  localparam int unsigned BF_SCHED_W = BF_SCHED_LEN * BF_THR_W;
  localparam int unsigned BF_SCHEDS = 4;
  localparam int unsigned ITER_W = 6;  // iteration caps 1..63
  localparam int unsigned ITER_COUNT_W = 8;  // iterations reported in a completion
  localparam int unsigned SYND_WEIGHT_W = 13;  // syndrome weight 0..5120
  localparam int unsigned CORRECTED_COUNT_W = 16;  // corrected bits of a job
  localparam int unsigned BF_RD_LAT = 2;  // plane read latency seen by the result writer
  localparam int unsigned CRC_LAT = 2;  // crc32 output follows its last input by this

  // Min-sum engine
  localparam int unsigned APP_W = 7;  // posterior, Q and initial values
  localparam int unsigned APP_MAG_W = APP_W - 1;
  localparam int unsigned APP_MAX = 63;  // saturation is symmetric
  localparam int unsigned MSG_CODE_W = 4;  // stored minimum, soft-bit magnitude code
  localparam int unsigned MSG_CODES = 16;
  localparam int unsigned LLR_CODE_W = 4;  // channel code, sign in bit 3
  localparam int unsigned LLR_ENTRIES = 8;
  localparam int unsigned LLR_HARD_ENTRY = 6;  // hard stage: entry 6 for a 0, 7 for a 1
  localparam int unsigned MS_OFFSET_W = 4;
  localparam int unsigned POS_W = 6;  // static position of an edge in its row
  localparam int unsigned EDGES_MAX = KB * GROUPS + 3 + 2 * (MB_MAX - 1);  // 561
  localparam int unsigned EDGE_W = 10;
  localparam int unsigned IMAGES_MAX = 5;
  localparam int unsigned NIMG_W = 3;
  localparam int unsigned EST_ONES_W = 16;  // ones of a stored image, up to 38,400
  localparam int unsigned EST_OFFSET_W = 8;  // refined offset, signed eighths of a step
  localparam int unsigned EST_WEIGHT_PER_ROW = 112;  // weight limit per block row, 7/16 of Z
  localparam logic [SYND_WEIGHT_W-1:0] EST_NO_WEIGHT = SYND_WEIGHT_W'(2 ** SYND_WEIGHT_W - 1);  // least weight with no image taking part
  localparam int unsigned REGION_W = 3;  // reads that returned 1, 0..5
  localparam int unsigned APP_COUNTS_W = Z * REGION_W;  // count fields of an APP word
  localparam int unsigned ROW_SYND_W = 9;  // unsatisfied checks of one row, 0..256
  localparam int unsigned MS_ROW_BOUND = 16;  // cycles a row may add to a pass in the release bound

  // XOR jobs
  localparam int unsigned XOR_SOURCES_MAX = 64;
  localparam int unsigned SRC_COUNT_W = 7;  // sources of a job, 1..64
  localparam int unsigned LIST_BEAT_ENTRIES = COL_BYTES / 8;  // 64-bit addresses a list beat

  // Error-floor post-processor
  localparam int unsigned PP_LIST = 16;  // suspect list entries, the largest PP_WMAX
  localparam int unsigned PP_WEIGHT_W = 5;  // PP_WMAX and the weight that started a run, 0..16
  localparam int unsigned PP_LIST_W = $clog2(PP_LIST);
  localparam logic [PP_WEIGHT_W-1:0] PP_WMAX_RESET = '0;  // post-processor off
  localparam logic [ITER_W-1:0] PP_CAP_RESET = ITER_W'(30);
  localparam int unsigned PP_ERASE_MAG = 3;  // magnitude of an erased bit, with its channel sign

  // Soft-bit tables in APP units (8 units per unit of LLR). Message code i stands for
  // 2 atanh((2i + 1) / 32), at most MS_MSG_LIMIT, and |Q| takes code i when it reaches
  // MS_QUANT_EDGE[i], the rounded 2 atanh(i / 16). Channel magnitude j stands for
  // 2 atanh((2j + 1) / 16).
  // The limit keeps a weight-4 column and a channel value of up to 11 within +-63 at offset 2.
  // A clipped posterior would lose part of a message that the next pass still subtracts.
  localparam int unsigned MS_MSG_LIMIT = 15;
  localparam logic [MSG_CODES-1:0][APP_MAG_W-1:0] MS_DEQUANT = {
    6'd15, 6'd15, 6'd15, 6'd15, 6'd14, 6'd13, 6'd11, 6'd9,
    6'd8, 6'd7, 6'd6, 6'd5, 6'd4, 6'd3, 6'd2, 6'd1
  };
  localparam logic [MSG_CODES-1:0][APP_MAG_W-1:0] MS_QUANT_EDGE = {
    6'd27, 6'd22, 6'd18, 6'd16, 6'd13, 6'd12, 6'd10, 6'd9,
    6'd8, 6'd6, 6'd5, 6'd4, 6'd3, 6'd2, 6'd1, 6'd0
  };
  localparam logic [LLR_ENTRIES-1:0][APP_MAG_W-1:0] LLR_MAG = {
    6'd27, 6'd18, 6'd13, 6'd10, 6'd8, 6'd5, 6'd3, 6'd1
  };

  // Job engine
  localparam int unsigned TAGS = 64;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned TAG_COUNT_W = TAG_W + 1;  // 0..TAGS
  localparam int unsigned SLOT_USE_W = TAG_W + 1;  // jobs holding a slot, 0..TAGS
  localparam int unsigned CID_W = 16;
  localparam int unsigned RING_IDX_W = 12;
  localparam int unsigned SQE_BYTES = 64;
  localparam int unsigned CQE_BYTES = 16;

  // NSRC and CHECK of an XOR job, kept in the LLR word of its entry from the fetch on
  typedef struct packed {
    logic [LLR_ENTRIES*LLR_CODE_W-SRC_COUNT_W-2:0] rsvd;
    logic check;
    logic [SRC_COUNT_W-1:0] nsrc;
  } dgn_xor_word_t;

  // AXI
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_MAX_BURST = 16;  // beats
  localparam int unsigned AXI_BURST_BOUNDARY = 512;  // bytes, no burst crosses it
  localparam int unsigned AXI_MAX_OUTSTANDING = 16;  // per direction
  localparam int unsigned AXI_R_SLICE_DEPTH = 2;  // R beats taken ahead of their client
  localparam int unsigned XFER_BEATS_W = 8;  // beats of one transfer, 1..255
  localparam int unsigned RD_CLIENTS = 4;
  localparam int unsigned WR_CLIENTS = 4;
  localparam int unsigned MS_RD_MAX_OUTSTANDING = 2;
  localparam int unsigned MS_WAIT = 8192;  // cycles a ready min-sum burst waits before it goes first
  localparam int unsigned MS_WAIT_W = $clog2(MS_WAIT + 1);

  // Read clients (ID[3:2])
  localparam int unsigned RD_RING = 0;
  localparam int unsigned RD_LOAD = 1;
  localparam int unsigned RD_MS = 2;
  localparam int unsigned RD_ENC = 3;

  // Write clients (ID[3:2])
  localparam int unsigned WR_FAST = 0;
  localparam int unsigned WR_MS = 1;
  localparam int unsigned WR_ENC = 2;
  localparam int unsigned WR_CPL = 3;

  // Encoder output bursts stay inside an aligned window of this many beats (256 bytes)
  localparam int unsigned ENC_WR_WINDOW = 8;

  // Cycles without a beat from the encoder while its stream flag is high
  localparam int unsigned ENC_STREAM_GAPS = 3;

  // Encoder tail: its last source beats wait until W has at most ENC_TAIL_BEATS beats to carry
  // ahead of them. One more than the R slice holds keeps the last beat off the port until the
  // first of them is taken. The tail starts one beat earlier for each register between the
  // write side's condition and the gate, and the limit is what a stream at one beat a cycle
  // keeps buffered and one beat of another client, so that such a stream does not wait.
  localparam int unsigned ENC_TAIL_SRC = AXI_R_SLICE_DEPTH + 1;
  localparam int unsigned ENC_TAIL_LEAD = 3;
  localparam int unsigned ENC_TAIL_BEATS = ENC_WR_WINDOW + 2;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // REGISTER MAP
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned VERSION_MINOR_LSB = 0;
  localparam int unsigned VERSION_MAJOR_LSB = 16;
  localparam logic [15:0] VERSION_MAJOR = 16'd1;
  localparam logic [15:0] VERSION_MINOR = 16'd3;
  localparam logic [31:0] VERSION_VALUE =
      (32'(VERSION_MAJOR) << VERSION_MAJOR_LSB) | (32'(VERSION_MINOR) << VERSION_MINOR_LSB);

  localparam logic [15:0] REG_VERSION = 16'h0000;
  localparam logic [15:0] REG_CTRL = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_IRQ_CLEAR = 16'h0018;
  localparam logic [15:0] REG_SQ_BASE_LO = 16'h0020;
  localparam logic [15:0] REG_SQ_BASE_HI = 16'h0024;
  localparam logic [15:0] REG_SQ_SIZE = 16'h0028;
  localparam logic [15:0] REG_SQ_TAIL = 16'h002C;
  localparam logic [15:0] REG_SQ_HEAD = 16'h0030;
  localparam logic [15:0] REG_CQ_BASE_LO = 16'h0040;
  localparam logic [15:0] REG_CQ_BASE_HI = 16'h0044;
  localparam logic [15:0] REG_CQ_SIZE = 16'h0048;
  localparam logic [15:0] REG_CQ_HEAD = 16'h004C;
  localparam logic [15:0] REG_CQ_TAIL = 16'h0050;
  localparam logic [15:0] REG_ABORT_CID = 16'h0060;
  localparam logic [15:0] REG_ABORT_STATUS = 16'h0064;
  localparam logic [15:0] REG_BF_ITER_CAP = 16'h0070;
  localparam logic [15:0] REG_MS_ITER_CAP = 16'h0074;
  localparam logic [15:0] REG_MS_OFFSET = 16'h0078;
  localparam logic [15:0] REG_BF_SCHED0 = 16'h0080;  // four registers, stride 4
  localparam logic [15:0] REG_SLOT_CTRL0 = 16'h00A0;  // four registers, stride 4
  localparam logic [15:0] REG_SLOT_STATUS0 = 16'h00B0;
  localparam logic [15:0] REG_SLOT_CFG0 = 16'h00C0;
  localparam logic [15:0] REG_STAT_DECODES = 16'h0100;
  localparam logic [15:0] REG_STAT_CORRECTED = 16'h0104;
  localparam logic [15:0] REG_STAT_UNCORR = 16'h0108;
  localparam logic [15:0] REG_STAT_CRC_FAIL = 16'h010C;
  localparam logic [15:0] REG_STAT_BITS = 16'h0110;
  localparam logic [15:0] REG_STAT_ITERS = 16'h0114;
  localparam logic [15:0] REG_ERR_ADDR_LO = 16'h0120;
  localparam logic [15:0] REG_ERR_ADDR_HI = 16'h0124;
  localparam logic [15:0] REG_ERR_INFO = 16'h0128;
  localparam logic [15:0] REG_ERR_COUNT = 16'h012C;
  localparam logic [15:0] REG_CT_WINDOW = 16'h4000;  // slot s at +0x1000*s
  localparam logic [15:0] CT_SLOT_STRIDE = 16'h1000;

  // Register fields
  localparam int unsigned CTRL_EN_BIT = 0;
  localparam int unsigned CTRL_RESUME_BIT = 1;
  localparam int unsigned CTRL_STAT_CLR_BIT = 2;

  localparam int unsigned STATUS_IDLE_BIT = 0;
  localparam int unsigned STATUS_HALTED_BIT = 1;
  localparam int unsigned STATUS_ENABLED_BIT = 2;
  localparam int unsigned STATUS_BUSY_TAGS_LSB = 8;

  localparam int unsigned IRQ_CPL_BIT = 0;
  localparam int unsigned IRQ_HALT_BIT = 1;
  localparam int unsigned IRQ_DATA_ERR_BIT = 2;
  localparam int unsigned IRQ_ABORT_BIT = 3;
  localparam int unsigned IRQ_SLOT_BIT = 4;
  localparam int unsigned IRQ_CAUSES = 5;

  localparam int unsigned CQ_TAIL_PHASE_BIT = 16;
  localparam int unsigned SQ_BASE_LO_LSB = 6;  // 64-byte entries
  localparam int unsigned CQ_BASE_LO_LSB = 4;  // 16-byte entries

  localparam int unsigned ABORT_PENDING_BIT = 0;
  localparam int unsigned ABORT_FOUND_BIT = 1;
  localparam int unsigned ABORT_NOT_FOUND_BIT = 2;
  localparam int unsigned ABORT_LATE_BIT = 3;
  localparam int unsigned ABORT_CID_LSB = 16;

  localparam int unsigned SLOT_ENABLED_BIT = 0;
  localparam int unsigned SLOT_CHECKING_BIT = 1;
  localparam int unsigned SLOT_REJECTED_BIT = 2;
  localparam int unsigned SLOT_ERR_LSB = 4;
  localparam int unsigned SLOT_USE_LSB = 8;

  localparam int unsigned SLOT_CTRL_EN_BIT = 0;

  localparam int unsigned SLOT_CFG_MB_LSB = 0;
  localparam int unsigned SLOT_CFG_M_LSB = 8;
  localparam int unsigned SLOT_CFG_X_LSB = 16;

  localparam int unsigned ERR_INFO_RESP_LSB = 0;
  localparam int unsigned ERR_INFO_WRITE_BIT = 2;
  localparam int unsigned ERR_INFO_CLIENT_LSB = 3;
  localparam int unsigned ERR_INFO_VALID_BIT = 8;
  localparam int unsigned ERR_INFO_CID_LSB = 16;

  // Reset values
  localparam logic [ITER_W-1:0] BF_ITER_CAP_RESET = 6'd20;
  localparam logic [ITER_W-1:0] MS_ITER_CAP_RESET = 6'd30;
  localparam logic [3:0] MS_OFFSET_RESET = 4'd2;
  // Entry t-1 in bits 3t-1:3t-3; schedule 0 is the default.
  localparam logic [BF_SCHED_W-1:0] BF_SCHED0_RESET = {
    3'd3, 3'd3, 3'd3, 3'd3, 3'd3, 3'd3, 3'd4, 3'd4
  };
  localparam logic [BF_SCHED_W-1:0] BF_SCHED1_RESET = {
    3'd3, 3'd3, 3'd3, 3'd3, 3'd3, 3'd3, 3'd3, 3'd4
  };
  localparam logic [BF_SCHED_W-1:0] BF_SCHED2_RESET = {
    3'd3, 3'd3, 3'd3, 3'd3, 3'd3, 3'd3, 3'd3, 3'd3
  };
  localparam logic [BF_SCHED_W-1:0] BF_SCHED3_RESET = {
    3'd3, 3'd3, 3'd3, 3'd3, 3'd4, 3'd4, 3'd4, 3'd4
  };

  // ENUMS
  typedef enum logic [7:0] {
    OP_ENCODE   = 8'h01,
    OP_DECODE   = 8'h02,
    OP_ESTIMATE = 8'h03,
    OP_XOR      = 8'h04
  } dgn_opcode_e;

  typedef enum logic [1:0] {
    STAGE_BF   = 2'd0,
    STAGE_HARD = 2'd1,
    STAGE_SOFT = 2'd2,
    STAGE_XOR  = 2'd3   // min-sum engine command kind only, never a completion's STAGE
  } dgn_stage_e;

  typedef enum logic [3:0] {
    ST_OK            = 4'd0,
    ST_UNCORRECTABLE = 4'd1,
    ST_CRC_MISMATCH  = 4'd2,
    ST_ABORTED       = 4'd3,
    ST_READ_ERROR    = 4'd4,
    ST_WRITE_ERROR   = 4'd5,
    ST_BAD_DESC      = 4'd6,
    ST_BAD_SLOT      = 4'd7,
    ST_ESTIMATED     = 4'd8
  } dgn_status_e;

  typedef enum logic [2:0] {
    SLOT_ERR_NONE = 3'd0,
    SLOT_ERR_MB   = 3'd1,
    SLOT_ERR_M    = 3'd2,
    SLOT_ERR_ROW  = 3'd3,
    SLOT_ERR_WEIGHT = 3'd4,
    SLOT_ERR_UNWRITTEN = 3'd5
  } dgn_slot_err_e;

  // Outcome of the bit-flipping decoder handed to the result writer
  typedef enum logic [1:0] {
    BF_CONVERGED = 2'd0,
    BF_FAILED    = 2'd1,
    BF_READ_ERR  = 2'd2,
    BF_ABORTED   = 2'd3
  } dgn_bf_result_e;

  // DESCRIPTORS
  typedef struct packed {
    logic [31:0] dw15;
    logic [31:0] dw14;
    logic [31:0] dw13;
    logic [31:0] dw12;
    logic [31:0] dw11;
    logic [31:0] llr;  // entry e in bits 4e+3:4e
    logic [63:0] dst;
    logic [63:0] imglist;
    logic [63:0] img0;
    logic [31:0] crc;
    logic [17:0] dw2_rsvd;
    logic [PQ_W-1:0] pq;
    logic [MQ_W-1:0] mq;
    logic [0:0] dw2_rsvd_b;
    logic [SIZE_W-1:0] size;
    logic check;  // XOR: compare the CRC
    logic [SRC_COUNT_W-1:0] nsrc;  // XOR: sources
    logic [2:0] dw1_rsvd_d;
    logic pp;  // decode: post-process a failing last min-sum stage
    logic [1:0] dw1_rsvd_c;
    logic [1:0] sched;
    logic [0:0] dw1_rsvd_b;
    logic [2:0] nimg;
    logic [1:0] dw1_rsvd_a2;
    logic [1:0] last;
    logic [1:0] dw1_rsvd_a1;
    logic [1:0] first;
    logic [1:0] dw1_rsvd_a0;
    logic [SLOT_W-1:0] slot;
    logic [CID_W-1:0] cid;
    logic [7:0] dw0_rsvd;
    logic [7:0] opcode;
  } dgn_sqe_t;  // 512 bits, dword 0 in the low bits

  typedef struct packed {
    logic [2:0] rsvd3;
    logic [PP_WEIGHT_W-1:0] pp_weight;
    logic [ITER_COUNT_W-1:0] iterations;
    logic [3:0] rsvd2;
    logic [RING_IDX_W-1:0] sq_head;
    logic [31:0] crc;
    logic [2:0] rsvd1;
    logic [SYND_WEIGHT_W-1:0] synd_weight;
    logic [CORRECTED_COUNT_W-1:0] corrected;
    logic phase;
    logic [6:0] rsvd0;
    logic rsvd0b;
    logic pp;  // the post-processor ran
    logic [1:0] stage;
    dgn_status_e status;
    logic [CID_W-1:0] cid;
  } dgn_cqe_t;  // 128 bits, dword 0 in the low bits

  // CODE TABLE VIEWS
  typedef struct packed {
    logic [MB_W-1:0] mb;
    logic [ROW_W-1:0] m;
    logic [SHIFT_W-1:0] x;
  } dgn_slot_cfg_t;

  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
    logic [SHIFT_W-1:0] shift;
  } dgn_circ_t;

  typedef dgn_circ_t [GROUPS-1:0] dgn_col_circs_t;  // indexed by group

  typedef struct packed {
    logic enabled;
    logic checking;
    logic rejected;
    dgn_slot_err_e err;
    logic [SLOT_USE_W-1:0] use_count;
  } dgn_slot_status_t;

  // APB window access to the code table
  typedef enum logic [1:0] {
    CT_WINDOW = 2'd0,  // code-table window word
    CT_CFG    = 2'd1,  // SLOT_CFG
    CT_CTRL   = 2'd2   // SLOT_CTRL
  } dgn_ct_kind_e;

  typedef struct packed {
    logic write;
    dgn_ct_kind_e kind;
    logic [SLOT_W-1:0] slot;
    logic [COL_W-1:0] col;
    logic [GROUP_W-1:0] group;
    logic [APB_DATA_W-1:0] wdata;
  } dgn_ct_req_t;

  typedef struct packed {
    logic err;
    logic [APB_DATA_W-1:0] rdata;
  } dgn_ct_rsp_t;

  // JOB COMMANDS AND RESPONSES
  typedef struct packed {
    logic [SIZE_W-1:0] size;  // S = 512 * (size + 1)
    logic [MQ_W-1:0]   mq;    // M = 8 * mq
    logic [PQ_W-1:0]   pq;    // P = 8 * pq
  } dgn_geom_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SLOT_W-1:0] slot;
    dgn_slot_cfg_t code;
    dgn_geom_t geom;
    logic [AXI_ADDR_W-1:0] img0;
    logic [AXI_ADDR_W-1:0] dst;
    logic [31:0] crc;
    logic [BF_SCHED_W-1:0] thresholds;
    logic [ITER_W-1:0] cap;
    logic estimate;  // img0 is image img_idx of an estimate, dst its record
    logic [NIMG_W-1:0] img_idx;
    logic img_last;
  } dgn_fp_cmd_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    dgn_status_e status;
    logic [ITER_COUNT_W-1:0] iterations;
    logic [CORRECTED_COUNT_W-1:0] corrected;
    logic [SYND_WEIGHT_W-1:0] synd_weight;
    logic [31:0] crc;
    logic pp;  // min-sum: the post-processor ran
    logic [PP_WEIGHT_W-1:0] pp_weight;  // min-sum: the weight that started it
  } dgn_job_rsp_t;  // fast-path, encoder and min-sum responses

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SLOT_W-1:0] slot;
    dgn_slot_cfg_t code;
    dgn_geom_t geom;
    logic [AXI_ADDR_W-1:0] src;
    logic [AXI_ADDR_W-1:0] dst;
  } dgn_enc_cmd_t;

  // Min-sum job, one stage or one XOR job
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SLOT_W-1:0] slot;
    dgn_slot_cfg_t code;
    dgn_geom_t geom;
    dgn_stage_e stage;  // STAGE_HARD, STAGE_SOFT or STAGE_XOR
    logic [NIMG_W-1:0] nimg;
    logic [SRC_COUNT_W-1:0] nsrc;  // XOR: sources, img0 is source 0 and imglist the others
    logic check;  // XOR: OK only on a matching CRC
    logic [AXI_ADDR_W-1:0] img0;
    logic [AXI_ADDR_W-1:0] imglist;
    logic [AXI_ADDR_W-1:0] dst;
    logic [31:0] crc;
    logic [LLR_ENTRIES-1:0][LLR_CODE_W-1:0] llr;
    logic [ITER_W-1:0] cap;
    logic [MS_OFFSET_W-1:0] offset;
    logic pp;  // post-process when this stage fails (the job's PP flag and LAST stage)
    logic [PP_WEIGHT_W-1:0] pp_wmax;
    logic [ITER_W-1:0] pp_cap;
  } dgn_ms_cmd_t;

  // Passes of the min-sum datapath
  typedef enum logic [1:0] {
    MS_OP_ITER  = 2'd0,  // decode update, writes Q and row state
    MS_OP_CHECK = 2'd1,  // syndrome only, no writes
    MS_OP_OUT   = 2'd2,  // hard decisions of a column in its natural order
    MS_OP_ERASE = 2'd3   // post-processor: listed checks' bits of Q to 0, no rotation
  } dgn_ms_op_e;

  // Last row that wrote a column
  typedef struct packed {
    logic valid;  // 0 after the input passes: message 0, shift 0
    logic [ROW_W-1:0] row;
    logic [SHIFT_W-1:0] shift;
    logic [POS_W-1:0] pos;
  } dgn_ms_writer_t;

  // One circulant of a pass, from the sequencer to the datapath
  typedef struct packed {
    dgn_ms_op_e kind;
    logic [COL_W-1:0] col;
    logic [ROW_W-1:0] row;
    logic [SHIFT_W-1:0] shift;  // 0 for MS_OP_OUT
    logic [POS_W-1:0] pos;
    logic [EDGE_W-1:0] edge_idx;  // edge-sign address
    logic fresh;  // first use of the row in this job: old message 0
    logic row_first;
    logic row_last;
    dgn_ms_writer_t writer;
  } dgn_ms_op_t;

  // End of a row in a pass, from the datapath to the sequencer
  typedef struct packed {
    dgn_ms_op_e kind;
    logic [ROW_W-1:0] row;
    logic [ROW_SYND_W-1:0] synd_weight;  // read-time checks (ITER) or exact (CHECK)
  } dgn_ms_row_done_t;

  // Outcome of the decode phase, from the sequencer
  typedef struct packed {
    logic converged;
    logic aborted;
    logic [ITER_COUNT_W-1:0] iterations;
    logic [SYND_WEIGHT_W-1:0] synd_weight;
  } dgn_ms_result_t;

  // Fields of a min-sum command kept for the whole stage
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SLOT_W-1:0] slot;
    logic [MB_W-1:0] mb;  // 0 for an XOR job
    dgn_geom_t geom;  // P = 0 for an XOR job
    logic [AXI_ADDR_W-1:0] img0;  // XOR: source 0, then the next list beat
    logic [AXI_ADDR_W-1:0] dst;
    logic [31:0] crc;
    logic [LLR_ENTRIES-1:0][LLR_CODE_W-1:0] llr;
    logic [ITER_W-1:0] cap;
    logic [MS_OFFSET_W-1:0] offset;
    logic xor_job;
    logic check;  // OK only on a matching CRC, set for every decode stage
  } dgn_ms_job_t;

  // Stage control of the min-sum engine
  typedef enum logic [3:0] {
    MS_IDLE,
    MS_LIST,     // image list read
    MS_CHECK,    // images 1 to NIMG - 1, one a cycle
    MS_INPUT,    // image reads into Q
    MS_DECODE,
    MS_OUTPUT,   // decisions to the destination
    MS_COUNT,    // image 0 again beside the decisions
    MS_FINISH,   // every transfer drains
    MS_RESPOND
  } dgn_ms_state_e;

  // Decoder to result writer
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic plane;
    logic [MB_W-1:0] mb;
    dgn_geom_t geom;
    logic [AXI_ADDR_W-1:0] dst;
    logic [31:0] crc;
    dgn_bf_result_e result;
    logic [ITER_COUNT_W-1:0] iterations;
    logic [SYND_WEIGHT_W-1:0] synd_weight;
    logic estimate;  // one image of an estimate, nothing to write but the record
    logic [NIMG_W-1:0] img_idx;
    logic img_last;
    logic [EST_ONES_W-1:0] ones;
  } dgn_wr_job_t;

  // Estimate record, one 32-byte beat, dword 0 in the low bits
  typedef struct packed {
    logic [EST_ONES_W-1:0] ones;
    logic [2:0] rsvd;
    logic [SYND_WEIGHT_W-1:0] weight;
  } dgn_est_image_t;  // 32 bits

  typedef struct packed {
    logic [31:0] dw7;
    logic [2:0] rsvd6;
    logic [SYND_WEIGHT_W-1:0] least;
    logic [EST_ONES_W-1:0] stored;
    logic [EST_OFFSET_W-1:0] offset;
    logic [2:0] rsvd5c;
    logic [IMAGES_MAX-1:0] part;
    logic rsvd5b;
    logic [NIMG_W-1:0] count;
    logic rsvd5a;
    logic few;
    logic edge_hi;
    logic edge_lo;
    logic rsvd5l;
    logic [NIMG_W-1:0] last;
    logic rsvd5f;
    logic [NIMG_W-1:0] first;
    dgn_est_image_t [IMAGES_MAX-1:0] image;
  } dgn_est_record_t;  // 256 bits

  // AXI CLIENT SIDE
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]   addr;
    logic [XFER_BEATS_W-1:0] beats;  // 1..255
  } dgn_xfer_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic err;
    logic last;  // last beat of the transfer
  } dgn_rbeat_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;  // last beat of the transfer
  } dgn_wbeat_t;

  typedef struct packed {
    logic valid;
    logic write;
    logic [1:0] client;
    logic [1:0] resp;
    logic [AXI_ADDR_W-1:0] addr;
  } dgn_axi_err_t;

  // COLUMN STREAM
  typedef struct packed {
    logic [Z-1:0] data;
    logic [COL_W-1:0] col;
    logic err;  // read error on a beat that fed this column
    logic last;
  } dgn_col_t;

  // REGISTER VIEWS
  typedef struct packed {
    logic en;
    logic en_rise;  // one cycle, ring pointers restart
    logic [AXI_ADDR_W-1:0] sq_base;
    logic [RING_IDX_W-1:0] sq_size;  // entries - 1
    logic [RING_IDX_W-1:0] sq_tail;
    logic [AXI_ADDR_W-1:0] cq_base;
    logic [RING_IDX_W-1:0] cq_size;
    logic [RING_IDX_W-1:0] cq_head;
    logic [ITER_W-1:0] bf_cap;
    logic [ITER_W-1:0] ms_cap;
    logic [3:0] ms_offset;
    logic [BF_SCHEDS-1:0][BF_SCHED_W-1:0] sched;
    logic [PP_WEIGHT_W-1:0] pp_wmax;  // PP_CTRL, written only while the engine is idle
    logic [ITER_W-1:0] pp_cap;
  } dgn_cfg_t;

  typedef struct packed {
    logic idle;
    logic halted;
    logic [TAG_COUNT_W-1:0] busy_tags;
    logic [RING_IDX_W-1:0] sq_head;
    logic [RING_IDX_W-1:0] cq_tail;
    logic cq_phase;
    logic abort_pending;
    logic abort_found;
    logic abort_not_found;
    logic abort_late;
    logic [CID_W-1:0] abort_cid;
    logic [CID_W-1:0] halt_cid;
  } dgn_eng_status_t;

  typedef struct packed {
    logic cpl;
    logic halt;
    logic data_err;
    logic abort_done;
  } dgn_eng_events_t;

  typedef struct packed {
    logic [31:0] decodes;
    logic [31:0] corrected;
    logic [31:0] uncorr;
    logic [31:0] crc_fail;
    logic [31:0] bits;
    logic [31:0] iters;
    logic [31:0] pp_runs;
    logic [31:0] pp_rescues;
  } dgn_stats_t;

  // HELPERS
  // Row contribution of a column through a circulant of shift s
  function automatic logic [Z-1:0] rotr(input logic [Z-1:0] v, input logic [SHIFT_W-1:0] s);
    return Z'({v, v} >> s);
  endfunction

  // Check view of a column's bits through a circulant of shift s. A left shift of the doubled
  // word keeps a subtraction of the shift off the rotator's select path.
  function automatic logic [Z-1:0] rotl(input logic [Z-1:0] v, input logic [SHIFT_W-1:0] s);
    return Z'(({v, v} << s) >> Z);
  endfunction

  // S + M in bytes
  // Puncturing does not enter the information length
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IMAGE_LEN_W-1:0] info_bytes(input dgn_geom_t g);
    return IMAGE_LEN_W'((32'(g.size) + 1) * 512 + 32'(g.mq) * 8);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Columns that carry stored information bits: 16 per 512 bytes of data, one per started
  // 32 bytes of metadata
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [COL_W-1:0] info_cols(input dgn_geom_t g);
    return ((COL_W'(g.size) + COL_W'(1)) << 4) + ((COL_W'(g.mq) + COL_W'(3)) >> 2);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Stored image length in bytes
  function automatic logic [IMAGE_LEN_W-1:0] image_bytes(input dgn_geom_t g,
                                                         input logic [MB_W-1:0] mb);
    return IMAGE_LEN_W'(32'(info_bytes(g)) + 32'(mb) * COL_BYTES - 32'(g.pq));
  endfunction

endpackage
