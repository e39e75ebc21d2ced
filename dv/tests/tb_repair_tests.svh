// Fuse image, repair chain and power-on merge tests

task automatic test_fuse_load();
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
  fuse_program('{memory}, '{repair});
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
  if (NUM_MEM < 64) begin
    fuse_program('{NUM_MEM}, '{repair});
    expect_fuse_load(ST_FUSE_RANGE, "memory number past NUM_MEM");
  end
  repair.row1 = ADDR_W'(rows);
  fuse_program('{memory}, '{repair});
  expect_fuse_load(ST_FUSE_RANGE, "row past the row count");
  repair.row1_en = 1'b0;
  fuse_program('{memory}, '{repair});
  expect_fuse_load(ST_OK, "disabled row past the row count");
  repair.col0 = PHYS_COL_W'(columns);
  fuse_program('{memory}, '{repair});
  expect_fuse_load(ST_FUSE_RANGE, "column past width x mux");

  // A slow acknowledge is waited for, a missing one times out
  fuse_program('{}, '{});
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

// A fuse load that fails, then a run whose failures the analysis repairs and a merged apply.
// Neither the failed image nor the good image loaded before it may reach a collar.

typedef enum int {
  BAD_IMAGE_CRC,
  BAD_IMAGE_HEADER
} bad_image_e;

function automatic int crc_merge_rows(input int memory);
  return int'(MEM_TABLE[memory].depth >> MEM_TABLE[memory].mux_log2);
endfunction

function automatic int crc_merge_columns(input int memory);
  return int'(MEM_TABLE[memory].width) << MEM_TABLE[memory].mux_log2;
endfunction

// Memory with 8 rows and 8 columns in a group of parallel memories
function automatic int crc_merge_memory();
  for (int index = 0; index < NUM_MEM; index++) begin
    bit serial_group;
    serial_group = 1'b0;
    for (int m = 0; m < NUM_MEM; m++) begin
      if (MEM_TABLE[m].group == MEM_TABLE[index].group && MEM_TABLE[m].serial) serial_group = 1;
    end
    if (serial_group || crc_merge_rows(index) < 8 || crc_merge_columns(index) < 8) continue;
    return index;
  end
  return -1;
endfunction

// Draw a line below limit that used does not hold
function automatic int crc_merge_draw(input int limit, ref int used[$]);
  int value;
  do value = $urandom_range(limit - 1); while (tb_model_pkg::holds(used, value));
  used.push_back(value);
  return value;
endfunction

function automatic image_entry_t crc_merge_entry(input int memory, input int row, input int column,
                                                 input logic [3:0] flags);
  image_entry_t entry;
  entry.memory = memory;
  entry.spares = '0;
  entry.flags  = flags;
  if (row >= 0) begin
    entry.spares.row0_en = 1'b1;
    entry.spares.row0 = ADDR_W'(row);
  end
  if (column >= 0) begin
    entry.spares.col0_en = 1'b1;
    entry.spares.col0 = PHYS_COL_W'(column);
  end
  return entry;
endfunction

function automatic bit crc_merge_same(input logic [31:0] first[$], input logic [31:0] second[$]);
  if (first.size() != second.size()) return 1'b0;
  foreach (first[i]) if (first[i] != second[i]) return 1'b0;
  return 1'b1;
endfunction

function automatic void crc_merge_stuck(input int memory, input int row, input int column,
                                        input bit value);
  int mux_log2;
  mux_log2 = int'(MEM_TABLE[memory].mux_log2);
  model_stuck(memory, (row << mux_log2) | (column & ((1 << mux_log2) - 1)), column >> mux_log2,
              value);
endfunction

// FUSE_LOAD against the model: status, FUSE_STATUS and the number of words read
task automatic crc_merge_load(input logic [31:0] words[$], input string what, output int status);
  completion_t entry;
  int unsigned reads;
  int expected_reads;
  fuse_write_image(words);
  status = model_ref.load_fuse(words);
  expected_reads = status == tb_model_pkg::STATUS_FUSE_HEADER ? 1 : words.size();
  reads = fuse.read_count;
  submit_ok(command_word(CMD_FUSE_LOAD));
  wait_completion(20000, entry);
  note($sformatf(
       "%s: FUSE_LOAD ended %s, model %s, %0d words read",
       what,
       status_name(
           entry.status
       ),
       status_name(
           status
       ),
       fuse.read_count - reads
       ));
  check(entry.valid && entry.opcode == int'(CMD_FUSE_LOAD) && entry.status == status, $sformatf(
        "%s: record opcode %0d %s, model %s",
        what,
        entry.opcode,
        status_name(
            entry.status
        ),
        status_name(
            status
        )
        ));
  check(fuse.read_count - reads == expected_reads, $sformatf(
        "%s: %0d fuse words read, expected %0d", what, fuse.read_count - reads, expected_reads));
  reg_expect(REG_FUSE_STATUS, 32'(status == tb_model_pkg::STATUS_OK), 32'hFFFF_FFFF, what);
endtask

// REPAIR_APPLY against the model's status
task automatic crc_merge_apply(input bit merge, input string what);
  completion_t entry;
  int status;
  status = model_ref.apply_repairs(merge);
  submit_ok(merge ? 32'(CMD_REPAIR_APPLY) | 32'h10 : command_word(CMD_REPAIR_APPLY));
  wait_completion(50000, entry);
  note($sformatf(
       "%s: REPAIR_APPLY ended %s, model %s", what, status_name(entry.status), status_name(status)
       ));
  check(entry.valid && entry.opcode == int'(CMD_REPAIR_APPLY) && entry.status == status, $sformatf(
        "%s: record opcode %0d %s, model %s",
        what,
        entry.opcode,
        status_name(
            entry.status
        ),
        status_name(
            status
        )
        ));
endtask

