// TAP handshake checker

module rl_tap_checker
  import rl_pkg::*;
(
    // TCK side
    input logic                  tck,
    input logic                  tck_request,
    input logic                  request_write,
    input logic [APB_ADDR_W-1:2] request_addr,
    input logic [APB_DATA_W-1:0] request_wdata,

    // Core side
    input logic                  clk,
    input logic                  rst_n,
    input logic                  acknowledge,
    input logic [APB_DATA_W-1:0] result_data,
    input logic                  result_error,
    input logic                  core_request,
    input logic                  grant,
    input logic                  cancel
);

  localparam int ANSWER_BOUND = 64;

  logic waiting;
  logic [6:0] wait_cycles;

  // Count core cycles from a TAP access reaching the core to its acknowledge
  always_ff @(posedge clk) begin
    if (!rst_n || acknowledge) begin
      waiting <= 1'b0;
      wait_cycles <= '0;
    end else if (waiting || core_request) begin
      waiting <= waiting || grant;
      wait_cycles <= (wait_cycles == '1) ? wait_cycles : wait_cycles + 1'b1;
    end else begin
      wait_cycles <= '0;
    end
  end

  // Every TAP access, a rejected command included, is answered within the bound
  answered_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < 7'(ANSWER_BOUND));

  // Payload stays stable while the request is pending, TRST only drops the request
  payload_stable :
  assert property (@(posedge tck) tck_request |=> !tck_request || ($stable(
      request_write
  ) && $stable(
      request_addr
  ) && $stable(
      request_wdata
  )));

  // Result stays stable while it is acknowledged
  result_stable :
  assert property (@(posedge clk) disable iff (!rst_n) acknowledge |=> !acknowledge || ($stable(
      result_data
  ) && $stable(
      result_error
  )));

  // The core takes no new access while acknowledging one or during a TAP reset
  no_request_while_acknowledged :
  assert property (@(posedge clk) disable iff (!rst_n) core_request |-> !acknowledge);

  no_grant_during_tap_reset :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !cancel);

  grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> core_request);

endmodule

bind rl_tap rl_tap_checker u_tap_checker (
    .tck(tck),

    .tck_request(tck_request),
    .request_write(request_write),
    .request_addr(request_addr),
    .request_wdata(request_wdata),
    .clk(clk),
    .rst_n(rst_n),
    .acknowledge(acknowledge),
    .result_data(result_data),
    .result_error(result_error),
    .core_request(request),
    .grant(grant),
    .cancel(cancel)
);
