// Scheduler lane cover points

module tb_cover_lane (
    input logic clk,
    input logic rst_n,
    input logic assigned,
    input logic op_valid,
    input logic in_depth,
    input logic in_width
);

  // Lanes masked on a deeper or a wider lane of their group
  c_lane_masked_depth :
  cover property (@(posedge clk) disable iff (!rst_n) assigned && op_valid && !in_depth);
  c_lane_masked_width :
  cover property (@(posedge clk) disable iff (!rst_n) assigned && op_valid && in_depth && !in_width);

endmodule
