// Serial collar word copy

module rl_collar_serial #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             read_arrives,
    input  logic [WIDTH-1:0] read_word,
    input  logic             write_issue,
    input  logic             shift_right,
    input  logic             serial_in,
    output logic [WIDTH-1:0] write_word
);

  logic [WIDTH-1:0] copy;
  logic [WIDTH-1:0] source;

  // Take a word read in the previous cycle straight from the SRAM output, so that a write
  // right behind its read shifts the word just read.
  assign source = read_arrives ? read_word : copy;

  // Shift left (serial-in into bit 0) or right (serial-in into the top bit)
  if (WIDTH == 1) begin : g_single
    logic unused_direction;
    assign write_word = serial_in;
    assign unused_direction = ^{shift_right, source};
  end else begin : g_shift
    assign write_word = shift_right ?
        {serial_in, source[WIDTH-1:1]} : {source[WIDTH-2:0], serial_in};
  end

  // Keep the last word read or written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy <= '0;
    end else if (write_issue) begin
      copy <= write_word;
    end else if (read_arrives) begin
      copy <= read_word;
    end
  end

endmodule
