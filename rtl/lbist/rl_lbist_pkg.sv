// Logic BIST types and constants

package rl_lbist_pkg;

  // Build defaults
  localparam int DEFAULT_NUM_CHAIN = 64;
  localparam int DEFAULT_NUM_SCAN_IN = 4;
  localparam int DEFAULT_NUM_SCAN_OUT = 4;
  localparam int DEFAULT_NUM_DOMAIN = 4;
  localparam int DEFAULT_MAX_SHIFT = 4096;

`ifdef RL_LBIST_NO_TDR
  localparam bit BUILD_HAS_TDR = 1'b0;
`else
  localparam bit BUILD_HAS_TDR = 1'b1;
`endif

  // Build limits
  localparam int MAX_CHAIN = 256;
  localparam int MAX_CHANNEL = 16;
  localparam int MAX_DOMAIN = 8;

  // APB and register widths
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;
  localparam int APB_PROT_W = 3;
  localparam int WORD_ADDR_W = APB_ADDR_W - 2;

  // Configuration field widths
  localparam int SHIFT_W = 16;
  localparam int PATTERN_W = 16;
  localparam int PULSES_W = 2;
  localparam int DIVIDER_W = 4;
  localparam int SETTLE_W = 8;
  localparam int TIMEOUT_W = 16;
  localparam int SOURCE_W = 4;
  localparam int WATCHDOG_W = 48;
  localparam int PREAMBLE_INDEX_W = 8;

  // PRPG and MISR
  localparam int PRPG_W = 64;
  localparam int MISR_W = 64;
  localparam logic [PRPG_W-1:0] PRPG_TAPS = (PRPG_W'(1) << 9) | (PRPG_W'(1) << 34) |
      (PRPG_W'(1) << 61);
  localparam logic [MISR_W-1:0] MISR_TAPS = (MISR_W'(1) << 1) | (MISR_W'(1) << 3) |
      (MISR_W'(1) << 4);

  // Clock switch bound in clk cycles
  localparam int SWITCH_TIMEOUT = 1024;
  localparam int SWITCH_COUNT_W = $clog2(SWITCH_TIMEOUT + 1);

  // TDR frame
  localparam int TDR_W = 43;
  localparam int TDR_COUNT_W = 6;
  localparam int TDR_ADDR_LSB = 32;
  localparam int TDR_WRITE_BIT = 42;
  localparam int TDR_ERROR_BIT = 32;
  localparam int TDR_READY_BIT = 33;

  // Register offsets (bytes)
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_MAX_SHIFT = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CMD = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_MISR_LO = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_MISR_HI = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_POWERON = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_SHIFT_LEN = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_PATTERN_COUNT = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_STOP = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CAPTURE = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_DOMAIN_MASK = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_CAPTURE_TIMEOUT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_SEED_LO = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_SEED_HI = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_SIGNATURE_LO = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_SIGNATURE_HI = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_TESTER_CFG = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_CHAIN_MASK = 12'h080;
  localparam int CHAIN_MASK_WORDS = MAX_CHAIN / APB_DATA_W;

  // Register values
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4C42_0100;
  localparam logic [APB_DATA_W-1:0] CAPTURE_RESET = 32'h0000_0412;
  localparam logic [TIMEOUT_W-1:0] CAPTURE_TIMEOUT_RESET = 16'h0100;
  localparam logic [PULSES_W-1:0] POWERON_PULSES = 2'd2;

  // Commands
  typedef enum logic [3:0] {
    OP_NONE              = 4'd0,
    OP_START_LBIST       = 4'd1,
    OP_ENTER_COMPRESSION = 4'd2,
    OP_ENTER_BYPASS      = 4'd3,
    OP_EXIT_TESTER       = 4'd4,
    OP_ABORT             = 4'd5,
    OP_CLEAR_STATUS      = 4'd6
  } opcode_e;

  // Session modes
  typedef enum logic [1:0] {
    MODE_IDLE        = 2'd0,
    MODE_LBIST       = 2'd1,
    MODE_COMPRESSION = 2'd2,
    MODE_BYPASS      = 2'd3
  } mode_e;

  // Completion status
  typedef enum logic [2:0] {
    RESULT_NONE    = 3'd0,
    RESULT_PASS    = 3'd1,
    RESULT_FAIL    = 3'd2,
    RESULT_ABORTED = 3'd3,
    RESULT_TIMEOUT = 3'd4,
    RESULT_ERROR   = 3'd5
  } result_e;

  // Time-out sources beyond the domain indices
  localparam logic [SOURCE_W-1:0] SOURCE_SWITCH = 4'd8;
  localparam logic [SOURCE_W-1:0] SOURCE_WATCHDOG = 4'd9;

  // Rejection codes, in check order
  typedef enum logic [4:0] {
    ERR_NONE            = 5'd0,
    ERR_BAD_ACCESS      = 5'd1,
    ERR_LOCKED          = 5'd2,
    ERR_UNKNOWN_OPCODE  = 5'd3,
    ERR_RESERVED_BITS   = 5'd4,
    ERR_BUSY            = 5'd5,
    ERR_NOT_ALLOWED     = 5'd6,
    ERR_OCC_NOT_READY   = 5'd7,
    ERR_SHIFT_LEN       = 5'd8,
    ERR_PATTERN_COUNT   = 5'd9,
    ERR_STOP            = 5'd10,
    ERR_DOMAIN_MASK     = 5'd11,
    ERR_PULSES          = 5'd12,
    ERR_DIVIDER         = 5'd13,
    ERR_CAPTURE_TIMEOUT = 5'd14,
    ERR_SEED            = 5'd15
  } error_e;

  // Rejection sources
  typedef enum logic [1:0] {
    SRC_APB     = 2'd0,
    SRC_TDR     = 2'd1,
    SRC_POWERON = 2'd2
  } access_source_e;

  localparam int ERROR_COUNT_W = 8;

  // Run configuration, static while locked
  typedef struct packed {
    logic [SHIFT_W-1:0]    shift_len;
    logic [PATTERN_W-1:0]  pattern_count;
    logic                  stop_en;
    logic [PATTERN_W-1:0]  stop_pattern;
    logic [PULSES_W-1:0]   pulses;
    logic [DIVIDER_W-1:0]  divider;
    logic [SETTLE_W-1:0]   settle;
    logic [MAX_DOMAIN-1:0] domain_mask;
    logic [TIMEOUT_W-1:0]  capture_timeout;
    logic [PRPG_W-1:0]     seed;
    logic [MISR_W-1:0]     signature;
    logic                  pattern_mask_en;
  } lbist_cfg_t;

  // Session status, owned by rl_lbist_ctrl
  typedef struct packed {
    logic                 busy;
    mode_e                mode;
    logic                 codec_scan;
    result_e              result;
    logic [SOURCE_W-1:0]  timeout_source;
    logic                 tester_protocol;
    logic                 tester_timeout;
    logic                 occ_ready;
    logic                 occ_test;
    logic [PATTERN_W-1:0] captures;
  } lbist_status_t;

  // Tester shift-phase parts
  typedef enum logic [1:0] {
    PART_PREAMBLE = 2'd0,
    PART_INIT     = 2'd1,
    PART_SHIFT    = 2'd2
  } tester_part_e;

  // One PRPG step in Galois form
  function automatic logic [PRPG_W-1:0] prpg_step(input logic [PRPG_W-1:0] state);
    return {state[PRPG_W-2:0], state[PRPG_W-1]} ^ ({PRPG_W{state[PRPG_W-1]}} & PRPG_TAPS);
  endfunction

  // One MISR step in Galois form with its input vector
  function automatic logic [MISR_W-1:0] misr_step(input logic [MISR_W-1:0] state,
                                                  input logic [MISR_W-1:0] data);
    return {state[MISR_W-2:0], state[MISR_W-1]} ^ ({MISR_W{state[MISR_W-1]}} & MISR_TAPS) ^ data;
  endfunction

  // PRPG bit that channel k injects into, spread evenly over the register
  function automatic int inject_position(input int channel, input int num_scan_in);
    return (PRPG_W * channel) / num_scan_in;
  endfunction

  // Ceiling of a / b on constants
  function automatic int ceil_div(input int a, input int b);
    return (a + b - 1) / b;
  endfunction

endpackage
