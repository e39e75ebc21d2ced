// Command executor to repair unit

interface rl_repair_if #(
    parameter int NUM_MEM = rl_pkg::DEFAULT_NUM_MEM
);
  import rl_pkg::*;

  // Commands
  logic fuse_load;
  logic apply;
  logic merge;
  logic abort;
  logic done;
  status_e status;
  logic busy;

  // Readout
  logic [MEM_ID_W-1:0] repair_select;
  repair_t repair_word;
  spare_flags_t defect_flags;
  logic fuse_valid;
  logic [FUSE_ADDR_W-1:0] image_index;
  logic [FUSE_DATA_W-1:0] image_data;
  logic [FUSE_ADDR_W-1:0] image_length;

  modport access (
      output fuse_load, apply, merge, abort, repair_select, image_index,
      input done, status, busy, repair_word, defect_flags, fuse_valid, image_data, image_length
  );
  modport repair(
      input fuse_load, apply, merge, abort, repair_select, image_index,
      output done, status, busy, repair_word, defect_flags, fuse_valid, image_data, image_length
  );
endinterface
