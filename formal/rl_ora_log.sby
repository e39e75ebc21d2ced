# Fail log at FIFO_DEPTH 4: invariants by induction, conservation to a bounded depth
#
# prove: unique keys, occupancy, update-stage match, drop and observation counts, all depths
# bmc: conservation of observations per key, 11 cycles after reset (the invariants above
#      are left out, because the prove task holds them at every depth)
# cover: drop on full, saturation, merge into a popped head, forwarded append, hold expiry

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 16

[engines]
~bmc: smtbmc yices
bmc: smtbmc bitwuzla

[script]
prove: read_slang -D RL_LOG_INVARIANTS_ONLY rl_pkg.sv rl_ora_log.sv rl_ora_log_formal.sv --top rl_ora_log_formal
bmc: read_slang -D RL_LOG_CONSERVATION_ONLY rl_pkg.sv rl_ora_log.sv rl_ora_log_formal.sv --top rl_ora_log_formal
cover: read_slang rl_pkg.sv rl_ora_log.sv rl_ora_log_formal.sv --top rl_ora_log_formal
prep -top rl_ora_log_formal

[files]
../rtl/common/rl_pkg.sv
../rtl/ora/rl_ora_log.sv
rl_ora_log_formal.sv
