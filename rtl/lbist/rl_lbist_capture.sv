// Capture handshakes over the enabled domains

module rl_lbist_capture
  import rl_lbist_pkg::*;
#(
    parameter int NUM_DOMAIN = DEFAULT_NUM_DOMAIN
) (
    input logic clk,
    input logic rst_n,

    // Sequencer
    input  logic                  start,
    input  logic                  cancel,
    input  logic                  withdraw,
    input  logic [NUM_DOMAIN-1:0] domain_mask,
    input  logic [ TIMEOUT_W-1:0] capture_timeout,
    output logic                  finished,
    output logic                  timed_out,
    output logic [  SOURCE_W-1:0] timeout_domain,

    // OCC levels in clk
    input  logic [NUM_DOMAIN-1:0] done,
    output logic [NUM_DOMAIN-1:0] request
);

  localparam int DOMAIN_W = (NUM_DOMAIN > 1) ? $clog2(NUM_DOMAIN) : 1;

  typedef enum logic [1:0] {
    CAP_IDLE  = 2'd0,
    CAP_RAISE = 2'd1,
    CAP_LOWER = 2'd2
  } capture_state_e;

  capture_state_e state_q;
  logic [NUM_DOMAIN-1:0] remaining_q;
  logic [DOMAIN_W-1:0] current_q;
  logic [TIMEOUT_W-1:0] wait_q;
  logic armed_q;
  logic cancel_q;
  logic current_done;
  logic wait_over;
  logic [NUM_DOMAIN-1:0] next_remaining;
  logic [NUM_DOMAIN-1:0] pick_mask;
  logic [DOMAIN_W-1:0] pick_index;
  logic pick_valid;

  // Pick the lowest domain still to capture
  assign pick_mask = start ? domain_mask : remaining_q;

  always_comb begin
    pick_index = '0;
    pick_valid = 1'b0;
    for (int domain = NUM_DOMAIN - 1; domain >= 0; domain--) begin
      if (pick_mask[domain]) begin
        pick_index = DOMAIN_W'(domain);
        pick_valid = 1'b1;
      end
    end
  end

  always_comb begin
    next_remaining = pick_mask;
    next_remaining[pick_index] = 1'b0;
  end

  assign current_done = done[current_q];
  assign wait_over = wait_q == capture_timeout - 1'b1;

  // End of the capture in this cycle
  assign finished = state_q == CAP_LOWER && !current_done && (cancel_q || cancel ||
      remaining_q == '0);
  assign timed_out = wait_over && ((state_q == CAP_RAISE && !(current_done &&
      armed_q)) || (state_q == CAP_LOWER && current_done));
  assign timeout_domain = SOURCE_W'(current_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CAP_IDLE;
      remaining_q <= '0;
      current_q <= '0;
      wait_q <= '0;
      armed_q <= 1'b0;
      cancel_q <= 1'b0;
      request <= '0;
    end else if (withdraw) begin
      state_q <= CAP_IDLE;
      request <= '0;
    end else begin
      unique case (state_q)
        CAP_IDLE: begin
          if (start && pick_valid) begin
            state_q <= CAP_RAISE;
            current_q <= pick_index;
            remaining_q <= next_remaining;
            request[pick_index] <= 1'b1;
            wait_q <= '0;
            armed_q <= 1'b0;
            cancel_q <= 1'b0;
          end
        end

        // Wait for done, seen low first so that a stale level counts for nothing
        CAP_RAISE: begin
          cancel_q <= cancel_q || cancel;
          armed_q  <= armed_q || !current_done;
          if (current_done && armed_q) begin
            state_q <= CAP_LOWER;
            request[current_q] <= 1'b0;
            wait_q <= '0;
          end else if (wait_over) begin
            state_q <= CAP_IDLE;
            request[current_q] <= 1'b0;
          end else begin
            wait_q <= wait_q + 1'b1;
          end
        end

        // Wait for done to fall, then request the next domain in the same edge
        CAP_LOWER: begin
          cancel_q <= cancel_q || cancel;
          if (!current_done) begin
            if (finished) begin
              state_q <= CAP_IDLE;
            end else begin
              state_q <= CAP_RAISE;
              current_q <= pick_index;
              remaining_q <= next_remaining;
              request[pick_index] <= 1'b1;
              wait_q <= '0;
              armed_q <= 1'b0;
            end
          end else if (wait_over) begin
            state_q <= CAP_IDLE;
          end else begin
            wait_q <= wait_q + 1'b1;
          end
        end

        default: state_q <= CAP_IDLE;
      endcase
    end
  end

endmodule
