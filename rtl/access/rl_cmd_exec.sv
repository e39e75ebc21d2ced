// Command queue and executor

module rl_cmd_exec
  import rl_pkg::*;
#(
    parameter  int                     NUM_MEM    = DEFAULT_NUM_MEM,
    parameter  mem_cfg_t [NUM_MEM-1:0] MEM_TABLE  = DEFAULT_MEM_TABLE            [NUM_MEM-1:0],
    parameter  bit                     HAS_BIRA   = BUILD_HAS_BIRA,
    parameter  bit                     HAS_SERIAL = BUILD_HAS_SERIAL,
    localparam int                     QUEUE_W    = $clog2(CMD_QUEUE_DEPTH + 1),
    localparam int                     STATUS_W   = $clog2(STATUS_FIFO_DEPTH + 1),
    localparam int                     SEQUENCE_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic autostart,

    // Accepted commands from the register file
    input logic                     push,
    input logic    [APB_DATA_W-1:0] push_command,
    input source_e                  push_source,

    // Abort of everything, and of the commands of a TAP in reset
    input logic abort_request,
    input logic tap_cancel,

    input logic [RUN_CYCLES_W-1:0] watchdog,

    // Groups that hold an enabled lane with verdict repairable unconfirmed
    input logic [NUM_GROUP-1:0] confirm_groups,

    // Completion records
    input  logic                         status_pop,
    output logic                         status_valid,
    output logic        [SEQUENCE_W-1:0] status_sequence,
    output cmd_opcode_e                  status_opcode,
    output source_e                      status_source,
    output status_e                      status_code,


    // Executor state
    output logic               space_ok,
    output logic               locked,
    output logic [QUEUE_W-1:0] queue_count,

    output logic auto_active,
    output logic done,
    output logic confirm_run,
    output logic command_running,
    output logic status_posted,

    // Run
    output logic      run_start,
    output run_args_t run_args,
    output logic      run_abort,
    input  logic      run_done,

    // Repair
    output logic    repair_fuse_load,
    output logic    repair_apply,
    output logic    repair_merge,
    output logic    repair_abort,
    input  logic    repair_done,
    input  status_e repair_status,

    output logic log_clear,
    output logic soft_reset
);

  localparam int QUEUE_PTR_W = $clog2(CMD_QUEUE_DEPTH);
  localparam int AUTO_QUEUED = HAS_BIRA ? 4 : 3;
  localparam int AUTO_CONFIRM = HAS_BIRA ? CONFIRM_STEPS : 0;
  localparam int AUTO_COUNT = AUTO_QUEUED + AUTO_CONFIRM;
  localparam int AUTO_W = $clog2(AUTO_COUNT + 1);
  localparam int OUTSTANDING_W = $clog2(STATUS_FIFO_DEPTH + 1);

  typedef struct packed {
    status_e               status;
    logic [SEQUENCE_W-1:0] sequence_number;
    source_e               source;
    cmd_opcode_e           opcode;
    logic                  merge;
    run_args_t             args;
  } entry_t;

  typedef struct packed {
    logic [SEQUENCE_W-1:0] sequence_number;
    cmd_opcode_e           opcode;
    source_e               source;
    status_e               status;
  } completion_t;

  typedef enum logic [1:0] {
    EXEC_IDLE,
    EXEC_RUN,
    EXEC_REPAIR,
    EXEC_CONFIRM
  } exec_state_e;

  // Groups present in the build table
  function automatic logic [NUM_GROUP-1:0] table_groups();
    logic [NUM_GROUP-1:0] groups;
    groups = '0;
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      groups[MEM_TABLE[mem].group] = 1'b1;
    end
    return groups;
  endfunction

  // Check the power-on run against the reset configuration
  function automatic status_e table_run_status();
    int cost[NUM_GROUP];
    logic [NUM_GROUP-1:0] serial;
    logic [NUM_GROUP-1:0] parallel;
    status_e result;
    serial   = '0;
    parallel = '0;
    result   = ST_OK;
    for (int group = 0; group < NUM_GROUP; group++) begin
      cost[group] = 0;
    end
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      cost[MEM_TABLE[mem].group] += int'(MEM_TABLE[mem].weight);
      if (MEM_TABLE[mem].serial) begin
        serial[MEM_TABLE[mem].group] = 1'b1;
      end else begin
        parallel[MEM_TABLE[mem].group] = 1'b1;
      end
    end
    if ((serial & parallel) != '0) begin
      result = ST_MIXED_GROUP;
    end else if (!HAS_SERIAL && serial != '0) begin
      result = ST_NO_FEATURE;
    end else begin
      for (int group = 0; group < NUM_GROUP; group++) begin
        if (cost[group] > int'(BUDGET_RESET)) begin
          result = ST_OVER_BUDGET;
        end
      end
    end
    return result;
  endfunction

  localparam logic [NUM_GROUP-1:0] AUTO_GROUPS = table_groups();
  localparam status_e AUTO_RUN_STATUS = table_run_status();

  entry_t [CMD_QUEUE_DEPTH-1:0] queue;
  logic [QUEUE_PTR_W-1:0] read_ptr;
  logic [QUEUE_PTR_W-1:0] write_ptr;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic [STATUS_W-1:0] status_count;
  logic [SEQUENCE_W-1:0] next_sequence;
  logic [AUTO_W-1:0] auto_remaining;
  logic sampled;
  logic auto_load;

  // Confirmation steps of the power-on sequence
  logic [AUTO_W-1:0] confirm_left;
  logic confirm_aborted;
  logic round_ran;
  logic confirm_deciding;
  logic confirm_next;
  logic confirm_post;
  logic confirm_start;
  logic confirm_run_step;
  logic [SEQUENCE_W-1:0] confirm_sequence;
  status_e confirm_status;
  logic [STATUS_W:0] command_entries;

  exec_state_e state;
  entry_t head;
  status_e head_status;
  logic pop;
  logic [SEQUENCE_W-1:0] current_sequence;
  cmd_opcode_e current_opcode;
  source_e current_source;
  logic stop_issued;
  status_e stop_status;
  logic [RUN_CYCLES_W-1:0] run_cycles;
  logic stop_now;
  logic watchdog_hit;

  logic post;
  completion_t post_record;
  completion_t status_head;
  logic status_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic status_full;
  /* verilator lint_on UNUSEDSIGNAL */

  entry_t push_entry;
  run_args_t push_args;

  // Decode the accepted command
  assign push_args.group_mask = push_command[CMD_RUN_MASK_LSB+:NUM_GROUP];
  assign push_args.program_select = prog_sel_e'(push_command[CMD_RUN_PROG_LSB+:$bits(prog_sel_e)]);
  assign push_args.retest = push_command[CMD_RUN_RETEST_LSB+:RETEST_W];
  assign push_args.hold_on_full = push_command[CMD_RUN_HOLD_BIT];

  always_comb begin
    push_entry.status = (tap_cancel && push_source == SRC_TAP) ? ST_ABORTED : ST_OK;
    push_entry.sequence_number = next_sequence;
    push_entry.source = push_source;
    push_entry.opcode = cmd_opcode_e'(push_command[$bits(cmd_opcode_e)-1:0]);
    push_entry.merge = push_command[CMD_APPLY_MERGE_BIT];
    push_entry.args = (push_entry.opcode == CMD_RUN) ? push_args : '0;
  end

  // Power-on sequence entry
  function automatic entry_t auto_entry(int step);
    entry_t entry;
    entry = '0;
    entry.status = ST_OK;
    entry.sequence_number = SEQUENCE_W'(step);
    entry.source = SRC_AUTO;
    case (step)
      0: entry.opcode = CMD_FUSE_LOAD;
      1: entry.opcode = CMD_REPAIR_APPLY;
      2: begin
        entry.opcode = CMD_RUN;
        entry.status = AUTO_RUN_STATUS;
        entry.args.group_mask = AUTO_GROUPS;
        entry.args.program_select = PROG_DIAG_RS;
        entry.args.retest = '0;
        entry.args.hold_on_full = 1'b1;
      end
      default: begin
        entry.opcode = CMD_REPAIR_APPLY;
        entry.merge  = 1'b1;
      end
    endcase
    return entry;
  endfunction

  // Sample autostart in the first cycle out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sampled <= 1'b0;
    end else begin
      sampled <= 1'b1;
    end
  end

  assign auto_load = !sampled && autostart;

  // Queue with per-entry cancel
  function automatic logic [QUEUE_PTR_W-1:0] next_pointer(logic [QUEUE_PTR_W-1:0] pointer);
    return (pointer == QUEUE_PTR_W'(CMD_QUEUE_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign head = queue[read_ptr];
  assign head_status = (abort_request || (tap_cancel && head.source == SRC_TAP)) ?
      ST_ABORTED : head.status;
  assign pop = (state == EXEC_IDLE) && (queue_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      queue_count <= '0;
    end else if (auto_load) begin
      write_ptr   <= QUEUE_PTR_W'(AUTO_QUEUED % CMD_QUEUE_DEPTH);
      queue_count <= QUEUE_W'(AUTO_QUEUED);
    end else begin
      if (push) begin
        write_ptr <= next_pointer(write_ptr);
      end
      if (pop) begin
        read_ptr <= next_pointer(read_ptr);
      end
      queue_count <= queue_count + QUEUE_W'(push) - QUEUE_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue <= '0;
    end else if (auto_load) begin
      for (int step = 0; step < AUTO_QUEUED; step++) begin
        queue[step] <= auto_entry(step);
      end
    end else begin
      for (int slot = 0; slot < CMD_QUEUE_DEPTH; slot++) begin
        if (abort_request || (tap_cancel && queue[slot].source == SRC_TAP)) begin
          queue[slot].status <= ST_ABORTED;
        end
      end
      if (push) begin
        queue[write_ptr] <= push_entry;
      end
    end
  end

  // Sequence numbers and commands in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_sequence <= '0;
      outstanding <= '0;
      auto_remaining <= '0;
    end else if (auto_load) begin
      next_sequence <= SEQUENCE_W'(AUTO_COUNT);
      outstanding <= OUTSTANDING_W'(AUTO_COUNT);
      auto_remaining <= AUTO_W'(AUTO_COUNT);
    end else begin
      if (push) begin
        next_sequence <= next_sequence + 1'b1;
      end
      outstanding <= outstanding + OUTSTANDING_W'(push) - OUTSTANDING_W'(post);
      if (post && post_record.source == SRC_AUTO) begin
        auto_remaining <= auto_remaining - 1'b1;
      end
    end
  end

  // Confirmation steps still to post have status entries of their own
  assign command_entries = (STATUS_W + 1)'(outstanding) + (STATUS_W + 1)'(status_count)
      - (STATUS_W + 1)'(confirm_left);

  assign locked = (outstanding != '0);
  assign command_running = (state != EXEC_IDLE);
  assign status_posted = post;
  assign auto_active = (auto_remaining != '0);
  assign space_ok = (command_entries < (STATUS_W + 1)'(STATUS_DEPTH))
      && (queue_count < QUEUE_W'(CMD_QUEUE_DEPTH));

  // Power-on sequence end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (post && post_record.source == SRC_AUTO && auto_remaining == AUTO_W'(1)) begin
      done <= 1'b1;
    end
  end

  // Confirmation steps follow the queued steps, ahead of any queued command
  assign confirm_post = post && post_record.source == SRC_AUTO
      && post_record.sequence_number >= SEQUENCE_W'(AUTO_QUEUED);
  assign confirm_next = (confirm_left - AUTO_W'(confirm_post) != '0)
      && (auto_remaining - AUTO_W'(post && post_record.source == SRC_AUTO)
          == confirm_left - AUTO_W'(confirm_post));

  // Decide the next confirmation step
  assign confirm_sequence = SEQUENCE_W'(AUTO_COUNT) - SEQUENCE_W'(confirm_left);
  assign confirm_run_step = !confirm_left[0];
  assign confirm_status = (confirm_aborted || abort_request) ? ST_ABORTED : ST_SKIPPED;
  assign confirm_deciding = (state == EXEC_CONFIRM);
  assign confirm_start = confirm_deciding && !confirm_aborted && !abort_request
      && (confirm_run_step ? confirm_groups != '0 : round_ran);
  assign confirm_run = (state == EXEC_RUN) && current_source == SRC_AUTO
      && current_sequence >= SEQUENCE_W'(AUTO_QUEUED);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      confirm_left <= '0;
      confirm_aborted <= 1'b0;
      round_ran <= 1'b0;
    end else if (auto_load) begin
      confirm_left <= AUTO_W'(AUTO_CONFIRM);
      confirm_aborted <= 1'b0;
      round_ran <= 1'b0;
    end else begin
      if (confirm_post) begin
        confirm_left <= confirm_left - 1'b1;
      end
      if (abort_request && confirm_left != '0) begin
        confirm_aborted <= 1'b1;
      end
      if (confirm_deciding && confirm_run_step) begin
        round_ran <= confirm_start;
      end
    end
  end

  // Stop the running command on abort, TAP reset or watchdog
  assign watchdog_hit = (state == EXEC_RUN) && (run_cycles == watchdog);
  assign stop_now = !stop_issued && (abort_request
      || (tap_cancel && current_source == SRC_TAP) || watchdog_hit);

  // Executor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= EXEC_IDLE;
      stop_issued <= 1'b0;
      stop_status <= ST_ABORTED;
      run_cycles <= '0;
      run_start <= 1'b0;
      run_abort <= 1'b0;
      repair_fuse_load <= 1'b0;
      repair_apply <= 1'b0;
      repair_merge <= 1'b0;
      repair_abort <= 1'b0;
      log_clear <= 1'b0;
      soft_reset <= 1'b0;
      run_args <= '0;
      current_sequence <= '0;
      current_opcode <= CMD_RUN;
      current_source <= SRC_APB;
    end else begin
      run_start <= 1'b0;
      run_abort <= 1'b0;
      repair_fuse_load <= 1'b0;
      repair_apply <= 1'b0;
      repair_abort <= 1'b0;
      log_clear <= 1'b0;
      soft_reset <= 1'b0;
      case (state)
        EXEC_IDLE: begin
          if (pop) begin
            current_sequence <= head.sequence_number;
            current_opcode <= head.opcode;
            current_source <= head.source;
            stop_issued <= 1'b0;
            run_cycles <= '0;
            if (head_status == ST_OK) begin
              case (head.opcode)
                CMD_RUN: begin
                  run_start <= 1'b1;
                  run_args <= head.args;
                  state <= EXEC_RUN;
                end
                CMD_FUSE_LOAD: begin
                  repair_fuse_load <= 1'b1;
                  state <= EXEC_REPAIR;
                end
                CMD_REPAIR_APPLY: begin
                  repair_apply <= 1'b1;
                  repair_merge <= head.merge;
                  state <= EXEC_REPAIR;
                end
                CMD_CLEAR_LOG: log_clear <= 1'b1;
                default: soft_reset <= 1'b1;
              endcase
            end
            if (post && confirm_next) begin
              state <= EXEC_CONFIRM;
            end
          end
        end
        EXEC_RUN: begin
          run_cycles <= run_cycles + 1'b1;
          if (run_done) begin
            state <= confirm_next ? EXEC_CONFIRM : EXEC_IDLE;
          end else if (stop_now) begin
            run_abort   <= 1'b1;
            stop_issued <= 1'b1;
            stop_status <= watchdog_hit ? ST_TIMEOUT : ST_ABORTED;
          end
        end
        EXEC_REPAIR: begin
          if (repair_done) begin
            state <= confirm_next ? EXEC_CONFIRM : EXEC_IDLE;
          end else if (stop_now) begin
            repair_abort <= 1'b1;
            stop_issued  <= 1'b1;
            stop_status  <= ST_ABORTED;
          end
        end
        default: begin
          current_sequence <= confirm_sequence;
          current_opcode <= confirm_run_step ? CMD_RUN : CMD_REPAIR_APPLY;
          current_source <= SRC_AUTO;
          stop_issued <= 1'b0;
          run_cycles <= '0;
          if (confirm_start && confirm_run_step) begin
            run_start <= 1'b1;
            run_args.group_mask <= confirm_groups;
            run_args.program_select <= PROG_DIAG_RS;
            run_args.retest <= '0;
            run_args.hold_on_full <= 1'b1;
            state <= EXEC_RUN;
          end else if (confirm_start) begin
            repair_apply <= 1'b1;
            repair_merge <= 1'b1;
            state <= EXEC_REPAIR;
          end else if (!confirm_next) begin
            state <= EXEC_IDLE;
          end
        end
      endcase
    end
  end

  // Post one completion record per command
  always_comb begin
    post = 1'b0;
    post_record.sequence_number = current_sequence;
    post_record.opcode = current_opcode;
    post_record.source = current_source;
    post_record.status = ST_OK;
    case (state)
      EXEC_IDLE: begin
        post_record.sequence_number = head.sequence_number;
        post_record.opcode = head.opcode;
        post_record.source = head.source;
        post_record.status = head_status;
        post = pop && (head_status != ST_OK || head.opcode == CMD_CLEAR_LOG
                       || head.opcode == CMD_SOFT_RESET);
      end
      EXEC_RUN: begin
        post = run_done;
        post_record.status = stop_issued ? stop_status : ST_OK;
      end
      EXEC_REPAIR: begin
        post = repair_done;
        post_record.status = stop_issued ? ST_ABORTED : repair_status;
      end
      default: begin
        post_record.sequence_number = confirm_sequence;
        post_record.opcode = confirm_run_step ? CMD_RUN : CMD_REPAIR_APPLY;
        post_record.source = SRC_AUTO;
        post_record.status = confirm_status;
        post = !confirm_start;
      end
    endcase
  end

  // Completion-status FIFO
  rl_fifo #(
      .WIDTH($bits(completion_t)),
      .DEPTH(STATUS_FIFO_DEPTH)
  ) u_status_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push(post),
      .push_data(post_record),
      .pop(status_pop),
      .pop_data(status_head),
      .empty(status_empty),
      .full(status_full),
      .count(status_count)
  );

  assign status_valid = !status_empty;
  assign status_sequence = status_head.sequence_number;
  assign status_opcode = status_head.opcode;
  assign status_source = status_head.source;
  assign status_code = status_head.status;

endmodule
