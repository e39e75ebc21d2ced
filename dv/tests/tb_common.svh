// Shared test helpers

// Completion record fields
typedef struct {
  int unsigned number;
  int unsigned opcode;
  int unsigned source;
  bit valid;
  int unsigned status;
} completion_t;

function automatic completion_t decode_completion(input logic [31:0] value);
  completion_t entry;
  entry.number = int'(value[7:0]);
  entry.opcode = int'(value[11:8]);
  entry.source = int'(value[13:12]);
  entry.valid  = value[15];
  entry.status = int'(value[23:16]);
  return entry;
endfunction

function automatic string status_name(input int unsigned code);
  status_e value;
  value = status_e'(code[7:0]);
  return $sformatf("%s(0x%02h)", value.name(), code);
endfunction

// Messages and checks
function automatic void check(input bit condition, input string message);
  if (!condition) begin
    error_count++;
    if (error_count == 1) first_error = message;
    $display("[%0d] ERROR: %s", cycle, message);
  end
endfunction

function automatic void note(input string message);
  $display("[%0d] %s", cycle, message);
endfunction

task automatic wait_cycles(input int unsigned count);
  repeat (count) @(posedge clk);
endtask

// APB register access that must succeed
task automatic host_reg_write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data);
  bit error;
  apb.write(address, data, error);
  check(!apb.last_timeout, $sformatf("write 0x%03h never completed", address));
  check(!error, $sformatf("write 0x%03h = 0x%08h got PSLVERR", address, data));
endtask

task automatic host_reg_read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data);
  bit error;
  apb.read(address, data, error);
  check(!apb.last_timeout, $sformatf("read 0x%03h never completed", address));
  check(!error, $sformatf("read 0x%03h got PSLVERR", address));
endtask

// Command words
function automatic logic [31:0] run_word(input logic [NUM_GROUP-1:0] mask,
                                         input int unsigned program_select,
                                         input int unsigned retest, input bit hold);
  logic [31:0] word = '0;
  word[3:0] = CMD_RUN;
  word[CMD_RUN_MASK_LSB+:NUM_GROUP] = mask;
  word[CMD_RUN_PROG_LSB+:2] = 2'(program_select);
  word[CMD_RUN_RETEST_LSB+:RETEST_W] = RETEST_W'(retest);
  word[CMD_RUN_HOLD_BIT] = hold;
  return word;
endfunction

function automatic logic [31:0] command_word(input cmd_opcode_e opcode);
  return {28'h0, opcode};
endfunction

// Host server. The helpers below hand their work to one process, because Verilator inlines
// every task call, and a register access expanded at each of the many call sites in the tests
// makes C++ that takes many minutes to compile.
typedef enum int {
  HOST_WRITE,
  HOST_READ,
  HOST_EXPECT,
  HOST_TAKE_ERROR,
  HOST_SUBMIT,
  HOST_SUBMIT_OK,
  HOST_POP,
  HOST_WAIT_COMPLETION,
  HOST_EXPECT_COMPLETION,
  HOST_WAIT_IDLE,
  HOST_REJECT
} host_op_e;

host_op_e host_op;
bit host_request = 1'b0;
bit host_in_use = 1'b0;
logic [APB_ADDR_W-1:0] host_address;
logic [31:0] host_data;
logic [31:0] host_mask;
string host_what;
int unsigned host_timeout;
int unsigned host_number;
cmd_opcode_e host_opcode;
logic [1:0] host_source;
logic [7:0] host_status;
bit host_error;
int unsigned host_cycles;
completion_t host_entry;

task automatic host_call(input host_op_e op);
  while (host_in_use) wait (!host_in_use);
  host_in_use = 1'b1;
  host_op = op;
  host_request = 1'b1;
  wait (!host_request);
  host_in_use = 1'b0;
endtask

// APB register access that must succeed
task automatic reg_write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data);
  host_address = address;
  host_data = data;
  host_call(HOST_WRITE);
endtask

task automatic reg_read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data);
  host_address = address;
  host_call(HOST_READ);
  data = host_data;
endtask

task automatic reg_expect(input logic [APB_ADDR_W-1:0] address, input logic [31:0] expected,
                          input logic [31:0] mask, input string what);
  host_address = address;
  host_data = expected;
  host_mask = mask;
  host_what = what;
  host_call(HOST_EXPECT);
