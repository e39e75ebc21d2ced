// Logic BIST control tests

  int unsigned worst_reject_cycles = 0;

  function automatic logic [APB_DATA_W-1:0] build_word();
    return APB_DATA_W'(NUM_CHAIN) | (APB_DATA_W'(NUM_SCAN_IN) << 9) |
        (APB_DATA_W'(NUM_SCAN_OUT) << 14) | (APB_DATA_W'(NUM_DOMAIN) << 19) |
        (APB_DATA_W'(BUILD_HAS_TDR) << 23);
  endfunction

  function automatic logic [APB_DATA_W-1:0] command(input opcode_e opcode);
    return APB_DATA_W'(opcode);
  endfunction

  // Record a rejection time against the bound
  function automatic void note_reject(input string what, input int unsigned cycles);
    if (cycles > worst_reject_cycles) worst_reject_cycles = cycles;
    check(cycles <= 64, $sformatf("%s rejected after %0d cycles", what, cycles));
  endfunction

  // Rejection through APB, and through the TDR where it is built
  task automatic expect_reject(input string what, input logic [APB_ADDR_W-1:0] address,
                               input logic [APB_DATA_W-1:0] data, input error_e code,
                               input bit via_tdr);
    int unsigned cycles;
    if (via_tdr) expect_write_tdr(address, data, code, cycles);
    else expect_write(address, data, code, cycles);
    if (code != ERR_NONE) note_reject(via_tdr ? {what, " (TDR)"} : what, cycles);
  endtask

  // Wait for cut_scan_enable to reach a level, within a bound
  task automatic wait_scan_enable(input bit level, input int unsigned max_cycles);
    longint start;
    start = cycle;
    while (cut_scan_enable !== level && cycle - start <= max_cycles) @(posedge clk);
    if (cut_scan_enable !== level)
      fail($sformatf("cut_scan_enable not %0b within %0d cycles", level, max_cycles));
  endtask

  // Wait for the next capture pulse on a domain
  task automatic wait_capture_pulse(input int domain, input int unsigned max_cycles);
    int seen;
    longint start;
    seen = clock_report[domain].dom_pulses;
    start = cycle;
    while (clock_report[domain].dom_pulses == seen && cycle - start <= max_cycles)
      @(posedge clk);
    if (clock_report[domain].dom_pulses == seen)
      fail($sformatf("no capture pulse on domain %0d within %0d cycles", domain, max_cycles));
  endtask

  // Check that no further completion posts for a while
  task automatic expect_no_completion(input int unsigned cycles);
    int rises;
    rises = irq_rises;
    wait_cycles(cycles);
    check(irq_rises == rises && irq !== 1'b1, "a second completion was posted");
  endtask

  // Reset with one APB access placed in the first cycle after the reset ends
  task automatic reset_with_access(input bit write, input logic [APB_ADDR_W-1:0] address,
                                   input logic [APB_DATA_W-1:0] data,
                                   output logic [APB_DATA_W-1:0] read_data, output bit error);
    longint first;
    core_reset_assert();
    session = 1'b0;
    monitor_clear++;
    wait_cycles(8);
    #1 first = cycle + 1;
    fork
      apb_transfer(write, address, data, write ? 4'hF : 4'h0, first, read_data, error);
    join_none
    core_reset_release();
    check(reset_end_cycle == first, "reset ended in another cycle than planned");
    wait fork;
    check(last_access_cycle == first, $sformatf(
          "access placed in cycle %0d after reset completed in cycle %0d", first,
          last_access_cycle));
  endtask

  // Identification over APB and the TDR
  task automatic test_smoke();
    logic [APB_DATA_W-1:0] value;
    logic [TDR_W-1:0] seen;
    bit error;
    reset_dut();
    reg_read(REG_ID, value);
    check(value == ID_VALUE, $sformatf("ID 0x%08h", value));
    reg_read(REG_BUILD, value);
    check(value == build_word(), $sformatf("BUILD 0x%08h, expected 0x%08h", value, build_word()));
    reg_read(REG_MAX_SHIFT, value);
    check(value == MAX_SHIFT, $sformatf("MAX_SHIFT %0d", value));
    note("APB identification read");
    if (BUILD_HAS_TDR) begin
      tdr_read(REG_ID, value, error);
      check(!error && value == ID_VALUE, $sformatf("TDR ID 0x%08h error %0b", value, error));
      tdr_read(REG_BUILD, value, error);
      check(!error && value == build_word(), $sformatf("TDR BUILD 0x%08h", value));
      note("TDR identification read");
    end else begin
      u_tdr.transfer(1'b0, REG_ID, '0, seen);
      u_tdr.transfer(1'b0, REG_ID, '0, seen);
      check(seen == '0, $sformatf("tdr_tdo not low without the TDR: 0x%011h", seen));
      note("tdr_tdo stays low without the TDR");
    end
  endtask

  // Reset values, the first cycle after reset, and a second reset after writes
  typedef struct {
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] mask;
  } register_t;

  function automatic logic [NUM_CHAIN-1:0] chain_bits_of(input int word);
    logic [APB_DATA_W-1:0] bits;
    for (int j = 0; j < APB_DATA_W; j++) bits[j] = APB_DATA_W * word + j < NUM_CHAIN;
    return bits;
  endfunction

  function automatic void reset_table(output register_t table_value[$]);
    logic [APB_DATA_W-1:0] domains;
    domains = APB_DATA_W'(ALL_DOMAINS);
    table_value = {};
    table_value.push_back('{REG_ID, ID_VALUE, '1});
    table_value.push_back('{REG_BUILD, build_word(), '1});
    table_value.push_back('{REG_MAX_SHIFT, MAX_SHIFT, '1});
    table_value.push_back('{REG_CMD, 0, '1});
    table_value.push_back('{REG_STATUS, 0, 32'hFFFF_BFFF});
    table_value.push_back('{REG_IRQ, 0, '1});
    table_value.push_back('{REG_IRQ_ENABLE, 0, '1});
    table_value.push_back('{REG_ERROR, 0, '1});
    table_value.push_back('{REG_MISR_LO, 0, '1});
    table_value.push_back('{REG_MISR_HI, 0, '1});
    table_value.push_back('{REG_POWERON, 0, '1});
    table_value.push_back('{REG_SHIFT_LEN, 0, '1});
    table_value.push_back('{REG_PATTERN_COUNT, 0, '1});
    table_value.push_back('{REG_STOP, 0, '1});
    table_value.push_back('{REG_CAPTURE, CAPTURE_RESET, '1});
    table_value.push_back('{REG_DOMAIN_MASK, domains, '1});
    table_value.push_back('{REG_CAPTURE_TIMEOUT, CAPTURE_TIMEOUT_RESET, '1});
    table_value.push_back('{REG_SEED_LO, 0, '1});
    table_value.push_back('{REG_SEED_HI, 0, '1});
    table_value.push_back('{REG_SIGNATURE_LO, 0, '1});
    table_value.push_back('{REG_SIGNATURE_HI, 0, '1});
    table_value.push_back('{REG_TESTER_CFG, 0, '1});
    for (int word = 0; word < CHAIN_MASK_WORDS; word++)
      table_value.push_back('{REG_CHAIN_MASK + APB_ADDR_W'(4 * word), 0, '1});
  endfunction

  task automatic check_reset_values(input string when);
    register_t table_value[$];
    logic [APB_DATA_W-1:0] value;
    reset_table(table_value);
    foreach (table_value[index]) begin
      reg_read(table_value[index].address, value);
      check((value & table_value[index].mask) == table_value[index].value, $sformatf(
            "%s: register 0x%03h reads 0x%08h, reset value 0x%08h", when,
            table_value[index].address, value, table_value[index].value));
    end
  endtask

  // Writable fields of each configuration register
  function automatic void writable_table(output register_t table_value[$]);
    table_value = {};
    table_value.push_back('{REG_IRQ_ENABLE, 0, 32'h1});
    table_value.push_back('{REG_SHIFT_LEN, 0, 32'hFFFF});
    table_value.push_back('{REG_PATTERN_COUNT, 0, 32'hFFFF});
    table_value.push_back('{REG_STOP, 0, 32'h1_FFFF});
    table_value.push_back('{REG_CAPTURE, 0, 32'hFFF3});
    table_value.push_back('{REG_DOMAIN_MASK, 0, 32'hFF});
    table_value.push_back('{REG_CAPTURE_TIMEOUT, 0, 32'hFFFF});
    table_value.push_back('{REG_SEED_LO, 0, '1});
    table_value.push_back('{REG_SEED_HI, 0, '1});
    table_value.push_back('{REG_SIGNATURE_LO, 0, '1});
    table_value.push_back('{REG_SIGNATURE_HI, 0, '1});
    table_value.push_back('{REG_TESTER_CFG, 0, 32'h1});
    for (int word = 0; word < CHAIN_MASK_WORDS; word++)
      table_value.push_back('{REG_CHAIN_MASK + APB_ADDR_W'(4 * word), 0, chain_bits_of(word)});
  endfunction

  // Reserved bits, which read zero
  function automatic logic [APB_DATA_W-1:0] reserved_of(input logic [APB_ADDR_W-1:0] address,
                                                        input logic [APB_DATA_W-1:0] writable);
    return ~writable;
  endfunction

  task automatic test_register_reset();
    register_t table_value[$];
    logic [APB_DATA_W-1:0] value;
    bit error;
    status_t status;
    reset_dut();
    check_reset_values("after power-up");
    wait_occ_ready(400);
    read_status(status);
    check(status.occ_ready, "OCC_READY low after reset");

    // Fill every writable register and reset again
    writable_table(table_value);
    foreach (table_value[index])
      reg_write(table_value[index].address, $urandom() & table_value[index].mask | 32'h1);
    expect_reject("unmapped write", 12'h00C, 32'h1, ERR_BAD_ACCESS, 1'b0);
    reset_with_access(1'b0, REG_ID, '0, value, error);
    check(!error && value == ID_VALUE, $sformatf(
          "read of ID in the first cycle after reset: 0x%08h error %0b", value, error));
    note($sformatf("ID read in the first cycle after reset (cycle %0d)", reset_end_cycle));
    check_reset_values("after a second reset");

    // A write in the first cycle after reset takes effect
    reset_with_access(1'b1, REG_IRQ_ENABLE, 32'h1, value, error);
    check(!error, "write in the first cycle after reset rejected");
    reg_read(REG_IRQ_ENABLE, value);
    check(value == 32'h1, $sformatf("IRQ_ENABLE 0x%08h after a first-cycle write", value));
    note("write in the first cycle after reset served");
  endtask

  // Read and write of every register, over APB and the TDR
  task automatic test_register_access();
    register_t table_value[$];
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] written;
    logic [APB_DATA_W-1:0] expected;
    error_reg_t error_value;
    bit error;
    reset_dut();
    writable_table(table_value);
    repeat (3) begin
      foreach (table_value[index]) begin
        written = $urandom();
        reg_write(table_value[index].address, written);
        reg_read(table_value[index].address, value);
        expected = written & table_value[index].mask;
        check((value & table_value[index].mask) == expected && (value & reserved_of(
              table_value[index].address, table_value[index].mask)) == 0, $sformatf(
              "register 0x%03h wrote 0x%08h read 0x%08h, expected 0x%08h",
              table_value[index].address, written, value, expected));
      end
    end
    note("read and write of every configuration register");

    // Read-only and unmapped offsets
    expect_reject("write to ID", REG_ID, 32'h1234, ERR_BAD_ACCESS, 1'b0);
    expect_reject("write to STATUS", REG_STATUS, 32'h1, ERR_BAD_ACCESS, 1'b0);
    expect_reject("write to MISR_LO", REG_MISR_LO, 32'h1, ERR_BAD_ACCESS, 1'b0);
    expect_reject("write to POWERON", REG_POWERON, 32'h1, ERR_BAD_ACCESS, 1'b0);
    expect_reject("unmapped write 0x00C", 12'h00C, 32'h1, ERR_BAD_ACCESS, 1'b0);
    expect_reject("unmapped write 0x070", 12'h070, 32'h1, ERR_BAD_ACCESS, 1'b0);
    expect_reject("unmapped write 0xFFC", 12'hFFC, 32'h1, ERR_BAD_ACCESS, 1'b0);
    apb_read(12'h0A0, value, error);
    check(error && value == 0, $sformatf("unmapped read 0x0A0: 0x%08h error %0b", value, error));
    read_error(error_value);
    check(error_value.code == ERR_BAD_ACCESS, "unmapped read not recorded as BAD_ACCESS");
    apb_read(REG_CMD, value, error);
    check(!error && value == 0, $sformatf("read of CMD: 0x%08h error %0b", value, error));

    // Partial strobes change nothing
    reg_write(REG_SEED_LO, 32'h1111_1111);
    for (int strobe = 0; strobe < 15; strobe++) begin
      int unsigned cycles;
      expect_transfer(REG_SEED_LO, 32'hFFFF_FFFF, APB_STRB_W'(strobe), ERR_BAD_ACCESS, cycles);
      note_reject("partial strobe", cycles);
    end
    reg_read(REG_SEED_LO, value);
    check(value == 32'h1111_1111, $sformatf("SEED_LO 0x%08h after partial-strobe writes", value));

    // A write to ERROR with a strobe missing is rejected and clears nothing; any full write
    // clears it; IRQ is write-one-to-clear
    read_error(error_value);
    check(error_value.count != 0, "ERROR count zero after rejections");
    begin
      int unsigned cycles;
      error_reg_t later;
      expect_transfer(REG_ERROR, 32'h0, 4'b0111, ERR_BAD_ACCESS, cycles);
      read_error(later);
      check(later.count == error_value.count + 1, "ERROR write with a strobe missing cleared it");
    end
    reg_write(REG_ERROR, $urandom());
    read_error(error_value);
    check(error_value.count == 0 && error_value.code == ERR_NONE, "ERROR not cleared by a write");
    reg_write(REG_IRQ, 32'h1);
    reg_read(REG_IRQ, value);
    check(value == 0, "IRQ set without a completion");

    // The same through the TDR
    if (BUILD_HAS_TDR) begin
      for (int round = 0; round < 4; round++) begin
        written = $urandom();
        tdr_write(REG_SEED_HI, written, error);
        check(!error, "TDR write of SEED_HI rejected");
        reg_read(REG_SEED_HI, value);
        check(value == written, $sformatf("SEED_HI 0x%08h after TDR write 0x%08h", value,
                                          written));
        written = $urandom();
        reg_write(REG_SIGNATURE_LO, written);
        tdr_read(REG_SIGNATURE_LO, value, error);
        check(!error && value == written, $sformatf(
              "TDR read of SIGNATURE_LO 0x%08h, written 0x%08h", value, written));
      end
      expect_reject("write to ID", REG_ID, 32'h1, ERR_BAD_ACCESS, 1'b1);
      expect_reject("unmapped write", 12'h0A4, 32'h1, ERR_BAD_ACCESS, 1'b1);
      tdr_read(12'h0A0, value, error);
      check(error && value == 0, $sformatf("TDR unmapped read 0x%08h error %0b", value, error));
      note("TDR register access");
    end
  endtask

  // A run long enough to hold the block busy for a while (about 4,000 cycles, or about 40,000
  // cycles for a row of TDR accesses)
  function automatic lbist_config_t long_config(input bit longer = 1'b0);
    lbist_config_t config_value;
    config_value = default_config();
    config_value.shift_len = longer ? 512 : 64;
    config_value.pattern_count = longer ? 8 : 6;
    config_value.divider = 8;
    config_value.signature = expected_signature(config_value);
    return config_value;
  endfunction

  // Configuration lock during a run and a tester session
  task automatic test_register_lock();
    register_t table_value[$];
    lbist_config_t config_value;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] kept[$];
    result_e result;
    bit error;
    reset_dut();
    wait_occ_ready(400);
    writable_table(table_value);
    config_value = long_config(1'b1);
    configure(config_value);
    kept = {};
    foreach (table_value[index]) begin
      reg_read(table_value[index].address, value);
      kept.push_back(value);
    end
    for (int round = 0; round < 2; round++) begin
      reg_write(REG_IRQ, 32'h1);
      monitor_clear++;
      session = 1'b1;
      if (round == 0) begin
        expect_accept(OP_START_LBIST);
      end else begin
        u_tester.run_clock();
        expect_accept(OP_ENTER_COMPRESSION);
      end
      foreach (table_value[index]) begin
        if (table_value[index].address == REG_IRQ_ENABLE) continue;
        expect_reject($sformatf("locked write 0x%03h", table_value[index].address),
                      table_value[index].address, ~kept[index], ERR_LOCKED,
                      BUILD_HAS_TDR && index % 2 == 1);
      end
      reg_write(REG_IRQ_ENABLE, 32'h1);
      if (round == 0) begin
        status_t status;
        read_status(status);
        check(status.busy, "the run ended before the locked writes were done");
      end
      if (round == 0) begin
        wait_done(lbist_watchdog(config_value) + 200, result);
        check(result == RESULT_PASS, $sformatf("locked run ended %s", result.name()));
        session = 1'b0;
      end else begin
        wait_done(SWITCH_TIMEOUT + 2 * config_value.capture_timeout + 200, result);
        u_tester.stop_clock(1'b0);
        check(result == RESULT_PASS, $sformatf("entry ended %s", result.name()));
        foreach (table_value[index]) begin
          if (table_value[index].address == REG_IRQ_ENABLE) continue;
          expect_reject($sformatf("write 0x%03h in a session", table_value[index].address),
                        table_value[index].address, ~kept[index], ERR_LOCKED, 1'b0);
        end
        exit_tester(RESULT_PASS, result);
      end
      foreach (table_value[index]) begin
        reg_read(table_value[index].address, value);
        check(value == kept[index], $sformatf("register 0x%03h changed while locked",
                                              table_value[index].address));
      end
      note(pick(round == 0, "locked through a run", "locked through a tester session"));
    end

    // Unlocked again
    reg_write(REG_SEED_LO, 32'h5A5A_5A5A);
    reg_read(REG_SEED_LO, value);
    check(value == 32'h5A5A_5A5A, "SEED_LO not writable after the lock");
    if (BUILD_HAS_TDR) begin
      tdr_write(REG_SEED_HI, 32'hA5A5_A5A5, error);
      check(!error, "TDR write rejected after the lock");
    end
  endtask

  // Bring OCC_READY low: a domain stopped mid-run stays in test mode
  task automatic make_occ_not_ready(input int domain, output bit done);
    lbist_config_t config_value;
    result_e result;
    status_t status;
    config_value = default_config();
    config_value.capture_timeout = 64;
    configure(config_value);
    reg_write(REG_IRQ, 32'h1);
    session = 1'b1;
    expect_accept(OP_START_LBIST);
    wait_scan_enable(1'b1, 2000);
    stop_domain(domain, 1'b0);
    wait_done(lbist_watchdog(config_value) + 200, result);
    session = 1'b0;
    read_status(status);
    done = !status.occ_ready;
    note($sformatf("domain %0d stopped: run ended %s source %0d, OCC_READY %0b", domain,
                   result.name(), status.timeout_source, status.occ_ready));
  endtask

  // Every rejection code, in check order, through APB and the TDR
  task automatic bad_commands_on(input bit via_tdr);
    lbist_config_t config_value;
    lbist_config_t valid;
    result_e result;
    bit not_ready;
    string path;
    path = pick(via_tdr, "TDR", "APB");

    // Idle: access and command checks
    valid = passing_config();
    configure(valid);
    expect_reject("write to ID", REG_ID, 32'h1, ERR_BAD_ACCESS, via_tdr);
    expect_reject("unmapped", 12'h0FC, 32'h1, ERR_BAD_ACCESS, via_tdr);
    for (int opcode = 0; opcode < 16; opcode++) begin
      if (opcode >= 1 && opcode <= 6) continue;
      expect_reject($sformatf("opcode %0d", opcode), REG_CMD, opcode, ERR_UNKNOWN_OPCODE,
                    via_tdr);
    end
    expect_reject("opcode 0 with bit 31", REG_CMD, 32'h8000_0000, ERR_UNKNOWN_OPCODE, via_tdr);
    for (int bit_index = 4; bit_index < 32; bit_index += 9)
      expect_reject($sformatf("START with bit %0d", bit_index), REG_CMD,
                    command(OP_START_LBIST) | (32'h1 << bit_index), ERR_RESERVED_BITS, via_tdr);
    expect_reject("ABORT with bit 31", REG_CMD, command(OP_ABORT) | 32'h8000_0000,
                  ERR_RESERVED_BITS, via_tdr);
    expect_reject("ABORT while idle", REG_CMD, command(OP_ABORT), ERR_NOT_ALLOWED, via_tdr);
    expect_reject("EXIT while idle", REG_CMD, command(OP_EXIT_TESTER), ERR_NOT_ALLOWED, via_tdr);

    // Idle: configuration checks in order, fixing one field at a time
    config_value = valid;
    config_value.shift_len = 0;
    config_value.pattern_count = 0;
    config_value.stop_en = 1'b1;
    config_value.stop_pattern = 0;
    config_value.domain_mask = 0;
    config_value.pulses = 3;
    config_value.divider = 3;
    config_value.capture_timeout = 0;
    config_value.seed = 0;
    configure(config_value);
    expect_reject("START, all fields bad", REG_CMD, command(OP_START_LBIST), ERR_SHIFT_LEN,
                  via_tdr);
    expect_reject("ENTER_COMPRESSION, all fields bad", REG_CMD, command(OP_ENTER_COMPRESSION),
                  ERR_SHIFT_LEN, via_tdr);
    expect_reject("ENTER_BYPASS, all fields bad", REG_CMD, command(OP_ENTER_BYPASS),
                  ERR_DOMAIN_MASK, via_tdr);
    config_value.shift_len = MAX_SHIFT + 1;
    configure(config_value);
    expect_reject("START, L above MAX_SHIFT", REG_CMD, command(OP_START_LBIST), ERR_SHIFT_LEN,
                  via_tdr);
    config_value.shift_len = MAX_SHIFT;
    configure(config_value);
    expect_reject("START, P of 0", REG_CMD, command(OP_START_LBIST), ERR_PATTERN_COUNT, via_tdr);
    expect_reject("ENTER_COMPRESSION, no domain", REG_CMD, command(OP_ENTER_COMPRESSION),
                  ERR_DOMAIN_MASK, via_tdr);
    config_value.pattern_count = 3;
    config_value.stop_pattern = 3;
    configure(config_value);
    expect_reject("START, K equal to P", REG_CMD, command(OP_START_LBIST), ERR_STOP, via_tdr);
    config_value.stop_pattern = 40;
    configure(config_value);
    expect_reject("START, K above P", REG_CMD, command(OP_START_LBIST), ERR_STOP, via_tdr);
    config_value.stop_pattern = 1;
    configure(config_value);
    expect_reject("START, no domain", REG_CMD, command(OP_START_LBIST), ERR_DOMAIN_MASK, via_tdr);
    if (NUM_DOMAIN < MAX_DOMAIN) begin
      config_value.domain_mask = 1 << NUM_DOMAIN;
      configure(config_value);
      expect_reject("START, domain above NUM_DOMAIN", REG_CMD, command(OP_START_LBIST),
                    ERR_DOMAIN_MASK, via_tdr);
      expect_reject("ENTER_BYPASS, domain above NUM_DOMAIN", REG_CMD, command(OP_ENTER_BYPASS),
                    ERR_DOMAIN_MASK, via_tdr);
    end
    config_value.domain_mask = 1;
    configure(config_value);
    expect_reject("START, PULSES 3", REG_CMD, command(OP_START_LBIST), ERR_PULSES, via_tdr);
    expect_reject("ENTER_BYPASS, PULSES 3", REG_CMD, command(OP_ENTER_BYPASS), ERR_PULSES,
                  via_tdr);
    config_value.pulses = 0;
    configure(config_value);
    expect_reject("START, PULSES 0", REG_CMD, command(OP_START_LBIST), ERR_PULSES, via_tdr);
    config_value.pulses = 1;
    for (int index = 0; index < 7; index++) begin
      int unsigned divider_values[7] = '{0, 3, 5, 6, 7, 9, 15};
      config_value.divider = divider_values[index];
      configure(config_value);
      expect_reject($sformatf("START, D %0d", config_value.divider), REG_CMD,
                    command(OP_START_LBIST), ERR_DIVIDER, via_tdr);
    end
    config_value.divider = 2;
    configure(config_value);
    expect_reject("START, CT 0", REG_CMD, command(OP_START_LBIST), ERR_CAPTURE_TIMEOUT, via_tdr);
    expect_reject("ENTER_COMPRESSION, CT 0", REG_CMD, command(OP_ENTER_COMPRESSION),
                  ERR_CAPTURE_TIMEOUT, via_tdr);
    expect_reject("ENTER_BYPASS, CT 0", REG_CMD, command(OP_ENTER_BYPASS), ERR_CAPTURE_TIMEOUT,
                  via_tdr);
    config_value.capture_timeout = 64;
    configure(config_value);
    expect_reject("START, seed 0", REG_CMD, command(OP_START_LBIST), ERR_SEED, via_tdr);
    note($sformatf("%s: idle rejections in order", path));

    // Busy: a run in progress
    configure(long_config(via_tdr));
    reg_write(REG_IRQ, 32'h1);
    session = 1'b1;
    monitor_clear++;
    expect_accept(OP_START_LBIST);
    expect_reject("opcode 0 while busy", REG_CMD, 32'h0, ERR_UNKNOWN_OPCODE, via_tdr);
    expect_reject("START with bit 4 while busy", REG_CMD, command(OP_START_LBIST) | 32'h10,
                  ERR_RESERVED_BITS, via_tdr);
    expect_reject("START while busy", REG_CMD, command(OP_START_LBIST), ERR_BUSY, via_tdr);
    expect_reject("ENTER_COMPRESSION while busy", REG_CMD, command(OP_ENTER_COMPRESSION),
                  ERR_BUSY, via_tdr);
    expect_reject("ENTER_BYPASS while busy", REG_CMD, command(OP_ENTER_BYPASS), ERR_BUSY,
                  via_tdr);
    expect_reject("EXIT while busy", REG_CMD, command(OP_EXIT_TESTER), ERR_BUSY, via_tdr);
    expect_reject("locked write", REG_SHIFT_LEN, 32'h3, ERR_LOCKED, via_tdr);
    expect_reject("locked write to ID", REG_ID, 32'h3, ERR_BAD_ACCESS, via_tdr);
    if (!via_tdr) begin
      int unsigned cycles;
      expect_transfer(REG_SHIFT_LEN, 32'h3, 4'b0011, ERR_BAD_ACCESS, cycles);
      note_reject("locked write with partial strobes", cycles);
    end
    expect_reject("CLEAR_STATUS while busy", REG_CMD, command(OP_CLEAR_STATUS), ERR_NONE,
                  via_tdr);
    expect_reject("ABORT while busy", REG_CMD, command(OP_ABORT), ERR_NONE, via_tdr);
    wait_done(abort_bound(long_config(), 1'b1) + 200, result);
    check(result == RESULT_ABORTED, $sformatf("aborted run ended %s", result.name()));
    session = 1'b0;
    note($sformatf("%s: busy rejections in order", path));

    // Tester session
    configure(valid);
    enter_tester(1'b0, RESULT_PASS, result);
    expect_reject("START in a session", REG_CMD, command(OP_START_LBIST), ERR_NOT_ALLOWED,
                  via_tdr);
    expect_reject("ENTER_COMPRESSION in a session", REG_CMD, command(OP_ENTER_COMPRESSION),
                  ERR_NOT_ALLOWED, via_tdr);
    expect_reject("ENTER_BYPASS in a session", REG_CMD, command(OP_ENTER_BYPASS),
                  ERR_NOT_ALLOWED, via_tdr);
    expect_reject("ABORT in a session", REG_CMD, command(OP_ABORT), ERR_NOT_ALLOWED, via_tdr);
    exit_tester(RESULT_PASS, result);
    note($sformatf("%s: session rejections", path));

    // OCC not ready
    make_occ_not_ready(NUM_DOMAIN - 1, not_ready);
    if (not_ready) begin
      config_value = valid;
      configure(config_value);
      expect_reject("START, OCC not ready", REG_CMD, command(OP_START_LBIST), ERR_OCC_NOT_READY,
                    via_tdr);
      expect_reject("ENTER_BYPASS, OCC not ready", REG_CMD, command(OP_ENTER_BYPASS),
                    ERR_OCC_NOT_READY, via_tdr);
      config_value.shift_len = 0;
      configure(config_value);
      expect_reject("START, OCC not ready and L 0", REG_CMD, command(OP_START_LBIST),
                    ERR_OCC_NOT_READY, via_tdr);
      expect_reject("ENTER_COMPRESSION, OCC not ready and L 0", REG_CMD,
                    command(OP_ENTER_COMPRESSION), ERR_OCC_NOT_READY, via_tdr);
    end else begin
      fail("OCC_READY stayed high with a domain clock stopped in test mode");
    end
    start_domain(NUM_DOMAIN - 1);
    wait_occ_ready(2000);
    note($sformatf("%s: OCC_NOT_READY", path));
  endtask

  task automatic test_bad_commands();
    reset_dut();
    wait_occ_ready(400);
    for (int path = 0; path <= int'(BUILD_HAS_TDR); path++) bad_commands_on(path == 1);
    note($sformatf("bad command: worst %0d cycles", worst_reject_cycles));
  endtask

  // PASS and FAIL runs with the interrupt
  task automatic test_status_pass_fail();
    lbist_config_t config_value;
    result_e result;
    logic [MISR_W-1:0] misr;
    logic [APB_DATA_W-1:0] value;
    int rises;
    reset_dut();
    wait_occ_ready(400);
    config_value = passing_config();
    rises = irq_rises;
    run_lbist(config_value, RESULT_PASS, result, misr);
    check(misr == config_value.signature, $sformatf("MISR 0x%016h, model 0x%016h", misr,
                                                    config_value.signature));
    check(irq_rises == rises + 1, "PASS did not raise irq once");
    config_value.signature = ~config_value.signature;
    run_lbist(config_value, RESULT_FAIL, result, misr);
    check(misr == ~config_value.signature, "MISR differs on the failing run");
    check(irq_rises == rises + 2, "FAIL did not raise irq once");

    // IRQ.DONE without IRQ_ENABLE, then the level with it
    reg_write(REG_IRQ_ENABLE, 32'h0);
    session = 1'b1;
    expect_accept(OP_START_LBIST);
    wait_cycles(32'(lbist_watchdog(config_value)));
    session = 1'b0;
    check(irq === 1'b0, "irq high with IRQ_ENABLE clear");
    reg_read(REG_IRQ, value);
    check(value == 32'h1, "IRQ.DONE not set by the completion");
    reg_write(REG_IRQ_ENABLE, 32'h1);
    wait_cycles(2);
    check(irq === 1'b1, "irq low with IRQ.DONE and IRQ_ENABLE set");
    reg_write(REG_IRQ, 32'h1);
    wait_cycles(2);
    check(irq === 1'b0, "irq high after the W1C of IRQ.DONE");
  endtask

  // ABORTED, TIMEOUT and CLEAR_STATUS
  task automatic test_status_clear();
    lbist_config_t config_value;
    result_e result;
    status_t status;
    logic [APB_DATA_W-1:0] value;
    reset_dut();
    wait_occ_ready(400);

    // TIMEOUT from a capture time-out too short for any domain
    config_value = passing_config();
    config_value.capture_timeout = 2;
    configure(config_value);
    start_run(config_value, result);
    read_status(status);
    check(result == RESULT_TIMEOUT && status.timeout_source == 0, $sformatf(
          "CT 2 run ended %s source %0d, expected TIMEOUT from domain 0", result.name(),
          status.timeout_source));
    wait_occ_ready(2000);

    // CLEAR_STATUS clears RESULT, TIMEOUT_SOURCE and IRQ.DONE
    reg_write(REG_IRQ, 32'h1);
    session = 1'b1;
    expect_accept(OP_START_LBIST);
    wait_cycles(32'(lbist_watchdog(config_value)) + 600);
    session = 1'b0;
    reg_read(REG_IRQ, value);
    check(value == 32'h1, "IRQ.DONE not set by TIMEOUT");
    expect_accept(OP_CLEAR_STATUS);
    read_status(status);
    reg_read(REG_IRQ, value);
    check(status.result == RESULT_NONE && status.timeout_source == 0 && value == 0, $sformatf(
          "after CLEAR_STATUS RESULT %s source %0d IRQ %0d", status.result.name(),
          status.timeout_source, value));
    check(irq === 1'b0, "irq high after CLEAR_STATUS");
    note("CLEAR_STATUS cleared the status");
  endtask

  // Abort in the middle of a shift and of a capture
  task automatic abort_at(input bit in_capture);
    lbist_config_t config_value;
    lbist_config_t check_config;
    result_e result;
    status_t status;
    logic [MISR_W-1:0] misr;
    longint abort_cycle;
    int rises;
    config_value = long_config();
    if (in_capture) begin
      set_domain_period(1, 16 * clk_period + 7);
      config_value.domain_mask = int'(ALL_DOMAINS);
    end
    configure(config_value);
    reg_write(REG_IRQ, 32'h1);
    monitor_clear++;
    session = 1'b1;
    rises = irq_rises;
    expect_accept(OP_START_LBIST);
    if (in_capture) begin
      wait_scan_enable(1'b1, 4000);
      wait_scan_enable(1'b0, 8000);
      wait_capture_pulse(NUM_DOMAIN > 1 ? 1 : 0, 4000);
    end else begin
      wait_scan_enable(1'b1, 4000);
      wait_scan_enable(1'b0, 8000);
      wait_scan_enable(1'b1, 8000);
      wait_cycles(100);
      check(cut_scan_enable === 1'b1, "abort planned mid-shift fell outside the shift");
    end
    expect_accept(OP_ABORT);
    abort_cycle = last_access_cycle;
    wait_done(abort_bound(config_value, 1'b1) + 200, result);
    session = 1'b0;
    check(result == RESULT_ABORTED, $sformatf("abort ended %s", result.name()));
    check(last_done_cycle - abort_cycle <= abort_bound(config_value, 1'b1), $sformatf(
          "ABORTED %0d cycles after the abort, bound %0d", last_done_cycle - abort_cycle,
          abort_bound(config_value, 1'b1)));
    note($sformatf("abort %s: ABORTED after %0d cycles",
                   pick(in_capture, "mid-capture", "mid-shift"),
                   last_done_cycle - abort_cycle));
    check(irq_rises == rises + 1, "abort did not give exactly one interrupt");
    expect_no_completion(4 * config_value.capture_timeout);
    read_status(status);
    check(!status.busy && status.mode == MODE_IDLE, "busy or not idle after ABORTED");
    read_misr(misr);
    note($sformatf("MISR after abort 0x%016h, captures %0d", misr, status.captures));
    if (in_capture) set_domain_period(1, DOMAIN_PERIOD[1]);

    // The next run passes
    wait_occ_ready(2000);
    check_config = passing_config();
    run_lbist(check_config, RESULT_PASS, result, misr);
  endtask

  task automatic test_abort(input bit in_capture);
    reset_dut();
    wait_occ_ready(400);
    abort_at(in_capture);
  endtask

  // Abort in the cycle in which the run would post its status. Domain clocks are whole
  // multiples of clk, so a run started in the same cycle modulo their periods repeats exactly.
  task automatic test_abort_last_cycle();
    lbist_config_t config_value;
    result_e result;
    longint start_cycle;
    longint offset;
    longint period_cycles;
    bit error;
    int rises;
    reset_dut();
    for (int domain = 0; domain < NUM_DOMAIN; domain++)
      set_domain_period(domain, (domain % 2 + 1) * clk_period);
    period_cycles = 2;
    wait_cycles(20);
    wait_occ_ready(400);
    config_value = passing_config();
    configure(config_value);

    // Reference run
    session = 1'b1;
    start_cycle = (cycle / 64 + 2) * 64;
    apb_write_at(start_cycle, REG_CMD, command(OP_START_LBIST), error);
    check(!error, "reference START rejected");
    wait_done(lbist_watchdog(config_value) + 200, result);
    session = 1'b0;
    check(result == RESULT_PASS, $sformatf("reference run ended %s", result.name()));
    offset = last_done_cycle - start_cycle;
    note($sformatf("reference run posted %0d cycles after START", offset));

    // ABORT in the last cycle: ABORTED
    wait_cycles(200);
    session = 1'b1;
    rises = irq_rises;
    start_cycle = (cycle / 64 + 2) * 64;
    apb_write_at(start_cycle, REG_CMD, command(OP_START_LBIST), error);
    check(!error, "START rejected");
    apb_write_at(start_cycle + offset, REG_CMD, command(OP_ABORT), error);
    check(!error, "ABORT in the last cycle of the run rejected");
    wait_done(3 * config_value.capture_timeout + 200, result);
    session = 1'b0;
    check(result == RESULT_ABORTED, $sformatf("ABORT in the last cycle gave %s", result.name()));
    check(irq_rises == rises + 1, "ABORT in the last cycle did not give one interrupt");
    expect_no_completion(4 * config_value.capture_timeout);
    note($sformatf("ABORT in cycle %0d of the run: %s", offset, result.name()));

    // ABORT one cycle later: NOT_ALLOWED and the run keeps PASS
    wait_cycles(200);
    session = 1'b1;
    start_cycle = (cycle / 64 + 2) * 64;
    apb_write_at(start_cycle, REG_CMD, command(OP_START_LBIST), error);
    check(!error, "START rejected");
    apb_write_at(start_cycle + offset + 1, REG_CMD, command(OP_ABORT), error);
    check(error, "ABORT after the completion accepted");
    wait_done(200, result);
    session = 1'b0;
    check(result == RESULT_PASS, $sformatf("run with a late ABORT ended %s", result.name()));
    begin
      error_reg_t error_value;
      read_error(error_value);
      check(error_value.code == ERR_NOT_ALLOWED, $sformatf("late ABORT code %0d",
                                                           error_value.code));
    end
    note("ABORT one cycle after the completion: NOT_ALLOWED");

    // A run that times out, and an ABORT in its posting cycle: ABORTED
    config_value.capture_timeout = 3;
    configure(config_value);
    for (int round = 0; round < 2; round++) begin
      wait_cycles(200);
      session = 1'b1;
      start_cycle = (cycle / 64 + 2) * 64;
      apb_write_at(start_cycle, REG_CMD, command(OP_START_LBIST), error);
      check(!error, "START rejected");
      if (round == 1) begin
        apb_write_at(start_cycle + offset, REG_CMD, command(OP_ABORT), error);
        check(!error, "ABORT in the posting cycle of a time-out rejected");
      end
      wait_done(lbist_watchdog(config_value) + 200, result);
      session = 1'b0;
      if (round == 0) begin
        check(result == RESULT_TIMEOUT, $sformatf("CT 3 run ended %s", result.name()));
        offset = last_done_cycle - start_cycle;
      end else begin
        check(result == RESULT_ABORTED, $sformatf("ABORT over a TIMEOUT gave %s",
                                                  result.name()));
      end
      wait_occ_settled(2000);
    end
    note($sformatf("ABORT in the posting cycle %0d of a time-out: ABORTED", offset));
    for (int domain = 0; domain < NUM_DOMAIN; domain++)
      set_domain_period(domain, DOMAIN_PERIOD[domain]);
  endtask

  // Core reset in mid-run and mid-TDR traffic, with an access in the first cycle after it
  task automatic test_core_reset();
    lbist_config_t config_value;
    result_e result;
    status_t status;
    logic [APB_DATA_W-1:0] value;
    logic [MISR_W-1:0] misr;
    bit error;
    int rises;
    reset_dut();
    wait_occ_ready(400);
    for (int point = 0; point < 3; point++) begin
      config_value = long_config();
      configure(config_value);
      reg_write(REG_IRQ, 32'h1);
      session = 1'b1;
      monitor_clear++;
      expect_accept(OP_START_LBIST);
      wait_scan_enable(1'b1, 4000);
      if (point >= 1) wait_scan_enable(1'b0, 8000);
      if (point == 2) wait_capture_pulse(0, 4000);
      rises = irq_rises;

      // A TDR write whose Update-DR falls in the reset (points 0 and 2) or just before it
      // (point 1), and an APB read in the first cycle after it
      if (BUILD_HAS_TDR) begin
        fork
          begin
            logic [TDR_W-1:0] seen;
            u_tdr.transfer(1'b1, REG_SEED_LO, 32'hDEAD_0000 | point, seen);
          end
        join_none
        if (point == 1) begin
          longint update_seen;
          update_seen = u_tdr.update_time;
          wait (u_tdr.update_time != update_seen);
          wait_cycles(2);
        end else begin
          wait (tdr_update === 1'b1);
        end
      end
      reset_with_access(1'b0, REG_STATUS, '0, value, error);
      check(!error && value[0] == 1'b0 && value[6:4] == 0, $sformatf(
            "STATUS 0x%08h in the first cycle after reset", value));
      wait fork;
      u_tdr.idle(tdr_idle);
      check(irq_rises == rises, "a core reset posted a completion");
      check(lbist_done === 1'b0 && lbist_pass === 1'b0, "lbist_done or lbist_pass after reset");
      check(cut_scan_enable === 1'b0 && test_mode === 1'b0, "scan enable or test mode after reset");
      check(scan_out == '0, "scan_out not low after reset");
      check_reset_values($sformatf("after a core reset at point %0d", point));
      if (BUILD_HAS_TDR) begin
        tdr_read(REG_ID, value, error);
        check(!error && value == ID_VALUE, "TDR access after a core reset");
      end
      note($sformatf("core reset %s: registers at reset, no status",
                     pick(point == 0, "mid-shift", pick(point == 1, "at capture", "mid-capture"))));
      wait_occ_ready(400);
      run_lbist(passing_config(), RESULT_PASS, result, misr);
    end
  endtask

  // TDR reset alone during traffic: nothing that APB started is affected
  task automatic test_tdr_reset();
    lbist_config_t config_value;
    result_e result;
    logic [APB_DATA_W-1:0] value;
    logic [TDR_W-1:0] seen;
    logic [MISR_W-1:0] misr;
    bit error;
    reset_dut();
    if (!BUILD_HAS_TDR) begin
      note("no TDR in this build: TDR reset has nothing to reset");
      return;
    end
    wait_occ_ready(400);
    config_value = passing_config();
    configure(config_value);
    reg_write(REG_IRQ, 32'h1);
    session = 1'b1;
    monitor_clear++;
    expect_accept(OP_START_LBIST);
    for (int offset = 0; offset < 48; offset += 5) begin
      fork
        u_tdr.transfer(1'b0, REG_STATUS, '0, seen);
        begin
          repeat (offset) @(posedge tck);
          u_tdr.reset(2);
        end
      join
      reg_read(REG_IRQ_ENABLE, value);
      check(value == 32'h1, "APB register changed by a TDR reset");
    end
    wait_done(lbist_watchdog(config_value) + 200, result);
    session = 1'b0;
    check(result == RESULT_PASS, $sformatf("run across TDR resets ended %s", result.name()));
    read_misr(misr);
    check(misr == config_value.signature, "MISR differs after TDR resets");

    // A scan in the first tck cycle after the reset
    u_tdr.reset(3);
    u_tdr.transfer(1'b0, REG_ID, '0, seen);
    note($sformatf("first capture after TDR reset: READY %0b", seen[TDR_READY_BIT]));
    u_tdr.idle(tdr_idle);
    tdr_read(REG_BUILD, value, error);
    check(!error && value == build_word(), "TDR read after a TDR reset");
  endtask

  // TDR reset at every tck offset after an Update-DR: done once or not at all
  task automatic test_tdr_reset_handshake();
    error_reg_t before_error;
    error_reg_t after_error;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] old_value;
    logic [TDR_W-1:0] seen;
    bit error;
    int done_count;
    int dropped_count;
    reset_dut();
    if (!BUILD_HAS_TDR) begin
      note("no TDR in this build");
      return;
    end
    wait_occ_ready(400);
    done_count = 0;
    dropped_count = 0;
    for (int offset = 0; offset < 16; offset++) begin
      for (int kind = 0; kind < 2; kind++) begin
        longint update_seen;
        read_error(before_error);
        reg_read(REG_SEED_LO, old_value);
        reg_write(REG_SIGNATURE_HI, 32'h0BAD_F00D);
        update_seen = u_tdr.update_time;
        fork
          begin
            if (kind == 0) tdr_send(1'b1, REG_ID, 32'h1, seen);
            else tdr_send(1'b1, REG_SEED_LO, old_value ^ 32'hFFFF_0000, seen);
          end
          begin
            wait (u_tdr.update_time != update_seen);
            repeat (offset) @(negedge tck);
            u_tdr.reset(2);
          end
        join
        wait_cycles(64);
        read_error(after_error);
        reg_read(REG_SEED_LO, value);
        if (kind == 0) begin
          check(after_error.count == before_error.count ||
                after_error.count == before_error.count + 1, $sformatf(
                "TDR reset %0d tck after a rejected write: ERROR count %0d to %0d", offset,
                before_error.count, after_error.count));
          if (after_error.count == before_error.count + 1) begin
            done_count++;
            check(after_error.code == ERR_BAD_ACCESS && after_error.source == SRC_TDR,
                  "rejection recorded with the wrong code or source");
          end else begin
            dropped_count++;
          end
        end else begin
          check(value == old_value || value == (old_value ^ 32'hFFFF_0000), $sformatf(
                "SEED_LO 0x%08h after a TDR reset, neither old nor new", value));
          check(after_error.count == before_error.count, "write counted as a rejection");
        end
        reg_read(REG_SIGNATURE_HI, value);
        check(value == 32'h0BAD_F00D, "a TDR reset changed another register");
        tdr_read(REG_ID, value, error);
        check(!error && value == ID_VALUE, "TDR access after a handshake reset");
      end
    end
    note($sformatf("TDR reset mid-handshake: %0d done once, %0d dropped", done_count,
                   dropped_count));
  endtask

  // A domain clock stopped mid-capture, then restarted
  task automatic stopped_domain(input int domain, input bit mid_train, input bit level);
    lbist_config_t config_value;
    result_e result;
    status_t status;
    logic [MISR_W-1:0] misr;
    int pattern[$];
    config_value = passing_config();
    config_value.capture_timeout = 128;
    configure(config_value);
    reg_write(REG_IRQ, 32'h1);
    session = 1'b1;
    monitor_clear++;
    expect_accept(OP_START_LBIST);
    wait_scan_enable(1'b1, 4000);
    wait_scan_enable(1'b0, 8000);
    if (mid_train) wait_capture_pulse(domain, 4000);
    stop_domain(domain, level);
    wait_done(lbist_watchdog(config_value) + 200, result);
    session = 1'b0;
    read_status(status);
    check(result == RESULT_TIMEOUT && status.timeout_source == domain, $sformatf(
          "domain %0d stopped: %s source %0d", domain, result.name(), status.timeout_source));
    note($sformatf("domain %0d stopped %s %s: %s source %0d", domain,
                   pick(level, "high", "low"),
                   pick(mid_train, "after its first pulse", "before its request"), result.name(),
                   status.timeout_source));
    wait_cycles(300);

    // Restart: the OCC returns to functional pass-through with no late pulse
    fork
      start_domain(domain);
      begin
        pattern = {};
        repeat (16) begin
          @(posedge dom_clk[domain]);
          #1 pattern.push_back(cut_clk[domain] === 1'b1);
        end
      end
    join
    begin
      bit seen_pulse;
      bit late;
      seen_pulse = 1'b0;
      late = 1'b0;
      foreach (pattern[index]) begin
        if (pattern[index]) seen_pulse = 1'b1;
        else if (seen_pulse) late = 1'b1;
      end
      check(!late, $sformatf("late pulse on cut_clk[%0d] after restart: %p", domain, pattern));
      check(pattern[15] == 1, "cut_clk does not follow dom_clk after restart");
    end
    wait_occ_ready(2000);
    run_lbist(passing_config(), RESULT_PASS, result, misr);
  endtask

  task automatic test_domain_stop();
    lbist_config_t config_value;
    result_e result;
    status_t status;
    logic [MISR_W-1:0] misr;
    reset_dut();
    wait_occ_ready(400);

    // A domain stopped while idle never reports test mode
    config_value = passing_config();
    config_value.capture_timeout = 64;
    configure(config_value);
    stop_domain(NUM_DOMAIN - 1, 1'b0);
    wait_cycles(20);
    start_run(config_value, result);
    read_status(status);
    check(result == RESULT_TIMEOUT && status.timeout_source == NUM_DOMAIN - 1, $sformatf(
          "START with domain %0d stopped: %s source %0d", NUM_DOMAIN - 1, result.name(),
          status.timeout_source));
    note($sformatf("START with domain %0d stopped while idle: %s source %0d", NUM_DOMAIN - 1,
                   result.name(), status.timeout_source));
    start_domain(NUM_DOMAIN - 1);
    wait_occ_settled(1000);
    run_lbist(passing_config(), RESULT_PASS, result, misr);
    for (int round = 0; round < 3; round++)
      stopped_domain(round == 0 ? NUM_DOMAIN - 1 : 2 - round, round > 0, round == 2);
  endtask

  // One domain at 1/16 of clk, at a run and at test-mode entry
  task automatic test_slow_domain();
    lbist_config_t config_value;
    result_e result;
    logic [MISR_W-1:0] misr;
    longint start;
    reset_dut();
    set_domain_period(NUM_DOMAIN - 1, 16 * clk_period);
    wait_occ_ready(1000);
    for (int pulses = 1; pulses <= 2; pulses++) begin
      config_value = default_config();
      config_value.pulses = pulses;
      config_value.pattern_count = 3;
      config_value.signature = expected_signature(config_value);
      start = cycle;
      run_lbist(config_value, RESULT_PASS, result, misr);
      if (pulses == 2)
        check(clock_report[NUM_DOMAIN-1].last_spacing == 16 * clk_period, $sformatf(
              "slow domain launch to capture %0d ps", clock_report[NUM_DOMAIN-1].last_spacing));
      note($sformatf("slow domain, %0d pulses: %s in %0d cycles (W %0d)", pulses, result.name(),
                     cycle - start, lbist_watchdog(config_value)));
    end
    set_domain_period(NUM_DOMAIN - 1, DOMAIN_PERIOD[NUM_DOMAIN-1]);
  endtask

  task automatic test_slow_entry();
    lbist_config_t config_value;
    result_e result;
    logic [MISR_W-1:0] misr;
    reset_dut();
    wait_occ_ready(400);
    for (int domain = 0; domain < NUM_DOMAIN; domain++) begin
      set_domain_period(domain, 16 * clk_period + 13 * domain);
      config_value = passing_config();
      config_value.settle = 0;
      run_lbist(config_value, RESULT_PASS, result, misr);
      set_domain_period(domain, DOMAIN_PERIOD[domain]);
      wait_occ_ready(1000);
    end
    note("slow domain at test-mode entry: no functional pulse in a shift");
  endtask

  // Power-on program from the ties
  task automatic set_ties(input lbist_config_t config_value);
    autostart = 1'b1;
    por_shift_len = config_value.shift_len;
    por_pattern_count = config_value.pattern_count;
    por_capture_timeout = config_value.capture_timeout;
    por_seed = config_value.seed;
    por_signature = config_value.signature;
    por_chain_mask = config_value.chain_mask[NUM_CHAIN-1:0];
    por_domain_mask = config_value.domain_mask[NUM_DOMAIN-1:0];
    por_divider = config_value.divider;
    por_settle = config_value.settle;
    expected_pulses = 2;
  endtask

  task automatic wait_poweron(input lbist_config_t config_value, input bit pass);
    logic [APB_DATA_W-1:0] value;
    status_t status;
    logic [MISR_W-1:0] misr;
    longint start;
    start = cycle;
    while (lbist_done !== 1'b1 && cycle - start < lbist_watchdog(config_value) + 400) begin
      @(posedge clk);
      if (lbist_pass !== 1'b0 && lbist_done !== 1'b1) begin
        fail("lbist_pass high before lbist_done");
        break;
      end
    end
    session = 1'b0;
    check(lbist_done === 1'b1, "lbist_done not raised by the power-on run");
    check(lbist_pass === pass, $sformatf("lbist_pass %0b, expected %0b", lbist_pass, pass));
    reg_read(REG_POWERON, value);
    check(value == {29'b0, pass, 2'b11}, $sformatf("POWERON 0x%08h", value));
    read_status(status);
    check(status.result == (pass ? RESULT_PASS : RESULT_FAIL) && !status.busy, $sformatf(
          "power-on run ended %s", status.result.name()));
    read_misr(misr);
    check(misr == expected_signature(config_value), $sformatf(
          "power-on MISR 0x%016h, model 0x%016h", misr, expected_signature(config_value)));
    check(!$isunknown(cut_clk), "cut_clk unknown after the power-on run");
    for (int domain = 0; domain < NUM_DOMAIN; domain++)
      check(clock_report[domain].capture_trains == config_value.pattern_count, $sformatf(
            "domain %0d saw %0d power-on captures", domain,
            clock_report[domain].capture_trains));
    note($sformatf("power-on run: lbist_done %0b lbist_pass %0b after %0d cycles", lbist_done,
                   lbist_pass, cycle - start));
  endtask

  function automatic lbist_config_t poweron_config();
    lbist_config_t config_value;
    config_value = default_config();
    config_value.pulses = 2;
    config_value.capture_timeout = 256;
    config_value.signature = expected_signature(config_value);
    return config_value;
  endfunction

  task automatic test_autostart(input bit pass);
    lbist_config_t config_value;
    #1;
    config_value = poweron_config();
    set_ties(config_value);
    if (!pass) por_signature = ~config_value.signature;
    monitor_clear++;
    reset_dut();
    check(lbist_done === 1'b0, "lbist_done high at the start of the power-on run");
    wait_poweron(config_value, pass);

    // Held until the next core reset, which runs the program again
    wait_cycles(500);
    check(lbist_done === 1'b1 && lbist_pass === pass, "lbist_done or lbist_pass did not hold");
    monitor_clear++;
    reset_dut();
    check(lbist_done === 1'b0 && lbist_pass === 1'b0, "lbist_done or lbist_pass after reset");
    wait_poweron(config_value, pass);
  endtask

  // A power-on program that fails a check ends with ERROR
  task automatic test_autostart_error();
    lbist_config_t config_value;
    logic [APB_DATA_W-1:0] value;
    error_reg_t error_value;
    status_t status;
    #1;
    config_value = poweron_config();
    set_ties(config_value);
    por_divider = 3;
    reset_dut();
    wait_cycles(64);
    check(lbist_done === 1'b1 && lbist_pass === 1'b0, $sformatf(
          "power-on program with D 3: lbist_done %0b lbist_pass %0b", lbist_done, lbist_pass));
    read_status(status);
    check(status.result == RESULT_ERROR && !status.busy, $sformatf(
          "power-on program with D 3 ended %s", status.result.name()));
    read_error(error_value);
    check(error_value.code == ERR_DIVIDER && error_value.source == SRC_POWERON &&
          error_value.count == 1, $sformatf("ERROR code %0d source %0d count %0d",
                                           error_value.code, error_value.source,
                                           error_value.count));
    reg_read(REG_IRQ, value);
    check(value == 32'h1, "IRQ.DONE not set by the power-on ERROR");
    note("power-on program with D 3: ERROR, code DIVIDER from the power-on source");
  endtask

  // L1: power-up with scan_clk stopped, low and then high
  task automatic test_poweron_scan_stopped();
    lbist_config_t config_value;
    #1;
    config_value = poweron_config();
    set_ties(config_value);
    check(scan_clk === 1'b0, "scan_clk not stopped low at power-up");
    monitor_clear++;
    reset_dut();
    wait_poweron(config_value, 1'b1);
    u_tester.stop_clock(1'b1);
    monitor_clear++;
    reset_dut();
    wait_poweron(config_value, 1'b1);
    u_tester.stop_clock(1'b0);
    note("power-on run with scan_clk stopped low and high: PASS");
  endtask

  // Commands in the first cycle of the power-on run
  task automatic test_autostart_first_cycle();
    lbist_config_t config_value;
    logic [APB_DATA_W-1:0] value;
    error_reg_t error_value;
    status_t status;
    result_e result;
    bit error;
    #1;
    config_value = poweron_config();
    set_ties(config_value);
    monitor_clear++;
    reset_dut();
    wait_poweron(config_value, 1'b1);

    // START in the first cycle: BUSY
    monitor_clear++;
    reset_with_access(1'b1, REG_CMD, command(OP_START_LBIST), value, error);
    check(error, "START in the first power-on cycle accepted");
    read_error(error_value);
    check(error_value.code == ERR_BUSY, $sformatf("START in the first cycle: code %0d",
                                                  error_value.code));
    wait_poweron(config_value, 1'b1);

    // POWERON reads its reset value in the first cycle, with autostart high and low
    for (int level = 1; level >= 0; level--) begin
      autostart = level;
      reset_with_access(1'b0, REG_POWERON, '0, value, error);
      check(!error && value == 0, $sformatf(
            "POWERON 0x%08h in the first cycle after reset, autostart %0d", value, level));
      wait_cycles(2);
      reg_read(REG_POWERON, value);
      check(value[0] == level, $sformatf("POWERON.AUTOSTART %0b after the first cycle, tie %0d",
                                         value[0], level));
      if (level) wait_poweron(config_value, 1'b1);
    end
    autostart = 1'b1;
    reset_dut();
    wait_poweron(config_value, 1'b1);

    // A configuration write in the first cycle: LOCKED; a STATUS read there: BUSY
    reset_with_access(1'b1, REG_SHIFT_LEN, 32'h3, value, error);
    check(error, "configuration write in the first power-on cycle accepted");
    read_error(error_value);
    check(error_value.code == ERR_LOCKED && error_value.source == SRC_APB, $sformatf(
          "configuration write in the first cycle: code %0d source %0d", error_value.code,
          error_value.source));
    reg_read(REG_SHIFT_LEN, value);
    check(value == config_value.shift_len, $sformatf("SHIFT_LEN %0d after the power-on load",
                                                     value));
    wait_poweron(config_value, 1'b1);
    reset_with_access(1'b0, REG_STATUS, '0, value, error);
    check(!error && value[0] == 1'b1 && (value[31:1] & 31'h7FFF_DFFF) == 0, $sformatf(
          "STATUS 0x%08h in the first power-on cycle", value));
    wait_poweron(config_value, 1'b1);

    // ABORT in the first cycle: ABORTED, lbist_done without lbist_pass
    reset_with_access(1'b1, REG_CMD, command(OP_ABORT), value, error);
    check(!error, "ABORT in the first power-on cycle rejected");
    wait_cycles(32'(abort_bound(config_value, 1'b1)) + 2);
    check(lbist_done === 1'b1 && lbist_pass === 1'b0, "aborted power-on run: done or pass wrong");
    read_status(status);
    check(status.result == RESULT_ABORTED, $sformatf("aborted power-on run ended %s",
                                                     status.result.name()));
    note("first-cycle START rejected BUSY, first-cycle ABORT ended the run ABORTED");
  endtask

  // L1: core reset in compression mode with scan_clk stopped high or low
  task automatic reset_in_tester(input bit level);
    lbist_config_t config_value;
    channel_word_t init_words[$];
    channel_word_t chain_words[$];
    output_word_t seen[$];
    result_e result;
    status_t status;
    logic [MISR_W-1:0] misr;
    config_value = passing_config();
    configure(config_value);
    enter_tester(1'b0, RESULT_PASS, result);
    init_words = {};
    chain_words = {};
    repeat (INIT_LEN) init_words.push_back(channel_word_t'($urandom()));
    repeat (3) chain_words.push_back(channel_word_t'($urandom()));
    compression_phase(1'b0, '0, init_words, chain_words, seen);
    u_tester.drive(1'b1, '0);
    u_tester.stop_clock(level);
    wait_cycles(4);
    core_reset_assert();
    session = 1'b0;
    wait_cycles(8);
    core_reset_release();
    wait_cycles(40);
    read_status(status);
    check(status.mode == MODE_IDLE && !status.codec_scan && !status.busy, $sformatf(
          "after reset in a session: MODE %s CODEC_SCAN %0b", status.mode.name(),
          status.codec_scan));
    check(test_mode === 1'b0 && scan_out == '0, "test_mode or scan_out after reset");
    check(!$isunknown(cut_clk), "cut_clk unknown after reset");
    wait_occ_ready(400);
    u_tester.drive(1'b0, '0);
    run_lbist(passing_config(), RESULT_PASS, result, misr);
    note($sformatf("core reset in compression with scan_clk stopped %s: LBIST then PASS",
                   pick(level, "high", "low")));
    u_tester.stop_clock(1'b0);
  endtask

  task automatic test_reset_tester(input bit level);
    reset_dut();
    wait_occ_ready(400);
    reset_in_tester(level);
  endtask

  // L5: scan_en low for one scan_clk cycle in the middle of a shift
  task automatic scan_en_drop(input bit bypass);
    lbist_config_t config_value;
    channel_word_t init_words[$];
    channel_word_t chain_words[$];
    output_word_t seen[$];
    output_word_t value;
    result_e result;
    status_t status;
    int trains_before[NUM_DOMAIN];
    int shifts_before[NUM_DOMAIN];
    int trains_after;
    int requested;
    config_value = passing_config();
    config_value.settle = 0;
    config_value.shift_len = 16;
    configure(config_value);
    set_domain_period(0, 16 * clk_period + 5);
    wait_occ_ready(1000);
    enter_tester(bypass, RESULT_PASS, result);

    // One clean shift and capture
    init_words = {};
    chain_words = {};
    repeat (INIT_LEN) init_words.push_back(channel_word_t'($urandom()));
    repeat (config_value.shift_len) chain_words.push_back(channel_word_t'($urandom()));
    if (bypass) bypass_phase(chain_words, seen);
    else compression_phase(1'b0, '0, init_words, chain_words, seen);
    tester_capture(1'b0);
    read_status(status);
    check(!status.tester_protocol, "TESTER_PROTOCOL after a clean capture");
    check(status.captures == 1, $sformatf("CAPTURES %0d after one tester capture",
                                          status.captures));
    for (int domain = 0; domain < NUM_DOMAIN; domain++) begin
      check(clock_report[domain].capture_trains == 1, $sformatf(
            "domain %0d saw %0d captures after one tester capture", domain,
            clock_report[domain].capture_trains));
      trains_before[domain] = clock_report[domain].capture_trains;
    end

    // Shift again and drop scan_en for one cycle; keep shifting through the capture
    if (!bypass) foreach (init_words[index]) u_tester.clock_edge(1'b1, init_words[index], value);
    repeat (4) u_tester.clock_edge(1'b1, channel_word_t'($urandom()), value);
    u_tester.clock_edge(1'b0, '0, value);
    for (int domain = 0; domain < NUM_DOMAIN; domain++)
      shifts_before[domain] = clock_report[domain].shift_pulses;

    // From the cycle the controller sees scan_en low to the last pulse of the capture that
    // was in progress, no chain may shift
    fork
      begin
        int pulses_before;
        longint start;
        pulses_before = clock_report[0].dom_pulses;
        wait_cycles(4);
        capture_window = 1'b1;
        start = cycle;
        while (clock_report[0].dom_pulses < pulses_before + config_value.pulses &&
               cycle - start < 2 * config_value.capture_timeout)
          @(posedge clk);
        capture_window = 1'b0;
        note($sformatf("capture of domain 0 gave %0d pulses while the tester shifted",
                       clock_report[0].dom_pulses - pulses_before));
      end
    join_none
    repeat (INIT_LEN + 200) u_tester.clock_edge(1'b1, channel_word_t'($urandom()), value);
    wait fork;
    wait_cycles(2 * NUM_DOMAIN * config_value.capture_timeout + 100);

    // The permit stays low until scan_en is seen low again
    for (int domain = 0; domain < NUM_DOMAIN; domain++)
      check(clock_report[domain].shift_pulses == shifts_before[domain], $sformatf(
            "domain %0d: %0d shift pulses after the protocol error with scan_en still high",
            domain, clock_report[domain].shift_pulses - shifts_before[domain]));
    read_status(status);
    check(status.tester_protocol, "TESTER_PROTOCOL not set by a one-cycle scan_en drop");
    requested = 0;
    for (int domain = 0; domain < NUM_DOMAIN; domain++) begin
      trains_after = clock_report[domain].capture_trains - trains_before[domain];
      if (trains_after > 0) requested = domain + 1;
      check(trains_after <= 1, $sformatf("domain %0d captured %0d times on one drop", domain,
                                         trains_after));
    end
    check(requested < NUM_DOMAIN, "every domain captured although scan_en rose mid-capture");
    note($sformatf("%s: scan_en dropped one cycle, %0d domains captured, TESTER_PROTOCOL set",
                   pick(bypass, "bypass", "compression"), requested));

    // A clean capture after the error, then EXIT ends with ERROR
    tester_capture(1'b0);
    exit_tester(RESULT_ERROR, result);
    set_domain_period(0, DOMAIN_PERIOD[0]);
  endtask

  task automatic test_scan_en_drop(input bit bypass);
    reset_dut();
    wait_occ_ready(400);
    scan_en_drop(bypass);
  endtask

  // Clock switch time-out with scan_clk stopped, on entry and on exit
  task automatic test_switch_timeout();
    lbist_config_t config_value;
    result_e result;
    status_t status;
    logic [MISR_W-1:0] misr;
    longint accepted;
    reset_dut();
    wait_occ_ready(400);
    config_value = passing_config();
    configure(config_value);

    // Entry with scan_clk stopped
    reg_write(REG_IRQ, 32'h1);
    session = 1'b1;
    expect_accept(OP_ENTER_COMPRESSION);
    accepted = last_access_cycle - 2;
    wait_done(SWITCH_TIMEOUT + 200, result);
    session = 1'b0;
    read_status(status);
    check(result == RESULT_TIMEOUT && status.timeout_source == SOURCE_SWITCH, $sformatf(
          "entry with scan_clk stopped: %s source %0d", result.name(), status.timeout_source));
    check(status.mode == MODE_IDLE && !status.codec_scan, "not idle on clk after the time-out");
    check(last_done_cycle - accepted <= SWITCH_TIMEOUT + 64, $sformatf(
          "switch time-out after %0d cycles", last_done_cycle - accepted));
    note($sformatf("entry switch timed out after %0d cycles", last_done_cycle - accepted));
    wait_occ_ready(400);
    run_lbist(passing_config(), RESULT_PASS, result, misr);

    // Exit with scan_clk stopped: the session stays
    configure(config_value);
    enter_tester(1'b0, RESULT_PASS, result);
    reg_write(REG_IRQ, 32'h1);
    expect_accept(OP_EXIT_TESTER);
    wait_done(SWITCH_TIMEOUT + 200, result);
    read_status(status);
    check(result == RESULT_TIMEOUT && status.timeout_source == SOURCE_SWITCH, $sformatf(
          "exit with scan_clk stopped: %s source %0d", result.name(), status.timeout_source));
    check(status.mode == MODE_COMPRESSION && status.codec_scan, $sformatf(
          "session left after the exit time-out: MODE %s", status.mode.name()));
    exit_tester(RESULT_PASS, result);
    note("exit switch timed out, the session stayed, the next exit passed");
  endtask

  // The run watchdog against legal runs whose capture waits come close to CT
  task automatic test_watchdog();
    lbist_config_t config_value;
    result_e result;
    status_t status;
    logic [MISR_W-1:0] misr;
    longint start;
    int unsigned timeout;
    bit passed;
    reset_dut();
    for (int domain = 0; domain < NUM_DOMAIN; domain++)
      set_domain_period(domain, 16 * clk_period + 11 * domain);
    wait_occ_settled(2000);
    passed = 1'b0;
    for (timeout = 40; timeout < 400 && !passed; timeout += 8) begin
      config_value = default_config();
      config_value.capture_timeout = timeout;
      config_value.pattern_count = 4;
      config_value.signature = expected_signature(config_value);
      configure(config_value);
      reg_write(REG_IRQ, 32'h1);
      read_status(status);
      note($sformatf("CT %0d: OCC_READY %0b OCC_TEST %0b RESULT %s", timeout, status.occ_ready,
                     status.occ_test, status.result.name()));
      session = 1'b1;
      monitor_clear++;
      expect_accept(OP_START_LBIST);
      start = last_access_cycle - 2;
      wait_done(lbist_watchdog(config_value) + 400, result);
      session = 1'b0;
      read_status(status);
      check(!(result == RESULT_TIMEOUT && status.timeout_source == SOURCE_WATCHDOG), $sformatf(
            "CT %0d: the watchdog ended a run after %0d cycles, W %0d", timeout,
            last_done_cycle - start, lbist_watchdog(config_value)));
      if (result == RESULT_PASS) begin
        passed = 1'b1;
        check(last_done_cycle - start <= lbist_watchdog(config_value), $sformatf(
              "run of %0d cycles above W %0d", last_done_cycle - start,
              lbist_watchdog(config_value)));
        note($sformatf("tightest passing CT %0d: run %0d cycles, W %0d", timeout,
                       last_done_cycle - start, lbist_watchdog(config_value)));
      end else begin
        wait_occ_settled(4000);
      end
    end
    check(passed, "no capture time-out below 400 let a run pass");
    for (int domain = 0; domain < NUM_DOMAIN; domain++)
      set_domain_period(domain, DOMAIN_PERIOD[domain]);
  endtask


  // TDR protocol: full, short and long shifts, an update while READY is low, READY latency
  task automatic test_tdr_protocol();
    logic [TDR_W-1:0] seen;
    logic [APB_DATA_W-1:0] value;
    error_reg_t previous;
    error_reg_t latest;
    bit error;
    int ready_tck;
    reset_dut();
    if (!BUILD_HAS_TDR) begin
      note("no TDR in this build");
      return;
    end
    reg_write(REG_SEED_LO, 32'h1234_5678);
    read_error(previous);
    for (int count = 41; count <= 45; count++) begin
      if (count == TDR_W) continue;
      u_tdr.scan(u_tdr.frame(1'b1, REG_SEED_LO, 32'hFFFF_0000 | count), count, 1'b1, seen);
      u_tdr.idle(tdr_idle);
      u_tdr.scan(u_tdr.frame(1'b0, REG_ID, '0), TDR_W, 1'b0, seen);
      u_tdr.idle(tdr_idle);
      check(seen[TDR_ERROR_BIT] === 1'b1 && seen[TDR_READY_BIT] === 1'b1, $sformatf(
            "update after %0d shifts: captured ERROR %0b READY %0b", count, seen[TDR_ERROR_BIT],
            seen[TDR_READY_BIT]));
      reg_read(REG_SEED_LO, value);
      check(value == 32'h1234_5678, $sformatf("update after %0d shifts wrote SEED_LO", count));
    end
    read_error(latest);
    check(latest.count == previous.count, "a dropped update changed the ERROR register");
    note("updates after 41, 42, 44 and 45 shifts dropped with ERROR captured");

    // An access captured right after a sending update finds READY low and is dropped
    u_tdr.transfer(1'b1, REG_SEED_LO, 32'hAAAA_0001, seen);
    u_tdr.transfer(1'b1, REG_SEED_LO, 32'hAAAA_0002, seen);
    check(seen[TDR_READY_BIT] === 1'b0, "READY captured 2 tck after a sending update");
    u_tdr.idle(tdr_idle);
    u_tdr.scan(u_tdr.frame(1'b0, REG_ID, '0), TDR_W, 1'b0, seen);
    u_tdr.idle(tdr_idle);
    check(seen[TDR_ERROR_BIT] === 1'b1, "update while READY low not flagged");
    reg_read(REG_SEED_LO, value);
    check(value == 32'hAAAA_0001, $sformatf("SEED_LO 0x%08h, expected the first access only",
                                            value));
    read_error(latest);
    check(latest.count == previous.count, "a dropped update changed the ERROR register");

    // READY within 8 tck and 10 clk cycles of the sending update
    for (int idle = 0; idle < 16; idle++) begin
      tdr_read(REG_ID, value, error);
      u_tdr.transfer(1'b0, REG_ID, '0, seen);
      u_tdr.idle(idle);
      u_tdr.scan(u_tdr.frame(1'b0, REG_ID, '0), TDR_W, 1'b0, seen);
      if (seen[TDR_READY_BIT] === 1'b1) begin
        ready_tck = idle + 3;
        break;
      end
      u_tdr.idle(tdr_idle);
    end
    note($sformatf("READY captured %0d tck after the sending update", ready_tck));
    check(ready_tck * tck_period <= 8 * tck_period + 10 * clk_period + tck_period, $sformatf(
          "READY %0d tck after the update, bound 8 tck and 10 clk", ready_tck));
    u_tdr.idle(tdr_idle);
    tdr_read(REG_SEED_LO, value, error);
    check(!error && value == 32'hAAAA_0001, "TDR read after the protocol checks");
  endtask

  // ABORT during ENTER and EXIT: the command runs to its end, ABORTED replaces PASS
  task automatic test_abort_switch();
    lbist_config_t config_value;
    result_e result;
    status_t status;
    longint abort_cycle;
    int rises;
    reset_dut();
    wait_occ_ready(400);
    config_value = passing_config();
    configure(config_value);
    for (int round = 0; round < 2; round++) begin
      reg_write(REG_IRQ, 32'h1);
      rises = irq_rises;
      u_tester.set_period(round == 0 ? 10000 : 40000);
      u_tester.run_clock();
      session = 1'b1;
      expect_accept(OP_ENTER_COMPRESSION);
      expect_accept(OP_ABORT);
      abort_cycle = last_access_cycle - 2;
      wait_done(abort_bound(config_value, 1'b0) + 200, result);
      read_status(status);
      check(result == RESULT_ABORTED && status.mode == MODE_COMPRESSION && status.occ_test,
            $sformatf("ENTER aborted: %s MODE %s OCC_TEST %0b", result.name(),
                      status.mode.name(), status.occ_test));
      check(last_done_cycle - abort_cycle <= abort_bound(config_value, 1'b0), $sformatf(
            "ENTER ABORTED after %0d cycles", last_done_cycle - abort_cycle));
      check(irq_rises == rises + 1, "aborted ENTER did not give one interrupt");
      note($sformatf("ENTER aborted, scan_clk %0d ps: ABORTED after %0d cycles in %s",
                     u_tester.period, last_done_cycle - abort_cycle, status.mode.name()));
      reg_write(REG_IRQ, 32'h1);
      expect_accept(OP_EXIT_TESTER);
      expect_accept(OP_ABORT);
      abort_cycle = last_access_cycle - 2;
      wait_done(abort_bound(config_value, 1'b0) + 200, result);
      session = 1'b0;
      u_tester.stop_clock(1'b0);
      read_status(status);
      check(result == RESULT_ABORTED && status.mode == MODE_IDLE && !status.codec_scan,
            $sformatf("EXIT aborted: %s MODE %s CODEC_SCAN %0b", result.name(),
                      status.mode.name(), status.codec_scan));
      check(last_done_cycle - abort_cycle <= abort_bound(config_value, 1'b0), $sformatf(
            "EXIT ABORTED after %0d cycles", last_done_cycle - abort_cycle));
      wait_occ_ready(400);
      note("EXIT aborted: ABORTED in IDLE with every OCC functional");
    end
    u_tester.set_period(10000);
  endtask

  // EXIT_TESTER during a tester capture: the capture in progress ends first
  task automatic test_exit_in_capture();
    lbist_config_t config_value;
    output_word_t value;
    result_e result;
    status_t status;
    int trains[NUM_DOMAIN];
    reset_dut();
    config_value = passing_config();
    config_value.settle = 0;
    configure(config_value);
    set_domain_period(0, 16 * clk_period + 5);
    wait_occ_ready(1000);
    enter_tester(1'b0, RESULT_PASS, result);
    for (int domain = 0; domain < NUM_DOMAIN; domain++)
      trains[domain] = clock_report[domain].capture_trains;
    repeat (4) u_tester.clock_edge(1'b1, channel_word_t'($urandom()), value);
    u_tester.drive(1'b0, '0);
    wait_cycles(8);
    reg_write(REG_IRQ, 32'h1);
    u_tester.run_clock();
    expect_accept(OP_EXIT_TESTER);
    wait_done(2 * NUM_DOMAIN * (config_value.capture_timeout + 2) + SWITCH_TIMEOUT +
              config_value.capture_timeout + 200, result);
    u_tester.stop_clock(1'b0);
    session = 1'b0;
    read_status(status);
    check(result == RESULT_PASS && status.mode == MODE_IDLE, $sformatf(
          "EXIT during a capture: %s MODE %s", result.name(), status.mode.name()));
    check(clock_report[0].capture_trains == trains[0] + 1, "capture in progress did not end");
    for (int domain = 1; domain < NUM_DOMAIN; domain++)
      check(clock_report[domain].capture_trains == trains[domain], $sformatf(
            "domain %0d requested after EXIT", domain));
    note("EXIT during the capture of domain 0: the capture ended, later domains not requested");
    set_domain_period(0, DOMAIN_PERIOD[0]);
  endtask

  // A domain clock stopped in a tester capture: TESTER_TIMEOUT, shift gates closed for the rest
  // of the session, and a restart mid-shift gives no pulse
  task automatic test_tester_domain_stop();
    lbist_config_t config_value;
    output_word_t value;
    result_e result;
    status_t status;
    int shifts;
    int domain;
    reset_dut();
    domain = NUM_DOMAIN > 1 ? 1 : 0;
    config_value = passing_config();
    config_value.capture_timeout = 64;
    configure(config_value);
    wait_occ_ready(400);
    enter_tester(1'b1, RESULT_PASS, result);
    repeat (8) u_tester.clock_edge(1'b1, channel_word_t'($urandom()), value);
    u_tester.drive(1'b0, '0);
    wait_capture_pulse(domain, 2000);
    stop_domain(domain, 1'b0);
    wait_cycles(32'(tester_capture_bound(config_value)));
    read_status(status);
    check(status.tester_timeout && status.timeout_source == domain, $sformatf(
          "TESTER_TIMEOUT %0b source %0d", status.tester_timeout, status.timeout_source));
    for (int later = domain + 1; later < NUM_DOMAIN; later++)
      check(clock_report[later].capture_trains == 0, $sformatf(
            "domain %0d requested after a capture time-out", later));
    shifts = clock_report[0].shift_pulses;
    fork
      repeat (64) u_tester.clock_edge(1'b1, channel_word_t'($urandom()), value);
      begin
        wait_cycles(40);
        start_domain(domain);
      end
    join
    check(clock_report[0].shift_pulses == shifts, $sformatf(
          "%0d shift pulses after a capture time-out in the session",
          clock_report[0].shift_pulses - shifts));
    note($sformatf("domain %0d stopped in a tester capture: TESTER_TIMEOUT, no shift after it",
                   domain));
    exit_tester(RESULT_ERROR, result);
  endtask

  // ABORT at a sweep of points across a run, each one checked like abort_at
  task automatic test_abort_sweep();
    lbist_config_t config_value;
    result_e result;
    status_t status;
    longint start_cycle;
    longint length;
    int aborted;
    bit error;
    reset_dut();
    wait_occ_ready(400);
    config_value = default_config();
    config_value.shift_len = 16;
    config_value.pattern_count = 3;
    config_value.divider = 2;
    config_value.signature = expected_signature(config_value);
    configure(config_value);
    session = 1'b1;
    expect_accept(OP_START_LBIST);
    start_cycle = last_access_cycle - 2;
    wait_done(lbist_watchdog(config_value) + 200, result);
    session = 1'b0;
    length = last_done_cycle - start_cycle;
    note($sformatf("sweep over a run of %0d cycles", length));
    aborted = 0;
    for (longint offset = 2; offset < length; offset += 7) begin
      note($sformatf("ABORT %0d cycles into the run", offset));
      reg_write(REG_IRQ, 32'h1);
      session = 1'b1;
      monitor_clear++;
      start_cycle = cycle + 4;
      apb_write_at(start_cycle, REG_CMD, command(OP_START_LBIST), error);
      check(!error, "START rejected");
      apb_write_at(start_cycle + offset, REG_CMD, command(OP_ABORT), error);
      wait_done(abort_bound(config_value, 1'b1) + 200, result);
      session = 1'b0;
      check(error ? result == RESULT_PASS : result == RESULT_ABORTED, $sformatf(
            "ABORT %0d cycles into the run: %s, abort %s", offset, result.name(),
            pick(error, "rejected", "accepted")));
      if (!error) begin
        aborted++;
        check(last_done_cycle - start_cycle - offset <= abort_bound(config_value, 1'b1),
              $sformatf("ABORT %0d cycles into the run posted after %0d cycles", offset,
                        last_done_cycle - start_cycle - offset));
      end
      wait_occ_settled(1000);
    end
    note($sformatf("%0d aborts across the run, each ABORTED within its bound", aborted));
  endtask

  // Core reset asserted 1 ps after the clk edge that starts a shift pulse
  task automatic test_core_reset_shift_pulse();
    lbist_config_t config_value;
    result_e result;
    logic [MISR_W-1:0] misr;
    reset_dut();
    wait_occ_ready(400);
    config_value = long_config();
    config_value.divider = 1;
    configure(config_value);
    session = 1'b1;
    expect_accept(OP_START_LBIST);
    wait_scan_enable(1'b1, 4000);
    wait_cycles(config_value.settle + 4);
    core_reset_assert(1'b1);
    session = 1'b0;
    note("core reset asserted during a shift pulse");
    wait_cycles(8);
    core_reset_release();
    check(!$isunknown(cut_clk), "cut_clk unknown after reset");
    wait_occ_ready(400);
    run_lbist(passing_config(), RESULT_PASS, result, misr);
  endtask

  // Clock switch time: a switch needs at most four falling edges of each clock and two clk
  // cycles
  function automatic longint switch_cycles();
    return (4 * longint'(u_tester.period) + 4 * clk_period + clk_period - 1) / clk_period + 2;
  endfunction

  // ENTER with a domain clock stopped: TIMEOUT naming it, back on clk in IDLE, in bounded time
  task automatic test_enter_timeout();
    lbist_config_t config_value;
    result_e result;
    status_t status;
    longint accepted;
    longint bound;
    reset_dut();
    wait_occ_ready(400);
    config_value = passing_config();
    config_value.capture_timeout = 64;
    configure(config_value);
    for (int round = 0; round < 2; round++) begin
      int domain;
      domain = round == 0 ? NUM_DOMAIN - 1 : 0;
      stop_domain(domain, round == 1);
      wait_cycles(20);
      reg_write(REG_IRQ, 32'h1);
      u_tester.run_clock();
      session = 1'b1;
      expect_accept(round == 0 ? OP_ENTER_COMPRESSION : OP_ENTER_BYPASS);
      accepted = last_access_cycle - 2;
      bound = 2 * switch_cycles() + 2 * (config_value.capture_timeout + 2) + 16;
      wait_done(bound + 400, result);
      session = 1'b0;
      read_status(status);
      check(result == RESULT_TIMEOUT && status.timeout_source == domain &&
            status.mode == MODE_IDLE && !status.codec_scan, $sformatf(
            "ENTER with domain %0d stopped: %s source %0d MODE %s CODEC_SCAN %0b", domain,
            result.name(), status.timeout_source, status.mode.name(), status.codec_scan));
      check(last_done_cycle - accepted <= bound, $sformatf(
            "ENTER time-out posted %0d cycles after acceptance, bound %0d",
            last_done_cycle - accepted, bound));
      note($sformatf("ENTER with domain %0d stopped: %s after %0d cycles (bound %0d)", domain,
                     result.name(), last_done_cycle - accepted, bound));
      u_tester.stop_clock(1'b0);
      start_domain(domain);
      wait_occ_settled(1000);
    end
  endtask

  // Shift timing: L shifts a phase, one every D clk cycles, at the stated cycles
  task automatic test_shift_timing();
    lbist_config_t config_value;
    result_e result;
    logic [MISR_W-1:0] misr;
    longint rises[$];
    longint falls[$];
    longint shifts[$];
    int unsigned divider_values[4] = '{1, 2, 4, 8};
    reset_dut();
    wait_occ_ready(400);
    foreach (divider_values[index]) begin
      config_value = default_config();
      config_value.divider = divider_values[index];
      config_value.settle = 3;
      config_value.pattern_count = 2;
      config_value.signature = expected_signature(config_value);
      rises = {};
      falls = {};
      shifts = {};
      fork
        begin
          fork
            forever begin
              @(cut_scan_enable);
              if (cut_scan_enable === 1'b1) rises.push_back($time);
              else falls.push_back($time);
            end
            forever begin
              @(posedge cut_clk[0]);
              if (cut_scan_enable === 1'b1 || (falls.size() > 0 && falls[$] == $time))
                shifts.push_back($time);
            end
          join_none
          run_lbist(config_value, RESULT_PASS, result, misr);
          disable fork;
        end
      join
      check(rises.size() == config_value.pattern_count + 1 && falls.size() == rises.size() &&
            shifts.size() == rises.size() * config_value.shift_len, $sformatf(
            "D %0d: %0d phases and %0d shifts", config_value.divider, rises.size(),
            shifts.size()));
      for (int phase = 0; phase < rises.size() && shifts.size() == rises.size() *
           config_value.shift_len; phase++) begin
        longint first;
        first = shifts[phase*config_value.shift_len];
        note($sformatf("D %0d phase %0d: first shift %0d ps after the scan enable rose",
                       config_value.divider, phase, first - rises[phase]));

        // A shift in cycle c clocks at the edge that ends cycle c
        check(first - rises[phase] == (config_value.settle + config_value.divider) * clk_period,
              $sformatf("D %0d phase %0d: first shift %0d ps after the scan enable rose",
                        config_value.divider, phase, first - rises[phase]));
        check(shifts[(phase+1)*config_value.shift_len-1] == falls[phase], $sformatf(
              "D %0d phase %0d: last shift %0d ps before the scan enable fell",
              config_value.divider, phase,
              falls[phase] - shifts[(phase+1)*config_value.shift_len-1]));
        for (int j = 1; j < config_value.shift_len; j++)
          check(shifts[phase*config_value.shift_len+j] - shifts[phase*config_value.shift_len+j-1]
                == config_value.divider * clk_period, $sformatf(
                "D %0d phase %0d: shift %0d came %0d ps after the previous one",
                config_value.divider, phase, j, shifts[phase*config_value.shift_len+j] -
                shifts[phase*config_value.shift_len+j-1]));
        check(falls[phase] - rises[phase] ==
              (config_value.settle + config_value.shift_len * config_value.divider) * clk_period,
              $sformatf("D %0d phase %0d: scan enable high for %0d ps", config_value.divider,
                        phase, falls[phase] - rises[phase]));
      end
    end
  endtask

  // Completions that meet a clear of IRQ.DONE, and the power-on outputs at the completion edge.
  // Every trial starts on a cycle that is a multiple of 64 with the domain clocks at whole
  // multiples of clk, so a completion posts at the same edge P in every repetition.
  localparam int FROM_RUN = 0;
  localparam int FROM_ENTER = 1;
  localparam int FROM_POWERON = 2;
  localparam int ACTION_NONE = 0;
  localparam int ACTION_CLEAR_IRQ = 1;
  localparam int ACTION_CLEAR_STATUS = 2;
  localparam int ACTION_READ = 3;

  typedef struct {
    int                    source;
    int                    action;
    bit                    via_tdr;
    int                    offset;
    longint                done_offset;
    int                    tdr_latency;
    logic [APB_ADDR_W-1:0] read_address;
    longint                abort_offset;
    bit                    enable_irq;
    longint                span;
  } trial_t;

  // Port levels in each cycle of a trial, sampled 1 ps after the edge that starts the cycle
  bit trace_irq[$];
  bit trace_done[$];
  bit trace_pass[$];

  function automatic int first_level(input bit trace[$], input bit level, input int from);
    for (int index = from; index >= 0 && index < trace.size(); index++)
      if (trace[index] == level) return index;
    return -1;
  endfunction

  function automatic int rise_count(input bit trace[$]);
    int count;
    count = 0;
    for (int index = 1; index < trace.size(); index++)
      if (trace[index] && !trace[index-1]) count++;
    return count;
  endfunction

  function automatic string source_name(input int source);
    case (source)
      FROM_RUN: return "run";
      FROM_ENTER: return "ENTER time-out";
      default: return "power-on run";
    endcase
  endfunction

  function automatic string action_name(input int action, input bit via_tdr);
    string name;
    case (action)
      ACTION_CLEAR_IRQ: name = "write of 1 to IRQ";
      ACTION_CLEAR_STATUS: name = "CLEAR_STATUS";
      ACTION_READ: name = "read";
      default: name = "no access";
    endcase
    return {name, pick(via_tdr, " over the TDR", " over APB")};
  endfunction

  function automatic string edge_name(input longint offset);
    return offset < 0 ? $sformatf("P-%0d", -offset) : $sformatf("P+%0d", offset);
  endfunction

  task automatic set_repeatable_domains();
    for (int domain = 0; domain < NUM_DOMAIN; domain++)
      set_domain_period(domain, (domain % 2 + 1) * clk_period);
  endtask

  // Wait until just after the edge that starts the target cycle
  task automatic wait_after_edge(input longint target);
    do begin
      @(posedge clk);
      #1;
    end while (cycle < target);
  endtask

  task automatic record_ports(input longint first, input longint count);
    trace_irq = {};
    trace_done = {};
    trace_pass = {};
    wait_after_edge(first);
    check(cycle == first, $sformatf("port trace started in cycle %0d, planned %0d", cycle, first));
    repeat (count) begin
      trace_irq.push_back(irq === 1'b1);
      trace_done.push_back(lbist_done === 1'b1);
      trace_pass.push_back(lbist_pass === 1'b1);
      @(posedge clk);
      #1;
    end
  endtask

  // Core reset whose first cycle after it is the given cycle
  task automatic reset_until(input longint first);
    wait_after_edge(first - 16);
    rst_n = 1'b0;
    session = 1'b0;
    monitor_clear++;
    wait_after_edge(first);
    rst_n = 1'b1;
    reset_end_cycle = cycle;
    session = autostart;
  endtask

  // Park tck low and restart it 601 ps after the edge that starts cycle start, then send one
  // write. tck then has a fixed phase to clk, so the write lands on the same clk edge every
  // time. The delays are literals because the tests carry no delay waiver.
  task automatic tdr_write_from(input longint start, input logic [APB_ADDR_W-1:0] address,
                                input logic [APB_DATA_W-1:0] data, output bit ready);
    logic [TDR_W-1:0] seen;
    tck_stop_level = 1'b0;
    if (tck_running) begin
      tck_running = 1'b0;
      @(negedge tck);
    end
    if (tck !== 1'b0) fail("tck not parked low");
    wait_after_edge(start);
    #600;
    tck_running = 1'b1;
    u_tdr.transfer(1'b1, address, data, seen);
    ready = seen[TDR_READY_BIT] === 1'b1;
  endtask

  // One completion, with an access placed so that it takes effect at edge P + offset
  task automatic completion_trial(input trial_t trial, output logic [APB_DATA_W-1:0] read_value,
                                  output bit ready);
    longint start;
    longint target;
    bit start_error;
    bit access_error;
    logic [APB_ADDR_W-1:0] clear_address;
    logic [APB_DATA_W-1:0] clear_data;
    clear_address = trial.action == ACTION_CLEAR_IRQ ? REG_IRQ : REG_CMD;
    clear_data = trial.action == ACTION_CLEAR_IRQ ? 32'h1 : command(OP_CLEAR_STATUS);
    read_value = '0;
    ready = 1'b1;
    start_error = 1'b0;
    access_error = 1'b0;
    if (trial.source != FROM_POWERON) begin
      wait_occ_ready(2000);
      reg_write(REG_IRQ, 32'h1);
    end
    start = ((cycle + 600) / 64 + 1) * 64;
    target = start + trial.done_offset + trial.offset;
    session = 1'b1;
    fork
      record_ports(start, trial.span);
      begin
        if (trial.source == FROM_POWERON) begin
          reset_until(start);
          if (trial.enable_irq) apb_write_at(start + 4, REG_IRQ_ENABLE, 32'h1, start_error);
          if (trial.abort_offset >= 0)
            apb_write_at(start + trial.abort_offset, REG_CMD, command(OP_ABORT), start_error);
        end else begin
          apb_write_at(start, REG_CMD, command(trial.source == FROM_RUN ? OP_START_LBIST :
                                               OP_ENTER_COMPRESSION), start_error);
        end
        if (trial.action == ACTION_READ)
          apb_read_at(target, trial.read_address, read_value, access_error);
        else if (trial.action != ACTION_NONE && !trial.via_tdr)
          apb_write_at(target, clear_address, clear_data, access_error);
      end
      if (trial.action != ACTION_NONE && trial.action != ACTION_READ && trial.via_tdr)
        tdr_write_from(target - trial.tdr_latency, clear_address, clear_data, ready);
    join
    session = 1'b0;
    check(!start_error, $sformatf("%s: a start or enable write was rejected",
                                  source_name(trial.source)));
    check(!access_error, $sformatf("%s: %s at %s rejected", source_name(trial.source),
                                   action_name(trial.action, trial.via_tdr),
                                   edge_name(trial.offset)));
  endtask

  // Expected completion status of each source
  function automatic result_e source_result(input int source);
    return source == FROM_ENTER ? RESULT_TIMEOUT : RESULT_PASS;
  endfunction

  function automatic int unsigned source_timeout(input int source);
    return source == FROM_ENTER ? int'(SOURCE_SWITCH) : 0;
  endfunction

  // Clk edges from a tck restart to the edge at which a TDR clear takes effect, seen on irq
  task automatic tdr_clear_latency(input int action, output int latency);
    longint start;
    int fall;
    bit ready;
    latency = 0;
    check(irq === 1'b1, "irq low before the TDR latency measurement");
    start = ((cycle + 100) / 64 + 1) * 64;
    fork
      record_ports(start, 600);
      tdr_write_from(start, action == ACTION_CLEAR_IRQ ? REG_IRQ : REG_CMD,
                     action == ACTION_CLEAR_IRQ ? 32'h1 : command(OP_CLEAR_STATUS), ready);
    join
    fall = first_level(trace_irq, 1'b0, 0);
    if (!ready || fall < 1) begin
      fail($sformatf("TDR %s: READY %0b, irq fell at trace index %0d", action_name(action, 1'b1),
                     ready, fall));
      return;
    end
    latency = fall - 1;
    note($sformatf("TDR latency: %s takes effect at the clk edge %0d cycles after the tck restart",
                   action_name(action, 1'b1), latency));
  endtask

  // Checks of one clear trial at the ports and registers
  task automatic check_clear_trial(input trial_t trial, input bit ready);
    string what;
    int rise;
    int fall;
    bit clears;
    logic [APB_DATA_W-1:0] value;
    logic [TDR_W-1:0] seen;
    status_t status;
    result_e expected;
    what = $sformatf("%s: %s at %s", source_name(trial.source),
                     action_name(trial.action, trial.via_tdr), edge_name(trial.offset));
    clears = trial.offset >= 1;
    if (trial.via_tdr) check(ready, {what, ": READY not captured, the write was not sent"});
    rise = first_level(trace_irq, 1'b1, 0);
    fall = rise < 0 ? -1 : first_level(trace_irq, 1'b0, rise);
    check(trace_irq[0] == 1'b0, {what, ": irq high at the start"});
    check(rise == trial.done_offset + 1, $sformatf(
          "%s: irq rose at the edge ending cycle %0d of the trial, P ends cycle %0d", what,
          rise - 1, trial.done_offset));
    if (clears)
      check(fall == trial.done_offset + trial.offset + 1, $sformatf(
            "%s: irq %s, expected to fall at %s", what,
            fall < 0 ? "stayed high" : {"fell at ", edge_name(fall - 1 - trial.done_offset)},
            edge_name(trial.offset)));
    else
      check(fall < 0, $sformatf("%s: irq fell at %s, expected to stay high", what,
                                edge_name(fall - 1 - trial.done_offset)));
    check(rise_count(trace_irq) == 1, $sformatf("%s: irq rose %0d times", what,
                                               rise_count(trace_irq)));
    reg_read(REG_IRQ, value);
    check(value == 32'(!clears), $sformatf("%s: IRQ.DONE %0d, expected %0d", what, value,
                                           !clears));
    read_status(status);
    expected = trial.action == ACTION_CLEAR_STATUS && clears ? RESULT_NONE :
        source_result(trial.source);
    check(status.result == expected && status.timeout_source ==
          (expected == RESULT_NONE ? 0 : source_timeout(trial.source)), $sformatf(
          "%s: RESULT %s TIMEOUT_SOURCE %0d, expected %s %0d", what, status.result.name(),
          status.timeout_source, expected.name(),
          expected == RESULT_NONE ? 0 : source_timeout(trial.source)));
    check(!status.busy && status.mode == MODE_IDLE, $sformatf("%s: BUSY %0b MODE %s", what,
                                                             status.busy, status.mode.name()));
    if (trial.via_tdr) begin
      tdr_send(1'b0, REG_ID, '0, seen);
      check(seen[TDR_ERROR_BIT] === 1'b0, {what, ": the TDR write was rejected or dropped"});
    end
    note($sformatf("%s: IRQ.DONE %0d irq %0b RESULT %s", what, value, irq, status.result.name()));
  endtask

  // Registers just before and just after the completion edge. A read returns the value held
  // at the edge that ends its setup phase, so a read whose access phase is in cycle P + 2
  // shows the state that edge P left.
  task automatic check_edge_read(input trial_t trial, input logic [APB_DATA_W-1:0] value,
                                 input result_e expected, input bit pass);
    string what;
    status_t status;
    logic [APB_DATA_W-1:0] wanted;
    bit after;
    after = trial.offset == 2;
    what = $sformatf("%s: read of 0x%03h showing the state after %s", source_name(trial.source),
                     trial.read_address, edge_name(trial.offset - 2));
    status = decode_status(value);
    case (trial.read_address)
      REG_STATUS: begin
        if (after)
          check(!status.busy && status.result == expected, $sformatf(
                "%s: BUSY %0b RESULT %s, expected BUSY 0 and %s", what, status.busy,
                status.result.name(), expected.name()));
        else
          check(status.busy, $sformatf("%s: BUSY 0 RESULT %s, expected BUSY 1", what,
                                       status.result.name()));
      end
      REG_POWERON: begin
        // AUTOSTART is sampled at the end of the first cycle after the reset
        wanted = {29'b0, after && pass, after, trial.done_offset + trial.offset >= 2};
        check(value == wanted, $sformatf("%s: POWERON 0x%08h, expected 0x%08h", what, value,
                                         wanted));
      end
      default: check(value == 32'(after), $sformatf("%s: IRQ.DONE %0d, expected %0d", what,
                                                   value, after));
    endcase
  endtask

  // Clear points around the completion of one source
  task automatic completion_clear_points(input int source, input int first_offset,
                                         input int last_offset, input bit with_tdr);
    trial_t trial;
    logic [APB_DATA_W-1:0] value;
    bit ready;
    int rise;
    int latency[3];
    trial.source = source;
    trial.action = ACTION_NONE;
    trial.via_tdr = 1'b0;
    trial.offset = 0;
    trial.done_offset = 0;
    trial.tdr_latency = 0;
    trial.read_address = REG_STATUS;
    trial.abort_offset = -1;
    trial.enable_irq = 1'b1;
    trial.span = SWITCH_TIMEOUT + 600;
    latency = '{0, 0, 0};

    // Reference completion
    completion_trial(trial, value, ready);
    rise = first_level(trace_irq, 1'b1, 0);
    if (rise < 1) begin
      fail($sformatf("%s: no completion within %0d cycles", source_name(source), trial.span));
      return;
    end
    trial.done_offset = rise - 1;
    trial.span = trial.done_offset + (last_offset > 2 ? last_offset : 2) + 24;
    note($sformatf("%s: completion edge P ends cycle %0d of the trial", source_name(source),
                   trial.done_offset));

    // STATUS and IRQ on either side of P, and the TDR latency while irq is high
    for (int round = 0; round < 4; round++) begin
      trial.action = ACTION_READ;
      trial.read_address = round < 2 ? REG_STATUS : REG_IRQ;
      trial.offset = round % 2 + 1;
      completion_trial(trial, value, ready);
      check(first_level(trace_irq, 1'b1, 0) == rise, $sformatf(
            "%s: completion moved to trace index %0d from %0d", source_name(source),
            first_level(trace_irq, 1'b1, 0), rise));
      check_edge_read(trial, value, source_result(source), 1'b0);
      if (with_tdr && round < 2)
        tdr_clear_latency(round == 0 ? ACTION_CLEAR_IRQ : ACTION_CLEAR_STATUS,
                          latency[round == 0 ? ACTION_CLEAR_IRQ : ACTION_CLEAR_STATUS]);
    end
    note($sformatf("%s: BUSY falls, RESULT is written and IRQ.DONE is set at P",
                   source_name(source)));

    // Clears at each edge around P
    for (int offset = first_offset; offset <= last_offset; offset++) begin
      for (int action = ACTION_CLEAR_IRQ; action <= ACTION_CLEAR_STATUS; action++) begin
        for (int path = 0; path <= int'(with_tdr); path++) begin
          trial.action = action;
          trial.offset = offset;
          trial.via_tdr = path == 1;
          trial.tdr_latency = latency[action];
          completion_trial(trial, value, ready);
          check_clear_trial(trial, ready);
        end
      end
    end
    trial.via_tdr = 1'b0;
  endtask

  task automatic test_irq_clear_completion();
    lbist_config_t config_value;
    reset_dut();
    set_repeatable_domains();
    tck_period = 5 * clk_period;
    wait_cycles(20);
    wait_occ_ready(400);
    config_value = passing_config();
    configure(config_value);
    note($sformatf("clears at P-1 to P+3 of a run, over APB%s", pick(BUILD_HAS_TDR,
                                                                      " and the TDR", "")));
    completion_clear_points(FROM_RUN, -1, 3, BUILD_HAS_TDR);
    note("clears at P to P+2 of an ENTER that times out with scan_clk stopped");
    completion_clear_points(FROM_ENTER, 0, 2, 1'b0);
    note("clears at P to P+2 of the power-on run");
    set_ties(poweron_config());
    completion_clear_points(FROM_POWERON, 0, 2, 1'b0);
    autostart = 1'b0;
  endtask

  // Power-on outputs against the completion edge, for each status
  task automatic poweron_done_case(input result_e expected, input lbist_config_t config_value);
    trial_t trial;
    logic [APB_DATA_W-1:0] value;
    bit ready;
    bit pass;
    int done_rise;
    int irq_rise;
    int pass_rise;
    int edge_index;
    string what;
    pass = expected == RESULT_PASS;
    what = $sformatf("power-on %s", expected.name());
    set_ties(config_value);
    if (expected == RESULT_FAIL) por_signature = ~config_value.signature;
    if (expected == RESULT_ERROR) por_divider = 3;
    trial.source = FROM_POWERON;
    trial.action = ACTION_NONE;
    trial.via_tdr = 1'b0;
    trial.offset = 0;
    trial.done_offset = 0;
    trial.tdr_latency = 0;
    trial.read_address = REG_STATUS;
    trial.abort_offset = expected == RESULT_ABORTED ? 60 : -1;
    trial.enable_irq = expected != RESULT_ERROR;
    trial.span = lbist_watchdog(config_value) + 200;

    // Reference: the edges of irq, lbist_done and lbist_pass. A failed check posts before
    // IRQ_ENABLE can be written, so there P is the edge of lbist_done and the reads place it.
    completion_trial(trial, value, ready);
    done_rise = first_level(trace_done, 1'b1, 0);
    irq_rise = first_level(trace_irq, 1'b1, 0);
    pass_rise = first_level(trace_pass, 1'b1, 0);
    edge_index = trial.enable_irq ? irq_rise : done_rise;
    if (edge_index < 1) begin
      fail($sformatf("%s: no completion within %0d cycles", what, trial.span));
      return;
    end
    trial.done_offset = edge_index - 1;
    check(done_rise == edge_index, $sformatf("%s: lbist_done rose at %s, the completion is at P",
                                             what, edge_name(done_rise - edge_index)));
    check(first_level(trace_done, 1'b0, done_rise) < 0, {what, ": lbist_done did not hold"});
    if (pass)
      check(pass_rise == edge_index, $sformatf(
            "%s: lbist_pass rose at %s, the completion is at P", what,
            pass_rise < 0 ? "no edge" : edge_name(pass_rise - edge_index)));
    else
      check(pass_rise < 0, $sformatf("%s: lbist_pass rose", what));
    note($sformatf("%s: P ends cycle %0d (from %s), lbist_done rose at %s, lbist_pass %s",
                   what, trial.done_offset, pick(trial.enable_irq, "irq", "lbist_done"),
                   edge_name(done_rise - edge_index),
                   pass_rise < 0 ? "low" : {"rose at ", edge_name(pass_rise - edge_index)}));

    // STATUS, POWERON and IRQ on either side of P
    trial.span = trial.done_offset + 26;
    for (int round = 0; round < 6; round++) begin
      trial.action = ACTION_READ;
      trial.read_address = round < 2 ? REG_STATUS : round < 4 ? REG_POWERON : REG_IRQ;
      trial.offset = round % 2 + 1;
      completion_trial(trial, value, ready);
      check(first_level(trace_done, 1'b1, 0) == done_rise, $sformatf(
            "%s: lbist_done moved to trace index %0d from %0d", what,
            first_level(trace_done, 1'b1, 0), done_rise));
      check_edge_read(trial, value, expected, pass);
    end
    note($sformatf("%s: STATUS, POWERON and IRQ read on either side of P", what));
  endtask

  task automatic test_poweron_done_edge();
    lbist_config_t config_value;
    result_e outcomes[4] = '{RESULT_PASS, RESULT_FAIL, RESULT_ABORTED, RESULT_ERROR};
    reset_dut();
    set_repeatable_domains();
    wait_cycles(20);
    wait_occ_ready(400);
    config_value = poweron_config();
    foreach (outcomes[index]) poweron_done_case(outcomes[index], config_value);
    autostart = 1'b0;
  endtask

  // Wait until an absolute time in ps, with literal delays only
  task automatic wait_until_time(input longint target);
    while ($time + 1000 <= target) #1000;
    while ($time < target) #1;
  endtask

  // ENTER with scan_clk stopped after a number of its rising edges past the acceptance edge.
  // The clock runs with its last rising edge before that edge phase_ps earlier, and stopping
  // it in a high phase parks it low after that phase, in a low phase parks it high after the
  // next rising edge.
  task automatic drive_switch_clock(input longint access, input int unsigned period,
                                    input longint phase_ps, input int edges, input bit level);
    longint accept_time;
    longint last_rise;
    longint start_time;
    longint stop_time;
    wait_after_edge(access - 250);
    accept_time = $time - 1 + (access + 1 - cycle) * clk_period;
    last_rise = accept_time - phase_ps;
    start_time = last_rise - 4 * longint'(period) - (period - period / 2);
    stop_time = last_rise + edges * longint'(period) + (level ? -1 : 1) * longint'(period / 4);
    if (start_time <= $time) begin
      fail("scan_clk start planned in the past");
      return;
    end
    wait_until_time(start_time);
    u_tester.run_clock();
    wait_until_time(stop_time);
    u_tester.stop_clock(level);
  endtask

  int switch_cases = 0;
  int switch_failed_cases = 0;
  int switch_completed = 0;
  int switch_timeouts[2] = '{0, 0};

  task automatic switch_stop_case(input bit bypass, input int unsigned period, input int edges,
                                  input bit level, input int percent,
                                  input lbist_config_t config_value);
    longint access;
    longint phase_ps;
    longint accept_rises;
    bit error;
    int errors_before;
    result_e result;
    result_e entry;
    status_t status;
    logic [MISR_W-1:0] misr;
    string what;
    phase_ps = (longint'(period) * percent / 100) | 1;
    what = $sformatf("%s, scan_clk %0d ps, phase %0d%%, stopped %s after %0d edges",
                     pick(bypass, "ENTER_BYPASS", "ENTER_COMPRESSION"), period, percent,
                     pick(level, "high", "low"), edges);
    errors_before = error_count;
    switch_cases++;
    u_tester.set_period(period);
    wait_occ_ready(2000);
    reg_write(REG_IRQ, 32'h1);
    access = ((cycle + 300) / 64 + 1) * 64;
    session = 1'b1;
    fork
      begin
        apb_write_at(access, REG_CMD, command(bypass ? OP_ENTER_BYPASS : OP_ENTER_COMPRESSION),
                     error);
        accept_rises = u_tester.rises;
      end
      drive_switch_clock(access, period, phase_ps, edges, level);
    join
    check(!error, {what, ": ENTER rejected"});
    check(u_tester.rises - accept_rises == edges && scan_clk === level, $sformatf(
          "%s: scan_clk gave %0d edges and stopped at %0b", what, u_tester.rises - accept_rises,
          scan_clk));

    // The switch times out and the codec returns to clk, or it had the edges it needed and
    // the session stands with scan_clk stopped
    wait_done(SWITCH_TIMEOUT + 2 * config_value.capture_timeout + 200, result);
    read_status(status);
    if (result == RESULT_PASS) begin
      switch_completed++;
      check(status.mode == (bypass ? MODE_BYPASS : MODE_COMPRESSION) && status.codec_scan &&
            test_mode === 1'b1, $sformatf("%s: ENTER passed with MODE %s CODEC_SCAN %0b", what,
                                          status.mode.name(), status.codec_scan));

      // EXIT with scan_clk stopped times out and keeps the session
      reg_write(REG_IRQ, 32'h1);
      expect_accept(OP_EXIT_TESTER);
      wait_done(SWITCH_TIMEOUT + 200, result);
      read_status(status);
      check(result == RESULT_TIMEOUT && status.timeout_source == SOURCE_SWITCH &&
            status.mode == (bypass ? MODE_BYPASS : MODE_COMPRESSION) && status.codec_scan,
            $sformatf("%s: EXIT with scan_clk stopped ended %s source %0d MODE %s", what,
                      result.name(), status.timeout_source, status.mode.name()));
      exit_tester(RESULT_PASS, result);
    end else begin
      session = 1'b0;
      if (edges > 0) switch_timeouts[bypass]++;
      check(result == RESULT_TIMEOUT && status.timeout_source == SOURCE_SWITCH &&
            status.mode == MODE_IDLE && !status.busy && !status.codec_scan &&
            test_mode === 1'b0, $sformatf(
            "%s: ENTER ended %s source %0d MODE %s CODEC_SCAN %0b test_mode %0b", what,
            result.name(), status.timeout_source, status.mode.name(), status.codec_scan,
            test_mode));
      check(last_done_cycle - access <= SWITCH_TIMEOUT + 64, $sformatf(
            "%s: switch time-out after %0d cycles", what, last_done_cycle - access));
    end
    entry = result;

    // Two runs with scan_clk still stopped
    for (int run = 0; run < 2; run++) begin
      wait_occ_ready(2000);
      run_lbist(config_value, -1, result, misr);
      read_status(status);
      check(result == RESULT_PASS && misr == config_value.signature, $sformatf(
            "%s: run %0d after the time-out ended %s source %0d MISR 0x%016h", what, run,
            result.name(), status.timeout_source, misr));
    end

    // scan_clk runs again: ENTER and EXIT
    wait_occ_ready(2000);
    enter_tester(bypass, RESULT_PASS, result);
    if (result == RESULT_PASS) exit_tester(RESULT_PASS, result);
    check(scan_clk === 1'b0 && u_tester.parked, {what, ": scan_clk not parked low"});
    if (error_count != errors_before) switch_failed_cases++;
    note($sformatf("%s: switch %s, %s", what, pick(entry == RESULT_PASS, "completed",
                                                    "timed out"),
                   pick(error_count == errors_before, "ok", "FAILED")));
  endtask

  // ENTER with a domain stopped: the switch to scan_clk completes, scan_clk stops, the OCC
  // entry times out and so does the switch back. The next runs must still use clk.
  task automatic switch_back_case(input bit bypass, input bit level, input int domain,
                                  input lbist_config_t config_value);
    result_e result;
    status_t status;
    logic [MISR_W-1:0] misr;
    longint start;
    int errors_before;
    string what;
    what = $sformatf("%s with domain %0d stopped, scan_clk stopped %s after the switch",
                     pick(bypass, "ENTER_BYPASS", "ENTER_COMPRESSION"), domain,
                     pick(level, "high", "low"));
    errors_before = error_count;
    switch_cases++;
    u_tester.set_period(10000);
    wait_occ_ready(2000);
    stop_domain(domain, 1'b0);
    wait_cycles(20);
    reg_write(REG_IRQ, 32'h1);
    u_tester.run_clock();
    session = 1'b1;
    expect_accept(bypass ? OP_ENTER_BYPASS : OP_ENTER_COMPRESSION);
    start = cycle;
    do read_status(status); while (!status.codec_scan && cycle - start < 200);
    check(status.codec_scan, {what, ": CODEC_SCAN not set by the switch"});
    u_tester.stop_clock(level);
    wait_done(2 * SWITCH_TIMEOUT + 4 * (config_value.capture_timeout + 2) + 200, result);
    session = 1'b0;
    read_status(status);
    check(result == RESULT_TIMEOUT && status.timeout_source == domain &&
          status.mode == MODE_IDLE && !status.busy && test_mode === 1'b0, $sformatf(
          "%s: ENTER ended %s source %0d MODE %s test_mode %0b", what, result.name(),
          status.timeout_source, status.mode.name(), test_mode));
    start_domain(domain);
    wait_occ_settled(4000);
    read_status(status);
    check(!status.codec_scan, {what, ": CODEC_SCAN still set after the time-out"});

    // Two runs with scan_clk still stopped
    for (int run = 0; run < 2; run++) begin
      wait_occ_ready(2000);
      run_lbist(config_value, -1, result, misr);
      read_status(status);
      check(result == RESULT_PASS && misr == config_value.signature, $sformatf(
            "%s: run %0d after the time-out ended %s source %0d MISR 0x%016h", what, run,
            result.name(), status.timeout_source, misr));
    end

    // scan_clk runs again: ENTER and EXIT
    wait_occ_ready(2000);
    enter_tester(bypass, RESULT_PASS, result);
    if (result == RESULT_PASS) exit_tester(RESULT_PASS, result);
    if (error_count != errors_before) switch_failed_cases++;
    note($sformatf("%s: %s", what, pick(error_count == errors_before, "ok", "FAILED")));
  endtask

  task automatic test_switch_timeout_stopped();
    lbist_config_t config_value;
    int unsigned periods[2] = '{10000, 27000};
    int percents[4] = '{13, 41, 68, 93};
    reset_dut();
    wait_occ_ready(400);
    config_value = passing_config();
    configure(config_value);
    for (int bypass = 0; bypass < 2; bypass++)
      foreach (periods[period_index])
        for (int edges = 0; edges <= 3; edges++)
          for (int level = 0; level < 2; level++)
            foreach (percents[percent_index])
              switch_stop_case(bypass == 1, periods[period_index], edges, level == 1,
                               percents[percent_index], config_value);
    for (int bypass = 0; bypass < 2; bypass++)
      for (int level = 0; level < 2; level++)
        switch_back_case(bypass == 1, level == 1, bypass == 1 ? 0 : NUM_DOMAIN - 1,
                         config_value);
    note($sformatf("%0d cases: %0d switches completed, %0d and %0d timed out after scan_clk edges",
                   switch_cases, switch_completed, switch_timeouts[0], switch_timeouts[1]));
    note($sformatf("%0d of %0d cases failed", switch_failed_cases, switch_cases));

    // Without a time-out after scan_clk edges the case under test was not reached
    for (int bypass = 0; bypass < 2; bypass++)
      check(switch_timeouts[bypass] > 0, $sformatf(
            "no %s switch timed out after a scan_clk edge", pick(bypass == 1, "bypass",
                                                                 "compression")));
  endtask

  task automatic run_control_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "lbist_smoke": test_smoke();
      "lbist_register_reset": test_register_reset();
      "lbist_register_access": test_register_access();
      "lbist_register_lock": test_register_lock();
      "lbist_bad_commands": test_bad_commands();
      "lbist_status_pass_fail": test_status_pass_fail();
      "lbist_status_clear": test_status_clear();
      "lbist_abort_shift", "lbist_abort_capture": test_abort(name == "lbist_abort_capture");
      "lbist_abort_last_cycle": test_abort_last_cycle();
      "lbist_abort_sweep": test_abort_sweep();
      "lbist_core_reset": test_core_reset();
      "lbist_core_reset_shift_pulse": test_core_reset_shift_pulse();
      "lbist_tdr_reset": test_tdr_reset();
      "lbist_tdr_reset_handshake": test_tdr_reset_handshake();
      "lbist_tdr_protocol": test_tdr_protocol();
      "lbist_abort_switch": test_abort_switch();
      "lbist_exit_in_capture": test_exit_in_capture();
      "lbist_tester_domain_stop": test_tester_domain_stop();
      "lbist_domain_stop": test_domain_stop();
      "lbist_slow_domain": test_slow_domain();
      "lbist_slow_entry": test_slow_entry();
      "lbist_autostart_pass", "lbist_autostart_fail":
      test_autostart(name == "lbist_autostart_pass");
      "lbist_autostart_first_cycle": test_autostart_first_cycle();
      "lbist_autostart_error": test_autostart_error();
      "lbist_poweron_scan_stopped": test_poweron_scan_stopped();
      "lbist_reset_tester_scan_low", "lbist_reset_tester_scan_high":
      test_reset_tester(name == "lbist_reset_tester_scan_high");
      "lbist_scan_en_drop_compression", "lbist_scan_en_drop_bypass":
      test_scan_en_drop(name == "lbist_scan_en_drop_bypass");
      "lbist_switch_timeout": test_switch_timeout();
      "lbist_enter_timeout": test_enter_timeout();
      "lbist_shift_timing": test_shift_timing();
      "lbist_watchdog": test_watchdog();
      "lbist_irq_clear_completion": test_irq_clear_completion();
      "lbist_switch_timeout_stopped": test_switch_timeout_stopped();
      "lbist_poweron_done_edge": test_poweron_done_edge();
      default: found = 1'b0;
    endcase
  endtask
