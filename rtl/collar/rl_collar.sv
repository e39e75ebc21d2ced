// Memory collar

module rl_collar
  import rl_pkg::*;
#(
    parameter mem_cfg_t CFG = port_kind(DEFAULT_MEM_TABLE[0]),
    parameter bit HAS_SERIAL = BUILD_HAS_SERIAL
) (
    input logic clk,
    input logic rst_n,
    input logic unit_rst_n,
    rl_collar_if.collar collar,
    rl_chain_if.collar chain,

    // Functional port
    input  logic              func_ce,
    input  logic              func_we,
    input  logic [ADDR_W-1:0] func_addr,
    input  logic [DATA_W-1:0] func_wdata,
    output logic [DATA_W-1:0] func_rdata,

    // SRAM port
    output logic                              sram_ce,
    output logic                              sram_we,
    output logic [ADDR_W-1:0]                 sram_addr,
    output logic [DATA_W-1:0]                 sram_wdata,
    input  logic [DATA_W-1:0]                 sram_rdata,
    output logic [       1:0]                 sram_spare_row_en,
    output logic [       1:0][    ADDR_W-1:0] sram_spare_row,
    output logic [       1:0]                 sram_spare_col_en,
    output logic [       1:0][PHYS_COL_W-1:0] sram_spare_col
);

  localparam int WIDTH = (CFG.width == '0) ? 1 : (int'(CFG.width) > DATA_W) ? DATA_W :
      int'(CFG.width);
  localparam int MUX_LOG2 = int'(CFG.mux_log2);
  localparam bit SERIAL = CFG.serial && HAS_SERIAL;
  localparam int READ_STAGES = COLLAR_LAT - 2;

  // Check the build parameters
  if (READ_STAGES < 2) begin : g_bad_latency
    $error("rl_collar: COLLAR_LAT %0d leaves fewer than two read stages", COLLAR_LAT);
  end

  // Lane request
  logic test_mode;
  logic request_access;
  logic request_write;
  logic request_read;

  // Registered test request
  logic test_mode_q;
  logic test_active;
  logic access_q;
  logic write_q;
  logic [ADDR_W-1:0] address_q;
  logic test_read;
  logic [WIDTH-1:0] test_word;

  // Read tracking
  logic raw_valid;

  // Repair register
  repair_t repair_active;

  assign test_mode = collar.test_mode;
  assign request_access = collar.req.access && test_mode;
  assign request_write = collar.req.write;
  assign request_read = request_access && !request_write;

  // Register the test request
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      test_mode_q <= 1'b0;
      access_q <= 1'b0;
      write_q <= 1'b0;
      address_q <= '0;
    end else begin
      test_mode_q <= test_mode;
      access_q <= request_access;
      if (request_access) begin
        write_q   <= request_write;
        address_q <= collar.req.address;
      end
    end
  end

  // Drop to functional mode at once in reset
  assign test_active = test_mode_q && unit_rst_n;
  assign test_read   = test_active && access_q && !write_q;

  // Select the SRAM driver
  always_comb begin
    sram_wdata = '0;
    if (test_active) begin
      sram_ce = access_q;
      sram_we = access_q && write_q;
      sram_addr = address_q;
      sram_wdata[WIDTH-1:0] = test_word;
    end else begin
      sram_ce = func_ce;
      sram_we = func_we;
      sram_addr = func_addr;
      sram_wdata[WIDTH-1:0] = func_wdata[WIDTH-1:0];
    end
  end

  always_comb begin
    func_rdata = '0;
    func_rdata[WIDTH-1:0] = sram_rdata[WIDTH-1:0];
  end

  // Ignore input bits above the memory width
  if (WIDTH < DATA_W) begin : g_upper
    logic unused_upper;
    assign unused_upper = ^{sram_rdata[DATA_W-1:WIDTH], func_wdata[DATA_W-1:WIDTH]};
  end

  // Mark the cycle in which read data leaves the SRAM
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      raw_valid <= 1'b0;
    end else begin
      raw_valid <= test_read;
    end
  end

  if (SERIAL) begin : g_serial
    localparam logic [BIT_W-1:0] TOP_BIT = BIT_W'(WIDTH - 1);

    logic [BIT_W-1:0] request_target;
    logic [BIT_W-1:0] request_pick;
    logic shift_right_q;
    logic serial_in_q;
    logic [BIT_W-1:0] pick_q;
    logic [BIT_W-1:0] raw_pick;
    logic raw_bit;
    logic [READ_STAGES-2:0] stage_serial;
    logic serial_out_q;

    // Choose the bit a read returns. An element without a write never shifts, so its reads
    // return the target position itself. A read behind the write of its position returns
    // the bit just shifted in.
    assign request_target = collar.req.shift_right ? collar.req.bit_pos :
        TOP_BIT - collar.req.bit_pos;

    always_comb begin
      if (collar.req.no_write) begin
        request_pick = request_target;
      end else if (collar.req.after_write) begin
        request_pick = collar.req.shift_right ? TOP_BIT : '0;
      end else begin
        request_pick = collar.req.shift_right ? '0 : TOP_BIT;
      end
    end

    // Register the shift fields and the returned bit index
    always_ff @(posedge clk) begin
      if (!unit_rst_n) begin
        shift_right_q <= 1'b0;
        serial_in_q <= 1'b0;
        pick_q <= '0;
        raw_pick <= '0;
      end else begin
        if (request_access) begin
          shift_right_q <= collar.req.shift_right;
          serial_in_q <= collar.req.serial_in;
          pick_q <= request_pick;
        end
        raw_pick <= pick_q;
      end
    end

    // Select the returned bit from the SRAM output
    always_comb begin
      raw_bit = 1'b0;
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (raw_pick == BIT_W'(bit_index)) begin
          raw_bit = sram_rdata[bit_index];
        end
      end
    end

    // Shift the word copy for serial writes
    rl_collar_serial #(
        .WIDTH(WIDTH)
    ) u_serial (
        .clk(clk),
        .rst_n(unit_rst_n),
        .read_arrives(raw_valid),
        .read_word(sram_rdata[WIDTH-1:0]),
        .write_issue(test_active && access_q && write_q),
        .shift_right(shift_right_q),
        .serial_in(serial_in_q),
        .write_word(test_word)
    );

    // Register the returned bit in two or more stages, loading only on a read
    always_ff @(posedge clk) begin
      if (raw_valid) begin
        stage_serial[0] <= raw_bit;
      end
      for (int stage = 1; stage < READ_STAGES - 1; stage++) begin
        stage_serial[stage] <= stage_serial[stage-1];
      end
      serial_out_q <= stage_serial[READ_STAGES-2];
    end

    assign collar.read_data  = '0;
    assign collar.serial_out = serial_out_q;
  end else begin : g_parallel
    logic data_q;
    bg_t background_q;
    logic [READ_STAGES-2:0][WIDTH-1:0] stage_data;
    logic [WIDTH-1:0] read_word_q;

    // Register the write-data descriptor
    always_ff @(posedge clk) begin
      if (!unit_rst_n) begin
        data_q <= 1'b0;
        background_q <= '0;
      end else if (request_access) begin
        data_q <= collar.req.data;
        background_q <= collar.req.background;
      end
    end

    // Build the write word from the background on physical parity
    for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_pattern
      assign test_word[bit_index] = data_q ^ pattern_bit(
          background_q, address_q, BIT_W'(bit_index), MUX_LOG2_W'(MUX_LOG2)
      );
    end

    // Register read data in two or more stages. Only the first stage loads on a read. The
    // later stages follow it in every cycle, so they need no enable and still change only
    // after a test read.
    always_ff @(posedge clk) begin
      if (raw_valid) begin
        stage_data[0] <= sram_rdata[WIDTH-1:0];
      end
      for (int stage = 1; stage < READ_STAGES - 1; stage++) begin
        stage_data[stage] <= stage_data[stage-1];
      end
      read_word_q <= stage_data[READ_STAGES-2];
    end

    always_comb begin
      collar.read_data = '0;
      collar.read_data[WIDTH-1:0] = read_word_q;
    end
    assign collar.serial_out = 1'b0;
  end

  // Repair register in the chain
  rl_collar_repair u_repair (
      .clk(clk),
      .rst_n(rst_n),
      .unit_rst_n(unit_rst_n),
      .shift(chain.shift),
      .update(chain.update),
      .capture(chain.capture),
      .chain_in(chain.chain_in),
      .chain_out(chain.chain_out),
      .active(repair_active)
  );

  // Drive the redundancy pins
  assign sram_spare_row_en = {repair_active.row1_en, repair_active.row0_en};
  assign sram_spare_row[0] = repair_active.row0;
  assign sram_spare_row[1] = repair_active.row1;
  assign sram_spare_col_en = {repair_active.col1_en, repair_active.col0_en};
  assign sram_spare_col[0] = repair_active.col0;
  assign sram_spare_col[1] = repair_active.col1;

endmodule
