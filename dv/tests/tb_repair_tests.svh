// Fuse image, repair chain and power-on merge tests

task automatic test_fuse_load();
  logic [31:0] words[$];
  repair_t repair;
  int unsigned reads;
  longint unsigned start;
  int memory = NUM_MEM - 1;
  int rows;
  int columns;
  rows = int'(MEM_TABLE[memory].depth >> MEM_TABLE[memory].mux_log2);
  columns = int'(MEM_TABLE[memory].width) << MEM_TABLE[memory].mux_log2;
  repair = '0;
  repair.row1_en = 1'b1;
  repair.row1 = ADDR_W'(rows - 1);
  repair.col0_en = 1'b1;
  repair.col0 = PHYS_COL_W'(columns - 1);

  // A good image is read up to its CRC and no further
  words = '{{FUSE_MAGIC, FUSE_VERSION, 8'd1}, fuse_entry_a(repair), fuse_entry_b(memory, repair)};
  fuse_write_words(words);
  fuse.image[4] = 32'hDEAD_BEEF;
  reads = fuse.read_count;
  expect_fuse_load(ST_OK, "good image");
  check(fuse.read_count - reads == 4, $sformatf(
        "good image: %0d words read, expected 4", fuse.read_count - reads));

  // CRC, header and range errors
  fuse.image[1] ^= 32'h0000_0100;
  expect_fuse_load(ST_FUSE_CRC, "one bit flipped");
  fuse_write_words('{{16'hF05F, FUSE_VERSION, 8'd0}});
  expect_fuse_load(ST_FUSE_HEADER, "wrong magic");
  fuse_write_words('{{FUSE_MAGIC, 8'h03, 8'd0}});
  expect_fuse_load(ST_FUSE_HEADER, "wrong version");
  fuse_write_words('{{FUSE_MAGIC, FUSE_VERSION, 8'(NUM_MEM + 1)}});
  expect_fuse_load(ST_FUSE_HEADER, "too many entries");
  words = '{{FUSE_MAGIC, FUSE_VERSION, 8'd1}, fuse_entry_a(repair), fuse_entry_b(NUM_MEM, repair)};
  if (NUM_MEM < 64) begin
    fuse_write_words(words);
    expect_fuse_load(ST_FUSE_RANGE, "memory number past NUM_MEM");
  end
  repair.row1 = ADDR_W'(rows);
  words = '{{FUSE_MAGIC, FUSE_VERSION, 8'd1}, fuse_entry_a(repair), fuse_entry_b(memory, repair)};
  fuse_write_words(words);
  expect_fuse_load(ST_FUSE_RANGE, "row past the row count");
  repair.row1_en = 1'b0;
  words = '{{FUSE_MAGIC, FUSE_VERSION, 8'd1}, fuse_entry_a(repair), fuse_entry_b(memory, repair)};
  fuse_write_words(words);
  expect_fuse_load(ST_OK, "disabled row past the row count");
  repair.col0 = PHYS_COL_W'(columns);
  words = '{{FUSE_MAGIC, FUSE_VERSION, 8'd1}, fuse_entry_a(repair), fuse_entry_b(memory, repair)};
  fuse_write_words(words);
  expect_fuse_load(ST_FUSE_RANGE, "column past width x mux");

  // A slow acknowledge is waited for, a missing one times out
  fuse_write_words('{{FUSE_MAGIC, FUSE_VERSION, 8'd0}});
  fuse.ack_latency = 200;
  expect_fuse_load(ST_OK, "acknowledge after 200 cycles");
  fuse.never_ack = 1'b1;
  submit_ok(command_word(CMD_FUSE_LOAD));
  start = cycle;
  wait_idle(5000);
  note($sformatf("missing acknowledge ended the load after %0d cycles", cycle - start));
  check(cycle - start <= 256 + 64, $sformatf("missing acknowledge took %0d cycles", cycle - start));
  fuse.never_ack   = 1'b0;
  fuse.ack_latency = 2;
  expect_completion(100, NUM_MEM < 64 ? 10 : 9, CMD_FUSE_LOAD, SRC_APB, ST_FUSE_NO_ACK,
                    "missing acknowledge");
  reg_expect(REG_FUSE_STATUS, 32'h0, 32'hFFFF_FFFF, "FUSE_STATUS after a missing acknowledge");
  check(fuse.protocol_errors == 0, "fuse address changed while a request was pending");
endtask

// Apply without a fuse image, and a repair chain fault found by the verify pass
task automatic test_apply_status();
  completion_t entry;
  repair_t repair;
  int memories[$];
  repair_t repairs[$];
  int memory;
  memory = NUM_MEM - 1;
  repair = '0;
  repair.row0_en = 1'b1;
  repair.row0 = ADDR_W'(1);
  memories.push_back(memory);
  repairs.push_back(repair);

  // Fuse-only apply with no image loaded since reset
  submit_ok(command_word(CMD_REPAIR_APPLY));
  wait_completion(50000, entry);
  check(entry.valid && entry.status == ST_NO_FUSE_IMAGE, $sformatf(
        "apply without an image ended %s", status_name(entry.status)));
  check(sram_spare_row_en == '0 && sram_spare_col_en == '0,
        "spare enabled by an apply without an image");

  // The same after a load that failed its CRC
  fuse_program(memories, repairs);
  fuse.image[1] ^= 32'h0000_0010;
  expect_fuse_load(ST_FUSE_CRC, "image with a flipped bit");
  submit_ok(command_word(CMD_REPAIR_APPLY));
  wait_completion(50000, entry);
  check(entry.valid && entry.status == ST_NO_FUSE_IMAGE, $sformatf(
        "apply after a failed load ended %s", status_name(entry.status)));
  check(sram_spare_row_en == '0 && sram_spare_col_en == '0,
        "spare enabled by an apply after a failed load");

  // A chain stage stuck at 1 is found on the way back
  // The synthesized netlist has no such probe, so the netlist build leaves this step out.
