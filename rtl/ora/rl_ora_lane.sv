// Comparator lane of one memory

module rl_ora_lane
  import rl_pkg::*;
  import rl_ora_pkg::*;
#(
    parameter mem_cfg_t CFG = DEFAULT_MEM_TABLE[0],
    parameter int NUM_SLOT = DEFAULT_NUM_SLOT,
    parameter int ARB_W = DATA_W
) (
    input logic clk,
    input logic rst_n,

    // Slot pipeline
    input logic       [NUM_SLOT-1:0] slot_read,
    input slot_info_t [NUM_SLOT-1:0] slot_info,
    input logic       [NUM_SLOT-1:0] slot_quiet,

    // Collar request and read data
    input collar_req_t              request,
    input logic        [DATA_W-1:0] read_data,
    input logic                     serial_out,

    // Run context
    input logic                run_clear,
    input logic [RETEST_W-1:0] retest,

    // Results and flow control
    output logic result_valid,
    output logic result_fail,
    output logic mem_fail,
    output logic lane_hold,
    output logic lane_idle,

    // Queue head to the arbiter
    output logic                                 available,
    output logic                                 available_second,
    output read_info_t                           head_info,
    output logic       [RETEST_W-1:0]            head_received,
    output logic       [   ARB_W-1:0]            head_read_fail,
    output logic       [ COUNT_W-1:0][ARB_W-1:0] head_retest_fail,
    input  logic                                 take,
    input  logic                                 free,

    // Checker taps
    output logic [BIT_W-1:0] compare_fail_count,
    output logic             queue_push,
    output logic             queue_full,
    output logic [      1:0] entry_done
);

  localparam int LANE_W = CFG.serial ? 1 : int'(CFG.width);

  logic [SLOT_W-1:0] slot;
  logic arrive_valid;
  logic arrive_retest;
  logic arrive_fail;
  logic [LANE_W-1:0] arrive_vector;
  read_info_t arrive_info;
  logic cmp_valid;
  logic cmp_fail;
  logic cmp_retest;
  logic cmp_second;
  logic compare_busy;
  logic store_busy;
  logic lane_slot_quiet;
  logic request_slot_read;
  logic in_flight;

  // Request delay line and compare
  rl_ora_compare #(
      .CFG(CFG),
      .NUM_SLOT(NUM_SLOT),
      .LANE_W(LANE_W)
  ) u_compare (
      .clk(clk),
      .rst_n(rst_n),
      .run_clear(run_clear),
      .slot_info(slot_info),
      .request(request),
      .read_data(read_data),
      .serial_out(serial_out),
      .slot(slot),
      .arrive_valid(arrive_valid),
      .arrive_retest(arrive_retest),
      .arrive_fail(arrive_fail),
      .arrive_vector(arrive_vector),
      .arrive_info(arrive_info),
      .cmp_valid(cmp_valid),
      .cmp_fail(cmp_fail),
      .cmp_retest(cmp_retest),
      .cmp_second(cmp_second),
      .mem_fail(mem_fail),
      .busy(compare_busy),
      .compare_fail_count(compare_fail_count)
  );

  assign result_valid = cmp_valid;
  assign result_fail  = cmp_fail;

  // Slot state of the lane
  always_comb begin
    lane_slot_quiet   = 1'b0;
    request_slot_read = 1'b0;
    for (int index = 0; index < NUM_SLOT; index++) begin
      if (slot == SLOT_W'(index)) begin
        lane_slot_quiet = slot_quiet[index];
      end
      if (request.slot == SLOT_W'(index)) begin
        request_slot_read = slot_read[index];
      end
    end
  end

  // Failing reads and their retests
  rl_ora_store #(
      .LANE_W(LANE_W),
      .SERIAL(CFG.serial),
      .ARB_W (ARB_W)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .retest(retest),
      .arrive_valid(arrive_valid),
      .arrive_retest(arrive_retest),
      .arrive_fail(arrive_fail),
      .arrive_vector(arrive_vector),
      .arrive_info(arrive_info),
      .cmp_valid(cmp_valid),
      .cmp_fail(cmp_fail),
      .cmp_retest(cmp_retest),
      .cmp_second(cmp_second),
      .slot_quiet(lane_slot_quiet),
      .available(available),
      .available_second(available_second),
      .head_info(head_info),
      .head_received(head_received),
      .head_read_fail(head_read_fail),
      .head_retest_fail(head_retest_fail),
      .take(take),
      .free(free),
      .hold(lane_hold),
      .busy(store_busy),
      .queue_push(queue_push),
      .queue_full(queue_full),
      .entry_done(entry_done)
  );

  // Report idle once nothing is left for this lane
  assign in_flight = request_slot_read || (request.access && !request.write) || compare_busy ||
      store_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_idle <= 1'b1;
    end else begin
      lane_idle <= !in_flight;
    end
  end

endmodule
