// Group scheduler

module rl_sched
  import rl_pkg::*;
#(
    parameter int NUM_MEM = DEFAULT_NUM_MEM,
    parameter mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = DEFAULT_MEM_TABLE[NUM_MEM-1:0],
    parameter int NUM_SLOT = DEFAULT_NUM_SLOT,
    parameter bit HAS_SERIAL = BUILD_HAS_SERIAL
) (
    input logic clk,
    input logic rst_n,

    rl_run_if.sched    run,
    rl_slot_if.sched   slots,
    rl_collar_if.sched collar[NUM_MEM],
    rl_result_if.sched result,
    rl_bira_if.sched   bira,

    output logic [NUM_MEM-1:0] lane_tested,
    output logic [NUM_MEM-1:0] lane_incomplete
);

  localparam int END_GUARD = 2;

  // Run state
  logic run_busy_q;
  logic aborting_q;
  logic run_done_q;
  logic run_start_q;
  logic start_accept;
  logic abort_event;
  logic run_idle;
  prog_sel_e program_q;
  logic [RETEST_W-1:0] retest_q;
  logic hold_on_full_q;
  logic no_read_q;
  logic [NUM_MEM-1:0] run_lanes_q;
  logic [NUM_MEM-1:0] start_lanes;

  // Admission
  logic [NUM_GROUP-1:0] pending;
  logic [NUM_GROUP-1:0] over_budget;
  /* verilator lint_off UNUSEDSIGNAL */
  // Token accounting is read only by the bound checker
  logic [BUDGET_W-1:0] tokens_in_use;
  logic [BUDGET_W-1:0] admit_cost;
  logic [BUDGET_W-1:0] release_cost;
  /* verilator lint_on UNUSEDSIGNAL */
  logic admit_valid;
  logic [NUM_SLOT-1:0] admit_slot;
  logic assign_valid;
  logic [SLOT_W-1:0] assign_slot;
  logic [NUM_MEM-1:0] assign_lanes;
  logic [NUM_SLOT-1:0] stats_valid;
  logic [GROUP_W-1:0] stats_group;
  logic [DEPTH_W-1:0] stats_max_depth;
  logic [WIDTH_W-1:0] stats_max_width;
  logic stats_serial;

  // Slots
  logic [NUM_SLOT-1:0] slot_free;
  logic [NUM_SLOT-1:0] slot_finishing;
  logic [NUM_SLOT-1:0] slot_stopped;
  logic [NUM_SLOT-1:0] slot_lanes_fail;
  logic [NUM_SLOT-1:0] slot_lanes_hold;
  logic [NUM_SLOT-1:0] slot_lanes_idle;
  logic [NUM_SLOT-1:0][NUM_MEM-1:0] slot_lanes;
  logic [NUM_SLOT-1:0] release_slot;
  logic release_valid;
  logic [$clog2(END_GUARD+1)-1:0] end_guard_q;

  // Lanes
  logic [NUM_MEM-1:0] lane_assigned;
  logic [NUM_MEM-1:0][NUM_SLOT-1:0] lane_slot_select;
  logic [NUM_MEM-1:0] lane_pending;
  logic [NUM_MEM-1:0] lane_finished;
  logic [NUM_MEM-1:0] lane_kept;

  assign start_accept = run.start && !run_busy_q;
  assign abort_event  = run.abort && run_busy_q && !aborting_q;

  // Select the lanes of a run
  always_comb begin
    for (int index = 0; index < NUM_MEM; index++) begin
      start_lanes[index]  = run.lane[index].enable && run.args.group_mask[run.lane[index].group];
      lane_pending[index] = run_lanes_q[index] && pending[run.lane[index].group];
    end
  end

  // Start, abort and end of a run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_busy_q <= 1'b0;
      aborting_q <= 1'b0;
      run_done_q <= 1'b0;
      run_start_q <= 1'b0;
      program_q <= PROG_UCODE;
      retest_q <= '0;
      hold_on_full_q <= 1'b0;
      no_read_q <= 1'b0;
      run_lanes_q <= '0;
    end else begin
      run_start_q <= start_accept;
      run_done_q  <= 1'b0;
      if (start_accept) begin
        run_busy_q <= 1'b1;
        program_q <= run.args.program_select;
        retest_q <= run.args.retest;
        hold_on_full_q <= run.args.hold_on_full;
        no_read_q <= run.no_read;
        run_lanes_q <= start_lanes;
      end else if (run_idle) begin
        run_busy_q <= 1'b0;
        aborting_q <= 1'b0;
        run_done_q <= 1'b1;
      end else if (abort_event) begin
        aborting_q <= 1'b1;
      end
    end
  end

  assign run_idle = run_busy_q && !run_start_q && (pending == '0) && (&slot_free) &&
      !bira.busy && (end_guard_q == '0);

  assign run.busy = run_busy_q;
  assign run.done = run_done_q;

  // Lanes that keep their verdict through a stop have made all their reads. A program
  // without reads makes none, so every lane keeps it.
  assign lane_kept = lane_finished | {NUM_MEM{no_read_q}};

  // Tested and incomplete lanes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_tested <= '0;
      lane_incomplete <= '0;
    end else begin
      for (int index = 0; index < NUM_MEM; index++) begin
        if (start_accept && start_lanes[index]) begin
          lane_tested[index] <= 1'b1;
          lane_incomplete[index] <= over_budget[run.lane[index].group];
        end else if (abort_event && lane_pending[index]) begin
          lane_incomplete[index] <= !no_read_q;
        end else if (release_valid && (release_slot & slot_stopped) != '0 &&
                     lane_assigned[index] && (lane_slot_select[index] & release_slot) != '0) begin
          lane_incomplete[index] <= !lane_kept[index];
        end
      end
    end
  end

  // Run context for the comparators and the analysis
  assign result.run_start = run_start_q;
  assign result.run_lanes = run_lanes_q;
  assign result.retest = retest_q;
  assign result.hold_on_full = hold_on_full_q;
  assign bira.run_start = run_start_q;
  assign bira.run_lanes = run_lanes_q;

  // Admission
  rl_sched_admit #(
      .NUM_MEM(NUM_MEM),
      .MEM_TABLE(MEM_TABLE),
      .NUM_SLOT(NUM_SLOT),
      .HAS_SERIAL(HAS_SERIAL)
  ) u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .run_start(start_accept),
      .group_mask(run.args.group_mask),
      .abort(abort_event),
      .aborting(aborting_q),
      .lane(run.lane),
      .group_cost(run.group_cost),
      .budget(run.budget),
      .slot_free(slot_free),
      .release_valid(release_valid),
      .release_slot(release_slot),
      .pending(pending),
      .over_budget(over_budget),
      .tokens_in_use(tokens_in_use),
      .admit_valid(admit_valid),
      .admit_slot(admit_slot),
      .admit_cost(admit_cost),
      .release_cost(release_cost),
      .assign_valid(assign_valid),
      .assign_slot(assign_slot),
      .assign_lanes(assign_lanes),
      .stats_valid(stats_valid),
      .stats_group(stats_group),
      .stats_max_depth(stats_max_depth),
      .stats_max_width(stats_max_width),
      .stats_serial(stats_serial)
  );

  // Gather lane state per slot
  always_comb begin
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      for (int index = 0; index < NUM_MEM; index++) begin
        slot_lanes[slot][index] = lane_assigned[index] && lane_slot_select[index][slot];
      end
      slot_lanes_fail[slot] = |(slot_lanes[slot] & result.result_valid & result.result_fail);
      slot_lanes_hold[slot] = |(slot_lanes[slot] & result.lane_hold);
      slot_lanes_idle[slot] = &(~slot_lanes[slot] | result.lane_idle);
    end
  end

  // Slots
  for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_slot
    rl_sched_slot u_slot (
        .clk(clk),
        .rst_n(rst_n),
        .admit(admit_valid && admit_slot[slot]),
        .stats_valid(stats_valid[slot]),
        .stats_group(stats_group),
        .stats_max_depth(stats_max_depth),
        .stats_max_width(stats_max_width),
        .stats_serial(stats_serial),
        .program_select(program_q),
        .retest(retest_q),
        .abort(abort_event),
        .grant(release_slot[slot]),
        .seq_done(slots.done[slot]),
        .op_read(slots.op[slot].valid && !slots.op[slot].write),
        .start(slots.start[slot]),
        .cfg(slots.cfg[slot]),
        .stop(slots.stop[slot]),
        .hold(slots.hold[slot]),
        .lane_hold(slots.lane_hold[slot]),
        .result_valid(slots.result_valid[slot]),
        .result_fail(slots.result_fail[slot]),
        .lanes_fail(slot_lanes_fail[slot]),
        .lanes_hold(slot_lanes_hold[slot]),
        .log_hold(result.log_hold),
        .lanes_idle(slot_lanes_idle[slot]),
        .free(slot_free[slot]),
        .finishing(slot_finishing[slot]),
        .stopped(slot_stopped[slot])
    );
  end

  // Pass the pause length on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots.pause_cycles <= '0;
    end else begin
      slots.pause_cycles <= run.pause_cycles;
    end
  end

  // End one group per cycle, and only while the analysis is idle
  always_comb begin
    release_slot = slot_finishing & ~(slot_finishing - 1'b1);
    if (bira.busy || end_guard_q != '0) begin
      release_slot = '0;
    end
  end

  assign release_valid = (release_slot != '0);

  // Report the group end to the analysis, with the lanes whose analysis finishes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bira.group_end <= 1'b0;
      bira.end_lanes <= '0;
      end_guard_q <= '0;
    end else begin
      bira.group_end <= release_valid;
      if (release_valid) begin
        end_guard_q <= END_GUARD[$bits(end_guard_q)-1:0];
      end else if (end_guard_q != '0) begin
        end_guard_q <= end_guard_q - 1'b1;
      end
      bira.end_lanes <= '0;
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        if (release_slot[slot]) begin
          bira.end_lanes <= slot_stopped[slot] ? (slot_lanes[slot] & lane_kept) : slot_lanes[slot];
        end
      end
    end
  end

  // Lanes
  for (genvar index = 0; index < NUM_MEM; index++) begin : g_lane
    rl_sched_lane #(
        .NUM_SLOT  (NUM_SLOT),
        .CFG       (mem_kind(MEM_TABLE[index])),
        .HAS_SERIAL(HAS_SERIAL)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .slot_op(slots.op),
        .assign_valid(assign_valid),
        .assign_member(assign_lanes[index]),
        .assign_slot(assign_slot),
        .release_valid(release_valid),
        .release_slot(release_slot),
        .result_valid(result.result_valid[index]),
        .result_fail(result.result_fail[index]),
        .assigned(lane_assigned[index]),
        .finished(lane_finished[index]),
        .slot_select(lane_slot_select[index]),
        .test_mode(collar[index].test_mode),
        .req(collar[index].req)
    );
  end

endmodule
