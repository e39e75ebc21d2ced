rtl/lbist/checkers/rl_lbist_access_checker.sv
rtl/lbist/checkers/rl_lbist_tdr_checker.sv
rtl/lbist/checkers/rl_lbist_prpg_checker.sv
rtl/lbist/checkers/rl_lbist_compact_checker.sv
rtl/lbist/checkers/rl_lbist_ctrl_checker.sv
rtl/lbist/checkers/rl_lbist_occ_checker.sv
