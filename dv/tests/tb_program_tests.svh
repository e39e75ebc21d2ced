// Program and sequencer tests

// Run both built-in programs on every parallel memory without faults
task automatic test_model_march_c_clean();
  model_setup();
  model_run(model_parallel_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("march_c_clean", 1'b1, 1'b1);
  model_run(model_parallel_groups(), tb_model_pkg::PROGRAM_DIAG_RS, 0, 1'b1, READOUT_STREAM);
  model_check("diag_rs_clean", 1'b1, 1'b1);
endtask

// Random single faults in every parallel memory under both built-in programs
task automatic test_model_march_faults();
  model_setup();
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.serial[m]) continue;
    model_stuck(m, $urandom_range(model_ref.depth[m] - 1), $urandom_range(model_ref.width[m] - 1),
                1'($urandom));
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
  model_run(model_parallel_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("march_c_faults");
  model_run(model_parallel_groups(), tb_model_pkg::PROGRAM_DIAG_RS, 0, 1'b1, READOUT_STREAM);
  model_check("diag_rs_faults");
endtask

// Microcode with every order, scheme and background, double reads and pauses
task automatic test_model_ucode_orders();
  model_element_t elements[$];
  model_setup();
  model_set_pause(40);
  for (int background = 0; background < 5; background++) begin
    model_program_orders(elements, background, background == 4 ? $urandom_range(3) : 0);
    elements.push_back(model_element(0, 0, background, elements[0].select, '{7}));
    elements.push_back(model_element(1, 2, background, elements[0].select, '{5, 7, 3}));
    model_load_ucode(elements);
    tb_fault_pkg::fault_clear();
    for (int m = 0; m < NUM_MEM; m++) begin
      if (model_ref.serial[m]) continue;
      model_stuck(m, $urandom_range(model_ref.depth[m] - 1), $urandom_range(model_ref.width[m] - 1),
                  1'($urandom));
      if (model_ref.width[m] > 1) begin
        tb_fault_pkg::fault_add(tb_fault_pkg::fault_cell(
                                tb_fault_pkg::FAULT_DECEPTIVE_READ,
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
    end
    model_run(model_parallel_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
    model_check($sformatf("ucode_orders background %0d", background), 1'b1, 1'b0);
  end
endtask

// Either order with every scheme, next to up and down complement elements
task automatic test_ucode_either_orders();
  model_element_t elements[$];
  model_setup();
  model_set_pause(16);
  elements.push_back(model_element(2, 2, 1, 0, '{3}));
  elements.push_back(model_element(2, 0, 1, 0, '{1, 4}));
  elements.push_back(model_element(2, 1, 1, 0, '{6, 3}));
  elements.push_back(model_element(2, 2, 1, 0, '{5, 7, 4}));
  elements.push_back(model_element(1, 2, 1, 0, '{2, 3}));
  elements.push_back(model_element(0, 2, 1, 0, '{5}));
  model_load_ucode(elements);
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.serial[m]) continue;
    model_stuck(m, $urandom_range(model_ref.depth[m] - 1), $urandom_range(model_ref.width[m] - 1),
                1'($urandom));
  end
  model_run(model_parallel_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
  model_check("ucode_either_orders", 1'b1, 1'b0);
endtask

// A pause among other operations at the end and at the start of a step. The address must
// still move on after the pause, so a fault-free run passes with the model's time.
task automatic test_pause_step_advance();
  model_element_t elements[$];
  model_setup();
  model_set_pause(5);
  for (int scheme = 0; scheme < 3; scheme++) begin
    elements.delete();
    elements.push_back(model_element(0, scheme, 0, 0, '{3}));
    elements.push_back(model_element(0, scheme, 0, 0, '{1, 4, 7}));
    elements.push_back(model_element(1, scheme, 0, 0, '{7, 2, 3}));
    elements.push_back(model_element(0, scheme, 0, 0, '{7, 1, 7}));
    model_load_ucode(elements);
    tb_fault_pkg::fault_clear();
    note($sformatf("scheme %0d fault-free", scheme));
    model_run(model_parallel_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
    model_check($sformatf("pause_step_advance scheme %0d fault-free", scheme), 1'b1, 1'b1);

    // Catch one stuck cell past the first address of each memory
    for (int m = 0; m < NUM_MEM; m++) begin
      if (model_ref.serial[m]) continue;
      model_stuck(m, 1 + $urandom_range(model_ref.depth[m] - 2), $urandom_range(
                  model_ref.width[m] - 1), 1'($urandom));
    end
    note($sformatf("scheme %0d with stuck cells", scheme));
    model_run(model_parallel_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
    model_check($sformatf("pause_step_advance scheme %0d stuck cells", scheme), 1'b1, 1'b0);
  end
endtask

// The written word of every background matches the physical pattern
task automatic test_model_background_pattern();
  model_element_t elements[$];
  int memories[$];
  model_setup();
  for (int m = 0; m < NUM_MEM; m++) begin
    if (!model_ref.serial[m] && model_ref.mux_log2[m] > 0) memories.push_back(m);
  end
  model_only_lanes(memories);
  for (int background = 0; background < 5; background++) begin
    for (
        int select = 0; select < (background == 4 ? 8 : 1); select += (background == 4 ? 3 : 1)
    ) begin
      elements.delete();
      elements.push_back(model_element(0, 0, background, select, '{3}));
      elements.push_back(model_element(0, 1, background, select, '{1, 4}));
      elements.push_back(model_element(1, 2, background, select, '{2, 3, 1}));
      model_load_ucode(elements);
      foreach (memories[i]) tb_fault_pkg::pattern_check(memories[i], 1'b1, background, select);
      model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
      model_check($sformatf("background %0d select %0d", background, select));
      foreach (memories[i]) begin
        tb_fault_pkg::tb_sram_monitor monitor;
        monitor = tb_fault_pkg::sram_monitor[memories[i]];
        check(
            monitor.pattern_writes == 3 * model_ref.depth[memories[i]] && monitor.pattern_errors == 0,
            $sformatf(
            "pattern: memory %0d background %0d: %0d writes, %0d off pattern %s",
            memories[i],
            background,
            monitor.pattern_writes,
            monitor.pattern_errors,
            monitor.pattern_first_error
            ));
        tb_fault_pkg::pattern_check(memories[i], 1'b0, 0, 0);
      end
    end
  end
endtask

// A double read at the last address of a down element
task automatic test_model_dr_last_down();
  model_element_t elements[$];
  int memories[$];
  model_setup();
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.serial[m]) continue;
    memories.push_back(m);
    tb_fault_pkg::fault_add(tb_fault_pkg::fault_cell(
                            tb_fault_pkg::FAULT_DECEPTIVE_READ, m, 0, 0, 1'b0));
    model_stuck(m, 0, model_ref.width[m] - 1, 1'b1);
  end
  model_only_lanes(memories);
  elements.delete();
  elements.push_back(model_element(2, 0, 0, 0, '{3}));
  elements.push_back(model_element(1, 0, 0, 0, '{5, 4}));
  elements.push_back(model_element(1, 2, 0, 0, '{6}));
  elements.push_back(model_element(1, 1, 0, 0, '{6, 3}));
  elements.push_back(model_element(1, 0, 0, 0, '{5}));
  model_load_ucode(elements);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
  model_check("dr_last_down");
endtask

// DRDF and intra-word read disturb: DiagRSMarch finds them, March C- does not
task automatic test_model_intra_word_faults();
  int memories[$];
  model_setup();
  for (int m = 0; m < NUM_MEM; m++) begin
    model_fault_t fault;
    int victim;
    int aggressor;
    if (model_ref.serial[m] || model_ref.width[m] < 4) continue;
    memories.push_back(m);
    victim = $urandom_range(model_ref.width[m] - 1);
    aggressor = (victim + 1 + $urandom_range(model_ref.width[m] - 2)) % model_ref.width[m];
    case (memories.size() % 3)
      0: begin
        fault = tb_fault_pkg::fault_cell(
            tb_fault_pkg::FAULT_DECEPTIVE_READ,
            m,
            $urandom_range(
                model_ref.depth[m] - 1
            ),
            victim,
            1'($urandom)
        );
      end
      1: begin
        fault = tb_fault_pkg::fault_coupling(
            tb_fault_pkg::FAULT_CF_READ_DISTURB,
            m,
            5 % model_ref.depth[m],
            aggressor,
            1'b0,
            5 % model_ref.depth[m],
            victim,
            1'b0
        );
      end
      default: begin
        fault = tb_fault_pkg::fault_coupling(tb_fault_pkg::FAULT_CF_READ_DISTURB, m, 2, aggressor,
                                             1'b0, 2, victim, 1'b1);
      end
    endcase
    tb_fault_pkg::fault_add(fault);
  end
  model_only_lanes(memories);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("intra-word march_c");
  check(model_ref.observations == 0, "intra-word: March C- was expected to miss every fault");
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_DIAG_RS, 0, 1'b1, READOUT_STREAM);
  model_check("intra-word diag_rs");
  foreach (memories[i]) begin
    check(model_ref.failed[memories[i]], $sformatf(
          "intra-word: DiagRSMarch misses the fault of memory %0d in the model", memories[i]));
  end
endtask

// Dispatch, one process per test
initial begin : run_march_c_clean
  wait (dispatch_ready);
  if (test_name == "march_c_clean") begin
    dispatch_count++;
    test_model_march_c_clean();
    dispatch_done = 1'b1;
  end
end

initial begin : run_march_faults
  wait (dispatch_ready);
  if (test_name == "march_faults") begin
    dispatch_count++;
    test_model_march_faults();
    dispatch_done = 1'b1;
  end
end

initial begin : run_ucode_orders
  wait (dispatch_ready);
  if (test_name == "ucode_orders") begin
    dispatch_count++;
    test_model_ucode_orders();
    dispatch_done = 1'b1;
  end
end

initial begin : run_ucode_either_orders
  wait (dispatch_ready);
  if (test_name == "ucode_either_orders") begin
    dispatch_count++;
    test_ucode_either_orders();
    dispatch_done = 1'b1;
  end
end

initial begin : run_pause_step_advance
  wait (dispatch_ready);
  if (test_name == "pause_step_advance") begin
    dispatch_count++;
    test_pause_step_advance();
    dispatch_done = 1'b1;
  end
end

initial begin : run_background_pattern
  wait (dispatch_ready);
  if (test_name == "background_pattern") begin
    dispatch_count++;
    test_model_background_pattern();
    dispatch_done = 1'b1;
  end
end

initial begin : run_dr_last_down
  wait (dispatch_ready);
  if (test_name == "dr_last_down") begin
    dispatch_count++;
    test_model_dr_last_down();
    dispatch_done = 1'b1;
  end
end

initial begin : run_intra_word_faults
  wait (dispatch_ready);
  if (test_name == "intra_word_faults") begin
    dispatch_count++;
    test_model_intra_word_faults();
    dispatch_done = 1'b1;
  end
end
