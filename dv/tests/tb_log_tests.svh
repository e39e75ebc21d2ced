// Fail log and stream tests

// The same faults read three ways give the same multiset
task automatic test_model_log_readout_timing();
  int memory;
  model_setup();
  memory = -1;
  for (int m = 0; m < NUM_MEM; m++) if (!model_ref.serial[m] && memory < 0) memory = m;
  model_only_lanes('{memory});
  model_stuck(memory, 1, 0, 1'b0);
  model_stuck(memory, 2, model_ref.width[memory] - 1, 1'b1);
  tb_fault_pkg::fault_add(tb_fault_pkg::fault_cell(
                          tb_fault_pkg::FAULT_READ_DESTRUCTIVE, memory, 3, 0, 1'b1));
  for (int mode = 0; mode < 3; mode++) begin
    model_stall_seed = test_seed + 7;
    model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1,
              mode == 0 ? READOUT_STREAM : (mode == 1 ? READOUT_STREAM_RANDOM : READOUT_AFTER_RUN));
    model_check(
        $sformatf(
        "readout %s", mode == 0 ? "stream ready" : (mode == 1 ? "stream random" : "after run")));
    check(model_dropped == 0, $sformatf("readout: %0d observations dropped", model_dropped));
  end
endtask

// An open wordline on the widest memory under hold-on-full loses nothing
task automatic test_model_log_wordline_hold();
  int memory;
  int best;
  model_setup();
  memory = -1;
  best   = 0;
  for (int m = 0; m < NUM_MEM; m++) begin
    int score;
    score = model_ref.width[m] * 64 + (model_ref.mux_log2[m] << 1);
    if (!model_ref.serial[m] && score > best) begin
      best   = score;
      memory = m;
    end
  end
  note($sformatf(
       "wordline: memory %0d, %0d bits, mux %0d",
       memory,
       model_ref.width[memory],
       1 << model_ref.mux_log2[memory]
       ));
  model_only_lanes('{memory});
  model_stuck_row(memory, 1, 1'b1);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("log_wordline_hold");
  check(model_dropped == 0, $sformatf("wordline: %0d observations dropped", model_dropped));
endtask

// Merges race stream pops. A run fills the stalled log, and a second identical run
// merges into it while the stream is released at a different cycle each time.
task automatic test_model_log_merge_pop_race();
  model_element_t elements[$];
  int memory;
  int unsigned first_run[longint unsigned];
  longint unsigned first_observations;
  model_setup();
  memory = -1;
  for (int m = 0; m < NUM_MEM; m++) if (!model_ref.serial[m] && memory < 0) memory = m;
  model_only_lanes('{memory});
  elements.delete();
  elements.push_back(model_element(0, 0, 0, 0, '{3}));
  elements.push_back(model_element(0, 0, 0, 0, '{1}));
  model_load_ucode(elements);
  for (int a = 0; a < model_ref.depth[memory] && a < 40; a++) model_stuck(memory, a, 0, 1'b1);
  for (int offset = 0; offset < 12; offset++) begin
    logic [31:0] value;
    completion_t entry;
    int errors;

    // Fill the log with the first run
    model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STALLED);
    first_run = model_ref.expected;
    first_observations = model_ref.observations;

    // Second run, released after offset cycles of its first failure
    model_ref.predict(int'(model_enabled_groups()), tb_model_pkg::PROGRAM_UCODE, 0);
    submit_ok(run_word(model_enabled_groups(), int'(PROG_UCODE), 0, 1'b0));
    while (!(sram_ce[memory] && !sram_we[memory])) @(posedge clk);
    repeat (offset + 6) @(posedge clk);
    sink.set_ready();
    wait_completion(200000, entry);
    check(entry.valid && entry.status == int'(ST_OK), "merge race: second run did not end OK");
    model_drain_stream(20000);
    reg_read(REG_DROP_COUNT, value);
    foreach (first_run[key]) begin
      if (model_ref.expected.exists(key)) model_ref.expected[key] += first_run[key];
      else model_ref.expected[key] = first_run[key];
    end
    model_ref.observations += first_observations;
    errors =
        model_ref.check_log(sink.records, 64'(value), $sformatf("merge race offset %0d", offset));
    note($sformatf(
         "merge race offset %0d: %0d records, %0d observations, %0d dropped, %0d differences",
         offset,
         sink.records.size(),
         model_ref.observations,
         value,
         errors
         ));
    check(errors == 0 && value == 0, $sformatf(
          "merge race offset %0d: %0d differences, %0d dropped", offset, errors, value));
  end
endtask

// A stuck column overflows the log under the drop policy, and observations balance
task automatic test_model_log_stuck_column_overflow();
  int memory;
  model_setup();
  memory = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (!model_ref.serial[m] && (memory < 0 || model_ref.depth[m] > model_ref.depth[memory])) begin
      if (model_ref.depth[m] <= 4096) memory = m;
    end
  end
  model_only_lanes('{memory});
  model_stuck_column(memory, 1, 1'b1);
  model_stuck_column(memory, 2, 1'b0);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b0, READOUT_AFTER_RUN);
  model_check("log_stuck_column_overflow");
  check(model_dropped > 0, "overflow: the log never overflowed");
endtask

// Separate holding registers for APB and TAP
task automatic test_log_holding_registers();
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  logic [63:0] record_a;
  logic [63:0] record_b;
  logic [63:0] expected[$];
  logic [63:0] seen[$];
  record_t record;
  int memory = -1;
  int unsigned group;
  int depth = MAX_DEPTH + 1;
  int bit_index = 1;
  completion_t entry;

  // Shallowest parallel memory, one stuck read bit
  for (int index = 0; index < NUM_MEM; index++) begin
    if (!MEM_TABLE[index].serial && int'(MEM_TABLE[index].depth) < depth) begin
      memory = index;
      depth  = int'(MEM_TABLE[index].depth);
    end
  end
  group = int'(MEM_TABLE[memory].group);
  check(5 * depth <= DEFAULT_FIFO_DEPTH, "configuration has no memory small enough");

  // Records expected from March C-: every read of elements 1 to 5 fails in one bit
  for (int element = 1; element <= 5; element++) begin
    for (int address = 0; address < depth; address++) begin
      record = '0;
      record.memory = MEM_ID_W'(memory);
      record.address = ADDR_W'(address);
      record.bit_index = BIT_W'(bit_index);
      record.element = ELEM_W'(element);
      expected.push_back(64'(record));
    end
  end

  reg_write(REG_CTRL, 32'h0);
  rdata_flip[memory] = DATA_W'(1) << bit_index;
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  expect_completion(march_c_cycles(group), 0, CMD_RUN, SRC_APB, ST_OK, "March C-");
  rdata_flip[memory] = '0;
  reg_expect(REG_LOG_COUNT, 32'(expected.size()), 32'hFFFF_FFFF, "LOG_COUNT after the run");

  // APB pop, read twice
  reg_write(REG_LOG_POP, 32'h1);
  reg_expect(REG_LOG_VALID, 32'h1, 32'hFFFF_FFFF, "APB LOG_VALID after a pop");
  reg_read(REG_LOG_LO, low);
  reg_read(REG_LOG_HI, high);
  record_a = {high, low};
  seen.push_back(record_a);
  reg_expect(REG_LOG_LO, record_a[31:0], 32'hFFFF_FFFF, "APB LOG_LO read again");
  reg_expect(REG_LOG_HI, record_a[63:32], 32'hFFFF_FFFF, "APB LOG_HI read again");
  reg_expect(REG_LOG_COUNT, 32'(expected.size() - 1), 32'hFFFF_FFFF, "LOG_COUNT after a pop");

  if (BUILD_HAS_TAP) begin
    // TAP pop between the two halves of an APB read
    reg_read(REG_LOG_LO, low);
    tap_write(REG_LOG_POP, 32'h1);
    reg_read(REG_LOG_HI, high);
    check({high, low} == record_a, "APB record torn by a TAP pop");
    tap_read(REG_LOG_VALID, value);
    check(value == 32'h1, "TAP LOG_VALID after a TAP pop");
    tap_read(REG_LOG_LO, low);
    tap_read(REG_LOG_HI, high);
    record_b = {high, low};
    seen.push_back(record_b);
    check(record_b != record_a, "TAP popped the APB record again");

    // TAP pop, TAP reset, then the shift-out
    tap_write(REG_LOG_POP, 32'h1);
    tap.reset_trst(20, 0);
    tap_read(REG_LOG_VALID, value);
    check(value == 32'h1, "TAP LOG_VALID lost by a TAP reset");
    tap_read(REG_LOG_LO, low);
    tap_read(REG_LOG_HI, high);
    seen.push_back({high, low});
    tap_read(REG_LOG_LO, value);
    check(value == low, "TAP LOG_LO not re-readable");
    reg_expect(REG_LOG_LO, record_a[31:0], 32'hFFFF_FFFF, "APB LOG_LO after TAP pops");
  end

  // Drain, alternating sources
  for (int index = 0; index < 2 * DEFAULT_FIFO_DEPTH; index++) begin
    if (BUILD_HAS_TAP && index % 3 == 2) begin
      tap_write(REG_LOG_POP, 32'h1);
      tap_read(REG_LOG_VALID, value);
      if (!value[0]) break;
      tap_read(REG_LOG_LO, low);
      tap_read(REG_LOG_HI, high);
    end else begin
      reg_write(REG_LOG_POP, 32'h1);
      reg_read(REG_LOG_VALID, value);
      if (!value[0]) break;
      reg_read(REG_LOG_LO, low);
      reg_read(REG_LOG_HI, high);
    end
    seen.push_back({high, low});
  end
  reg_expect(REG_LOG_COUNT, 32'h0, 32'hFFFF_FFFF, "LOG_COUNT after draining");

  // The records read are exactly those expected
  check(seen.size() == expected.size(), $sformatf(
        "%0d records read, %0d expected", seen.size(), expected.size()));
  foreach (seen[index]) begin
    int found[$];
    found = expected.find_first_index(item) with (item == seen[index]);
    if (found.size() == 0) begin
      check(1'b0, $sformatf("unexpected or duplicated record 0x%016h", seen[index]));
    end else begin
      expected.delete(found[0]);
    end
  end
  foreach (expected[index]) check(1'b0, $sformatf("record 0x%016h missing", expected[index]));

  // An empty pop clears LOG_VALID, and CLEAR_LOG clears both holding registers
  reg_write(REG_LOG_POP, 32'h1);
  reg_expect(REG_LOG_VALID, 32'h0, 32'hFFFF_FFFF, "APB LOG_VALID after an empty pop");
  rdata_flip[memory] = DATA_W'(1) << bit_index;
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  expect_completion(march_c_cycles(group), 1, CMD_RUN, SRC_APB, ST_OK, "second March C-");
  rdata_flip[memory] = '0;
  reg_write(REG_LOG_POP, 32'h1);
  if (BUILD_HAS_TAP) tap_write(REG_LOG_POP, 32'h1);
  submit_ok(command_word(CMD_CLEAR_LOG));
  expect_completion(2000, 2, CMD_CLEAR_LOG, SRC_APB, ST_OK, "CLEAR_LOG");
  reg_expect(REG_LOG_VALID, 32'h0, 32'hFFFF_FFFF, "APB LOG_VALID after CLEAR_LOG");
  reg_expect(REG_LOG_COUNT, 32'h0, 32'hFFFF_FFFF, "LOG_COUNT after CLEAR_LOG");
  if (BUILD_HAS_TAP) begin
    tap_read(REG_LOG_VALID, value);
    check(value == 32'h0, "TAP LOG_VALID after CLEAR_LOG");
  end
endtask

localparam int REPEAT_FULL = 256;

// One stuck cell read by many runs with the log left unread. Its record merges until the
// repeat count is full, and every further observation is dropped and counted.
task automatic test_log_repeat_saturate();
  model_element_t elements[$];
  int unsigned total[longint unsigned];
  longint unsigned total_observations;
  logic [63:0] records[$];
  logic [31:0] value;
  completion_t entry;
  int memory;
  int retest;
  int runs;
  int errors;
  model_setup();
  memory = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (!model_ref.serial[m] && (memory < 0 || model_ref.depth[m] < model_ref.depth[memory])) begin
      memory = m;
    end
  end
  model_only_lanes('{memory});
  elements.push_back(model_element(0, 0, 0, 0, '{3}));
  elements.push_back(model_element(0, 0, 0, 0, '{1}));
  model_load_ucode(elements);
  model_stuck(memory, $urandom_range(model_ref.depth[memory] - 1), $urandom_range(
              model_ref.width[memory] - 1), 1'b1);
  retest = $urandom_range(1, 7);
  runs   = REPEAT_FULL / (retest + 1) + 2;
  note($sformatf("log_repeat_saturate: memory %0d, retest %0d, %0d runs", memory, retest, runs));
  model_clear_log();
  reg_write(REG_CTRL, 32'h0);

  // Run again and again without reading the log
  total_observations = 0;
  for (int run = 0; run < runs; run++) begin
    longint unsigned expected_drop;
    tb_fault_pkg::monitor_clear_all();
    model_ref.predict(int'(model_enabled_groups()), tb_model_pkg::PROGRAM_UCODE, retest);
    submit_ok(run_word(model_enabled_groups(), int'(PROG_UCODE), retest, 1'b0));
    wait_completion(20000, entry);
    check(entry.valid && entry.status == int'(ST_OK), $sformatf(
          "log_repeat_saturate run %0d ended with %s", run, status_name(entry.status)));
    foreach (model_ref.expected[key]) begin
      if (total.exists(key)) total[key] += model_ref.expected[key];
      else total[key] = model_ref.expected[key];
    end
    total_observations += model_ref.observations;

    // Drops are exactly the observations past a full repeat count
    expected_drop = 0;
    foreach (total[key]) if (total[key] > REPEAT_FULL) expected_drop += total[key] - REPEAT_FULL;
    reg_read(REG_DROP_COUNT, value);
    if (64'(value) != expected_drop || run == runs - 1 || (expected_drop == 0 && run % 8 == 0)) begin
      note($sformatf(
           "log_repeat_saturate run %0d: %0d observations, %0d dropped, expected %0d",
           run,
           total_observations,
           value,
           expected_drop
           ));
    end
    check(64'(value) == expected_drop, $sformatf(
          "log_repeat_saturate run %0d: DROP_COUNT %0d, expected %0d", run, value, expected_drop));
    reg_read(REG_LOG_COUNT, value);
    check(int'(value[7:0]) == total.size(), $sformatf(
          "log_repeat_saturate run %0d: LOG_COUNT %0d, expected %0d", run, value[7:0], total.size()
          ));
  end
  check(total.size() == 1 && total_observations > REPEAT_FULL, $sformatf(
        "log_repeat_saturate: %0d keys and %0d observations in the model",
        total.size(),
        total_observations
        ));

  // Overflow flags, then the log itself
  reg_read(REG_STATUS, value);
  check(value[7], "log_repeat_saturate: STATUS overflow flag clear after drops");
  reg_read(REG_IRQ_STATUS, value);
  check(value[2], "log_repeat_saturate: IRQ_STATUS overflow bit clear after drops");
  reg_read(REG_DROP_COUNT, value);
  model_pop_log(records);
  foreach (records[i]) begin
    longint unsigned key;
    key = longint'(records[i][47:0]);
    check(total.exists(key) && records[i][55:48] == 8'(REPEAT_FULL - 1), $sformatf(
          "log_repeat_saturate: record %s with repeat count %0d",
          tb_model_pkg::record_text(
              records[i]
          ),
          records[i][55:48]
          ));
  end
  model_ref.expected = total;
  model_ref.observations = total_observations;
  errors = model_ref.check_log(records, 64'(value), "log_repeat_saturate");
  check(records.size() == 1 && errors == 0, $sformatf(
        "log_repeat_saturate: %0d records, %0d differences from the model", records.size(), errors
        ));

  // A clear starts the count again
  model_clear_log();
  reg_expect(REG_DROP_COUNT, 32'h0, 32'hFFFF_FFFF, "DROP_COUNT after CLEAR_LOG");
  reg_read(REG_STATUS, value);
  check(!value[7], "log_repeat_saturate: STATUS overflow flag set after CLEAR_LOG");
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_UCODE, retest, 1'b0, READOUT_AFTER_RUN);
  model_check("log_repeat_saturate after clear");
endtask

// Deepest parallel memory whose first row holds more failing bits than the log has entries.
// With row 0 stuck at 1, element 1 of March C- fills the log while most of its steps are
// still to come, so a hold shows as a pause in the accesses.
task automatic hold_setup(output int memory, output int log_depth);
  int slots;
  model_setup();
  read_build(slots, log_depth);
  memory = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.serial[m] || (model_ref.width[m] << model_ref.mux_log2[m]) <= log_depth) continue;
    if (memory < 0 || model_ref.depth[m] > model_ref.depth[memory]) memory = m;
  end
  check(memory >= 0, "hold: no memory has a row of more failing bits than the log has entries");
  if (memory < 0) return;
  model_only_lanes('{memory});
  model_stuck_row(memory, 0, 1'b1);
  note($sformatf(
       "hold: memory %0d, %0d words of %0d bits, mux %0d, %0d log entries",
       memory,
       model_ref.depth[memory],
       model_ref.width[memory],
       1 << model_ref.mux_log2[memory],
       log_depth
       ));
endtask

// Start a March C- run with the hold policy and the log left unread
task automatic hold_start(input int memory, input int log_depth, input bit stream);
  model_clear_log();
  model_records.delete();
  sink.clear();
  reg_write(REG_CTRL, 32'(stream));
  sink.set_stalled();
  tb_fault_pkg::monitor_clear_all();
  model_ref.predict(int'(model_enabled_groups()), tb_model_pkg::PROGRAM_MARCH_C, 0);
  check(model_ref.observations > longint'(log_depth), $sformatf(
        "hold: %0d observations do not fill %0d entries", model_ref.observations, log_depth));
  submit_ok(run_word(model_enabled_groups(), int'(PROG_MARCH_C), 0, 1'b1));
endtask

// The log fills and the group holds until the stream is released, and nothing is dropped
task automatic test_log_hold_release();
  completion_t entry;
  logic [31:0] value;
  longint unsigned accesses;
  longint unsigned limit;
  int memory;
  int log_depth;
  hold_setup(memory, log_depth);
  if (memory < 0) return;
  reg_write(REG_HOLD_TIMEOUT, 32'hFFFF);
  hold_start(memory, log_depth, 1'b1);

  // Wait for a full log
  limit = cycle + 20000;
  do begin
    reg_read(REG_LOG_COUNT, value);
  end while (int'(value[7:0]) < log_depth && cycle < limit);
  check(int'(value[7:0]) == log_depth, $sformatf(
        "log_hold_release: LOG_COUNT %0d, never full", value[7:0]));

  // Check that the group stops and stays stopped while the log is full
  wait_cycles(50);
  accesses = tb_fault_pkg::sram_monitor[memory].access_count;
  wait_cycles(600);
  note($sformatf(
       "log_hold_release: held after %0d of %0d accesses",
       accesses,
       model_ref.group_cycles[model_ref.lane_group[memory]]
       ));
  check(accesses < model_ref.group_cycles[model_ref.lane_group[memory]], $sformatf(
        "log_hold_release: all %0d accesses made before the hold", accesses));
  check(tb_fault_pkg::sram_monitor[memory].access_count == accesses, $sformatf(
        "log_hold_release: %0d accesses with the log full",
        tb_fault_pkg::sram_monitor[memory].access_count - accesses
        ));
  reg_read(REG_STATUS, value);
  check(value[0] && !value[5] && !value[7], $sformatf(
        "log_hold_release: STATUS 0x%03h while held", value[11:0]));

  // Release the stream and compare with the model
  sink.set_ready();
  wait_completion(int'(model_run_bound(model_enabled_groups(), 0)), entry);
  check(entry.valid && entry.status == int'(ST_OK), $sformatf(
        "log_hold_release: RUN ended with %s", status_name(entry.status)));
  model_drain_stream(20000 + 8 * int'(model_ref.observations));
  model_records = sink.records;
  reg_read(REG_DROP_COUNT, value);
  model_dropped = 64'(value);
  for (int m = 0; m < NUM_MEM; m++) model_verdicts[m] = int'(mem_verdict[m]);
  model_check("log_hold_release");
  check(model_dropped == 0, $sformatf("log_hold_release: %0d observations dropped", model_dropped));
endtask

// Longest stretch between two accesses of one memory
bit access_gap_enable = 1'b0;
int access_gap_memory = 0;
longint unsigned access_gap_last = 0;
longint unsigned access_gap_longest = 0;

always @(posedge clk) begin
  if (access_gap_enable && sram_ce[access_gap_memory]) begin
    if (access_gap_last != 0 && cycle - access_gap_last > access_gap_longest) begin
      access_gap_longest = cycle - access_gap_last;
    end
    access_gap_last = cycle;
  end
end

function automatic void access_gap_start(input int memory);
  access_gap_memory = memory;
  access_gap_last = 0;
  access_gap_longest = 0;
  access_gap_enable = 1'b1;
endfunction

// The log stays full past the hold timeout, so the group goes on and drops what follows.
// The log is left unread, in the register window or on a stalled stream.
task automatic test_log_hold_timeout(input bit stream);
  completion_t entry;
  logic [31:0] value;
  longint unsigned dropped;
  int next_bit[longint unsigned];
  string tag;
  int memory;
  int log_depth;
  int timeout;
  bit distinct;
  int kept;
  tag = stream ? "log_hold_timeout_stream" : "log_hold_timeout";
  hold_setup(memory, log_depth);
  if (memory < 0) return;
  timeout = $urandom_range(40, 400);
  reg_write(REG_HOLD_TIMEOUT, 32'(timeout));
  access_gap_start(memory);
  hold_start(memory, log_depth, stream);

  // The record waiting on a stalled stream has left the log, so one more is kept
  kept = log_depth + int'(stream);
  wait_completion(int'(model_run_bound(model_enabled_groups(), 0)) + timeout, entry);
  access_gap_enable = 1'b0;
  check(entry.valid && entry.status == int'(ST_OK), $sformatf(
        "%s: RUN ended with %s", tag, status_name(entry.status)));

  // One hold of the timeout, a full log and drops for the rest
  note($sformatf(
       "%s: timeout %0d, longest gap between accesses %0d cycles", tag, timeout, access_gap_longest
       ));
  check(access_gap_longest > longint'(timeout), $sformatf(
        "%s: longest gap %0d cycles, timeout %0d", tag, access_gap_longest, timeout));
  reg_read(REG_LOG_COUNT, value);
  check(int'(value[7:0]) == log_depth, $sformatf("%s: LOG_COUNT %0d after the run", tag, value[7:0]
        ));
  reg_read(REG_STATUS, value);
  check(value[7], $sformatf("%s: STATUS overflow flag clear after drops", tag));
  reg_read(REG_IRQ_STATUS, value);
  check(value[2], $sformatf("%s: IRQ_STATUS overflow bit clear after drops", tag));

  // Every record key is distinct, so the log holds one observation per entry
  distinct = 1'b1;
  foreach (model_ref.expected[key]) if (model_ref.expected[key] != 1) distinct = 1'b0;
  reg_read(REG_DROP_COUNT, value);
  dropped = 64'(value);
  check(distinct, $sformatf("%s: the model merges records", tag));
  check(dropped == model_ref.observations - longint'(kept), $sformatf(
        "%s: DROP_COUNT %0d, expected %0d", tag, dropped, model_ref.observations - longint'(kept)));

  // Read the log and compare
  if (stream) begin
    sink.set_ready();
    model_drain_stream(20000);
    model_records = sink.records;
  end else begin
    model_pop_log(model_records);
  end
  model_dropped = dropped;
  for (int m = 0; m < NUM_MEM; m++) model_verdicts[m] = int'(mem_verdict[m]);
  model_check(tag);
  check(model_records.size() == kept, $sformatf(
        "%s: %0d records read, expected %0d", tag, model_records.size(), kept));

  // Records of one read arrive in ascending bit order and nothing leaves, so each read
  // keeps its lowest failing bits
  foreach (model_records[i]) begin
    longint unsigned read_key;
    int bit_index;
    read_key  = longint'(model_records[i][47:0]) & ~(64'hFF << 20);
    bit_index = int'(model_records[i][27:20]);
    if (!next_bit.exists(read_key)) next_bit[read_key] = 0;
    check(bit_index == next_bit[read_key], $sformatf(
          "%s: record %s follows bit %0d of its read",
          tag,
          tb_model_pkg::record_text(
              model_records[i]
          ),
          next_bit[read_key] - 1
          ));
    next_bit[read_key] = bit_index + 1;
  end
endtask

// After the hold times out, pops make space, and the reads that fail later fill it again
task automatic test_log_hold_space();
  completion_t entry;
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  longint unsigned limit;
  int memory;
  int log_depth;
  int popped;
  bit later;
  hold_setup(memory, log_depth);
  if (memory < 0) return;
  reg_write(REG_HOLD_TIMEOUT, 32'($urandom_range(40, 200)));
  hold_start(memory, log_depth, 1'b0);

  // Wait for the first drop after the timeout
  limit = cycle + 20000;
  do begin
    reg_read(REG_DROP_COUNT, value);
  end while (value == 0 && cycle < limit);
  check(value != 0, "log_hold_space: nothing dropped after the hold timeout");

  // Pop a few records to make space
  popped = $urandom_range(4, 16);
  note($sformatf("log_hold_space: %0d dropped, popping %0d records", value, popped));
  for (int k = 0; k < popped; k++) begin
    reg_write(REG_LOG_POP, 32'h1);
    reg_read(REG_LOG_VALID, value);
    check(value[0], "log_hold_space: LOG_VALID clear with a full log");
    reg_read(REG_LOG_LO, low);
    reg_read(REG_LOG_HI, high);
    model_records.push_back({high, low});
  end

  // Finish the run and read the rest
  wait_completion(int'(model_run_bound(model_enabled_groups(), 0)) + 65536, entry);
  check(entry.valid && entry.status == int'(ST_OK), $sformatf(
        "log_hold_space: RUN ended with %s", status_name(entry.status)));
  model_pop_log(model_records);
  reg_read(REG_DROP_COUNT, value);
  model_dropped = 64'(value);
  for (int m = 0; m < NUM_MEM; m++) model_verdicts[m] = int'(mem_verdict[m]);
  model_check("log_hold_space");

  // The freed entries hold records of later elements
  later = 1'b0;
  foreach (model_records[i]) if (model_records[i][32:28] > 5'd1) later = 1'b1;
  check(later, "log_hold_space: no record of a later element was logged after the pops");
  check(model_records.size() == log_depth + popped, $sformatf(
        "log_hold_space: %0d records logged, expected %0d", model_records.size(), log_depth + popped
        ));
endtask

// Dispatch, one process per test
initial begin : run_log_readout_timing
  wait (dispatch_ready);
  if (test_name == "log_readout_timing") begin
    dispatch_count++;
    test_model_log_readout_timing();
    dispatch_done = 1'b1;
  end
end

initial begin : run_log_wordline_hold
  wait (dispatch_ready);
  if (test_name == "log_wordline_hold") begin
    dispatch_count++;
    test_model_log_wordline_hold();
    dispatch_done = 1'b1;
  end
end

initial begin : run_log_merge_pop_race
  wait (dispatch_ready);
  if (test_name == "log_merge_pop_race") begin
    dispatch_count++;
    test_model_log_merge_pop_race();
    dispatch_done = 1'b1;
  end
end

initial begin : run_log_stuck_column_overflow
  wait (dispatch_ready);
  if (test_name == "log_stuck_column_overflow") begin
    dispatch_count++;
    test_model_log_stuck_column_overflow();
    dispatch_done = 1'b1;
  end
end

initial begin : run_log_holding_registers
  wait (dispatch_ready);
  if (test_name == "log_holding_registers") begin
    dispatch_count++;
    test_log_holding_registers();
    dispatch_done = 1'b1;
  end
end

initial begin : run_log_repeat_saturate
  wait (dispatch_ready);
  if (test_name == "log_repeat_saturate") begin
    dispatch_count++;
    test_log_repeat_saturate();
    dispatch_done = 1'b1;
  end
end

initial begin : run_log_hold_release
  wait (dispatch_ready);
  if (test_name == "log_hold_release") begin
    dispatch_count++;
    test_log_hold_release();
    dispatch_done = 1'b1;
  end
end

initial begin : run_log_hold_timeout
  wait (dispatch_ready);
  if (test_name == "log_hold_timeout") begin
    dispatch_count++;
    test_log_hold_timeout(1'b0);
    dispatch_done = 1'b1;
  end
end

initial begin : run_log_hold_timeout_stream
  wait (dispatch_ready);
  if (test_name == "log_hold_timeout_stream") begin
    dispatch_count++;
    test_log_hold_timeout(1'b1);
    dispatch_done = 1'b1;
  end
end

initial begin : run_log_hold_space
  wait (dispatch_ready);
  if (test_name == "log_hold_space") begin
    dispatch_count++;
    test_log_hold_space();
    dispatch_done = 1'b1;
  end
end
