// Power-on confirmation of a serial repair

function automatic bit poweron_smoke_test(input string name);
  return name == "poweron_smoke";
endfunction

// Serial memory with at least four bits and three rows
function automatic int smoke_serial_memory();
  for (int m = 0; m < NUM_MEM; m++) begin
    if (!MEM_TABLE[m].serial || MEM_TABLE[m].width < 4) continue;
    if ((MEM_TABLE[m].depth >> MEM_TABLE[m].mux_log2) >= 3) return m;
  end
  return -1;
endfunction

bit smoke_watch_stop;
int smoke_partner = -1;

// Cycles from the start of each apply to its record, against the bound of the specification
task automatic smoke_watch_applies();
  int unsigned bound;
  int unsigned started;
  bound = 2 * NUM_MEM * 56 + NUM_MEM + 10;
`ifndef RL_NETLIST
  while (!smoke_watch_stop) begin
    @(posedge clk);
    if (dut.u_access.u_cmd_exec.repair_apply) begin
      started = cycle;
      while (!dut.u_access.u_cmd_exec.repair_done && !smoke_watch_stop) @(posedge clk);
      note($sformatf("apply took %0d cycles, bound %0d", cycle - started, bound));
      check(cycle - started <= bound, $sformatf(
            "apply took %0d cycles, past the bound of %0d", cycle - started, bound));
    end
  end
`endif
endtask

// Power on with autostart and the log streamed, and write a command or ABORT once a
// confirmation run starts
task automatic smoke_power_on(input bit abort_in_confirmation);
  longint unsigned limit;
  bit error;
