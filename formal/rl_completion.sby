# Bounded completion of accepted commands, unbounded proof by k-induction

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top rl_completion_formal rl_pkg.sv rl_fifo.sv rl_cmd_exec.sv rl_completion_formal.sv
prep -top rl_completion_formal

[files]
../rtl/common/rl_pkg.sv
../rtl/common/rl_fifo.sv
../rtl/access/rl_cmd_exec.sv
rl_completion_formal.sv
