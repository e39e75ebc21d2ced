// Helpers for requests that meet

localparam logic [APB_ADDR_W-1:0] MEET_UNMAPPED = 12'h04C;
localparam logic [31:0] MEET_BAD_OPCODE = 32'h0000_000F;
localparam int MEET_ROUNDS = 13;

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

// First parallel memory with at least two rows and two physical columns
function automatic int meet_repair_memory(input int skip);
  for (int index = 0; index < NUM_MEM; index++) begin
    if (index == skip || MEM_TABLE[index].serial) continue;
    if ((MEM_TABLE[index].depth >> MEM_TABLE[index].mux_log2) >= 2) return index;
  end
  return -1;
endfunction

// Memory for a small fail log: the shallowest parallel memory
function automatic int meet_log_memory();
  int best = -1;
  for (int index = 0; index < NUM_MEM; index++) begin
    if (MEM_TABLE[index].serial) continue;
    if (best < 0 || MEM_TABLE[index].depth < MEM_TABLE[best].depth) best = index;
  end
  return best;
endfunction
