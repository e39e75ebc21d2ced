// PRPG and shift gate assertions

module rl_lbist_prpg_checker
  import rl_lbist_pkg::*;
#(
    parameter int NUM_CHAIN   = DEFAULT_NUM_CHAIN,
    parameter int NUM_SCAN_IN = DEFAULT_NUM_SCAN_IN
) (
    input logic codec_clk,
    input logic codec_rst_n,

    // Controller side
    input mode_e               mode,
    input logic  [SHIFT_W-1:0] shift_len,
    input logic                pattern_mask_en,
    input logic                prpg_load,
    input logic                lbist_shift,
    input logic                permit,

    // Tester and unit state
    input logic                                scan_en,
    input tester_part_e                        part,
    input logic         [          PRPG_W-1:0] prpg,
    input logic                                shift_gate_en,
    input logic                                preamble_load,
    input logic         [PREAMBLE_INDEX_W-1:0] preamble_index
);

  localparam int INIT_LEN = ceil_div(PRPG_W, NUM_SCAN_IN);
  localparam int PREAMBLE_LEN = ceil_div(NUM_CHAIN, NUM_SCAN_IN);
  localparam int EDGE_W = SHIFT_W + 1;

  logic seeded;
  logic compression;
  logic [EDGE_W-1:0] lead_edges;
  logic [EDGE_W-1:0] phase_edges;
  logic [EDGE_W-1:0] phase_edge;

  assign compression = mode == MODE_COMPRESSION;

  // Track a seed load in this LBIST run
  always_ff @(posedge codec_clk) begin
    if (!codec_rst_n || mode != MODE_LBIST) begin
      seeded <= 1'b0;
    end else if (prpg_load) begin
      seeded <= 1'b1;
    end
  end

  // Count the edges of a compression shift phase on their own
  assign lead_edges  = EDGE_W'(INIT_LEN) + (pattern_mask_en ? EDGE_W'(PREAMBLE_LEN) : '0);
  assign phase_edges = lead_edges + EDGE_W'(shift_len);

  always_ff @(posedge codec_clk) begin
    if (!codec_rst_n || !compression || !scan_en) begin
      phase_edge <= '0;
    end else if (phase_edge == phase_edges - EDGE_W'(1)) begin
      phase_edge <= '0;
    end else begin
      phase_edge <= phase_edge + EDGE_W'(1);
    end
  end

  // Keep a seeded PRPG out of the all-zero state
  prpg_nonzero :
  assert property (@(posedge codec_clk) disable iff (!codec_rst_n) seeded |-> prpg != '0);

  lbist_shift_in_lbist :
  assert property (@(posedge codec_clk) disable iff (!codec_rst_n)
      lbist_shift |-> mode == MODE_LBIST);

  // No chain shift in the preamble or the initialization
  gate_closed_before_shift :
  assert property (@(posedge codec_clk) disable iff (!codec_rst_n)
      compression && phase_edge < lead_edges |-> !shift_gate_en);

  gate_open_in_shift :
  assert property (@(posedge codec_clk) disable iff (!codec_rst_n)
      compression && scan_en && permit && phase_edge >= lead_edges |-> shift_gate_en);

  gate_only_in_shift_part :
  assert property (@(posedge codec_clk) disable iff (!codec_rst_n)
      compression && part != PART_SHIFT |-> !shift_gate_en);

  // The gate needs the permit and a test mode
  gate_needs_permit :
  assert property (@(posedge codec_clk) disable iff (!codec_rst_n) !permit |-> !shift_gate_en);

  gate_closed_in_idle :
  assert property (@(posedge codec_clk) disable iff (!codec_rst_n)
      mode == MODE_IDLE |-> !shift_gate_en);

  // Preamble rows stay inside the mask
  preamble_row_in_range :
  assert property (@(posedge codec_clk) disable iff (!codec_rst_n)
      preamble_load |-> pattern_mask_en && int'(preamble_index) < PREAMBLE_LEN);

endmodule

bind rl_lbist_prpg rl_lbist_prpg_checker #(
    .NUM_CHAIN  (NUM_CHAIN),
    .NUM_SCAN_IN(NUM_SCAN_IN)
) u_prpg_checker (
    .codec_clk(codec_clk),
    .codec_rst_n(codec_rst_n),
    .mode(codec.mode),
    .shift_len(codec.shift_len),
    .pattern_mask_en(codec.pattern_mask_en),
    .prpg_load(codec.prpg_load),
    .lbist_shift(codec.lbist_shift),
    .permit(codec.permit),
    .scan_en(scan_en),
    .part(part),
    .prpg(prpg),
    .shift_gate_en(shift_gate_en),
    .preamble_load(tester.preamble_load),
    .preamble_index(tester.preamble_index)
);
