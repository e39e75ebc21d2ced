`verilator_config
// Testbench waivers

// Tests mix int counters with register fields and enum codes on purpose
lint_off -rule WIDTHEXPAND -file "*dv/lbist/tests/*"
lint_off -rule WIDTHTRUNC -file "*dv/lbist/tests/*"
lint_off -rule WIDTHEXPAND -file "*dv/lbist/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/lbist/tb/*"

// Clock periods are run-time variables, never zero
lint_off -rule ZERODLY -file "*dv/lbist/tb/*"
lint_off -rule ZERODLY -file "*dv/lbist/unit/*"
