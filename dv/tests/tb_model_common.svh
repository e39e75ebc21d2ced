// Model-based test helpers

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

// Stop timing over APB: the pready cycles of the last CMD and ABORT writes, of the first CMD
// write and the first irq rise after stop_watch_arm. With IRQ_ENABLE[0] alone set, a record
// posted in cycle P raises irq in cycle P + 2.
longint unsigned stop_command_ready = 0;
longint unsigned stop_first_command_ready = 0;
bit stop_command_seen = 1'b0;
longint unsigned stop_abort_ready = 0;
longint unsigned stop_irq_rise = 0;
bit stop_irq_seen = 1'b0;
bit stop_irq_last = 1'b0;
int unsigned stop_fuse_requests = 0;
bit stop_fuse_last = 1'b0;

always @(posedge clk) begin
  if (fuse_req && !stop_fuse_last) stop_fuse_requests <= stop_fuse_requests + 1;
  stop_fuse_last <= fuse_req;
  if (psel && penable && pready && pwrite && paddr == REG_CMD) begin
    stop_command_ready <= cycle;
    if (!stop_command_seen) stop_first_command_ready <= cycle;
    stop_command_seen <= 1'b1;
  end
  if (psel && penable && pready && pwrite && paddr == REG_ABORT) stop_abort_ready <= cycle;
  if (irq && !stop_irq_last && !stop_irq_seen) begin
    stop_irq_rise <= cycle;
    stop_irq_seen <= 1'b1;
  end
  stop_irq_last <= irq;
end

