// Bit synchronizer with asynchronous-assert reset

module rl_sync_areset #(
    parameter int STAGES = 2,
    parameter bit RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic async_in,
    output logic sync_out
);

  // A wrapper, so that synthesis and STA see one known synchronizer structure.
  // The reset asserts without a clock because this clock may be stopped when it arrives, which
  // makes it the one exception to synchronous reset; rst_n must release on clk.
  logic [STAGES-1:0] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= {STAGES{RESET_VALUE}};
    end else begin
      stage <= {stage[STAGES-2:0], async_in};
    end
  end

  assign sync_out = stage[STAGES-1];

endmodule
