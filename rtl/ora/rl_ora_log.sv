// Deduplicating fail log

module rl_ora_log #(
    parameter int FIFO_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,

    // Records in
    input  logic            in_valid,
    output logic            in_ready,
    // Reserved bits are not stored, so a logged record has them zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  rl_pkg::record_t in_record,
    /* verilator lint_on UNUSEDSIGNAL */

    // Policy
    input  logic                              hold_on_full,
    input  logic [rl_pkg::HOLD_TIMEOUT_W-1:0] hold_timeout,
    input  logic                              stream_enable,
    input  logic                              clear,
    output logic                              log_hold,

    // Register-window pop
    input  logic            pop,
    output logic            head_valid,
    output rl_pkg::record_t head,

    // Stream
    output logic                        rec_valid,
    input  logic                        rec_ready,
    output logic [rl_pkg::RECORD_W-1:0] rec_data,

    // Counters
    output logic [$clog2(FIFO_DEPTH+1)-1:0] count,
    output logic [rl_pkg::DROP_COUNT_W-1:0] dropped,
    output logic                            overflow,
    output logic [                    31:0] observed
);

  import rl_pkg::*;

  localparam int PTR_W = (FIFO_DEPTH > 1) ? $clog2(FIFO_DEPTH) : 1;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int KEY_W = RECORD_KEY_W;
  localparam int OBSERVATION_W = REPEAT_W + 1;
  localparam int MERGE_W = REPEAT_W + 2;
  localparam int TIMER_W = HOLD_TIMEOUT_W;

  typedef logic [KEY_W-1:0] key_t;

  // Storage, data only
  key_t [FIFO_DEPTH-1:0] entry_key;
  logic [FIFO_DEPTH-1:0][REPEAT_W-1:0] entry_repeat;

  // Occupancy
  logic [FIFO_DEPTH-1:0] entry_valid;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic fifo_empty;
  logic fifo_full;
  logic [FIFO_DEPTH-1:0] head_select;
  logic [FIFO_DEPTH-1:0] tail_select;

  // Search stage
  logic search_valid;
  key_t search_key;
  logic [REPEAT_W-1:0] search_repeat;
  logic [FIFO_DEPTH-1:0] search_hit;
  logic search_forward;
  logic [FIFO_DEPTH-1:0] search_match;

  // Update stage
  logic update_valid;
  key_t update_key;
  logic [REPEAT_W-1:0] update_repeat;
  logic [FIFO_DEPTH-1:0] update_match;
  logic [OBSERVATION_W-1:0] update_observations;
  logic update_hit;
  logic [REPEAT_W-1:0] hit_repeat;
  logic [MERGE_W-1:0] merge_sum;
  logic merge_saturated;
  logic [REPEAT_W-1:0] merge_repeat;
  logic do_merge;
  logic do_append;
  logic do_drop;
  logic [FIFO_DEPTH-1:0] touched;

  // Readout
  logic pop_take;
  logic stream_take;
  logic head_take;
  logic [FIFO_DEPTH-1:0] popped;
  logic head_merge;
  record_t head_record;
  logic stream_valid;
  record_t stream_record;

  // Counters and hold
  logic [OBSERVATION_W-1:0] drop_amount;
  logic [OBSERVATION_W-1:0] drop_pending;
  logic [DROP_COUNT_W:0] dropped_sum;
  logic [COUNT_W+1:0] committed;
  logic hold_condition;
  logic [TIMER_W-1:0] hold_timer;
  logic accept;

  assign fifo_empty = (count == '0);
  assign fifo_full  = (count == COUNT_W'(FIFO_DEPTH));

  // Decode pointers
  always_comb begin
    head_select = '0;
    tail_select = '0;
    head_select[read_ptr] = 1'b1;
    tail_select[write_ptr] = 1'b1;
  end

  // Take the head
  assign pop_take = pop && !stream_enable && !fifo_empty;
  assign stream_take = stream_enable && !fifo_empty && (!stream_valid || rec_ready);
  assign head_take = pop_take || stream_take;
  assign popped = head_take ? head_select : '0;

  // Resolve the update stage
  assign update_hit = |update_match;
  assign update_observations = OBSERVATION_W'(update_repeat) + 1'b1;

  always_comb begin
    hit_repeat = '0;
    for (int index = 0; index < FIFO_DEPTH; index++) begin
      hit_repeat |= update_match[index] ? entry_repeat[index] : '0;
    end
  end

  assign merge_sum = MERGE_W'(hit_repeat) + MERGE_W'(update_observations);
  assign merge_saturated = (merge_sum > MERGE_W'(REPEAT_MAX));
  assign merge_repeat = merge_saturated ? REPEAT_W'(REPEAT_MAX) : merge_sum[REPEAT_W-1:0];

  assign do_merge = update_valid && update_hit;
  assign do_append = update_valid && !update_hit && !fifo_full;
  assign do_drop = update_valid && !update_hit && fifo_full;

  always_comb begin
    if (do_drop) begin
      drop_amount = update_observations;
    end else if (do_merge && merge_saturated) begin
      drop_amount = OBSERVATION_W'(merge_sum - MERGE_W'(REPEAT_MAX));
    end else begin
      drop_amount = '0;
    end
  end

  always_comb begin
    if (do_merge) begin
      touched = update_match;
    end else if (do_append) begin
      touched = tail_select;
    end else begin
      touched = '0;
    end
  end

  // Search all entries in parallel
  for (genvar index = 0; index < FIFO_DEPTH; index++) begin : g_search
    assign search_hit[index] = entry_valid[index] && (entry_key[index] == search_key);
  end

  // The entry written by the update stage is not yet visible to the search, so a record of
  // the same key one cycle behind takes its index from the update stage. Entries that leave
  // the FIFO in this cycle are removed from the match, which turns a late hit into an append.
  assign search_forward = update_valid && (update_key == search_key);
  assign search_match = (search_hit | (search_forward ? touched : '0)) & ~popped;

  // Head with the increment landing in this cycle
  assign head_merge = do_merge && |(update_match & head_select);

  always_comb begin
    head_record = '0;
    head_record[KEY_W-1:0] = entry_key[read_ptr];
    head_record.repeat_count = head_merge ? merge_repeat : entry_repeat[read_ptr];
  end

  assign head_valid = !stream_enable && !fifo_empty;
  assign head = head_record;

  // Accept records
  assign committed = (COUNT_W + 2)'(count) + (COUNT_W + 2)'(search_valid) +
      (COUNT_W + 2)'(update_valid);
  assign hold_condition = hold_on_full && (committed >= (COUNT_W + 2)'(FIFO_DEPTH));
  assign log_hold = hold_condition && (hold_timer < hold_timeout);
  assign in_ready = !log_hold;
  assign accept = in_valid && in_ready;

  // Clear drops the records in the pipeline, and one accepted in the same cycle, with the rest
  // of the log. Clear is only issued while no run is active.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      search_valid <= 1'b0;
      update_valid <= 1'b0;
    end else begin
      search_valid <= accept;
      update_valid <= search_valid;
    end
  end

  // Pipeline payload
  always_ff @(posedge clk) begin
    search_key <= in_record[KEY_W-1:0];
    search_repeat <= in_record.repeat_count;
    update_key <= search_key;
    update_repeat <= search_repeat;
    update_match <= search_match;
  end

  // Pointers, occupancy
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_valid <= '0;
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      entry_valid <= (entry_valid | (do_append ? tail_select : '0)) & ~popped;
      if (do_append) begin
        write_ptr <= (write_ptr == PTR_W'(FIFO_DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (head_take) begin
        read_ptr <= (read_ptr == PTR_W'(FIFO_DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      count <= count + COUNT_W'(do_append) - COUNT_W'(head_take);
    end
  end

  // Entry contents. The outer condition changes nothing in hardware and keeps simulation out
  // of the entry loop in idle cycles.
  always_ff @(posedge clk) begin
    if (do_append || do_merge) begin
      for (int index = 0; index < FIFO_DEPTH; index++) begin
        if (do_append && tail_select[index]) begin
          entry_key[index] <= update_key;
          entry_repeat[index] <= update_repeat;
        end else if (do_merge && update_match[index]) begin
          entry_repeat[index] <= merge_repeat;
        end
      end
    end
  end

  // Stream register
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stream_valid <= 1'b0;
    end else if (stream_take) begin
      stream_valid <= 1'b1;
    end else if (rec_ready) begin
      stream_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_take) begin
      stream_record <= head_record;
    end
  end

  // A record that waits on the stream has left the FIFO, so it is not in count and a new
  // record of its key starts a new entry. It is still offered after stream_enable falls,
  // to keep rec_data stable until it is taken.
  assign rec_valid = stream_valid;
  assign rec_data = stream_record;

  // Observation and drop counters
  assign dropped_sum = {1'b0, dropped} + (DROP_COUNT_W + 1)'(drop_pending);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      observed <= '0;
      drop_pending <= '0;
      dropped <= '0;
      overflow <= 1'b0;
    end else begin
      if (search_valid) begin
        observed <= observed + 32'(search_repeat) + 32'd1;
      end
      drop_pending <= drop_amount;
      if (drop_pending != '0) begin
        dropped  <= dropped_sum[DROP_COUNT_W] ? '1 : dropped_sum[DROP_COUNT_W-1:0];
        overflow <= 1'b1;
      end
    end
  end

  // Hold timer restarts when an entry leaves
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hold_timer <= '0;
    end else if (!hold_condition || head_take) begin
      hold_timer <= '0;
    end else if (log_hold) begin
      hold_timer <= hold_timer + 1'b1;
    end
  end

endmodule
