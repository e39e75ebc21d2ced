// Commands that meet in the queue or at the end of a command

// ---------------------------------------------------------------------------------------------
// Command writes at a full queue

task automatic test_meet_command_queue();
  logic [31:0] value;
  logic [31:0] apb_data;
  logic [31:0] tap_data;
  bit apb_error;
  bit tap_error;
  bit completed;
  longint unsigned start;
  longint unsigned setup;
  int skew;
  int base = 0;
  int same_cycle = 0;
  int group;
  int unsigned next_number = 0;
  bit rejected_before;
  logic [1:0] sources[$];
  cmd_opcode_e opcodes[$];
  if (!BUILD_HAS_TAP) begin
    note("TAP not built, nothing to race");
    return;
  end
  group = parallel_group();
  meet_calibrate();
  load_pause_program(6000);

  // One queue entry left: APB and TAP write a command in a sweep of leads
  for (int round = 0; round < MEET_ROUNDS; round++) begin
    int lead;
    bit apb_first;
    lead = meet_lead(round, base);
    meet_tap_prepare(1'b1, REG_CMD, command_word(CMD_CLEAR_LOG));
    submit_ok(long_run_word(group));
    for (int index = 0; index < STATUS_DEPTH - 2; index++) submit_ok(command_word(CMD_CLEAR_LOG));
    reg_write(REG_ERROR, 32'h0);
    meet_race(lead, 1'b1, REG_CMD, command_word(CMD_CLEAR_LOG), apb_data, apb_error, start, setup);
    meet_tap_result(tap_data, tap_error, completed);
    skew = meet_skew(setup, MEET_APB_COMMAND, start, MEET_TAP_COMMAND);
    if (round == 0) base = -skew;
    apb_first = !apb_error;
    note($sformatf(
         "command race lead %0d skew %0d: APB %s, TAP %s",
         lead,
         skew,
         apb_error ? "rejected" : "accepted",
         tap_error ? "rejected" : "accepted"
         ));
    check(completed, $sformatf("lead %0d: TAP command write never completed", lead));
    check(apb_error != tap_error, $sformatf(
          "lead %0d: APB rejected %0b and TAP rejected %0b with one entry left",
          lead,
          apb_error,
          tap_error
          ));
    check(apb_first == (skew <= 0), $sformatf(
          "skew %0d: the %s command took the last entry", skew, apb_first ? "APB" : "TAP"));
    reg_expect(REG_ERROR, {8'h0, 16'd1, ST_QUEUE_FULL}, 32'hFFFF_FFFF, $sformatf(
               "ERROR after the command race at lead %0d", lead));
    if (skew == 0) same_cycle++;

    // Abort, then every command posts ABORTED in next_number order
    reg_write(REG_ABORT, 32'h1);
    sources = '{SRC_APB, SRC_APB, SRC_APB, SRC_APB, apb_first ? SRC_APB : SRC_TAP};
    opcodes = '{CMD_RUN, CMD_CLEAR_LOG, CMD_CLEAR_LOG, CMD_CLEAR_LOG, CMD_CLEAR_LOG};
    meet_expect_records(next_number, STATUS_DEPTH, sources, opcodes, ST_ABORTED, $sformatf(
                        "command race at lead %0d", lead));
    next_number += STATUS_DEPTH;
  end
  check(same_cycle > 0, "no APB and TAP command reached the register space in one cycle");

  // Room for both: the command that reaches the register space first, or APB in one cycle,
  // takes the lower number
  opcodes = '{CMD_CLEAR_LOG, CMD_CLEAR_LOG};
  for (int round = 1; round < MEET_ROUNDS; round++) begin
    int lead;
    lead = meet_lead(round, base);
    meet_tap_prepare(1'b1, REG_CMD, command_word(CMD_CLEAR_LOG));
    wait_cycles(8);
    meet_race(lead, 1'b1, REG_CMD, command_word(CMD_CLEAR_LOG), apb_data, apb_error, start, setup);
    meet_tap_result(tap_data, tap_error, completed);
    skew = meet_skew(setup, MEET_APB_COMMAND, start, MEET_TAP_COMMAND);
    check(!apb_error && completed && !tap_error, $sformatf(
          "two commands, lead %0d: an access failed", lead));
    sources = skew <= 0 ? '{SRC_APB, SRC_TAP} : '{SRC_TAP, SRC_APB};
    meet_expect_records(next_number, 2, sources, opcodes, ST_OK, $sformatf(
                        "two commands at skew %0d", skew));
    next_number += 2;
  end

  // APB and TAP pop the status FIFO: each pop removes one head
  for (int round = 1; round < MEET_ROUNDS; round++) begin
    int lead;
    completion_t entry;
    lead = meet_lead(round, base);
    for (int index = 0; index < 3; index++) submit_ok(command_word(CMD_CLEAR_LOG));
    wait_idle(2000);
    meet_tap_prepare(1'b1, REG_CSTAT_POP, 32'h1);
    wait_cycles(8);
    meet_race(lead, 1'b1, REG_CSTAT_POP, 32'h1, apb_data, apb_error, start, setup);
    meet_tap_result(tap_data, tap_error, completed);
    skew = meet_skew(setup, MEET_APB_WRITE, start, MEET_TAP_WRITE);
    check(!apb_error && completed && !tap_error, $sformatf(
          "status pops, lead %0d: an access failed", lead));
    pop_completion(entry);
    check(entry.valid && entry.number == (next_number + 2) % 256, $sformatf(
          "status pops at skew %0d: head seq %0d valid %0b, expected seq %0d",
          skew,
          entry.number,
          entry.valid,
          (next_number + 2) % 256
          ));
    pop_completion(entry);
    check(!entry.valid, $sformatf("status pops at skew %0d: a record left over", skew));
    next_number += 3;
  end

  // A TAP command with the queue full
  submit_ok(long_run_word(group));
  for (int index = 0; index < STATUS_DEPTH - 1; index++) submit_ok(command_word(CMD_CLEAR_LOG));
  reg_write(REG_ERROR, 32'h0);
  tap.reg_write(REG_CMD, command_word(CMD_CLEAR_LOG), tap_error, completed);
  check(completed && tap_error, "TAP command accepted with the queue full");
  reg_expect(REG_ERROR, {8'h0, 16'd1, ST_QUEUE_FULL}, 32'hFFFF_FFFF,
             "ERROR after a TAP command at a full queue");
  reg_read(REG_STATUS, value);
  check(value[0] && value[3:1] == 3'(STATUS_DEPTH - 1), $sformatf(
        "STATUS 0x%08h after a TAP command at a full queue", value));
  reg_write(REG_ABORT, 32'h1);
  sources = '{SRC_APB, SRC_APB, SRC_APB, SRC_APB, SRC_APB};
  opcodes = '{CMD_RUN, CMD_CLEAR_LOG, CMD_CLEAR_LOG, CMD_CLEAR_LOG, CMD_CLEAR_LOG};
  meet_expect_records(next_number, STATUS_DEPTH, sources, opcodes, ST_ABORTED,
                      "TAP command at a full queue");
  next_number += STATUS_DEPTH;

  // Five unread records fill the status FIFO. APB pops one as the TAP writes a command: with
  // the pop first the command is accepted. Later pops may let it in or not, but once it is
  // rejected at some lead it stays rejected at the larger leads.
  rejected_before = 1'b0;
  for (int round = 1; round < MEET_ROUNDS; round++) begin
    int lead;
    lead = meet_lead(round, base);
    for (int index = 0; index < STATUS_DEPTH; index++) submit_ok(command_word(CMD_CLEAR_LOG));
    wait_idle(2000);
    next_number += STATUS_DEPTH;
    reg_write(REG_ERROR, 32'h0);
    meet_tap_prepare(1'b1, REG_CMD, command_word(CMD_CLEAR_LOG));
    wait_cycles(8);
    meet_race(lead, 1'b1, REG_CSTAT_POP, 32'h1, apb_data, apb_error, start, setup);
    meet_tap_result(tap_data, tap_error, completed);
    skew = meet_skew(setup, MEET_APB_WRITE, start, MEET_TAP_WRITE);
    note($sformatf(
         "pop race lead %0d skew %0d: TAP command %s",
         lead,
         skew,
         tap_error ? "rejected" : "accepted"
         ));
    check(completed && !apb_error, $sformatf("pop race lead %0d: an access failed", lead));
    if (skew <= 0) begin
      check(!tap_error, $sformatf(
            "skew %0d: TAP command rejected although the APB pop came first", skew));
    end
    check(!(rejected_before && !tap_error), $sformatf(
          "lead %0d: TAP command accepted after a rejection at a smaller lead", lead));
    rejected_before = tap_error;
    wait_idle(2000);
    if (tap_error) begin
      reg_expect(REG_ERROR, {8'h0, 16'd1, ST_QUEUE_FULL}, 32'hFFFF_FFFF, $sformatf(
                 "ERROR after a rejected TAP command at lead %0d", lead));
      sources = '{SRC_APB, SRC_APB, SRC_APB, SRC_APB};
      opcodes = '{CMD_CLEAR_LOG, CMD_CLEAR_LOG, CMD_CLEAR_LOG, CMD_CLEAR_LOG};
      meet_expect_records(next_number - 4, 4, sources, opcodes, ST_OK, $sformatf(
                          "pop race at lead %0d", lead));
    end else begin
      reg_expect(REG_ERROR, 32'h0, 32'hFFFF_FFFF, $sformatf(
                 "ERROR after an accepted TAP command at lead %0d", lead));
      sources = '{SRC_APB, SRC_APB, SRC_APB, SRC_APB, SRC_TAP};
      opcodes = '{CMD_CLEAR_LOG, CMD_CLEAR_LOG, CMD_CLEAR_LOG, CMD_CLEAR_LOG, CMD_CLEAR_LOG};
      meet_expect_records(next_number - 4, 5, sources, opcodes, ST_OK, $sformatf(
                          "pop race at lead %0d", lead));
      next_number++;
    end
  end
endtask

// ---------------------------------------------------------------------------------------------
// Commands against the power-on sequence and a running command

localparam logic [2:0] MEET_NOT_TESTED = 3'd0;

// Commands written as the power-on sequence starts take the entries its steps leave and run
// after it. Soft reset afterwards returns the verdicts to not tested and keeps done.
task automatic test_meet_power_on_command();
  logic [31:0] value;
  longint unsigned limit;
  bit error;
  int unsigned cycles;
  int steps;
  int queued_steps;
  int command_entries = 5;
  logic [7:0] skipped = 8'h03;
  int accepted = 0;
  int memories[$];
  repair_t repairs[$];
  completion_t entry;
  cmd_opcode_e opcodes[$];
  steps = BUILD_HAS_BIRA ? 8 : 3;
  queued_steps = BUILD_HAS_BIRA ? 4 : 3;
  opcodes = '{
      CMD_FUSE_LOAD,
      CMD_REPAIR_APPLY,
      CMD_RUN,
      CMD_REPAIR_APPLY,
      CMD_RUN,
      CMD_REPAIR_APPLY,
      CMD_RUN,
      CMD_REPAIR_APPLY
  };
  fuse_program(memories, repairs);
  autostart = 1'b1;
  core_reset(4);

  // Write commands from the first access on. Until the first step leaves the queue they may
  // meet a full queue. The free entries are then taken, and the next command is rejected.
  for (int attempt = 0; attempt < 400 && accepted < command_entries - queued_steps; attempt++) begin
    reg_write(REG_ERROR, 32'h0);
    submit(command_word(CMD_CLEAR_LOG), error, cycles);
    if (!error) accepted++;
    else
      reg_expect(REG_ERROR, {8'h0, 16'd1, ST_QUEUE_FULL}, 32'hFFFF_FFFF, $sformatf(
                 "ERROR after a command rejected at attempt %0d", attempt));
  end
  autostart = 1'b0;
  note($sformatf("%0d commands accepted beside %0d power-on steps", accepted, steps));
  check(accepted == command_entries - queued_steps, $sformatf(
        "%0d commands accepted during the power-on sequence, expected %0d",
        accepted,
        command_entries - queued_steps
        ));
  reg_write(REG_ERROR, 32'h0);
  submit(command_word(CMD_CLEAR_LOG), error, cycles);
  check(error, "command accepted past the entries that the power-on steps leave");
  reg_expect(REG_ERROR, {8'h0, 16'd1, ST_QUEUE_FULL}, 32'hFFFF_FFFF,
             "ERROR after the command past the free entries");
  reg_read(REG_STATUS, value);
  check(value[9], $sformatf("STATUS 0x%08h: power-on sequence not running", value));

  // Steps first, then the commands
  limit = cycle + 3000000;
  while (!done && cycle < limit) wait_cycles(1000);
  check(done, "power-on sequence did not finish");
  wait_idle(5000);
  for (int index = 0; index < steps + accepted; index++) begin
    pop_completion(entry);
    if (index < steps) begin
      check(
          entry.valid && entry.number == index && entry.source == SRC_AUTO &&
                entry.opcode == opcodes[index] &&
                entry.status == (index < queued_steps ? ST_OK : skipped),
          $sformatf(
          "record %0d: valid %0b seq %0d source %0d opcode %0d %s",
          index,
          entry.valid,
          entry.number,
          entry.source,
          entry.opcode,
          status_name(
              entry.status
          )
          ));
    end else begin
      check(
          entry.valid && entry.number == index && entry.source == SRC_APB &&
                entry.opcode == CMD_CLEAR_LOG && entry.status == ST_OK,
          $sformatf(
          "record %0d: valid %0b seq %0d source %0d opcode %0d %s",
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
  end
  pop_completion(entry);
  check(!entry.valid, "extra completion record after the power-on sequence");

  // Soft reset after the sequence
  for (int m = 0; m < NUM_MEM; m++) begin
    check(mem_verdict[m] != MEET_NOT_TESTED, $sformatf(
          "memory %0d not tested by the power-on sequence", m));
  end
  submit_ok(command_word(CMD_SOFT_RESET));
  expect_completion(5000, steps + accepted, CMD_SOFT_RESET, SRC_APB, ST_OK,
                    "soft reset after the power-on sequence");
  for (int m = 0; m < NUM_MEM; m++) begin
    check(mem_verdict[m] == MEET_NOT_TESTED, $sformatf(
          "memory %0d: verdict %0d after soft reset", m, mem_verdict[m]));
  end
  check(done, "done fell at soft reset");
  reg_read(REG_STATUS, value);
  check(value[8] && !value[9], $sformatf("STATUS 0x%08h after soft reset", value));
endtask

// CLEAR_LOG and SOFT_RESET written while a run logs records wait for the run
task automatic test_meet_clear_queued();
  logic [31:0] value;
  logic [31:0] verdicts[8];
  int memory;
  int group;
  int unsigned next_number = 0;
  cmd_opcode_e clear_opcodes[2];
  completion_t entry;
  memory = meet_log_memory();
  group = int'(MEM_TABLE[memory].group);
  clear_opcodes = '{CMD_CLEAR_LOG, CMD_SOFT_RESET};
  reg_write(REG_CTRL, 32'h0);
  foreach (clear_opcodes[index]) begin
    string what;
    what = $sformatf("command %0d written during a run", clear_opcodes[index]);
    rdata_flip[memory] = DATA_W'(1) << 1;
    submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
    wait_cycles(20);
    reg_read(REG_STATUS, value);
    check(value[0], $sformatf("%s: run not running", what));
    submit_ok(command_word(clear_opcodes[index]));
    reg_read(REG_STATUS, value);
    check(value[0] && value[3:1] == 3'd1, $sformatf("%s: STATUS 0x%08h", what, value));
    expect_completion(march_c_cycles(group), next_number, CMD_RUN, SRC_APB, ST_OK, $sformatf(
                      "%s: run", what));
    expect_completion(5000, next_number + 1, clear_opcodes[index], SRC_APB, ST_OK, $sformatf(
                      "%s: clear", what));
    next_number += 2;
    rdata_flip[memory] = '0;

    // The whole run logged before the clear, so nothing is left
    reg_expect(REG_LOG_COUNT, 32'h0, 32'hFFFF_FFFF, $sformatf("%s: LOG_COUNT", what));
    reg_expect(REG_DROP_COUNT, 32'h0, 32'hFFFF_FFFF, $sformatf("%s: DROP_COUNT", what));
    read_verdicts(verdicts);
    if (clear_opcodes[index] == CMD_SOFT_RESET) begin
      check(verdict_of(verdicts, memory) == MEET_NOT_TESTED, $sformatf(
            "%s: verdict %0d", what, verdict_of(verdicts, memory)));
      reg_expect(REG_FAIL_LO, 32'h0, 32'hFFFF_FFFF, $sformatf("%s: FAIL_LO", what));
    end else begin
      check(verdict_of(verdicts, memory) == (BUILD_HAS_BIRA ? VERDICT_REPAIRABLE : VERDICT_FAIL),
            $sformatf("%s: verdict %0d", what, verdict_of(verdicts, memory)));
      check(mem_fail[memory], $sformatf("%s: mem_fail low", what));
    end
  end
endtask

// ---------------------------------------------------------------------------------------------
// Abort, watchdog and TAP reset at the end of a command

// ABORT swept across the end of a short run with a slow fuse load queued behind it, after a
// good load. The run posts by the ABORT cycle rule. The load behind always posts ABORTED. An
// ABORT performed by the cycle in which the load leaves the queue flushes it without a fuse
// request and leaves the earlier image loaded, and a later one stops it and discards the image.
task automatic test_meet_abort_end();
  logic [NUM_GROUP-1:0] mask;
  logic [31:0] value;
  int unsigned next;
  int unsigned requests;
  int unsigned run_aborted = 0;
  int unsigned load_unrun = 0;
  int unsigned load_stopped = 0;
  int outcome;
  int memories[$];
  repair_t repairs[$];
  longint unsigned posted;
  longint unsigned span;
  completion_t behind;
  mask = group_bit(parallel_group());
  stop_sweep_setup(parallel_group(), 60);
  fuse_program(memories, repairs);
  next = 0;

  // Time the whole run, with an ABORT long after its end
  stop_sweep_point(mask, 5000, 32'h0, "whole run", next, behind, outcome, posted);
  check(outcome == STOP_OWN_STATUS, "whole run: RUN did not end with its own status");
  span = posted - stop_command_ready;
  note($sformatf("whole run: record %0d cycles after the CMD pready", span));

  for (int delay = int'(span) > 80 ? int'(span) - 80 : 0; delay <= int'(span) + 10; delay++) begin
    string tag;
    bit unrun;
    tag = $sformatf("delay %0d", delay);

    // A good load first, then the slow one behind the run
    fuse.ack_latency = 2;
    expect_fuse_load(ST_OK, $sformatf("%s: load before the run", tag));
    next++;
    fuse.ack_latency = 200;
    requests = stop_fuse_requests;
    stop_sweep_point(mask, delay, command_word(CMD_FUSE_LOAD), tag, next, behind, outcome, posted);
    check(behind.opcode == int'(CMD_FUSE_LOAD) && behind.status == int'(ST_ABORTED), $sformatf(
          "%s: load behind the run opcode %0d %s", tag, behind.opcode, status_name(behind.status)));

    // The load leaves the queue in the cycle after the RUN record and starts one cycle later
    unrun = stop_abort_ready <= posted + 2;
    reg_read(REG_FUSE_STATUS, value);
    if (unrun) begin
      check(value[0] && stop_fuse_requests == requests, $sformatf(
            "%s: load flushed before it started, FUSE_STATUS %0b, %0d fuse requests",
            tag,
            value[0],
            stop_fuse_requests - requests
            ));
    end else begin
      check(!value[0], $sformatf("%s: stopped load left FUSE_STATUS %0b", tag, value[0]));
    end
    if (outcome != STOP_OWN_STATUS) run_aborted++;
    else if (unrun) load_unrun++;
    else load_stopped++;

    // Let the abandoned fuse request run out
    wait_cycles(500);
  end
  note($sformatf(
       "%0d runs ABORTED, %0d OK with the load flushed unstarted, %0d OK with the load stopped",
       run_aborted,
       load_unrun,
       load_stopped
       ));
  check(run_aborted > 0 && load_unrun > 0 && load_stopped > 0,
        "the sweep did not reach every outcome");
  fuse.ack_latency = 2;
  wait_idle(2000);
  reg_expect(REG_STATUS, 32'h0, 32'h3F, "STATUS after the sweep");
endtask

// WATCHDOG swept across the length of a run with a command queued behind. The run ends with
// TIMEOUT when the watchdog count reaches the limit before the run posts, and OK when it posts
// by that cycle. The command behind always runs.
task automatic test_meet_watchdog_end();
  int group;
  int unsigned next_number = 0;
  int unsigned ok_count = 0;
  int unsigned timeout_count = 0;
  int unsigned posted_at_limit = 0;
  int expected_status;
  longint unsigned posted;
  completion_t entry;
  group = parallel_group();
  load_pause_program(100);
  for (int limit = 60; limit < 180; limit++) begin
    reg_write(REG_WATCHDOG, 32'(limit));
    stop_watch_arm();
    submit_ok(long_run_word(group));
    submit_ok(command_word(CMD_CLEAR_LOG));
    wait_completion(5000, entry);
    posted = stop_posted_cycle();
    expected_status =
        stop_watchdog_status(posted, stop_first_command_ready, longint'(limit), int'(ST_OK));
    check(entry.valid && entry.number == next_number % 256 && entry.status == expected_status,
          $sformatf(
          "WATCHDOG %0d: run record seq %0d %s, posted %0d cycles after the CMD pready, expected %s",
          limit,
          entry.number,
          status_name(
              entry.status
          ),
          posted - stop_first_command_ready,
          status_name(
              expected_status
          )
          ));
    if (entry.status == ST_OK) ok_count++;
    else timeout_count++;
    if (posted == stop_first_command_ready + 1 + longint'(limit)) begin
      posted_at_limit++;
      note($sformatf("WATCHDOG %0d: the run posted in the cycle its count reached the limit", limit
           ));
    end
    expect_completion(5000, (next_number + 1) % 256, CMD_CLEAR_LOG, SRC_APB, ST_OK, $sformatf(
                      "WATCHDOG %0d: command behind the run", limit));
    pop_completion(entry);
    check(!entry.valid, $sformatf("WATCHDOG %0d: extra completion record", limit));
    stop_watch_disarm();
    next_number += 2;
  end
  note($sformatf("%0d runs ended OK, %0d with TIMEOUT", ok_count, timeout_count));
  check(ok_count > 0 && timeout_count > 0 && posted_at_limit > 0,
        "the sweep did not reach every outcome");
  reg_write(REG_WATCHDOG, 32'hFFFF_FFFF);
endtask

// ABORT swept across the watchdog limit with a command queued. The first stop decides: the run
// posts ABORTED when the ABORT is performed before the cycle in which the watchdog count reaches
// the limit, and TIMEOUT from that cycle on. A slow fuse load behind it always posts ABORTED.
task automatic test_meet_watchdog_abort();
  int group;
  int unsigned next_number = 0;
  int unsigned aborted_count = 0;
  int unsigned timeout_count = 0;
  int expected_status;
  longint unsigned stop_cycle;
  completion_t entry;
  completion_t behind;
  group = parallel_group();
  load_pause_program(5000);
  reg_write(REG_WATCHDOG, 32'd300);
  fuse.ack_latency = 200;
  for (int delay = 270; delay < 330; delay++) begin
    stop_watch_arm();
    submit_ok(long_run_word(group));
    submit_ok(command_word(CMD_FUSE_LOAD));
    wait_cycles(delay);
    reg_write(REG_ABORT, 32'h1);
    wait_idle(5000);
    pop_completion(entry);
    pop_completion(behind);

    // The watchdog stops the run in stop_cycle, the ABORT is performed the cycle before its pready
    stop_cycle = stop_first_command_ready + 1 + 300;
    expected_status = stop_abort_ready - 1 < stop_cycle ? int'(ST_ABORTED) : int'(ST_TIMEOUT);
    check(entry.valid && entry.number == next_number % 256 && entry.status == expected_status,
          $sformatf(
          "delay %0d: run record valid %0b seq %0d %s, ABORT pready %0d cycles after the CMD pready, expected %s",
          delay,
          entry.valid,
          entry.number,
          status_name(
              entry.status
          ),
          stop_abort_ready - stop_first_command_ready,
          status_name(
              expected_status
          )
          ));
    check(behind.valid && behind.number == (next_number + 1) % 256 && behind.status == ST_ABORTED,
          $sformatf(
          "delay %0d: command behind the run valid %0b seq %0d %s",
          delay,
          behind.valid,
          behind.number,
          status_name(
              behind.status
          )
          ));
    if (entry.status == ST_ABORTED) aborted_count++;
    else timeout_count++;
    pop_completion(entry);
    check(!entry.valid, $sformatf("delay %0d: extra completion record", delay));
    stop_watch_disarm();
    next_number += 2;

    // Let the abandoned fuse request run out
    wait_cycles(500);
  end
  fuse.ack_latency = 2;
  note($sformatf("%0d runs ABORTED, %0d TIMEOUT", aborted_count, timeout_count));
  check(aborted_count > 0 && timeout_count > 0, "the sweep did not reach both outcomes");
  reg_write(REG_WATCHDOG, 32'hFFFF_FFFF);
endtask

// ---------------------------------------------------------------------------------------------
// Command right after an abort

// A command accepted after an ABORT, before the stopped command has posted, is not flushed.
// Over APB the two writes go back to back. A TAP command racing the APB ABORT runs when the
// abort comes first or in the same cycle, and is flushed from some earlier arrival on.
task automatic test_meet_abort_command();
  logic [31:0] apb_data;
  logic [31:0] tap_data;
  bit apb_error;
  bit tap_error;
  bit completed;
  bit error;
  bit flushed_before = 1'b0;
  longint unsigned start;
  longint unsigned setup;
  int skew;
  int base = 0;
  int same_cycle = 0;
  int group;
  int unsigned next_number = 0;
  completion_t entry;
  group = parallel_group();
  load_pause_program(4000);

  // APB ABORT and APB command back to back
  submit_ok(long_run_word(group));
  wait_cycles(50);
  apb.write(REG_ABORT, 32'h1, error);
  apb.write(REG_CMD, command_word(CMD_CLEAR_LOG), apb_error);
  check(!error && !apb_error, "ABORT or the command after it got PSLVERR");
  expect_completion(5000, 0, CMD_RUN, SRC_APB, ST_ABORTED, "run stopped by the abort");
  expect_completion(5000, 1, CMD_CLEAR_LOG, SRC_APB, ST_OK, "command right after the abort");
  pop_completion(entry);
  check(!entry.valid, "extra completion record after the abort");
  next_number = 2;
  if (!BUILD_HAS_TAP) return;

  // TAP command against the APB ABORT
  meet_calibrate();
  for (int round = 0; round < MEET_ROUNDS; round++) begin
    int lead;
    bit flushed;
    lead = meet_lead(round, base);
    submit_ok(long_run_word(group));
    meet_tap_prepare(1'b1, REG_CMD, command_word(CMD_CLEAR_LOG));
    wait_cycles(8);
    meet_race(lead, 1'b1, REG_ABORT, 32'h1, apb_data, apb_error, start, setup);
    meet_tap_result(tap_data, tap_error, completed);
    skew = meet_skew(setup, MEET_APB_WRITE, start, MEET_TAP_WRITE);
    if (round == 0) base = -skew;
    if (skew == 0) same_cycle++;
    check(!apb_error && completed && !tap_error, $sformatf(
          "abort race, lead %0d: an access failed", lead));
    expect_completion(5000, next_number, CMD_RUN, SRC_APB, ST_ABORTED, $sformatf(
                      "abort race at skew %0d: run", skew));
    wait_completion(5000, entry);
    check(
        entry.valid && entry.number == (next_number + 1) % 256 && entry.source == SRC_TAP &&
              (entry.status == ST_OK || entry.status == ST_ABORTED),
        $sformatf(
        "abort race at skew %0d: TAP command seq %0d source %0d %s",
        skew,
        entry.number,
        entry.source,
        status_name(
            entry.status
        )
        ));
    flushed = entry.status == ST_ABORTED;
    note($sformatf(
         "abort race lead %0d skew %0d: TAP command %s",
         lead,
         skew,
         meet_pick(
             flushed, "flushed", "ran"
         )
         ));
    if (skew <= 0)
      check(!flushed, $sformatf("skew %0d: TAP command after the abort was flushed", skew));
    if (round > 0) begin
      check(!(flushed_before && !flushed), $sformatf(
            "lead %0d: TAP command ran after a flush at a smaller lead", lead));
      flushed_before = flushed;
    end
    pop_completion(entry);
    check(!entry.valid, $sformatf("abort race at skew %0d: extra completion record", skew));
    next_number += 2;
  end
  check(same_cycle > 0, "no TAP command met the abort in one cycle");
endtask

// Dispatch, one process per test
initial begin : run_meet_command_queue
  wait (dispatch_ready);
  if (test_name == "meet_command_queue") begin
    dispatch_count++;
    test_meet_command_queue();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_power_on_command
  wait (dispatch_ready);
  if (test_name == "meet_power_on_command") begin
    dispatch_count++;
    test_meet_power_on_command();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_clear_queued
  wait (dispatch_ready);
  if (test_name == "meet_clear_queued") begin
    dispatch_count++;
    test_meet_clear_queued();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_abort_end
  wait (dispatch_ready);
  if (test_name == "meet_abort_end") begin
    dispatch_count++;
    test_meet_abort_end();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_watchdog_end
  wait (dispatch_ready);
  if (test_name == "meet_watchdog_end") begin
    dispatch_count++;
    test_meet_watchdog_end();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_watchdog_abort
  wait (dispatch_ready);
  if (test_name == "meet_watchdog_abort") begin
    dispatch_count++;
    test_meet_watchdog_abort();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_abort_command
  wait (dispatch_ready);
  if (test_name == "meet_abort_command") begin
    dispatch_count++;
    test_meet_abort_command();
    dispatch_done = 1'b1;
  end
end
