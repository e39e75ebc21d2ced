// On-chip clock controller of one core domain

module rl_lbist_occ (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               dom_clk,
    input  logic               codec_clk,
    input  logic               shift_gate_en,
    output logic               cut_clk,
           rl_lbist_occ_if.occ occ
);

  // Gate state: bit 1 opens the functional gate, bit 0 reports test mode
  typedef enum logic [1:0] {
    OCC_CLOSING    = 2'b00,
    OCC_TEST       = 2'b01,
    OCC_FUNCTIONAL = 2'b10,
    OCC_OPENING    = 2'b11
  } occ_state_e;

  localparam int PULSE_COUNT_W = 2;

  logic dom_rst_n;
  logic test_mode_sync;
  logic request_sync;
  occ_state_e state_q;
  logic [PULSE_COUNT_W-1:0] pulses_given_q;
  logic [PULSE_COUNT_W-1:0] pulses_wanted;
  logic done_q;
  logic pulse_enable;
  logic functional_enable;
  logic shift_enable;
  logic functional_clk;
  logic shift_clk;

  // Release the domain side two dom_clk edges after the core reset
  rl_reset_sync u_dom_reset (
      .clk(dom_clk),
      .rst_in_n(rst_n),
      .rst_out_n(dom_rst_n)
  );

  // Bring the controller levels into the domain
  rl_sync_areset u_test_mode_sync (
      .clk(dom_clk),
      .rst_n(rst_n),
      .async_in(occ.test_mode),
      .sync_out(test_mode_sync)
  );

  rl_sync_areset u_request_sync (
      .clk(dom_clk),
      .rst_n(rst_n),
      .async_in(occ.request),
      .sync_out(request_sync)
  );

  // two_pulse is static during a session, so it is used without a synchronizer
  assign pulses_wanted = occ.two_pulse ? PULSE_COUNT_W'(2) : PULSE_COUNT_W'(1);

  // Control flops reset at once with the core reset, so that a stopped domain still leaves test
  // mode, and stay in reset until the domain's own release
  always_ff @(posedge dom_clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= OCC_FUNCTIONAL;
      pulses_given_q <= '0;
      done_q <= 1'b0;
    end else if (!dom_rst_n) begin
      state_q <= OCC_FUNCTIONAL;
      pulses_given_q <= '0;
      done_q <= 1'b0;
    end else begin
      // Enter and leave test mode
      unique case (state_q)
        OCC_FUNCTIONAL: begin
          if (test_mode_sync) begin
            state_q <= OCC_CLOSING;
          end
        end
        OCC_CLOSING: state_q <= OCC_TEST;
        OCC_TEST: begin
          if (!test_mode_sync && !request_sync && !done_q) begin
            state_q <= OCC_OPENING;
          end
        end
        OCC_OPENING: state_q <= OCC_FUNCTIONAL;
        default: state_q <= OCC_FUNCTIONAL;
      endcase

      // Count the pulses of one request. Done also needs the raw request, so that a request
      // withdrawn while the clock was stopped gives no late done from stale synchronizer bits.
      if (!request_sync) begin
        pulses_given_q <= '0;
        done_q <= 1'b0;
      end else if (state_q == OCC_TEST && !done_q) begin
        if (pulses_given_q == pulses_wanted) begin
          done_q <= occ.request;
        end else begin
          pulses_given_q <= pulses_given_q + 1'b1;
        end
      end
    end
  end

  // Open the functional gate for the pulses. The raw request and test mode also take part, so
  // that a request withdrawn while the clock was stopped gives no late pulse and a stale test
  // mode never closes the gate. Each term changes only while the latch of the gate is closed or
  // while dom_clk is low, so the gate output cannot glitch.
  assign pulse_enable = state_q == OCC_TEST && request_sync && occ.request && !done_q &&
      pulses_given_q != pulses_wanted;
  assign functional_enable = state_q[1] || !occ.test_mode || pulse_enable;

  // Open the shift gate only in test mode with the functional gate closed
  assign shift_enable = shift_gate_en && state_q == OCC_TEST;

  rl_clock_gate u_functional_gate (
      .clk_in (dom_clk),
      .enable (functional_enable),
      .clk_out(functional_clk)
  );

  rl_clock_gate u_shift_gate (
      .clk_in (codec_clk),
      .enable (shift_enable),
      .clk_out(shift_clk)
  );

  rl_clock_or u_cut_clk_or (
      .clk_a  (functional_clk),
      .clk_b  (shift_clk),
      .clk_out(cut_clk)
  );

  // Report test mode and done into clk
  rl_sync u_test_ack_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(state_q[0]),
      .sync_out(occ.test_ack)
  );

  rl_sync u_done_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(done_q),
      .sync_out(occ.done)
  );

endmodule
