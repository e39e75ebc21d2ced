// Test framework and dispatch

// Test state
string test_name = "";
int unsigned test_seed = 1;
int unsigned error_count = 0;
string first_error = "";
longint unsigned max_cycles = 3000000;
int unsigned bad_command_worst = 0;

// Dispatch with one process per test. Each test then becomes a C++ function of its own,
// which keeps the compile time of the testbench short. The process that takes the test
// counts itself, so a name that no process or two processes take is caught.
bit dispatch_ready = 1'b0;
bit dispatch_done = 1'b0;
int unsigned dispatch_count = 0;

// Shared helpers
`include "tb_common.svh"
`include "tb_model_common.svh"
`include "tb_log_common.svh"
`include "tb_concurrent_common.svh"

// Tests by feature
`include "tb_reg_tests.svh"
`include "tb_cmd_tests.svh"
`include "tb_program_tests.svh"
`include "tb_scheduler_tests.svh"
`include "tb_serial_tests.svh"
`include "tb_log_tests.svh"
`include "tb_log_accuracy_tests.svh"
`include "tb_retest_tests.svh"
`include "tb_analysis_tests.svh"
`include "tb_repair_tests.svh"
`include "tb_spare_defect_tests.svh"
`include "tb_tap_tests.svh"
`include "tb_reset_tests.svh"
`include "tb_concurrent_register_tests.svh"
`include "tb_concurrent_command_tests.svh"
`include "tb_concurrent_log_tests.svh"
`include "tb_concurrent_reset_tests.svh"
`include "tb_campaign_tests.svh"
`include "tb_poweron_confirm_tests.svh"
`include "tb_serial_cover_tests.svh"
`include "tb_poweron_smoke.svh"
`include "tb_lane_stress_tests.svh"

// Tests that drive the power-on themselves
function automatic bit powers_on_itself(input string name);
  return name == "tap_tck_stopped";
endfunction

// Check that exactly one process took the test
initial begin : run_unknown
  wait (dispatch_ready);
  @(posedge clk);
  if (dispatch_count == 0) begin
    check(1'b0, $sformatf("unknown test %s", test_name));
    dispatch_done = 1'b1;
  end else if (dispatch_count > 1) begin
    check(1'b0, $sformatf("test %s taken by %0d processes", test_name, dispatch_count));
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
