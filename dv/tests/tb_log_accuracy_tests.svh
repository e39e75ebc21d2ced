// Fail-log accuracy under stress

// Several memories of every group failing in the same cycles, the stream stalled at random
task automatic test_logacc_lanes_stall();
  int memories[$];
  model_setup();
  reg_write(REG_HOLD_TIMEOUT, 32'hFFFF);
  for (int m = 0; m < NUM_MEM; m++) memories.push_back(m);
  logacc_faults(memories, 3, 1'b1);
  for (int round = 0; round < 3; round++) begin
    int program_select;
    program_select = round == 1 ? tb_model_pkg::PROGRAM_DIAG_RS : tb_model_pkg::PROGRAM_MARCH_C;
    logacc_exact_run(model_enabled_groups(), program_select, $urandom_range(0, 3), $sformatf(
                     "lanes_stall round %0d", round));
  end
  check(logacc_shared_steps() > 0, "lanes_stall: no read failed on two lanes at one step");
endtask

// Stream phases and register-window phases alternate during the run, with APB and TAP pops
task automatic test_logacc_mixed_pops();
  int memories[$];
  model_setup();
  reg_write(REG_HOLD_TIMEOUT, 32'hFFFF);
  for (int m = 0; m < NUM_MEM; m++) memories.push_back(m);
  logacc_faults(memories, 4, 1'b1);
  for (int round = 0; round < 3; round++) begin
    completion_t entry;
    logic [31:0] value;
    longint unsigned limit;
    string tag;
    bit hold;
    int retest;
    int phases;
    int apb_pops;
    int tap_pops;
    int tap_resets;
    int ignored;
    int missing;
    hold = round < 2;
    tag = $sformatf("mixed_pops round %0d %s", round, hold ? "hold" : "drop");
    retest = $urandom_range(0, 2);
    model_clear_log();
    sink.clear();
    logacc_popped.delete();
    tb_fault_pkg::monitor_clear_all();
    model_ref.predict(int'(model_enabled_groups()), tb_model_pkg::PROGRAM_MARCH_C, retest);
    note($sformatf(
         "%s: retest %0d, %0d keys, %0d observations",
         tag,
         retest,
         model_ref.expected.num(),
         model_ref.observations
         ));
    logacc_arm();
    reg_write(REG_CTRL, 32'h1);
    sink.set_random(30, $urandom);
    submit_ok(run_word(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, retest, hold));
    limit = cycle + logacc_bound(model_enabled_groups(), retest);
    wait_cycles(4);

    // Alternate the two ways of reading until the run has ended
    phases = 0;
    apb_pops = 0;
    tap_pops = 0;
    tap_resets = 0;
    ignored = 0;
    while (busy && cycle < limit) begin
      int unsigned span;
      int pick;
      int apb_count;
      int tap_count;
      phases++;

      // Stream phase, sometimes with a stalled sink that keeps its record into the next phase
      reg_write(REG_CTRL, 32'h1);
      pick = $urandom_range(99);
      if (pick < (hold ? 35 : 70)) sink.set_stalled();
      else if (pick < 85) sink.set_random($urandom_range(10, 80), $urandom);
      else sink.set_ready();
      span = hold ? $urandom_range(30, 600) : $urandom_range(1000, 6000);
      if ($urandom_range(1)) begin
        logacc_ignored_pop();
        ignored++;
      end
      wait_cycles(span);

      // Keep the first stall of the drop run until the log overflows
      if (!hold && phases == 1) begin
        longint unsigned give_up;
        sink.set_stalled();
        give_up = cycle + 60000;
        do reg_read(REG_DROP_COUNT, value); while (value == 0 && busy && cycle < give_up);
      end

      // Register-window phase, APB and TAP popping side by side
      reg_write(REG_CTRL, 32'h0);
      apb_count = $urandom_range(1, 12);
      tap_count = BUILD_HAS_TAP ? $urandom_range(0, 2) : 0;
      fork
        begin
          bit valid;
          valid = 1'b1;
          for (int k = 0; k < apb_count && valid; k++) begin
            logacc_apb_pop(valid);
            if (valid) apb_pops++;
          end
        end
        begin
          bit valid;
          valid = 1'b1;
          for (int k = 0; k < tap_count && valid; k++) begin
            logacc_tap_pop(valid);
            if (valid) tap_pops++;
            if (valid && $urandom_range(3) == 0) begin
              logacc_tap_reset_keeps();
              tap_resets++;
            end
          end
        end
      join
    end
    check(!busy, $sformatf("%s: run still busy", tag));
    wait_cycles(4);
    pop_completion(entry);
    check(entry.valid && entry.status == int'(ST_OK), $sformatf(
          "%s: RUN ended with %s", tag, status_name(entry.status)));

    // Take the record left on the stream, then the rest of the log
    logacc_drain_all(tag);
    logacc_live   = 1'b0;
    model_records = sink.records;
    foreach (logacc_popped[i]) model_records.push_back(logacc_popped[i]);
    reg_read(REG_DROP_COUNT, value);
    model_dropped = 64'(value);
    missing = model_dropped == 0 ? logacc_report_missing(tag) : 0;
    for (int m = 0; m < NUM_MEM; m++) model_verdicts[m] = int'(mem_verdict[m]);
    note($sformatf(
         "%s: %0d phases, %0d streamed, %0d APB pops and %0d TAP pops during the run, %0d TAP resets, %0d popped in all, %0d ignored pops, %0d dropped, %0d misses on arrival, %0d keys never logged",
         tag,
         phases,
         sink.records.size(),
         apb_pops,
         tap_pops,
         tap_resets,
         logacc_popped.size(),
         ignored,
         model_dropped,
         logacc_misses,
         missing
         ));
    model_check(tag);
    check(logacc_misses == 0, $sformatf("%s: %0d misses on arrival", tag, logacc_misses));
    if (hold) begin
      check(model_dropped == 0, $sformatf("%s: %0d observations dropped", tag, model_dropped));
    end else begin
      check(model_dropped > 0, $sformatf("%s: the log never overflowed", tag));
    end
    check(phases > 1, $sformatf("%s: the run ended within the first phase", tag));
    check(sink.protocol_errors == 0, $sformatf(
          "%s: %0d stream protocol errors", tag, sink.protocol_errors));
  end
endtask

// Reads only after one write element: every element fails again on the stuck cells
function automatic void logacc_read_program(ref model_element_t elements[$]);
  elements.delete();
  elements.push_back(model_element(2, 0, 0, 0, '{3}, 1'b0));
  for (int e = 1; e < 6; e++) begin
    int ops[$];
    case ($urandom_range(
        2
    ))
      0: ops.push_back(1);
      1: ops.push_back(5);
      default: begin
        ops.push_back(1);
        ops.push_back(1);
      end
    endcase
    elements.push_back(model_element($urandom_range(1), $urandom_range(2), 0, 0, ops, 1'(e % 2)));
  end
endfunction

// Stall until a drop, release until the log is empty, again and again in one run
task automatic test_logacc_overflow_cycles();
  model_element_t elements[$];
  int memories[$];
  int column_memory;
  model_setup();
  column_memory = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    memories.push_back(m);
    if (model_ref.serial[m] || model_ref.depth[m] > 1024) continue;
    if (column_memory < 0 || model_ref.depth[m] > model_ref.depth[column_memory]) column_memory = m;
  end
  logacc_faults(memories, 4, 1'b1);
  model_stuck_column(column_memory, $urandom_range(
                     (model_ref.width[column_memory] << model_ref.mux_log2[column_memory]) - 1),
                     1'b1);
  logacc_read_program(elements);
  model_load_ucode(elements);
  note($sformatf("overflow_cycles: stuck column in memory %0d", column_memory));

  for (int round = 0; round < 2; round++) begin
    completion_t entry;
    logic [31:0] value;
    longint unsigned limit;
    longint unsigned last_drop;
    string tag;
    bit hold;
    int episodes;
    int errors;
    int retest;
    hold = round == 1;
    retest = $urandom_range(0, 2);
    tag = hold ? "overflow_cycles hold" : "overflow_cycles drop";
    if (hold) reg_write(REG_HOLD_TIMEOUT, 32'($urandom_range(30, 300)));
    model_clear_log();
    sink.clear();
    reg_write(REG_CTRL, 32'h1);
    sink.set_stalled();
    tb_fault_pkg::monitor_clear_all();
    model_ref.predict(int'(model_enabled_groups()), tb_model_pkg::PROGRAM_UCODE, retest);
    note($sformatf(
         "%s: retest %0d, %0d keys, %0d observations",
         tag,
         retest,
         model_ref.expected.num(),
         model_ref.observations
         ));
    logacc_arm();
    submit_ok(run_word(model_enabled_groups(), tb_model_pkg::PROGRAM_UCODE, retest, hold));
    limit = cycle + logacc_bound(model_enabled_groups(), retest) + 200000;
    wait_cycles(4);

    // Each episode: stalled until the drop count moves, then released until the log is empty
    episodes  = 0;
    last_drop = 0;
    while (busy && cycle < limit) begin
      longint unsigned give_up;
      bit grew;
      sink.set_stalled();
      grew = 1'b0;
      give_up = cycle + 6000;
      while (busy && cycle < give_up && !grew) begin
        reg_read(REG_DROP_COUNT, value);
        check(64'(value) >= last_drop, $sformatf(
              "%s: DROP_COUNT fell from %0d to %0d", tag, last_drop, value));
        grew = 64'(value) > last_drop;
        last_drop = 64'(value);
      end
      if (grew) begin
        episodes++;
        wait_cycles($urandom_range(0, 1500));
      end
      if ($urandom_range(1)) sink.set_ready();
      else sink.set_random($urandom_range(30, 90), $urandom);
      give_up = cycle + 6000;
      do reg_read(REG_LOG_COUNT, value); while (value[7:0] != 0 && cycle < give_up);
      wait_cycles($urandom_range(0, 200));
    end
    check(!busy, $sformatf("%s: run still busy", tag));
    wait_cycles(4);
    pop_completion(entry);
    check(entry.valid && entry.status == int'(ST_OK), $sformatf(
          "%s: RUN ended with %s", tag, status_name(entry.status)));
    sink.set_ready();
    model_drain_stream(20000);
    logacc_live = 1'b0;
    reg_read(REG_DROP_COUNT, value);
    model_dropped = 64'(value);
    model_records = sink.records;
    errors = model_ref.check_log(model_records, model_dropped, tag);
    note($sformatf(
         "%s: %0d overflow episodes, %0d records, %0d observations, %0d dropped, %0d misses on arrival, %0d differences",
         tag,
         episodes,
         model_records.size(),
         model_ref.observations,
         model_dropped,
         logacc_misses,
         errors
         ));
    check(errors == 0 && logacc_misses == 0, $sformatf(
          "%s: %0d differences from the model, %0d misses on arrival", tag, errors, logacc_misses));
    check(episodes >= 2, $sformatf("%s: the log overflowed in %0d episodes", tag, episodes));
    check(model_dropped > 0 && model_dropped >= last_drop, $sformatf(
          "%s: DROP_COUNT %0d after the run, %0d during it", tag, model_dropped, last_drop));
    reg_read(REG_STATUS, value);
    check(value[7], $sformatf("%s: STATUS overflow flag clear after drops", tag));
    reg_read(REG_IRQ_STATUS, value);
    check(value[2], $sformatf("%s: IRQ_STATUS overflow bit clear after drops", tag));
    check(sink.protocol_errors == 0, $sformatf(
          "%s: %0d stream protocol errors", tag, sink.protocol_errors));
    reg_write(REG_IRQ_STATUS, 32'h4);
  end

  // A clear starts the count and the flag again
  model_clear_log();
  reg_expect(REG_DROP_COUNT, 32'h0, 32'hFFFF_FFFF, "overflow_cycles: DROP_COUNT after CLEAR_LOG");
  reg_expect(REG_STATUS, 32'h0, 32'h80, "overflow_cycles: STATUS overflow flag after CLEAR_LOG");
endtask

localparam int LOGACC_REPEAT_FULL = 256;

// Double reads and retests merge across runs into a log that is never read, up to and past
// a full repeat count
task automatic test_logacc_repeat_merge();
  model_element_t elements[$];
  int unsigned total[longint unsigned];
  longint unsigned total_observations;
  longint unsigned expected_drop;
  logic [63:0] records[$];
  logic [31:0] value;
  int memories[$];
  int serial_memory;
  int slots;
  int log_depth;
  int retest;
  int runs;
  int done_runs;
  int saturated;
  model_setup();
  read_build(slots, log_depth);

  // Small parallel memories, one of each group, and the smallest serial memory
  serial_memory = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    bit taken;
    if (model_ref.serial[m]) begin
      if (serial_memory < 0 || model_ref.depth[m] * model_ref.width[m] <
          model_ref.depth[serial_memory] * model_ref.width[serial_memory]) begin
        serial_memory = m;
      end
      continue;
    end
    if (model_ref.depth[m] > 16) continue;
    taken = 1'b0;
    foreach (memories[i])
    if (model_ref.lane_group[memories[i]] == model_ref.lane_group[m]) taken = 1;
    if (!taken) memories.push_back(m);
  end
  foreach (memories[i]) begin
    model_stuck(memories[i], $urandom_range(model_ref.depth[memories[i]] - 1), $urandom_range(
                model_ref.width[memories[i]] - 1), 1'b1);
  end
  if (memories.size() > 0) begin
    tb_fault_pkg::fault_add(tb_fault_pkg::fault_cell(
                            tb_fault_pkg::FAULT_DECEPTIVE_READ,
                            memories[0],
                            $urandom_range(
                                model_ref.depth[memories[0]] - 1
                            ),
                            $urandom_range(
                                model_ref.width[memories[0]] - 1
                            ),
                            1'b0
                            ));
  end
  if (memories.size() > 1) begin
    model_fault_t fault;
    fault = tb_fault_pkg::fault_cell(
        tb_fault_pkg::FAULT_INTERMITTENT,
        memories[1],
        $urandom_range(
            model_ref.depth[memories[1]] - 1
        ),
        $urandom_range(
            model_ref.width[memories[1]] - 1
        ),
        1'b0
    );
    fault.probability = $urandom_range(20000, 40000);
    fault.seed = $urandom;
    tb_fault_pkg::fault_add(fault);
  end
  if (serial_memory >= 0) begin
    memories.push_back(serial_memory);
    model_stuck(serial_memory, $urandom_range(model_ref.depth[serial_memory] - 1), $urandom_range(
                model_ref.width[serial_memory] - 1), 1'b1);
  end
  model_only_lanes(memories);

  // Write once, then double reads around single reads
  elements.push_back(model_element(2, 0, 0, 0, '{3}, 1'b0));
  elements.push_back(model_element(0, 0, 0, 0, '{5, 1}, 1'b1));
  elements.push_back(model_element(1, 2, 0, 0, '{1, 5}, 1'b0));
  model_load_ucode(elements);
  retest = $urandom_range(3, 7);
  runs   = LOGACC_REPEAT_FULL / (retest + 1) + 3;
  note($sformatf(
       "repeat_merge: %0d memories, retest %0d, up to %0d runs, %0d log entries",
       memories.size(),
       retest,
       runs,
       log_depth
       ));
  model_clear_log();
  reg_write(REG_CTRL, 32'h0);

  // Run again and again, and check the counters after every run
  total_observations = 0;
  done_runs = 0;
  for (int run = 0; run < runs; run++) begin
    int unsigned keys  [longint unsigned];
    completion_t entry;
    model_ref.predict(int'(model_enabled_groups()), tb_model_pkg::PROGRAM_UCODE, retest);
    keys = total;
    foreach (model_ref.expected[key]) keys[key] = 1;
    if (keys.num() > log_depth) begin
      note($sformatf("repeat_merge: run %0d would bring %0d keys, stopping", run, keys.num()));
      break;
    end
    submit_ok(run_word(model_enabled_groups(), int'(PROG_UCODE), retest, 1'b0));
    logacc_wait_end(logacc_bound(model_enabled_groups(), retest), entry);
    check(entry.valid && entry.status == int'(ST_OK), $sformatf(
          "repeat_merge run %0d ended with %s", run, status_name(entry.status)));
    foreach (model_ref.expected[key]) begin
      if (total.exists(key)) total[key] += model_ref.expected[key];
      else total[key] = model_ref.expected[key];
    end
    total_observations += model_ref.observations;
    done_runs++;
    expected_drop = 0;
    foreach (total[key]) begin
      if (total[key] > LOGACC_REPEAT_FULL) expected_drop += total[key] - LOGACC_REPEAT_FULL;
    end
    reg_read(REG_DROP_COUNT, value);
    check(64'(value) == expected_drop, $sformatf(
          "repeat_merge run %0d: DROP_COUNT %0d, expected %0d", run, value, expected_drop));
    reg_read(REG_LOG_COUNT, value);
    check(int'(value[7:0]) == total.num(), $sformatf(
          "repeat_merge run %0d: LOG_COUNT %0d, expected %0d", run, value[7:0], total.num()));
    if (run % 8 == 0) begin
      note($sformatf(
           "repeat_merge run %0d: %0d keys, %0d observations, %0d dropped",
           run,
           total.num(),
           total_observations,
           expected_drop
           ));
    end
  end

  // Every key in exactly one record with its count, capped at a full repeat count
  saturated = 0;
  foreach (total[key]) if (total[key] >= LOGACC_REPEAT_FULL) saturated++;
  reg_read(REG_STATUS, value);
  check(value[7] == (expected_drop > 0), $sformatf(
        "repeat_merge: STATUS overflow flag %0b with %0d drops", value[7], expected_drop));
  logacc_popped.delete();
  begin
    bit valid;
    do logacc_apb_pop(valid); while (valid);
  end
  records = logacc_popped;
  foreach (records[i]) begin
    longint unsigned key;
    int unsigned want;
    key = longint'(records[i][47:0]);
    if (!total.exists(key)) begin
      check(0, $sformatf("repeat_merge: record not predicted: %s", logacc_fields(records[i])));
      continue;
    end
    want = total[key] > LOGACC_REPEAT_FULL ? LOGACC_REPEAT_FULL : total[key];
    check(1 + int'(records[i][55:48]) == want, $sformatf(
          "repeat_merge: %0d observations expected in record %s", want, logacc_fields(records[i])));
    total[key] = 0;
  end
  foreach (total[key]) begin
    check(total[key] == 0, $sformatf(
          "repeat_merge: no record of %0d observations of %s",
          total[key],
          tb_model_pkg::record_text(
              64'(key)
          )
          ));
  end
  note($sformatf(
       "repeat_merge: %0d runs, %0d records, %0d saturated, %0d observations, %0d dropped",
       done_runs,
       records.size(),
       saturated,
       total_observations,
       expected_drop
       ));
  check(done_runs > 1 && saturated > 0, $sformatf(
        "repeat_merge: %0d runs and %0d saturated keys", done_runs, saturated));
endtask

// An abort at a random cycle: the records of each memory are those of its reads issued
task automatic test_logacc_abort_prefix();
  int memories  [$];
  int cut_total;
  model_setup();
  reg_write(REG_HOLD_TIMEOUT, 32'hFFFF);
  for (int m = 0; m < NUM_MEM; m++) memories.push_back(m);
  logacc_faults(memories, 4, 1'b1);
  cut_total = 0;
  for (int round = 0; round < 4; round++) begin
    completion_t entry;
    logic [31:0] value;
    longint unsigned longest;
    int program_select;
    int delay;
    int cut;
    string tag;
    tag = $sformatf("abort_prefix round %0d", round);
    program_select = round == 3 ? tb_model_pkg::PROGRAM_DIAG_RS : tb_model_pkg::PROGRAM_MARCH_C;
    model_clear_log();
    sink.clear();
    logacc_popped.delete();
    reg_write(REG_CTRL, 32'h1);
    tb_fault_pkg::monitor_clear_all();
    for (int m = 0; m < NUM_MEM; m++) model_trace_enable(m, 1'b1);
    model_ref.predict(int'(model_enabled_groups()), program_select, 0);
    longest = 0;
    for (int g = 0; g < NUM_GROUP; g++) begin
      if (model_ref.group_in_run[g] && model_ref.group_cycles[g] > longest) begin
        longest = model_ref.group_cycles[g];
      end
    end
    delay = $urandom_range(100, int'(longest * 3 / 4));
    note($sformatf(
         "%s: program %0d, abort %0d cycles after the command, longest group %0d cycles",
         tag,
         program_select,
         delay,
         longest
         ));
    logacc_arm();
    logacc_stall_run = 1'b1;
    fork
      logacc_stall_driver();
      begin
        submit_ok(run_word(model_enabled_groups(), program_select, 0, 1'b1));
        wait_cycles(delay);
        reg_write(REG_ABORT, 32'h1);
        logacc_wait_end(logacc_bound(model_enabled_groups(), 0), entry);
        logacc_stall_run = 1'b0;
      end
    join
    check(entry.valid && entry.status == int'(ST_ABORTED), $sformatf(
          "%s: RUN ended with %s", tag, status_name(entry.status)));
    logacc_drain_all(tag);
    logacc_live = 1'b0;
    check(logacc_misses == 0, $sformatf(
          "%s: %0d records not in the full prediction", tag, logacc_misses));
    reg_read(REG_DROP_COUNT, value);
    check(value == 0, $sformatf("%s: %0d observations dropped", tag, value));

    // Each memory against the observations of the reads it was given
    cut = 0;
    for (int m = 0; m < NUM_MEM; m++) begin
      int unsigned want[longint unsigned];
      int unsigned seen[longint unsigned];
      tb_fault_pkg::tb_sram_monitor monitor;
      int issued;
      int errors;
      monitor = tb_fault_pkg::sram_monitor[m];
      issued  = 0;
      foreach (monitor.trace_write[i]) if (!monitor.trace_write[i]) issued++;
      if (issued < model_ref.compared_reads[m]) cut++;
      foreach (model_ref.order_key[m][i]) begin
        longint unsigned key;
        if (model_ref.order_read[m][i] >= issued) continue;
        key = model_ref.order_key[m][i];
        if (want.exists(key)) want[key] += model_ref.order_count[m][i];
        else want[key] = model_ref.order_count[m][i];
      end
      foreach (sink.records[i]) begin
        longint unsigned key;
        if (int'(sink.records[i][5:0]) != m) continue;
        key = longint'(sink.records[i][47:0]);
        if (seen.exists(key)) seen[key] += 1 + int'(sink.records[i][55:48]);
        else seen[key] = 1 + int'(sink.records[i][55:48]);
      end
      foreach (logacc_popped[i]) begin
        longint unsigned key;
        if (int'(logacc_popped[i][5:0]) != m) continue;
        key = longint'(logacc_popped[i][47:0]);
        if (seen.exists(key)) seen[key] += 1 + int'(logacc_popped[i][55:48]);
        else seen[key] = 1 + int'(logacc_popped[i][55:48]);
      end
      errors = 0;
      foreach (seen[key]) begin
        int unsigned expected_count;
        expected_count = want.exists(key) ? want[key] : 0;
        if (seen[key] == expected_count) continue;
        errors++;
        $display("[%0d] MISS %s: memory %0d logged %0d, expected %0d after %0d reads: %s", cycle,
                 tag, m, seen[key], expected_count, issued, tb_model_pkg::record_text(64'(key)));
      end
      foreach (want[key]) begin
        if (seen.exists(key)) continue;
        errors++;
        $display("[%0d] MISS %s: memory %0d never logged %0d of %s (read %0d issued)", cycle, tag,
                 m, want[key], tb_model_pkg::record_text(64'(key)), issued);
      end
      check(issued <= model_ref.compared_reads[m], $sformatf(
            "%s: memory %0d made %0d reads, the program has %0d",
            tag,
            m,
            issued,
            model_ref.compared_reads[m]
            ));
      check(errors == 0, $sformatf(
            "%s: memory %0d, %0d keys differ from its first %0d reads", tag, m, errors, issued));
      if (errors != 0 || issued < model_ref.compared_reads[m]) begin
        note($sformatf(
             "%s: memory %0d stopped after %0d of %0d reads, %0d keys differ",
             tag,
             m,
             issued,
             model_ref.compared_reads[m],
             errors
             ));
      end
    end
    cut_total += cut;
    check(sink.protocol_errors == 0, $sformatf(
          "%s: %0d stream protocol errors", tag, sink.protocol_errors));

    // Soft reset brings the collar copies back to 0 on both sides
    for (int m = 0; m < NUM_MEM; m++) model_trace_enable(m, 1'b0);
    model_command(command_word(CMD_SOFT_RESET), "SOFT_RESET");
    model_ref.reset_results();
  end
  check(cut_total > 0, "abort_prefix: no abort stopped a memory before its last read");
endtask

// Dispatch, one process per test
initial begin : run_logacc_lanes_stall
  wait (dispatch_ready);
  if (test_name == "logacc_lanes_stall") begin
    dispatch_count++;
    test_logacc_lanes_stall();
    dispatch_done = 1'b1;
  end
end

initial begin : run_logacc_mixed_pops
  wait (dispatch_ready);
  if (test_name == "logacc_mixed_pops") begin
    dispatch_count++;
    test_logacc_mixed_pops();
    dispatch_done = 1'b1;
  end
end

initial begin : run_logacc_overflow_cycles
  wait (dispatch_ready);
  if (test_name == "logacc_overflow_cycles") begin
    dispatch_count++;
    test_logacc_overflow_cycles();
    dispatch_done = 1'b1;
  end
end

initial begin : run_logacc_repeat_merge
  wait (dispatch_ready);
  if (test_name == "logacc_repeat_merge") begin
    dispatch_count++;
    test_logacc_repeat_merge();
    dispatch_done = 1'b1;
  end
end

initial begin : run_logacc_abort_prefix
  wait (dispatch_ready);
  if (test_name == "logacc_abort_prefix") begin
    dispatch_count++;
    test_logacc_abort_prefix();
    dispatch_done = 1'b1;
  end
end
