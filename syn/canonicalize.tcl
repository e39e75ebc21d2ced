# Repair interface drivers in the kept hierarchy

# This yosys-slang gives a module the whole interface signal as an output when it drives only
# some elements of it, and ties the other elements to x. Drop those x drivers before the flow
# flattens or keeps the modules, so each net keeps exactly its real driver.
set before $::env(OBJECTS_DIR)/hierarchy_before.json
set after $::env(OBJECTS_DIR)/hierarchy_after.json

# Write the elaborated modules
yosys proc
memory_collect
write_json $before

# Rewrite the drivers outside Yosys
puts [exec $::env(PYTHON_EXE) [file dirname [info script]]/drop_x_drivers.py $before $after]

# Read the modules back next to the cell library
design -reset
source $::env(SCRIPTS_DIR)/synth_stdcells.tcl
read_json $after
hierarchy -check -top $::env(DESIGN_NAME)
file delete $before $after

# Keep every unit and its lane-sized parts in a hierarchical run, so that the statistics
# give cells per unit and ABC maps one lane at a time instead of all lanes of rl_ora at once
if {$::env(SYNTH_HIERARCHICAL)} {
  foreach unit {rl_access rl_seq rl_sched rl_collar rl_ora rl_bira rl_verdict rl_repair
    rl_ora_lane rl_ora_arb rl_ora_log rl_sched_lane rl_sched_slot rl_sched_admit
    rl_bira_update rl_bira_pivot rl_regfile rl_cmd_exec} {
    setattr -mod -set keep_hierarchy 1 "$unit\$*"
  }
}
