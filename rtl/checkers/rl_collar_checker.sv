// Collar checker

module rl_collar_checker
  import rl_pkg::*;
#(
    parameter int WIDTH  = 8,
    parameter bit SERIAL = 1'b0
) (
    input logic              clk,
    input logic              unit_rst_n,
    input logic              test_mode,
    input logic              request_access,
    input logic              request_read,
    input logic              request_write,
    input logic [ADDR_W-1:0] request_address,
    input logic              request_right,
    input logic              request_after_write,
    input logic              request_no_write,
    input logic [ BIT_W-1:0] request_bit_pos,
    input logic              test_active,
    input logic              func_ce,
    input logic              func_we,
    input logic [ADDR_W-1:0] func_addr,
    input logic              sram_ce,
    input logic              sram_we,
    input logic [ADDR_W-1:0] sram_addr,
    input logic [ WIDTH-1:0] sram_word,
    input logic [ WIDTH-1:0] read_word,
    input logic              serial_out
);

  localparam int SRAM_TO_DATA = COLLAR_LAT - 2;

  logic request_write_q;
  logic [ADDR_W-1:0] request_address_q;
  logic [SRAM_TO_DATA-1:0][WIDTH-1:0] word_history;
  logic [WIDTH-1:0] word_then;

  // Keep the last request and the SRAM output of the last cycles
  always_ff @(posedge clk) begin
    request_write_q <= request_write;
    request_address_q <= request_address;
    word_history <= {word_history[SRAM_TO_DATA-2:0], sram_word};
  end

  assign word_then = word_history[SRAM_TO_DATA-1];

  // The scheduler sends accesses only in test mode
  access_in_test_mode :
  assert property (@(posedge clk) disable iff (!unit_rst_n) request_access |-> test_mode);

  // Outside test mode the SRAM follows the functional port
  functional_outside_test :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      !test_active |-> sram_ce == func_ce && sram_we == func_we && sram_addr == func_addr);

  // A request reaches the SRAM in the next cycle
  request_to_sram :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      request_access |=> sram_ce && sram_we == request_write_q && sram_addr == request_address_q);

  // Read data leaves exactly COLLAR_LAT cycles after the request
  if (SERIAL) begin : g_serial
    localparam int TOP_BIT = WIDTH - 1;

    int   pick;
    int   pick_history[COLLAR_LAT];
    logic bit_then;
    logic unused_word;

    assign unused_word = ^read_word;

    // Bit position a serial read must return
    always_comb begin
      if (request_no_write) begin
        pick = request_right ? int'(request_bit_pos) : TOP_BIT - int'(request_bit_pos);
      end else if (request_after_write) begin
        pick = request_right ? TOP_BIT : 0;
      end else begin
        pick = request_right ? 0 : TOP_BIT;
      end
    end

    always_ff @(posedge clk) begin
      pick_history[0] <= pick;
      for (int stage = 1; stage < COLLAR_LAT; stage++) begin
        pick_history[stage] <= pick_history[stage-1];
      end
    end

    always_comb begin
      bit_then = 1'b0;
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (pick_history[COLLAR_LAT-1] == bit_index) begin
          bit_then = word_then[bit_index];
        end
      end
    end

    serial_latency :
    assert property (@(posedge clk) disable iff (!unit_rst_n)
        request_read |-> ##COLLAR_LAT serial_out == bit_then);
  end else begin : g_parallel
    logic unused_serial;
    assign unused_serial = ^{request_right, request_after_write, request_no_write,
                             request_bit_pos, serial_out};

    read_latency :
    assert property (@(posedge clk) disable iff (!unit_rst_n)
        request_read |-> ##COLLAR_LAT read_word == word_then);
  end

endmodule

bind rl_collar rl_collar_checker #(
    .WIDTH (WIDTH),
    .SERIAL(SERIAL)
) u_collar_checker (
    .clk(clk),
    .unit_rst_n(unit_rst_n),
    .test_mode(test_mode),
    .request_access(request_access),
    .request_read(request_read),
    .request_write(request_write),
    .request_address(collar.req.address),
    .request_right(collar.req.shift_right),
    .request_after_write(collar.req.after_write),
    .request_no_write(collar.req.no_write),
    .request_bit_pos(collar.req.bit_pos),
    .test_active(test_active),
    .func_ce(func_ce),
    .func_we(func_we),
    .func_addr(func_addr),
    .sram_ce(sram_ce),
    .sram_we(sram_we),
    .sram_addr(sram_addr),
    .sram_word(sram_rdata[WIDTH-1:0]),
    .read_word(collar.read_data[WIDTH-1:0]),
    .serial_out(collar.serial_out)
);
