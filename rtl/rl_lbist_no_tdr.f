+define+RL_LBIST_NO_TDR
-f rtl/rl_lbist_files.f
