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
  // The enable flops reset without a clock because either clock may be stopped when the reset
  // arrives, which makes them the one exception to synchronous reset. Reset clears both sides at
  // once, so the output stays low, and clk0 is selected on its own falling edge after the release,
  // so the output carries only whole pulses. rst_n and select must be synchronous to clk0.
  logic reset0_n;
  logic reset1_n;
  logic keep1_q;
  logic active1_seen;
  logic [STAGES-1:0] enable0_q;
  logic [STAGES-1:0] enable1_q;

  // Release each side's reset on its own clock
  rl_reset_sync u_reset0 (
      .clk(clk0),
      .rst_in_n(rst_n),
      .rst_out_n(reset0_n)
  );

  // Hold side 1 in reset while it is deselected and off. A select withdrawn after a stopped clk1
  // took only part of the chain would otherwise finish the switch when clk1 restarts.
  rl_sync_areset #(
      .STAGES(STAGES)
  ) u_active1_seen (
      .clk(clk0),
      .rst_n(rst_n),
      .async_in(enable1_q[STAGES-1]),
      .sync_out(active1_seen)
  );

  always_ff @(posedge clk0 or negedge rst_n) begin
    if (!rst_n) begin
      keep1_q <= 1'b0;
    end else begin
      keep1_q <= select || active1_seen;
    end
  end

  rl_reset_sync u_reset1 (
      .clk(clk1),
      .rst_in_n(keep1_q),
      .rst_out_n(reset1_n)
  );

  // Enable chains on the falling edges, each waiting for the other side to be off
  always_ff @(negedge clk0 or negedge reset0_n) begin
    if (!reset0_n) begin
      enable0_q <= '0;
    end else begin
      enable0_q <= {enable0_q[STAGES-2:0], !select && !enable1_q[STAGES-1]};
    end
  end

  always_ff @(negedge clk1 or negedge reset1_n) begin
    if (!reset1_n) begin
      enable1_q <= '0;
    end else begin
      enable1_q <= {enable1_q[STAGES-2:0], select && !enable0_q[STAGES-1]};
    end
  end

  assign clk0_active = enable0_q[STAGES-1];
  assign clk1_active = enable1_q[STAGES-1];
  assign clk_out = (clk0 && clk0_active) || (clk1 && clk1_active);

endmodule
