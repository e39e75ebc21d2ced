# Scheduler with two slots and three lanes
#
# budget: running cost never above the budget, abort and group end included, by k-induction
# visits_lane0 to visits_lane2: exactly-once visits per element across groups, aborts and
# masking, bounded, one task per lane so that each solves the cone of its own lane

[tasks]
budget
visits_lane0 visits
visits_lane1 visits
visits_lane2 visits

[options]
budget: mode prove
budget: depth 14
visits: mode bmc
visits: depth 30

[engines]
budget: smtbmc yices
visits: abc dc2; scorr; dc2; bmc3

[script]
budget: read_slang --top rl_sched_formal rl_pkg.sv rl_run_if.sv rl_slot_if.sv rl_collar_if.sv rl_result_if.sv rl_bira_if.sv rl_sched_lane.sv rl_sched_slot.sv rl_sched_admit.sv rl_sched.sv rl_sched_formal.sv
visits_lane0: read_slang -D RL_FORMAL_VISITS -G CHECKED_LANE=0 --top rl_sched_formal rl_pkg.sv rl_run_if.sv rl_slot_if.sv rl_collar_if.sv rl_result_if.sv rl_bira_if.sv rl_sched_lane.sv rl_sched_slot.sv rl_sched_admit.sv rl_sched.sv rl_sched_formal.sv
visits_lane1: read_slang -D RL_FORMAL_VISITS -G CHECKED_LANE=1 --top rl_sched_formal rl_pkg.sv rl_run_if.sv rl_slot_if.sv rl_collar_if.sv rl_result_if.sv rl_bira_if.sv rl_sched_lane.sv rl_sched_slot.sv rl_sched_admit.sv rl_sched.sv rl_sched_formal.sv
visits_lane2: read_slang -D RL_FORMAL_VISITS -G CHECKED_LANE=2 --top rl_sched_formal rl_pkg.sv rl_run_if.sv rl_slot_if.sv rl_collar_if.sv rl_result_if.sv rl_bira_if.sv rl_sched_lane.sv rl_sched_slot.sv rl_sched_admit.sv rl_sched.sv rl_sched_formal.sv
prep -top rl_sched_formal

[files]
../rtl/common/rl_pkg.sv
../rtl/common/rl_run_if.sv
../rtl/common/rl_slot_if.sv
../rtl/common/rl_collar_if.sv
../rtl/common/rl_result_if.sv
../rtl/common/rl_bira_if.sv
../rtl/sched/rl_sched_lane.sv
../rtl/sched/rl_sched_slot.sv
../rtl/sched/rl_sched_admit.sv
../rtl/sched/rl_sched.sv
rl_sched_formal.sv
