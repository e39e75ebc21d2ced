// Comparator lane stress

// An intermittent cell of this probability fires on every read
localparam int LANE_ALWAYS = 65536;

// Ways of reading the log during a run
localparam int LANE_READ_STREAM = 0;
localparam int LANE_READ_AT_END = 1;
localparam int LANE_READ_READY = 2;
localparam int LANE_READ_STALLED = 3;

// What a run may do to the log
localparam int LANE_NO_DROPS = 0;
localparam int LANE_DROPS_ALLOWED = 1;
localparam int LANE_DROPS_REQUIRED = 2;

bit lane_stall_run = 1'b0;
logic [63:0] lane_popped[$];
int lane_log_depth = 64;

// Faults
function automatic void lane_invert_cell(input int memory, input int address, input int bit_index);
  model_fault_t fault;
  fault =
      tb_fault_pkg::fault_cell(tb_fault_pkg::FAULT_INTERMITTENT, memory, address, bit_index, 1'b0);
  fault.probability = LANE_ALWAYS;
  fault.seed = 1;
  tb_fault_pkg::fault_add(fault);
endfunction

function automatic void lane_invert_word(input int memory, input int address);
  for (int b = 0; b < model_ref.width[memory]; b++) lane_invert_cell(memory, address, b);
endfunction

function automatic void lane_intermittent(input int memory, input int address, input int bit_index,
                                          input int probability);
  model_fault_t fault;
  fault =
      tb_fault_pkg::fault_cell(tb_fault_pkg::FAULT_INTERMITTENT, memory, address, bit_index, 1'b0);
  fault.probability = probability;
  fault.seed = $urandom;
  tb_fault_pkg::fault_add(fault);
endfunction

function automatic void lane_deceptive(input int memory, input int address, input int bit_index,
                                       input bit value);
  tb_fault_pkg::fault_add(tb_fault_pkg::fault_cell(
                          tb_fault_pkg::FAULT_DECEPTIVE_READ, memory, address, bit_index, value));
endfunction

// Enabled memories of one group
function automatic void lane_members(input int group, ref int lanes[$]);
  lanes.delete();
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.lane_enable[m] && model_ref.lane_group[m] == group) lanes.push_back(m);
  end
endfunction

function automatic int lane_shallowest(input int lanes[$]);
  int depth;
  depth = MAX_DEPTH + 1;
  foreach (lanes[i]) if (model_ref.depth[lanes[i]] < depth) depth = model_ref.depth[lanes[i]];
  return depth;
endfunction

// Vary rec_ready until told to stop: stalled, random or ready, for random spans
task automatic lane_stall_driver();
  while (lane_stall_run) begin
    int unsigned pick;
    int unsigned span;
    pick = $urandom_range(99);
    span = $urandom_range(10, 800);
    if (pick < 30) sink.set_stalled();
    else if (pick < 80) sink.set_random($urandom_range(5, 70), $urandom);
    else sink.set_ready();
    for (int unsigned c = 0; c < span && lane_stall_run; c++) @(posedge clk);
  end
endtask

function automatic longint unsigned lane_bound(input logic [NUM_GROUP-1:0] mask, input int retest);
  return 3 * model_run_bound(mask, retest) + 16 * model_ref.observations + 200000;
endfunction

// Reads at the SRAM port of every memory of the run, retest reads included, in model order
function automatic int lane_check_reads(input string tag);
  int errors;
  errors = 0;
  for (int m = 0; m < NUM_MEM; m++) begin
    tb_fault_pkg::tb_sram_monitor monitor;
    int reads;
    int first_difference;
    if (!(model_ref.lane_enable[m] && model_ref.group_in_run[model_ref.lane_group[m]])) continue;
    monitor = tb_fault_pkg::sram_monitor[m];
    reads = 0;
    first_difference = -1;
    foreach (monitor.trace_write[i]) begin
      if (monitor.trace_write[i]) continue;
      if (first_difference < 0 && (reads >= model_ref.read_address[m].size() ||
                                   monitor.trace_address[i] != model_ref.read_address[m][reads]))
        first_difference = reads;
      reads++;
    end
    if (reads != model_ref.sram_reads[m] || first_difference >= 0) begin
      errors++;
      $display("%s: memory %0d made %0d reads, the model %0d, first difference at read %0d", tag,
               m, reads, model_ref.sram_reads[m], first_difference);
    end
  end
  return errors;
endfunction

task automatic lane_setup();
  logic [31:0] value;
  model_setup();
  for (int m = 0; m < NUM_MEM; m++) model_trace_enable(m, 1'b1);
  reg_read(REG_BUILD, value);
  lane_log_depth = int'(value[22:16]);
  reg_write(REG_HOLD_TIMEOUT, 32'hFFFF);
endtask

// Records of each retest class in the last prediction
function automatic string lane_class_text();
  int count[4];
  count = '{0, 0, 0, 0};
  foreach (model_ref.expected[key]) count[int'(key[46:45])]++;
  return $sformatf(
      "%0d none, %0d stable, %0d intermittent, %0d retest-only keys",
      count[0],
      count[1],
      count[2],
      count[3]
  );
endfunction

// Wait for the end of the run from the busy pin
task automatic lane_wait_quiet(input longint unsigned timeout, input string tag);
  longint unsigned limit;
  limit = cycle + timeout;
  wait_cycles(4);
  while (busy && cycle < limit) @(posedge clk);
  check(!busy, $sformatf("%s: still busy after %0d cycles", tag, timeout));
  wait_cycles(4);
endtask

// Hold the stream, then count what the log still holds, with the record on rec_data
task automatic lane_freeze_log(output int left);
  logic [31:0] value;
  sink.set_stalled();
  wait_cycles(12);
  reg_read(REG_LOG_COUNT, value);
  left = int'(value[7:0]) + int'(rec_valid);
endtask

// Read what is left after the run: the stream released, or pops through APB
task automatic lane_read_rest(input int readout, input int left, input string tag);
  int earlier;
  if (readout == LANE_READ_AT_END) begin
    model_pop_log(lane_popped);
    check(lane_popped.size() == left, $sformatf(
          "%s: LOG_COUNT gave %0d records after the run, %0d popped", tag, left, lane_popped.size()
          ));
  end else begin
    earlier = sink.records.size();
    sink.set_ready();
    model_drain_stream(20000 + 4 * left);
    check(sink.records.size() - earlier == left, $sformatf(
          "%s: LOG_COUNT and rec_valid gave %0d records after the run, %0d streamed",
          tag,
          left,
          sink.records.size() - earlier
          ));
  end
endtask

// Overflow flags follow the drop count
task automatic lane_check_overflow(input string tag);
  logic [31:0] value;
  reg_read(REG_STATUS, value);
  check(value[7] == (model_dropped != 0), $sformatf(
        "%s: STATUS overflow flag %0b with %0d dropped", tag, value[7], model_dropped));
  reg_read(REG_IRQ_STATUS, value);
  check(value[2] == (model_dropped != 0), $sformatf(
        "%s: IRQ_STATUS overflow bit %0b with %0d dropped", tag, value[2], model_dropped));
  reg_write(REG_IRQ_STATUS, 32'h4);
endtask

// Predict, run with the chosen readout, then check records, counters, flags, verdicts and reads
task automatic lane_run(input logic [NUM_GROUP-1:0] mask, input int program_select,
                        input int retest, input bit hold, input int readout, input int drop_rule,
                        input string tag);
  completion_t entry;
  logic [31:0] value;
  int left;
  int errors;
  model_clear_log();
  sink.clear();
  if (readout == LANE_READ_STALLED) sink.set_stalled();
  else sink.set_ready();
  lane_popped.delete();
  reg_write(REG_IRQ_STATUS, 32'h4);
  reg_write(REG_CTRL, readout == LANE_READ_AT_END ? 32'h0 : 32'h1);
  tb_fault_pkg::monitor_clear_all();
  model_ref.predict(int'(mask), program_select, retest);
  note($sformatf(
       "%s: program %0d, retest %0d, %s, %s readout, %0d keys, %0d observations",
       tag,
       program_select,
       retest,
       hold ? "hold" : "drop",
       readout == LANE_READ_AT_END ? "end" : (readout == LANE_READ_READY ? "ready" :
                                                (readout == LANE_READ_STALLED ? "stalled" : "random")),
       model_ref.expected.num(),
       model_ref.observations
       ));
  note($sformatf("%s: %s", tag, lane_class_text()));

  // Run with the stream stalled at random
  lane_stall_run = readout == LANE_READ_STREAM;
  fork
    lane_stall_driver();
    begin
      submit_ok(run_word(mask, program_select, retest, hold));
      lane_wait_quiet(lane_bound(mask, retest), tag);
      lane_stall_run = 1'b0;
    end
  join
  pop_completion(entry);
  check(entry.valid && entry.status == int'(ST_OK), $sformatf(
        "%s: RUN ended with %s", tag, status_name(entry.status)));

  // Counters as the run left them, then the rest of the log
  lane_freeze_log(left);
  reg_read(REG_DROP_COUNT, value);
  model_dropped = 64'(value);
  lane_read_rest(readout, left, tag);
  model_records = sink.records;
  foreach (lane_popped[i]) model_records.push_back(lane_popped[i]);
  for (int m = 0; m < NUM_MEM; m++) model_verdicts[m] = int'(mem_verdict[m]);
  note($sformatf(
       "%s: %0d records streamed, %0d popped, %0d left at the end, %0d dropped",
       tag,
       sink.records.size(),
       lane_popped.size(),
       left,
       model_dropped
       ));

  // Multiset, classes, balance, flags and verdicts, then the reads at the SRAM ports
  model_check(tag);
  errors = lane_check_reads(tag);
  check(errors == 0, $sformatf("%s: %0d memories with other reads than the model", tag, errors));
  if (drop_rule == LANE_NO_DROPS) begin
    check(model_dropped == 0, $sformatf("%s: %0d observations dropped", tag, model_dropped));
  end
  if (drop_rule == LANE_DROPS_REQUIRED) begin
    check(model_dropped > 0, $sformatf("%s: the log never overflowed", tag));
  end
  lane_check_overflow(tag);
  check(sink.protocol_errors == 0, $sformatf(
        "%s: %0d stream protocol errors", tag, sink.protocol_errors));
endtask

// Groups of the table with at least two enabled lanes, parallel or serial
function automatic logic [NUM_GROUP-1:0] lane_shared_groups(input bit serial_groups);
  logic [NUM_GROUP-1:0] mask;
  mask = '0;
  for (int g = 0; g < NUM_GROUP; g++) begin
    int lanes[$];
    lane_members(g, lanes);
    if (lanes.size() < 2 || model_ref.serial[lanes[0]] != serial_groups) continue;
    mask[g] = 1'b1;
  end
  return mask;
endfunction

// Every lane of a group fails the reads of the first steps of every up and down element: a
// read-inverting bit (a whole word on serial lanes) at the addresses that those steps visit
// on each lane, a stuck wordline, and a stuck column on the shallow parallel lanes
function automatic void lane_flood_faults(input logic [NUM_GROUP-1:0] mask, input int window);
  for (int g = 0; g < NUM_GROUP; g++) begin
    int lanes [$];
    int steps;
    if (!mask[g]) continue;
    lane_members(g, lanes);
    steps = lane_shallowest(lanes);
    if (steps > window) steps = window;
    foreach (lanes[i]) begin
      bit taken[int];
      int memory;
      int depth;
      int bit_index;
      taken.delete();
      memory = lanes[i];
      depth = model_ref.depth[memory];
      bit_index = $urandom_range(model_ref.width[memory] - 1);
      for (int k = 0; k < steps; k++) begin
        taken[k] = 1'b1;
        taken[depth-1-k] = 1'b1;
        taken[lane_shallowest(lanes)-1-k] = 1'b1;
      end
      foreach (taken[address]) begin
        if (model_ref.serial[memory]) lane_invert_word(memory, address);
        else lane_invert_cell(memory, address, bit_index);
      end
      if (model_ref.serial[memory]) continue;
      model_stuck_row(memory, $urandom_range((depth >> model_ref.mux_log2[memory]) - 1),
                      1'($urandom));
      if (depth <= 64) begin
        model_stuck_column(memory, $urandom_range(
                           (model_ref.width[memory] << model_ref.mux_log2[memory]) - 1),
                           1'($urandom));
      end
    end
  end
endfunction

// Every lane of a group failing the same reads, under both policies and three readouts
task automatic test_lane_group_flood();
  model_element_t elements[$];
  logic [NUM_GROUP-1:0] parallel_mask;
  logic [NUM_GROUP-1:0] serial_mask;
  logic [NUM_GROUP-1:0] mask;
  int programs[6];
  int retests[6];
  bit holds[6];
  int readouts[6];
  int rules[6];
  lane_setup();
  parallel_mask = lane_shared_groups(1'b0);
  serial_mask   = lane_shared_groups(1'b1);
  if (parallel_mask == 0) parallel_mask = model_parallel_groups();
  mask = parallel_mask | serial_mask;
  note($sformatf("group_flood: parallel groups %b, serial groups %b", parallel_mask, serial_mask));
  lane_flood_faults(parallel_mask, 24);
  lane_flood_faults(serial_mask, 2);
  lane_double_program(elements);
  model_load_ucode(elements);

  // Program, retest, policy, readout and drops of each round
  programs = '{
      tb_model_pkg::PROGRAM_DIAG_RS,
      tb_model_pkg::PROGRAM_UCODE,
      tb_model_pkg::PROGRAM_MARCH_C,
      tb_model_pkg::PROGRAM_DIAG_RS,
      tb_model_pkg::PROGRAM_MARCH_C,
      tb_model_pkg::PROGRAM_UCODE
  };
  retests = '{1, 7, 7, 0, 1, 7};
  holds = '{1, 0, 1, 1, 1, 0};
  readouts = '{
      LANE_READ_STREAM,
      LANE_READ_AT_END,
      LANE_READ_STREAM,
      LANE_READ_STREAM,
      LANE_READ_AT_END,
      LANE_READ_STREAM
  };
  rules = '{
      LANE_NO_DROPS,
      LANE_DROPS_REQUIRED,
      LANE_NO_DROPS,
      LANE_NO_DROPS,
      LANE_DROPS_REQUIRED,
      LANE_DROPS_ALLOWED
  };
  for (int round = 0; round < 6; round++) begin
    int timeout;
    timeout = (holds[round] && readouts[round] == LANE_READ_AT_END) ? $urandom_range(64, 256) :
        32'hFFFF;
    reg_write(REG_HOLD_TIMEOUT, 32'(timeout));
    lane_run(mask, programs[round], retests[round], holds[round], readouts[round], rules[round],
             $sformatf("group_flood round %0d", round));
    for (int m = 0; m < NUM_MEM; m++) begin
      if (!(model_ref.lane_enable[m] && mask[model_ref.lane_group[m]])) continue;
      check(model_ref.memory_observations[m] > 0, $sformatf(
            "group_flood round %0d: memory %0d has no failing read in the model", round, m));
    end
  end
  reg_write(REG_HOLD_TIMEOUT, 32'hFFFF);
endtask

// Double reads of every order and scheme, with reads before and after the write
function automatic void lane_double_program(ref model_element_t elements[$]);
  elements.delete();
  elements.push_back(model_element(2, 0, 0, 0, '{3}, 1'b0));
  elements.push_back(model_element(0, 0, 0, 0, '{5, 4}, 1'b1));
  elements.push_back(model_element(1, 1, 0, 0, '{6, 3, 5}, 1'b0));
  elements.push_back(model_element(0, 2, 0, 0, '{5, 5}, 1'b1));
  elements.push_back(model_element(1, 0, 0, 0, '{4, 6}, 1'b0));
  elements.push_back(model_element(0, 0, 0, 0, '{6, 2}, 1'b1));
endfunction

// Double reads of parallel and serial lanes split by which read failed
function automatic void lane_double_counts(output int parallel_split[2], output int serial_split[2],
                                           output int both);
  parallel_split = '{0, 0};
  serial_split = '{0, 0};
  both = 0;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.serial[m]) begin
      serial_split[0] += model_ref.double_first_only[m];
      serial_split[1] += model_ref.double_second_only[m];
    end else begin
      parallel_split[0] += model_ref.double_first_only[m];
      parallel_split[1] += model_ref.double_second_only[m];
    end
    both += model_ref.double_both[m];
  end
endfunction

int lane_cross_address[$];
int lane_cross_second [$];
int lane_cross_first  [$];

// Intermittent cells that double reads see, and deceptive read-destructive cells whose first
// read passes and second read fails
function automatic void lane_split_faults();
  for (int m = 0; m < NUM_MEM; m++) begin
    int width;
    width = model_ref.width[m];
    for (int k = 0; k < 4; k++) begin
      int bit_index;
      bit_index = $urandom_range(width - 1);
      if (model_ref.serial[m] && k < 2) bit_index = k == 0 ? 0 : width - 1;
      lane_intermittent(m, $urandom_range(model_ref.depth[m] - 1), bit_index, $urandom_range(
                        20000, 45000));
    end
    lane_deceptive(m, $urandom_range(model_ref.depth[m] - 1),
                   model_ref.serial[m] ? width - 1 : $urandom_range(width - 1), 1'b0);
  end

  // One lane fails only the second read where another lane of its group fails only the first
  lane_cross_address.delete();
  lane_cross_second.delete();
  lane_cross_first.delete();
  for (int g = 0; g < NUM_GROUP; g++) begin
    int lanes[$];
    int address;
    lane_members(g, lanes);
    if (lanes.size() < 2 || model_ref.serial[lanes[0]]) continue;
    address = $urandom_range(lane_shallowest(lanes) - 1);
    lane_deceptive(lanes[0], address, 0, 1'b0);
    lane_intermittent(lanes[1], address, 0, 32768);
    lane_cross_address.push_back(address);
    lane_cross_second.push_back(lanes[0]);
    lane_cross_first.push_back(lanes[1]);
  end
endfunction

// Double reads at which one lane failed only the second read and the other only the first
function automatic int lane_cross_splits();
  int count;
  count = 0;
  foreach (lane_cross_address[i]) begin
    logic [3:0] failed[int];
    failed.delete();
    foreach (model_ref.expected[key]) begin
      int memory;
      int lane;
      int operation;
      logic [3:0] mask;
      memory = int'(key[5:0]);
      if (int'(key[19:6]) != lane_cross_address[i]) continue;
      if (int'(key[46:45]) == tb_model_pkg::CLASS_RETEST_ONLY) continue;
      if (memory == lane_cross_second[i]) lane = 0;
      else if (memory == lane_cross_first[i]) lane = 1;
      else continue;
      operation = int'(key[35:28]);
      mask = 4'b0001 << (2 * lane + int'(key[42]));
      if (failed.exists(operation)) failed[operation] = failed[operation] | mask;
      else failed[operation] = mask;
    end

    // First lane: second read only, second lane: first read only
    foreach (failed[operation]) if (failed[operation] == 4'b0110) count++;
  end
  return count;
endfunction

// First read fails and second passes, and the reverse, with retest on parallel and serial lanes
task automatic test_lane_double_read_split();
  model_element_t elements[$];
  int parallel_split[2];
  int serial_split[2];
  int parallel_total[2];
  int serial_total[2];
  int both;
  int draw;
  int cross_total;
  bit found;
  lane_setup();
  cross_total = 0;
  lane_double_program(elements);
  model_load_ucode(elements);

  // Draw faults until both splits show on both kinds of lane
  found = 1'b0;
  for (draw = 0; draw < 100 && !found; draw++) begin
    tb_fault_pkg::fault_clear();
    lane_split_faults();
    model_ref.predict(int'(model_enabled_groups()), tb_model_pkg::PROGRAM_UCODE, 3);
    lane_double_counts(parallel_split, serial_split, both);
    found = parallel_split[0] > 0 && parallel_split[1] > 0 && serial_split[0] > 0 &&
        serial_split[1] > 0 && (lane_cross_address.size() == 0 || lane_cross_splits() > 0);
  end
  check(found, "double_read_split: no fault draw splits double reads on both kinds of lane");
  note($sformatf("double_read_split: draw %0d", draw));

  // Microcode and DiagRSMarch with retest counts from 1 to 7
  parallel_total = '{0, 0};
  serial_total   = '{0, 0};
  for (int round = 0; round < 5; round++) begin
    string tag;
    int retest;
    int program_select;
    retest = round == 0 ? 1 : (round == 1 ? 7 : $urandom_range(2, 6));
    program_select = round % 2 == 0 ? tb_model_pkg::PROGRAM_UCODE : tb_model_pkg::PROGRAM_DIAG_RS;
    tag = $sformatf("double_read_split round %0d", round);
    lane_run(model_enabled_groups(), program_select, retest, 1'b1,
             round == 4 ? LANE_READ_READY : LANE_READ_STREAM, LANE_NO_DROPS, tag);
    lane_double_counts(parallel_split, serial_split, both);
    note($sformatf(
         "%s: parallel %0d first-only and %0d second-only, serial %0d and %0d, %0d both, %0d split across two lanes",
         tag,
         parallel_split[0],
         parallel_split[1],
         serial_split[0],
         serial_split[1],
         both,
         lane_cross_splits()
         ));
    cross_total += lane_cross_splits();
    for (int i = 0; i < 2; i++) begin
      parallel_total[i] += parallel_split[i];
      serial_total[i] += serial_split[i];
    end
  end
  check(
      parallel_total[0] > 0 && parallel_total[1] > 0 && serial_total[0] > 0 && serial_total[1] > 0,
      "double_read_split: the runs did not split double reads both ways");
  check(lane_cross_address.size() == 0 || cross_total > 0,
        "double_read_split: no double read split across two lanes of a group");
endtask

// Steps (group, address, element, operation, second read) with retest-only records in two or
// more lanes, and the memories with any retest-only record
function automatic void lane_retest_only_spread(output int shared_steps, output int memories);
  bit lanes[longint unsigned][int];
  bit seen [int];
  foreach (model_ref.expected[key]) begin
    longint unsigned step;
    int memory;
    if (int'(key[46:45]) != tb_model_pkg::CLASS_RETEST_ONLY) continue;
    memory = int'(key[5:0]);
    step = (longint'(model_ref.lane_group[memory]) << 40) | (longint'(key[19:6]) << 16) |
        longint'(key[42:28]);
    lanes[step][memory] = 1'b1;
    seen[memory] = 1'b1;
  end
  shared_steps = 0;
  foreach (lanes[step]) if (lanes[step].num() > 1) shared_steps++;
  memories = seen.num();
endfunction

// Words that fail every read in one bit beside rarely failing cells, at addresses shared by
// the lanes of a group, and at one address per lane where the other lanes only hold cells that
// a retest they must not get would disturb
function automatic void lane_retest_only_faults();
  for (int g = 0; g < NUM_GROUP; g++) begin
    int lanes [$];
    int shared[$];
    int steps;
    lane_members(g, lanes);
    if (lanes.size() == 0 || model_ref.serial[lanes[0]]) continue;
    steps = lane_shallowest(lanes);
    for (int k = 0; k < 3 && k < steps - 1; k++) begin
      int address;
      do address = $urandom_range(steps - 1); while (tb_model_pkg::holds(shared, address));
      shared.push_back(address);
    end
    foreach (lanes[i]) begin
      int memory;
      int width;
      int lone;
      memory = lanes[i];
      width  = model_ref.width[memory];
      foreach (shared[j]) begin
        int fail_bit;
        fail_bit = $urandom_range(width - 1);
        lane_invert_cell(memory, shared[j], fail_bit);
        for (int k = 1; k <= 2 && k < width; k++) begin
          lane_intermittent(memory, shared[j], (fail_bit + k) % width, $urandom_range(5000, 22000));
        end
      end
      if (width < 2) continue;
      do lone = $urandom_range(steps - 1); while (tb_model_pkg::holds(shared, lone));
      lane_invert_cell(memory, lone, 0);
      lane_intermittent(memory, lone, 1, $urandom_range(8000, 30000));
      foreach (lanes[j]) begin
        if (j == i) continue;
        lane_intermittent(lanes[j], lone, $urandom_range(model_ref.width[lanes[j]] - 1),
                          $urandom_range(20000, 40000));
      end
    end
  end
endfunction

// Several lanes fail one read, and some of their bits fail only on retest
task automatic test_lane_retest_only_lanes();
  model_element_t elements[$];
  logic [NUM_GROUP-1:0] mask;
  int shared_steps;
  int memories;
  int shared_total;
  int retest_only_memories;
  bit several_lanes;
  bit found;
  int draw;
  lane_setup();
  mask = model_parallel_groups();
  several_lanes = lane_shared_groups(1'b0) != 0;
  lane_double_program(elements);
  model_load_ucode(elements);

  // Draw until retest-only records show in several lanes
  found = 1'b0;
  for (draw = 0; draw < 100 && !found; draw++) begin
    tb_fault_pkg::fault_clear();
    lane_retest_only_faults();
    model_ref.predict(int'(mask), tb_model_pkg::PROGRAM_MARCH_C, 3);
    lane_retest_only_spread(shared_steps, memories);
    found = several_lanes ? shared_steps > 0 : memories > 1;
  end
  check(found, "retest_only_lanes: no fault draw gives retest-only records on several lanes");
  note($sformatf("retest_only_lanes: draw %0d, groups %b", draw, mask));

  shared_total = 0;
  retest_only_memories = 0;
  for (int round = 0; round < 5; round++) begin
    string tag;
    int retest;
    int program_select;
    case (round)
      0: begin
        retest = 1;
        program_select = tb_model_pkg::PROGRAM_MARCH_C;
      end
      1: begin
        retest = 7;
        program_select = tb_model_pkg::PROGRAM_DIAG_RS;
      end
      2: begin
        retest = $urandom_range(2, 6);
        program_select = tb_model_pkg::PROGRAM_UCODE;
      end
      3: begin
        retest = 7;
        program_select = tb_model_pkg::PROGRAM_MARCH_C;
      end
      default: begin
        retest = $urandom_range(1, 7);
        program_select = tb_model_pkg::PROGRAM_DIAG_RS;
      end
    endcase
    tag = $sformatf("retest_only_lanes round %0d", round);
    lane_run(mask, program_select, retest, 1'b1, round == 3 ? LANE_READ_READY : LANE_READ_STREAM,
             LANE_NO_DROPS, tag);
    lane_retest_only_spread(shared_steps, memories);
    note($sformatf(
         "%s: %0d steps with retest-only records in several lanes, %0d memories with any",
         tag,
         shared_steps,
         memories
         ));
    shared_total += shared_steps;
    if (memories > retest_only_memories) retest_only_memories = memories;
  end
  check(several_lanes ? shared_total > 0 : retest_only_memories > 1, $sformatf(
        "retest_only_lanes: %0d shared steps and at most %0d memories with retest-only records",
        shared_total,
        retest_only_memories
        ));
endtask

// Down elements of every scheme, the last one a double read, so that the last read of each
// element and of the program is at address 0
function automatic void lane_down_program(ref model_element_t elements[$]);
  elements.delete();
  elements.push_back(model_element(2, 0, 0, 0, '{3}, 1'b0));
  elements.push_back(model_element(1, 0, 0, 0, '{1, 4}, 1'b1));
  elements.push_back(model_element(1, 1, 0, 0, '{6, 3}, 1'b0));
  elements.push_back(model_element(1, 2, 0, 0, '{1, 5}, 1'b1));
  elements.push_back(model_element(0, 0, 0, 0, '{5}, 1'b0));
  elements.push_back(model_element(1, 0, 0, 0, '{5}, 1'b1));
endfunction

// Failing reads at the first and last address of every lane, with retest
task automatic test_lane_last_address_retest();
  model_element_t elements[$];
  logic [NUM_GROUP-1:0] mask;
  int deepest;
  int rounds;
  lane_setup();
  mask = model_enabled_groups();
  deepest = 0;
  for (int m = 0; m < NUM_MEM; m++) begin
    int width;
    int last;
    int bits  [$];
    width = model_ref.width[m];
    last  = model_ref.depth[m] - 1;
    if (model_ref.depth[m] > deepest) deepest = model_ref.depth[m];
    if (model_ref.serial[m]) begin
      lane_invert_word(m, 0);
      lane_invert_word(m, last);
      continue;
    end

    // Distinct bits where the width allows
    for (int k = 0; k < 4; k++) bits.push_back((k * (width + 3) / 4) % width);
    lane_invert_cell(m, 0, bits[0]);
    lane_invert_cell(m, last, bits[1]);
    if (bits[2] != bits[0]) lane_deceptive(m, 0, bits[2], 1'b0);
    if (bits[3] != bits[0] && bits[3] != bits[2]) lane_intermittent(m, 0, bits[3], 25000);
  end
  lane_down_program(elements);
  model_load_ucode(elements);

  // The long built-in programs only where the deepest memory is small
  rounds = deepest > 2048 ? 2 : 5;
  note($sformatf("last_address_retest: deepest memory %0d words, %0d rounds", deepest, rounds));
  for (int round = 0; round < rounds; round++) begin
    string tag;
    int retest;
    int program_select;
    case (round)
      0: begin
        retest = 1;
        program_select = tb_model_pkg::PROGRAM_UCODE;
      end
      1: begin
        retest = 7;
        program_select = tb_model_pkg::PROGRAM_UCODE;
      end
      2: begin
        retest = $urandom_range(2, 6);
        program_select = tb_model_pkg::PROGRAM_MARCH_C;
      end
      3: begin
        retest = 7;
        program_select = tb_model_pkg::PROGRAM_DIAG_RS;
      end
      default: begin
        retest = $urandom_range(1, 7);
        program_select = tb_model_pkg::PROGRAM_UCODE;
      end
    endcase
    tag = $sformatf("last_address_retest round %0d", round);
    lane_run(mask, program_select, retest, 1'b1,
             round % 2 == 0 ? LANE_READ_STREAM : LANE_READ_READY, LANE_NO_DROPS, tag);
    for (int m = 0; m < NUM_MEM; m++) begin
      bit at_end;
      at_end = 1'b0;
      foreach (model_ref.expected[key]) begin
        if (int'(key[5:0]) == m && int'(key[19:6]) == 0 && int'(key[46:45]) != 0) at_end = 1'b1;
      end
      check(at_end, $sformatf("%s: memory %0d has no retested failure at address 0", tag, m));
    end
  end
endtask

// Back-to-back reads and double reads across element boundaries
function automatic void lane_burst_program(ref model_element_t elements[$]);
  elements.delete();
  elements.push_back(model_element(0, 0, 0, 0, '{3}, 1'b0));
  elements.push_back(model_element(0, 0, 0, 0, '{1, 1, 5, 1, 1}, 1'b1));
  elements.push_back(model_element(1, 0, 0, 0, '{5, 5, 5, 5}, 1'b0));
  elements.push_back(model_element(0, 2, 0, 0, '{1, 4, 2, 6}, 1'b1));
  elements.push_back(model_element(1, 1, 0, 0, '{6}, 1'b0));
endfunction

// The widest parallel memory fails in every bit of every read, one read per cycle
task automatic test_lane_wide_back_to_back();
  model_element_t elements[$];
  logic [NUM_GROUP-1:0] mask;
  int wide;
  int serial_memory;
  int lanes[$];
  lane_setup();
  wide = -1;
  serial_memory = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.serial[m]) begin
      if (serial_memory < 0 || model_ref.depth[m] * model_ref.width[m] <
          model_ref.depth[serial_memory] * model_ref.width[serial_memory]) begin
        serial_memory = m;
      end
    end else if (wide < 0 || model_ref.width[m] > model_ref.width[wide] ||
                 (model_ref.width[m] == model_ref.width[wide] &&
                  model_ref.depth[m] < model_ref.depth[wide])) begin
      wide = m;
    end
  end
  note($sformatf(
       "wide_back_to_back: memory %0d, %0d words of %0d bits, mux %0d, serial memory %0d",
       wide,
       model_ref.depth[wide],
       model_ref.width[wide],
       1 << model_ref.mux_log2[wide],
       serial_memory
       ));

  // Every bit of the first words, and every serial word
  for (int a = 0; a < model_ref.depth[wide] && a < 4; a++) lane_invert_word(wide, a);
  if (serial_memory >= 0) begin
    for (int a = 0; a < model_ref.depth[serial_memory] && a < 16; a++) begin
      lane_invert_word(serial_memory, a);
    end
  end
  lane_burst_program(elements);
  model_load_ucode(elements);

  // The wide memory alone in its group, so that its element boundaries follow each other
  lanes.push_back(wide);
  if (serial_memory >= 0) lanes.push_back(serial_memory);
  model_only_lanes(lanes);
  mask = model_enabled_groups();
  for (int round = 0; round < 6; round++) begin
    string tag;
    int retest;
    int readout;
    int rule;
    bit hold;
    tag = $sformatf("wide_back_to_back round %0d", round);
    retest = round < 2 || round == 4 ? 0 : (round == 2 ? 1 : 7);
    hold = round != 4;
    readout = round == 0 || round == 3 ? LANE_READ_READY :
        (round >= 4 ? LANE_READ_AT_END : LANE_READ_STREAM);
    rule = round >= 4 ? LANE_DROPS_REQUIRED : LANE_NO_DROPS;
    reg_write(REG_HOLD_TIMEOUT, round == 5 ? 32'($urandom_range(40, 200)) : 32'hFFFF);
    lane_run(mask, tb_model_pkg::PROGRAM_UCODE, retest, hold, readout, rule, tag);
  end

  // Its whole group again, the wide memory at the start of the element only
  model_all_lanes();
  lane_members(model_ref.lane_group[wide], lanes);
  if (serial_memory >= 0) lanes.push_back(serial_memory);
  model_only_lanes(lanes);
  reg_write(REG_HOLD_TIMEOUT, 32'hFFFF);
  lane_run(model_enabled_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, LANE_READ_STREAM,
           LANE_NO_DROPS, "wide_back_to_back whole group");
  model_all_lanes();
endtask

// Cycles, from the first SRAM access of the run, of the reads of one memory at its failing
// addresses
int lane_time_memory = -1;
bit lane_time_started = 1'b0;
bit lane_time_address[int];
longint unsigned lane_time_start;
longint unsigned lane_fail_times[$];
int lane_failing[NUM_MEM][$];

always @(posedge clk) begin
  if (lane_time_memory >= 0 && !lane_time_started && sram_ce != 0) begin
    lane_time_started <= 1'b1;
    lane_time_start   <= cycle;
  end
  if (lane_time_memory >= 0 && sram_ce[lane_time_memory] && !sram_we[lane_time_memory] &&
      lane_time_address.exists(
          int'(sram_addr[lane_time_memory])
      )) begin
    lane_fail_times.push_back(cycle - (lane_time_started ? lane_time_start : cycle));
  end
end

// Short program with double reads in both orders
function automatic void lane_stop_program(ref model_element_t elements[$]);
  elements.delete();
  elements.push_back(model_element(0, 0, 0, 0, '{3}, 1'b0));
  elements.push_back(model_element(0, 0, 0, 0, '{5, 4}, 1'b1));
  elements.push_back(model_element(1, 0, 0, 0, '{2, 6, 3}, 1'b0));
  elements.push_back(model_element(0, 0, 0, 0, '{1}, 1'b1));
endfunction

// Words that fail every read, beside intermittent and deceptive cells
function automatic void lane_stop_faults();
  for (int m = 0; m < NUM_MEM; m++) begin
    int width;
    width = model_ref.width[m];
    lane_failing[m].delete();
    for (int k = 0; k < 4 && k < model_ref.depth[m]; k++) begin
      int address;
      do
      address = $urandom_range(model_ref.depth[m] - 1);
      while (tb_model_pkg::holds(
          lane_failing[m], address
      ));
      lane_failing[m].push_back(address);
      if (model_ref.serial[m]) begin
        lane_invert_word(m, address);
      end else begin
        int fail_bit;
        fail_bit = $urandom_range(width - 1);
        lane_invert_cell(m, address, fail_bit);
        if (width > 1) lane_intermittent(m, address, (fail_bit + 1) % width, 20000);
      end
    end
    if (!model_ref.serial[m]) begin
      lane_deceptive(m, $urandom_range(model_ref.depth[m] - 1), $urandom_range(width - 1), 1'b0);
    end
  end
endfunction

// One run stopped by ABORT a few cycles after a failing read of the target memory, or by the
// watchdog, then every memory checked against its reads
task automatic lane_stop_round(
    input logic [NUM_GROUP-1:0] mask, input int retest, input bit by_watchdog, input int target,
    input int position, input int watchdog, input int delay, input string tag,
    output int waiting_total, output int cut_total, output int finished_total);
  completion_t entry;
  logic [31:0] value;
  logic [31:0] verdicts[8];
  logic [63:0] fail_flags;
  int left;
  int issued[tb_model_pkg::MODEL_MEM_MAX];
  int expected_status;
  longint unsigned posted;
  bit every_read;
  model_clear_log();
  sink.clear();
  lane_popped.delete();
  reg_write(REG_CTRL, 32'h1);
  tb_fault_pkg::monitor_clear_all();
  model_ref.predict(int'(mask), tb_model_pkg::PROGRAM_UCODE, retest);
  if (by_watchdog) reg_write(REG_WATCHDOG, 32'(watchdog));
  stop_watch_arm();
  note($sformatf(
       "%s: retest %0d, %s",
       tag,
       retest,
       by_watchdog ? $sformatf(
           "WATCHDOG %0d", watchdog
       ) : $sformatf(
           "ABORT %0d cycles after read %0d of memory %0d", delay, position, target
       )
       ));

  // Run, and stop it
  lane_stall_run = 1'b1;
  fork
    lane_stall_driver();
    begin
      submit_ok(run_word(mask, tb_model_pkg::PROGRAM_UCODE, retest, 1'b1));
      if (!by_watchdog) begin
        tb_fault_pkg::tb_sram_monitor monitor;
        int index;
        int reads;
        monitor = tb_fault_pkg::sram_monitor[target];
        index   = 0;
        reads   = 0;
        while (reads <= position && busy) begin
          @(posedge clk);
          while (index < monitor.trace_write.size()) begin
            if (!monitor.trace_write[index]) reads++;
            index++;
          end
        end
        wait_cycles(delay);
        reg_write(REG_ABORT, 32'h1);
      end
      lane_wait_quiet(lane_bound(mask, retest), tag);
      lane_stall_run = 1'b0;
    end
  join
  pop_completion(entry);
  check(stop_irq_seen, $sformatf("%s: irq never rose for the RUN record", tag));
  posted = stop_posted_cycle();
  if (by_watchdog) begin
    expected_status =
        stop_watchdog_status(posted, stop_command_ready, longint'(watchdog), int'(ST_OK));
  end else begin
    expected_status = stop_abort_status(posted, stop_abort_ready, int'(ST_OK));
  end
  check(entry.valid && entry.status == expected_status, $sformatf(
        "%s: RUN posted %s in cycle %0d (CMD pready %0d, %s), expected %s",
        tag,
        status_name(
            entry.status
        ),
        posted,
        stop_command_ready,
        by_watchdog ? $sformatf(
            "WATCHDOG %0d", watchdog
        ) : $sformatf(
            "ABORT pready %0d", stop_abort_ready
        ),
        status_name(
            expected_status
        )
        ));
  stop_watch_disarm();
  if (by_watchdog) reg_write(REG_WATCHDOG, 32'hFFFF_FFFF);
  lane_freeze_log(left);
  reg_read(REG_DROP_COUNT, value);
  model_dropped = 64'(value);
  lane_read_rest(LANE_READ_STREAM, left, tag);
  model_records = sink.records;
  check(model_dropped == 0, $sformatf("%s: %0d observations dropped", tag, model_dropped));

  // Every memory against the reads it was given
  reg_read(REG_FAIL_LO, value);
  fail_flags[31:0] = value;
  reg_read(REG_FAIL_HI, value);
  fail_flags[63:32] = value;
  read_verdicts(verdicts);
  waiting_total = 0;
  cut_total = 0;
  finished_total = 0;
  every_read = 1'b1;
  for (int m = 0; m < tb_model_pkg::MODEL_MEM_MAX; m++) issued[m] = 0;
  for (int m = 0; m < NUM_MEM; m++) begin
    issued[m] = model_reads_seen(m);
    if (model_ref.lane_enable[m] && mask[model_ref.lane_group[m]] &&
        issued[m] < model_ref.sram_reads[m]) begin
      every_read = 1'b0;
    end
  end
  check(entry.status != int'(ST_OK) || every_read, $sformatf(
        "%s: RUN ended OK before every memory made its reads", tag));

  // Verdicts of the stopped run: complete for a memory that made every read
  model_ref.stop_run(issued);
  for (int m = 0; m < NUM_MEM; m++) begin
    int waiting;
    int errors;
    int verdict;
    bit failed;
    if (!(model_ref.lane_enable[m] && mask[model_ref.lane_group[m]])) continue;
    errors  = model_check_stopped(m, issued[m], tag, waiting, failed);
    verdict = int'(verdict_of(verdicts, m));
    waiting_total += waiting;
    check(issued[m] <= model_ref.sram_reads[m], $sformatf(
          "%s: memory %0d made %0d reads, the model %0d", tag, m, issued[m], model_ref.sram_reads[m]
          ));
    check(errors == 0, $sformatf(
          "%s: memory %0d, %0d differences after %0d of %0d reads",
          tag,
          m,
          errors,
          issued[m],
          model_ref.sram_reads[m]
          ));
    check(fail_flags[m] == failed && mem_fail[m] == failed, $sformatf(
          "%s: memory %0d FAIL flag %0b, mem_fail %0b, expected %0b",
          tag,
          m,
          fail_flags[m],
          mem_fail[m],
          failed
          ));
    if (issued[m] < model_ref.sram_reads[m]) cut_total++;
    else if (entry.status != int'(ST_OK)) finished_total++;
    check(verdict == model_ref.verdict[m], $sformatf(
          "%s: memory %0d made %0d of %0d reads, verdict %0d, model %0d",
          tag,
          m,
          issued[m],
          model_ref.sram_reads[m],
          verdict,
          model_ref.verdict[m]
          ));
    if (waiting != 0 || errors != 0) begin
      note($sformatf(
           "%s: memory %0d stopped after %0d of %0d reads, %0d failing reads short of retests",
           tag,
           m,
           issued[m],
           model_ref.sram_reads[m],
           waiting
           ));
    end
  end
  check(sink.protocol_errors == 0, $sformatf(
        "%s: %0d stream protocol errors", tag, sink.protocol_errors));

  // Soft reset brings the collar copies back to 0 on both sides
  model_command(command_word(CMD_SOFT_RESET), "SOFT_RESET");
  model_ref.reset_results();
endtask

// ABORT and the watchdog while failing reads wait for their retests
task automatic test_lane_stop_retest();
  model_element_t elements[$];
  logic [NUM_GROUP-1:0] mask;
  int abort_waiting;
  int watchdog_waiting;
  int cut_rounds;
  int finished_memories;
  int target;
  longint unsigned times[$];
  lane_setup();
  mask = model_enabled_groups();
  lane_stop_faults();
  lane_stop_program(elements);
  model_load_ucode(elements);

  // Full run with retest 7, timing the failing reads of the largest parallel memory
  target = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.serial[m]) continue;
    if (target < 0 || model_ref.depth[m] > model_ref.depth[target]) target = m;
  end
  lane_time_address.delete();
  foreach (lane_failing[target][i]) lane_time_address[lane_failing[target][i]] = 1'b1;
  lane_fail_times.delete();
  lane_time_started = 1'b0;
  lane_time_memory  = target;
  lane_run(mask, tb_model_pkg::PROGRAM_UCODE, 7, 1'b1, LANE_READ_STREAM, LANE_NO_DROPS,
           "stop_retest full run");
  lane_time_memory = -1;
  times = lane_fail_times;
  note($sformatf("stop_retest: %0d failing reads of memory %0d timed", times.size(), target));
  check(times.size() > 0, "stop_retest: no failing read timed");
  model_command(command_word(CMD_SOFT_RESET), "SOFT_RESET");
  model_ref.reset_results();

  abort_waiting = 0;
  watchdog_waiting = 0;
  cut_rounds = 0;
  finished_memories = 0;
  for (int round = 0; round < 24; round++) begin
    string tag;
    bit by_watchdog;
    int retest;
    int memory;
    int position;
    int watchdog;
    int delay;
    int waiting;
    int cut;
    int finished;
    by_watchdog = round % 3 == 2;
    retest = by_watchdog || round % 3 == 0 ? 7 : $urandom_range(1, 6);
    tag = $sformatf("stop_retest round %0d", round);

    // Predict first, to pick a failing read of a random memory
    tb_fault_pkg::monitor_clear_all();
    model_ref.predict(int'(mask), tb_model_pkg::PROGRAM_UCODE, retest);
    do memory = $urandom_range(NUM_MEM - 1); while (model_ref.stop_position[memory].size() == 0);
    position =
        model_ref.stop_position[memory][$urandom_range(model_ref.stop_position[memory].size()-1)];
    delay = $urandom_range(0, 6 * retest + 8);
    watchdog = 100;
    if (by_watchdog && times.size() > 0) begin
      watchdog = int'(times[$urandom_range(times.size()-1)]) + $urandom_range(0, 50) - 4;
    end
    lane_stop_round(mask, retest, by_watchdog, memory, position, watchdog, delay, tag, waiting, cut,
                    finished);
    finished_memories += finished;
    if (by_watchdog) watchdog_waiting += waiting;
    else abort_waiting += waiting;
    if (cut > 0) cut_rounds++;
  end
  note($sformatf(
       "stop_retest: %0d rounds cut a memory short, %0d failing reads cut short of retests by ABORT, %0d by the watchdog",
       cut_rounds,
       abort_waiting,
       watchdog_waiting
       ));
  note($sformatf("stop_retest: %0d memories made every read of a stopped run", finished_memories));
  check(finished_memories > 0, "stop_retest: no stopped run left a memory with every read made");
  check(abort_waiting > 0 && watchdog_waiting > 0, $sformatf(
        "stop_retest: %0d reads waiting for retests at an ABORT and %0d at the watchdog",
        abort_waiting,
        watchdog_waiting
        ));
endtask

// Sample the log counters during a run: DROP_COUNT never falls, LOG_COUNT stays within the log
bit lane_sample_run = 1'b0;

task automatic lane_sample_counters(input string tag, output int samples);
  logic [31:0] value;
  longint unsigned last_drop;
  last_drop = 0;
  samples   = 0;
  while (lane_sample_run) begin
    reg_read(REG_DROP_COUNT, value);
    check(64'(value) >= last_drop, $sformatf(
          "%s: DROP_COUNT fell from %0d to %0d", tag, last_drop, value));
    last_drop = 64'(value);
    reg_read(REG_LOG_COUNT, value);
    check(int'(value[7:0]) <= lane_log_depth, $sformatf(
          "%s: LOG_COUNT %0d past %0d entries", tag, value[7:0], lane_log_depth));
    samples++;
    wait_cycles($urandom_range(10, 120));
  end
endtask

// Faults of every kind on every memory, a stuck column on the deepest small parallel memory
function automatic void lane_conservation_faults();
  int column_memory;
  column_memory = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    int width;
    width = model_ref.width[m];
    for (int k = 0; k < 3; k++) begin
      model_stuck(m, $urandom_range(model_ref.depth[m] - 1), $urandom_range(width - 1),
                  1'($urandom));
      lane_intermittent(m, $urandom_range(model_ref.depth[m] - 1), $urandom_range(width - 1),
                        $urandom_range(15000, 40000));
    end
    lane_invert_cell(m, $urandom_range(model_ref.depth[m] - 1), $urandom_range(width - 1));
    if (model_ref.serial[m] || model_ref.depth[m] > 256) continue;
    lane_deceptive(m, $urandom_range(model_ref.depth[m] - 1), $urandom_range(width - 1), 1'b0);
    if (column_memory < 0 || model_ref.depth[m] > model_ref.depth[column_memory]) column_memory = m;
  end
  if (column_memory >= 0) begin
    model_stuck_column(column_memory, $urandom_range(
                       (model_ref.width[column_memory] << model_ref.mux_log2[column_memory]) - 1),
                       1'b1);
  end
endfunction

// Two runs into a log that is read only afterwards, so that the second run merges into the
// first, and the observations handed over balance the records, their repeats and DROP_COUNT
task automatic lane_conservation_pair(input int retest, input bit hold, input int readout,
                                      input int drop_rule, input string tag);
  int unsigned total[longint unsigned];
  longint unsigned total_observations;
  longint unsigned logged;
  logic [31:0] value;
  int left;
  int samples;
  int errors;
  int merged;
  completion_t entry;
  model_clear_log();
  sink.clear();
  lane_popped.delete();
  reg_write(REG_IRQ_STATUS, 32'h4);
  reg_write(REG_CTRL, readout == LANE_READ_AT_END ? 32'h0 : 32'h1);
  if (readout == LANE_READ_STALLED) sink.set_stalled();
  else sink.set_ready();
  total_observations = 0;
  merged = 0;
  for (int run = 0; run < 2; run++) begin
    tb_fault_pkg::monitor_clear_all();
    model_ref.predict(int'(model_enabled_groups()), tb_model_pkg::PROGRAM_MARCH_C, retest);
    foreach (model_ref.expected[key]) begin
      if (total.exists(key)) begin
        total[key] += model_ref.expected[key];
        merged++;
      end else begin
        total[key] = model_ref.expected[key];
      end
    end
    total_observations += model_ref.observations;
    note($sformatf(
         "%s run %0d: retest %0d, %s, %0d keys, %0d observations",
         tag,
         run,
         retest,
         hold ? "hold" : "drop",
         model_ref.expected.num(),
         model_ref.observations
         ));
    lane_stall_run = readout == LANE_READ_STREAM;
    fork
      lane_stall_driver();
      begin
        submit_ok(run_word(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, retest, hold));

        // Sample only after the command write, because the register helpers are not reentrant
        lane_sample_run = 1'b1;
        fork
          lane_sample_counters(tag, samples);
          begin
            lane_wait_quiet(lane_bound(model_enabled_groups(), retest), tag);
            lane_stall_run  = 1'b0;
            lane_sample_run = 1'b0;
          end
        join
      end
    join
    if (readout == LANE_READ_STREAM) sink.set_stalled();
    pop_completion(entry);
    check(entry.valid && entry.status == int'(ST_OK), $sformatf(
          "%s run %0d: RUN ended with %s", tag, run, status_name(entry.status)));
    errors = lane_check_reads($sformatf("%s run %0d", tag, run));
    check(errors == 0, $sformatf("%s run %0d: reads differ from the model", tag, run));
    note($sformatf("%s run %0d: %0d counter samples", tag, run, samples));
  end

  // Counters as the two runs left them, then the rest of the log
  lane_freeze_log(left);
  reg_read(REG_DROP_COUNT, value);
  model_dropped = 64'(value);
  lane_read_rest(readout, left, tag);
  model_records = sink.records;
  foreach (lane_popped[i]) model_records.push_back(lane_popped[i]);
  logged = 0;
  foreach (model_records[i]) logged += 1 + longint'(model_records[i][55:48]);
  note($sformatf(
       "%s: %0d keys in both runs, %0d of them in both, %0d records, %0d observations logged, %0d dropped, %0d handed over",
       tag,
       total.num(),
       merged,
       model_records.size(),
       logged,
       model_dropped,
       total_observations
       ));

  // The multiset of both runs, with the balance of observations
  model_ref.expected = total;
  model_ref.observations = total_observations;
  errors = model_ref.check_log(model_records, model_dropped, tag);
  check(errors == 0, $sformatf("%s: %0d differences from the model", tag, errors));
  check(logged + model_dropped == total_observations, $sformatf(
        "%s: %0d logged plus %0d dropped, %0d handed over",
        tag,
        logged,
        model_dropped,
        total_observations
        ));
  if (drop_rule == LANE_DROPS_REQUIRED) begin
    check(model_dropped > 0, $sformatf("%s: the log never overflowed", tag));
  end
  lane_check_overflow(tag);

  // A clear starts the counters again
  model_clear_log();
  reg_expect(REG_DROP_COUNT, 32'h0, 32'hFFFF_FFFF, $sformatf("%s: DROP_COUNT after CLEAR_LOG", tag
             ));
  reg_expect(REG_LOG_COUNT, 32'h0, 32'hFFFF_FFFF, $sformatf("%s: LOG_COUNT after CLEAR_LOG", tag));
  reg_expect(REG_STATUS, 32'h0, 32'h80, $sformatf("%s: overflow flag after CLEAR_LOG", tag));
  sink.set_ready();
endtask

// Conservation of failing observations, read from LOG_COUNT, DROP_COUNT and the records
task automatic test_lane_conservation();
  lane_setup();
  lane_conservation_faults();
  reg_write(REG_HOLD_TIMEOUT, 32'($urandom_range(50, 300)));
  lane_conservation_pair(7, 1'b0, LANE_READ_STALLED, LANE_DROPS_REQUIRED,
                         "conservation retest 7 drop stalled");
  lane_conservation_pair(3, 1'b1, LANE_READ_AT_END, LANE_DROPS_REQUIRED,
                         "conservation retest 3 hold end");
  lane_conservation_pair(0, 1'b0, LANE_READ_STREAM, LANE_DROPS_ALLOWED,
                         "conservation retest 0 drop random");
  lane_conservation_pair($urandom_range(1, 7), 1'b1, LANE_READ_STREAM, LANE_DROPS_ALLOWED,
                         "conservation hold random");
  reg_write(REG_HOLD_TIMEOUT, 32'hFFFF);
endtask

// Dispatch, one process per test
initial begin : run_lane_group_flood
  wait (dispatch_ready);
  if (test_name == "lane_group_flood") begin
    dispatch_count++;
    test_lane_group_flood();
    dispatch_done = 1'b1;
  end
end

initial begin : run_lane_double_read_split
  wait (dispatch_ready);
  if (test_name == "lane_double_read_split") begin
    dispatch_count++;
    test_lane_double_read_split();
    dispatch_done = 1'b1;
  end
end

initial begin : run_lane_retest_only_lanes
  wait (dispatch_ready);
  if (test_name == "lane_retest_only_lanes") begin
    dispatch_count++;
    test_lane_retest_only_lanes();
    dispatch_done = 1'b1;
  end
end

initial begin : run_lane_last_address_retest
  wait (dispatch_ready);
  if (test_name == "lane_last_address_retest") begin
    dispatch_count++;
    test_lane_last_address_retest();
    dispatch_done = 1'b1;
  end
end

initial begin : run_lane_wide_back_to_back
  wait (dispatch_ready);
  if (test_name == "lane_wide_back_to_back") begin
    dispatch_count++;
    test_lane_wide_back_to_back();
    dispatch_done = 1'b1;
  end
end

initial begin : run_lane_stop_retest
  wait (dispatch_ready);
  if (test_name == "lane_stop_retest") begin
    dispatch_count++;
    test_lane_stop_retest();
    dispatch_done = 1'b1;
  end
end

initial begin : run_lane_conservation
  wait (dispatch_ready);
  if (test_name == "lane_conservation") begin
    dispatch_count++;
    test_lane_conservation();
    dispatch_done = 1'b1;
  end
end
