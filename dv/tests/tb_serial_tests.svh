// Serial collar tests

// Serial groups under both built-in programs, fault-free and with faults
task automatic test_model_serial_march();
  int memories[$];
  model_setup();
  for (int m = 0; m < NUM_MEM; m++) if (model_ref.serial[m]) memories.push_back(m);
  if (memories.size() == 0) begin
    note("serial_march: no serial memory in this configuration");
    return;
  end
  model_only_lanes(memories);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("serial clean", 1'b1, 1'b1);
  foreach (memories[i]) begin
    model_stuck(memories[i], 1, $urandom_range(model_ref.width[memories[i]] - 1), 1'($urandom));
  end
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("serial stuck");
  foreach (memories[i]) begin
    tb_fault_pkg::fault_add(tb_fault_pkg::fault_cell(
                            tb_fault_pkg::FAULT_DECEPTIVE_READ, memories[i], 2, 0, 1'b0));
  end
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_DIAG_RS, 0, 1'b1, READOUT_STREAM);
  model_check("serial diag_rs");
endtask

typedef int serial_bit_map_t[int];

// Serial lane of the table with the given width
function automatic int serial_lane(input int lane_width);
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.serial[m] && model_ref.width[m] == lane_width) return m;
  end
  return -1;
endfunction

// Serial lanes of 8 and 16 bits, both required
function automatic void serial_sweep_lanes(ref int lanes[$]);
  int widths[2];
  widths = '{8, 16};
  lanes.delete();
  foreach (widths[i]) begin
    int lane;
    lane = serial_lane(widths[i]);
    check(lane >= 0, $sformatf("no %0d-bit serial memory in this configuration", widths[i]));
    if (lane >= 0) lanes.push_back(lane);
  end
endfunction

function automatic int serial_address(input int memory, input int row, input int column_address);
  return (row << model_ref.mux_log2[memory]) + column_address;
endfunction

function automatic int serial_physical_column(input int memory, input int column_address,
                                              input int bit_index);
  return (bit_index << model_ref.mux_log2[memory]) + column_address;
endfunction

// Three stuck cells in rows 1 to 3 of one physical column, so the column is a must-repair line
function automatic void serial_stuck_cells(input int memory, input int column_address,
                                           input int bit_index, input bit value);
  for (int row = 1; row <= 3; row++) begin
    model_stuck(memory, serial_address(memory, row, column_address), bit_index, value);
  end
endfunction

// Faulty bit of each address of those three cells
function automatic serial_bit_map_t serial_cell_map(input int memory, input int column_address,
                                                    input int bit_index);
  serial_bit_map_t faulty;
  for (int row = 1; row <= 3; row++)
  faulty[serial_address(memory, row, column_address)] = bit_index;
  return faulty;
endfunction

// Every record of the memory that is not suspect names the faulty bit of its address, in the
// log and in the prediction
function automatic int serial_check_located(input logic [63:0] records[$], input int memory,
                                            input serial_bit_map_t faulty,
                                            input serial_bit_map_t second_faulty, input string tag);
  int errors;
  logic [63:0] keys[$];
  errors = 0;
  foreach (records[i]) keys.push_back(records[i]);
  foreach (model_ref.expected[key]) keys.push_back(64'(key));
  foreach (keys[i]) begin
    tb_model_pkg::record_fields_t fields;
    bit named;
    fields = tb_model_pkg::record_unpack(keys[i]);
    if (fields.memory != memory || fields.suspect) continue;
    named = (faulty.exists(fields.address) && faulty[fields.address] == fields.bit_index) ||
        (second_faulty.exists(fields.address) && second_faulty[fields.address] == fields.bit_index);
    if (!named) begin
      errors++;
      if (errors <= 5) begin
        $display("%s: %s record blames a good bit: %s", tag,
                 i < records.size() ? "logged" : "predicted", tb_model_pkg::record_text(keys[i]));
      end
    end
  end
  return errors;
endfunction

// Spare pins after a merged apply: exactly the listed spare columns and no spare row
function automatic int serial_check_spares(input int memory, input int columns[$],
                                           input string tag);
  int found  [$];
  int errors;
  errors = 0;
  for (int s = 0; s < 2; s++) begin
    if (sram_spare_row_en[memory][s]) begin
      errors++;
      $display("%s: memory %0d spare row %0d enabled at row %0d", tag, memory, s,
               sram_spare_row[memory][s]);
    end
    if (sram_spare_col_en[memory][s]) found.push_back(int'(sram_spare_col[memory][s]));
  end
  if (found.size() != columns.size()) errors++;
  foreach (columns[i]) begin
    bit seen;
    seen = 1'b0;
    foreach (found[j]) if (found[j] == columns[i]) seen = 1'b1;
    if (!seen) errors++;
  end
  if (errors != 0) begin
    $display("%s: memory %0d spare columns %p, expected %p", tag, memory, found, columns);
  end
  return errors;
endfunction

function automatic bit serial_repairable_verdict(input int verdict);
  return verdict == tb_model_pkg::VERDICT_REPAIRABLE || verdict == tb_model_pkg::VERDICT_UNCONFIRMED;
endfunction

// Stuck-at cells at every bit of an 8-bit and a 16-bit serial lane. Each run places two
// stuck columns of three cells in each lane, bits f and f + W/2 at two column addresses, so
// the analysis must take exactly those two physical columns.
task automatic test_serial_stuck_sweep();
  int lanes[$];
  int program_select;
  int value_select;
  model_setup();
  if (!$value$plusargs("PROGRAM=%d", program_select))
    program_select = tb_model_pkg::PROGRAM_MARCH_C;
  if (!$value$plusargs("VALUE=%d", value_select)) value_select = -1;
  serial_sweep_lanes(lanes);
  if (lanes.size() == 0) return;
  model_only_lanes(lanes);

  for (int value = 0; value < 2; value++) begin
    if (value_select >= 0 && value != value_select) continue;
    for (int offset = 0; offset < 8; offset++) begin
      serial_bit_map_t faulty[int];
      serial_bit_map_t second_faulty[int];
      serial_bit_map_t none;
      int columns[int][$];
      string tag;
      tag = $sformatf(
          "sweep program %0d stuck-at-%0d bits %0d and %0d+W/2",
          program_select,
          value,
          offset,
          offset
      );
      note(tag);
      tb_fault_pkg::fault_clear();
      foreach (lanes[i]) begin
        int m;
        int half;
        int columns_last;
        m = lanes[i];
        half = model_ref.width[m] / 2;
        columns_last = (1 << model_ref.mux_log2[m]) - 1;
        columns[m] = {};
        faulty[m] = none;
        second_faulty[m] = none;
        if (offset >= half) continue;
        serial_stuck_cells(m, columns_last, offset, 1'(value));
        serial_stuck_cells(m, 0, offset + half, 1'(value));
        faulty[m] = serial_cell_map(m, columns_last, offset);
        second_faulty[m] = serial_cell_map(m, 0, offset + half);
        columns[m].push_back(serial_physical_column(m, columns_last, offset));
        columns[m].push_back(serial_physical_column(m, 0, offset + half));
      end

      model_run(model_enabled_groups(), program_select, 0, 1'b1, READOUT_STREAM);
      model_check(tag);
      foreach (lanes[i]) begin
        int m;
        m = lanes[i];
        check(serial_check_located(model_records, m, faulty[m], second_faulty[m], tag) == 0,
              $sformatf("%s: memory %0d logged a good bit as located", tag, m));
        if (columns[m].size() != 0) begin
          check(
              serial_repairable_verdict(model_ref.verdict[m]), $sformatf(
              "%s: memory %0d model verdict %0d, expected repairable", tag, m, model_ref.verdict[m]
              ));
        end
      end

      // Apply the merged repairs: one spare column per stuck column
      model_command(32'(CMD_REPAIR_APPLY) | 32'h10, "REPAIR_APPLY merge");
      foreach (lanes[i]) begin
        check(serial_check_spares(lanes[i], columns[lanes[i]], tag) == 0, $sformatf(
              "%s: memory %0d allocation differs from its stuck columns", tag, lanes[i]));
      end
      serial_clear_spares();
    end
  end
endtask

// Transition and read-destructive faults in the middle of the word of both sweep lanes
task automatic test_serial_mid_word();
  int lanes[$];
  model_setup();
  serial_sweep_lanes(lanes);
  if (lanes.size() == 0) return;
  model_only_lanes(lanes);
  for (int program_select = 1; program_select <= 2; program_select++) begin
    for (int value = 0; value < 2; value++) begin
      serial_bit_map_t faulty[int];
      serial_bit_map_t none;
      string tag;
      tag = $sformatf("mid-word program %0d value %0d", program_select, value);
      tb_fault_pkg::fault_clear();
      foreach (lanes[i]) begin
        int m;
        int middle;
        m = lanes[i];
        middle = model_ref.width[m] / 2;
        faulty[m] = none;
        tb_fault_pkg::fault_add(tb_fault_pkg::fault_cell(
                                tb_fault_pkg::FAULT_TRANSITION, m, 3, middle, 1'(value)));
        tb_fault_pkg::fault_add(tb_fault_pkg::fault_cell(
                                tb_fault_pkg::FAULT_READ_DESTRUCTIVE, m, 6, middle - 1, 1'(value)));
        faulty[m][3] = middle;
        faulty[m][6] = middle - 1;
      end
      model_run(model_enabled_groups(), program_select, 0, 1'b1, READOUT_STREAM);
      model_check(tag);
      foreach (lanes[i]) begin
        int m;
        m = lanes[i];
        check(model_ref.failed[m], $sformatf("%s: the model misses the faults of memory %0d", tag, m
              ));
        check(serial_check_located(model_records, m, faulty[m], none, tag) == 0, $sformatf(
              "%s: memory %0d logged a good bit as located", tag, m));
      end
    end
  end
endtask

// Two faulty bits in one word, and the pair map whose verdict must not read repairable
task automatic test_serial_two_faults();
  int lanes[$];
  int wide;
  int narrow;
  serial_bit_map_t faulty;
  serial_bit_map_t second_faulty;
  int pairs[3][4];
  model_setup();
  serial_sweep_lanes(lanes);
  if (lanes.size() < 2) return;
  narrow = lanes[0];
  wide   = lanes[1];

  // Pairs at one address each: low bit, its value, high bit, its value
  pairs  = '{'{5, 1, 10, 1}, '{5, 0, 10, 1}, '{5, 1, 10, 0}};
  model_only_lanes('{wide});
  for (int program_select = 1; program_select <= 2; program_select++) begin
    string tag;
    tag = $sformatf("two faults program %0d", program_select);
    tb_fault_pkg::fault_clear();
    faulty.delete();
    second_faulty.delete();
    foreach (pairs[i]) begin
      int address;
      address = 2 + 5 * i;
      model_stuck(wide, address, pairs[i][0], 1'(pairs[i][1]));
      model_stuck(wide, address, pairs[i][2], 1'(pairs[i][3]));
      faulty[address] = pairs[i][0];
      second_faulty[address] = pairs[i][2];
    end
    model_run(model_enabled_groups(), program_select, 0, 1'b1, READOUT_STREAM);
    model_check(tag);
    check(serial_check_located(model_records, wide, faulty, second_faulty, tag) == 0, $sformatf(
          "%s: a good bit was logged as located", tag));
  end

  // Four rows with stuck-at-0 at bits 2i and 2i+1: eight columns needed, four seen
  model_only_lanes('{narrow});
  tb_fault_pkg::fault_clear();
  faulty.delete();
  second_faulty.delete();
  for (int row = 0; row < 4; row++) begin
    int address;
    address = serial_address(narrow, row, 0);
    model_stuck(narrow, address, 2 * row, 1'b0);
    model_stuck(narrow, address, 2 * row + 1, 1'b0);
    faulty[address] = 2 * row;
    second_faulty[address] = 2 * row + 1;
  end
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("pair map");
  check(serial_check_located(model_records, narrow, faulty, second_faulty, "pair map") == 0,
        "pair map: a good bit was logged as located");
  check(model_ref.verdict[narrow] == tb_model_pkg::VERDICT_UNCONFIRMED, $sformatf(
        "pair map: model verdict %0d, expected repairable unconfirmed", model_ref.verdict[narrow]));
  check(model_verdicts[narrow] != tb_model_pkg::VERDICT_REPAIRABLE,
        "pair map: memory declared repairable with cells the analysis never saw");
endtask

// One stuck cell fills few log entries: suspect records of a pass merge
task automatic test_serial_log_volume();
  int lanes [$];
  int wide;
  int reads;
  int keys;
  model_setup();
  serial_sweep_lanes(lanes);
  if (lanes.size() < 2) return;
  wide = lanes[1];
  model_only_lanes('{wide});

  // March C- with the drop policy and the log read after the run
  model_stuck(wide, 9, 0, 1'b1);
  model_stuck(wide, 17, model_ref.width[wide] - 1, 1'b0);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b0, READOUT_AFTER_RUN);
  model_check("log volume march_c");
  check(model_dropped == 0, $sformatf("log volume: %0d observations dropped", model_dropped));

  // At most a located and a suspect key per read operation of each failing element
  reads = 0;
  foreach (model_ref.march[e]) begin
    for (int j = 0; j < model_ref.march[e].op_count; j++) begin
      if (model_ref.march[e].ops[j] inside {tb_model_pkg::OP_R0, tb_model_pkg::OP_R1}) reads++;
    end
  end
  keys = model_records.size();
  note($sformatf("log volume: %0d records for two stuck cells, bound %0d", keys, 4 * reads));
  check(keys <= 4 * reads, $sformatf("log volume: %0d records, bound %0d", keys, 4 * reads));

  // DiagRSMarch, streamed
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_DIAG_RS, 0, 1'b1, READOUT_STREAM);
  model_check("log volume diag_rs");
endtask

// Coupling faults between two bits of one word
task automatic test_serial_coupling();
  int lanes[$];
  model_setup();
  serial_sweep_lanes(lanes);
  if (lanes.size() == 0) return;
  model_only_lanes(lanes);
  foreach (lanes[i]) begin
    int m;
    int top;
    m   = lanes[i];
    top = model_ref.width[m] - 1;
    tb_fault_pkg::fault_add(tb_fault_pkg::fault_coupling(
                            tb_fault_pkg::FAULT_CF_STATE, m, 2, 1, 1'b1, 2, top - 1, 1'b1));
    tb_fault_pkg::fault_add(tb_fault_pkg::fault_coupling(
                            tb_fault_pkg::FAULT_CF_READ_DISTURB, m, 5, top, 1'b0, 5, 2, 1'b0));
    tb_fault_pkg::fault_add(tb_fault_pkg::fault_coupling(
                            tb_fault_pkg::FAULT_CF_WRITE_DISTURB, m, 7, 3, 1'b1, 7, 4, 1'b0));
  end
  for (int program_select = 1; program_select <= 2; program_select++) begin
    model_run(model_enabled_groups(), program_select, 0, 1'b1, READOUT_STREAM);
    model_check($sformatf("coupling program %0d", program_select));
    foreach (lanes[i]) begin
      note($sformatf(
           "coupling program %0d: memory %0d verdict %0d, model %0d",
           program_select,
           lanes[i],
           model_verdicts[lanes[i]],
           model_ref.verdict[lanes[i]]
           ));
    end
  end
endtask

// An intermittent cell inside the word, with retest
task automatic test_serial_intermittent();
  int lanes[$];
  model_setup();
  serial_sweep_lanes(lanes);
  if (lanes.size() == 0) return;
  model_only_lanes(lanes);
  foreach (lanes[i]) begin
    model_fault_t fault;
    fault = tb_fault_pkg::fault_cell(tb_fault_pkg::FAULT_INTERMITTENT, lanes[i], 4,
                                     model_ref.width[lanes[i]] / 2, 1'b0);
    fault.probability = 20000;
    fault.seed = (test_seed + i) * 32'h2545_f491;
    tb_fault_pkg::fault_add(fault);
    model_stuck(lanes[i], 1, 1, 1'b1);
  end
  for (int retest = 0; retest <= 3; retest += 3) begin
    model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, retest, 1'b1, READOUT_STREAM);
    model_check($sformatf("intermittent retest %0d", retest));
  end
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_DIAG_RS, 2, 1'b1, READOUT_STREAM);
  model_check("intermittent diag_rs retest 2");
endtask

// Microcode that never reverses direction, microcode on bit-index backgrounds only, and
// reversing microcode with pauses, double reads and a checkerboard on lanes of both kinds
task automatic test_serial_same_direction();
  model_element_t elements[$];
  int lanes[$];
  int wide;
  int narrow;
  int odd;
  int memories[$];
  model_setup();
  serial_sweep_lanes(lanes);
  if (lanes.size() < 2) return;
  narrow = lanes[0];
  wide   = lanes[1];

  // Every element shifts left: only the entry-bit fault is located
  model_only_lanes(lanes);
  elements.delete();
  elements.push_back(model_element(2, 0, 0, 0, '{3}));
  elements.push_back(model_element(0, 0, 0, 0, '{1, 4}));
  elements.push_back(model_element(1, 0, 0, 0, '{2, 3}));
  elements.push_back(model_element(0, 0, 0, 0, '{4, 2}));
  elements.push_back(model_element(0, 0, 0, 0, '{3, 1}));
  elements.push_back(model_element(1, 0, 0, 0, '{1}));
  model_load_ucode(elements);
  foreach (lanes[i]) begin
    model_stuck(lanes[i], 2, model_ref.width[lanes[i]] / 2, 1'b1);
    model_stuck(lanes[i], 4, 0, 1'b0);
  end
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
  model_check("same direction");
  foreach (lanes[i]) begin
    serial_bit_map_t entry_only;
    serial_bit_map_t none;
    entry_only[4] = 0;
    check(serial_check_located(model_records, lanes[i], entry_only, none, "same direction") == 0,
          $sformatf("same direction: memory %0d located a read of a non-reversing pass", lanes[i]));
    check(model_ref.failed[lanes[i]], "same direction: the model misses the faults");
  end

  // Alternating directions on bit-index backgrounds: no locating pass either
  elements.delete();
  for (int select = 0; select < 3; select++) begin
    elements.push_back(model_element(0, 0, 4, select, '{3}, select % 2 == 1));
    elements.push_back(model_element(1, 0, 4, select, '{5, 4}, select % 2 == 0));
    elements.push_back(model_element(0, 0, 4, select, '{2}, select % 2 == 1));
  end
  model_load_ucode(elements);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
  model_check("bit index only");

  // Reversing program with pauses and double reads on checkerboard. The 9-bit lane has no
  // column mux, so the checkerboard is not uniform there and its passes do not locate.
  odd = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.serial[m] && model_ref.mux_log2[m] == 0 && odd < 0) odd = m;
  end
  memories = lanes;
  if (odd >= 0) memories.push_back(odd);
  model_only_lanes(memories);
  if (odd >= 0) model_stuck(odd, 3, 4, 1'b1);
  model_set_pause(5);
  elements.delete();
  elements.push_back(model_element(2, 0, 1, 0, '{3}));
  elements.push_back(model_element(0, 0, 1, 0, '{5, 7, 4, 1}, 1'b1));
  elements.push_back(model_element(0, 0, 1, 0, '{7}));
  elements.push_back(model_element(1, 1, 1, 0, '{6, 3, 7}));
  elements.push_back(model_element(1, 2, 1, 0, '{5}, 1'b1));
  model_load_ucode(elements);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
  // Check no test time here, because the stuck cell's failing reads may hold the group
  model_check("checkerboard pauses", 1'b1, 1'b0);
endtask

// A stuck column of a serial lane: one spare column, and a passing run after the merged apply
task automatic test_serial_column_repair();
  int lanes  [$];
  int wide;
  int column;
  model_setup();
  serial_sweep_lanes(lanes);
  if (lanes.size() < 2) return;
  wide = lanes[1];
  model_only_lanes('{wide});
  column = serial_physical_column(wide, 2 % (1 << model_ref.mux_log2[wide]), 6);
  model_stuck_column(wide, column, 1'b1);

  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_DIAG_RS, 0, 1'b1, READOUT_STREAM);
  model_check("column repair");
  check(serial_repairable_verdict(model_ref.verdict[wide]), $sformatf(
        "column repair: model verdict %0d, expected repairable", model_ref.verdict[wide]));
  model_command(32'(CMD_REPAIR_APPLY) | 32'h10, "REPAIR_APPLY merge");
  check(serial_check_spares(wide, '{column}, "column repair") == 0,
        "column repair: allocation is not the one stuck column");

  // Rerun both programs on the repaired memory
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_DIAG_RS, 0, 1'b1, READOUT_STREAM);
  model_check("column repair rerun diag_rs");
  check(!mem_fail[wide] && model_verdicts[wide] == tb_model_pkg::VERDICT_PASS, $sformatf(
        "column repair: rerun fails, verdict %0d", model_verdicts[wide]));
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("column repair rerun march_c");
  check(!mem_fail[wide], "column repair: March C- rerun fails");
endtask

// Serial and parallel groups in one run, each with faults
task automatic test_serial_parallel_mix();
  longint unsigned serial_first;
  longint unsigned serial_last;
  longint unsigned parallel_first;
  longint unsigned parallel_last;
  bit serial_seen;
  bit parallel_seen;
  model_setup();
  model_all_lanes();
  for (int m = 0; m < NUM_MEM; m++) begin
    int middle;
    middle = model_ref.width[m] / 2;
    model_stuck(m, 1 % model_ref.depth[m], middle, 1'b1);
    model_stuck(m, 3 % model_ref.depth[m], 0, 1'b0);
  end
  for (int program_select = 1; program_select <= 2; program_select++) begin
    model_run(model_enabled_groups(), program_select, 0, 1'b1, READOUT_STREAM_RANDOM);
    model_check($sformatf("serial and parallel program %0d", program_select));
  end

  // The serial and parallel groups overlap in time
  serial_seen   = 1'b0;
  parallel_seen = 1'b0;
  for (int m = 0; m < NUM_MEM; m++) begin
    tb_fault_pkg::tb_sram_monitor monitor;
    monitor = tb_fault_pkg::sram_monitor[m];
    if (monitor.access_count == 0) continue;
    if (model_ref.serial[m]) begin
      if (!serial_seen || monitor.first_cycle < serial_first) serial_first = monitor.first_cycle;
      if (!serial_seen || monitor.last_cycle > serial_last) serial_last = monitor.last_cycle;
      serial_seen = 1'b1;
    end else begin
      if (!parallel_seen || monitor.first_cycle < parallel_first)
        parallel_first = monitor.first_cycle;
      if (!parallel_seen || monitor.last_cycle > parallel_last) parallel_last = monitor.last_cycle;
      parallel_seen = 1'b1;
    end
  end
  check(
      serial_seen && parallel_seen && serial_first <= parallel_last &&
            parallel_first <= serial_last,
      "serial and parallel: the groups did not run at once");
endtask

// Dispatch, one process per test
initial begin : run_serial_march
  wait (dispatch_ready);
  if (test_name == "serial_march") begin
    dispatch_count++;
    test_model_serial_march();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_stuck_sweep
  wait (dispatch_ready);
  if (test_name == "serial_stuck_sweep") begin
    dispatch_count++;
    test_serial_stuck_sweep();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_mid_word
  wait (dispatch_ready);
  if (test_name == "serial_mid_word") begin
    dispatch_count++;
    test_serial_mid_word();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_two_faults
  wait (dispatch_ready);
  if (test_name == "serial_two_faults") begin
    dispatch_count++;
    test_serial_two_faults();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_log_volume
  wait (dispatch_ready);
  if (test_name == "serial_log_volume") begin
    dispatch_count++;
    test_serial_log_volume();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_coupling
  wait (dispatch_ready);
  if (test_name == "serial_coupling") begin
    dispatch_count++;
    test_serial_coupling();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_intermittent
  wait (dispatch_ready);
  if (test_name == "serial_intermittent") begin
    dispatch_count++;
    test_serial_intermittent();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_same_direction
  wait (dispatch_ready);
  if (test_name == "serial_same_direction") begin
    dispatch_count++;
    test_serial_same_direction();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_column_repair
  wait (dispatch_ready);
  if (test_name == "serial_column_repair") begin
    dispatch_count++;
    test_serial_column_repair();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_parallel_mix
  wait (dispatch_ready);
  if (test_name == "serial_parallel_mix") begin
    dispatch_count++;
    test_serial_parallel_mix();
    dispatch_done = 1'b1;
  end
end
