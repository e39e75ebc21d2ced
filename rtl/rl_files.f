rtl/common/rl_pkg.sv
rtl/bira/rl_bira_pkg.sv
rtl/ora/rl_ora_pkg.sv
rtl/common/rl_ucode_if.sv
rtl/common/rl_run_if.sv
rtl/common/rl_slot_if.sv
rtl/common/rl_collar_if.sv
rtl/common/rl_result_if.sv
rtl/common/rl_log_if.sv
rtl/common/rl_event_if.sv
rtl/common/rl_bira_if.sv
rtl/common/rl_repair_if.sv
rtl/common/rl_chain_if.sv
rtl/common/rl_fifo.sv
rtl/common/rl_sync.sv
rtl/common/rl_reset_sync.sv
rtl/access/rl_apb_slave.sv
rtl/access/rl_regfile.sv
rtl/access/rl_lane_table.sv
rtl/access/rl_ucode_store.sv
rtl/access/rl_cmd_check.sv
rtl/access/rl_cmd_exec.sv
rtl/access/rl_tap_ctrl.sv
rtl/access/rl_tap_dr.sv
rtl/access/rl_tap_cdc.sv
rtl/access/rl_tap.sv
rtl/access/rl_access.sv
rtl/seq/rl_seq_rom.sv
rtl/seq/rl_seq.sv
rtl/sched/rl_sched_admit.sv
rtl/sched/rl_sched_lane.sv
rtl/sched/rl_sched_slot.sv
rtl/sched/rl_sched.sv
rtl/collar/rl_collar_serial.sv
rtl/collar/rl_collar_repair.sv
rtl/collar/rl_collar.sv
rtl/ora/rl_ora_locate.sv
rtl/ora/rl_ora_compare.sv
rtl/ora/rl_ora_store.sv
rtl/ora/rl_ora_lane.sv
rtl/ora/rl_ora_arb.sv
rtl/ora/rl_ora_log.sv
rtl/ora/rl_ora.sv
rtl/bira/rl_bira_update.sv
rtl/bira/rl_bira_pivot.sv
rtl/bira/rl_bira.sv
rtl/bira/rl_verdict.sv
rtl/repair/rl_crc32.sv
rtl/repair/rl_repair_fuse.sv
rtl/repair/rl_repair_image.sv
rtl/repair/rl_repair_chain.sv
rtl/repair/rl_repair.sv
rtl/top/rl_top.sv
