// Access to controller: commands, configuration and status

interface rl_lbist_cmd_if #(
    parameter int NUM_CHAIN = rl_lbist_pkg::DEFAULT_NUM_CHAIN
);
  import rl_lbist_pkg::*;

  // Accepted command, one cycle, at the edge that ends its access
  logic cmd_valid;
  opcode_e cmd_opcode;

  // Power-on program that failed a check: post ERROR
  logic cmd_error;

  // Accepted ABORT and CLEAR_STATUS, one cycle each
  logic abort;
  logic clear_status;

  // Configuration registers, static while locked
  lbist_cfg_t cfg;
  logic [NUM_CHAIN-1:0] chain_mask;

  // Session status and signature
  lbist_status_t status;
  logic [MISR_W-1:0] misr;

  // Completion posting this cycle, so that it lands with RESULT at the same edge
  logic complete;
  logic complete_pass;

  modport access (
      output cmd_valid, cmd_opcode, cmd_error, abort, clear_status, cfg, chain_mask,
      input status, complete, complete_pass, misr
  );
  modport ctrl(
      input cmd_valid, cmd_opcode, cmd_error, abort, clear_status, cfg, chain_mask,
      output status, complete, complete_pass, misr
  );
endinterface
