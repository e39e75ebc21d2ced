// Lane address order proof harness

module rl_sched_lane_formal
  import rl_pkg::*;
#(
    parameter int DEPTH = 4,
    parameter int MUX_LOG2 = 1,
    parameter bit SERIAL = 1'b0,
    parameter int WIDTH = 1,
    parameter int MAX_STEPS = DEPTH + 2,
    parameter int MAX_BITS = SERIAL ? WIDTH + 2 : 1
) (
    input logic clk,

    // Sequencer pacing: a plain access, or a second read or retest of the current position
    input logic issue,
    input logic extra,
    input logic extra_retest,
    input logic write,

    // Shape of the next element
    input logic          two_ops_request,
    input logic    [3:0] steps_request,
    input logic    [3:0] bits_request,
    input scheme_e       scheme_request,
    input logic          down_request,

    // Compare results for the retest enables
    input logic result_valid,
    input logic result_fail
);

  localparam int NUM_SLOT = 1;
  localparam int ROWS = DEPTH >> MUX_LOG2;
  localparam int STEP_COUNT_W = $clog2(MAX_STEPS);
  localparam int BIT_COUNT_W = (MAX_BITS > 1) ? $clog2(MAX_BITS) : 1;

  localparam mem_cfg_t CFG = '{
      depth: DEPTH_W'(DEPTH),
      width: WIDTH_W'(WIDTH),
      mux_log2: MUX_LOG2_W'(MUX_LOG2),
      serial: SERIAL,
      weight: WEIGHT_W'(1),
      group: GROUP_W'(0)
  };

  logic started = 1'b0;
  logic rst_n;
  logic assigned;
  logic [NUM_SLOT-1:0] slot_select;
  logic test_mode;
  collar_req_t req;
  slot_op_t [NUM_SLOT-1:0] slot_op;
  logic member;

  // Reset in the first cycle only
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  rl_sched_lane #(
      .NUM_SLOT(NUM_SLOT),
      .CFG(CFG),
      .HAS_SERIAL(SERIAL)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .slot_op(slot_op),
      .assign_valid(!member),
      .assign_member(1'b1),
      .assign_slot('0),
      .release_valid(1'b0),
      .release_slot('0),
      .result_valid(result_valid),
      .result_fail(result_fail),
      .assigned(assigned),
      .slot_select(slot_select),
      .test_mode(test_mode),
      .req(req)
  );

  // Join the slot once, right after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member <= 1'b0;
    end else begin
      member <= 1'b1;
    end
  end

  // Abstract sequencer. Each step runs every bit position and each position runs one or two
  // operations. Only the first access of a step carries first or advance, and second reads
  // and retests repeat the position of the access before them.
  logic [STEP_COUNT_W-1:0] step;
  logic [BIT_COUNT_W-1:0] bit_pos;
  logic op_index;
  logic two_ops;
  logic [STEP_COUNT_W-1:0] last_step;
  logic [BIT_COUNT_W-1:0] last_bit;
  scheme_e scheme;
  logic down;
  logic in_element;
  logic [STEP_COUNT_W-1:0] prev_step;
  logic [BIT_COUNT_W-1:0] prev_bit;
  logic prev_op_index;
  logic element_first;
  logic step_first;
  logic plain;
  logic repeat_access;
  logic op_last;
  logic bit_last;
  logic step_last;
  logic [STEP_COUNT_W-1:0] step_limit;
  logic [BIT_COUNT_W-1:0] bit_limit;
  logic use_two_ops;
  slot_op_t op;

  assign element_first = (step == '0) && (bit_pos == '0) && !op_index;
  assign step_first = (bit_pos == '0) && !op_index;
  assign plain = member && issue && !extra;
  assign repeat_access = member && extra && in_element;
  assign step_limit = element_first ? STEP_COUNT_W'(steps_request) : last_step;
  assign bit_limit = element_first ? BIT_COUNT_W'(bits_request) : last_bit;
  assign use_two_ops = element_first ? two_ops_request : two_ops;
  assign op_last = op_index == use_two_ops;
  assign bit_last = bit_pos == bit_limit;
  assign step_last = step == step_limit;

  // Keep element shapes to what a group of this lane can have
  always_comb begin
    assume (scheme_request != scheme_e'(2'd3));
    assume (int'(steps_request) >= DEPTH - 1 && int'(steps_request) < MAX_STEPS);
    assume (int'(bits_request) >= (SERIAL ? WIDTH - 1 : 0) && int'(bits_request) < MAX_BITS);
  end

  always_comb begin
    op = '0;
    op.valid = plain || repeat_access;
    op.write = write && plain;
    op.second = repeat_access && !extra_retest;
    op.retest = repeat_access && extra_retest;
    op.first = plain && element_first;
    op.advance = plain && step_first && (step != '0);
    op.op_index = OPIX_W'(plain ? op_index : prev_op_index);
    op.scheme = (plain && element_first) ? scheme_request : scheme;
    op.down = (plain && element_first) ? down_request : down;
    op.step = STEP_W'(plain ? step : prev_step);
    op.bit_pos = BIT_W'(plain ? bit_pos : prev_bit);
  end

  assign slot_op[0] = op;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
      bit_pos <= '0;
      op_index <= 1'b0;
      two_ops <= 1'b0;
      last_step <= '0;
      last_bit <= '0;
      scheme <= SCHEME_FAST_COLUMN;
      down <= 1'b0;
      in_element <= 1'b0;
      prev_step <= '0;
      prev_bit <= '0;
      prev_op_index <= 1'b0;
    end else if (plain) begin
      in_element <= 1'b1;
      prev_step <= step;
      prev_bit <= bit_pos;
      prev_op_index <= op_index;
      if (element_first) begin
        scheme <= scheme_request;
        down <= down_request;
        two_ops <= two_ops_request;
        last_step <= STEP_COUNT_W'(steps_request);
        last_bit <= BIT_COUNT_W'(bits_request);
      end
      if (!op_last) begin
        op_index <= 1'b1;
      end else begin
        op_index <= 1'b0;
        if (!bit_last) begin
          bit_pos <= bit_pos + 1'b1;
        end else begin
          bit_pos <= '0;
          step <= step_last ? '0 : step + 1'b1;
        end
      end
    end
  end

  // Operation behind the registered request
  logic op_q_valid;
  logic op_q_retest;
  logic [STEP_COUNT_W-1:0] op_q_step;
  logic [BIT_COUNT_W-1:0] op_q_bit;
  scheme_e op_q_scheme;
  logic op_q_down;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_q_valid <= 1'b0;
      op_q_retest <= 1'b0;
      op_q_step <= '0;
      op_q_bit <= '0;
      op_q_scheme <= SCHEME_FAST_COLUMN;
      op_q_down <= 1'b0;
    end else begin
      op_q_valid <= op.valid;
      op_q_retest <= op.retest;
      op_q_step <= STEP_COUNT_W'(op.step);
      op_q_bit <= BIT_COUNT_W'(op.bit_pos);
      op_q_scheme <= op.scheme;
      op_q_down <= op.down;
    end
  end

  // Address of step k in the element order, from the definition of each scheme
  function automatic logic [ADDR_W-1:0] up_address(scheme_e order_scheme, int k);
    case (order_scheme)
      SCHEME_FAST_ROW: return ADDR_W'((k % ROWS) * (1 << MUX_LOG2) + k / ROWS);
      SCHEME_COMPLEMENT: return ADDR_W'((k % 2 == 0) ? k / 2 : DEPTH - 1 - k / 2);
      default: return ADDR_W'(k);
    endcase
  endfunction

  function automatic logic [ADDR_W-1:0] order_address(scheme_e order_scheme, logic order_down,
                                                      logic [STEP_COUNT_W-1:0] step_value);
    logic [ADDR_W-1:0] result;
    result = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (int'(step_value) == k) begin
        // Select between two constant steps, so that no divider is built for the signal
        result = order_down ? up_address(order_scheme, DEPTH - 1 - k) : up_address(order_scheme, k);
      end
    end
    return result;
  endfunction

  // The reference order is a permutation of the lane's addresses
  function automatic bit order_is_permutation(scheme_e order_scheme);
    logic [(1<<STEP_COUNT_W)-1:0] seen;
    seen = '0;
    for (int k = 0; k < DEPTH; k++) begin
      int address;
      address = int'(up_address(order_scheme, k));
      if (address >= DEPTH || seen[address]) return 1'b0;
      seen[address] = 1'b1;
    end
    return 1'b1;
  endfunction

  if (!order_is_permutation(
          SCHEME_FAST_COLUMN
      ) || !order_is_permutation(
          SCHEME_FAST_ROW
      ) || !order_is_permutation(
          SCHEME_COMPLEMENT
      )) begin : g_order_check
    $error("reference order is not a permutation");
  end

  logic in_range;
  logic [ADDR_W-1:0] expected;

  assign in_range = (int'(op_q_step) < DEPTH) && (!SERIAL || int'(op_q_bit) < WIDTH);
  assign expected = order_address(op_q_scheme, op_q_down, op_q_step);

  // Properties on registered state
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Plain accesses and second reads reach the memory exactly on the lane's own steps and
      // bit positions, and never past them
      assert (!op_q_valid || op_q_retest || req.access == in_range);
      assert (op_q_valid || !req.access);
      assert (!req.access || in_range);

      // Every access of step k lands on the k-th address of the element order
      assert (!req.access || req.address == expected);
      assert (!req.access || test_mode);
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (req.access && op_q_scheme == SCHEME_COMPLEMENT && op_q_down &&
             int'(op_q_step) == DEPTH - 1);
      cover (req.access && op_q_scheme == SCHEME_FAST_ROW && int'(op_q_step) == DEPTH - 1);
      cover (op_q_valid && !op_q_retest && !in_range && int'(op_q_step) == DEPTH);
    end
  end

endmodule
