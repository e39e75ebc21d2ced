// Stoppable clock source

`timescale 1ps / 1ps

module tb_lbist_clock_gen #(
    parameter int unsigned PHASE = 0
) (
    input  int unsigned period,
    input  bit          running,
    input  bit          stop_level,
    output logic        clock,
    output longint      rises
);

  initial begin
    clock = 1'b0;
    rises = 0;
    if (PHASE != 0) #(PHASE);
    forever begin
      // Hold at the stop level until started again
      if (!running && clock == stop_level) begin
        wait (running);
      end else if (clock) begin
        #(period / 2) clock = 1'b0;
      end else begin
        #(period - period / 2);
        clock = 1'b1;
        rises++;
      end
    end
  end

endmodule
