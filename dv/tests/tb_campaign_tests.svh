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

// Random march with one background whose reads always expect what was written. With
// one_write set, an element holds at most one write and shifts in a random direction, so
// serial groups accept the program.
function automatic void model_random_program(ref model_element_t elements[$],
                                             input bit one_write = 1'b0);
  int background;
  int select;
  bit data;
  background = $urandom_range(4);
  select = background == 4 ? $urandom_range(3) : 0;
  elements.delete();
  elements.push_back(model_element(2, $urandom_range(2), background, select, '{3},
                                   one_write ? 1'($urandom) : 1'b0));
  data = 1'b0;
  for (int e = 0; e < 4; e++) begin
    int ops[$];
    int count;
    bit wrote;
    count = 1 + $urandom_range(4);
    wrote = 1'b0;
    for (int i = 0; i < count; i++) begin
      int choice;
      choice = $urandom_range(5);
      if (one_write && wrote && choice > 2) choice = $urandom_range(2);
      case (choice)
        0, 1: ops.push_back(data ? 2 : 1);
        2: ops.push_back(data ? 6 : 5);
        default: begin
          data = !data;
          wrote = 1'b1;
          ops.push_back(data ? 4 : 3);
        end
      endcase
    end
    elements.push_back(model_element($urandom_range(2), $urandom_range(2), background, select, ops,
                                     one_write ? 1'($urandom) : 1'b0));
  end
  elements.push_back(model_element(1, $urandom_range(2), background, select, '{data ? 6 : 5},
                                   one_write ? 1'($urandom) : 1'b0));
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

// At least 2,000 single and double fault injections. Runs 4 to 7 of every 8 add the serial
// memories, and their random programs then keep to one write per element.
task automatic test_model_diagnosis_campaign();
  localparam int RETENTION_PAUSE = 2000;
  int target;
  int total;
  int matched;
  int serial_total;
  int serial_matched;
  int run;
  int parallel_memories[$];
  int all_memories[$];
  model_fault_t pending[int][$];
  model_element_t elements[$];
  int kind_total[tb_fault_pkg::FAULT_KIND_COUNT];
  int kind_matched[tb_fault_pkg::FAULT_KIND_COUNT];

  model_setup();
  if (!$value$plusargs("INJECTIONS=%d", target)) target = 2000;
  for (int m = 0; m < NUM_MEM; m++) begin
    all_memories.push_back(m);
    if (!model_ref.serial[m]) parallel_memories.push_back(m);
  end
  model_set_pause(RETENTION_PAUSE);
  for (int k = 0; k < tb_fault_pkg::FAULT_KIND_COUNT; k++) begin
    kind_total[k]   = 0;
    kind_matched[k] = 0;
  end
  total = 0;
  matched = 0;
  serial_total = 0;
  serial_matched = 0;

  for (run = 0; total < target; run++) begin
    int program_select;
    int retest;
    bit pause_run;
    bit with_serial;
    int memories[$];
    model_fault_t injected[int][$];
    model_fault_t reversed[int][$];

    // Choose the memories and the program of this run
    with_serial = run % 8 >= 4;
    memories = with_serial ? all_memories : parallel_memories;
    model_only_lanes(memories);
    pause_run = run % 4 == 3;
    retest = (run % 5 == 4) ? 1 + $urandom_range(2) : 0;
    case (run % 4)
      0: program_select = tb_model_pkg::PROGRAM_DIAG_RS;
      1: program_select = tb_model_pkg::PROGRAM_MARCH_C;
      2: begin
        program_select = tb_model_pkg::PROGRAM_UCODE;
        model_random_program(elements, with_serial);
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

    // Keep the reversed cases of memories that sit out this run
    foreach (pending[m]) if (!injected.exists(m)) reversed[m] = pending[m];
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
      if (model_ref.serial[m]) serial_total++;
      foreach (injected[m][f]) kind_total[int'(injected[m][f].kind)]++;
      if (errors == 0) begin
        matched++;
        if (model_ref.serial[m]) serial_matched++;
        foreach (injected[m][f]) kind_matched[int'(injected[m][f].kind)]++;
      end else begin
        string faults;
        faults = "";
        foreach (injected[m][f])
        faults = {faults, " ", tb_fault_pkg::fault_describe(injected[m][f])};
        $display("diagnosis miss: run %0d program %0d retest %0d memory %0d%s faults%s%s", run,
                 program_select, retest, m, model_ref.serial[m] ? " serial" : "", faults,
                 difference);
      end
    end
    if (run % 5 == 4) begin
      note($sformatf("diagnosis: %0d runs, %0d of %0d match, serial %0d of %0d", run + 1,
                     matched, total, serial_matched, serial_total));
    end
  end

  for (int k = 0; k < tb_fault_pkg::FAULT_KIND_COUNT; k++) begin
    $display("diagnosis: %-14s %0d of %0d injections match", tb_fault_pkg::fault_kind_name(
             tb_fault_pkg::fault_kind_e'(k)), kind_matched[k], kind_total[k]);
  end
  $display("diagnosis: parallel memories %0d of %0d match, serial memories %0d of %0d match",
           matched - serial_matched, total - serial_total, serial_matched, serial_total);
  $display("diagnosis: %0d of %0d match (%0.2f%%), target 98%%", matched, total,
           100.0 * matched / total);
  check(total >= target, "diagnosis: fewer injections than the target");
  check(serial_total > 0, "diagnosis: no injection on a serial memory");
  check(100 * matched >= 98 * total, "diagnosis: match rate below 98%");
endtask

// Counts of one share of the repair campaign
typedef struct {
  int maps;
  int repairable;
  int repaired;
  int false_repairable;
  int not_verified;
  int differences;
} repair_share_t;

function automatic repair_share_t repair_share_empty();
  return '{maps: 0, repairable: 0, repaired: 0, false_repairable: 0, not_verified: 0,
           differences: 0};
endfunction

function automatic string repair_share_text(input repair_share_t share);
  return $sformatf("maps %0d, repairable %0d, repaired %0d (%0.1f%%), false-repairable %0d",
                   share.maps, share.repairable, share.repaired,
                   share.repairable == 0 ? 0.0 : 100.0 * share.repaired / share.repairable,
                   share.false_repairable);
endfunction

// Spares active at the redundancy pins of one memory
function automatic string repair_pins_text(input int memory);
  tb_model_pkg::spare_word_t word;
  for (int s = 0; s < 2; s++) begin
    word.row_en[s] = sram_spare_row_en[memory][s];
    word.row[s] = int'(sram_spare_row[memory][s]);
    word.column_en[s] = sram_spare_col_en[memory][s];
    word.column[s] = int'(sram_spare_col[memory][s]);
  end
  return tb_model_pkg::spare_text(word);
endfunction

// Exhaustive search over the injected stuck cells of one memory that no fuse spare replaces
function automatic bit repair_serial_truth(input int memory, input model_spares_t spares,
                                           output int cells);
  int rows[$];
  int columns[$];
  foreach (tb_fault_pkg::fault_table[f]) begin
    tb_fault_pkg::fault_t fault;
    int row;
    int column;
    bit replaced;
    fault = tb_fault_pkg::fault_table[f];
    if (fault.memory != memory || fault.kind != tb_fault_pkg::FAULT_STUCK_AT) continue;
    row = fault.address >> model_ref.mux_log2[memory];
    column = (fault.bit_index << model_ref.mux_log2[memory]) +
        fault.address % (1 << model_ref.mux_log2[memory]);
    replaced = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (spares.row_en[s] && spares.row[s] == row) replaced = 1'b1;
      if (spares.column_en[s] && spares.column[s] == column) replaced = 1'b1;
    end
    if (replaced) continue;
    rows.push_back(row);
    columns.push_back(column);
  end
  cells = rows.size();
  return tb_model_pkg::repairable(rows, columns, spares.row_en, spares.row, spares.column_en,
                                  spares.column);
endfunction

// Random fail maps of stuck cells, rows and columns, with and without fuse spares (5,000
// unless +MAPS gives the number), on the parallel memories with the serial ones added every
// fourth iteration, or on the serial memories alone. A serial map is scored against an
// exhaustive search over its stuck cells, because the analysis sees only located reads. It
// counts as declared repairable on the verdict repairable or on a pass after a merged apply,
// as a confirmation run reads it, and as repaired when it passes after one or two applies.
task automatic test_model_repair_campaign(input bit serial_only);
  int target;
  repair_share_t parallel;
  repair_share_t serial;
  int parallel_memories[$];
  int serial_memories[$];
  int iteration;

  model_setup();
  if (!$value$plusargs("MAPS=%d", target)) target = 5000;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.serial[m]) serial_memories.push_back(m);
    else parallel_memories.push_back(m);
  end
  check(serial_memories.size() > 0, "repair: no serial memory in this configuration");
  parallel = repair_share_empty();
  serial = repair_share_empty();

  for (iteration = 0; parallel.maps + serial.maps < target; iteration++) begin
    model_spares_t spares[int];
    int design_verdict[int];
    int model_verdict[int];
    bit counted[int];
    int memories[$];
    bit with_serial;
    bit truth[int];
    int truth_cells[int];
    bit serial_open[int];
    bit serial_declared[int];
    bit serial_passed[int];
    string serial_history[int];
    string defects[int];
    logic [NUM_GROUP-1:0] serial_mask;

    // Choose the memories of this iteration
    with_serial = serial_only || iteration % 4 == 0;
    if (!serial_only) memories = parallel_memories;
    if (with_serial) foreach (serial_memories[i]) memories.push_back(serial_memories[i]);
    model_only_lanes(memories);
    serial_mask = '0;
    if (with_serial) begin
      foreach (serial_memories[i]) serial_mask[model_ref.lane_group[serial_memories[i]]] = 1'b1;
    end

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
      defects[m] = "";
      for (int r = 0; r < line_rows; r++) begin
        int row;
        bit value;
        row = $urandom_range(rows - 1);
        value = 1'($urandom);
        model_stuck_row(m, row, value);
        defects[m] = {defects[m], $sformatf(" row %0d SA%0d,", row, value)};
      end
      for (int c = 0; c < line_columns; c++) begin
        int column;
        bit value;
        column = $urandom_range(columns - 1);
        value = 1'($urandom);
        model_stuck_column(m, column, value);
        defects[m] = {defects[m], $sformatf(" column %0d SA%0d,", column, value)};
      end
      for (int c = 0; c < cells; c++) begin
        int row;
        int column;
        bit value;
        row = $urandom_range(rows - 1);
        column = $urandom_range(columns - 1);
        value = 1'($urandom);
        model_stuck(m, (row << model_ref.mux_log2[m]) + column % (1 << model_ref.mux_log2[m]),
                    column >> model_ref.mux_log2[m], value);
        defects[m] = {defects[m], $sformatf(" cell (%0d,%0d)/%0d,", row, column, value)};
      end
    end

    // Serial fail maps: the stuck cells that no fuse spare replaces
    foreach (memories[i]) begin
      int m;
      model_spares_t none;
      m = memories[i];
      if (!model_ref.serial[m]) continue;
      none = '{row_en: '{0, 0}, row: '{0, 0}, column_en: '{0, 0}, column: '{0, 0}};
      truth[m] = repair_serial_truth(m, spares.exists(m) ? spares[m] : none, truth_cells[m]);
    end

    // Test and score the verdicts
    model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
    model_check($sformatf("repair %0d", iteration), 1'b0);
    foreach (memories[i]) begin
      int m;
      m = memories[i];
      design_verdict[m] = model_verdicts[m];
      model_verdict[m] = model_ref.verdict[m];
      if (model_ref.serial[m]) begin
        if (design_verdict[m] != model_verdict[m]) begin
          serial.differences++;
          $display("repair: iteration %0d serial memory %0d verdict %0d, model %0d", iteration,
                   m, design_verdict[m], model_verdict[m]);
        end
        if (truth_cells[m] == 0 && !mem_fail[m]) continue;
        if (truth_cells[m] != 0 && !mem_fail[m]) begin
          $display("repair: iteration %0d serial memory %0d passes with %0d stuck cells",
                   iteration, m, truth_cells[m]);
        end
        serial.maps++;
        if (truth[m]) serial.repairable++;
        serial_history[m] = $sformatf("fuse%s, verdict %0d", repair_pins_text(m),
                                      design_verdict[m]);
        serial_declared[m] = design_verdict[m] == tb_model_pkg::VERDICT_REPAIRABLE;
        serial_open[m] = design_verdict[m] inside {tb_model_pkg::VERDICT_REPAIRABLE,
                                                   tb_model_pkg::VERDICT_UNCONFIRMED};
        serial_passed[m] = 1'b0;
        continue;
      end
      if (!model_ref.failed[m]) continue;
      counted[m] = 1'b1;
      parallel.maps++;
      if (model_ref.verdict[m] == tb_model_pkg::VERDICT_REPAIRABLE) parallel.repairable++;
      if (model_ref.verdict[m] != tb_model_pkg::VERDICT_REPAIRABLE &&
          design_verdict[m] == tb_model_pkg::VERDICT_REPAIRABLE) begin
        parallel.false_repairable++;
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
      if (!mem_fail[m]) parallel.repaired++;
      else begin
        parallel.not_verified++;
        $display("repair: iteration %0d memory %0d still fails after its repair was applied",
                 iteration, m);
      end
    end

    // Serial memories: confirm as the power-on rounds do, in up to two rounds
    for (int round = 1; round <= 2; round++) begin
      bit again;
      again = 1'b0;
      if (round == 2) begin
        foreach (serial_open[m]) if (serial_open[m]) again = 1'b1;
        if (!again) break;
        model_command(32'(CMD_REPAIR_APPLY) | 32'h10, "REPAIR_APPLY merge, round 2");
        model_run(serial_mask, tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
        model_check($sformatf("repair %0d round 2", iteration), 1'b0);
      end
      foreach (serial_open[m]) begin
        if (!serial_open[m]) continue;
        if (model_verdicts[m] != model_ref.verdict[m]) begin
          serial.differences++;
          $display("repair: iteration %0d round %0d serial memory %0d verdict %0d, model %0d",
                   iteration, round, m, model_verdicts[m], model_ref.verdict[m]);
        end
        serial_history[m] = {serial_history[m], $sformatf(", apply%s, verdict %0d",
                                                          repair_pins_text(m), model_verdicts[m])};
        if (!mem_fail[m]) begin
          serial_passed[m] = 1'b1;
          serial_declared[m] = 1'b1;
          serial_open[m] = 1'b0;
        end else begin
          if (model_verdicts[m] == tb_model_pkg::VERDICT_REPAIRABLE) serial_declared[m] = 1'b1;
          serial_open[m] = model_verdicts[m] inside {tb_model_pkg::VERDICT_REPAIRABLE,
                                                     tb_model_pkg::VERDICT_UNCONFIRMED};
        end
      end
    end

    // Score the serial maps against the exhaustive search
    foreach (serial_declared[m]) begin
      if (truth[m] && serial_passed[m]) serial.repaired++;
      if (!truth[m] && serial_declared[m]) begin
        serial.false_repairable++;
        $display("repair: iteration %0d serial memory %0d declared repairable, the search finds no cover for its %0d stuck cells\n    defects%s\n    %s",
                 iteration, m, truth_cells[m], defects[m], serial_history[m]);
      end
      if (truth[m] && !serial_passed[m]) begin
        $display("repair: iteration %0d serial memory %0d repairable by the search, not repaired (%0d stuck cells)\n    defects%s\n    %s",
                 iteration, m, truth_cells[m], defects[m], serial_history[m]);
      end
    end
    if (iteration % 10 == 9) begin
      note($sformatf("repair: parallel %s; serial %s", repair_share_text(parallel),
                     repair_share_text(serial)));
    end
  end

  // Report each share on its own
  if (!serial_only) $display("repair: parallel memories: %s", repair_share_text(parallel));
  $display("repair: serial memories: %s, %0d verdicts differ from the model",
           repair_share_text(serial), serial.differences);
  $display("repair: %0d maps in %0d iterations, target 97%% of repairable maps repaired, false-repairable target 0",
           parallel.maps + serial.maps, iteration);
  check(parallel.false_repairable == 0,
        "repair: a parallel map was declared repairable without a cover");
  check(serial.false_repairable == 0,
        "repair: a serial map was declared repairable without a cover");
  check(serial.differences == 0, "repair: serial verdicts differ from the model");
  check(serial.maps > 0, "repair: no serial map");
  if (serial_only) begin
    check(100 * serial.repaired >= 97 * serial.repairable,
          "repair: fewer than 97% of repairable serial maps repaired");
  end else begin
    check(parallel.maps > 0, "repair: no parallel map");
    check(100 * parallel.repaired >= 97 * parallel.repairable,
          "repair: fewer than 97% of repairable parallel maps repaired");
    check(parallel.not_verified == 0, "repair: applied repairs did not make memories pass");
    note("repair: the serial share of repaired maps is checked by repair_campaign_serial");
  end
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
    test_model_repair_campaign(1'b0);
    dispatch_done = 1'b1;
  end
end

initial begin : run_repair_campaign_serial
  wait (dispatch_ready);
  if (test_name == "repair_campaign_serial") begin
    dispatch_count++;
    test_model_repair_campaign(1'b1);
    dispatch_done = 1'b1;
  end
end
