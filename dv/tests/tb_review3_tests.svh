// Token budget with locked lane weights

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
        "f13: group %0d cannot cost %0d tokens", group, cost));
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
  check(error && value == original, $sformatf(
        "f13: %s during the run: PSLVERR %0b, 0x%08h became 0x%08h", what, error, original, value));
  take_error(code, count);
  check(code == ST_LOCKED, $sformatf("f13: %s: ERROR code 0x%02h", what, code));
endtask

// F13: two groups of cost 6 and 4 hold a budget of 10 while the others wait. Raising a
// running lane's weight is refused, and the tokens come back exactly, so later runs with
// other costs stay within the budget and end.
task automatic test_f13_weight_budget();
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
  check(groups.size() >= 2, "f13: fewer than two parallel groups");
  if (groups.size() < 2) return;

  // Weigh two parallel groups at 6 and 4 tokens against a budget of 10
  set_group_cost(groups[0], 6);
  set_group_cost(groups[1], 4);
  budget = 10;
  set_budget(budget);
  total = 0;
  for (int g = 0; g < NUM_GROUP; g++) if (mask[g]) total += model_ref.group_cost(g);
  note($sformatf(
       "f13: groups %0d and %0d cost 6 and 4, all groups %0d, budget %0d, %0d slots",
       groups[0],
       groups[1],
       total,
       budget,
       slots
       ));
  check(total > budget, $sformatf("f13: total cost %0d fits the budget", total));

  // Start a fault-free March C- run on every group
  start_streamed_run(mask, tb_model_pkg::PROGRAM_MARCH_C);

  // Raise a running lane's weight and the budget once the first group has started
  heavy = first_memory_of(groups[0]);
  while (!sram_ce[heavy]) @(posedge clk);
  note($sformatf("f13: memory %0d of group %0d is running", heavy, groups[0]));
  reg_read(REG_LANE + APB_ADDR_W'(4 * heavy), lane_word);
  lane_word[11:8] = 4'(model_ref.lane_weight[heavy] + 4);
  expect_locked_write(REG_LANE + APB_ADDR_W'(4 * heavy), lane_word, "lane weight raise");
  expect_locked_write(REG_BUDGET, 32'd1023, "budget raise");
  note("f13: lane weight and budget writes refused during the run");

  // Check the run against the model and the budget at the ports
  finish_streamed_run(mask);
  model_check("f13 locked weights", 1'b1, 1'b1);
  check_port_budget("f13 locked weights", budget, slots, peak);

  // Unlocked after the run: the raised weight takes the whole budget
  model_write_lane(heavy, groups[0], 1'b1, model_ref.lane_weight[heavy] + 4);
  note($sformatf("f13: group %0d now costs %0d", groups[0], model_ref.group_cost(groups[0])));
  random_faults();
  model_stall_seed = test_seed + 11;
  model_run(mask, tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM_RANDOM);
  model_check("f13 raised weight with faults");
  check_port_budget("f13 raised weight with faults", budget, slots, peak);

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
  model_check($sformatf("f13 budget %0d", largest), 1'b1, 1'b1);
  check_port_budget($sformatf("f13 budget %0d", largest), largest, slots, peak);
endtask

initial begin : run_f13_weight_budget
  wait (dispatch_ready);
  if (test_name == "f13_weight_budget") begin
    dispatch_count++;
    test_f13_weight_budget();
    dispatch_done = 1'b1;
  end
end
