// Lane queue with retest counts

module rl_ora_store
  import rl_pkg::*;
  import rl_ora_pkg::*;
#(
    parameter int LANE_W = 1,
    parameter bit SERIAL = 1'b0,
    parameter int ARB_W  = DATA_W
) (
    input logic clk,
    input logic rst_n,

    // Retest count of the run, fixed while the queue holds anything
    input logic [RETEST_W-1:0] retest,

    // Read arriving with its data
    // The retest flag of arrive_info is not used, and the serial fields only on serial lanes
    input logic                    arrive_valid,
    input logic                    arrive_retest,
    input logic                    arrive_fail,
    input logic       [LANE_W-1:0] arrive_vector,
    /* verilator lint_off UNUSEDSIGNAL */
    input read_info_t              arrive_info,
    /* verilator lint_on UNUSEDSIGNAL */

    // Registered compare of the same read
    input logic cmp_valid,
    input logic cmp_fail,
    input logic cmp_retest,
    input logic cmp_second,

    // The slot of the lane will send no more reads
    input logic slot_quiet,

    // Queue head to the arbiter
    output logic                                 available,
    output logic                                 available_second,
    output read_info_t                           head_info,
    output logic       [RETEST_W-1:0]            head_received,
    output logic       [   ARB_W-1:0]            head_read_fail,
    output logic       [ COUNT_W-1:0][ARB_W-1:0] head_retest_fail,
    input  logic                                 take,
    input  logic                                 free,

    // Flow control
    output logic hold,
    output logic busy,

    // Checker taps
    output logic       queue_push,
    output logic       queue_full,
    output logic [1:0] entry_done
);

  // With retest off an entry is one row holding the failing vector. With retest on it is a
  // group of rows: the vector of the read and the count planes of its failing retests.
  localparam int ROWS = LANE_QUEUE_ROWS;
  localparam int ENTRY_ROWS = 1 + COUNT_W;
  localparam int ENTRY_SHIFT = $clog2(ENTRY_ROWS);
  localparam int RETEST_ENTRIES = ROWS / ENTRY_ROWS;
  localparam int ENTRY_W = $clog2(RETEST_ENTRIES);
  localparam int PTR_W = $clog2(ROWS);
  localparam int LEVEL_W = $clog2(ROWS + 1);
  localparam int TAKEN_W = 3;

  // With retest on, a slot sends no read after a read until its result is known, and retests
  // only update their entry. The only entries that a hold decision misses are therefore the
  // two of one double read, and the hold level leaves room for them.
  localparam int RETEST_HOLD_LEVEL = RETEST_ENTRIES - 1;

  typedef logic [LANE_W-1:0] lane_bits_t;
  typedef logic [COUNT_W-1:0][LANE_W-1:0] lane_counts_t;

  if (LANE_W > ARB_W) begin : g_width_check
    $error("the arbiter is narrower than the lane");
  end

  if (ROWS != (1 << PTR_W) || ENTRY_ROWS != (1 << ENTRY_SHIFT)) begin : g_rows_check
    $error("the lane rows and the rows of a retest entry must be powers of two");
  end

  if (LANE_HOLD_LEVEL < 1 || RETEST_ENTRIES < 2) begin : g_depth_check
    $error("LANE_QUEUE_ROWS is too small for the hold window or a double read");
  end

  // Mode
  logic retest_on;
  logic [PTR_W-1:0] ptr_mask;
  logic [LEVEL_W-1:0] capacity;
  logic [LEVEL_W-1:0] hold_level;

  // Storage
  lane_bits_t [ROWS-1:0] rows;
  entry_info_t [ROWS-1:0] entry;
  logic [RETEST_ENTRIES-1:0][RETEST_W-1:0] received;

  // Queue state
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] take_ptr;
  logic [PTR_W-1:0] write_index;
  logic [LEVEL_W-1:0] untaken;
  logic [LEVEL_W-1:0] untaken_next;
  logic [LEVEL_W-1:0] hold_count;
  logic [LEVEL_W-1:0] ready;
  logic [TAKEN_W-1:0] in_arbiter;
  logic [1:0] open_valid;
  logic [1:0][ENTRY_W-1:0] open_ptr;
  logic [1:0] open_count;

  // Arrival
  logic commit_due;
  logic [PTR_W-1:0] new_ptr;
  logic room;
  logic new_write;
  logic update_side;
  logic update_write;
  logic [ENTRY_W-1:0] update_ptr;
  lane_counts_t update_counts;
  lane_counts_t counts_sum;
  logic cmp_written;

  // Compare stage
  logic commit;
  logic plain_result;
  logic retest_result;
  logic [ENTRY_W-1:0] retest_ptr;
  logic [RETEST_W-1:0] received_now;
  logic last_retest;
  logic drain;
  logic [1:0] open_next;

  // Head
  logic [PTR_W-1:0] head_ptr;
  logic [ENTRY_W-1:0] head_entry;
  logic [PTR_W-1:0] head_row;
  entry_place_t head_place;

  // Row of one plane of a retest entry
  function automatic logic [PTR_W-1:0] row_of(logic [ENTRY_W-1:0] index,
                                              logic [ENTRY_SHIFT-1:0] plane);
    return {index, plane};
  endfunction

  // Set the entry size by the run's retest count
  assign retest_on = (retest != '0);
  assign ptr_mask = retest_on ? PTR_W'(RETEST_ENTRIES - 1) : PTR_W'(ROWS - 1);
  assign capacity = retest_on ? LEVEL_W'(RETEST_ENTRIES) : LEVEL_W'(ROWS);
  assign hold_level = retest_on ? LEVEL_W'(RETEST_HOLD_LEVEL) : LEVEL_W'(LANE_HOLD_LEVEL);

  // The pointers keep their value from one run to the next, so they are masked to the entry
  // count of the run's retest setting wherever they are used
  assign write_index = write_ptr & ptr_mask;

  // Choose the row of an arriving read. The read at the compare stage takes its entry in this
  // cycle, and an entry taken in this cycle still counts as used.
  assign commit_due = cmp_valid && !cmp_retest && cmp_fail && cmp_written;
  assign new_ptr = commit_due ? ((write_index + 1'b1) & ptr_mask) : write_index;
  assign room = (untaken + LEVEL_W'(commit_due)) < capacity;
  assign new_write = arrive_valid && !arrive_retest && room;

  // Add a retest to the counts of its read
  assign update_side = arrive_info.second;
  assign update_ptr = open_ptr[update_side];
  assign update_write = arrive_valid && arrive_retest && retest_on && open_valid[update_side];

  // Each bit counts in its own column of the planes, so one half adder per plane adds the
  // arriving vector to all columns at once
  always_comb begin
    lane_bits_t carry;
    carry = arrive_vector;
    for (int plane = 0; plane < COUNT_W; plane++) begin
      update_counts[plane] = rows[row_of(update_ptr, ENTRY_SHIFT'(plane+1))];
      counts_sum[plane] = update_counts[plane] ^ carry;
      carry = update_counts[plane] & carry;
    end
  end

  // Write rows as the data arrive, before the compare is known. The outer condition changes
  // nothing in hardware and keeps simulation out of the row loop in idle cycles.
  always_ff @(posedge clk) begin
    if (new_write || update_write) begin
      for (int row = 0; row < ROWS; row++) begin
        if (!retest_on) begin
          if (new_write && new_ptr == PTR_W'(row)) begin
            rows[row] <= arrive_vector;
          end
        end else if (row % ENTRY_ROWS == 0) begin
          if (new_write && new_ptr == PTR_W'(row / ENTRY_ROWS)) begin
            rows[row] <= arrive_vector;
          end
        end else if (new_write && new_ptr == PTR_W'(row / ENTRY_ROWS)) begin
          rows[row] <= '0;
        end else if (update_write && update_ptr == ENTRY_W'(row / ENTRY_ROWS)) begin
          rows[row] <= counts_sum[(row%ENTRY_ROWS+COUNT_W-1)%COUNT_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (new_write) begin
      entry[new_ptr].address <= arrive_info.address;
      entry[new_ptr].element <= arrive_info.element;
      entry[new_ptr].op_index <= arrive_info.op_index;
      entry[new_ptr].background <= arrive_info.background;
      entry[new_ptr].second <= arrive_info.second;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_written <= 1'b0;
    end else begin
      cmp_written <= new_write;
    end
  end

  // Take a failing read into the queue at its compare
  assign plain_result = cmp_valid && !cmp_retest;
  assign queue_push = plain_result && cmp_fail;
  assign queue_full = !cmp_written;
  assign commit = commit_due;

  // Count its retests, and close it at the last one
  assign retest_ptr = open_ptr[cmp_second];
  assign retest_result = cmp_valid && cmp_retest && open_valid[cmp_second];
  assign received_now = received[retest_ptr] + 1'b1;
  assign last_retest = retest_result && (received_now >= retest);

  // Close every open read once its slot is quiet after a stop
  assign drain = !cmp_valid && slot_quiet && (open_valid != '0);

  // A new read of either side closes an older read of the second side, and a first read both
  always_comb begin
    open_next = open_valid;
    if (plain_result) begin
      open_next[1] = 1'b0;
      if (!cmp_second) begin
        open_next[0] = 1'b0;
      end
      if (commit && retest_on) begin
        open_next[cmp_second] = 1'b1;
      end
    end else if (last_retest) begin
      open_next[cmp_second] = 1'b0;
    end else if (drain) begin
      open_next = '0;
    end
  end

  assign open_count = 2'(open_valid[0]) + 2'(open_valid[1]);
  assign entry_done = open_count + 2'(commit) - 2'(open_next[0]) - 2'(open_next[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= '0;
    end else begin
      open_valid <= open_next;
    end
  end

  always_ff @(posedge clk) begin
    if (commit && retest_on) begin
      open_ptr[cmp_second] <= write_index[ENTRY_W-1:0];
      received[write_index[ENTRY_W-1:0]] <= '0;
    end else if (retest_result) begin
      received[retest_ptr] <= received_now;
    end
  end

  // Queue pointers and levels
  assign untaken_next = untaken + LEVEL_W'(commit) - LEVEL_W'(take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      take_ptr   <= '0;
      untaken    <= '0;
      in_arbiter <= '0;
    end else begin
      if (commit) begin
        write_ptr <= (write_index + 1'b1) & ptr_mask;
      end
      if (take) begin
        take_ptr <= (take_ptr + 1'b1) & ptr_mask;
      end
      untaken <= untaken_next;
      in_arbiter <= in_arbiter + TAKEN_W'(take) - TAKEN_W'(free);
    end
  end

  // Offer complete entries, oldest first. Open entries are always the newest.
  assign ready = untaken - LEVEL_W'(open_count);
  assign available = (ready != '0);
  assign available_second = (ready > LEVEL_W'(1));

  // Raise hold before a read can find no row. A failing read arriving now is counted, because
  // it takes its entry in the next cycle.
  assign hold_count = untaken_next + LEVEL_W'(arrive_valid && !arrive_retest && arrive_fail);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= 1'b0;
    end else begin
      hold <= (hold_count >= hold_level);
    end
  end

  assign busy = (untaken != '0) || (in_arbiter != '0);

  // Present the head at full width
  assign head_ptr = take_ptr & ptr_mask;
  assign head_entry = head_ptr[ENTRY_W-1:0];
  assign head_row = retest_on ? row_of(head_entry, '0) : head_ptr;

  always_comb begin
    head_info.address = entry[head_ptr].address;
    head_info.element = entry[head_ptr].element;
    head_info.op_index = entry[head_ptr].op_index;
    head_info.background = entry[head_ptr].background;
    head_info.second = entry[head_ptr].second;
    head_info.shift_right = 1'b0;
    head_info.position = '0;
    head_info.suspect = 1'b0;
    head_info.ambiguous = 1'b0;
    head_info.retest_mode = retest_on;
    if (SERIAL) begin
      head_info.shift_right = head_place.shift_right;
      head_info.position = head_place.position;
      head_info.suspect = head_place.suspect;
      head_info.ambiguous = head_place.ambiguous;
    end
    head_read_fail = ARB_W'(rows[head_row]);
    for (int plane = 0; plane < COUNT_W; plane++) begin
      head_retest_fail[plane] = ARB_W'(rows[row_of(head_entry, ENTRY_SHIFT'(plane+1))]);
    end
    head_received = received[head_entry];
  end

  // Keep the located bit of serial reads
  if (SERIAL) begin : g_serial_place
    entry_place_t [ROWS-1:0] place;

    always_ff @(posedge clk) begin
      if (new_write) begin
        place[new_ptr].shift_right <= arrive_info.shift_right;
        place[new_ptr].position <= arrive_info.position;
        place[new_ptr].suspect <= arrive_info.suspect;
        place[new_ptr].ambiguous <= arrive_info.ambiguous;
      end
    end

    assign head_place = place[head_ptr];
  end else begin : g_parallel_place
    assign head_place = '0;
  end

endmodule
