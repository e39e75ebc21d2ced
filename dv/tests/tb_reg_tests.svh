// Register tests

typedef enum int {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_WO,
  ACCESS_W1C
} access_e;

typedef struct {
  logic [APB_ADDR_W-1:0] offset;
  string name;
  access_e access;
  logic [31:0] reset_value;
  logic [31:0] writable;
  bit locked;
} register_t;

localparam logic [31:0] ID_RESET = {
  ID_MAGIC, ID_VERSION, 5'b0, BUILD_HAS_TAP, BUILD_HAS_SERIAL, BUILD_HAS_BIRA
};
localparam logic [31:0] BUILD_RESET = {
  2'b0,
  6'(DEFAULT_UCODE_DEPTH),
  1'b0,
  7'(DEFAULT_FIFO_DEPTH),
  4'b0,
  4'(DEFAULT_NUM_SLOT),
  1'b0,
  7'(NUM_MEM)
};

register_t register_map[$];

function automatic logic [31:0] lane_reset(input int index);
  return {20'b0, 4'(MEM_TABLE[index].weight), 3'b0, 1'b1, 4'(MEM_TABLE[index].group)};
endfunction

function automatic void add_register(input logic [APB_ADDR_W-1:0] offset, input string name,
                                     input access_e access, input logic [31:0] reset_value,
                                     input logic [31:0] writable, input bit locked);
  register_t entry;
  entry.offset = offset;
  entry.name = name;
  entry.access = access;
  entry.reset_value = reset_value;
  entry.writable = writable;
  entry.locked = locked;
  register_map.push_back(entry);
endfunction

// Every mapped register of the built sizes
function automatic void build_register_map();
  register_map.delete();
  add_register(REG_ID, "ID", ACCESS_RO, ID_RESET, 0, 0);
  add_register(REG_BUILD, "BUILD", ACCESS_RO, BUILD_RESET, 0, 0);
  add_register(REG_CTRL, "CTRL", ACCESS_RW, 0, 32'h1, 0);
  add_register(REG_CMD, "CMD", ACCESS_WO, 0, 0, 0);
  add_register(REG_ABORT, "ABORT", ACCESS_WO, 0, 0, 0);
  add_register(REG_STATUS, "STATUS", ACCESS_RO, 0, 0, 0);
  add_register(REG_CSTAT, "CSTAT", ACCESS_RO, 0, 0, 0);
  add_register(REG_CSTAT_POP, "CSTAT_POP", ACCESS_WO, 0, 0, 0);
  add_register(REG_ERROR, "ERROR", ACCESS_W1C, 0, 0, 0);
  add_register(REG_IRQ_STATUS, "IRQ_STATUS", ACCESS_W1C, 0, 0, 0);
  add_register(REG_IRQ_ENABLE, "IRQ_ENABLE", ACCESS_RW, 0, 32'h7, 0);
  add_register(REG_BUDGET, "BUDGET", ACCESS_RW, 32'h3FF, 32'h3FF, 1);
  add_register(REG_WATCHDOG, "WATCHDOG", ACCESS_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1);
  add_register(REG_HOLD_TIMEOUT, "HOLD_TIMEOUT", ACCESS_RW, 32'h400, 32'hFFFF, 1);
  add_register(REG_PAUSE, "PAUSE", ACCESS_RW, 32'd16, 32'hFF_FFFF, 1);
  add_register(REG_PROG_LEN, "PROG_LEN", ACCESS_RW, 32'd1, 32'h3F, 1);
  add_register(REG_LOG_COUNT, "LOG_COUNT", ACCESS_RO, 0, 0, 0);
  add_register(REG_DROP_COUNT, "DROP_COUNT", ACCESS_RO, 0, 0, 0);
  add_register(REG_LOG_POP, "LOG_POP", ACCESS_WO, 0, 0, 0);
  add_register(REG_LOG_LO, "LOG_LO", ACCESS_RO, 0, 0, 0);
  add_register(REG_LOG_HI, "LOG_HI", ACCESS_RO, 0, 0, 0);
  add_register(REG_LOG_VALID, "LOG_VALID", ACCESS_RO, 0, 0, 0);
  add_register(REG_FAIL_LO, "FAIL_LO", ACCESS_RO, 0, 0, 0);
  add_register(REG_FAIL_HI, "FAIL_HI", ACCESS_RO, 0, 0, 0);
  add_register(REG_TESTED_LO, "TESTED_LO", ACCESS_RO, 0, 0, 0);
  add_register(REG_TESTED_HI, "TESTED_HI", ACCESS_RO, 0, 0, 0);
  for (int index = 0; index < 8; index++) begin
    add_register(REG_VERDICT + APB_ADDR_W'(4 * index), $sformatf("VERDICT[%0d]", index), ACCESS_RO,
                 0, 0, 0);
  end
  add_register(REG_REPAIR_SEL, "REPAIR_SEL", ACCESS_RW, 0, 32'h3F, 0);
  add_register(REG_REPAIR_LO, "REPAIR_LO", ACCESS_RO, 0, 0, 0);
  add_register(REG_REPAIR_HI, "REPAIR_HI", ACCESS_RO, 0, 0, 0);
  add_register(REG_FUSE_STATUS, "FUSE_STATUS", ACCESS_RO, 0, 0, 0);
  add_register(REG_IMAGE_INDEX, "IMAGE_INDEX", ACCESS_RW, 0, 32'hFF, 0);
  add_register(REG_IMAGE_DATA, "IMAGE_DATA", ACCESS_RO, 0, 0, 0);
  add_register(REG_IMAGE_LEN, "IMAGE_LEN", ACCESS_RO, 0, 0, 0);
  add_register(12'h0DC, "SPARE_DEFECT", ACCESS_RO, 0, 0, 0);
  for (int index = 0; index < NUM_MEM; index++) begin
    add_register(REG_LANE + APB_ADDR_W'(4 * index), $sformatf("LANE[%0d]", index), ACCESS_RW,
                 lane_reset(index), 32'hF1F, 1);
  end
  for (int index = 0; index < DEFAULT_UCODE_DEPTH; index++) begin
    add_register(REG_UCODE + APB_ADDR_W'(8 * index), $sformatf("UCODE_OPS[%0d]", index), ACCESS_RW,
                 0, 32'hFFFF_FFFF, 1);
    add_register(REG_UCODE + APB_ADDR_W'(8 * index + 4), $sformatf("UCODE_CTL[%0d]", index),
                 ACCESS_RW, 0, 32'h7FF, 1);
  end
endfunction

function automatic bit is_mapped(input logic [APB_ADDR_W-1:0] offset);
  foreach (register_map[index]) begin
    if (register_map[index].offset == {offset[APB_ADDR_W-1:2], 2'b00}) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic check_reset_values(input string when);
  logic [31:0] value;
  int unsigned mismatches = 0;
  foreach (register_map[index]) begin
    reg_read(register_map[index].offset, value);
    if (value != register_map[index].reset_value) begin
      mismatches++;
      check(1'b0, $sformatf(
            "%s: %s reads 0x%08h, reset value 0x%08h",
            when,
            register_map[index].name,
            value,
            register_map[index].reset_value
            ));
    end
  end
  note($sformatf(
       "%s: %0d registers read, %0d differ from reset", when, register_map.size(), mismatches));
endtask

// Outputs that must be idle after reset
task automatic check_idle_outputs(input string when);
  check(!busy && !irq && !done, $sformatf("%s: busy %0b irq %0b done %0b", when, busy, irq, done));
  check(mem_fail == '0 && mem_verdict == '0, $sformatf("%s: mem_fail or mem_verdict set", when));
  check(!rec_valid && !fuse_req && !repair_busy, $sformatf(
        "%s: rec_valid %0b fuse_req %0b repair_busy %0b", when, rec_valid, fuse_req, repair_busy));
  check(sram_spare_row_en == '0 && sram_spare_col_en == '0, $sformatf(
        "%s: spare enabled after reset", when));
endtask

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
