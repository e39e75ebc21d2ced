// Scheduler formal harness

module rl_sched_formal
  import rl_pkg::*;
#(
    parameter int NUM_MEM = 3,
    parameter int NUM_SLOT = 2,
    parameter int CHECKED_LANE = -1
) (
    input logic clk,

    // Run requests and configuration, taken only between runs
    input logic                      start_request,
    input logic                      abort_request,
    input logic      [NUM_GROUP-1:0] mask_request,
    input logic      [ BUDGET_W-1:0] budget_request,
    input lane_cfg_t [  NUM_MEM-1:0] lane_request,

    // Sequencer pacing and element orders
    input logic    [NUM_SLOT-1:0] issue,
    input scheme_e [NUM_SLOT-1:0] scheme_request,
    input logic    [NUM_SLOT-1:0] down_request,

    // Comparator and analysis behaviour
    input logic [NUM_MEM-1:0] lane_idle,
    input logic [NUM_MEM-1:0] lane_hold,
    input logic [NUM_MEM-1:0] result_fail,
    input logic               log_hold,
    input logic               bira_busy
);

  localparam int ELEMENTS = 2;
  localparam int OPS = 2;

  function automatic mem_cfg_t lane_table(int depth, int mux_log2);
    mem_cfg_t cfg;
    cfg = '0;
    cfg.depth = DEPTH_W'(depth);
    cfg.width = WIDTH_W'(4);
    cfg.mux_log2 = MUX_LOG2_W'(mux_log2);
    return cfg;
  endfunction

  localparam mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = {
    lane_table(3, 0), lane_table(4, 1), lane_table(2, 1)
  };

  logic rst_n = 1'b0;
  logic [BUDGET_W-1:0] budget;
  lane_cfg_t [NUM_MEM-1:0] lane;
  logic [NUM_GROUP-1:0][BUDGET_W-1:0] group_cost;
  logic [NUM_SLOT-1:0][BUDGET_W-1:0] slot_cost;
  logic [NUM_SLOT-1:0] slot_taken;

  rl_run_if #(.NUM_MEM(NUM_MEM)) run_bus ();
  rl_slot_if #(.NUM_SLOT(NUM_SLOT)) slot_bus ();
  rl_collar_if collar_bus[NUM_MEM] ();
  rl_result_if #(.NUM_MEM(NUM_MEM)) result_bus ();
  rl_bira_if #(.NUM_MEM(NUM_MEM)) bira_bus ();

  rl_sched #(
      .NUM_MEM(NUM_MEM),
      .MEM_TABLE(MEM_TABLE),
      .NUM_SLOT(NUM_SLOT),
      .HAS_SERIAL(1'b0)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .run(run_bus.sched),
      .slots(slot_bus.sched),
      .collar(collar_bus.sched),
      .result(result_bus.sched),
      .bira(bira_bus.sched),
      .lane_tested(),
      .lane_incomplete()
  );

  // Leave reset after the first cycle
  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Lock the configuration while a run is busy
  always_ff @(posedge clk) begin
    if (!rst_n || (!run_bus.busy && !start_request)) begin
      budget <= budget_request;
      for (int index = 0; index < NUM_MEM; index++) begin
        lane[index].enable <= lane_request[index].enable;
`ifdef RL_FORMAL_VISITS
        // Four groups give every grouping of three lanes
        lane[index].group <= {2'b00, lane_request[index].group[1:0]};
`else
        lane[index].group <= lane_request[index].group;
