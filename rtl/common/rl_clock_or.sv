// Clock OR

module rl_clock_or (
    input  logic clk_a,
    input  logic clk_b,
    output logic clk_out
);

  // A wrapper, so that synthesis keeps one OR cell on the clock path and STA can find it
  assign clk_out = clk_a | clk_b;

endmodule
