// Command status cover points

module tb_cover_status
  import rl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic post,
    input status_e post_status,
    input source_e post_source,
    input logic reject,
    input status_e reject_code,
    input logic from_tap
);

  // Status of every completion record
  covergroup cg_completion with function sample (status_e code, source_e source);
    cp_code: coverpoint code {
      bins ok = {ST_OK};
      bins aborted = {ST_ABORTED};
      bins timeout = {ST_TIMEOUT};
      bins skipped = {ST_SKIPPED};
      bins fuse_crc = {ST_FUSE_CRC};
      bins fuse_header = {ST_FUSE_HEADER};
      bins fuse_range = {ST_FUSE_RANGE};
      bins fuse_no_ack = {ST_FUSE_NO_ACK};
      bins verify_fail = {ST_VERIFY_FAIL};
      bins no_fuse_image = {ST_NO_FUSE_IMAGE};
    }
    cp_source: coverpoint source {
      bins apb = {SRC_APB};
      bins tap = {SRC_TAP};
      bins autostart = {SRC_AUTO};
    }
  endgroup

  // Code of every rejected access
  covergroup cg_rejection with function sample (status_e code, logic from_tap);
    cp_code: coverpoint code {
      bins bad_opcode = {ST_BAD_OPCODE};
      bins reserved_set = {ST_RESERVED_SET};
      bins bad_group = {ST_BAD_GROUP};
      bins bad_program = {ST_BAD_PROGRAM};
      bins over_budget = {ST_OVER_BUDGET};
      bins mixed_group = {ST_MIXED_GROUP};
      bins no_feature = {ST_NO_FEATURE};
      bins queue_full = {ST_QUEUE_FULL};
      bins locked = {ST_LOCKED};
      bins bad_address = {ST_BAD_ADDRESS};
    }
    cp_port: coverpoint from_tap {bins apb = {1'b0}; bins tap = {1'b1};}
  endgroup

  cg_completion completion_cover = new();
  cg_rejection rejection_cover = new();

  always @(posedge clk) begin
    if (rst_n && post) begin
      completion_cover.sample(post_status, post_source);
    end
    if (rst_n && reject) begin
      rejection_cover.sample(reject_code, from_tap);
    end
  end

endmodule
