// Command, lock, abort and watchdog tests

task automatic test_cmd_malformed();
  int group;
  int other;
  int serial;
  int spare_group;
  int accepted = 0;
  logic [31:0] word;
  logic [31:0] value;
  completion_t entry;
  group = parallel_group();
  spare_group = unused_group();
  serial = serial_group();

  // Unknown opcodes, with and without other faults
  for (int opcode = 0; opcode < 16; opcode++) begin
    if (opcode >= 1 && opcode <= 5) continue;
    expect_reject(32'(opcode), ST_BAD_OPCODE, $sformatf("opcode %0d", opcode));
    expect_reject(32'hFFFF_FFF0 | 32'(opcode), ST_BAD_OPCODE, $sformatf(
                  "opcode %0d, all set", opcode));
  end

  // Reserved bits of every command
  for (int bit_index = 26; bit_index < 32; bit_index++) begin
    expect_reject(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0) | (32'h1 << bit_index),
                  ST_RESERVED_SET, $sformatf("RUN bit %0d", bit_index));
  end
  expect_reject(run_word('0, 3, 0, 1'b0) | 32'h8000_0000, ST_RESERVED_SET,
                "RUN reserved bit before group and program");
  for (int bit_index = 4; bit_index < 32; bit_index++) begin
    expect_reject(command_word(CMD_FUSE_LOAD) | (32'h1 << bit_index), ST_RESERVED_SET, $sformatf(
                  "FUSE_LOAD bit %0d", bit_index));
    expect_reject(command_word(CMD_CLEAR_LOG) | (32'h1 << bit_index), ST_RESERVED_SET, $sformatf(
                  "CLEAR_LOG bit %0d", bit_index));
    expect_reject(command_word(CMD_SOFT_RESET) | (32'h1 << bit_index), ST_RESERVED_SET, $sformatf(
                  "SOFT_RESET bit %0d", bit_index));
    if (bit_index >= 5) begin
      expect_reject(command_word(CMD_REPAIR_APPLY) | (32'h1 << bit_index), ST_RESERVED_SET,
                    $sformatf("REPAIR_APPLY bit %0d", bit_index));
    end
  end
  note("opcode and reserved-bit rejections checked");

  // Group mask
  expect_reject(run_word('0, PROG_MARCH_C, 0, 1'b0), ST_BAD_GROUP, "empty group mask");
  expect_reject(run_word('0, 3, 0, 1'b0), ST_BAD_GROUP, "empty group mask before program");
  if (spare_group >= 0) begin
    expect_reject(run_word(group_bit(spare_group), PROG_MARCH_C, 0, 1'b0), ST_BAD_GROUP,
                  "group without lanes");
    expect_reject(run_word(group_bit(spare_group) | group_bit(group), PROG_MARCH_C, 0, 1'b0),
                  ST_BAD_GROUP, "good group with a group without lanes");
  end
  for (int index = 0; index < NUM_MEM; index++) begin
    if (MEM_TABLE[index].group == GROUP_W'(group))
      reg_write(REG_LANE + APB_ADDR_W'(4 * index), lane_reset(index) & ~32'h10);
  end
  expect_reject(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0), ST_BAD_GROUP,
                "group with every lane disabled");
  for (int index = 0; index < NUM_MEM; index++) begin
    reg_write(REG_LANE + APB_ADDR_W'(4 * index), lane_reset(index));
  end

  // Program select, program length and element legality
  expect_reject(run_word(group_bit(group), 3, 0, 1'b0), ST_BAD_PROGRAM, "program 3");
  expect_reject(run_word(group_bit(group), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM,
                "microcode element 0 empty after reset");
  load_element(0, OPS_W0, 32'h0);
  reg_write(REG_PROG_LEN, 32'd0);
  expect_reject(run_word(group_bit(group), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM, "PROG_LEN 0");
  reg_write(REG_PROG_LEN, 32'(DEFAULT_UCODE_DEPTH + 1));
  expect_reject(run_word(group_bit(group), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM,
                "PROG_LEN past UCODE_DEPTH");
  reg_write(REG_PROG_LEN, 32'd63);
  expect_reject(run_word(group_bit(group), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM, "PROG_LEN 63");
  reg_write(REG_PROG_LEN, 32'd2);
  expect_reject(run_word(group_bit(group), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM,
                "last element empty");
  for (int code = 8; code < 16; code++) begin
    for (int position = 0; position < 8; position += 7) begin
      load_element(1, OPS_W0 | (32'(code) << (4 * position)), 32'h0);
      expect_reject(run_word(group_bit(group), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM, $sformatf(
                    "operation code %0d at position %0d", code, position));
    end
  end
  load_element(1, 32'h0000_0301, 32'h0);
  expect_reject(run_word(group_bit(group), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM,
                "operation after NONE");
  load_element(1, 32'h3000_0001, 32'h0);
  expect_reject(run_word(group_bit(group), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM,
                "last operation after NONE");
  load_element(1, 32'h0000_0001, 32'h3 << UCTL_ORDER_LSB);
  expect_reject(run_word(group_bit(group), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM, "order 3");
  load_element(1, 32'h0000_0001, 32'h3 << UCTL_SCHEME_LSB);
  expect_reject(run_word(group_bit(group), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM, "scheme 3");
  for (int kind = 5; kind < 8; kind++) begin
    load_element(1, 32'h0000_0001, 32'(kind) << UCTL_BG_KIND_LSB);
    expect_reject(run_word(group_bit(group), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM, $sformatf(
                  "background %0d", kind));
  end
  for (int kind = 0; kind < 4; kind++) begin
    load_element(1, 32'h0000_0001, (32'(kind) << UCTL_BG_KIND_LSB) | (32'h4 << UCTL_BG_SELECT_LSB));
    expect_reject(run_word(group_bit(group), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM, $sformatf(
                  "background %0d with a select", kind));
  end

  // Fixing the control word makes the element legal again
  load_element(1, 32'h0000_0001,
               (32'(BG_BIT_INDEX) << UCTL_BG_KIND_LSB) |
               (32'h7 << UCTL_BG_SELECT_LSB) | (32'h1 << UCTL_SCHEME_LSB));
  submit_ok(run_word(group_bit(group), PROG_UCODE, 0, 1'b0));
  accepted++;
  wait_completion(march_c_cycles(group), entry);

  // An illegal element past PROG_LEN and illegal microcode under a built-in program are ignored
  load_element(2, 32'hFFFF_FFFF, 32'h7FF);
  submit_ok(run_word(group_bit(group), PROG_UCODE, 0, 1'b0));
  accepted++;
  wait_completion(march_c_cycles(group), entry);
  load_element(0, 32'hF, 32'h0);
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  accepted++;
  wait_completion(march_c_cycles(group), entry);
  load_element(0, OPS_W0, 32'h0);
  load_element(2, 32'h0, 32'h0);
  reg_write(REG_PROG_LEN, 32'd1);
  note("program rejections checked");

  // Mixed parallel and serial lanes in one group
  if (serial >= 0) begin
    for (int index = 0; index < NUM_MEM; index++) begin
      if (MEM_TABLE[index].group == GROUP_W'(serial)) begin
        reg_write(REG_LANE + APB_ADDR_W'(4 * index), (lane_reset(index) & ~32'hF) | 32'(group));
        expect_reject(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0), ST_MIXED_GROUP, $sformatf(
                      "serial memory %0d in parallel group %0d", index, group));
        expect_reject(run_word(group_bit(group), 3, 0, 1'b0), ST_BAD_PROGRAM,
                      "mixed group with program 3");
        reg_write(REG_BUDGET, 32'h0);
        expect_reject(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0), ST_MIXED_GROUP,
                      "mixed group over budget");
        reg_write(REG_BUDGET, 32'h3FF);
        reg_write(REG_LANE + APB_ADDR_W'(4 * index), lane_reset(index));
        break;
      end
    end
  end

  // Budget
  reg_write(REG_BUDGET, 32'(group_cost(group) - 1));
  expect_reject(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0), ST_OVER_BUDGET,
                "group cost one over BUDGET");
  reg_write(REG_BUDGET, 32'h0);
  expect_reject(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0), ST_OVER_BUDGET, "BUDGET 0");
  if (serial >= 0 && !BUILD_HAS_SERIAL) begin
    expect_reject(run_word(group_bit(serial), PROG_MARCH_C, 0, 1'b0), ST_NO_FEATURE,
                  "serial group over budget without the serial collar");
  end
  other = -1;
  for (int candidate = 0; candidate < NUM_GROUP; candidate++) begin
    if (candidate != group && used_groups() [candidate] && !group_serial(candidate)) begin
      other = candidate;
      break;
    end
  end
  if (other >= 0) begin
    reg_write(REG_BUDGET, 32'(group_cost(group)));
    if (group_cost(other) > group_cost(group)) begin
      expect_reject(run_word(group_bit(group) | group_bit(other), PROG_MARCH_C, 0, 1'b0),
                    ST_OVER_BUDGET, "second group over BUDGET");
    end
  end

  // A lane disabled or weighted 0 leaves the cost
  for (int index = 0; index < NUM_MEM; index++) begin
    if (MEM_TABLE[index].group == GROUP_W'(group) && MEM_TABLE[index].weight != 0) begin
      reg_write(REG_LANE + APB_ADDR_W'(4 * index), lane_reset(index) & ~32'hF00);
      reg_write(REG_BUDGET, 32'(group_cost(group) - int'(MEM_TABLE[index].weight)));
      submit_ok(run_word(group_bit(group), PROG_UCODE, 0, 1'b0));
      accepted++;
      wait_completion(march_c_cycles(group), entry);
      check(entry.status == ST_OK, $sformatf(
            "run with lane %0d weighted 0 ended %s", index, status_name(entry.status)));
      reg_write(REG_LANE + APB_ADDR_W'(4 * index), lane_reset(index));
      break;
    end
  end
  reg_write(REG_BUDGET, 32'h3FF);
  note("group, budget and feature rejections checked");

  // Nothing was queued by the rejections
  reg_read(REG_STATUS, value);
  check(value[5:0] == 0, $sformatf("STATUS 0x%08h after the rejections", value));
  submit_ok(command_word(CMD_CLEAR_LOG));
  expect_completion(2000, accepted, CMD_CLEAR_LOG, SRC_APB, ST_OK,
                    "sequence number after the rejections");
endtask

// Every locked register rejects a write during a run and keeps its value
task automatic check_locked(input string when);
  logic [31:0] original;
  logic [31:0] value;
  logic [7:0] code;
  logic [15:0] count;
  bit error;
  int unsigned locked = 0;
  foreach (register_map[index]) begin
    if (!register_map[index].locked) continue;
    locked++;
    reg_read(register_map[index].offset, original);
    apb.write(register_map[index].offset, ~original, error);
    reg_read(register_map[index].offset, value);
    check(error && value == original, $sformatf(
          "%s: write to %s: PSLVERR %0b, 0x%08h became 0x%08h",
          when,
          register_map[index].name,
          error,
          original,
          value
          ));
    take_error(code, count);
    check(code == ST_LOCKED, $sformatf(
          "%s: %s: ERROR code 0x%02h", when, register_map[index].name, code));
  end
  note($sformatf("%s: %0d locked registers checked", when, locked));
endtask

task automatic test_register_lock();
  logic [31:0] value;
  bit error;
  int unsigned cycles;
  completion_t entry;
  int group;
  build_register_map();
  group = parallel_group();
  load_pause_program(6000);

  // Locked from the write that accepts the command
  submit_ok(long_run_word(group));
  apb.write(REG_BUDGET, 32'h0, error);
  check(error, "BUDGET write right after the command write not locked");
  reg_expect(REG_STATUS, 32'h11, 32'h11, "STATUS running and locked");
  check_locked("first run");

  // Registers outside the lock stay writable
  reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_write(REG_REPAIR_SEL, 32'h1);
  reg_write(REG_IMAGE_INDEX, 32'h2);
  reg_write(REG_CTRL, 32'h0);
  reg_expect(REG_REPAIR_SEL, 32'h1, 32'hFFFF_FFFF, "REPAIR_SEL during a run");

  // Still locked while the last queued command runs
  submit_ok(long_run_word(group));
  wait_completion(20000, entry);
  check(entry.status == ST_OK && entry.number == 0, "first run did not end OK");
  reg_expect(REG_STATUS, 32'h11, 32'h1F, "STATUS second run");
  check_locked("second run, queue empty");
  wait_completion(20000, entry);
  check(entry.status == ST_OK && entry.number == 1, "second run did not end OK");

  // Unlocked once idle
  reg_expect(REG_STATUS, 32'h0, 32'h1F, "STATUS after the runs");
  reg_write(REG_BUDGET, 32'h155);
  reg_expect(REG_BUDGET, 32'h155, 32'hFFFF_FFFF, "BUDGET after the runs");
  reg_write(REG_BUDGET, 32'h3FF);

  // The power-on sequence locks too
  autostart = 1'b1;
  core_reset(4);
  apb.write(REG_BUDGET, 32'h0, error);
  check(error, "BUDGET write at the start of the power-on sequence not locked");
  reg_read(REG_STATUS, value);
  check(value[4] && value[9], $sformatf("STATUS 0x%08h during the power-on sequence", value));
  check_locked("power-on sequence");
  reg_write(REG_ABORT, 32'h1);
  autostart = 1'b0;
  wait_idle(1000000);
  reg_expect(REG_STATUS, 32'h0, 32'h10, "lock after the power-on sequence");
endtask

task automatic test_completion_fifo_full();
  logic [31:0] value;
  bit error;
  int unsigned cycles;
  int unsigned accepted;
  int group;
  completion_t entry;
  group = parallel_group();
  load_pause_program(8000);

  // Fill the completion-status FIFO and leave it unread
  for (int index = 0; index < STATUS_DEPTH; index++) submit_ok(command_word(CMD_CLEAR_LOG));
  wait_idle(5000);
  reg_read(REG_STATUS, value);
  check(value[5], "no completion record after five commands");

  // Every command is rejected now, each with its own code
  expect_reject(command_word(CMD_CLEAR_LOG), ST_QUEUE_FULL, "CLEAR_LOG, status full");
  expect_reject(long_run_word(group), ST_QUEUE_FULL, "RUN, status full");
  expect_reject(32'h0000_000F, ST_BAD_OPCODE, "bad opcode, status full");
  expect_reject(command_word(CMD_FUSE_LOAD) | 32'h10, ST_RESERVED_SET, "reserved, status full");
  expect_reject(run_word('0, PROG_MARCH_C, 0, 1'b0), ST_BAD_GROUP, "no group, status full");
  expect_reject(run_word(group_bit(group), 3, 0, 1'b0), ST_BAD_PROGRAM, "program 3, status full");
  reg_write(REG_BUDGET, 32'h0);
  expect_reject(long_run_word(group), ST_OVER_BUDGET, "over budget, status full");
  reg_write(REG_BUDGET, 32'h3FF);

  // Records come out in order, and one free entry takes one command
  pop_completion(entry);
  check(entry.valid && entry.number == 0 && entry.status == ST_OK, "first record");
  submit_ok(command_word(CMD_CLEAR_LOG));
  expect_reject(command_word(CMD_CLEAR_LOG), ST_QUEUE_FULL, "CLEAR_LOG, status full again");
  wait_idle(2000);
  for (int index = 1; index <= STATUS_DEPTH; index++) begin
    pop_completion(entry);
    check(
        entry.valid && entry.number == index && entry.status == ST_OK &&
              entry.opcode == CMD_CLEAR_LOG,
        $sformatf(
        "record %0d: valid %0b seq %0d %s",
        index,
        entry.valid,
        entry.number,
        status_name(
            entry.status
        )
        ));
  end
  pop_completion(entry);
  check(!entry.valid, "status FIFO not empty after six pops");

  // Fill the queue behind a long run
  accepted = 0;
  for (int index = 0; index < STATUS_DEPTH + 1; index++) begin
    submit(long_run_word(group), error, cycles);
    if (error) break;
    accepted++;
  end
  note($sformatf("%0d commands accepted behind and including the running one", accepted));
  check(accepted == STATUS_DEPTH, $sformatf(
        "%0d commands accepted, expected %0d", accepted, STATUS_DEPTH));
  expect_reject(command_word(CMD_CLEAR_LOG), ST_QUEUE_FULL, "CLEAR_LOG, queue full");
  expect_reject(32'h0000_0000, ST_BAD_OPCODE, "bad opcode, queue full");
  reg_read(REG_STATUS, value);
  check(value[0] && value[3:1] == 3'(accepted - 1), $sformatf("STATUS 0x%08h, queue full", value));

  // Abort with the queue full: every command posts ABORTED in order
  reg_write(REG_ABORT, 32'h1);
  wait_idle(2000);
  for (int index = 0; index < int'(accepted); index++) begin
    pop_completion(entry);
    check(
        entry.valid && entry.number == STATUS_DEPTH + 1 + index && entry.status == ST_ABORTED
              && entry.opcode == CMD_RUN,
        $sformatf(
        "aborted record %0d: valid %0b seq %0d %s",
        index,
        entry.valid,
        entry.number,
        status_name(
            entry.status
        )
        ));
  end
  pop_completion(entry);
  check(!entry.valid, "extra completion record after the abort");
endtask

task automatic test_abort_run();
  logic [31:0] value;
  logic [31:0] verdicts[8];
  int group;
  completion_t entry;
  cmd_opcode_e opcodes[4] = '{CMD_RUN, CMD_RUN, CMD_CLEAR_LOG, CMD_FUSE_LOAD};
  group = parallel_group();

  // Abort with nothing to stop
  reg_write(REG_ABORT, 32'h1);
  wait_cycles(20);
  reg_expect(REG_STATUS, 32'h0, 32'h3F, "abort of an idle block");
  reg_expect(REG_ERROR, 32'h0, 32'hFFFF_FFFF, "ERROR after an idle abort");

  // Abort a running command with three queued behind it
  load_pause_program(20000);
  submit_ok(long_run_word(group));
  submit_ok(long_run_word(group));
  submit_ok(command_word(CMD_CLEAR_LOG));
  submit_ok(command_word(CMD_FUSE_LOAD));
  wait_cycles(200);
  reg_expect(REG_STATUS, 32'h17, 32'h1F, "STATUS with one running and three queued");
  reg_write(REG_ABORT, 32'h1);
  for (int index = 0; index < 4; index++) begin
    expect_completion(2000, index, opcodes[index], SRC_APB, ST_ABORTED, $sformatf(
                      "aborted command %0d", index));
  end
  pop_completion(entry);
  check(!entry.valid, "extra completion record after the abort");
  reg_expect(REG_STATUS, 32'h0, 32'h1F, "STATUS after the abort");
  check(!busy, "busy high after the abort");

  // Abort a March C- run: its memories are incomplete
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  wait_cycles(group_depth(group) + 30);
  reg_write(REG_ABORT, 32'h1);
  expect_completion(2000, 4, CMD_RUN, SRC_APB, ST_ABORTED, "aborted March C-");
  read_verdicts(verdicts);
  for (int index = 0; index < NUM_MEM; index++) begin
    if (MEM_TABLE[index].group != GROUP_W'(group)) continue;
    check(verdict_of(verdicts, index) == VERDICT_INCOMPLETE, $sformatf(
          "memory %0d after an abort: verdict %0d", index, verdict_of(verdicts, index)));
  end

  // The block runs normally afterwards
  reg_write(REG_PAUSE, 32'd100);
  submit_ok(long_run_word(group));
  expect_completion(5000, 5, CMD_RUN, SRC_APB, ST_OK, "run after the aborts");
endtask

// ABORT swept from the start of a short run to past its end: one record each time, with the
// status of the ABORT cycle rule, and the records, flags and verdicts of the reads made
task automatic test_abort_race();
  completion_t behind;
  logic [NUM_GROUP-1:0] mask;
  int unsigned next;
  int outcome;
  int counts[STOP_OUTCOMES];
  longint unsigned posted;
  longint unsigned span;
  mask = group_bit(parallel_group());
  stop_sweep_setup(parallel_group(), 40);
  next = 0;

  // Time the whole run, with an ABORT long after its end
  stop_sweep_point(mask, 5000, 32'h0, "whole run", next, behind, outcome, posted);
  check(outcome == STOP_OWN_STATUS, "whole run: RUN did not end with its own status");
  span = posted - stop_command_ready;
  note($sformatf("whole run: record %0d cycles after the CMD pready", span));

  // Sweep the ABORT one cycle at a time
  counts = '{0, 0, 0, 0};
  for (int delay = 0; delay <= int'(span) + 8; delay++) begin
    stop_sweep_point(mask, delay, 32'h0, $sformatf("delay %0d", delay), next, behind, outcome,
                     posted);
    counts[outcome]++;
  end
  note($sformatf(
       "ABORTED with no memory done %0d, some done %0d, every read made %0d, own status %0d",
       counts[STOP_NONE_DONE],
       counts[STOP_SOME_DONE],
       counts[STOP_ALL_DONE],
       counts[STOP_OWN_STATUS]
       ));
  foreach (counts[i]) check(counts[i] > 0, $sformatf("the sweep never reached outcome %0d", i));
endtask

task automatic test_watchdog_timeout();
  logic [31:0] value;
  logic [31:0] verdicts[8];
  longint unsigned start;
  longint unsigned elapsed;
  int group;
  int deep_group;
  completion_t entry;
  group = parallel_group();

  // A pause run stopped by the watchdog
  reg_write(REG_WATCHDOG, 32'd400);
  load_pause_program(5000);
  submit_ok(long_run_word(group));
  start = cycle;
  value = '0;
  while (!value[5] && cycle < start + 3000) reg_read(REG_STATUS, value);
  elapsed = cycle - start;
  note($sformatf("TIMEOUT seen %0d cycles after the command", elapsed));
  check(elapsed >= 400 && elapsed <= 400 + 64, $sformatf(
        "run with WATCHDOG 400 ended after %0d cycles", elapsed));
  expect_completion(100, 0, CMD_RUN, SRC_APB, ST_TIMEOUT, "pause run");
  reg_expect(REG_STATUS, 32'h0, 32'h1F, "STATUS after the timeout");

  // A March C- run on the deepest parallel group
  deep_group = group;
  for (int candidate = 0; candidate < NUM_GROUP; candidate++) begin
    if (used_groups() [candidate] && !group_serial(
            candidate
        ) && group_depth(
            candidate
        ) > group_depth(
            deep_group
        )) begin
      deep_group = candidate;
    end
  end
  reg_write(REG_WATCHDOG, 32'd300);
  submit_ok(run_word(group_bit(deep_group), PROG_MARCH_C, 0, 1'b0));
  expect_completion(3000, 1, CMD_RUN, SRC_APB, ST_TIMEOUT, "March C- run");
  read_verdicts(verdicts);
  for (int index = 0; index < NUM_MEM; index++) begin
    if (MEM_TABLE[index].group != GROUP_W'(deep_group)) continue;
    check(verdict_of(verdicts, index) == VERDICT_INCOMPLETE, $sformatf(
          "memory %0d after a timeout: verdict %0d", index, verdict_of(verdicts, index)));
  end

  // The next run is not affected
  reg_write(REG_WATCHDOG, 32'hFFFF_FFFF);
  reg_write(REG_PAUSE, 32'd100);
  submit_ok(long_run_word(group));
  expect_completion(5000, 2, CMD_RUN, SRC_APB, ST_OK, "run after the timeouts");
endtask

// Dispatch, one process per test
initial begin : run_cmd_malformed
  wait (dispatch_ready);
  if (test_name == "cmd_malformed") begin
    dispatch_count++;
    test_cmd_malformed();
    dispatch_done = 1'b1;
  end
end

initial begin : run_register_lock
  wait (dispatch_ready);
  if (test_name == "register_lock") begin
    dispatch_count++;
    test_register_lock();
    dispatch_done = 1'b1;
  end
end

initial begin : run_completion_fifo_full
  wait (dispatch_ready);
  if (test_name == "completion_fifo_full") begin
    dispatch_count++;
    test_completion_fifo_full();
    dispatch_done = 1'b1;
  end
end

initial begin : run_abort_run
  wait (dispatch_ready);
  if (test_name == "abort_run") begin
    dispatch_count++;
    test_abort_run();
    dispatch_done = 1'b1;
  end
end

initial begin : run_abort_race
  wait (dispatch_ready);
  if (test_name == "abort_race") begin
    dispatch_count++;
    test_abort_race();
    dispatch_done = 1'b1;
  end
end

initial begin : run_watchdog_timeout
  wait (dispatch_ready);
  if (test_name == "watchdog_timeout") begin
    dispatch_count++;
    test_watchdog_timeout();
    dispatch_done = 1'b1;
  end
end
