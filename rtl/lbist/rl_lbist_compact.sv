// Chain masks, compactor and MISR

module rl_lbist_compact
  import rl_lbist_pkg::*;
#(
    parameter int NUM_CHAIN = DEFAULT_NUM_CHAIN,
    parameter int NUM_SCAN_IN = DEFAULT_NUM_SCAN_IN,
    parameter int NUM_SCAN_OUT = DEFAULT_NUM_SCAN_OUT
) (
    input logic codec_clk,
    input logic codec_rst_n,

    // Tester
    input  logic [ NUM_SCAN_IN-1:0] scan_in,
    output logic [NUM_SCAN_OUT-1:0] scan_out,

    // Core chains
    input logic [NUM_CHAIN-1:0] chain_so,

    rl_lbist_codec_if.compact  codec,
    rl_lbist_tester_if.compact tester
);

  localparam int IO_PATH = NUM_SCAN_IN < NUM_SCAN_OUT ? NUM_SCAN_IN : NUM_SCAN_OUT;
  localparam int NUM_PATH = IO_PATH < NUM_CHAIN ? IO_PATH : NUM_CHAIN;

  logic pattern_active;
  logic [NUM_CHAIN-1:0] pattern_mask;
  logic [NUM_CHAIN-1:0] chain_masked;
  logic [NUM_CHAIN-1:0] observed;
  logic [NUM_SCAN_OUT-1:0] compacted;
  logic [NUM_SCAN_OUT-1:0] bypass_out;
  logic [NUM_SCAN_OUT-1:0] scan_out_next;
  logic [NUM_SCAN_OUT-1:0] scan_out_q;
  logic [MISR_W-1:0] misr_in;
  logic [MISR_W-1:0] misr;

  // Load one per-pattern mask row per preamble edge
  always_ff @(posedge codec_clk) begin
    if (!codec_rst_n) begin
      pattern_mask <= '0;
    end else if (tester.preamble_load) begin
      for (int chain = 0; chain < NUM_CHAIN; chain++) begin
        if (tester.preamble_index == PREAMBLE_INDEX_W'(chain / NUM_SCAN_IN)) begin
          pattern_mask[chain] <= scan_in[chain%NUM_SCAN_IN];
        end
      end
    end
  end

  // Mask the chain outputs
  assign pattern_active = codec.mode == MODE_COMPRESSION && codec.pattern_mask_en;
  assign chain_masked = codec.chain_mask | ({NUM_CHAIN{pattern_active}} & pattern_mask);
  assign observed = chain_so & ~chain_masked;

  // Fold the chains onto the channels and the MISR inputs
  always_comb begin
    compacted = '0;
    misr_in   = '0;
    for (int chain = 0; chain < NUM_CHAIN; chain++) begin
      compacted[chain%NUM_SCAN_OUT] ^= observed[chain];
      misr_in[chain%MISR_W] ^= observed[chain];
    end
  end

  // Take each path tail straight to its channel
  for (genvar channel = 0; channel < NUM_SCAN_OUT; channel++) begin : g_bypass
    if (channel < NUM_PATH) begin : g_path
      localparam int TAIL = channel + NUM_PATH * ((NUM_CHAIN - 1 - channel) / NUM_PATH);
      assign bypass_out[channel] = chain_so[TAIL];
    end else begin : g_unused
      assign bypass_out[channel] = 1'b0;
    end
  end

  // Register the scan-out channels
  always_comb begin
    case (codec.mode)
      MODE_COMPRESSION: scan_out_next = compacted;
      MODE_BYPASS: scan_out_next = bypass_out;
      default: scan_out_next = '0;
    endcase
  end

  always_ff @(posedge codec_clk) begin
    if (!codec_rst_n) begin
      scan_out_q <= '0;
    end else begin
      scan_out_q <= scan_out_next;
    end
  end

  assign scan_out = scan_out_q;

  // Clear and step the MISR
  always_ff @(posedge codec_clk) begin
    if (!codec_rst_n) begin
      misr <= '0;
    end else if (codec.misr_clear) begin
      misr <= '0;
    end else if (codec.misr_enable && codec.lbist_shift) begin
      misr <= misr_step(misr, misr_in);
    end
  end

  assign codec.misr = misr;

endmodule
