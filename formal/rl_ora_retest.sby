# Lane queue of one comparator lane with retest on: every failing read is held for its
# retests, merges each of them, leaves its holder once with its class fields intact, and
# nothing is pushed into a full queue or result store under the scheduler's hold latency

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top rl_ora_retest_formal rl_pkg.sv rl_ora_pkg.sv rl_ora_lane.sv rl_ora_retest_formal.sv
prep -top rl_ora_retest_formal

[files]
../rtl/common/rl_pkg.sv
../rtl/ora/rl_ora_pkg.sv
../rtl/ora/rl_ora_lane.sv
rl_ora_retest_formal.sv
