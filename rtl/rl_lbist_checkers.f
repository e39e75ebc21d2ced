rtl/lbist/checkers/rl_lbist_prpg_checker.sv
rtl/lbist/checkers/rl_lbist_compact_checker.sv
