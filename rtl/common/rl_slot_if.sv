// Scheduler to sequencer slots

interface rl_slot_if #(
    parameter int NUM_SLOT = rl_pkg::DEFAULT_NUM_SLOT
);
  import rl_pkg::*;

  // Slot control
  logic [NUM_SLOT-1:0] start;
  slot_cfg_t [NUM_SLOT-1:0] cfg;
  logic [NUM_SLOT-1:0] stop;
  logic [NUM_SLOT-1:0] hold;
  logic [NUM_SLOT-1:0] lane_hold;
  logic [PAUSE_W-1:0] pause_cycles;

  // Read result for the retest interlock
  logic [NUM_SLOT-1:0] result_valid;
  logic [NUM_SLOT-1:0] result_fail;

  // Operations and slot state
  slot_op_t [NUM_SLOT-1:0] op;
  logic [NUM_SLOT-1:0] busy;
  logic [NUM_SLOT-1:0] done;

  modport sched(
      output start, cfg, stop, hold, lane_hold, pause_cycles, result_valid, result_fail,
      input op, busy, done
  );
  modport seq(
      input start, cfg, stop, hold, lane_hold, pause_cycles, result_valid, result_fail,
      output op, busy, done
  );
  modport monitor(input start, cfg, stop, op, busy, done);
endinterface
