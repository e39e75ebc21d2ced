// Logic BIST testbench top

`timescale 1ps / 1ps

module tb_lbist_top
  import rl_lbist_pkg::*;
  import tb_lbist_tb_pkg::*;
#(
    parameter int NUM_CHAIN = DEFAULT_NUM_CHAIN,
    parameter int NUM_SCAN_IN = DEFAULT_NUM_SCAN_IN,
    parameter int NUM_SCAN_OUT = DEFAULT_NUM_SCAN_OUT,
    parameter int NUM_DOMAIN = DEFAULT_NUM_DOMAIN,
    parameter int MAX_SHIFT = DEFAULT_MAX_SHIFT
);

  localparam int INIT_LEN = ceil_div(PRPG_W, NUM_SCAN_IN);
  localparam int PREAMBLE_LEN = ceil_div(NUM_CHAIN, NUM_SCAN_IN);
  localparam int NUM_PATH = NUM_SCAN_IN < NUM_SCAN_OUT ?
      (NUM_SCAN_IN < NUM_CHAIN ? NUM_SCAN_IN : NUM_CHAIN) :
      (NUM_SCAN_OUT < NUM_CHAIN ? NUM_SCAN_OUT : NUM_CHAIN);

  // Clock periods in ps and their controls
  int unsigned clk_period = 2352;
  int unsigned tck_period = 10000;
  bit tck_running = 1'b1;
  bit tck_stop_level = 1'b0;
  int unsigned dom_period[MAX_DOMAIN];
  bit dom_running[MAX_DOMAIN];
  bit dom_stop_level[MAX_DOMAIN];
  longint dom_rises[MAX_DOMAIN];

  // Default domain periods, unrelated to clk and to each other
  localparam int unsigned DOMAIN_PERIOD[MAX_DOMAIN] = '{
      2400,
      2900,
      3700,
      5300,
      2500,
      3100,
      4300,
      6100
  };

  initial begin
    foreach (dom_period[domain]) begin
      dom_period[domain] = DOMAIN_PERIOD[domain];
      dom_running[domain] = 1'b1;
      dom_stop_level[domain] = 1'b0;
    end
  end

  logic clk;
  logic tck;
  logic [NUM_DOMAIN-1:0] dom_clk;
  longint clk_rises;
  longint tck_rises;

  tb_lbist_clock_gen u_clk_gen (
      .period(clk_period),
      .running(1'b1),
      .stop_level(1'b0),
      .clock(clk),
      .rises(clk_rises)
  );

  tb_lbist_clock_gen #(
      .PHASE(3001)
  ) u_tck_gen (
      .period(tck_period),
      .running(tck_running),
      .stop_level(tck_stop_level),
      .clock(tck),
      .rises(tck_rises)
  );

  // Cycle n runs from rising edge n to rising edge n + 1
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Core reset and power-on ties
  logic rst_n;
  logic autostart;
  logic [SHIFT_W-1:0] por_shift_len;
  logic [PATTERN_W-1:0] por_pattern_count;
  logic [TIMEOUT_W-1:0] por_capture_timeout;
  logic [PRPG_W-1:0] por_seed;
  logic [MISR_W-1:0] por_signature;
  logic [NUM_CHAIN-1:0] por_chain_mask;
  logic [NUM_DOMAIN-1:0] por_domain_mask;
  logic [DIVIDER_W-1:0] por_divider;
  logic [SETTLE_W-1:0] por_settle;
  logic lbist_done;
  logic lbist_pass;

  // Give rst_n a falling edge at power-up: the flops that reset without a clock act on it
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  initial begin
    autostart = 1'b0;
    por_shift_len = '0;
    por_pattern_count = '0;
    por_capture_timeout = '0;
    por_seed = '0;
    por_signature = '0;
    por_chain_mask = '0;
    por_domain_mask = '0;
    por_divider = '0;
    por_settle = '0;
  end

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_STRB_W-1:0] pstrb;
  logic [APB_PROT_W-1:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // TDR
  logic tdr_rst_n;
  logic tdr_select;
  logic tdr_capture;
  logic tdr_shift;
  logic tdr_update;
  logic tdr_tdi;
  logic tdr_tdo;

  // Tester
  logic scan_clk;
  logic scan_en;
  logic [NUM_SCAN_IN-1:0] scan_in;
  logic [NUM_SCAN_OUT-1:0] scan_out;
  logic test_mode;

  // Core under test
  logic [NUM_CHAIN-1:0] chain_si;
  logic [NUM_CHAIN-1:0] chain_so;
  logic [NUM_DOMAIN-1:0] cut_clk;
  logic cut_scan_enable;

  rl_lbist_top #(
      .NUM_CHAIN(NUM_CHAIN),
      .NUM_SCAN_IN(NUM_SCAN_IN),
      .NUM_SCAN_OUT(NUM_SCAN_OUT),
      .NUM_DOMAIN(NUM_DOMAIN),
      .MAX_SHIFT(MAX_SHIFT),
      .HAS_TDR(BUILD_HAS_TDR)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .tck(tck),
      .tdr_rst_n(tdr_rst_n),
      .tdr_select(tdr_select),
      .tdr_capture(tdr_capture),
      .tdr_shift(tdr_shift),
      .tdr_update(tdr_update),
      .tdr_tdi(tdr_tdi),
      .tdr_tdo(tdr_tdo),
      .autostart(autostart),
      .por_shift_len(por_shift_len),
      .por_pattern_count(por_pattern_count),
      .por_capture_timeout(por_capture_timeout),
      .por_seed(por_seed),
      .por_signature(por_signature),
      .por_chain_mask(por_chain_mask),
      .por_domain_mask(por_domain_mask),
      .por_divider(por_divider),
      .por_settle(por_settle),
      .lbist_done(lbist_done),
      .lbist_pass(lbist_pass),
      .scan_clk(scan_clk),
      .scan_en(scan_en),
      .scan_in(scan_in),
      .scan_out(scan_out),
      .test_mode(test_mode),
      .chain_si(chain_si),
      .chain_so(chain_so),
      .dom_clk(dom_clk),
      .cut_clk(cut_clk),
      .cut_scan_enable(cut_scan_enable)
  );

  tb_lbist_core #(
      .NUM_CHAIN (NUM_CHAIN),
      .NUM_DOMAIN(NUM_DOMAIN)
  ) u_core (
      .cut_clk(cut_clk),
      .cut_scan_enable(cut_scan_enable),
      .chain_si(chain_si),
      .chain_so(chain_so)
  );

  tb_lbist_apb u_apb (
      .clk(clk),
      .cycle(cycle),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  tb_lbist_tdr u_tdr (
      .tck(tck),
      .cycle(cycle),
      .tdr_rst_n(tdr_rst_n),
      .tdr_select(tdr_select),
      .tdr_capture(tdr_capture),
      .tdr_shift(tdr_shift),
      .tdr_update(tdr_update),
      .tdr_tdi(tdr_tdi),
      .tdr_tdo(tdr_tdo)
  );

  tb_lbist_tester #(
      .NUM_SCAN_IN (NUM_SCAN_IN),
      .NUM_SCAN_OUT(NUM_SCAN_OUT)
  ) u_tester (
      .scan_clk(scan_clk),
      .scan_en (scan_en),
      .scan_in (scan_in),
      .scan_out(scan_out)
  );

  // Monitor controls, set by the common tasks
  bit monitor_enable = 1'b0;
  bit session = 1'b0;
  bit capture_window = 1'b0;
  int unsigned expected_pulses = 2;
  int unsigned monitor_clear = 0;
  clock_report_t clock_report[NUM_DOMAIN];

  // Domain clocks and one monitor per cut_clk
  for (genvar domain = 0; domain < NUM_DOMAIN; domain++) begin : g_domain
    tb_lbist_clock_gen #(
        .PHASE(101 + 104 * domain)
    ) u_gen (
        .period(dom_period[domain]),
        .running(dom_running[domain]),
        .stop_level(dom_stop_level[domain]),
        .clock(dom_clk[domain]),
        .rises(dom_rises[domain])
    );

    tb_lbist_clock_monitor #(
        .DOMAIN(domain)
    ) u_monitor (
        .cut_clk(cut_clk[domain]),
        .dom_clk(dom_clk[domain]),
        .clk(clk),
        .scan_clk(scan_clk),
        .cut_scan_enable(cut_scan_enable),
        .enable(monitor_enable),
        .session(session),
        .capture_window(capture_window),
        .pulses(expected_pulses),
        .dom_period(dom_period[domain]),
        .clk_period(clk_period),
        .scan_period(u_tester.period),
        .cycle(cycle),
        .clear_count(monitor_clear),
        .report(clock_report[domain])
    );
  end

  // Test result
  string test_name;
  int unsigned test_seed;
  int error_count = 0;
  string first_error = "";
  longint watchdog_limit = 4_000_000;
  bit test_over = 1'b0;

  function automatic void fail(input string message);
    $display("[%0d] ERROR: %s", cycle, message);
    error_count++;
    if (first_error == "") first_error = message;
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) fail(message);
  endfunction

  function automatic void note(input string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic int monitor_errors();
    int total;
    total = 0;
    foreach (clock_report[domain]) total += clock_report[domain].all_errors;
    return total;
  endfunction

  function automatic void finish_test();
    int total;
    if (test_over) return;
    test_over = 1'b1;
    total = error_count + monitor_errors();
    if (total == 0) begin
      $display("[%0d] TEST PASSED %s", cycle, test_name);
    end else begin
      if (first_error == "") first_error = "clock monitor error";
      $display("[%0d] TEST FAILED %s: %0d errors, first: %s", cycle, test_name, total, first_error);
    end
    $finish;
  endfunction

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle >= watchdog_limit && !test_over) begin
      fail($sformatf("watchdog at cycle %0d", cycle));
      finish_test();
    end
  end

  `include "tb_lbist_common.svh"
  `include "tb_lbist_control_tests.svh"
`ifdef TB_LBIST_DATA_TESTS
  `include "tb_lbist_data_tests.svh"
`endif

  // Dispatch
  initial begin
    bit found;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", test_seed)) test_seed = 1;
    if ($value$plusargs("max_cycles=%d", watchdog_limit))
      note($sformatf("cycle watchdog at %0d cycles", watchdog_limit));
    void'($urandom(test_seed));
    note($sformatf(
         "test %s seed %0d chains %0d in %0d out %0d domains %0d tdr %0b",
         test_name,
         test_seed,
         NUM_CHAIN,
         NUM_SCAN_IN,
         NUM_SCAN_OUT,
         NUM_DOMAIN,
         BUILD_HAS_TDR
         ));
    found = 1'b0;
    run_control_test(test_name, found);
`ifdef TB_LBIST_DATA_TESTS
    if (!found) run_data_test(test_name, found);
`endif
    if (!found) fail($sformatf("unknown test %s", test_name));
    finish_test();
  end

endmodule
