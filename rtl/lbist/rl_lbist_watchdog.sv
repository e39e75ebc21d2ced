// Run watchdog with its bound computed at acceptance

module rl_lbist_watchdog
  import rl_lbist_pkg::*;
#(
    parameter int NUM_DOMAIN = DEFAULT_NUM_DOMAIN
) (
    input logic clk,
    input logic rst_n,

    // Run
    input  logic                  start,
    input  logic                  stop,
    input  logic [   SHIFT_W-1:0] shift_len,
    input  logic [ PATTERN_W-1:0] pattern_count,
    input  logic [ DIVIDER_W-1:0] divider,
    input  logic [  SETTLE_W-1:0] settle,
    input  logic [NUM_DOMAIN-1:0] domain_mask,
    input  logic [ TIMEOUT_W-1:0] capture_timeout,
    output logic                  expired
);

  localparam int DOMAIN_COUNT_W = $clog2(MAX_DOMAIN + 1);
  localparam int MULTIPLIER_W = PATTERN_W + 1;
  localparam int PHASE_W = SHIFT_W + 4;
  localparam int PHASE_OVERHEAD = 8;
  localparam int CAPTURE_OVERHEAD = 4;
  localparam int RUN_OVERHEAD = 64;
  localparam int WAIT_OVERHEAD = 2;

  // Products of W = (P + 1)(L x D + 2S + 8) + (2PN + 4)(CT + 2) + 64, one multiplier bit a cycle
  typedef enum logic [2:0] {
    WD_IDLE     = 3'd0,
    WD_DOMAINS  = 3'd1,
    WD_CAPTURES = 3'd2,
    WD_PHASES   = 3'd3,
    WD_COUNTING = 3'd4
  } watchdog_state_e;

  watchdog_state_e state_q;
  logic [WATCHDOG_W-1:0] multiplicand_q;
  logic [MULTIPLIER_W-1:0] multiplier_q;
  logic [WATCHDOG_W-1:0] sum_q;
  logic [WATCHDOG_W-1:0] bound_q;
  logic [WATCHDOG_W-1:0] elapsed_q;
  logic [WATCHDOG_W-1:0] sum_next;
  logic [DOMAIN_COUNT_W-1:0] domain_count;
  logic [PHASE_W-1:0] phase_length;
  logic step_last;

  // Count the capture domains
  always_comb begin
    domain_count = '0;
    for (int domain = 0; domain < NUM_DOMAIN; domain++) begin
      domain_count = domain_count + DOMAIN_COUNT_W'(domain_mask[domain]);
    end
  end

  // Shift the length by the divider, which is a power of two
  always_comb begin
    unique case (divider)
      4'd2: phase_length = PHASE_W'(shift_len) << 1;
      4'd4: phase_length = PHASE_W'(shift_len) << 2;
      4'd8: phase_length = PHASE_W'(shift_len) << 3;
      default: phase_length = PHASE_W'(shift_len);
    endcase
    phase_length = phase_length + (PHASE_W'(settle) << 1) + PHASE_W'(PHASE_OVERHEAD);
  end

  assign sum_next  = multiplier_q[0] ? sum_q + multiplicand_q : sum_q;
  assign step_last = multiplier_q[MULTIPLIER_W-1:1] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= WD_IDLE;
      multiplicand_q <= '0;
      multiplier_q <= '0;
      sum_q <= '0;
      bound_q <= '0;
      elapsed_q <= '0;
    end else if (stop) begin
      state_q <= WD_IDLE;
    end else if (start) begin
      state_q <= WD_DOMAINS;
      multiplicand_q <= WATCHDOG_W'(pattern_count);
      multiplier_q <= MULTIPLIER_W'(domain_count);
      sum_q <= '0;
      elapsed_q <= WATCHDOG_W'(1);
    end else begin
      elapsed_q <= elapsed_q + 1'b1;
      unique case (state_q)
        WD_IDLE: elapsed_q <= '0;

        // P x N
        WD_DOMAINS: begin
          multiplicand_q <= multiplicand_q << 1;
          multiplier_q <= multiplier_q >> 1;
          sum_q <= sum_next;
          if (step_last) begin
            state_q <= WD_CAPTURES;
            multiplicand_q <= (sum_next << 1) + WATCHDOG_W'(CAPTURE_OVERHEAD);
            multiplier_q <= MULTIPLIER_W'(capture_timeout) + MULTIPLIER_W'(WAIT_OVERHEAD);
            sum_q <= WATCHDOG_W'(RUN_OVERHEAD);
          end
        end

        // (2PN + 4) x (CT + 2) + 64
        WD_CAPTURES: begin
          multiplicand_q <= multiplicand_q << 1;
          multiplier_q <= multiplier_q >> 1;
          sum_q <= sum_next;
          if (step_last) begin
            state_q <= WD_PHASES;
            multiplicand_q <= WATCHDOG_W'(phase_length);
            multiplier_q <= MULTIPLIER_W'(pattern_count) + 1'b1;
          end
        end

        // (P + 1) x (L x D + 2S + 8)
        WD_PHASES: begin
          multiplicand_q <= multiplicand_q << 1;
          multiplier_q <= multiplier_q >> 1;
          sum_q <= sum_next;
          if (step_last) begin
            state_q <= WD_COUNTING;
            bound_q <= sum_next;
          end
        end

        WD_COUNTING: ;

        default: state_q <= WD_IDLE;
      endcase
    end
  end

  // Expire in the cycle that ends the W-th cycle after acceptance
  assign expired = state_q == WD_COUNTING && elapsed_q == bound_q;

endmodule