`ifndef RL_NETLIST
  fuse_program(memories, repairs);
  expect_fuse_load(ST_OK, "good image");
  force dut.g_collar[0].u_collar.u_repair.chain_out = 1'b1;
  submit_ok(command_word(CMD_REPAIR_APPLY));
  wait_completion(50000, entry);
  release dut.g_collar[0].u_collar.u_repair.chain_out;
  check(entry.valid && entry.status == ST_VERIFY_FAIL, $sformatf(
        "apply through a stuck chain stage ended %s", status_name(entry.status)));
`endif

  // A clean apply afterwards enables the fuse repair
  submit_ok(command_word(CMD_REPAIR_APPLY));
  wait_completion(50000, entry);
  check(entry.valid && entry.status == ST_OK, $sformatf(
        "apply after the chain fault ended %s", status_name(entry.status)));
  check(sram_spare_row_en[memory] == 2'b01 && sram_spare_row[memory][0] == ADDR_W'(1), $sformatf(
        "memory %0d spare rows %02b after the apply", memory, sram_spare_row_en[memory]));
endtask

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
        "%s: record opcode %0d status %s, expected opcode %0d status %s",
        what,
        entry.opcode,
        status_name(
            entry.status
        ),
        opcode,
        status_name(
            status
        )
        ));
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
  check(
      repair_busy_cycles == start_count, $sformatf(
      "repair_busy high for %0d of 100 idle cycles after power-on", repair_busy_cycles - start_count
      ));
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
        "repair_busy high for %0d cycles of the apply, the chain holds %0d bits",
        shifting,
        NUM_MEM * REPAIR_W
        ));
  check(shifting <= apply_bound + 16, $sformatf(
        "repair_busy high for %0d cycles of the apply, more than the apply takes (%0d)",
        shifting,
        apply_bound
        ));

  // Check the idle level after the apply
  start_count = repair_busy_cycles;
  wait_cycles(100);
  check(repair_busy_cycles == start_count && !repair_busy,
        "repair_busy high after the apply ended");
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
        "memory %0d after the first image: word 0x%014h, expected 0x%014h", first, word, 64'(repair)
        ));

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
  check(
      word == 64'(repair), $sformatf(
      "memory %0d after the second image: word 0x%014h, expected 0x%014h", second, word, 64'(repair)
      ));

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

// The last power-on step merges the analysis of its run into the applied repairs. With a
// blank fuse image, the only repair after the sequence is the one for the injected fault.
task automatic test_autostart_merge();
  completion_t entry;
  logic [31:0] verdicts[8];
  longint unsigned limit;
  int memory;
  cmd_opcode_e steps[4] = '{CMD_FUSE_LOAD, CMD_REPAIR_APPLY, CMD_RUN, CMD_REPAIR_APPLY};
  if (!BUILD_HAS_BIRA) return;
  model_setup();
  memory = small_memory();
  fuse.blank();
  model_stuck(memory, 1 + $urandom_range(MEM_TABLE[memory].depth - 2), $urandom_range(
              MEM_TABLE[memory].width - 1), 1'($urandom));

  // Power on with autostart
  note($sformatf("power-on sequence with a stuck cell in memory %0d", memory));
  autostart = 1'b1;
  core_reset(4);
  limit = cycle + 3000000;
  while (!done && cycle < limit) wait_cycles(1000);
  autostart = 1'b0;
  check(done, "power-on sequence did not finish");

  // Check the four step records
  for (int index = 0; index < 4; index++) begin
    pop_completion(entry);
    check(entry.valid && entry.source == SRC_AUTO && entry.opcode == steps[index], $sformatf(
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
  check(entry.status == ST_OK, $sformatf("merging apply ended %s", status_name(entry.status)));

  // Check the verdict and the spares at the pins
  read_verdicts(verdicts);
  check(verdict_of(verdicts, memory) == VERDICT_REPAIRABLE, $sformatf(
        "memory %0d verdict %0d after the power-on sequence", memory, verdict_of(verdicts, memory)
        ));
  check((sram_spare_row_en[memory] != '0) || (sram_spare_col_en[memory] != '0), $sformatf(
        "memory %0d has no spare enabled after the merging apply", memory));
  for (int m = 0; m < NUM_MEM; m++) begin
    if (m == memory) continue;
    check(sram_spare_row_en[m] == '0 && sram_spare_col_en[m] == '0, $sformatf(
          "fault-free memory %0d has a spare enabled (rows %02b columns %02b)",
          m,
          sram_spare_row_en[m],
          sram_spare_col_en[m]
          ));
  end
  tb_fault_pkg::fault_clear();
endtask

// Dispatch, one process per test
initial begin : run_fuse_load
  wait (dispatch_ready);
  if (test_name == "fuse_load") begin
    dispatch_count++;
    test_fuse_load();
    dispatch_done = 1'b1;
  end
end

initial begin : run_apply_status
  wait (dispatch_ready);
  if (test_name == "apply_status") begin
    dispatch_count++;
    test_apply_status();
    dispatch_done = 1'b1;
  end
end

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

initial begin : run_autostart_merge
  wait (dispatch_ready);
  if (test_name == "autostart_merge") begin
    dispatch_count++;
    test_autostart_merge();
    dispatch_done = 1'b1;
  end
end
