// Requests that meet on the fail log

// ---------------------------------------------------------------------------------------------
// Register pops while the log drains to the stream

task automatic test_meet_stream_pops();
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] apb_data;
  logic [31:0] tap_data;
  logic [63:0] apb_record;
  logic [63:0] tap_record;
  logic [NUM_GROUP-1:0] mask;
  bit apb_error;
  bit tap_error;
  bit completed;
  bit run_over;
  longint unsigned start;
  longint unsigned setup;
  int skew;
  int base = 0;
  int pops = 0;
  int same_cycle = 0;
  int memories[$];
  completion_t entry;
  if (BUILD_HAS_TAP) meet_calibrate();

  // Stuck cells in the first parallel memory and the deepest parallel memory
  model_setup();
  memories.push_back(meet_repair_memory(-1));
  begin
    int deepest;
    deepest = memories[0];
    for (int index = 0; index < NUM_MEM; index++) begin
      if (!MEM_TABLE[index].serial && MEM_TABLE[index].depth > MEM_TABLE[deepest].depth) begin
        deepest = index;
      end
    end
    if (deepest != memories[0]) memories.push_back(deepest);
  end
  model_only_lanes(memories);
  foreach (memories[index]) begin
    for (int fault_index = 0; fault_index < 6; fault_index++) begin
      model_stuck(memories[index], $urandom_range(MEM_TABLE[memories[index]].depth - 1),
                  $urandom_range(MEM_TABLE[memories[index]].width - 1), 1'(fault_index % 2));
    end
  end
  mask = model_enabled_groups();

  // Leave a record in each holding register
  reg_write(REG_CTRL, 32'h0);
  model_clear_log();
  submit_ok(run_word(mask, PROG_MARCH_C, 0, 1'b0));
  wait_completion(int'(model_run_bound(mask, 0)), entry);
  reg_write(REG_LOG_POP, 32'h1);
  forever begin
    reg_read(REG_LOG_COUNT, value);
    if (value[7:0] == 0) break;
    if (BUILD_HAS_TAP) tap_write(REG_LOG_POP, 32'h1);
    else reg_write(REG_LOG_POP, 32'h1);
  end
  reg_expect(REG_LOG_VALID, 32'h1, 32'hFFFF_FFFF, "APB LOG_VALID before the streamed run");
  reg_read(REG_LOG_LO, low);
  reg_read(REG_LOG_HI, high);
  apb_record = {high, low};
  tap_record = '0;
  if (BUILD_HAS_TAP) begin
    tap_read(REG_LOG_VALID, value);
    check(value == 32'h1, "TAP LOG_VALID before the streamed run");
    tap_read(REG_LOG_LO, low);
    tap_read(REG_LOG_HI, high);
    tap_record = {high, low};
  end

  // Stream a run with random ready while both ports pop, some pops in one cycle
  sink.clear();
  sink.set_random(40, test_seed);
  reg_write(REG_CTRL, 32'h1);
  tb_fault_pkg::monitor_clear_all();
  model_ref.predict(int'(mask), PROG_MARCH_C, 0);
  run_over = 1'b0;
  fork
    begin
      // Wait on busy, so that the APB port is free for the pops
      submit_ok(run_word(mask, PROG_MARCH_C, 0, 1'b0));
      wait (!busy);
      run_over = 1'b1;
    end
    begin
      wait_cycles(20);
      while (!run_over) begin
        if (BUILD_HAS_TAP) begin
          int lead;
          lead = meet_lead(pops % MEET_ROUNDS, base);
          meet_tap_prepare(1'b1, REG_LOG_POP, 32'h1);
          meet_race(lead, 1'b1, REG_LOG_POP, 32'h1, apb_data, apb_error, start, setup);
          meet_tap_result(tap_data, tap_error, completed);
          skew = meet_skew(setup, MEET_APB_WRITE, start, MEET_TAP_WRITE);
          if (pops == 0) base = -skew;
          if (skew == 0) same_cycle++;
          note($sformatf("pop %0d lead %0d skew %0d", pops, lead, skew));
          check(!apb_error && completed && !tap_error, $sformatf(
                "pop %0d: APB error %0b, TAP completed %0b error %0b",
                pops,
                apb_error,
                completed,
                tap_error
                ));
        end else begin
          apb.write(REG_LOG_POP, 32'h1, apb_error);
          check(!apb_error, $sformatf("pop %0d: APB error", pops));
          wait_cycles(20);
        end
        pops++;
      end
    end
  join
  wait_completion(1000, entry);
  check(entry.valid && entry.status == ST_OK, "streamed run did not end OK");
  model_drain_stream(20000 + 8 * int'(model_ref.observations));
  model_records = sink.records;
  reg_read(REG_DROP_COUNT, value);
  model_dropped = 64'(value);
  for (int m = 0; m < NUM_MEM; m++) model_verdicts[m] = int'(mem_verdict[m]);
  note($sformatf("%0d pops from each port during the run, %0d in one cycle", pops, same_cycle));
  check(pops > 0, "no pop during the streamed run");
  if (BUILD_HAS_TAP) check(same_cycle > 0, "no APB and TAP pop reached the log in one cycle");
  check(sink.protocol_errors == 0, $sformatf("%0d stream protocol errors", sink.protocol_errors));
  model_check("streamed run with register pops");

  // The pops did nothing: both holding registers keep their records
  reg_expect(REG_LOG_VALID, 32'h1, 32'hFFFF_FFFF, "APB LOG_VALID after the streamed run");
  reg_expect(REG_LOG_LO, apb_record[31:0], 32'hFFFF_FFFF, "APB LOG_LO after the streamed run");
  reg_expect(REG_LOG_HI, apb_record[63:32], 32'hFFFF_FFFF, "APB LOG_HI after the streamed run");
  if (BUILD_HAS_TAP) begin
    tap_read(REG_LOG_VALID, value);
    check(value == 32'h1, $sformatf("TAP LOG_VALID 0x%08h after the streamed run", value));
    tap_read(REG_LOG_LO, low);
    tap_read(REG_LOG_HI, high);
    check({high, low} == tap_record, $sformatf(
          "TAP holding register 0x%016h after the streamed run, 0x%016h before",
          {
            high, low
          },
          tap_record
          ));
  end
  reg_expect(REG_ERROR, 32'h0, 32'hFFFF_FFFF, "ERROR after the streamed run");

  // With the stream off again, a pop of the empty log clears LOG_VALID
  reg_write(REG_CTRL, 32'h0);
  reg_write(REG_LOG_POP, 32'h1);
  reg_expect(REG_LOG_VALID, 32'h0, 32'hFFFF_FFFF, "APB LOG_VALID after a pop of the empty log");
  sink.set_ready();
  tb_fault_pkg::fault_clear();
endtask

// ---------------------------------------------------------------------------------------------
// Stream enable against a TAP pop

// Read the TAP holding register and keep its record when it is a new one
task automatic meet_take_tap_record(inout logic [63:0] last, ref logic [63:0] seen[$],
                                    output bit popped);
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  tap_read(REG_LOG_VALID, value);
  tap_read(REG_LOG_LO, low);
  tap_read(REG_LOG_HI, high);
  popped = value[0] && {high, low} != last;
  if (popped) begin
    seen.push_back({high, low});
    last = {high, low};
  end
endtask

// APB sets or clears CTRL[0] as the TAP pops, with the stream stalled. With the APB write
// first, a pop after the stream was switched on does nothing, and a pop after it was switched
// off takes the log head. No record is lost or taken twice.
task automatic test_meet_stream_switch();
  logic [31:0] value;
  logic [31:0] apb_data;
  logic [31:0] tap_data;
  logic [63:0] expected[$];
  logic [63:0] seen[$];
  logic [63:0] last;
  record_t record;
  bit apb_error;
  bit tap_error;
  bit completed;
  bit popped;
  longint unsigned start;
  longint unsigned setup;
  int skew;
  int base = 0;
  int memory;
  int group;
  int depth;
  int same_cycle = 0;
  completion_t entry;
  if (!BUILD_HAS_TAP) begin
    note("TAP not built, nothing to race");
    return;
  end
  meet_calibrate();

  // Two bad read bits on the shallowest parallel memory: every read of March C- elements 1
  // to 5 fails in both
  memory = meet_log_memory();
  group  = int'(MEM_TABLE[memory].group);
  depth  = int'(MEM_TABLE[memory].depth);
  for (int element = 1; element <= 5; element++) begin
    for (int address = 0; address < depth; address++) begin
      for (int bit_index = 1; bit_index <= 2; bit_index++) begin
        record = '0;
        record.memory = MEM_ID_W'(memory);
        record.address = ADDR_W'(address);
        record.bit_index = BIT_W'(bit_index);
        record.element = ELEM_W'(element);
        expected.push_back(64'(record));
      end
    end
  end
  check(expected.size() <= DEFAULT_FIFO_DEPTH && expected.size() >= 2 * MEET_ROUNDS,
        "configuration has no memory of a fitting size");
  reg_write(REG_CTRL, 32'h0);
  sink.clear();
  sink.set_stalled();
  submit_ok(command_word(CMD_CLEAR_LOG));
  wait_completion(2000, entry);
  rdata_flip[memory] = DATA_W'(6);
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  wait_completion(march_c_cycles(group), entry);
  rdata_flip[memory] = '0;
  check(entry.valid && entry.status == ST_OK, "March C- did not end OK");
  reg_expect(REG_LOG_COUNT, 32'(expected.size()), 32'hFFFF_FFFF, "LOG_COUNT after the run");
  last = '0;

  // Switch the stream on as the TAP pops
  for (int round = 0; round < MEET_ROUNDS; round++) begin
    int lead;
    lead = meet_lead(round, base);
    meet_tap_prepare(1'b1, REG_LOG_POP, 32'h1);
    wait_cycles(8);
    meet_race(lead, 1'b1, REG_CTRL, 32'h1, apb_data, apb_error, start, setup);
    meet_tap_result(tap_data, tap_error, completed);
    skew = meet_skew(setup, MEET_APB_WRITE, start, MEET_TAP_WRITE);
    if (round == 0) base = -skew;
    if (skew == 0) same_cycle++;
    check(!apb_error && completed && !tap_error, $sformatf(
          "stream on, lead %0d: an access failed", lead));
    reg_write(REG_CTRL, 32'h0);
    meet_take_tap_record(last, seen, popped);
    note($sformatf(
         "stream on lead %0d skew %0d: TAP pop %s",
         lead,
         skew,
         meet_pick(
             popped, "took a record", "did nothing"
         )
         ));
    check(popped == (skew > 0), $sformatf(
          "stream switched on at skew %0d from a TAP pop: the pop %s",
          skew,
          meet_pick(
              popped, "took a record", "did nothing"
          )
          ));
  end

  // Switch the stream off as the TAP pops
  for (int round = 1; round < MEET_ROUNDS; round++) begin
    int lead;
    lead = meet_lead(round, base);
    reg_write(REG_CTRL, 32'h1);
    meet_tap_prepare(1'b1, REG_LOG_POP, 32'h1);
    wait_cycles(8);
    meet_race(lead, 1'b1, REG_CTRL, 32'h0, apb_data, apb_error, start, setup);
    meet_tap_result(tap_data, tap_error, completed);
    skew = meet_skew(setup, MEET_APB_WRITE, start, MEET_TAP_WRITE);
    if (skew == 0) same_cycle++;
    check(!apb_error && completed && !tap_error, $sformatf(
          "stream off, lead %0d: an access failed", lead));
    meet_take_tap_record(last, seen, popped);
    note($sformatf(
         "stream off lead %0d skew %0d: TAP pop %s",
         lead,
         skew,
         meet_pick(
             popped, "took a record", "did nothing"
         )
         ));
    check(popped == (skew <= 0), $sformatf(
          "stream switched off at skew %0d from a TAP pop: the pop %s",
          skew,
          meet_pick(
              popped, "took a record", "did nothing"
          )
          ));
  end
  check(same_cycle > 0, "no stream switch met a TAP pop in one cycle");
  check(rec_valid, "no record offered on the stalled stream after CTRL[0] was cleared");

  // Drain to the stream and compare the multiset
  sink.set_ready();
  reg_write(REG_CTRL, 32'h1);
  model_drain_stream(20000);
  foreach (sink.records[index]) seen.push_back(sink.records[index]);
  reg_write(REG_CTRL, 32'h0);
  check(sink.protocol_errors == 0, $sformatf("%0d stream protocol errors", sink.protocol_errors));
  check(seen.size() == expected.size(), $sformatf(
        "%0d records read, %0d expected", seen.size(), expected.size()));
  foreach (seen[index]) begin
    int found[$];
    found = expected.find_first_index(item) with (item == seen[index]);
    if (found.size() == 0)
      check(1'b0, $sformatf("unexpected or repeated record 0x%016h", seen[index]));
    else expected.delete(found[0]);
  end
  foreach (expected[index]) check(1'b0, $sformatf("record 0x%016h missing", expected[index]));
  reg_read(REG_DROP_COUNT, value);
  check(value == 0, $sformatf("DROP_COUNT %0d", value));
endtask

// ---------------------------------------------------------------------------------------------
// APB and TAP popping the fail log in the same cycle

// First read of one memory after arming
bit gap_read_armed = 1'b0;
int gap_read_memory = 0;
longint unsigned gap_read_cycle = 0;

always @(posedge clk) begin
  if (gap_read_armed && sram_ce[gap_read_memory] && !sram_we[gap_read_memory]) begin
    gap_read_cycle <= cycle;
    gap_read_armed <= 1'b0;
  end
end

int gap_apb_offset = 0;
int gap_tap_offset = 0;

// Perform offsets of a rejected write on each port, from its APB setup phase or TAP request
// rise to irq. A pop of the two ports reaches the log in one cycle when the difference of their
// starts equals the difference of these offsets.
task automatic gap_calibrate();
  bit error;
  bit completed;
  int apb_offsets[$];
  int tap_offsets[$];
  for (int round = 0; round < 3; round++) begin
    reg_write(REG_IRQ_STATUS, 32'h2);
    wait_cycles(4);
    apb.write(GAP_UNMAPPED, 32'h0, error);
    wait_cycles(8);
    apb_offsets.push_back(int'(gap_irq_cycle) - int'(gap_setup_cycle));
    reg_write(REG_IRQ_STATUS, 32'h2);
    wait_cycles(4);
    tap.reg_write(GAP_UNMAPPED, 32'h0, error, completed);
    check(completed && error, "TAP write of an unmapped offset not rejected");
    tap_offsets.push_back(int'(gap_irq_cycle) - int'(gap_request_cycle));
  end
  gap_apb_offset = apb_offsets[0];
  gap_tap_offset = tap_offsets[0];
  foreach (apb_offsets[index]) begin
    check(apb_offsets[index] == gap_apb_offset && tap_offsets[index] == gap_tap_offset, $sformatf(
          "rejected write offsets vary: APB %0d, TAP %0d", apb_offsets[index], tap_offsets[index]));
  end
  reg_write(REG_ERROR, 32'h0);
  reg_write(REG_IRQ_STATUS, 32'h2);
  note($sformatf(
       "APB setup to irq %0d cycles, TAP request to irq %0d cycles", gap_apb_offset, gap_tap_offset
       ));
endtask

// Update-DR of a prepared TAP pop and an APB pop, lead core cycles apart (positive when the APB
// starts later). setup is the cycle of the APB setup phase.
task automatic gap_fork_pops(input int lead, output longint unsigned setup);
  bit error;
  longint unsigned apb_setup;
  @(posedge clk);
  fork
    begin
      if (lead < 0) wait_cycles(-lead);
      tap.step(1'b1);
      tap.step(1'b0);
      tap.idle(1);
    end
    begin
      if (lead > 0) wait_cycles(lead);
      apb.write(REG_LOG_POP, 32'h1, error);
      apb_setup = gap_setup_cycle;
    end
  join
  setup = apb_setup;
endtask

// One pop from each port, lead as above. skew is the APB arrival minus the TAP arrival at the
// register space.
task automatic gap_race_pop(input int lead, output logic [63:0] apb_record,
                            output logic [63:0] tap_record, output bit apb_valid,
                            output bit tap_valid, output int skew);
  logic [63:0] shifted;
  logic [TAP_DR_W-1:0] captured;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] value;
  bit error;
  longint unsigned setup;
  int polls;

  if (tap.current_ir != IR_REGACC) tap.load_ir(IR_REGACC);
  tap.dr_scan_no_update(tap.regacc_word(1'b1, 1'b1, REG_LOG_POP, 32'h1), TAP_DR_W, shifted);
  gap_fork_pops(lead, setup);
  skew = (int'(setup) + gap_apb_offset) - (int'(gap_request_cycle) + gap_tap_offset);

  // Wait for the TAP pop to complete
  polls = 0;
  captured = '0;
  while (!captured[32] && polls < 20) begin
    tap.regacc_scan(1'b0, 1'b0, '0, '0, captured);
    polls++;
  end
  check(captured[32] && !captured[33], $sformatf("TAP pop not completed: capture 0x%012h", captured
        ));

  // Read both holding registers
  reg_read(REG_LOG_VALID, value);
  apb_valid = value[0];
  reg_read(REG_LOG_LO, low);
  reg_read(REG_LOG_HI, high);
  apb_record = {high, low};
  tap_read(REG_LOG_VALID, value);
  tap_valid = value[0];
  tap_read(REG_LOG_LO, low);
  tap_read(REG_LOG_HI, high);
  tap_record = {high, low};
endtask

// Widest parallel memory, the shallowest of those
function automatic int gap_wide_memory();
  int best = -1;
  for (int index = 0; index < NUM_MEM; index++) begin
    if (MEM_TABLE[index].serial) continue;
    if (best < 0 || MEM_TABLE[index].width > MEM_TABLE[best].width ||
        (MEM_TABLE[index].width == MEM_TABLE[best].width &&
         MEM_TABLE[index].depth < MEM_TABLE[best].depth)) begin
      best = index;
    end
  end
  return best;
endfunction

// Run the stuck-bit program once with the log left in place
task automatic gap_run_once(input string what);
  completion_t entry;
  submit_ok(run_word(model_enabled_groups(), int'(PROG_UCODE), 0, 1'b0));
  wait_completion(int'(model_run_bound(model_enabled_groups(), 0)), entry);
  check(entry.valid && entry.status == int'(ST_OK), $sformatf(
        "%s: run ended %s", what, status_name(entry.status)));
endtask

task automatic test_log_pop_same_cycle();
  model_element_t elements[$];
  logic [31:0] value;
  logic [63:0] apb_record;
  logic [63:0] tap_record;
  bit apb_valid;
  bit tap_valid;
  int memory;
  int bits;
  int skew;
  int base_lead;
  int same_lead;
  int remaining[$];
  int same_cycle = 0;
  int apb_first = 0;
  int tap_first = 0;
  int merged_pops = 0;
  int head_before = 0;
  int head_after = 0;
  if (!BUILD_HAS_TAP) begin
    note("TAP not built, nothing to race");
    return;
  end

  // One failing read at address 0 with one record per failing bit, in ascending bit order
  model_setup();
  memory = gap_wide_memory();
  model_only_lanes('{memory});
  elements.push_back(model_element(0, 0, 0, 0, '{3}));
  elements.push_back(model_element(0, 0, 0, 0, '{1}));
  model_load_ucode(elements);
  reg_read(REG_BUILD, value);
  bits = int'(model_ref.width[memory]);
  if (bits > int'(value[22:16]) - 4) bits = int'(value[22:16]) - 4;
  if (bits > 48) bits = 48;
  for (int b = 0; b < bits; b++) model_stuck(memory, 0, b, 1'b1);
  note($sformatf("memory %0d, %0d records of address 0", memory, bits));
  reg_write(REG_CTRL, 32'h0);
  reg_write(REG_IRQ_ENABLE, 32'h2);
  gap_calibrate();

  // Sweep the APB start around the TAP arrival on a log that holds still
  base_lead = 0;
  same_lead = 0;
  for (int round = 0; round < 13; round++) begin
    int lead;
    int apb_bit;
    int tap_bit;
    bit apb_head;
    if (remaining.size() < 2) begin
      model_clear_log();
      gap_run_once("fill");
      remaining.delete();
      for (int b = 0; b < bits; b++) remaining.push_back(b);
      reg_expect(REG_LOG_COUNT, 32'(bits), 32'hFF, "LOG_COUNT after the fill");
    end

    // The first round finds the lead that aligns the two arrivals
    lead = round == 0 ? 0 : base_lead + round - 7;
    gap_race_pop(lead, apb_record, tap_record, apb_valid, tap_valid, skew);
    if (round == 0) begin
      base_lead = -skew;
      note($sformatf(
           "lead 0 gives skew %0d, sweeping leads %0d to %0d", skew, base_lead - 6, base_lead + 5));
    end
    if (skew == 0) same_lead = lead;
    apb_bit = int'(apb_record[27:20]);
    tap_bit = int'(tap_record[27:20]);
    check(apb_valid && tap_valid, $sformatf(
          "lead %0d: LOG_VALID APB %0b TAP %0b", lead, apb_valid, tap_valid));
    check(
        apb_record[5:0] == memory && apb_record[19:6] == 0 && apb_record[55:48] == 0 &&
              tap_record[5:0] == memory && tap_record[19:6] == 0 && tap_record[55:48] == 0,
        $sformatf("lead %0d: records 0x%016h and 0x%016h", lead, apb_record, tap_record));
    check(
        apb_bit != tap_bit && (apb_bit == remaining[0] || apb_bit == remaining[1]) &&
              (tap_bit == remaining[0] || tap_bit == remaining[1]),
        $sformatf(
        "lead %0d: APB got bit %0d, TAP bit %0d, the log head is bit %0d and the next bit %0d",
        lead,
        apb_bit,
        tap_bit,
        remaining[0],
        remaining[1]
        ));
    apb_head = apb_bit == remaining[0];
    note($sformatf(
         "lead %0d: skew %0d, APB bit %0d, TAP bit %0d, head to %s",
         lead,
         skew,
         apb_bit,
         tap_bit,
         apb_head ? "APB" : "TAP"
         ));
    check(apb_head == (skew <= 0), $sformatf(
          "skew %0d: the head went to %s", skew, apb_head ? "APB" : "TAP"));
    if (skew == 0) same_cycle++;
    if (apb_head) apb_first++;
    else tap_first++;
    void'(remaining.pop_front());
    void'(remaining.pop_front());
  end
  note($sformatf(
       "fixed log: %0d pops in one cycle, %0d with APB first, %0d with TAP first",
       same_cycle,
       apb_first,
       tap_first
       ));
  check(same_cycle > 0, "no APB and TAP pop reached the log in the same cycle");

  // Pops in one cycle while the second run merges into the log, started one cycle later each
  // time, from before its failing read until every record of address 0 has merged
  for (int offset = 0; offset < 48; offset++) begin
    int unsigned first_run[longint unsigned];
    longint unsigned first_observations;
    logic [63:0] records[$];
    logic [63:0] shifted;
    logic [TAP_DR_W-1:0] captured;
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned setup;
    bit error;
    int errors;
    int polls;
    completion_t entry;

    model_clear_log();
    model_ref.predict(int'(model_enabled_groups()), tb_model_pkg::PROGRAM_UCODE, 0);
    first_run = model_ref.expected;
    first_observations = model_ref.observations;
    gap_run_once("first run");
    model_ref.predict(int'(model_enabled_groups()), tb_model_pkg::PROGRAM_UCODE, 0);
    foreach (first_run[key]) begin
      if (model_ref.expected.exists(key)) model_ref.expected[key] += first_run[key];
      else model_ref.expected[key] = first_run[key];
    end
    model_ref.observations += first_observations;

    // Second run, both pops aligned offset cycles after its failing read
    if (tap.current_ir != IR_REGACC) tap.load_ir(IR_REGACC);
    tap.dr_scan_no_update(tap.regacc_word(1'b1, 1'b1, REG_LOG_POP, 32'h1), TAP_DR_W, shifted);
    gap_read_memory = memory;
    gap_read_armed  = 1'b1;
    submit_ok(run_word(model_enabled_groups(), int'(PROG_UCODE), 0, 1'b0));
    wait_cycles(offset);
    gap_fork_pops(same_lead, setup);
    skew = (int'(setup) + gap_apb_offset) - (int'(gap_request_cycle) + gap_tap_offset);
    polls = 0;
    captured = '0;
    while (!captured[32] && polls < 20) begin
      tap.regacc_scan(1'b0, 1'b0, '0, '0, captured);
      polls++;
    end
    check(captured[32], "TAP pop not completed during the second run");
    wait_completion(int'(model_run_bound(model_enabled_groups(), 0)), entry);
    check(entry.valid && entry.status == int'(ST_OK), "second run did not end OK");

    // Both holding registers, then the rest of the log
    reg_read(REG_LOG_VALID, value);
    if (value[0]) begin
      reg_read(REG_LOG_LO, low);
      reg_read(REG_LOG_HI, high);
      records.push_back({high, low});
      if (high[23:16] != 0) merged_pops++;
      if (low[27:20] == 0 && high[23:16] == 0) head_before++;
      if (low[27:20] == 0 && high[23:16] != 0) head_after++;
    end
    tap_read(REG_LOG_VALID, value);
    if (value[0]) begin
      tap_read(REG_LOG_LO, low);
      tap_read(REG_LOG_HI, high);
      records.push_back({high, low});
      if (high[23:16] != 0) merged_pops++;
    end
    note($sformatf(
         "offset %0d: APB arrival %0d cycles after the failing read, skew %0d, APB popped 0x%016h, TAP popped 0x%016h",
         offset,
         (int'(setup) + gap_apb_offset) - int'(gap_read_cycle),
         skew,
         records.size() > 0 ? records[0] : 64'h0,
         records.size() > 1 ? records[1] : 64'h0
         ));
    check(records.size() == 2, $sformatf(
          "offset %0d: %0d pops returned a record", offset, records.size()));
    model_pop_log(records);
    reg_read(REG_DROP_COUNT, value);
    errors = model_ref.check_log(records, 64'(value), $sformatf("merge offset %0d", offset));
    check(errors == 0 && value == 0, $sformatf(
          "merge offset %0d: %0d differences from the model, %0d dropped", offset, errors, value));
  end
  note($sformatf(
       "%0d popped records carried a merged count, the head went out %0d times before its merge and %0d times after",
       merged_pops,
       head_before,
       head_after
       ));
  check(head_before > 0 && head_after > 0, "the sweep did not cross the merge into the head");
endtask

// Dispatch, one process per test
initial begin : run_meet_stream_pops
  wait (dispatch_ready);
  if (test_name == "meet_stream_pops") begin
    dispatch_count++;
    test_meet_stream_pops();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_stream_switch
  wait (dispatch_ready);
  if (test_name == "meet_stream_switch") begin
    dispatch_count++;
    test_meet_stream_switch();
    dispatch_done = 1'b1;
  end
end

initial begin : run_log_pop_same_cycle
  wait (dispatch_ready);
  if (test_name == "log_pop_same_cycle") begin
    dispatch_count++;
    test_log_pop_same_cycle();
    dispatch_done = 1'b1;
  end
end
