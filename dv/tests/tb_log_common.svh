// Fail-log accounting helpers

// Live accounting of records against the prediction
bit logacc_live = 1'b0;
int unsigned logacc_left[longint unsigned];
int unsigned logacc_misses = 0;
int unsigned logacc_taken = 0;
logic [63:0] logacc_popped[$];
logic [63:0] logacc_tap_last;

// Stall driver of the stream sink
bit logacc_stall_run = 1'b0;
int unsigned logacc_stall_longest = 1500;

function automatic string logacc_fields(input logic [63:0] record);
  return $sformatf("%s repeat %0d", tb_model_pkg::record_text(record), record[55:48]);
endfunction

// Start accounting against the last prediction
function automatic void logacc_arm();
  logacc_left   = model_ref.expected;
  logacc_misses = 0;
  logacc_taken  = 0;
  logacc_live   = 1'b1;
endfunction

// Take one record off the prediction, and print it at once when it was not predicted
function automatic void logacc_take(input logic [63:0] record, input string source);
  longint unsigned key;
  int unsigned count;
  if (!logacc_live) return;
  key   = longint'(record[47:0]);
  count = 1 + int'(record[55:48]);
  logacc_taken++;
  if (record[63:56] != 0) begin
    logacc_misses++;
    $display("[%0d] MISS %s: reserved bits set in %h (%s)", cycle, source, record, logacc_fields(
             record));
  end
  if (!logacc_left.exists(key)) begin
    logacc_misses++;
    $display("[%0d] MISS %s: record not predicted: %s", cycle, source, logacc_fields(record));
  end else if (logacc_left[key] < count) begin
    logacc_misses++;
    $display("[%0d] MISS %s: %0d observations, only %0d left in the prediction: %s", cycle, source,
             count, logacc_left[key], logacc_fields(record));
    logacc_left[key] = 0;
  end else begin
    logacc_left[key] -= count;
  end
endfunction