`ifdef RL_NETLIST
  check(1'b0, "the power-on smoke test probes the RTL");
  return;
`else
  smoke_watch_stop = 1'b0;
  fork
    smoke_watch_applies();
  join_none
  sink.clear();
  sink.set_ready();
  autostart = 1'b1;
  core_reset(4);
  @(posedge clk);
  wait_core_ready();
  reg_write(REG_CTRL, 32'h1);
  limit = cycle + 3000000;
  while (!dut.u_access.confirm_run && !done && cycle < limit) @(posedge clk);
  autostart = 1'b0;
  check(dut.u_access.confirm_run, "no confirmation run started");
  if (smoke_partner >= 0) tb_fault_pkg::fault_clear_memory(smoke_partner);
  wait_cycles(200);
  if (abort_in_confirmation) begin
    note("abort during the confirmation run");
    apb.write(REG_ABORT, 32'h1, error);
    check(!error, "ABORT write got PSLVERR");
  end else begin
    note("command written during the confirmation run");
    submit_ok(command_word(CMD_CLEAR_LOG));
  end
  while (!done && cycle < limit) wait_cycles(500);
  check(done, "power-on sequence did not finish");
  smoke_watch_stop = 1'b1;
  wait_cycles(2);
`endif
endtask

// Check the records of the eight steps
task automatic smoke_expect_steps(input logic [7:0] statuses[8]);
  completion_t entry;
  cmd_opcode_e opcodes[8] = '{
      CMD_FUSE_LOAD,
      CMD_REPAIR_APPLY,
      CMD_RUN,
      CMD_REPAIR_APPLY,
      CMD_RUN,
      CMD_REPAIR_APPLY,
      CMD_RUN,
      CMD_REPAIR_APPLY
  };
  for (int index = 0; index < 8; index++) begin
    pop_completion(entry);
    check(
        entry.valid && entry.number == index && entry.source == SRC_AUTO &&
              entry.opcode == opcodes[index] && entry.status == statuses[index],
        $sformatf(
        "step %0d: valid %0b seq %0d source %0d opcode %0d %s, expected %s",
        index,
        entry.valid,
        entry.number,
        entry.source,
        entry.opcode,
        status_name(
            entry.status
        ),
        status_name(
            statuses[index]
        )
        ));
  end
endtask

task automatic test_poweron_smoke();
  completion_t entry;
  logic [31:0] verdicts[8];
  int memories[$];
  repair_t repairs[$];
  int memory;
  int group;
  int address;
  int bit_index;
  int partner;
  if (!BUILD_HAS_BIRA || !BUILD_HAS_SERIAL) return;
  memory = smoke_serial_memory();
  check(memory >= 0, "no serial memory with three rows and four bits");
  if (memory < 0) return;
  group = int'(MEM_TABLE[memory].group);
  tb_fault_pkg::fault_clear();

  // Another memory of the group has five stuck cells, each in its own row and bit, so it is
  // unrepairable in the power-on run. The cells are taken away before round 1.
  partner = -1;
  for (int m = 0; m < NUM_MEM; m++) begin
    if (m != memory && int'(MEM_TABLE[m].group) == group && MEM_TABLE[m].width >= 7 &&
        (MEM_TABLE[m].depth >> MEM_TABLE[m].mux_log2) >= 5) begin
      partner = m;
    end
  end
  smoke_partner = partner;
  if (partner >= 0) begin
    for (int k = 0; k < 5; k++) begin
      model_stuck(partner, k << MEM_TABLE[partner].mux_log2, 1 + k, 1'b1);
    end
    note($sformatf("memory %0d: five stuck cells until round 1", partner));
  end
  fuse_program(memories, repairs);

  // Place one stuck cell away from the entry and exit bits
  address   = $urandom_range(int'(MEM_TABLE[memory].depth) - 1);
  bit_index = 1 + $urandom_range(int'(MEM_TABLE[memory].width) - 3);
  model_stuck(memory, address, bit_index, 1'(test_seed));
  note($sformatf(
       "memory %0d address %0d: stuck-at-%0d at bit %0d", memory, address, test_seed % 2, bit_index
       ));

  // Round 1 confirms, round 2 is left out, the command runs after the steps
  smoke_power_on(1'b0);
  smoke_expect_steps('{ST_OK, ST_OK, ST_OK, ST_OK, ST_OK, ST_OK, ST_SKIPPED, ST_SKIPPED});
  expect_completion(5000, 8, CMD_CLEAR_LOG, SRC_APB, ST_OK, "command written during the sequence");
  read_verdicts(verdicts);
  for (int m = 0; m < NUM_MEM; m++) begin
    logic [2:0] expected;
    expected = (m == memory) ? VERDICT_REPAIRABLE :
        (m == partner) ? VERDICT_UNREPAIRABLE : VERDICT_PASS;
    check(verdict_of(verdicts, m) == expected && mem_verdict[m] == expected, $sformatf(
          "memory %0d: verdict %0d at done, expected %0d", m, verdict_of(verdicts, m), expected));
  end

  // A following run of the group passes
  submit_ok(run_word(group_bit(group), PROG_DIAG_RS, 0, 1'b1));
  expect_completion(3000000, 9, CMD_RUN, SRC_APB, ST_OK, "run after the sequence");
  check(!mem_fail[memory], $sformatf("memory %0d failed the run after the sequence", memory));
  check(mem_verdict[memory] == VERDICT_PASS, $sformatf(
        "memory %0d: verdict %0d after the run", memory, mem_verdict[memory]));

  // An abort in the confirmation run ends every step left
  smoke_partner = -1;
  smoke_power_on(1'b1);
  smoke_expect_steps('{ST_OK, ST_OK, ST_OK, ST_OK, ST_ABORTED, ST_ABORTED, ST_ABORTED, ST_ABORTED});
  pop_completion(entry);
  check(!entry.valid, "a record after the aborted sequence");
  check(mem_verdict[memory] == VERDICT_INCOMPLETE, $sformatf(
        "memory %0d: verdict %0d after the aborted confirmation run", memory, mem_verdict[memory]));
  submit_ok(command_word(CMD_CLEAR_LOG));
  expect_completion(5000, 8, CMD_CLEAR_LOG, SRC_APB, ST_OK, "command after the aborted sequence");
  tb_fault_pkg::fault_clear();
endtask

initial begin : run_poweron_smoke
  wait (dispatch_ready);
  if (test_name == "poweron_smoke") begin
    test_poweron_smoke();
    dispatch_done = 1'b1;
  end
end
