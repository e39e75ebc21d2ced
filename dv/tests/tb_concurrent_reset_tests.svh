// Aborts and resets in the middle of an operation

// ---------------------------------------------------------------------------------------------
// Abort during the power-on next_number and during a repair chain shift

function automatic repair_t meet_repair_word(input int memory, input int variant);
  repair_t repair;
  int rows;
  rows = int'(MEM_TABLE[memory].depth >> MEM_TABLE[memory].mux_log2);
  repair = '0;
  repair.row0_en = 1'b1;
  repair.row0 = ADDR_W'(variant == 0 ? 1 : rows - 1);
  repair.col0_en = 1'b1;
  repair.col0 = PHYS_COL_W'(variant == 0 ? 1 : 0);
  if (variant != 0) begin
    repair.row1_en = 1'b1;
    repair.row1 = ADDR_W'(0);
  end
  return repair;
endfunction

// Active repairs of one memory through REPAIR_SEL and at the pins: true when both equal word
task automatic meet_repair_is(input int memory, input repair_t word, output bit same);
  repair_t seen;
  gap_read_repair(memory, seen);
  same = gap_same_spares(seen, word) && gap_pins_match(memory, word);
endtask

// Statuses of one next_number of records: a run of own statuses, then only ABORTED
task automatic meet_abort_prefix(input int count, input int unsigned first,
                                 input logic [1:0] source, input cmd_opcode_e opcodes[$],
                                 input string what, output int aborted_at);
  completion_t entry;
  aborted_at = count;
  for (int index = 0; index < count; index++) begin
    wait_completion(5000, entry);
    check(
        entry.valid && entry.number == (first + index) % 256 && entry.source == source &&
              entry.opcode == opcodes[index],
        $sformatf(
        "%s, record %0d: seq %0d source %0d opcode %0d",
        what,
        index,
        entry.number,
        entry.source,
        entry.opcode
        ));
    if (entry.status == ST_ABORTED) begin
      if (aborted_at == count) aborted_at = index;
    end else begin
      check(aborted_at == count && entry.status == ST_OK, $sformatf(
            "%s, record %0d: %s after %0d aborted records",
            what,
            index,
            status_name(
                entry.status
            ),
            aborted_at == count ? 0 : index - aborted_at
            ));
    end
  end
  pop_completion(entry);
  check(!entry.valid, $sformatf("%s: extra completion record", what));
endtask

