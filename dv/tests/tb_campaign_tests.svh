// Diagnosis and repair campaigns

// Draw a fault of one kind on one memory
function automatic model_fault_t model_random_fault(input int memory, input int kind_number,
                                                    input int retention_cycles);
  model_fault_t fault;
  tb_fault_pkg::fault_kind_e kind;
  int depth;
  int width;
  int address;
  int bit_index;
  depth = model_ref.depth[memory];
  width = model_ref.width[memory];
  kind = tb_fault_pkg::fault_kind_e'(kind_number);
  address = $urandom_range(depth - 1);
  bit_index = $urandom_range(width - 1);
  fault = tb_fault_pkg::fault_cell(kind, memory, address, bit_index, 1'($urandom));
  case (kind)
    tb_fault_pkg::FAULT_ADDRESS_MAP, tb_fault_pkg::FAULT_ADDRESS_ALSO: begin
      fault.target_address = (address + 1 + $urandom_range(depth - 2)) % depth;
    end
    tb_fault_pkg::FAULT_RETENTION: fault.cycles = retention_cycles;
    tb_fault_pkg::FAULT_INTERMITTENT: begin
      fault.probability = 6000 + $urandom_range(40000);
      fault.seed = $urandom();
    end
    default: ;
  endcase

  // Place the aggressor in the same word or in another one, on either side
  if (tb_fault_pkg::fault_is_coupling(kind)) begin
    if ($urandom_range(1) == 0 && width > 1) begin
      fault.aggressor_address = address;
      fault.aggressor_bit = (bit_index + 1 + $urandom_range(width - 2)) % width;
    end else begin
      fault.aggressor_address = (address + 1 + $urandom_range(depth - 2)) % depth;
      fault.aggressor_bit = $urandom_range(width - 1);
    end
    fault.aggressor_value = 1'($urandom);
    fault.aggressor_write = 1'($urandom);
    fault.aggressor_any   = 1'($urandom);
  end
  return fault;
endfunction

// Random march with one background whose reads always expect what was written
function automatic void model_random_program(ref model_element_t elements[$]);
  int background;
  int select;
  bit data;
  background = $urandom_range(4);
  select = background == 4 ? $urandom_range(3) : 0;
  elements.delete();
  elements.push_back(model_element(2, $urandom_range(2), background, select, '{3}));
  data = 1'b0;
  for (int e = 0; e < 4; e++) begin
    int ops[$];
    int count;
    count = 1 + $urandom_range(4);
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(
          5
      ))
        0, 1: ops.push_back(data ? 2 : 1);
        2: ops.push_back(data ? 6 : 5);
        default: begin
          data = !data;
          ops.push_back(data ? 4 : 3);
        end
      endcase
    end
    elements.push_back(model_element($urandom_range(2), $urandom_range(2), background, select, ops
                       ));
  end
  elements.push_back(model_element(1, $urandom_range(2), background, select, '{data ? 6 : 5}));
endfunction

function automatic void model_pause_program(ref model_element_t elements[$]);
  elements.delete();
  elements.push_back(model_element(0, 0, 0, 0, '{3}));
  elements.push_back(model_element(0, 0, 0, 0, '{7}));
  elements.push_back(model_element(0, 0, 0, 0, '{1, 4}));
  elements.push_back(model_element(0, 0, 0, 0, '{7}));
  elements.push_back(model_element(1, 0, 0, 0, '{2}));
endfunction

function automatic bit model_uses_retention(input model_fault_t faults[$]);
  foreach (faults[f]) if (faults[f].kind == tb_fault_pkg::FAULT_RETENTION) return 1'b1;
  return 1'b0;
endfunction

// At least 2,000 single and double fault injections on the parallel memories
task automatic test_model_diagnosis_campaign();
  localparam int RETENTION_PAUSE = 2000;
  int target;
  int total;
  int matched;
  int run;
  int memories[$];
  model_fault_t pending[int][$];
  model_element_t elements[$];
  int kind_total[tb_fault_pkg::FAULT_KIND_COUNT];
  int kind_matched[tb_fault_pkg::FAULT_KIND_COUNT];

  model_setup();
  if (!$value$plusargs("INJECTIONS=%d", target)) target = 2000;
  for (int m = 0; m < NUM_MEM; m++) if (!model_ref.serial[m]) memories.push_back(m);
  model_only_lanes(memories);
  model_set_pause(RETENTION_PAUSE);
  for (int k = 0; k < tb_fault_pkg::FAULT_KIND_COUNT; k++) begin
    kind_total[k]   = 0;
    kind_matched[k] = 0;
  end
  total   = 0;
  matched = 0;

  for (run = 0; total < target; run++) begin
    int program_select;
    int retest;
    bit pause_run;
    model_fault_t injected[int][$];
    model_fault_t reversed[int][$];

    // Choose the program of this run
    pause_run = run % 4 == 3;
    retest = (run % 5 == 4) ? 1 + $urandom_range(2) : 0;
    case (run % 4)
      0: program_select = tb_model_pkg::PROGRAM_DIAG_RS;
      1: program_select = tb_model_pkg::PROGRAM_MARCH_C;
      2: begin
        program_select = tb_model_pkg::PROGRAM_UCODE;
        model_random_program(elements);
        model_load_ucode(elements);
      end
      default: begin
        program_select = tb_model_pkg::PROGRAM_UCODE;
        model_pause_program(elements);
        model_load_ucode(elements);
      end
    endcase

    // Inject one case per memory, and repeat last run's double faults in the other order
    tb_fault_pkg::fault_clear();
    foreach (memories[i]) begin
      int m;
      m = memories[i];
      if (pending.exists(m) && (pause_run || !model_uses_retention(pending[m]))) begin
        injected[m] = pending[m];
      end else begin
        int faults;
        faults = ($urandom_range(2) == 0) ? 2 : 1;
        for (int f = 0; f < faults; f++) begin
          int kind;
          do
          kind = $urandom_range(tb_fault_pkg::FAULT_KIND_COUNT - 1);
          while (kind == int'(tb_fault_pkg::FAULT_RETENTION) && !pause_run);
          injected[m].push_back(model_random_fault(m, kind, RETENTION_PAUSE / 2));
        end
        if (faults == 2) reversed[m] = '{injected[m][1], injected[m][0]};
      end
      foreach (injected[m][f]) tb_fault_pkg::fault_add(injected[m][f]);
    end
    pending = reversed;

    model_run(model_enabled_groups(), program_select, retest, 1'b1, READOUT_STREAM);
    void'(model_ref.check_log(
        model_records, model_dropped, $sformatf("diagnosis run %0d", run), 4
    ));

    // Score each injection by its memory's records and pass/fail flag
    foreach (memories[i]) begin
      int m;
      string difference;
      int errors;
      m = memories[i];
      errors = model_ref.check_memory(model_records, m, difference);
      if (mem_fail[m] != model_ref.failed[m]) begin
        errors++;
        difference = {
          difference,
          $sformatf("\n    pass/fail flag %0d, model %0d", mem_fail[m], model_ref.failed[m])
        };
      end
      total++;
      foreach (injected[m][f]) kind_total[int'(injected[m][f].kind)]++;
      if (errors == 0) begin
        matched++;
        foreach (injected[m][f]) kind_matched[int'(injected[m][f].kind)]++;
      end else begin
        string faults;
        faults = "";
        foreach (injected[m][f])
        faults = {faults, " ", tb_fault_pkg::fault_describe(injected[m][f])};
        $display("diagnosis miss: run %0d program %0d retest %0d memory %0d faults%s%s", run,
                 program_select, retest, m, faults, difference);
      end
    end
    if (run % 5 == 4)
      note($sformatf("diagnosis: %0d runs, %0d of %0d match", run + 1, matched, total));
  end

  for (int k = 0; k < tb_fault_pkg::FAULT_KIND_COUNT; k++) begin
    $display("diagnosis: %-14s %0d of %0d injections match", tb_fault_pkg::fault_kind_name(
             tb_fault_pkg::fault_kind_e'(k)), kind_matched[k], kind_total[k]);
  end
  $display("diagnosis: %0d of %0d match (%0.2f%%), target 98%%", matched, total,
           100.0 * matched / total);
  check(total >= target, "diagnosis: fewer injections than the target");
  check(100 * matched >= 98 * total, "diagnosis: match rate below 98%");
endtask

// Random fail maps of stuck cells, rows and columns, with and without fuse spares (5,000
// unless +MAPS gives the number)
task automatic test_model_repair_campaign();
  int target;
  int maps;
  int repairable;
  int repaired;
  int false_repairable;
  int not_verified;
  int memories[$];
  int iteration;

  model_setup();
  if (!$value$plusargs("MAPS=%d", target)) target = 5000;
  for (int m = 0; m < NUM_MEM; m++) if (!model_ref.serial[m]) memories.push_back(m);
  model_only_lanes(memories);
  maps = 0;
  repairable = 0;
  repaired = 0;
  false_repairable = 0;
  not_verified = 0;

  for (iteration = 0; maps < target; iteration++) begin
    model_spares_t spares[int];
    int design_verdict[int];
    int model_verdict[int];
    bit counted[int];

    // Fuse spares on about a third of the memories
    tb_fault_pkg::fault_clear();
    foreach (memories[i]) begin
      int m;
      int rows;
      int columns;
      model_spares_t entry;
      m = memories[i];
      if ($urandom_range(2) != 0) continue;
      rows = model_ref.depth[m] >> model_ref.mux_log2[m];
      columns = model_ref.width[m] << model_ref.mux_log2[m];
      entry.row_en[0] = 1'($urandom);
      entry.row_en[1] = $urandom_range(3) == 0;
      entry.column_en[0] = 1'($urandom);
      entry.column_en[1] = $urandom_range(3) == 0;
      for (int s = 0; s < 2; s++) begin
        entry.row[s] = entry.row_en[s] ? $urandom_range(rows - 1) : 0;
        entry.column[s] = entry.column_en[s] ? $urandom_range(columns - 1) : 0;
      end
      if (entry.row_en[1] && entry.row_en[0] && entry.row[1] == entry.row[0]) entry.row_en[1] = 0;
      if (entry.column_en[1] && entry.column_en[0] && entry.column[1] == entry.column[0]) begin
        entry.column_en[1] = 0;
      end
      if (!entry.row_en[1]) entry.row[1] = 0;
      if (!entry.column_en[1]) entry.column[1] = 0;
      spares[m] = entry;
    end
    model_apply_fuse(spares);

    // Defects: stuck cells, rows and columns
    foreach (memories[i]) begin
      int m;
      int rows;
      int columns;
      int line_rows;
      int line_columns;
      int cells;
      m = memories[i];
      rows = model_ref.depth[m] >> model_ref.mux_log2[m];
      columns = model_ref.width[m] << model_ref.mux_log2[m];
      line_rows = $urandom_range(3) == 0 ? $urandom_range(3) : $urandom_range(1);
      line_columns = $urandom_range(3) == 0 ? $urandom_range(3) : $urandom_range(1);
      cells = $urandom_range(5);
      if (line_rows + line_columns + cells == 0) cells = 1;
      for (int r = 0; r < line_rows; r++)
      model_stuck_row(m, $urandom_range(rows - 1), 1'($urandom));
      for (int c = 0; c < line_columns; c++) begin
        model_stuck_column(m, $urandom_range(columns - 1), 1'($urandom));
      end
      for (int c = 0; c < cells; c++) begin
        int row;
        int column;
        row = $urandom_range(rows - 1);
        column = $urandom_range(columns - 1);
        model_stuck(m, (row << model_ref.mux_log2[m]) + column % (1 << model_ref.mux_log2[m]),
                    column >> model_ref.mux_log2[m], 1'($urandom));
      end
    end

    // Test and score the verdicts
    model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
    model_check($sformatf("repair %0d", iteration), 1'b0);
    foreach (memories[i]) begin
      int m;
      m = memories[i];
      design_verdict[m] = model_verdicts[m];
      model_verdict[m] = model_ref.verdict[m];
      if (!model_ref.failed[m]) continue;
      counted[m] = 1'b1;
      maps++;
      if (model_ref.verdict[m] == tb_model_pkg::VERDICT_REPAIRABLE) repairable++;
      if (model_ref.verdict[m] != tb_model_pkg::VERDICT_REPAIRABLE &&
          design_verdict[m] == tb_model_pkg::VERDICT_REPAIRABLE) begin
        false_repairable++;
        $display("repair: iteration %0d memory %0d declared repairable, the model finds no cover",
                 iteration, m);
      end
      if (model_ref.verdict[m] == tb_model_pkg::VERDICT_REPAIRABLE &&
          design_verdict[m] != tb_model_pkg::VERDICT_REPAIRABLE) begin
        $display("repair: iteration %0d memory %0d repairable by the model, verdict %0d",
                 iteration, m, design_verdict[m]);
      end
    end

    // Apply the merged repairs and test again: every repairable memory must pass
    model_command(32'(CMD_REPAIR_APPLY) | 32'h10, "REPAIR_APPLY merge");
    model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
    model_check($sformatf("repair %0d after merge", iteration), 1'b0);
    foreach (counted[m]) begin
      if (design_verdict[m] != tb_model_pkg::VERDICT_REPAIRABLE) continue;
      if (model_verdict[m] != tb_model_pkg::VERDICT_REPAIRABLE) continue;
      if (!mem_fail[m]) repaired++;
      else begin
        not_verified++;
        $display("repair: iteration %0d memory %0d still fails after its repair was applied",
                 iteration, m);
      end
    end
    if (iteration % 10 == 9) begin
      note($sformatf(
           "repair: maps %0d, repairable %0d, repaired %0d, false-repairable %0d",
           maps,
           repairable,
           repaired,
           false_repairable
           ));
    end
  end

  $display("repair: maps %0d, repairable %0d, repaired %0d, false-repairable %0d", maps,
           repairable, repaired, false_repairable);
  $display("repair: %0.2f%% of repairable maps repaired, target 97%%, false-repairable target 0",
           repairable == 0 ? 0.0 : 100.0 * repaired / repairable);
  check(false_repairable == 0, "repair: a map was declared repairable without a cover");
  check(100 * repaired >= 97 * repairable, "repair: fewer than 97% of repairable maps repaired");
  check(not_verified == 0, "repair: applied repairs did not make memories pass");
endtask

// Dispatch, one process per test
initial begin : run_diagnosis_campaign
  wait (dispatch_ready);
  if (test_name == "diagnosis_campaign") begin
    dispatch_count++;
    test_model_diagnosis_campaign();
    dispatch_done = 1'b1;
  end
end

initial begin : run_repair_campaign
  wait (dispatch_ready);
  if (test_name == "repair_campaign") begin
    dispatch_count++;
    test_model_repair_campaign();
    dispatch_done = 1'b1;
  end
end
