// Latch-based clock gate

module rl_clock_gate (
    input  logic clk_in,
    input  logic enable,
    output logic clk_out
);

  // A wrapper, so that synthesis maps it to one integrated clock-gate cell and STA sees one cell.
  // The latch below is the one intended latch of the design, excluded by name from the latch check.
  logic enable_latch;

  // Take the enable only while the clock is low, so the output never glitches
  always_latch begin
    if (!clk_in) begin
      enable_latch = enable;
    end
  end

  assign clk_out = clk_in & enable_latch;

endmodule