// Active words, spare pins and flags of every memory against the model. After a merge a
// memory that the last run analysed may carry another cover of the same cells.
task automatic crc_merge_check_words(input string what, input bit merged);
  repair_t seen;
  tb_model_pkg::spare_word_t word;
  logic [31:0] flags;
  bit alternative;
  bit same;
  for (int m = 0; m < NUM_MEM; m++) begin
    gap_read_repair(m, seen);
    word = tb_model_pkg::spare_word_unpack(56'(seen));
    alternative = 1'b0;
    if (merged && model_ref.analysed[m]) begin
      same = model_ref.repair_matches(m, word, model_ref.active[m], alternative);
    end else begin
      same = tb_model_pkg::same_lines(word, model_ref.active[m]);
    end
    check(same, $sformatf(
          "%s: memory %0d has%s, model%s",
          what,
          m,
          tb_model_pkg::spare_text(
              word
          ),
          tb_model_pkg::spare_text(
              model_ref.active[m]
          )
          ));
    if (alternative) note($sformatf("%s: memory %0d takes another cover of its cells", what, m));
    check(gap_pins_match(m, seen), $sformatf(
          "%s: spare pins of memory %0d differ from REPAIR", what, m));
    reg_read(REG_SPARE_DEFECT, flags);
    check(flags == 32'(model_ref.defect_flags(m)), $sformatf(
          "%s: SPARE_DEFECT of memory %0d reads 0x%0h, model 0x%0h",
          what,
          m,
          flags,
          model_ref.defect_flags(
              m
          )
          ));
    if (same) model_ref.active[m] = word;
  end
endtask

