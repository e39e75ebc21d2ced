// Tests written for coverage holes

// Either order with every scheme, next to up and down complement elements
task automatic test_ucode_either_orders();
  model_element_t elements[$];
  model_setup();
  model_set_pause(16);
  elements.push_back(model_element(2, 2, 1, 0, '{3}));
  elements.push_back(model_element(2, 0, 1, 0, '{1, 4}));
  elements.push_back(model_element(2, 1, 1, 0, '{6, 3}));
  elements.push_back(model_element(2, 2, 1, 0, '{5, 7, 4}));
  elements.push_back(model_element(1, 2, 1, 0, '{2, 3}));
  elements.push_back(model_element(0, 2, 1, 0, '{5}));
  model_load_ucode(elements);
  for (int m = 0; m < NUM_MEM; m++) begin
    if (model_ref.serial[m]) continue;
    model_stuck(m, $urandom_range(model_ref.depth[m] - 1), $urandom_range(model_ref.width[m] - 1),
                1'($urandom));
  end
  model_run(model_parallel_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
  model_check("ucode_either_orders", 1'b1, 1'b0);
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
  check(sram_spare_row_en[memory] == 2'b01 && sram_spare_row[memory][0] == ADDR_W'(1),
        $sformatf("memory %0d spare rows %02b after the apply", memory,
                  sram_spare_row_en[memory]));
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

initial begin : run_ucode_either_orders
  wait (dispatch_ready);
  if (test_name == "ucode_either_orders") begin
    dispatch_count++;
    test_ucode_either_orders();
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

initial begin : run_reset_mid_command
  wait (dispatch_ready);
  if (test_name == "reset_mid_command") begin
    dispatch_count++;
    test_reset_mid_command();
    dispatch_done = 1'b1;
  end
end
