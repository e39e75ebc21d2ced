// Compactor and MISR assertions

module rl_lbist_compact_checker
  import rl_lbist_pkg::*;
#(
    parameter int NUM_CHAIN = DEFAULT_NUM_CHAIN,
    parameter int NUM_SCAN_IN = DEFAULT_NUM_SCAN_IN,
    parameter int NUM_SCAN_OUT = DEFAULT_NUM_SCAN_OUT
) (
    input logic codec_clk,
    input logic codec_rst_n,

    // Controller side
    input mode_e mode,
    input logic  misr_clear,
    input logic  misr_enable,
    input logic  lbist_shift,

    // Unit state and outputs
    input logic                    preamble_load,
    input logic [   NUM_CHAIN-1:0] pattern_mask,
    input logic [NUM_SCAN_OUT-1:0] scan_out,
    input logic [      MISR_W-1:0] misr
);

  localparam int IO_PATH = NUM_SCAN_IN < NUM_SCAN_OUT ? NUM_SCAN_IN : NUM_SCAN_OUT;
  localparam int NUM_PATH = IO_PATH < NUM_CHAIN ? IO_PATH : NUM_CHAIN;

  logic was_tester;

  // Remember the mode of the last edge
  always_ff @(posedge codec_clk) begin
    if (!codec_rst_n) begin
      was_tester <= 1'b0;
    end else begin
      was_tester <= mode == MODE_COMPRESSION || mode == MODE_BYPASS;
    end
  end

  // Keep scan_out low outside the tester modes
  scan_out_low_outside_tester :
  assert property (@(posedge codec_clk) disable iff (!codec_rst_n) !was_tester |-> scan_out == '0);

  // Drive channels without a bypass path low
  if (NUM_PATH < NUM_SCAN_OUT) begin : g_unused_path
    bypass_unused_low :
    assert property (@(posedge codec_clk) disable iff (!codec_rst_n) $past(
        mode
    ) == MODE_BYPASS |-> scan_out[NUM_SCAN_OUT-1:NUM_PATH] == '0);
  end

  // Clear, step and hold the MISR
  misr_cleared :
  assert property (@(posedge codec_clk) disable iff (!codec_rst_n) misr_clear |=> misr == '0);

  misr_holds :
  assert property (@(posedge codec_clk) disable iff (!codec_rst_n)
      !misr_clear && !(misr_enable && lbist_shift) |=> $stable(
      misr
  ));

  misr_known :
  assert property (@(posedge codec_clk) disable iff (!codec_rst_n) !$isunknown(misr));

  // Hold the per-pattern mask between preambles
  pattern_mask_holds :
  assert property (@(posedge codec_clk) disable iff (!codec_rst_n) !preamble_load |=> $stable(
      pattern_mask
  ));

endmodule

bind rl_lbist_compact rl_lbist_compact_checker #(
    .NUM_CHAIN(NUM_CHAIN),
    .NUM_SCAN_IN(NUM_SCAN_IN),
    .NUM_SCAN_OUT(NUM_SCAN_OUT)
) u_compact_checker (
    .codec_clk(codec_clk),
    .codec_rst_n(codec_rst_n),
    .mode(codec.mode),
    .misr_clear(codec.misr_clear),
    .misr_enable(codec.misr_enable),
    .lbist_shift(codec.lbist_shift),
    .preamble_load(tester.preamble_load),
    .pattern_mask(pattern_mask),
    .scan_out(scan_out),
    .misr(misr)
);
