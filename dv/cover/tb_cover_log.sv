// Fail log cover points

module tb_cover_log
  import rl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input retest_class_e in_class,
    input logic search_valid,
    input logic search_forward,
    input logic do_merge,
    input logic merge_saturated,
    input logic head_merge,
    input logic head_take,
    input logic do_drop,
    input logic hold_condition,
    input logic log_hold,
    input logic clear,
    input logic log_not_empty
);

  // Retest class of every record taken by the log
  covergroup cg_retest_class with function sample (retest_class_e retest_class);
    cp_class: coverpoint retest_class {
      bins no_retest = {CLASS_NONE};
      bins stable = {CLASS_STABLE};
      bins intermittent = {CLASS_INTERMITTENT};
      bins retest_only = {CLASS_RETEST_ONLY};
    }
  endgroup

  cg_retest_class retest_class_cover = new();

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      retest_class_cover.sample(in_class);
    end
  end

  // Merge, drop and hold
  c_log_merge : cover property (@(posedge clk) disable iff (!rst_n) do_merge);
  c_log_merge_forward :
  cover property (@(posedge clk) disable iff (!rst_n) search_valid && search_forward);
  c_log_merge_into_popped_head :
  cover property (@(posedge clk) disable iff (!rst_n) head_merge && head_take);
  c_log_drop_full : cover property (@(posedge clk) disable iff (!rst_n) do_drop);
  c_log_drop_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) do_merge && merge_saturated);
  c_log_hold : cover property (@(posedge clk) disable iff (!rst_n) log_hold);
  c_log_hold_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) hold_condition && !log_hold);
  c_log_clear_with_records :
  cover property (@(posedge clk) disable iff (!rst_n) clear && log_not_empty);

endmodule
