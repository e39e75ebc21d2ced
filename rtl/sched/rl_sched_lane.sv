// Scheduler lane

module rl_sched_lane
  import rl_pkg::*;
#(
    parameter int NUM_SLOT = DEFAULT_NUM_SLOT,
    parameter mem_cfg_t CFG = DEFAULT_MEM_TABLE[0],
    parameter bit HAS_SERIAL = BUILD_HAS_SERIAL
) (
    input logic clk,
    input logic rst_n,

    // Slot operations
    input slot_op_t [NUM_SLOT-1:0] slot_op,

    // Admission and release
    input logic                assign_valid,
    input logic                assign_member,
    input logic [  SLOT_W-1:0] assign_slot,
    input logic                release_valid,
    input logic [NUM_SLOT-1:0] release_slot,

    // Compare result of this lane
    input logic result_valid,
    input logic result_fail,

    // Lane state
    output logic                       assigned,
    output logic                       finished,
    output logic        [NUM_SLOT-1:0] slot_select,
    output logic                       test_mode,
    output collar_req_t                req
);

  localparam int DEPTH = int'(CFG.depth);
  localparam int WIDTH = int'(CFG.width);
  localparam int MUX_LOG2 = int'(CFG.mux_log2);
  localparam bit SERIAL_LANE = HAS_SERIAL && CFG.serial;
  localparam int ROWS = DEPTH >> MUX_LOG2;
  localparam logic [ADDR_W-1:0] LAST_ADDRESS = ADDR_W'(DEPTH - 1);
  localparam logic [ADDR_W-1:0] LAST_ROW = ADDR_W'(ROWS - 1);
  localparam logic [ADDR_W-1:0] COLUMN_MASK = ADDR_W'((1 << MUX_LOG2) - 1);
  localparam logic [ADDR_W-1:0] ROW_STEP = ADDR_W'(1 << MUX_LOG2);
  localparam logic [ADDR_W-1:0] LAST_ROW_BASE = ADDR_W'((ROWS - 1) << MUX_LOG2);
  localparam logic [ADDR_W-1:0] MIDDLE = ADDR_W'(DEPTH / 2);
  localparam bit DEPTH_ODD = (DEPTH % 2) == 1;
  localparam logic [ADDR_W-1:0] LOW_DOWN_START = DEPTH_ODD ? MIDDLE : ADDR_W'(DEPTH / 2 - 1);
  localparam logic [STEP_W:0] STEP_LIMIT = (STEP_W + 1)'(DEPTH);
  localparam logic [BIT_W:0] BIT_LIMIT = (BIT_W + 1)'(WIDTH);
  localparam logic [BIT_W-1:0] TOP_BIT = BIT_W'(WIDTH - 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(DEPTH - 1);
  localparam int READ_DELAY = CMP_LAT;

  slot_op_t op;
  logic [SLOT_W-1:0] slot_index;
  logic in_depth;
  logic in_width;
  logic retest_enable_first;
  logic retest_enable_second;
  logic retest_ok;
  logic active;
  logic step_access;
  logic load;
  logic move;

  // Address state
  scheme_e scheme_q;
  logic down_q;
  logic phase_q;
  logic [ADDR_W-1:0] low_q;
  logic [ADDR_W-1:0] high_q;
  logic [ADDR_W-1:0] current_address;
  logic [ADDR_W-1:0] start_low;
  logic [ADDR_W-1:0] start_high;
  logic start_phase;
  logic [ADDR_W-1:0] start_address;
  logic [ADDR_W-1:0] next_low;
  logic [ADDR_W-1:0] next_high;
  logic next_phase;
  logic [ADDR_W-1:0] next_address;
  logic [ADDR_W-1:0] address;
  logic serial_in;

  // Read tags for the retest enables
  logic [READ_DELAY-1:0] read_pending;
  logic [READ_DELAY-1:0] read_second;

  // Last read of the run on this lane and the retests it may still get
  logic last_read;
  logic [READ_DELAY-1:0] read_last;
  logic last_result;
  logic reads_issued;
  logic result_wait;
  logic last_double;
  logic owe_first;
  logic owe_second;

  // Select the slot operation
  always_comb begin
    op = '0;
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      op = op | (slot_op[slot] & {$bits(slot_op_t) {slot_select[slot]}});
    end
  end

  // Mask steps past the depth and bits past the width
  assign in_depth = {1'b0, op.step} < STEP_LIMIT;
  assign in_width = !SERIAL_LANE || ({1'b0, op.bit_pos} < BIT_LIMIT);
  assign retest_ok = !op.retest || (op.second ? retest_enable_second : retest_enable_first);
  assign active = assigned && op.valid && in_depth && in_width && retest_ok;

  // Count steps on the first access of each step
  assign step_access = assigned && op.valid && !op.second && !op.retest;
  assign load = step_access && op.first;
  assign move = step_access && op.advance && !op.first && in_depth;

  // First address of the element
  always_comb begin
    start_low = '0;
    start_high = LAST_ADDRESS;
    start_phase = 1'b0;
    start_address = '0;
    if (op.down) begin
      start_address = LAST_ADDRESS;
      if (op.scheme == SCHEME_COMPLEMENT) begin
        start_low = LOW_DOWN_START;
        start_high = MIDDLE;
        start_phase = DEPTH_ODD;
        start_address = MIDDLE;
      end else begin
        start_low = LAST_ADDRESS;
      end
    end
  end

  // Current address of the element
  assign current_address = (scheme_q == SCHEME_COMPLEMENT && (phase_q ^ down_q)) ? high_q : low_q;

  // Next address in the element order
  always_comb begin
    next_low   = low_q;
    next_high  = high_q;
    next_phase = 1'b0;
    case (scheme_q)
      SCHEME_FAST_ROW: begin
        if (!down_q) begin
          if ((low_q >> MUX_LOG2) == LAST_ROW) begin
            next_low = (low_q & COLUMN_MASK) + 1'b1;
          end else begin
            next_low = low_q + ROW_STEP;
          end
        end else begin
          if ((low_q >> MUX_LOG2) == '0) begin
            next_low = LAST_ROW_BASE | (((low_q & COLUMN_MASK) - 1'b1) & COLUMN_MASK);
          end else begin
            next_low = low_q - ROW_STEP;
          end
        end
      end
      SCHEME_COMPLEMENT: begin
        next_phase = !phase_q;
        if (phase_q) begin
          next_low  = down_q ? low_q - 1'b1 : low_q + 1'b1;
          next_high = down_q ? high_q + 1'b1 : high_q - 1'b1;
        end
      end
      default: begin
        next_low = down_q ? low_q - 1'b1 : low_q + 1'b1;
      end
    endcase
  end

  assign next_address = (scheme_q == SCHEME_COMPLEMENT && (next_phase ^ down_q)) ?
      next_high : next_low;

  // Pick the address of this access
  always_comb begin
    if (load) begin
      address = start_address;
    end else if (move) begin
      address = next_address;
    end else begin
      address = current_address;
    end
  end

  // Update the address counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scheme_q <= SCHEME_FAST_COLUMN;
      down_q <= 1'b0;
      phase_q <= 1'b0;
      low_q <= '0;
      high_q <= '0;
    end else if (load) begin
      scheme_q <= op.scheme;
      down_q <= op.down;
      phase_q <= start_phase;
      low_q <= start_low;
      high_q <= start_high;
    end else if (move) begin
      phase_q <= next_phase;
      low_q   <= next_low;
      high_q  <= next_high;
    end
  end

  // Serial-in bit for the target position
  if (SERIAL_LANE) begin : g_serial
    logic [BIT_W-1:0] target;

    assign target = op.shift_right ? op.bit_pos : TOP_BIT - op.bit_pos;
    assign serial_in = op.data ^ pattern_bit(op.background, address, target, MUX_LOG2_W'(MUX_LOG2));
  end else begin : g_parallel
    assign serial_in = 1'b0;
  end

  // Route the lane to its slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      assigned <= 1'b0;
      slot_select <= '0;
      slot_index <= '0;
      test_mode <= 1'b0;
    end else if (assign_valid && assign_member) begin
      assigned <= 1'b1;
      slot_select <= NUM_SLOT'(1) << assign_slot;
      slot_index <= assign_slot;
      test_mode <= 1'b1;
    end else if (release_valid && |(release_slot & slot_select)) begin
      assigned <= 1'b0;
      slot_select <= '0;
      test_mode <= 1'b0;
    end
  end

  // Register the collar request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req <= '0;
    end else begin
      req.access <= active;
      req.write <= op.write;
      req.data <= op.data;
      req.background <= op.background;
      req.shift_right <= op.shift_right;
      req.serial_in <= serial_in;
      req.retest <= op.retest;
      req.after_write <= op.after_write;
      req.no_write <= op.no_write;
      req.bit_pos <= op.bit_pos;
      req.slot <= slot_index;
      req.address <= address;
    end
  end

  // Track plain reads until their compare result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= '0;
      read_second  <= '0;
    end else begin
      read_pending <= {read_pending[READ_DELAY-2:0], active && !op.write && !op.retest};
      read_second  <= {read_second[READ_DELAY-2:0], op.second};
    end
  end

  // Spot the last read that the run makes on this lane
  assign last_read = active && op.final_read && !op.retest && (op.step == LAST_STEP) &&
      (!SERIAL_LANE || op.bit_pos == TOP_BIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_last <= '0;
    end else begin
      read_last <= {read_last[READ_DELAY-2:0], last_read};
    end
  end

  assign last_result = read_pending[READ_DELAY-1] && read_last[READ_DELAY-1] && result_valid;

  // Count the lane finished once its last read is made and every retest it is owed has
  // gone. A failing first read of a double read is owed retests too, and its result lands
  // one cycle before that of the second read.
  always_ff @(posedge clk) begin
    if (!rst_n || (assign_valid && assign_member)) begin
      reads_issued <= 1'b0;
      result_wait <= 1'b0;
      last_double <= 1'b0;
      owe_first <= 1'b0;
      owe_second <= 1'b0;
    end else begin
      if (last_read) begin
        reads_issued <= 1'b1;
        result_wait  <= op.retest_on;
        last_double  <= op.second;
      end
      if (last_result) begin
        result_wait <= 1'b0;
        owe_first   <= last_double ? retest_enable_first : result_fail;
        owe_second  <= last_double && result_fail;
      end
      if (active && op.retest && op.retest_last) begin
        if (op.second) begin
          owe_second <= 1'b0;
        end else begin
          owe_first <= 1'b0;
        end
      end
    end
  end

  assign finished = reads_issued && !result_wait && !owe_first && !owe_second;

  // Latch the retest enables, one per read of a double read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retest_enable_first  <= 1'b0;
      retest_enable_second <= 1'b0;
    end else if (read_pending[READ_DELAY-1] && result_valid) begin
      if (read_second[READ_DELAY-1]) begin
        retest_enable_second <= result_fail;
      end else begin
        retest_enable_first <= result_fail;
      end
    end
  end

endmodule
