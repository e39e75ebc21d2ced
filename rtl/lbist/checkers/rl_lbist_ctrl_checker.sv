// Controller checker

module rl_lbist_ctrl_checker
  import rl_lbist_pkg::*;
#(
    parameter int NUM_DOMAIN = DEFAULT_NUM_DOMAIN
) (
    input logic clk,
    input logic rst_n,

    // Commands and completion
    input logic    cmd_valid,
    input logic    cmd_error,
    input logic    abort,
    input logic    clear_status,
    input logic    post,
    input logic    complete,
    input logic    busy,
    input result_e result,
    input logic    tester_capture_timeout,

    // Next codec clock select and drop of a stopped scan_clk. The drop flop itself is an
    // asynchronous clear and is not sampled here.
    input logic select_next,
    input logic scan_stopped_next,

    // Capture handshakes
    input logic  [NUM_DOMAIN-1:0] request,
    input logic  [NUM_DOMAIN-1:0] done,
    input logic                   capture_timed_out,
    input logic                   capture_withdraw,
    input logic                   occ_test,
    input logic                   permit,
    input mode_e                  mode,
    input logic                   lbist_shift,
    input logic                   misr_enable,

    // Watchdog
    input logic       watchdog_start,
    input logic [2:0] watchdog_state
);

  localparam int WATCHDOG_CALC_LIMIT = 48;

  // Encoding of the watchdog's counting state, reached once the bound is known
  localparam logic [2:0] WATCHDOG_COUNTING = 3'd4;
  localparam int CALC_COUNT_W = $clog2(WATCHDOG_CALC_LIMIT + 2);

  logic outstanding_q;
  logic calculating_q;
  logic [CALC_COUNT_W-1:0] calc_cycles_q;
  logic watchdog_ready;

  assign watchdog_ready = watchdog_state == WATCHDOG_COUNTING;

  // Track the command that waits for its completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      calculating_q <= 1'b0;
      calc_cycles_q <= '0;
    end else begin
      if (cmd_valid) begin
        outstanding_q <= 1'b1;
      end else if (post) begin
        outstanding_q <= 1'b0;
      end
      if (watchdog_start) begin
        calculating_q <= 1'b1;
        calc_cycles_q <= '0;
      end else if (watchdog_ready || post) begin
        calculating_q <= 1'b0;
      end else if (calculating_q && calc_cycles_q != '1) begin
        calc_cycles_q <= calc_cycles_q + 1'b1;
      end
    end
  end

  // One completion per accepted command
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !outstanding_q && !busy)
  else $error("command accepted while one is outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) post |-> outstanding_q || cmd_error)
  else $error("completion without a command");

  assert property (@(posedge clk) disable iff (!rst_n) complete == post)
  else $error("complete is not given in the cycle that posts");

  assert property (@(posedge clk) disable iff (!rst_n) post |=> !busy)
  else $error("BUSY still high after the completion");

  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q |-> busy)
  else $error("BUSY low while a command is outstanding");

  // Status changes only at a completion or a clear
  assert property (@(posedge clk) disable iff (!rst_n) $fell(busy) |-> $past(post))
  else $error("BUSY fell without a completion");

  assert property (@(posedge clk) disable iff (!rst_n) result != $past(
      result
  ) |-> $past(
      post
  ) || $past(
      clear_status
  ))
  else $error("RESULT changed without a completion");

  // Each request is held until its done or a time-out withdraws it
  for (genvar domain = 0; domain < NUM_DOMAIN; domain++) begin : g_domain
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        request[domain]
    ) |-> $past(
        done[domain]
    ) || $past(
        capture_timed_out
    ) || $past(
        capture_withdraw
    ))
    else $error("request %0d fell before its done", domain);

    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        request[domain]
    ) |-> occ_test && !permit)
    else $error("request %0d outside test mode or with the shift permit high", domain);
  end

  // One domain at a time, never with the shift permit
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(request))
  else $error("more than one capture request");

  assert property (@(posedge clk) disable iff (!rst_n) request != '0 |-> !permit)
  else $error("shift permit high during a capture");

  assert property (@(posedge clk) disable iff (!rst_n) permit |-> occ_test)
  else $error("shift permit outside test mode");

  // LBIST strobes
  assert property (@(posedge clk) disable iff (!rst_n) lbist_shift |-> permit && mode == MODE_LBIST)
  else $error("shift strobe outside an LBIST shift window");

  // Test mode falls only after the shift gates have closed
  assert property (@(posedge clk) disable iff (!rst_n) $fell(occ_test) |-> !$past(lbist_shift))
  else $error("test mode fell at the edge of a shift pulse");

  assert property (@(posedge clk) disable iff (!rst_n) misr_enable |-> mode == MODE_LBIST)
  else $error("MISR enable outside LBIST");

  assert property (@(posedge clk) disable iff (!rst_n) tester_capture_timeout |-> mode != MODE_IDLE)
  else $error("tester capture time-out outside a session");

  // The watchdog bound takes at most 48 cycles
  assert property (@(posedge clk) disable iff (!rst_n)
      calculating_q |-> calc_cycles_q < CALC_COUNT_W'(WATCHDOG_CALC_LIMIT))
  else $error("watchdog computation past %0d cycles", WATCHDOG_CALC_LIMIT);

  // The mux clears its scan_clk side for one cycle, while the select stays on clk
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_stopped_next |-> !select_next ##1 !select_next && !scan_stopped_next)
  else $error("scan_clk side dropped around a select of scan_clk");

  // abort is only given while busy or with an accepted command
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> busy || cmd_valid || cmd_error)
  else $error("abort while not busy");

endmodule

bind rl_lbist_ctrl rl_lbist_ctrl_checker #(
    .NUM_DOMAIN(NUM_DOMAIN)
) u_ctrl_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd.cmd_valid),
    .cmd_error(cmd.cmd_error),
    .abort(cmd.abort),
    .clear_status(cmd.clear_status),
    .post(post),
    .complete(cmd.complete),
    .busy(busy_q),
    .result(result_q),
    .tester_capture_timeout(state_q == ST_TESTER_CAPTURE && capture_timed_out),
    .select_next(select_d),
    .scan_stopped_next(scan_stopped_d),
    .request(request),
    .done(done),
    .capture_timed_out(capture_timed_out),
    .capture_withdraw(capture_withdraw),
    .occ_test(occ_test_q),
    .permit(permit_q),
    .mode(mode_q),
    .lbist_shift(codec.lbist_shift),
    .misr_enable(codec.misr_enable),
    .watchdog_start(watchdog_start),
    .watchdog_state(u_watchdog.state_q)
);
