// Requests that meet on one register, queue or log

localparam logic [APB_ADDR_W-1:0] MEET_UNMAPPED = 12'h04C;
localparam logic [31:0] MEET_BAD_OPCODE = 32'h0000_000F;
localparam int MEET_ROUNDS = 13;
localparam logic [2:0] MEET_NOT_TESTED = 3'd0;

function automatic bit meet_test(input string name);
  case (name)
    "meet_register_write": return 1'b1;
    "meet_error_clear": return 1'b1;
    "meet_command_queue": return 1'b1;
    "meet_abort_power_on": return 1'b1;
    "meet_abort_chain": return 1'b1;
    "meet_tap_reset_access": return 1'b1;
    "meet_stream_pops": return 1'b1;
    "meet_ucode_run": return 1'b1;
    "meet_abort_end": return 1'b1;
    "meet_abort_tap_reset": return 1'b1;
    "meet_watchdog_end": return 1'b1;
    "meet_completion_clear": return 1'b1;
    "meet_stream_switch": return 1'b1;
    "meet_abort_reads": return 1'b1;
    "meet_power_on_command": return 1'b1;
    "meet_clear_queued": return 1'b1;
    "meet_abort_hold": return 1'b1;
    "meet_watchdog_abort": return 1'b1;
    "tap_partial_shift": return 1'b1;
    "meet_abort_command": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// irq edges, APB setup phases and repair chain starts
longint unsigned meet_rise_cycle = 0;
longint unsigned meet_fall_cycle = 0;
int unsigned meet_rises = 0;
int unsigned meet_falls = 0;
longint unsigned meet_setup_cycle = 0;
int unsigned meet_chain_starts = 0;
bit meet_irq_last = 1'b0;
bit meet_chain_last = 1'b0;

always @(posedge clk) begin
  if (irq && !meet_irq_last) begin
    meet_rise_cycle <= cycle;
    meet_rises <= meet_rises + 1;
  end
  if (!irq && meet_irq_last) begin
    meet_fall_cycle <= cycle;
    meet_falls <= meet_falls + 1;
  end
  if (psel && !penable) meet_setup_cycle <= cycle;
  if (repair_busy && !meet_chain_last) meet_chain_starts <= meet_chain_starts + 1;
  meet_irq_last   <= irq;
  meet_chain_last <= repair_busy;
end

// Reads of one memory at its SRAM port
bit meet_count_reads = 1'b0;
int meet_read_memory = 0;
int unsigned meet_reads = 0;

always @(posedge clk) begin
  if (meet_count_reads && sram_ce[meet_read_memory] && !sram_we[meet_read_memory]) begin
    meet_reads <= meet_reads + 1;
  end
end

// Offsets from an APB setup phase or a TAP start to the irq edge that the access causes
typedef enum int {
  MEET_APB_WRITE,
  MEET_APB_CLEAR,
  MEET_APB_REJECT,
  MEET_APB_COMMAND,
  MEET_TAP_WRITE,
  MEET_TAP_REJECT,
  MEET_TAP_COMMAND,
  MEET_OFFSETS
} meet_offset_e;

int meet_offset[MEET_OFFSETS];

// ---------------------------------------------------------------------------------------------
// Port helpers

