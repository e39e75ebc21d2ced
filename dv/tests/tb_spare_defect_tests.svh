// Defective spare tests

localparam logic [APB_ADDR_W-1:0] GAP_REG_SPARE_DEFECT = 12'h0DC;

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

// Version 2 image of one entry with its defective flags
task automatic gap_write_flags(input int memory, input repair_t repair, input logic [3:0] flags);
  logic [31:0] words[$];
  fuse_image(FUSE_VERSION_2, '{'{memory, repair, flags}}, words);
  fuse_write_image(words);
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
  check(words[0] == {FUSE_MAGIC, FUSE_VERSION_2, 8'd1}, $sformatf(
        "%s: image header 0x%08h", what, words[0]));

  // Addresses of disabled spares are free
  word_a = fuse_entry_a(active);
  word_b = fuse_entry_b(memory, active);
  mask_a = {2'b11, 1'b1, {14{active.row1_en}}, 1'b1, {14{active.row0_en}}};
  mask_b = {6'h3F, 1'b1, {12{active.col1_en}}, 1'b1, {12{active.col0_en}}};
  check((words[1] & mask_a) == (word_a & mask_a) && (words[2] & mask_b) == (word_b & mask_b),
        $sformatf(
        "%s: image entry words 0x%08h 0x%08h, expected 0x%08h 0x%08h",
        what,
        words[1],
        words[2],
        word_a,
        word_b
        ));
  check(words[3] == 32'(model_ref.defect_flags(memory)), $sformatf(
        "%s: image flag word 0x%08h, model flags 0x%0h",
        what,
        words[3],
        model_ref.defect_flags(
            memory
        )
        ));
  crc = fuse_image_crc(words[0:3]);
  check(words[4] == crc, $sformatf("%s: image CRC 0x%08h, expected 0x%08h", what, words[4], crc));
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
        "repair word 0x%014h after the merge, expected column %0d on spare column 1 alone",
        merged,
        bad_column
        ));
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
  model_stuck(
      memory,
      (row_a << MEM_TABLE[memory].mux_log2) + new_column % (1 << MEM_TABLE[memory].mux_log2),
      new_column >> MEM_TABLE[memory].mux_log2, 1'b0);
  model_stuck(
      memory,
      (row_b << MEM_TABLE[memory].mux_log2) + new_column % (1 << MEM_TABLE[memory].mux_log2),
      new_column >> MEM_TABLE[memory].mux_log2, 1'b1);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check("defect run 3");
  check(model_ref.verdict[memory] == tb_model_pkg::VERDICT_REPAIRABLE, $sformatf(
        "model verdict %0d after run 3", model_ref.verdict[memory]));
  model_command(32'(CMD_REPAIR_APPLY) | 32'h10, "REPAIR_APPLY merge after run 3");
  gap_read_repair(memory, word);
  check(!word.col0_en, $sformatf("flagged spare column 0 enabled on column %0d", word.col0));
  check(word.col1_en && word.col1 == PHYS_COL_W'(bad_column), $sformatf(
        "spare column 1 lost column %0d: 0x%014h", bad_column, word));
  check(
      word.row0_en && word.row1_en && ((word.row0 == ADDR_W'(row_a) && word.row1 == ADDR_W'(row_b)
        ) || (word.row0 == ADDR_W'(row_b) && word.row1 == ADDR_W'(row_a))),
      $sformatf("spare rows 0x%014h, expected rows %0d and %0d", word, row_a, row_b));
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

// Flagged spare column watched on the SRAM pins
bit gap_watch = 1'b0;
int gap_watch_memory = 0;
int gap_watch_spare = 0;
bit gap_watch_seen = 1'b0;

always @(posedge clk) begin
  if (gap_watch && sram_spare_col_en[gap_watch_memory][gap_watch_spare]) gap_watch_seen <= 1'b1;
end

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
    check(
        entry.valid && entry.source == SRC_AUTO && entry.opcode == steps[index] &&
              entry.status == ST_OK,
        $sformatf(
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
  header = {FUSE_MAGIC, FUSE_VERSION_2, 8'd1};
  repair = '0;
  repair.row0_en = 1'b1;
  repair.row0 = ADDR_W'(2);

  // Flags of spare column 0
  gap_write_flags(memory, repair, 4'h4);
  expect_fuse_load(ST_OK, "version 2 image flagging spare column 0");
  model_ref.load_defects(memory, 4'b0100);
  gap_expect_defects(memory, 4'b0100, "after the first version 2 image");
  gap_expect_defects(other, 4'b0000, "other memory after the first version 2 image");

  // A later image adds its flags to those set
  gap_write_flags(memory, repair, 4'h2);
  expect_fuse_load(ST_OK, "version 2 image flagging spare row 1");
  model_ref.load_defects(memory, 4'b0010);
  gap_expect_defects(memory, 4'b0110, "after the second version 2 image");

  // An entry that enables a spare it flags is out of range and adds nothing
  repair.col1_en = 1'b1;
  repair.col1 = PHYS_COL_W'(3);
  gap_write_flags(memory, repair, 4'h8);
  expect_fuse_load(ST_FUSE_RANGE, "version 2 image enabling a flagged spare");
  gap_expect_defects(memory, 4'b0110, "after a range error");
  repair.col1_en = 1'b0;
  repair.col1 = '0;

  // A CRC error adds nothing
  gap_write_flags(memory, repair, 4'h1);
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