// Print every predicted observation that no record took
function automatic int logacc_report_missing(input string tag);
  int missing;
  missing = 0;
  foreach (logacc_left[key]) begin
    if (logacc_left[key] == 0) continue;
    missing++;
    if (missing <= 20) begin
      $display("[%0d] MISS %s: %0d observations never logged: %s", cycle, tag, logacc_left[key],
               tb_model_pkg::record_text(64'(key)));
    end
  end
  return missing;
endfunction

always @(posedge clk) begin
  if (logacc_live && rec_valid && rec_ready) logacc_take(rec_data, "stream");
end

// Vary rec_ready until told to stop: stalled, random or ready, for random spans
task automatic logacc_stall_driver();
  while (logacc_stall_run) begin
    int unsigned pick;
    int unsigned span;
    pick = $urandom_range(99);
    span = $urandom_range(20, logacc_stall_longest);
    if (pick < 30) sink.set_stalled();
    else if (pick < 80) sink.set_random($urandom_range(5, 70), $urandom);
    else sink.set_ready();
    for (int unsigned c = 0; c < span && logacc_stall_run; c++) @(posedge clk);
  end
  sink.set_ready();
endtask

// Wait for the end of every command from the busy pin, then take its completion record
task automatic logacc_wait_end(input longint unsigned timeout, output completion_t entry);
  longint unsigned limit;
  limit = cycle + timeout;
  wait_cycles(4);
  while (busy && cycle < limit) @(posedge clk);
  check(!busy, $sformatf("command still busy after %0d cycles", timeout));
  wait_cycles(4);
  pop_completion(entry);
endtask

// Pops through each holding register
task automatic logacc_apb_pop(output bit valid);
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  reg_write(REG_LOG_POP, 32'h1);
  reg_read(REG_LOG_VALID, value);
  valid = value[0];
  if (!valid) return;
  reg_read(REG_LOG_LO, low);
  reg_read(REG_LOG_HI, high);
  logacc_popped.push_back({high, low});
  logacc_take({high, low}, "APB pop");
endtask

task automatic logacc_tap_pop(output bit valid);
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  tap_write(REG_LOG_POP, 32'h1);
  tap_read(REG_LOG_VALID, value);
  valid = value[0];
  if (!valid) return;
  tap_read(REG_LOG_LO, low);
  tap_read(REG_LOG_HI, high);
  logacc_popped.push_back({high, low});
  logacc_tap_last = {high, low};
  logacc_take({high, low}, "TAP pop");
endtask

// A TAP reset keeps the record in the TAP holding register
task automatic logacc_tap_reset_keeps();
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  tap.reset_trst(20, 0);
  tap.reset_tms();
  tap_read(REG_LOG_VALID, value);
  tap_read(REG_LOG_LO, low);
  tap_read(REG_LOG_HI, high);
  check(value[0] && {high, low} == logacc_tap_last, $sformatf(
        "TAP reset changed the TAP holding register: valid %0b %h, popped %h",
        value[0],
        {
          high, low
        },
        logacc_tap_last
        ));
endtask

// A pop with the stream enabled leaves the APB holding register as it was
task automatic logacc_ignored_pop();
  logic [31:0] earlier[3];
  logic [31:0] later  [3];
  reg_read(REG_LOG_VALID, earlier[0]);
  reg_read(REG_LOG_LO, earlier[1]);
  reg_read(REG_LOG_HI, earlier[2]);
  reg_write(REG_LOG_POP, 32'h1);
  reg_read(REG_LOG_VALID, later[0]);
  reg_read(REG_LOG_LO, later[1]);
  reg_read(REG_LOG_HI, later[2]);
  check(earlier[0] == later[0] && earlier[1] == later[1] && earlier[2] == later[2], $sformatf(
        "LOG_POP with the stream enabled changed the holding register: valid %0b %h to %0b %h",
        earlier[0][0],
        {
          earlier[2], earlier[1]
        },
        later[0][0],
        {
          later[2], later[1]
        }
        ));
endtask

// Empty the stream output register and the log after a run
task automatic logacc_drain_all(input string tag);
  bit valid;
  logic [31:0] value;
  reg_write(REG_CTRL, 32'h0);
  sink.set_ready();
  wait_cycles(8);
  check(!rec_valid, $sformatf("%s: rec_valid high with a ready sink", tag));
  do logacc_apb_pop(valid); while (valid);
  reg_read(REG_LOG_COUNT, value);
  check(value[7:0] == 0, $sformatf("%s: LOG_COUNT %0d after the log was emptied", tag, value[7:0]));
endtask

// Stuck cells at shared addresses in every memory of a group, so that its lanes fail in the
// same cycles, and random cells of several kinds in each memory
function automatic void logacc_faults(input int memories[$], input int per_memory,
                                      input bit intermittent);
  for (int g = 0; g < NUM_GROUP; g++) begin
    int lanes[$];
    int shallowest;
    shallowest = MAX_DEPTH + 1;
    foreach (memories[i]) begin
      if (model_ref.lane_group[memories[i]] != g) continue;
      lanes.push_back(memories[i]);
      if (model_ref.depth[memories[i]] < shallowest) shallowest = model_ref.depth[memories[i]];
    end
    if (lanes.size() < 2) continue;
    for (int k = 0; k < 2; k++) begin
      int address;
      address = $urandom_range(shallowest - 1);
      foreach (lanes[i]) begin
        model_stuck(lanes[i], address, $urandom_range(model_ref.width[lanes[i]] - 1), 1'($urandom));
      end
    end
  end
  foreach (memories[i]) begin
    int memory;
    memory = memories[i];
    for (int k = 0; k < per_memory; k++) begin
      model_stuck(memory, $urandom_range(model_ref.depth[memory] - 1), $urandom_range(
                  model_ref.width[memory] - 1), 1'($urandom));
    end
    if (intermittent) begin
      model_fault_t fault;
      fault = tb_fault_pkg::fault_cell(
          tb_fault_pkg::FAULT_INTERMITTENT,
          memory,
          $urandom_range(
              model_ref.depth[memory] - 1
          ),
          $urandom_range(
              model_ref.width[memory] - 1
          ),
          1'($urandom)
      );
      fault.probability = $urandom_range(8000, 30000);
      fault.seed = $urandom;
      tb_fault_pkg::fault_add(fault);
    end
    if (model_ref.serial[memory]) continue;
    tb_fault_pkg::fault_add(tb_fault_pkg::fault_cell(
                            tb_fault_pkg::FAULT_TRANSITION,
                            memory,
                            $urandom_range(
                                model_ref.depth[memory] - 1
                            ),
                            $urandom_range(
                                model_ref.width[memory] - 1
                            ),
                            1'($urandom)
                            ));
    if (model_ref.width[memory] > 1) begin
      tb_fault_pkg::fault_add(tb_fault_pkg::fault_cell(
                              tb_fault_pkg::FAULT_DECEPTIVE_READ,
                              memory,
                              $urandom_range(
                                  model_ref.depth[memory] - 1
                              ),
                              $urandom_range(
                                  model_ref.width[memory] - 1
                              ),
                              1'($urandom)
                              ));
    end
  end
endfunction

// Predicted reads that fail on two or more lanes of one group at the same step
function automatic int logacc_shared_steps();
  int lanes  [longint unsigned][int];
  int shared;
  foreach (model_ref.expected[key]) begin
    longint unsigned step;
    int memory;
    memory = int'(key[5:0]);
    step = (longint'(model_ref.lane_group[memory]) << 48) | (longint'(key[19:6]) << 24) |
        (longint'(key[42:28]) << 0);
    lanes[step][memory] = 1;
  end
  shared = 0;
  foreach (lanes[step]) if (lanes[step].num() > 1) shared++;
  return shared;
endfunction

function automatic longint unsigned logacc_bound(input logic [NUM_GROUP-1:0] mask,
                                                 input int retest);
  return 2 * model_run_bound(mask, retest) + 200000;
endfunction

// Run with the stream stalled at random and the hold policy, then compare every record
task automatic logacc_exact_run(input logic [NUM_GROUP-1:0] mask, input int program_select,
                                input int retest, input string tag);
  completion_t entry;
  logic [31:0] value;
  int missing;
  model_clear_log();
  sink.clear();
  logacc_popped.delete();
  reg_write(REG_CTRL, 32'h1);
  tb_fault_pkg::monitor_clear_all();
  model_ref.predict(int'(mask), program_select, retest);
  note($sformatf(
       "%s: program %0d, retest %0d, %0d keys, %0d observations, %0d steps failing on several lanes",
       tag,
       program_select,
       retest,
       model_ref.expected.num(),
       model_ref.observations,
       logacc_shared_steps()
       ));
  logacc_arm();
  logacc_stall_run = 1'b1;
  fork
    logacc_stall_driver();
    begin
      submit_ok(run_word(mask, program_select, retest, 1'b1));
      logacc_wait_end(logacc_bound(mask, retest), entry);
      logacc_stall_run = 1'b0;
    end
  join
  check(entry.valid && entry.status == int'(ST_OK), $sformatf(
        "%s: RUN ended with %s", tag, status_name(entry.status)));
  logacc_drain_all(tag);
  logacc_live = 1'b0;
  missing = logacc_report_missing(tag);
  model_records = sink.records;
  foreach (logacc_popped[i]) model_records.push_back(logacc_popped[i]);
  reg_read(REG_DROP_COUNT, value);
  model_dropped = 64'(value);
  for (int m = 0; m < NUM_MEM; m++) model_verdicts[m] = int'(mem_verdict[m]);
  note($sformatf(
       "%s: %0d streamed and %0d popped records, %0d misses on arrival, %0d keys never logged, stream stalled %0d cycles",
       tag,
       sink.records.size(),
       logacc_popped.size(),
       logacc_misses,
       missing,
       sink.stall_cycles
       ));
  model_check(tag);
  check(model_dropped == 0, $sformatf("%s: %0d observations dropped", tag, model_dropped));
  check(sink.protocol_errors == 0, $sformatf(
        "%s: %0d stream protocol errors", tag, sink.protocol_errors));
endtask
