// Serial fault location of one lane

module rl_ora_locate
  import rl_pkg::*;
#(
    parameter logic [BIT_W-1:0] TOP_BIT = '0,
    parameter logic [MUX_LOG2_W-1:0] MUX_LOG2 = '0
) (
    input logic clk,
    input logic rst_n,
    input logic run_clear,

    // Read arriving at the compare
    input logic              arrive_valid,
    input logic              arrive_retest,
    input logic              arrive_fail,
    input logic [ELEM_W-1:0] element,
    input logic [ADDR_W-1:0] address,
    input logic [ BIT_W-1:0] position,
    input logic              shift_right,
    input logic              after_write,
    input logic              locating,
    input logic              locating_muxed,

    // Located bit and suspect flag of that read, and whether that bit may be wrong
    output logic [BIT_W-1:0] located,
    output logic             suspect,
    output logic             ambiguous
);

  localparam logic [BIT_W-1:0] UNLOCATED_BIT = '1;

  logic by_pass;
  logic pass_locates;
  logic pass_valid;
  logic [ELEM_W-1:0] pass_element;
  logic [ADDR_W-1:0] pass_address;
  logic [BIT_W-1:0] pass_position;
  logic same_pass;
  logic later_position;
  logic pass_start;

  // A read behind the write of its position sees the entry bit, so it is located there. Other
  // reads are located by their pass, which is one element at one address. A locating pass
  // names its first failing position, and its later failing positions are suspect under that
  // same bit, because their contents have shifted through the faulty cell. Every failing read
  // of any other pass is suspect under bit 255.
  assign by_pass = !after_write;
  assign pass_locates = (MUX_LOG2 != '0) ? locating_muxed : locating;
  assign same_pass = pass_valid && (pass_element == element) && (pass_address == address);
  assign later_position = same_pass && (pass_position != position);
  assign suspect = by_pass && (!pass_locates || later_position);

  always_comb begin
    if (!by_pass) begin
      located = shift_right ? TOP_BIT : '0;
    end else if (!pass_locates) begin
      located = UNLOCATED_BIT;
    end else if (same_pass) begin
      located = pass_position;
    end else begin
      located = position;
    end
  end

  // Only the entry bit after a write and the exit bit at the first position of a pass hold
  // a content straight from serial-in. Any other located bit comes from content that has
  // shifted through other cells, so a fault elsewhere in the word can move it.
  assign ambiguous = by_pass && (located != (shift_right ? '0 : TOP_BIT));

  // Open a pass at its first failing position
  assign pass_start = arrive_valid && !arrive_retest && by_pass && pass_locates && arrive_fail &&
      !same_pass;

  always_ff @(posedge clk) begin
    if (!rst_n || run_clear) begin
      pass_valid <= 1'b0;
    end else if (pass_start) begin
      pass_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      pass_element  <= element;
      pass_address  <= address;
      pass_position <= position;
    end
  end

endmodule
