// Access unit checker

module rl_access_checker
  import rl_pkg::*;
#(
    parameter int NUM_MEM = DEFAULT_NUM_MEM,
    parameter int UCODE_DEPTH = DEFAULT_UCODE_DEPTH,
    parameter bit HAS_BIRA = BUILD_HAS_BIRA,
    localparam int QUEUE_W = $clog2(CMD_QUEUE_DEPTH + 1),
    localparam int STATUS_W = $clog2(STATUS_FIFO_DEPTH + 1),
    localparam int SEQUENCE_W = 8,
    localparam int AUTO_COUNT = HAS_BIRA ? 4 + CONFIRM_STEPS : 3,
    localparam int AUTO_W = $clog2(AUTO_COUNT + 1)
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready,
    input logic                  pslverr,

    // Command queue and completion records
    input logic                     command_push,
    input source_e                  command_source,
    input logic                     auto_load,
    input logic                     queue_pop,
    input logic    [   QUEUE_W-1:0] queue_count,
    input logic                     status_push,
    input logic    [SEQUENCE_W-1:0] status_push_sequence,
    input logic                     status_full,
    input logic    [  STATUS_W-1:0] status_count,
    input logic    [  STATUS_W-1:0] outstanding,
    input logic                     locked,

    // Power-on sequence and its confirmation steps
    input logic                      done,
    input logic                      auto_active,
    input logic      [   AUTO_W-1:0] auto_remaining,
    input logic      [   AUTO_W-1:0] confirm_left,
    input logic                      confirm_state,
    input logic                      confirm_start,
    input logic                      confirm_run,
    input logic      [NUM_GROUP-1:0] confirm_groups,
    input run_args_t                 run_args,
    input source_e                   status_push_source,
    input status_e                   status_push_code,

    // Configuration under lock
    input logic                        window_write_lane,
    input logic                        window_write_ucode,
    input lane_cfg_t [    NUM_MEM-1:0] lane,
    input element_t  [UCODE_DEPTH-1:0] element,
    input logic      [   BUDGET_W-1:0] budget,
    input logic      [           31:0] watchdog,
    input logic      [    PAUSE_W-1:0] pause_cycles,
    input logic      [           15:0] hold_timeout,
    input logic      [       ELEM_W:0] program_length,

    // Run and repair handshakes
    input logic run_start,
    input logic run_abort,
    input logic run_done,
    input logic repair_start,
    input logic repair_done,
    input logic command_running
);

  localparam int WAIT_W = 7;
  localparam int RUN_AGE_W = 34;
  localparam int APB_BOUND = 64;
  localparam int STEP_GAP = 2;

  logic [WAIT_W-1:0] access_wait;
  int unsigned accepted;
  int unsigned completed;
  logic [SEQUENCE_W-1:0] expected_sequence;

  // Count the cycles of each APB transfer from its setup phase
  always_ff @(posedge clk) begin
    if (!rst_n || !psel || pready) begin
      access_wait <= '0;
    end else if (access_wait != '1) begin
      access_wait <= access_wait + 1'b1;
    end
  end

  // Count accepted commands and completion records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 0;
      completed <= 0;
      expected_sequence <= '0;
    end else begin
      if (auto_load) begin
        accepted <= accepted + AUTO_COUNT;
      end else if (command_push) begin
        accepted <= accepted + 1;
      end
      if (status_push) begin
        completed <= completed + 1;
        expected_sequence <= expected_sequence + 1'b1;
      end
    end
  end



  // Age of the running run command and of its stop
  logic run_running;
  logic run_stopping;
  logic [RUN_AGE_W-1:0] run_age;
  logic [RUN_AGE_W-1:0] stop_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_running <= 1'b0;
      run_stopping <= 1'b0;
      run_age <= '0;
      stop_age <= '0;
    end else if (run_start) begin
      run_running <= 1'b1;
      run_stopping <= 1'b0;
      run_age <= RUN_AGE_W'(1);
      stop_age <= '0;
    end else if (run_done) begin
      run_running  <= 1'b0;
      run_stopping <= 1'b0;
    end else if (run_running) begin
      run_age <= run_age + 1'b1;
      if (run_abort) begin
        run_stopping <= 1'b1;
      end
      if (run_abort || run_stopping) begin
        stop_age <= stop_age + 1'b1;
      end
    end
  end

  // Follow each command write from its setup phase
  logic command_transfer;
  logic [1:0] transfer_pushes;
  logic malformed_word;
  logic apb_push;

  assign apb_push = command_push && command_source == SRC_APB;

  assign malformed_word = !(pwdata[3:0] inside {4'(CMD_RUN), 4'(CMD_FUSE_LOAD),
      4'(CMD_REPAIR_APPLY), 4'(CMD_CLEAR_LOG), 4'(CMD_SOFT_RESET)})
      || (pwdata[3:0] == 4'(CMD_RUN) && pwdata[APB_DATA_W-1:CMD_RUN_HOLD_BIT+1] != '0)
      || (pwdata[3:0] == 4'(CMD_REPAIR_APPLY)
          && pwdata[APB_DATA_W-1:CMD_APPLY_MERGE_BIT+1] != '0)
      || (pwdata[3:0] inside {4'(CMD_FUSE_LOAD), 4'(CMD_CLEAR_LOG), 4'(CMD_SOFT_RESET)}
          && pwdata[APB_DATA_W-1:4] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_transfer <= 1'b0;
      transfer_pushes  <= '0;
    end else if (psel && !penable) begin
      command_transfer <= pwrite && paddr[APB_ADDR_W-1:2] == REG_CMD[APB_ADDR_W-1:2];
      transfer_pushes  <= '0;
    end else if (apb_push && transfer_pushes != '1) begin
      transfer_pushes <= transfer_pushes + 1'b1;
    end
  end

  // APB4 protocol
  ready_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  request_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )));

  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready);

  // Every transfer, a rejected command included, ends within the bound
  transfer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) access_wait < WAIT_W'(APB_BOUND));

  // A command write queues exactly one command or is rejected, and a malformed word is
  // always rejected
  command_write_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_transfer && pready |->
      (pslverr ? transfer_pushes == '0 && !apb_push
               : transfer_pushes + 2'(apb_push) == 2'd1));

  malformed_command_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_transfer && pready && malformed_word |-> pslverr);

  push_only_in_command_write :
  assert property (@(posedge clk) disable iff (!rst_n) apb_push |-> command_transfer && psel);

  // A run ends within the watchdog plus the time the run side takes to stop
  run_within_watchdog :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_running && run_done |-> run_age <= RUN_AGE_W'(watchdog) + stop_age + 1'b1);

  // The executor starts the next queued command at once
  queue_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      !command_running && queue_count != '0 |-> queue_pop);

  // Command queue and status FIFO never overflow or underflow
  queue_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QUEUE_W'(CMD_QUEUE_DEPTH));

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_push |-> queue_count < QUEUE_W'(CMD_QUEUE_DEPTH));

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count != '0);

  no_status_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) status_push |-> !status_full);

  status_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (STATUS_W + 1)'(outstanding) + (STATUS_W + 1)'(status_count)
      <= (STATUS_W + 1)'(STATUS_FIFO_DEPTH));

  // A command takes an entry only when commands and records, without the confirmation
  // steps still to post, leave one
  command_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_push |-> 32'(outstanding) + 32'(status_count) - 32'(confirm_left)
      < 32'(STATUS_DEPTH));

  confirm_steps_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      confirm_left <= auto_remaining && 32'(confirm_left) <= 32'(outstanding)
      && 32'(confirm_left) <= 32'(CONFIRM_STEPS));

  // One completion record per accepted command, in sequence order
  completion_after_acceptance :
  assert property (@(posedge clk) disable iff (!rst_n) completed <= accepted);

  completion_balance :
  assert property (@(posedge clk) disable iff (!rst_n) accepted - completed == 32'(outstanding));

  completion_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_push |-> status_push_sequence == expected_sequence);

  // Configuration holds while a command is queued or running
  lock_while_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding != '0 |-> locked);

  no_window_write_when_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      locked |-> !window_write_lane && !window_write_ucode);

  configuration_stable :
  assert property (@(posedge clk) disable iff (!rst_n) locked && $past(
      locked
  ) |-> $stable(
      lane
  ) && $stable(
      element
  ) && $stable(
      budget
  ) && $stable(
      watchdog
  ) && $stable(
      pause_cycles
  ) && $stable(
      hold_timeout
  ) && $stable(
      program_length
  ));

  // Run and repair commands are seen by the executor as running
  run_start_running :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |-> command_running);

  repair_start_running :
  assert property (@(posedge clk) disable iff (!rst_n) repair_start |-> command_running);


  done_ends_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      (run_done || repair_done) && command_running |=> !command_running || confirm_state);

  // Follow the time from each power-on step record to the start of the next step
  logic [1:0] step_gap;
  logic step_begins;

  assign step_begins = run_start || repair_start || status_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_gap <= '0;
    end else if (status_push && status_push_source == SRC_AUTO && auto_remaining > AUTO_W'(1)) begin
      step_gap <= 2'd1;
    end else if (step_begins) begin
      step_gap <= '0;
    end else if (step_gap != '0 && step_gap != '1) begin
      step_gap <= step_gap + 1'b1;
    end
  end

  // The next power-on step starts or posts within the step gap
  power_on_step_gap :
  assert property (@(posedge clk) disable iff (!rst_n) step_gap == 2'(STEP_GAP) |-> step_begins);

  // Queued commands wait while confirmation steps are due
  confirm_before_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop |-> !(confirm_left != '0 && auto_remaining == confirm_left));

  // A confirmation run tests exactly the groups that hold an unconfirmed memory
  confirm_run_arguments :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_start && confirm_run |-> run_args.group_mask == confirm_groups
      && confirm_groups != '0 && run_args.program_select == PROG_DIAG_RS
      && run_args.retest == '0 && run_args.hold_on_full);

  // A confirmation step is left out only when no memory is unconfirmed
  skipped_without_unconfirmed :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_push && status_push_code == ST_SKIPPED |->
      status_push_source == SRC_AUTO && confirm_groups == '0);

  // Every cycle of a confirmation decision posts a record or starts its step
  confirm_decides :
  assert property (@(posedge clk) disable iff (!rst_n)
      confirm_state |-> status_push || confirm_start);

  done_after_last_step :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !auto_active && confirm_left == '0);

endmodule

bind rl_access rl_access_checker #(
    .NUM_MEM(NUM_MEM),
    .UCODE_DEPTH(UCODE_DEPTH),
    .HAS_BIRA(HAS_BIRA)
) u_access_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .command_push(command_push),
    .command_source(command_source),
    .auto_load(u_cmd_exec.auto_load),
    .queue_pop(u_cmd_exec.pop),
    .queue_count(queue_count),
    .status_push(status_posted),
    .status_push_sequence(u_cmd_exec.post_record.sequence_number),
    .status_full(u_cmd_exec.status_full),
    .status_count(u_cmd_exec.status_count),
    .outstanding(u_cmd_exec.outstanding),
    .locked(locked),
    .done(done),
    .auto_active(auto_active),
    .auto_remaining(u_cmd_exec.auto_remaining),
    .confirm_left(u_cmd_exec.confirm_left),
    .confirm_state(u_cmd_exec.confirm_deciding),
    .confirm_start(u_cmd_exec.confirm_start),
    .confirm_run(confirm_run),
    .confirm_groups(confirm_groups),
    .run_args(run.args),
    .status_push_source(u_cmd_exec.post_record.source),
    .status_push_code(u_cmd_exec.post_record.status),
    .window_write_lane(window_write_lane),
    .window_write_ucode(window_write_ucode),
    .lane(run.lane),
    .element(ucode.element),
    .budget(budget),
    .watchdog(watchdog),
    .pause_cycles(run.pause_cycles),
    .hold_timeout(log.hold_timeout),
    .program_length(program_length),
    .run_start(run.start),
    .run_abort(run.abort),
    .run_done(run.done),
    .repair_start(repair.fuse_load || repair.apply),
    .repair_done(repair.done),
    .command_running(command_running)
);
