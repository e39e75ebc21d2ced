// Glitch-free two-clock mux

module rl_clock_mux #(
    parameter int STAGES = 2
) (
    input  logic clk0,
    input  logic clk1,
    input  logic rst_n,
    input  logic select,
    output logic clk_out,
    output logic clk0_active,
    output logic clk1_active
);

  // A wrapper, so that synthesis and STA see one known clock-switch structure on the clock path.
  // The clk1 enable flops reset without a clock because clk1 may be stopped when the reset
  // arrives, which makes them the one exception to synchronous reset. The clk0 side clears on the
  // next falling edge of clk0 instead, because rst_n is synchronous to clk0 and falls in its high
  // phase, and an immediate clear would cut that pulse short. The output is then low for the rest
  // of the reset, and clk0 is selected on its own falling edge after the release, so it carries
  // only whole pulses. rst_n and select must be synchronous to clk0, and select must be low during
  // and after a reset.
  logic reset0_n;
  logic [STAGES-1:0] enable0_q;
  logic [STAGES-1:0] enable1_q;

  // Release the clk0 side on clk0
  rl_reset_sync u_reset0 (
      .clk(clk0),
      .rst_in_n(rst_n),
      .rst_out_n(reset0_n)
  );

  // Each side starts only when every stage of the other side is clear. A switch withdrawn after
  // a stopped clk1 took part of its chain then keeps the output low until clk1 runs or a reset,
  // rather than letting a restarted clk1 finish it next to clk0.
  always_ff @(negedge clk0) begin
    if (!reset0_n) begin
      enable0_q <= '0;
    end else begin
      enable0_q <= {enable0_q[STAGES-2:0], !select && enable1_q == '0};
    end
  end

  // The clk1 side releases with rst_n itself, which is safe because its chain input is low then
  always_ff @(negedge clk1 or negedge rst_n) begin
    if (!rst_n) begin
      enable1_q <= '0;
    end else begin
      enable1_q <= {enable1_q[STAGES-2:0], select && enable0_q == '0};
    end
  end

  assign clk0_active = enable0_q[STAGES-1];
  assign clk1_active = enable1_q[STAGES-1];
  assign clk_out = (clk0 && clk0_active) || (clk1 && clk1_active);

endmodule
