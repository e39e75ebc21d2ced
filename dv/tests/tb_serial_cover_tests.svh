// Serial verdicts with hidden cells

localparam int MASKED_TOP_BIT = 7;
localparam int MASKED_SECOND_BIT = 2;
localparam int MASKED_ROWS = 8;

// First serial memory of 8 bits with at least 8 rows
function automatic int masked_memory();
  for (int m = 0; m < NUM_MEM; m++) begin
    if (!MEM_TABLE[m].serial || MEM_TABLE[m].width != 8) continue;
    if (poweron_rows(m) >= MASKED_ROWS) return m;
  end
  return -1;
endfunction

// Stuck cells of one column slice. Bit 7 is stuck at 1 in rows 0 to 7, row 6 stuck at 0 in
// every other bit, and four single cells stuck at 0. With second set, bit 2 is also stuck at 1
// in every row. No two spare rows and two spare columns cover either map.
function automatic void masked_faults(input int memory, input int column_address, input bit second);
  int singles[4][2];
  singles = '{'{1, 6}, '{7, 3}, '{2, 3}, '{4, 1}};
  for (int row = 0; row < MASKED_ROWS; row++) begin
    model_stuck(memory, poweron_address(memory, row, column_address), MASKED_TOP_BIT, 1'b1);
    if (second) begin
      model_stuck(memory, poweron_address(memory, row, column_address), MASKED_SECOND_BIT, 1'b1);
    end
  end
  for (int b = 0; b < MASKED_TOP_BIT; b++) begin
    if (second && b == MASKED_SECOND_BIT) continue;
    model_stuck(memory, poweron_address(memory, 6, column_address), b, 1'b0);
  end
  foreach (singles[i]) begin
    model_stuck(memory, poweron_address(memory, singles[i][0], column_address), singles[i][1],
                1'b0);
  end
endfunction

// Every located record of the memory names one bit
function automatic int masked_check_located(input int memory, input int column_address,
                                            input int bit_index, input string tag);
  serial_bit_map_t located;
  serial_bit_map_t none;
  for (int row = 0; row < MASKED_ROWS; row++) begin
    located[poweron_address(memory, row, column_address)] = bit_index;
  end
  return serial_check_located(model_records, memory, located, none, tag);
endfunction

// Verdict of the memory at mem_verdict and in VERDICT
task automatic masked_expect_verdict(input int memory, input int verdict, input string tag);
  logic [31:0] verdicts[8];
  int seen;
  read_verdicts(verdicts);
  seen = int'(verdict_of(verdicts, memory));
  note($sformatf(
       "%s: memory %0d verdict %0d, VERDICT %0d", tag, memory, model_verdicts[memory], seen));
  check(model_verdicts[memory] == verdict && seen == verdict, $sformatf(
        "%s: memory %0d verdict %0d, VERDICT %0d, expected %0d",
        tag,
        memory,
        model_verdicts[memory],
        seen,
        verdict
        ));
endtask

// Merged apply, then exactly the listed spare columns and no spare row at the pins and in
// REPAIR_LO and REPAIR_HI
task automatic masked_apply(input int memory, input int columns[$], input string tag);
  tb_model_pkg::spare_word_t word;
  model_command(32'(CMD_REPAIR_APPLY) | 32'h10, $sformatf("%s: REPAIR_APPLY merge", tag));
  poweron_read_repair(memory, word);
  note($sformatf(
       "%s: memory %0d repair word 0x%014h", tag, memory, tb_model_pkg::spare_word_pack(word)));
  check(serial_check_spares(memory, columns, tag) == 0, $sformatf(
        "%s: memory %0d spares are not the columns %p alone", tag, memory, columns));
  check(tb_model_pkg::same_lines(word, poweron_pin_word(memory)), $sformatf(
        "%s: memory %0d REPAIR word%s differs from its pins%s",
        tag,
        memory,
        tb_model_pkg::spare_text(
            word
        ),
        tb_model_pkg::spare_text(
            poweron_pin_word(memory)
        )
        ));
endtask

// March C- run of the memory alone, against the model
task automatic masked_run(input string tag);
  model_run(model_enabled_groups(), tb_model_pkg::PROGRAM_MARCH_C, 0, 1'b1, READOUT_STREAM);
  model_check(tag);
endtask

// Fresh core with no fuse image, no spare and no flag, the memory alone enabled
task automatic masked_fresh_core(input int memory);
  core_reset(4);
  @(posedge clk);
  wait_core_ready();
  model_setup();
  model_only_lanes('{memory});
endtask

// Both maps on several column slices, each from a fresh core. A serial memory that fails a
// run must never read repairable (2) from it.
task automatic test_serial_masked_cover();
  int memory;
  int slices [$];
  int slice;
  memory = masked_memory();
  check(memory >= 0, "no serial memory of 8 bits with 8 rows in this configuration");
  if (memory < 0 || !BUILD_HAS_BIRA) return;
  if ($value$plusargs("SLICE=%d", slice)) slices.push_back(slice);
  else slices = '{1, 4, 9, 14};

  foreach (slices[i]) begin
    int top_column;
    int second_column;
    string tag;
    slice = slices[i] % (1 << MEM_TABLE[memory].mux_log2);

    // Map 1: every failure at bit 7, the cells below it hidden
    masked_fresh_core(memory);
    top_column = serial_physical_column(memory, slice, MASKED_TOP_BIT);
    second_column = serial_physical_column(memory, slice, MASKED_SECOND_BIT);
    masked_faults(memory, slice, 1'b0);
    tag = $sformatf("map 1 slice %0d", slice);
    note($sformatf("%s: memory %0d, stuck column %0d", tag, memory, top_column));
    masked_run({tag, " run 1"});
    check(masked_check_located(memory, slice, MASKED_TOP_BIT, {tag, " run 1"}) == 0, $sformatf(
          "%s run 1: a located record names another bit than %0d", tag, MASKED_TOP_BIT));
    masked_expect_verdict(memory, tb_model_pkg::VERDICT_UNCONFIRMED, {tag, " run 1"});
    masked_apply(memory, '{top_column}, {tag, " apply 1"});
    masked_run({tag, " run 2"});
    masked_expect_verdict(memory, tb_model_pkg::VERDICT_UNREPAIRABLE, {tag, " run 2"});

    // Map 2: bit 2 hides bit 7, which hides the cells below it
    masked_fresh_core(memory);
    masked_faults(memory, slice, 1'b1);
    tag = $sformatf("map 2 slice %0d", slice);
    note($sformatf(
         "%s: memory %0d, stuck columns %0d and %0d", tag, memory, second_column, top_column));
    masked_run({tag, " run 1"});
    check(masked_check_located(memory, slice, MASKED_SECOND_BIT, {tag, " run 1"}) == 0, $sformatf(
          "%s run 1: a located record names another bit than %0d", tag, MASKED_SECOND_BIT));
    masked_expect_verdict(memory, tb_model_pkg::VERDICT_UNCONFIRMED, {tag, " run 1"});
    masked_apply(memory, '{second_column}, {tag, " apply 1"});
    masked_run({tag, " run 2"});
    check(masked_check_located(memory, slice, MASKED_TOP_BIT, {tag, " run 2"}) == 0, $sformatf(
          "%s run 2: a located record names another bit than %0d", tag, MASKED_TOP_BIT));
    masked_expect_verdict(memory, tb_model_pkg::VERDICT_UNCONFIRMED, {tag, " run 2"});
    masked_apply(memory, '{second_column, top_column}, {tag, " apply 2"});
    masked_run({tag, " run 3"});
    masked_expect_verdict(memory, tb_model_pkg::VERDICT_UNREPAIRABLE, {tag, " run 3"});
  end
  tb_fault_pkg::fault_clear();
endtask

// Verdict of one memory as each apply of the power-on sequence starts, which is the verdict of
// the run before it
bit masked_watch = 1'b0;
int masked_watch_memory = 0;
bit masked_busy_last = 1'b0;
int masked_apply_verdicts[$];

always @(posedge clk) begin
  if (masked_watch && repair_busy && !masked_busy_last) begin
    masked_apply_verdicts.push_back(int'(mem_verdict[masked_watch_memory]));
  end
  masked_busy_last <= repair_busy;
end

// Spare word with exactly the listed spare columns and no spare row
function automatic bit masked_columns_only(input tb_model_pkg::spare_word_t word,
                                           input int columns[$]);
  int found = 0;
  if (word.row_en[0] || word.row_en[1]) return 1'b0;
  for (int s = 0; s < 2; s++) begin
    if (!word.column_en[s]) continue;
    if (!tb_model_pkg::holds(columns, word.column[s])) return 1'b0;
    found++;
  end
  return found == columns.size();
endfunction

// Both maps under the power-on sequence. Unlike March C-, DiagRSMarch locates bit 7 in step 2
// already, through the entry-bit reads of its bit-index elements, so step 3 takes the stuck
// column of bit 7 (and that of bit 2 in map 2) and both maps read repairable unconfirmed after
// step 2. The cells below bit 7 fail in round 1, both maps read unrepairable after it, and
// round 2 is left out.
task automatic test_poweron_serial_masked();
  logic [31:0] image[$];
  int memory;
  int columns;
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;
  memory = masked_memory();
  check(memory >= 0, "no serial memory of 8 bits with 8 rows in this configuration");
  if (memory < 0) return;
  columns = 1 << MEM_TABLE[memory].mux_log2;

  for (int map = 1; map <= 2; map++) begin
    string tag;
    int slice;
    int columns_wanted[$];
    slice = (int'(test_seed) + map) % columns;
    tag   = $sformatf("power-on map %0d slice %0d", map, slice);
    note($sformatf("%s: memory %0d", tag, memory));
    model_setup();
    masked_faults(memory, slice, map == 2);
    poweron_empty_image(image);

    // Power on, watching the memory's verdict
    masked_watch_memory = memory;
    masked_apply_verdicts.delete();
    masked_watch = 1'b1;
    poweron_start(image, tag);
    poweron_expect_model(memory, tb_model_pkg::VERDICT_UNCONFIRMED,
                         tb_model_pkg::VERDICT_UNREPAIRABLE, 2, tag);
    for (int index = 6; index < 8; index++) begin
      check(model_ref.power_steps[index].status == int'(POWERON_SKIPPED), $sformatf(
            "%s: the model does not leave out step %0d", tag, index));
    end
    poweron_wait_done(tag);
    masked_watch = 1'b0;

    // Records, runs, applies and results against the model
    poweron_check_all(tag);

    // Spare columns of step 3, then the verdicts after step 2, after round 1 and at done
    columns_wanted = '{serial_physical_column(memory, slice, MASKED_TOP_BIT)};
    if (map == 2) begin
      columns_wanted.push_back(serial_physical_column(memory, slice, MASKED_SECOND_BIT));
    end
    check(masked_columns_only(poweron_pins[1][memory], columns_wanted), $sformatf(
          "%s: memory %0d spares%s after step 3, expected the columns %p alone",
          tag,
          memory,
          tb_model_pkg::spare_text(
              poweron_pins[1][memory]
          ),
          columns_wanted
          ));
    check(masked_apply_verdicts.size() == 3, $sformatf(
          "%s: %0d applies seen, expected 3", tag, masked_apply_verdicts.size()));
    if (masked_apply_verdicts.size() == 3) begin
      check(masked_apply_verdicts[1] == tb_model_pkg::VERDICT_UNCONFIRMED, $sformatf(
            "%s: memory %0d verdict %0d after step 2, expected %0d",
            tag,
            memory,
            masked_apply_verdicts[1],
            tb_model_pkg::VERDICT_UNCONFIRMED
            ));
      check(masked_apply_verdicts[2] == tb_model_pkg::VERDICT_UNREPAIRABLE, $sformatf(
            "%s: memory %0d verdict %0d after round 1, expected %0d",
            tag,
            memory,
            masked_apply_verdicts[2],
            tb_model_pkg::VERDICT_UNREPAIRABLE
            ));
    end
    check(int'(poweron_done_verdict[memory]) == tb_model_pkg::VERDICT_UNREPAIRABLE, $sformatf(
          "%s: memory %0d verdict %0d at done, expected %0d",
          tag,
          memory,
          poweron_done_verdict[memory],
          tb_model_pkg::VERDICT_UNREPAIRABLE
          ));
  end
  tb_fault_pkg::fault_clear();
endtask

// Dispatch, one process per test
initial begin : run_serial_masked_cover
  wait (dispatch_ready);
  if (test_name == "serial_masked_cover") begin
    dispatch_count++;
    test_serial_masked_cover();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_serial_masked
  wait (dispatch_ready);
  if (test_name == "poweron_serial_masked") begin
    dispatch_count++;
    test_poweron_serial_masked();
    dispatch_done = 1'b1;
  end
end
