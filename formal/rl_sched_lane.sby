# Lane address counters: every step lands on its address in the element order, masked
# steps and bit positions make no access

[tasks]
d4_mux2
d3_mux1
d6_mux2
d8_mux4
d4_mux4
serial_d3_w2
serial_d4_w3_mux2
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 20

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
d4_mux2: read_slang -G DEPTH=4 -G MUX_LOG2=1 --top rl_sched_lane_formal rl_pkg.sv rl_sched_lane.sv rl_sched_lane_formal.sv
d3_mux1: read_slang -G DEPTH=3 -G MUX_LOG2=0 --top rl_sched_lane_formal rl_pkg.sv rl_sched_lane.sv rl_sched_lane_formal.sv
d6_mux2: read_slang -G DEPTH=6 -G MUX_LOG2=1 --top rl_sched_lane_formal rl_pkg.sv rl_sched_lane.sv rl_sched_lane_formal.sv
d8_mux4: read_slang -G DEPTH=8 -G MUX_LOG2=2 --top rl_sched_lane_formal rl_pkg.sv rl_sched_lane.sv rl_sched_lane_formal.sv
d4_mux4: read_slang -G DEPTH=4 -G MUX_LOG2=2 --top rl_sched_lane_formal rl_pkg.sv rl_sched_lane.sv rl_sched_lane_formal.sv
serial_d3_w2: read_slang -G DEPTH=3 -G MUX_LOG2=0 -G SERIAL=1 -G WIDTH=2 --top rl_sched_lane_formal rl_pkg.sv rl_sched_lane.sv rl_sched_lane_formal.sv
serial_d4_w3_mux2: read_slang -G DEPTH=4 -G MUX_LOG2=1 -G SERIAL=1 -G WIDTH=3 --top rl_sched_lane_formal rl_pkg.sv rl_sched_lane.sv rl_sched_lane_formal.sv
cover: read_slang -G DEPTH=4 -G MUX_LOG2=1 -G SERIAL=1 -G WIDTH=2 --top rl_sched_lane_formal rl_pkg.sv rl_sched_lane.sv rl_sched_lane_formal.sv
prep -top rl_sched_lane_formal

[files]
../rtl/common/rl_pkg.sv
../rtl/sched/rl_sched_lane.sv
rl_sched_lane_formal.sv
