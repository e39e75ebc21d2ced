// Sequencer slot with flat ports

module rl_seq_equiv
  import rl_pkg::*;
#(
    parameter int UCODE_DEPTH = DEFAULT_UCODE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Slot control
    input logic start,
    input slot_cfg_t cfg,
    input logic stop,
    input logic hold,
    input logic lane_hold,
    input logic [PAUSE_W-1:0] pause_cycles,
    input logic result_valid,
    input logic result_fail,

    // Microcode store
    input element_t [UCODE_DEPTH-1:0] element,
    input logic [UCODE_DEPTH-1:0] legal,
    input logic [ELEM_W:0] length,
    input logic [ELEM_W-1:0] last_read,

    // Slot outputs
    output slot_op_t op,
    output logic busy,
    output logic done
);

  rl_slot_if #(.NUM_SLOT(1)) slots ();
  rl_ucode_if #(.UCODE_DEPTH(UCODE_DEPTH)) ucode ();

  // Drive the slot and microcode interfaces
  assign slots.start[0] = start;
  assign slots.cfg[0] = cfg;
  assign slots.stop[0] = stop;
  assign slots.hold[0] = hold;
  assign slots.lane_hold[0] = lane_hold;
  assign slots.pause_cycles = pause_cycles;
  assign slots.result_valid[0] = result_valid;
  assign slots.result_fail[0] = result_fail;
  assign ucode.element = element;
  assign ucode.legal = legal;
  assign ucode.length = length;
  assign ucode.last_read = last_read;

  rl_seq #(
      .SLOT(0),
      .NUM_SLOT(1),
      .UCODE_DEPTH(UCODE_DEPTH)
  ) u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .slots(slots.seq),
      .ucode(ucode.fetch)
  );

  // Read back the slot outputs
  assign op   = slots.op[0];
  assign busy = slots.busy[0];
  assign done = slots.done[0];

endmodule
