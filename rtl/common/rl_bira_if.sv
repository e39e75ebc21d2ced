// Scheduler and repair to redundancy analysis

interface rl_bira_if #(
    parameter int NUM_MEM = rl_pkg::DEFAULT_NUM_MEM
);
  import rl_pkg::*;

  // Run and group boundaries from rl_sched. The end lanes are the lanes of the ended group
  // whose analysis finishes.
  logic run_start;
  logic [NUM_MEM-1:0] run_lanes;
  logic group_end;
  logic [NUM_MEM-1:0] end_lanes;
  logic busy;

  // Spares in use and defective-spare flags at run start, from rl_repair
  repair_t [NUM_MEM-1:0] in_use;
  spare_flags_t [NUM_MEM-1:0] in_defect;

  // Spares the analysis holds defective
  spare_flags_t [NUM_MEM-1:0] defective;

  // Analysis results
  repair_t [NUM_MEM-1:0] allocation;
  logic [NUM_MEM-1:0] analyzed;
  logic [NUM_MEM-1:0] repairable;

  modport sched(output run_start, run_lanes, group_end, end_lanes, input busy);
  modport bira(
      input run_start, run_lanes, group_end, end_lanes, in_use, in_defect,
      output busy, allocation, analyzed, repairable, defective
  );
  modport repair(output in_use, in_defect, input allocation, analyzed, repairable, defective);
  modport verdict(input run_start, run_lanes, analyzed, repairable);
endinterface
