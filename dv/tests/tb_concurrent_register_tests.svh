// Requests that meet on one register

// ---------------------------------------------------------------------------------------------
// APB and TAP on one register

task automatic test_meet_register_write();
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
  bit last_new;
  if (!BUILD_HAS_TAP) begin
    note("TAP not built, nothing to race");
    return;
  end
  meet_calibrate();

  // Both write IRQ_ENABLE in a sweep of leads, APB 0x2 and TAP 0x4, with IRQ_STATUS[1] set
  apb.read(MEET_UNMAPPED, value, apb_error);
  for (int round = 0; round < MEET_ROUNDS; round++) begin
    int lead;
    int unsigned rises;
    int unsigned falls;
    bit apb_first;
    lead = meet_lead(round, base);
    reg_write(REG_IRQ_ENABLE, 32'h0);
    meet_tap_prepare(1'b1, REG_IRQ_ENABLE, 32'h4);
    wait_cycles(8);
    rises = meet_rises;
    falls = meet_falls;
    meet_race(lead, 1'b1, REG_IRQ_ENABLE, 32'h2, apb_data, apb_error, start, setup);
    meet_tap_result(tap_data, tap_error, completed);
    skew = meet_skew(setup, MEET_APB_WRITE, start, MEET_TAP_WRITE);
    if (round == 0) base = -skew;
    check(!apb_error && completed && !tap_error, $sformatf(
          "lead %0d: APB error %0b, TAP completed %0b error %0b",
          lead,
          apb_error,
          completed,
          tap_error
          ));
    reg_read(REG_IRQ_ENABLE, value);
    apb_first = value == 32'h4;
    note($sformatf(
         "write race lead %0d skew %0d: IRQ_ENABLE 0x%0h, %s first",
         lead,
         skew,
         value,
         apb_first ? "APB" : "TAP"
         ));
    check(value == 32'h2 || value == 32'h4, $sformatf(
          "lead %0d: IRQ_ENABLE 0x%08h is neither write", lead, value));
    check(apb_first == (skew <= 0), $sformatf(
          "skew %0d: %s write was performed first", skew, apb_first ? "APB" : "TAP"));
    if (apb_first) begin
      check(meet_rises == rises + 1 && meet_falls == falls + 1 && meet_fall_cycle > meet_rise_cycle,
            $sformatf("lead %0d: irq did not show the APB value before the TAP value", lead));
    end else begin
      check(meet_rises == rises + 1 && meet_falls == falls, $sformatf(
            "lead %0d: irq did not show the TAP value before the APB value", lead));
    end
    if (skew == 0) same_cycle++;
  end
  check(same_cycle > 0, "no APB and TAP write reached the register space in one cycle");

  // APB reads while the TAP writes. The read returns the old or the new value, and the new
  // value from some lead on.
  last_new = 1'b0;
  for (int round = 1; round < MEET_ROUNDS; round++) begin
    int lead;
    bit new_value;
    lead = meet_lead(round, base);
    reg_write(REG_IRQ_ENABLE, 32'h2);
    meet_tap_prepare(1'b1, REG_IRQ_ENABLE, 32'h4);
    wait_cycles(8);
    meet_race(lead, 1'b0, REG_IRQ_ENABLE, 32'h0, apb_data, apb_error, start, setup);
    meet_tap_result(tap_data, tap_error, completed);
    skew = meet_skew(setup, MEET_APB_WRITE, start, MEET_TAP_WRITE);
    check(!apb_error && completed && !tap_error, $sformatf(
          "APB read, lead %0d: an access failed", lead));
    check(apb_data == 32'h2 || apb_data == 32'h4, $sformatf(
          "APB read, lead %0d: read 0x%08h", lead, apb_data));
    new_value = apb_data == 32'h4;
    note($sformatf("APB read lead %0d skew %0d: read 0x%0h", lead, skew, apb_data));
    check(!(last_new && !new_value), $sformatf(
          "APB read, lead %0d: old value read after a new one at a smaller lead", lead));
    last_new = new_value;
  end
  reg_expect(REG_IRQ_ENABLE, 32'h4, 32'hFFFF_FFFF, "IRQ_ENABLE after the read sweep");

  // The TAP reads while APB writes. The TAP read returns the new value up to some lead, the old
  // value after it.
  last_new = 1'b1;
  for (int round = 1; round < MEET_ROUNDS; round++) begin
    int lead;
    bit new_value;
    lead = meet_lead(round, base);
    reg_write(REG_IRQ_ENABLE, 32'h2);
    meet_tap_prepare(1'b0, REG_IRQ_ENABLE, 32'h0);
    wait_cycles(8);
    meet_race(lead, 1'b1, REG_IRQ_ENABLE, 32'h4, apb_data, apb_error, start, setup);
    meet_tap_result(tap_data, tap_error, completed);
    skew = meet_skew(setup, MEET_APB_WRITE, start, MEET_TAP_WRITE);
    check(!apb_error && completed && !tap_error, $sformatf(
          "TAP read, lead %0d: an access failed", lead));
    check(tap_data == 32'h2 || tap_data == 32'h4, $sformatf(
          "TAP read, lead %0d: read 0x%08h", lead, tap_data));
    new_value = tap_data == 32'h4;
    note($sformatf("TAP read lead %0d skew %0d: read 0x%0h", lead, skew, tap_data));
    check(!(new_value && !last_new), $sformatf(
          "TAP read, lead %0d: new value read after an old one at a smaller lead", lead));
    if (skew <= 0)
      check(new_value, $sformatf("TAP read, skew %0d: read before the APB write", skew));
    last_new = new_value;
  end
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// ---------------------------------------------------------------------------------------------
// Clears of ERROR and IRQ_STATUS[1] against a new rejection

task automatic test_meet_error_clear();
  logic [31:0] value;
  logic [31:0] apb_data;
  logic [31:0] tap_data;
  logic [31:0] expected_error;
  bit apb_error;
  bit tap_error;
  bit completed;
  longint unsigned start;
  longint unsigned setup;
  int skew;
  int base;
  int same_cycle = 0;
  if (!BUILD_HAS_TAP) begin
    note("TAP not built, nothing to race");
    return;
  end
  meet_calibrate();
  expected_error = {8'h0, 16'd1, ST_BAD_ADDRESS};

  // APB clears IRQ_STATUS[1] while a TAP access is rejected. Cleared in the cycle of the new
  // rejection, the bit stays set.
  base = 0;
  for (int round = 0; round < MEET_ROUNDS; round++) begin
    int lead;
    lead = meet_lead(round, base);
    reg_write(REG_IRQ_STATUS, 32'h2);
    reg_write(REG_ERROR, 32'h0);
    meet_tap_prepare(1'b1, MEET_UNMAPPED, 32'h0);
    wait_cycles(8);
    meet_race(lead, 1'b1, REG_IRQ_STATUS, 32'h2, apb_data, apb_error, start, setup);
    meet_tap_result(tap_data, tap_error, completed);
    skew = meet_skew(setup, MEET_APB_CLEAR, start, MEET_TAP_REJECT);
    if (round == 0) base = -skew;
    check(!apb_error && completed && tap_error, $sformatf(
          "IRQ_STATUS clear, lead %0d: APB error %0b, TAP completed %0b error %0b",
          lead,
          apb_error,
          completed,
          tap_error
          ));
    reg_read(REG_IRQ_STATUS, value);
    note($sformatf("IRQ_STATUS clear lead %0d skew %0d: IRQ_STATUS 0x%0h", lead, skew, value));
    check(value[1] == (skew <= 0), $sformatf(
          "IRQ_STATUS clear at skew %0d left IRQ_STATUS 0x%08h", skew, value));
    reg_expect(REG_ERROR, expected_error, 32'hFFFF_FFFF, $sformatf(
               "ERROR after an IRQ_STATUS clear at skew %0d", skew));
    if (skew == 0) same_cycle++;
  end
  check(same_cycle > 0, "no clear of IRQ_STATUS met a rejection in one cycle");

  // APB clears ERROR while a TAP access is rejected. An ERROR write is taken to land with the
  // offset measured for an IRQ_STATUS write, and the rejection sets ERROR with IRQ_STATUS[1].
  for (int round = 1; round < MEET_ROUNDS; round++) begin
    int lead;
    lead = meet_lead(round, base);
    reg_write(REG_IRQ_STATUS, 32'h2);
    reg_write(REG_ERROR, 32'h0);
    meet_tap_prepare(1'b1, MEET_UNMAPPED, 32'h0);
    wait_cycles(8);
    meet_race(lead, 1'b1, REG_ERROR, 32'h0, apb_data, apb_error, start, setup);
    meet_tap_result(tap_data, tap_error, completed);
    skew = meet_skew(setup, MEET_APB_CLEAR, start, MEET_TAP_REJECT);
    check(!apb_error && completed && tap_error, $sformatf(
          "ERROR clear, lead %0d: an access failed", lead));
    reg_read(REG_ERROR, value);
    note($sformatf("ERROR clear lead %0d skew %0d: ERROR 0x%08h", lead, skew, value));
    check(value == expected_error || value == 32'h0, $sformatf(
          "ERROR clear at skew %0d: ERROR 0x%08h is torn", skew, value));
    check((value == expected_error) == (skew <= 0), $sformatf(
          "ERROR clear at skew %0d: ERROR 0x%08h", skew, value));
    reg_expect(REG_IRQ_STATUS, 32'h2, 32'h2, $sformatf(
               "IRQ_STATUS[1] after an ERROR clear at skew %0d", skew));
  end

  // The TAP clears ERROR while an APB access is rejected
  base = 0;
  for (int round = 0; round < MEET_ROUNDS; round++) begin
    int lead;
    lead = meet_lead(round, base);
    reg_write(REG_IRQ_STATUS, 32'h2);
    reg_write(REG_ERROR, 32'h0);
    meet_tap_prepare(1'b1, REG_ERROR, 32'h0);
    wait_cycles(8);
    meet_race(lead, 1'b0, MEET_UNMAPPED, 32'h0, apb_data, apb_error, start, setup);
    meet_tap_result(tap_data, tap_error, completed);
    skew = meet_skew(setup, MEET_APB_REJECT, start, MEET_TAP_WRITE);
    if (round == 0) base = -skew;
    check(apb_error && completed && !tap_error, $sformatf(
          "TAP ERROR clear, lead %0d: APB error %0b, TAP completed %0b error %0b",
          lead,
          apb_error,
          completed,
          tap_error
          ));
    reg_read(REG_ERROR, value);
    note($sformatf("TAP ERROR clear lead %0d skew %0d: ERROR 0x%08h", lead, skew, value));
    check(value == expected_error || value == 32'h0, $sformatf(
          "TAP ERROR clear at skew %0d: ERROR 0x%08h is torn", skew, value));
    check((value == 32'h0) == (skew <= 0), $sformatf(
          "TAP ERROR clear at skew %0d: ERROR 0x%08h", skew, value));
  end
  reg_write(REG_ERROR, 32'h0);
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// APB clears IRQ_STATUS[0] around the cycle a completion record sets it. Cleared in that cycle,
// the bit stays set.
task automatic test_meet_completion_clear();
  logic [31:0] value;
  bit error;
  int group;
  int event_offset[2];
  int clear_offset;
  int skew;
  int base = 0;
  int same_cycle = 0;
  longint unsigned command_setup;
  completion_t entry;
  group = parallel_group();
  load_pause_program(200);
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_write(REG_IRQ_ENABLE, 32'h1);
  wait_cycles(4);

  // Measure the completion from the command setup phase, and the clear, on irq
  for (int round = 0; round < 2; round++) begin
    int unsigned rises;
    rises = meet_rises;
    apb.write(REG_CMD, long_run_word(group), error);
    command_setup = meet_setup_cycle;
    wait (irq);
    wait_cycles(4);
    check(!error && meet_rises == rises + 1, "run for the measurement not completed");
    event_offset[round] = int'(meet_rise_cycle) - int'(command_setup);
    meet_apb_edge(1'b1, REG_IRQ_STATUS, 32'h1, 1'b0, clear_offset);
    pop_completion(entry);
  end
  check(event_offset[0] == event_offset[1], $sformatf(
        "completion offset varies: %0d then %0d cycles", event_offset[0], event_offset[1]));
  note($sformatf(
       "command setup to completion irq %0d cycles, clear setup to irq fall %0d",
       event_offset[1],
       clear_offset
       ));

  // Sweep the clear across the completion
  for (int round = 0; round < MEET_ROUNDS; round++) begin
    int delay;
    delay = round == 0 ? 0 : base + round - 7;
    apb.write(REG_CMD, long_run_word(group), error);
    command_setup = meet_setup_cycle;
    wait_cycles(delay);
    apb.write(REG_IRQ_STATUS, 32'h1, error);
    skew = (int'(meet_setup_cycle) + clear_offset) - (int'(command_setup) + event_offset[1]);
    if (round == 0) base = -skew;
    wait_idle(2000);
    reg_read(REG_IRQ_STATUS, value);
    note($sformatf("completion clear delay %0d skew %0d: IRQ_STATUS 0x%0h", delay, skew, value));
    check(value[0] == (skew <= 0), $sformatf(
          "clear at skew %0d from the completion left IRQ_STATUS 0x%08h", skew, value));
    if (skew == 0) same_cycle++;
    pop_completion(entry);
    check(entry.valid && entry.status == ST_OK, $sformatf("delay %0d: run did not end OK", delay));
    reg_write(REG_IRQ_STATUS, 32'h1);
  end
  check(same_cycle > 0, "no clear met a completion in one cycle");
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// ---------------------------------------------------------------------------------------------
// Microcode writes against a run

task automatic test_meet_ucode_run();
  model_element_t old_program[$];
  model_element_t new_program[$];
  int unsigned old_expected[longint unsigned];
  int unsigned new_expected[longint unsigned];
  longint unsigned old_observations;
  longint unsigned new_observations;
  logic [31:0] value;
  logic [31:0] apb_data;
  logic [31:0] tap_data;
  logic [31:0] old_ops;
  logic [31:0] new_ops;
  logic [63:0] records[$];
  logic [NUM_GROUP-1:0] mask;
  bit apb_error;
  bit tap_error;
  bit completed;
  bit applied_before;
  longint unsigned start;
  longint unsigned setup;
  longint unsigned run_start;
  int skew;
  int base = 0;
  int same_cycle = 0;
  int memory;
  int errors;
  int run_cycles;
  int applied_count = 0;
  int locked_count = 0;
  completion_t entry;

  // Programs that differ in element 1 only
  model_setup();
  memory = meet_repair_memory(-1);
  model_only_lanes('{memory});
  for (int fault_index = 0; fault_index < 3; fault_index++) begin
    model_stuck(memory, $urandom_range(MEM_TABLE[memory].depth - 1), $urandom_range(
                MEM_TABLE[memory].width - 1), 1'(fault_index % 2));
  end
  if (BUILD_HAS_TAP) meet_calibrate();

  // A closing pause element keeps each run long enough for a TAP access to land inside it
  model_set_pause(3000);
  old_program.push_back(model_element(0, 0, 0, 0, '{3}));
  old_program.push_back(model_element(0, 0, 0, 0, '{1, 4}));
  old_program.push_back(model_element(1, 0, 0, 0, '{2}));
  old_program.push_back(model_element(0, 0, 0, 0, '{7}));
  new_program = old_program;
  new_program[1] = model_element(0, 0, 0, 0, '{1, 1, 4});
  old_ops = tb_model_pkg::element_ops_word(old_program[1]);
  new_ops = tb_model_pkg::element_ops_word(new_program[1]);
  mask = model_enabled_groups();
  reg_write(REG_CTRL, 32'h0);

  // Predict both programs
  model_ref.ucode = new_program;
  model_ref.predict(int'(mask), tb_model_pkg::PROGRAM_UCODE, 0);
  new_expected = model_ref.expected;
  new_observations = model_ref.observations;
  model_load_ucode(old_program);
  model_ref.predict(int'(mask), tb_model_pkg::PROGRAM_UCODE, 0);
  old_expected = model_ref.expected;
  old_observations = model_ref.observations;
  note($sformatf(
       "memory %0d: %0d observations with the old program, %0d with the new",
       memory,
       old_observations,
       new_observations
       ));

  // A run with TAP and APB microcode writes during it: each is locked, and the run keeps its
  // program
  model_clear_log();
  submit_ok(run_word(mask, PROG_UCODE, 0, 1'b0));
  reg_write(REG_ERROR, 32'h0);
  if (BUILD_HAS_TAP) begin
    tap.reg_write(REG_UCODE + 12'h8, new_ops, tap_error, completed);
    check(completed && tap_error, "TAP microcode write during a run not rejected");
    reg_expect(REG_ERROR, {8'h0, 16'd1, ST_LOCKED}, 32'hFFFF_FFFF,
               "ERROR after a TAP microcode write during a run");
    tap.reg_write(REG_PROG_LEN, 32'h1, tap_error, completed);
    check(completed && tap_error, "TAP PROG_LEN write during a run not rejected");
  end
  apb.write(REG_UCODE + 12'hC, 32'h1, apb_error);
  check(apb_error, "APB microcode write during a run not rejected");
  wait_completion(int'(model_run_bound(mask, 0)), entry);
  check(entry.valid && entry.status == ST_OK, "run with microcode writes did not end OK");
  reg_expect(REG_UCODE + 12'h8, old_ops, 32'hFFFF_FFFF, "UCODE_OPS[1] after the run");
  reg_expect(REG_UCODE + 12'hC, tb_model_pkg::element_control_word(old_program[1]), 32'hFFFF_FFFF,
             "UCODE_CTL[1] after the run");
  reg_expect(REG_PROG_LEN, 32'(old_program.size()), 32'hFFFF_FFFF, "PROG_LEN after the run");
  records.delete();
  model_pop_log(records);
  reg_read(REG_DROP_COUNT, value);
  model_ref.expected = old_expected;
  model_ref.observations = old_observations;
  errors = model_ref.check_log(records, 64'(value), "run with microcode writes");
  check(errors == 0, $sformatf("run with microcode writes: %0d differences from the model", errors
        ));

  // The TAP writes element 1 as APB writes the RUN command. With the command first, the write
  // meets the lock.
  if (BUILD_HAS_TAP) begin
    applied_before = 1'b0;
    for (int round = 0; round < MEET_ROUNDS; round++) begin
      int lead;
      bit applied;
      lead = meet_lead(round, base);
      reg_write(REG_UCODE + 12'h8, old_ops);
      model_clear_log();
      reg_write(REG_ERROR, 32'h0);
      meet_tap_prepare(1'b1, REG_UCODE + 12'h8, new_ops);
      wait_cycles(8);
      meet_race(lead, 1'b1, REG_CMD, run_word(mask, PROG_UCODE, 0, 1'b0), apb_data, apb_error,
                start, setup);
      meet_tap_result(tap_data, tap_error, completed);
      skew = meet_skew(setup, MEET_APB_WRITE, start, MEET_TAP_WRITE);
      if (round == 0) base = -skew;
      if (skew == 0) same_cycle++;
      check(!apb_error && completed, $sformatf("lead %0d: RUN rejected or TAP write lost", lead));
      wait_completion(int'(model_run_bound(mask, 0)), entry);
      check(entry.valid && entry.status == ST_OK, $sformatf("lead %0d: run did not end OK", lead));
      reg_read(REG_UCODE + 12'h8, value);
      applied = value == new_ops;
      note($sformatf(
           "acceptance race lead %0d skew %0d: TAP write %s",
           lead,
           skew,
           meet_pick(
               applied, "applied", "locked"
           )
           ));
      check(applied == !tap_error && (applied || value == old_ops), $sformatf(
            "lead %0d: UCODE_OPS[1] 0x%08h with TAP error flag %0b", lead, value, tap_error));
      if (skew <= 0)
        check(!applied, $sformatf("skew %0d: microcode written after the command was accepted", skew
              ));
      if (round > 0) begin
        check(!(applied_before && !applied), $sformatf(
              "lead %0d: write locked after an applied write at a smaller lead", lead));
        applied_before = applied;
      end
      if (!applied) begin
        reg_expect(REG_ERROR, {8'h0, 16'd1, ST_LOCKED}, 32'hFFFF_FFFF, $sformatf(
                   "ERROR after the acceptance race at lead %0d", lead));
      end

      // The run used the program in place when it was accepted
      records.delete();
      model_pop_log(records);
      reg_read(REG_DROP_COUNT, value);
      model_ref.expected = applied ? new_expected : old_expected;
      model_ref.observations = applied ? new_observations : old_observations;
      errors =
          model_ref.check_log(records, 64'(value), $sformatf("acceptance race lead %0d", lead));
      check(errors == 0, $sformatf(
            "acceptance race lead %0d: %0d differences from the model", lead, errors));
    end
    check(same_cycle > 0, "no command and microcode write reached the register space in one cycle");
    reg_write(REG_UCODE + 12'h8, old_ops);
  end

  // APB microcode writes around the end of a run: locked up to some delay, applied after it
  model_clear_log();
  submit_ok(run_word(mask, PROG_UCODE, 0, 1'b0));
  run_start = cycle;
  wait (!busy);
  run_cycles = int'(cycle - run_start);
  wait_completion(1000, entry);
  note($sformatf("run takes %0d cycles from the command write to busy low", run_cycles));
  applied_before = 1'b0;
  for (int delay = run_cycles - 24; delay < run_cycles + 16; delay += 2) begin
    bit applied;
    reg_write(REG_UCODE + 12'h8, old_ops);
    reg_write(REG_ERROR, 32'h0);
    submit_ok(run_word(mask, PROG_UCODE, 0, 1'b0));
    wait_cycles(delay);
    apb.write(REG_UCODE + 12'h8, new_ops, apb_error);
    reg_read(REG_UCODE + 12'h8, value);
    applied = value == new_ops;
    check(applied == !apb_error && (applied || value == old_ops), $sformatf(
          "delay %0d: UCODE_OPS[1] 0x%08h with PSLVERR %0b", delay, value, apb_error));
    check(!(applied_before && !applied), $sformatf(
          "delay %0d: write locked after an applied write at a smaller delay", delay));
    applied_before = applied;
    if (applied) applied_count++;
    else locked_count++;
    wait_completion(int'(model_run_bound(mask, 0)), entry);
    check(entry.valid && entry.status == ST_OK, $sformatf("delay %0d: run did not end OK", delay));
    model_clear_log();
  end
  note($sformatf(
       "writes around the end of a run: %0d locked, %0d applied", locked_count, applied_count));
  check(locked_count > 0 && applied_count > 0, "the sweep did not reach both outcomes");
  reg_write(REG_UCODE + 12'h8, old_ops);
  tb_fault_pkg::fault_clear();
endtask

// Dispatch, one process per test
initial begin : run_meet_register_write
  wait (dispatch_ready);
  if (test_name == "meet_register_write") begin
    dispatch_count++;
    test_meet_register_write();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_error_clear
  wait (dispatch_ready);
  if (test_name == "meet_error_clear") begin
    dispatch_count++;
    test_meet_error_clear();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_completion_clear
  wait (dispatch_ready);
  if (test_name == "meet_completion_clear") begin
    dispatch_count++;
    test_meet_completion_clear();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_ucode_run
  wait (dispatch_ready);
  if (test_name == "meet_ucode_run") begin
    dispatch_count++;
    test_meet_ucode_run();
    dispatch_done = 1'b1;
  end
end
