`verilator_config
// Register header testbench waivers

// Header constants are 64 bits wide and are compared with fields of their own widths on purpose
lint_off -rule WIDTHEXPAND -file "*/dv/unit/regs/*"
lint_off -rule WIDTHTRUNC -file "*/dv/unit/regs/*"

// TCK and core half periods are run-time variables, never zero
lint_off -rule ZERODLY -file "*/dv/tb/*"
lint_off -rule ZERODLY -file "*/dv/unit/regs/*"
