// Fail log assertions

module rl_ora_log_checker #(
    parameter int FIFO_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Ports of the log
    input logic                            in_valid,
    input logic                            in_ready,
    input logic [    rl_pkg::REPEAT_W-1:0] in_repeat,
    input logic                            hold_on_full,
    input logic [                    15:0] hold_timeout,
    input logic                            log_hold,
    input logic                            pop,
    input logic                            head_valid,
    input logic [    rl_pkg::REPEAT_W-1:0] head_repeat,
    input logic                            rec_valid,
    input logic                            rec_ready,
    input logic [    rl_pkg::RECORD_W-1:0] rec_data,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] count,
    input logic [                    31:0] dropped,
    input logic                            overflow,
    input logic [                    31:0] observed,

    // Internal state
    input logic [      FIFO_DEPTH-1:0]                           entry_valid,
    input logic [      FIFO_DEPTH-1:0][rl_pkg::RECORD_KEY_W-1:0] entry_key,
    input logic [      FIFO_DEPTH-1:0][    rl_pkg::REPEAT_W-1:0] entry_repeat,
    input logic                                                  search_valid,
    input logic [rl_pkg::REPEAT_W-1:0]                           search_repeat,
    input logic                                                  update_valid,
    input logic [rl_pkg::REPEAT_W-1:0]                           update_repeat,
    input logic [      FIFO_DEPTH-1:0]                           update_match,
    input logic                                                  do_append,
    input logic                                                  do_merge,
    input logic [rl_pkg::REPEAT_W-1:0]                           hit_repeat,
    input logic [rl_pkg::REPEAT_W-1:0]                           merge_repeat,
    input logic [  rl_pkg::REPEAT_W:0]                           drop_pending,
    input logic                                                  head_take,
    input logic [rl_pkg::REPEAT_W-1:0]                           stream_repeat
);

  import rl_pkg::*;

  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);

  logic [31:0] accepted_sum;
  logic [31:0] appended_sum;
  logic [31:0] increment_sum;
  logic [31:0] read_sum;
  logic [31:0] stored_sum;
  logic [31:0] stream_sum;
  logic [31:0] pending_sum;
  logic [31:0] search_sum;
  logic [COUNT_W-1:0] valid_count;
  logic duplicate;
  logic [15:0] hold_run;

  // Count observations at every boundary
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      accepted_sum <= '0;
      appended_sum <= '0;
      increment_sum <= '0;
      read_sum <= '0;
    end else begin
      if (in_valid && in_ready) begin
        accepted_sum <= accepted_sum + 32'(in_repeat) + 32'd1;
      end
      if (do_append) begin
        appended_sum <= appended_sum + 32'(update_repeat) + 32'd1;
      end
      if (do_merge) begin
        increment_sum <= increment_sum + 32'(merge_repeat) - 32'(hit_repeat);
      end
      case ({
        head_valid && pop, rec_valid && rec_ready
      })
        2'b10:   read_sum <= read_sum + 32'(head_repeat) + 32'd1;
        2'b01:   read_sum <= read_sum + 32'(stream_repeat) + 32'd1;
        2'b11: begin
          read_sum <= read_sum + 32'(head_repeat) + 32'(stream_repeat) + 32'd2;
        end
        default: read_sum <= read_sum;
      endcase
    end
  end

  // Sum what the log holds now
  always_comb begin
    stored_sum  = '0;
    valid_count = '0;
    duplicate   = 1'b0;
    for (int index = 0; index < FIFO_DEPTH; index++) begin
      if (entry_valid[index]) begin
        stored_sum += 32'(entry_repeat[index]) + 32'd1;
        valid_count += 1'b1;

        // Compare with the later valid entries only, so empty entries cost nothing
        for (int other = index + 1; other < FIFO_DEPTH; other++) begin
          if (entry_valid[other] && entry_key[index] == entry_key[other]) begin
            duplicate = 1'b1;
          end
        end
      end
    end
  end

  assign stream_sum  = rec_valid ? 32'(stream_repeat) + 32'd1 : '0;
  assign search_sum  = search_valid ? 32'(search_repeat) + 32'd1 : '0;
  assign pending_sum = search_sum + (update_valid ? 32'(update_repeat) + 32'd1 : '0);

  // Count consecutive hold cycles without a freed entry
  always_ff @(posedge clk) begin
    if (!rst_n || clear || !log_hold || head_take) begin
      hold_run <= '0;
    end else begin
      hold_run <= hold_run + 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Occupancy
  count_in_range :
  assert property (count <= COUNT_W'(FIFO_DEPTH));
  count_matches_entries :
  assert property (valid_count == count);
  no_push_when_full :
  assert property (do_append |-> count < COUNT_W'(FIFO_DEPTH));
  no_duplicate_keys :
  assert property (!duplicate);
  match_one_hot :
  assert property (update_valid |-> $onehot0(update_match));
  match_on_valid_entry :
  assert property (update_valid |-> (update_match & ~entry_valid) == '0);

  // Conservation
  observations_conserved :
  assert property (dropped != '1 |->
      accepted_sum == appended_sum + increment_sum + dropped + 32'(drop_pending) + pending_sum);
  observed_matches_accepted :
  assert property (observed + search_sum == accepted_sum);
  readout_conserved :
  assert property (appended_sum + increment_sum == read_sum + stored_sum + stream_sum);

  // Stream handshake
  stream_valid_stable :
  assert property (rec_valid && !rec_ready && !clear |=> rec_valid);
  stream_data_stable :
  assert property (rec_valid && !rec_ready && !clear |=> $stable(rec_data));

  // Counters and flags
  overflow_sticky :
  assert property (overflow && !clear |=> overflow);
  dropped_sets_overflow :
  assert property (dropped != '0 |-> overflow);
  dropped_monotonic :
  assert property (!clear |=> dropped >= $past(dropped));

  // Hold policy
  ready_without_hold :
  assert property (!hold_on_full |-> in_ready && !log_hold);
  ready_is_not_hold :
  assert property (in_ready == !log_hold);
  hold_bounded :
  assert property (log_hold |-> hold_run < hold_timeout);

endmodule

bind rl_ora_log rl_ora_log_checker #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_repeat(in_record.repeat_count),
    .hold_on_full(hold_on_full),
    .hold_timeout(hold_timeout),
    .log_hold(log_hold),
    .pop(pop),
    .head_valid(head_valid),
    .head_repeat(head.repeat_count),
    .rec_valid(rec_valid),
    .rec_ready(rec_ready),
    .rec_data(rec_data),
    .count(count),
    .dropped(dropped),
    .overflow(overflow),
    .observed(observed),
    .entry_valid(entry_valid),
    .entry_key(entry_key),
    .entry_repeat(entry_repeat),
    .search_valid(search_valid),
    .search_repeat(search_repeat),
    .update_valid(update_valid),
    .update_repeat(update_repeat),
    .update_match(update_match),
    .do_append(do_append),
    .do_merge(do_merge),
    .hit_repeat(hit_repeat),
    .merge_repeat(merge_repeat),
    .drop_pending(drop_pending),
    .head_take(head_take),
    .stream_repeat(stream_record.repeat_count)
);
