// Comparator lane retest proof harness

module rl_ora_retest_formal
  import rl_pkg::*;
  import rl_ora_pkg::*;
#(
    parameter int WIDTH = 2,
    parameter int MUX_LOG2 = 1,
    parameter int MAX_RETEST = 2
) (
    input logic clk,

    // Sequencer choices
    input logic                start,
    input logic                stop,
    input logic                issue,
    input logic                double_read,
    input logic [RETEST_W-1:0] retest_choice,
    input logic                data,
    input bg_t                 background,
    input logic [  ADDR_W-1:0] address,
    input logic                quiet,

    // Read data and slot context
    input logic       [DATA_W-1:0] read_data,
    input slot_info_t              slot_info,
    input logic                    run_clear,

    // Read to follow, and the arbiter side
    input logic watch_now,
    input logic take_request,
    input logic free_request
);

  localparam int NUM_SLOT = 1;
  localparam int DEPTH = LANE_QUEUE_DEPTH;
  localparam int LEVEL_W = $clog2(DEPTH + 2) + 1;
  localparam int RESULT_DEPTH = 2;

  // The hold output reaches the lane request through the slot hold register, the sequencer
  // operation register and the lane request register
  localparam int HOLD_TO_REQUEST = 3;

  // A read result reaches the sequencer through the slot result register. A passing group
  // lets the next read reach the lane 3 cycles after its last compare, and a failing one
  // sends its first retest 4 cycles after.
  localparam int PASS_TO_REQUEST = 3;
  localparam int FAIL_TO_REQUEST = 4;
  localparam int WAIT_W = 3;

  localparam mem_cfg_t CFG = '{
      depth: DEPTH_W'(16),
      width: WIDTH_W'(WIDTH),
      mux_log2: MUX_LOG2_W'(MUX_LOG2),
      serial: 1'b0,
      weight: WEIGHT_W'(1),
      group: GROUP_W'(0)
  };

  typedef logic [WIDTH-1:0][COUNT_W-1:0] bit_counts_t;

  logic started = 1'b0;
  logic rst_n;
  logic [RETEST_W-1:0] retest;
  collar_req_t request;
  slot_info_t slot_context;
  logic slot_quiet;
  logic result_valid;
  logic result_fail;
  logic mem_fail;
  logic mem_suspect;
  logic lane_hold;
  logic lane_idle;
  logic available;
  logic available_second;
  read_info_t head_info;
  logic [DATA_W-1:0] head_fail;
  logic [RETEST_W-1:0] head_received;
  logic [DATA_W-1:0] head_read_fail;
  logic [COUNT_W-1:0][DATA_W-1:0] head_retest_fail;
  logic take;
  logic free;
  logic [BIT_W-1:0] compare_fail_count;
  logic queue_push;
  logic queue_full;
  logic result_push;
  logic result_full;

  // Reset in the first cycle only
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // Keep one retest count of 1 to MAX_RETEST for the whole trace
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retest <= retest_choice;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (retest != '0 && int'(retest) <= MAX_RETEST);
    end
  end

  // Sequencer model seen from one lane
  logic running;
  logic group_open;
  logic second_due;
  logic [1:0] reads_left;
  logic [1:0] group_fail;
  logic [WAIT_W-1:0] wait_left;
  logic [1:0][RETEST_W-1:0] retests_left;
  logic [HOLD_TO_REQUEST-1:0] hold_seen;
  logic can_issue;
  logic retest_due;
  logic issue_retest;
  logic issue_first;
  logic issue_second;
  logic issue_read;
  logic side_now;
  logic group_result;
  logic [1:0] group_fail_now;
  logic [1:0] held;

  // Reference compare pipeline
  logic [COLLAR_LAT-1:0] ref_read;
  logic [COLLAR_LAT-1:0] ref_retest;
  logic [COLLAR_LAT-1:0] ref_side;
  logic [COLLAR_LAT-1:0][WIDTH-1:0] ref_expected;
  logic [COLLAR_LAT-1:0][ADDR_W-1:0] ref_address;
  logic [COLLAR_LAT-1:0][$bits(bg_t)-1:0] ref_background;
  logic [WIDTH-1:0] expected_now;
  logic [WIDTH-1:0] mismatch_now;
  logic ref_valid;
  logic ref_cmp_retest;
  logic ref_cmp_side;
  logic [WIDTH-1:0] ref_vector;
  read_info_t ref_info;
  logic ref_fail;
  logic plain_result;
  logic retest_result;

  // Hold latency of the scheduler and sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_seen <= '0;
    end else begin
      hold_seen <= {hold_seen[HOLD_TO_REQUEST-2:0], lane_hold};
    end
  end

  // Choose what reaches the lane this cycle
  assign can_issue = running && !stop && issue && !hold_seen[HOLD_TO_REQUEST-1] &&
      (wait_left == '0);
  assign retest_due = (retests_left[0] != '0) || (retests_left[1] != '0);
  assign issue_retest = can_issue && retest_due;
  assign issue_second = can_issue && !retest_due && second_due;
  assign issue_first = can_issue && !retest_due && !second_due && !group_open;
  assign issue_read = issue_retest || issue_second || issue_first;
  assign side_now = issue_retest ? (retests_left[0] == '0) : issue_second;

  always_comb begin
    request = '0;
    request.access = issue_read;
    request.write = 1'b0;
    request.data = data;
    request.background = background;
    request.retest = issue_retest;
    request.address = address;
  end

  // Results of the open group
  assign plain_result  = ref_valid && !ref_cmp_retest;
  assign retest_result = ref_valid && ref_cmp_retest;
  assign group_result  = group_open && !second_due && plain_result && (reads_left == 2'd1);

  always_comb begin
    group_fail_now = group_fail;
    if (plain_result) begin
      group_fail_now[ref_cmp_side] = group_fail[ref_cmp_side] || ref_fail;
    end
  end

  // Step the sequencer model
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      group_open <= 1'b0;
      second_due <= 1'b0;
      reads_left <= '0;
      group_fail <= '0;
      wait_left <= '0;
      retests_left <= '0;
    end else begin
      if (wait_left != '0) begin
        wait_left <= wait_left - 1'b1;
      end
      if (group_open && plain_result) begin
        reads_left <= reads_left - 2'd1 + 2'(issue_second);
        group_fail <= group_fail_now;
      end else if (issue_first || issue_second) begin
        reads_left <= reads_left + 2'd1;
      end
      if (issue_first) begin
        group_open <= 1'b1;
        second_due <= double_read;
      end
      if (issue_second) begin
        second_due <= 1'b0;
      end
      if (issue_retest) begin
        if (retests_left[0] != '0) begin
          retests_left[0] <= retests_left[0] - 1'b1;
        end else begin
          retests_left[1] <= retests_left[1] - 1'b1;
        end
      end

      // Queue the retests of the reads that failed in this lane
      if (group_result) begin
        group_open <= 1'b0;
        group_fail <= '0;
        retests_left[0] <= group_fail_now[0] ? retest : '0;
        retests_left[1] <= group_fail_now[1] ? retest : '0;
        wait_left <= (group_fail_now != '0) ? WAIT_W'(FAIL_TO_REQUEST - 1) :
            WAIT_W'(PASS_TO_REQUEST - 1);
      end

      // Start only once the lane is idle, as the scheduler frees a slot
      if (running && stop) begin
        running <= 1'b0;
        group_open <= 1'b0;
        second_due <= 1'b0;
        reads_left <= '0;
        group_fail <= '0;
        retests_left <= '0;
        wait_left <= '0;
      end else if (!running && start && (ref_read == '0) && !ref_valid && (held == '0)) begin
        running <= 1'b1;
      end
    end
  end

  // Report the slot quiet only after its run and its reads to the collar
  assign slot_quiet = quiet && !running && (ref_read == '0) && !issue_read;

  // Give the arriving read the side of its own read
  always_comb begin
    slot_context = slot_info;
    slot_context.second = ref_side[COLLAR_LAT-1];
  end

  // Arbiter takes only what is offered and frees what it took, in order
  logic [LEVEL_W-1:0] pushed;
  logic [LEVEL_W-1:0] taken;

  assign take = take_request && available;
  assign free = free_request && (taken != '0);

  rl_ora_lane #(
      .CFG(CFG),
      .NUM_SLOT(NUM_SLOT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .slot_read(issue_read),
      .slot_info(slot_context),
      .slot_quiet(slot_quiet),
      .request(request),
      .read_data(read_data),
      .serial_out(1'b0),
      .run_clear(run_clear),
      .retest(retest),
      .result_valid(result_valid),
      .result_fail(result_fail),
      .mem_fail(mem_fail),
      .mem_suspect(mem_suspect),
      .lane_hold(lane_hold),
      .lane_idle(lane_idle),
      .available(available),
      .available_second(available_second),
      .head_info(head_info),
      .head_fail(head_fail),
      .head_received(head_received),
      .head_read_fail(head_read_fail),
      .head_retest_fail(head_retest_fail),
      .take(take),
      .free(free),
      .compare_fail_count(compare_fail_count),
      .queue_push(queue_push),
      .queue_full(queue_full),
      .result_push(result_push),
      .result_full(result_full)
  );

  // Reference compare: expected data from the request, mismatch at read-data time
  always_comb begin
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      expected_now[bit_index] = data ^
          pattern_bit(background, address, BIT_W'(bit_index), MUX_LOG2_W'(MUX_LOG2));
    end
  end

  assign mismatch_now = read_data[WIDTH-1:0] ^ ref_expected[COLLAR_LAT-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_read  <= '0;
      ref_valid <= 1'b0;
    end else begin
      ref_read  <= {ref_read[COLLAR_LAT-2:0], issue_read};
      ref_valid <= ref_read[COLLAR_LAT-1];
    end
  end

  always_ff @(posedge clk) begin
    ref_retest <= {ref_retest[COLLAR_LAT-2:0], issue_retest};
    ref_side <= {ref_side[COLLAR_LAT-2:0], side_now};
    ref_expected <= {ref_expected[COLLAR_LAT-2:0], expected_now};
    ref_address <= {ref_address[COLLAR_LAT-2:0], address};
    ref_background <= {ref_background[COLLAR_LAT-2:0], background};
    ref_vector <= mismatch_now;
    ref_cmp_retest <= ref_retest[COLLAR_LAT-1];
    ref_cmp_side <= ref_side[COLLAR_LAT-1];
    ref_info <= '0;
    ref_info.address <= ref_address[COLLAR_LAT-1];
    ref_info.element <= slot_info.element;
    ref_info.op_index <= slot_info.op_index;
    ref_info.background <= bg_t'(ref_background[COLLAR_LAT-1]);
    ref_info.second <= ref_side[COLLAR_LAT-1];
    ref_info.retest_mode <= 1'b1;
  end

  assign ref_fail = (ref_vector != '0);

  // Reference holders: a failing read waits for its retests, merging each one
  logic [1:0][RETEST_W-1:0] held_received;
  logic ref_push;
  logic push_side;
  logic drain_side;
  logic drain;
  logic [RETEST_W-1:0] received_now;
  logic retest_last;

  assign drain_side = !held[0];
  assign received_now = held_received[ref_cmp_side] + 1'b1;
  assign retest_last = retest_result && (received_now == retest);
  assign drain = !ref_valid && slot_quiet && held[drain_side] && !queue_full && !result_full;

  always_comb begin
    ref_push  = 1'b0;
    push_side = ref_cmp_side;
    if (plain_result) begin
      ref_push = held[ref_cmp_side];
    end else if (retest_result) begin
      ref_push = retest_last;
    end else if (drain) begin
      ref_push  = 1'b1;
      push_side = drain_side;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      held_received <= '0;
    end else if (plain_result) begin
      held[ref_cmp_side] <= ref_fail;
      held_received[ref_cmp_side] <= '0;
    end else if (retest_result) begin
      held[ref_cmp_side] <= !retest_last;
      held_received[ref_cmp_side] <= received_now;
    end else if (drain) begin
      held[drain_side] <= 1'b0;
    end
  end

  // Count records waiting and taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
      taken  <= '0;
    end else begin
      pushed <= pushed + LEVEL_W'(ref_push) - LEVEL_W'(take);
      taken  <= taken + LEVEL_W'(take) - LEVEL_W'(free);
    end
  end

  // Follow one failing read, chosen by the solver, from compare through its holder to take
  localparam logic [1:0] WATCH_NONE = 2'd0;
  localparam logic [1:0] WATCH_HELD = 2'd1;
  localparam logic [1:0] WATCH_QUEUED = 2'd2;

  logic [1:0] watch_state;
  logic watch_side;
  read_info_t watch_info;
  logic [WIDTH-1:0] watch_read;
  bit_counts_t watch_counts;
  bit_counts_t watch_counts_now;
  logic [RETEST_W-1:0] watch_received;
  logic [LEVEL_W-1:0] ahead;
  logic watch_merge;
  logic watch_leaves;
  logic watch_taken;
  logic [WIDTH-1:0] watch_any;

  assign watch_merge = (watch_state == WATCH_HELD) && retest_result && (ref_cmp_side == watch_side);
  assign watch_leaves = (watch_state == WATCH_HELD) && ref_push && (push_side == watch_side);
  assign watch_taken = (watch_state == WATCH_QUEUED) && take && (ahead == '0);

  always_comb begin
    watch_counts_now = watch_counts;
    if (watch_merge) begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        watch_counts_now[bit_index] = watch_counts[bit_index] + COUNT_W'(ref_vector[bit_index]);
      end
    end
  end

  always_comb begin
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      watch_any[bit_index] = watch_read[bit_index] || (watch_counts[bit_index] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_state <= WATCH_NONE;
      ahead <= '0;
    end else if (watch_state == WATCH_NONE) begin
      if (plain_result && ref_fail && watch_now) begin
        watch_state <= WATCH_HELD;
        watch_side <= ref_cmp_side;
        watch_info <= ref_info;
        watch_read <= ref_vector;
        watch_counts <= '0;
        watch_received <= '0;
      end
    end else if (watch_state == WATCH_HELD) begin
      watch_counts <= watch_counts_now;
      if (watch_merge) begin
        watch_received <= watch_received + 1'b1;
      end
      if (watch_leaves) begin
        watch_state <= WATCH_QUEUED;
        ahead <= pushed - LEVEL_W'(take);
      end
    end else if (watch_taken) begin
      watch_state <= WATCH_NONE;
    end else if (take) begin
      ahead <= ahead - 1'b1;
    end
  end

  // Queue and store state that the induction needs, from the pointers of the lane
  localparam int PTR_W = $clog2(DEPTH);

  function automatic logic [PTR_W-1:0] wrap_add(logic [PTR_W-1:0] base, logic [LEVEL_W-1:0] offset);
    logic [LEVEL_W:0] sum;
    sum = (LEVEL_W + 1)'(base) + (LEVEL_W + 1)'(offset);
    return PTR_W'((sum >= (LEVEL_W + 1)'(DEPTH)) ? sum - (LEVEL_W + 1)'(DEPTH) : sum);
  endfunction

  function automatic logic [LEVEL_W-1:0] wrap_offset(logic [PTR_W-1:0] index,
                                                     logic [PTR_W-1:0] base);
    return (index >= base) ? LEVEL_W'(index - base) : LEVEL_W'(index + DEPTH - base);
  endfunction

  logic [PTR_W-1:0] watch_index;
  logic watch_result_index;
  logic [COLLAR_LAT-1:0] dut_retest;
  logic [COLLAR_LAT-1:0] dut_read;

  assign watch_index = wrap_add(dut.take_ptr, ahead);
  assign watch_result_index = dut.result_take_ptr ^ ahead[0];

  always_comb begin
    for (int stage = 0; stage < COLLAR_LAT; stage++) begin
      dut_retest[stage] = dut.stage[stage].retest;
    end
  end

  // Reads between the request and the compare
  logic [2:0] plain_in_flight;
  logic [1:0][2:0] retests_in_flight;
  logic [1:0] plain_side_in_flight;

  always_comb begin
    plain_in_flight = 3'(ref_valid && !ref_cmp_retest);
    retests_in_flight = '0;
    plain_side_in_flight = '0;
    plain_side_in_flight[ref_cmp_side] = ref_valid && !ref_cmp_retest;
    retests_in_flight[ref_cmp_side] = 3'(ref_valid && ref_cmp_retest);
    for (int stage = 0; stage < COLLAR_LAT; stage++) begin
      if (ref_read[stage] && !ref_retest[stage]) begin
        plain_in_flight = plain_in_flight + 1'b1;
        plain_side_in_flight[ref_side[stage]] = 1'b1;
      end
      if (ref_read[stage] && ref_retest[stage]) begin
        retests_in_flight[ref_side[stage]] = retests_in_flight[ref_side[stage]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Pipelines and the sequencer model
      assert (dut.stage_read == ref_read);
      assert ((dut_retest & ref_read) == (ref_retest & ref_read));
      assert (dut.cmp_valid == ref_valid);
      assert (!ref_valid || dut.cmp_retest == ref_cmp_retest);
      assert (!ref_valid || dut.cmp_info.second == ref_cmp_side);
      assert (!ref_valid || dut.cmp_vector == ref_vector);
      assert (3'(reads_left) == (group_open ? plain_in_flight : 3'd0));
      assert (!second_due || group_open);
      assert (reads_left <= (second_due ? 2'd1 : 2'd2));
      assert (int'(retests_left[0]) <= MAX_RETEST && int'(retests_left[1]) <= MAX_RETEST);
      assert (running || (retests_left == '0 && !group_open && wait_left == '0));
      assert (!running || group_open || (plain_in_flight == '0));
      assert (!retest_due || (plain_in_flight == '0));
      assert (!(retest_due || wait_left != '0) || !group_open);
      assert (group_open || group_fail == '0);
      assert (!second_due || !group_fail[1]);
      for (int side = 0; side < 2; side++) begin
        if (group_open) begin
          assert (group_fail[side] == (held[side] && retests_in_flight[side] == '0));
          assert (!group_fail[side] || !plain_side_in_flight[side]);
        end
      end
      for (int older = 0; older < COLLAR_LAT; older++) begin
        for (int younger = 0; younger < older; younger++) begin
          assert (!(ref_read[older] && !ref_retest[older] && ref_read[younger] &&
                    ref_retest[younger]));
        end
        assert (!(ref_valid && !ref_cmp_retest && ref_read[older] && ref_retest[older]));
      end
      for (int side = 0; side < 2; side++) begin
        if (held[side]) begin
          assert (32'(held_received[side]) + 32'(retests_in_flight[side]) +
                  32'(retests_left[side]) <= 32'(retest));
          if (running) begin
            assert ((32'(held_received[side]) + 32'(retests_in_flight[side]) +
                     32'(retests_left[side]) == 32'(retest)) ||
                    (group_open && held_received[side] == '0 && retests_in_flight[side] == '0 &&
                     retests_left[side] == '0));
          end
        end else begin
          assert (retests_left[side] == '0 && retests_in_flight[side] == '0);
        end
      end

      // Holders against the reference
      assert (dut.holder_valid == held);
      for (int side = 0; side < 2; side++) begin
        if (held[side]) begin
          assert (dut.holder_received[side] == held_received[side]);
          assert (held_received[side] < retest);
          assert (dut.holder_info[side].retest_mode);
          assert (dut.holder_info[side].second == 1'(side));
          assert (dut.holder_slot[side] == '0);
        end
      end

      // Queue and result store pointers
      assert (dut.untaken == (LEVEL_W - 1)'(pushed));
      assert (dut.occupied == (LEVEL_W - 1)'(pushed + taken));
      assert (dut.write_ptr == wrap_add(dut.take_ptr, pushed));
      assert (dut.take_ptr == wrap_add(dut.free_ptr, taken));
      assert (int'(dut.write_ptr) < DEPTH && int'(dut.take_ptr) < DEPTH);
      assert (int'(dut.free_ptr) < DEPTH);
      assert (int'(dut.occupied) <= RESULT_DEPTH);
      assert (dut.result_occupied == 3'(dut.occupied));
      assert (dut.result_write_ptr == (dut.result_free_ptr ^ dut.occupied[0]));
      assert (dut.result_take_ptr == (dut.result_free_ptr ^ taken[0]));
      for (int index = 0; index < DEPTH; index++) begin
        if (wrap_offset(PTR_W'(index), dut.free_ptr) < pushed + taken) begin
          assert (dut.queue_entry[index].retest_mode);
        end
      end

      // The watched read in its holder and in the queue
      if (watch_state == WATCH_HELD) begin
        assert (held[watch_side]);
        assert (watch_received == held_received[watch_side]);
        assert (dut.holder_info[watch_side] == watch_info);
        assert (dut.holder_read_fail[watch_side] == watch_read);
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          for (int plane = 0; plane < COUNT_W; plane++) begin
            assert (dut.holder_count[watch_side][plane][bit_index] ==
                    watch_counts[bit_index][plane]);
          end
        end
      end
      if (watch_state == WATCH_QUEUED) begin
        assert (dut.queue_fail[watch_index] == watch_any);
        assert (dut.queue_entry[watch_index].address == watch_info.address);
        assert (dut.queue_entry[watch_index].element == watch_info.element);
        assert (dut.queue_entry[watch_index].op_index == watch_info.op_index);
        assert (dut.queue_entry[watch_index].background == watch_info.background);
        assert (dut.queue_entry[watch_index].second == watch_info.second);
        assert (dut.result_received[watch_result_index] == watch_received);
        assert (dut.result_read_fail[watch_result_index] == watch_read);
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          for (int plane = 0; plane < COUNT_W; plane++) begin
            assert (dut.result_count[watch_result_index][plane][bit_index] ==
                    watch_counts[bit_index][plane]);
          end
        end
      end
    end
  end

  // Properties on registered state
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Results follow the reference compare
      assert (result_valid == ref_valid);
      assert (result_fail == (ref_valid && ref_fail));

      // Retests come only for a read held in this lane
      assert (!retest_result || held[ref_cmp_side]);

      // Every failing read enters the queue once, merged with its retests, nothing else enters
      assert (queue_push == ref_push);
      assert (!queue_push || !queue_full);
      assert (result_push == queue_push);
      assert (!result_push || !result_full);

      // Entries waiting and entries taken match the reads counted
      assert (available == (pushed != '0));
      assert ((LEVEL_W + 1)'(pushed) + (LEVEL_W + 1)'(taken) <= (LEVEL_W + 1)'(DEPTH));

      // A held read leaves in the cycle of its last retest result
      assert (!(watch_state == WATCH_HELD) || watch_received < retest);
      if (watch_merge && received_now == retest) begin
        assert (watch_leaves);
      end

      // The watched read leaves in order with its class fields intact
      assert (!(watch_state == WATCH_QUEUED) || ahead < pushed);
      if (watch_taken) begin
        assert (head_info.address == watch_info.address);
        assert (head_info.element == watch_info.element);
        assert (head_info.op_index == watch_info.op_index);
        assert (head_info.background == watch_info.background);
        assert (head_info.second == watch_info.second);
        assert (head_info.retest_mode);
        assert (head_fail[WIDTH-1:0] == watch_any);
        assert (head_fail[DATA_W-1:WIDTH] == '0);
        assert (head_received == watch_received);
        assert (head_read_fail[WIDTH-1:0] == watch_read);
        assert (head_read_fail[DATA_W-1:WIDTH] == '0);
        for (int plane = 0; plane < COUNT_W; plane++) begin
          for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
            assert (head_retest_fail[plane][bit_index] == watch_counts[bit_index][plane]);
          end
          assert (head_retest_fail[plane][DATA_W-1:WIDTH] == '0);
        end
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (watch_taken && watch_received == retest && retest == RETEST_W'(MAX_RETEST) &&
             watch_info.second);
      cover (watch_taken && watch_read != '0 && watch_counts[0] != '0 && !watch_read[0]);
      cover (watch_taken && watch_received < retest);
      cover (lane_hold && queue_push);
      cover (dut.result_occupied == 3'(RESULT_DEPTH) && held == 2'b11);
      cover (drain);
    end
  end

endmodule
