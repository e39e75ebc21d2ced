`verilator_config
// Logic BIST lint waivers, each with its reason

// Package constants serve every unit, the register header and the checkers, so each unit reads
// only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/lbist/rl_lbist_pkg.sv"
