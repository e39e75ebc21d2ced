# Lane queue of one comparator lane with retest on: every failing read takes an entry, counts
# each of its retests there, is complete once with its class fields intact, and no read finds
# the queue full under the sequencer's hold latency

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
read_slang --top rl_ora_retest_formal rl_pkg.sv rl_ora_pkg.sv rl_ora_locate.sv rl_ora_compare.sv rl_ora_store.sv rl_ora_lane.sv rl_ora_retest_formal.sv
prep -top rl_ora_retest_formal

[files]
../rtl/common/rl_pkg.sv
../rtl/ora/rl_ora_pkg.sv
../rtl/ora/rl_ora_locate.sv
../rtl/ora/rl_ora_compare.sv
../rtl/ora/rl_ora_store.sv
../rtl/ora/rl_ora_lane.sv
rl_ora_retest_formal.sv
