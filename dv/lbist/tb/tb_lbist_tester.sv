// Tester driver for scan_clk, scan_en and the channels

`timescale 1ps / 1ps

module tb_lbist_tester #(
    parameter int NUM_SCAN_IN  = 4,
    parameter int NUM_SCAN_OUT = 4
) (
    output logic                    scan_clk,
    output logic                    scan_en,
    output logic [ NUM_SCAN_IN-1:0] scan_in,
    input  logic [NUM_SCAN_OUT-1:0] scan_out
);

  typedef logic [NUM_SCAN_IN-1:0] in_word_t;
  typedef logic [NUM_SCAN_OUT-1:0] out_word_t;

  int unsigned period = 10000;
  longint unsigned rises;
  bit free_run;
  bit parked;
  bit trace;

  initial begin
    scan_clk = 1'b0;
    scan_en = 1'b0;
    scan_in = '0;
    rises = 0;
    free_run = 1'b0;
    parked = 1'b1;
    trace = $test$plusargs("tester_trace");
  end

  // Free-running clock, parked after the half period in which it is stopped
  initial begin
    forever begin
      wait (free_run);
      parked = 1'b0;
      while (free_run) begin
        if (scan_clk) begin
          #(period / 2) scan_clk = 1'b0;
        end else begin
          #(period - period / 2) scan_clk = 1'b1;
          rises++;
        end
      end
      parked = 1'b1;
    end
  end

  task automatic set_period(input int unsigned picoseconds);
    period = picoseconds;
  endtask

  // Start the clock from its current level
  task automatic run_clock();
    free_run = 1'b1;
    wait (!parked);
  endtask

  // Stop the clock and leave it at a level. Stopping high ends on a full low phase and a
  // rising edge, which shifts like any other edge with the current inputs.
  task automatic stop_clock(input bit level);
    free_run = 1'b0;
    wait (parked);
    if (level && !scan_clk) begin
      #(period - period / 2) scan_clk = 1'b1;
      rises++;
    end else if (!level && scan_clk) begin
      #(period / 2) scan_clk = 1'b0;
    end
  endtask

  // Change scan_en and the channels while scan_clk is low
  task automatic drive(input bit enable, input in_word_t data);
    if (scan_clk && !parked) @(negedge scan_clk);
    scan_en = enable;
    scan_in = data;
  endtask

  // One scan_clk cycle with a stopped clock: inputs in the low phase, one rising edge, and
  // scan_out as it stands after that edge, sampled at the end of the high phase
  task automatic clock_edge(input bit enable, input in_word_t data, output out_word_t seen);
    if (!parked) begin
      $display("ERROR: tester clock_edge called while scan_clk runs");
      seen = 'x;
      return;
    end
    if (scan_clk) #(period / 2) scan_clk = 1'b0;
    scan_en = enable;
    scan_in = data;
    #(period - period / 2);
    scan_clk = 1'b1;
    rises++;
    #(period / 2 - 1);
    seen = scan_out;
    #1 scan_clk = 1'b0;
    if (trace) $display("tester edge scan_en %0b in %b out %b", enable, data, seen);
  endtask

  // A run of edges with scan_en high, one channel word per edge
  task automatic shift(input in_word_t words[$], output out_word_t seen[$]);
    out_word_t value;
    seen = {};
    foreach (words[index]) begin
      clock_edge(1'b1, words[index], value);
      seen.push_back(value);
    end
  endtask

  // Edges with scan_en low, as during a capture with scan_clk running
  task automatic idle_edges(input int unsigned count);
    out_word_t value;
    repeat (count) clock_edge(1'b0, '0, value);
  endtask

endmodule
