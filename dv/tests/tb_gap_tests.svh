// TAP rejection time, same-cycle log pops, error register and defective spares

localparam logic [APB_ADDR_W-1:0] GAP_REG_SPARE_DEFECT = 12'h0DC;
localparam logic [APB_ADDR_W-1:0] GAP_UNMAPPED = 12'h04C;
localparam logic [7:0] GAP_FUSE_VERSION_2 = 8'h02;

// Core-side request of the TAP crossing
`ifdef RL_NETLIST
wire gap_tap_request = 1'b0;
`elsif RL_NO_TAP
wire gap_tap_request = 1'b0;
`else
wire gap_tap_request = dut.u_access.g_tap.u_tap.u_cdc.request;
`endif

// Cycles of TAP request rises, irq rises and APB setup phases
longint unsigned gap_request_cycle = 0;
int unsigned gap_request_rises = 0;
longint unsigned gap_irq_cycle = 0;
int unsigned gap_irq_rises = 0;
longint unsigned gap_setup_cycle = 0;
bit gap_request_last = 1'b0;
bit gap_irq_last = 1'b0;

always @(posedge clk) begin
  if (gap_tap_request && !gap_request_last) begin
    gap_request_cycle <= cycle;
    gap_request_rises <= gap_request_rises + 1;
  end
  if (irq && !gap_irq_last) begin
    gap_irq_cycle <= cycle;
    gap_irq_rises <= gap_irq_rises + 1;
  end
  if (psel && !penable) gap_setup_cycle <= cycle;
  gap_request_last <= gap_tap_request;
  gap_irq_last <= irq;
end

// TAP controller states, followed from TMS to time the Capture-DR edges
typedef enum int {
  GAP_RESET,
  GAP_IDLE,
  GAP_SELECT_DR,
  GAP_CAPTURE_DR,
  GAP_SHIFT_DR,
  GAP_EXIT1_DR,
  GAP_PAUSE_DR,
  GAP_EXIT2_DR,
  GAP_UPDATE_DR,
  GAP_SELECT_IR,
  GAP_CAPTURE_IR,
  GAP_SHIFT_IR,
  GAP_EXIT1_IR,
  GAP_PAUSE_IR,
  GAP_EXIT2_IR,
  GAP_UPDATE_IR
} gap_tap_state_e;

function automatic gap_tap_state_e gap_next_state(input gap_tap_state_e state, input bit mode);
  case (state)
    GAP_RESET: return mode ? GAP_RESET : GAP_IDLE;
    GAP_IDLE: return mode ? GAP_SELECT_DR : GAP_IDLE;
    GAP_SELECT_DR: return mode ? GAP_SELECT_IR : GAP_CAPTURE_DR;
    GAP_CAPTURE_DR: return mode ? GAP_EXIT1_DR : GAP_SHIFT_DR;
    GAP_SHIFT_DR: return mode ? GAP_EXIT1_DR : GAP_SHIFT_DR;
    GAP_EXIT1_DR: return mode ? GAP_UPDATE_DR : GAP_PAUSE_DR;
    GAP_PAUSE_DR: return mode ? GAP_EXIT2_DR : GAP_PAUSE_DR;
    GAP_EXIT2_DR: return mode ? GAP_UPDATE_DR : GAP_SHIFT_DR;
    GAP_UPDATE_DR: return mode ? GAP_SELECT_DR : GAP_IDLE;
    GAP_SELECT_IR: return mode ? GAP_RESET : GAP_CAPTURE_IR;
    GAP_CAPTURE_IR: return mode ? GAP_EXIT1_IR : GAP_SHIFT_IR;
    GAP_SHIFT_IR: return mode ? GAP_EXIT1_IR : GAP_SHIFT_IR;
    GAP_EXIT1_IR: return mode ? GAP_UPDATE_IR : GAP_PAUSE_IR;
    GAP_PAUSE_IR: return mode ? GAP_EXIT2_IR : GAP_PAUSE_IR;
    GAP_EXIT2_IR: return mode ? GAP_UPDATE_IR : GAP_SHIFT_IR;
    default: return mode ? GAP_SELECT_DR : GAP_IDLE;
  endcase
endfunction

gap_tap_state_e gap_tap_state = GAP_RESET;
longint unsigned gap_capture_cycle = 0;

always @(posedge tck or negedge trst_n) begin
  if (!trst_n) begin
    gap_tap_state <= GAP_RESET;
  end else begin
    if (gap_tap_state == GAP_CAPTURE_DR) gap_capture_cycle <= cycle;
    gap_tap_state <= gap_next_state(gap_tap_state, tms);
  end
end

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

// Flagged spare column watched on the SRAM pins
bit gap_watch = 1'b0;
int gap_watch_memory = 0;
int gap_watch_spare = 0;
bit gap_watch_seen = 1'b0;

always @(posedge clk) begin
  if (gap_watch && sram_spare_col_en[gap_watch_memory][gap_watch_spare]) gap_watch_seen <= 1'b1;
end

// ---------------------------------------------------------------------------------------------
// Bad commands through the TAP

int unsigned gap_tap_worst = 0;
int unsigned gap_capture_worst = 0;
bit gap_codes_seen[int];

