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
  localparam int DEPTH = LANE_QUEUE_DEPTH;
  localparam int LEVEL_W = $clog2(DEPTH + 2) + 1;

  // The hold output reaches the lane request through the slot hold register, the sequencer
  // operation register and the lane request register
  localparam int HOLD_TO_REQUEST = 3;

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

  always_comb begin
    request = '0;
    request.access = access;
    request.write = write;
    request.data = data;
    request.background = background;
    request.address = address;
  end

  rl_ora_lane #(
      .CFG(CFG),
      .NUM_SLOT(NUM_SLOT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .slot_read(access && !write),
      .slot_info(slot_info),
      .slot_quiet(slot_quiet),
      .request(request),
      .read_data(read_data),
      .serial_out(1'b0),
      .run_clear(run_clear),
      .retest('0),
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

  assign take = take_request && available;
  assign free = free_request && (taken != '0);

  // Reference compare: expected data from the request, mismatch at read-data time
  logic [COLLAR_LAT-1:0] ref_read;
  logic [COLLAR_LAT-1:0][WIDTH-1:0] ref_expected;
  logic [COLLAR_LAT-1:0][ADDR_W-1:0] ref_address;
  logic [WIDTH-1:0] expected_now;
  logic [WIDTH-1:0] mismatch_now;
  logic ref_valid;
  logic [WIDTH-1:0] ref_vector;
  logic [ADDR_W-1:0] ref_vector_address;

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
    ref_expected <= {ref_expected[COLLAR_LAT-2:0], expected_now};
    ref_address <= {ref_address[COLLAR_LAT-2:0], address};
    ref_vector <= mismatch_now;
    ref_vector_address <= ref_address[COLLAR_LAT-1];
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
  logic [ADDR_W-1:0] watch_address;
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
      watch_address <= ref_vector_address;
    end else if (watch_taken) begin
      watching <= 1'b0;
    end else if (watching && take) begin
      ahead <= ahead - 1'b1;
    end
  end

  // Queue state that the induction needs, from the pointers of the lane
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

  assign watch_index = wrap_add(dut.take_ptr, ahead);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (dut.untaken == (LEVEL_W - 1)'(pushed));
      assert (dut.occupied == (LEVEL_W - 1)'(pushed + taken));
      assert (dut.write_ptr == wrap_add(dut.take_ptr, pushed));
      assert (dut.take_ptr == wrap_add(dut.free_ptr, taken));
      assert (int'(dut.write_ptr) < DEPTH && int'(dut.take_ptr) < DEPTH);
      assert (int'(dut.free_ptr) < DEPTH);
      assert (dut.holder_valid == '0);
      assert (dut.result_occupied == '0);
      for (int index = 0; index < DEPTH; index++) begin
        if (wrap_offset(PTR_W'(index), dut.free_ptr) < pushed + taken) begin
          assert (!dut.queue_entry[index].retest_mode);
        end
      end
      if (watching) begin
        assert (dut.queue_fail[watch_index] == watch_vector);
        assert (dut.queue_entry[watch_index].address == watch_address);
      end
    end
  end

  // Properties on registered state
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Results follow the reference compare
      assert (result_valid == ref_valid);
      assert (result_fail == ref_push);

      // Every failing read enters the queue, none is dropped, nothing else enters
      assert (queue_push == ref_push);
      assert (!queue_push || !queue_full);

      // Entries waiting and entries taken match the reads counted
      assert (available == (pushed != '0));
      assert ((LEVEL_W + 1)'(pushed) + (LEVEL_W + 1)'(taken) <= (LEVEL_W + 1)'(DEPTH));

      // The watched read leaves in order with its vector and address
      assert (!watching || ahead < pushed);
      if (watch_taken) begin
        assert (head_fail[WIDTH-1:0] == watch_vector);
        assert (head_fail[DATA_W-1:WIDTH] == '0);
        assert (head_info.address == watch_address);
        assert (!head_info.retest_mode);
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (lane_hold && queue_push);
      cover (watch_taken && pushed == LEVEL_W'(1) && taken != '0);
      cover ((LEVEL_W + 1)'(pushed) + (LEVEL_W + 1)'(taken) == (LEVEL_W + 1)'(DEPTH - 1));
    end
  end

endmodule
