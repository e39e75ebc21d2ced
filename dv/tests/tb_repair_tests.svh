// Repair chain level, repair aborts and fuse entries across loads

// Cycles with the repair chain shifting
int unsigned repair_busy_cycles = 0;

always @(posedge clk) begin
  if (repair_busy) repair_busy_cycles <= repair_busy_cycles + 1;
end

// Wait for one completion record and check its opcode and status
task automatic repair_expect(input cmd_opcode_e opcode, input logic [7:0] status,
                             input string what);
  completion_t entry;
  wait_completion(20000, entry);
  check(entry.valid && entry.opcode == opcode && entry.status == status, $sformatf(
        "%s: record opcode %0d status %s, expected opcode %0d status %s", what, entry.opcode,
        status_name(entry.status), opcode, status_name(status)));
endtask

// Read the applied repair word of one memory
task automatic repair_word_of(input int memory, output logic [63:0] word);
  logic [31:0] low;
  logic [31:0] high;
  reg_write(REG_REPAIR_SEL, 32'(memory));
  wait_cycles(2);
  reg_read(REG_REPAIR_LO, low);
  reg_read(REG_REPAIR_HI, high);
  word = {high, low};
endtask

// repair_busy: low while idle and during a fuse load, high while the chain shifts
task automatic test_repair_busy();
  int unsigned start_count;
  int unsigned shifting;
  int unsigned apply_bound;
  int memories[$];
  repair_t repairs[$];
  apply_bound = 2 * NUM_MEM * REPAIR_W + NUM_MEM + 10;

  // Check the idle level after power-on
  start_count = repair_busy_cycles;
  wait_cycles(100);
  check(repair_busy_cycles == start_count, $sformatf(
        "repair_busy high for %0d of 100 idle cycles after power-on", repair_busy_cycles - start_count));
  check(!repair_busy, "repair_busy high with the block idle");

  // Load an image with no entries, which shifts nothing
  fuse_program(memories, repairs);
  start_count = repair_busy_cycles;
  submit_ok(command_word(CMD_FUSE_LOAD));
  repair_expect(CMD_FUSE_LOAD, ST_OK, "fuse load");
  check(repair_busy_cycles == start_count, $sformatf(
        "repair_busy high for %0d cycles of a fuse load", repair_busy_cycles - start_count));

  // Apply it: every word goes through the chain at least once
  start_count = repair_busy_cycles;
  submit_ok(command_word(CMD_REPAIR_APPLY));
  repair_expect(CMD_REPAIR_APPLY, ST_OK, "apply");
  shifting = repair_busy_cycles - start_count;
  note($sformatf("repair_busy high for %0d cycles of the apply", shifting));
  check(shifting >= NUM_MEM * REPAIR_W, $sformatf(
        "repair_busy high for %0d cycles of the apply, the chain holds %0d bits", shifting,
        NUM_MEM * REPAIR_W));
  check(shifting <= apply_bound + 16, $sformatf(
        "repair_busy high for %0d cycles of the apply, more than the apply takes (%0d)", shifting,
        apply_bound));

  // Check the idle level after the apply
  start_count = repair_busy_cycles;
  wait_cycles(100);
  check(repair_busy_cycles == start_count && !repair_busy, "repair_busy high after the apply ended");
endtask

// ABORT during FUSE_LOAD and REPAIR_APPLY posts ABORTED, and the next commands run
task automatic test_repair_abort();
  int memories[$];
  repair_t repairs[$];

  // Stop a fuse load that waits for a slow acknowledge
  fuse_program(memories, repairs);
  fuse.ack_latency = 200;
  submit_ok(command_word(CMD_FUSE_LOAD));
  wait_cycles(60);
  reg_write(REG_ABORT, 32'h1);
  repair_expect(CMD_FUSE_LOAD, ST_ABORTED, "aborted fuse load");
  wait_cycles(400);
  fuse.ack_latency = 2;
  submit_ok(command_word(CMD_FUSE_LOAD));
  repair_expect(CMD_FUSE_LOAD, ST_OK, "fuse load after the abort");

  // Stop an apply while the chain shifts
  submit_ok(command_word(CMD_REPAIR_APPLY));
  wait (repair_busy);
  wait_cycles(20);
  reg_write(REG_ABORT, 32'h1);
  repair_expect(CMD_REPAIR_APPLY, ST_ABORTED, "aborted apply");
  reg_expect(REG_STATUS, 32'h0, 32'h1F, "STATUS after the aborted apply");

  // Apply again in full
  submit_ok(command_word(CMD_REPAIR_APPLY));
  repair_expect(CMD_REPAIR_APPLY, ST_OK, "apply after the abort");
  check(!busy, "busy high after the last apply");
endtask

// A fuse load names only the memories of its own image
task automatic test_repair_fuse_names();
  int first;
  int second;
  repair_t repair;
  logic [63:0] word;
  int memories[$];
  repair_t repairs[$];
  first = NUM_MEM - 1;
  second = 0;
  repair = '0;
  repair.row0_en = 1'b1;
  repair.row0 = ADDR_W'((MEM_TABLE[first].depth >> MEM_TABLE[first].mux_log2) - 1);
  repair.col0_en = 1'b1;
  repair.col0 = PHYS_COL_W'(1);

  // Load and apply an image for the first memory
  memories.push_back(first);
  repairs.push_back(repair);
  fuse_program(memories, repairs);
  submit_ok(command_word(CMD_FUSE_LOAD));
  repair_expect(CMD_FUSE_LOAD, ST_OK, "first image load");
  submit_ok(command_word(CMD_REPAIR_APPLY));
  repair_expect(CMD_REPAIR_APPLY, ST_OK, "first image apply");
  repair_word_of(first, word);
  check(word == 64'(repair), $sformatf(
        "memory %0d after the first image: word 0x%014h, expected 0x%014h", first, word,
        64'(repair)));

  // Load and apply an image for another memory only
  repair = '0;
  repair.row1_en = 1'b1;
  repair.row1 = ADDR_W'(0);
  memories = '{second};
  repairs = '{repair};
  fuse_program(memories, repairs);
  submit_ok(command_word(CMD_FUSE_LOAD));
  repair_expect(CMD_FUSE_LOAD, ST_OK, "second image load");
  submit_ok(command_word(CMD_REPAIR_APPLY));
  repair_expect(CMD_REPAIR_APPLY, ST_OK, "second image apply");
  repair_word_of(first, word);
  check(word == 64'h0, $sformatf(
        "memory %0d not in the second image: word 0x%014h, expected none", first, word));
  repair_word_of(second, word);
  check(word == 64'(repair), $sformatf(
        "memory %0d after the second image: word 0x%014h, expected 0x%014h", second, word,
        64'(repair)));

  // An image with no entries clears every word
  memories.delete();
  repairs.delete();
  fuse_program(memories, repairs);
  submit_ok(command_word(CMD_FUSE_LOAD));
  repair_expect(CMD_FUSE_LOAD, ST_OK, "empty image load");
  submit_ok(command_word(CMD_REPAIR_APPLY));
  repair_expect(CMD_REPAIR_APPLY, ST_OK, "empty image apply");
  for (int memory = 0; memory < NUM_MEM; memory++) begin
    repair_word_of(memory, word);
    check(word == 64'h0, $sformatf(
          "memory %0d after an empty image: word 0x%014h, expected none", memory, word));
  end
endtask

// Dispatch, one process per test
initial begin : run_repair_busy
  wait (dispatch_ready);
  if (test_name == "repair_busy") begin
    dispatch_count++;
    test_repair_busy();
    dispatch_done = 1'b1;
  end
end

initial begin : run_repair_abort
  wait (dispatch_ready);
  if (test_name == "repair_abort") begin
    dispatch_count++;
    test_repair_abort();
    dispatch_done = 1'b1;
  end
end

initial begin : run_repair_fuse_names
  wait (dispatch_ready);
  if (test_name == "repair_fuse_names") begin
    dispatch_count++;
    test_repair_fuse_names();
    dispatch_done = 1'b1;
  end
end
