// TAP tests

task automatic test_tap_idcode_bypass();
  logic [TAP_IR_W-1:0] ir_capture;
  logic [63:0] shifted;
  logic [TAP_IR_W-1:0] bypass_codes[7] = '{
      4'b1111,
      4'b0000,
      4'b0010,
      4'b0100,
      4'b0111,
      4'b1001,
      4'b1110
  };
  logic [15:0] pattern;
  if (!BUILD_HAS_TAP) return;
  note($sformatf("TCK half period %0.1f ns", tap.half_period));

  // IDCODE is selected by TRST alone, with TCK stopped
  tap.load_ir(IR_BYPASS);
  tap.reset_trst(20, 0);
  tap.dr_scan('0, 32, shifted);
  check(shifted[31:0] == TAP_IDCODE, $sformatf(
        "IDCODE after TRST with TCK stopped 0x%08h", shifted[31:0]));
  check(!tdo_en, "tdo_en high in Run-Test/Idle");

  // Instruction capture and BYPASS for every code but IDCODE and REGACC
  foreach (bypass_codes[index]) begin
    tap.ir_scan(bypass_codes[index], ir_capture);
    check(ir_capture[1:0] == 2'b01, $sformatf("IR capture %04b", ir_capture));
    pattern = 16'(32'hA5C3 + index);
    tap.dr_scan({47'h0, 1'b1, pattern}, 17, shifted);
    check(shifted[0] == 1'b0 && shifted[16:1] == pattern, $sformatf(
          "IR %04b: bypass shifted 0x%05h for 0x%04h", bypass_codes[index], shifted[16:0], pattern
          ));
  end

  // TMS reset returns to IDCODE
  tap.reset_tms();
  tap.dr_scan('0, 32, shifted);
  check(shifted[31:0] == TAP_IDCODE, $sformatf("IDCODE after TMS reset 0x%08h", shifted[31:0]));

  // TRST with TCK running returns to IDCODE
  tap.load_ir(IR_BYPASS);
  tap.reset_trst(0, 3);
  tap.dr_scan('0, 32, shifted);
  check(shifted[31:0] == TAP_IDCODE, $sformatf("IDCODE after TRST 0x%08h", shifted[31:0]));
  tap.load_ir(IR_IDCODE);
  tap.dr_scan('0, 32, shifted);
  check(shifted[31:0] == TAP_IDCODE, $sformatf("IDCODE after loading IDCODE 0x%08h", shifted[31:0]
        ));
  check(!tap.tdo_enable_error, "tdo_en low during a shift");
  reg_expect(REG_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS after TAP scans");
endtask

localparam logic [APB_ADDR_W-1:0] UNMAPPED_OFFSET = 12'h02C;

// Capture the REGACC status without starting an access
task automatic tap_status(output logic [TAP_DR_W-1:0] captured);
  tap.regacc_scan(1'b0, 1'b0, '0, '0, captured);
endtask

task automatic test_tap_regacc();
  logic [31:0] value;
  logic [TAP_DR_W-1:0] captured;
  logic [7:0] code;
  logic [15:0] count;
  bit error;
  bit completed;
  completion_t entry;
  if (!BUILD_HAS_TAP) return;
  note($sformatf("TCK half period %0.1f ns", tap.half_period));

  // Reads and writes reach the APB register space
  tap_read(REG_ID, value);
  check(value == ID_RESET, $sformatf("ID through the TAP 0x%08h", value));
  note($sformatf("TAP read completed after %0d polls", tap.last_polls));
  tap_write(REG_BUDGET, 32'h0A5);
  reg_expect(REG_BUDGET, 32'h0A5, 32'hFFFF_FFFF, "BUDGET written through the TAP");
  reg_write(REG_BUDGET, 32'h05A);
  tap_read(REG_BUDGET, value);
  check(value == 32'h05A, $sformatf("BUDGET through the TAP 0x%08h", value));
  tap_status(captured);
  check(captured[34] && !captured[35] && !captured[32], $sformatf(
        "idle REGACC capture 0x%012h", captured));

  // Rejected accesses raise the error flag
  tap.reg_read(UNMAPPED_OFFSET, value, error, completed);
  check(completed && error, "TAP read of an unmapped offset not rejected");
  take_error(code, count);
  check(code == ST_BAD_ADDRESS, $sformatf("TAP unmapped read: ERROR code 0x%02h", code));
  tap.reg_write(REG_ID, 32'h0, error, completed);
  check(completed && error, "TAP write of ID not rejected");
  tap.reg_write(REG_CMD, 32'h0000_0009, error, completed);
  check(completed && error, "TAP bad command not rejected");
  take_error(code, count);
  check(code == ST_BAD_OPCODE, $sformatf("TAP bad command: ERROR code 0x%02h", code));

  // Commands from the TAP carry source 1
  tap_write(REG_CMD, command_word(CMD_CLEAR_LOG));
  expect_completion(2000, 0, CMD_CLEAR_LOG, SRC_TAP, ST_OK, "CLEAR_LOG from the TAP");

  // APB traffic every cycle delays TAP accesses but loses none
  fork
    begin
      for (int index = 0; index < 8; index++) begin
        tap_write(REG_LANE + APB_ADDR_W'(4 * (index % NUM_MEM)), lane_reset(index % NUM_MEM
                  ) ^ 32'h100);
        tap_read(REG_LANE + APB_ADDR_W'(4 * (index % NUM_MEM)), value);
        check(value == (lane_reset(index % NUM_MEM) ^ 32'h100), $sformatf(
              "LANE[%0d] through the TAP under APB traffic 0x%08h", index, value));
        tap_write(REG_LANE + APB_ADDR_W'(4 * (index % NUM_MEM)), lane_reset(index % NUM_MEM));
      end
    end
    begin
      for (int index = 0; index < 3000; index++) begin
        apb.read(REG_WATCHDOG, value, error);
        if (error || value != 32'hFFFF_FFFF) check(1'b0, "APB read disturbed by TAP traffic");
        apb.write(REG_HOLD_TIMEOUT, 32'(index % 65536), error);
      end
    end
  join
  reg_write(REG_HOLD_TIMEOUT, 32'h400);

  // Core in reset: not ready, and the update is dropped for good
  rst_n <= 1'b0;
  wait_cycles(4);
  tap.regacc_scan(1'b1, 1'b1, REG_BUDGET, 32'h0EE, captured);
  tap.idle(10);
  tap_status(captured);
  check(!captured[34], $sformatf("REGACC capture in core reset 0x%012h", captured));
  @(posedge clk);
  rst_n <= 1'b1;
  wait_cycles(200);
  tap.idle(20);
  reg_expect(REG_BUDGET, 32'h3FF, 32'hFFFF_FFFF, "BUDGET after a TAP write during core reset");
  tap_status(captured);
  check(captured[34], $sformatf("REGACC capture after core reset 0x%012h", captured));
  tap_read(REG_BUDGET, value);
  check(value == 32'h3FF, $sformatf("BUDGET through the TAP after core reset 0x%08h", value));

  // Core reset in the middle of a TAP write: the write is lost and never replayed
  for (int delay = 0; delay < 40; delay += 3) begin
    logic [63:0] shifted;
    if (tap.current_ir != IR_REGACC) tap.load_ir(IR_REGACC);
    tap.dr_scan_no_update(tap.regacc_word(1'b1, 1'b1, REG_BUDGET, 32'h100 + 32'(delay)), TAP_DR_W,
                          shifted);
    tap.step(1'b1);
    #(1.0 * delay);
    rst_n = 1'b0;
    tap.step(1'b0);
    tap.idle(4);
    @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(100);
    tap.idle(10);
    reg_expect(REG_BUDGET, 32'h3FF, 32'hFFFF_FFFF, $sformatf(
               "BUDGET after core reset %0d ns into a TAP write", delay));
    tap_status(captured);
    check(captured[32] && !captured[35], $sformatf(
          "core reset %0d ns into a TAP write: capture 0x%012h, not completed", delay, captured));
  end
  tap_read(REG_ID, value);
  check(value == ID_RESET, "TAP access after the core resets");
endtask

task automatic test_tap_reset_run();
  completion_t entry;
  completion_t entries[4];
  logic [31:0] value;
  int group;
  if (!BUILD_HAS_TAP) return;
  group = parallel_group();
  load_pause_program(20000);

  // APB run, TAP run, APB and TAP CLEAR_LOG, then a TAP reset
  submit_ok(long_run_word(group));
  tap_write(REG_CMD, long_run_word(group));
  submit_ok(command_word(CMD_CLEAR_LOG));
  tap_write(REG_CMD, command_word(CMD_CLEAR_LOG));
  reg_expect(REG_STATUS, 32'h17, 32'h1F, "STATUS before the TAP reset");
  tap.reset_trst(30, 0);
  for (int index = 0; index < 4; index++) begin
    wait_completion(60000, entry);
    if (entry.number < 4) entries[entry.number] = entry;
    note($sformatf(
         "record seq %0d source %0d %s", entry.number, entry.source, status_name(entry.status)));
  end
  check(entries[0].valid && entries[0].status == ST_OK && entries[0].source == SRC_APB,
        "APB run did not end OK after the TAP reset");
  check(entries[1].valid && entries[1].status == ST_ABORTED && entries[1].source == SRC_TAP,
        "TAP run not aborted by the TAP reset");
  check(entries[2].valid && entries[2].status == ST_OK && entries[2].source == SRC_APB,
        "APB CLEAR_LOG did not end OK after the TAP reset");
  check(entries[3].valid && entries[3].status == ST_ABORTED && entries[3].source == SRC_TAP,
        "TAP CLEAR_LOG not aborted by the TAP reset");

  // A running TAP command is stopped by a TMS reset and the APB one behind it runs
  tap_write(REG_CMD, long_run_word(group));
  submit_ok(long_run_word(group));
  wait_cycles(300);
  tap.reset_tms();
  expect_completion(5000, 4, CMD_RUN, SRC_TAP, ST_ABORTED, "running TAP command");
  expect_completion(60000, 5, CMD_RUN, SRC_APB, ST_OK, "APB command behind it");

  // A TAP reset alone changes nothing, and an access right after it works
  reg_write(REG_BUDGET, 32'h123);
  tap.reset_trst(10, 0);
  tap_read(REG_BUDGET, value);
  check(value == 32'h123, $sformatf("TAP read right after a TAP reset 0x%08h", value));
  reg_expect(REG_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS after a TAP reset alone");
endtask

// TAP reset at many points of a TAP command handshake: it completes once or not at all
task automatic test_tap_reset_handshake();
  completion_t entry;
  logic [63:0] shifted;
  logic [31:0] value;
  int unsigned expected_sequence = 0;
  int unsigned completed = 0;
  int unsigned lost = 0;
  if (!BUILD_HAS_TAP) return;
  for (int delay = 0; delay < 60; delay += 2) begin
    tap.load_ir(IR_REGACC);
    tap.dr_scan_no_update(tap.regacc_word(1'b1, 1'b1, REG_CMD, command_word(CMD_CLEAR_LOG)),
                          TAP_DR_W, shifted);
    tap.step(1'b1);
    if (delay % 4 == 0) begin
      #(0.5 * delay);
      tap.reset_trst(5, 0);
    end else begin
      tap.step(1'b0);
      repeat (delay / 8) tap.step(1'b0);
      tap.reset_tms();
    end
    wait_cycles(100);
    pop_completion(entry);
    if (entry.valid) begin
      check(entry.number == expected_sequence && entry.source == SRC_TAP && entry.status == ST_OK,
            $sformatf(
            "delay %0d: record seq %0d source %0d %s",
            delay,
            entry.number,
            entry.source,
            status_name(
                entry.status
            )
            ));
      expected_sequence++;
      completed++;
    end else begin
      lost++;
    end
    pop_completion(entry);
    check(!entry.valid, $sformatf("delay %0d: the command completed twice", delay));
  end
  note($sformatf("%0d handshakes completed, %0d dropped by the reset", completed, lost));
  check(completed > 0, "no TAP command completed in the sweep");
  tap_read(REG_ID, value);
  check(value == ID_RESET, "TAP access after the resets");
  reg_expect(REG_ERROR, 32'h0, 32'hFFFF_FFFF, "ERROR after the TAP resets");
endtask

// Power-on with TCK stopped and TRST low: no request reaches the core
task automatic test_tap_tck_stopped();
  logic [31:0] value;
  logic [63:0] shifted;
  build_register_map();
  tap.assert_trst();
  tms   = 1'($urandom());
  tdi   = 1'($urandom());
  rst_n = 1'b0;
  wait_cycles(10);
  core_reset(4);
  @(posedge clk);
  wait_core_ready();
  wait_cycles(2000);
  check_reset_values("TRST low, TCK stopped");
  check_idle_outputs("TRST low, TCK stopped");

  // Release TRST with TCK still stopped
  tap.release_trst();
  wait_cycles(2000);
  check_reset_values("TRST released, TCK stopped");

  // Core reset again with TCK stopped
  core_reset(4);
  @(posedge clk);
  wait_core_ready();
  wait_cycles(500);
  check_reset_values("core reset, TCK stopped");
  if (!BUILD_HAS_TAP) return;

  // Start TCK without a TMS reset: TRST has left the TAP in Test-Logic-Reset with IDCODE
  tap.dr_scan('0, 32, shifted);
  check(shifted[31:0] == TAP_IDCODE, $sformatf("IDCODE after TCK starts 0x%08h", shifted[31:0]));
  tap_read(REG_ID, value);
  check(value == ID_RESET, $sformatf("ID through the TAP 0x%08h", value));
endtask

// A TAP read caught by a core reset is never performed. The TAP sees it completed with its
// error flag set, and no read data comes back for it.
task automatic test_tap_reset_reject();
  logic [31:0] data;
  logic [31:0] value;
  bit error;
  bit completed;
  if (!BUILD_HAS_TAP) return;

  // The synthesized netlist has no probe of the TAP request, so the netlist build skips this test.
`ifdef RL_NETLIST
  check(1'b0, "TAP reset test needs the RTL");
  return;
`else
  // Leave read data of a completed access behind first
  tap_read(REG_ID, value);
  check(value != '0, "TAP read of ID returned 0");

  for (int delay = 0; delay < 4; delay++) begin
    note($sformatf("core reset %0d cycles into a TAP read", delay));
    fork
      tap.reg_read(REG_ID, data, error, completed);
      begin
        @(posedge clk iff dut.u_access.tap_request);
        wait_cycles(delay);
        core_reset(6);
      end
    join
    wait_core_ready();
    check(completed, $sformatf("delay %0d: TAP read never completed", delay));
    if (delay == 0) begin
      check(error, "TAP read caught by the core reset completed without its error flag");
      check(data == '0, $sformatf("TAP read caught by the core reset returned data 0x%08h", data));
    end else if (error) begin
      check(data == '0, $sformatf("delay %0d: rejected TAP read returned data 0x%08h", delay, data
            ));
    end else begin
      check(data == value, $sformatf("delay %0d: TAP read of ID returned 0x%08h", delay, data));
    end
  end

  // The TAP still works after the resets
  tap_read(REG_ID, data);
  check(data == value, $sformatf("TAP read of ID 0x%08h after the resets", data));
`endif
endtask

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

// Bad commands through the TAP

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

gap_tap_state_e  gap_tap_state = GAP_RESET;
longint unsigned gap_capture_cycle = 0;

always @(posedge tck or negedge trst_n) begin
  if (!trst_n) begin
    gap_tap_state <= GAP_RESET;
  end else begin
    if (gap_tap_state == GAP_CAPTURE_DR) gap_capture_cycle <= cycle;
    gap_tap_state <= gap_next_state(gap_tap_state, tms);
  end
end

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
  note($sformatf(
       "first poll after %0d idle TCK cycles, TCK half period %0.1f ns",
       tap.poll_idle,
       tap.half_period
       ));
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

// Dispatch, one process per test
initial begin : run_tap_idcode_bypass
  wait (dispatch_ready);
  if (test_name == "tap_idcode_bypass") begin
    dispatch_count++;
    test_tap_idcode_bypass();
    dispatch_done = 1'b1;
  end
end

initial begin : run_tap_regacc
  wait (dispatch_ready);
  if (test_name == "tap_regacc") begin
    dispatch_count++;
    test_tap_regacc();
    dispatch_done = 1'b1;
  end
end

initial begin : run_tap_reset_run
  wait (dispatch_ready);
  if (test_name == "tap_reset_run") begin
    dispatch_count++;
    test_tap_reset_run();
    dispatch_done = 1'b1;
  end
end

initial begin : run_tap_reset_handshake
  wait (dispatch_ready);
  if (test_name == "tap_reset_handshake") begin
    dispatch_count++;
    test_tap_reset_handshake();
    dispatch_done = 1'b1;
  end
end

initial begin : run_tap_tck_stopped
  wait (dispatch_ready);
  if (test_name == "tap_tck_stopped") begin
    dispatch_count++;
    test_tap_tck_stopped();
    dispatch_done = 1'b1;
  end
end

initial begin : run_tap_reset_reject
  wait (dispatch_ready);
  if (test_name == "tap_reset_reject") begin
    dispatch_count++;
    test_tap_reset_reject();
    dispatch_done = 1'b1;
  end
end

initial begin : run_tap_partial_shift
  wait (dispatch_ready);
  if (test_name == "tap_partial_shift") begin
    dispatch_count++;
    test_tap_partial_shift();
    dispatch_done = 1'b1;
  end
end

initial begin : run_tap_reject_time
  wait (dispatch_ready);
  if (test_name == "tap_reject_time") begin
    dispatch_count++;
    test_tap_reject_time();
    dispatch_done = 1'b1;
  end
end
