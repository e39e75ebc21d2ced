// Fail arbiter and per-bit expansion

module rl_ora_arb
  import rl_pkg::*;
  import rl_ora_pkg::*;
#(
    parameter int NUM_MEM = DEFAULT_NUM_MEM,
    parameter mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = DEFAULT_MEM_TABLE[NUM_MEM-1:0],
    parameter int ARB_W = DATA_W
) (
    input logic clk,
    input logic rst_n,

    // Lane queue heads
    input  logic       [NUM_MEM-1:0]                          available,
    input  logic       [NUM_MEM-1:0]                          available_second,
    input  read_info_t [NUM_MEM-1:0]                          head_info,
    input  logic       [NUM_MEM-1:0][RETEST_W-1:0]            head_received,
    input  logic       [NUM_MEM-1:0][   ARB_W-1:0]            head_read_fail,
    input  logic       [NUM_MEM-1:0][ COUNT_W-1:0][ARB_W-1:0] head_retest_fail,
    output logic       [NUM_MEM-1:0]                          take,
    output logic       [NUM_MEM-1:0]                          free,

    // Fail events
    output logic        event_valid,
    input  logic        event_ready,
    output fail_event_t event_data,

    // Records into the log
    output logic    record_valid,
    input  logic    record_ready,
    output record_t record
);

  localparam int LANE_W = (NUM_MEM > 1) ? $clog2(NUM_MEM) : 1;

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [ARB_W-1:0] arb_bits_t;

  // Failing read taken from a lane queue head. A serial read holds its located bit in the
  // position field and bit 0 of the vectors.
  typedef struct packed {
    read_info_t                    info;
    arb_bits_t                     fail;
    logic [RETEST_W-1:0]           received;
    arb_bits_t                     read_fail;
    logic [COUNT_W-1:0][ARB_W-1:0] retest_fail;
  } fail_read_t;

  if (ARB_W > DATA_W) begin : g_width_check
    $error("the arbiter is wider than the data bus");
  end

  // Grant stage
  logic [NUM_MEM-1:0] request;
  logic [NUM_MEM-1:0] request_above;
  logic grant;
  lane_t last_lane;
  logic grant_valid;
  lane_t grant_held;
  logic grant_ready;

  // Load stage
  arb_bits_t head_any;
  logic load_valid;
  lane_t load_lane;
  fail_read_t load_read;
  logic [MUX_LOG2_W-1:0] load_mux;
  logic load_ready;

  // Event stage
  logic event_valid_q;
  logic event_sent;
  logic event_single;
  lane_t event_lane;
  fail_read_t event_read;
  logic event_advance;
  logic event_ready_stage;

  // Expansion stage
  logic expand_valid;
  logic expand_last;
  lane_t expand_lane;
  arb_bits_t remaining;
  /* verilator lint_off UNUSEDSIGNAL */
  // The doubtful-bit flag goes to the event only
  read_info_t expand_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RETEST_W-1:0] expand_received;
  arb_bits_t expand_read_fail;
  logic [COUNT_W-1:0][ARB_W-1:0] expand_retest_fail;
  logic expand_ready;
  logic expand_fire;

  // Record stage
  logic record_last;
  lane_t record_lane;
  logic record_stage_ready;

  // Pass over the lane whose entry is being taken unless it has a second one
  always_comb begin
    for (int lane = 0; lane < NUM_MEM; lane++) begin
      if (grant_valid && grant_held == lane_t'(lane)) begin
        request[lane] = available_second[lane];
      end else begin
        request[lane] = available[lane];
      end
      request_above[lane] = request[lane] && (lane_t'(lane) > last_lane);
    end
  end

  // Pick round robin after the last grant
  function automatic lane_t next_lane(logic [NUM_MEM-1:0] any, logic [NUM_MEM-1:0] above);
    logic [DATA_W-1:0] pick_above;
    logic [DATA_W-1:0] pick_any;

    // Prefer the lowest request above the last grant
    pick_above = lowest_one(DATA_W'(above));
    pick_any   = lowest_one(DATA_W'(any));
    return (|above) ? lane_t'(one_hot_index(pick_above)) : lane_t'(one_hot_index(pick_any));
  endfunction

  assign grant = |request;
  assign grant_ready = !grant_valid || load_ready;

  // Load the granted head when the event stage takes the loaded one
  assign load_ready = !load_valid || event_ready_stage;

  // Take the granted head into the load stage
  always_comb begin
    take = '0;
    take[grant_held] = grant_valid && load_ready;
  end

  // The lane, the event and the record are built by functions called inside the register
  // process of their stage, so that simulation evaluates them only in the cycles that load
  // the stage. Synthesis builds the same logic as for combinational blocks.
  always_ff @(posedge clk) begin : grant_stage
    lane_t grant_lane;
    if (!rst_n) begin
      grant_valid <= 1'b0;
      grant_held  <= '0;
      last_lane   <= '0;
    end else if (grant_ready) begin
      grant_valid <= grant;
      if (grant) begin
        grant_lane = next_lane(request, request_above);
        grant_held <= grant_lane;
        last_lane  <= grant_lane;
      end
    end
  end

  // Bits that failed the read or, with retest, any retest
  always_comb begin
    head_any = head_read_fail[grant_held];
    if (head_info[grant_held].retest_mode) begin
      for (int plane = 0; plane < COUNT_W; plane++) begin
        head_any = head_any | head_retest_fail[grant_held][plane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else if (load_ready) begin
      load_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid && load_ready) begin
      load_lane <= grant_held;
      load_read.info <= head_info[grant_held];
      load_read.fail <= head_any;
      load_read.received <= head_received[grant_held];
      load_read.read_fail <= head_read_fail[grant_held];
      load_read.retest_fail <= head_retest_fail[grant_held];
      load_mux <= MEM_TABLE[grant_held].mux_log2;
    end
  end

  // Find the first two failing bits for the event
  function automatic fail_event_t event_of(lane_t lane, arb_bits_t fail, logic [BIT_W-1:0] position,
                                           logic [ADDR_W-1:0] address,
                                           logic [MUX_LOG2_W-1:0] mux_log2);
    arb_bits_t first_bit;
    arb_bits_t second_bit;
    logic [BIT_W-1:0] first_index;
    logic [BIT_W-1:0] second_index;
    logic [PHYS_COL_W-1:0] column_address;
    fail_event_t event_next;

    first_bit = ARB_W'(lowest_one(DATA_W'(fail)));
    second_bit = ARB_W'(second_one(DATA_W'(fail)));
    first_index = one_hot_index(DATA_W'(first_bit)) | position;
    second_index = one_hot_index(DATA_W'(second_bit));
    column_address = PHYS_COL_W'(address & ~(ADDR_W'('1) << mux_log2));

    event_next.memory = MEM_ID_W'(lane);
    event_next.row = address >> mux_log2;
    event_next.column = (PHYS_COL_W'(first_index) << mux_log2) | column_address;
    event_next.column_second = '0;
    event_next.bit_count = 2'd1;
    event_next.ambiguous = load_read.info.ambiguous;
    if (|second_bit) begin
      event_next.column_second = (PHYS_COL_W'(second_index) << mux_log2) | column_address;
      event_next.bit_count = three_or_more(DATA_W'(fail)) ? 2'd3 : 2'd2;
    end
    return event_next;
  endfunction

  // Hold the event until rl_bira takes it. A suspect serial read sends no event.
  assign event_advance = event_valid_q && (event_sent || event_ready || event_read.info.suspect)
      && expand_ready;
  assign event_ready_stage = !event_valid_q || event_advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_sent <= 1'b0;
    end else if (event_ready_stage) begin
      event_valid_q <= load_valid;
      event_sent <= 1'b0;
    end else if (event_ready) begin
      event_sent <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin : event_stage
    fail_event_t event_next;
    if (load_valid && event_ready_stage) begin
      event_next = event_of(load_lane, load_read.fail, load_read.info.position,
                            load_read.info.address, load_mux);
      event_data   <= event_next;
      event_single <= (event_next.bit_count == 2'd1);
      event_lane   <= load_lane;
      event_read   <= load_read;
    end
  end

  assign event_valid  = event_valid_q && !event_sent && !event_read.info.suspect;

  // Expand one failing bit per cycle, lowest first
  assign expand_ready = !expand_valid || (expand_last && record_stage_ready);
  assign expand_fire  = expand_valid && record_stage_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expand_valid <= 1'b0;
      expand_last  <= 1'b0;
    end else if (expand_ready) begin
      expand_valid <= event_advance;
      expand_last  <= event_single;
    end else if (expand_fire) begin
      expand_last <= !three_or_more(DATA_W'(remaining));
    end
  end

  always_ff @(posedge clk) begin : expand_stage
    arb_bits_t pick_bit;
    if (event_advance && expand_ready) begin
      expand_lane <= event_lane;
      expand_info <= event_read.info;
      expand_received <= event_read.received;
      expand_read_fail <= event_read.read_fail;
      expand_retest_fail <= event_read.retest_fail;
      remaining <= event_read.fail;
    end else if (expand_fire) begin
      pick_bit = ARB_W'(lowest_one(DATA_W'(remaining)));
      remaining <= remaining & ~pick_bit;
    end
  end

  // Encode the picked bit and its retest results
  function automatic record_t record_of(
      lane_t lane, read_info_t info, logic [RETEST_W-1:0] received, arb_bits_t read_fail,
      logic [COUNT_W-1:0][ARB_W-1:0] retest_fail, arb_bits_t pick_bit);
    logic [BIT_W-1:0] pick_index;
    logic pick_read_fail;
    logic [COUNT_W-1:0] pick_retests;
    record_t record_next;
    logic unused_ambiguous;

    // Leave the ambiguity to the event path, which is the only one that reads it
    unused_ambiguous = info.ambiguous;
    pick_index = one_hot_index(DATA_W'(pick_bit)) | info.position;
    pick_read_fail = |(pick_bit & read_fail);
    for (int plane = 0; plane < COUNT_W; plane++) begin
      pick_retests[plane] = |(pick_bit & retest_fail[plane]);
    end

    record_next = '0;
    record_next.memory = MEM_ID_W'(lane);
    record_next.address = info.address;
    record_next.bit_index = pick_index;
    record_next.element = info.element;
    record_next.op_index = info.op_index;
    record_next.background = info.background;
    record_next.second = info.second;
    record_next.shift_right = info.shift_right;
    record_next.serial = MEM_TABLE[lane].serial;
    record_next.suspect = info.suspect;
    record_next.retest_class = CLASS_NONE;
    if (info.retest_mode) begin
      record_next.repeat_count = REPEAT_W'(pick_retests);
      if (!pick_read_fail) begin
        // A retest-only bit has no failing read, so its count starts at its first retest
        record_next.repeat_count = REPEAT_W'(pick_retests) - 1'b1;
        record_next.retest_class = CLASS_RETEST_ONLY;
      end else if (pick_retests == received) begin
        record_next.retest_class = CLASS_STABLE;
      end else begin
        record_next.retest_class = CLASS_INTERMITTENT;
      end
    end
    return record_next;
  endfunction

  // Offer records to the log, free the lane entry after its last one
  assign record_stage_ready = !record_valid || record_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else if (record_stage_ready) begin
      record_valid <= expand_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (expand_fire) begin
      record <= record_of(
          expand_lane,
          expand_info,
          expand_received,
          expand_read_fail,
          expand_retest_fail,
          ARB_W'(lowest_one(
              DATA_W'(remaining)))
      );
      record_last <= expand_last;
      record_lane <= expand_lane;
    end
  end

  always_comb begin
    free = '0;
    free[record_lane] = record_valid && record_ready && record_last;
  end

endmodule
