// Retest tests

// A cell that fails only on retest, beside a stable failure in the same word
task automatic test_model_retest_only();
  int memory;
  int unsigned seed;
  bit found;
  model_setup();
  memory = -1;
  for (int m = 0; m < NUM_MEM; m++) if (!model_ref.serial[m] && memory < 0) memory = m;
  model_only_lanes('{memory});

  // Pick an intermittent seed for which the model expects a retest-only record
  found = 1'b0;
  for (seed = test_seed; seed < test_seed + 200 && !found; seed++) begin
    model_fault_t fault;
    tb_fault_pkg::fault_clear();
    model_stuck(memory, 3, 0, 1'b1);
    fault = tb_fault_pkg::fault_cell(tb_fault_pkg::FAULT_INTERMITTENT, memory, 3, 1, 1'b0);
    fault.probability = 24000;
    fault.seed = seed * 32'h2545_f491;
    tb_fault_pkg::fault_add(fault);
    model_ref.predict(int'(model_enabled_groups()), tb_model_pkg::PROGRAM_MARCH_C, 3);
    foreach (model_ref.expected[key]) if (key[46:45] == 2'd3) found = 1'b1;
  end
  check(found, "retest_only: no intermittent seed gives a retest-only record");
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 3, 1'b1, READOUT_STREAM);
  model_check("retest_only");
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

// Dispatch, one process per test
initial begin : run_retest_only
  wait (dispatch_ready);
  if (test_name == "retest_only") begin
    dispatch_count++;
    test_model_retest_only();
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