endtask

// Error register, read and cleared
task automatic take_error(output logic [7:0] code, output logic [15:0] count);
  host_call(HOST_TAKE_ERROR);
  code  = host_data[7:0];
  count = host_data[23:8];
endtask

// Submit over APB. cycles runs from the setup phase to the completing edge.
task automatic submit(input logic [31:0] word, output bit error, output int unsigned cycles);
  host_data = word;
  host_call(HOST_SUBMIT);
  error  = host_error;
  cycles = host_cycles;
endtask

task automatic submit_ok(input logic [31:0] word);
  host_data = word;
  host_call(HOST_SUBMIT_OK);
endtask

// Completion-status FIFO
task automatic pop_completion(output completion_t entry);
  host_call(HOST_POP);
  entry = host_entry;
endtask

task automatic wait_completion(input int unsigned timeout, output completion_t entry);
  host_timeout = timeout;
  host_call(HOST_WAIT_COMPLETION);
  entry = host_entry;
endtask

task automatic expect_completion(input int unsigned timeout, input int unsigned number,
                                 input cmd_opcode_e opcode, input logic [1:0] source,
                                 input logic [7:0] status, input string what);
  host_timeout = timeout;
  host_number = number;
  host_opcode = opcode;
  host_source = source;
  host_status = status;
  host_what = what;
  host_call(HOST_EXPECT_COMPLETION);
endtask

task automatic wait_idle(input int unsigned timeout);
  host_timeout = timeout;
  host_call(HOST_WAIT_IDLE);
endtask

// Malformed command: PSLVERR within 64 cycles, its code in ERROR and IRQ_STATUS[1]
task automatic expect_reject(input logic [31:0] word, input logic [7:0] code, input string what);
  host_data   = word;
  host_status = code;
  host_what   = what;
  host_call(HOST_REJECT);
endtask

task automatic host_reg_expect(input logic [APB_ADDR_W-1:0] address, input logic [31:0] expected,
                               input logic [31:0] mask, input string what);
  logic [31:0] value;
  host_reg_read(address, value);
  check(
      (value & mask) == (expected & mask), $sformatf(
      "%s: 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)", what, address, value, expected, mask
      ));
endtask