// Shift a REGACC access with go set and stop in Exit1-DR, count_before its update
task automatic meet_tap_prepare(input bit write, input logic [APB_ADDR_W-1:0] offset,
                                input logic [31:0] data);
  logic [63:0] shifted;
  if (tap.current_ir != IR_REGACC) tap.load_ir(IR_REGACC);
  tap.dr_scan_no_update(tap.regacc_word(1'b1, write, offset, data), TAP_DR_W, shifted);
endtask

// Update-DR of the prepared access, then Run-Test/Idle
task automatic meet_tap_update();
  tap.step(1'b1);
  tap.step(1'b0);
  tap.idle(1);
endtask

// Poll the REGACC capture until the access has completed
task automatic meet_tap_result(output logic [31:0] data, output bit error, output bit completed);
  logic [TAP_DR_W-1:0] captured;
  data = '0;
  error = 1'b0;
  completed = 1'b0;
  for (int poll = 0; poll < 40 && !completed; poll++) begin
    tap.regacc_scan(1'b0, 1'b0, '0, '0, captured);
    if (captured[32]) begin
      completed = 1'b1;
      data = captured[31:0];
      error = captured[33];
    end
  end
endtask

// Update-DR of the prepared TAP access and one APB transfer, lead cycles apart (positive when
// the APB transfer starts later). start is the common starting cycle, setup the cycle of the
// APB setup phase.
task automatic meet_race(input int lead, input bit apb_write, input logic [APB_ADDR_W-1:0] address,
                         input logic [31:0] data, output logic [31:0] apb_data,
                         output bit apb_error, output longint unsigned start,
                         output longint unsigned setup);
  logic [31:0] read_data;
  bit error;
  int unsigned cycles;
  longint unsigned setup_seen;
  @(posedge clk);
  start = cycle;
  fork
    begin
      if (lead < 0) wait_cycles(-lead);
      meet_tap_update();
    end
    begin
      if (lead > 0) wait_cycles(lead);
      apb.transfer(apb_write, address, data, apb_write ? 4'hF : 4'h0, 3'b001, read_data, error,
                   cycles);
      setup_seen = meet_setup_cycle;
    end
  join
  apb_data = read_data;
  apb_error = error;
  setup = setup_seen;
endtask

// Arrival of the APB access minus arrival of the TAP access, in core cycles
function automatic int meet_skew(input longint unsigned setup, input meet_offset_e apb_kind,
                                 input longint unsigned start, input meet_offset_e tap_kind);
  return (int'(setup) + meet_offset[apb_kind]) - (int'(start) + meet_offset[tap_kind]);
endfunction

// Cycles from the APB setup phase to the irq edge of one APB access
task automatic meet_apb_edge(input bit write, input logic [APB_ADDR_W-1:0] address,
                             input logic [31:0] data, input bit rising, output int offset);
  logic [31:0] value;
  bit error;
  int unsigned rises;
  int unsigned falls;
  rises = meet_rises;
  falls = meet_falls;
  if (write) apb.write(address, data, error);
  else apb.read(address, value, error);
  wait_cycles(8);
  if (rising) begin
    check(meet_rises == rises + 1, $sformatf("APB access of 0x%03h: no irq rise", address));
    offset = int'(meet_rise_cycle) - int'(meet_setup_cycle);
  end else begin
    check(meet_falls == falls + 1, $sformatf("APB access of 0x%03h: no irq fall", address));
    offset = int'(meet_fall_cycle) - int'(meet_setup_cycle);
  end
endtask

// Cycles from the TAP start to the irq rise of one TAP write
task automatic meet_tap_edge(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                             output int offset);
  logic [31:0] value;
  bit error;
  bit completed;
  longint unsigned start;
  int unsigned rises;
  meet_tap_prepare(1'b1, address, data);
  rises = meet_rises;
  @(posedge clk);
  start = cycle;
  meet_tap_update();
  meet_tap_result(value, error, completed);
  check(completed, $sformatf("TAP write of 0x%03h never completed", address));
  check(meet_rises == rises + 1, $sformatf("TAP write of 0x%03h: no irq rise", address));
  offset = int'(meet_rise_cycle) - int'(start);
endtask

// Measure every offset twice. IRQ_ENABLE is left at 0x2 and IRQ_STATUS and ERROR clear.
task automatic meet_calibrate();
  int seen[2][MEET_OFFSETS];
  for (int round = 0; round < 2; round++) begin
    reg_write(REG_IRQ_ENABLE, 32'h0);
    reg_write(REG_IRQ_STATUS, 32'h7);
    reg_write(REG_IRQ_ENABLE, 32'h2);
    wait_cycles(4);

    // Measure rejections and the clear of IRQ_STATUS[1]
    meet_apb_edge(1'b0, MEET_UNMAPPED, 32'h0, 1'b1, seen[round][MEET_APB_REJECT]);
    meet_apb_edge(1'b1, REG_IRQ_STATUS, 32'h2, 1'b0, seen[round][MEET_APB_CLEAR]);
    meet_tap_edge(MEET_UNMAPPED, 32'h0, seen[round][MEET_TAP_REJECT]);
    reg_write(REG_IRQ_STATUS, 32'h2);
    wait_cycles(4);
    meet_apb_edge(1'b1, REG_CMD, MEET_BAD_OPCODE, 1'b1, seen[round][MEET_APB_COMMAND]);
    reg_write(REG_IRQ_STATUS, 32'h2);
    wait_cycles(4);
    meet_tap_edge(REG_CMD, MEET_BAD_OPCODE, seen[round][MEET_TAP_COMMAND]);

    // Measure plain writes of IRQ_ENABLE with IRQ_STATUS[1] set
    meet_apb_edge(1'b1, REG_IRQ_ENABLE, 32'h0, 1'b0, seen[round][MEET_APB_WRITE]);
    meet_tap_edge(REG_IRQ_ENABLE, 32'h2, seen[round][MEET_TAP_WRITE]);
  end
  for (int kind = 0; kind < MEET_OFFSETS; kind++) begin
    check(
        seen[0][kind] == seen[1][kind], $sformatf(
        "offset %s varies: %0d then %0d cycles", meet_offset_e'(kind), seen[0][kind], seen[1][kind]
        ));
    meet_offset[kind] = seen[1][kind];
    note($sformatf("offset %s: %0d cycles", meet_offset_e'(kind), meet_offset[kind]));
  end
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_write(REG_ERROR, 32'h0);
endtask

// Lead of one sweep round. Round 0 runs at lead 0 and finds base, the lead of equal arrivals.
function automatic int meet_lead(input int round, input int base);
  return round == 0 ? 0 : base + round - 7;
endfunction

// One of two words, as a string so that the shorter is not padded
function automatic string meet_pick(input bit condition, input string when_true,
                                    input string when_false);
  return condition ? when_true : when_false;
endfunction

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

// ---------------------------------------------------------------------------------------------
// Command writes at a full queue

// Pop count records and check their numbers, sources, opcodes and statuses
task automatic meet_expect_records(input int unsigned first, input int count,
                                   input logic [1:0] sources[$], input cmd_opcode_e opcodes[$],
                                   input logic [7:0] status, input string what);
  completion_t entry;
  for (int index = 0; index < count; index++) begin
    wait_completion(5000, entry);
    check(
        entry.valid && entry.number == (first + index) % 256 && entry.source == sources[index] &&
            entry.opcode == opcodes[index] && entry.status == status,
        $sformatf(
        "%s, record %0d: seq %0d source %0d opcode %0d %s, expected seq %0d source %0d opcode %0d %s",
        what,
        index,
        entry.number,
        entry.source,
        entry.opcode,
        status_name(
            entry.status
        ),
        (first + index) % 256,
        sources[index],
        opcodes[index],
        status_name(
            status
        )
        ));
  end
  pop_completion(entry);
  check(!entry.valid, $sformatf("%s: extra completion record", what));
endtask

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
// Abort during the power-on next_number and during a repair chain shift

// First parallel memory with at least two rows and two physical columns
function automatic int meet_repair_memory(input int skip);
  for (int index = 0; index < NUM_MEM; index++) begin
    if (index == skip || MEM_TABLE[index].serial) continue;
    if ((MEM_TABLE[index].depth >> MEM_TABLE[index].mux_log2) >= 2) return index;
  end
  return -1;
endfunction

function automatic repair_t meet_repair_word(input int memory, input int variant);
  repair_t repair;
  int rows;
  rows = int'(MEM_TABLE[memory].depth >> MEM_TABLE[memory].mux_log2);
  repair = '0;
  repair.row0_en = 1'b1;
  repair.row0 = ADDR_W'(variant == 0 ? 1 : rows - 1);
  repair.col0_en = 1'b1;
  repair.col0 = PHYS_COL_W'(variant == 0 ? 1 : 0);
  if (variant != 0) begin
    repair.row1_en = 1'b1;
    repair.row1 = ADDR_W'(0);
  end
  return repair;
endfunction

// Active repairs of one memory through REPAIR_SEL and at the pins: true when both equal word
task automatic meet_repair_is(input int memory, input repair_t word, output bit same);
  repair_t seen;
  gap_read_repair(memory, seen);
  same = gap_same_spares(seen, word) && gap_pins_match(memory, word);
endtask

// Statuses of one next_number of records: a run of own statuses, then only ABORTED
task automatic meet_abort_prefix(input int count, input int unsigned first,
                                 input logic [1:0] source, input cmd_opcode_e opcodes[$],
                                 input string what, output int aborted_at);
  completion_t entry;
  aborted_at = count;
  for (int index = 0; index < count; index++) begin
    wait_completion(5000, entry);
    check(
        entry.valid && entry.number == (first + index) % 256 && entry.source == source &&
              entry.opcode == opcodes[index],
        $sformatf(
        "%s, record %0d: seq %0d source %0d opcode %0d",
        what,
        index,
        entry.number,
        entry.source,
        entry.opcode
        ));
    if (entry.status == ST_ABORTED) begin
      if (aborted_at == count) aborted_at = index;
    end else begin
      check(aborted_at == count && entry.status == ST_OK, $sformatf(
            "%s, record %0d: %s after %0d aborted records",
            what,
            index,
            status_name(
                entry.status
            ),
            aborted_at == count ? 0 : index - aborted_at
            ));
    end
  end
  pop_completion(entry);
  check(!entry.valid, $sformatf("%s: extra completion record", what));
endtask

task automatic test_meet_abort_power_on();
  logic [31:0] value;
  logic [31:0] verdicts[8];
  longint unsigned limit;
  repair_t repair;
  repair_t blank;
  bit error;
  bit same_new;
  bit same_blank;
  int memory;
  int steps;
  int aborted_at;
  int hits[9];
  int delays[$];
  int unsigned chain_starts;
  cmd_opcode_e opcodes[$];
  memory = meet_repair_memory(-1);
  repair = meet_repair_word(memory, 0);
  blank  = '0;
  fuse_program('{memory}, '{repair});
  steps = BUILD_HAS_BIRA ? 8 : 3;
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
  foreach (hits[index]) hits[index] = 0;

  // Abort delays from the end of the core reset, finer near the start
  for (int delay = 0; delay < 64; delay += 3) delays.push_back(delay);
  for (int delay = 64; delay < 1400; delay += 41) delays.push_back(delay);

  foreach (delays[index]) begin
    string what;
    what = $sformatf("abort %0d cycles into the power-on sequence", delays[index]);
    chain_starts = meet_chain_starts;
    autostart = 1'b1;
    core_reset(4);
    wait_cycles(delays[index]);
    apb.write(REG_ABORT, 32'h1, error);
    check(!error, $sformatf("%s: ABORT write got PSLVERR", what));
    autostart = 1'b0;
    limit = cycle + 3000000;
    while (!done && cycle < limit) wait_cycles(200);
    check(done, $sformatf("%s: done never rose", what));
    meet_abort_prefix(steps, 0, SRC_AUTO, opcodes, what, aborted_at);
    hits[aborted_at]++;
    note($sformatf(
         "%s: first aborted step %0d, %0d chain shifts started",
         what,
         aborted_at,
         meet_chain_starts - chain_starts
         ));
    reg_read(REG_STATUS, value);
    check(value[8] && !value[9] && value[3:0] == 4'h0, $sformatf("%s: STATUS 0x%08h", what, value));

    // Repairs after an aborted apply: the fuse word or nothing, never a part of it
    if (aborted_at == 1) begin
      meet_repair_is(memory, repair, same_new);
      meet_repair_is(memory, blank, same_blank);
      check(same_new || same_blank, $sformatf(
            "%s: memory %0d holds neither its fuse repairs nor none", what, memory));
    end

    // Verdicts after an aborted run
    if (aborted_at == 2) begin
      int incomplete;
      incomplete = 0;
      read_verdicts(verdicts);
      for (int m = 0; m < NUM_MEM; m++) begin
        if (verdict_of(verdicts, m) == VERDICT_INCOMPLETE) incomplete++;
        else
          check(verdict_of(verdicts, m) == VERDICT_PASS, $sformatf(
                "%s: memory %0d verdict %0d", what, m, verdict_of(verdicts, m)));
      end
      check(incomplete > 0, $sformatf("%s: no memory incomplete", what));
    end

    // The first command afterwards takes the number after the steps
    submit_ok(command_word(CMD_CLEAR_LOG));
    expect_completion(2000, steps, CMD_CLEAR_LOG, SRC_APB, ST_OK, $sformatf(
                      "%s: command afterwards", what));
  end

  // Abort in the merging apply at the end
  if (BUILD_HAS_BIRA) begin
    string what;
    what = "abort in the merging apply";
    autostart = 1'b1;
    core_reset(4);
    wait_cycles(20);
    autostart = 1'b0;

    // Take the records of the first three steps as they come, then abort in the last shift
    for (int index = 0; index < 3; index++) begin
      completion_t entry;
      wait_completion(3000000, entry);
      check(
          entry.valid && entry.number == index && entry.source == SRC_AUTO &&
                entry.opcode == opcodes[index] && entry.status == ST_OK,
          $sformatf(
          "%s, record %0d: seq %0d source %0d opcode %0d %s",
          what,
          index,
          entry.number,
          entry.source,
          entry.opcode,
          status_name(
              entry.status
          )
          ));
    end
    wait (repair_busy);
    wait_cycles(40);
    apb.write(REG_ABORT, 32'h1, error);
    limit = cycle + 100000;
    while (!done && cycle < limit) wait_cycles(200);
    check(done, $sformatf("%s: done never rose", what));
    expect_completion(5000, 3, CMD_REPAIR_APPLY, SRC_AUTO, ST_ABORTED, what);
    for (int index = 4; index < steps; index++) begin
      expect_completion(5000, index, opcodes[index], SRC_AUTO, ST_ABORTED, $sformatf(
                        "%s, confirmation step %0d", what, index));
    end
    reg_read(REG_STATUS, value);
    check(value[8] && !value[9] && value[3:0] == 4'h0, $sformatf("%s: STATUS 0x%08h", what, value));
    meet_repair_is(memory, repair, same_new);
    check(same_new, $sformatf("%s: memory %0d lost its fuse repairs", what, memory));
    submit_ok(command_word(CMD_CLEAR_LOG));
    expect_completion(2000, steps, CMD_CLEAR_LOG, SRC_APB, ST_OK, $sformatf(
                      "%s: command afterwards", what));
  end
  note($sformatf(
       "first aborted step: fuse load %0d, apply %0d, run %0d, none %0d",
       hits[0],
       hits[1],
       hits[2],
       hits[steps]
       ));
  check(hits[0] > 0 && hits[1] > 0 && hits[2] > 0, "the sweep did not abort every early step");
endtask

// Abort a fuse apply at every point of its chain shift, with two commands queued behind
task automatic test_meet_abort_chain();
  repair_t words[2][2];
  repair_t active[2];
  int memories[2];
  int unsigned next_number = 0;
  int apply_cycles;
  int aborted_at;
  int completed_applies = 0;
  int aborted_applies = 0;
  int trial = 0;
  cmd_opcode_e opcodes[$];
  memories[0] = meet_repair_memory(-1);
  memories[1] = meet_repair_memory(memories[0]);
  for (int image = 0; image < 2; image++) begin
    for (int index = 0; index < 2; index++) begin
      words[image][index] = meet_repair_word(memories[index], image);
    end
  end
  apply_cycles = 2 * NUM_MEM * REPAIR_W + NUM_MEM + 10;
  opcodes = '{CMD_REPAIR_APPLY, CMD_CLEAR_LOG, CMD_FUSE_LOAD};
  active[0] = '0;
  active[1] = '0;

  for (int delay = 0; delay < apply_cycles + 60; delay += apply_cycles / 23) begin
    int image;
    bit old_state;
    bit new_state;
    bit same;
    string what;
    image = trial % 2;
    trial++;
    what = $sformatf("abort %0d cycles into the chain shift", delay);

    // Load the other image
    fuse_program('{memories[0], memories[1]}, '{words[image][0], words[image][1]});
    submit_ok(command_word(CMD_FUSE_LOAD));
    expect_completion(5000, next_number, CMD_FUSE_LOAD, SRC_APB, ST_OK, $sformatf("%s: load", what
                      ));
    next_number++;

    // Apply it with two commands behind, and abort in the shift
    submit_ok(command_word(CMD_REPAIR_APPLY));
    submit_ok(command_word(CMD_CLEAR_LOG));
    submit_ok(command_word(CMD_FUSE_LOAD));
    wait (repair_busy);
    wait_cycles(delay);
    reg_write(REG_ABORT, 32'h1);
    meet_abort_prefix(3, next_number, SRC_APB, opcodes, what, aborted_at);
    next_number += 3;
    wait_idle(2000);
    check(!repair_busy && !busy, $sformatf(
          "%s: repair_busy %0b busy %0b after the abort", what, repair_busy, busy));
    if (aborted_at == 0) aborted_applies++;
    else completed_applies++;

    // Both memories hold the old words or both the new words
    old_state = 1'b1;
    new_state = 1'b1;
    for (int index = 0; index < 2; index++) begin
      meet_repair_is(memories[index], active[index], same);
      old_state &= same;
      meet_repair_is(memories[index], words[image][index], same);
      new_state &= same;
    end
    note($sformatf(
         "%s: apply %s, repairs %s",
         what,
         meet_pick(
             aborted_at == 0, "aborted", "completed"
         ),
         meet_pick(
             new_state, "new", meet_pick(old_state, "old", "mixed")
         )
         ));
    check(old_state || new_state, $sformatf(
          "%s: the memories hold neither the old nor the new repairs together", what));
    if (aborted_at > 0) check(new_state, $sformatf("%s: completed apply left old repairs", what));
    if (new_state) begin
      active[0] = words[image][0];
      active[1] = words[image][1];
    end
  end
  note($sformatf("%0d applies aborted, %0d completed", aborted_applies, completed_applies));
  check(aborted_applies > 0 && completed_applies > 0, "the sweep did not reach both outcomes");

  // A full apply afterwards
  submit_ok(command_word(CMD_REPAIR_APPLY));
  expect_completion(5000, next_number, CMD_REPAIR_APPLY, SRC_APB, ST_OK, "apply after the aborts");
endtask

// ---------------------------------------------------------------------------------------------
// TAP reset during a register access

// Memory for a small fail log: the shallowest parallel memory
function automatic int meet_log_memory();
  int best = -1;
  for (int index = 0; index < NUM_MEM; index++) begin
    if (MEM_TABLE[index].serial) continue;
    if (best < 0 || MEM_TABLE[index].depth < MEM_TABLE[best].depth) best = index;
  end
  return best;
endfunction

// Update-DR of the prepared access, then a TAP reset: TRST after half delay ns for even
// quarters, five TMS clocks after delay / 8 idle clocks otherwise
task automatic meet_update_then_reset(input int delay);
  tap.step(1'b1);
  if (delay % 4 == 0) begin
    #(0.5 * delay);
    tap.reset_trst(5, 0);
  end else begin
    tap.step(1'b0);
    repeat (delay / 8) tap.step(1'b0);
    tap.reset_tms();
  end
endtask

task automatic test_meet_tap_reset_access();
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  logic [63:0] expected[$];
  logic [63:0] seen[$];
  record_t record;
  int unsigned count;
  int unsigned performed = 0;
  int unsigned lost = 0;
  int memory;
  int group;
  int depth;
  int bit_index = 1;
  if (!BUILD_HAS_TAP) begin
    note("TAP not built, nothing to reset");
    return;
  end

  // A TAP reset count_before Update-DR sends nothing
  reg_write(REG_ERROR, 32'h0);
  meet_tap_prepare(1'b1, MEET_UNMAPPED, 32'h0);
  tap.reset_trst(20, 0);
  wait_cycles(200);
  reg_expect(REG_ERROR, 32'h0, 32'hFFFF_FFFF, "ERROR after a TAP reset in Exit1-DR");

  // Rejected TAP writes caught by TAP resets each count at most once
  count = 0;
  for (int delay = 0; delay < 60; delay += 2) begin
    meet_tap_prepare(1'b1, MEET_UNMAPPED, 32'h0);
    meet_update_then_reset(delay);
    wait_cycles(100);
    reg_read(REG_ERROR, value);
    check(value[23:8] == count || value[23:8] == count + 1, $sformatf(
          "delay %0d: ERROR count went from %0d to %0d", delay, count, value[23:8]));
    if (value[23:8] == count + 1) begin
      performed++;
      check(value[7:0] == ST_BAD_ADDRESS, $sformatf("delay %0d: ERROR 0x%08h", delay, value));
    end else begin
      lost++;
    end
    count = value[23:8];
  end
  note($sformatf("rejected writes: %0d performed, %0d dropped by the reset", performed, lost));
  check(performed > 0, "no TAP write was performed in the sweep");
  reg_write(REG_ERROR, 32'h0);

  // Fill the log from one bad read bit: every read of March C- elements 1 to 5 fails once
  memory = meet_log_memory();
  group  = int'(MEM_TABLE[memory].group);
  depth  = int'(MEM_TABLE[memory].depth);
  for (int element = 1; element <= 5; element++) begin
    for (int address = 0; address < depth && expected.size() < DEFAULT_FIFO_DEPTH; address++) begin
      record = '0;
      record.memory = MEM_ID_W'(memory);
      record.address = ADDR_W'(address);
      record.bit_index = BIT_W'(bit_index);
      record.element = ELEM_W'(element);
      expected.push_back(64'(record));
    end
  end
  check(expected.size() == 5 * depth, "configuration has no memory small enough");
  reg_write(REG_CTRL, 32'h0);
  rdata_flip[memory] = DATA_W'(1) << bit_index;
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  wait_idle(march_c_cycles(group));
  rdata_flip[memory] = '0;
  reg_write(REG_CSTAT_POP, 32'h1);
  reg_expect(REG_LOG_COUNT, 32'(expected.size()), 32'hFFFF_FFFF, "LOG_COUNT after the run");

  // TAP pops caught by TAP resets take at most one record, and it stays in the TAP holding
  // register across the reset
  performed = 0;
  lost = 0;
  for (int delay = 0; delay < 60; delay += 2) begin
    int unsigned count_before;
    reg_read(REG_LOG_COUNT, value);
    count_before = value[7:0];
    if (count_before < 2) break;
    meet_tap_prepare(1'b1, REG_LOG_POP, 32'h1);
    meet_update_then_reset(delay);
    wait_cycles(100);
    reg_read(REG_LOG_COUNT, value);
    check(value[7:0] == count_before || value[7:0] == count_before - 1, $sformatf(
          "delay %0d: LOG_COUNT went from %0d to %0d", delay, count_before, value[7:0]));
    if (value[7:0] == count_before - 1) begin
      performed++;
      tap_read(REG_LOG_VALID, value);
      check(value == 32'h1, $sformatf("delay %0d: TAP LOG_VALID 0x%08h after its pop", delay, value
            ));
      tap_read(REG_LOG_LO, low);
      tap_read(REG_LOG_HI, high);
      seen.push_back({high, low});
    end else begin
      lost++;
    end
  end
  note($sformatf("pops: %0d performed, %0d dropped by the reset", performed, lost));
  check(performed > 0, "no TAP pop was performed in the sweep");

  // Drain over APB and compare the multiset
  forever begin
    reg_write(REG_LOG_POP, 32'h1);
    reg_read(REG_LOG_VALID, value);
    if (!value[0]) break;
    reg_read(REG_LOG_LO, low);
    reg_read(REG_LOG_HI, high);
    seen.push_back({high, low});
  end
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
  reg_expect(REG_ERROR, 32'h0, 32'hFFFF_FFFF, "ERROR after the pops");
endtask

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

// ---------------------------------------------------------------------------------------------
// Abort, watchdog and TAP reset at the end of a command

// ABORT swept across the end of a short run with a slow fuse load queued behind. The run posts
// its own status or ABORTED, and the load behind it is always flushed or stopped.
task automatic test_meet_abort_end();
  int group;
  int unsigned next_number = 0;
  int unsigned ok_count = 0;
  int unsigned aborted_count = 0;
  int memories[$];
  repair_t repairs[$];
  completion_t entry;
  group = parallel_group();
  load_pause_program(60);
  fuse_program(memories, repairs);
  fuse.ack_latency = 200;
  for (int delay = 0; delay < 120; delay += 2) begin
    submit_ok(long_run_word(group));
    submit_ok(command_word(CMD_FUSE_LOAD));
    wait_cycles(delay);
    reg_write(REG_ABORT, 32'h1);
    wait_completion(5000, entry);
    check(
        entry.valid && entry.number == next_number % 256 && entry.opcode == CMD_RUN &&
              (entry.status == ST_OK || entry.status == ST_ABORTED),
        $sformatf(
        "delay %0d: run record seq %0d opcode %0d %s",
        delay,
        entry.number,
        entry.opcode,
        status_name(
            entry.status
        )
        ));
    if (entry.status == ST_OK) ok_count++;
    else aborted_count++;
    expect_completion(5000, (next_number + 1) % 256, CMD_FUSE_LOAD, SRC_APB, ST_ABORTED, $sformatf(
                      "delay %0d: fuse load behind the run", delay));
    pop_completion(entry);
    check(!entry.valid, $sformatf("delay %0d: extra completion record", delay));
    next_number += 2;

    // Let the abandoned fuse request run out
    wait_cycles(500);
  end
  note($sformatf("%0d runs ended OK, %0d ABORTED", ok_count, aborted_count));
  check(ok_count > 0 && aborted_count > 0, "the sweep did not reach both outcomes");
  fuse.ack_latency = 2;
  wait_idle(2000);
  reg_expect(REG_STATUS, 32'h0, 32'h3F, "STATUS after the sweep");
endtask

// APB ABORT and a TAP reset close together, with TAP and APB commands queued. Every command
// posts ABORTED exactly once.
task automatic test_meet_abort_tap_reset();
  int group;
  int unsigned next_number = 0;
  logic [1:0] sources[$];
  cmd_opcode_e opcodes[$];
  if (!BUILD_HAS_TAP) begin
    note("TAP not built, nothing to reset");
    return;
  end
  group = parallel_group();
  load_pause_program(4000);
  sources = '{SRC_TAP, SRC_APB, SRC_TAP};
  opcodes = '{CMD_RUN, CMD_RUN, CMD_CLEAR_LOG};
  for (int delay = -24; delay <= 24; delay += 3) begin
    bit error;
    tap_write(REG_CMD, long_run_word(group));
    submit_ok(long_run_word(group));
    tap_write(REG_CMD, command_word(CMD_CLEAR_LOG));
    @(posedge clk);
    fork
      begin
        if (delay > 0) wait_cycles(delay);
        apb.write(REG_ABORT, 32'h1, error);
      end
      begin
        if (delay < 0) wait_cycles(-delay);
        tap.reset_trst(5, 0);
      end
    join
    meet_expect_records(next_number, 3, sources, opcodes, ST_ABORTED, $sformatf(
                        "abort %0d cycles after a TAP reset", delay));
    next_number += 3;
    reg_expect(REG_STATUS, 32'h0, 32'h1F, $sformatf(
               "STATUS, abort %0d cycles after a TAP reset", delay));
  end

  // The block works afterwards from both ports
  tap_write(REG_CMD, command_word(CMD_CLEAR_LOG));
  expect_completion(2000, next_number, CMD_CLEAR_LOG, SRC_TAP, ST_OK, "TAP command afterwards");
  submit_ok(command_word(CMD_CLEAR_LOG));
  expect_completion(2000, next_number + 1, CMD_CLEAR_LOG, SRC_APB, ST_OK, "APB command afterwards");
endtask

// WATCHDOG swept across the length of a run with a command queued behind. The run ends OK or
// with TIMEOUT, TIMEOUT up to some limit and OK above it, and the command behind always runs.
task automatic test_meet_watchdog_end();
  int group;
  int unsigned next_number = 0;
  int unsigned ok_count = 0;
  int unsigned timeout_count = 0;
  bit ok_before = 1'b0;
  completion_t entry;
  group = parallel_group();
  load_pause_program(100);
  for (int limit = 60; limit < 180; limit += 2) begin
    reg_write(REG_WATCHDOG, 32'(limit));
    submit_ok(long_run_word(group));
    submit_ok(command_word(CMD_CLEAR_LOG));
    wait_completion(5000, entry);
    check(
        entry.valid && entry.number == next_number % 256 &&
              (entry.status == ST_OK || entry.status == ST_TIMEOUT),
        $sformatf(
        "WATCHDOG %0d: run record seq %0d %s", limit, entry.number, status_name(entry.status)));
    check(!(ok_before && entry.status == ST_TIMEOUT), $sformatf(
          "WATCHDOG %0d: TIMEOUT after an OK run at a smaller limit", limit));
    if (entry.status == ST_OK) begin
      ok_count++;
      ok_before = 1'b1;
    end else begin
      timeout_count++;
    end
    expect_completion(5000, (next_number + 1) % 256, CMD_CLEAR_LOG, SRC_APB, ST_OK, $sformatf(
                      "WATCHDOG %0d: command behind the run", limit));
    pop_completion(entry);
    check(!entry.valid, $sformatf("WATCHDOG %0d: extra completion record", limit));
    next_number += 2;
  end
  note($sformatf("%0d runs ended OK, %0d with TIMEOUT", ok_count, timeout_count));
  check(ok_count > 0 && timeout_count > 0, "the sweep did not reach both outcomes");
  reg_write(REG_WATCHDOG, 32'hFFFF_FFFF);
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
// Abort against reads in flight

// ABORT at every cycle of a short March C- run in which every read fails in one bit. Reads in
// flight at the abort are still compared and logged, so the log holds one record for every
// read seen at the SRAM port.
task automatic test_meet_abort_reads();
  logic [31:0] value;
  logic [31:0] verdicts[8];
  logic [63:0] records[$];
  int memory;
  int group;
  int depth;
  int unsigned ok_count = 0;
  int unsigned aborted_count = 0;
  int bit_index = 1;
  int run_cycles;
  longint unsigned run_start;
  completion_t entry;
  model_setup();
  memory = meet_log_memory();
  group  = int'(MEM_TABLE[memory].group);
  depth  = int'(MEM_TABLE[memory].depth);
  model_only_lanes('{memory});
  reg_write(REG_CTRL, 32'h0);
  meet_read_memory = memory;
  note($sformatf("memory %0d of %0d words alone in group %0d", memory, depth, group));

  // Measure the run from the command write to busy low
  rdata_flip[memory] = DATA_W'(1) << bit_index;
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  run_start = cycle;
  wait (!busy);
  run_cycles = int'(cycle - run_start);
  wait_completion(2000, entry);
  rdata_flip[memory] = '0;
  note($sformatf("run of %0d cycles", run_cycles));

  for (int delay = 0; delay < run_cycles + 20; delay++) begin
    bit aborted;
    submit_ok(command_word(CMD_CLEAR_LOG));
    wait_completion(2000, entry);
    rdata_flip[memory] = DATA_W'(1) << bit_index;
    meet_reads = 0;
    meet_count_reads = 1'b1;
    submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
    wait_cycles(delay);
    reg_write(REG_ABORT, 32'h1);
    wait_completion(march_c_cycles(group), entry);
    check(entry.valid && (entry.status == ST_OK || entry.status == ST_ABORTED), $sformatf(
          "delay %0d: run ended %s", delay, status_name(entry.status)));
    aborted = entry.status == ST_ABORTED;
    if (aborted) aborted_count++;
    else ok_count++;
    wait_cycles(50);
    meet_count_reads   = 1'b0;
    rdata_flip[memory] = '0;

    // One record per read, each for the bad bit of a read element
    records.delete();
    model_pop_log(records);
    reg_read(REG_DROP_COUNT, value);
    check(records.size() == meet_reads && value == 0, $sformatf(
          "delay %0d: %0d records for %0d reads, %0d dropped",
          delay,
          records.size(),
          meet_reads,
          value
          ));
    foreach (records[index]) begin
      check(
          records[index][5:0] == memory && records[index][27:20] == bit_index &&
                records[index][32:28] >= 1 && records[index][32:28] <= 5 &&
                records[index][19:6] < depth && records[index][55:48] == 0,
          $sformatf("delay %0d: record 0x%016h", delay, records[index]));
    end
    if (!aborted)
      check(meet_reads == 5 * depth, $sformatf(
            "delay %0d: run ended OK after %0d reads", delay, meet_reads));

    // A memory stopped before its last read is incomplete. The verdict of a memory whose
    // group ended before the abort is not checked here.
    read_verdicts(verdicts);
    if (aborted && meet_reads < 5 * depth) begin
      check(verdict_of(verdicts, memory) == VERDICT_INCOMPLETE, $sformatf(
            "delay %0d: memory stopped after %0d reads has verdict %0d",
            delay,
            meet_reads,
            verdict_of(
                verdicts, memory
            )
            ));
    end else if (aborted) begin
      note(
          $sformatf(
          "delay %0d: aborted after the last read, verdict %0d", delay, verdict_of(verdicts, memory)
          ));
    end
  end
  note($sformatf("%0d runs ended OK, %0d ABORTED", ok_count, aborted_count));
  check(ok_count > 0 && aborted_count > 0, "the sweep did not reach both outcomes");
  model_all_lanes();
endtask

// ---------------------------------------------------------------------------------------------
// Commands against the power-on sequence and a running command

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

// ABORT while the group holds on a full log. The run ends within the hold timeout, and the
// failing observations of every read seen at the SRAM port are logged or dropped.
task automatic test_meet_abort_hold();
  logic [31:0] value;
  logic [63:0] records[$];
  longint unsigned observations;
  longint unsigned abort_cycle;
  int memory;
  int group;
  int hold_timeout = 400;
  int bits = 8;
  int unsigned next_number = 0;
  int delays[3] = '{40, 200, 380};
  completion_t entry;
  model_setup();
  memory = meet_log_memory();
  group  = int'(MEM_TABLE[memory].group);
  model_only_lanes('{memory});
  meet_read_memory = memory;
  reg_write(REG_CTRL, 32'h0);
  reg_write(REG_HOLD_TIMEOUT, 32'(hold_timeout));
  foreach (delays[index]) begin
    string what;
    what = $sformatf("abort %0d cycles into a held run", delays[index]);
    submit_ok(command_word(CMD_CLEAR_LOG));
    expect_completion(2000, next_number, CMD_CLEAR_LOG, SRC_APB, ST_OK, $sformatf("%s: clear", what
                      ));
    rdata_flip[memory] = DATA_W'(8'hFF);
    meet_reads = 0;
    meet_count_reads = 1'b1;
    submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b1));
    wait_cycles(delays[index]);
    reg_write(REG_ABORT, 32'h1);
    abort_cycle = cycle;
    expect_completion(hold_timeout + 1000, next_number + 1, CMD_RUN, SRC_APB, ST_ABORTED, $sformatf(
                      "%s: run", what));
    note($sformatf(
         "%s: completion read %0d cycles after the abort, %0d reads",
         what,
         cycle - abort_cycle,
         meet_reads
         ));
    wait_cycles(50);
    meet_count_reads   = 1'b0;
    rdata_flip[memory] = '0;
    next_number += 2;

    // Every observation logged or dropped
    records.delete();
    model_pop_log(records);
    reg_read(REG_DROP_COUNT, value);
    observations = value;
    foreach (records[index]) observations += 1 + records[index][55:48];
    check(observations == bits * meet_reads, $sformatf(
          "%s: %0d records and %0d dropped make %0d observations, %0d reads give %0d",
          what,
          records.size(),
          value,
          observations,
          meet_reads,
          bits * meet_reads
          ));
    check(meet_reads < 5 * int'(MEM_TABLE[memory].depth), $sformatf(
          "%s: the run read every address before the abort", what));
  end
  reg_write(REG_HOLD_TIMEOUT, 32'h400);
  model_all_lanes();
endtask

// ABORT swept across the watchdog limit with a command queued. The run ends ABORTED or
// TIMEOUT, and a run that ends ABORTED never leaves the command behind it to run.
task automatic test_meet_watchdog_abort();
  int group;
  int unsigned next_number = 0;
  int unsigned aborted_count = 0;
  int unsigned timeout_count = 0;
  bit timeout_before = 1'b0;
  completion_t entry;
  completion_t behind;
  group = parallel_group();
  load_pause_program(5000);
  reg_write(REG_WATCHDOG, 32'd300);
  for (int delay = 270; delay < 330; delay += 2) begin
    submit_ok(long_run_word(group));
    submit_ok(command_word(CMD_FUSE_LOAD));
    wait_cycles(delay);
    reg_write(REG_ABORT, 32'h1);
    wait_idle(5000);
    pop_completion(entry);
    pop_completion(behind);
    check(
        entry.valid && entry.number == next_number % 256 &&
              (entry.status == ST_ABORTED || entry.status == ST_TIMEOUT),
        $sformatf(
        "delay %0d: run record valid %0b seq %0d %s",
        delay,
        entry.valid,
        entry.number,
        status_name(
            entry.status
        )
        ));
    check(behind.valid && behind.number == (next_number + 1) % 256, $sformatf(
          "delay %0d: no record of the command behind the run", delay));
    if (entry.status == ST_ABORTED) begin
      aborted_count++;
      check(!timeout_before, $sformatf(
            "delay %0d: ABORTED after a TIMEOUT at a smaller delay", delay));
      check(behind.status == ST_ABORTED, $sformatf(
            "delay %0d: aborted run, the command behind ended %s", delay, status_name(behind.status)
            ));
    end else begin
      timeout_count++;
      timeout_before = 1'b1;
    end
    pop_completion(entry);
    check(!entry.valid, $sformatf("delay %0d: extra completion record", delay));
    next_number += 2;
  end
  note($sformatf("%0d runs ABORTED, %0d TIMEOUT", aborted_count, timeout_count));
  check(aborted_count > 0 && timeout_count > 0, "the sweep did not reach both outcomes");
  reg_write(REG_WATCHDOG, 32'hFFFF_FFFF);
endtask

// ---------------------------------------------------------------------------------------------
// TAP reset in the middle of a REGACC shift

// Go from Run-Test/Idle to Shift-DR with REGACC selected
task automatic meet_enter_shift();
  if (tap.current_ir != IR_REGACC) tap.load_ir(IR_REGACC);
  tap.go_idle();
  tap.step(1'b1);
  tap.step(1'b0);
  tap.step(1'b0);
endtask

// A TMS reset after a partial REGACC shift sends nothing, even with tdi high on its first
// clock. After more than 46 bits, the last 46 are the access.
task automatic test_tap_partial_shift();
  logic [63:0] word;
  logic [31:0] value;
  logic [TAP_DR_W-1:0] captured;
  bit unused_tdo;
  if (!BUILD_HAS_TAP) begin
    note("TAP not built, nothing to shift");
    return;
  end
  reg_write(REG_BUDGET, 32'h155);
  reg_write(REG_ERROR, 32'h0);
  word = tap.regacc_word(1'b1, 1'b1, REG_BUDGET, 32'h2AA);

  // Shift the last 20 bits of a BUDGET write, the last of them on the first of five TMS ones
  for (int length = 1; length < TAP_DR_W; length += 5) begin
    meet_enter_shift();
    for (int index = 0; index < length - 1; index++) begin
      tap.clock(1'b0, word[TAP_DR_W-length+index], unused_tdo);
    end
    tap.clock(1'b1, 1'b1, unused_tdo);
    repeat (4) tap.step(1'b1);
    tap.reset_tms();
    wait_cycles(100);
    reg_expect(REG_BUDGET, 32'h155, 32'hFFFF_FFFF, $sformatf(
               "BUDGET after %0d bits and a TMS reset", length));
    reg_expect(REG_ERROR, 32'h0, 32'hFFFF_FFFF, $sformatf(
               "ERROR after %0d bits and a TMS reset", length));
  end

  // 50 bits and an update: the last 46 bits are the access
  meet_enter_shift();
  for (int index = 0; index < 4; index++) tap.clock(1'b0, 1'b1, unused_tdo);
  for (int index = 0; index < TAP_DR_W; index++) begin
    tap.clock(index == TAP_DR_W - 1, word[index], unused_tdo);
  end
  tap.step(1'b1);
  tap.step(1'b0);
  tap.idle(1);
  wait_cycles(100);
  reg_expect(REG_BUDGET, 32'h2AA, 32'hFFFF_FFFF, "BUDGET after 50 bits and an update");
  tap_status(captured);
  check(captured[32] && !captured[33], $sformatf("capture 0x%012h after 50 bits", captured));

  // A full access afterwards
  tap_read(REG_BUDGET, value);
  check(value == 32'h2AA, $sformatf("BUDGET through the TAP 0x%08h", value));
  reg_expect(REG_ERROR, 32'h0, 32'hFFFF_FFFF, "ERROR after the partial shifts");
  reg_write(REG_BUDGET, 32'h3FF);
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

// ---------------------------------------------------------------------------------------------
// Dispatch, one process per test

initial begin : run_meet_register_write
  wait (dispatch_ready);
  if (test_name == "meet_register_write") begin
    test_meet_register_write();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_error_clear
  wait (dispatch_ready);
  if (test_name == "meet_error_clear") begin
    test_meet_error_clear();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_command_queue
  wait (dispatch_ready);
  if (test_name == "meet_command_queue") begin
    test_meet_command_queue();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_abort_power_on
  wait (dispatch_ready);
  if (test_name == "meet_abort_power_on") begin
    test_meet_abort_power_on();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_abort_chain
  wait (dispatch_ready);
  if (test_name == "meet_abort_chain") begin
    test_meet_abort_chain();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_tap_reset_access
  wait (dispatch_ready);
  if (test_name == "meet_tap_reset_access") begin
    test_meet_tap_reset_access();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_stream_pops
  wait (dispatch_ready);
  if (test_name == "meet_stream_pops") begin
    test_meet_stream_pops();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_ucode_run
  wait (dispatch_ready);
  if (test_name == "meet_ucode_run") begin
    test_meet_ucode_run();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_abort_end
  wait (dispatch_ready);
  if (test_name == "meet_abort_end") begin
    test_meet_abort_end();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_abort_tap_reset
  wait (dispatch_ready);
  if (test_name == "meet_abort_tap_reset") begin
    test_meet_abort_tap_reset();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_watchdog_end
  wait (dispatch_ready);
  if (test_name == "meet_watchdog_end") begin
    test_meet_watchdog_end();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_completion_clear
  wait (dispatch_ready);
  if (test_name == "meet_completion_clear") begin
    test_meet_completion_clear();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_stream_switch
  wait (dispatch_ready);
  if (test_name == "meet_stream_switch") begin
    test_meet_stream_switch();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_abort_reads
  wait (dispatch_ready);
  if (test_name == "meet_abort_reads") begin
    test_meet_abort_reads();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_power_on_command
  wait (dispatch_ready);
  if (test_name == "meet_power_on_command") begin
    test_meet_power_on_command();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_clear_queued
  wait (dispatch_ready);
  if (test_name == "meet_clear_queued") begin
    test_meet_clear_queued();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_abort_hold
  wait (dispatch_ready);
  if (test_name == "meet_abort_hold") begin
    test_meet_abort_hold();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_watchdog_abort
  wait (dispatch_ready);
  if (test_name == "meet_watchdog_abort") begin
    test_meet_watchdog_abort();
    dispatch_done = 1'b1;
  end
end

initial begin : run_tap_partial_shift
  wait (dispatch_ready);
  if (test_name == "tap_partial_shift") begin
    test_tap_partial_shift();
    dispatch_done = 1'b1;
  end
end

initial begin : run_meet_abort_command
  wait (dispatch_ready);
  if (test_name == "meet_abort_command") begin
    test_meet_abort_command();
    dispatch_done = 1'b1;
  end
end
