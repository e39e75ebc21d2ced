rtl/lbist/rl_lbist_pkg.sv
rtl/lbist/rl_lbist_ps_pkg.sv
rtl/lbist/rl_lbist_cmd_if.sv
rtl/lbist/rl_lbist_codec_if.sv
rtl/lbist/rl_lbist_tester_if.sv
rtl/lbist/rl_lbist_occ_if.sv
rtl/common/rl_sync.sv
rtl/common/rl_reset_sync.sv
rtl/common/rl_sync_areset.sv
rtl/common/rl_clock_gate.sv
rtl/common/rl_clock_or.sv
rtl/common/rl_clock_mux.sv
rtl/lbist/rl_lbist_apb.sv
rtl/lbist/rl_lbist_regs.sv
rtl/lbist/rl_lbist_tdr.sv
rtl/lbist/rl_lbist_access.sv
rtl/lbist/rl_lbist_codec_clock.sv
rtl/lbist/rl_lbist_capture.sv
rtl/lbist/rl_lbist_watchdog.sv
rtl/lbist/rl_lbist_ctrl.sv
rtl/lbist/rl_lbist_prpg.sv
rtl/lbist/rl_lbist_compact.sv
rtl/lbist/rl_lbist_occ.sv
rtl/lbist/rl_lbist_top.sv
