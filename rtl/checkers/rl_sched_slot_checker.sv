// Slot result timing checker

module rl_sched_slot_checker
  import rl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic op_read,
    input logic result_valid
);

  // Every read result answers a read issued CMP_LAT + 1 cycles earlier
  result_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> $past(
      op_read, CMP_LAT + 1
  ));

endmodule

bind rl_sched_slot rl_sched_slot_checker u_slot_checker (
    .clk(clk),
    .rst_n(rst_n),
    .op_read(op_read),
    .result_valid(result_valid)
);
