// Model-based tests

typedef tb_model_pkg::element_t model_element_t;
typedef tb_fault_pkg::fault_t model_fault_t;

localparam int READOUT_STREAM = 0;
localparam int READOUT_STREAM_RANDOM = 1;
localparam int READOUT_AFTER_RUN = 2;
localparam int READOUT_STALLED = 3;

tb_model_pkg::tb_march_model model_ref;
logic [63:0] model_records[$];
longint unsigned model_dropped;
int unsigned model_stall_seed = 1;
int model_verdicts[tb_model_pkg::MODEL_MEM_MAX];

// Build the model from the memory table and the lane reset values
task automatic model_setup();
  model_ref = new(NUM_MEM);
  for (int m = 0; m < NUM_MEM; m++) begin
    model_ref.set_memory(m, int'(MEM_TABLE[m].depth), int'(MEM_TABLE[m].width),
                         int'(MEM_TABLE[m].mux_log2), MEM_TABLE[m].serial, int'(MEM_TABLE[m].group),
                         int'(MEM_TABLE[m].weight));
  end
  model_ref.has_bira = BUILD_HAS_BIRA;
  tb_fault_pkg::fault_clear();
endtask

task automatic model_write_lane(input int memory, input int group, input bit enable,
                                input int weight);
  logic [31:0] word;
  word = '0;
  word[3:0] = 4'(group);
  word[4] = enable;
  word[11:8] = 4'(weight);
  reg_write(REG_LANE + 12'(4 * memory), word);
  model_ref.lane_group[memory]  = group;
  model_ref.lane_enable[memory] = enable;
  model_ref.lane_weight[memory] = weight;
endtask

// Enable only the listed memories, each in its own table group
task automatic model_only_lanes(input int memories[$]);
  for (int m = 0; m < NUM_MEM; m++) begin
    bit wanted;
    wanted = 1'b0;
    foreach (memories[i]) if (memories[i] == m) wanted = 1'b1;
    if (wanted != model_ref.lane_enable[m]) begin
      model_write_lane(m, model_ref.lane_group[m], wanted, model_ref.lane_weight[m]);
    end
  end
endtask

task automatic model_all_lanes();
  for (int m = 0; m < NUM_MEM; m++) begin
    if (!model_ref.lane_enable[m] || model_ref.lane_group[m] != int'(MEM_TABLE[m].group)) begin
      model_write_lane(m, int'(MEM_TABLE[m].group), 1'b1, int'(MEM_TABLE[m].weight));
    end
  end
endtask

task automatic model_set_pause(input int cycles);
  reg_write(REG_PAUSE, 32'(cycles));
  model_ref.pause_cycles = cycles;
endtask

// Write a microcode program
task automatic model_load_ucode(input model_element_t elements[$]);
  model_ref.ucode = elements;
  foreach (elements[e]) begin
    reg_write(REG_UCODE + 12'(8 * e), tb_model_pkg::element_ops_word(elements[e]));
    reg_write(REG_UCODE + 12'(8 * e + 4), tb_model_pkg::element_control_word(elements[e]));
  end
  reg_write(REG_PROG_LEN, 32'(elements.size()));
endtask

function automatic model_element_t model_element(input int order, input int scheme,
                                                 input int background, input int select,
                                                 input int ops[$], input bit right = 1'b0);
  int codes[8];
  for (int i = 0; i < 8; i++) codes[i] = (i < ops.size()) ? ops[i] : 0;
  return tb_model_pkg::make_element(
      order,
      scheme,
      background,
      select,
      right,
      codes[0],
      codes[1],
      codes[2],
      codes[3],
      codes[4],
      codes[5],
      codes[6],
      codes[7]
  );
endfunction

function automatic logic [NUM_GROUP-1:0] model_enabled_groups();
  logic [NUM_GROUP-1:0] mask;
  mask = '0;
  for (int m = 0; m < NUM_MEM; m++) if (model_ref.lane_enable[m]) mask[model_ref.lane_group[m]] = 1;
  return mask;
endfunction

function automatic logic [NUM_GROUP-1:0] model_parallel_groups();
  logic [NUM_GROUP-1:0] mask;
  mask = '0;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.lane_enable[m] && !model_ref.serial[m]) mask[model_ref.lane_group[m]] = 1;
  end
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.lane_enable[m] && model_ref.serial[m]) mask[model_ref.lane_group[m]] = 0;
  end
  return mask;
endfunction

// Pop the whole log through the APB holding register
task automatic model_pop_log(ref logic [63:0] records[$]);
  logic [31:0] valid;
  logic [31:0] low;
  logic [31:0] high;
  forever begin
    reg_write(REG_LOG_POP, 32'h1);
    reg_read(REG_LOG_VALID, valid);
    if (!valid[0]) break;
    reg_read(REG_LOG_LO, low);
    reg_read(REG_LOG_HI, high);
    records.push_back({high, low});
  end
endtask

// Wait until the log has drained to the stream
task automatic model_drain_stream(input int unsigned timeout);
  logic [31:0] count;
  longint unsigned limit;
  limit = cycle + longint'(timeout);
  forever begin
    reg_read(REG_LOG_COUNT, count);
    if (count[7:0] == 0 && !rec_valid) break;
    if (cycle > limit) begin
      check(0, $sformatf("log still holds %0d records after %0d cycles", count[7:0], timeout));
      break;
    end
    wait_cycles(16);
  end
  wait_cycles(4);
endtask

task automatic model_command(input logic [31:0] word, input string what);
  completion_t entry;
  submit_ok(word);
  wait_completion(200000, entry);
  check(entry.valid && entry.status == int'(ST_OK), $sformatf(
        "%s ended with %s", what, status_name(entry.status)));
endtask

task automatic model_clear_log();
  model_command(command_word(CMD_CLEAR_LOG), "CLEAR_LOG");
endtask

// Cycles a run may take: every group one after another, with room for retest and holds
function automatic longint unsigned model_run_bound(input logic [NUM_GROUP-1:0] mask,
                                                    input int retest);
  longint unsigned total;
  total = 0;
  for (int g = 0; g < NUM_GROUP; g++) begin
    if (mask[g]) total += model_ref.group_cycles[g] + 64 * model_ref.group_boundaries[g] + 64;
  end
  return total * (1 + 4 * retest) + 8 * model_ref.observations + 50000;
endfunction

// Predict, run and collect the log. The log is cleared first unless keep_log is set.
task automatic model_run(input logic [NUM_GROUP-1:0] mask, input int program_select,
                         input int retest, input bit hold, input int readout,
                         input bit keep_log = 1'b0);
  completion_t entry;
  logic [31:0] value;
  if (!keep_log) model_clear_log();
  model_records.delete();
  sink.clear();

  // Choose how the log is read
  case (readout)
    READOUT_STREAM: begin
      reg_write(REG_CTRL, 32'h1);
      sink.set_ready();
    end
    READOUT_STREAM_RANDOM: begin
      reg_write(REG_CTRL, 32'h1);
      sink.set_random(40, model_stall_seed);
    end
    READOUT_STALLED: begin
      reg_write(REG_CTRL, 32'h1);
      sink.set_stalled();
    end
    default: reg_write(REG_CTRL, 32'h0);
  endcase

  // Predict from the arrays as they are now, then start
  tb_fault_pkg::monitor_clear_all();
  model_ref.predict(int'(mask), program_select, retest);
  submit_ok(run_word(mask, program_select, retest, hold));
  wait_completion(int'(model_run_bound(mask, retest)), entry);
  check(entry.valid && entry.status == int'(ST_OK), $sformatf(
        "RUN ended with %s", status_name(entry.status)));

  // Collect the log
  case (readout)
    READOUT_STREAM, READOUT_STREAM_RANDOM: begin
      model_drain_stream(20000 + 8 * int'(model_ref.observations));
      model_records = sink.records;
    end
    READOUT_STALLED: ;
    default: model_pop_log(model_records);
  endcase
  reg_read(REG_DROP_COUNT, value);
  model_dropped = 64'(value);
  for (int m = 0; m < NUM_MEM; m++) model_verdicts[m] = int'(mem_verdict[m]);
endtask

// Compare everything the model predicts for the last run
task automatic model_check(input string tag, input bit check_verdicts = 1'b1,
                           input bit check_time = 1'b0);
  logic [31:0] low;
  logic [31:0] high;
  logic [63:0] fail_flags;
  logic [63:0] tested_flags;
  int errors;
  reg_read(REG_FAIL_LO, low);
  reg_read(REG_FAIL_HI, high);
  fail_flags = {high, low};
  reg_read(REG_TESTED_LO, low);
  reg_read(REG_TESTED_HI, high);
  tested_flags = {high, low};
  errors = model_ref.check_log(model_records, model_dropped, tag);
  errors += model_ref.check_results(
      fail_flags, tested_flags, model_verdicts, tag, check_verdicts && BUILD_HAS_BIRA
  );
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.tested[m] && mem_fail[m] != model_ref.failed[m]) begin
      errors++;
      $display("%s: mem_fail[%0d] is %0d, model %0d", tag, m, mem_fail[m], model_ref.failed[m]);
    end
  end
  if (check_time) errors += model_check_time(tag);
  note($sformatf(
       "%s: %0d records, %0d observations, %0d dropped, %0d differences",
       tag,
       model_records.size(),
       model_ref.observations,
       model_dropped,
       errors
       ));
  check(errors == 0, $sformatf("%s: %0d differences from the model", tag, errors));
endtask

// Measured span of each group, from its first SRAM access to its last
function automatic int model_check_time(input string tag);
  int errors;
  errors = 0;
  for (int g = 0; g < NUM_GROUP; g++) begin
    longint unsigned first;
    longint unsigned last;
    bit any;
    if (!model_ref.group_in_run[g]) continue;
    any   = 1'b0;
    first = 0;
    last  = 0;
    for (int m = 0; m < NUM_MEM; m++) begin
      tb_fault_pkg::tb_sram_monitor monitor;
      if (!(model_ref.lane_enable[m] && model_ref.lane_group[m] == g)) continue;
      monitor = tb_fault_pkg::sram_monitor[m];
      if (monitor.access_count == 0) continue;
      if (!any || monitor.first_cycle < first) first = monitor.first_cycle;
      if (!any || monitor.last_cycle > last) last = monitor.last_cycle;
      any = 1'b1;
    end
    if (!any) begin
      $display("%s: group %0d made no SRAM access", tag, g);
      errors++;
      continue;
    end
    errors += model_ref.check_time(g, last - first + 1, tag);
  end
  return errors;
endfunction

// Expected access trace of one memory for the last predicted program
function automatic int model_check_trace(input int memory, input string tag);
  tb_fault_pkg::tb_sram_monitor monitor;
  int position;
  int errors;
  monitor  = tb_fault_pkg::sram_monitor[memory];
  position = 0;
  errors   = 0;
  foreach (model_ref.march[e]) begin
    model_element_t element;
    element = model_ref.march[e];
    if (tb_model_pkg::pause_only(element)) continue;
    for (int k = 0; k < model_ref.depth[memory]; k++) begin
      int address;
      address = tb_model_pkg::step_address(k, model_ref.depth[memory], model_ref.mux_log2[memory],
                                           element.order, element.scheme);
      for (int j = 0; j < element.op_count; j++) begin
        int code;
        int accesses;
        bit write;
        code = element.ops[j];
        accesses = (code == 5 || code == 6) ? 2 : (code == 7 ? 0 : 1);
        write = code == 3 || code == 4;
        for (int a = 0; a < accesses; a++) begin
          if (position >= monitor.trace_address.size()) begin
            if (errors++ < 5) begin
              $display("%s: memory %0d trace ends at access %0d, element %0d step %0d", tag,
                       memory, position, e, k);
            end
          end else if (monitor.trace_address[position] != address ||
                       monitor.trace_write[position] != write) begin
            if (errors++ < 5) begin
              $display("%s: memory %0d access %0d is %s %0d, element %0d step %0d expects %s %0d",
                       tag, memory, position, monitor.trace_write[position] ? "write" : "read",
                       monitor.trace_address[position], e, k, write ? "write" : "read", address);
            end
          end
          position++;
        end
      end
    end
  end
  if (position != monitor.trace_address.size()) begin
    errors++;
    $display("%s: memory %0d made %0d accesses, the program has %0d", tag, memory,
             monitor.trace_address.size(), position);
  end
  return errors;
endfunction

function automatic void model_trace_enable(input int memory, input bit enable);
  tb_fault_pkg::sram_monitor[memory].trace_enable = enable;
endfunction

// Faults
function automatic void model_stuck(input int memory, input int address, input int bit_index,
                                    input bit value);
  tb_fault_pkg::fault_add(tb_fault_pkg::fault_cell(
                          tb_fault_pkg::FAULT_STUCK_AT, memory, address, bit_index, value));
endfunction

function automatic void model_stuck_row(input int memory, input int row, input bit value);
  int columns;
  columns = 1 << model_ref.mux_log2[memory];
  for (int c = 0; c < columns; c++) begin
    for (int b = 0; b < model_ref.width[memory]; b++) begin
      model_stuck(memory, row * columns + c, b, value);
    end
  end
endfunction

function automatic void model_stuck_column(input int memory, input int physical_column,
                                           input bit value);
  int columns;
  int rows;
  columns = 1 << model_ref.mux_log2[memory];
  rows = model_ref.depth[memory] / columns;
  for (int r = 0; r < rows; r++) begin
    model_stuck(memory, r * columns + physical_column % columns, physical_column / columns, value);
  end
endfunction

// Programs used by several tests
function automatic void model_program_orders(ref model_element_t elements[$], input int background,
                                             input int select);
  elements.delete();
  elements.push_back(model_element(2, 0, background, select, '{3}));
  elements.push_back(model_element(0, 0, background, select, '{1, 4, 2}));
  elements.push_back(model_element(1, 0, background, select, '{6, 3}));
  elements.push_back(model_element(0, 1, background, select, '{5, 4}));
  elements.push_back(model_element(1, 1, background, select, '{2, 3, 1}));
  elements.push_back(model_element(0, 2, background, select, '{1, 4}));
  elements.push_back(model_element(1, 2, background, select, '{6, 3, 5}));
  elements.push_back(model_element(2, 1, background, select, '{1}));
endfunction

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

// F1: the same faults read three ways give the same multiset
task automatic test_model_f1_readout_timing();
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
        "f1 readout %s", mode == 0 ? "stream ready" : (mode == 1 ? "stream random" : "after run")));
    check(model_dropped == 0, $sformatf("f1: %0d observations dropped", model_dropped));
  end
endtask

// F2: an open wordline on the widest memory under hold-on-full loses nothing
task automatic test_model_f2_wordline_hold();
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
       "f2: memory %0d, %0d bits, mux %0d",
       memory,
       model_ref.width[memory],
       1 << model_ref.mux_log2[memory]
       ));
  model_only_lanes('{memory});
  model_stuck_row(memory, 1, 1'b1);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("f2_wordline_hold");
  check(model_dropped == 0, $sformatf("f2: %0d observations dropped", model_dropped));
endtask

// F3: mixed depths and mux factors in fast-row and complement order
task automatic test_model_f3_mix(input bit by_depth);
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
  note($sformatf("f3: group %0d", group));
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
  model_check(by_depth ? "f3_depth_mix" : "f3_mux_mix", 1'b1, 1'b1);
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.lane_group[m] != group || !model_ref.lane_enable[m]) continue;
    errors = model_check_trace(m, "f3");
    note($sformatf(
         "f3: memory %0d, %0d accesses traced, %0d out of order or repeated",
         m,
         tb_fault_pkg::sram_monitor[m].trace_address.size(),
         errors
         ));
    check(errors == 0, $sformatf("f3: memory %0d does not visit each address once in order", m));
    model_trace_enable(m, 1'b0);
  end
endtask

// F5: the written word of every background matches the physical pattern
task automatic test_model_f5_background_pattern();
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
      model_check($sformatf("f5 background %0d select %0d", background, select));
      foreach (memories[i]) begin
        tb_fault_pkg::tb_sram_monitor monitor;
        monitor = tb_fault_pkg::sram_monitor[memories[i]];
        check(
            monitor.pattern_writes == 3 * model_ref.depth[memories[i]] && monitor.pattern_errors == 0,
            $sformatf(
            "f5: memory %0d background %0d: %0d writes, %0d off pattern %s",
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

// F6: merges race stream pops. A run fills the stalled log, and a second identical run
// merges into it while the stream is released at a different cycle each time.
task automatic test_model_f6_merge_pop_race();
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
    check(entry.valid && entry.status == int'(ST_OK), "f6: second run did not end OK");
    model_drain_stream(20000);
    reg_read(REG_DROP_COUNT, value);
    foreach (first_run[key]) begin
      if (model_ref.expected.exists(key)) model_ref.expected[key] += first_run[key];
      else model_ref.expected[key] = first_run[key];
    end
    model_ref.observations += first_observations;
    errors = model_ref.check_log(sink.records, 64'(value), $sformatf("f6 offset %0d", offset));
    note($sformatf(
         "f6 offset %0d: %0d records, %0d observations, %0d dropped, %0d differences",
         offset,
         sink.records.size(),
         model_ref.observations,
         value,
         errors
         ));
    check(errors == 0 && value == 0, $sformatf(
          "f6 offset %0d: %0d differences, %0d dropped", offset, errors, value));
  end
endtask

// F12: a stuck column overflows the log under the drop policy, and observations balance
task automatic test_model_f12_stuck_column_overflow();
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
  model_check("f12_stuck_column_overflow");
  check(model_dropped > 0, "f12: the log never overflowed");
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

// DRDF and intra-word read disturb: DiagRSMarch finds them, March C- does not
task automatic test_model_s5_intra_word();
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
  model_check("s5 march_c");
  check(model_ref.observations == 0, "s5: March C- was expected to miss every fault");
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_DIAG_RS, 0, 1'b1, READOUT_STREAM);
  model_check("s5 diag_rs");
  foreach (memories[i]) begin
    check(model_ref.failed[memories[i]], $sformatf(
          "s5: DiagRSMarch misses the fault of memory %0d in the model", memories[i]));
  end
endtask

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

`include "model_campaigns.svh"
