// Register tests

// Write something other than the reset value into every writable register
task automatic scramble_registers();
  foreach (register_map[index]) begin
    if (register_map[index].access == ACCESS_RW && register_map[index].offset != REG_CTRL) begin
      reg_write(register_map[index].offset, ~register_map[index].reset_value);
    end
  end
endtask

task automatic test_reg_reset();
  logic [31:0] value;
  bit error;
  completion_t entry;
  build_register_map();
  check_reset_values("after power-on");
  check_idle_outputs("after power-on");

  // Leave state behind: registers, an error, a completion record and a sequence number
  scramble_registers();
  apb.write(REG_ID, 32'h0, error);
  submit_ok(command_word(CMD_CLEAR_LOG));
  submit_ok(command_word(CMD_CLEAR_LOG));
  wait_idle(2000);
  reg_read(REG_STATUS, value);
  check(value[5], "no completion record before the reset");

  // Reset and look again
  wait_cycles(3);
  core_reset(6);
  @(posedge clk);
  wait_core_ready();
  check_reset_values("after core reset");
  check_idle_outputs("after core reset");

  // Sequence numbers restart at 0
  submit_ok(command_word(CMD_CLEAR_LOG));
  expect_completion(2000, 0, CMD_CLEAR_LOG, SRC_APB, ST_OK, "first command after reset");
endtask

task automatic test_reg_access();
  logic [31:0] value;
  logic [31:0] original;
  logic [7:0] code;
  logic [15:0] count;
  bit error;
  logic [31:0] patterns[3] = '{32'hFFFF_FFFF, 32'h0, 32'hA5C3_3C5A};
  build_register_map();

  // Read-write registers keep exactly their writable bits
  foreach (register_map[index]) begin
    if (register_map[index].access != ACCESS_RW) continue;
    foreach (patterns[pattern]) begin
      reg_write(register_map[index].offset, patterns[pattern]);
      reg_read(register_map[index].offset, value);
      check(value == (patterns[pattern] & register_map[index].writable), $sformatf(
            "%s: wrote 0x%08h, reads 0x%08h, writable 0x%08h",
            register_map[index].name,
            patterns[pattern],
            value,
            register_map[index].writable
            ));
    end
    reg_write(register_map[index].offset, register_map[index].reset_value);
  end
  note("read-write registers checked");

  // Read-only registers reject writes and keep their value
  foreach (register_map[index]) begin
    if (register_map[index].access != ACCESS_RO) continue;
    reg_read(register_map[index].offset, original);
    reg_write(REG_ERROR, 32'h0);
    apb.write(register_map[index].offset, ~original, error);
    check(error, $sformatf(
          "write to read-only %s completed without PSLVERR", register_map[index].name));
    reg_read(register_map[index].offset, value);
    check(value == original, $sformatf(
          "read-only %s changed from 0x%08h to 0x%08h by a write",
          register_map[index].name,
          original,
          value
          ));
    take_error(code, count);
    check(code == ST_BAD_ADDRESS, $sformatf(
          "write to %s: ERROR code 0x%02h, expected 0x%02h",
          register_map[index].name,
          code,
          ST_BAD_ADDRESS
          ));
  end
  note("read-only registers checked");

  // Write-only registers read 0
  foreach (register_map[index]) begin
    if (register_map[index].access != ACCESS_WO) continue;
    reg_expect(register_map[index].offset, 32'h0, 32'hFFFF_FFFF, "write-only read");
  end
  reg_write(REG_CSTAT_POP, 32'h1);
  reg_write(REG_LOG_POP, 32'h1);
  reg_write(REG_ABORT, 32'h1);
  reg_expect(REG_STATUS, 32'h0, 32'hFFFF_FFFF, "pops and abort on an idle block");
  reg_expect(REG_LOG_VALID, 32'h0, 32'hFFFF_FFFF, "pop of an empty log");

  // ERROR: any write clears it
  apb.write(REG_ID, 32'h0, error);
  apb.write(REG_BUILD, 32'h0, error);
  reg_read(REG_ERROR, value);
  check(value[7:0] == ST_BAD_ADDRESS && value[23:8] != 0 && value[31:24] == 0, $sformatf(
        "ERROR after two bad writes reads 0x%08h", value));
  reg_write(REG_ERROR, 32'h0);
  reg_expect(REG_ERROR, 32'h0, 32'hFFFF_FFFF, "ERROR after a write of 0");

  // IRQ_STATUS: write 1 to clear, irq follows the enables
  reg_write(REG_IRQ_STATUS, 32'h7);
  apb.write(REG_ID, 32'h0, error);
  reg_expect(REG_IRQ_STATUS, 32'h2, 32'hFFFF_FFFF, "IRQ_STATUS after a rejected access");
  check(!irq, "irq high with IRQ_ENABLE clear");
  reg_write(REG_IRQ_ENABLE, 32'h2);
  wait_cycles(2);
  check(irq, "irq low with IRQ_STATUS[1] and its enable set");
  reg_write(REG_IRQ_STATUS, 32'h5);
  reg_expect(REG_IRQ_STATUS, 32'h2, 32'hFFFF_FFFF, "IRQ_STATUS after writing 1 to other bits");
  reg_write(REG_IRQ_STATUS, 32'h2);
  reg_expect(REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after writing 1 to bit 1");
  wait_cycles(2);
  check(!irq, "irq still high after IRQ_STATUS cleared");

  // Completion raises IRQ_STATUS[0]
  reg_write(REG_IRQ_ENABLE, 32'h1);
  submit_ok(command_word(CMD_CLEAR_LOG));
  wait_idle(2000);
  reg_expect(REG_IRQ_STATUS, 32'h1, 32'hFFFF_FFFF, "IRQ_STATUS after a completion");
  wait_cycles(2);
  check(irq, "irq low after a completion with its enable set");
  reg_write(REG_IRQ_STATUS, 32'h1);
  reg_write(REG_IRQ_ENABLE, 32'h0);
  expect_completion(100, 0, CMD_CLEAR_LOG, SRC_APB, ST_OK, "CLEAR_LOG");
endtask

task automatic test_reg_strobe();
  logic [31:0] value;
  logic [31:0] expected;
  logic [31:0] data;
  logic [7:0] code;
  logic [15:0] count;
  bit error;
  int unsigned cycles;
  data = 32'hA5C3_5A3C;

  // Every strobe pattern on a full-width register
  for (int strobe = 0; strobe < 16; strobe++) begin
    reg_write(REG_WATCHDOG, 32'h0);
    apb.write_full(REG_WATCHDOG, data, 4'(strobe), 3'b001, error, cycles);
    check(!error, $sformatf("WATCHDOG write with strobe %04b got PSLVERR", strobe));
    expected = 32'h0;
    for (int lane = 0; lane < 4; lane++) begin
      if (strobe[lane]) expected[8*lane+:8] = data[8*lane+:8];
    end
    reg_expect(REG_WATCHDOG, expected, 32'hFFFF_FFFF, $sformatf("strobe %04b", strobe));
  end
  reg_write(REG_WATCHDOG, 32'hFFFF_FFFF);

  // Strobes on narrower registers
  apb.write_full(REG_LANE + 12'h4, 32'hFFFF_FFFF, 4'b0010, 3'b001, error, cycles);
  reg_expect(REG_LANE + 12'h4, lane_reset(1) | 32'hF00, 32'hFFFF_FFFF, "LANE[1] weight byte");
  reg_write(REG_LANE + 12'h4, lane_reset(1));
  apb.write_full(REG_PAUSE, 32'hFFFF_FFFF, 4'b1000, 3'b001, error, cycles);
  reg_expect(REG_PAUSE, 32'd16, 32'hFFFF_FFFF, "PAUSE reserved byte");
  apb.write_full(REG_UCODE, 32'h1234_5678, 4'b0101, 3'b001, error, cycles);
  reg_expect(REG_UCODE, 32'h0034_0078, 32'hFFFF_FFFF, "UCODE_OPS[0] bytes 0 and 2");
  reg_write(REG_UCODE, 32'h0);

  // A command without every strobe is rejected and queues nothing
  for (int strobe = 0; strobe < 15; strobe++) begin
    reg_write(REG_ERROR, 32'h0);
    apb.write_full(REG_CMD, command_word(CMD_CLEAR_LOG), 4'(strobe), 3'b001, error, cycles);
    check(error, $sformatf("CMD with strobe %04b completed without PSLVERR", strobe));
    take_error(code, count);
    check(code == ST_BAD_ADDRESS, $sformatf("CMD with strobe %04b: ERROR code 0x%02h", strobe, code
          ));
  end
  wait_cycles(50);
  reg_read(REG_STATUS, value);
  check(value[5:0] == 0, $sformatf("STATUS 0x%08h after commands without strobes", value));

  // An abort without every strobe does nothing
  load_pause_program(3000);
  submit_ok(long_run_word(parallel_group()));
  apb.write_full(REG_ABORT, 32'h1, 4'b0001, 3'b001, error, cycles);
  check(error, "ABORT with strobe 0001 completed without PSLVERR");
  wait_cycles(20);
  reg_expect(REG_STATUS, 32'h1, 32'h1, "run after an abort without every strobe");
  reg_write(REG_ABORT, 32'h1);
  expect_completion(2000, 0, CMD_RUN, SRC_APB, ST_ABORTED, "run after a full abort");

  // The next accepted command gets sequence number 1
  submit_ok(command_word(CMD_CLEAR_LOG));
  expect_completion(2000, 1, CMD_CLEAR_LOG, SRC_APB, ST_OK, "CLEAR_LOG after rejected writes");
endtask

task automatic test_reg_pprot();
  logic [31:0] value;
  logic [7:0] code;
  logic [15:0] count;
  bit error;
  int unsigned cycles;
  completion_t entry;

  // Writes need pprot[0]
  for (int protection = 0; protection < 8; protection++) begin
    reg_write(REG_BUDGET, 32'h3FF);
    reg_write(REG_ERROR, 32'h0);
    apb.write_full(REG_BUDGET, 32'h0AA + 32'(protection), 4'hF, 3'(protection), error, cycles);
    reg_read(REG_BUDGET, value);
    if (protection[0]) begin
      check(!error && value == 32'h0AA + 32'(protection), $sformatf(
            "privileged write (pprot %03b): PSLVERR %0b, BUDGET 0x%03h", protection, error, value));
    end else begin
      check(error && value == 32'h3FF, $sformatf(
            "unprivileged write (pprot %03b): PSLVERR %0b, BUDGET 0x%03h", protection, error, value
            ));
      take_error(code, count);
      check(code == ST_BAD_ADDRESS, $sformatf("unprivileged write: ERROR code 0x%02h", code));
    end
  end
  reg_write(REG_BUDGET, 32'h3FF);

  // Reads work at every protection level
  for (int protection = 0; protection < 8; protection++) begin
    apb.read_full(REG_ID, 3'(protection), value, error, cycles);
    check(!error && value == ID_RESET, $sformatf(
          "read with pprot %03b: PSLVERR %0b, ID 0x%08h", protection, error, value));
  end

  // Unprivileged command and abort do nothing
  apb.write_full(REG_CMD, command_word(CMD_CLEAR_LOG), 4'hF, 3'b000, error, cycles);
  check(error, "unprivileged CMD write completed without PSLVERR");
  wait_cycles(50);
  reg_expect(REG_STATUS, 32'h0, 32'h3F, "STATUS after an unprivileged command");
  load_pause_program(3000);
  submit_ok(long_run_word(parallel_group()));
  wait_cycles(20);
  apb.write_full(REG_ABORT, 32'h1, 4'hF, 3'b010, error, cycles);
  check(error, "unprivileged ABORT write completed without PSLVERR");
  wait_cycles(20);
  reg_expect(REG_STATUS, 32'h1, 32'h1, "run after an unprivileged abort");
  reg_write(REG_ABORT, 32'h1);
  expect_completion(2000, 0, CMD_RUN, SRC_APB, ST_ABORTED, "run after a privileged abort");
endtask

function automatic bit is_mapped(input logic [APB_ADDR_W-1:0] offset);
  foreach (register_map[index]) begin
    if (register_map[index].offset == {offset[APB_ADDR_W-1:2], 2'b00}) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic test_reg_unmapped();
  logic [31:0] value;
  logic [7:0] code;
  logic [15:0] count;
  bit read_error;
  bit write_error;
  int unsigned unmapped = 0;
  build_register_map();

  // Every unmapped word offset rejects reads and writes
  for (int offset = 0; offset < (1 << APB_ADDR_W); offset += 4) begin
    if (is_mapped(APB_ADDR_W'(offset))) continue;
    unmapped++;
    apb.read(APB_ADDR_W'(offset), value, read_error);
    apb.write(APB_ADDR_W'(offset), 32'hFFFF_FFFF, write_error);
    check(read_error && write_error, $sformatf(
          "unmapped 0x%03h: read PSLVERR %0b, write %0b", offset, read_error, write_error));
    if (unmapped % 128 == 1) begin
      take_error(code, count);
      check(code == ST_BAD_ADDRESS, $sformatf("unmapped 0x%03h: ERROR code 0x%02h", offset, code));
    end
  end
  note($sformatf("%0d unmapped offsets rejected", unmapped));
  reg_write(REG_ERROR, 32'h0);
  reg_write(REG_IRQ_STATUS, 32'h7);
  check_reset_values("after unmapped writes");

  // Address bits 1:0 are ignored
  for (int low = 1; low < 4; low++) begin
    reg_expect(REG_ID | 12'(low), ID_RESET, 32'hFFFF_FFFF, $sformatf("ID at byte offset %0d", low));
  end
  reg_write(REG_BUDGET | 12'h3, 32'h123);
  reg_expect(REG_BUDGET, 32'h123, 32'hFFFF_FFFF, "BUDGET written at byte offset 3");
endtask

task automatic test_build_features();
  logic [31:0] value;
  bit error;
  int unsigned cycles;
  int group;
  logic [TAP_IR_W-1:0] ir_capture;
  logic [63:0] shifted;
  reg_expect(REG_ID, ID_RESET, 32'hFFFF_FFFF, "ID feature bits");
  reg_expect(REG_BUILD, BUILD_RESET, 32'hFFFF_FFFF, "BUILD");
  note($sformatf(
       "built: bira %0b serial %0b tap %0b", BUILD_HAS_BIRA, BUILD_HAS_SERIAL, BUILD_HAS_TAP));
  load_pause_program(64);

  // A serial group needs the serial collar
  group = serial_group();
  if (group >= 0) begin
    if (BUILD_HAS_SERIAL) begin
      submit_ok(long_run_word(group));
      expect_completion(5000, 0, CMD_RUN, SRC_APB, ST_OK, "serial run");
    end else begin
      expect_reject(long_run_word(group), ST_NO_FEATURE, "serial run without the serial collar");
    end
  end

  // Merged repair needs rl_bira
  if (BUILD_HAS_BIRA) begin
    submit(command_word(CMD_REPAIR_APPLY) | (32'h1 << CMD_APPLY_MERGE_BIT), error, cycles);
    check(!error, "merged REPAIR_APPLY rejected with rl_bira built");
    wait_idle(100000);
    reg_write(REG_CSTAT_POP, 32'h1);
  end else begin
    expect_reject(command_word(CMD_REPAIR_APPLY) | (32'h1 << CMD_APPLY_MERGE_BIT), ST_NO_FEATURE,
                  "merged REPAIR_APPLY without rl_bira");
  end
  submit_ok(command_word(CMD_REPAIR_APPLY));
  wait_idle(100000);
  reg_write(REG_CSTAT_POP, 32'h1);

  // Without the TAP nothing drives TDO
  if (!BUILD_HAS_TAP) begin
    tap.reset_trst(20, 0);
    tap.tdo_enable_error = 1'b0;
    tap.ir_scan(IR_IDCODE, ir_capture);
    tap.dr_scan('0, 32, shifted);
    check(tap.tdo_enable_error, "tdo_en high in a build without the TAP");
    reg_expect(REG_STATUS, 32'h0, 32'h3F, "STATUS after TAP activity without a TAP");
  end else begin
    tap.reset_trst(20, 0);
    tap.dr_scan('0, 32, shifted);
    check(shifted[31:0] == TAP_IDCODE, $sformatf("IDCODE 0x%08h", shifted[31:0]));
  end

  // A failing memory is repairable with rl_bira and plain fail without it
  check_flip_verdict();
endtask

// Error register

task automatic gap_expect_error(input logic [7:0] code, input int unsigned count,
                                input string what);
  reg_expect(REG_ERROR, {8'h0, 16'(count), code}, 32'hFFFF_FFFF, what);
endtask

task automatic test_error_register();
  logic [31:0] value;
  bit error;
  bit completed;
  int unsigned cycles;
  int group;
  completion_t entry;
  group = parallel_group();

  // Reset value, and reading leaves it alone
  gap_expect_error(8'h0, 0, "ERROR after core reset");

  // Each rejection or error counts once and leaves its code
  submit(32'h0000_000E, error, cycles);
  check(error, "opcode 14 accepted");
  gap_expect_error(ST_BAD_OPCODE, 1, "ERROR after one rejection");
  gap_expect_error(ST_BAD_OPCODE, 1, "ERROR read a second time");
  submit(command_word(CMD_CLEAR_LOG) | 32'h8000_0000, error, cycles);
  gap_expect_error(ST_RESERVED_SET, 2, "ERROR after a reserved bit");
  apb.read(GAP_UNMAPPED, value, error);
  check(error, "unmapped read completed without PSLVERR");
  gap_expect_error(ST_BAD_ADDRESS, 3, "ERROR after an unmapped read");
  apb.write(REG_ID, 32'h0, error);
  gap_expect_error(ST_BAD_ADDRESS, 4, "ERROR after a write to ID");
  apb.write_full(REG_CTRL, 32'h1, 4'hF, 3'b000, error, cycles);
  gap_expect_error(ST_BAD_ADDRESS, 5, "ERROR after an unprivileged write");
  apb.write_full(REG_CMD, command_word(CMD_CLEAR_LOG), 4'h7, 3'b001, error, cycles);
  gap_expect_error(ST_BAD_ADDRESS, 6, "ERROR after a command write without every strobe");
  load_pause_program(4000);
  submit_ok(long_run_word(group));
  apb.write(REG_BUDGET, 32'h0, error);
  check(error, "BUDGET write during a run not locked");
  gap_expect_error(ST_LOCKED, 7, "ERROR after a locked write");
  reg_write(REG_ABORT, 32'h1);
  wait_idle(5000);
  pop_completion(entry);
  if (BUILD_HAS_TAP) begin
    tap.reg_write(REG_CMD, 32'h0000_000D, error, completed);
    check(completed && error, "TAP opcode 13 not rejected");
    gap_expect_error(ST_BAD_OPCODE, 8, "ERROR after a TAP rejection");
  end

  // Any write clears it
  reg_write(REG_ERROR, 32'h0);
  gap_expect_error(8'h0, 0, "ERROR after a write of 0");
  submit(32'h0000_000A, error, cycles);
  reg_write(REG_ERROR, 32'h0000_0100);
  gap_expect_error(8'h0, 0, "ERROR after a write of 0x100");

  // Soft reset keeps it
  submit(32'h0000_0009, error, cycles);
  reg_write(REG_BUDGET, 32'h0);
  submit(long_run_word(group), error, cycles);
  reg_write(REG_BUDGET, 32'h3FF);
  gap_expect_error(ST_OVER_BUDGET, 2, "ERROR before soft reset");
  submit_ok(command_word(CMD_SOFT_RESET));
  wait_idle(5000);
  pop_completion(entry);
  check(entry.valid && entry.opcode == CMD_SOFT_RESET && entry.status == ST_OK,
        "SOFT_RESET did not complete OK");
  gap_expect_error(ST_OVER_BUDGET, 2, "ERROR after soft reset");
  submit(32'h0000_0000, error, cycles);
  gap_expect_error(ST_BAD_OPCODE, 3, "ERROR counting on after soft reset");

  // Core reset clears it, also for an access in the first cycle after the reset
  core_reset(4);
  @(posedge clk);
  gap_expect_error(8'h0, 0, "ERROR read first after core reset");
  apb.read(GAP_UNMAPPED, value, error);
  gap_expect_error(ST_BAD_ADDRESS, 1, "ERROR after the first error since core reset");
  core_reset(4);
  @(posedge clk);
  apb.read(GAP_UNMAPPED, value, error);
  check(error, "unmapped read in the first cycle after core reset completed without PSLVERR");
  gap_expect_error(ST_BAD_ADDRESS, 1, "ERROR after an error in the first cycle after core reset");

  // The count saturates and the code still follows the last error
  for (int index = 1; index < 65540; index++) begin
    apb.read(GAP_UNMAPPED, value, error);
    if (index % 16384 == 0) note($sformatf("%0d errors so far", index + 1));
  end
  gap_expect_error(ST_BAD_ADDRESS, 65535, "ERROR after 65,540 errors");
  submit(32'h0000_000F, error, cycles);
  gap_expect_error(ST_BAD_OPCODE, 65535, "ERROR after a rejection at saturation");
  reg_write(REG_ERROR, 32'hFFFF_FFFF);
  gap_expect_error(8'h0, 0, "ERROR cleared at saturation");
endtask

// Dispatch, one process per test
initial begin : run_reg_reset
  wait (dispatch_ready);
  if (test_name == "reg_reset") begin
    dispatch_count++;
    test_reg_reset();
    dispatch_done = 1'b1;
  end
end

initial begin : run_reg_access
  wait (dispatch_ready);
  if (test_name == "reg_access") begin
    dispatch_count++;
    test_reg_access();
    dispatch_done = 1'b1;
  end
end

initial begin : run_reg_strobe
  wait (dispatch_ready);
  if (test_name == "reg_strobe") begin
    dispatch_count++;
    test_reg_strobe();
    dispatch_done = 1'b1;
  end
end

initial begin : run_reg_pprot
  wait (dispatch_ready);
  if (test_name == "reg_pprot") begin
    dispatch_count++;
    test_reg_pprot();
    dispatch_done = 1'b1;
  end
end

initial begin : run_reg_unmapped
  wait (dispatch_ready);
  if (test_name == "reg_unmapped") begin
    dispatch_count++;
    test_reg_unmapped();
    dispatch_done = 1'b1;
  end
end

initial begin : run_build_features
  wait (dispatch_ready);
  if (test_name == "build_features") begin
    dispatch_count++;
    test_build_features();
    dispatch_done = 1'b1;
  end
end

initial begin : run_error_register
  wait (dispatch_ready);
  if (test_name == "error_register") begin
    dispatch_count++;
    test_error_register();
    dispatch_done = 1'b1;
  end
end
