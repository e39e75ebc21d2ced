// eFuse image reader

module rl_repair_fuse
  import rl_pkg::*;
#(
    parameter int NUM_MEM = DEFAULT_NUM_MEM,
    parameter mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = DEFAULT_MEM_TABLE[NUM_MEM-1:0]
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  logic                           abort,
    output logic                           fuse_req,
    output logic         [FUSE_ADDR_W-1:0] fuse_addr,
    input  logic                           fuse_ack,
    input  logic         [FUSE_DATA_W-1:0] fuse_rdata,
    output logic                           done,
    output status_e                        status,
    output logic                           image_valid,
    output logic                           image_commit,
    output repair_t      [    NUM_MEM-1:0] fuse_word,
    output spare_flags_t [    NUM_MEM-1:0] fuse_flags,
    output logic         [    NUM_MEM-1:0] fuse_named
);

  localparam int ACK_LIMIT = 256;
  localparam int TIMER_W = $clog2(ACK_LIMIT);
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_FINAL_XOR = 32'hFFFF_FFFF;
  localparam int HEADER_MAGIC_LSB = 16;
  localparam int HEADER_VERSION_LSB = 8;
  localparam int ENTRY_MEMORY_LSB = 26;
  localparam int ENTRY_SPARE_W = 30;
  localparam int ENTRY_POSITION_W = 2;
  localparam logic [ENTRY_POSITION_W-1:0] ENTRY_WORD_A = 2'd0;
  localparam logic [ENTRY_POSITION_W-1:0] ENTRY_WORD_B = 2'd1;
  localparam logic [ENTRY_POSITION_W-1:0] ENTRY_WORD_C = 2'd2;

  typedef enum logic [1:0] {
    FUSE_IDLE    = 2'd0,
    FUSE_REQUEST = 2'd1,
    FUSE_CHECK   = 2'd2
  } fuse_state_e;

  typedef logic [NUM_MEM-1:0][ADDR_W:0] row_limit_t;
  typedef logic [NUM_MEM-1:0][PHYS_COL_W:0] col_limit_t;

  function automatic row_limit_t row_limits();
    row_limit_t limits;
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      limits[mem] = (ADDR_W + 1)'(int'(MEM_TABLE[mem].depth) >> MEM_TABLE[mem].mux_log2);
    end
    return limits;
  endfunction

  function automatic col_limit_t col_limits();
    col_limit_t limits;
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      limits[mem] = (PHYS_COL_W + 1)'(int'(MEM_TABLE[mem].width) << MEM_TABLE[mem].mux_log2);
    end
    return limits;
  endfunction

  localparam row_limit_t ROW_LIMIT = row_limits();
  localparam col_limit_t COL_LIMIT = col_limits();

  fuse_state_e state;
  logic [FUSE_ADDR_W-1:0] word_index;
  logic [FUSE_ADDR_W-1:0] crc_index;
  logic [ENTRY_POSITION_W-1:0] entry_position;
  logic with_flags;
  logic [TIMER_W-1:0] timer;
  logic [FUSE_DATA_W-1:0] word;
  logic [ENTRY_SPARE_W-1:0] first_word;
  logic [FUSE_DATA_W-1:0] second_word;
  logic [31:0] crc;
  logic [31:0] crc_next;
  logic range_error;

  // Fields of the word being checked
  logic header_ok;
  logic header_with_flags;
  logic [FUSE_COUNT_W-1:0] entry_count;
  logic entry_last;
  logic [FUSE_DATA_W-1:0] column_word;
  spare_flags_t entry_flags;
  logic [MEM_ID_W-1:0] entry_memory;
  repair_t entry_word;
  logic entry_in_range;
  repair_t clean_word;
  logic [ADDR_W:0] row_limit;
  logic [PHYS_COL_W:0] col_limit;

  assign entry_count = word[FUSE_COUNT_W-1:0];
  assign header_with_flags = (word[HEADER_MAGIC_LSB-1:HEADER_VERSION_LSB] == FUSE_VERSION_FLAGS);
  assign header_ok = (word[FUSE_DATA_W-1:HEADER_MAGIC_LSB] == FUSE_MAGIC) &&
      ((word[HEADER_MAGIC_LSB-1:HEADER_VERSION_LSB] == FUSE_VERSION) || header_with_flags) &&
      (32'(entry_count) <= NUM_MEM);

  // Word A holds the rows, word B the columns and the memory, word C the flags. An entry is
  // checked on its last word.
  assign entry_last = with_flags ?
      (entry_position == ENTRY_WORD_C) : (entry_position == ENTRY_WORD_B);
  assign column_word = with_flags ? second_word : word;
  assign entry_flags = with_flags ? word[SPARE_FLAGS_W-1:0] : '0;
  assign entry_memory = column_word[FUSE_DATA_W-1:ENTRY_MEMORY_LSB];
  assign entry_word = {column_word[ENTRY_MEMORY_LSB-1:0], first_word};

  // Look up the size of the named memory
  always_comb begin
    row_limit = '0;
    col_limit = '0;
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      if (entry_memory == MEM_ID_W'(mem)) begin
        row_limit = ROW_LIMIT[mem];
        col_limit = COL_LIMIT[mem];
      end
    end
  end

  assign entry_in_range = (32'(entry_memory) < NUM_MEM) &&
      (!entry_word.row0_en || ({1'b0, entry_word.row0} < row_limit)) &&
      (!entry_word.row1_en || ({1'b0, entry_word.row1} < row_limit)) &&
      (!entry_word.col0_en || ({1'b0, entry_word.col0} < col_limit)) &&
      (!entry_word.col1_en || ({1'b0, entry_word.col1} < col_limit)) &&
      !(entry_word.row0_en && entry_flags.row0) && !(entry_word.row1_en && entry_flags.row1) &&
      !(entry_word.col0_en && entry_flags.col0) && !(entry_word.col1_en && entry_flags.col1);

  // Clear the addresses of disabled spares
  always_comb begin
    clean_word = entry_word;
    if (!entry_word.row0_en) clean_word.row0 = '0;
    if (!entry_word.row1_en) clean_word.row1 = '0;
    if (!entry_word.col0_en) clean_word.col0 = '0;
    if (!entry_word.col1_en) clean_word.col1 = '0;
  end

  rl_crc32 u_crc (
      .crc_in (crc),
      .data   (word),
      .crc_out(crc_next)
  );

  // Read one word per request, check it in the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FUSE_IDLE;
      word_index <= '0;
      crc_index <= '0;
      entry_position <= '0;
      with_flags <= 1'b0;
      timer <= '0;
      crc <= CRC_INIT;
      range_error <= 1'b0;
      image_valid <= 1'b0;
      fuse_named <= '0;
      done <= 1'b0;
      status <= ST_OK;
    end else begin
      done <= 1'b0;
      if (abort) begin
        state <= FUSE_IDLE;
      end else begin
        case (state)
          FUSE_IDLE: begin
            if (start) begin
              state <= FUSE_REQUEST;
              word_index <= '0;
              crc_index <= '0;
              entry_position <= '0;
              timer <= '0;
              crc <= CRC_INIT;
              range_error <= 1'b0;
              image_valid <= 1'b0;
              fuse_named <= '0;
            end
          end
          FUSE_REQUEST: begin
            if (fuse_ack) begin
              state <= FUSE_CHECK;
            end else if (timer == TIMER_W'(ACK_LIMIT - 1)) begin
              state  <= FUSE_IDLE;
              done   <= 1'b1;
              status <= ST_FUSE_NO_ACK;
            end else begin
              timer <= timer + 1'b1;
            end
          end
          default: begin
            crc <= crc_next;
            timer <= '0;
            word_index <= word_index + 1'b1;
            state <= FUSE_REQUEST;
            if (word_index == '0) begin
              with_flags <= header_with_flags;
              if (header_with_flags) begin
                crc_index <= FUSE_ADDR_W'({entry_count, 1'b0}) + FUSE_ADDR_W'(entry_count) +
                    FUSE_ADDR_W'(1);
              end else begin
                crc_index <= FUSE_ADDR_W'({entry_count, 1'b1});
              end
              if (!header_ok) begin
                state  <= FUSE_IDLE;
                done   <= 1'b1;
                status <= ST_FUSE_HEADER;
              end
            end else if (word_index == crc_index) begin
              state <= FUSE_IDLE;
              done  <= 1'b1;
              if (word != (crc ^ CRC_FINAL_XOR)) begin
                status <= ST_FUSE_CRC;
              end else if (range_error) begin
                status <= ST_FUSE_RANGE;
              end else begin
                status <= ST_OK;
                image_valid <= 1'b1;
              end
            end else if (!entry_last) begin
              entry_position <= entry_position + 1'b1;
            end else begin
              entry_position <= '0;
              if (!entry_in_range) begin
                range_error <= 1'b1;
              end else begin
                for (int mem = 0; mem < NUM_MEM; mem++) begin
                  if (entry_memory == MEM_ID_W'(mem)) begin
                    fuse_named[mem] <= 1'b1;
                  end
                end
              end
            end
          end
        endcase
      end
    end
  end

  // Capture data and entries, data only
  always_ff @(posedge clk) begin
    if ((state == FUSE_REQUEST) && fuse_ack) begin
      word <= fuse_rdata;
    end
    if ((state == FUSE_CHECK) && (entry_position == ENTRY_WORD_A)) begin
      first_word <= word[ENTRY_SPARE_W-1:0];
    end
    if ((state == FUSE_CHECK) && (entry_position == ENTRY_WORD_B)) begin
      second_word <= word;
    end
    if ((state == FUSE_CHECK) && (word_index != '0) && (word_index != crc_index) && entry_last &&
        entry_in_range) begin
      for (int mem = 0; mem < NUM_MEM; mem++) begin
        if (entry_memory == MEM_ID_W'(mem)) begin
          fuse_word[mem]  <= clean_word;
          fuse_flags[mem] <= entry_flags;
        end
      end
    end
  end

  // Accept a good image at its check
  assign image_commit = (state == FUSE_CHECK) && !abort && (word_index != '0) &&
      (word_index == crc_index) && (word == (crc ^ CRC_FINAL_XOR)) && !range_error;

  // Never request while in reset, nor in the cycle an abort arrives
  assign fuse_req = (state == FUSE_REQUEST) && rst_n && !abort;
  assign fuse_addr = word_index;

endmodule