// Read the merged image: version 2, one entry per memory with a spare or a flag, in memory
// order, each as REPAIR shows it with the model's flags, and a good CRC
task automatic crc_merge_check_image(input string what, output logic [31:0] words[$]);
  logic [31:0] value;
  logic [31:0] body[$];
  logic [31:0] mask_a;
  logic [31:0] mask_b;
  repair_t seen;
  repair_t spares[$];
  int memories[$];
  int length;
  words.delete();
  reg_read(REG_IMAGE_LEN, value);
  length = int'(value[7:0]);
  for (int index = 0; index <= length; index++) begin
    reg_write(REG_IMAGE_INDEX, 32'(index));
    reg_read(REG_IMAGE_DATA, value);
    if (index < length) words.push_back(value);
    else check(value == 0, $sformatf("%s: IMAGE_DATA past IMAGE_LEN reads 0x%08h", what, value));
  end

  // Collect the memories that the image must name
  for (int m = 0; m < NUM_MEM; m++) begin
    gap_read_repair(m, seen);
    if (seen.row0_en || seen.row1_en || seen.col0_en || seen.col1_en || model_ref.defect_flags(
            m
        ) != 0) begin
      memories.push_back(m);
      spares.push_back(seen);
    end
  end
  note($sformatf("%s: merged image of %0d words names memories %p", what, length, memories));
  check(length == 3 * memories.size() + 2, $sformatf(
        "%s: merged image of %0d words, expected %0d", what, length, 3 * memories.size() + 2));
  if (length != 3 * memories.size() + 2) return;
  check(words[0] == {FUSE_MAGIC, FUSE_VERSION_2, 8'(memories.size())}, $sformatf(
        "%s: image header 0x%08h", what, words[0]));

  // Compare each entry, leaving out the addresses of disabled spares
  foreach (memories[j]) begin
    mask_a = {2'b11, 1'b1, {14{spares[j].row1_en}}, 1'b1, {14{spares[j].row0_en}}};
    mask_b = {6'h3F, 1'b1, {12{spares[j].col1_en}}, 1'b1, {12{spares[j].col0_en}}};
    check((words[1+3*j] & mask_a) == (fuse_entry_a(spares[j]
          ) & mask_a) && (words[2+3*j] & mask_b) == (fuse_entry_b(memories[j], spares[j]) & mask_b),
          $sformatf(
          "%s: entry %0d words 0x%08h 0x%08h, memory %0d expects 0x%08h 0x%08h",
          what,
          j,
          words[1+3*j],
          words[2+3*j],
          memories[j],
          fuse_entry_a(
              spares[j]
          ),
          fuse_entry_b(
              memories[j], spares[j]
          )
          ));
    check(words[3+3*j] == 32'(model_ref.defect_flags(memories[j])), $sformatf(
          "%s: entry %0d flag word 0x%08h, model 0x%0h",
          what,
          j,
          words[3+3*j],
          model_ref.defect_flags(
              memories[j]
          )
          ));
  end

  // Check the CRC
  for (int index = 0; index < length - 1; index++) body.push_back(words[index]);
  check(words[length-1] == fuse_image_crc(body), $sformatf(
        "%s: image CRC 0x%08h, expected 0x%08h", what, words[length-1], fuse_image_crc(body)));
endtask

task automatic crc_merge_pass(input bad_image_e kind);
  image_entry_t entries[$];
  logic [31:0] words[$];
  logic [31:0] image[$];
  logic [31:0] kept[$];
  logic [31:0] merged[$];
  int used_rows[$];
  int used_columns[$];
  int cell_columns[3];
  int cell_rows[3];
  int others[$];
  string tag;
  int memory;
  int group;
  int fault_row;
  int fault_column;
  int active_column;
  int bad_row;
  int bad_column;
  int applied_memory;
  int loaded_memory;
  int bad_memory;
  int applied_row;
  int position;
  int status;
  int expected_status;
  tag = kind == BAD_IMAGE_CRC ? "CRC error" : "header error";
  expected_status = kind == BAD_IMAGE_CRC ? tb_model_pkg::STATUS_FUSE_CRC :
      tb_model_pkg::STATUS_FUSE_HEADER;

  // Start from a core reset
  core_reset(4);
  @(posedge clk);
  wait_core_ready();
  model_setup();
  memory = crc_merge_memory();
  check(memory >= 0, "no parallel memory with 8 rows and 8 columns in this configuration");
  if (memory < 0) return;
  group = int'(MEM_TABLE[memory].group);

  // Take the first memory of each other group
  for (int g = 0; g < NUM_GROUP; g++) begin
    if (g == group) continue;
    for (int m = 0; m < NUM_MEM; m++) begin
      if (int'(MEM_TABLE[m].group) == g) begin
        others.push_back(m);
        break;
      end
    end
  end
  check(others.size() >= 3, $sformatf("only %0d groups besides group %0d", others.size(), group));
  if (others.size() < 3) return;
  applied_memory = others[0];
  loaded_memory = others[1];
  bad_memory = others[2];

  // Draw distinct lines of the faulty memory
  fault_row = crc_merge_draw(crc_merge_rows(memory), used_rows);
  foreach (cell_rows[i]) cell_rows[i] = crc_merge_draw(crc_merge_rows(memory), used_rows);
  bad_row = crc_merge_draw(crc_merge_rows(memory), used_rows);
  active_column = crc_merge_draw(crc_merge_columns(memory), used_columns);
  fault_column = crc_merge_draw(crc_merge_columns(memory), used_columns);
  foreach (cell_columns[i]) begin
    cell_columns[i] = crc_merge_draw(crc_merge_columns(memory), used_columns);
  end
  bad_column = crc_merge_draw(crc_merge_columns(memory), used_columns);
  note($sformatf(
       "%s: memory %0d of group %0d, active column %0d, faulty row %0d and column %0d",
       tag,
       memory,
       group,
       active_column,
       fault_row,
       fault_column
       ));
  note($sformatf(
       "%s: memory %0d has an applied image, %0d a loaded one, %0d only the bad one",
       tag,
       applied_memory,
       loaded_memory,
       bad_memory
       ));

  // Inject three cells in one row and three in one column
  foreach (cell_columns[i]) crc_merge_stuck(memory, fault_row, cell_columns[i], 1'($urandom));
  foreach (cell_rows[i]) crc_merge_stuck(memory, cell_rows[i], fault_column, 1'($urandom));

  // Apply a good image with a good column of the faulty memory
  applied_row = $urandom_range(crc_merge_rows(applied_memory) - 1);
  entries.delete();
  entries.push_back(crc_merge_entry(memory, -1, active_column, 4'h0));
  entries.push_back(crc_merge_entry(applied_memory, applied_row, -1, 4'h0));
  fuse_image(FUSE_VERSION, entries, words);
  crc_merge_load(words, {tag, ", applied image"}, status);
  crc_merge_apply(1'b0, {tag, ", fuse apply of the good image"});
  crc_merge_check_words({tag, ", after the good image"}, 1'b0);
  crc_merge_check_image({tag, ", after the good image"}, kept);

  // Load a second good image and leave it unapplied
  entries.delete();
  entries.push_back(crc_merge_entry(
                    applied_memory, -1, $urandom_range(crc_merge_columns(applied_memory) - 1), 4'h0
                    ));
  entries.push_back(crc_merge_entry(
                    loaded_memory,
                    $urandom_range(
                        crc_merge_rows(loaded_memory) - 1
                    ),
                    $urandom_range(
                        crc_merge_columns(loaded_memory) - 1
                    ),
                    4'h0
                    ));
  fuse_image(FUSE_VERSION, entries, words);
  crc_merge_load(words, {tag, ", unapplied image"}, status);
  check(status == tb_model_pkg::STATUS_OK, $sformatf("%s: the model rejects the good image", tag));

  // Load an image with a range error and a CRC error
  if (kind == BAD_IMAGE_CRC) begin
    entries.delete();
    entries.push_back(crc_merge_entry(bad_memory, crc_merge_rows(bad_memory), -1, 4'h0));
    fuse_image(FUSE_VERSION, entries, words);
    words[words.size()-1] ^= 32'h0000_0001;
    crc_merge_load(words, {tag, ", range and CRC error"}, status);
    check(status == tb_model_pkg::STATUS_FUSE_CRC, $sformatf(
          "%s: the model gives %s for a range and CRC error", tag, status_name(status)));
  end

  // Build the bad image, in range, with flags on the spares that it leaves off
  entries.delete();
  entries.push_back(crc_merge_entry(memory, bad_row, bad_column, 4'b1010));
  entries.push_back(crc_merge_entry(
                    applied_memory,
                    (applied_row + 1) % crc_merge_rows(
                        applied_memory
                    ),
                    $urandom_range(
                        crc_merge_columns(applied_memory) - 1
                    ),
                    4'h0
                    ));
  entries.push_back(crc_merge_entry(
                    bad_memory,
                    $urandom_range(
                        crc_merge_rows(bad_memory) - 1
                    ),
                    $urandom_range(
                        crc_merge_columns(bad_memory) - 1
                    ),
                    4'b1010
                    ));
  fuse_image(FUSE_VERSION_2, entries, words);

  // Spoil its CRC or its header
  if (kind == BAD_IMAGE_CRC) begin
    position = test_seed % 2 == 1 ? words.size() - 1 : 1 + $urandom_range(words.size() - 3);
    words[position] ^= 32'h1 << $urandom_range(31);
    note($sformatf("%s: bit flipped in image word %0d", tag, position));
  end else begin
    case (test_seed % 3)
      0: words[0][31:16] = 16'hF05F;
      1: words[0][15:8] = 8'h03;
      default: words[0][7:0] = 8'(NUM_MEM + 1);
    endcase
    note($sformatf("%s: image header 0x%08h", tag, words[0]));
  end
  crc_merge_load(words, {tag, ", bad image"}, status);
  check(status == expected_status, $sformatf(
        "%s: the model gives %s for the bad image", tag, status_name(status)));

  // Check that the load changed no repair, flag or image and recorded no error
  reg_expect(REG_ERROR, 32'h0, 32'hFFFF_FFFF, {tag, ", ERROR after the bad image"});
  crc_merge_check_words({tag, ", after the bad image"}, 1'b0);
  crc_merge_check_image({tag, ", after the bad image"}, image);
  check(crc_merge_same(image, kept), $sformatf("%s: the fuse load changed the merged image", tag));

  // Run the group of the faulty memory
  model_run(group_bit(group), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check({tag, ", first run"});
  check(model_ref.verdict[memory] == tb_model_pkg::VERDICT_REPAIRABLE, $sformatf(
        "%s: model verdict %0d of memory %0d, the test expects repairable",
        tag,
        model_ref.verdict[memory],
        memory
        ));

  // Merge the analysis of that group with the active spares of the others
  crc_merge_apply(1'b1, {tag, ", merge"});
  crc_merge_check_words({tag, ", after the merge"}, 1'b1);
  check(tb_model_pkg::carries(model_ref.active[memory], 1'b1, active_column
        ) && tb_model_pkg::carries(model_ref.active[memory], 1'b1, fault_column
        ) && tb_model_pkg::carries(model_ref.active[memory], 1'b0, fault_row), $sformatf(
        "%s: memory %0d has%s after the merge",
        tag,
        memory,
        tb_model_pkg::spare_text(
            model_ref.active[memory]
        )
        ));
  crc_merge_check_image({tag, ", after the merge"}, merged);

  // Run again over the merged repairs
  model_run(group_bit(group), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check({tag, ", run after the merge"});
  check(model_ref.verdict[memory] == tb_model_pkg::VERDICT_PASS && !mem_fail[memory], $sformatf(
        "%s: memory %0d verdict %0d, model %0d, fail %0b after the merge",
        tag,
        memory,
        mem_verdict[memory],
        model_ref.verdict[memory],
        mem_fail[memory]
        ));

  // Apply the fuse image alone, which the bad load left empty
  crc_merge_apply(1'b0, {tag, ", fuse apply after the bad image"});
  crc_merge_check_words({tag, ", after the fuse apply"}, 1'b0);
  crc_merge_check_image({tag, ", after the fuse apply"}, image);

  // Write the merged image back, apply it alone and run again
  crc_merge_load(merged, {tag, ", merged image written back"}, status);
  crc_merge_apply(1'b0, {tag, ", fuse apply of the merged image"});
  crc_merge_check_words({tag, ", after the merged image"}, 1'b0);
  crc_merge_check_image({tag, ", after the merged image"}, image);
  model_run(group_bit(group), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check({tag, ", run on the merged image"});
  check(model_ref.verdict[memory] == tb_model_pkg::VERDICT_PASS && !mem_fail[memory], $sformatf(
        "%s: memory %0d verdict %0d on the merged image", tag, memory, mem_verdict[memory]));
  tb_fault_pkg::fault_clear();
endtask

task automatic test_fuse_crc_merge();
  check(BUILD_HAS_BIRA, "a merged apply needs rl_bira");
  if (!BUILD_HAS_BIRA) return;
  crc_merge_pass(BAD_IMAGE_CRC);
  crc_merge_pass(BAD_IMAGE_HEADER);
endtask

// ABORT against the activation and the record of REPAIR_APPLY and FUSE_LOAD. Cycles of a
// point count from the cycle in which the pready of its CMD write is high.

// Word sets of the sweep: first image applied, second applied alone, second merged with the
// first, and an apply without an image
localparam int SWEEP_FIRST = 0;
localparam int SWEEP_SECOND = 1;
localparam int SWEEP_MERGED = 2;
localparam int SWEEP_EMPTY = 3;

logic [31:0] sweep_first_image[$];
logic [31:0] sweep_second_image[$];
repair_t sweep_words[4][NUM_MEM];

// Cycles from the setup phase of the ABORT write to the cycle in which it is performed
int sweep_abort_delay = 0;

// Results of the last timed command
longint unsigned sweep_start = 0;
int sweep_status = 0;
int sweep_post = 0;
int sweep_activation = 0;
int sweep_pin_changes = 0;
int sweep_abort_ready = 0;

// Watch pready, the spare pins, fuse_req and irq while the sweep runs
bit sweep_watch = 1'b0;
longint unsigned sweep_ready_cycle = 0;
longint unsigned sweep_fuse_cycle = 0;
longint unsigned sweep_change_cycle = 0;
int unsigned sweep_changes = 0;
longint unsigned sweep_irq_cycle = 0;
int unsigned sweep_irq_rises = 0;
bit sweep_irq_last = 1'b0;
bit sweep_changed;
repair_t sweep_pins_now[NUM_MEM];
repair_t sweep_pins_last[NUM_MEM];

// Spare pins of one memory, with the lines of disabled spares as 0
function automatic repair_t sweep_pins(input int memory);
  repair_t word;
  word = '0;
  word.row0_en = sram_spare_row_en[memory][0];
  word.row1_en = sram_spare_row_en[memory][1];
  word.col0_en = sram_spare_col_en[memory][0];
  word.col1_en = sram_spare_col_en[memory][1];
  if (word.row0_en) word.row0 = sram_spare_row[memory][0];
  if (word.row1_en) word.row1 = sram_spare_row[memory][1];
  if (word.col0_en) word.col0 = sram_spare_col[memory][0];
  if (word.col1_en) word.col1 = sram_spare_col[memory][1];
  return word;
endfunction

always @(posedge clk) begin
  if (sweep_watch) begin
    sweep_changed = 1'b0;
    for (int m = 0; m < NUM_MEM; m++) begin
      sweep_pins_now[m] = sweep_pins(m);
      if (sweep_pins_now[m] != sweep_pins_last[m]) sweep_changed = 1'b1;
      sweep_pins_last[m] <= sweep_pins_now[m];
    end
    if (sweep_changed) begin
      sweep_change_cycle <= cycle;
      sweep_changes <= sweep_changes + 1;
    end
    if (psel && penable && pready) sweep_ready_cycle <= cycle;
    if (fuse_req) sweep_fuse_cycle <= cycle;
    if (irq && !sweep_irq_last) begin
      sweep_irq_cycle <= cycle;
      sweep_irq_rises <= sweep_irq_rises + 1;
    end
    sweep_irq_last <= irq;
  end
end

function automatic logic [31:0] sweep_apply_word(input bit merge);
  return command_word(CMD_REPAIR_APPLY) | (32'(merge) << CMD_APPLY_MERGE_BIT);
endfunction

// Write with its setup phase in cycle setup, and give the cycle in which its pready is high
task automatic sweep_write_at(input longint unsigned setup, input logic [APB_ADDR_W-1:0] address,
                              input logic [31:0] data, output longint unsigned ready);
  @(negedge clk);
  check(cycle < setup, $sformatf(
        "write of 0x%03h due in cycle %0d, called in cycle %0d", address, setup, cycle));
  while (cycle + 1 < setup) @(negedge clk);
  @(posedge clk);
  reg_write(address, data);
  @(negedge clk);
  ready = sweep_ready_cycle;
endtask

// Draw both images and let the model give the words of each apply
task automatic sweep_draw_images();
  image_entry_t first[$];
  image_entry_t second[$];
  repair_t word;
  int rows[$];
  int columns[$];
  int status;
  int both;
  int moved;
  int only_second;
  int only_first;
  both = 0;
  moved = NUM_MEM / 3;
  only_second = NUM_MEM / 2;
  only_first = NUM_MEM - 1;

  // Name one memory in both images with other lines in the second
  word = '0;
  word.row0_en = 1'b1;
  word.row0 = ADDR_W'(crc_merge_draw(crc_merge_rows(both), rows));
  word.col0_en = 1'b1;
  word.col0 = PHYS_COL_W'(crc_merge_draw(crc_merge_columns(both), columns));
  first.push_back('{both, word, 4'h0});
  word.row0 = ADDR_W'(crc_merge_draw(crc_merge_rows(both), rows));
  word.col0 = PHYS_COL_W'(crc_merge_draw(crc_merge_columns(both), columns));
  second.push_back('{both, word, 4'h0});

  // Put one row on spare row 1 first and another on spare row 0 next
  rows.delete();
  word = '0;
  word.row1_en = 1'b1;
  word.row1 = ADDR_W'(crc_merge_draw(crc_merge_rows(moved), rows));
  first.push_back('{moved, word, 4'h0});
  word = '0;
  word.row0_en = 1'b1;
  word.row0 = ADDR_W'(crc_merge_draw(crc_merge_rows(moved), rows));
  second.push_back('{moved, word, 4'h0});

  // Name one memory in the second image only
  word = '0;
  word.row0_en = 1'b1;
  word.row0 = ADDR_W'($urandom_range(crc_merge_rows(only_second) - 1));
  word.col0_en = 1'b1;
  word.col0 = PHYS_COL_W'($urandom_range(crc_merge_columns(only_second) - 1));
  second.push_back('{only_second, word, 4'h0});

  // Name one memory in the first image only, with three spares
  rows.delete();
  word = '0;
  word.row0_en = 1'b1;
  word.row0 = ADDR_W'(crc_merge_draw(crc_merge_rows(only_first), rows));
  word.row1_en = 1'b1;
  word.row1 = ADDR_W'(crc_merge_draw(crc_merge_rows(only_first), rows));
  word.col1_en = 1'b1;
  word.col1 = PHYS_COL_W'($urandom_range(crc_merge_columns(only_first) - 1));
  first.push_back('{only_first, word, 4'h0});
  fuse_image(FUSE_VERSION, first, sweep_first_image);
  fuse_image(FUSE_VERSION, second, sweep_second_image);
  note($sformatf(
       "abort_apply_sweep: memories %0d and %0d in both images, %0d in the first, %0d the second",
       both,
       moved,
       only_first,
       only_second
       ));

  // Take the words of each apply from the model
  model_setup();
  status = model_ref.load_fuse(sweep_first_image);
  check(status == tb_model_pkg::STATUS_OK, "the model rejects the first image");
  status = model_ref.apply_repairs(1'b0);
  for (int m = 0; m < NUM_MEM; m++) begin
    sweep_words[SWEEP_FIRST][m] = repair_t'(tb_model_pkg::spare_word_pack(model_ref.active[m]));
  end
  status = model_ref.load_fuse(sweep_second_image);
  check(status == tb_model_pkg::STATUS_OK, "the model rejects the second image");
  status = model_ref.apply_repairs(1'b1);
  for (int m = 0; m < NUM_MEM; m++) begin
    sweep_words[SWEEP_MERGED][m] = repair_t'(tb_model_pkg::spare_word_pack(model_ref.active[m]));
  end
  model_setup();
  status = model_ref.load_fuse(sweep_second_image);
  status = model_ref.apply_repairs(1'b0);
  for (int m = 0; m < NUM_MEM; m++) begin
    sweep_words[SWEEP_SECOND][m] = repair_t'(tb_model_pkg::spare_word_pack(model_ref.active[m]));
  end
  model_setup();
  status = model_ref.apply_repairs(1'b0);
  check(status == tb_model_pkg::STATUS_NO_FUSE_IMAGE, $sformatf(
        "the model gives %s for an apply without an image", status_name(status)));
  for (int m = 0; m < NUM_MEM; m++) begin
    sweep_words[SWEEP_EMPTY][m] = repair_t'(tb_model_pkg::spare_word_pack(model_ref.active[m]));
  end
endtask

// One command and its record, the image written into the fuse model first when given
task automatic sweep_step(input logic [31:0] word, input logic [31:0] image[$], input int number,
                          input logic [7:0] status, input string what);
  completion_t entry;
  if (image.size() != 0) fuse_write_image(image);
  submit_ok(word);
  wait_completion(40000, entry);
  check(
      entry.valid && entry.number == number && entry.opcode == int'(word[3:0]) &&
            entry.status == status,
      $sformatf(
      "%s: record seq %0d opcode %0d %s, expected seq %0d opcode %0d %s",
      what,
      entry.number,
      entry.opcode,
      status_name(
          entry.status
      ),
      number,
      word[3:0],
      status_name(
          status
      )
      ));
endtask

// State left by the last command: the word set active in the collars, the word set whose
// merged image is readable (-1 for none), the word set of the loaded fuse image, the next
// sequence number, and whether the last point ended without an error
int sweep_active = SWEEP_EMPTY;
int sweep_image = -1;
int sweep_loaded = -1;
int sweep_number = 0;
bit sweep_known = 1'b0;

// Core reset with the completion interrupt enabled
task automatic sweep_reset();
  core_reset(4);
  @(posedge clk);
  wait_core_ready();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  sweep_active = SWEEP_EMPTY;
  sweep_image  = -1;
  sweep_loaded = -1;
  sweep_number = 0;
endtask

// Load the image of the first or second word set
task automatic sweep_load_image(input int set, input string what);
  if (set == SWEEP_FIRST) begin
    sweep_step(command_word(CMD_FUSE_LOAD), sweep_first_image, sweep_number, ST_OK, {
               what, ", first load"});
  end else begin
    sweep_step(command_word(CMD_FUSE_LOAD), sweep_second_image, sweep_number, ST_OK, {
               what, ", second load"});
  end
  sweep_number++;
  sweep_loaded = set;
  reg_write(REG_IRQ_STATUS, 32'h1);
endtask

// Core reset, then the first image loaded and applied, and the second loaded when second is set
task automatic sweep_prepare(input bit second, input string what);
  logic [31:0] none[$];
  sweep_reset();
  sweep_load_image(SWEEP_FIRST, what);
  sweep_step(sweep_apply_word(1'b0), none, sweep_number, ST_OK, {what, ", first apply"});
  sweep_number++;
  sweep_active = SWEEP_FIRST;
  sweep_image  = SWEEP_FIRST;
  if (second) sweep_load_image(SWEEP_SECOND, what);
  reg_write(REG_IRQ_STATUS, 32'h1);
  wait_cycles(4);
endtask

// Write a command, perform an ABORT offset cycles after its pready when abort is set, and take
// its record. The post cycle is taken from the irq rise, two cycles after the record.
task automatic sweep_timed(input logic [31:0] word, input int number, input bit abort,
                           input int offset, input string what);
  completion_t entry;
  longint unsigned ready;
  int unsigned changes;
  int unsigned rises;
  changes = sweep_changes;
  rises   = sweep_irq_rises;
  submit_ok(word);
  @(negedge clk);
  sweep_start = sweep_ready_cycle;
  sweep_abort_ready = -1;
  if (abort) begin
    sweep_write_at(sweep_start + longint'(offset - sweep_abort_delay), REG_ABORT, 32'h1, ready);
    sweep_abort_ready = int'(ready - sweep_start);
    check(sweep_abort_ready == offset + 1, $sformatf(
          "%s: ABORT performed in cycle %0d", what, sweep_abort_ready - 1));
  end
  wait_completion(40000, entry);
  wait_cycles(4);
  sweep_status = int'(entry.status);
  check(entry.valid && entry.number == number && entry.opcode == int'(word[3:0]), $sformatf(
        "%s: record seq %0d opcode %0d, expected seq %0d opcode %0d",
        what,
        entry.number,
        entry.opcode,
        number,
        word[3:0]
        ));
  check(sweep_irq_rises == rises + 1, $sformatf(
        "%s: irq rose %0d times", what, sweep_irq_rises - rises));
  sweep_post = int'(sweep_irq_cycle - sweep_start) - 2;
  sweep_pin_changes = int'(sweep_changes - changes);
  sweep_activation = int'(sweep_change_cycle - sweep_start) - 1;
  check(sweep_pin_changes <= 1, $sformatf(
        "%s: the spare pins changed in %0d cycles", what, sweep_pin_changes));
  pop_completion(entry);
  check(!entry.valid, $sformatf("%s: extra record", what));
  reg_write(REG_IRQ_STATUS, 32'h1);
  wait_idle(1000);
  check(!busy && !repair_busy, $sformatf(
        "%s: busy %0b repair_busy %0b after the record", what, busy, repair_busy));
endtask

// Field masks of an image word: the lines of disabled spares are left out
function automatic logic [31:0] sweep_image_mask(input repair_t spares, input int part);
  if (part == 0) return {2'b11, 1'b1, {14{spares.row1_en}}, 1'b1, {14{spares.row0_en}}};
  if (part == 1) return {6'h3F, 1'b1, {12{spares.col1_en}}, 1'b1, {12{spares.col0_en}}};
  return 32'hFFFF_FFFF;
endfunction

// Spare pins and REPAIR of every memory against a word set, the merged image of that set (or
// none), and FUSE_STATUS
task automatic sweep_check_state(input string what, input int set, input bit image_kept,
                                 input bit fuse_valid);
  image_entry_t entries[$];
  logic [31:0] image[$];
  logic [31:0] seen[$];
  logic [31:0] body[$];
  logic [31:0] value;
  logic [31:0] mask;
  repair_t word;
  int length;

  // Check the pins and the active words
  for (int m = 0; m < NUM_MEM; m++) begin
    word = sweep_pins(m);
    check(gap_same_spares(word, sweep_words[set][m]), $sformatf(
          "%s: spare pins of memory %0d show 0x%014h, expected 0x%014h",
          what,
          m,
          word,
          sweep_words[set][m]
          ));
    gap_read_repair(m, word);
    check(gap_same_spares(word, sweep_words[set][m]), $sformatf(
          "%s: REPAIR of memory %0d reads 0x%014h, expected 0x%014h",
          what,
          m,
          word,
          sweep_words[set][m]
          ));
  end

  // Read the merged image and one word past it
  if (image_kept) begin
    for (int m = 0; m < NUM_MEM; m++) begin
      word = sweep_words[set][m];
      if (word.row0_en || word.row1_en || word.col0_en || word.col1_en) begin
        entries.push_back('{m, word, 4'h0});
      end
    end
    fuse_image(FUSE_VERSION_2, entries, image);
  end
  reg_read(REG_IMAGE_LEN, value);
  check(value == 32'(image.size()), $sformatf(
        "%s: IMAGE_LEN reads %0d, expected %0d", what, value, image.size()));
  length = image.size();
  for (int index = 0; index <= length; index++) begin
    reg_write(REG_IMAGE_INDEX, 32'(index));
    reg_read(REG_IMAGE_DATA, value);
    seen.push_back(value);
  end
  for (int index = 0; index < length - 1; index++) begin
    mask = 32'hFFFF_FFFF;
    if (index > 0) mask = sweep_image_mask(entries[(index-1)/3].spares, (index - 1) % 3);
    check((seen[index] & mask) == (image[index] & mask), $sformatf(
          "%s: IMAGE_DATA[%0d] reads 0x%08h, expected 0x%08h (mask 0x%08h)",
          what,
          index,
          seen[index],
          image[index],
          mask
          ));
    body.push_back(seen[index]);
  end
  if (length > 0) begin
    check(seen[length-1] == fuse_image_crc(body), $sformatf(
          "%s: image CRC 0x%08h, expected 0x%08h", what, seen[length-1], fuse_image_crc(body)));
  end
  check(seen[length] == 32'h0, $sformatf(
        "%s: IMAGE_DATA[%0d] past the image reads 0x%08h", what, length, seen[length]));
  reg_expect(REG_FUSE_STATUS, 32'(fuse_valid), 32'hFFFF_FFFF, {what, ", FUSE_STATUS"});
endtask

// Progress line of one point
function automatic void sweep_report(input string kind, input int offset, input int errors);
  if (error_count == errors) note($sformatf("abort_apply_sweep: %s A=%0d ok", kind, offset));
  else begin
    note($sformatf(
         "abort_apply_sweep: %s A=%0d FAILED (%0d errors)", kind, offset, error_count - errors));
  end
endfunction

// REPAIR_APPLY with an ABORT performed in cycles offsets[i]. An ABORT before the activation
// keeps the old words and their image, one in it or later leaves the new words, and the image
// of the apply is readable only when the ABORT comes within the two cycles before its record.
// The activation and the record are taken from an apply without an abort: for merge 0 the
// apply of the first image after a core reset, for merge 1 the merge of the second image
// into the first words. A point starts from the state that the point before it left, with
// the other image loaded when its words are active. After a failing point, and before every
// merge, the state is built again from a core reset.
task automatic sweep_apply(input bit merge, input bit near_record);
  logic [31:0] none[$];
  int offsets[$];
  int activation;
  int post;
  int errors;
  int old_set;
  int old_image;
  int new_set;
  bit early;
  bit kept;
  string kind;
  string what;
  kind   = $sformatf("apply merge %0d", merge);

  // Find the activation and the record without an abort
  errors = error_count;
  if (merge) begin
    sweep_prepare(1'b1, kind);
    new_set = SWEEP_MERGED;
  end else begin
    sweep_reset();
    sweep_load_image(SWEEP_FIRST, kind);
    new_set = SWEEP_FIRST;
  end
  sweep_timed(sweep_apply_word(merge), sweep_number, 1'b0, 0, {kind, " without abort"});
  sweep_number++;
  check(sweep_status == ST_OK, $sformatf(
        "%s without abort ended %s", kind, status_name(sweep_status)));
  check(sweep_pin_changes == 1, $sformatf(
        "%s without abort: the spare pins changed in %0d cycles", kind, sweep_pin_changes));
  activation = sweep_activation;
  post = sweep_post;
  note($sformatf(
       "abort_apply_sweep: %s without abort shows new words from cycle %0d, posts in cycle %0d",
       kind,
       activation + 1,
       post
       ));
  check(post <= 2 * NUM_MEM * REPAIR_W + NUM_MEM + 11, $sformatf(
        "%s posts in cycle %0d, past the bound", kind, post));
  sweep_check_state({kind, " without abort"}, new_set, 1'b1, 1'b1);
  sweep_active = new_set;
  sweep_image  = new_set;
  sweep_known  = error_count == errors;

  for (int offset = activation - 3; offset <= activation + 1; offset++) offsets.push_back(offset);
  if (near_record) begin
    for (int offset = post - 3; offset <= post + 1; offset++) offsets.push_back(offset);
  end
  foreach (offsets[i]) begin
    errors = error_count;
    what   = $sformatf("%s, ABORT in cycle %0d", kind, offsets[i]);

    // Load the image of the other words, or start again from a core reset
    if (merge) begin
      if (!sweep_known || sweep_active != SWEEP_FIRST || sweep_loaded != SWEEP_SECOND) begin
        sweep_prepare(1'b1, what);
      end
    end else if (!sweep_known) begin
      sweep_prepare(1'b1, what);
    end else if (sweep_loaded < 0 || sweep_loaded == sweep_active) begin
      sweep_load_image(sweep_active == SWEEP_FIRST ? SWEEP_SECOND : SWEEP_FIRST, what);
    end
    old_set = sweep_active;
    old_image = sweep_image;
    new_set = merge ? SWEEP_MERGED : sweep_loaded;
    early = offsets[i] < activation;
    kept = early || offsets[i] >= post - 2;

    // Apply, abort and check
    sweep_timed(sweep_apply_word(merge), sweep_number, 1'b1, offsets[i], what);
    sweep_number++;
    check(sweep_status == (offsets[i] < post ? ST_ABORTED : ST_OK), $sformatf(
          "%s: record %s", what, status_name(sweep_status)));
    if (early) begin
      check(sweep_pin_changes == 0, $sformatf("%s: the spare pins changed", what));
    end else begin
      check(sweep_pin_changes == 1 && sweep_activation == activation, $sformatf(
            "%s: new words shown from cycle %0d, expected %0d",
            what,
            sweep_pin_changes == 1 ? sweep_activation + 1 : -1,
            activation + 1
            ));
    end
    if (offsets[i] >= post) begin
      check(sweep_post == post, $sformatf("%s: record in cycle %0d", what, sweep_post));
    end
    sweep_active = early ? old_set : new_set;
    sweep_image  = early ? old_image : (kept ? new_set : -1);
    sweep_check_state(what, sweep_active, sweep_image >= 0, 1'b1);
    check(int'(sweep_fuse_cycle - sweep_start) < sweep_abort_ready, $sformatf(
          "%s: fuse_req high in cycle %0d", what, int'(sweep_fuse_cycle - sweep_start)));
    sweep_known = error_count == errors;
    sweep_report(kind, offsets[i], errors);
  end
endtask

// FUSE_LOAD of the second image with an ABORT performed from six cycles before its record to
// one cycle after. The image is kept when the ABORT comes within the two cycles before the
// record, which an apply of the fuse image shows. Each point starts from a core reset with the
// first image applied.
task automatic sweep_load();
  logic [31:0] none[$];
  int post;
  int errors;
  int protocol_errors;
  bit kept;
  string kind;
  string what;
  kind = "fuse load";

  // Find the record without an abort
  sweep_prepare(1'b0, kind);
  fuse_write_image(sweep_second_image);
  sweep_timed(command_word(CMD_FUSE_LOAD), sweep_number, 1'b0, 0, {kind, " without abort"});
  check(sweep_status == ST_OK, $sformatf(
        "%s without abort ended %s", kind, status_name(sweep_status)));
  post = sweep_post;
  note($sformatf("abort_apply_sweep: %s without abort posts in cycle %0d", kind, post));
  sweep_check_state({kind, " without abort"}, SWEEP_FIRST, 1'b1, 1'b1);
  sweep_step(sweep_apply_word(1'b0), none, sweep_number + 1, ST_OK, {kind, ", apply"});
  sweep_check_state({kind, " without abort, apply"}, SWEEP_SECOND, 1'b1, 1'b1);

  for (int offset = post - 6; offset <= post + 1; offset++) begin
    errors = error_count;
    what   = $sformatf("%s, ABORT in cycle %0d", kind, offset);
    kept   = offset >= post - 2;
    sweep_prepare(1'b0, what);
    protocol_errors = fuse.protocol_errors;
    fuse_write_image(sweep_second_image);
    sweep_timed(command_word(CMD_FUSE_LOAD), sweep_number, 1'b1, offset, what);
    check(sweep_status == (offset < post ? ST_ABORTED : ST_OK), $sformatf(
          "%s: record %s", what, status_name(sweep_status)));
    if (offset >= post) begin
      check(sweep_post == post, $sformatf("%s: record in cycle %0d", what, sweep_post));
    end
    check(sweep_pin_changes == 0, $sformatf("%s: the spare pins changed", what));
    sweep_check_state(what, SWEEP_FIRST, 1'b1, kept);
    check(int'(sweep_fuse_cycle - sweep_start) < sweep_abort_ready, $sformatf(
          "%s: fuse_req high in cycle %0d, the ABORT's pready in %0d",
          what,
          int'(sweep_fuse_cycle - sweep_start),
          sweep_abort_ready
          ));
    check(fuse.protocol_errors == protocol_errors, $sformatf(
          "%s: fuse address changed under a request", what));

    // Apply what the load left
    sweep_step(sweep_apply_word(1'b0), none, sweep_number + 1, kept ? ST_OK : ST_NO_FUSE_IMAGE, {
               what, ", apply"});
    sweep_check_state({what, ", apply"}, kept ? SWEEP_SECOND : SWEEP_EMPTY, 1'b1, kept);
    sweep_report(kind, offset, errors);
  end
endtask

// ABORT around the activation and the record of REPAIR_APPLY and the record of FUSE_LOAD
task automatic test_abort_apply_sweep();
  longint unsigned setup;
  longint unsigned ready;
  int delay[2];
  bit activation_only;
  activation_only = $test$plusargs("ACTIVATION_ONLY");
  check(BUILD_HAS_BIRA, "a merged apply needs rl_bira");
  if (!BUILD_HAS_BIRA) return;
  sweep_watch = 1'b1;
  sweep_draw_images();

  // Measure the ABORT write with nothing running, which does nothing
  for (int round = 0; round < 2; round++) begin
    @(negedge clk);
    setup = cycle + 3;
    sweep_write_at(setup, REG_ABORT, 32'h1, ready);
    delay[round] = int'(ready - 1 - setup);
  end
  check(delay[0] == delay[1], $sformatf(
        "ABORT performed %0d then %0d cycles after its setup", delay[0], delay[1]));
  sweep_abort_delay = delay[1];
  note($sformatf(
       "abort_apply_sweep: ABORT performed %0d cycles after its setup phase", sweep_abort_delay));

  sweep_apply(1'b0, !activation_only);
  if (activation_only) return;
  sweep_load();
  sweep_apply(1'b1, 1'b0);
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

initial begin : run_fuse_crc_merge
  wait (dispatch_ready);
  if (test_name == "fuse_crc_merge") begin
    dispatch_count++;
    test_fuse_crc_merge();
    dispatch_done = 1'b1;
  end
end

initial begin : run_abort_apply_sweep
  wait (dispatch_ready);
  if (test_name == "abort_apply_sweep") begin
    dispatch_count++;
    test_abort_apply_sweep();
    dispatch_done = 1'b1;
  end
end
