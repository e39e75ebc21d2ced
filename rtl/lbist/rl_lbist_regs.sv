// Logic BIST register file and power-on program

module rl_lbist_regs
  import rl_lbist_pkg::*;
#(
    parameter int NUM_CHAIN = DEFAULT_NUM_CHAIN,
    parameter int NUM_SCAN_IN = DEFAULT_NUM_SCAN_IN,
    parameter int NUM_SCAN_OUT = DEFAULT_NUM_SCAN_OUT,
    parameter int NUM_DOMAIN = DEFAULT_NUM_DOMAIN,
    parameter int MAX_SHIFT = DEFAULT_MAX_SHIFT,
    parameter bit HAS_TDR = BUILD_HAS_TDR
) (
    input logic clk,
    input logic rst_n,

    // Access served this cycle
    input  logic                             access_valid,
    input  access_source_e                   access_source,
    input  logic                             access_write,
    input  logic           [WORD_ADDR_W-1:0] access_addr,
    input  logic           [ APB_DATA_W-1:0] access_wdata,
    input  logic                             access_strobe_all,
    output error_e                           access_code,
    output logic           [ APB_DATA_W-1:0] access_rdata,

    // APB setup-phase read
    input  logic [WORD_ADDR_W-1:0] setup_addr,
    output logic [ APB_DATA_W-1:0] setup_rdata,

    // Power-on program ties
    input  logic                  autostart,
    input  logic [   SHIFT_W-1:0] por_shift_len,
    input  logic [ PATTERN_W-1:0] por_pattern_count,
    input  logic [ TIMEOUT_W-1:0] por_capture_timeout,
    input  logic [    PRPG_W-1:0] por_seed,
    input  logic [    MISR_W-1:0] por_signature,
    input  logic [ NUM_CHAIN-1:0] por_chain_mask,
    input  logic [NUM_DOMAIN-1:0] por_domain_mask,
    input  logic [ DIVIDER_W-1:0] por_divider,
    input  logic [  SETTLE_W-1:0] por_settle,
    output logic                  lbist_done,
    output logic                  lbist_pass,

    output logic irq,

    rl_lbist_cmd_if.access cmd
);

  // Word addresses
  localparam logic [WORD_ADDR_W-1:0] WORD_ID = REG_ID[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_BUILD = REG_BUILD[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_MAX_SHIFT = REG_MAX_SHIFT[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_CMD = REG_CMD[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_STATUS = REG_STATUS[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_IRQ = REG_IRQ[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_ERROR = REG_ERROR[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_MISR_LO = REG_MISR_LO[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_MISR_HI = REG_MISR_HI[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_POWERON = REG_POWERON[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_SHIFT_LEN = REG_SHIFT_LEN[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_PATTERN_COUNT = REG_PATTERN_COUNT[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_STOP = REG_STOP[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_CAPTURE = REG_CAPTURE[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_DOMAIN_MASK = REG_DOMAIN_MASK[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_CAPTURE_TIMEOUT = REG_CAPTURE_TIMEOUT[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_SEED_LO = REG_SEED_LO[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_SEED_HI = REG_SEED_HI[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_SIGNATURE_LO = REG_SIGNATURE_LO[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_SIGNATURE_HI = REG_SIGNATURE_HI[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_TESTER_CFG = REG_TESTER_CFG[APB_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_CHAIN_MASK = REG_CHAIN_MASK[APB_ADDR_W-1:2];

  localparam int CHAIN_MASK_W = CHAIN_MASK_WORDS * APB_DATA_W;

  // Register fields
  localparam int OPCODE_W = 4;
  localparam int STOP_EN_BIT = 16;
  localparam int PULSES_LSB = 0;
  localparam int DIVIDER_LSB = 4;
  localparam int SETTLE_LSB = 8;
  localparam int ERROR_SOURCE_LSB = 5;
  localparam int ERROR_COUNT_LSB = 8;
  localparam int POWERON_DONE_BIT = 1;
  localparam int POWERON_PASS_BIT = 2;
  localparam int STATUS_MODE_LSB = 1;
  localparam int STATUS_CODEC_SCAN_BIT = 3;
  localparam int STATUS_RESULT_LSB = 4;
  localparam int STATUS_SOURCE_LSB = 8;
  localparam int STATUS_PROTOCOL_BIT = 12;
  localparam int STATUS_TESTER_TIMEOUT_BIT = 13;
  localparam int STATUS_OCC_READY_BIT = 14;
  localparam int STATUS_OCC_TEST_BIT = 15;
  localparam int STATUS_CAPTURES_LSB = 16;
  localparam int BUILD_SCAN_IN_LSB = 9;
  localparam int BUILD_SCAN_OUT_LSB = 14;
  localparam int BUILD_DOMAIN_LSB = 19;
  localparam int BUILD_HAS_TDR_BIT = 23;
  localparam int BUILD_CHAIN_W = 9;
  localparam int BUILD_CHANNEL_W = 5;
  localparam int BUILD_DOMAIN_W = 4;

  localparam logic [MAX_DOMAIN-1:0] ALL_DOMAINS = MAX_DOMAIN'((1 << NUM_DOMAIN) - 1);
  localparam logic [ERROR_COUNT_W-1:0] COUNT_MAX = '1;

  localparam lbist_cfg_t CFG_RESET = '{
      shift_len: '0,
      pattern_count: '0,
      stop_en: 1'b0,
      stop_pattern: '0,
      pulses: CAPTURE_RESET[PULSES_LSB+:PULSES_W],
      divider: CAPTURE_RESET[DIVIDER_LSB+:DIVIDER_W],
      settle: CAPTURE_RESET[SETTLE_LSB+:SETTLE_W],
      domain_mask: ALL_DOMAINS,
      capture_timeout: CAPTURE_TIMEOUT_RESET,
      seed: '0,
      signature: '0,
      pattern_mask_en: 1'b0
  };

  // Configuration checks shared by several commands
  function automatic logic shift_len_bad(input logic [SHIFT_W-1:0] shift_len);
    return (shift_len == '0) || (shift_len > SHIFT_W'(MAX_SHIFT));
  endfunction

  function automatic logic domain_mask_bad(input logic [MAX_DOMAIN-1:0] domain_mask);
    return (domain_mask == '0) || ((domain_mask & ~ALL_DOMAINS) != '0);
  endfunction

  function automatic logic pulses_bad(input logic [PULSES_W-1:0] pulses);
    return (pulses != PULSES_W'(1)) && (pulses != PULSES_W'(2));
  endfunction

  function automatic logic divider_bad(input logic [DIVIDER_W-1:0] divider);
    return !(divider inside {DIVIDER_W'(1), DIVIDER_W'(2), DIVIDER_W'(4), DIVIDER_W'(8)});
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Each command reads only its own fields of the configuration

  // Configuration rejection of each command, in check order
  function automatic error_e start_code(input lbist_cfg_t setting);
    if (shift_len_bad(setting.shift_len)) return ERR_SHIFT_LEN;
    if (setting.pattern_count == '0) return ERR_PATTERN_COUNT;
    if (setting.stop_en && (setting.stop_pattern >= setting.pattern_count)) return ERR_STOP;
    if (domain_mask_bad(setting.domain_mask)) return ERR_DOMAIN_MASK;
    if (pulses_bad(setting.pulses)) return ERR_PULSES;
    if (divider_bad(setting.divider)) return ERR_DIVIDER;
    if (setting.capture_timeout == '0) return ERR_CAPTURE_TIMEOUT;
    if (setting.seed == '0) return ERR_SEED;
    return ERR_NONE;
  endfunction

  function automatic error_e compression_code(input lbist_cfg_t setting);
    if (shift_len_bad(setting.shift_len)) return ERR_SHIFT_LEN;
    if (domain_mask_bad(setting.domain_mask)) return ERR_DOMAIN_MASK;
    if (pulses_bad(setting.pulses)) return ERR_PULSES;
    if (setting.capture_timeout == '0) return ERR_CAPTURE_TIMEOUT;
    return ERR_NONE;
  endfunction

  function automatic error_e bypass_code(input lbist_cfg_t setting);
    if (domain_mask_bad(setting.domain_mask)) return ERR_DOMAIN_MASK;
    if (pulses_bad(setting.pulses)) return ERR_PULSES;
    if (setting.capture_timeout == '0) return ERR_CAPTURE_TIMEOUT;
    return ERR_NONE;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ERROR_COUNT_W-1:0] count_up(input logic [ERROR_COUNT_W-1:0] count);
    return (count == COUNT_MAX) ? count : count + 1'b1;
  endfunction

  // Configuration
  lbist_cfg_t cfg_q;
  lbist_cfg_t cfg_next;
  lbist_cfg_t poweron_cfg;
  logic [NUM_CHAIN-1:0] chain_mask_q;
  logic [NUM_CHAIN-1:0] chain_mask_next;

  // Configuration checks, registered from the next value so that they never lag the
  // registers, not even for a TDR command right after an APB configuration write
  error_e start_code_q;
  error_e compression_code_q;
  error_e bypass_code_q;
  error_e poweron_code;

  // Interrupt, error and power-on state
  logic irq_done_q;
  logic irq_enable_q;
  logic irq_clear;
  error_e error_code_q;
  access_source_e error_source_q;
  logic [ERROR_COUNT_W-1:0] error_count_q;
  error_e error_code_next;
  access_source_e error_source_next;
  logic [ERROR_COUNT_W-1:0] error_count_next;
  logic started_q;
  logic autostart_q;
  logic poweron_run_q;
  logic lbist_done_q;
  logic lbist_pass_q;
  logic poweron_busy;
  logic poweron_cycle;
  logic poweron_start;
  logic poweron_error;

  // Access decode
  opcode_e opcode;
  logic opcode_known;
  logic opcode_session;
  logic reserved_set;
  logic busy;
  logic locked;
  logic word_mapped;
  logic word_writable;
  logic word_config;
  error_e command_code;
  logic accepted_write;
  logic config_write;
  logic command_write;

  // Read words
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] build_word;
  logic [APB_DATA_W-1:0] error_word;
  logic [APB_DATA_W-1:0] poweron_word;
  logic [APB_DATA_W-1:0] stop_word;
  logic [APB_DATA_W-1:0] capture_word;
  logic [CHAIN_MASK_W-1:0] chain_mask_read;

  // Power-on program in the first cycle after reset
  assign poweron_busy  = !started_q && autostart;
  assign poweron_cycle = rst_n && poweron_busy;
  assign poweron_code  = start_code(poweron_cfg);
  assign poweron_start = poweron_cycle && (poweron_code == ERR_NONE);
  assign poweron_error = poweron_cycle && (poweron_code != ERR_NONE);

  always_comb begin
    poweron_cfg = '{
        shift_len: por_shift_len,
        pattern_count: por_pattern_count,
        stop_en: 1'b0,
        stop_pattern: cfg_q.stop_pattern,
        pulses: POWERON_PULSES,
        divider: por_divider,
        settle: por_settle,
        domain_mask: MAX_DOMAIN'(por_domain_mask),
        capture_timeout: por_capture_timeout,
        seed: por_seed,
        signature: por_signature,
        pattern_mask_en: 1'b0
    };
  end

  // Busy and lock as software sees them. The power-on term is not gated by the reset, so a
  // read whose setup phase ends at the last reset edge already sees BUSY.
  assign busy   = cmd.status.busy || poweron_busy;
  assign locked = busy || (cmd.status.mode != MODE_IDLE);

  // Classify the word
  always_comb begin
    word_mapped   = 1'b1;
    word_writable = 1'b0;
    word_config   = 1'b0;
    case (access_addr)
      WORD_ID, WORD_BUILD, WORD_MAX_SHIFT, WORD_STATUS, WORD_MISR_LO, WORD_MISR_HI,
          WORD_POWERON: begin
      end
      WORD_CMD, WORD_IRQ, WORD_IRQ_ENABLE, WORD_ERROR: begin
        word_writable = 1'b1;
      end
      WORD_SHIFT_LEN, WORD_PATTERN_COUNT, WORD_STOP, WORD_CAPTURE, WORD_DOMAIN_MASK,
          WORD_CAPTURE_TIMEOUT, WORD_SEED_LO, WORD_SEED_HI, WORD_SIGNATURE_LO,
          WORD_SIGNATURE_HI, WORD_TESTER_CFG: begin
        word_writable = 1'b1;
        word_config   = 1'b1;
      end
      default: begin
        word_mapped = (access_addr >= WORD_CHAIN_MASK) &&
            (access_addr < WORD_CHAIN_MASK + WORD_ADDR_W'(CHAIN_MASK_WORDS));
        word_writable = word_mapped;
        word_config = word_mapped;
      end
    endcase
  end

  // Check a command in the order of the rejection codes
  assign opcode = opcode_e'(access_wdata[OPCODE_W-1:0]);
  assign opcode_known = (opcode >= OP_START_LBIST) && (opcode <= OP_CLEAR_STATUS);
  assign opcode_session = (opcode >= OP_START_LBIST) && (opcode <= OP_EXIT_TESTER);
  assign reserved_set = access_wdata[APB_DATA_W-1:OPCODE_W] != '0;

  always_comb begin
    command_code = ERR_NONE;
    if (!opcode_known) begin
      command_code = ERR_UNKNOWN_OPCODE;
    end else if (reserved_set) begin
      command_code = ERR_RESERVED_BITS;
    end else if (opcode_session && busy) begin
      command_code = ERR_BUSY;
    end else begin
      case (opcode)
        OP_START_LBIST, OP_ENTER_COMPRESSION, OP_ENTER_BYPASS: begin
          if (cmd.status.mode != MODE_IDLE) begin
            command_code = ERR_NOT_ALLOWED;
          end else if (!cmd.status.occ_ready) begin
            command_code = ERR_OCC_NOT_READY;
          end else if (opcode == OP_START_LBIST) begin
            command_code = start_code_q;
          end else if (opcode == OP_ENTER_COMPRESSION) begin
            command_code = compression_code_q;
          end else begin
            command_code = bypass_code_q;
          end
        end
        OP_EXIT_TESTER: begin
          if ((cmd.status.mode != MODE_COMPRESSION) && (cmd.status.mode != MODE_BYPASS)) begin
            command_code = ERR_NOT_ALLOWED;
          end
        end
        OP_ABORT: begin
          if (!busy) begin
            command_code = ERR_NOT_ALLOWED;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Check any transfer
  always_comb begin
    access_code = ERR_NONE;
    if (!word_mapped || (access_write && (!word_writable || !access_strobe_all))) begin
      access_code = ERR_BAD_ACCESS;
    end else if (access_write && word_config && locked) begin
      access_code = ERR_LOCKED;
    end else if (access_write && (access_addr == WORD_CMD)) begin
      access_code = command_code;
    end
  end

  assign accepted_write = access_valid && access_write && (access_code == ERR_NONE);
  assign config_write = accepted_write && word_config;
  assign command_write = accepted_write && (access_addr == WORD_CMD);

  // Commands to the controller
  assign cmd.cmd_valid = (command_write && opcode_session) || poweron_start;
  assign cmd.cmd_opcode = poweron_start ? OP_START_LBIST : (command_write ? opcode : OP_NONE);
  assign cmd.cmd_error = poweron_error;
  assign cmd.abort = command_write && (opcode == OP_ABORT);
  assign cmd.clear_status = command_write && (opcode == OP_CLEAR_STATUS);

  // Present the power-on configuration in the cycle that issues its run
  assign cmd.cfg = poweron_cycle ? poweron_cfg : cfg_q;
  assign cmd.chain_mask = poweron_cycle ? por_chain_mask : chain_mask_q;

  // Next configuration
  always_comb begin
    cfg_next = cfg_q;
    chain_mask_next = chain_mask_q;
    if (poweron_cycle) begin
      cfg_next = poweron_cfg;
      chain_mask_next = por_chain_mask;
    end else if (config_write) begin
      case (access_addr)
        WORD_SHIFT_LEN: cfg_next.shift_len = access_wdata[SHIFT_W-1:0];
        WORD_PATTERN_COUNT: cfg_next.pattern_count = access_wdata[PATTERN_W-1:0];
        WORD_STOP: begin
          cfg_next.stop_pattern = access_wdata[PATTERN_W-1:0];
          cfg_next.stop_en = access_wdata[STOP_EN_BIT];
        end
        WORD_CAPTURE: begin
          cfg_next.pulses  = access_wdata[PULSES_LSB+:PULSES_W];
          cfg_next.divider = access_wdata[DIVIDER_LSB+:DIVIDER_W];
          cfg_next.settle  = access_wdata[SETTLE_LSB+:SETTLE_W];
        end
        WORD_DOMAIN_MASK: cfg_next.domain_mask = access_wdata[MAX_DOMAIN-1:0];
        WORD_CAPTURE_TIMEOUT: cfg_next.capture_timeout = access_wdata[TIMEOUT_W-1:0];
        WORD_SEED_LO: cfg_next.seed[APB_DATA_W-1:0] = access_wdata;
        WORD_SEED_HI: cfg_next.seed[PRPG_W-1:APB_DATA_W] = access_wdata;
        WORD_SIGNATURE_LO: cfg_next.signature[APB_DATA_W-1:0] = access_wdata;
        WORD_SIGNATURE_HI: cfg_next.signature[MISR_W-1:APB_DATA_W] = access_wdata;
        WORD_TESTER_CFG: cfg_next.pattern_mask_en = access_wdata[0];
        default: begin
        end
      endcase
      for (int chain = 0; chain < NUM_CHAIN; chain++) begin
        if (access_addr == WORD_CHAIN_MASK + WORD_ADDR_W'(chain / APB_DATA_W)) begin
          chain_mask_next[chain] = access_wdata[chain%APB_DATA_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= CFG_RESET;
      chain_mask_q <= '0;
      start_code_q <= start_code(CFG_RESET);
      compression_code_q <= compression_code(CFG_RESET);
      bypass_code_q <= bypass_code(CFG_RESET);
    end else begin
      cfg_q <= cfg_next;
      chain_mask_q <= chain_mask_next;
      start_code_q <= start_code(cfg_next);
      compression_code_q <= compression_code(cfg_next);
      bypass_code_q <= bypass_code(cfg_next);
    end
  end

  // Record rejections, the APB or TDR access before the power-on program
  always_comb begin
    error_code_next   = error_code_q;
    error_source_next = error_source_q;
    error_count_next  = error_count_q;
    if (accepted_write && (access_addr == WORD_ERROR)) begin
      error_code_next   = ERR_NONE;
      error_source_next = SRC_APB;
      error_count_next  = '0;
    end
    if (access_valid && (access_code != ERR_NONE)) begin
      error_code_next   = access_code;
      error_source_next = access_source;
      error_count_next  = count_up(error_count_next);
    end
    if (poweron_error) begin
      error_code_next   = poweron_code;
      error_source_next = SRC_POWERON;
      error_count_next  = count_up(error_count_next);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_code_q   <= ERR_NONE;
      error_source_q <= SRC_APB;
      error_count_q  <= '0;
    end else begin
      error_code_q   <= error_code_next;
      error_source_q <= error_source_next;
      error_count_q  <= error_count_next;
    end
  end

  // Completion interrupt, set after a clear in the same cycle
  assign irq_clear = cmd.clear_status ||
      (accepted_write && (access_addr == WORD_IRQ) && access_wdata[0]);
  assign irq = irq_done_q && irq_enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_done_q   <= 1'b0;
      irq_enable_q <= 1'b0;
    end else begin
      if (cmd.complete) begin
        irq_done_q <= 1'b1;
      end else if (irq_clear) begin
        irq_done_q <= 1'b0;
      end
      if (accepted_write && (access_addr == WORD_IRQ_ENABLE)) begin
        irq_enable_q <= access_wdata[0];
      end
    end
  end

  // Power-on run and its result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      autostart_q <= 1'b0;
      poweron_run_q <= 1'b0;
      lbist_done_q <= 1'b0;
      lbist_pass_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      if (!started_q) begin
        autostart_q <= autostart;
      end
      // Take the result at the edge that posts it, also when the program fails its check
      if ((poweron_cycle || poweron_run_q) && cmd.complete) begin
        poweron_run_q <= 1'b0;
        lbist_done_q  <= 1'b1;
        lbist_pass_q  <= cmd.complete_pass;
      end else if (poweron_cycle) begin
        poweron_run_q <= 1'b1;
      end
    end
  end

  assign lbist_done = lbist_done_q;
  assign lbist_pass = lbist_pass_q;

  // Assemble STATUS
  always_comb begin
    status_word = '0;
    status_word[0] = busy;
    status_word[STATUS_MODE_LSB+:2] = cmd.status.mode;
    status_word[STATUS_CODEC_SCAN_BIT] = cmd.status.codec_scan;
    status_word[STATUS_RESULT_LSB+:3] = cmd.status.result;
    status_word[STATUS_SOURCE_LSB+:SOURCE_W] = cmd.status.timeout_source;
    status_word[STATUS_PROTOCOL_BIT] = cmd.status.tester_protocol;
    status_word[STATUS_TESTER_TIMEOUT_BIT] = cmd.status.tester_timeout;
    status_word[STATUS_OCC_READY_BIT] = cmd.status.occ_ready;
    status_word[STATUS_OCC_TEST_BIT] = cmd.status.occ_test;
    status_word[STATUS_CAPTURES_LSB+:PATTERN_W] = cmd.status.captures;
  end

  // Assemble the words of several fields
  always_comb begin
    build_word = '0;
    build_word[BUILD_CHAIN_W-1:0] = BUILD_CHAIN_W'(NUM_CHAIN);
    build_word[BUILD_SCAN_IN_LSB+:BUILD_CHANNEL_W] = BUILD_CHANNEL_W'(NUM_SCAN_IN);
    build_word[BUILD_SCAN_OUT_LSB+:BUILD_CHANNEL_W] = BUILD_CHANNEL_W'(NUM_SCAN_OUT);
    build_word[BUILD_DOMAIN_LSB+:BUILD_DOMAIN_W] = BUILD_DOMAIN_W'(NUM_DOMAIN);
    build_word[BUILD_HAS_TDR_BIT] = HAS_TDR;

    error_word = '0;
    error_word[ERROR_SOURCE_LSB-1:0] = error_code_q;
    error_word[ERROR_SOURCE_LSB+:2] = error_source_q;
    error_word[ERROR_COUNT_LSB+:ERROR_COUNT_W] = error_count_q;

    poweron_word = '0;
    poweron_word[0] = autostart_q;
    poweron_word[POWERON_DONE_BIT] = lbist_done_q;
    poweron_word[POWERON_PASS_BIT] = lbist_pass_q;

    stop_word = '0;
    stop_word[PATTERN_W-1:0] = cfg_q.stop_pattern;
    stop_word[STOP_EN_BIT] = cfg_q.stop_en;

    capture_word = '0;
    capture_word[PULSES_LSB+:PULSES_W] = cfg_q.pulses;
    capture_word[DIVIDER_LSB+:DIVIDER_W] = cfg_q.divider;
    capture_word[SETTLE_LSB+:SETTLE_W] = cfg_q.settle;

    chain_mask_read = CHAIN_MASK_W'(chain_mask_q);
  end

  // Read one word as it stands
  function automatic logic [APB_DATA_W-1:0] read_word(input logic [WORD_ADDR_W-1:0] word);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    case (word)
      WORD_ID: value = ID_VALUE;
      WORD_BUILD: value = build_word;
      WORD_MAX_SHIFT: value = APB_DATA_W'(MAX_SHIFT);
      WORD_STATUS: value = status_word;
      WORD_IRQ: value = APB_DATA_W'(irq_done_q);
      WORD_IRQ_ENABLE: value = APB_DATA_W'(irq_enable_q);
      WORD_ERROR: value = error_word;
      WORD_MISR_LO: value = cmd.misr[APB_DATA_W-1:0];
      WORD_MISR_HI: value = cmd.misr[MISR_W-1:APB_DATA_W];
      WORD_POWERON: value = poweron_word;
      WORD_SHIFT_LEN: value = APB_DATA_W'(cfg_q.shift_len);
      WORD_PATTERN_COUNT: value = APB_DATA_W'(cfg_q.pattern_count);
      WORD_STOP: value = stop_word;
      WORD_CAPTURE: value = capture_word;
      WORD_DOMAIN_MASK: value = APB_DATA_W'(cfg_q.domain_mask);
      WORD_CAPTURE_TIMEOUT: value = APB_DATA_W'(cfg_q.capture_timeout);
      WORD_SEED_LO: value = cfg_q.seed[APB_DATA_W-1:0];
      WORD_SEED_HI: value = cfg_q.seed[PRPG_W-1:APB_DATA_W];
      WORD_SIGNATURE_LO: value = cfg_q.signature[APB_DATA_W-1:0];
      WORD_SIGNATURE_HI: value = cfg_q.signature[MISR_W-1:APB_DATA_W];
      WORD_TESTER_CFG: value = APB_DATA_W'(cfg_q.pattern_mask_en);
      default: begin
        for (int index = 0; index < CHAIN_MASK_WORDS; index++) begin
          if (word == WORD_CHAIN_MASK + WORD_ADDR_W'(index)) begin
            value = chain_mask_read[index*APB_DATA_W+:APB_DATA_W];
          end
        end
      end
    endcase
    return value;
  endfunction

  // Read ports, the APB one in the setup phase and the TDR one when served
  assign setup_rdata  = read_word(setup_addr);
  assign access_rdata = read_word(access_addr);

endmodule