task automatic test_meet_abort_power_on();
  logic [31:0] value;
  logic [31:0] verdicts[8];
  longint unsigned limit;
  repair_t repair;
  repair_t blank;
  bit error;
  bit same_new;
  bit same_blank;
  int memory;
  int steps;
  int aborted_at;
  int hits[9];
  int delays[$];
  int unsigned chain_starts;
  cmd_opcode_e opcodes[$];
  memory = meet_repair_memory(-1);
  repair = meet_repair_word(memory, 0);
  blank  = '0;
  fuse_program('{memory}, '{repair});
  steps = BUILD_HAS_BIRA ? 8 : 3;
  opcodes = '{
      CMD_FUSE_LOAD,
      CMD_REPAIR_APPLY,
      CMD_RUN,
      CMD_REPAIR_APPLY,
      CMD_RUN,
      CMD_REPAIR_APPLY,
      CMD_RUN,
      CMD_REPAIR_APPLY
  };
  foreach (hits[index]) hits[index] = 0;

  // Abort delays from the end of the core reset, finer near the start
  for (int delay = 0; delay < 64; delay += 3) delays.push_back(delay);
  for (int delay = 64; delay < 1400; delay += 41) delays.push_back(delay);

  foreach (delays[index]) begin
    string what;
    what = $sformatf("abort %0d cycles into the power-on sequence", delays[index]);
    chain_starts = meet_chain_starts;
    autostart = 1'b1;
    core_reset(4);
    wait_cycles(delays[index]);
    apb.write(REG_ABORT, 32'h1, error);
    check(!error, $sformatf("%s: ABORT write got PSLVERR", what));
    autostart = 1'b0;
    limit = cycle + 3000000;
    while (!done && cycle < limit) wait_cycles(200);
    check(done, $sformatf("%s: done never rose", what));
    meet_abort_prefix(steps, 0, SRC_AUTO, opcodes, what, aborted_at);
    hits[aborted_at]++;
    note($sformatf(
         "%s: first aborted step %0d, %0d chain shifts started",
         what,
         aborted_at,
         meet_chain_starts - chain_starts
         ));
    reg_read(REG_STATUS, value);
    check(value[8] && !value[9] && value[3:0] == 4'h0, $sformatf("%s: STATUS 0x%08h", what, value));

    // Repairs after an aborted apply: the fuse word or nothing, never a part of it
    if (aborted_at == 1) begin
      meet_repair_is(memory, repair, same_new);
      meet_repair_is(memory, blank, same_blank);
      check(same_new || same_blank, $sformatf(
            "%s: memory %0d holds neither its fuse repairs nor none", what, memory));
    end

    // Verdicts after an aborted run
    if (aborted_at == 2) begin
      int incomplete;
      incomplete = 0;
      read_verdicts(verdicts);
      for (int m = 0; m < NUM_MEM; m++) begin
        if (verdict_of(verdicts, m) == VERDICT_INCOMPLETE) incomplete++;
        else
          check(verdict_of(verdicts, m) == VERDICT_PASS, $sformatf(
                "%s: memory %0d verdict %0d", what, m, verdict_of(verdicts, m)));
      end
      check(incomplete > 0, $sformatf("%s: no memory incomplete", what));
    end

    // The first command afterwards takes the number after the steps
    submit_ok(command_word(CMD_CLEAR_LOG));
    expect_completion(2000, steps, CMD_CLEAR_LOG, SRC_APB, ST_OK, $sformatf(
                      "%s: command afterwards", what));
  end

  // Abort in the merging apply at the end
  if (BUILD_HAS_BIRA) begin
    string what;
    what = "abort in the merging apply";
    autostart = 1'b1;
    core_reset(4);
    wait_cycles(20);
    autostart = 1'b0;

    // Take the records of the first three steps as they come, then abort in the last shift
    for (int index = 0; index < 3; index++) begin
      completion_t entry;
      wait_completion(3000000, entry);
      check(
          entry.valid && entry.number == index && entry.source == SRC_AUTO &&
                entry.opcode == opcodes[index] && entry.status == ST_OK,
          $sformatf(
          "%s, record %0d: seq %0d source %0d opcode %0d %s",
          what,
          index,
          entry.number,
          entry.source,
          entry.opcode,
          status_name(
              entry.status
          )
          ));
    end
    wait (repair_busy);
    wait_cycles(40);
    apb.write(REG_ABORT, 32'h1, error);
    limit = cycle + 100000;
    while (!done && cycle < limit) wait_cycles(200);
    check(done, $sformatf("%s: done never rose", what));
    expect_completion(5000, 3, CMD_REPAIR_APPLY, SRC_AUTO, ST_ABORTED, what);
    for (int index = 4; index < steps; index++) begin
      expect_completion(5000, index, opcodes[index], SRC_AUTO, ST_ABORTED, $sformatf(
                        "%s, confirmation step %0d", what, index));
    end
    reg_read(REG_STATUS, value);
    check(value[8] && !value[9] && value[3:0] == 4'h0, $sformatf("%s: STATUS 0x%08h", what, value));
    meet_repair_is(memory, repair, same_new);
    check(same_new, $sformatf("%s: memory %0d lost its fuse repairs", what, memory));
    submit_ok(command_word(CMD_CLEAR_LOG));
    expect_completion(2000, steps, CMD_CLEAR_LOG, SRC_APB, ST_OK, $sformatf(
                      "%s: command afterwards", what));
  end
  note($sformatf(
       "first aborted step: fuse load %0d, apply %0d, run %0d, none %0d",
       hits[0],
       hits[1],
       hits[2],
       hits[steps]
       ));
  check(hits[0] > 0 && hits[1] > 0 && hits[2] > 0, "the sweep did not abort every early step");
endtask

// Abort a fuse apply at every point of its chain shift, with two commands queued behind
task automatic test_meet_abort_chain();
  repair_t words[2][2];
  repair_t active[2];
  int memories[2];
  int unsigned next_number = 0;
  int apply_cycles;
  int aborted_at;
  int completed_applies = 0;
  int aborted_applies = 0;
  int trial = 0;
  cmd_opcode_e opcodes[$];
  memories[0] = meet_repair_memory(-1);
  memories[1] = meet_repair_memory(memories[0]);
  for (int image = 0; image < 2; image++) begin
    for (int index = 0; index < 2; index++) begin
      words[image][index] = meet_repair_word(memories[index], image);
    end
  end
  apply_cycles = 2 * NUM_MEM * REPAIR_W + NUM_MEM + 10;
  opcodes = '{CMD_REPAIR_APPLY, CMD_CLEAR_LOG, CMD_FUSE_LOAD};
  active[0] = '0;
  active[1] = '0;

  for (int delay = 0; delay < apply_cycles + 60; delay += apply_cycles / 23) begin
    int image;
    bit old_state;
    bit new_state;
    bit same;
    string what;
    image = trial % 2;
    trial++;
    what = $sformatf("abort %0d cycles into the chain shift", delay);

    // Load the other image
    fuse_program('{memories[0], memories[1]}, '{words[image][0], words[image][1]});
    submit_ok(command_word(CMD_FUSE_LOAD));
    expect_completion(5000, next_number, CMD_FUSE_LOAD, SRC_APB, ST_OK, $sformatf("%s: load", what
                      ));
    next_number++;

    // Apply it with two commands behind, and abort in the shift
    submit_ok(command_word(CMD_REPAIR_APPLY));
    submit_ok(command_word(CMD_CLEAR_LOG));
    submit_ok(command_word(CMD_FUSE_LOAD));
    wait (repair_busy);
    wait_cycles(delay);
    reg_write(REG_ABORT, 32'h1);
    meet_abort_prefix(3, next_number, SRC_APB, opcodes, what, aborted_at);
    next_number += 3;
    wait_idle(2000);
    check(!repair_busy && !busy, $sformatf(
          "%s: repair_busy %0b busy %0b after the abort", what, repair_busy, busy));
    if (aborted_at == 0) aborted_applies++;
    else completed_applies++;

    // Both memories hold the old words or both the new words
    old_state = 1'b1;
    new_state = 1'b1;
    for (int index = 0; index < 2; index++) begin
      meet_repair_is(memories[index], active[index], same);
      old_state &= same;
      meet_repair_is(memories[index], words[image][index], same);
      new_state &= same;
    end
    note($sformatf(
         "%s: apply %s, repairs %s",
         what,
         meet_pick(
             aborted_at == 0, "aborted", "completed"
         ),
         meet_pick(
             new_state, "new", meet_pick(old_state, "old", "mixed")
         )
         ));
    check(old_state || new_state, $sformatf(
          "%s: the memories hold neither the old nor the new repairs together", what));
    if (aborted_at > 0) check(new_state, $sformatf("%s: completed apply left old repairs", what));
    if (new_state) begin
      active[0] = words[image][0];
      active[1] = words[image][1];
    end
  end
  note($sformatf("%0d applies aborted, %0d completed", aborted_applies, completed_applies));
  check(aborted_applies > 0 && completed_applies > 0, "the sweep did not reach both outcomes");

  // A full apply afterwards
  submit_ok(command_word(CMD_REPAIR_APPLY));
  expect_completion(5000, next_number, CMD_REPAIR_APPLY, SRC_APB, ST_OK, "apply after the aborts");
endtask

// ---------------------------------------------------------------------------------------------
// TAP reset during a register access

// Update-DR of the prepared access, then a TAP reset: TRST after half delay ns for even
// quarters, five TMS clocks after delay / 8 idle clocks otherwise
task automatic meet_update_then_reset(input int delay);
  tap.step(1'b1);
  if (delay % 4 == 0) begin
    #(0.5 * delay);
    tap.reset_trst(5, 0);
  end else begin
    tap.step(1'b0);
    repeat (delay / 8) tap.step(1'b0);
    tap.reset_tms();
  end
endtask

task automatic test_meet_tap_reset_access();
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  logic [63:0] expected[$];
  logic [63:0] seen[$];
  record_t record;
  int unsigned count;
  int unsigned performed = 0;
  int unsigned lost = 0;
  int memory;
  int group;
  int depth;
  int bit_index = 1;
  if (!BUILD_HAS_TAP) begin
    note("TAP not built, nothing to reset");
    return;
  end

  // A TAP reset count_before Update-DR sends nothing
  reg_write(REG_ERROR, 32'h0);
  meet_tap_prepare(1'b1, MEET_UNMAPPED, 32'h0);
  tap.reset_trst(20, 0);
  wait_cycles(200);
  reg_expect(REG_ERROR, 32'h0, 32'hFFFF_FFFF, "ERROR after a TAP reset in Exit1-DR");

  // Rejected TAP writes caught by TAP resets each count at most once
  count = 0;
  for (int delay = 0; delay < 60; delay += 2) begin
    meet_tap_prepare(1'b1, MEET_UNMAPPED, 32'h0);
    meet_update_then_reset(delay);
    wait_cycles(100);
    reg_read(REG_ERROR, value);
    check(value[23:8] == count || value[23:8] == count + 1, $sformatf(
          "delay %0d: ERROR count went from %0d to %0d", delay, count, value[23:8]));
    if (value[23:8] == count + 1) begin
      performed++;
      check(value[7:0] == ST_BAD_ADDRESS, $sformatf("delay %0d: ERROR 0x%08h", delay, value));
    end else begin
      lost++;
    end
    count = value[23:8];
  end
  note($sformatf("rejected writes: %0d performed, %0d dropped by the reset", performed, lost));
  check(performed > 0, "no TAP write was performed in the sweep");
  reg_write(REG_ERROR, 32'h0);

  // Fill the log from one bad read bit: every read of March C- elements 1 to 5 fails once
  memory = meet_log_memory();
  group  = int'(MEM_TABLE[memory].group);
  depth  = int'(MEM_TABLE[memory].depth);
  for (int element = 1; element <= 5; element++) begin
    for (int address = 0; address < depth && expected.size() < DEFAULT_FIFO_DEPTH; address++) begin
      record = '0;
      record.memory = MEM_ID_W'(memory);
      record.address = ADDR_W'(address);
      record.bit_index = BIT_W'(bit_index);
      record.element = ELEM_W'(element);
      expected.push_back(64'(record));
    end
  end
  check(expected.size() == 5 * depth, "configuration has no memory small enough");
  reg_write(REG_CTRL, 32'h0);
  rdata_flip[memory] = DATA_W'(1) << bit_index;
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  wait_idle(march_c_cycles(group));
  rdata_flip[memory] = '0;
  reg_write(REG_CSTAT_POP, 32'h1);
  reg_expect(REG_LOG_COUNT, 32'(expected.size()), 32'hFFFF_FFFF, "LOG_COUNT after the run");

  // TAP pops caught by TAP resets take at most one record, and it stays in the TAP holding
  // register across the reset
  performed = 0;
  lost = 0;
  for (int delay = 0; delay < 60; delay += 2) begin
    int unsigned count_before;
    reg_read(REG_LOG_COUNT, value);
    count_before = value[7:0];
    if (count_before < 2) break;
    meet_tap_prepare(1'b1, REG_LOG_POP, 32'h1);
    meet_update_then_reset(delay);
    wait_cycles(100);
    reg_read(REG_LOG_COUNT, value);
    check(value[7:0] == count_before || value[7:0] == count_before - 1, $sformatf(
          "delay %0d: LOG_COUNT went from %0d to %0d", delay, count_before, value[7:0]));
    if (value[7:0] == count_before - 1) begin
      performed++;
      tap_read(REG_LOG_VALID, value);
      check(value == 32'h1, $sformatf("delay %0d: TAP LOG_VALID 0x%08h after its pop", delay, value
            ));
      tap_read(REG_LOG_LO, low);
      tap_read(REG_LOG_HI, high);
      seen.push_back({high, low});
    end else begin
      lost++;
    end
  end
  note($sformatf("pops: %0d performed, %0d dropped by the reset", performed, lost));
  check(performed > 0, "no TAP pop was performed in the sweep");

  // Drain over APB and compare the multiset
  forever begin
    reg_write(REG_LOG_POP, 32'h1);
    reg_read(REG_LOG_VALID, value);
    if (!value[0]) break;
    reg_read(REG_LOG_LO, low);
    reg_read(REG_LOG_HI, high);
    seen.push_back({high, low});
  end
  check(seen.size() == expected.size(), $sformatf(
        "%0d records read, %0d expected", seen.size(), expected.size()));
  foreach (seen[index]) begin
    int found[$];
    found = expected.find_first_index(item) with (item == seen[index]);
    if (found.size() == 0)
      check(1'b0, $sformatf("unexpected or repeated record 0x%016h", seen[index]));
    else expected.delete(found[0]);
  end
  foreach (expected[index]) check(1'b0, $sformatf("record 0x%016h missing", expected[index]));
  reg_expect(REG_ERROR, 32'h0, 32'hFFFF_FFFF, "ERROR after the pops");
endtask

// APB ABORT and a TAP reset close together, with TAP and APB commands queued. Every command
// posts ABORTED exactly once.
task automatic test_meet_abort_tap_reset();
  int group;
  int unsigned next_number = 0;
  logic [1:0] sources[$];
  cmd_opcode_e opcodes[$];
  if (!BUILD_HAS_TAP) begin
    note("TAP not built, nothing to reset");
    return;
  end
  group = parallel_group();
  load_pause_program(4000);
  sources = '{SRC_TAP, SRC_APB, SRC_TAP};
  opcodes = '{CMD_RUN, CMD_RUN, CMD_CLEAR_LOG};
  for (int delay = -24; delay <= 24; delay += 3) begin
    bit error;
    tap_write(REG_CMD, long_run_word(group));
    submit_ok(long_run_word(group));
    tap_write(REG_CMD, command_word(CMD_CLEAR_LOG));
    @(posedge clk);
    fork
      begin
        if (delay > 0) wait_cycles(delay);
        apb.write(REG_ABORT, 32'h1, error);
      end
      begin
        if (delay < 0) wait_cycles(-delay);
        tap.reset_trst(5, 0);
      end
    join
    meet_expect_records(next_number, 3, sources, opcodes, ST_ABORTED, $sformatf(
                        "abort %0d cycles after a TAP reset", delay));
    next_number += 3;
    reg_expect(REG_STATUS, 32'h0, 32'h1F, $sformatf(
               "STATUS, abort %0d cycles after a TAP reset", delay));
  end

  // The block works afterwards from both ports
  tap_write(REG_CMD, command_word(CMD_CLEAR_LOG));
  expect_completion(2000, next_number, CMD_CLEAR_LOG, SRC_TAP, ST_OK, "TAP command afterwards");
  submit_ok(command_word(CMD_CLEAR_LOG));
  expect_completion(2000, next_number + 1, CMD_CLEAR_LOG, SRC_APB, ST_OK, "APB command afterwards");
endtask

// ---------------------------------------------------------------------------------------------
// Abort against reads in flight

// Reads of one memory at its SRAM port
bit meet_count_reads = 1'b0;
int meet_read_memory = 0;
int unsigned meet_reads = 0;

always @(posedge clk) begin
  if (meet_count_reads && sram_ce[meet_read_memory] && !sram_we[meet_read_memory]) begin
    meet_reads <= meet_reads + 1;
  end
end

// ABORT at every cycle of a short March C- run in which every read fails in one bit. Reads in
// flight at the abort are still compared and logged, so the log holds one record for every
// read seen at the SRAM port.
task automatic test_meet_abort_reads();
  logic [31:0] value;
  logic [31:0] verdicts[8];
  logic [63:0] records[$];
  int memory;
  int group;
  int depth;
  int unsigned ok_count = 0;
  int unsigned aborted_count = 0;
  int bit_index = 1;
  int run_cycles;
  longint unsigned run_start;
  completion_t entry;
  model_setup();
  memory = meet_log_memory();
  group  = int'(MEM_TABLE[memory].group);
  depth  = int'(MEM_TABLE[memory].depth);
  model_only_lanes('{memory});
  reg_write(REG_CTRL, 32'h0);
  meet_read_memory = memory;
  note($sformatf("memory %0d of %0d words alone in group %0d", memory, depth, group));

  // Measure the run from the command write to busy low
  rdata_flip[memory] = DATA_W'(1) << bit_index;
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  run_start = cycle;
  wait (!busy);
  run_cycles = int'(cycle - run_start);
  wait_completion(2000, entry);
  rdata_flip[memory] = '0;
  note($sformatf("run of %0d cycles", run_cycles));

  for (int delay = 0; delay < run_cycles + 20; delay++) begin
    bit aborted;
    submit_ok(command_word(CMD_CLEAR_LOG));
    wait_completion(2000, entry);
    rdata_flip[memory] = DATA_W'(1) << bit_index;
    meet_reads = 0;
    meet_count_reads = 1'b1;
    submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
    wait_cycles(delay);
    reg_write(REG_ABORT, 32'h1);
    wait_completion(march_c_cycles(group), entry);
    check(entry.valid && (entry.status == ST_OK || entry.status == ST_ABORTED), $sformatf(
          "delay %0d: run ended %s", delay, status_name(entry.status)));
    aborted = entry.status == ST_ABORTED;
    if (aborted) aborted_count++;
    else ok_count++;
    wait_cycles(50);
    meet_count_reads   = 1'b0;
    rdata_flip[memory] = '0;

    // One record per read, each for the bad bit of a read element
    records.delete();
    model_pop_log(records);
    reg_read(REG_DROP_COUNT, value);
    check(records.size() == meet_reads && value == 0, $sformatf(
          "delay %0d: %0d records for %0d reads, %0d dropped",
          delay,
          records.size(),
          meet_reads,
          value
          ));
    foreach (records[index]) begin
      check(
          records[index][5:0] == memory && records[index][27:20] == bit_index &&
                records[index][32:28] >= 1 && records[index][32:28] <= 5 &&
                records[index][19:6] < depth && records[index][55:48] == 0,
          $sformatf("delay %0d: record 0x%016h", delay, records[index]));
    end
    if (!aborted)
      check(meet_reads == 5 * depth, $sformatf(
            "delay %0d: run ended OK after %0d reads", delay, meet_reads));

    // A memory stopped before its last read is incomplete. The verdict of a memory whose
    // group ended before the abort is not checked here.
    read_verdicts(verdicts);
    if (aborted && meet_reads < 5 * depth) begin
      check(verdict_of(verdicts, memory) == VERDICT_INCOMPLETE, $sformatf(
            "delay %0d: memory stopped after %0d reads has verdict %0d",
            delay,
            meet_reads,
            verdict_of(
                verdicts, memory
            )
            ));
    end else if (aborted) begin
      note(
          $sformatf(
          "delay %0d: aborted after the last read, verdict %0d", delay, verdict_of(verdicts, memory)
          ));
    end
  end
  note($sformatf("%0d runs ended OK, %0d ABORTED", ok_count, aborted_count));
  check(ok_count > 0 && aborted_count > 0, "the sweep did not reach both outcomes");
  model_all_lanes();
endtask

// ABORT while the group holds on a full log. The run ends within the hold timeout, and the
// failing observations of every read seen at the SRAM port are logged or dropped.
task automatic test_meet_abort_hold();
  logic [31:0] value;
  logic [63:0] records[$];
  longint unsigned observations;
  longint unsigned abort_cycle;
  int memory;
  int group;
  int hold_timeout = 400;
  int bits = 8;
  int unsigned next_number = 0;
  int delays[3] = '{40, 200, 380};
  completion_t entry;
  model_setup();
  memory = meet_log_memory();
  group  = int'(MEM_TABLE[memory].group);
  model_only_lanes('{memory});
  meet_read_memory = memory;
  reg_write(REG_CTRL, 32'h0);
  reg_write(REG_HOLD_TIMEOUT, 32'(hold_timeout));
  foreach (delays[index]) begin
    string what;
    what = $sformatf("abort %0d cycles into a held run", delays[index]);
    submit_ok(command_word(CMD_CLEAR_LOG));
    expect_completion(2000, next_number, CMD_CLEAR_LOG, SRC_APB, ST_OK, $sformatf("%s: clear", what
                      ));
    rdata_flip[memory] = DATA_W'(8'hFF);
    meet_reads = 0;
    meet_count_reads = 1'b1;
    submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b1));
    wait_cycles(delays[index]);
    reg_write(REG_ABORT, 32'h1);
    abort_cycle = cycle;
    expect_completion(hold_timeout + 1000, next_number + 1, CMD_RUN, SRC_APB, ST_ABORTED, $sformatf(
                      "%s: run", what));
    note($sformatf(
         "%s: completion read %0d cycles after the abort, %0d reads",
         what,
         cycle - abort_cycle,
         meet_reads
         ));
    wait_cycles(50);
    meet_count_reads   = 1'b0;
    rdata_flip[memory] = '0;
    next_number += 2;

    // Every observation logged or dropped
    records.delete();
    model_pop_log(records);
    reg_read(REG_DROP_COUNT, value);
    observations = value;
    foreach (records[index]) observations += 1 + records[index][55:48];
    check(observations == bits * meet_reads, $sformatf(
          "%s: %0d records and %0d dropped make %0d observations, %0d reads give %0d",
          what,
          records.size(),
          value,
          observations,
          meet_reads,
          bits * meet_reads
          ));
    check(meet_reads < 5 * int'(MEM_TABLE[memory].depth), $sformatf(
          "%s: the run read every address before the abort", what));
  end
  reg_write(REG_HOLD_TIMEOUT, 32'h400);
  model_all_lanes();
endtask

// Dispatch, one process per test
initial begin : run_meet_abort_power_on
  wait (dispatch_ready);
  if (test_name == "meet_abort_power_on") begin
    dispatch_count++;
    test_meet_abort_power_on();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_abort_chain
  wait (dispatch_ready);
  if (test_name == "meet_abort_chain") begin
    dispatch_count++;
    test_meet_abort_chain();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_tap_reset_access
  wait (dispatch_ready);
  if (test_name == "meet_tap_reset_access") begin
    dispatch_count++;
    test_meet_tap_reset_access();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_abort_tap_reset
  wait (dispatch_ready);
  if (test_name == "meet_abort_tap_reset") begin
    dispatch_count++;
    test_meet_abort_tap_reset();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_abort_reads
  wait (dispatch_ready);
  if (test_name == "meet_abort_reads") begin
    dispatch_count++;
    test_meet_abort_reads();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_abort_hold
  wait (dispatch_ready);
  if (test_name == "meet_abort_hold") begin
    dispatch_count++;
    test_meet_abort_hold();
    dispatch_done = 1'b1;
  end
end
