# Lane queue of one comparator lane with retest off: every failing read enters the queue
# once, none finds it full under the scheduler's hold latency, and each leaves in order intact

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top rl_ora_queue_formal rl_pkg.sv rl_ora_pkg.sv rl_ora_locate.sv rl_ora_compare.sv rl_ora_store.sv rl_ora_lane.sv rl_ora_queue_formal.sv
prep -top rl_ora_queue_formal

[files]
../rtl/common/rl_pkg.sv
../rtl/ora/rl_ora_pkg.sv
../rtl/ora/rl_ora_locate.sv
../rtl/ora/rl_ora_compare.sv
../rtl/ora/rl_ora_store.sv
../rtl/ora/rl_ora_lane.sv
rl_ora_queue_formal.sv