`endif
        lane[index].weight <= lane_request[index].weight;
      end
    end
  end

  // Sum the weights of each group
  always_comb begin
    group_cost = '0;
    for (int index = 0; index < NUM_MEM; index++) begin
      if (lane[index].enable) begin
        group_cost[lane[index].group] = group_cost[lane[index].group] +
            BUDGET_W'(lane[index].weight);
      end
    end
  end

  assign run_bus.start = start_request && rst_n && !run_bus.busy;
  assign run_bus.abort = abort_request;
  assign run_bus.args.group_mask = mask_request;
  assign run_bus.args.program_select = PROG_UCODE;
  assign run_bus.args.retest = '0;
  assign run_bus.args.hold_on_full = 1'b0;
  assign run_bus.no_read = 1'b0;
  assign run_bus.lane = lane;
  assign run_bus.group_cost = group_cost;
  assign run_bus.budget = budget;
  assign run_bus.pause_cycles = '0;

  assign result_bus.result_valid = '0;
  assign result_bus.result_fail = result_fail;
  assign result_bus.lane_hold = lane_hold;
  assign result_bus.lane_idle = lane_idle;
  assign result_bus.log_hold = log_hold;
  assign bira_bus.busy = bira_busy;
  assign bira_bus.in_use = '0;

  // Tie off the collar returns
  for (genvar index = 0; index < NUM_MEM; index++) begin : g_collar
    assign collar_bus[index].read_data  = '0;
    assign collar_bus[index].serial_out = 1'b0;
  end

  // Abstract sequencers: one read and one write per step, stalls at will
  for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_seq
    logic running;
    logic done;
    logic [DEPTH_W-1:0] depth;
    logic [STEP_W-1:0] step;
    logic op_index;
    logic element;
    scheme_e scheme;
    logic down;
    logic fire;
    logic last;
    slot_op_t op;

    assign fire = running && issue[slot] && !slot_bus.stop[slot];
    assign last = (element == 1'(ELEMENTS - 1)) && ({1'b0, step} == depth - 1'b1) &&
        (op_index == 1'(OPS - 1));

    always_comb begin
      op = '0;
      op.valid = fire;
      op.write = op_index;
      op.first = (step == '0) && !op_index;
      op.advance = (step != '0) && !op_index;
      op.element = ELEM_W'(element);
      op.op_index = OPIX_W'(op_index);
      op.scheme = op.first ? scheme_request[slot] : scheme;
      op.down = op.first ? down_request[slot] : down;
      op.step = step;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        running <= 1'b0;
        done <= 1'b0;
        depth <= '0;
        step <= '0;
        op_index <= 1'b0;
        element <= 1'b0;
        scheme <= SCHEME_FAST_COLUMN;
        down <= 1'b0;
      end else begin
        done <= 1'b0;
        if (slot_bus.start[slot]) begin
          running <= 1'b1;
          depth <= slot_bus.cfg[slot].max_depth;
          step <= '0;
          op_index <= 1'b0;
          element <= 1'b0;
        end else if (running && slot_bus.stop[slot]) begin
          running <= 1'b0;
          done <= 1'b1;
        end else if (fire) begin
          if (op.first) begin
            scheme <= op.scheme;
            down   <= op.down;
          end
          op_index <= !op_index;
          if (op_index) begin
            if ({1'b0, step} == depth - 1'b1) begin
              step <= '0;
              element <= !element;
            end else begin
              step <= step + 1'b1;
            end
          end
          if (last) begin
            running <= 1'b0;
            done <= 1'b1;
          end
        end
      end
    end

    assign slot_bus.op[slot]   = op;
    assign slot_bus.busy[slot] = running;
    assign slot_bus.done[slot] = done;
  end

  // Keep scheme requests legal
  always_comb begin
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      assume (scheme_request[slot] != scheme_e'(2'd3));
    end
  end

  // Track the cost each slot took
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_cost  <= '0;
      slot_taken <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        if (u_sched.release_valid && u_sched.release_slot[slot]) begin
          slot_taken[slot] <= 1'b0;
        end
        if (u_sched.admit_valid && u_sched.admit_slot[slot]) begin
          slot_taken[slot] <= 1'b1;
          slot_cost[slot]  <= u_sched.admit_cost;
        end
      end
    end
  end

`ifndef RL_FORMAL_VISITS
  // Check the token pool
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (u_sched.tokens_in_use <= budget);
      assert ((BUDGET_W + 1)'(u_sched.tokens_in_use) ==
              (slot_taken[0] ? (BUDGET_W + 1)'(slot_cost[0]) : '0) +
              (slot_taken[1] ? (BUDGET_W + 1)'(slot_cost[1]) : '0));
    end
  end

  // Check the slot and run state
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        assert (slot_taken[slot] == !u_sched.slot_free[slot]);
        assert (!slot_taken[slot] || slot_cost[slot] == u_sched.u_admit.slot_cost_q[slot]);
      end
      if (!u_sched.run_busy_q) begin
        assert (u_sched.pending == '0);
        assert (u_sched.u_admit.fit_q == '0);
        assert (&u_sched.slot_free);
      end
    end
  end
`endif

`ifdef RL_FORMAL_VISITS
  // Check exactly-once visits per lane and element
  slot_op_t [NUM_SLOT-1:0] op_q;

  always_ff @(posedge clk) begin
    op_q <= slot_bus.op;
  end

  // Check the lane CHECKED_LANE only, or every lane when it is -1
  for (genvar index = 0; index < NUM_MEM; index++) begin : g_lane
    if (CHECKED_LANE < 0 || index == CHECKED_LANE) begin : g_checked
      localparam int DEPTH = int'(MEM_TABLE[index].depth);

      slot_op_t lane_op;
      logic [3:0] visited;
      logic [2:0] count;
      logic open;
      logic aborted;
      logic closing;
      logic visit;

      assign lane_op = op_q[collar_bus[index].req.slot[0]];
      assign visit = collar_bus[index].req.access && (lane_op.first || lane_op.advance) &&
          !lane_op.second;
      assign closing = open && (!collar_bus[index].test_mode ||
          (collar_bus[index].req.access && lane_op.first));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          visited <= '0;
          count <= '0;
          open <= 1'b0;
          aborted <= 1'b0;
        end else begin
          if (run_bus.start) begin
            aborted <= 1'b0;
          end else if (run_bus.abort && run_bus.busy) begin
            aborted <= 1'b1;
          end
          if (closing) begin
            assert (aborted || count == 3'(DEPTH));
            visited <= '0;
            count <= '0;
            open <= 1'b0;
          end
          if (visit) begin
            assert (int'(collar_bus[index].req.address) < DEPTH);
            assert (closing || !visited[collar_bus[index].req.address[1:0]]);
            visited <= (closing ? 4'b0 : visited) | (4'b1 << collar_bus[index].req.address[1:0]);
            count <= (closing ? 3'd0 : count) + 1'b1;
            open <= 1'b1;
          end
        end
      end
    end
  end
`endif

endmodule