// Clear the interrupt bits, enable the completion interrupt alone and wait for irq to fall
task automatic stop_watch_arm();
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_write(REG_IRQ_ENABLE, 32'h1);
  wait_cycles(3);
  check(!irq, "irq still high after IRQ_STATUS was cleared");
  stop_irq_seen = 1'b0;
  stop_command_seen = 1'b0;
endtask

task automatic stop_watch_disarm();
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// Cycle in which the first record after stop_watch_arm was posted
function automatic longint unsigned stop_posted_cycle();
  return stop_irq_seen ? stop_irq_rise - 2 : 0;
endfunction

// Status of a command that posted in cycle posted, for an ABORT whose pready was high in cycle
// abort_ready: ABORTED when that pready came in the posting cycle or before it
function automatic int stop_abort_status(input longint unsigned posted,
                                         input longint unsigned abort_ready, input int own);
  return abort_ready <= posted ? int'(ST_ABORTED) : own;
endfunction

// Status of a run that posted in cycle posted, for a WATCHDOG of limit cycles. Written while
// nothing was queued or running, the run starts in the cycle after the pready of its CMD
// write, and the watchdog stops it limit cycles later unless it posts in that cycle.
function automatic int stop_watchdog_status(input longint unsigned posted,
                                            input longint unsigned command_ready,
                                            input longint unsigned limit, input int own);
  return posted > command_ready + 1 + limit ? int'(ST_TIMEOUT) : own;
endfunction

// Number of reads made so far at one SRAM port
function automatic int model_reads_seen(input int memory);
  tb_fault_pkg::tb_sram_monitor monitor;
  int reads;
  monitor = tb_fault_pkg::sram_monitor[memory];
  reads   = 0;
  foreach (monitor.trace_write[i]) if (!monitor.trace_write[i]) reads++;
  return reads;
endfunction

// Records of one memory against the model for a run stopped after the reads it was given
function automatic int model_check_stopped(input int memory, input int issued, input string tag,
                                           output int waiting, output bit failed);
  int unsigned seen[longint unsigned];
  tb_fault_pkg::tb_sram_monitor monitor;
  int errors;
  int reads;
  errors = 0;
  model_ref.stopped_expected(memory, issued, waiting, failed);
  foreach (model_records[i]) begin
    longint unsigned key;
    if (int'(model_records[i][5:0]) != memory) continue;
    key = longint'(model_records[i][47:0]);
    if (seen.exists(key)) seen[key] += 1 + int'(model_records[i][55:48]);
    else seen[key] = 1 + int'(model_records[i][55:48]);
  end
  foreach (seen[key]) begin
    int unsigned want;
    want = model_ref.stopped.exists(key) ? model_ref.stopped[key] : 0;
    if (seen[key] == want) continue;
    if (errors++ < 6) begin
      $display("[%0d] %s: memory %0d logged %0d, expected %0d after %0d reads: %s", cycle, tag,
               memory, seen[key], want, issued, tb_model_pkg::record_text(64'(key)));
    end
  end
  foreach (model_ref.stopped[key]) begin
    if (seen.exists(key)) continue;
    if (errors++ < 6) begin
      $display("[%0d] %s: memory %0d never logged %0d of %s (%0d reads)", cycle, tag, memory,
               model_ref.stopped[key], tb_model_pkg::record_text(64'(key)), issued);
    end
  end

  // The reads it was given are the first reads of the model
  monitor = tb_fault_pkg::sram_monitor[memory];
  reads   = 0;
  foreach (monitor.trace_write[i]) begin
    if (monitor.trace_write[i]) continue;
    if (reads >= model_ref.read_address[memory].size() ||
        monitor.trace_address[i] != model_ref.read_address[memory][reads]) begin
      if (errors++ < 6) begin
        $display("[%0d] %s: memory %0d read %0d at address %0d, the model has no such read", cycle,
                 tag, memory, reads, monitor.trace_address[i]);
      end
      break;
    end
    reads++;
  end
  return errors;
endfunction

// Stop sweeps on one parallel group: a write pass, a read pass and a closing pause, with one
// stuck cell in every memory of the group. Stops then meet no memory done, the shallower
// memories done, every read made while the pause runs, and the end of the run.
localparam int STOP_NONE_DONE = 0;
localparam int STOP_SOME_DONE = 1;
localparam int STOP_ALL_DONE = 2;
localparam int STOP_OWN_STATUS = 3;
localparam int STOP_OUTCOMES = 4;

task automatic stop_sweep_setup(input int group, input int pause_cycles);
  model_element_t elements[$];
  model_setup();
  for (int m = 0; m < NUM_MEM; m++) begin
    model_trace_enable(m, 1'b1);
    if (model_ref.lane_group[m] != group) continue;
    model_stuck(m, $urandom_range(model_ref.depth[m] - 1), $urandom_range(model_ref.width[m] - 1),
                1'b1);
  end
  elements.push_back(model_element(0, 0, 0, 0, '{tb_model_pkg::OP_W0}));
  elements.push_back(model_element(0, 0, 0, 0, '{tb_model_pkg::OP_R0}));
  elements.push_back(model_element(0, 0, 0, 0, '{tb_model_pkg::OP_PAUSE}));
  model_load_ucode(elements);
  model_set_pause(pause_cycles);
endtask

// One point of a stop sweep: RUN, an optional command behind it, and ABORT delay cycles after
// the last command write. The RUN record must carry the status of the ABORT cycle rule, and
// its records, flags and verdicts must be those of the reads that each memory made. next
// counts the sequence numbers, CLEAR_LOG included.
task automatic stop_sweep_point(input logic [NUM_GROUP-1:0] mask, input int delay,
                                input logic [31:0] behind, input string tag,
                                inout int unsigned next, output completion_t behind_entry,
                                output int outcome, output longint unsigned posted);
  completion_t entry;
  logic [31:0] verdicts[8];
  logic [31:0] fail_low;
  logic [31:0] fail_high;
  logic [31:0] tested_low;
  logic [31:0] tested_high;
  int design_verdicts[tb_model_pkg::MODEL_MEM_MAX];
  int issued[tb_model_pkg::MODEL_MEM_MAX];
  int expected_status;
  int run_status;
  int memories;
  int done_memories;
  int errors;

  // Run and stop it
  model_clear_log();
  next++;
  reg_write(REG_CTRL, 32'h0);
  tb_fault_pkg::monitor_clear_all();
  model_ref.predict(int'(mask), tb_model_pkg::PROGRAM_UCODE, 0);
  stop_watch_arm();
  submit_ok(run_word(mask, PROG_UCODE, 0, 1'b0));
  if (behind != 0) submit_ok(behind);
  wait_cycles(delay);
  reg_write(REG_ABORT, 32'h1);
  wait_idle(20000);

  // The RUN record by the ABORT cycle rule
  pop_completion(entry);
  run_status = int'(entry.status);
  posted = stop_posted_cycle();
  expected_status = stop_abort_status(posted, stop_abort_ready, int'(ST_OK));
  check(stop_irq_seen, $sformatf("%s: irq never rose for the RUN record", tag));
  check(
      entry.valid && entry.number == next % 256 && entry.opcode == int'(CMD_RUN) &&
            entry.status == expected_status,
      $sformatf(
      "%s: RUN record valid %0b seq %0d opcode %0d %s, posted in cycle %0d with ABORT pready in %0d, expected seq %0d %s",
      tag,
      entry.valid,
      entry.number,
      entry.opcode,
      status_name(
          entry.status
      ),
      posted,
      stop_abort_ready,
      next % 256,
      status_name(
          expected_status
      )
      ));
  next++;
  behind_entry.valid = 1'b0;
  if (behind != 0) begin
    pop_completion(behind_entry);
    check(behind_entry.valid && behind_entry.number == next % 256, $sformatf(
          "%s: record behind the RUN valid %0b seq %0d, expected seq %0d",
          tag,
          behind_entry.valid,
          behind_entry.number,
          next % 256
          ));
    next++;
  end
  pop_completion(entry);
  check(!entry.valid, $sformatf("%s: extra completion record", tag));
  stop_watch_disarm();

  // Reads made, records and results against the model
  memories = 0;
  done_memories = 0;
  errors = 0;
  for (int m = 0; m < tb_model_pkg::MODEL_MEM_MAX; m++) issued[m] = 0;
  model_records.delete();
  model_pop_log(model_records);
  for (int m = 0; m < NUM_MEM; m++) begin
    int waiting;
    bit failed;
    if (!(model_ref.lane_enable[m] && mask[model_ref.lane_group[m]])) continue;
    issued[m] = model_reads_seen(m);
    errors += model_check_stopped(m, issued[m], tag, waiting, failed);
    memories++;
    if (issued[m] >= model_ref.sram_reads[m]) done_memories++;
  end
  check(errors == 0, $sformatf("%s: %0d differences in the records of the reads made", tag, errors
        ));
  check(expected_status != int'(ST_OK) || done_memories == memories, $sformatf(
        "%s: RUN ended OK with %0d of %0d memories done", tag, done_memories, memories));
  model_ref.stop_run(issued);
  read_verdicts(verdicts);
  for (int m = 0; m < NUM_MEM; m++) design_verdicts[m] = int'(verdict_of(verdicts, m));
  reg_read(REG_FAIL_LO, fail_low);
  reg_read(REG_FAIL_HI, fail_high);
  reg_read(REG_TESTED_LO, tested_low);
  reg_read(REG_TESTED_HI, tested_high);
  errors = model_ref.check_results({fail_high, fail_low}, {tested_high, tested_low},
                                   design_verdicts, tag, 1'b1);
  check(errors == 0, $sformatf("%s: %0d differences in flags and verdicts", tag, errors));
  if (run_status == int'(ST_OK)) outcome = STOP_OWN_STATUS;
  else if (done_memories == memories) outcome = STOP_ALL_DONE;
  else if (done_memories > 0) outcome = STOP_SOME_DONE;
  else outcome = STOP_NONE_DONE;
endtask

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

typedef struct {
  bit row_en[2];
  int row[2];
  bit column_en[2];
  int column[2];
} model_spares_t;

// Repair word of the model's spares
function automatic repair_t model_repair_word(input tb_model_pkg::spare_word_t spares);
  repair_t word;
  word = '0;
  word.row0 = ADDR_W'(spares.row[0]);
  word.row0_en = spares.row_en[0];
  word.row1 = ADDR_W'(spares.row[1]);
  word.row1_en = spares.row_en[1];
  word.col0 = PHYS_COL_W'(spares.column[0]);
  word.col0_en = spares.column_en[0];
  word.col1 = PHYS_COL_W'(spares.column[1]);
  word.col1_en = spares.column_en[1];
  return word;
endfunction

// Load a fuse image and apply it alone
task automatic model_apply_fuse(input model_spares_t spares[int]);
  image_entry_t entries[$];
  logic [31:0] words[$];
  foreach (spares[m]) begin
    tb_model_pkg::spare_word_t word;
    word.row_en = spares[m].row_en;
    word.row = spares[m].row;
    word.column_en = spares[m].column_en;
    word.column = spares[m].column;
    entries.push_back('{m, model_repair_word(word), 4'h0});
  end
  fuse_image(FUSE_VERSION, entries, words);
  fuse_write_image(words, '1);
  model_command(command_word(CMD_FUSE_LOAD), "FUSE_LOAD");
  model_command(32'(CMD_REPAIR_APPLY), "REPAIR_APPLY fuse");

  // The redundancy pins must carry the image
  for (int m = 0; m < NUM_MEM; m++) begin
    model_spares_t want;
    bit ok;
    want = '{row_en: '{0, 0}, row: '{0, 0}, column_en: '{0, 0}, column: '{0, 0}};
    if (spares.exists(m)) want = spares[m];
    ok = 1'b1;
    for (int s = 0; s < 2; s++) begin
      if (sram_spare_row_en[m][s] != want.row_en[s]) ok = 1'b0;
      if (want.row_en[s] && int'(sram_spare_row[m][s]) != want.row[s]) ok = 1'b0;
      if (sram_spare_col_en[m][s] != want.column_en[s]) ok = 1'b0;
      if (want.column_en[s] && int'(sram_spare_col[m][s]) != want.column[s]) ok = 1'b0;
    end
    check(ok, $sformatf("repair: memory %0d redundancy pins do not carry its fuse entry", m));
  end
endtask

// Clear every active spare with an empty fuse image
task automatic serial_clear_spares();
  model_spares_t none[int];
  model_apply_fuse(none);
endtask
