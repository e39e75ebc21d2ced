// Glitch-free two-clock mux

module rl_clock_mux #(
    parameter int STAGES = 2
) (
    input  logic clk0,
    input  logic clk1,
    input  logic rst_n,
    input  logic select,
    input  logic clk1_stopped,
    output logic clk_out,
    output logic clk0_active,
    output logic clk1_active
);

  // A wrapper, so that synthesis and STA see one known clock-switch structure on the clock path.
  // The clk1 enable flops clear without a clock, on rst_n or clk1_stopped, because clk1 may be
  // stopped then, which makes them the one exception to synchronous reset. The clk0 side clears
  // on the next falling edge of clk0 instead, because rst_n is synchronous to clk0 and falls in
  // its high phase, and an immediate clear would cut that pulse short. The output is then low for
  // the rest of the reset, and clk0 is selected on its own falling edge after the release, so it
  // carries only whole pulses. rst_n, select and clk1_stopped must be synchronous to clk0, and
  // select must be low during and after a reset. clk1_stopped must come straight from a flop and
  // fall only while select is low.
  logic reset0_n;
  logic [STAGES-1:0] enable0_q;
  logic [STAGES-1:0] enable1_q;
  logic [STAGES-1:0] running1_q;
  logic [STAGES-1:0] enable1;
  logic [STAGES-1:0] enable1_next;

  // Release the clk0 side on clk0
  rl_reset_sync u_reset0 (
      .clk(clk0),
      .rst_in_n(rst_n),
      .rst_out_n(reset0_n)
  );

  // Each side starts only when every stage of the other side is clear
  always_ff @(negedge clk0) begin
    if (!reset0_n) begin
      enable0_q <= '0;
    end else begin
      enable0_q <= {enable0_q[STAGES-2:0], !select && enable1 == '0};
    end
  end

  // Each clk1 stage is a pair of flops, one cleared by rst_n and one by clk1_stopped, so that
  // either clears the stage without a reset net built from logic. Both clears release while
  // select is low, so every stage input is low then.
  assign enable1 = enable1_q & running1_q;
  assign enable1_next = {enable1[STAGES-2:0], select && enable0_q == '0};

  always_ff @(negedge clk1 or negedge rst_n) begin
    if (!rst_n) begin
      enable1_q <= '0;
    end else begin
      enable1_q <= enable1_next;
    end
  end

  // A clear while clk1 is high and selected cuts that pulse short
  always_ff @(negedge clk1 or posedge clk1_stopped) begin
    if (clk1_stopped) begin
      running1_q <= '0;
    end else begin
      running1_q <= enable1_next;
    end
  end

  assign clk0_active = enable0_q[STAGES-1];
  assign clk1_active = enable1[STAGES-1];
  assign clk_out = (clk0 && clk0_active) || (clk1 && clk1_active);

endmodule
