// Logic BIST TDR handshake checker

module rl_lbist_tdr_checker
  import rl_lbist_pkg::*;
(
    // TCK side
    input logic                   tck,
    input logic                   tdr_rst_n,
    input logic                   core_rst_tck_n,
    input logic                   request,
    input logic                   acknowledge_tck,
    input logic                   request_write,
    input logic [WORD_ADDR_W-1:0] request_addr,
    input logic [ APB_DATA_W-1:0] request_wdata,
    input logic                   send,

    // Core side
    input logic                  clk,
    input logic                  rst_n,
    input logic                  request_core,
    input logic                  acknowledge,
    input logic                  pending,
    input logic                  grant,
    input logic [APB_DATA_W-1:0] result_data,
    input logic                  result_error
);

  logic served;

  // Note a served request until it falls
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served <= 1'b0;
    end else if (grant) begin
      served <= 1'b1;
    end else if (!request_core) begin
      served <= 1'b0;
    end
  end

  // Request side holds its level and fields while it waits
  request_held_until_acknowledged :
  assert property (@(posedge tck) disable iff (!tdr_rst_n || !core_rst_tck_n)
      request && !acknowledge_tck |=> request);

  request_low_until_released :
  assert property (@(posedge tck) disable iff (!tdr_rst_n || !core_rst_tck_n)
      !request && acknowledge_tck |=> !request);

  request_fields_stable :
  assert property (@(posedge tck) disable iff (!tdr_rst_n) request |=> !request || ($stable(
      request_write
  ) && $stable(
      request_addr
  ) && $stable(
      request_wdata
  )));

  send_only_when_idle :
  assert property (@(posedge tck) disable iff (!tdr_rst_n) send |-> !request && !acknowledge_tck);

  // Acknowledge side answers only a request, once
  acknowledge_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) !acknowledge ##1 acknowledge |-> $past(
      grant
  ));

  acknowledge_held_while_requested :
  assert property (@(posedge clk) disable iff (!rst_n) acknowledge && request_core |=> acknowledge);

  grant_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> pending && request_core);

  grant_once_per_request :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !served && !acknowledge);

  result_stable_while_acknowledged :
  assert property (@(posedge clk) disable iff (!rst_n) acknowledge |=> !acknowledge || ($stable(
      result_data
  ) && $stable(
      result_error
  )));

endmodule

bind rl_lbist_tdr rl_lbist_tdr_checker u_tdr_checker (
    .tck(tck),
    .tdr_rst_n(tdr_rst_n),
    .core_rst_tck_n(core_rst_tck_n),
    .request(request),
    .acknowledge_tck(acknowledge_tck),
    .request_write(request_write),
    .request_addr(request_addr),
    .request_wdata(request_wdata),
    .send(send),
    .clk(clk),
    .rst_n(rst_n),
    .request_core(request_core),
    .acknowledge(acknowledge),
    .pending(pending),
    .grant(grant),
    .result_data(result_data),
    .result_error(result_error)
);
