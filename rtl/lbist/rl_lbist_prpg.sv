// PRPG, decompressor and phase shifter

module rl_lbist_prpg
  import rl_lbist_pkg::*;
  import rl_lbist_ps_pkg::*;
#(
    parameter int NUM_CHAIN = DEFAULT_NUM_CHAIN,
    parameter int NUM_SCAN_IN = DEFAULT_NUM_SCAN_IN,
    parameter int NUM_SCAN_OUT = DEFAULT_NUM_SCAN_OUT
) (
    input logic codec_clk,
    input logic codec_rst_n,

    // Tester
    input logic                   scan_en,
    input logic [NUM_SCAN_IN-1:0] scan_in,

    // Core chains
    input  logic [NUM_CHAIN-1:0] chain_so,
    output logic [NUM_CHAIN-1:0] chain_si,

    // Shift gate enable of every OCC
    output logic shift_gate_en,

    rl_lbist_codec_if.prpg  codec,
    rl_lbist_tester_if.prpg tester
);

  localparam int INIT_LEN = ceil_div(PRPG_W, NUM_SCAN_IN);
  localparam int PREAMBLE_LEN = ceil_div(NUM_CHAIN, NUM_SCAN_IN);
  localparam int IO_PATH = NUM_SCAN_IN < NUM_SCAN_OUT ? NUM_SCAN_IN : NUM_SCAN_OUT;
  localparam int NUM_PATH = IO_PATH < NUM_CHAIN ? IO_PATH : NUM_CHAIN;
  localparam int COUNT_W = SHIFT_W;

  // PRPG bit that one channel feeds
  function automatic logic [PRPG_W-1:0] inject_mask(input int channel);
    return PRPG_W'(1) << inject_position(channel, NUM_SCAN_IN);
  endfunction

  logic lbist;
  logic compression;
  logic bypass;
  logic tester_edge;
  tester_part_e start_part;
  tester_part_e part;
  tester_part_e part_next;
  logic [COUNT_W-1:0] part_count;
  logic [COUNT_W-1:0] part_limit;
  logic [COUNT_W-1:0] count_next;
  logic part_last;
  logic init_first;
  logic shift_enable;
  logic [PRPG_W-1:0] prpg;
  logic [PRPG_W-1:0] inject;
  logic [NUM_CHAIN-1:0] shifted_si;
  logic [NUM_CHAIN-1:0] bypass_si;

  assign lbist = codec.mode == MODE_LBIST;
  assign compression = codec.mode == MODE_COMPRESSION;
  assign bypass = codec.mode == MODE_BYPASS;
  assign tester_edge = compression && scan_en;

  // Select the part limit and the part after it
  assign start_part = codec.pattern_mask_en ? PART_PREAMBLE : PART_INIT;

  always_comb begin
    case (part)
      PART_PREAMBLE: begin
        part_limit = COUNT_W'(PREAMBLE_LEN);
        part_next  = PART_INIT;
      end
      PART_INIT: begin
        part_limit = COUNT_W'(INIT_LEN);
        part_next  = PART_SHIFT;
      end
      default: begin
        part_limit = codec.shift_len;
        part_next  = start_part;
      end
    endcase
  end

  assign count_next = part_count + COUNT_W'(1);
  assign part_last  = count_next == part_limit;
  assign init_first = part == PART_INIT && part_count == '0;

  // Count the edges of a tester shift phase
  always_ff @(posedge codec_clk) begin
    if (!codec_rst_n || !tester_edge) begin
      part <= start_part;
      part_count <= '0;
    end else if (part_last) begin
      part <= part_next;
      part_count <= '0;
    end else begin
      part_count <= count_next;
    end
  end

  // Form the injection vector
  always_comb begin
    inject = '0;
    for (int channel = 0; channel < NUM_SCAN_IN; channel++) begin
      inject ^= {PRPG_W{scan_in[channel]}} & inject_mask(channel);
    end
  end

  // Load, step and inject
  always_ff @(posedge codec_clk) begin
    if (!codec_rst_n) begin
      prpg <= '0;
    end else if (codec.prpg_load) begin
      prpg <= codec.seed;
    end else if (lbist && codec.lbist_shift) begin
      prpg <= prpg_step(prpg);
    end else if (tester_edge && init_first) begin
      prpg <= inject;
    end else if (tester_edge && part != PART_PREAMBLE) begin
      prpg <= prpg_step(prpg) ^ inject;
    end
  end

  // Feed each chain from the phase shifter or its bypass path
  for (genvar chain = 0; chain < NUM_CHAIN; chain++) begin : g_chain
    localparam ps_taps_t TAPS = PS_TABLE[chain];

    assign shifted_si[chain] = prpg[TAPS[0]] ^ prpg[TAPS[1]] ^ prpg[TAPS[2]];

    if (chain < NUM_PATH) begin : g_head
      assign bypass_si[chain] = scan_in[chain];
    end else begin : g_link
      assign bypass_si[chain] = chain_so[chain-NUM_PATH];
    end
  end

  assign chain_si = bypass ? bypass_si : shifted_si;

  // Leave the path tails to the compactor
  logic unused_tail;
  assign unused_tail = ^chain_so[NUM_CHAIN-1-:NUM_PATH];

  // Open the chain shift gates
  always_comb begin
    case (codec.mode)
      MODE_LBIST: shift_enable = codec.lbist_shift;
      MODE_COMPRESSION: shift_enable = scan_en && part == PART_SHIFT;
      MODE_BYPASS: shift_enable = scan_en;
      default: shift_enable = 1'b0;
    endcase
  end

  // Keep the enable free of flops. The gate latches take it while the codec clock is low,
  // and a register here would move every chain shift one edge late.
  assign shift_gate_en = codec.permit && shift_enable;

  // Load per-pattern mask rows
  assign tester.preamble_load = tester_edge && part == PART_PREAMBLE;
  assign tester.preamble_index = part_count[PREAMBLE_INDEX_W-1:0];

endmodule
