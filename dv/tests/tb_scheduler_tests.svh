// Scheduler and power budget tests

// Test time of every parallel group, fault-free, retest off
task automatic test_model_test_time();
  model_element_t elements[$];
  model_setup();
  model_run(model_parallel_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("test_time march_c", 1'b1, 1'b1);
  model_set_pause(24);
  model_program_orders(elements, 1, 0);
  elements.push_back(model_element(0, 0, 1, 0, '{7}));
  elements.push_back(model_element(0, 1, 1, 0, '{1, 7}));
  model_load_ucode(elements);
  model_run(model_parallel_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
  model_check("test_time ucode", 1'b1, 1'b1);
endtask

// Mixed depths and mux factors in fast-row and complement order
task automatic test_model_group_mix(input bit by_depth);
  model_element_t elements[$];
  int errors;
  int group;
  int deepest;
  model_setup();
  group   = -1;
  deepest = 0;
  for (int g = 0; g < NUM_GROUP; g++) begin
    int low;
    int high;
    int mux_low;
    int mux_high;
    low = 1 << 30;
    high = 0;
    mux_low = 99;
    mux_high = -1;
    for (int m = 0; m < NUM_MEM; m++) begin
      if (model_ref.lane_group[m] != g || model_ref.serial[m]) continue;
      if (model_ref.depth[m] < low) low = model_ref.depth[m];
      if (model_ref.depth[m] > high) high = model_ref.depth[m];
      if (model_ref.mux_log2[m] < mux_low) mux_low = model_ref.mux_log2[m];
      if (model_ref.mux_log2[m] > mux_high) mux_high = model_ref.mux_log2[m];
    end
    if (high == 0) continue;
    if (by_depth && high / low > deepest) begin
      deepest = high / low;
      group   = g;
    end
    if (!by_depth && high / low <= 64 && mux_high - mux_low > deepest) begin
      deepest = mux_high - mux_low;
      group   = g;
    end
  end
  note($sformatf("mix: group %0d", group));
  elements.delete();
  elements.push_back(model_element(2, 1, 1, 0, '{3}));
  elements.push_back(model_element(0, 1, 1, 0, '{1, 4}));
  elements.push_back(model_element(1, 1, 1, 0, '{2, 3}));
  elements.push_back(model_element(0, 2, 1, 0, '{1, 4}));
  elements.push_back(model_element(1, 2, 1, 0, '{2, 3}));
  elements.push_back(model_element(1, 2, 1, 0, '{5}));
  model_load_ucode(elements);
  for (int m = 0; m < NUM_MEM; m++) model_trace_enable(m, model_ref.lane_group[m] == group);
  model_run(NUM_GROUP'(1) << group, tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
  model_check(by_depth ? "group_depth_mix" : "group_mux_mix", 1'b1, 1'b1);
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.lane_group[m] != group || !model_ref.lane_enable[m]) continue;
    errors = model_check_trace(m, "f3");
    note($sformatf(
         "mix: memory %0d, %0d accesses traced, %0d out of order or repeated",
         m,
         tb_fault_pkg::sram_monitor[m].trace_address.size(),
         errors
         ));
    check(errors == 0, $sformatf("mix: memory %0d does not visit each address once in order", m));
    model_trace_enable(m, 1'b0);
  end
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

// First enabled memory of a group
function automatic int first_memory_of(input int group);
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.lane_enable[m] && model_ref.lane_group[m] == group) return m;
  end
  return -1;
endfunction

// Set the weight of a group's first memory so that the group costs the given tokens
task automatic set_group_cost(input int group, input int cost);
  int memory;
  int weight;
  memory = first_memory_of(group);
  weight = cost - (model_ref.group_cost(group) - model_ref.lane_weight[memory]);
  check(weight >= 1 && weight < (1 << WEIGHT_W), $sformatf(
        "weights: group %0d cannot cost %0d tokens", group, cost));
  model_write_lane(memory, group, 1'b1, weight);
endtask

// Start a run without waiting for it, with the log streamed
task automatic start_streamed_run(input logic [NUM_GROUP-1:0] mask, input int program_select);
  model_clear_log();
  model_records.delete();
  sink.clear();
  reg_write(REG_CTRL, 32'h1);
  sink.set_ready();
  tb_fault_pkg::monitor_clear_all();
  model_ref.predict(int'(mask), program_select, 0);
  submit_ok(run_word(mask, program_select, 0, 1'b1));
endtask

// Wait for the run to end and collect its log and verdicts
task automatic finish_streamed_run(input logic [NUM_GROUP-1:0] mask);
  completion_t entry;
  logic [31:0] value;
  wait_completion(int'(model_run_bound(mask, 0)), entry);
  check(entry.valid && entry.status == int'(ST_OK), $sformatf(
        "RUN ended with %s", status_name(entry.status)));
  model_drain_stream(20000 + 8 * int'(model_ref.observations));
  model_records = sink.records;
  reg_read(REG_DROP_COUNT, value);
  model_dropped = 64'(value);
  for (int m = 0; m < NUM_MEM; m++) model_verdicts[m] = int'(mem_verdict[m]);
endtask

// Try a locked write and expect PSLVERR, no change and the LOCKED error code
task automatic expect_locked_write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                                   input string what);
  logic [31:0] original;
  logic [31:0] value;
  logic [7:0] code;
  logic [15:0] count;
  bit error;
  reg_read(address, original);
  apb.write(address, data, error);
  reg_read(address, value);
  check(
      error && value == original, $sformatf(
      "weights: %s during the run: PSLVERR %0b, 0x%08h became 0x%08h", what, error, original, value
      ));
  take_error(code, count);
  check(code == ST_LOCKED, $sformatf("weights: %s: ERROR code 0x%02h", what, code));
endtask

// Two groups of cost 6 and 4 hold a budget of 10 while the others wait. Raising a
// running lane's weight is refused, and the tokens come back exactly, so later runs with
// other costs stay within the budget and end.
task automatic test_budget_weight_lock();
  logic [NUM_GROUP-1:0] mask;
  logic [31:0] lane_word;
  int groups[$];
  int slots;
  int log_depth;
  int peak;
  int budget;
  int total;
  int largest;
  int heavy;
  model_setup();
  read_build(slots, log_depth);
  mask = model_enabled_groups();
  for (int g = 0; g < NUM_GROUP; g++) if (mask[g] && !group_serial(g)) groups.push_back(g);
  check(groups.size() >= 2, "weights: fewer than two parallel groups");
  if (groups.size() < 2) return;

  // Weigh two parallel groups at 6 and 4 tokens against a budget of 10
  set_group_cost(groups[0], 6);
  set_group_cost(groups[1], 4);
  budget = 10;
  set_budget(budget);
  total = 0;
  for (int g = 0; g < NUM_GROUP; g++) if (mask[g]) total += model_ref.group_cost(g);
  note($sformatf(
       "weights: groups %0d and %0d cost 6 and 4, all groups %0d, budget %0d, %0d slots",
       groups[0],
       groups[1],
       total,
       budget,
       slots
       ));
  check(total > budget, $sformatf("weights: total cost %0d fits the budget", total));

  // Start a fault-free March C- run on every group
  start_streamed_run(mask, tb_model_pkg::PROGRAM_MARCH_C);

  // Raise a running lane's weight and the budget once the first group has started
  heavy = first_memory_of(groups[0]);
  while (!sram_ce[heavy]) @(posedge clk);
  note($sformatf("weights: memory %0d of group %0d is running", heavy, groups[0]));
  reg_read(REG_LANE + APB_ADDR_W'(4 * heavy), lane_word);
  lane_word[11:8] = 4'(model_ref.lane_weight[heavy] + 4);
  expect_locked_write(REG_LANE + APB_ADDR_W'(4 * heavy), lane_word, "lane weight raise");
  expect_locked_write(REG_BUDGET, 32'd1023, "budget raise");
  note("weights: lane weight and budget writes refused during the run");

  // Check the run against the model and the budget at the ports
  finish_streamed_run(mask);
  model_check("locked weights", 1'b1, 1'b1);
  check_port_budget("locked weights", budget, slots, peak);

  // Unlocked after the run: the raised weight takes the whole budget
  model_write_lane(heavy, groups[0], 1'b1, model_ref.lane_weight[heavy] + 4);
  note($sformatf("weights: group %0d now costs %0d", groups[0], model_ref.group_cost(groups[0])));
  random_faults();
  model_stall_seed = test_seed + 11;
  model_run(mask, tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM_RANDOM);
  model_check("raised weight with faults");
  check_port_budget("raised weight with faults", budget, slots, peak);

  // Restore the table weights under a budget of the largest group
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.lane_weight[m] != int'(MEM_TABLE[m].weight)) begin
      model_write_lane(m, model_ref.lane_group[m], 1'b1, int'(MEM_TABLE[m].weight));
    end
  end
  largest = 0;
  for (int g = 0; g < NUM_GROUP; g++) begin
    if (mask[g] && model_ref.group_cost(g) > largest) largest = model_ref.group_cost(g);
  end
  set_budget(largest);
  tb_fault_pkg::fault_clear();
  model_run(mask, tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check($sformatf("budget %0d", largest), 1'b1, 1'b1);
  check_port_budget($sformatf("budget %0d", largest), largest, slots, peak);
endtask

// Dispatch, one process per test
initial begin : run_test_time
  wait (dispatch_ready);
  if (test_name == "test_time") begin
    dispatch_count++;
    test_model_test_time();
    dispatch_done = 1'b1;
  end
end

initial begin : run_group_depth_mix
  wait (dispatch_ready);
  if (test_name == "group_depth_mix") begin
    dispatch_count++;
    test_model_group_mix(1'b1);
    dispatch_done = 1'b1;
  end
end

initial begin : run_group_mux_mix
  wait (dispatch_ready);
  if (test_name == "group_mux_mix") begin
    dispatch_count++;
    test_model_group_mix(1'b0);
    dispatch_done = 1'b1;
  end
end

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

initial begin : run_budget_weight_lock
  wait (dispatch_ready);
  if (test_name == "budget_weight_lock") begin
    dispatch_count++;
    test_budget_weight_lock();
    dispatch_done = 1'b1;
  end
end
