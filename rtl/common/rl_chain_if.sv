// Soft-repair chain, one link

interface rl_chain_if;
  logic shift;
  logic update;
  logic capture;
  logic chain_in;
  logic chain_out;

  modport repair(output shift, update, capture, chain_in, input chain_out);
  modport collar(input shift, update, capture, chain_in, output chain_out);
endinterface
