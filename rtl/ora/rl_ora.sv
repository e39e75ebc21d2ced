// Output response analyzer

module rl_ora
  import rl_pkg::*;
  import rl_ora_pkg::*;
#(
    parameter int NUM_MEM = DEFAULT_NUM_MEM,
    parameter mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = DEFAULT_MEM_TABLE[NUM_MEM-1:0],
    parameter int NUM_SLOT = DEFAULT_NUM_SLOT,
    parameter int FIFO_DEPTH = DEFAULT_FIFO_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Unit interfaces
    rl_slot_if.monitor slots,
    rl_collar_if.ora   collar[NUM_MEM],
    rl_result_if.ora   result,
    rl_log_if.ora      log,
    rl_event_if.ora    events,

    // Fail-record stream
    output logic                rec_valid,
    input  logic                rec_ready,
    output logic [RECORD_W-1:0] rec_data
);

  // Widest failing vector of a lane, a serial lane counting one bit
  function automatic int widest_lane();
    int widest;
    widest = 1;
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      if (!MEM_TABLE[mem].serial && int'(MEM_TABLE[mem].width) > widest) begin
        widest = int'(MEM_TABLE[mem].width);
      end
    end
    return widest;
  endfunction

  localparam int ARB_W = widest_lane();

  // Slot pipeline
  logic [NUM_SLOT-1:0] slot_read;
  slot_info_t [NUM_SLOT-1:0] slot_issue;
  slot_info_t [ISSUE_TO_DATA-1:0][NUM_SLOT-1:0] slot_pipe;
  logic [NUM_SLOT-1:0] slot_pipe_busy;
  logic [NUM_SLOT-1:0] slot_quiet;

  // Lanes
  logic [NUM_MEM-1:0] available;
  logic [NUM_MEM-1:0] available_second;
  read_info_t [NUM_MEM-1:0] head_info;
  logic [NUM_MEM-1:0][RETEST_W-1:0] head_received;
  logic [NUM_MEM-1:0][ARB_W-1:0] head_read_fail;
  logic [NUM_MEM-1:0][COUNT_W-1:0][ARB_W-1:0] head_retest_fail;
  logic [NUM_MEM-1:0] take;
  logic [NUM_MEM-1:0] free;

  // Checker taps, observed only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_MEM-1:0][BIT_W-1:0] compare_fail_count;
  logic [NUM_MEM-1:0] queue_push;
  logic [NUM_MEM-1:0] queue_full;
  logic [NUM_MEM-1:0][1:0] entry_done;
  logic [31:0] log_observed;
  /* verilator lint_on UNUSEDSIGNAL */

  // Log input
  logic log_in_valid;
  logic log_in_ready;
  record_t log_in_record;

  // Capture what each slot issues
  always_comb begin
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      slot_read[slot] = slots.op[slot].valid && !slots.op[slot].write;
      slot_issue[slot].read = slot_read[slot];
      slot_issue[slot].retest = slots.op[slot].retest;
      slot_issue[slot].data = slots.op[slot].data;
      slot_issue[slot].background = slots.op[slot].background;
      slot_issue[slot].shift_right = slots.op[slot].shift_right;
      slot_issue[slot].bit_pos = slots.op[slot].bit_pos;
      slot_issue[slot].element = slots.op[slot].element;
      slot_issue[slot].op_index = slots.op[slot].op_index;
      slot_issue[slot].second = slots.op[slot].second;
      slot_issue[slot].after_write = slots.op[slot].after_write;
      slot_issue[slot].locating = slots.op[slot].locating;
      slot_issue[slot].locating_muxed = slots.op[slot].locating_muxed;
    end
  end

  // Delay slot context to the read-data cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_pipe <= '0;
    end else begin
      slot_pipe <= {slot_pipe[ISSUE_TO_DATA-2:0], slot_issue};
    end
  end

  // Mark slots that will send no more reads
  always_comb begin
    slot_pipe_busy = slot_read;
    for (int stage = 0; stage < ISSUE_TO_DATA; stage++) begin
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        slot_pipe_busy[slot] = slot_pipe_busy[slot] || slot_pipe[stage][slot].read;
      end
    end
    slot_quiet = ~slots.busy & ~slot_pipe_busy;
  end

  // Comparator lanes
  for (genvar mem = 0; mem < NUM_MEM; mem++) begin : g_lane
    rl_ora_lane #(
        .CFG(port_kind(MEM_TABLE[mem])),
        .NUM_SLOT(NUM_SLOT),
        .ARB_W(ARB_W)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .slot_read(slot_read),
        .slot_info(slot_pipe[ISSUE_TO_DATA-1]),
        .slot_quiet(slot_quiet),
        .request(collar[mem].req),
        .read_data(collar[mem].read_data),
        .serial_out(collar[mem].serial_out),
        .run_clear(result.run_start && result.run_lanes[mem]),
        .retest(result.retest),
        .result_valid(result.result_valid[mem]),
        .result_fail(result.result_fail[mem]),
        .mem_fail(log.mem_fail[mem]),
        .lane_hold(result.lane_hold[mem]),
        .lane_idle(result.lane_idle[mem]),
        .available(available[mem]),
        .available_second(available_second[mem]),
        .head_info(head_info[mem]),
        .head_received(head_received[mem]),
        .head_read_fail(head_read_fail[mem]),
        .head_retest_fail(head_retest_fail[mem]),
        .take(take[mem]),
        .free(free[mem]),
        .compare_fail_count(compare_fail_count[mem]),
        .queue_push(queue_push[mem]),
        .queue_full(queue_full[mem]),
        .entry_done(entry_done[mem])
    );
  end

  // Events and per-bit records
  rl_ora_arb #(
      .NUM_MEM(NUM_MEM),
      .MEM_TABLE(MEM_TABLE),
      .ARB_W(ARB_W)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .available(available),
      .available_second(available_second),
      .head_info(head_info),
      .head_received(head_received),
      .head_read_fail(head_read_fail),
      .head_retest_fail(head_retest_fail),
      .take(take),
      .free(free),
      .event_valid(events.valid),
      .event_ready(events.ready),
      .event_data(events.event_data),
      .record_valid(log_in_valid),
      .record_ready(log_in_ready),
      .record(log_in_record)
  );

  // Fail log
  rl_ora_log #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(log_in_valid),
      .in_ready(log_in_ready),
      .in_record(log_in_record),
      .hold_on_full(result.hold_on_full),
      .hold_timeout(log.hold_timeout),
      .stream_enable(log.stream_enable),
      .clear(log.clear),
      .log_hold(result.log_hold),
      .pop(log.pop),
      .head_valid(log.head_valid),
      .head(log.head),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_data(rec_data),
      .count(log.count),
      .dropped(log.dropped),
      .overflow(log.overflow),
      .observed(log_observed)
  );

endmodule
