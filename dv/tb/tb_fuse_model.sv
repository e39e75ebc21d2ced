// eFuse word-read port model

module tb_fuse_model
  import rl_pkg::*;
(
    input  logic                   clk,
    input  logic                   fuse_req,
    input  logic [FUSE_ADDR_W-1:0] fuse_addr,
    output logic                   fuse_ack,
    output logic [FUSE_DATA_W-1:0] fuse_rdata
);

  localparam int IMAGE_WORDS = 1 << FUSE_ADDR_W;

  logic [FUSE_DATA_W-1:0] image[IMAGE_WORDS];

  // Cycles from the first cycle of a request to its acknowledge, at least 1
  int unsigned ack_latency = 2;
  bit never_ack = 1'b0;

  int unsigned read_count = 0;
  int unsigned protocol_errors = 0;
  int unsigned abandoned_count = 0;
  int unsigned programmed_count = 0;
  logic [FUSE_ADDR_W-1:0] last_address;

  bit busy = 1'b0;
  int unsigned wait_count = 0;
  logic [FUSE_ADDR_W-1:0] held_address;

  initial begin
    fuse_ack   = 1'b0;
    fuse_rdata = '0;
    foreach (image[index]) image[index] = '1;
  end

  task automatic clear_image(input logic [FUSE_DATA_W-1:0] fill);
    foreach (image[index]) image[index] = fill;
  endtask

  // Unprogrammed fuses read 0
  task automatic blank();
    foreach (image[index]) image[index] = '0;
    programmed_count = 0;
  endtask

  // Program words from the first word on. A fuse can only be blown, so a bit that would have
  // to return to 0 is counted in conflicts and stays 1.
  task automatic program_words(input logic [FUSE_DATA_W-1:0] words[$], output int unsigned conflicts);
    conflicts = 0;
    foreach (words[index]) begin
      if (index >= IMAGE_WORDS) begin
        conflicts++;
        continue;
      end
      conflicts += $countones(image[index] & ~words[index]);
      image[index] |= words[index];
      programmed_count++;
    end
  endtask

  // Image words up to and including the CRC of a version 1 or 2 image
  function automatic int unsigned image_length();
    int unsigned per_entry;
    per_entry = image[0][15:8] == 8'd2 ? 3 : 2;
    return 2 + per_entry * int'(image[0][7:0]);
  endfunction

  // Serve one request at a time. The acknowledge is one cycle long, and the request is
  // looked at again only in the cycle after it, when the design has seen the acknowledge.
  // A request dropped before its acknowledge is counted as abandoned.
  always @(posedge clk) begin
    if (fuse_ack) begin
      fuse_ack <= 1'b0;
      busy <= 1'b0;
    end else if (busy && !fuse_req) begin
      busy <= 1'b0;
      abandoned_count++;
    end else if (busy) begin
      if (fuse_addr != held_address) protocol_errors++;
      if (!never_ack && wait_count + 1 >= ack_latency) begin
        fuse_ack   <= 1'b1;
        fuse_rdata <= image[held_address];
        read_count++;
        last_address <= held_address;
      end else begin
        wait_count <= wait_count + 1;
      end
    end else if (fuse_req) begin
      held_address <= fuse_addr;
      if (!never_ack && ack_latency <= 1) begin
        busy <= 1'b1;
        fuse_ack <= 1'b1;
        fuse_rdata <= image[fuse_addr];
        read_count++;
        last_address <= fuse_addr;
      end else begin
        busy <= 1'b1;
        wait_count <= 1;
      end
    end
  end

endmodule
