// Reset tests

// Watch the ports while the core is held in reset
task automatic watch_reset(input int unsigned cycles, output int unsigned pready_high,
                           output int unsigned functional_mismatch, output int unsigned fuse_high);
  pready_high = 0;
  functional_mismatch = 0;
  fuse_high = 0;
  for (int unsigned index = 0; index < cycles; index++) begin
    @(posedge clk);
    if (index < 2) continue;
    if (pready) pready_high++;
    if (fuse_req) fuse_high++;
    if (sram_ce != func_ce || sram_we != func_we || sram_addr[0] != func_addr[0]) begin
      functional_mismatch++;
    end
  end
endtask

task automatic test_reset_mid_traffic();
  logic [31:0] value;
  logic [31:0] verdicts[8];
  bit error;
  int unsigned cycles;
  int unsigned pready_high;
  int unsigned functional_mismatch;
  int unsigned fuse_high;
  int unsigned streamed;
  int memory;
  int unsigned group;
  completion_t entry;
  build_register_map();
  memory = small_memory();
  group  = int'(MEM_TABLE[memory].group);

  // Traffic: a failing run streaming with random stalls and a long run queued behind it
  reg_write(REG_BUDGET, 32'h0AB);
  reg_write(REG_CTRL, 32'h1);
  sink.set_random(40, test_seed);
  rdata_flip[memory] = DATA_W'(1) << 1;
  load_pause_program(50000);
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b1));
  submit_ok(long_run_word(group));
  wait_cycles(group_depth(group) * 4);
  streamed = sink.records.size();
  note($sformatf("%0d records streamed before the reset", streamed));
  check(streamed > 0, "no record streamed before the reset");

  // Reset mid-cycle, start a read inside the reset and drive the functional port
  sink.enable_checks = 1'b0;
  #(core_half_period / 2);
  rst_n = 1'b0;
  @(posedge clk);
  func_ce[0]   <= 1'b1;
  func_addr[0] <= ADDR_W'(3);
  fork
    begin
      apb.read_full(REG_BUDGET, 3'b001, value, error, cycles);
    end
    begin
      watch_reset(12, pready_high, functional_mismatch, fuse_high);
      rst_n <= 1'b1;
    end
  join
  check(pready_high == 0, $sformatf("pready high in %0d cycles of reset", pready_high));
  check(functional_mismatch == 0, $sformatf(
        "SRAM port not functional in %0d cycles of reset", functional_mismatch));
  check(fuse_high == 0, "fuse_req high in reset");
  check(!error && value == 32'h3FF, $sformatf(
        "read held over the reset: PSLVERR %0b, BUDGET 0x%08h", error, value));
  note($sformatf("read started in reset completed after %0d cycles", cycles));
  func_ce[0] <= 1'b0;
  rdata_flip[memory] = '0;
  sink.set_ready();
  sink.enable_checks = 1'b1;

  // Everything is back to reset, and the queued commands left no record
  check_reset_values("after reset in traffic");
  check_idle_outputs("after reset in traffic");
  check(sink.records.size() == streamed || sink.records.size() > streamed, "stream went backwards");
  streamed = sink.records.size();

  // A write in the first cycle after the next reset ends
  @(posedge clk);
  core_reset(5);
  apb.write_full(REG_BUDGET, 32'h0CD, 4'hF, 3'b001, error, cycles);
  check(!error, "write in the first cycle after reset got PSLVERR");
  note($sformatf("write started with the reset release completed after %0d cycles", cycles));
  reg_expect(REG_BUDGET, 32'h0CD, 32'hFFFF_FFFF, "BUDGET written in the first cycle after reset");

  // The block runs normally
  reg_write(REG_CTRL, 32'h1);
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  expect_completion(march_c_cycles(group), 0, CMD_RUN, SRC_APB, ST_OK, "run after the resets");
  read_verdicts(verdicts);
  check(verdict_of(verdicts, memory) == VERDICT_PASS, $sformatf(
        "memory %0d verdict %0d after a clean run", memory, verdict_of(verdicts, memory)));
  check(sink.records.size() == streamed, $sformatf(
        "%0d records from a clean run", sink.records.size() - streamed));
endtask

task automatic test_soft_reset();
  logic [31:0] value;
  logic [31:0] verdicts[8];
  logic [7:0] code;
  logic [15:0] count;
  int memory;
  int repaired;
  int unsigned group;
  repair_t repair;
  completion_t entry;
  int memories[$];
  repair_t repairs[$];
  memory = small_memory();
  group = int'(MEM_TABLE[memory].group);

  // Fuse repair on another memory of the table
  repaired = (memory + 1) % NUM_MEM;
  repair = '0;
  repair.row0_en = 1'b1;
  repair.row0 = ADDR_W'((MEM_TABLE[repaired].depth >> MEM_TABLE[repaired].mux_log2) - 1);
  repair.col1_en = 1'b1;
  repair.col1 = PHYS_COL_W'(MEM_TABLE[repaired].width - 1);
  memories.push_back(repaired);
  repairs.push_back(repair);
  fuse_program(memories, repairs);
  submit_ok(command_word(CMD_FUSE_LOAD));
  submit_ok(command_word(CMD_REPAIR_APPLY));
  wait_idle(50000);
  reg_expect(REG_FUSE_STATUS, 32'h1, 32'hFFFF_FFFF, "FUSE_STATUS after a good image");
  reg_write(REG_REPAIR_SEL, 32'(repaired));
  reg_expect(REG_REPAIR_LO, repair[31:0], 32'hFFFF_FFFF, "REPAIR_LO after the fuse apply");
  reg_expect(REG_REPAIR_HI, 32'(repair[REPAIR_W-1:32]), 32'hFFFF_FFFF,
             "REPAIR_HI after the fuse apply");

  // Configuration, a failing run and an error to keep or clear
  reg_write(REG_BUDGET, 32'h1F5);
  reg_write(REG_HOLD_TIMEOUT, 32'h77);
  reg_write(REG_IRQ_ENABLE, 32'h4);
  load_element(5, 32'h0000_0021, 32'h11);
  rdata_flip[memory] = DATA_W'(1) << 2;
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  wait_idle(march_c_cycles(group));
  rdata_flip[memory] = '0;
  reg_read(REG_LOG_COUNT, value);
  check(value != 0, "no fail record from the stuck bit");
  expect_reject(32'h0000_000E, ST_BAD_OPCODE, "bad opcode before the soft reset");

  // Soft reset with the three completion records unread
  submit_ok(command_word(CMD_SOFT_RESET));
  wait_idle(5000);
  reg_expect(REG_LOG_COUNT, 32'h0, 32'hFFFF_FFFF, "LOG_COUNT after soft reset");
  reg_expect(REG_DROP_COUNT, 32'h0, 32'hFFFF_FFFF, "DROP_COUNT after soft reset");
  reg_expect(REG_STATUS, 32'h20, 32'hFFFF_FFFF, "STATUS after soft reset");
  reg_expect(REG_FAIL_LO, 32'h0, 32'hFFFF_FFFF, "FAIL_LO after soft reset");
  reg_expect(REG_FAIL_HI, 32'h0, 32'hFFFF_FFFF, "FAIL_HI after soft reset");
  reg_expect(REG_FUSE_STATUS, 32'h0, 32'hFFFF_FFFF, "FUSE_STATUS after soft reset");
  read_verdicts(verdicts);
  foreach (verdicts[index]) check(verdicts[index] == 0, "verdict left after soft reset");
  check(mem_verdict == '0 && mem_fail == '0, "verdict or fail outputs left after soft reset");

  // Kept: registers, error, repairs and the completion FIFO
  reg_expect(REG_BUDGET, 32'h1F5, 32'hFFFF_FFFF, "BUDGET kept");
  reg_expect(REG_HOLD_TIMEOUT, 32'h77, 32'hFFFF_FFFF, "HOLD_TIMEOUT kept");
  reg_expect(REG_IRQ_ENABLE, 32'h4, 32'hFFFF_FFFF, "IRQ_ENABLE kept");
  reg_expect(REG_UCODE + 12'h28, 32'h21, 32'hFFFF_FFFF, "UCODE_OPS[5] kept");
  reg_expect(REG_UCODE + 12'h2C, 32'h11, 32'hFFFF_FFFF, "UCODE_CTL[5] kept");
  reg_read(REG_ERROR, value);
  check(value[7:0] == ST_BAD_OPCODE && value[23:8] == 1, $sformatf("ERROR 0x%08h not kept", value));
  reg_write(REG_REPAIR_SEL, 32'(repaired));
  reg_expect(REG_REPAIR_LO, repair[31:0], 32'hFFFF_FFFF, "REPAIR_LO kept");
  reg_expect(REG_REPAIR_HI, 32'(repair[REPAIR_W-1:32]), 32'hFFFF_FFFF, "REPAIR_HI kept");
  check(
      sram_spare_row_en[repaired] == 2'b01 && sram_spare_row[repaired][0] == repair.row0 &&
            sram_spare_col_en[repaired] == 2'b10 && sram_spare_col[repaired][1] == repair.col1,
      "spare pins changed by soft reset");
  expect_completion(100, 0, CMD_FUSE_LOAD, SRC_APB, ST_OK, "FUSE_LOAD");
  expect_completion(100, 1, CMD_REPAIR_APPLY, SRC_APB, ST_OK, "REPAIR_APPLY");
  expect_completion(100, 2, CMD_RUN, SRC_APB, ST_OK, "RUN");
  expect_completion(100, 3, CMD_SOFT_RESET, SRC_APB, ST_OK, "SOFT_RESET");

  // A run queued right behind a soft reset starts from the cleared state
  rdata_flip[memory] = DATA_W'(1) << 2;
  submit_ok(command_word(CMD_SOFT_RESET));
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  wait_idle(march_c_cycles(group));
  rdata_flip[memory] = '0;
  expect_completion(100, 4, CMD_SOFT_RESET, SRC_APB, ST_OK, "second SOFT_RESET");
  expect_completion(100, 5, CMD_RUN, SRC_APB, ST_OK, "RUN after SOFT_RESET");
  read_verdicts(verdicts);
  check(verdict_of(verdicts, memory) == (BUILD_HAS_BIRA ? VERDICT_REPAIRABLE : VERDICT_FAIL),
        $sformatf("verdict %0d after the run behind the soft reset", verdict_of(verdicts, memory)));

  // Soft reset while the stream is stalled with records waiting
  reg_write(REG_CTRL, 32'h1);
  sink.set_stalled();
  sink.enable_checks = 1'b0;
  rdata_flip[memory] = DATA_W'(1) << 2;
  submit_ok(run_word(group_bit(group), PROG_MARCH_C, 0, 1'b0));
  wait_idle(march_c_cycles(group));
  rdata_flip[memory] = '0;
  check(rec_valid, "no record waiting on the stalled stream");
  submit_ok(command_word(CMD_SOFT_RESET));
  wait_idle(5000);
  wait_cycles(4);
  check(!rec_valid, "record still offered after soft reset");
  sink.clear();
  sink.set_ready();
  wait_cycles(100);
  check(sink.records.size() == 0, $sformatf(
        "%0d records streamed after soft reset", sink.records.size()));
  sink.enable_checks = 1'b1;
  expect_completion(100, 6, CMD_RUN, SRC_APB, ST_OK, "RUN with the stream stalled");
  expect_completion(100, 7, CMD_SOFT_RESET, SRC_APB, ST_OK, "SOFT_RESET with the stream stalled");
endtask

// Core reset in a fuse read, in a chain shift, with a TAP access and an APB transfer waiting
task automatic test_reset_mid_command();
  completion_t entry;
  repair_t repair;
  int memories[$];
  repair_t repairs[$];
  int memory;
  logic [31:0] value;
  bit error;
  bit completed;
  int unsigned cycles;
  build_register_map();
  memory = NUM_MEM - 1;
  repair = '0;
  repair.col0_en = 1'b1;
  memories.push_back(memory);
  repairs.push_back(repair);
  fuse_program(memories, repairs);

  // Reset while the fuse image is read
  fuse.ack_latency = 40;
  submit_ok(command_word(CMD_FUSE_LOAD));
  @(posedge clk iff fuse_req);
  wait_cycles(10);
  core_reset(6);
  fuse.ack_latency = 2;
  wait_core_ready();
  check_reset_values("after a reset in a fuse read");
  check_idle_outputs("after a reset in a fuse read");

  // Reset while the repair chain shifts
  expect_fuse_load(ST_OK, "image before the apply");
  submit_ok(command_word(CMD_REPAIR_APPLY));
  @(posedge clk iff repair_busy);
  wait_cycles(100);
  core_reset(6);
  wait_core_ready();
  check_reset_values("after a reset in a repair apply");
  check_idle_outputs("after a reset in a repair apply");

  // The apply runs to the end after the reset
  expect_fuse_load(ST_OK, "image after the reset");
  submit_ok(command_word(CMD_REPAIR_APPLY));
  wait_completion(50000, entry);
  check(entry.valid && entry.status == ST_OK, $sformatf(
        "apply after the reset ended %s", status_name(entry.status)));
  check(sram_spare_col_en[memory] == 2'b01, $sformatf(
        "memory %0d spare columns %02b after the apply", memory, sram_spare_col_en[memory]));

  // Reset with a TAP write on its way into the core: the write is lost with the reset
`ifndef RL_NETLIST
  if (BUILD_HAS_TAP) begin
    fork
      tap.reg_write(REG_BUDGET, 32'h0A5, error, completed);
      begin
        @(posedge clk iff dut.u_access.tap_request);
        core_reset(6);
      end
    join
    wait_core_ready();
    reg_expect(REG_BUDGET, 32'h3FF, 32'hFFFF_FFFF, "BUDGET after a reset with a TAP write");
    tap_read(REG_ID, value);
    check(value[31:16] == ID_MAGIC, $sformatf("TAP reads ID 0x%08h after the reset", value));
  end
`endif

  // Reset while an APB write waits: it completes after the reset, as if started then
  fork
    apb.write_full(REG_BUDGET, 32'h0EF, 4'hF, 3'b001, error, cycles);
    begin
      @(posedge clk iff (psel && penable && !pready));
      core_reset(6);
    end
  join
  check(!error, "write held over the reset got PSLVERR");
  reg_expect(REG_BUDGET, 32'h0EF, 32'hFFFF_FFFF, "BUDGET written across the reset");
endtask

// Dispatch, one process per test
initial begin : run_reset_mid_traffic
  wait (dispatch_ready);
  if (test_name == "reset_mid_traffic") begin
    dispatch_count++;
    test_reset_mid_traffic();
    dispatch_done = 1'b1;
  end
end

initial begin : run_soft_reset
  wait (dispatch_ready);
  if (test_name == "soft_reset") begin
    dispatch_count++;
    test_soft_reset();
    dispatch_done = 1'b1;
  end
end

initial begin : run_reset_mid_command
  wait (dispatch_ready);
  if (test_name == "reset_mid_command") begin
    dispatch_count++;
    test_reset_mid_command();
    dispatch_done = 1'b1;
  end
end
