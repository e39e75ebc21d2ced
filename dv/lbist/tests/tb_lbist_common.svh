// Logic BIST common test tasks

  // Run configuration with room for malformed values
  typedef struct {
    int unsigned          shift_len;
    int unsigned          pattern_count;
    bit                   stop_en;
    int unsigned          stop_pattern;
    int unsigned          pulses;
    int unsigned          divider;
    int unsigned          settle;
    int unsigned          domain_mask;
    int unsigned          capture_timeout;
    logic [PRPG_W-1:0]    seed;
    logic [MISR_W-1:0]    signature;
    bit                   pattern_mask_en;
    logic [MAX_CHAIN-1:0] chain_mask;
  } lbist_config_t;

  typedef struct {
    bit          busy;
    mode_e       mode;
    bit          codec_scan;
    result_e     result;
    int unsigned timeout_source;
    bit          tester_protocol;
    bit          tester_timeout;
    bit          occ_ready;
    bit          occ_test;
    int unsigned captures;
  } status_t;

  typedef struct {
    error_e      code;
    int unsigned source;
    int unsigned count;
  } error_reg_t;

  localparam logic [NUM_DOMAIN-1:0] ALL_DOMAINS = '1;

  lbist_config_t current_config;
  longint last_access_cycle;
  longint reset_end_cycle = -1;
  longint last_done_cycle;
  int irq_rises = 0;
  logic irq_before = 1'b0;

  // Count interrupt edges
  always @(posedge clk) begin
    if (irq === 1'b1 && irq_before !== 1'b1) irq_rises++;
    irq_before <= irq;
  end

  // One of two texts, without the padding of a conditional on string literals
  function automatic string pick(input bit condition, input string chosen, input string other);
    return condition ? chosen : other;
  endfunction

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until the given cycle has started
  task automatic wait_until_cycle(input longint target);
    while (cycle < target) @(posedge clk);
  endtask

  // APB transfers
  task automatic apb_transfer(input bit write, input logic [APB_ADDR_W-1:0] address,
                              input logic [APB_DATA_W-1:0] data,
                              input logic [APB_STRB_W-1:0] strobe, input longint access_cycle,
                              output logic [APB_DATA_W-1:0] read_data, output bit error);
    bit timeout;
    u_apb.transfer(write, address, data, strobe, access_cycle, read_data, error,
                   last_access_cycle, timeout);
    if (timeout)
      fail($sformatf("APB %s of 0x%03h did not complete in its cycle", pick(write, "write", "read"),
                     address));
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] address,
                           input logic [APB_DATA_W-1:0] data, output bit error);
    logic [APB_DATA_W-1:0] unused;
    apb_transfer(1'b1, address, data, 4'hF, -1, unused, error);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address,
                          output logic [APB_DATA_W-1:0] data, output bit error);
    apb_transfer(1'b0, address, '0, 4'h0, -1, data, error);
  endtask

  task automatic apb_write_at(input longint access_cycle, input logic [APB_ADDR_W-1:0] address,
                              input logic [APB_DATA_W-1:0] data, output bit error);
    logic [APB_DATA_W-1:0] unused;
    apb_transfer(1'b1, address, data, 4'hF, access_cycle, unused, error);
  endtask

  task automatic apb_read_at(input longint access_cycle, input logic [APB_ADDR_W-1:0] address,
                             output logic [APB_DATA_W-1:0] data, output bit error);
    apb_transfer(1'b0, address, '0, 4'h0, access_cycle, data, error);
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] address,
                           input logic [APB_DATA_W-1:0] data);
    bit error;
    apb_write(address, data, error);
    if (error) fail($sformatf("write of 0x%08h to 0x%03h rejected", data, address));
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] address,
                          output logic [APB_DATA_W-1:0] data);
    bit error;
    apb_read(address, data, error);
    if (error) fail($sformatf("read of 0x%03h rejected", address));
  endtask

  // TDR accesses. An access is sent only when READY was set at its Capture-DR, so a scan is
  // repeated until it captured READY. The TAP then idles in Run-Test/Idle for tdr_idle tck
  // cycles, and a second scan captures the outcome and sends a read of ID.
  int unsigned tdr_idle = 16;

  task automatic tdr_send(input bit write, input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] data, output logic [TDR_W-1:0] seen);
    for (int attempt = 0; attempt < 20; attempt++) begin
      u_tdr.transfer(write, address, data, seen);
      u_tdr.idle(tdr_idle);
      if (seen[TDR_READY_BIT] === 1'b1) return;
    end
    fail("TDR READY not captured in 20 scans");
  endtask

  task automatic tdr_transfer(input bit write, input logic [APB_ADDR_W-1:0] address,
                              input logic [APB_DATA_W-1:0] data,
                              output logic [APB_DATA_W-1:0] read_data, output bit error);
    logic [TDR_W-1:0] seen;
    tdr_send(write, address, data, seen);
    tdr_send(1'b0, REG_ID, '0, seen);
    read_data = seen[APB_DATA_W-1:0];
    error = seen[TDR_ERROR_BIT];
  endtask

  task automatic tdr_write(input logic [APB_ADDR_W-1:0] address,
                           input logic [APB_DATA_W-1:0] data, output bit error);
    logic [APB_DATA_W-1:0] unused;
    tdr_transfer(1'b1, address, data, unused, error);
  endtask

  task automatic tdr_read(input logic [APB_ADDR_W-1:0] address,
                          output logic [APB_DATA_W-1:0] data, output bit error);
    tdr_transfer(1'b0, address, '0, data, error);
  endtask

  // Core reset, changed just after a rising edge so that whole cycles are in reset. The
  // first cycle after it is reset_end_cycle.
  // A reset that cuts a shift pulse short is the subject of its own test, so by default the
  // reset is placed on an edge that starts no shift pulse
  task automatic core_reset_assert(input bit in_shift_pulse = 1'b0);
    for (int tries = 0; tries < 1000; tries++) begin
      @(posedge clk);
      #1;
      if (in_shift_pulse ? cut_scan_enable === 1'b1 && cut_clk[0] === 1'b1 :
          !(cut_scan_enable === 1'b1 && |cut_clk))
        break;
    end
    rst_n = 1'b0;
  endtask

  task automatic core_reset_release();
    @(posedge clk);
    #1 rst_n = 1'b1;
    reset_end_cycle = cycle;
    session = autostart;
  endtask

  // Core and TDR reset. The clock monitors start in the reset, once every OCC passes its
  // functional clock, and their counts are cleared.
  task automatic reset_dut(input int unsigned cycles = 16);
    core_reset_assert();
    session = 1'b0;
    monitor_clear++;
    fork
      u_tdr.reset(4);
    join_none
    wait_cycles(cycles / 2);
    monitor_enable = 1'b1;
    wait_cycles(cycles - cycles / 2);
    core_reset_release();
    wait (tdr_rst_n === 1'b1);
    u_tdr.idle(tdr_idle);
  endtask

  // Domain clocks
  task automatic set_domain_period(input int domain, input int unsigned picoseconds);
    dom_period[domain] = picoseconds;
  endtask

  task automatic stop_domain(input int domain, input bit level);
    dom_stop_level[domain] = level;
    dom_running[domain] = 1'b0;
    wait (dom_clk[domain] === level);
  endtask

  task automatic start_domain(input int domain);
    dom_running[domain] = 1'b1;
  endtask

  // Configuration
  function automatic lbist_config_t default_config();
    lbist_config_t config_value;
    config_value.shift_len = 8;
    config_value.pattern_count = 2;
    config_value.stop_en = 1'b0;
    config_value.stop_pattern = 0;
    config_value.pulses = 2;
    config_value.divider = 1;
    config_value.settle = 4;
    config_value.domain_mask = int'(ALL_DOMAINS);
    config_value.capture_timeout = 256;
    config_value.seed = {$urandom(), $urandom()} | 64'h1;
    config_value.signature = '0;
    config_value.pattern_mask_en = 1'b0;
    config_value.chain_mask = '0;
    return config_value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] capture_word(input lbist_config_t config_value);
    return APB_DATA_W'(config_value.pulses & 3) | (APB_DATA_W'(config_value.divider & 15) << 4) |
        (APB_DATA_W'(config_value.settle & 255) << 8);
  endfunction

  task automatic configure_work(input lbist_config_t config_value);
    reg_write(REG_SHIFT_LEN, config_value.shift_len);
    reg_write(REG_PATTERN_COUNT, config_value.pattern_count);
    reg_write(REG_STOP, (APB_DATA_W'(config_value.stop_en) << 16) |
                        (config_value.stop_pattern & 16'hFFFF));
    reg_write(REG_CAPTURE, capture_word(config_value));
    reg_write(REG_DOMAIN_MASK, config_value.domain_mask);
    reg_write(REG_CAPTURE_TIMEOUT, config_value.capture_timeout);
    reg_write(REG_SEED_LO, config_value.seed[31:0]);
    reg_write(REG_SEED_HI, config_value.seed[63:32]);
    reg_write(REG_SIGNATURE_LO, config_value.signature[31:0]);
    reg_write(REG_SIGNATURE_HI, config_value.signature[63:32]);
    reg_write(REG_TESTER_CFG, config_value.pattern_mask_en);
    for (int word = 0; word < ceil_div(NUM_CHAIN, APB_DATA_W); word++)
      reg_write(REG_CHAIN_MASK + APB_ADDR_W'(4 * word),
                config_value.chain_mask[APB_DATA_W*word+:APB_DATA_W]);
    reg_write(REG_IRQ_ENABLE, 32'h1);
    current_config = config_value;
    if (config_value.pulses == 1 || config_value.pulses == 2)
      expected_pulses = config_value.pulses;
  endtask

  // Number of enabled domains
  function automatic int unsigned domain_count(input lbist_config_t config_value);
    int unsigned count;
    count = 0;
    for (int domain = 0; domain < NUM_DOMAIN; domain++)
      if (config_value.domain_mask[domain]) count++;
    return count;
  endfunction

  // Run watchdog W of the specification
  function automatic longint lbist_watchdog(input lbist_config_t config_value);
    longint patterns;
    longint length;
    patterns = config_value.pattern_count;
    length = config_value.shift_len;
    return (patterns + 1) * (length * config_value.divider + 2 * config_value.settle + 8) +
        (2 * patterns * domain_count(config_value) + 4) * (config_value.capture_timeout + 2) + 64;
  endfunction

  // Wait the tester must keep scan_en low after lowering it
  function automatic longint tester_capture_bound(input lbist_config_t config_value);
    return longint'(config_value.settle) + 8 +
        2 * longint'(domain_count(config_value)) * (config_value.capture_timeout + 2);
  endfunction

  // Bounds of an abort, in a run and in the other commands
  function automatic longint abort_bound(input lbist_config_t config_value, input bit run);
    return (run ? 0 : SWITCH_TIMEOUT) + 3 * (longint'(config_value.capture_timeout) + 2) + 16;
  endfunction

  // Captures of a run, with or without a stop pattern
  function automatic int unsigned run_captures(input lbist_config_t config_value);
    return config_value.stop_en ? config_value.stop_pattern + 1 : config_value.pattern_count;
  endfunction

  // Status and error registers
  function automatic status_t decode_status(input logic [APB_DATA_W-1:0] value);
    status_t status;
    status.busy = value[0];
    status.mode = mode_e'(value[2:1]);
    status.codec_scan = value[3];
    status.result = result_e'(value[6:4]);
    status.timeout_source = value[11:8];
    status.tester_protocol = value[12];
    status.tester_timeout = value[13];
    status.occ_ready = value[14];
    status.occ_test = value[15];
    status.captures = value[31:16];
    return status;
  endfunction

  task automatic read_status(output status_t status);
    logic [APB_DATA_W-1:0] value;
    reg_read(REG_STATUS, value);
    status = decode_status(value);
  endtask

  function automatic error_reg_t decode_error(input logic [APB_DATA_W-1:0] value);
    error_reg_t error_value;
    error_value.code = error_e'(value[4:0]);
    error_value.source = value[6:5];
    error_value.count = value[15:8];
    return error_value;
  endfunction

  task automatic read_error(output error_reg_t error_value);
    logic [APB_DATA_W-1:0] value;
    reg_read(REG_ERROR, value);
    error_value = decode_error(value);
  endtask

  task automatic read_misr(output logic [MISR_W-1:0] misr);
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    reg_read(REG_MISR_LO, low);
    reg_read(REG_MISR_HI, high);
    misr = {high, low};
  endtask

  // Wait until OCC_READY is set, within a bound
  task automatic wait_occ_ready(input int unsigned max_cycles);
    status_t status;
    longint start;
    start = cycle;
    forever begin
      read_status(status);
      if (status.occ_ready) break;
      if (cycle - start > max_cycles) begin
        fail($sformatf("OCC_READY not set within %0d cycles", max_cycles));
        break;
      end
    end
  endtask

  // Wait until OCC_READY has read 1 for 256 cycles. After a time-out at test-mode entry a slow
  // OCC can still take the stale test-mode level and leave again, so the level may dip.
  task automatic wait_occ_settled(input int unsigned max_cycles);
    status_t status;
    longint start;
    longint ready_since;
    start = cycle;
    ready_since = -1;
    forever begin
      read_status(status);
      if (!status.occ_ready) ready_since = -1;
      else if (ready_since < 0) ready_since = cycle;
      if (ready_since >= 0 && cycle - ready_since >= 256) break;
      if (cycle - start > max_cycles) begin
        fail($sformatf("OCC_READY not steady within %0d cycles", max_cycles));
        break;
      end
    end
  endtask

  // One APB write with its expected rejection code (ERR_NONE for acceptance). Returns the
  // cycles from the access phase to the last cycle before the ERROR register shows it.
  task automatic expect_transfer_work(input logic [APB_ADDR_W-1:0] address,
                                      input logic [APB_DATA_W-1:0] data,
                                      input logic [APB_STRB_W-1:0] strobe, input error_e code,
                                      output int unsigned cycles);
    logic [APB_DATA_W-1:0] unused;
    error_reg_t previous;
    error_reg_t latest;
    logic [APB_DATA_W-1:0] value;
    bit error;
    bit read_error_flag;
    longint access_at;
    read_error(previous);
    apb_transfer(1'b1, address, data, strobe, -1, unused, error);
    access_at = last_access_cycle;
    apb_read(REG_ERROR, value, read_error_flag);
    latest = decode_error(value);
    cycles = int'(last_access_cycle - access_at);
    if (code == ERR_NONE) begin
      check(!error, $sformatf("write 0x%08h to 0x%03h rejected with code %0d", data, address,
                              latest.code));
      check(latest.count == previous.count, $sformatf(
            "write 0x%08h to 0x%03h counted as a rejection", data, address));
    end else begin
      check(error, $sformatf("write 0x%08h to 0x%03h not rejected (expected %s)", data, address,
                             code.name()));
      check(latest.code == code && latest.source == SRC_APB, $sformatf(
            "write 0x%08h to 0x%03h: ERROR code %0d source %0d, expected %s from APB", data,
            address, latest.code, latest.source, code.name()));
      check(latest.count == (previous.count < 255 ? previous.count + 1 : 255), $sformatf(
            "ERROR count %0d after %0d", latest.count, previous.count));
    end
  endtask

  task automatic expect_write(input logic [APB_ADDR_W-1:0] address,
                              input logic [APB_DATA_W-1:0] data, input error_e code,
                              output int unsigned cycles);
    expect_transfer(address, data, 4'hF, code, cycles);
  endtask

  task automatic expect_command(input logic [APB_DATA_W-1:0] command_word, input error_e code,
                                output int unsigned cycles);
    expect_write(REG_CMD, command_word, code, cycles);
  endtask

  task automatic expect_accept(input opcode_e opcode);
    int unsigned cycles;
    expect_command(APB_DATA_W'(opcode), ERR_NONE, cycles);
  endtask

  // The same through the TDR. Polls ERROR over APB from the Update-DR edge and returns the
  // clk cycles until the rejection was seen (an upper bound).
  task automatic expect_write_tdr_work(input logic [APB_ADDR_W-1:0] address,
                                  input logic [APB_DATA_W-1:0] data, input error_e code,
                                  output int unsigned cycles);
    error_reg_t previous;
    error_reg_t latest;
    logic [APB_DATA_W-1:0] value;
    logic [TDR_W-1:0] seen;
    bit error;
    longint update;
    read_error(previous);
    for (int attempt = 0; attempt < 20; attempt++) begin
      u_tdr.transfer(1'b1, address, data, seen);
      if (seen[TDR_READY_BIT] === 1'b1) break;
      u_tdr.idle(tdr_idle);
    end
    check(seen[TDR_READY_BIT] === 1'b1, "TDR READY not captured in 20 scans");
    update = u_tdr.update_cycle;
    forever begin
      apb_read(REG_ERROR, value, error);
      latest = decode_error(value);
      if (latest.count != previous.count || cycle > update + (code == ERR_NONE ? 64 : 200))
        break;
    end
    cycles = int'(last_access_cycle - update);
    u_tdr.idle(tdr_idle);
    tdr_send(1'b0, REG_ID, '0, seen);
    if (code == ERR_NONE) begin
      check(seen[TDR_ERROR_BIT] === 1'b0, $sformatf(
            "TDR write 0x%08h to 0x%03h rejected with code %0d", data, address, latest.code));
      check(latest.count == previous.count, $sformatf(
            "TDR write 0x%08h to 0x%03h counted as a rejection", data, address));
    end else begin
      check(seen[TDR_ERROR_BIT] === 1'b1, $sformatf(
            "TDR write 0x%08h to 0x%03h: ERROR bit not captured (expected %s)", data, address,
            code.name()));
      check(latest.code == code && latest.source == SRC_TDR, $sformatf(
            "TDR write 0x%08h to 0x%03h: ERROR code %0d source %0d, expected %s from TDR", data,
            address, latest.code, latest.source, code.name()));
      check(latest.count == (previous.count < 255 ? previous.count + 1 : 255), $sformatf(
            "ERROR count %0d after %0d", latest.count, previous.count));
    end
  endtask

  // Wait for a completion on irq, then read and return the status. done_cycle is the cycle
  // whose ending edge posted the status.
  task automatic wait_done_work(input longint max_cycles, output result_e result);
    status_t status;
    longint start;
    start = cycle;
    while (irq !== 1'b1 && cycle - start <= max_cycles) @(posedge clk);
    if (irq !== 1'b1) begin
      fail($sformatf("no completion within %0d cycles", max_cycles));
      result = RESULT_NONE;
      return;
    end
    last_done_cycle = cycle - 1;
    read_status(status);
    check(!status.busy, "BUSY still set with IRQ.DONE");
    result = status.result;
    reg_write(REG_IRQ, 32'h1);
  endtask

  function automatic string result_name(input int value);
    result_e result;
    result = result_e'(value);
    return result.name();
  endfunction

  // Start a run on the current configuration and wait for its status
  task automatic start_run(input lbist_config_t config_value, output result_e result);
    monitor_clear++;
    expected_pulses = config_value.pulses;
    session = 1'b1;
    expect_accept(OP_START_LBIST);
    wait_done(lbist_watchdog(config_value) + 200, result);
    session = 1'b0;
  endtask

  // A whole LBIST run: configure, start, wait, read the MISR and check the clock monitors.
  // expected is a result_e value, or -1 to leave the result to the caller.
  task automatic run_lbist_work(input lbist_config_t config_value, input int expected,
                           output result_e result, output logic [MISR_W-1:0] misr);
    int unsigned captures;
    int unsigned shifts;
    status_t status;
    configure(config_value);
    reg_write(REG_IRQ, 32'h1);
    note($sformatf("run L %0d P %0d pulses %0d D %0d S %0d domains 0x%0h CT %0d",
                   config_value.shift_len, config_value.pattern_count, config_value.pulses,
                   config_value.divider, config_value.settle, config_value.domain_mask,
                   config_value.capture_timeout));
    start_run(config_value, result);
    read_misr(misr);
    read_status(status);
    note($sformatf("run ended %s MISR 0x%016h captures %0d", result.name(), misr,
                   status.captures));
    if (expected >= 0)
      check(int'(result) == expected, $sformatf("run ended %s, expected %s", result.name(),
                                                result_name(expected)));
    if (result == RESULT_PASS || result == RESULT_FAIL) begin
      captures = run_captures(config_value);
      shifts = (captures + 1) * config_value.shift_len;
      check(status.captures == captures, $sformatf("CAPTURES %0d, expected %0d",
                                                   status.captures, captures));
      for (int domain = 0; domain < NUM_DOMAIN; domain++) begin
        check(clock_report[domain].capture_trains ==
              (config_value.domain_mask[domain] ? captures : 0), $sformatf(
              "domain %0d saw %0d captures, expected %0d", domain,
              clock_report[domain].capture_trains,
              config_value.domain_mask[domain] ? captures : 0));
        check(clock_report[domain].shift_pulses == shifts, $sformatf(
              "domain %0d saw %0d shift pulses, expected %0d", domain,
              clock_report[domain].shift_pulses, shifts));
      end
    end
  endtask

  // Tester sessions. scan_clk runs during the clock switch and is stopped low afterwards.
  task automatic enter_tester_work(input bit bypass, input int expected, output result_e result);
    status_t status;
    reg_write(REG_IRQ, 32'h1);
    monitor_clear++;
    expected_pulses = current_config.pulses;
    session = 1'b1;
    u_tester.drive(1'b0, '0);
    u_tester.run_clock();
    expect_accept(bypass ? OP_ENTER_BYPASS : OP_ENTER_COMPRESSION);
    wait_done(SWITCH_TIMEOUT + 2 * current_config.capture_timeout + 200, result);
    u_tester.stop_clock(1'b0);
    read_status(status);
    note($sformatf("enter %s ended %s mode %s", pick(bypass, "bypass", "compression"),
                   result.name(),
                   status.mode.name()));
    if (expected >= 0)
      check(int'(result) == expected, $sformatf("enter ended %s, expected %s", result.name(),
                                                result_name(expected)));
    if (result == RESULT_PASS) begin
      check(status.mode == (bypass ? MODE_BYPASS : MODE_COMPRESSION), $sformatf(
            "MODE %s after entry", status.mode.name()));
      check(status.codec_scan, "CODEC_SCAN low in a tester session");
      check(test_mode === 1'b1, "test_mode low in a tester session");
    end else begin
      session = 1'b0;
    end
  endtask

  task automatic exit_tester_work(input int expected, output result_e result);
    status_t status;
    reg_write(REG_IRQ, 32'h1);
    u_tester.drive(1'b0, '0);
    u_tester.run_clock();
    expect_accept(OP_EXIT_TESTER);
    wait_done(SWITCH_TIMEOUT + 2 * current_config.capture_timeout + 200, result);
    u_tester.stop_clock(1'b0);
    read_status(status);
    note($sformatf("exit ended %s mode %s", result.name(), status.mode.name()));
    if (expected >= 0)
      check(int'(result) == expected, $sformatf("exit ended %s, expected %s", result.name(),
                                                result_name(expected)));
    if (result != RESULT_TIMEOUT) begin
      check(status.mode == MODE_IDLE, $sformatf("MODE %s after exit", status.mode.name()));
      check(test_mode === 1'b0, "test_mode high after exit");
      session = 1'b0;
    end
  endtask

  // Compression shift phase: preamble from the mask (when per-pattern masking is on), then the
  // initialization and chain-shift words. seen holds scan_out after every edge.
  typedef logic [NUM_SCAN_IN-1:0] channel_word_t;
  typedef logic [NUM_SCAN_OUT-1:0] output_word_t;

  task automatic compression_phase(input bit mask_enable, input logic [MAX_CHAIN-1:0] mask,
                                   input channel_word_t init_words[$],
                                   input channel_word_t chain_words[$],
                                   output output_word_t seen[$]);
    channel_word_t words[$];
    channel_word_t word;
    words = {};
    if (mask_enable) begin
      for (int edge_index = 0; edge_index < PREAMBLE_LEN; edge_index++) begin
        for (int channel = 0; channel < NUM_SCAN_IN; channel++) begin
          int chain;
          chain = edge_index * NUM_SCAN_IN + channel;
          word[channel] = chain < NUM_CHAIN ? mask[chain] : 1'b0;
        end
        words.push_back(word);
      end
    end
    if (init_words.size() != INIT_LEN)
      fail($sformatf("compression phase with %0d initialization words, not %0d",
                     init_words.size(), INIT_LEN));
    foreach (init_words[index]) words.push_back(init_words[index]);
    foreach (chain_words[index]) words.push_back(chain_words[index]);
    u_tester.shift(words, seen);
  endtask

  task automatic bypass_phase(input channel_word_t words[$], output output_word_t seen[$]);
    u_tester.shift(words, seen);
  endtask

  // Lower scan_en and wait the tester capture bound, with scan_clk stopped low or running
  task automatic tester_capture(input bit clock_running);
    u_tester.drive(1'b0, '0);
    if (clock_running) u_tester.run_clock();
    wait_cycles(32'(tester_capture_bound(current_config)));
    if (clock_running) u_tester.stop_clock(1'b0);
  endtask

  // Expected signature of a run, from the reference model on the core's own table
  function automatic logic [MISR_W-1:0] expected_signature(input lbist_config_t config_value);
    tb_lbist_model_pkg::lbist_model model;
    tb_lbist_model_pkg::run_config_t model_config;
    model = new(u_core.table_handle, NUM_SCAN_IN, NUM_SCAN_OUT);
    model_config.shift_len = config_value.shift_len;
    model_config.pattern_count = config_value.pattern_count;
    model_config.stop_en = config_value.stop_en;
    model_config.stop_pattern = config_value.stop_pattern;
    model_config.pulses = config_value.pulses;
    model_config.divider = config_value.divider;
    model_config.settle = config_value.settle;
    model_config.domain_mask = config_value.domain_mask;
    model_config.capture_timeout = config_value.capture_timeout;
    model_config.seed = config_value.seed;
    model_config.chain_mask = config_value.chain_mask;
    model.lbist_run(model_config);
    if (model.misr_unknown != '0) fail("model signature holds unknown bits");
    return model.misr;
  endfunction

  // A valid configuration with the model's signature
  function automatic lbist_config_t passing_config();
    lbist_config_t config_value;
    config_value = default_config();
    config_value.signature = expected_signature(config_value);
    return config_value;
  endfunction

  // Each task below is served by one process, so that its body is compiled once however many
  // tests call it; Verilator otherwise inlines a task with timing at every call site.
  bit configure_busy = 1'b0;
  bit configure_request = 1'b0;
  lbist_config_t configure_value;

  task automatic configure(input lbist_config_t config_value);
    wait (!configure_busy);
    configure_busy = 1'b1;
    configure_value = config_value;
    configure_request = 1'b1;
    wait (!configure_request);
    configure_busy = 1'b0;
  endtask

  initial begin
    forever begin
      wait (configure_request);
      configure_work(configure_value);
      configure_request = 1'b0;
    end
  end

  bit transfer_busy = 1'b0;
  bit transfer_request = 1'b0;
  bit transfer_tdr;
  logic [APB_ADDR_W-1:0] transfer_address;
  logic [APB_DATA_W-1:0] transfer_data;
  logic [APB_STRB_W-1:0] transfer_strobe;
  error_e transfer_code;
  int unsigned transfer_cycles;

  task automatic expect_transfer(input logic [APB_ADDR_W-1:0] address,
                                 input logic [APB_DATA_W-1:0] data,
                                 input logic [APB_STRB_W-1:0] strobe, input error_e code,
                                 output int unsigned cycles);
    wait (!transfer_busy);
    transfer_busy = 1'b1;
    transfer_tdr = 1'b0;
    transfer_address = address;
    transfer_data = data;
    transfer_strobe = strobe;
    transfer_code = code;
    transfer_request = 1'b1;
    wait (!transfer_request);
    cycles = transfer_cycles;
    transfer_busy = 1'b0;
  endtask

  task automatic expect_write_tdr(input logic [APB_ADDR_W-1:0] address,
                                  input logic [APB_DATA_W-1:0] data, input error_e code,
                                  output int unsigned cycles);
    wait (!transfer_busy);
    transfer_busy = 1'b1;
    transfer_tdr = 1'b1;
    transfer_address = address;
    transfer_data = data;
    transfer_code = code;
    transfer_request = 1'b1;
    wait (!transfer_request);
    cycles = transfer_cycles;
    transfer_busy = 1'b0;
  endtask

  initial begin
    forever begin
      wait (transfer_request);
      if (transfer_tdr)
        expect_write_tdr_work(transfer_address, transfer_data, transfer_code, transfer_cycles);
      else
        expect_transfer_work(transfer_address, transfer_data, transfer_strobe, transfer_code,
                             transfer_cycles);
      transfer_request = 1'b0;
    end
  end

  bit done_busy = 1'b0;
  bit done_request = 1'b0;
  longint done_limit;
  result_e done_result;

  task automatic wait_done(input longint max_cycles, output result_e result);
    wait (!done_busy);
    done_busy = 1'b1;
    done_limit = max_cycles;
    done_request = 1'b1;
    wait (!done_request);
    result = done_result;
    done_busy = 1'b0;
  endtask

  initial begin
    forever begin
      wait (done_request);
      wait_done_work(done_limit, done_result);
      done_request = 1'b0;
    end
  end

  bit run_busy = 1'b0;
  bit run_request = 1'b0;
  lbist_config_t run_value;
  int run_expected;
  result_e run_result;
  logic [MISR_W-1:0] run_misr;

  task automatic run_lbist(input lbist_config_t config_value, input int expected,
                           output result_e result, output logic [MISR_W-1:0] misr);
    wait (!run_busy);
    run_busy = 1'b1;
    run_value = config_value;
    run_expected = expected;
    run_request = 1'b1;
    wait (!run_request);
    result = run_result;
    misr = run_misr;
    run_busy = 1'b0;
  endtask

  initial begin
    forever begin
      wait (run_request);
      run_lbist_work(run_value, run_expected, run_result, run_misr);
      run_request = 1'b0;
    end
  end

  bit session_busy = 1'b0;
  bit session_request = 1'b0;
  bit session_enter;
  bit session_bypass;
  int session_expected;
  result_e session_result;

  task automatic enter_tester(input bit bypass, input int expected, output result_e result);
    wait (!session_busy);
    session_busy = 1'b1;
    session_enter = 1'b1;
    session_bypass = bypass;
    session_expected = expected;
    session_request = 1'b1;
    wait (!session_request);
    result = session_result;
    session_busy = 1'b0;
  endtask

  task automatic exit_tester(input int expected, output result_e result);
    wait (!session_busy);
    session_busy = 1'b1;
    session_enter = 1'b0;
    session_expected = expected;
    session_request = 1'b1;
    wait (!session_request);
    result = session_result;
    session_busy = 1'b0;
  endtask

  initial begin
    forever begin
      wait (session_request);
      if (session_enter) enter_tester_work(session_bypass, session_expected, session_result);
      else exit_tester_work(session_expected, session_result);
      session_request = 1'b0;
    end
  end
