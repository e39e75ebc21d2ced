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
    // Only the lane's own width of read_data is compared, serial_out only on serial lanes,
    // and serial_in belongs to the collar.
    /* verilator lint_off UNUSEDSIGNAL */
    input collar_req_t              request,
    input logic        [DATA_W-1:0] read_data,
    input logic                     serial_out,
    /* verilator lint_on UNUSEDSIGNAL */

    // Run context
    input logic                run_clear,
    input logic [RETEST_W-1:0] retest,

    // Results and flow control
    output logic result_valid,
    output logic result_fail,
    output logic mem_fail,
    output logic mem_suspect,
    output logic lane_hold,
    output logic lane_idle,

    // Queue head to the arbiter
    output logic                                 available,
    output logic                                 available_second,
    output read_info_t                           head_info,
    output logic       [   ARB_W-1:0]            head_fail,
    output logic       [RETEST_W-1:0]            head_received,
    output logic       [   ARB_W-1:0]            head_read_fail,
    output logic       [ COUNT_W-1:0][ARB_W-1:0] head_retest_fail,
    input  logic                                 take,
    input  logic                                 free,

    // Checker taps
    output logic [BIT_W-1:0] compare_fail_count,
    output logic             queue_push,
    output logic             queue_full,
    output logic             result_push,
    output logic             result_full
);

  localparam int LANE_W = CFG.serial ? 1 : int'(CFG.width);
  localparam logic [MUX_LOG2_W-1:0] MUX_LOG2 = CFG.mux_log2;
  localparam logic [BIT_W-1:0] TOP_BIT = BIT_W'(CFG.width - 1'b1);
  localparam logic [BIT_W-1:0] UNLOCATED_BIT = '1;
  localparam int DEPTH = LANE_QUEUE_DEPTH;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int LEVEL_W = $clog2(DEPTH + 2);

  // Hold at three entries. Nine more reads can arrive after the level is seen (compare
  // latency plus the lane_hold, rl_sched and rl_seq registers), which fill the queue.
  localparam int HOLD_DELAY = 3;
  localparam int IN_FLIGHT = CMP_LAT + HOLD_DELAY;
  localparam int HOLD_LEVEL = DEPTH - IN_FLIGHT;

  // A read leaves its holder only on its last retest, and that retest is issued at least
  // two cycles after the read has reached a holder. The holders and the read at the compare
  // input are therefore counted beside the result store, and holding at three keeps the
  // store within two entries.
  localparam int RESULT_DEPTH = 2;
  localparam int RESULT_PTR_W = $clog2(RESULT_DEPTH);
  localparam int RESULT_LEVEL_W = 3;
  localparam int RESULT_HOLD_LEVEL = RESULT_DEPTH + 1;

  typedef struct packed {
    logic              retest;
    logic              data;
    bg_t               background;
    logic              shift_right;
    logic [BIT_W-1:0]  position;
    logic [SLOT_W-1:0] slot;
    logic [ADDR_W-1:0] address;
  } lane_request_t;

  // Queue entry context, the serial fields are kept apart
  typedef struct packed {
    logic [ADDR_W-1:0] address;
    logic [ELEM_W-1:0] element;
    logic [OPIX_W-1:0] op_index;
    bg_t               background;
    logic              second;
    logic              retest_mode;
  } entry_info_t;

  typedef logic [LANE_W-1:0] lane_bits_t;
  typedef logic [COUNT_W-1:0][LANE_W-1:0] lane_counts_t;

  // Request delay line
  logic [COLLAR_LAT-1:0] stage_read;
  lane_request_t [COLLAR_LAT-1:0] stage;
  lane_request_t request_trim;
  lane_request_t arrived;
  // The read flag of the slot context is only used for slot tracking in rl_ora
  /* verilator lint_off UNUSEDSIGNAL */
  slot_info_t arrived_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_bits_t mismatch;
  logic mismatch_any;
  logic arrived_suspect;
  logic [BIT_W-1:0] arrived_located;

  // Compare stage
  logic cmp_valid;
  logic cmp_fail;
  logic cmp_retest;
  lane_bits_t cmp_vector;
  logic [SLOT_W-1:0] cmp_slot;
  read_info_t cmp_info;

  // Retest holders, one per read of a double read
  logic retest_on;
  logic side;
  logic drain_side;
  logic [1:0] holder_valid;
  logic [1:0][SLOT_W-1:0] holder_slot;
  read_info_t [1:0] holder_info;
  logic [1:0][RETEST_W-1:0] holder_received;
  lane_bits_t [1:0] holder_read_fail;
  lane_counts_t [1:0] holder_count;
  lane_bits_t [1:0] holder_fail;
  read_info_t merged_info;
  lane_bits_t merged_read_fail;
  lane_counts_t merged_count;
  lane_bits_t merged_fail;
  logic [RETEST_W-1:0] merged_received;
  logic retest_done;
  logic new_read;
  logic retest_read;
  logic read_arriving;
  logic holder_slot_quiet;
  logic drained;
  logic [1:0] holder_valid_next;

  // Entry chosen for the queue
  // The serial fields of push_info are stored only on serial lanes
  /* verilator lint_off UNUSEDSIGNAL */
  read_info_t push_info;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_bits_t push_fail;
  lane_bits_t push_read_fail;
  lane_counts_t push_count;
  logic [RETEST_W-1:0] push_received;
  logic push_ok;
  entry_info_t push_entry;

  // Queue of failing vectors and contexts
  entry_info_t [DEPTH-1:0] queue_entry;
  lane_bits_t [DEPTH-1:0] queue_fail;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] take_ptr;
  logic [PTR_W-1:0] free_ptr;
  logic [LEVEL_W-1:0] occupied;
  logic [LEVEL_W-1:0] untaken;
  logic [LEVEL_W-1:0] occupied_next;
  logic in_flight;
  logic request_slot_read;
  logic [BIT_W-1:0] head_position;
  logic head_shift_right;
  logic head_suspect;

  // Retest result store, used only with retest on
  logic [RESULT_DEPTH-1:0][RETEST_W-1:0] result_received;
  lane_bits_t [RESULT_DEPTH-1:0] result_read_fail;
  lane_counts_t [RESULT_DEPTH-1:0] result_count;
  logic [RESULT_PTR_W-1:0] result_write_ptr;
  logic [RESULT_PTR_W-1:0] result_take_ptr;
  logic [RESULT_PTR_W-1:0] result_free_ptr;
  logic [RESULT_LEVEL_W-1:0] result_occupied;
  logic [RESULT_LEVEL_W-1:0] result_occupied_next;
  logic [RESULT_LEVEL_W-1:0] result_level_next;
  logic result_push_ok;
  logic result_take;
  logic result_free;

  if (LANE_W > ARB_W) begin : g_width_check
    $error("the arbiter is narrower than the lane");
  end

  if (HOLD_LEVEL < 1) begin : g_depth_check
    $error("LANE_QUEUE_DEPTH is too small for the hold window");
  end

  if (RESULT_DEPTH != (1 << RESULT_PTR_W)) begin : g_result_depth_check
    $error("the result store depth must be a power of two");
  end

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Bits that failed the read or any retest
  function automatic lane_bits_t any_fail(lane_bits_t read_fail, lane_counts_t count);
    lane_bits_t seen;
    seen = read_fail;
    for (int plane = 0; plane < COUNT_W; plane++) begin
      seen = seen | count[plane];
    end
    return seen;
  endfunction

  // Trim the request to what the compare needs
  always_comb begin
    request_trim.retest = request.retest;
    request_trim.data = request.data;
    request_trim.background = request.background;
    request_trim.shift_right = request.shift_right;
    request_trim.slot = request.slot;
    request_trim.address = request.address;
    if (!CFG.serial) begin
      request_trim.position = '0;
    end else if (request.shift_right) begin
      request_trim.position = request.bit_pos;
    end else begin
      request_trim.position = TOP_BIT - request.bit_pos;
    end
  end

  // Delay the request to the read-data cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_read <= '0;
    end else begin
      stage_read <= {stage_read[COLLAR_LAT-2:0], request.access && !request.write};
    end
  end

  always_ff @(posedge clk) begin
    stage <= {stage[COLLAR_LAT-2:0], request_trim};
  end

  assign arrived = stage[COLLAR_LAT-1];

  // Pick the slot context of the arriving read
  always_comb begin
    arrived_slot = '0;
    request_slot_read = 1'b0;
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      if (arrived.slot == SLOT_W'(slot)) begin
        arrived_slot = slot_info[slot];
      end
      if (request.slot == SLOT_W'(slot)) begin
        request_slot_read = slot_read[slot];
      end
    end
  end

  // Expected data and mismatch
  always_comb begin
    mismatch = '0;
    if (CFG.serial) begin
      mismatch[0] = serial_out ^ arrived.data ^
          pattern_bit(arrived.background, arrived.address, arrived.position, MUX_LOG2);
    end else begin
      for (int bit_index = 0; bit_index < LANE_W; bit_index++) begin
        mismatch[bit_index] = read_data[bit_index] ^ arrived.data ^
            pattern_bit(arrived.background, arrived.address, BIT_W'(bit_index), MUX_LOG2);
      end
    end
  end

  assign mismatch_any = |mismatch;

  // Locate serial reads. A read behind the write of its position sees the entry bit, so it
  // is located there. Other reads are located by their pass, which is one element at one
  // address. A locating pass names its first failing position, and its later failing
  // positions are suspect under that same bit, because their contents have shifted through
  // the faulty cell. Every failing read of any other pass is suspect under bit 255.
  if (CFG.serial) begin : g_serial_pass
    logic by_pass;
    logic locating;
    logic pass_valid;
    logic [ELEM_W-1:0] pass_element;
    logic [ADDR_W-1:0] pass_address;
    logic [BIT_W-1:0] pass_position;
    logic same_pass;
    logic later_position;
    logic pass_start;

    assign by_pass = !arrived_slot.after_write;
    assign locating = (MUX_LOG2 != '0) ? arrived_slot.locating_muxed : arrived_slot.locating;
    assign same_pass = pass_valid && (pass_element == arrived_slot.element) &&
        (pass_address == arrived.address);
    assign later_position = same_pass && (pass_position != arrived.position);
    assign arrived_suspect = by_pass && (!locating || later_position);

    always_comb begin
      if (!by_pass) begin
        arrived_located = arrived.shift_right ? TOP_BIT : '0;
      end else if (!locating) begin
        arrived_located = UNLOCATED_BIT;
      end else if (same_pass) begin
        arrived_located = pass_position;
      end else begin
        arrived_located = arrived.position;
      end
    end

    // Open a pass at its first failing position
    assign pass_start = stage_read[COLLAR_LAT-1] && !arrived.retest && by_pass && locating &&
        mismatch_any && !same_pass;

    always_ff @(posedge clk) begin
      if (!rst_n || run_clear) begin
        pass_valid <= 1'b0;
      end else if (pass_start) begin
        pass_valid <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (pass_start) begin
        pass_element  <= arrived_slot.element;
        pass_address  <= arrived.address;
        pass_position <= arrived.position;
      end
    end
  end else begin : g_parallel_pass
    assign arrived_suspect = 1'b0;
    assign arrived_located = '0;
  end

  // Register the compare
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid <= 1'b0;
      cmp_fail  <= 1'b0;
    end else begin
      cmp_valid <= stage_read[COLLAR_LAT-1];
      cmp_fail  <= stage_read[COLLAR_LAT-1] && mismatch_any;
    end
  end

  always_ff @(posedge clk) begin
    cmp_retest <= arrived.retest;
    cmp_vector <= mismatch;
    cmp_slot <= arrived.slot;
    cmp_info.address <= arrived.address;
    cmp_info.element <= arrived_slot.element;
    cmp_info.op_index <= arrived_slot.op_index;
    cmp_info.background <= arrived.background;
    cmp_info.second <= arrived_slot.second;
    cmp_info.shift_right <= CFG.serial && arrived.shift_right;
    cmp_info.position <= arrived_located;
    cmp_info.suspect <= arrived_suspect;
    cmp_info.retest_mode <= 1'b0;
  end

  assign result_valid = cmp_valid;
  assign result_fail  = cmp_fail;

  // Set the fail flag at the comparator
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_fail <= 1'b0;
    end else if (stage_read[COLLAR_LAT-1] && mismatch_any) begin
      mem_fail <= 1'b1;
    end else if (run_clear) begin
      mem_fail <= 1'b0;
    end
  end

  // Flag a memory that had a suspect read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_suspect <= 1'b0;
    end else if (stage_read[COLLAR_LAT-1] && mismatch_any && arrived_suspect) begin
      mem_suspect <= 1'b1;
    end else if (run_clear) begin
      mem_suspect <= 1'b0;
    end
  end

  // Merge a retest result into the holder of its read
  assign retest_on = (retest != '0);
  assign new_read = cmp_valid && !cmp_retest;
  assign retest_read = cmp_valid && cmp_retest;
  assign side = cmp_info.second;
  assign read_arriving = retest_on && stage_read[COLLAR_LAT-1] && !arrived.retest;

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      holder_fail[entry] = any_fail(holder_read_fail[entry], holder_count[entry]);
    end
  end

  always_comb begin
    merged_info = holder_valid[side] ? holder_info[side] : cmp_info;
    merged_info.retest_mode = 1'b1;
    merged_read_fail = '0;
    merged_received = RETEST_W'(1);
    if (holder_valid[side]) begin
      merged_read_fail = holder_read_fail[side];
      merged_received  = holder_received[side] + 1'b1;
    end
    for (int bit_index = 0; bit_index < LANE_W; bit_index++) begin
      logic [COUNT_W-1:0] count;
      for (int plane = 0; plane < COUNT_W; plane++) begin
        count[plane] = holder_valid[side] && holder_count[side][plane][bit_index];
      end
      count = count + COUNT_W'(cmp_vector[bit_index]);
      for (int plane = 0; plane < COUNT_W; plane++) begin
        merged_count[plane][bit_index] = count[plane];
      end
    end
    merged_fail = any_fail(merged_read_fail, merged_count);
  end

  assign retest_done = (merged_received >= retest);

  // Release a holder whose slot is idle with no read in its pipeline, first read first
  assign drain_side  = !holder_valid[0];

  always_comb begin
    holder_slot_quiet = 1'b0;
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      if (holder_slot[drain_side] == SLOT_W'(slot)) begin
        holder_slot_quiet = slot_quiet[slot];
      end
    end
  end

  assign drained = !cmp_valid && holder_valid[drain_side] && holder_slot_quiet && !queue_full &&
      !result_full;

  // Choose what enters the queue
  always_comb begin
    queue_push = 1'b0;
    push_info = holder_info[drain_side];
    push_fail = holder_fail[drain_side];
    push_read_fail = holder_read_fail[drain_side];
    push_count = holder_count[drain_side];
    push_received = holder_received[drain_side];
    if (new_read && !retest_on) begin
      queue_push = cmp_fail;
      push_info = cmp_info;
      push_fail = cmp_vector;
      push_read_fail = cmp_vector;
      push_count = '0;
      push_received = '0;
    end else if (new_read) begin
      queue_push = holder_valid[side];
      push_info = holder_info[side];
      push_fail = holder_fail[side];
      push_read_fail = holder_read_fail[side];
      push_count = holder_count[side];
      push_received = holder_received[side];
    end else if (retest_read) begin
      queue_push = retest_done && (holder_valid[side] || cmp_fail);
      push_info = merged_info;
      push_fail = merged_fail;
      push_read_fail = merged_read_fail;
      push_count = merged_count;
      push_received = merged_received;
    end else begin
      queue_push = drained;
    end
  end

  // Hold a failing read for its retests
  always_comb begin
    holder_valid_next = holder_valid;
    if (new_read && retest_on) begin
      holder_valid_next[side] = cmp_fail;
    end else if (retest_read) begin
      holder_valid_next[side] = !retest_done && (holder_valid[side] || cmp_fail);
    end else if (drained) begin
      holder_valid_next[drain_side] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holder_valid <= '0;
    end else begin
      holder_valid <= holder_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (new_read && retest_on) begin
      holder_slot[side] <= cmp_slot;
      holder_info[side] <= cmp_info;
      holder_info[side].retest_mode <= 1'b1;
      holder_received[side] <= '0;
      holder_read_fail[side] <= cmp_vector;
      holder_count[side] <= '0;
    end else if (retest_read) begin
      holder_slot[side] <= cmp_slot;
      holder_info[side] <= merged_info;
      holder_received[side] <= merged_received;
      holder_read_fail[side] <= merged_read_fail;
      holder_count[side] <= merged_count;
    end
  end

  // Queue pointers and levels
  assign queue_full = (occupied == LEVEL_W'(DEPTH));
  assign result_full = (result_occupied == RESULT_LEVEL_W'(RESULT_DEPTH));
  assign result_push = queue_push && push_info.retest_mode;
  assign push_ok = queue_push && !queue_full && !(result_push && result_full);
  assign result_push_ok = push_ok && push_info.retest_mode;
  assign occupied_next = occupied + LEVEL_W'(push_ok) - LEVEL_W'(free);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      take_ptr  <= '0;
      free_ptr  <= '0;
      occupied  <= '0;
      untaken   <= '0;
    end else begin
      if (push_ok) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (take) begin
        take_ptr <= next_ptr(take_ptr);
      end
      if (free) begin
        free_ptr <= next_ptr(free_ptr);
      end
      occupied <= occupied_next;
      untaken  <= untaken + LEVEL_W'(push_ok) - LEVEL_W'(take);
    end
  end

  // Queue storage, data only
  always_comb begin
    push_entry.address = push_info.address;
    push_entry.element = push_info.element;
    push_entry.op_index = push_info.op_index;
    push_entry.background = push_info.background;
    push_entry.second = push_info.second;
    push_entry.retest_mode = push_info.retest_mode;
  end

  always_ff @(posedge clk) begin
    if (push_ok) begin
      queue_entry[write_ptr] <= push_entry;
      queue_fail[write_ptr]  <= push_fail;
    end
  end

  // Keep the located bit of serial reads
  if (CFG.serial) begin : g_serial_queue
    logic [DEPTH-1:0][BIT_W-1:0] queue_position;
    logic [DEPTH-1:0] queue_shift_right;
    logic [DEPTH-1:0] queue_suspect;

    always_ff @(posedge clk) begin
      if (push_ok) begin
        queue_position[write_ptr] <= push_info.position;
        queue_shift_right[write_ptr] <= push_info.shift_right;
        queue_suspect[write_ptr] <= push_info.suspect;
      end
    end

    assign head_position = queue_position[take_ptr];
    assign head_shift_right = queue_shift_right[take_ptr];
    assign head_suspect = queue_suspect[take_ptr];
  end else begin : g_parallel_queue
    assign head_position = '0;
    assign head_shift_right = 1'b0;
    assign head_suspect = 1'b0;
  end

  // Result store pointers, moving with the retest-mode entries of the queue
  assign result_take = take && queue_entry[take_ptr].retest_mode;
  assign result_free = free && queue_entry[free_ptr].retest_mode;
  assign result_occupied_next = result_occupied + RESULT_LEVEL_W'(result_push_ok) -
      RESULT_LEVEL_W'(result_free);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_write_ptr <= '0;
      result_take_ptr  <= '0;
      result_free_ptr  <= '0;
      result_occupied  <= '0;
    end else begin
      if (result_push_ok) begin
        result_write_ptr <= result_write_ptr + 1'b1;
      end
      if (result_take) begin
        result_take_ptr <= result_take_ptr + 1'b1;
      end
      if (result_free) begin
        result_free_ptr <= result_free_ptr + 1'b1;
      end
      result_occupied <= result_occupied_next;
    end
  end

  // Result storage, data only
  always_ff @(posedge clk) begin
    if (result_push_ok) begin
      result_received[result_write_ptr]  <= push_received;
      result_read_fail[result_write_ptr] <= push_read_fail;
      result_count[result_write_ptr]     <= push_count;
    end
  end

  // Present the next untaken read at full width
  assign available = (untaken != '0);
  assign available_second = (untaken > LEVEL_W'(1));

  always_comb begin
    head_info.address = queue_entry[take_ptr].address;
    head_info.element = queue_entry[take_ptr].element;
    head_info.op_index = queue_entry[take_ptr].op_index;
    head_info.background = queue_entry[take_ptr].background;
    head_info.second = queue_entry[take_ptr].second;
    head_info.shift_right = head_shift_right;
    head_info.position = head_position;
    head_info.suspect = head_suspect;
    head_info.retest_mode = queue_entry[take_ptr].retest_mode;
    head_fail = ARB_W'(queue_fail[take_ptr]);
    head_received = result_received[result_take_ptr];
    head_read_fail = ARB_W'(result_read_fail[result_take_ptr]);
    for (int plane = 0; plane < COUNT_W; plane++) begin
      head_retest_fail[plane] = ARB_W'(result_count[result_take_ptr][plane]);
    end
  end

  // Raise hold before the queue or the result store can overflow
  assign result_level_next = result_occupied_next + RESULT_LEVEL_W'(holder_valid_next[0]) +
      RESULT_LEVEL_W'(holder_valid_next[1]) + RESULT_LEVEL_W'(read_arriving);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_hold <= 1'b0;
    end else begin
      lane_hold <= (occupied_next >= LEVEL_W'(HOLD_LEVEL)) ||
          (result_level_next >= RESULT_LEVEL_W'(RESULT_HOLD_LEVEL));
    end
  end

  // Report idle once nothing is left for this lane
  assign in_flight = request_slot_read || (request.access && !request.write) || (|stage_read) ||
      cmp_valid || (|holder_valid) || (occupied != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_idle <= 1'b1;
    end else begin
      lane_idle <= !in_flight;
    end
  end

  assign compare_fail_count = cmp_valid ? BIT_W'($countones(cmp_vector)) : '0;

endmodule
