# APB transfers end within 6 cycles and malformed commands are rejected, by k-induction

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D RL_NO_TAP --top rl_reject_formal rl_pkg.sv rl_ucode_if.sv rl_run_if.sv rl_log_if.sv rl_repair_if.sv rl_fifo.sv rl_apb_slave.sv rl_regfile.sv rl_lane_table.sv rl_ucode_store.sv rl_cmd_check.sv rl_cmd_exec.sv rl_access.sv rl_reject_formal.sv
prep -top rl_reject_formal

[files]
../rtl/common/rl_pkg.sv
../rtl/common/rl_ucode_if.sv
../rtl/common/rl_run_if.sv
../rtl/common/rl_log_if.sv
../rtl/common/rl_repair_if.sv
../rtl/common/rl_fifo.sv
../rtl/access/rl_apb_slave.sv
../rtl/access/rl_regfile.sv
../rtl/access/rl_lane_table.sv
../rtl/access/rl_ucode_store.sv
../rtl/access/rl_cmd_check.sv
../rtl/access/rl_cmd_exec.sv
../rtl/access/rl_access.sv
rl_reject_formal.sv
