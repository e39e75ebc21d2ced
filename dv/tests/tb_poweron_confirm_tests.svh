// Power-on sequence with confirmation rounds

localparam logic [7:0] POWERON_SKIPPED = 8'h03;
localparam logic [APB_ADDR_W-1:0] POWERON_REG_SPARE_DEFECT = 12'h0DC;
localparam int POWERON_COMMAND_ENTRIES = 5;
localparam longint unsigned POWERON_WATCHDOG = 64'hFFFF_FFFF;

// ---------------------------------------------------------------------------------------------
// Port watch during the sequence

// Runs are told apart by the applies between them: the first SRAM access after an apply
// starts the next run, and every record that arrives until then belongs to the run before.
bit poweron_watch = 1'b0;
longint unsigned poweron_reset_cycle = 0;
longint unsigned poweron_done_cycle = 0;
bit poweron_done_seen = 1'b0;
bit poweron_done_last = 1'b0;
int poweron_run = -1;
bit poweron_apply_seen = 1'b0;
bit poweron_busy_last = 1'b0;
bit poweron_fuse_last = 1'b0;
bit poweron_irq_last = 1'b0;
int unsigned poweron_fuse_requests = 0;
int unsigned poweron_fuse_starts = 0;
longint unsigned poweron_fuse_first = 0;
longint unsigned poweron_fuse_end = 0;
longint unsigned poweron_irq_rise = 0;
longint unsigned poweron_apply_rise[$];
longint unsigned poweron_apply_fall[$];
longint unsigned poweron_run_first[$];
longint unsigned poweron_run_last[$];
logic [63:0] poweron_run_memories[$];
int poweron_run_reads[tb_model_pkg::POWER_ON_RUNS][NUM_MEM];
logic [63:0] poweron_records[$];
int poweron_record_run[$];
logic [2:0] poweron_done_verdict[NUM_MEM];
tb_model_pkg::spare_word_t poweron_pins[tb_model_pkg::POWER_ON_APPLIES][NUM_MEM];
tb_model_pkg::spare_word_t poweron_done_pins[NUM_MEM];
bit poweron_busy_seen = 1'b0;
longint unsigned poweron_busy_gaps[$];

function automatic tb_model_pkg::spare_word_t poweron_pin_word(input int memory);
  tb_model_pkg::spare_word_t word;
  for (int s = 0; s < 2; s++) begin
    word.row_en[s] = sram_spare_row_en[memory][s];
    word.row[s] = int'(sram_spare_row[memory][s]);
    word.column_en[s] = sram_spare_col_en[memory][s];
    word.column[s] = int'(sram_spare_col[memory][s]);
  end
  return word;
endfunction