// Error register, read and cleared
task automatic host_take_error(output logic [31:0] value);
  host_reg_read(REG_ERROR, value);
  host_reg_write(REG_ERROR, 32'h0);
endtask

// Submit over APB. cycles runs from the setup phase to the completing edge.
task automatic host_submit(input logic [31:0] word, output bit error, output int unsigned cycles);
  apb.write_full(REG_CMD, word, 4'hF, 3'b001, error, cycles);
  check(!apb.last_timeout, $sformatf("command 0x%08h never completed", word));
endtask

task automatic host_submit_ok(input logic [31:0] word);
  bit error;
  int unsigned cycles;
  host_submit(word, error, cycles);
  check(!error, $sformatf("command 0x%08h rejected", word));
endtask

// Completion-status FIFO
task automatic host_pop_completion(output completion_t entry);
  logic [31:0] value;
  host_reg_read(REG_CSTAT, value);
  entry = decode_completion(value);
  if (entry.valid) host_reg_write(REG_CSTAT_POP, 32'h1);
endtask

task automatic host_wait_completion(input int unsigned timeout, output completion_t entry);
  longint unsigned limit;
  logic [31:0] value;
  limit = cycle + timeout;
  entry.valid = 1'b0;
  while (cycle < limit) begin
    host_reg_read(REG_CSTAT, value);
    if (value[15]) begin
      entry = decode_completion(value);
      host_reg_write(REG_CSTAT_POP, 32'h1);
      break;
    end
    wait_cycles(8);
  end
  check(entry.valid, $sformatf("no completion record within %0d cycles", timeout));
endtask

task automatic host_expect_completion(input int unsigned timeout, input int unsigned number,
                                      input cmd_opcode_e opcode, input logic [1:0] source,
                                      input logic [7:0] status, input string what);
  completion_t entry;
  host_wait_completion(timeout, entry);
  if (entry.valid) begin
    check(
        entry.number == number && entry.opcode == int'(opcode) &&
              entry.source == source && entry.status == status,
        $sformatf(
        "%s: completion seq %0d op %0d src %0d %s, expected seq %0d op %0d src %0d %s",
        what,
        entry.number,
        entry.opcode,
        entry.source,
        status_name(
            entry.status
        ),
        number,
        opcode,
        source,
        status_name(
            status
        )
        ));
  end
endtask

task automatic host_wait_idle(input int unsigned timeout);
  longint unsigned limit;
  logic [31:0] value;
  limit = cycle + timeout;
  value = '1;
  while (cycle < limit) begin
    host_reg_read(REG_STATUS, value);
    if (value[3:0] == 4'h0) break;
    wait_cycles(8);
  end
  check(value[3:0] == 4'h0, $sformatf("block still busy after %0d cycles", timeout));
endtask

// Malformed command: PSLVERR within 64 cycles, its code in ERROR and IRQ_STATUS[1]
task automatic host_expect_reject(input logic [31:0] word, input logic [7:0] code,
                                  input string what);
  logic [31:0] value;
  bit error;
  int unsigned cycles;
  host_reg_write(REG_ERROR, 32'h0);
  host_reg_write(REG_IRQ_STATUS, 32'h2);
  host_submit(word, error, cycles);
  note_reject_cycles(cycles);
  check(error, $sformatf("%s: command 0x%08h accepted", what, word));
  check(cycles <= 64, $sformatf("%s: rejection took %0d cycles", what, cycles));
  host_reg_read(REG_ERROR, value);
  check(value[7:0] == code && value[23:8] == 16'd1, $sformatf(
        "%s: ERROR 0x%08h, expected code %s and count 1", what, value, status_name(code)));
  host_reg_read(REG_IRQ_STATUS, value);
  check(value[1], $sformatf("%s: IRQ_STATUS[1] not set", what));
endtask

initial begin : host_server
  forever begin
    wait (host_request);
    case (host_op)
      HOST_WRITE: host_reg_write(host_address, host_data);
      HOST_READ: host_reg_read(host_address, host_data);
      HOST_EXPECT: host_reg_expect(host_address, host_data, host_mask, host_what);
      HOST_TAKE_ERROR: host_take_error(host_data);
      HOST_SUBMIT: host_submit(host_data, host_error, host_cycles);
      HOST_SUBMIT_OK: host_submit_ok(host_data);
      HOST_POP: host_pop_completion(host_entry);
      HOST_WAIT_COMPLETION: host_wait_completion(host_timeout, host_entry);
      HOST_EXPECT_COMPLETION:
      host_expect_completion(host_timeout, host_number, host_opcode, host_source, host_status,
                             host_what);
      HOST_WAIT_IDLE: host_wait_idle(host_timeout);
      default: host_expect_reject(host_data, host_status, host_what);
    endcase
    host_request = 1'b0;
  end
end

// Resets
task automatic core_reset(input int unsigned cycles);
  rst_n <= 1'b0;
  wait_cycles(cycles);
  rst_n <= 1'b1;
endtask

// Wait for the core after reset by reading ID
task automatic wait_core_ready();
  logic [31:0] value;
  reg_read(REG_ID, value);
  check(value[31:16] == ID_MAGIC, $sformatf("ID reads 0x%08h after reset", value));
endtask

// Reset the TAP with TRST and then with TMS, as a JTAG host does at power-on
task automatic power_on();
  rst_n = 1'b0;
  tap.reset_trst(20, 0);
  tap.reset_tms();
  wait_cycles(10);
  core_reset(4);
  @(posedge clk);
  wait_core_ready();
endtask

// Groups of the configuration
function automatic int unsigned group_cost(input int unsigned group);
  int unsigned cost = 0;
  for (int index = 0; index < NUM_MEM; index++) begin
    if (MEM_TABLE[index].group == GROUP_W'(group)) cost += int'(MEM_TABLE[index].weight);
  end
  return cost;
endfunction

function automatic bit group_serial(input int unsigned group);
  for (int index = 0; index < NUM_MEM; index++) begin
    if (MEM_TABLE[index].group == GROUP_W'(group)) return MEM_TABLE[index].serial;
  end
  return 1'b0;
endfunction

function automatic logic [NUM_GROUP-1:0] group_bit(input int unsigned group);
  return NUM_GROUP'(1) << group;
endfunction

// First group of the table that is parallel, and first that is serial
function automatic int parallel_group();
  for (int group = 0; group < NUM_GROUP; group++) begin
    if (used_groups() [group] && !group_serial(group)) return group;
  end
  return -1;
endfunction

function automatic int serial_group();
  for (int group = 0; group < NUM_GROUP; group++) begin
    if (used_groups() [group] && group_serial(group)) return group;
  end
  return -1;
endfunction

function automatic int unused_group();
  for (int group = NUM_GROUP - 1; group >= 0; group--) begin
    if (!used_groups() [group]) return group;
  end
  return -1;
endfunction

// Microcode: element 0 is one pause, so a run lasts about pause_cycles whatever the memory
task automatic load_pause_program(input int unsigned pause_cycles);
  reg_write(REG_PAUSE, pause_cycles);
  reg_write(REG_UCODE, 32'(OP_PAUSE));
  reg_write(REG_UCODE + 12'h4, 32'h0);
  reg_write(REG_PROG_LEN, 32'd1);
endtask

function automatic logic [31:0] long_run_word(input int unsigned group);
  return run_word(group_bit(group), PROG_UCODE, 0, 1'b0);
endfunction

// Record a bad-command latency
function automatic void note_reject_cycles(input int unsigned cycles);
  if (cycles > bad_command_worst) bad_command_worst = cycles;
endfunction

// Memory with a column-mux factor of at most 2 in the parallel group with the smallest depth
function automatic int small_memory();
  int best = -1;
  int best_depth = MAX_DEPTH + 1;
  for (int index = 0; index < NUM_MEM; index++) begin
    if (MEM_TABLE[index].serial || MEM_TABLE[index].mux_log2 > 1) continue;
    if (group_depth(MEM_TABLE[index].group) < best_depth) begin
      best = index;
      best_depth = group_depth(MEM_TABLE[index].group);
    end
  end
  return best;
endfunction

function automatic int group_depth(input int unsigned group);
  int depth = 0;
  for (int index = 0; index < NUM_MEM; index++) begin
    if (MEM_TABLE[index].group == GROUP_W'(group) && int'(MEM_TABLE[index].depth) > depth) begin
      depth = int'(MEM_TABLE[index].depth);
    end
  end
  return depth;
endfunction

function automatic logic [2:0] verdict_of(input logic [31:0] verdicts[8], input int memory);
  return verdicts[memory/8][4*(memory%8)+:3];
endfunction

task automatic read_verdicts(output logic [31:0] verdicts[8]);
  for (int index = 0; index < 8; index++) begin
    reg_read(REG_VERDICT + APB_ADDR_W'(4 * index), verdicts[index]);
  end
endtask

// March C- cycles of a parallel group with some margin
function automatic int unsigned march_c_cycles(input int unsigned group);
  return 12 * group_depth(group) + 2000;
endfunction

// One stuck read bit on a small memory: fail flag set, verdict repairable with rl_bira and fail
// without it, the other memories of the group pass
task automatic check_flip_verdict();
  int memory;
  int unsigned group;
  logic [31:0] verdicts[8];
  logic [31:0] value;
  completion_t entry;
  memory = small_memory();
  if (memory < 0) return;
  group = int'(MEM_TABLE[memory].group);
  rdata_flip[memory] = DATA_W'(1) << 3;
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  wait_completion(march_c_cycles(group), entry);
  check(entry.status == ST_OK, $sformatf(
        "March C- on group %0d ended %s", group, status_name(entry.status)));
  rdata_flip[memory] = '0;
  read_verdicts(verdicts);
  reg_read(memory < 32 ? REG_FAIL_LO : REG_FAIL_HI, value);
  check(value[memory%32], $sformatf("FAIL flag of memory %0d clear", memory));
  check(mem_fail[memory], $sformatf("mem_fail[%0d] low", memory));
  for (int index = 0; index < NUM_MEM; index++) begin
    if (MEM_TABLE[index].group != GROUP_W'(group)) continue;
    if (index == memory) begin
      check(verdict_of(verdicts, index) == (BUILD_HAS_BIRA ? VERDICT_REPAIRABLE : VERDICT_FAIL),
            $sformatf("memory %0d with a stuck bit: verdict %0d", index, verdict_of(verdicts, index)
            ));
    end else begin
      check(verdict_of(verdicts, index) == VERDICT_PASS, $sformatf(
            "fault-free memory %0d: verdict %0d", index, verdict_of(verdicts, index)));
    end
    check(mem_verdict[index] == verdict_of(verdicts, index), $sformatf(
          "mem_verdict[%0d] %0d differs from VERDICT", index, mem_verdict[index]));
  end
  submit_ok(command_word(CMD_CLEAR_LOG));
  wait_idle(1000);
  reg_write(REG_CSTAT_POP, 32'h1);
endtask

// eFuse image with CRC
function automatic logic [31:0] crc32_word(input logic [31:0] crc, input logic [31:0] word);
  logic [31:0] value = crc;
  for (int byte_index = 0; byte_index < 4; byte_index++) begin
    value ^= {24'h0, word[8*byte_index+:8]};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
    end
  end
  return value;
endfunction

function automatic logic [31:0] fuse_entry_a(input repair_t repair);
  return {2'b00, repair.row1_en, repair.row1, repair.row0_en, repair.row0};
endfunction

function automatic logic [31:0] fuse_entry_b(input int memory, input repair_t repair);
  return {6'(memory), repair.col1_en, repair.col1, repair.col0_en, repair.col0};
endfunction

// One image entry: memory, spares and defective flags
typedef struct {
  int memory;
  repair_t spares;
  logic [3:0] flags;
} image_entry_t;

localparam logic [7:0] FUSE_VERSION_2 = 8'h02;

// CRC word closing the image words
function automatic logic [31:0] fuse_image_crc(input logic [31:0] words[$]);
  logic [31:0] crc = 32'hFFFF_FFFF;
  foreach (words[index]) crc = crc32_word(crc, words[index]);
  return ~crc;
endfunction

// Image words of version 1 or 2 with a good CRC. Version 1 leaves out the flags.
function automatic void fuse_image(input logic [7:0] version, input image_entry_t entries[$],
                                   ref logic [31:0] words[$]);
  words.delete();
  words.push_back({FUSE_MAGIC, version, 8'(entries.size())});
  foreach (entries[index]) begin
    words.push_back(fuse_entry_a(entries[index].spares));
    words.push_back(fuse_entry_b(entries[index].memory, entries[index].spares));
    if (version == FUSE_VERSION_2) words.push_back(32'(entries[index].flags));
  end
  words.push_back(fuse_image_crc(words));
endfunction

// Put image words into the fuse model, fill past them
task automatic fuse_write_image(input logic [31:0] words[$], input logic [31:0] fill = 32'h0);
  fuse.clear_image(fill);
  foreach (words[index]) fuse.image[index] = words[index];
endtask

// Write a version 1 image with one entry per listed memory into the fuse model
task automatic fuse_program(input int memories[$], input repair_t repairs[$]);
  image_entry_t entries[$];
  logic [31:0] words[$];
  foreach (memories[index]) entries.push_back('{memories[index], repairs[index], 4'h0});
  fuse_image(FUSE_VERSION, entries, words);
  fuse_write_image(words);
endtask

// Register map
typedef enum int {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_WO,
  ACCESS_WC,
  ACCESS_W1C
} access_e;

typedef struct {
  logic [APB_ADDR_W-1:0] offset;
  string name;
  access_e access;
  logic [31:0] reset_value;
  logic [31:0] writable;
  bit locked;
} register_t;

localparam logic [31:0] ID_RESET = {
  ID_MAGIC, ID_VERSION, 5'b0, BUILD_HAS_TAP, BUILD_HAS_SERIAL, BUILD_HAS_BIRA
};
localparam logic [31:0] BUILD_RESET = {
  2'b0,
  6'(DEFAULT_UCODE_DEPTH),
  1'b0,
  7'(DEFAULT_FIFO_DEPTH),
  4'b0,
  4'(DEFAULT_NUM_SLOT),
  1'b0,
  7'(NUM_MEM)
};

register_t register_map[$];

function automatic logic [31:0] lane_reset(input int index);
  return {20'b0, 4'(MEM_TABLE[index].weight), 3'b0, 1'b1, 4'(MEM_TABLE[index].group)};
endfunction

function automatic void add_register(input logic [APB_ADDR_W-1:0] offset, input string name,
                                     input access_e access, input logic [31:0] reset_value,
                                     input logic [31:0] writable, input bit locked);
  register_t entry;
  entry.offset = offset;
  entry.name = name;
  entry.access = access;
  entry.reset_value = reset_value;
  entry.writable = writable;
  entry.locked = locked;
  register_map.push_back(entry);
endfunction

// Every mapped register of the built sizes
function automatic void build_register_map();
  register_map.delete();
  add_register(REG_ID, "ID", ACCESS_RO, ID_RESET, 0, 0);
  add_register(REG_BUILD, "BUILD", ACCESS_RO, BUILD_RESET, 0, 0);
  add_register(REG_CTRL, "CTRL", ACCESS_RW, 0, 32'h1, 0);
  add_register(REG_CMD, "CMD", ACCESS_WO, 0, 0, 0);
  add_register(REG_ABORT, "ABORT", ACCESS_WO, 0, 0, 0);
  add_register(REG_STATUS, "STATUS", ACCESS_RO, 0, 0, 0);
  add_register(REG_CSTAT, "CSTAT", ACCESS_RO, 0, 0, 0);
  add_register(REG_CSTAT_POP, "CSTAT_POP", ACCESS_WO, 0, 0, 0);
  add_register(REG_ERROR, "ERROR", ACCESS_WC, 0, 0, 0);
  add_register(REG_IRQ_STATUS, "IRQ_STATUS", ACCESS_W1C, 0, 0, 0);
  add_register(REG_IRQ_ENABLE, "IRQ_ENABLE", ACCESS_RW, 0, 32'h7, 0);
  add_register(REG_BUDGET, "BUDGET", ACCESS_RW, 32'h3FF, 32'h3FF, 1);
  add_register(REG_WATCHDOG, "WATCHDOG", ACCESS_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1);
  add_register(REG_HOLD_TIMEOUT, "HOLD_TIMEOUT", ACCESS_RW, 32'h400, 32'hFFFF, 1);
  add_register(REG_PAUSE, "PAUSE", ACCESS_RW, 32'd16, 32'hFF_FFFF, 1);
  add_register(REG_PROG_LEN, "PROG_LEN", ACCESS_RW, 32'd1, 32'h3F, 1);
  add_register(REG_LOG_COUNT, "LOG_COUNT", ACCESS_RO, 0, 0, 0);
  add_register(REG_DROP_COUNT, "DROP_COUNT", ACCESS_RO, 0, 0, 0);
  add_register(REG_LOG_POP, "LOG_POP", ACCESS_WO, 0, 0, 0);
  add_register(REG_LOG_LO, "LOG_LO", ACCESS_RO, 0, 0, 0);
  add_register(REG_LOG_HI, "LOG_HI", ACCESS_RO, 0, 0, 0);
  add_register(REG_LOG_VALID, "LOG_VALID", ACCESS_RO, 0, 0, 0);
  add_register(REG_FAIL_LO, "FAIL_LO", ACCESS_RO, 0, 0, 0);
  add_register(REG_FAIL_HI, "FAIL_HI", ACCESS_RO, 0, 0, 0);
  add_register(REG_TESTED_LO, "TESTED_LO", ACCESS_RO, 0, 0, 0);
  add_register(REG_TESTED_HI, "TESTED_HI", ACCESS_RO, 0, 0, 0);
  for (int index = 0; index < 8; index++) begin
    add_register(REG_VERDICT + APB_ADDR_W'(4 * index), $sformatf("VERDICT[%0d]", index), ACCESS_RO,
                 0, 0, 0);
  end
  add_register(REG_REPAIR_SEL, "REPAIR_SEL", ACCESS_RW, 0, 32'h3F, 0);
  add_register(REG_REPAIR_LO, "REPAIR_LO", ACCESS_RO, 0, 0, 0);
  add_register(REG_REPAIR_HI, "REPAIR_HI", ACCESS_RO, 0, 0, 0);
  add_register(REG_FUSE_STATUS, "FUSE_STATUS", ACCESS_RO, 0, 0, 0);
  add_register(REG_IMAGE_INDEX, "IMAGE_INDEX", ACCESS_RW, 0, 32'hFF, 0);
  add_register(REG_IMAGE_DATA, "IMAGE_DATA", ACCESS_RO, 0, 0, 0);
  add_register(REG_IMAGE_LEN, "IMAGE_LEN", ACCESS_RO, 0, 0, 0);
  add_register(12'h0DC, "SPARE_DEFECT", ACCESS_RO, 0, 0, 0);
  for (int index = 0; index < NUM_MEM; index++) begin
    add_register(REG_LANE + APB_ADDR_W'(4 * index), $sformatf("LANE[%0d]", index), ACCESS_RW,
                 lane_reset(index), 32'hF1F, 1);
  end
  for (int index = 0; index < DEFAULT_UCODE_DEPTH; index++) begin
    add_register(REG_UCODE + APB_ADDR_W'(8 * index), $sformatf("UCODE_OPS[%0d]", index), ACCESS_RW,
                 0, 32'hFFFF_FFFF, 1);
    add_register(REG_UCODE + APB_ADDR_W'(8 * index + 4), $sformatf("UCODE_CTL[%0d]", index),
                 ACCESS_RW, 0, 32'h7FF, 1);
  end
endfunction

task automatic check_reset_values(input string when);
  logic [31:0] value;
  int unsigned mismatches = 0;
  foreach (register_map[index]) begin
    reg_read(register_map[index].offset, value);
    if (value != register_map[index].reset_value) begin
      mismatches++;
      check(1'b0, $sformatf(
            "%s: %s reads 0x%08h, reset value 0x%08h",
            when,
            register_map[index].name,
            value,
            register_map[index].reset_value
            ));
    end
  end
  note($sformatf(
       "%s: %0d registers read, %0d differ from reset", when, register_map.size(), mismatches));
endtask

// Outputs that must be idle after reset
task automatic check_idle_outputs(input string when);
  check(!busy && !irq && !done, $sformatf("%s: busy %0b irq %0b done %0b", when, busy, irq, done));
  check(mem_fail == '0 && mem_verdict == '0, $sformatf("%s: mem_fail or mem_verdict set", when));
  check(!rec_valid && !fuse_req && !repair_busy, $sformatf(
        "%s: rec_valid %0b fuse_req %0b repair_busy %0b", when, rec_valid, fuse_req, repair_busy));
  check(sram_spare_row_en == '0 && sram_spare_col_en == '0, $sformatf(
        "%s: spare enabled after reset", when));
endtask

// Build fields of the block
task automatic read_build(output int slots, output int log_depth);
  logic [31:0] value;
  reg_read(REG_BUILD, value);
  slots = int'(value[11:8]);
  log_depth = int'(value[22:16]);
endtask

// TAP register access that must succeed
task automatic tap_write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data);
  bit error;
  bit completed;
  tap.reg_write(address, data, error, completed);
  check(completed, $sformatf("TAP write 0x%03h never completed", address));
  check(!error, $sformatf("TAP write 0x%03h = 0x%08h rejected", address, data));
endtask

task automatic tap_read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data);
  bit error;
  bit completed;
  tap.reg_read(address, data, error, completed);
  check(completed, $sformatf("TAP read 0x%03h never completed", address));
  check(!error, $sformatf("TAP read 0x%03h rejected", address));
endtask

localparam logic [31:0] OPS_W0 = 32'(OP_W0);

// Legal one-element program on element 0, other elements as given
task automatic load_element(input int element, input logic [31:0] ops, input logic [31:0] control);
  reg_write(REG_UCODE + APB_ADDR_W'(8 * element), ops);
  reg_write(REG_UCODE + APB_ADDR_W'(8 * element + 4), control);
endtask

// Hand-made image words with a fresh CRC, written into the fuse model
task automatic fuse_write_words(input logic [31:0] words[$]);
  words.push_back(fuse_image_crc(words));
  fuse_write_image(words);
endtask

task automatic expect_fuse_load(input logic [7:0] status, input string what);
  completion_t entry;
  submit_ok(command_word(CMD_FUSE_LOAD));
  wait_completion(20000, entry);
  check(entry.status == status, $sformatf(
        "%s: FUSE_LOAD ended %s, expected %s", what, status_name(entry.status), status_name(status)
        ));
  reg_expect(REG_FUSE_STATUS, status == ST_OK, 32'hFFFF_FFFF, what);
endtask

// Active repair word of one memory
task automatic gap_read_repair(input int memory, output repair_t repair);
  logic [31:0] low;
  logic [31:0] high;
  reg_write(REG_REPAIR_SEL, 32'(memory));
  reg_read(REG_REPAIR_LO, low);
  reg_read(REG_REPAIR_HI, high);
  repair = REPAIR_W'({high, low});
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

// Unmapped register offset
localparam logic [APB_ADDR_W-1:0] GAP_UNMAPPED = 12'h04C;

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
