// Command executor to scheduler

interface rl_run_if #(
    parameter int NUM_MEM = rl_pkg::DEFAULT_NUM_MEM
);
  import rl_pkg::*;

  // Run request
  logic start;
  run_args_t args;
  logic abort;
  logic no_read;

  // Run state
  logic busy;
  logic done;

  // Configuration, stable while a command is queued or running
  lane_cfg_t [NUM_MEM-1:0] lane;
  logic [NUM_GROUP-1:0][BUDGET_W-1:0] group_cost;
  logic [BUDGET_W-1:0] budget;
  logic [PAUSE_W-1:0] pause_cycles;

  modport access (
      output start, args, abort, no_read, lane, group_cost, budget, pause_cycles,
      input busy, done
  );
  modport sched(
      input start, args, abort, no_read, lane, group_cost, budget, pause_cycles,
      output busy, done
  );
endinterface
