rtl/lbist/checkers/rl_lbist_ctrl_checker.sv
rtl/lbist/checkers/rl_lbist_occ_checker.sv
