// Reedling-MBIST types and parameters

package rl_pkg;

  // Build selection
`ifdef RL_NO_BIRA
  localparam bit BUILD_HAS_BIRA = 1'b0;
`else
  localparam bit BUILD_HAS_BIRA = 1'b1;
`endif
`ifdef RL_NO_SERIAL
  localparam bit BUILD_HAS_SERIAL = 1'b0;
`else
  localparam bit BUILD_HAS_SERIAL = 1'b1;
`endif
`ifdef RL_NO_TAP
  localparam bit BUILD_HAS_TAP = 1'b0;
`else
  localparam bit BUILD_HAS_TAP = 1'b1;
`endif

  // Architectural limits
  localparam int MAX_MEM = 64;
  localparam int MEM_ID_W = 6;
  localparam int ADDR_W = 14;
  localparam int MAX_DEPTH = 16384;
  localparam int DEPTH_W = 15;
  localparam int DATA_W = 144;
  localparam int WIDTH_W = 8;
  localparam int BIT_W = 8;
  localparam int MUX_LOG2_W = 3;
  localparam int MAX_MUX_LOG2 = 4;
  localparam int PHYS_COL_W = 12;
  localparam int STEP_W = 14;

  localparam int MAX_SLOT = 8;
  localparam int SLOT_W = 3;
  localparam int NUM_GROUP = 16;
  localparam int GROUP_W = 4;
  localparam int WEIGHT_W = 4;
  localparam int BUDGET_W = 10;

  localparam int MAX_ELEM = 32;
  localparam int ELEM_W = 5;
  localparam int OPS_PER_ELEM = 8;
  localparam int OPIX_W = 3;
  localparam int RETEST_W = 3;
  localparam int PAUSE_W = 24;
  localparam int REPEAT_W = 8;
  localparam int REPEAT_MAX = 255;

  // Default build sizes
  localparam int DEFAULT_NUM_MEM = 64;
  localparam int DEFAULT_NUM_SLOT = 8;
  localparam int DEFAULT_FIFO_DEPTH = 64;
  localparam int DEFAULT_UCODE_DEPTH = 32;

  // Pipeline timing
  localparam int SEQ_TO_LANE = 1;  // slot op register to lane request register
  localparam int COLLAR_LAT = 4;  // lane request to collar read data
  localparam int ISSUE_TO_DATA = SEQ_TO_LANE + COLLAR_LAT;
  localparam int CMP_LAT = ISSUE_TO_DATA + 1;  // slot op to registered compare result

  // Lane queue rows. A read is written into a row when its data arrive and counted one
  // cycle later, with its registered compare. The hold decision of a cycle also counts a
  // failing read arriving in that cycle. After it, 6 reads can still arrive: the 4 between
  // the sequencer operation register and the collar read data, and 2 that the slot issues
  // while lane_hold and the operation register pass the decision on. Holding at 2 rows
  // therefore needs 8 rows.
  localparam int LANE_HOLD_WINDOW = ISSUE_TO_DATA + 1;
  localparam int LANE_HOLD_LEVEL = 2;
  localparam int LANE_QUEUE_ROWS = LANE_HOLD_WINDOW + LANE_HOLD_LEVEL;

  // Queues of the access unit
  localparam int CMD_QUEUE_DEPTH = 4;
  localparam int STATUS_DEPTH = CMD_QUEUE_DEPTH + 1;

  // Power-on confirmation rounds, a run and a merged apply each. Their records have
  // completion-status entries of their own beside the STATUS_DEPTH entries of commands.
  localparam int POWER_ON_ROUNDS = 2;
  localparam int CONFIRM_STEPS = 2 * POWER_ON_ROUNDS;
  localparam int STATUS_FIFO_DEPTH = STATUS_DEPTH + CONFIRM_STEPS;

  // APB and bus widths
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int RECORD_W = 64;
  localparam int FUSE_ADDR_W = 8;
  localparam int FUSE_DATA_W = 32;
  localparam int BYTE_W = 8;
  localparam int APB_STRB_W = APB_DATA_W / BYTE_W;
  localparam int APB_PROT_W = 3;

  // Register field widths
  localparam int RUN_CYCLES_W = 32;
  localparam int HOLD_TIMEOUT_W = 16;
  localparam int DROP_COUNT_W = 32;

  // Microcode operation codes, 8 to 15 are illegal
  localparam int OP_CODE_W = 4;

  typedef enum logic [OP_CODE_W-1:0] {
    OP_NONE  = 4'd0,
    OP_R0    = 4'd1,
    OP_R1    = 4'd2,
    OP_W0    = 4'd3,
    OP_W1    = 4'd4,
    OP_DR0   = 4'd5,
    OP_DR1   = 4'd6,
    OP_PAUSE = 4'd7
  } op_code_e;

  localparam int ORDER_W = 2;
  localparam int SCHEME_W = 2;
  localparam int BG_KIND_W = 3;
  localparam int BG_SELECT_W = 3;

  typedef enum logic [ORDER_W-1:0] {
    ORDER_UP     = 2'd0,
    ORDER_DOWN   = 2'd1,
    ORDER_EITHER = 2'd2
  } order_e;

  typedef enum logic [SCHEME_W-1:0] {
    SCHEME_FAST_COLUMN = 2'd0,
    SCHEME_FAST_ROW    = 2'd1,
    SCHEME_COMPLEMENT  = 2'd2
  } scheme_e;

  typedef enum logic [BG_KIND_W-1:0] {
    BG_SOLID      = 3'd0,
    BG_CHECKER    = 3'd1,
    BG_ROW_STRIPE = 3'd2,
    BG_COL_STRIPE = 3'd3,
    BG_BIT_INDEX  = 3'd4
  } bg_kind_e;

  typedef struct packed {
    bg_kind_e               kind;
    logic [BG_SELECT_W-1:0] select;
  } bg_t;

  // Microcode element, 43 bits
  typedef struct packed {
    logic                              shift_right;
    bg_t                               background;
    scheme_e                           scheme;
    order_e                            order;
    logic [OPS_PER_ELEM*OP_CODE_W-1:0] ops;
  } element_t;

  // Register image of an element control word
  localparam int UCTL_ORDER_LSB = 0;
  localparam int UCTL_SCHEME_LSB = 2;
  localparam int UCTL_BG_KIND_LSB = 4;
  localparam int UCTL_BG_SELECT_LSB = 7;
  localparam int UCTL_SHIFT_RIGHT_BIT = 10;
  localparam int UCTL_USED_W = 11;

  typedef enum logic [1:0] {
    PROG_UCODE   = 2'd0,
    PROG_MARCH_C = 2'd1,
    PROG_DIAG_RS = 2'd2
  } prog_sel_e;

  // Per-memory build table
  typedef struct packed {
    logic [DEPTH_W-1:0]    depth;
    logic [WIDTH_W-1:0]    width;
    logic [MUX_LOG2_W-1:0] mux_log2;
    logic                  serial;
    logic [WEIGHT_W-1:0]   weight;
    logic [GROUP_W-1:0]    group;
  } mem_cfg_t;

  // Default table: eight memory kinds, one group per kind
  function automatic mem_cfg_t default_mem_cfg(int index);
    mem_cfg_t cfg;
    cfg.group = GROUP_W'(index % 8);
    case (index % 8)
      0: begin
        cfg.depth = DEPTH_W'(4096);
        cfg.width = WIDTH_W'(32);
        cfg.mux_log2 = 3'd2;
        cfg.serial = 1'b0;
        cfg.weight = 4'd2;
      end
      1: begin
        cfg.depth = DEPTH_W'(1024);
        cfg.width = WIDTH_W'(72);
        cfg.mux_log2 = 3'd2;
        cfg.serial = 1'b0;
        cfg.weight = 4'd3;
      end
      2: begin
        cfg.depth = DEPTH_W'(16384);
        cfg.width = WIDTH_W'(39);
        cfg.mux_log2 = 3'd3;
        cfg.serial = 1'b0;
        cfg.weight = 4'd4;
      end
      3: begin
        cfg.depth = DEPTH_W'(256);
        cfg.width = WIDTH_W'(144);
        cfg.mux_log2 = 3'd1;
        cfg.serial = 1'b0;
        cfg.weight = 4'd5;
      end
      4: begin
        cfg.depth = DEPTH_W'(2048);
        cfg.width = WIDTH_W'(64);
        cfg.mux_log2 = 3'd3;
        cfg.serial = 1'b1;
        cfg.weight = 4'd1;
      end
      5: begin
        cfg.depth = DEPTH_W'(512);
        cfg.width = WIDTH_W'(16);
        cfg.mux_log2 = 3'd1;
        cfg.serial = 1'b1;
        cfg.weight = 4'd1;
      end
      6: begin
        cfg.depth = DEPTH_W'(64);
        cfg.width = WIDTH_W'(21);
        cfg.mux_log2 = 3'd0;
        cfg.serial = 1'b0;
        cfg.weight = 4'd1;
      end
      default: begin
        cfg.depth = DEPTH_W'(128);
        cfg.width = WIDTH_W'(8);
        cfg.mux_log2 = 3'd4;
        cfg.serial = 1'b1;
        cfg.weight = 4'd1;
      end
    endcase
    return cfg;
  endfunction

  function automatic mem_cfg_t [DEFAULT_NUM_MEM-1:0] default_mem_table();
    mem_cfg_t [DEFAULT_NUM_MEM-1:0] table_out;
    for (int index = 0; index < DEFAULT_NUM_MEM; index++) begin
      table_out[index] = default_mem_cfg(index);
    end
    return table_out;
  endfunction

  localparam mem_cfg_t [DEFAULT_NUM_MEM-1:0] DEFAULT_MEM_TABLE = default_mem_table();

  // Hardware kind of a memory. Token weight and group steer only admission, so they are
  // cleared, and memories of one kind then share one lane and collar design.
  function automatic mem_cfg_t mem_kind(mem_cfg_t cfg);
    mem_cfg_t kind;
    kind = cfg;
    kind.weight = '0;
    kind.group = '0;
    return kind;
  endfunction

  // Port kind of a memory, its hardware kind without the depth, which only the address
  // counters of the scheduler lane read
  function automatic mem_cfg_t port_kind(mem_cfg_t cfg);
    mem_cfg_t kind;
    kind = mem_kind(cfg);
    kind.depth = '0;
    return kind;
  endfunction

  // Background value of one cell
  function automatic logic pattern_bit(bg_t background, logic [ADDR_W-1:0] address,
                                       logic [BIT_W-1:0] bit_index,
                                       logic [MUX_LOG2_W-1:0] mux_log2);
    logic row_parity;
    logic column_parity;
    row_parity = address[{1'b0, mux_log2}];
    column_parity = (mux_log2 == '0) ? bit_index[0] : address[0];
    case (background.kind)
      BG_CHECKER:    return row_parity ^ column_parity;
      BG_ROW_STRIPE: return row_parity;
      BG_COL_STRIPE: return column_parity;
      // Mask the selected bit rather than index it. Yosys turns an index into a constant bit
      // position into a ROM and copies the select register into every such ROM.
      BG_BIT_INDEX:  return |(bit_index & (BIT_W'(1) << background.select));
      default:       return 1'b0;
    endcase
  endfunction

  // Operation issued by a sequencer slot, one per cycle
  typedef struct packed {
    logic              valid;
    logic              write;
    logic              data;
    logic              second;
    logic              retest;
    logic              first;
    logic              advance;
    logic              after_write;
    logic              no_write;
    logic              locating;
    logic              locating_muxed;
    logic              final_read;
    logic              retest_last;
    logic              retest_on;
    logic [ELEM_W-1:0] element;
    logic [OPIX_W-1:0] op_index;
    bg_t               background;
    scheme_e           scheme;
    logic              down;
    logic              shift_right;
    logic [STEP_W-1:0] step;
    logic [BIT_W-1:0]  bit_pos;
  } slot_op_t;

  // Group parameters handed to a slot at admission
  typedef struct packed {
    logic [GROUP_W-1:0]  group;
    logic [DEPTH_W-1:0]  max_depth;
    logic [WIDTH_W-1:0]  max_width;
    logic                serial;
    prog_sel_e           program_select;
    logic [RETEST_W-1:0] retest;
  } slot_cfg_t;

  // Request into a collar, registered in rl_sched
  typedef struct packed {
    logic access;
    logic              write;
    logic              data;
    bg_t               background;
    logic              shift_right;
    logic              serial_in;
    logic              retest;
    logic              after_write;
    logic              no_write;
    logic [BIT_W-1:0]  bit_pos;
    logic [SLOT_W-1:0] slot;
    logic [ADDR_W-1:0] address;
  } collar_req_t;

  // Lane configuration from the register file
  typedef struct packed {
    logic                enable;
    logic [GROUP_W-1:0]  group;
    logic [WEIGHT_W-1:0] weight;
  } lane_cfg_t;

  // Retest classes
  typedef enum logic [1:0] {
    CLASS_NONE         = 2'd0,
    CLASS_STABLE       = 2'd1,
    CLASS_INTERMITTENT = 2'd2,
    CLASS_RETEST_ONLY  = 2'd3
  } retest_class_e;

  // Fail record, 64 bits, key is bits 47:0
  typedef struct packed {
    logic [7:0]          reserved;
    logic [REPEAT_W-1:0] repeat_count;
    logic                suspect;
    retest_class_e       retest_class;
    logic                serial;
    logic                shift_right;
    logic                second;
    bg_t                 background;
    logic [OPIX_W-1:0]   op_index;
    logic [ELEM_W-1:0]   element;
    logic [BIT_W-1:0]    bit_index;
    logic [ADDR_W-1:0]   address;
    logic [MEM_ID_W-1:0] memory;
  } record_t;

  localparam int RECORD_KEY_W = 48;

  // Fail event for redundancy analysis
  typedef struct packed {
    logic [MEM_ID_W-1:0]   memory;
    logic [ADDR_W-1:0]     row;
    logic [PHYS_COL_W-1:0] column;
    logic [PHYS_COL_W-1:0] column_second;
    logic [1:0]            bit_count;      // 1, 2, or 3 for three and more
    logic                  ambiguous;      // serial read whose bit may be wrong
  } fail_event_t;

  // Repair word of one memory, 56 bits
  typedef struct packed {
    logic                  col1_en;
    logic [PHYS_COL_W-1:0] col1;
    logic                  col0_en;
    logic [PHYS_COL_W-1:0] col0;
    logic                  row1_en;
    logic [ADDR_W-1:0]     row1;
    logic                  row0_en;
    logic [ADDR_W-1:0]     row0;
  } repair_t;

  localparam int REPAIR_W = $bits(repair_t);

  // Defective-spare flags of one memory
  typedef struct packed {
    logic col1;
    logic col0;
    logic row1;
    logic row0;
  } spare_flags_t;

  localparam int SPARE_FLAGS_W = $bits(spare_flags_t);

  localparam int VERDICT_W = 3;

  typedef enum logic [VERDICT_W-1:0] {
    VERDICT_NOT_TESTED   = 3'd0,
    VERDICT_PASS         = 3'd1,
    VERDICT_REPAIRABLE   = 3'd2,
    VERDICT_UNREPAIRABLE = 3'd3,
    VERDICT_INCOMPLETE   = 3'd4,
    VERDICT_FAIL         = 3'd5,
    VERDICT_UNCONFIRMED  = 3'd6
  } verdict_e;

  // Commands
  typedef enum logic [3:0] {
    CMD_RUN          = 4'h1,
    CMD_FUSE_LOAD    = 4'h2,
    CMD_REPAIR_APPLY = 4'h3,
    CMD_CLEAR_LOG    = 4'h4,
    CMD_SOFT_RESET   = 4'h5
  } cmd_opcode_e;

  localparam int CMD_RUN_MASK_LSB = 4;
  localparam int CMD_RUN_PROG_LSB = 20;
  localparam int CMD_RUN_RETEST_LSB = 22;
  localparam int CMD_RUN_HOLD_BIT = 25;
  localparam int CMD_APPLY_MERGE_BIT = 4;

  typedef struct packed {
    logic                 hold_on_full;
    logic [RETEST_W-1:0]  retest;
    prog_sel_e            program_select;
    logic [NUM_GROUP-1:0] group_mask;
  } run_args_t;

  // Completion and rejection codes
  typedef enum logic [7:0] {
    ST_OK            = 8'h00,
    ST_ABORTED       = 8'h01,
    ST_TIMEOUT       = 8'h02,
    ST_SKIPPED       = 8'h03,
    ST_FUSE_CRC      = 8'h10,
    ST_FUSE_HEADER   = 8'h11,
    ST_FUSE_RANGE    = 8'h12,
    ST_FUSE_NO_ACK   = 8'h13,
    ST_VERIFY_FAIL   = 8'h14,
    ST_NO_FUSE_IMAGE = 8'h15,
    ST_BAD_OPCODE    = 8'h20,
    ST_RESERVED_SET  = 8'h21,
    ST_BAD_GROUP     = 8'h22,
    ST_BAD_PROGRAM   = 8'h23,
    ST_OVER_BUDGET   = 8'h24,
    ST_MIXED_GROUP   = 8'h25,
    ST_NO_FEATURE    = 8'h26,
    ST_QUEUE_FULL    = 8'h27,
    ST_LOCKED        = 8'h28,
    ST_BAD_ADDRESS   = 8'h29
  } status_e;

  // Command sources
  typedef enum logic [1:0] {
    SRC_APB  = 2'd0,
    SRC_TAP  = 2'd1,
    SRC_AUTO = 2'd2
  } source_e;

  // eFuse image header
  localparam logic [15:0] FUSE_MAGIC = 16'hF05E;
  localparam logic [7:0] FUSE_VERSION = 8'h01;
  localparam logic [7:0] FUSE_VERSION_FLAGS = 8'h02;
  localparam int FUSE_COUNT_W = 8;
  localparam logic [31:0] CRC32_POLY = 32'h04C1_1DB7;


  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CMD = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_ABORT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_CSTAT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_CSTAT_POP = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_BUDGET = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_WATCHDOG = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_HOLD_TIMEOUT = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_PAUSE = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_PROG_LEN = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_COUNT = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_DROP_COUNT = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_POP = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_LO = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_HI = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_VALID = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_FAIL_LO = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_FAIL_HI = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_TESTED_LO = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_TESTED_HI = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_VERDICT = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_REPAIR_SEL = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_REPAIR_LO = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_REPAIR_HI = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_FUSE_STATUS = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] REG_IMAGE_INDEX = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_IMAGE_DATA = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] REG_IMAGE_LEN = 12'h0D8;
  localparam logic [APB_ADDR_W-1:0] REG_SPARE_DEFECT = 12'h0DC;
  localparam logic [APB_ADDR_W-1:0] REG_LANE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_UCODE = 12'h200;

  // Reset values
  localparam logic [BUDGET_W-1:0] BUDGET_RESET = '1;
  localparam logic [RUN_CYCLES_W-1:0] WATCHDOG_RESET = '1;
  localparam logic [HOLD_TIMEOUT_W-1:0] HOLD_TIMEOUT_RESET = HOLD_TIMEOUT_W'('h400);
  localparam logic [PAUSE_W-1:0] PAUSE_RESET = PAUSE_W'(16);

  // TAP
  localparam int TAP_IR_W = 4;
  localparam logic [TAP_IR_W-1:0] IR_IDCODE = 4'b0001;
  localparam logic [TAP_IR_W-1:0] IR_REGACC = 4'b1000;
  localparam logic [TAP_IR_W-1:0] IR_BYPASS = 4'b1111;
  localparam logic [31:0] TAP_IDCODE = 32'h1524_C001;
  localparam int TAP_DR_W = 46;

  // ID register
  localparam logic [15:0] ID_MAGIC = 16'h524C;
  localparam logic [7:0] ID_VERSION = 8'h01;

endpackage
