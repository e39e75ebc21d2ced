// Test framework and dispatch

// Test state
string test_name = "";
int unsigned test_seed = 1;
int unsigned error_count = 0;
string first_error = "";
longint unsigned max_cycles = 3000000;
int unsigned bad_command_worst = 0;

`include "tb_common.svh"
`include "tb_reg_tests.svh"
`include "tb_cmd_tests.svh"
`include "tb_reset_tests.svh"
`include "tb_tap_tests.svh"
`include "model_tests.svh"
`include "tb_serial_tests.svh"
`include "cover_tests.svh"
`include "tb_gap_tests.svh"
`include "tb_control_tests.svh"
`include "tb_repair_tests.svh"
`include "tb_cover2_tests.svh"
`include "tb_model2_tests.svh"
`include "tb_review3_tests.svh"
`include "tb_concurrent_tests.svh"
`include "tb_logacc_tests.svh"
`include "tb_lane_stress_tests.svh"

// Tests that drive the power-on themselves
function automatic bit powers_on_itself(input string name);
  return name == "s6_tck_stopped";
endfunction

function automatic bit directed_test(input string name);
  case (name)
    "reg_reset": return 1'b1;
    "reg_access": return 1'b1;
    "reg_strobe": return 1'b1;
    "reg_pprot": return 1'b1;
    "reg_unmapped": return 1'b1;
    "build_features": return 1'b1;
    "cmd_malformed": return 1'b1;
    "f4_lock": return 1'b1;
    "f7_status_full": return 1'b1;
    "abort_run": return 1'b1;
    "abort_race": return 1'b1;
    "watchdog_timeout": return 1'b1;
    "soft_reset": return 1'b1;
    "fuse_load": return 1'b1;
    "reset_mid_traffic": return 1'b1;
    "f8_holding_registers": return 1'b1;
    "tap_idcode_bypass": return 1'b1;
    "tap_regacc": return 1'b1;
    "tap_reset_run": return 1'b1;
    "tap_reset_handshake": return 1'b1;
    "s6_tck_stopped": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic bit model_test(input string name);
  case (name)
    "march_c_clean": return 1'b1;
    "march_faults": return 1'b1;
    "ucode_orders": return 1'b1;
    "test_time": return 1'b1;
    "f1_readout_timing": return 1'b1;
    "f2_wordline_hold": return 1'b1;
    "f3_depth_mix": return 1'b1;
    "f3_mux_mix": return 1'b1;
    "f5_background_pattern": return 1'b1;
    "f6_merge_pop_race": return 1'b1;
    "f12_stuck_column_overflow": return 1'b1;
    "dr_last_down": return 1'b1;
    "retest_only": return 1'b1;
    "s5_intra_word": return 1'b1;
    "serial_march": return 1'b1;
    "serial_stuck_sweep": return 1'b1;
    "serial_mid_word": return 1'b1;
    "serial_two_faults": return 1'b1;
    "serial_log_volume": return 1'b1;
    "serial_coupling": return 1'b1;
    "serial_intermittent": return 1'b1;
    "serial_same_direction": return 1'b1;
    "serial_column_repair": return 1'b1;
    "serial_parallel_mix": return 1'b1;
    "diagnosis_campaign": return 1'b1;
    "repair_campaign": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// Dispatch with one process per test. Each test then becomes a C++ function of its own,
// which keeps the compile time of the testbench short.
bit dispatch_ready = 1'b0;
bit dispatch_done = 1'b0;

initial begin : run_reg_reset
  wait (dispatch_ready);
  if (test_name == "reg_reset") begin
    test_reg_reset();
    dispatch_done = 1'b1;
  end
end

initial begin : run_reg_access
  wait (dispatch_ready);
  if (test_name == "reg_access") begin
    test_reg_access();
    dispatch_done = 1'b1;
  end
end

initial begin : run_reg_strobe
  wait (dispatch_ready);
  if (test_name == "reg_strobe") begin
    test_reg_strobe();
    dispatch_done = 1'b1;
  end
end

initial begin : run_reg_pprot
  wait (dispatch_ready);
  if (test_name == "reg_pprot") begin
    test_reg_pprot();
    dispatch_done = 1'b1;
  end
end

initial begin : run_reg_unmapped
  wait (dispatch_ready);
  if (test_name == "reg_unmapped") begin
    test_reg_unmapped();
    dispatch_done = 1'b1;
  end
end

initial begin : run_build_features
  wait (dispatch_ready);
  if (test_name == "build_features") begin
    test_build_features();
    dispatch_done = 1'b1;
  end
end

initial begin : run_cmd_malformed
  wait (dispatch_ready);
  if (test_name == "cmd_malformed") begin
    test_cmd_malformed();
    dispatch_done = 1'b1;
  end
end

initial begin : run_f4_lock
  wait (dispatch_ready);
  if (test_name == "f4_lock") begin
    test_f4_lock();
    dispatch_done = 1'b1;
  end
end

initial begin : run_f7_status_full
  wait (dispatch_ready);
  if (test_name == "f7_status_full") begin
    test_f7_status_full();
    dispatch_done = 1'b1;
  end
end

initial begin : run_abort_run
  wait (dispatch_ready);
  if (test_name == "abort_run") begin
    test_abort_run();
    dispatch_done = 1'b1;
  end
end

initial begin : run_abort_race
  wait (dispatch_ready);
  if (test_name == "abort_race") begin
    test_abort_race();
    dispatch_done = 1'b1;
  end
end

initial begin : run_watchdog_timeout
  wait (dispatch_ready);
  if (test_name == "watchdog_timeout") begin
    test_watchdog_timeout();
    dispatch_done = 1'b1;
  end
end

initial begin : run_soft_reset
  wait (dispatch_ready);
  if (test_name == "soft_reset") begin
    test_soft_reset();
    dispatch_done = 1'b1;
  end
end

initial begin : run_fuse_load
  wait (dispatch_ready);
  if (test_name == "fuse_load") begin
    test_fuse_load();
    dispatch_done = 1'b1;
  end
end

initial begin : run_reset_mid_traffic
  wait (dispatch_ready);
  if (test_name == "reset_mid_traffic") begin
    test_reset_mid_traffic();
    dispatch_done = 1'b1;
  end
end

initial begin : run_f8_holding_registers
  wait (dispatch_ready);
  if (test_name == "f8_holding_registers") begin
    test_f8_holding_registers();
    dispatch_done = 1'b1;
  end
end

initial begin : run_tap_idcode_bypass
  wait (dispatch_ready);
  if (test_name == "tap_idcode_bypass") begin
    test_tap_idcode_bypass();
    dispatch_done = 1'b1;
  end
end

initial begin : run_tap_regacc
  wait (dispatch_ready);
  if (test_name == "tap_regacc") begin
    test_tap_regacc();
    dispatch_done = 1'b1;
  end
end

initial begin : run_tap_reset_run
  wait (dispatch_ready);
  if (test_name == "tap_reset_run") begin
    test_tap_reset_run();
    dispatch_done = 1'b1;
  end
end

initial begin : run_tap_reset_handshake
  wait (dispatch_ready);
  if (test_name == "tap_reset_handshake") begin
    test_tap_reset_handshake();
    dispatch_done = 1'b1;
  end
end

initial begin : run_s6_tck_stopped
  wait (dispatch_ready);
  if (test_name == "s6_tck_stopped") begin
    test_s6_tck_stopped();
    dispatch_done = 1'b1;
  end
end

// Model tests, one process each for the same reason
initial begin : run_march_c_clean
  wait (dispatch_ready);
  if (test_name == "march_c_clean") begin
    test_model_march_c_clean();
    dispatch_done = 1'b1;
  end
end

initial begin : run_march_faults
  wait (dispatch_ready);
  if (test_name == "march_faults") begin
    test_model_march_faults();
    dispatch_done = 1'b1;
  end
end

initial begin : run_ucode_orders
  wait (dispatch_ready);
  if (test_name == "ucode_orders") begin
    test_model_ucode_orders();
    dispatch_done = 1'b1;
  end
end

initial begin : run_test_time
  wait (dispatch_ready);
  if (test_name == "test_time") begin
    test_model_test_time();
    dispatch_done = 1'b1;
  end
end

initial begin : run_f1_readout_timing
  wait (dispatch_ready);
  if (test_name == "f1_readout_timing") begin
    test_model_f1_readout_timing();
    dispatch_done = 1'b1;
  end
end

initial begin : run_f2_wordline_hold
  wait (dispatch_ready);
  if (test_name == "f2_wordline_hold") begin
    test_model_f2_wordline_hold();
    dispatch_done = 1'b1;
  end
end

initial begin : run_f3_depth_mix
  wait (dispatch_ready);
  if (test_name == "f3_depth_mix") begin
    test_model_f3_mix(1'b1);
    dispatch_done = 1'b1;
  end
end

initial begin : run_f3_mux_mix
  wait (dispatch_ready);
  if (test_name == "f3_mux_mix") begin
    test_model_f3_mix(1'b0);
    dispatch_done = 1'b1;
  end
end

initial begin : run_f5_background_pattern
  wait (dispatch_ready);
  if (test_name == "f5_background_pattern") begin
    test_model_f5_background_pattern();
    dispatch_done = 1'b1;
  end
end

initial begin : run_f6_merge_pop_race
  wait (dispatch_ready);
  if (test_name == "f6_merge_pop_race") begin
    test_model_f6_merge_pop_race();
    dispatch_done = 1'b1;
  end
end

initial begin : run_f12_stuck_column_overflow
  wait (dispatch_ready);
  if (test_name == "f12_stuck_column_overflow") begin
    test_model_f12_stuck_column_overflow();
    dispatch_done = 1'b1;
  end
end

initial begin : run_dr_last_down
  wait (dispatch_ready);
  if (test_name == "dr_last_down") begin
    test_model_dr_last_down();
    dispatch_done = 1'b1;
  end
end

initial begin : run_retest_only
  wait (dispatch_ready);
  if (test_name == "retest_only") begin
    test_model_retest_only();
    dispatch_done = 1'b1;
  end
end

initial begin : run_s5_intra_word
  wait (dispatch_ready);
  if (test_name == "s5_intra_word") begin
    test_model_s5_intra_word();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_march
  wait (dispatch_ready);
  if (test_name == "serial_march") begin
    test_model_serial_march();
    dispatch_done = 1'b1;
  end
end

initial begin : run_diagnosis_campaign
  wait (dispatch_ready);
  if (test_name == "diagnosis_campaign") begin
    test_model_diagnosis_campaign();
    dispatch_done = 1'b1;
  end
end

initial begin : run_repair_campaign
  wait (dispatch_ready);
  if (test_name == "repair_campaign") begin
    test_model_repair_campaign();
    dispatch_done = 1'b1;
  end
end

// Serial location tests, one process each
initial begin : run_serial_stuck_sweep
  wait (dispatch_ready);
  if (test_name == "serial_stuck_sweep") begin
    test_serial_stuck_sweep();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_mid_word
  wait (dispatch_ready);
  if (test_name == "serial_mid_word") begin
    test_serial_mid_word();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_two_faults
  wait (dispatch_ready);
  if (test_name == "serial_two_faults") begin
    test_serial_two_faults();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_log_volume
  wait (dispatch_ready);
  if (test_name == "serial_log_volume") begin
    test_serial_log_volume();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_coupling
  wait (dispatch_ready);
  if (test_name == "serial_coupling") begin
    test_serial_coupling();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_intermittent
  wait (dispatch_ready);
  if (test_name == "serial_intermittent") begin
    test_serial_intermittent();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_same_direction
  wait (dispatch_ready);
  if (test_name == "serial_same_direction") begin
    test_serial_same_direction();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_column_repair
  wait (dispatch_ready);
  if (test_name == "serial_column_repair") begin
    test_serial_column_repair();
    dispatch_done = 1'b1;
  end
end

initial begin : run_serial_parallel_mix
  wait (dispatch_ready);
  if (test_name == "serial_parallel_mix") begin
    test_serial_parallel_mix();
    dispatch_done = 1'b1;
  end
end

initial begin : run_unknown
  bit known;
  wait (dispatch_ready);
  known = directed_test(test_name) || model_test(test_name) || cover_test(test_name);
  known = known || gap_test(test_name) || control_test(test_name) || repair_test(test_name);
  known = known || slot_log_test(test_name) || model2_test(test_name);
  known = known || review3_test(test_name) || meet_test(test_name);
  known = known || logacc_test(test_name);
  known = known || lane_stress_test(test_name);
  if (!known) begin
    check(1'b0, $sformatf("unknown test %s", test_name));
    dispatch_done = 1'b1;
  end
end

task automatic finish_test();
  $display("TEST %s cycles %0d", test_name, cycle);
  if (bad_command_worst != 0) $display("bad-command worst case: %0d cycles", bad_command_worst);
  if (error_count == 0) $display("TEST %s PASS", test_name);
  else $display("TEST %s FAIL: %s (%0d errors)", test_name, first_error, error_count);
  $finish;
endtask

// Cycle watchdog
always @(posedge clk) begin
  if (cycle == max_cycles) begin
    $display("TEST %s FAIL: watchdog, no end after %0d cycles", test_name, max_cycles);
    $finish;
  end
end

initial begin : main
  real tck_period;
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "reg_reset";
  void'($value$plusargs("SEED=%d", test_seed));
  void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
  if ($value$plusargs("TCK_NS=%f", tck_period)) tap.set_period_ns(tck_period);
  void'($urandom(test_seed));
  $display("TEST %s start: configuration %s, seed %0d", test_name, CFG_NAME, test_seed);

  if (!powers_on_itself(test_name)) power_on();
  dispatch_ready = 1'b1;
  wait (dispatch_done);
  finish_test();
end
