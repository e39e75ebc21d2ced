// Group admission cover points

module tb_cover_admit
  import rl_pkg::*;
#(
    parameter int NUM_SLOT = DEFAULT_NUM_SLOT
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_GROUP-1:0] pending,
    input logic [NUM_GROUP-1:0] fit,
    input logic stale,
    input logic [BUDGET_W-1:0] tokens_in_use,
    input logic admit_valid,
    input logic [NUM_SLOT-1:0] admit_slot,
    input logic [NUM_SLOT-1:0] slot_free
);

  // Slot taken by each admitted group
  covergroup cg_admit_slot with function sample (int slot);
    cp_slot: coverpoint slot {bins slot[] = {[0 : NUM_SLOT - 1]};}
  endgroup

  cg_admit_slot admit_slot_cover = new();

  always @(posedge clk) begin
    if (rst_n && admit_valid) begin
      for (int slot = 0; slot < NUM_SLOT; slot++) begin
        if (admit_slot[slot]) begin
          admit_slot_cover.sample(slot);
        end
      end
    end
  end

  // Pending groups waiting for power tokens, and every slot running at once
  c_group_waits_for_tokens :
  cover property (@(posedge clk) disable iff (!rst_n)
      !stale && pending != '0 && fit == '0 && tokens_in_use != '0);
  c_all_slots_running :
  cover property (@(posedge clk) disable iff (!rst_n) slot_free == '0);

endmodule
