// Slot, retest and fail-log corner tests

localparam int REPEAT_FULL = 256;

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

// Build fields of the block
task automatic read_build(output int slots, output int log_depth);
  logic [31:0] value;
  reg_read(REG_BUILD, value);
  slots = int'(value[11:8]);
  log_depth = int'(value[22:16]);
endtask

task automatic set_budget(input int budget);
  reg_write(REG_BUDGET, 32'(budget));
  model_ref.budget = budget;
endtask

// First and last SRAM access of each group of the last run
function automatic void group_spans(output bit active[NUM_GROUP],
                                    output longint unsigned first[NUM_GROUP],
                                    output longint unsigned last[NUM_GROUP]);
  for (int g = 0; g < NUM_GROUP; g++) begin
    active[g] = 1'b0;
    first[g]  = 0;
    last[g]   = 0;
  end
  for (int m = 0; m < NUM_MEM; m++) begin
    tb_fault_pkg::tb_sram_monitor monitor;
    int group;
    if (!model_ref.lane_enable[m]) continue;
    group = model_ref.lane_group[m];
    if (!model_ref.group_in_run[group]) continue;
    monitor = tb_fault_pkg::sram_monitor[m];
    if (monitor.access_count == 0) continue;
    if (!active[group] || monitor.first_cycle < first[group]) first[group] = monitor.first_cycle;
    if (!active[group] || monitor.last_cycle > last[group]) last[group] = monitor.last_cycle;
    active[group] = 1'b1;
  end
endfunction

// Tokens and groups seen at once at the SRAM ports. A group holds its tokens at least from
// its first access to its last, so the sum over those spans must stay within the budget.
task automatic check_port_budget(input string tag, input int budget, input int slots,
                                 output int peak_groups);
  bit active[NUM_GROUP];
  longint unsigned first[NUM_GROUP];
  longint unsigned last[NUM_GROUP];
  int peak_cost;
  group_spans(active, first, last);
  peak_cost   = 0;
  peak_groups = 0;
  for (int g = 0; g < NUM_GROUP; g++) begin
    int cost;
    int count;
    if (!active[g]) continue;
    cost  = 0;
    count = 0;
    for (int h = 0; h < NUM_GROUP; h++) begin
      if (active[h] && first[h] <= first[g] && last[h] >= first[g]) begin
        cost += model_ref.group_cost(h);
        count++;
      end
    end
    if (cost > peak_cost) peak_cost = cost;
    if (count > peak_groups) peak_groups = count;
  end
  note($sformatf(
       "%s: at most %0d groups and %0d tokens at once, budget %0d, %0d slots",
       tag,
       peak_groups,
       peak_cost,
       budget,
       slots
       ));
  check(peak_cost <= budget, $sformatf(
        "%s: groups of %0d tokens ran at once over a budget of %0d", tag, peak_cost, budget));
  check(peak_groups <= slots, $sformatf(
        "%s: %0d groups ran at once with %0d slots", tag, peak_groups, slots));
endtask

// Random stuck-at and transition cells, one of each per memory
function automatic void random_faults();
  for (int m = 0; m < NUM_MEM; m++) begin
    model_stuck(m, $urandom_range(model_ref.depth[m] - 1), $urandom_range(model_ref.width[m] - 1),
                1'($urandom));
    if (model_ref.serial[m]) continue;
    tb_fault_pkg::fault_add(tb_fault_pkg::fault_cell(
                            tb_fault_pkg::FAULT_TRANSITION,
                            m,
                            $urandom_range(
                                model_ref.depth[m] - 1
                            ),
                            $urandom_range(
                                model_ref.width[m] - 1
                            ),
                            1'($urandom)
                            ));
  end
endfunction

// Every group at once under a budget of the first eight groups. The first group to end
// returns one token, which the weight-2 group cannot use, so a later weight-1 group passes it.
task automatic test_admit_budget_eight();
  bit active[NUM_GROUP];
  longint unsigned first[NUM_GROUP];
  longint unsigned last[NUM_GROUP];
  logic [NUM_GROUP-1:0] mask;
  int slots;
  int log_depth;
  int budget;
  int started;
  int heavy;
  int light;
  int peak;
  model_setup();
  read_build(slots, log_depth);
  mask = model_enabled_groups();

  // Find the budget and the groups left waiting
  budget = 0;
  started = 0;
  heavy = -1;
  light = -1;
  for (int g = 0; g < NUM_GROUP; g++) begin
    if (!mask[g]) continue;
    if (started < slots) begin
      budget += model_ref.group_cost(g);
      started++;
    end else if (heavy < 0 && model_ref.group_cost(g) > 1) begin
      heavy = g;
    end else if (heavy >= 0 && light < 0 && model_ref.group_cost(g) == 1) begin
      light = g;
    end
  end
  check(slots == 8 && started == slots && heavy >= 0 && light >= 0, $sformatf(
        "admit_budget_eight: %0d slots, %0d groups started, waiting groups %0d and %0d",
        slots,
        started,
        heavy,
        light
        ));
  if (heavy < 0 || light < 0) return;
  note($sformatf(
       "admit_budget_eight: budget %0d, group %0d of cost %0d waits, group %0d passes",
       budget,
       heavy,
       model_ref.group_cost(
           heavy
       ),
       light
       ));
  set_budget(budget);

  // Run fault-free with the test time
  model_run(mask, tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("admit_budget_eight fault-free", 1'b1, 1'b1);
  check_port_budget("admit_budget_eight fault-free", budget, slots, peak);
  check(peak == slots, $sformatf(
        "admit_budget_eight: only %0d groups ran at once, %0d slots", peak, slots));
  group_spans(active, first, last);
  note($sformatf(
       "admit_budget_eight: group %0d starts at %0d, group %0d at %0d",
       light,
       first[light],
       heavy,
       first[heavy]
       ));
  check(first[light] < first[heavy], $sformatf(
        "admit_budget_eight: group %0d started before group %0d", heavy, light));

  // Run with faults in every memory
  random_faults();
  model_stall_seed = test_seed + 3;
  model_run(mask, tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM_RANDOM);
  model_check("admit_budget_eight faults");
  check_port_budget("admit_budget_eight faults", budget, slots, peak);
endtask

// Random weights and budgets that leave groups waiting for tokens
task automatic test_admit_budget_random();
  logic [NUM_GROUP-1:0] mask;
  int slots;
  int log_depth;
  int peak;
  model_setup();
  read_build(slots, log_depth);
  for (int round = 0; round < 3; round++) begin
    int largest;
    int total;
    int budget;
    int program_select;
    string tag;

    // Draw weights and a budget below the total cost
    for (int m = 0; m < NUM_MEM; m++) begin
      model_write_lane(m, int'(MEM_TABLE[m].group), 1'b1, $urandom_range(1, 4));
    end
    mask = model_enabled_groups();
    largest = 0;
    total = 0;
    for (int g = 0; g < NUM_GROUP; g++) begin
      if (!mask[g]) continue;
      total += model_ref.group_cost(g);
      if (model_ref.group_cost(g) > largest) largest = model_ref.group_cost(g);
    end
    budget = $urandom_range(largest, total > largest ? total - 1 : total);
    set_budget(budget);
    program_select = round == 2 ? tb_model_pkg::PROGRAM_DIAG_RS : tb_model_pkg::PROGRAM_MARCH_C;
    tag = $sformatf("admit_budget_random round %0d", round);
    note($sformatf("%s: costs up to %0d, total %0d, budget %0d", tag, largest, total, budget));

    // Fault-free first, with the test time, then with faults
    tb_fault_pkg::fault_clear();
    if (round > 0) random_faults();
    model_run(mask, program_select, 0, 1'($urandom), READOUT_STREAM);
    model_check(tag, 1'b1, round == 0);
    check_port_budget(tag, budget, slots, peak);
  end
endtask

// Count the predicted records of one retest class
function automatic int class_records(input int retest_class);
  int count;
  count = 0;
  foreach (model_ref.expected[key]) if (int'(key[46:45]) == retest_class) count++;
  return count;
endfunction

// Intermittent cells under retest: each fails the read and passes a retest for a seed that
// the model picks, next to stuck cells in the same word
task automatic test_retest_intermittent();
  int memories[$];
  int serial_memories[$];
  int retest;
  bit found;
  int draw;
  model_setup();
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.serial[m]) serial_memories.push_back(m);
    else if (model_ref.depth[m] <= 64 && model_ref.width[m] > 1) memories.push_back(m);
  end
  retest = $urandom_range(1, 7);
  note($sformatf("retest_intermittent: %0d parallel memories, retest %0d", memories.size(), retest
       ));
  model_only_lanes(memories);

  // Pick intermittent seeds for which the model expects an intermittent record
  found = 1'b0;
  for (draw = 0; draw < 200 && !found; draw++) begin
    tb_fault_pkg::fault_clear();
    foreach (memories[i]) begin
      model_fault_t fault;
      int memory;
      int address;
      int victim;
      memory = memories[i];
      address = $urandom_range(model_ref.depth[memory] - 1);
      victim = $urandom_range(model_ref.width[memory] - 1);
      fault = tb_fault_pkg::fault_cell(tb_fault_pkg::FAULT_INTERMITTENT, memory, address, victim,
                                       1'($urandom));
      fault.probability = $urandom_range(16000, 40000);
      fault.seed = $urandom;
      tb_fault_pkg::fault_add(fault);
      model_stuck(memory, address, (victim + 1) % model_ref.width[memory], 1'($urandom));
    end
    model_ref.predict(int'(model_enabled_groups()), tb_model_pkg::PROGRAM_MARCH_C, retest);
    found = class_records(tb_model_pkg::CLASS_INTERMITTENT) > 0;
  end
  check(found, "retest_intermittent: no draw gives an intermittent record in the model");
  note($sformatf(
       "retest_intermittent: draw %0d expects %0d intermittent, %0d stable, %0d retest-only",
       draw,
       class_records(
           tb_model_pkg::CLASS_INTERMITTENT
       ),
       class_records(
           tb_model_pkg::CLASS_STABLE
       ),
       class_records(
           tb_model_pkg::CLASS_RETEST_ONLY
       )
       ));

  // March C- and DiagRSMarch on the parallel memories
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, retest, 1'b1, READOUT_STREAM);
  model_check("retest_intermittent march_c");
  check(class_records(tb_model_pkg::CLASS_INTERMITTENT) > 0,
        "retest_intermittent: the run left no intermittent record in the model");
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_DIAG_RS, retest, 1'b1, READOUT_STREAM);
  model_check("retest_intermittent diag_rs");
  note($sformatf(
       "retest_intermittent diag_rs: %0d intermittent records",
       class_records(
           tb_model_pkg::CLASS_INTERMITTENT
       )
       ));

  // The same on the serial memories
  if (serial_memories.size() == 0) return;
  tb_fault_pkg::fault_clear();
  model_only_lanes(serial_memories);
  foreach (serial_memories[i]) begin
    model_fault_t fault;
    int memory;
    memory = serial_memories[i];
    fault = tb_fault_pkg::fault_cell(tb_fault_pkg::FAULT_INTERMITTENT, memory, 1,
                                     model_ref.width[memory] / 2, 1'b0);
    fault.probability = 24000;
    fault.seed = $urandom;
    tb_fault_pkg::fault_add(fault);
  end
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, retest, 1'b1, READOUT_STREAM);
  model_check("retest_intermittent serial");
  note($sformatf(
       "retest_intermittent serial: %0d intermittent records",
       class_records(
           tb_model_pkg::CLASS_INTERMITTENT
       )
       ));
endtask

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

initial begin : run_admit_budget_eight
  wait (dispatch_ready);
  if (test_name == "admit_budget_eight") begin
    dispatch_count++;
    test_admit_budget_eight();
    dispatch_done = 1'b1;
  end
end

initial begin : run_admit_budget_random
  wait (dispatch_ready);
  if (test_name == "admit_budget_random") begin
    dispatch_count++;
    test_admit_budget_random();
    dispatch_done = 1'b1;
  end
end

initial begin : run_retest_intermittent
  wait (dispatch_ready);
  if (test_name == "retest_intermittent") begin
    dispatch_count++;
    test_retest_intermittent();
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