// Reject a command over APB, then through the TAP, and time the TAP case from the rise of the
// core-side request to the rise of irq (IRQ_STATUS[1], set with ERROR)
task automatic gap_reject_both(input logic [31:0] word, input logic [7:0] code, input string what);
  logic [31:0] value;
  bit error;
  bit completed;
  int unsigned rises;
  int unsigned irqs;
  int unsigned latency;
  int unsigned capture;

  expect_reject(word, code, {what, " over APB"});
  reg_write(REG_ERROR, 32'h0);
  reg_write(REG_IRQ_STATUS, 32'h2);
  wait_cycles(4);
  check(!irq, $sformatf("%s: irq high before the TAP command", what));

  rises = gap_request_rises;
  irqs  = gap_irq_rises;
  tap.reg_write(REG_CMD, word, error, completed);
  check(completed && error, $sformatf(
        "%s: TAP command 0x%08h completed %0b error flag %0b", what, word, completed, error));
  check(gap_request_rises == rises + 1, $sformatf(
        "%s: the TAP request rose %0d times", what, gap_request_rises - rises));
  check(gap_irq_rises == irqs + 1, $sformatf("%s: irq rose %0d times", what, gap_irq_rises - irqs));
  if (gap_request_rises == rises + 1 && gap_irq_rises == irqs + 1) begin
    latency = int'(gap_irq_cycle - gap_request_cycle);
    capture = int'(gap_capture_cycle - gap_request_cycle);
    if (latency > gap_tap_worst) gap_tap_worst = latency;
    if (capture > gap_capture_worst) gap_capture_worst = capture;
    note($sformatf(
         "%s: TAP arrival to ERROR %0d cycles, error flag captured %0d cycles after arrival (%0d polls)",
         what,
         latency,
         capture,
         tap.last_polls
         ));
    check(latency <= 64, $sformatf("%s: TAP rejection took %0d cycles", what, latency));
  end

  reg_read(REG_ERROR, value);
  check(value[7:0] == code && value[23:8] == 16'd1, $sformatf(
        "%s: ERROR 0x%08h after the TAP command, expected code %s and count 1",
        what,
        value,
        status_name(
            code
        )
        ));
  reg_read(REG_IRQ_STATUS, value);
  check(value[1], $sformatf("%s: IRQ_STATUS[1] not set by the TAP command", what));
  gap_codes_seen[int'(code)] = 1'b1;
endtask

task automatic test_tap_reject_time();
  int group;
  int serial;
  int spare_group;
  int unsigned expected_codes;
  logic [31:0] value;
  bit error;
  int unsigned cycles;
  int unsigned accepted;
  bit completed;
  int opcodes[6] = '{0, 6, 7, 8, 11, 15};
  completion_t entry;
  if (!BUILD_HAS_TAP) begin
    note("TAP not built, nothing to measure");
    return;
  end
  group = parallel_group();
  serial = serial_group();
  spare_group = unused_group();
  reg_write(REG_IRQ_ENABLE, 32'h2);

  // Poll once, as early as the response can be captured, so that the capture time bounds
  // the error flag as the TAP sees it
  for (int idle = 0; idle <= 32; idle++) begin
    tap.poll_idle = idle;
    tap.reg_write(REG_CMD, 32'h0, error, completed);
    if (tap.last_polls == 1) break;
  end
  check(tap.last_polls == 1, "no idle time lets the first poll see the response");
  note($sformatf("first poll after %0d idle TCK cycles, TCK half period %0.1f ns", tap.poll_idle,
                 tap.half_period));
  reg_write(REG_ERROR, 32'h0);

  // Opcodes
  foreach (opcodes[index]) begin
    gap_reject_both(32'(opcodes[index]), ST_BAD_OPCODE, $sformatf("opcode %0d", opcodes[index]));
  end
  gap_reject_both(32'hFFFF_FFF9, ST_BAD_OPCODE, "opcode 9 with every bit set");

  // Reserved bits
  gap_reject_both(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0) | 32'h8000_0000,
                  ST_RESERVED_SET, "RUN bit 31");
  gap_reject_both(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0) | 32'h0400_0000,
                  ST_RESERVED_SET, "RUN bit 26");
  gap_reject_both(command_word(CMD_FUSE_LOAD) | 32'h10, ST_RESERVED_SET, "FUSE_LOAD bit 4");
  gap_reject_both(command_word(CMD_REPAIR_APPLY) | 32'h20, ST_RESERVED_SET, "REPAIR_APPLY bit 5");
  gap_reject_both(command_word(CMD_CLEAR_LOG) | 32'h8000_0000, ST_RESERVED_SET, "CLEAR_LOG bit 31");
  gap_reject_both(command_word(CMD_SOFT_RESET) | 32'h10, ST_RESERVED_SET, "SOFT_RESET bit 4");

  // Group mask
  gap_reject_both(run_word('0, PROG_MARCH_C, 0, 1'b0), ST_BAD_GROUP, "empty group mask");
  if (spare_group >= 0) begin
    gap_reject_both(run_word(group_bit(spare_group), PROG_MARCH_C, 0, 1'b0), ST_BAD_GROUP,
                    "group without lanes");
  end

  // Program
  gap_reject_both(run_word(group_bit(group), 3, 0, 1'b0), ST_BAD_PROGRAM, "program 3");
  gap_reject_both(run_word(group_bit(group), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM,
                  "empty microcode element 0");
  if (serial >= 0 && BUILD_HAS_SERIAL) begin
    reg_write(REG_UCODE, 32'h0000_0043);
    reg_write(REG_UCODE + 12'h4, 32'h0);
    gap_reject_both(run_word(group_bit(serial), PROG_UCODE, 0, 1'b0), ST_BAD_PROGRAM,
                    "two writes in one element on a serial group");
    reg_write(REG_UCODE, 32'h0);
  end

  // Mixed group
  if (serial >= 0) begin
    for (int index = 0; index < NUM_MEM; index++) begin
      if (MEM_TABLE[index].group != GROUP_W'(serial)) continue;
      reg_write(REG_LANE + APB_ADDR_W'(4 * index), (lane_reset(index) & ~32'hF) | 32'(group));
      gap_reject_both(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0), ST_MIXED_GROUP,
                      "serial lane in a parallel group");
      reg_write(REG_LANE + APB_ADDR_W'(4 * index), lane_reset(index));
      break;
    end
  end

  // Features left out of the build
  if (!BUILD_HAS_BIRA) begin
    gap_reject_both(command_word(CMD_REPAIR_APPLY) | 32'h10, ST_NO_FEATURE,
                    "merge without rl_bira");
  end
  if (!BUILD_HAS_SERIAL && serial >= 0) begin
    gap_reject_both(run_word(group_bit(serial), PROG_MARCH_C, 0, 1'b0), ST_NO_FEATURE,
                    "serial group without the serial collar");
  end

  // Budget
  reg_write(REG_BUDGET, 32'h0);
  gap_reject_both(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0), ST_OVER_BUDGET, "BUDGET 0");
  reg_write(REG_BUDGET, 32'h3FF);

  // Completion-status FIFO full
  for (int index = 0; index < STATUS_DEPTH; index++) submit_ok(command_word(CMD_CLEAR_LOG));
  wait_idle(5000);
  gap_reject_both(command_word(CMD_CLEAR_LOG), ST_QUEUE_FULL, "status FIFO full");
  for (int index = 0; index < STATUS_DEPTH; index++) begin
    pop_completion(entry);
    check(entry.valid && entry.status == ST_OK, $sformatf("CLEAR_LOG record %0d", index));
  end

  // Command queue full behind a long run
  load_pause_program(40000);
  accepted = 0;
  for (int index = 0; index < STATUS_DEPTH; index++) begin
    submit(long_run_word(group), error, cycles);
    if (!error) accepted++;
  end
  check(accepted == STATUS_DEPTH, $sformatf("%0d long runs accepted", accepted));
  gap_reject_both(command_word(CMD_CLEAR_LOG), ST_QUEUE_FULL, "command queue full");
  reg_write(REG_ABORT, 32'h1);
  wait_idle(5000);
  for (int index = 0; index < int'(accepted); index++) begin
    pop_completion(entry);
    check(entry.valid && entry.status == ST_ABORTED, $sformatf("aborted run record %0d", index));
  end
  pop_completion(entry);
  check(!entry.valid, "a rejected command posted a completion record");
  reg_read(REG_STATUS, value);
  check(value[5:0] == 0, $sformatf("STATUS 0x%08h after the rejections", value));

  // Every rejection code of the build was reached
  expected_codes = 0;
  for (int code = 8'h20; code <= 8'h27; code++) begin
    if (code == ST_NO_FEATURE && BUILD_HAS_BIRA && (BUILD_HAS_SERIAL || serial < 0)) continue;
    if (code == ST_MIXED_GROUP && serial < 0) continue;
    expected_codes++;
    check(gap_codes_seen.exists(code), $sformatf("rejection %s not exercised", status_name(code)));
  end
  note($sformatf("%0d rejection codes exercised through APB and TAP", expected_codes));
  $display(
      "bad-command worst case: APB %0d cycles (setup phase to PSLVERR), TAP %0d cycles (arrival to ERROR and IRQ_STATUS[1]), TAP error flag captured within %0d cycles of arrival",
      bad_command_worst, gap_tap_worst, gap_capture_worst);
endtask

// ---------------------------------------------------------------------------------------------
// APB and TAP popping the fail log in the same cycle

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
       "APB setup to irq %0d cycles, TAP request to irq %0d cycles", gap_apb_offset, gap_tap_offset));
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
  check(captured[32] && !captured[33], $sformatf("TAP pop not completed: capture 0x%012h", captured));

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
      note($sformatf("lead 0 gives skew %0d, sweeping leads %0d to %0d", skew, base_lead - 6,
                     base_lead + 5));
    end
    if (skew == 0) same_lead = lead;
    apb_bit = int'(apb_record[27:20]);
    tap_bit = int'(tap_record[27:20]);
    check(apb_valid && tap_valid, $sformatf(
          "lead %0d: LOG_VALID APB %0b TAP %0b", lead, apb_valid, tap_valid));
    check(apb_record[5:0] == memory && apb_record[19:6] == 0 && apb_record[55:48] == 0 &&
              tap_record[5:0] == memory && tap_record[19:6] == 0 && tap_record[55:48] == 0,
          $sformatf("lead %0d: records 0x%016h and 0x%016h", lead, apb_record, tap_record));
    check(apb_bit != tap_bit && (apb_bit == remaining[0] || apb_bit == remaining[1]) &&
              (tap_bit == remaining[0] || tap_bit == remaining[1]), $sformatf(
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
    gap_read_armed = 1'b1;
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
    check(records.size() == 2, $sformatf("offset %0d: %0d pops returned a record", offset,
                                         records.size()));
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

// ---------------------------------------------------------------------------------------------
// Error register

task automatic gap_expect_error(input logic [7:0] code, input int unsigned count,
                                input string what);
  reg_expect(REG_ERROR, {8'h0, 16'(count), code}, 32'hFFFF_FFFF, what);
endtask

task automatic test_error_register();
  logic [31:0] value;
  bit error;
  bit completed;
  int unsigned cycles;
  int group;
  completion_t entry;
  group = parallel_group();

  // Reset value, and reading leaves it alone
  gap_expect_error(8'h0, 0, "ERROR after core reset");

  // Each rejection or error counts once and leaves its code
  submit(32'h0000_000E, error, cycles);
  check(error, "opcode 14 accepted");
  gap_expect_error(ST_BAD_OPCODE, 1, "ERROR after one rejection");
  gap_expect_error(ST_BAD_OPCODE, 1, "ERROR read a second time");
  submit(command_word(CMD_CLEAR_LOG) | 32'h8000_0000, error, cycles);
  gap_expect_error(ST_RESERVED_SET, 2, "ERROR after a reserved bit");
  apb.read(GAP_UNMAPPED, value, error);
  check(error, "unmapped read completed without PSLVERR");
  gap_expect_error(ST_BAD_ADDRESS, 3, "ERROR after an unmapped read");
  apb.write(REG_ID, 32'h0, error);
  gap_expect_error(ST_BAD_ADDRESS, 4, "ERROR after a write to ID");
  apb.write_full(REG_CTRL, 32'h1, 4'hF, 3'b000, error, cycles);
  gap_expect_error(ST_BAD_ADDRESS, 5, "ERROR after an unprivileged write");
  apb.write_full(REG_CMD, command_word(CMD_CLEAR_LOG), 4'h7, 3'b001, error, cycles);
  gap_expect_error(ST_BAD_ADDRESS, 6, "ERROR after a command write without every strobe");
  load_pause_program(4000);
  submit_ok(long_run_word(group));
  apb.write(REG_BUDGET, 32'h0, error);
  check(error, "BUDGET write during a run not locked");
  gap_expect_error(ST_LOCKED, 7, "ERROR after a locked write");
  reg_write(REG_ABORT, 32'h1);
  wait_idle(5000);
  pop_completion(entry);
  if (BUILD_HAS_TAP) begin
    tap.reg_write(REG_CMD, 32'h0000_000D, error, completed);
    check(completed && error, "TAP opcode 13 not rejected");
    gap_expect_error(ST_BAD_OPCODE, 8, "ERROR after a TAP rejection");
  end

  // Any write clears it
  reg_write(REG_ERROR, 32'h0);
  gap_expect_error(8'h0, 0, "ERROR after a write of 0");
  submit(32'h0000_000A, error, cycles);
  reg_write(REG_ERROR, 32'h0000_0100);
  gap_expect_error(8'h0, 0, "ERROR after a write of 0x100");

  // Soft reset keeps it
  submit(32'h0000_0009, error, cycles);
  reg_write(REG_BUDGET, 32'h0);
  submit(long_run_word(group), error, cycles);
  reg_write(REG_BUDGET, 32'h3FF);
  gap_expect_error(ST_OVER_BUDGET, 2, "ERROR before soft reset");
  submit_ok(command_word(CMD_SOFT_RESET));
  wait_idle(5000);
  pop_completion(entry);
  check(entry.valid && entry.opcode == CMD_SOFT_RESET && entry.status == ST_OK,
        "SOFT_RESET did not complete OK");
  gap_expect_error(ST_OVER_BUDGET, 2, "ERROR after soft reset");
  submit(32'h0000_0000, error, cycles);
  gap_expect_error(ST_BAD_OPCODE, 3, "ERROR counting on after soft reset");

  // Core reset clears it, also for an access in the first cycle after the reset
  core_reset(4);
  @(posedge clk);
  gap_expect_error(8'h0, 0, "ERROR read first after core reset");
  apb.read(GAP_UNMAPPED, value, error);
  gap_expect_error(ST_BAD_ADDRESS, 1, "ERROR after the first error since core reset");
  core_reset(4);
  @(posedge clk);
  apb.read(GAP_UNMAPPED, value, error);
  check(error, "unmapped read in the first cycle after core reset completed without PSLVERR");
  gap_expect_error(ST_BAD_ADDRESS, 1, "ERROR after an error in the first cycle after core reset");

  // The count saturates and the code still follows the last error
  for (int index = 1; index < 65540; index++) begin
    apb.read(GAP_UNMAPPED, value, error);
    if (index % 16384 == 0) note($sformatf("%0d errors so far", index + 1));
  end
  gap_expect_error(ST_BAD_ADDRESS, 65535, "ERROR after 65,540 errors");
  submit(32'h0000_000F, error, cycles);
  gap_expect_error(ST_BAD_OPCODE, 65535, "ERROR after a rejection at saturation");
  reg_write(REG_ERROR, 32'hFFFF_FFFF);
  gap_expect_error(8'h0, 0, "ERROR cleared at saturation");
endtask

// ---------------------------------------------------------------------------------------------
// Defective spares

// Parallel memory with at least 12 rows and at most 1,024 words
function automatic int gap_defect_memory();
  for (int index = 0; index < NUM_MEM; index++) begin
    if (MEM_TABLE[index].serial) continue;
    if ((MEM_TABLE[index].depth >> MEM_TABLE[index].mux_log2) < 12) continue;
    if (MEM_TABLE[index].depth > 1024) continue;
    return index;
  end
  return -1;
endfunction

function automatic void gap_stuck_spare_column(input int memory, input int spare, input int row,
                                               input bit value);
  tb_fault_pkg::fault_t fault;
  fault = tb_fault_pkg::fault_cell(tb_fault_pkg::FAULT_STUCK_AT, memory, row, 0, value);
  fault.region = tb_fault_pkg::REGION_SPARE_COL0 + spare;
  tb_fault_pkg::fault_add(fault);
endfunction

task automatic gap_read_repair(input int memory, output repair_t repair);
  logic [31:0] low;
  logic [31:0] high;
  reg_write(REG_REPAIR_SEL, 32'(memory));
  reg_read(REG_REPAIR_LO, low);
  reg_read(REG_REPAIR_HI, high);
  repair = REPAIR_W'({high, low});
endtask

// SPARE_DEFECT against the model's flags
task automatic gap_expect_defects(input int memory, input logic [3:0] expected, input string what);
  logic [31:0] value;
  check(model_ref.defect_flags(memory) == expected, $sformatf(
        "%s: the model flags 0x%0h, the test expects 0x%0h",
        what,
        model_ref.defect_flags(
            memory
        ),
        expected
        ));
  reg_write(REG_REPAIR_SEL, 32'(memory));
  reg_read(GAP_REG_SPARE_DEFECT, value);
  check(value == 32'(model_ref.defect_flags(memory)), $sformatf(
        "%s: SPARE_DEFECT of memory %0d reads 0x%08h, model 0x%0h",
        what,
        memory,
        value,
        model_ref.defect_flags(
            memory
        )
        ));
endtask

// Spares of a repair word: enables, and the addresses of the enabled ones
function automatic bit gap_same_spares(input repair_t seen, input repair_t expected);
  if (seen.row0_en != expected.row0_en || seen.row1_en != expected.row1_en) return 1'b0;
  if (seen.col0_en != expected.col0_en || seen.col1_en != expected.col1_en) return 1'b0;
  if (seen.row0_en && seen.row0 != expected.row0) return 1'b0;
  if (seen.row1_en && seen.row1 != expected.row1) return 1'b0;
  if (seen.col0_en && seen.col0 != expected.col0) return 1'b0;
  if (seen.col1_en && seen.col1 != expected.col1) return 1'b0;
  return 1'b1;
endfunction

function automatic bit gap_pins_match(input int memory, input repair_t repair);
  if (sram_spare_row_en[memory] != {repair.row1_en, repair.row0_en}) return 1'b0;
  if (sram_spare_col_en[memory] != {repair.col1_en, repair.col0_en}) return 1'b0;
  if (repair.row0_en && sram_spare_row[memory][0] != repair.row0) return 1'b0;
  if (repair.row1_en && sram_spare_row[memory][1] != repair.row1) return 1'b0;
  if (repair.col0_en && sram_spare_col[memory][0] != repair.col0) return 1'b0;
  if (repair.col1_en && sram_spare_col[memory][1] != repair.col1) return 1'b0;
  return 1'b1;
endfunction

// Read the merged image and check it: version 2, one entry for the memory with its active
// spares and the model's flags, and a good CRC. The words come back for a write-back.
task automatic gap_check_image(input int memory, input repair_t active, input string what,
                               output logic [31:0] words[$]);
  logic [31:0] value;
  logic [31:0] crc;
  logic [31:0] word_a;
  logic [31:0] word_b;
  logic [31:0] mask_a;
  logic [31:0] mask_b;
  int length;
  words.delete();
  reg_read(REG_IMAGE_LEN, value);
  length = int'(value[7:0]);
  for (int index = 0; index < length; index++) begin
    reg_write(REG_IMAGE_INDEX, 32'(index));
    reg_read(REG_IMAGE_DATA, value);
    words.push_back(value);
  end
  check(length == 5, $sformatf("%s: merged image of %0d words, expected 5", what, length));
  if (length != 5) return;
  check(words[0] == {FUSE_MAGIC, GAP_FUSE_VERSION_2, 8'd1}, $sformatf(
        "%s: image header 0x%08h", what, words[0]));

  // Addresses of disabled spares are free
  word_a = fuse_entry_a(active);
  word_b = fuse_entry_b(memory, active);
  mask_a = {2'b11, 1'b1, {14{active.row1_en}}, 1'b1, {14{active.row0_en}}};
  mask_b = {6'h3F, 1'b1, {12{active.col1_en}}, 1'b1, {12{active.col0_en}}};
  check((words[1] & mask_a) == (word_a & mask_a) && (words[2] & mask_b) == (word_b & mask_b),
        $sformatf(
        "%s: image entry words 0x%08h 0x%08h, expected 0x%08h 0x%08h", what, words[1], words[2],
        word_a, word_b));
  check(words[3] == 32'(model_ref.defect_flags(memory)), $sformatf(
        "%s: image flag word 0x%08h, model flags 0x%0h", what, words[3], model_ref.defect_flags(
        memory)));
  crc = 32'hFFFF_FFFF;
  for (int index = 0; index < 4; index++) crc = crc32_word(crc, words[index]);
  check(words[4] == ~crc, $sformatf("%s: image CRC 0x%08h, expected 0x%08h", what, words[4], ~crc));
endtask

// Memory with a bad main column on a fuse spare column whose own cell at one row is stuck.
// The first run flags the spare and moves the column to the other spare column, which the
// merged apply then carries.
task automatic gap_defect_first_run(input int memory, input int bad_column, input int bad_row,
                                    output repair_t merged, output logic [31:0] image[$]);
  repair_t repair;
  repair_t expected;
  model_setup();
  model_only_lanes('{memory});
  model_stuck_column(memory, bad_column, 1'b1);

  // Version 1 image with spare column 0 on the bad column
  repair = '0;
  repair.col0_en = 1'b1;
  repair.col0 = PHYS_COL_W'(bad_column);
  fuse_program('{memory}, '{repair});
  model_command(command_word(CMD_FUSE_LOAD), "FUSE_LOAD of a version 1 image");
  reg_expect(REG_FUSE_STATUS, 32'h1, 32'hFFFF_FFFF, "FUSE_STATUS after a version 1 image");
  model_command(command_word(CMD_REPAIR_APPLY), "REPAIR_APPLY of the fuse image");
  check(gap_pins_match(memory, repair), "spare column 0 not on the bad column");

  // Run 1 finds the stuck cell of spare column 0
  gap_stuck_spare_column(memory, 0, bad_row, 1'b0);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("defect run 1");
  check(model_ref.verdict[memory] == tb_model_pkg::VERDICT_REPAIRABLE, $sformatf(
        "model verdict %0d after run 1", model_ref.verdict[memory]));
  gap_expect_defects(memory, 4'b0100, "after run 1");

  // The merged apply moves the column to spare column 1
  model_command(32'(CMD_REPAIR_APPLY) | 32'h10, "REPAIR_APPLY merge after run 1");
  expected = '0;
  expected.col1_en = 1'b1;
  expected.col1 = PHYS_COL_W'(bad_column);
  gap_read_repair(memory, merged);
  check(gap_same_spares(merged, expected), $sformatf(
        "repair word 0x%014h after the merge, expected column %0d on spare column 1 alone", merged,
        bad_column));
  check(gap_pins_match(memory, merged), "spare pins differ from REPAIR after the merge");
  gap_check_image(memory, merged, "image after run 1", image);
endtask

task automatic test_defect_rerun(input bit soft_reset);
  repair_t merged;
  repair_t word;
  repair_t expected;
  logic [31:0] image[$];
  logic [31:0] value;
  bit row_en[2];
  int spare_row[2];
  bit column_en[2];
  int spare_column[2];
  bit flags[4];
  int memory;
  int rows;
  int columns;
  int bad_column;
  int new_column;
  int bad_row;
  int row_a;
  int row_b;
  memory = gap_defect_memory();
  check(memory >= 0, "no parallel memory with 12 rows in this configuration");
  if (memory < 0) return;
  rows = int'(MEM_TABLE[memory].depth >> MEM_TABLE[memory].mux_log2);
  columns = int'(MEM_TABLE[memory].width) << MEM_TABLE[memory].mux_log2;
  bad_column = 5 % columns;
  new_column = columns - 3;
  bad_row = 1;
  row_a = rows / 2;
  row_b = rows - 2;
  note($sformatf(
       "memory %0d: %0d rows, %0d columns, bad column %0d, spare cell row %0d, new column %0d",
       memory,
       rows,
       columns,
       bad_column,
       bad_row,
       new_column
       ));
  gap_defect_first_run(memory, bad_column, bad_row, merged, image);

  if (soft_reset) begin
    model_command(command_word(CMD_SOFT_RESET), "SOFT_RESET");
    model_ref.reset_results();
    gap_expect_defects(memory, 4'b0100, "after soft reset");
    gap_read_repair(memory, word);
    check(word == merged, "soft reset changed the active repair");
    reg_expect(REG_FUSE_STATUS, 32'h0, 32'hFFFF_FFFF, "FUSE_STATUS after soft reset");
  end

  // Run 2: a whole new bad column, which only the flagged spare column could take
  model_stuck_column(memory, new_column, 1'b0);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("defect run 2");
  check(model_ref.verdict[memory] == tb_model_pkg::VERDICT_UNREPAIRABLE, $sformatf(
        "model verdict %0d after run 2", model_ref.verdict[memory]));
  gap_expect_defects(memory, 4'b0100, "after run 2");

  // Run 3: two cells of the new column, which the spare rows must take
  tb_fault_pkg::fault_clear_memory(memory);
  model_stuck_column(memory, bad_column, 1'b1);
  gap_stuck_spare_column(memory, 0, bad_row, 1'b0);
  model_stuck(memory, (row_a << MEM_TABLE[memory].mux_log2) + new_column % (1 << MEM_TABLE[memory]
              .mux_log2), new_column >> MEM_TABLE[memory].mux_log2, 1'b0);
  model_stuck(memory, (row_b << MEM_TABLE[memory].mux_log2) + new_column % (1 << MEM_TABLE[memory]
              .mux_log2), new_column >> MEM_TABLE[memory].mux_log2, 1'b1);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("defect run 3");
  check(model_ref.verdict[memory] == tb_model_pkg::VERDICT_REPAIRABLE, $sformatf(
        "model verdict %0d after run 3", model_ref.verdict[memory]));
  model_command(32'(CMD_REPAIR_APPLY) | 32'h10, "REPAIR_APPLY merge after run 3");
  gap_read_repair(memory, word);
  check(!word.col0_en, $sformatf("flagged spare column 0 enabled on column %0d", word.col0));
  check(word.col1_en && word.col1 == PHYS_COL_W'(bad_column), $sformatf(
        "spare column 1 lost column %0d: 0x%014h", bad_column, word));
  check(word.row0_en && word.row1_en && ((word.row0 == ADDR_W'(row_a) && word.row1 == ADDR_W'(row_b)
        ) || (word.row0 == ADDR_W'(row_b) && word.row1 == ADDR_W'(row_a))), $sformatf(
        "spare rows 0x%014h, expected rows %0d and %0d", word, row_a, row_b));
  check(gap_pins_match(memory, word), "spare pins differ from REPAIR after the second merge");
  gap_check_image(memory, word, "image after run 3", image);

  // Run 4 passes on the merged repair
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("defect run 4");
  check(model_ref.verdict[memory] == tb_model_pkg::VERDICT_PASS, $sformatf(
        "model verdict %0d after run 4", model_ref.verdict[memory]));

  // A fuse image that enables the flagged spare is settled by the apply
  model_command(command_word(CMD_FUSE_LOAD), "FUSE_LOAD of the version 1 image again");
  model_command(command_word(CMD_REPAIR_APPLY), "REPAIR_APPLY of the fuse image with a flag set");
  row_en = '{0, 0};
  spare_row = '{0, 0};
  column_en = '{1, 0};
  spare_column = '{bad_column, 0};
  flags = model_ref.spare_defect[memory];
  tb_model_pkg::settle_spares(flags, row_en, spare_row, column_en, spare_column);
  expected = '0;
  expected.col0_en = column_en[0];
  expected.col0 = PHYS_COL_W'(spare_column[0]);
  expected.col1_en = column_en[1];
  expected.col1 = PHYS_COL_W'(spare_column[1]);
  gap_read_repair(memory, word);
  check(gap_same_spares(word, expected), $sformatf(
        "fuse apply with spare column 0 flagged gave 0x%014h, expected 0x%014h", word, expected));
  check(gap_pins_match(memory, word), "spare pins differ from REPAIR after the fuse apply");
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("defect run 5");
  gap_expect_defects(memory, 4'b0100, "at the end");
endtask

task automatic test_defect_power_on();
  repair_t merged;
  repair_t word;
  logic [31:0] image[$];
  logic [31:0] value;
  logic [31:0] verdicts[8];
  int unsigned conflicts;
  longint unsigned limit;
  completion_t entry;
  cmd_opcode_e steps[4] = '{CMD_FUSE_LOAD, CMD_REPAIR_APPLY, CMD_RUN, CMD_REPAIR_APPLY};
  int memory;
  int columns;
  int bad_column;
  memory = gap_defect_memory();
  check(memory >= 0, "no parallel memory with 12 rows in this configuration");
  if (memory < 0) return;
  columns = int'(MEM_TABLE[memory].width) << MEM_TABLE[memory].mux_log2;
  bad_column = 5 % columns;
  gap_defect_first_run(memory, bad_column, 1, merged, image);

  // Core reset clears the flags and the repairs
  core_reset(4);
  @(posedge clk);
  wait_core_ready();
  model_ref.clear_defects();
  model_ref.reset_results();
  gap_expect_defects(memory, 4'b0000, "after core reset");
  gap_read_repair(memory, word);
  check(word == '0, $sformatf("repair word 0x%014h after core reset", word));

  // Write the merged image back into blank fuses
  fuse.blank();
  fuse.program_words(image, conflicts);
  check(conflicts == 0, $sformatf("%0d fuse bits could not be programmed", conflicts));
  check(fuse.image_length() == image.size(), "fuse image length differs from the merged image");

  // Power on from it, watching the flagged spare column
  gap_watch_memory = memory;
  gap_watch_spare = 0;
  gap_watch_seen = 1'b0;
  gap_watch = 1'b1;
  autostart = 1'b1;
  core_reset(4);
  limit = cycle + 3000000;
  while (!done && cycle < limit) wait_cycles(1000);
  autostart = 1'b0;
  gap_watch = 1'b0;
  check(done, "power-on sequence did not finish");
  check(!gap_watch_seen, "the flagged spare column was enabled during the power-on sequence");
  for (int index = 0; index < 4; index++) begin
    pop_completion(entry);
    check(entry.valid && entry.source == SRC_AUTO && entry.opcode == steps[index] &&
              entry.status == ST_OK, $sformatf(
          "power-on step %0d: valid %0b source %0d opcode %0d %s",
          index,
          entry.valid,
          entry.source,
          entry.opcode,
          status_name(
              entry.status
          )
          ));
  end

  // The flags come back from the image, the column stays on spare column 1
  model_ref.load_defects(memory, image[3][3:0]);
  gap_expect_defects(memory, 4'b0100, "after the power-on sequence");
  reg_expect(REG_FUSE_STATUS, 32'h1, 32'hFFFF_FFFF, "FUSE_STATUS after the power-on sequence");
  gap_read_repair(memory, word);
  check(gap_same_spares(word, merged), $sformatf(
        "repair word 0x%014h after the power-on sequence, expected 0x%014h", word, merged));
  check(gap_pins_match(memory, word), "spare pins differ from REPAIR after the power-on sequence");
  read_verdicts(verdicts);
  for (int index = 0; index < NUM_MEM; index++) begin
    check(verdict_of(verdicts, index) == VERDICT_PASS, $sformatf(
          "memory %0d: verdict %0d after the power-on sequence", index, verdict_of(verdicts, index)
          ));
  end
  gap_check_image(memory, word, "image after the power-on sequence", image);
endtask

// Version 2 images add flags, a version 1 image still loads, and a failed load adds none
task automatic test_defect_fuse_image();
  repair_t repair;
  logic [31:0] header;
  logic [31:0] value;
  int memory;
  int other;
  memory = gap_defect_memory();
  check(memory >= 0, "no parallel memory with 12 rows in this configuration");
  if (memory < 0) return;
  other = (memory + 1) % NUM_MEM;
  model_setup();
  header = {FUSE_MAGIC, GAP_FUSE_VERSION_2, 8'd1};
  repair = '0;
  repair.row0_en = 1'b1;
  repair.row0 = ADDR_W'(2);

  // Flags of spare column 0
  fuse_write_words('{header, fuse_entry_a(repair), fuse_entry_b(memory, repair), 32'h4});
  expect_fuse_load(ST_OK, "version 2 image flagging spare column 0");
  model_ref.load_defects(memory, 4'b0100);
  gap_expect_defects(memory, 4'b0100, "after the first version 2 image");
  gap_expect_defects(other, 4'b0000, "other memory after the first version 2 image");

  // A later image adds its flags to those set
  fuse_write_words('{header, fuse_entry_a(repair), fuse_entry_b(memory, repair), 32'h2});
  expect_fuse_load(ST_OK, "version 2 image flagging spare row 1");
  model_ref.load_defects(memory, 4'b0010);
  gap_expect_defects(memory, 4'b0110, "after the second version 2 image");

  // An entry that enables a spare it flags is out of range and adds nothing
  repair.col1_en = 1'b1;
  repair.col1 = PHYS_COL_W'(3);
  fuse_write_words('{header, fuse_entry_a(repair), fuse_entry_b(memory, repair), 32'h8});
  expect_fuse_load(ST_FUSE_RANGE, "version 2 image enabling a flagged spare");
  gap_expect_defects(memory, 4'b0110, "after a range error");
  repair.col1_en = 1'b0;
  repair.col1 = '0;

  // A CRC error adds nothing
  fuse_write_words('{header, fuse_entry_a(repair), fuse_entry_b(memory, repair), 32'h1});
  fuse.image[3] ^= 32'h0000_0010;
  expect_fuse_load(ST_FUSE_CRC, "version 2 image with a CRC error");
  gap_expect_defects(memory, 4'b0110, "after a CRC error");

  // Reserved flag bits are ignored
  fuse_write_words('{header, fuse_entry_a(repair), fuse_entry_b(memory, repair), 32'hFFFF_FFF8});
  expect_fuse_load(ST_OK, "version 2 image with reserved flag bits set");
  model_ref.load_defects(memory, 4'b1000);
  gap_expect_defects(memory, 4'b1110, "after reserved flag bits");

  // A version 1 image loads and adds no flag
  fuse_program('{memory}, '{repair});
  expect_fuse_load(ST_OK, "version 1 image");
  gap_expect_defects(memory, 4'b1110, "after a version 1 image");

  // The apply keeps the row, soft reset keeps the flags, core reset clears them
  model_command(command_word(CMD_REPAIR_APPLY), "REPAIR_APPLY of the version 1 image");
  check(gap_pins_match(memory, repair), "spare row 0 not applied from the version 1 image");
  model_command(command_word(CMD_SOFT_RESET), "SOFT_RESET");
  gap_expect_defects(memory, 4'b1110, "after soft reset");
  reg_write(REG_REPAIR_SEL, 32'd63);
  reg_read(GAP_REG_SPARE_DEFECT, value);
  if (NUM_MEM < 64) check(value == 0, $sformatf("SPARE_DEFECT of memory 63 reads 0x%08h", value));
  core_reset(4);
  @(posedge clk);
  wait_core_ready();
  model_ref.clear_defects();
  gap_expect_defects(memory, 4'b0000, "after core reset");
endtask

// Dispatch, one process per test
initial begin : run_tap_reject_time
  wait (dispatch_ready);
  if (test_name == "tap_reject_time") begin
    dispatch_count++;
    test_tap_reject_time();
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

initial begin : run_error_register
  wait (dispatch_ready);
  if (test_name == "error_register") begin
    dispatch_count++;
    test_error_register();
    dispatch_done = 1'b1;
  end
end

initial begin : run_defect_rerun
  wait (dispatch_ready);
  if (test_name == "defect_rerun") begin
    dispatch_count++;
    test_defect_rerun(1'b0);
    dispatch_done = 1'b1;
  end
end

initial begin : run_defect_soft_reset
  wait (dispatch_ready);
  if (test_name == "defect_soft_reset") begin
    dispatch_count++;
    test_defect_rerun(1'b1);
    dispatch_done = 1'b1;
  end
end

initial begin : run_defect_power_on
  wait (dispatch_ready);
  if (test_name == "defect_power_on") begin
    dispatch_count++;
    test_defect_power_on();
    dispatch_done = 1'b1;
  end
end

initial begin : run_defect_fuse_image
  wait (dispatch_ready);
  if (test_name == "defect_fuse_image") begin
    dispatch_count++;
    test_defect_fuse_image();
    dispatch_done = 1'b1;
  end
end
