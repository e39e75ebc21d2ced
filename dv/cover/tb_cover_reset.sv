// Reset cover points

module tb_cover_reset (
    input logic clk,
    input logic rst_n,
    input logic core_rst_n,
    input logic busy,
    input logic psel,
    input logic pready,
    input logic trst_n,
    input logic tap_request,
    input logic tap_cancel,
    input logic fuse_req,
    input logic repair_busy,
    input logic soft_reset,
    input logic log_not_empty,
    input logic rec_valid
);

  // Traffic one cycle earlier
  logic run_before;
  logic apb_wait_before;
  logic tap_request_before;
  logic fuse_before;
  logic chain_before;
  logic rst_n_before;
  logic core_reset_before;
  logic trst_seen;

  always_ff @(posedge clk) begin
    run_before <= busy;
    apb_wait_before <= psel && !pready;
    tap_request_before <= tap_request;
    fuse_before <= fuse_req;
    chain_before <= repair_busy;
    rst_n_before <= rst_n;
    core_reset_before <= !core_rst_n;
    if (!trst_n) begin
      trst_seen <= 1'b1;
    end else if (tap_cancel) begin
      trst_seen <= 1'b0;
    end
  end

  // Core reset taking effect in mid-traffic
  c_core_reset_during_run : cover property (@(posedge clk) !core_rst_n && run_before);
  c_core_reset_during_tap_request :
  cover property (@(posedge clk) !core_rst_n && tap_request_before);
  c_core_reset_during_fuse_read : cover property (@(posedge clk) !core_rst_n && fuse_before);
  c_core_reset_during_repair_chain : cover property (@(posedge clk) !core_rst_n && chain_before);

  // APB transfers waiting as the reset is asserted, started in reset, and right after it
  c_core_reset_during_apb_wait :
  cover property (@(posedge clk) !rst_n && rst_n_before && apb_wait_before);
  c_apb_access_during_core_reset : cover property (@(posedge clk) !rst_n && psel);
  c_apb_access_after_core_reset :
  cover property (@(posedge clk) core_reset_before && core_rst_n && psel);

  // TAP reset in mid-run, by TRST and by the TAP state machine
  c_tap_reset_by_trst_during_run :
  cover property (@(posedge clk) disable iff (!core_rst_n) tap_cancel && busy && trst_seen);
  c_tap_reset_by_tms_during_run :
  cover property (@(posedge clk) disable iff (!core_rst_n) tap_cancel && busy && !trst_seen);

  // Soft reset with records in the log or on the stream
  c_soft_reset_with_records :
  cover property (@(posedge clk) disable iff (!core_rst_n) soft_reset && log_not_empty);
  c_soft_reset_during_stream :
  cover property (@(posedge clk) disable iff (!core_rst_n) soft_reset && rec_valid);

endmodule
