// Pause steps, power-on merge and TAP accesses lost to a core reset

// A pause among other operations at the end and at the start of a step. The address must
// still move on after the pause, so a fault-free run passes with the model's time.
task automatic test_pause_step_advance();
  model_element_t elements[$];
  model_setup();
  model_set_pause(5);
  for (int scheme = 0; scheme < 3; scheme++) begin
    elements.delete();
    elements.push_back(model_element(0, scheme, 0, 0, '{3}));
    elements.push_back(model_element(0, scheme, 0, 0, '{1, 4, 7}));
    elements.push_back(model_element(1, scheme, 0, 0, '{7, 2, 3}));
    elements.push_back(model_element(0, scheme, 0, 0, '{7, 1, 7}));
    model_load_ucode(elements);
    tb_fault_pkg::fault_clear();
    note($sformatf("scheme %0d fault-free", scheme));
    model_run(model_parallel_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
    model_check($sformatf("pause_step_advance scheme %0d fault-free", scheme), 1'b1, 1'b1);

    // Catch one stuck cell past the first address of each memory
    for (int m = 0; m < NUM_MEM; m++) begin
      if (model_ref.serial[m]) continue;
      model_stuck(m, 1 + $urandom_range(model_ref.depth[m] - 2), $urandom_range(
                  model_ref.width[m] - 1), 1'($urandom));
    end
    note($sformatf("scheme %0d with stuck cells", scheme));
    model_run(model_parallel_groups(), tb_model_pkg::PROGRAM_UCODE, 0, 1'b1, READOUT_STREAM);
    model_check($sformatf("pause_step_advance scheme %0d stuck cells", scheme), 1'b1, 1'b0);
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

// A TAP read caught by a core reset is never performed. The TAP sees it completed with its
// error flag set, and no read data comes back for it.
task automatic test_tap_reset_reject();
  logic [31:0] data;
  logic [31:0] value;
  bit error;
  bit completed;
  if (!BUILD_HAS_TAP) return;

  // The synthesized netlist has no probe of the TAP request, so the netlist build skips this test.
`ifdef RL_NETLIST
  check(1'b0, "TAP reset test needs the RTL");
  return;
`else
  // Leave read data of a completed access behind first
  tap_read(REG_ID, value);
  check(value != '0, "TAP read of ID returned 0");

  for (int delay = 0; delay < 4; delay++) begin
    note($sformatf("core reset %0d cycles into a TAP read", delay));
    fork
      tap.reg_read(REG_ID, data, error, completed);
      begin
        @(posedge clk iff dut.u_access.tap_request);
        wait_cycles(delay);
        core_reset(6);
      end
    join
    wait_core_ready();
    check(completed, $sformatf("delay %0d: TAP read never completed", delay));
    if (delay == 0) begin
      check(error, "TAP read caught by the core reset completed without its error flag");
      check(data == '0, $sformatf("TAP read caught by the core reset returned data 0x%08h", data));
    end else if (error) begin
      check(data == '0, $sformatf("delay %0d: rejected TAP read returned data 0x%08h", delay, data
            ));
    end else begin
      check(data == value, $sformatf("delay %0d: TAP read of ID returned 0x%08h", delay, data));
    end
  end

  // The TAP still works after the resets
  tap_read(REG_ID, data);
  check(data == value, $sformatf("TAP read of ID 0x%08h after the resets", data));
`endif
endtask

initial begin : run_pause_step_advance
  wait (dispatch_ready);
  if (test_name == "pause_step_advance") begin
    dispatch_count++;
    test_pause_step_advance();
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

initial begin : run_tap_reset_reject
  wait (dispatch_ready);
  if (test_name == "tap_reset_reject") begin
    dispatch_count++;
    test_tap_reset_reject();
    dispatch_done = 1'b1;
  end
end
