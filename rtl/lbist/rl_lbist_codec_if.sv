// Controller to codec: mode, LBIST strobes, permit and MISR

interface rl_lbist_codec_if #(
    parameter int NUM_CHAIN = rl_lbist_pkg::DEFAULT_NUM_CHAIN
);
  import rl_lbist_pkg::*;

  // Session mode and configuration, static during a session
  mode_e mode;
  logic [SHIFT_W-1:0] shift_len;
  logic pattern_mask_en;
  logic [NUM_CHAIN-1:0] chain_mask;
  logic [PRPG_W-1:0] seed;

  // LBIST strobes, synchronous to the codec clock while it is clk
  logic prpg_load;
  logic lbist_shift;
  logic misr_clear;
  logic misr_enable;

  // Shift permit, a clk level used without a codec clock edge
  logic permit;

  // Signature, read by the controller and the access
  logic [MISR_W-1:0] misr;

  modport ctrl(
      output mode, shift_len, pattern_mask_en, chain_mask, seed, prpg_load,
               lbist_shift, misr_clear, misr_enable, permit,
      input misr
  );
  modport prpg(input mode, shift_len, pattern_mask_en, seed, prpg_load, lbist_shift, permit);
  modport compact(
      input mode, pattern_mask_en, chain_mask, misr_clear, misr_enable, lbist_shift,
      output misr
  );
endinterface
