// Scheduler checker

module rl_sched_checker
  import rl_pkg::*;
#(
    parameter int NUM_MEM = DEFAULT_NUM_MEM,
    parameter mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = DEFAULT_MEM_TABLE[NUM_MEM-1:0],
    parameter int NUM_SLOT = DEFAULT_NUM_SLOT,
    parameter bit HAS_SERIAL = BUILD_HAS_SERIAL
) (
    input logic clk,
    input logic rst_n,

    // Run
    input logic                run_start,
    input logic                run_abort,
    input logic                run_busy,
    input logic                run_done,
    input logic [BUDGET_W-1:0] budget,

    // Tokens and admission
    input logic [NUM_GROUP-1:0] pending,
    input logic [ BUDGET_W-1:0] tokens_in_use,
    input logic                 admit_valid,
    input logic [ NUM_SLOT-1:0] admit_slot,
    input logic [ BUDGET_W-1:0] admit_cost,
    input logic                 release_valid,
    input logic [ NUM_SLOT-1:0] release_slot,
    input logic [ BUDGET_W-1:0] release_cost,
    input logic [ NUM_SLOT-1:0] slot_free,

    // Slots
    input slot_op_t [NUM_SLOT-1:0] slot_op,
    input logic     [NUM_SLOT-1:0] slot_start,
    input logic     [NUM_SLOT-1:0] slot_stop,
    input logic     [NUM_SLOT-1:0] slot_busy,

    // Lanes
    input logic [NUM_MEM-1:0]               lane_assigned,
    input logic [NUM_MEM-1:0][NUM_SLOT-1:0] lane_slot_select,

    // Collar requests
    rl_collar_if.sched collar[NUM_MEM],

    // Analysis
    input logic group_end,
    input logic bira_busy
);

  logic [NUM_SLOT-1:0][BUDGET_W-1:0] taken_cost_q;
  logic [NUM_SLOT-1:0] taken_q;
  logic [BUDGET_W+3:0] taken_sum;
  slot_op_t [NUM_SLOT-1:0] op_q;
  logic run_stopped_q;
  logic [NUM_MEM-1:0] test_mode;
  collar_req_t [NUM_MEM-1:0] req;

  // Gather the lane requests
  for (genvar index = 0; index < NUM_MEM; index++) begin : g_request
    assign test_mode[index] = collar[index].test_mode;
    assign req[index] = collar[index].req;
  end

  // Track the cost each slot took
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_cost_q <= '0;
      taken_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        if (release_valid && release_slot[slot]) begin
          taken_q[slot] <= 1'b0;
        end
        if (admit_valid && admit_slot[slot]) begin
          taken_q[slot] <= 1'b1;
          taken_cost_q[slot] <= admit_cost;
        end
      end
    end
  end

  always_comb begin
    taken_sum = '0;
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      if (taken_q[slot]) begin
        taken_sum = taken_sum + (BUDGET_W + 4)'(taken_cost_q[slot]);
      end
    end
  end

  // Tokens
  assert property (@(posedge clk) disable iff (!rst_n) tokens_in_use <= budget)
  else $error("tokens in use %0d over budget %0d", tokens_in_use, budget);

  assert property (@(posedge clk) disable iff (!rst_n) (BUDGET_W + 4)'(tokens_in_use) == taken_sum)
  else $error("tokens in use %0d differ from the costs taken %0d", tokens_in_use, taken_sum);

  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |-> $onehot(
      admit_slot & slot_free
  ))
  else $error("admission into a busy slot");

  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> $onehot(release_slot))
  else $error("more than one group released");

  for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid && release_slot[slot] |-> taken_q[slot] && release_cost == taken_cost_q[slot])
    else $error("slot %0d returned %0d tokens, took %0d", slot, release_cost, taken_cost_q[slot]);

    assert property (@(posedge clk) disable iff (!rst_n) slot_start[slot] |-> !slot_busy[slot])
    else $error("slot %0d started while busy", slot);
  end

  // Run end
  assert property (@(posedge clk) disable iff (!rst_n)
      run_done |-> (&slot_free) && (pending == '0) && !bira_busy)
  else $error("run done while groups are running");

  assert property (@(posedge clk) disable iff (!rst_n) group_end |-> !$past(bira_busy))
  else $error("group end while the analysis was busy");

  // Note aborted runs, whose last element is cut short
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_stopped_q <= 1'b0;
      op_q <= '0;
    end else begin
      op_q <= slot_op;
      if (run_start) begin
        run_stopped_q <= 1'b0;
      end else if ((run_abort && run_busy) || slot_stop != '0) begin
        run_stopped_q <= 1'b1;
      end
    end
  end

  // Lanes
  for (genvar index = 0; index < NUM_MEM; index++) begin : g_lane
    localparam int DEPTH = int'(MEM_TABLE[index].depth);
    localparam int COUNT_W = $clog2(DEPTH + 2);

    localparam int INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam int WIDTH = int'(MEM_TABLE[index].width);
    localparam int MUX_LOG2 = int'(MEM_TABLE[index].mux_log2);
    localparam int ROWS = DEPTH >> MUX_LOG2;
    localparam bit SERIAL_LANE = HAS_SERIAL && MEM_TABLE[index].serial;

    logic op_valid;
    logic op_step;
    logic op_plain;
    logic op_first;
    logic step_visit;
    logic element_start;
    logic [INDEX_W-1:0] visit_index;
    logic [DEPTH-1:0] visited_q;
    logic [COUNT_W-1:0] count_q;
    logic open_q;
    logic closed_q;
    logic [COUNT_W-1:0] closed_count_q;
    logic repeat_q;
    logic [NUM_SLOT-1:0] select_q;
    logic lane_op_valid;
    logic lane_op_retest;
    logic lane_op_down;
    scheme_e lane_op_scheme;
    logic [STEP_W-1:0] lane_op_step;
    logic [BIT_W-1:0] lane_op_bit;
    logic lane_in_range;
    int order_index;
    logic [ADDR_W-1:0] expected_address;

    // Find the op behind this request
    always_comb begin
      op_valid = 1'b0;
      op_first = 1'b0;
      op_step  = 1'b0;
      op_plain = 1'b0;
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        if (lane_slot_select[index][slot]) begin
          op_valid = op_q[slot].valid;
          op_first = op_q[slot].first;
          op_step  = op_q[slot].first || op_q[slot].advance;
          op_plain = !op_q[slot].second && !op_q[slot].retest;
        end
      end
    end

    assign element_start = lane_assigned[index] && op_valid && op_first && op_plain;
    assign step_visit = req[index].access && op_step && op_plain;
    assign visit_index = INDEX_W'(req[index].address);

    // Count the visits of each element
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        /* verilator lint_off WIDTHCONCAT */
        // The visit map of a 16K-word lane is cleared in one assignment
        visited_q <= '0;
        /* verilator lint_on WIDTHCONCAT */
        count_q <= '0;
        open_q <= 1'b0;
        closed_q <= 1'b0;
        closed_count_q <= '0;
        repeat_q <= 1'b0;
      end else begin
        closed_q <= 1'b0;
        repeat_q <= 1'b0;
        if (element_start || (open_q && !test_mode[index])) begin
          closed_q <= open_q && !run_stopped_q;
          closed_count_q <= count_q;
          /* verilator lint_off WIDTHCONCAT */
          visited_q <= '0;
          /* verilator lint_on WIDTHCONCAT */
          count_q <= '0;
          open_q <= element_start;
        end
        if (step_visit && int'(req[index].address) < DEPTH) begin
          if (!element_start && visited_q[visit_index]) begin
            repeat_q <= 1'b1;
          end
          visited_q[visit_index] <= 1'b1;
          count_q <= element_start ? COUNT_W'(1) : count_q + 1'b1;
        end
      end
    end

    // Operation behind this request, and the address of its step in the element order
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        select_q <= '0;
      end else begin
        select_q <= lane_assigned[index] ? lane_slot_select[index] : '0;
      end
    end

    always_comb begin
      lane_op_valid = 1'b0;
      lane_op_retest = 1'b0;
      lane_op_down = 1'b0;
      lane_op_scheme = SCHEME_FAST_COLUMN;
      lane_op_step = '0;
      lane_op_bit = '0;
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        if (select_q[slot]) begin
          lane_op_valid = op_q[slot].valid;
          lane_op_retest = op_q[slot].retest;
          lane_op_down = op_q[slot].down;
          lane_op_scheme = op_q[slot].scheme;
          lane_op_step = op_q[slot].step;
          lane_op_bit = op_q[slot].bit_pos;
        end
      end
      lane_in_range = (int'(lane_op_step) < DEPTH) && (!SERIAL_LANE || int'(lane_op_bit) < WIDTH);
      order_index   = lane_op_down ? DEPTH - 1 - int'(lane_op_step) : int'(lane_op_step);
      case (lane_op_scheme)
        SCHEME_FAST_ROW: begin
          expected_address = ADDR_W'((order_index % ROWS) * (1 << MUX_LOG2) + order_index / ROWS);
        end
        SCHEME_COMPLEMENT: begin
          expected_address = ADDR_W'((order_index % 2 == 0) ? order_index / 2 :
                                     DEPTH - 1 - order_index / 2);
        end
        default: expected_address = ADDR_W'(order_index);
      endcase
    end

    // Masked steps and bit positions make no access, the lane's own ones always do
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_op_valid && !lane_op_retest |-> req[index].access == lane_in_range)
    else
      $error(
          "lane %0d step %0d bit %0d access %0b",
          index,
          lane_op_step,
          lane_op_bit,
          req[index].access
      );

    // Every access of step k lands on the k-th address of the element order
    assert property (@(posedge clk) disable iff (!rst_n)
        req[index].access |-> lane_op_valid && req[index].address == expected_address)
    else
      $error(
          "lane %0d step %0d address %0d, order gives %0d",
          index,
          lane_op_step,
          req[index].address,
          expected_address
      );

    assert property (@(posedge clk) disable iff (!rst_n) req[index].access |-> test_mode[index])
    else $error("lane %0d request outside test mode", index);

    assert property (@(posedge clk) disable iff (!rst_n)
        req[index].access |-> int'(req[index].address) < DEPTH)
    else $error("lane %0d address %0d past depth %0d", index, req[index].address, DEPTH);

    assert property (@(posedge clk) disable iff (!rst_n) !repeat_q)
    else $error("lane %0d visited an address twice in one element", index);

    assert property (@(posedge clk) disable iff (!rst_n) closed_q |-> int'(closed_count_q) == DEPTH)
    else $error("lane %0d element made %0d visits, depth %0d", index, closed_count_q, DEPTH);
  end

endmodule

bind rl_sched rl_sched_checker #(
    .NUM_MEM   (NUM_MEM),
    .MEM_TABLE (MEM_TABLE),
    .NUM_SLOT  (NUM_SLOT),
    .HAS_SERIAL(HAS_SERIAL)
) u_sched_checker (
    .clk(clk),
    .rst_n(rst_n),
    .run_start(start_accept),
    .run_abort(run.abort),
    .run_busy(run_busy_q),
    .run_done(run.done),
    .budget(run.budget),
    .pending(pending),
    .tokens_in_use(tokens_in_use),
    .admit_valid(admit_valid),
    .admit_slot(admit_slot),
    .admit_cost(admit_cost),
    .release_valid(release_valid),
    .release_slot(release_slot),
    .release_cost(release_cost),
    .slot_free(slot_free),
    .slot_op(slots.op),
    .slot_start(slots.start),
    .slot_stop(slots.stop),
    .slot_busy(slots.busy),
    .lane_assigned(lane_assigned),
    .lane_slot_select(lane_slot_select),
    .collar(collar),
    .group_end(bira.group_end),
    .bira_busy(bira.busy)
);
