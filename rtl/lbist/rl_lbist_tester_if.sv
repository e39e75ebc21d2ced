// PRPG phase counter to compactor, codec clock

interface rl_lbist_tester_if;
  import rl_lbist_pkg::*;

  // This edge loads per-pattern mask row preamble_index from the channels
  logic preamble_load;
  logic [PREAMBLE_INDEX_W-1:0] preamble_index;

  modport prpg(output preamble_load, preamble_index);
  modport compact(input preamble_load, preamble_index);
endinterface
