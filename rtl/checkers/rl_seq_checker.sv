// Sequencer slot checker

module rl_seq_checker
  import rl_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    stop,
    input logic                    hold,
    input logic                    lane_hold,
    input logic     [RETEST_W-1:0] retest,
    input logic     [ DEPTH_W-1:0] depth,
    input logic     [ WIDTH_W-1:0] width,
    // The checker looks at the sequencing fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_op_t                op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    busy,
    input logic                    done
);

  logic [DEPTH_W-1:0] depth_limit;
  logic [WIDTH_W-1:0] width_limit;
  logic tracking;
  logic [ELEM_W-1:0] last_element;
  logic [STEP_W-1:0] last_step;
  logic [STEP_W-1:0] expected_step;

  assign depth_limit   = (depth == '0) ? DEPTH_W'(1) : depth;
  assign width_limit   = (width == '0) ? WIDTH_W'(1) : width;
  assign expected_step = op.advance ? last_step + 1'b1 : last_step;

  // Track the last element visit of the run
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      tracking <= 1'b0;
      last_element <= '0;
      last_step <= '0;
    end else if (op.valid && !op.retest) begin
      tracking <= 1'b1;
      last_element <= op.element;
      last_step <= op.step;
    end
  end

  // Hold stops the next operation
  hold_stops_issue :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> !op.valid);

  // A lane hold lets only retests through, and with retest on the second read of a double read
  lane_hold_stops_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_hold |=> !op.valid || op.retest || (op.second && retest != '0));

  // Stop ends the slot at once
  stop_ends_slot :
  assert property (@(posedge clk) disable iff (!rst_n) stop && busy |=> !op.valid && done);

  // First and advance mark the start of an element and of a step
  first_at_origin :
  assert property (@(posedge clk) disable iff (!rst_n)
      op.valid && op.first |-> op.step == '0 && op.bit_pos == '0 && !op.advance && !op.retest
      && !op.second);

  advance_at_step_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      op.valid && op.advance |-> op.step != '0 && op.bit_pos == '0 && !op.retest && !op.second);

  step_moves_on_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      op.valid && !op.retest && !op.first |-> tracking && op.element == last_element
      && op.step == expected_step);

  // Steps and bit positions stay inside the group
  step_in_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      op.valid |-> DEPTH_W'(op.step) < depth_limit);

  bit_in_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      op.valid |-> WIDTH_W'(op.bit_pos) < width_limit);

  // A pass locates only after a write element, and uniform on every lane means uniform
  // on muxed lanes too
  no_locating_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      op.valid && op.element == '0 |-> !op.locating && !op.locating_muxed);

  locating_muxed_wider :
  assert property (@(posedge clk) disable iff (!rst_n)
      op.valid && op.locating |-> op.locating_muxed);

  locating_needs_uniform :
  assert property (@(posedge clk) disable iff (!rst_n)
      op.valid && op.locating_muxed |-> op.background.kind != BG_BIT_INDEX);

  // Busy and done
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(busy) |-> $past(start));

  done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(busy) |-> done);

  done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy && $past(busy));

  op_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) op.valid |-> busy);

endmodule

bind rl_seq rl_seq_checker u_seq_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .start(start),
    .stop (stop),
    .hold (hold),
    .lane_hold(lane_hold),
    .retest(retest_count),
    .depth(depth_clamped),
    .width(width_used),
    .op   (op_q),
    .busy (busy_q),
    .done (done_q)
);
