`verilator_config
// Logic BIST lint waivers, each with its reason

// Package constants serve every unit, the register header and the checkers, so each unit reads
// only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/lbist/rl_lbist_pkg.sv"

// The name abort is a C++ library word only, and Verilator prefixes generated names
lint_off -rule SYMRSVDWORD -file "*rtl/lbist/rl_lbist_cmd_if.sv" -match "*abort*"

// The core reset is synchronous in clk and also asserts, without a clock, the reset
// synchronizers of the codec clock, tck and every dom_clk, whose clocks may be stopped
lint_off -rule SYNCASYNCNET -file "*rtl/lbist/rl_lbist_top.sv" -match "*'rst_n'*"

// A reset synchronizer shifts its stages as data, and its last stage is the released reset
// that the stopped-clock domains take asynchronously
lint_off -rule SYNCASYNCNET -file "*rtl/common/rl_reset_sync.sv" -match "*'*.stage'*"
