// Comparator lane queue proof harness

module rl_ora_queue_formal
  import rl_pkg::*;
  import rl_ora_pkg::*;
#(
    parameter int WIDTH = 2,
    parameter int MUX_LOG2 = 1
) (
    input logic clk,

    // Collar request, read data and slot context
    input logic                    access,
    input logic                    write,
    input logic                    data,
    input bg_t                     background,
    input logic       [ADDR_W-1:0] address,
    input logic       [DATA_W-1:0] read_data,
    input slot_info_t              slot_info,
    input logic                    slot_quiet,
    input logic                    run_clear,

    // Read to follow, and the arbiter side
    input logic watch_now,
    input logic take_request,
    input logic free_request
);

  localparam int NUM_SLOT = 1;
  localparam int ROWS = LANE_QUEUE_ROWS;
  localparam int PTR_W = $clog2(ROWS);
  localparam int LEVEL_W = $clog2(ROWS + 1) + 1;

  // The hold output reaches the lane request through the sequencer operation register and
  // the lane request register
  localparam int HOLD_TO_REQUEST = 2;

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

  logic started = 1'b0;
  logic rst_n;
  collar_req_t request;
  slot_info_t slot_context;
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

  always_comb begin
    request = '0;
    request.access = access;
    request.write = write;
    request.data = data;
    request.background = background;
    request.address = address;
  end

  // Reference pipeline from the request to the registered compare
  logic [COLLAR_LAT-1:0] ref_read;
  logic [COLLAR_LAT-1:0] ref_data;
  logic [COLLAR_LAT-1:0][$bits(bg_t)-1:0] ref_background;
  logic [COLLAR_LAT-1:0][WIDTH-1:0] ref_expected;
  logic [COLLAR_LAT-1:0][ADDR_W-1:0] ref_address;
  logic [WIDTH-1:0] expected_now;
  logic [WIDTH-1:0] mismatch_now;
  logic ref_valid;
  logic [WIDTH-1:0] ref_vector;
  entry_info_t ref_entry;

  // Give the arriving read the data and background of its own request
  always_comb begin
    slot_context = slot_info;
    slot_context.retest = 1'b0;
    slot_context.data = ref_data[COLLAR_LAT-1];
    slot_context.background = bg_t'(ref_background[COLLAR_LAT-1]);
  end

  rl_ora_lane #(
      .CFG(CFG),
      .NUM_SLOT(NUM_SLOT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .slot_read(access && !write),
      .slot_info(slot_context),
      .slot_quiet(slot_quiet),
      .request(request),
      .read_data(read_data),
      .serial_out(1'b0),
      .run_clear(run_clear),
      .retest('0),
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

  // Stop reads within the hold latency of the scheduler and sequencer
  logic [HOLD_TO_REQUEST-1:0] hold_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_seen <= '0;
    end else begin
      hold_seen <= {hold_seen[HOLD_TO_REQUEST-2:0], lane_hold};
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(access && !write && hold_seen[HOLD_TO_REQUEST-1]));
    end
  end

  // Arbiter takes only what is offered and frees what it took, in order
  logic [LEVEL_W-1:0] pushed;
  logic [LEVEL_W-1:0] taken;

  assign take = take_request && available && (taken < LEVEL_W'(ARB_STAGES));
  assign free = free_request && (taken != '0);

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
      ref_read  <= {ref_read[COLLAR_LAT-2:0], access && !write};
      ref_valid <= ref_read[COLLAR_LAT-1];
    end
  end

  always_ff @(posedge clk) begin
    ref_data <= {ref_data[COLLAR_LAT-2:0], data};
    ref_background <= {ref_background[COLLAR_LAT-2:0], background};
    ref_expected <= {ref_expected[COLLAR_LAT-2:0], expected_now};
    ref_address <= {ref_address[COLLAR_LAT-2:0], address};
    ref_vector <= mismatch_now;
    ref_entry.address <= ref_address[COLLAR_LAT-1];
    ref_entry.element <= slot_info.element;
    ref_entry.op_index <= slot_info.op_index;
    ref_entry.background <= bg_t'(ref_background[COLLAR_LAT-1]);
    ref_entry.second <= slot_info.second;
  end

  // Count failing reads into the queue, taken and freed
  logic ref_push;

  assign ref_push = ref_valid && (ref_vector != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
      taken  <= '0;
    end else begin
      pushed <= pushed + LEVEL_W'(ref_push) - LEVEL_W'(take);
      taken  <= taken + LEVEL_W'(take) - LEVEL_W'(free);
    end
  end

  // Follow one failing read, chosen by the solver, from compare to take
  logic watching;
  logic [LEVEL_W-1:0] ahead;
  logic [WIDTH-1:0] watch_vector;
  entry_info_t watch_entry;
  logic watch_taken;

  assign watch_taken = watching && take && (ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
      ahead <= '0;
    end else if (ref_push && watch_now && (!watching || watch_taken)) begin
      watching <= 1'b1;
      ahead <= pushed - LEVEL_W'(take);
      watch_vector <= ref_vector;
      watch_entry <= ref_entry;
    end else if (watch_taken) begin
      watching <= 1'b0;
    end else if (watching && take) begin
      ahead <= ahead - 1'b1;
    end
  end

  // Queue state that the induction needs, from the pointers of the lane
  logic [PTR_W-1:0] watch_index;
  logic [PTR_W-1:0] write_index;
  logic [2:0] reads_in_flight;

  assign watch_index = dut.u_store.take_ptr + PTR_W'(ahead);

  always_comb begin
    reads_in_flight = 3'(ref_valid && ref_vector != '0);
    for (int stage = 0; stage < COLLAR_LAT; stage++) begin
      reads_in_flight = reads_in_flight + 3'(ref_read[stage]);
    end
  end

  assign write_index = dut.u_store.write_ptr;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Pipeline and counters
      assert (dut.u_compare.stage_read == ref_read);
      assert (dut.u_compare.slot == '0);
      assert (dut.u_compare.cmp_valid == ref_valid);
      assert (dut.u_store.untaken == (LEVEL_W - 1)'(pushed));
      assert (dut.u_store.in_arbiter == 3'(taken));
      assert (write_index == dut.u_store.take_ptr + PTR_W'(pushed));
      assert (dut.u_store.open_valid == '0);
      assert (lane_hold == (pushed + LEVEL_W'(ref_push) >= LEVEL_W'(LANE_HOLD_LEVEL)));
      assert (dut.u_store.cmp_written == ref_valid);

      // The read at the compare stage sits in the row after the queued ones
      if (ref_valid) begin
        assert (dut.u_store.rows[write_index] == ref_vector);
        assert (dut.u_store.entry[write_index] == ref_entry);
      end

      // Rows for the reads in flight and those the slot can still send before it holds
      if (lane_hold) begin
        assert (32'(pushed) + 32'(reads_in_flight) + 32'(!hold_seen[0]) + 32'(!hold_seen[1]) <=
                32'(ROWS));
      end

      if (watching) begin
        assert (dut.u_store.rows[watch_index] == watch_vector);
        assert (dut.u_store.entry[watch_index] == watch_entry);
      end
    end
  end

  // Properties on registered state
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Results follow the reference compare
      assert (result_valid == ref_valid);
      assert (result_fail == ref_push);

      // Every failing read enters the queue, none finds it full, nothing else enters
      assert (queue_push == ref_push);
      assert (!queue_push || !queue_full);
      assert (entry_done == 2'(ref_push));

      // Entries waiting and entries taken match the reads counted
      assert (available == (pushed != '0));
      assert (available_second == (pushed > LEVEL_W'(1)));
      assert ((LEVEL_W + 1)'(pushed) <= (LEVEL_W + 1)'(ROWS));

      // The watched read leaves in order with its vector and context
      assert (!watching || ahead < pushed);
      if (watch_taken) begin
        assert (head_read_fail[WIDTH-1:0] == watch_vector);
        assert (head_read_fail[DATA_W-1:WIDTH] == '0);
        assert (head_info.address == watch_entry.address);
        assert (head_info.element == watch_entry.element);
        assert (head_info.op_index == watch_entry.op_index);
        assert (head_info.background == watch_entry.background);
        assert (head_info.second == watch_entry.second);
        assert (!head_info.retest_mode);
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (lane_hold && queue_push);
      cover (watch_taken && pushed == LEVEL_W'(1) && taken != '0);
      cover (pushed == LEVEL_W'(ROWS));
    end
  end

endmodule
