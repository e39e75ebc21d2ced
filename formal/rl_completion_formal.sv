// Command completion proof harness

module rl_completion_formal
  import rl_pkg::*;
#(
    parameter int WATCHDOG_MAX = 3,
    parameter int DRAIN_MAX = 3,
    localparam int WATCHDOG_W = $clog2(WATCHDOG_MAX + 1)
) (
    input logic clk,
    input logic reset_request,

    // Accepted commands and register actions
    input logic                     autostart,
    input logic                     push,
    input logic    [APB_DATA_W-1:0] push_command,
    input source_e                  push_source,
    input logic                     abort_request,
    input logic                     tap_cancel,
    input logic                     status_pop,
    input logic    [WATCHDOG_W-1:0] watchdog_request,
    input logic    [ NUM_GROUP-1:0] confirm_groups,

    // Run and repair sides
    input logic    run_done,
    input logic    repair_done,
    input status_e repair_status
);

  localparam int NUM_MEM = 2;
  localparam int RUN_BOUND = WATCHDOG_MAX + DRAIN_MAX + 1;
  localparam int PROGRESS_BOUND = RUN_BOUND + 1;
  localparam int AUTO_QUEUED = BUILD_HAS_BIRA ? 4 : 3;
  localparam int AUTO_COUNT = AUTO_QUEUED + (BUILD_HAS_BIRA ? CONFIRM_STEPS : 0);
  localparam int AGE_W = 4;
  localparam int TAG_W = 4;
  localparam int QUEUE_W = $clog2(CMD_QUEUE_DEPTH + 1);
  localparam int STATUS_W = $clog2(STATUS_FIFO_DEPTH + 1);
  localparam int SEQUENCE_W = 8;

  function automatic mem_cfg_t lane_table(int group);
    mem_cfg_t cfg;
    cfg = '0;
    cfg.depth = DEPTH_W'(4);
    cfg.width = WIDTH_W'(4);
    cfg.weight = WEIGHT_W'(1);
    cfg.group = GROUP_W'(group);
    return cfg;
  endfunction

  localparam mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = {lane_table(1), lane_table(0)};

  logic started = 1'b0;
  logic rst_n;
  logic [WATCHDOG_W-1:0] watchdog_value;
  logic [31:0] watchdog;

  logic status_valid;
  logic [SEQUENCE_W-1:0] status_sequence;
  cmd_opcode_e status_opcode;
  source_e status_source;
  status_e status_code;
  logic space_ok;
  logic locked;
  logic [QUEUE_W-1:0] queue_count;
  logic auto_active;
  logic done;
  logic confirm_run;
  logic command_running;
  logic status_posted;
  logic run_start;
  run_args_t run_args;
  logic run_abort;
  logic repair_fuse_load;
  logic repair_apply;
  logic repair_merge;
  logic repair_abort;
  logic log_clear;
  logic soft_reset;

  // Reset in the first cycle and whenever requested
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  rl_cmd_exec #(
      .NUM_MEM(NUM_MEM),
      .MEM_TABLE(MEM_TABLE),
      .HAS_BIRA(BUILD_HAS_BIRA),
      .HAS_SERIAL(BUILD_HAS_SERIAL)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .autostart(autostart),
      .push(push),
      .push_command(push_command),
      .push_source(push_source),
      .abort_request(abort_request),
      .tap_cancel(tap_cancel),
      .watchdog(watchdog),
      .confirm_groups(confirm_groups),
      .status_pop(status_pop),
      .status_valid(status_valid),
      .status_sequence(status_sequence),
      .status_opcode(status_opcode),
      .status_source(status_source),
      .status_code(status_code),
      .space_ok(space_ok),
      .locked(locked),
      .queue_count(queue_count),
      .auto_active(auto_active),
      .done(done),
      .confirm_run(confirm_run),
      .command_running(command_running),
      .status_posted(status_posted),
      .run_start(run_start),
      .run_args(run_args),
      .run_abort(run_abort),
      .run_done(run_done),
      .repair_fuse_load(repair_fuse_load),
      .repair_apply(repair_apply),
      .repair_merge(repair_merge),
      .repair_abort(repair_abort),
      .repair_done(repair_done),
      .repair_status(repair_status),
      .log_clear(log_clear),
      .soft_reset(soft_reset)
  );

  // Watchdog register, small and written only while unlocked
  always_ff @(posedge clk) begin
    if (!rst_n || !locked) begin
      watchdog_value <= watchdog_request;
    end
  end

  assign watchdog = 32'(watchdog_value);

  always_comb begin
    assume (watchdog_request <= WATCHDOG_W'(WATCHDOG_MAX));
  end

  // Accept only what the register file would accept
  logic [3:0] push_opcode;

  assign push_opcode = push_command[3:0];

  always_comb begin
    if (push) begin
      assume (space_ok);
      assume (push_opcode >= 4'(CMD_RUN) && push_opcode <= 4'(CMD_SOFT_RESET));
      assume (push_source == SRC_APB || push_source == SRC_TAP);
      assume (!dut.auto_load);
    end

    // Hold the run arguments at zero, because they are only carried and never steer the
    // executor, and they would triple the state of the queue
    assume (push_command[APB_DATA_W-1:CMD_APPLY_MERGE_BIT+1] == '0);
  end

  // Run side ends a run within DRAIN_MAX cycles of its abort
  logic run_active;
  logic run_stopping;
  logic [AGE_W-1:0] run_stop_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_active   <= 1'b0;
      run_stopping <= 1'b0;
      run_stop_age <= '0;
    end else begin
      if (run_start) begin
        run_active   <= 1'b1;
        run_stopping <= 1'b0;
        run_stop_age <= '0;
      end else if (run_done) begin
        run_active   <= 1'b0;
        run_stopping <= 1'b0;
      end else if (run_abort && run_active) begin
        run_stopping <= 1'b1;
        run_stop_age <= AGE_W'(1);
      end else if (run_stopping && run_stop_age != '1) begin
        run_stop_age <= run_stop_age + 1'b1;
      end
    end
  end

  // Repair side ends within DRAIN_MAX cycles of its start
  logic repair_active;
  logic [AGE_W-1:0] repair_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_active <= 1'b0;
      repair_age <= '0;
    end else if (repair_fuse_load || repair_apply) begin
      repair_active <= 1'b1;
      repair_age <= AGE_W'(1);
    end else if (repair_done) begin
      repair_active <= 1'b0;
    end else if (repair_active && repair_age != '1) begin
      repair_age <= repair_age + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!run_done || run_active);
      assume (!repair_done || repair_active);
      assume (!(run_stopping && run_stop_age >= AGE_W'(DRAIN_MAX)) || run_done);
      assume (!(repair_active && repair_age >= AGE_W'(DRAIN_MAX)) || repair_done);
    end
  end

  // Age of the running command and time since the last completion
  logic [STATUS_W-1:0] in_flight;
  logic [AGE_W-1:0] command_age;
  logic [AGE_W-1:0] progress_age;

  always_ff @(posedge clk) begin
    if (!rst_n || !command_running || status_posted || dut.confirm_deciding) begin
      command_age <= '0;
    end else if (command_age != '1) begin
      command_age <= command_age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || status_posted || in_flight == '0) begin
      progress_age <= '0;
    end else if (progress_age != '1) begin
      progress_age <= progress_age + 1'b1;
    end
  end

  // Shadow of the accepted commands, indexed by sequence number
  logic [SEQUENCE_W-1:0] accept_sequence;
  logic [SEQUENCE_W-1:0] post_sequence;
  cmd_opcode_e [(1<<TAG_W)-1:0] shadow_opcode;
  source_e [(1<<TAG_W)-1:0] shadow_source;
  logic [TAG_W-1:0] post_tag;

  assign post_tag = post_sequence[TAG_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
      accept_sequence <= '0;
      post_sequence <= '0;
    end else if (dut.auto_load) begin
      in_flight <= STATUS_W'(AUTO_COUNT);
      accept_sequence <= SEQUENCE_W'(AUTO_COUNT);
      post_sequence <= '0;
      for (int step = 0; step < AUTO_COUNT; step++) begin
        shadow_opcode[step] <= (step == 0) ? CMD_FUSE_LOAD :
            (step % 2 == 0) ? CMD_RUN : CMD_REPAIR_APPLY;
        shadow_source[step] <= SRC_AUTO;
      end
    end else begin
      in_flight <= in_flight + STATUS_W'(push) - STATUS_W'(status_posted);
      if (push) begin
        accept_sequence <= accept_sequence + 1'b1;
        shadow_opcode[accept_sequence[TAG_W-1:0]] <= cmd_opcode_e'(push_opcode);
        shadow_source[accept_sequence[TAG_W-1:0]] <= push_source;
      end
      if (status_posted) begin
        post_sequence <= post_sequence + 1'b1;
      end
    end
  end

  // Slot of the command that waits offset places behind the queue head
  function automatic int queue_slot(int read_ptr, int offset);
    return (read_ptr + offset) % CMD_QUEUE_DEPTH;
  endfunction

  // Confirmation steps of the power-on sequence, which wait outside the queue
  logic deciding;
  logic running_step;
  logic running_confirm;
  logic [STATUS_W-1:0] pending_confirm;
  logic [STATUS_W-1:0] queued_auto;

  assign deciding = dut.confirm_deciding;
  assign running_step = command_running && !deciding;
  assign running_confirm = running_step && dut.current_source == SRC_AUTO
      && dut.current_sequence >= SEQUENCE_W'(AUTO_QUEUED);
  assign pending_confirm = STATUS_W'(dut.confirm_left) - STATUS_W'(running_confirm);

  // Count the power-on steps in the queue
  always_comb begin
    queued_auto = '0;
    for (int offset = 0; offset < CMD_QUEUE_DEPTH; offset++) begin
      if (QUEUE_W'(offset) < queue_count && dut.queue[queue_slot(
              int'(dut.read_ptr), offset
          )].source == SRC_AUTO) begin
        queued_auto = queued_auto + 1'b1;
      end
    end
  end

  // Invariants that close the induction: queue contents in sequence order
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (!dut.sampled) begin
        assert (queue_count == '0 && !command_running && in_flight == '0);
        assert (dut.status_count == '0 && !dut.auto_active && dut.confirm_left == '0);
      end
      if (running_step) begin
        assert (dut.current_sequence == post_sequence);
        assert (dut.current_opcode == shadow_opcode[post_tag]);
        assert (dut.current_source == shadow_source[post_tag]);
      end
      if (deciding) begin
        assert (dut.confirm_left != '0 && dut.auto_remaining == dut.confirm_left);
        assert (dut.confirm_sequence == post_sequence);
        assert (queued_auto == '0);
      end
      if (running_confirm) begin
        assert (dut.confirm_sequence == post_sequence);
      end
      if (running_step && dut.current_source == SRC_AUTO && !running_confirm) begin
        assert (dut.current_sequence < SEQUENCE_W'(AUTO_QUEUED));
      end
      assert (queue_count <= QUEUE_W'(CMD_QUEUE_DEPTH));
      assert (int'(dut.write_ptr) == queue_slot(int'(dut.read_ptr), int'(queue_count)));
      for (int offset = 0; offset < CMD_QUEUE_DEPTH; offset++) begin
        if (QUEUE_W'(offset) < queue_count) begin
          assert (dut.queue[queue_slot(
              int'(dut.read_ptr), offset
          )].opcode >= CMD_RUN && dut.queue[queue_slot(
              int'(dut.read_ptr), offset
          )].opcode <= CMD_SOFT_RESET);
          assert (dut.queue[queue_slot(
              int'(dut.read_ptr), offset
          )].opcode == shadow_opcode[dut.queue[queue_slot(
              int'(dut.read_ptr), offset
          )].sequence_number[TAG_W-1:0]]);
          assert (dut.queue[queue_slot(
              int'(dut.read_ptr), offset
          )].source == shadow_source[dut.queue[queue_slot(
              int'(dut.read_ptr), offset
          )].sequence_number[TAG_W-1:0]]);
          if (dut.queue[queue_slot(int'(dut.read_ptr), offset)].source == SRC_AUTO) begin
            assert (QUEUE_W'(offset) < QUEUE_W'(queued_auto));
            assert (dut.queue[queue_slot(
                int'(dut.read_ptr), offset
            )].sequence_number == post_sequence + SEQUENCE_W'(running_step) + SEQUENCE_W'(offset));
            assert (dut.queue[queue_slot(
                int'(dut.read_ptr), offset
            )].sequence_number < SEQUENCE_W'(AUTO_QUEUED));
          end else begin
            assert (dut.queue[queue_slot(int'(dut.read_ptr), offset)].sequence_number ==
                    post_sequence + SEQUENCE_W'(running_step) + SEQUENCE_W'(offset) +
                    SEQUENCE_W'(pending_confirm));
          end
        end
      end

      // Power-on steps left: the queued ones, the running one and the confirmation steps
      assert (STATUS_W'(dut.auto_remaining) == queued_auto + pending_confirm
          + STATUS_W'(running_step && dut.current_source == SRC_AUTO));
      assert (dut.confirm_left == '0 || dut.auto_remaining != '0);
      assert (STATUS_W'(dut.confirm_left) <= STATUS_W'(AUTO_COUNT - AUTO_QUEUED));
      assert (dut.confirm_left == '0 || dut.confirm_sequence == SEQUENCE_W'(AUTO_COUNT)
          - SEQUENCE_W'(dut.confirm_left));
      if (queued_auto != '0 || (running_step && dut.current_source == SRC_AUTO
                                && !running_confirm)) begin
        assert (STATUS_W'(dut.confirm_left) == STATUS_W'(AUTO_COUNT - AUTO_QUEUED));
      end
      if (running_step && dut.current_source != SRC_AUTO) begin
        assert (pending_confirm == '0);
      end

      // Confirmation steps start only once every queued power-on step has posted
      if (deciding || running_confirm) begin
        assert (queued_auto == '0);
      end

      // Due confirmation steps are being decided or run, never left waiting
      if (dut.confirm_left != '0 && dut.auto_remaining == dut.confirm_left) begin
        assert (deciding || running_confirm);
      end

      // Power-on steps not yet posted, in the shadow as the sequence put them
      for (int step = 0; step < AUTO_COUNT; step++) begin
        if (step >= AUTO_COUNT - int'(dut.auto_remaining)) begin
          assert (shadow_source[TAG_W'(step)] == SRC_AUTO);
          assert (shadow_opcode[TAG_W'(step)] == ((step == 0) ? CMD_FUSE_LOAD :
              (step % 2 == 0) ? CMD_RUN : CMD_REPAIR_APPLY));
        end
      end
      assert (dut.auto_remaining == '0 || post_sequence == SEQUENCE_W'(AUTO_COUNT)
          - SEQUENCE_W'(dut.auto_remaining));
      // Executor states are numbered idle, run, repair, confirm
      if (dut.state == 2'd1) begin
        assert (dut.current_opcode == CMD_RUN);
      end
      if (dut.state == 2'd2) begin
        assert (dut.current_opcode == CMD_FUSE_LOAD || dut.current_opcode == CMD_REPAIR_APPLY);
      end

      // Status FIFO pointers stay inside its nine entries
      assert (int'(dut.u_status_fifo.read_ptr) < STATUS_FIFO_DEPTH);
      assert (int'(dut.u_status_fifo.write_ptr) == (int'(dut.u_status_fifo.read_ptr)
          + int'(dut.status_count)) % STATUS_FIFO_DEPTH);
    end
  end

  // Properties on registered state
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // A running command ends within the watchdog, the drain and the stop cycle
      assert (!command_running || command_age <= AGE_W'(RUN_BOUND));

      // While commands are outstanding, one completes at least every PROGRESS_BOUND cycles
      assert (in_flight == '0 || progress_age <= AGE_W'(PROGRESS_BOUND));

      // The completion-status FIFO never overflows, and space is reserved for every command
      assert (!(status_posted && dut.status_full));
      assert ((STATUS_W + 1)'(in_flight) + (STATUS_W + 1)'(dut.status_count) <=
              (STATUS_W + 1)'(STATUS_FIFO_DEPTH));

      // Exactly one completion per accepted command, in order
      assert (in_flight == STATUS_W'(queue_count) + STATUS_W'(running_step) + pending_confirm);
      assert (in_flight == dut.outstanding);
      assert (!status_posted || in_flight != '0);
      assert (!status_posted || dut.post_record.sequence_number == post_sequence);
      assert (!status_posted || dut.post_record.opcode == shadow_opcode[post_tag]);
      assert (!status_posted || dut.post_record.source == shadow_source[post_tag]);
      assert (SEQUENCE_W'(accept_sequence - post_sequence) == SEQUENCE_W'(in_flight));
      assert (dut.next_sequence == accept_sequence);

      // The executor never waits with a command queued
      assert (command_running || queue_count == '0 || dut.pop);
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (status_posted && dut.post_record.status == ST_TIMEOUT);
      cover (status_posted && dut.post_record.status == ST_ABORTED && queue_count == 3'(3));
      cover (push && dut.status_count == STATUS_W'(STATUS_DEPTH - 1));
      cover (status_posted && dut.post_record.status == ST_SKIPPED && dut.confirm_deciding);
      cover (done);
    end
  end

endmodule
