// Microcode store to sequencer slots

interface rl_ucode_if #(
    parameter int UCODE_DEPTH = rl_pkg::DEFAULT_UCODE_DEPTH
);
  import rl_pkg::*;

  element_t [UCODE_DEPTH-1:0] element;
  logic [UCODE_DEPTH-1:0] legal;
  logic [ELEM_W:0] length;
  logic [ELEM_W-1:0] last_read;

  modport store(output element, legal, length, last_read);
  modport fetch(input element, legal, length, last_read);
endinterface
