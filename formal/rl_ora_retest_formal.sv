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
  localparam int ROWS = LANE_QUEUE_ROWS;
  localparam int ENTRIES = ROWS / (1 + COUNT_W);
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int LEVEL_W = $clog2(ROWS + 1) + 1;

  // The hold output reaches the lane request through the sequencer operation register and
  // the lane request register
  localparam int HOLD_TO_REQUEST = 2;

  // A read result reaches the sequencer through the slot result register. A passing group
  // lets the next read reach the lane 3 cycles after its last compare, and a failing one
  // sends its first retest 4 cycles after.
  localparam int PASS_TO_REQUEST = 3;
  localparam int FAIL_TO_REQUEST = 4;
  localparam int WAIT_W = 3;

  // The arbiter holds at most this many taken reads, one per stage
  localparam int ARB_STAGES = 4;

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
  logic lane_hold;
  logic lane_idle;
  logic available;
  logic available_second;
  read_info_t head_info;
  logic [RETEST_W-1:0] head_received;
  logic [DATA_W-1:0] head_read_fail;
  logic [COUNT_W-1:0][DATA_W-1:0] head_retest_fail;
  logic take;
  logic free;
  logic [BIT_W-1:0] compare_fail_count;
  logic queue_push;
  logic queue_full;
  logic [1:0] entry_done;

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
  logic [COLLAR_LAT-1:0] ref_data;
  logic [COLLAR_LAT-1:0][WIDTH-1:0] ref_expected;
  logic [COLLAR_LAT-1:0][ADDR_W-1:0] ref_address;
  logic [COLLAR_LAT-1:0][$bits(bg_t)-1:0] ref_background;
  logic [WIDTH-1:0] expected_now;
  logic [WIDTH-1:0] mismatch_now;
  logic ref_valid;
  logic ref_cmp_retest;
  logic ref_cmp_side;
  logic [WIDTH-1:0] ref_vector;
  entry_info_t ref_entry;
  logic ref_fail;
  logic plain_result;
  logic retest_result;

  // Hold latency of the sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_seen <= '0;
    end else begin
      hold_seen <= {hold_seen[HOLD_TO_REQUEST-2:0], lane_hold};
    end
  end

  // Choose what reaches the lane this cycle. A lane hold stops only the first read of a group,
  // and retests and the second read of a double read still go.
  assign can_issue = running && !stop && issue && (wait_left == '0);
  assign retest_due = (retests_left[0] != '0) || (retests_left[1] != '0);
  assign issue_retest = can_issue && retest_due;
  assign issue_second = can_issue && !retest_due && second_due;
  assign issue_first = can_issue && !retest_due && !second_due && !group_open &&
      !hold_seen[HOLD_TO_REQUEST-1];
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

  // Give the arriving read the data, background, side and retest flag of its own request
  always_comb begin
    slot_context = slot_info;
    slot_context.retest = ref_retest[COLLAR_LAT-1];
    slot_context.data = ref_data[COLLAR_LAT-1];
    slot_context.background = bg_t'(ref_background[COLLAR_LAT-1]);
    slot_context.second = ref_side[COLLAR_LAT-1];
  end

  // Arbiter takes only what is offered and frees what it took, in order
  logic [LEVEL_W-1:0] pushed;
  logic [LEVEL_W-1:0] taken;

  assign take = take_request && available && (taken < LEVEL_W'(ARB_STAGES));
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
      .lane_hold(lane_hold),
      .lane_idle(lane_idle),
      .available(available),
      .available_second(available_second),
      .head_info(head_info),
      .head_received(head_received),
      .head_read_fail(head_read_fail),
      .head_retest_fail(head_retest_fail),
      .take(take),
      .free(free),
      .compare_fail_count(compare_fail_count),
      .queue_push(queue_push),
      .queue_full(queue_full),
      .entry_done(entry_done)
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
    ref_data <= {ref_data[COLLAR_LAT-2:0], data};
    ref_expected <= {ref_expected[COLLAR_LAT-2:0], expected_now};
    ref_address <= {ref_address[COLLAR_LAT-2:0], address};
    ref_background <= {ref_background[COLLAR_LAT-2:0], background};
    ref_vector <= mismatch_now;
    ref_cmp_retest <= ref_retest[COLLAR_LAT-1];
    ref_cmp_side <= ref_side[COLLAR_LAT-1];
    ref_entry.address <= ref_address[COLLAR_LAT-1];
    ref_entry.element <= slot_info.element;
    ref_entry.op_index <= slot_info.op_index;
    ref_entry.background <= bg_t'(ref_background[COLLAR_LAT-1]);
    ref_entry.second <= ref_side[COLLAR_LAT-1];
  end

  assign ref_fail = (ref_vector != '0);

  // Reference entries: a failing read opens one, its retests count into it, and it is complete
  // at its last retest result or, after a stop, once its slot is quiet
  logic [1:0][RETEST_W-1:0] held_received;
  logic [RETEST_W-1:0] received_now;
  logic retest_last;
  logic drain;
  logic ref_open;
  logic [1:0] ref_done;

  assign received_now = held_received[ref_cmp_side] + 1'b1;
  assign retest_last = retest_result && (received_now == retest);
  assign drain = !ref_valid && slot_quiet && (held != '0);
  assign ref_open = plain_result && ref_fail;

  always_comb begin
    ref_done = '0;
    if (retest_last) begin
      ref_done = 2'd1;
    end else if (drain) begin
      ref_done = 2'(held[0]) + 2'(held[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      held_received <= '0;
    end else if (ref_open) begin
      held[ref_cmp_side] <= 1'b1;
      held_received[ref_cmp_side] <= '0;
    end else if (retest_result) begin
      held[ref_cmp_side] <= !retest_last;
      held_received[ref_cmp_side] <= received_now;
    end else if (drain) begin
      held <= '0;
    end
  end

  // Count entries waiting and taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
      taken  <= '0;
    end else begin
      pushed <= pushed + LEVEL_W'(ref_open) - LEVEL_W'(take);
      taken  <= taken + LEVEL_W'(take) - LEVEL_W'(free);
    end
  end

  // Follow one failing read, chosen by the solver, from compare through its retests to take
  localparam logic [1:0] WATCH_NONE = 2'd0;
  localparam logic [1:0] WATCH_OPEN = 2'd1;
  localparam logic [1:0] WATCH_DONE = 2'd2;

  logic [1:0] watch_state;
  logic watch_side;
  entry_info_t watch_entry;
  logic [WIDTH-1:0] watch_read;
  bit_counts_t watch_counts;
  bit_counts_t watch_counts_now;
  logic [RETEST_W-1:0] watch_received;
  logic [LEVEL_W-1:0] ahead;
  logic watch_merge;
  logic watch_closes;
  logic watch_taken;
  logic [WIDTH-1:0] watch_any;

  assign watch_merge = (watch_state == WATCH_OPEN) && retest_result && (ref_cmp_side == watch_side);
  assign watch_closes = (watch_state == WATCH_OPEN) && ((watch_merge && retest_last) || drain);
  assign watch_taken = (watch_state == WATCH_DONE) && take && (ahead == '0);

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
      if (ref_open && watch_now) begin
        watch_state <= WATCH_OPEN;
        watch_side <= ref_cmp_side;
        watch_entry <= ref_entry;
        watch_read <= ref_vector;
        watch_counts <= '0;
        watch_received <= '0;
        ahead <= pushed - LEVEL_W'(take);
      end
    end else if (watch_taken) begin
      watch_state <= WATCH_NONE;
    end else begin
      watch_counts <= watch_counts_now;
      if (watch_merge) begin
        watch_received <= watch_received + 1'b1;
      end
      if (watch_closes) begin
        watch_state <= WATCH_DONE;
      end
      if (take) begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // Lane state that the induction needs
  logic [ENTRY_W-1:0] write_entry;
  logic [ENTRY_W-1:0] take_entry;
  logic [ENTRY_W-1:0] watch_index;
  logic [1:0] open_count;
  logic [COLLAR_LAT-1:0] dut_retest;
  logic [2:0] plain_in_flight;
  logic [1:0][2:0] retests_in_flight;
  logic [1:0] plain_side_in_flight;

  assign write_entry = dut.u_store.write_ptr[ENTRY_W-1:0];
  assign take_entry  = dut.u_store.take_ptr[ENTRY_W-1:0];
  assign watch_index = take_entry + ENTRY_W'(ahead);
  assign open_count  = 2'(held[0]) + 2'(held[1]);

  // Rows of one entry
  function automatic logic [WIDTH-1:0] entry_row(logic [ENTRY_W-1:0] index, int plane);
    return dut.u_store.rows[{index, 2'(plane)}];
  endfunction

  // Reads between the request and the compare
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
      assert (dut.u_compare.stage_read == ref_read);
      assert (dut.u_compare.slot == '0);
      assert (dut.u_compare.cmp_valid == ref_valid);
      assert (!ref_valid || dut.u_compare.cmp_retest == ref_cmp_retest);
      assert (!ref_valid || dut.u_compare.cmp_second == ref_cmp_side);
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

      // Open entries, counts and pointers against the reference
      assert (dut.u_store.open_valid == held);
      assert (dut.u_store.untaken == (LEVEL_W - 1)'(pushed));
      assert (dut.u_store.in_arbiter == 3'(taken));
      assert (write_entry == take_entry + ENTRY_W'(pushed));
      assert (pushed >= LEVEL_W'(open_count));
      assert (lane_hold == (pushed + LEVEL_W'(ref_open) >= LEVEL_W'(ENTRIES - 1)));
      assert (32'(pushed) + 32'(plain_in_flight) + 32'(second_due) <= 32'(ENTRIES));
      if (running && !group_open && wait_left == '0 && !hold_seen[HOLD_TO_REQUEST-1]) begin
        assert (pushed == '0 || retest_due);
      end
      assert (dut.u_store.cmp_written == (ref_valid && !ref_cmp_retest));
      if (held == 2'b11) begin
        assert (dut.u_store.open_ptr[0] == write_entry - ENTRY_W'(2));
        assert (dut.u_store.open_ptr[1] == write_entry - ENTRY_W'(1));
      end
      for (int side = 0; side < 2; side++) begin
        if (held[side]) begin
          if (held != 2'b11) begin
            assert (dut.u_store.open_ptr[side] == write_entry - ENTRY_W'(1));
          end
          assert (dut.u_store.received[dut.u_store.open_ptr[side]] == held_received[side]);
          assert (held_received[side] < retest);
        end
      end

      // The read at the compare stage sits in the entry after the queued ones
      if (plain_result) begin
        assert (entry_row(write_entry, 0) == ref_vector);
        for (int plane = 1; plane <= COUNT_W; plane++) begin
          assert (entry_row(write_entry, plane) == '0);
        end
        assert (dut.u_store.entry[write_entry] == ref_entry);
      end

      // The watched read in its entry, open or complete
      assert (watch_state != 2'd3);
      if (watch_state != WATCH_NONE) begin
        assert (ahead < pushed);
        assert (entry_row(watch_index, 0) == watch_read);
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          for (int plane = 0; plane < COUNT_W; plane++) begin
            assert (entry_row(watch_index, plane + 1) [bit_index] ==
                    watch_counts_now[bit_index][plane]);
          end
        end
        assert (dut.u_store.entry[watch_index] == watch_entry);
        assert (dut.u_store.received[watch_index] == watch_received);
      end
      if (watch_state == WATCH_OPEN) begin
        assert (held[watch_side]);
        assert (watch_received == held_received[watch_side]);
        assert (dut.u_store.open_ptr[watch_side] == watch_index);
        assert (ahead >= pushed - LEVEL_W'(open_count));
      end
      if (watch_state == WATCH_DONE) begin
        assert (ahead < pushed - LEVEL_W'(open_count));
      end
    end
  end

  // Properties on registered state
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Results follow the reference compare
      assert (result_valid == ref_valid);
      assert (result_fail == (ref_valid && ref_fail));

      // Retests come only for an open read, and a new read meets no open read of its side
      assert (!retest_result || held[ref_cmp_side]);
      assert (!plain_result || !held[1]);
      assert (!plain_result || ref_cmp_side || !held[0]);

      // Every failing read takes an entry, none finds the queue full
      assert (queue_push == ref_open);
      assert (!queue_push || !queue_full);

      // A read is complete exactly at its last retest result, or after a stop when its slot
      // is quiet, and nothing else completes
      assert (entry_done == ref_done);

      // Complete entries are offered, oldest first
      assert (available == (pushed > LEVEL_W'(open_count)));
      assert (available_second == (pushed > LEVEL_W'(open_count) + LEVEL_W'(1)));
      assert ((LEVEL_W + 1)'(pushed) <= (LEVEL_W + 1)'(ENTRIES));

      // The watched read leaves in order with its class fields intact
      if (watch_taken) begin
        assert (head_info.address == watch_entry.address);
        assert (head_info.element == watch_entry.element);
        assert (head_info.op_index == watch_entry.op_index);
        assert (head_info.background == watch_entry.background);
        assert (head_info.second == watch_entry.second);
        assert (head_info.retest_mode);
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
             watch_entry.second);
      cover (watch_taken && watch_read != '0 && watch_counts[0] != '0 && !watch_read[0]);
      cover (watch_taken && watch_received < retest);
      cover (watch_taken && watch_any == '1);
      cover (lane_hold && issue_retest);
      cover (pushed == LEVEL_W'(ENTRIES) && held == 2'b11);
      cover (drain);
    end
  end

endmodule
