// Analysis store limit and power-on confirmation tests

// One stuck cell given by its row and physical column
typedef struct {
  int row;
  int column;
  bit value;
} store_cell_t;

// Lines of the eight-cell pattern: two rows of two cells, two columns of two cells
typedef struct {
  int pair_row[2];
  int pair_column[2];
  int used_rows[$];
  int used_columns[$];
} store_pattern_t;

// Rows, physical columns and column-mux factor of one memory
typedef struct {
  int rows;
  int columns;
  int mux;
} store_shape_t;

localparam int STORE_CASES = 18;

function automatic string store_case_name(input int number);
  case (number)
    0: return "eight cells";
    1: return "eight cells, two-bit reads";
    2: return "row must-repair after eight";
    3: return "column must-repair after eight";
    4: return "row must-repair before eight";
    5: return "three-bit read after eight";
    6: return "two-bit read after eight";
    7: return "row must-repair back to back with the eighth";
    8: return "two row must-repairs after eight";
    9: return "nine distinct rows and columns";
    10: return "isolated cell after eight";
    11: return "isolated cell before eight";
    12: return "column must-repair, then rows";
    13: return "column must-repair, then rows and an isolated cell";
    14: return "two column must-repairs, then single cells";
    15: return "two row must-repairs, then single cells";
    16: return "two row must-repairs, then three single cells";
    17: return "column must-repair back to back with the eighth";
    default: return "unknown";
  endcase
endfunction

// Parallel memories with room for nine distinct rows and columns and four words per row
function automatic void store_memories(ref int memories[$]);
  memories.delete();
  for (int m = 0; m < NUM_MEM; m++) begin
    int rows;
    int columns;
    if (model_ref.serial[m] || model_ref.mux_log2[m] < 2) continue;
    rows = model_ref.depth[m] >> model_ref.mux_log2[m];
    columns = model_ref.width[m] << model_ref.mux_log2[m];
    if (rows >= 12 && columns >= 16) memories.push_back(m);
  end
endfunction

function automatic int store_rows(input int memory);
  return model_ref.depth[memory] >> model_ref.mux_log2[memory];
endfunction

function automatic store_shape_t store_shape(input int memory);
  store_shape_t shape;
  shape.rows = store_rows(memory);
  shape.columns = model_ref.width[memory] << model_ref.mux_log2[memory];
  shape.mux = 1 << model_ref.mux_log2[memory];
  return shape;
endfunction

// Draw a row that is not used yet, below the given limit
function automatic int store_draw_row(input store_shape_t shape, ref int used[$],
                                      input int limit = -1);
  int row;
  if (limit < 0) limit = shape.rows;
  row = -1;
  while (row < 0 || tb_model_pkg::holds(used, row)) row = $urandom_range(limit - 1);
  used.push_back(row);
  return row;
endfunction

// Draw a physical column that is not used yet, on a given column address when it is 0 or more
function automatic int store_draw_column(input store_shape_t shape, ref int used[$],
                                         input int column_address = -1);
  int column;
  bit taken;
  taken = 1'b1;
  while (taken) begin
    column = $urandom_range(shape.columns - 1);
    if (column_address >= 0) column = (column & ~(shape.mux - 1)) | column_address;
    taken = tb_model_pkg::holds(used, column);
  end
  used.push_back(column);
  return column;
endfunction

function automatic void store_add(ref store_cell_t cells[$], input int row, input int column,
                                  input bit value);
  store_cell_t stuck;
  stuck.row = row;
  stuck.column = column;
  stuck.value = value;
  cells.push_back(stuck);
endfunction

