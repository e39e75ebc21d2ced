rtl/checkers/rl_access_checker.sv
rtl/checkers/rl_bira_checker.sv
rtl/checkers/rl_collar_checker.sv
rtl/checkers/rl_ora_checker.sv
rtl/checkers/rl_ora_log_checker.sv
rtl/checkers/rl_repair_checker.sv
rtl/checkers/rl_sched_checker.sv
rtl/checkers/rl_sched_slot_checker.sv
rtl/checkers/rl_seq_checker.sv
rtl/checkers/rl_tap_checker.sv
