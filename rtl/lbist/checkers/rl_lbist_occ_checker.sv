// OCC checker

module rl_lbist_occ_checker (
    input logic clk,
    input logic rst_n,
    input logic dom_clk,
    input logic dom_rst_n,
    input logic codec_clk,
    input logic cut_clk,

    // Controller levels, raw and synchronized
    input logic test_mode,
    input logic request,
    input logic two_pulse,
    input logic request_sync,

    // Domain state
    input logic [1:0] state,
    input logic       done,
    input logic       functional_enable,
    input logic       shift_enable,
    input logic       functional_latch,
    input logic       shift_latch
);

  localparam logic [1:0] STATE_TEST = 2'b01;

  logic in_test;
  logic capture_pulse;
  logic [1:0] pulse_count_q;
  logic [1:0] pulses_wanted;
  logic done_seen_q;

  assign in_test = state == STATE_TEST && test_mode;
  assign capture_pulse = in_test && functional_latch;
  assign pulses_wanted = two_pulse ? 2'd2 : 2'd1;

  // Count the capture pulses of one request
  always_ff @(posedge dom_clk or negedge dom_rst_n) begin
    if (!dom_rst_n) begin
      pulse_count_q <= '0;
      done_seen_q   <= 1'b0;
    end else begin
      done_seen_q <= done;
      if (!request_sync && !done) begin
        pulse_count_q <= '0;
      end else if (capture_pulse && pulse_count_q != 2'd3) begin
        pulse_count_q <= pulse_count_q + 1'b1;
      end
    end
  end

  // The two gates are never open together
  assert property (@(posedge clk) disable iff (!rst_n) !(functional_enable && shift_enable))
  else $error("functional and shift gate enables high together");

  assert property (@(posedge dom_clk) disable iff (!dom_rst_n) !(functional_latch && shift_latch))
  else $error("functional and shift gates open together at a domain edge");

  assert property (@(posedge codec_clk) disable iff (!rst_n) !(functional_latch && shift_latch))
  else $error("functional and shift gates open together at a codec edge");

  // Exactly the programmed pulses before done, at consecutive edges
  assert property (@(posedge dom_clk) disable iff (!dom_rst_n)
      done && !done_seen_q |-> pulse_count_q == pulses_wanted)
  else $error("done after %0d pulses, %0d programmed", pulse_count_q, pulses_wanted);

  assert property (@(posedge dom_clk) disable iff (!dom_rst_n)
      capture_pulse |-> pulse_count_q < pulses_wanted)
  else $error("capture pulse past the programmed count");

  assert property (@(posedge dom_clk) disable iff (!dom_rst_n)
      capture_pulse && pulse_count_q == 2'd0 && two_pulse && request |=> functional_latch ||
      !request)
  else $error("second capture pulse not at the next domain edge");

  // No cut_clk pulse in test mode outside a shift or capture window
  assert property (@(posedge cut_clk) disable iff (!rst_n || !dom_rst_n)
      in_test |-> shift_latch || (functional_latch && request_sync && !done))
  else $error("cut_clk pulse in test mode outside a shift or capture window");

  // Done only after a request, and it falls only after the request fell
  assert property (@(posedge dom_clk) disable iff (!dom_rst_n)
      done && !done_seen_q |-> request_sync)
  else $error("done without a request");

  assert property (@(posedge dom_clk) disable iff (!dom_rst_n)
      !done && done_seen_q |-> !request_sync)
  else $error("done fell while the request was high");

endmodule

bind rl_lbist_occ rl_lbist_occ_checker u_occ_checker (
    .clk(clk),
    .rst_n(rst_n),
    .dom_clk(dom_clk),
    .dom_rst_n(dom_rst_n),
    .codec_clk(codec_clk),
    .cut_clk(cut_clk),
    .test_mode(occ.test_mode),
    .request(occ.request),
    .two_pulse(occ.two_pulse),
    .request_sync(request_sync),
    .state(state_q),
    .done(done_q),
    .functional_enable(functional_enable),
    .shift_enable(shift_enable),
    .functional_latch(u_functional_gate.enable_latch),
    .shift_latch(u_shift_gate.enable_latch)
);