// Eight cells in the 2 x 2 row and 2 x 2 column pattern. With paired words, the two cells of
// each row share one word, so they reach the analysis as one two-bit read. A value of -1
// draws each cell's value at random.
function automatic void store_pattern(input store_shape_t shape, ref store_cell_t cells[$],
                                      ref store_pattern_t pattern, input int value,
                                      input bit paired_words, input int row_limit = -1);
  int column_address;
  for (int r = 0; r < 2; r++) begin
    int first;
    int second;
    pattern.pair_row[r] = store_draw_row(shape, pattern.used_rows, row_limit);
    first = store_draw_column(shape, pattern.used_columns);
    column_address = paired_words ? first % shape.mux : -1;
    second = store_draw_column(shape, pattern.used_columns, column_address);
    store_add(cells, pattern.pair_row[r], first, value < 0 ? 1'($urandom) : 1'(value));
    store_add(cells, pattern.pair_row[r], second, value < 0 ? 1'($urandom) : 1'(value));
  end
  for (int c = 0; c < 2; c++) begin
    pattern.pair_column[c] = store_draw_column(shape, pattern.used_columns);
    for (int k = 0; k < 2; k++) begin
      store_add(cells, store_draw_row(shape, pattern.used_rows, row_limit), pattern.pair_column[c],
                value < 0 ? 1'($urandom) : 1'(value));
    end
  end
endfunction

