// Comparator of one lane

module rl_ora_compare
  import rl_pkg::*;
  import rl_ora_pkg::*;
#(
    parameter mem_cfg_t CFG = DEFAULT_MEM_TABLE[0],
    parameter int NUM_SLOT = DEFAULT_NUM_SLOT,
    parameter int LANE_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic run_clear,

    // Slot context at read-data time
    input slot_info_t [NUM_SLOT-1:0] slot_info,

    // Collar request and read data
    // Only the address, slot and read of the request are delayed here, the rest of the read
    // context comes from the slot. Only the lane's own width of read_data is compared, and
    // serial_out only on serial lanes.
    /* verilator lint_off UNUSEDSIGNAL */
    input collar_req_t              request,
    input logic        [DATA_W-1:0] read_data,
    input logic                     serial_out,
    /* verilator lint_on UNUSEDSIGNAL */

    // Slot of the reads in flight
    output logic [SLOT_W-1:0] slot,

    // Read arriving with its data
    output logic                    arrive_valid,
    output logic                    arrive_retest,
    output logic                    arrive_fail,
    output logic       [LANE_W-1:0] arrive_vector,
    output read_info_t              arrive_info,

    // Registered compare
    output logic cmp_valid,
    output logic cmp_fail,
    output logic cmp_retest,
    output logic cmp_second,

    // Flags and state
    output logic             mem_fail,
    output logic             busy,
    output logic [BIT_W-1:0] compare_fail_count
);

  localparam logic [MUX_LOG2_W-1:0] MUX_LOG2 = CFG.mux_log2;
  localparam logic [BIT_W-1:0] TOP_BIT = BIT_W'(CFG.width - 1'b1);

  logic [COLLAR_LAT-1:0] stage_read;
  logic [COLLAR_LAT-1:0][ADDR_W-1:0] stage_address;
  logic [ADDR_W-1:0] address;
  // Some slot fields serve only serial lanes, and the read flag only rl_ora
  /* verilator lint_off UNUSEDSIGNAL */
  slot_info_t arrived;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BIT_W-1:0] position;
  logic mismatch_any;
  logic suspect;
  logic ambiguous;
  logic [BIT_W-1:0] located;

  // Delay the address and read flag to the read-data cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_read <= '0;
    end else begin
      stage_read <= {stage_read[COLLAR_LAT-2:0], request.access && !request.write};
    end
  end

  always_ff @(posedge clk) begin
    stage_address <= {stage_address[COLLAR_LAT-2:0], request.address};
  end

  // Keep the slot of the last read. A lane changes slot only between groups, when no read is in
  // flight, so every read in the delay line shares it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
    end else if (request.access && !request.write) begin
      slot <= request.slot;
    end
  end

  // Pick the slot context of the arriving read
  always_comb begin
    arrived = '0;
    for (int index = 0; index < NUM_SLOT; index++) begin
      if (slot == SLOT_W'(index)) begin
        arrived = slot_info[index];
      end
    end
  end

  assign address = stage_address[COLLAR_LAT-1];
  assign arrive_valid = stage_read[COLLAR_LAT-1];
  assign arrive_retest = arrived.retest;

  // Target position of a serial read
  if (CFG.serial) begin : g_serial_target
    assign position = arrived.shift_right ? arrived.bit_pos : TOP_BIT - arrived.bit_pos;
  end else begin : g_parallel_target
    assign position = '0;
  end

  // Expected data and mismatch
  always_comb begin
    arrive_vector = '0;
    if (CFG.serial) begin
      arrive_vector[0] = serial_out ^ arrived.data ^
          pattern_bit(arrived.background, address, position, MUX_LOG2);
    end else begin
      for (int bit_index = 0; bit_index < LANE_W; bit_index++) begin
        arrive_vector[bit_index] = read_data[bit_index] ^ arrived.data ^
            pattern_bit(arrived.background, address, BIT_W'(bit_index), MUX_LOG2);
      end
    end
  end

  assign mismatch_any = |arrive_vector;
  assign arrive_fail  = mismatch_any;

  // Locate serial reads
  if (CFG.serial) begin : g_serial_locate
    rl_ora_locate #(
        .TOP_BIT (TOP_BIT),
        .MUX_LOG2(MUX_LOG2)
    ) u_locate (
        .clk(clk),
        .rst_n(rst_n),
        .run_clear(run_clear),
        .arrive_valid(arrive_valid),
        .arrive_retest(arrived.retest),
        .arrive_fail(mismatch_any),
        .element(arrived.element),
        .address(address),
        .position(position),
        .shift_right(arrived.shift_right),
        .after_write(arrived.after_write),
        .locating(arrived.locating),
        .locating_muxed(arrived.locating_muxed),
        .located(located),
        .suspect(suspect),
        .ambiguous(ambiguous)
    );
  end else begin : g_parallel_locate
    assign located   = '0;
    assign suspect   = 1'b0;
    assign ambiguous = 1'b0;
  end

  // Context of the arriving read
  always_comb begin
    arrive_info.address = address;
    arrive_info.element = arrived.element;
    arrive_info.op_index = arrived.op_index;
    arrive_info.background = arrived.background;
    arrive_info.second = arrived.second;
    arrive_info.shift_right = CFG.serial && arrived.shift_right;
    arrive_info.position = located;
    arrive_info.suspect = suspect;
    arrive_info.ambiguous = ambiguous;
    arrive_info.retest_mode = 1'b0;
  end

  // Register the compare
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid <= 1'b0;
      cmp_fail  <= 1'b0;
    end else begin
      cmp_valid <= arrive_valid;
      cmp_fail  <= arrive_valid && mismatch_any;
    end
  end

  always_ff @(posedge clk) begin
    cmp_retest <= arrived.retest;
    cmp_second <= arrived.second;
  end

  // Set the fail flag at the comparator
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_fail <= 1'b0;
    end else if (arrive_valid && mismatch_any) begin
      mem_fail <= 1'b1;
    end else if (run_clear) begin
      mem_fail <= 1'b0;
    end
  end

  assign busy = (|stage_read) || cmp_valid;
  assign compare_fail_count = arrive_valid ? BIT_W'($countones(arrive_vector)) : '0;

endmodule
