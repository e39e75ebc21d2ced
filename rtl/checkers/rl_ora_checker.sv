// Comparator and fail path assertions

module rl_ora_checker
  import rl_pkg::*;
#(
    parameter int NUM_MEM = DEFAULT_NUM_MEM
) (
    input logic clk,
    input logic rst_n,

    // Collar requests
    rl_collar_if.ora collar[NUM_MEM],

    // Compare path
    input logic [ NUM_MEM-1:0]            result_valid,
    input logic [ NUM_MEM-1:0]            result_fail,
    input logic [ NUM_MEM-1:0]            lane_idle,
    input logic [ NUM_MEM-1:0][BIT_W-1:0] compare_fail_count,
    input logic [ NUM_MEM-1:0]            queue_push,
    input logic [ NUM_MEM-1:0]            queue_full,
    input logic [ NUM_MEM-1:0][      1:0] entry_done,
    input logic [RETEST_W-1:0]            retest,
    input logic                           run_start,
    input logic [ NUM_MEM-1:0]            run_lanes,

    // Events
    input logic        event_valid,
    input logic        event_ready,
    input fail_event_t event_data,

    // Records into the log
    input logic           record_valid,
    input logic           record_ready,
    input record_t        record,
    input logic    [31:0] observed,
    input logic           log_clear
);

  localparam int TOTAL_W = 64;
  localparam int SETTLE = 4;
  localparam int AGE_W = $clog2(COLLAR_LAT + 2);
  localparam int QUIET_W = $clog2(SETTLE + 1);
  localparam int HELD_W = 8;

  logic [COLLAR_LAT:0][NUM_MEM-1:0] read_pipe;
  logic [COLLAR_LAT:0][NUM_MEM-1:0] retest_pipe;
  logic [NUM_MEM-1:0] plain_fail;
  logic [NUM_MEM-1:0] request_read;
  logic [NUM_MEM-1:0] reads_in_flight;
  logic [NUM_MEM-1:0][SLOT_W-1:0] read_slot;
  logic [NUM_MEM-1:0] retest_result;
  logic [NUM_MEM-1:0] last_retest;
  logic [NUM_MEM-1:0][HELD_W-1:0] held_reads;
  logic [NUM_MEM-1:0][RETEST_W-1:0] retests_seen;
  logic [AGE_W-1:0] age;
  logic [TOTAL_W-1:0] compared_total;
  logic [TOTAL_W-1:0] offered_total;
  logic [TOTAL_W-1:0] compared_now;
  logic [QUIET_W-1:0] quiet_cycles;
  logic record_accept;
  collar_req_t [NUM_MEM-1:0] request;

  // Gather the lane requests
  for (genvar mem = 0; mem < NUM_MEM; mem++) begin : g_request
    assign request[mem] = collar[mem].req;
  end

  // Track reads from the collar request to the result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe <= '0;
      retest_pipe <= '0;
      age <= '0;
    end else begin
      for (int mem = 0; mem < NUM_MEM; mem++) begin
        read_pipe[0][mem]   <= request[mem].access && !request[mem].write;
        retest_pipe[0][mem] <= request[mem].access && !request[mem].write && request[mem].retest;
      end
      for (int stage = 1; stage <= COLLAR_LAT; stage++) begin
        read_pipe[stage]   <= read_pipe[stage-1];
        retest_pipe[stage] <= retest_pipe[stage-1];
      end
      if (age != AGE_W'(COLLAR_LAT + 1)) begin
        age <= age + 1'b1;
      end
    end
  end

  // Count failing observations compared and offered
  assign record_accept = record_valid && record_ready;

  always_comb begin
    compared_now = '0;
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      compared_now = compared_now + TOTAL_W'(compare_fail_count[mem]);
    end
  end

  // Restart the totals with the log, because a clear zeroes its observation count
  always_ff @(posedge clk) begin
    if (!rst_n || log_clear) begin
      compared_total <= '0;
      offered_total  <= '0;
      quiet_cycles   <= '0;
    end else begin
      compared_total <= compared_total + compared_now;
      if (record_accept) begin
        offered_total <= offered_total + TOTAL_W'(record.repeat_count) + 1'b1;
      end
      if (record_valid) begin
        quiet_cycles <= '0;
      end else if (quiet_cycles != QUIET_W'(SETTLE)) begin
        quiet_cycles <= quiet_cycles + 1'b1;
      end
    end
  end

  // Split the results into reads and retests
  always_comb begin
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      plain_fail[mem] = result_valid[mem] && result_fail[mem] && !retest_pipe[COLLAR_LAT][mem];
      retest_result[mem] = result_valid[mem] && retest_pipe[COLLAR_LAT][mem];
      last_retest[mem] = retest_result[mem] && (retests_seen[mem] + 1'b1 == retest);
    end
  end

  // Count failing reads not yet in the lane queue, and retests since the last read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_reads   <= '0;
      retests_seen <= '0;
    end else begin
      for (int mem = 0; mem < NUM_MEM; mem++) begin
        held_reads[mem] <= held_reads[mem] + HELD_W'(plain_fail[mem]) - HELD_W'(entry_done[mem]);
        if (lane_idle[mem] || (result_valid[mem] && !retest_pipe[COLLAR_LAT][mem])) begin
          retests_seen[mem] <= '0;
        end else if (last_retest[mem]) begin
          retests_seen[mem] <= '0;
        end else if (retest_result[mem]) begin
          retests_seen[mem] <= retests_seen[mem] + 1'b1;
        end
      end
    end
  end

  // Keep the slot of each lane's reads in flight
  always_ff @(posedge clk) begin
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      if (request_read[mem]) begin
        read_slot[mem] <= request[mem].slot;
      end
    end
  end

  always_comb begin
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      request_read[mem] = request[mem].access && !request[mem].write;
      reads_in_flight[mem] = 1'b0;
      for (int stage = 0; stage <= COLLAR_LAT; stage++) begin
        reads_in_flight[mem] = reads_in_flight[mem] || read_pipe[stage][mem];
      end
    end
  end

  // The retest count and the lanes of a run change only while their lanes are empty
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(retest) |-> (&lane_idle))
  else $error("retest count changed while a lane held reads");

  // Result exactly CMP_LAT cycles after the slot op
  for (genvar mem = 0; mem < NUM_MEM; mem++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        (age == AGE_W'(COLLAR_LAT + 1)) |-> (result_valid[mem] == read_pipe[COLLAR_LAT][mem]))
    else $error("lane %0d: result_valid not CMP_LAT after its read", mem);

    assert property (@(posedge clk) disable iff (!rst_n) result_fail[mem] |-> result_valid[mem])
    else $error("lane %0d: result_fail without result_valid", mem);

    assert property (@(posedge clk) disable iff (!rst_n) queue_push[mem] |-> !queue_full[mem])
    else $error("lane %0d: failing read found no lane queue row", mem);

    // Every failing read completes once, at its compare or with retest at its last retest
    assert property (@(posedge clk) disable iff (!rst_n) held_reads[mem] <= HELD_W'(2))
    else
      $error("lane %0d: %0d failing reads open, or a read completed twice", mem, held_reads[mem]);

    assert property (@(posedge clk) disable iff (!rst_n) lane_idle[mem] |-> held_reads[mem] == '0)
    else $error("lane %0d: idle with %0d failing reads not complete", mem, held_reads[mem]);

    assert property (@(posedge clk) disable iff (!rst_n)
        plain_fail[mem] && retest == '0 |-> entry_done[mem] == 2'd1)
    else $error("lane %0d: failing read not queued at its compare", mem);

    assert property (@(posedge clk) disable iff (!rst_n)
        retest_result[mem] |-> held_reads[mem] != '0)
    else $error("lane %0d: retest result without an open failing read", mem);

    assert property (@(posedge clk) disable iff (!rst_n)
        last_retest[mem] |-> entry_done[mem] == 2'd1)
    else $error("lane %0d: read not complete at its last retest", mem);

    assert property (@(posedge clk) disable iff (!rst_n)
        retest_result[mem] && !last_retest[mem] |-> entry_done[mem] == '0)
    else $error("lane %0d: read complete before its last retest", mem);

    // A run starts on empty lanes, and a lane keeps one slot while reads are in flight
    assert property (@(posedge clk) disable iff (!rst_n)
        run_start && run_lanes[mem] |-> lane_idle[mem])
    else $error("lane %0d: run started while the lane held reads", mem);

    assert property (@(posedge clk) disable iff (!rst_n)
        request_read[mem] && reads_in_flight[mem] |-> request[mem].slot == read_slot[mem])
    else $error("lane %0d: read of another slot while reads are in flight", mem);
  end

  // Event handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid && !event_ready |=> event_valid && $stable(
      event_data
  ))
  else $error("fail event dropped or changed before it was taken");

  // Record handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && !record_ready |=> record_valid && $stable(
      record
  ))
  else $error("record dropped or changed before the log took it");

  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> record.repeat_count <= REPEAT_W'((1 << RETEST_W) - 1))
  else $error("record repeat count exceeds the retest count");

  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && record.suspect |-> record.serial)
  else $error("suspect record from a parallel memory");

  // Every failing observation compared reaches the log
  assert property (@(posedge clk) disable iff (!rst_n)
      (&lane_idle) |-> (compared_total == offered_total))
  else
    $error(
        "failing observations compared %0d, offered to the log %0d", compared_total, offered_total
    );

  // Log sees every observation offered
  assert property (@(posedge clk) disable iff (!rst_n)
      (quiet_cycles == QUIET_W'(SETTLE)) |-> (observed == offered_total[31:0]))
  else $error("log observed %0d, offered %0d", observed, offered_total[31:0]);

endmodule

bind rl_ora rl_ora_checker #(
    .NUM_MEM(NUM_MEM)
) u_ora_checker (
    .clk(clk),
    .rst_n(rst_n),
    .collar(collar),
    .result_valid(result.result_valid),
    .result_fail(result.result_fail),
    .lane_idle(result.lane_idle),
    .compare_fail_count(compare_fail_count),
    .queue_push(queue_push),
    .queue_full(queue_full),
    .entry_done(entry_done),
    .retest(result.retest),
    .run_start(result.run_start),
    .run_lanes(result.run_lanes),
    .event_valid(events.valid),
    .event_ready(events.ready),
    .event_data(events.event_data),
    .record_valid(log_in_valid),
    .record_ready(log_in_ready),
    .record(log_in_record),
    .observed(log_observed),
    .log_clear(log.clear)
);