// Cells of one case. Stuck-at-1 cells first fail in element 1 of March C- and stuck-at-0 cells
// in element 2, so the values set which cells reach the analysis first. Returns 1 when the
// map can be covered by two spare rows and two spare columns.
function automatic bit store_case_cells(input int number, input store_shape_t shape,
                                        ref store_cell_t cells[$]);
  store_pattern_t pattern;
  int last_row;
  int row;
  int column;
  cells.delete();
  case (number)
    0: begin
      store_pattern(shape, cells, pattern, -1, 1'b0);
      return 1'b1;
    end
    1: begin
      store_pattern(shape, cells, pattern, -1, 1'b1);
      return 1'b1;
    end
    2: begin
      store_pattern(shape, cells, pattern, 1, 1'b0);
      store_add(cells, pattern.pair_row[0], store_draw_column(shape, pattern.used_columns), 1'b0);
      return 1'b1;
    end
    3: begin
      store_pattern(shape, cells, pattern, 1, 1'b0);
      store_add(cells, store_draw_row(shape, pattern.used_rows), pattern.pair_column[0], 1'b0);
      return 1'b1;
    end
    4: begin
      store_pattern(shape, cells, pattern, 0, 1'b0);
      store_add(cells, pattern.pair_row[0], store_draw_column(shape, pattern.used_columns), 1'b1);
      return 1'b1;
    end
    5, 6: begin
      store_pattern(shape, cells, pattern, 1, 1'b0);
      column = store_draw_column(shape, pattern.used_columns);
      store_add(cells, pattern.pair_row[0], column, 1'b0);
      for (int k = 0; k < (number == 5 ? 2 : 1); k++) begin
        store_add(cells, pattern.pair_row[0], store_draw_column(
                  shape, pattern.used_columns, column % shape.mux), 1'b0);
      end
      return 1'b1;
    end
    7: begin
      // Put the pair row last in address order, on column addresses 0, 1 and 2
      last_row = shape.rows - 1;
      pattern.used_rows.push_back(last_row);
      store_add(cells, last_row, store_draw_column(shape, pattern.used_columns, 0), 1'b1);
      store_add(cells, last_row, store_draw_column(shape, pattern.used_columns, 1), 1'b1);
      row = store_draw_row(shape, pattern.used_rows, last_row);
      for (int k = 0; k < 2; k++) begin
        store_add(cells, row, store_draw_column(shape, pattern.used_columns), 1'b1);
      end
      for (int c = 0; c < 2; c++) begin
        column = store_draw_column(shape, pattern.used_columns);
        for (int k = 0; k < 2; k++) begin
          store_add(cells, store_draw_row(shape, pattern.used_rows, last_row), column, 1'b1);
        end
      end
      store_add(cells, last_row, store_draw_column(shape, pattern.used_columns, 2), 1'b1);
      return 1'b1;
    end
    8: begin
      store_pattern(shape, cells, pattern, 1, 1'b0);
      for (int r = 0; r < 2; r++) begin
        store_add(cells, pattern.pair_row[r], store_draw_column(shape, pattern.used_columns), 1'b0);
      end
      return 1'b1;
    end
    9: begin
      for (int k = 0; k < 9; k++) begin
        store_add(cells, store_draw_row(shape, pattern.used_rows), store_draw_column(
                  shape, pattern.used_columns), 1'($urandom));
      end
      return 1'b0;
    end
    10, 11: begin
      store_pattern(shape, cells, pattern, number == 10 ? 1 : 0, 1'b0);
      store_add(cells, store_draw_row(shape, pattern.used_rows), store_draw_column(
                shape, pattern.used_columns), number == 10 ? 1'b0 : 1'b1);
      return 1'b0;
    end
    12, 13: begin
      column = store_draw_column(shape, pattern.used_columns);
      for (int k = 0; k < 3; k++) begin
        store_add(cells, store_draw_row(shape, pattern.used_rows), column, 1'b1);
      end
      for (int r = 0; r < 2; r++) begin
        row = store_draw_row(shape, pattern.used_rows);
        for (int k = 0; k < 2; k++) begin
          store_add(cells, row, store_draw_column(shape, pattern.used_columns), 1'b0);
        end
      end
      column = store_draw_column(shape, pattern.used_columns);
      for (int k = 0; k < 2; k++) begin
        store_add(cells, store_draw_row(shape, pattern.used_rows), column, 1'b0);
      end
      if (number == 13) begin
        store_add(cells, store_draw_row(shape, pattern.used_rows), store_draw_column(
                  shape, pattern.used_columns), 1'b0);
      end
      return number == 12;
    end
    14: begin
      for (int c = 0; c < 2; c++) begin
        column = store_draw_column(shape, pattern.used_columns);
        for (int k = 0; k < 3; k++) begin
          store_add(cells, store_draw_row(shape, pattern.used_rows), column, 1'b1);
        end
      end
      for (int k = 0; k < 2; k++) begin
        store_add(cells, store_draw_row(shape, pattern.used_rows), store_draw_column(
                  shape, pattern.used_columns), 1'b0);
      end
      return 1'b1;
    end
    17: begin
      // Put the column on the last column address, in three adjacent rows, so that fast-row
      // order reaches its cells last and one after another
      row = $urandom_range(shape.rows - 3);
      for (int k = 0; k < 3; k++) pattern.used_rows.push_back(row + k);
      column = store_draw_column(shape, pattern.used_columns, shape.mux - 1);
      for (int r = 0; r < 2; r++) begin
        pattern.pair_row[r] = store_draw_row(shape, pattern.used_rows);
        for (int k = 0; k < 2; k++) begin
          store_add(cells, pattern.pair_row[r], store_draw_column(
                    shape, pattern.used_columns, $urandom_range(shape.mux - 2)), 1'b1);
        end
      end
      pattern.pair_column[1] =
          store_draw_column(shape, pattern.used_columns, $urandom_range(shape.mux - 2));
      for (int k = 0; k < 2; k++) begin
        store_add(cells, store_draw_row(shape, pattern.used_rows), pattern.pair_column[1], 1'b1);
      end
      for (int k = 0; k < 3; k++) store_add(cells, row + k, column, 1'b1);
      return 1'b1;
    end
    default: begin
      for (int r = 0; r < 2; r++) begin
        row = store_draw_row(shape, pattern.used_rows);
        for (int k = 0; k < 3; k++) begin
          store_add(cells, row, store_draw_column(shape, pattern.used_columns), 1'b1);
        end
      end
      for (int k = 0; k < (number == 15 ? 2 : 3); k++) begin
        store_add(cells, store_draw_row(shape, pattern.used_rows), store_draw_column(
                  shape, pattern.used_columns), 1'b0);
      end
      return number == 15;
    end
  endcase
endfunction

function automatic void store_inject(input int memory, input store_cell_t cells[$]);
  int mux_log2;
  mux_log2 = model_ref.mux_log2[memory];
  foreach (cells[i]) begin
    model_stuck(memory, (cells[i].row << mux_log2) | (cells[i].column & ((1 << mux_log2) - 1)),
                cells[i].column >> mux_log2, cells[i].value);
  end
endfunction

// Verdict of the model's own search over the injected cells
function automatic bit store_model_repairable(input int memory, input store_cell_t cells[$]);
  int rows[$];
  int columns[$];
  bit row_en[2];
  int spare_row[2];
  bit column_en[2];
  int spare_column[2];
  row_en = '{0, 0};
  spare_row = '{0, 0};
  column_en = '{0, 0};
  spare_column = '{0, 0};
  foreach (cells[i]) begin
    rows.push_back(cells[i].row);
    columns.push_back(cells[i].column);
  end
  return tb_model_pkg::repairable(rows, columns, row_en, spare_row, column_en, spare_column);
endfunction

// Run one set of maps, compare with the model, then apply the merged repairs and run again:
// every memory called repairable must pass
task automatic store_run_maps(input int memories[$], input store_cell_t maps[int][$],
                              input int program_select, input string tag, output int verdicts[int]);
  bit any_repairable;
  verdicts.delete();
  tb_fault_pkg::fault_clear();
  foreach (memories[i]) store_inject(memories[i], maps[memories[i]]);
  model_run(model_enabled_groups(), program_select, 0, 1'b1, READOUT_STREAM);
  model_check(tag);
  check(model_dropped == 0, $sformatf("%s: %0d observations dropped", tag, model_dropped));
  any_repairable = 1'b0;
  foreach (memories[i]) begin
    int m;
    m = memories[i];
    verdicts[m] = model_ref.verdict[m];
    if (verdicts[m] == tb_model_pkg::VERDICT_REPAIRABLE) any_repairable = 1'b1;
    note($sformatf(
         "%s: memory %0d, %0d cells, verdict %0d, model %0d",
         tag,
         m,
         maps[m].size(),
         model_verdicts[m],
         model_ref.verdict[m]
         ));
  end

  // Check the repaired memories in a second run
  if (any_repairable) begin
    model_command(32'(CMD_REPAIR_APPLY) | 32'h10, "REPAIR_APPLY merge");
    model_run(model_enabled_groups(), program_select, 0, 1'b1, READOUT_STREAM);
    model_check({tag, " after the repair"});
    foreach (memories[i]) begin
      int m;
      m = memories[i];
      if (verdicts[m] != tb_model_pkg::VERDICT_REPAIRABLE) continue;
      check(!mem_fail[m], $sformatf(
            "%s: memory %0d still fails after its repair was applied", tag, m));
    end
    serial_clear_spares();
  end
  tb_fault_pkg::fault_clear();
endtask

// Directed maps at the eight-cell limit, each drawn afresh on every memory
task automatic test_store_limit_boundary();
  int memories[$];
  model_element_t elements[$];
  model_setup();
  store_memories(memories);
  check(memories.size() != 0, "no parallel memory with 12 rows and a column-mux factor of 4");
  if (memories.size() == 0 || !BUILD_HAS_BIRA) return;
  model_only_lanes(memories);
  note($sformatf("store limit on memories %p", memories));

  // March C- in fast-row order, as microcode
  elements.push_back(model_element(0, 1, 0, 0, '{3}));
  elements.push_back(model_element(0, 1, 0, 0, '{1, 4}));
  elements.push_back(model_element(0, 1, 0, 0, '{2, 3}));
  elements.push_back(model_element(1, 1, 0, 0, '{1, 4}));
  elements.push_back(model_element(1, 1, 0, 0, '{2, 3}));
  elements.push_back(model_element(0, 1, 0, 0, '{1}));
  model_load_ucode(elements);

  for (int number = 0; number < STORE_CASES; number++) begin
    for (int variant = 0; variant < 3; variant++) begin
      store_cell_t maps[int][$];
      int verdicts[int];
      int program_select;
      string program_name;
      string tag;
      maps.delete();
      if (variant == 1 && !(number inside {0, 2, 7, 12})) continue;
      if (variant == 2 && !(number inside {0, 2, 3, 7, 12, 17})) continue;
      program_select = variant == 2 ? tb_model_pkg::PROGRAM_UCODE : variant + 1;
      case (variant)
        0: program_name = "March C-";
        1: program_name = "DiagRSMarch";
        default: program_name = "fast-row March C-";
      endcase
      tag = $sformatf("case %0d (%s), %s", number, store_case_name(number), program_name);
      note(tag);
      foreach (memories[i]) begin
        store_cell_t cells[$];
        bit expected;
        expected = store_case_cells(number, store_shape(memories[i]), cells);
        maps[memories[i]] = cells;
        check(store_model_repairable(memories[i], maps[memories[i]]) == expected, $sformatf(
              "%s: the model's search on memory %0d disagrees with the construction of the map",
              tag,
              memories[i]
              ));
      end
      store_run_maps(memories, maps, program_select, tag, verdicts);
    end
  end
endtask

function automatic bit store_holds(input store_cell_t cells[$], input int row, input int column);
  foreach (cells[i]) if (cells[i].row == row && cells[i].column == column) return 1'b1;
  return 1'b0;
endfunction

// Random map near the limit. Half of the maps are the eight-cell pattern with up to two more
// cells on its lines or apart. The others have up to two rows and two columns of one to three
// cells and up to four single cells. Every value is random.
function automatic void store_random_cells(input store_shape_t shape, ref store_cell_t cells[$]);
  store_pattern_t pattern;
  int row;
  int column;
  cells.delete();
  if ($urandom_range(1) == 1) begin
    store_pattern(shape, cells, pattern, -1, 1'($urandom));
    for (int k = $urandom_range(2); k > 0; k--) begin
      case ($urandom_range(
          2
      ))
        0: row = pattern.pair_row[$urandom_range(1)];
        default: row = store_draw_row(shape, pattern.used_rows);
      endcase
      case ($urandom_range(
          2
      ))
        0: column = pattern.pair_column[$urandom_range(1)];
        default: column = store_draw_column(shape, pattern.used_columns);
      endcase
      if (!store_holds(cells, row, column)) store_add(cells, row, column, 1'($urandom));
    end
    return;
  end
  for (int r = $urandom_range(2); r > 0; r--) begin
    row = store_draw_row(shape, pattern.used_rows);
    for (int k = 1 + $urandom_range(2); k > 0; k--) begin
      store_add(cells, row, store_draw_column(shape, pattern.used_columns), 1'($urandom));
    end
  end
  for (int c = $urandom_range(2); c > 0; c--) begin
    column = store_draw_column(shape, pattern.used_columns);
    for (int k = 1 + $urandom_range(2); k > 0; k--) begin
      store_add(cells, store_draw_row(shape, pattern.used_rows), column, 1'($urandom));
    end
  end
  for (int k = $urandom_range(4); k > 0; k--) begin
    store_add(cells, store_draw_row(shape, pattern.used_rows), store_draw_column(
              shape, pattern.used_columns), 1'($urandom));
  end
  if (cells.size() == 0) begin
    store_add(cells, store_draw_row(shape, pattern.used_rows), store_draw_column(
              shape, pattern.used_columns), 1'($urandom));
  end
endfunction

// Random maps of lines and single cells around the limit
task automatic test_store_limit_random();
  int memories[$];
  int maps;
  int repairable;
  int total;
  model_setup();
  store_memories(memories);
  check(memories.size() != 0, "no parallel memory with 12 rows and a column-mux factor of 4");
  if (memories.size() == 0 || !BUILD_HAS_BIRA) return;
  if (!$value$plusargs("MAPS=%d", maps)) maps = 40;
  model_only_lanes(memories);
  repairable = 0;
  total = 0;
  for (int iteration = 0; total < maps; iteration++) begin
    store_cell_t cells[int][$];
    int verdicts[int];
    cells.delete();
    foreach (memories[i]) begin
      store_cell_t drawn[$];
      store_random_cells(store_shape(memories[i]), drawn);
      cells[memories[i]] = drawn;
    end
    store_run_maps(memories, cells, tb_model_pkg::PROGRAM_MARCH_C, $sformatf(
                   "random map %0d", iteration), verdicts);
    foreach (memories[i]) begin
      total++;
      if (verdicts[memories[i]] == tb_model_pkg::VERDICT_REPAIRABLE) repairable++;
    end
    note($sformatf("store limit: %0d maps, %0d repairable by the model", total, repairable));
  end
endtask

// Serial memory of the table with the most rows, at least three
function automatic int confirm_memory();
  int best;
  best = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (!model_ref.serial[m] || model_ref.width[m] < 4 || store_rows(m) < 3) continue;
    if (best < 0 || store_rows(m) > store_rows(best)) best = m;
  end
  return best;
endfunction

// Bits that the predicted records locate at one address of a memory
function automatic void confirm_located(input int memory, input int address, ref int located[$]);
  located.delete();
  foreach (model_ref.expected[key]) begin
    tb_model_pkg::record_fields_t fields;
    fields = tb_model_pkg::record_unpack(64'(key));
    if (fields.memory != memory || fields.address != address || fields.suspect) continue;
    if (!tb_model_pkg::holds(located, fields.bit_index)) located.push_back(fields.bit_index);
  end
endfunction

// Power-on sequence with faults in a serial memory, then the confirmation run from software.
// With one stuck cell the located spare covers it and the memory passes. With two stuck-at-1
// bits in one word of three rows, step 2 locates only the lower bit and the analysis takes its
// column, round 1 of the sequence locates the upper bit, and round 2 confirms both columns.
task automatic test_poweron_confirm(input bit two_faults);
  completion_t entry;
  logic [31:0] verdicts[8];
  logic [31:0] value;
  longint unsigned limit;
  logic [31:0] image[$];
  int memory;
  int group;
  int width;
  int mux_log2;
  int rows[$];
  int column_address;
  int low_bit;
  int high_bit;
  bit covered;
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;
  memory = confirm_memory();
  check(memory >= 0, "no serial memory with three rows and four bits in this configuration");
  if (memory < 0) return;
  group = model_ref.lane_group[memory];
  width = model_ref.width[memory];
  mux_log2 = model_ref.mux_log2[memory];

  // Place the faults away from the entry and exit bits
  column_address = $urandom_range((1 << mux_log2) - 1);
  low_bit = 1 + $urandom_range(width - 4);
  high_bit = low_bit + 1 + $urandom_range(width - 3 - low_bit);
  for (int k = 0; k < (two_faults ? 3 : 1); k++) void'(store_draw_row(store_shape(memory), rows));
  foreach (rows[i]) begin
    int address;
    address = (rows[i] << mux_log2) | column_address;
    if (two_faults) begin
      model_stuck(memory, address, low_bit, 1'b1);
      model_stuck(memory, address, high_bit, 1'b1);
      note($sformatf(
           "memory %0d address %0d: stuck-at-1 at bits %0d and %0d",
           memory,
           address,
           low_bit,
           high_bit
           ));
    end else begin
      model_stuck(memory, address, low_bit, 1'(test_seed));
      note(
          $sformatf(
          "memory %0d address %0d: stuck-at-%0d at bit %0d", memory, address, test_seed % 2, low_bit
          ));
    end
  end

  // Predict the power-on sequence with its confirmation rounds
  poweron_empty_image(image);
  fuse_write_image(image);
  tb_fault_pkg::monitor_clear_all();
  model_ref.predict_power_on(image);
  check(model_ref.run_verdict[0][memory] == tb_model_pkg::VERDICT_UNCONFIRMED, $sformatf(
        "memory %0d: model verdict %0d after the power-on run, the test expects 6",
        memory,
        model_ref.run_verdict[0][memory]
        ));

  // Power on with autostart and stream the log
  sink.clear();
  sink.set_ready();
  autostart = 1'b1;
  core_reset(4);
  @(posedge clk);
  wait_core_ready();
  reg_write(REG_CTRL, 32'h1);
  limit = cycle + 3000000;
  while (!done && cycle < limit) wait_cycles(1000);
  autostart = 1'b0;
  check(done, "power-on sequence did not finish");
  note("power-on sequence done");

  // Check the step records, in sequence order
  foreach (model_ref.power_steps[index]) begin
    pop_completion(entry);
    check(
        entry.valid && entry.source == SRC_AUTO &&
              entry.opcode == model_ref.power_steps[index].opcode &&
              entry.status == model_ref.power_steps[index].status && entry.number == index,
        $sformatf(
        "power-on step %0d: valid %0b seq %0d source %0d opcode %0d %s",
        index,
        entry.valid,
        entry.number,
        entry.source,
        entry.opcode,
        status_name(
            entry.status
        )
        ));
  end
  pop_completion(entry);
  check(!entry.valid, "a completion record after the last power-on step");

  // Check the records, flags and verdicts of the power-on run
  model_drain_stream(20000 + 8 * int'(model_ref.observations));
  model_records = sink.records;
  reg_read(REG_DROP_COUNT, value);
  model_dropped = 64'(value);
  for (int m = 0; m < NUM_MEM; m++) model_verdicts[m] = int'(mem_verdict[m]);
  read_verdicts(verdicts);
  for (int m = 0; m < NUM_MEM; m++) begin
    check(int'(verdict_of(verdicts, m)) == model_verdicts[m], $sformatf(
          "memory %0d: VERDICT %0d differs from mem_verdict %0d",
          m,
          verdict_of(
              verdicts, m
          ),
          model_verdicts[m]
          ));
  end
  model_check("power-on run");
  check(model_dropped == 0, $sformatf("power-on run: %0d observations dropped", model_dropped));

  // The merged apply must put a spare on the cells that the first run located
  model_ref.select_power_run(0);
  foreach (rows[i]) begin
    int located [$];
    int address;
    address = (rows[i] << mux_log2) | column_address;
    confirm_located(memory, address, located);
    note($sformatf("memory %0d address %0d: located bits %p", memory, address, located));
    check(located.size() == 1 && located[0] == low_bit, $sformatf(
          "memory %0d address %0d: the model locates bits %p, the test expects bit %0d",
          memory,
          address,
          located,
          low_bit
          ));
    covered = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (sram_spare_row_en[memory][s] && int'(sram_spare_row[memory][s]) == rows[i]) covered = 1;
      if (sram_spare_col_en[memory][s] &&
          int'(sram_spare_col[memory][s]) == ((low_bit << mux_log2) | column_address)) begin
        covered = 1'b1;
      end
    end
    check(covered, $sformatf(
          "memory %0d: no spare covers the located cell at row %0d", memory, rows[i]));
  end
  for (int m = 0; m < NUM_MEM; m++) begin
    if (m == memory) continue;
    check(sram_spare_row_en[m] == '0 && sram_spare_col_en[m] == '0, $sformatf(
          "fault-free memory %0d has a spare enabled after the power-on sequence", m));
  end

  // Confirm from software: run the group again over the applied repair
  note($sformatf("confirmation run of group %0d", group));
  model_run(group_bit(group), tb_model_pkg::PROGRAM_DIAG_RS, 0, 1'b1, READOUT_STREAM);
  model_check("confirmation run");
  check(model_ref.verdict[memory] == tb_model_pkg::VERDICT_PASS, $sformatf(
        "memory %0d: model verdict %0d in the confirmation run, the test expects pass",
        memory,
        model_ref.verdict[memory]
        ));
  check(!mem_fail[memory], $sformatf("memory %0d failed the confirmation run", memory));
  note($sformatf(
       "confirmation run: memory %0d verdict %0d, model %0d",
       memory,
       model_verdicts[memory],
       model_ref.verdict[memory]
       ));

  // Repeat the procedure once more after a failed confirmation
  if (two_faults) begin
    model_command(32'(CMD_REPAIR_APPLY) | 32'h10, "REPAIR_APPLY merge");
    model_run(group_bit(group), tb_model_pkg::PROGRAM_DIAG_RS, 0, 1'b1, READOUT_STREAM);
    model_check("second confirmation run");
    note($sformatf(
         "second confirmation run: memory %0d verdict %0d, model %0d",
         memory,
         model_verdicts[memory],
         model_ref.verdict[memory]
         ));
  end
  tb_fault_pkg::fault_clear();
endtask

// Dispatch, one process per test
initial begin : run_store_limit_boundary
  wait (dispatch_ready);
  if (test_name == "store_limit_boundary") begin
    dispatch_count++;
    test_store_limit_boundary();
    dispatch_done = 1'b1;
  end
end

initial begin : run_store_limit_random
  wait (dispatch_ready);
  if (test_name == "store_limit_random") begin
    dispatch_count++;
    test_store_limit_random();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_confirm
  wait (dispatch_ready);
  if (test_name == "poweron_confirm") begin
    dispatch_count++;
    test_poweron_confirm(1'b0);
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_confirm_wrong
  wait (dispatch_ready);
  if (test_name == "poweron_confirm_wrong") begin
    dispatch_count++;
    test_poweron_confirm(1'b1);
    dispatch_done = 1'b1;
  end
end