always @(posedge clk) begin
  if (poweron_watch) begin
    // Records with the run they came from
    if (rec_valid && rec_ready) begin
      poweron_records.push_back(rec_data);
      poweron_record_run.push_back(poweron_run);
    end

    // Applies and the spares they leave at the pins
    if (repair_busy && !poweron_busy_last) begin
      poweron_apply_rise.push_back(cycle);
      poweron_apply_seen = 1'b1;
    end
    if (!repair_busy && poweron_busy_last) begin
      poweron_apply_fall.push_back(cycle);
      if (poweron_apply_fall.size() <= tb_model_pkg::POWER_ON_APPLIES) begin
        for (int m = 0; m < NUM_MEM; m++) begin
          poweron_pins[poweron_apply_fall.size()-1][m] = poweron_pin_word(m);
        end
      end
    end

    // Runs: first and last SRAM access, and the memories accessed
    if (sram_ce != '0) begin
      if (poweron_apply_seen || poweron_run < 0) begin
        poweron_run++;
        poweron_apply_seen = 1'b0;
        poweron_run_first.push_back(cycle);
        poweron_run_last.push_back(cycle);
        poweron_run_memories.push_back(64'(sram_ce));
      end else begin
        poweron_run_last[poweron_run_last.size()-1] = cycle;
        poweron_run_memories[poweron_run_memories.size()-1] |= 64'(sram_ce);
      end
      if (poweron_run < tb_model_pkg::POWER_ON_RUNS) begin
        for (int m = 0; m < NUM_MEM; m++) begin
          if (sram_ce[m] && !sram_we[m]) poweron_run_reads[poweron_run][m]++;
        end
      end
    end

    // Fuse reads
    if (fuse_req && !poweron_fuse_last) begin
      if (poweron_fuse_requests == 0) poweron_fuse_first = cycle;
      poweron_fuse_requests++;
      if (fuse_addr == '0) poweron_fuse_starts++;
    end
    if (fuse_ack) poweron_fuse_end = cycle;

    if (irq && !poweron_irq_last) poweron_irq_rise = cycle;

    // busy from the start of the sequence to its last record
    if (busy) poweron_busy_seen = 1'b1;
    else if (poweron_busy_seen && !poweron_done_seen && poweron_busy_gaps.size() < 16) begin
      poweron_busy_gaps.push_back(cycle);
    end

    // Verdicts and spares as done rises
    if (done && !poweron_done_last && !poweron_done_seen) begin
      poweron_done_seen  = 1'b1;
      poweron_done_cycle = cycle;
      for (int m = 0; m < NUM_MEM; m++) begin
        poweron_done_verdict[m] = mem_verdict[m];
        poweron_done_pins[m] = poweron_pin_word(m);
      end
    end
  end
  poweron_busy_last <= repair_busy;
  poweron_fuse_last <= fuse_req;
  poweron_irq_last  <= irq;
  poweron_done_last <= done;
end

task automatic poweron_watch_clear();
  poweron_done_seen = 1'b0;
  poweron_run = -1;
  poweron_apply_seen = 1'b0;
  poweron_fuse_requests = 0;
  poweron_fuse_starts = 0;
  poweron_irq_rise = 0;
  poweron_apply_rise.delete();
  poweron_apply_fall.delete();
  poweron_run_first.delete();
  poweron_run_last.delete();
  poweron_run_memories.delete();
  for (int r = 0; r < tb_model_pkg::POWER_ON_RUNS; r++) begin
    for (int m = 0; m < NUM_MEM; m++) poweron_run_reads[r][m] = 0;
  end
  poweron_records.delete();
  poweron_record_run.delete();
  poweron_busy_seen = 1'b0;
  poweron_busy_gaps.delete();
endtask

// ---------------------------------------------------------------------------------------------
// Sequence helpers

// Serial memory with at least four bits and the most rows, at least three
function automatic int poweron_serial_memory(input int group);
  int best;
  best = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    int rows;
    if (!MEM_TABLE[m].serial || MEM_TABLE[m].width < 4) continue;
    if (group >= 0 && int'(MEM_TABLE[m].group) != group) continue;
    rows = int'(MEM_TABLE[m].depth >> MEM_TABLE[m].mux_log2);
    if (rows < 3) continue;
    if (best < 0 || rows > int'(MEM_TABLE[best].depth >> MEM_TABLE[best].mux_log2)) best = m;
  end
  return best;
endfunction

function automatic int poweron_rows(input int memory);
  return int'(MEM_TABLE[memory].depth >> MEM_TABLE[memory].mux_log2);
endfunction

function automatic int poweron_address(input int memory, input int row, input int column_address);
  return (row << MEM_TABLE[memory].mux_log2) | column_address;
endfunction

// Empty fuse image: header with no entries and its CRC
function automatic void poweron_empty_image(ref logic [31:0] words[$]);
  image_entry_t none[$];
  fuse_image(FUSE_VERSION, none, words);
endfunction

// Predict the sequence, then power on with autostart and the stream enabled
task automatic poweron_start(input logic [31:0] image[$], input string tag);
  fuse_write_image(image);
  tb_fault_pkg::monitor_clear_all();
  model_ref.predict_power_on(image);
  poweron_note_prediction(tag);
  sink.clear();
  sink.set_ready();
  poweron_watch_clear();
  poweron_watch = 1'b1;
  autostart = 1'b1;
  rst_n <= 1'b0;
  wait_cycles(4);
  rst_n <= 1'b1;
  @(posedge clk);
  poweron_reset_cycle = cycle;
  wait_core_ready();
  reg_write(REG_CTRL, 32'h1);
  autostart = 1'b0;
endtask

task automatic poweron_wait_done(input string tag);
  longint unsigned limit;
  limit = cycle + 5000000;
  while (!done && cycle < limit) wait_cycles(200);
  check(done, $sformatf("%s: done never rose", tag));
  wait_idle(200000);
  model_drain_stream(20000);
  poweron_watch = 1'b0;
  note($sformatf("%s: done %0d cycles after reset", tag, poweron_done_cycle - poweron_reset_cycle));
endtask

task automatic poweron_note_prediction(input string tag);
  foreach (model_ref.power_steps[i]) begin
    tb_model_pkg::power_step_t step;
    step = model_ref.power_steps[i];
    note($sformatf(
         "%s: model step %0d opcode %0d merge %0d %s",
         tag,
         step.number,
         step.opcode,
         step.merge,
         status_name(
             step.status
         )
         ));
  end
  for (int r = 0; r < model_ref.power_runs; r++) begin
    note($sformatf(
         "%s: model run %0d groups 0x%04h, %0d observations",
         tag,
         r,
         model_ref.run_mask[r],
         model_ref.run_observations[r]
         ));
  end
endtask

// Statuses of the step records as the model predicts them, or ABORTED from a step on
function automatic int poweron_step_status(input int index, input int aborted_from);
  if (aborted_from >= 0 && index >= aborted_from) return int'(ST_ABORTED);
  return model_ref.power_steps[index].status;
endfunction

// Pop the step records and check them against the model. busy must have stayed high from
// the start of the sequence to the record of its last step, which done follows.
task automatic poweron_check_steps(input string tag, input int aborted_from = -1);
  completion_t entry;
  foreach (poweron_busy_gaps[i]) begin
    check(poweron_busy_gaps[i] + 2 >= poweron_done_cycle, $sformatf(
          "%s: busy low %0d cycles after reset, done %0d cycles after reset",
          tag,
          poweron_busy_gaps[i] - poweron_reset_cycle,
          poweron_done_cycle - poweron_reset_cycle
          ));
  end
  check(poweron_busy_seen, $sformatf("%s: busy never rose in the sequence", tag));
  foreach (model_ref.power_steps[index]) begin
    tb_model_pkg::power_step_t step;
    int status;
    step   = model_ref.power_steps[index];
    status = poweron_step_status(index, aborted_from);
    pop_completion(entry);
    check(
        entry.valid && entry.number == step.number && entry.source == SRC_AUTO &&
              entry.opcode == step.opcode && entry.status == status,
        $sformatf(
        "%s, step %0d: valid %0b seq %0d source %0d opcode %0d %s, expected seq %0d opcode %0d %s",
        tag,
        index,
        entry.valid,
        entry.number,
        entry.source,
        entry.opcode,
        status_name(
            entry.status
        ),
        step.number,
        step.opcode,
        status_name(
            status
        )
        ));
  end
endtask

// Records, groups and applies of every run that ran to its end
task automatic poweron_check_runs(input string tag, input int runs_complete);
  logic [31:0] value;
  int errors;
  errors = 0;
  check(poweron_run + 1 == model_ref.power_runs, $sformatf(
        "%s: %0d runs seen at the SRAM ports, the model has %0d",
        tag,
        poweron_run + 1,
        model_ref.power_runs
        ));
  foreach (poweron_record_run[i]) begin
    if (poweron_record_run[i] < 0) begin
      errors++;
      $display("%s: record before the first run: %s", tag, tb_model_pkg::record_text(
               poweron_records[i]));
    end
  end
  reg_read(REG_DROP_COUNT, value);
  check(value == 0, $sformatf("%s: %0d observations dropped", tag, value));
  for (int r = 0; r < model_ref.power_runs && r <= poweron_run; r++) begin
    logic [63:0] records  [$];
    logic [63:0] memories;
    logic [63:0] wanted;
    foreach (poweron_records[i])
    if (poweron_record_run[i] == r) records.push_back(poweron_records[i]);
    model_ref.select_power_run(r);
    if (r < runs_complete) begin
      errors += model_ref.check_log(records, 0, $sformatf("%s, run %0d", tag, r));
    end else begin
      errors += poweron_check_prefix(records, $sformatf("%s, run %0d", tag, r));
    end
    wanted = '0;
    for (int m = 0; m < NUM_MEM; m++) begin
      if (model_ref.lane_enable[m] && model_ref.run_mask[r][model_ref.lane_group[m]]) begin
        wanted[m] = 1'b1;
      end
    end
    memories = poweron_run_memories[r];
    if (r < runs_complete) begin
      check(memories == wanted, $sformatf(
            "%s, run %0d: memories 0x%0h accessed, the model runs 0x%0h", tag, r, memories, wanted
            ));
    end else begin
      check((memories & ~wanted) == '0, $sformatf(
            "%s, run %0d: memories 0x%0h accessed, the model runs 0x%0h", tag, r, memories, wanted
            ));
    end
    note($sformatf(
         "%s, run %0d: %0d records, memories 0x%0h, cycles %0d to %0d",
         tag,
         r,
         records.size(),
         memories,
         poweron_run_first[r] - poweron_reset_cycle,
         poweron_run_last[r] - poweron_reset_cycle
         ));
  end
  check(errors == 0, $sformatf("%s: %0d differences from the model in the run records", tag, errors
        ));
endtask

// Records of a stopped run: every key at most as often as the model predicts
function automatic int poweron_check_prefix(input logic [63:0] records[$], input string tag);
  int unsigned seen[longint unsigned];
  int errors;
  errors = 0;
  foreach (records[i]) begin
    longint unsigned key;
    key = longint'(records[i][47:0]);
    if (seen.exists(key)) seen[key] += 1 + int'(records[i][55:48]);
    else seen[key] = 1 + int'(records[i][55:48]);
  end
  foreach (seen[key]) begin
    int unsigned want;
    want = model_ref.expected.exists(key) ? model_ref.expected[key] : 0;
    if (seen[key] > want) begin
      errors++;
      $display("%s: logged %0d, at most %0d expected, of %s", tag, seen[key], want,
               tb_model_pkg::record_text(64'(key)));
    end
  end
  return errors;
endfunction

// Spares at the pins after each apply, and at done, against the model
task automatic poweron_check_applies(input string tag, input int applies);
  check(poweron_apply_fall.size() == applies, $sformatf(
        "%s: %0d applies seen at repair_busy, expected %0d", tag, poweron_apply_fall.size(), applies
        ));
  for (int a = 0; a < applies && a < poweron_apply_fall.size(); a++) begin
    for (int m = 0; m < NUM_MEM; m++) begin
      poweron_check_word(poweron_pins[a][m], model_ref.applied[a][m], m, $sformatf(
                         "%s, apply %0d", tag, a),
                         a == 0 || a > model_ref.power_runs ? 0 : model_ref.run_verdict[a-1][m]);
    end
  end
endtask

// The spares of a memory that its last analysis found unrepairable are not specified
task automatic poweron_check_word(input tb_model_pkg::spare_word_t seen,
                                  input tb_model_pkg::spare_word_t want, input int memory,
                                  input string tag, input int verdict = -1);
  bit alternative;
  if (verdict < 0) verdict = model_ref.verdict[memory];
  if (verdict == tb_model_pkg::VERDICT_UNREPAIRABLE) begin
    note($sformatf(
         "%s: memory %0d is unrepairable, its spares%s are not compared",
         tag,
         memory,
         tb_model_pkg::spare_text(
             seen
         )
         ));
    return;
  end
  check(model_ref.repair_matches(memory, seen, want, alternative), $sformatf(
        "%s: memory %0d spares%s, the model applies%s",
        tag,
        memory,
        tb_model_pkg::spare_text(
            seen
        ),
        tb_model_pkg::spare_text(
            want
        )
        ));
  if (alternative) begin
    note($sformatf(
         "%s: memory %0d spares%s, another cover than the model's%s",
         tag,
         memory,
         tb_model_pkg::spare_text(
             seen
         ),
         tb_model_pkg::spare_text(
             want
         )
         ));
  end
endtask

// Verdicts at done, the registers after it, and the defective-spare flags
task automatic poweron_check_results(input string tag);
  logic [31:0] verdicts[8];
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] tested_low;
  logic [31:0] tested_high;
  logic [31:0] value;
  int errors;
  int design_verdicts[tb_model_pkg::MODEL_MEM_MAX];
  check(poweron_done_seen, $sformatf("%s: done rise not seen", tag));
  for (int m = 0; m < NUM_MEM; m++) begin
    check(int'(poweron_done_verdict[m]) == model_ref.verdict[m], $sformatf(
          "%s: memory %0d verdict %0d at done, model %0d",
          tag,
          m,
          poweron_done_verdict[m],
          model_ref.verdict[m]
          ));
  end
  read_verdicts(verdicts);
  for (int m = 0; m < NUM_MEM; m++) design_verdicts[m] = int'(verdict_of(verdicts, m));
  reg_read(REG_FAIL_LO, low);
  reg_read(REG_FAIL_HI, high);
  reg_read(REG_TESTED_LO, tested_low);
  reg_read(REG_TESTED_HI, tested_high);
  errors = model_ref.check_results({high, low}, {tested_high, tested_low}, design_verdicts, tag,
                                   BUILD_HAS_BIRA);
  check(errors == 0, $sformatf("%s: %0d differences in flags and verdicts", tag, errors));
  for (int m = 0; m < NUM_MEM; m++) begin
    reg_write(REG_REPAIR_SEL, 32'(m));
    reg_read(POWERON_REG_SPARE_DEFECT, value);
    check(value[3:0] == model_ref.defect_flags(m), $sformatf(
          "%s: memory %0d SPARE_DEFECT %04b, model %04b",
          tag,
          m,
          value[3:0],
          model_ref.defect_flags(
              m
          )
          ));
  end
  reg_read(REG_STATUS, value);
  check(value[8] && !value[9], $sformatf("%s: STATUS 0x%08h after the sequence", tag, value));
endtask

// Active repair word of one memory through REPAIR_SEL
task automatic poweron_read_repair(input int memory, output tb_model_pkg::spare_word_t word);
  logic [31:0] low;
  logic [31:0] high;
  reg_write(REG_REPAIR_SEL, 32'(memory));
  reg_read(REG_REPAIR_LO, low);
  reg_read(REG_REPAIR_HI, high);
  word = tb_model_pkg::spare_word_unpack({high[23:0], low});
endtask

task automatic poweron_check_active(input string tag);
  for (int m = 0; m < NUM_MEM; m++) begin
    tb_model_pkg::spare_word_t word;
    poweron_read_repair(m, word);
    poweron_check_word(word, model_ref.active[m], m, $sformatf("%s, REPAIR", tag));
    poweron_check_word(poweron_done_pins[m], model_ref.active[m], m, $sformatf(
                       "%s, pins at done", tag));
  end
endtask

// Whole check of a sequence that ran to its end
task automatic poweron_check_all(input string tag);
  poweron_check_steps(tag);
  poweron_check_runs(tag, model_ref.power_runs);
  poweron_check_applies(tag, model_ref.power_applies);
  poweron_check_results(tag);
  poweron_check_active(tag);
endtask

// A later run of the memory's group from software passes over the applied repair
task automatic poweron_following_run(input int memory, input string tag);
  int group;
  group = model_ref.lane_group[memory];
  model_run(group_bit(group), tb_model_pkg::PROGRAM_DIAG_RS, 0, 1'b1, READOUT_STREAM);
  model_check($sformatf("%s, following run", tag));
  check(model_ref.verdict[memory] == tb_model_pkg::VERDICT_PASS, $sformatf(
        "%s: the model gives memory %0d verdict %0d in the following run, the test expects pass",
        tag,
        memory,
        model_ref.verdict[memory]
        ));
  check(!mem_fail[memory], $sformatf("%s: memory %0d failed the following run", tag, memory));
endtask

// The model must see the scenario that the test is written for
task automatic poweron_expect_model(input int memory, input int verdict_after_run,
                                    input int verdict_at_done, input int runs, input string tag);
  check(model_ref.power_runs == runs, $sformatf(
        "%s: the model runs %0d times, the test expects %0d", tag, model_ref.power_runs, runs));
  check(model_ref.run_verdict[0][memory] == verdict_after_run, $sformatf(
        "%s: the model gives memory %0d verdict %0d after step 2, the test expects %0d",
        tag,
        memory,
        model_ref.run_verdict[0][memory],
        verdict_after_run
        ));
  check(model_ref.verdict[memory] == verdict_at_done, $sformatf(
        "%s: the model gives memory %0d verdict %0d at done, the test expects %0d",
        tag,
        memory,
        model_ref.verdict[memory],
        verdict_at_done
        ));
endtask

// Stuck cells of one serial word at the same bits in the given rows
function automatic void poweron_stuck_word(input int memory, input int rows[$],
                                           input int column_address, input int bits[$],
                                           input bit value);
  foreach (rows[i]) begin
    foreach (bits[j]) begin
      model_stuck(memory, poweron_address(memory, rows[i], column_address), bits[j], value);
    end
  end
endfunction

// Distinct random rows of one memory
function automatic void poweron_draw_rows(input int memory, input int count, ref int rows[$]);
  rows.delete();
  while (rows.size() < count) begin
    int row;
    row = $urandom_range(poweron_rows(memory) - 1);
    if (!tb_model_pkg::holds(rows, row)) rows.push_back(row);
  end
endfunction

// ---------------------------------------------------------------------------------------------
// Tests

// One stuck cell in a serial memory: round 1 reruns its group and confirms the repair, round
// 2 is left out, and a later run passes
task automatic test_poweron_serial_stuck();
  logic [31:0] image[$];
  int memory;
  int rows[$];
  int bit_index;
  int column_address;
  bit value;
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;
  memory = poweron_serial_memory(-1);
  check(memory >= 0, "no serial memory with three rows and four bits");
  if (memory < 0) return;
  poweron_draw_rows(memory, 1, rows);
  column_address = $urandom_range((1 << MEM_TABLE[memory].mux_log2) - 1);
  bit_index = 1 + $urandom_range(int'(MEM_TABLE[memory].width) - 3);
  value = 1'(test_seed);
  poweron_stuck_word(memory, rows, column_address, '{bit_index}, value);
  note($sformatf(
       "memory %0d address %0d: stuck-at-%0d at bit %0d",
       memory,
       poweron_address(
           memory, rows[0], column_address
       ),
       value,
       bit_index
       ));
  poweron_empty_image(image);
  poweron_start(image, "serial stuck cell");
  poweron_expect_model(memory, tb_model_pkg::VERDICT_UNCONFIRMED, tb_model_pkg::VERDICT_REPAIRABLE,
                       2, "serial stuck cell");
  poweron_wait_done("serial stuck cell");
  poweron_check_all("serial stuck cell");
  poweron_following_run(memory, "serial stuck cell");
  tb_fault_pkg::fault_clear();
endtask

// Two stuck-at-1 bits in one serial word in three rows: step 2 locates the lower bit, round
// 1 the upper one, and round 2 confirms both columns
task automatic test_poweron_two_bits();
  logic [31:0] image[$];
  int memory;
  int rows[$];
  int low_bit;
  int high_bit;
  int column_address;
  int width;
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;
  memory = poweron_serial_memory(-1);
  check(memory >= 0, "no serial memory with three rows and four bits");
  if (memory < 0) return;
  width = int'(MEM_TABLE[memory].width);
  poweron_draw_rows(memory, 3, rows);
  column_address = $urandom_range((1 << MEM_TABLE[memory].mux_log2) - 1);
  low_bit = 1 + $urandom_range(width - 4);
  high_bit = low_bit + 1 + $urandom_range(width - 3 - low_bit);
  poweron_stuck_word(memory, rows, column_address, '{low_bit, high_bit}, 1'b1);
  note($sformatf(
       "memory %0d rows %p: stuck-at-1 at bits %0d and %0d", memory, rows, low_bit, high_bit));
  poweron_empty_image(image);
  poweron_start(image, "two bits");
  poweron_expect_model(memory, tb_model_pkg::VERDICT_UNCONFIRMED, tb_model_pkg::VERDICT_REPAIRABLE,
                       3, "two bits");
  poweron_wait_done("two bits");
  poweron_check_all("two bits");
  poweron_following_run(memory, "two bits");
  tb_fault_pkg::fault_clear();
endtask

// Three bits in one word of one row and two in two more rows: the rounds take both spare
// columns, and round 2 puts a spare row on the third bit, which stays unconfirmed at done
task automatic test_poweron_still_unconfirmed();
  logic [31:0] image[$];
  int memory;
  int rows[$];
  int bits[$];
  int column_address;
  int width;
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;
  memory = poweron_serial_memory(-1);
  check(memory >= 0, "no serial memory with three rows and four bits");
  if (memory < 0 || MEM_TABLE[memory].width < 6) return;
  width = int'(MEM_TABLE[memory].width);
  poweron_draw_rows(memory, 3, rows);
  column_address = $urandom_range((1 << MEM_TABLE[memory].mux_log2) - 1);
  bits.push_back(1 + $urandom_range(width / 2 - 2));
  bits.push_back(bits[0] + 1 + $urandom_range(width / 4));
  bits.push_back(bits[1] + 1 + $urandom_range(width - 3 - bits[1]));
  poweron_stuck_word(memory, rows, column_address, '{bits[0], bits[1]}, 1'b1);
  poweron_stuck_word(memory, '{rows[0]}, column_address, '{bits[2]}, 1'b1);
  note($sformatf(
       "memory %0d rows %p: stuck-at-1 at bits %0d and %0d, and %0d in row %0d",
       memory,
       rows,
       bits[0],
       bits[1],
       bits[2],
       rows[0]
       ));
  poweron_empty_image(image);
  poweron_start(image, "still unconfirmed");
  poweron_expect_model(memory, tb_model_pkg::VERDICT_UNCONFIRMED, tb_model_pkg::VERDICT_UNCONFIRMED,
                       3, "still unconfirmed");
  poweron_wait_done("still unconfirmed");
  poweron_check_all("still unconfirmed");
  poweron_following_run(memory, "still unconfirmed");
  tb_fault_pkg::fault_clear();
endtask

// Faults in parallel memories only, one of them unrepairable: no memory is unconfirmed, so
// both rounds post SKIPPED and nothing runs after step 3
task automatic test_poweron_parallel_only();
  logic [31:0] image[$];
  int faulty[$];
  model_setup();
  if (!BUILD_HAS_BIRA) return;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (MEM_TABLE[m].serial || poweron_rows(m) < 5 || MEM_TABLE[m].width < 5) continue;
    if (faulty.size() < 2) faulty.push_back(m);
  end
  check(faulty.size() == 2, "fewer than two parallel memories with five rows and five bits");
  if (faulty.size() < 2) return;

  // Five cells on a diagonal make the first memory unrepairable, one cell the second repairable
  for (int k = 0; k < 5; k++)
    model_stuck(faulty[0], poweron_address(faulty[0], k, 0), k, 1'($urandom));
  model_stuck(faulty[1], $urandom_range(int'(MEM_TABLE[faulty[1]].depth) - 1), $urandom_range(
              int'(MEM_TABLE[faulty[1]].width) - 1), 1'($urandom));
  poweron_empty_image(image);
  poweron_start(image, "parallel only");
  poweron_expect_model(faulty[0], tb_model_pkg::VERDICT_UNREPAIRABLE,
                       tb_model_pkg::VERDICT_UNREPAIRABLE, 1, "parallel only");
  poweron_expect_model(faulty[1], tb_model_pkg::VERDICT_REPAIRABLE,
                       tb_model_pkg::VERDICT_REPAIRABLE, 1, "parallel only");
  for (int index = 4; index < 8; index++) begin
    check(model_ref.power_steps[index].status == int'(POWERON_SKIPPED), $sformatf(
          "parallel only: the model does not leave out step %0d", index));
  end
  poweron_wait_done("parallel only");
  poweron_check_all("parallel only");
  tb_fault_pkg::fault_clear();
endtask

// One serial group with a stuck cell and another serial group clean: only the faulty group
// runs again, and a clean memory of that group stays pass
task automatic test_poweron_one_group();
  logic [31:0] image[$];
  int groups[$];
  int group;
  int memory;
  int rows[$];
  int bit_index;
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;
  for (int g = 0; g < NUM_GROUP; g++) begin
    if (used_groups() [g] && group_serial(g) && poweron_serial_memory(g) >= 0) groups.push_back(g);
  end
  check(groups.size() >= 2, "fewer than two serial groups with a memory of three rows");
  if (groups.size() < 2) return;
  group  = groups[test_seed%groups.size()];
  memory = poweron_serial_memory(group);
  poweron_draw_rows(memory, 1, rows);
  bit_index = 1 + $urandom_range(int'(MEM_TABLE[memory].width) - 3);
  poweron_stuck_word(memory, rows, 0, '{bit_index}, 1'b1);
  note($sformatf(
       "memory %0d of group %0d row %0d: stuck-at-1 at bit %0d", memory, group, rows[0], bit_index
       ));
  poweron_empty_image(image);
  poweron_start(image, "one group");
  poweron_expect_model(memory, tb_model_pkg::VERDICT_UNCONFIRMED, tb_model_pkg::VERDICT_REPAIRABLE,
                       2, "one group");
  check(model_ref.run_mask[1] == (1 << group), $sformatf(
        "one group: the model reruns groups 0x%04h, the test expects group %0d alone",
        model_ref.run_mask[1],
        group
        ));
  poweron_wait_done("one group");
  poweron_check_all("one group");
  tb_fault_pkg::fault_clear();
endtask

// Serial word with two stuck bits in three rows, so both rounds run
task automatic poweron_two_bit_faults(output int memory);
  int rows[$];
  int low_bit;
  int column_address;
  memory = poweron_serial_memory(-1);
  poweron_draw_rows(memory, 3, rows);
  column_address = $urandom_range((1 << MEM_TABLE[memory].mux_log2) - 1);
  low_bit = 1 + $urandom_range(int'(MEM_TABLE[memory].width) - 4);
  poweron_stuck_word(memory, rows, column_address, '{low_bit, low_bit + 2}, 1'b1);
endtask

// Wait until the given step is under way: a run by its first SRAM access, an apply by
// repair_busy. Run k of the sequence is step 2 + 2k, apply k is step 1 + 2k.
task automatic poweron_wait_step(input int step, input string tag);
  longint unsigned limit;
  limit = cycle + 3000000;
  if (step % 2 == 0) begin
    while (poweron_run < (step - 2) / 2 && cycle < limit) @(posedge clk);
  end else begin
    while (poweron_apply_rise.size() < (step + 1) / 2 && cycle < limit) @(posedge clk);
  end
  check(cycle < limit, $sformatf("%s: step %0d never started", tag, step));
endtask

// Results after an abort stopped the sequence from a step on: steps and records up to it,
// the memories of a stopped run incomplete unless they made every read, the repairs of the
// applies before it
task automatic poweron_check_aborted(input int first_aborted, input bit run_stopped,
                                     input string tag);
  int runs_complete;
  int applies_complete;
  runs_complete = first_aborted <= 2 ? 0 : (first_aborted - 1) / 2;
  applies_complete = first_aborted / 2;
  poweron_check_steps(tag, first_aborted);
  poweron_check_runs_aborted(tag, runs_complete, run_stopped);

  // Predicted state after the last complete step
  if (runs_complete > 0) begin
    for (int m = 0; m < NUM_MEM; m++) begin
      model_ref.verdict[m] = model_ref.run_verdict[runs_complete-1][m];
      model_ref.active[m]  = model_ref.applied[applies_complete-1][m];
    end
  end

  // A memory of the stopped run keeps the verdict of the complete run only when it made
  // every read of it
  if (run_stopped) begin
    for (int m = 0; m < NUM_MEM; m++) begin
      if (!(model_ref.lane_enable[m] && model_ref.run_mask[runs_complete][model_ref.lane_group[m]]))
        continue;
      if (poweron_run_reads[runs_complete][m] >= model_ref.run_sram_reads[runs_complete][m]) begin
        model_ref.verdict[m] = model_ref.run_verdict[runs_complete][m];
        note($sformatf("%s: memory %0d made every read of the stopped run", tag, m));
      end else begin
        model_ref.verdict[m] = tb_model_pkg::VERDICT_INCOMPLETE;
      end
    end
  end
  for (int m = 0; m < NUM_MEM; m++) begin
    check(int'(poweron_done_verdict[m]) == model_ref.verdict[m], $sformatf(
          "%s: memory %0d verdict %0d at done, expected %0d",
          tag,
          m,
          poweron_done_verdict[m],
          model_ref.verdict[m]
          ));
    poweron_check_word(poweron_done_pins[m], model_ref.active[m], m, $sformatf(
                       "%s, pins at done", tag));
  end
  check(poweron_done_seen, $sformatf("%s: done rise not seen", tag));
endtask

task automatic poweron_check_runs_aborted(input string tag, input int runs_complete,
                                          input bit run_stopped);
  int errors;
  errors = 0;
  for (int r = 0; r <= poweron_run; r++) begin
    logic [63:0] records[$];
    foreach (poweron_records[i])
    if (poweron_record_run[i] == r) records.push_back(poweron_records[i]);
    model_ref.select_power_run(r);
    if (r < runs_complete)
      errors += model_ref.check_log(records, 0, $sformatf("%s, run %0d", tag, r));
    else errors += poweron_check_prefix(records, $sformatf("%s, run %0d", tag, r));
  end
  check(poweron_run + 1 == runs_complete + int'(run_stopped), $sformatf(
        "%s: %0d runs seen, %0d complete before the abort", tag, poweron_run + 1, runs_complete));
  check(errors == 0, $sformatf("%s: %0d differences from the model in the run records", tag, errors
        ));
endtask

// ABORT during the confirmation run of round 1, its apply, and the run of round 2. The step
// under way and every step after it post ABORTED, and a command afterwards takes number 8.
task automatic test_poweron_abort_confirm();
  logic [31:0] image[$];
  int memory;
  int targets[3] = '{4, 5, 6};
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;
  poweron_two_bit_faults(memory);
  poweron_empty_image(image);
  foreach (targets[t]) begin
    string tag;
    bit error;
    bit run_stopped;
    int delay;
    tag = $sformatf("abort in step %0d", targets[t]);
    poweron_start(image, tag);
    check(model_ref.power_runs == 3, $sformatf(
          "%s: the model runs %0d times, the test expects 3", tag, model_ref.power_runs));
    poweron_wait_step(targets[t], tag);
    delay = targets[t] % 2 == 0 ? 20 + $urandom_range(20000) : 10 + $urandom_range(400);
    wait_cycles(delay);
    run_stopped = targets[t] % 2 == 0 && sram_ce != '0;
    apb.write(REG_ABORT, 32'h1, error);
    check(!error, $sformatf("%s: ABORT write got PSLVERR", tag));
    note($sformatf("%s: ABORT %0d cycles into the step", tag, delay));
    poweron_wait_done(tag);
    poweron_check_aborted(targets[t], run_stopped, tag);
    submit_ok(command_word(CMD_CLEAR_LOG));
    expect_completion(5000, 8, CMD_CLEAR_LOG, SRC_APB, ST_OK, $sformatf(
                      "%s: command afterwards", tag));
  end
  tb_fault_pkg::fault_clear();
endtask

// ABORT swept across the end of step 3, where round 1 is decided. Step 3 or step 4 is the
// first to post ABORTED. Step 4 either never ran, and the verdicts of step 2 stay, or was
// stopped, and its group reads incomplete. The later offsets reach into the confirmation run.
task automatic test_poweron_abort_decide();
  logic [31:0] image[$];
  int memory;
  int first_aborted[int];
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;
  poweron_two_bit_faults(memory);
  poweron_empty_image(image);
  for (int offset = -4; offset <= 20; offset += 2) begin
    string tag;
    completion_t entry;
    bit error;
    int aborted_at;
    bit run_started;
    bit stopped;
    longint unsigned target;
    tag = $sformatf("abort %0d cycles after the end of the merging shift", offset);
    poweron_start(image, tag);
    poweron_wait_step(3, tag);

    // Every apply takes the same chain time, so the fall of step 3 is known from step 1
    target = poweron_apply_rise[1] + (poweron_apply_fall[0] - poweron_apply_rise[0]) +
        longint'(offset);
    while (cycle < target) @(posedge clk);
    apb.write(REG_ABORT, 32'h1, error);
    check(!error, $sformatf("%s: ABORT write got PSLVERR", tag));
    poweron_wait_done(tag);

    // Find the first aborted step from the records
    aborted_at = -1;
    for (int index = 0; index < 8; index++) begin
      pop_completion(entry);
      check(entry.valid && entry.number == index && entry.source == SRC_AUTO, $sformatf(
            "%s, step %0d: valid %0b seq %0d source %0d",
            tag,
            index,
            entry.valid,
            entry.number,
            entry.source
            ));
      if (entry.status == ST_ABORTED && aborted_at < 0) aborted_at = index;
      if (aborted_at >= 0) begin
        check(entry.status == ST_ABORTED, $sformatf(
              "%s, step %0d: %s after an aborted step", tag, index, status_name(entry.status)));
      end else begin
        check(entry.status == model_ref.power_steps[index].status, $sformatf(
              "%s, step %0d: %s", tag, index, status_name(entry.status)));
      end
    end
    pop_completion(entry);
    check(!entry.valid, $sformatf("%s: a record after step 7", tag));
    check(aborted_at inside {3, 4}, $sformatf("%s: first aborted step %0d", tag, aborted_at));
    run_started = poweron_run >= 1;
    note($sformatf(
         "%s: first aborted step %0d, SRAM accesses over %0d cycles in round 1",
         tag,
         aborted_at,
         run_started ? poweron_run_last[1] - poweron_run_first[1] + 1 : 0
         ));
    if (first_aborted.exists(aborted_at)) first_aborted[aborted_at]++;
    else first_aborted[aborted_at] = 1;
    check(!(aborted_at == 3 && run_started), $sformatf(
          "%s: the confirmation run started although step 3 was aborted", tag));

    // A run stopped before its first SRAM access cannot be told from one that never started
    // at the ports, so its group reads either incomplete or the verdicts of step 2, the same
    // for every memory of the group
    stopped = 1'b0;
    for (int m = 0; m < NUM_MEM; m++) begin
      if (model_ref.run_mask[1][model_ref.lane_group[m]] &&
          int'(poweron_done_verdict[m]) == tb_model_pkg::VERDICT_INCOMPLETE) begin
        stopped = 1'b1;
      end
    end
    check(!run_started || stopped, $sformatf(
          "%s: the confirmation run made SRAM accesses, but its group is not incomplete", tag));
    check(aborted_at == 4 || !stopped, $sformatf(
          "%s: step 3 was aborted, but the group of round 1 reads incomplete", tag));
    if (stopped) note($sformatf("%s: group of round 1 incomplete", tag));
    else note($sformatf("%s: group of round 1 keeps the verdicts of step 2", tag));

    // Step 3 has activated its words before its shift ended, so they stay
    for (int m = 0; m < NUM_MEM; m++) begin
      int want;
      want = stopped && model_ref.run_mask[1][model_ref.lane_group[m]] ?
          tb_model_pkg::VERDICT_INCOMPLETE : model_ref.run_verdict[0][m];
      check(
          int'(poweron_done_verdict[m]) == want, $sformatf(
          "%s: memory %0d verdict %0d at done, expected %0d", tag, m, poweron_done_verdict[m], want
          ));
      poweron_check_word(poweron_done_pins[m], model_ref.applied[1][m], m, $sformatf(
                         "%s, pins at done", tag));
    end
    submit_ok(command_word(CMD_CLEAR_LOG));
    expect_completion(5000, 8, CMD_CLEAR_LOG, SRC_APB, ST_OK, $sformatf(
                      "%s: command afterwards", tag));
  end
  foreach (first_aborted[step]) begin
    note($sformatf("first aborted step %0d in %0d rounds of the sweep", step, first_aborted[step]));
  end
  tb_fault_pkg::fault_clear();
endtask

// SOFT_RESET written during the confirmation run waits for step 7, takes number 8, and then
// clears the verdicts and keeps done, the repairs and the flags
task automatic test_poweron_soft_reset_confirm();
  logic [31:0] image[$];
  logic [31:0] value;
  completion_t entry;
  int memory;
  int rows[$];
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;
  memory = poweron_serial_memory(-1);
  poweron_draw_rows(memory, 1, rows);
  poweron_stuck_word(memory, rows, 0, '{2}, 1'($urandom));
  poweron_empty_image(image);
  poweron_start(image, "soft reset");
  check(model_ref.power_runs == 2, "soft reset: the model does not run round 1");
  poweron_wait_step(4, "soft reset");
  wait_cycles(10 + $urandom_range(5000));
  submit_ok(command_word(CMD_SOFT_RESET));
  note("soft reset written during the confirmation run");
  reg_read(REG_STATUS, value);
  check(value[9] && !done, $sformatf(
        "soft reset: STATUS 0x%08h, done %0b after the write", value, done));
  poweron_wait_done("soft reset");

  // Results at done are those of the sequence
  poweron_check_steps("soft reset");
  expect_completion(5000, 8, CMD_SOFT_RESET, SRC_APB, ST_OK, "soft reset record");
  pop_completion(entry);
  check(!entry.valid, "soft reset: a record after the soft reset");
  poweron_check_runs("soft reset", model_ref.power_runs);
  poweron_check_applies("soft reset", model_ref.power_applies);
  for (int m = 0; m < NUM_MEM; m++) begin
    check(int'(poweron_done_verdict[m]) == model_ref.verdict[m], $sformatf(
          "soft reset: memory %0d verdict %0d at done, model %0d",
          m,
          poweron_done_verdict[m],
          model_ref.verdict[m]
          ));
  end

  // Soft reset afterwards: verdicts not tested, done kept, repairs and flags kept
  model_ref.reset_results();
  for (int m = 0; m < NUM_MEM; m++) begin
    check(mem_verdict[m] == 3'd0, $sformatf(
          "soft reset: memory %0d verdict %0d after it", m, mem_verdict[m]));
  end
  check(done, "soft reset: done fell");
  reg_read(REG_STATUS, value);
  check(value[8] && !value[9], $sformatf("soft reset: STATUS 0x%08h after it", value));
  poweron_check_active("soft reset");

  // The sequence does not start again
  poweron_watch = 1'b1;
  wait_cycles(3000);
  poweron_watch = 1'b0;
  check(poweron_fuse_starts == 1, $sformatf("soft reset: %0d fuse loads", poweron_fuse_starts));
  check(poweron_apply_fall.size() == model_ref.power_applies, "soft reset: an apply after it");
  check(poweron_run + 1 == model_ref.power_runs, "soft reset: a run after it");
  tb_fault_pkg::fault_clear();
endtask

// A TAP command written during the confirmation run, then a TAP reset: the steps go on as
// predicted, and the TAP command posts ABORTED after step 7 with number 8
task automatic test_poweron_tap_reset_confirm();
  logic [31:0] image[$];
  completion_t entry;
  bit error;
  bit completed;
  int memory;
  int rows[$];
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL || !BUILD_HAS_TAP) return;
  memory = poweron_serial_memory(-1);
  poweron_draw_rows(memory, 1, rows);
  poweron_stuck_word(memory, rows, 1, '{1}, 1'b1);
  poweron_empty_image(image);
  poweron_start(image, "TAP reset");
  poweron_wait_step(4, "TAP reset");
  wait_cycles(10 + $urandom_range(3000));
  tap.reg_write(REG_CMD, command_word(CMD_CLEAR_LOG), error, completed);
  check(completed && !error, "TAP reset: TAP command during the confirmation run not accepted");
  check(!done, "TAP reset: the sequence ended before the TAP reset");
  tap.reset_trst(20, 0);
  tap.reset_tms();
  note("TAP reset during the confirmation run");
  poweron_wait_done("TAP reset");
  poweron_check_steps("TAP reset");
  expect_completion(5000, 8, CMD_CLEAR_LOG, SRC_TAP, ST_ABORTED, "TAP command after a TAP reset");
  pop_completion(entry);
  check(!entry.valid, "TAP reset: a record after the TAP command");
  poweron_check_runs("TAP reset", model_ref.power_runs);
  poweron_check_applies("TAP reset", model_ref.power_applies);
  poweron_check_results("TAP reset");
  poweron_check_active("TAP reset");
  tb_fault_pkg::fault_clear();
endtask

// Commands and a locked write during the confirmation run. With the four records of steps 0
// to 3 unread one command fits. A pop frees one more entry. The commands run after step 7.
task automatic test_poweron_command_confirm();
  logic [31:0] image[$];
  logic [31:0] value;
  completion_t entry;
  bit error;
  bit completed;
  int unsigned cycles;
  int memory;
  int rows[$];
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;
  memory = poweron_serial_memory(-1);
  poweron_draw_rows(memory, 1, rows);
  poweron_stuck_word(memory, rows, 0, '{1 + $urandom_range(2)}, 1'($urandom));
  poweron_empty_image(image);
  poweron_start(image, "commands");
  poweron_wait_step(4, "commands");
  wait_cycles(10 + $urandom_range(3000));

  // Locked register
  reg_write(REG_ERROR, 32'h0);
  apb.write(REG_BUDGET, 32'h0, error);
  check(error, "commands: BUDGET write during the confirmation run not rejected");
  reg_expect(REG_ERROR, {8'h0, 16'd1, ST_LOCKED}, 32'hFFFF_FFFF, "commands: ERROR after BUDGET");
  reg_expect(REG_BUDGET, 32'h3FF, 32'hFFFF_FFFF, "commands: BUDGET after the locked write");

  // One command beside the four unread records, then the queue is full
  reg_write(REG_ERROR, 32'h0);
  submit(command_word(CMD_CLEAR_LOG), error, cycles);
  check(!error, "commands: APB command during the confirmation run rejected");
  if (BUILD_HAS_TAP) begin
    tap.reg_write(REG_CMD, command_word(CMD_CLEAR_LOG), error, completed);
    check(completed && error, "commands: TAP command accepted past the five entries");
    reg_expect(REG_ERROR, {8'h0, 16'd1, ST_QUEUE_FULL}, 32'hFFFF_FFFF,
               "commands: ERROR after the TAP command");
  end

  // Pop the record of step 0, then the TAP command fits
  pop_completion(entry);
  check(entry.valid && entry.number == 0 && entry.opcode == CMD_FUSE_LOAD, $sformatf(
        "commands: first record seq %0d opcode %0d", entry.number, entry.opcode));
  if (BUILD_HAS_TAP) begin
    tap.reg_write(REG_CMD, command_word(CMD_CLEAR_LOG), error, completed);
    check(completed && !error, "commands: TAP command rejected after a pop");
  end else begin
    submit_ok(command_word(CMD_CLEAR_LOG));
  end
  reg_write(REG_ERROR, 32'h0);
  submit(command_word(CMD_CLEAR_LOG), error, cycles);
  check(error, "commands: a third command accepted");
  reg_expect(REG_ERROR, {8'h0, 16'd1, ST_QUEUE_FULL}, 32'hFFFF_FFFF,
             "commands: ERROR after the third command");
  check(!done, "commands: the sequence ended before the commands were written");
  poweron_wait_done("commands");

  // Steps 1 to 7, then the two commands
  for (int index = 1; index < 8; index++) begin
    tb_model_pkg::power_step_t step;
    step = model_ref.power_steps[index];
    pop_completion(entry);
    check(
        entry.valid && entry.number == index && entry.source == SRC_AUTO &&
              entry.opcode == step.opcode && entry.status == step.status,
        $sformatf(
        "commands, step %0d: seq %0d source %0d opcode %0d %s, expected %s",
        index,
        entry.number,
        entry.source,
        entry.opcode,
        status_name(
            entry.status
        ),
        status_name(
            step.status
        )
        ));
  end
  expect_completion(5000, 8, CMD_CLEAR_LOG, SRC_APB, ST_OK, "commands: APB command");
  expect_completion(5000, 9, CMD_CLEAR_LOG, BUILD_HAS_TAP ? SRC_TAP : SRC_APB, ST_OK,
                    "commands: second command");
  pop_completion(entry);
  check(!entry.valid, "commands: an extra record");
  poweron_check_runs("commands", model_ref.power_runs);
  poweron_check_applies("commands", model_ref.power_applies);
  poweron_check_results("commands");

  // Unlocked once the commands have ended
  reg_write(REG_BUDGET, 32'h155);
  reg_expect(REG_BUDGET, 32'h155, 32'hFFFF_FFFF, "commands: BUDGET after the sequence");
  reg_write(REG_BUDGET, 32'h3FF);
  tb_fault_pkg::fault_clear();
endtask

// Cycles from reset to done against the bound of the specification: one fuse load, at most
// four applies of the chain time and three runs each within WATCHDOG, at most 2 cycles from a
// record to the next step, and one cycle for a left-out step
task automatic test_poweron_bound();
  logic [31:0] image[$];
  logic [31:0] value;
  longint unsigned total;
  longint unsigned bound;
  longint unsigned fuse_bound;
  longint unsigned apply_bound;
  longint unsigned busy_total;
  longint unsigned run_total;
  int memory;
  int rows[$];
  int skipped;
  model_setup();
  memory = poweron_serial_memory(-1);
  if (memory >= 0) begin
    poweron_draw_rows(memory, 1, rows);
    poweron_stuck_word(memory, rows, 0, '{1}, 1'b0);
  end
  poweron_empty_image(image);
  poweron_start(image, "bound");

  // Clear IRQ_STATUS[0] once step 5 has started, so irq rises with its record
  reg_write(REG_IRQ_ENABLE, 32'h1);
  if (BUILD_HAS_BIRA && model_ref.power_steps[5].status != int'(POWERON_SKIPPED)) begin
    poweron_wait_step(5, "bound");
    reg_write(REG_IRQ_STATUS, 32'h1);
  end
  poweron_wait_done("bound");
  total = poweron_done_cycle - poweron_reset_cycle;

  // Bound of the specification
  fuse_bound = longint'(3 * NUM_MEM + 2) * 256;
  apply_bound = longint'(2 * NUM_MEM * 56 + NUM_MEM + 10);
  skipped = 0;
  foreach (model_ref.power_steps[i]) begin
    if (model_ref.power_steps[i].status == int'(POWERON_SKIPPED)) skipped++;
  end
  bound = fuse_bound + longint'(model_ref.power_applies) * apply_bound +
      longint'(model_ref.power_runs) * POWERON_WATCHDOG +
      2 * longint'(model_ref.power_steps.size() - 1) + longint'(skipped);
  note($sformatf("bound: %0d cycles from reset to done, bound %0d", total, bound));
  check(total <= bound, $sformatf("bound: %0d cycles, bound %0d", total, bound));

  // Its parts at the ports: one fuse load, the applies each within the chain time
  check(poweron_fuse_starts == 1, $sformatf("bound: %0d fuse loads", poweron_fuse_starts));
  check(poweron_fuse_end - poweron_fuse_first < longint'(poweron_fuse_requests) * 257, $sformatf(
        "bound: fuse load of %0d words took %0d cycles",
        poweron_fuse_requests,
        poweron_fuse_end - poweron_fuse_first
        ));
  busy_total = 0;
  foreach (poweron_apply_fall[a]) begin
    longint unsigned length;
    length = poweron_apply_fall[a] - poweron_apply_rise[a];
    busy_total += length;
    note($sformatf("bound: apply %0d took %0d cycles, chain time %0d", a, length, apply_bound));
    check(length <= apply_bound, $sformatf(
          "bound: apply %0d took %0d cycles, chain time %0d", a, length, apply_bound));
  end
  run_total = 0;
  foreach (poweron_run_first[r]) begin
    run_total += poweron_run_last[r] - poweron_run_first[r] + 1;
    note($sformatf(
         "bound: run %0d accessed the SRAMs for %0d cycles",
         r,
         poweron_run_last[r] - poweron_run_first[r] + 1
         ));
  end
  note($sformatf(
       "bound: fuse load %0d, applies %0d, runs %0d, other %0d cycles",
       poweron_fuse_end - poweron_fuse_first + 1,
       busy_total,
       run_total,
       total - (poweron_fuse_end - poweron_fuse_first + 1) - busy_total - run_total
       ));

  // Left-out steps 6 and 7 post within 2 + 1 + 2 + 1 cycles of the record of step 5
  if (BUILD_HAS_BIRA && model_ref.power_steps[5].status != int'(POWERON_SKIPPED) &&
      model_ref.power_steps[6].status == int'(POWERON_SKIPPED)) begin
    note($sformatf(
         "bound: done %0d cycles after irq rose for step 5", poweron_done_cycle - poweron_irq_rise
         ));
    check(poweron_irq_rise != 0 && poweron_done_cycle - poweron_irq_rise <= 6, $sformatf(
          "bound: done %0d cycles after the record of step 5, two left-out steps take at most 6",
          poweron_done_cycle - poweron_irq_rise
          ));
  end
  poweron_check_all("bound");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_read(REG_IRQ_STATUS, value);
  reg_write(REG_IRQ_STATUS, value);
  tb_fault_pkg::fault_clear();
endtask

// Without rl_bira the sequence is steps 0 to 2: a serial stuck cell reads fail and no
// confirmation step runs. Steps 0 to 2 leave one queue entry free, so two commands are
// accepted during the sequence, and they take numbers 3 and 4.
task automatic test_poweron_no_bira();
  logic [31:0] image[$];
  completion_t entry;
  bit error;
  int unsigned cycles;
  int memory;
  int rows[$];
  int queued_steps;
  int accepted;
  model_setup();
  memory = poweron_serial_memory(-1);
  if (memory < 0) return;
  poweron_draw_rows(memory, 1, rows);
  poweron_stuck_word(memory, rows, 0, '{1}, 1'b1);
  poweron_empty_image(image);
  poweron_start(image, "no rl_bira");
  check(model_ref.power_steps.size() == (BUILD_HAS_BIRA ? 8 : 3), $sformatf(
        "no rl_bira: the model has %0d steps", model_ref.power_steps.size()));

  // Commands beside the queued steps, until the five command entries are taken
  queued_steps = BUILD_HAS_BIRA ? 4 : 3;
  accepted = 0;
  for (
      int attempt = 0; attempt < 200 && accepted < POWERON_COMMAND_ENTRIES - queued_steps; attempt++
  ) begin
    submit(command_word(CMD_CLEAR_LOG), error, cycles);
    if (!error) accepted++;
  end
  check(accepted == POWERON_COMMAND_ENTRIES - queued_steps, $sformatf(
        "no rl_bira: %0d commands accepted during the sequence, expected %0d",
        accepted,
        POWERON_COMMAND_ENTRIES - queued_steps
        ));
  reg_write(REG_ERROR, 32'h0);
  submit(command_word(CMD_CLEAR_LOG), error, cycles);
  check(error, "no rl_bira: a command accepted past the five entries");
  reg_expect(REG_ERROR, {8'h0, 16'd1, ST_QUEUE_FULL}, 32'hFFFF_FFFF,
             "no rl_bira: ERROR after the command past the entries");
  check(!done, "no rl_bira: the sequence ended before the commands were written");
  poweron_wait_done("no rl_bira");

  // Steps, then the commands in their order
  poweron_check_all("no rl_bira");
  for (int index = 0; index < accepted; index++) begin
    expect_completion(5000, model_ref.power_steps.size() + index, CMD_CLEAR_LOG, SRC_APB, ST_OK,
                      "no rl_bira: command written during the sequence");
  end
  pop_completion(entry);
  check(!entry.valid, $sformatf(
        "no rl_bira: an extra record, seq %0d opcode %0d %s",
        entry.number,
        entry.opcode,
        status_name(
            entry.status
        )
        ));
  if (!BUILD_HAS_BIRA) begin
    check(poweron_done_verdict[memory] == 3'(tb_model_pkg::VERDICT_FAIL), $sformatf(
          "no rl_bira: memory %0d verdict %0d", memory, poweron_done_verdict[memory]));
  end
  tb_fault_pkg::fault_clear();
endtask

// A serial memory that step 2 finds unrepairable, in the group of an unconfirmed one, is
// rerun in round 1. Its cells are taken away before that run, so it passes, and it stays
// unrepairable.
task automatic test_poweron_unrepairable_stays();
  logic [31:0] image[$];
  int memory;
  int other;
  int rows[$];
  int group;
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;
  memory = poweron_serial_memory(-1);
  group  = int'(MEM_TABLE[memory].group);
  other  = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (m != memory && int'(MEM_TABLE[m].group) == group && MEM_TABLE[m].width >= 5 && poweron_rows(
            m
        ) >= 5) begin
      other = m;
    end
  end
  check(other >= 0, "no second serial memory with five rows and five bits in the group");
  if (other < 0) return;
  poweron_draw_rows(memory, 1, rows);
  poweron_stuck_word(memory, rows, 0, '{2}, 1'b1);

  // Five cells in five rows and five bit columns need five lines
  for (int k = 0; k < 5; k++) model_stuck(other, poweron_address(other, 2 * k, 0), k + 1, 1'b1);
  model_ref.heal_before_run[1][other] = 1'b1;
  note($sformatf(
       "memory %0d: one stuck cell, memory %0d: five cells removed before round 1", memory, other));
  poweron_empty_image(image);
  poweron_start(image, "unrepairable stays");
  poweron_expect_model(memory, tb_model_pkg::VERDICT_UNCONFIRMED, tb_model_pkg::VERDICT_REPAIRABLE,
                       2, "unrepairable stays");
  poweron_expect_model(other, tb_model_pkg::VERDICT_UNREPAIRABLE,
                       tb_model_pkg::VERDICT_UNREPAIRABLE, 2, "unrepairable stays");
  check(!model_ref.run_failed[1][other], "unrepairable stays: the model fails the rerun");

  // Take the cells away while step 3 applies, between the runs
  poweron_wait_step(3, "unrepairable stays");
  tb_fault_pkg::fault_clear_memory(other);
  poweron_wait_done("unrepairable stays");
  poweron_check_all("unrepairable stays");
  tb_fault_pkg::fault_clear();
endtask

// ABORT in the fuse load and in the fuse apply: step 2 is flushed before it starts, so every
// step from the aborted one posts ABORTED and every memory reads not tested
task automatic test_poweron_abort_early();
  logic [31:0] image[$];
  logic [31:0] low;
  logic [31:0] high;
  int memory;
  int rows[$];
  model_setup();
  memory = poweron_serial_memory(-1);
  if (memory >= 0) begin
    poweron_draw_rows(memory, 1, rows);
    poweron_stuck_word(memory, rows, 0, '{1}, 1'b1);
  end
  poweron_empty_image(image);
  for (int target = 0; target < 2; target++) begin
    string tag;
    bit error;
    tag = $sformatf("abort in step %0d", target);

    // A slow acknowledge keeps the fuse load running long enough to be aborted
    fuse.ack_latency = target == 0 ? 200 : 2;
    poweron_start(image, tag);
    if (target == 1) poweron_wait_step(1, tag);
    wait_cycles($urandom_range(20));
    apb.write(REG_ABORT, 32'h1, error);
    check(!error, $sformatf("%s: ABORT write got PSLVERR", tag));
    fuse.ack_latency = 2;
    poweron_wait_done(tag);
    poweron_check_steps(tag, target);
    check(poweron_run < 0, $sformatf("%s: a run made SRAM accesses", tag));
    for (int m = 0; m < NUM_MEM; m++) begin
      check(
          poweron_done_verdict[m] == 3'd0, $sformatf(
          "%s: memory %0d verdict %0d at done, expected not tested", tag, m, poweron_done_verdict[m]
          ));
    end
    reg_read(REG_TESTED_LO, low);
    reg_read(REG_TESTED_HI, high);
    check({high, low} == '0, $sformatf("%s: TESTED 0x%08h%08h", tag, high, low));
    submit_ok(command_word(CMD_CLEAR_LOG));
    expect_completion(5000, model_ref.power_steps.size(), CMD_CLEAR_LOG, SRC_APB, ST_OK, $sformatf(
                      "%s: command afterwards", tag));
  end
  tb_fault_pkg::fault_clear();
endtask

// State coupling in one word of three rows of a serial memory: bit a at 1 holds bit a + 2 at
// 0. When E1 and E3 shift 1s in from the top, the 1s reach bit a + 2 two writes before bit a,
// and from then on bits a + 2, a + 1 and a repeat a cycle of four states. With a two above a
// multiple of four the element ends with bit a + 1 wrong and bit a + 2 right, so the
// left-shift locating passes of E2 and E4 fail first at bit a + 1, a good bit, and step 2 puts
// a spare column on it. The coupling still acts in the confirmation rounds and fails on that
// line, but none of those reads is exact, so no spare is flagged, the column stays, and the
// memory still reads repairable unconfirmed at done with no flag in the merged image.
task automatic test_poweron_mislocated_flags();
  logic [31:0] image[$];
  int memory;
  int rows[$];
  int width;
  int columns;
  int column_address;
  int aggressor;
  int victim;
  int located;
  int good_line;
  int spare;
  tb_model_pkg::spare_word_t allocated;
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;
  memory = poweron_serial_memory(-1);
  check(memory >= 0, "no serial memory with three rows and four bits");
  if (memory < 0) return;
  width = int'(MEM_TABLE[memory].width);
  check(width >= 5, $sformatf("memory %0d has fewer than five bits", memory));
  if (width < 5) return;

  // Place the coupling in one word of three rows
  columns = 1 << MEM_TABLE[memory].mux_log2;
  poweron_draw_rows(memory, 3, rows);
  column_address = $urandom_range(columns - 1);
  aggressor = 2 + 4 * (int'(test_seed) % ((width - 5) / 4 + 1));
  victim = aggressor + 2;
  located = aggressor + 1;
  good_line = located * columns + column_address;
  foreach (rows[i]) begin
    int address;
    address = poweron_address(memory, rows[i], column_address);
    tb_fault_pkg::fault_add(
        tb_fault_pkg::fault_coupling(
        tb_fault_pkg::FAULT_CF_STATE, memory, address, aggressor, 1'b1, address, victim, 1'b0));
  end
  note($sformatf(
       "memory %0d rows %p column address %0d: bit %0d at 1 holds bit %0d at 0, good bit %0d",
       memory,
       rows,
       column_address,
       aggressor,
       victim,
       located
       ));
  poweron_empty_image(image);
  poweron_start(image, "mislocated");

  // The model must put one spare column on the good bit and keep it there unflagged
  poweron_expect_model(memory, tb_model_pkg::VERDICT_UNCONFIRMED, tb_model_pkg::VERDICT_UNCONFIRMED,
                       3, "mislocated");
  allocated = model_ref.applied[1][memory];
  spare = -1;
  for (int s = 0; s < 2; s++)
    if (allocated.column_en[s] && allocated.column[s] == good_line) spare = s;
  check(spare >= 0 && !allocated.column_en[1-spare] && !allocated.row_en[0] && !allocated.row_en[1],
        $sformatf(
        "mislocated: step 3 of the model applies%s, the test expects one spare column on %0d",
        tb_model_pkg::spare_text(
            allocated
        ),
        good_line
        ));
  for (int r = 0; r < 3; r++) begin
    check(model_ref.run_defect[r][memory] == 4'b0000, $sformatf(
          "mislocated: the model flags %04b after run %0d, the test expects none",
          model_ref.run_defect[r][memory],
          r
          ));
    check(model_ref.run_verdict[r][memory] == tb_model_pkg::VERDICT_UNCONFIRMED, $sformatf(
          "mislocated: the model gives verdict %0d after run %0d, the test expects %0d",
          model_ref.run_verdict[r][memory],
          r,
          tb_model_pkg::VERDICT_UNCONFIRMED
          ));
  end
  for (int a = 2; a < 4; a++) begin
    check(tb_model_pkg::same_lines(model_ref.applied[a][memory], allocated), $sformatf(
          "mislocated: apply %0d of the model gives%s, the test expects%s",
          a,
          tb_model_pkg::spare_text(
              model_ref.applied[a][memory]
          ),
          tb_model_pkg::spare_text(
              allocated
          )
          ));
  end

  // The design against the model
  poweron_wait_done("mislocated");
  poweron_check_all("mislocated");

  // The merged image names the memory with its column and no flag
  gap_check_image(memory, model_repair_word(allocated), "mislocated merged image", image);
  check(image.size() == 5 && image[3] == 32'h0, $sformatf(
        "mislocated: merged image flag word 0x%08h, expected 0", image.size() == 5 ? image[3] : 0));
  tb_fault_pkg::fault_clear();
endtask

// Defective spare columns on serial memories, from a fuse image: a stuck cell in the storage
// of a spare column on bit 0 or W-1 of one memory, and on a bit between them of another memory
// of the same group. Reads of an end bit can be exact, so step 2 flags the first spare and moves
// its line to the other spare column, which round 1 confirms. Reads of a bit between the ends
// never are, so that spare is not flagged and its memory reads repairable unconfirmed at done.
task automatic test_poweron_serial_bad_spare();
  logic [31:0] image[$];
  image_entry_t entries[$];
  tb_model_pkg::spare_word_t fuse_spares[2];
  tb_model_pkg::spare_word_t moved;
  int memories[2];
  int bits[2];
  int spares[2];
  int lines[2];
  int rows[2];
  model_setup();
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;

  // An edge bit of the largest serial memory, an inner bit of another memory of its group
  memories[0] = poweron_serial_memory(-1);
  check(memories[0] >= 0, "no serial memory with three rows and four bits");
  if (memories[0] < 0) return;
  memories[1] = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (m != memories[0] && MEM_TABLE[m].serial && MEM_TABLE[m].group == MEM_TABLE[memories[0]].group
        && MEM_TABLE[m].width >= 3) begin
      memories[1] = m;
    end
  end
  check(memories[1] >= 0, $sformatf(
        "no second serial memory in the group of memory %0d", memories[0]));
  if (memories[1] < 0) return;
  bits[0] = test_seed % 2 == 1 ? int'(MEM_TABLE[memories[0]].width) - 1 : 0;
  bits[1] = 1 + $urandom_range(int'(MEM_TABLE[memories[1]].width) - 3);
  foreach (memories[i]) begin
    int column_address;
    column_address = $urandom_range((1 << MEM_TABLE[memories[i]].mux_log2) - 1);
    spares[i] = $urandom_range(1);
    lines[i] = (bits[i] << MEM_TABLE[memories[i]].mux_log2) + column_address;
    rows[i] = $urandom_range(poweron_rows(memories[i]) - 1);
    fuse_spares[i] = tb_model_pkg::empty_spares();
    fuse_spares[i].column_en[spares[i]] = 1'b1;
    fuse_spares[i].column[spares[i]] = lines[i];
    entries.push_back('{memories[i], model_repair_word(fuse_spares[i]), 4'h0});
    gap_stuck_spare_column(memories[i], spares[i], rows[i], 1'($urandom));
    note($sformatf(
         "memory %0d: spare column %0d on bit %0d (physical column %0d), its cell in row %0d stuck",
         memories[i],
         spares[i],
         bits[i],
         lines[i],
         rows[i]
         ));
  end
  fuse_image(FUSE_VERSION, entries, image);
  poweron_start(image, "serial bad spare");

  // The model flags the end-bit spare only and moves its line to the other spare column
  poweron_expect_model(memories[0], tb_model_pkg::VERDICT_UNCONFIRMED,
                       tb_model_pkg::VERDICT_REPAIRABLE, 3, "serial bad spare, end bit");
  poweron_expect_model(memories[1], tb_model_pkg::VERDICT_UNCONFIRMED,
                       tb_model_pkg::VERDICT_UNCONFIRMED, 3, "serial bad spare, inner bit");
  check(model_ref.run_defect[0][memories[0]] == 4'(1 << (2 + spares[0])), $sformatf(
        "serial bad spare: the model flags %04b on memory %0d in step 2, the test expects %04b",
        model_ref.run_defect[0][memories[0]],
        memories[0],
        4'(1 << (2 + spares[0]))
        ));
  moved = model_ref.applied[1][memories[0]];
  check(
      moved.column_en[1-spares[0]] && moved.column[1-spares[0]] == lines[0] &&
            !moved.column_en[spares[0]],
      $sformatf(
      "serial bad spare: step 3 of the model applies%s, the test expects the line on spare column %0d",
      tb_model_pkg::spare_text(
          moved
      ),
      1 - spares[0]
      ));
  for (int r = 0; r < 3; r++) begin
    check(model_ref.run_defect[r][memories[1]] == 4'b0000, $sformatf(
          "serial bad spare: the model flags %04b on memory %0d after run %0d, the test expects none",
          model_ref.run_defect[r][memories[1]],
          memories[1],
          r
          ));
  end
  check(tb_model_pkg::same_lines(model_ref.applied[3][memories[1]], fuse_spares[1]), $sformatf(
        "serial bad spare: the last apply of the model gives memory %0d%s, the test expects%s",
        memories[1],
        tb_model_pkg::spare_text(
            model_ref.applied[3][memories[1]]
        ),
        tb_model_pkg::spare_text(
            fuse_spares[1]
        )
        ));

  // The design against the model, merged image included
  poweron_wait_done("serial bad spare");
  poweron_check_all("serial bad spare");
  crc_merge_check_image("serial bad spare merged image", image);
  tb_fault_pkg::fault_clear();
endtask

// ---------------------------------------------------------------------------------------------
// Dispatch, one process per test

initial begin : run_poweron_serial_stuck
  wait (dispatch_ready);
  if (test_name == "poweron_serial_stuck") begin
    dispatch_count++;
    test_poweron_serial_stuck();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_two_bits
  wait (dispatch_ready);
  if (test_name == "poweron_two_bits") begin
    dispatch_count++;
    test_poweron_two_bits();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_still_unconfirmed
  wait (dispatch_ready);
  if (test_name == "poweron_still_unconfirmed") begin
    dispatch_count++;
    test_poweron_still_unconfirmed();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_parallel_only
  wait (dispatch_ready);
  if (test_name == "poweron_parallel_only") begin
    dispatch_count++;
    test_poweron_parallel_only();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_one_group
  wait (dispatch_ready);
  if (test_name == "poweron_one_group") begin
    dispatch_count++;
    test_poweron_one_group();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_abort_confirm
  wait (dispatch_ready);
  if (test_name == "poweron_abort_confirm") begin
    dispatch_count++;
    test_poweron_abort_confirm();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_abort_decide
  wait (dispatch_ready);
  if (test_name == "poweron_abort_decide") begin
    dispatch_count++;
    test_poweron_abort_decide();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_soft_reset_confirm
  wait (dispatch_ready);
  if (test_name == "poweron_soft_reset_confirm") begin
    dispatch_count++;
    test_poweron_soft_reset_confirm();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_tap_reset_confirm
  wait (dispatch_ready);
  if (test_name == "poweron_tap_reset_confirm") begin
    dispatch_count++;
    test_poweron_tap_reset_confirm();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_command_confirm
  wait (dispatch_ready);
  if (test_name == "poweron_command_confirm") begin
    dispatch_count++;
    test_poweron_command_confirm();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_bound
  wait (dispatch_ready);
  if (test_name == "poweron_bound") begin
    dispatch_count++;
    test_poweron_bound();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_no_bira
  wait (dispatch_ready);
  if (test_name == "poweron_no_bira") begin
    dispatch_count++;
    test_poweron_no_bira();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_unrepairable_stays
  wait (dispatch_ready);
  if (test_name == "poweron_unrepairable_stays") begin
    dispatch_count++;
    test_poweron_unrepairable_stays();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_abort_early
  wait (dispatch_ready);
  if (test_name == "poweron_abort_early") begin
    dispatch_count++;
    test_poweron_abort_early();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_serial_bad_spare
  wait (dispatch_ready);
  if (test_name == "poweron_serial_bad_spare") begin
    dispatch_count++;
    test_poweron_serial_bad_spare();
    dispatch_done = 1'b1;
  end
end

initial begin : run_poweron_mislocated_flags
  wait (dispatch_ready);
  if (test_name == "poweron_mislocated_flags") begin
    dispatch_count++;
    test_poweron_mislocated_flags();
    dispatch_done = 1'b1;
  end
end
