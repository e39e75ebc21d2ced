-f rtl/rl_lbist_files.f
