// Merged eFuse image builder and readout

module rl_repair_image
  import rl_pkg::*;
#(
    parameter  int NUM_MEM = DEFAULT_NUM_MEM,
    localparam int INDEX_W = (NUM_MEM > 1) ? $clog2(NUM_MEM) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  logic                           abort,
    input  logic                           invalidate,
    input  repair_t      [    NUM_MEM-1:0] applied,
    input  spare_flags_t [    NUM_MEM-1:0] defective,
    input  logic         [FUSE_ADDR_W-1:0] image_index,
    output logic                           done,
    output logic         [FUSE_DATA_W-1:0] image_data,
    output logic         [FUSE_ADDR_W-1:0] image_length
);

  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_FINAL_XOR = 32'hFFFF_FFFF;
  localparam int COUNT_W = $clog2(NUM_MEM + 1);
  localparam int ROW_FIELDS_W = 2 * (ADDR_W + 1);
  localparam int ENTRY_INDEX_W = FUSE_ADDR_W - 1;

  // Header and CRC words around the entries
  localparam int FRAME_WORDS = 2;

  localparam int THIRD_SCALE = 171;
  localparam int THIRD_SHIFT = 9;
  localparam int PRODUCT_W = FUSE_ADDR_W + THIRD_SHIFT;

  typedef enum logic [2:0] {
    IMAGE_IDLE   = 3'd0,
    IMAGE_COUNT  = 3'd1,
    IMAGE_HEADER = 3'd2,
    IMAGE_SCAN   = 3'd3,
    IMAGE_FINISH = 3'd4
  } image_state_e;

  image_state_e state;
  spare_flags_t [NUM_MEM-1:0] image_flags;
  logic [NUM_MEM-1:0] has_entry;
  logic [COUNT_W-1:0] entry_count;
  logic [COUNT_W-1:0] entry_total;
  logic [COUNT_W-1:0] entry_index;
  logic [INDEX_W-1:0] scan_index;
  logic scan_valid;
  logic scan_entry;
  logic [INDEX_W-1:0] scan_memory;
  logic [FUSE_DATA_W-1:0] scan_first;
  logic [FUSE_DATA_W-1:0] scan_second;
  logic [FUSE_DATA_W-1:0] scan_third;
  logic scan_take;
  logic [NUM_MEM-1:0][INDEX_W-1:0] entry_memory;
  logic [31:0] crc;
  logic [31:0] crc_first;
  logic [31:0] crc_second;
  logic [31:0] crc_third;
  logic [31:0] crc_word;
  logic [FUSE_DATA_W-1:0] first_data;
  logic [FUSE_DATA_W-1:0] second_data;
  logic [FUSE_DATA_W-1:0] third_data;
  logic [FUSE_DATA_W-1:0] header_word;
  logic [FUSE_ADDR_W-1:0] read_offset;
  logic [PRODUCT_W-1:0] read_product;
  logic [ENTRY_INDEX_W-1:0] read_entry;
  logic [FUSE_ADDR_W-1:0] read_entry_start;
  logic [FUSE_ADDR_W-1:0] read_position;
  logic [INDEX_W-1:0] read_memory;
  repair_t read_word;

  // Word A carries the spare rows, word B the spare columns and the memory, word C the flags
  function automatic logic [FUSE_DATA_W-1:0] entry_first_word(logic [ROW_FIELDS_W-1:0] rows);
    return FUSE_DATA_W'(rows);
  endfunction

  function automatic logic [FUSE_DATA_W-1:0] entry_second_word(
      logic [REPAIR_W-ROW_FIELDS_W-1:0] columns, logic [MEM_ID_W-1:0] memory);
    return {memory, columns};
  endfunction

  function automatic logic [FUSE_DATA_W-1:0] entry_third_word(spare_flags_t flags);
    return FUSE_DATA_W'(flags);
  endfunction

  // Memories with an enabled spare or a flag
  always_comb begin
    entry_count = '0;
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      has_entry[mem] = applied[mem].row0_en || applied[mem].row1_en || applied[mem].col0_en ||
          applied[mem].col1_en || (image_flags[mem] != '0);
      entry_count = entry_count + COUNT_W'(has_entry[mem]);
    end
  end

  assign header_word = {FUSE_MAGIC, FUSE_VERSION_FLAGS, FUSE_COUNT_W'(entry_total)};

  // Register the scanned words, so that the memory select and the CRC take separate
  // cycles
  always_ff @(posedge clk) begin
    if (state == IMAGE_SCAN) begin
      scan_entry <= has_entry[scan_index];
      scan_memory <= scan_index;
      scan_first <= entry_first_word(applied[scan_index][ROW_FIELDS_W-1:0]);
      scan_second <= entry_second_word(
          applied[scan_index][REPAIR_W-1:ROW_FIELDS_W], MEM_ID_W'(scan_index)
      );
      scan_third <= entry_third_word(image_flags[scan_index]);
    end
  end

  assign scan_take   = scan_valid && scan_entry;

  // Feed the header alone or the three words of one entry
  assign first_data  = (state == IMAGE_HEADER) ? header_word : scan_first;
  assign second_data = scan_second;
  assign third_data  = scan_third;

  rl_crc32 u_crc_first (
      .crc_in (crc),
      .data   (first_data),
      .crc_out(crc_first)
  );

  rl_crc32 u_crc_second (
      .crc_in (crc_first),
      .data   (second_data),
      .crc_out(crc_second)
  );

  rl_crc32 u_crc_third (
      .crc_in (crc_second),
      .data   (third_data),
      .crc_out(crc_third)
  );

  // Take the flags, count, then one memory per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IMAGE_IDLE;
      entry_total <= '0;
      entry_index <= '0;
      scan_index <= '0;
      scan_valid <= 1'b0;
      crc <= CRC_INIT;
      crc_word <= '0;
      image_length <= '0;
      image_flags <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (invalidate) begin
        image_length <= '0;
      end
      if (abort) begin
        state <= IMAGE_IDLE;
        scan_valid <= 1'b0;
      end else begin
        case (state)
          IMAGE_IDLE: begin
            if (start) begin
              state <= IMAGE_COUNT;
              image_length <= '0;
              image_flags <= defective;
            end
          end
          IMAGE_COUNT: begin
            state <= IMAGE_HEADER;
            entry_total <= entry_count;
            crc <= CRC_INIT;
            entry_index <= '0;
            scan_index <= '0;
            scan_valid <= 1'b0;
          end
          IMAGE_HEADER: begin
            state <= IMAGE_SCAN;
            crc   <= crc_first;
          end
          IMAGE_SCAN: begin
            scan_valid <= 1'b1;
            if (scan_take) begin
              crc <= crc_third;
              entry_index <= entry_index + 1'b1;
            end
            if (scan_index == INDEX_W'(NUM_MEM - 1)) begin
              state <= IMAGE_FINISH;
            end else begin
              scan_index <= scan_index + 1'b1;
            end
          end
          default: begin
            state <= IMAGE_IDLE;
            scan_valid <= 1'b0;
            done <= 1'b1;
            crc_word <= (scan_take ? crc_third : crc) ^ CRC_FINAL_XOR;
            image_length <= FUSE_ADDR_W'({entry_total, 1'b0}) + FUSE_ADDR_W'(entry_total) +
                FUSE_ADDR_W'(FRAME_WORDS);
          end
        endcase
      end
    end
  end

  // Entry list, data only
  always_ff @(posedge clk) begin
    if (scan_take) begin
      entry_memory[entry_index] <= scan_memory;
    end
  end

  // Find the entry and word behind an index. Multiplying by 171/512 divides offsets below
  // 256 by three exactly.
  assign read_offset = image_index - 1'b1;
  assign read_product = PRODUCT_W'(read_offset) * PRODUCT_W'(THIRD_SCALE);
  assign read_entry = ENTRY_INDEX_W'(read_product >> THIRD_SHIFT);
  assign read_entry_start = FUSE_ADDR_W'({read_entry, 1'b0}) + FUSE_ADDR_W'(read_entry);
  assign read_position = read_offset - read_entry_start;

  always_comb begin
    read_memory = '0;
    for (int entry = 0; entry < NUM_MEM; entry++) begin
      if (read_entry == ENTRY_INDEX_W'(entry)) begin
        read_memory = entry_memory[entry];
      end
    end
  end

  assign read_word = applied[read_memory];

  // Read one word of the image
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      image_data <= '0;
    end else begin
      if (image_index >= image_length) begin
        image_data <= '0;
      end else if (image_index == '0) begin
        image_data <= header_word;
      end else if (image_index == image_length - 1'b1) begin
        image_data <= crc_word;
      end else if (read_position == FUSE_ADDR_W'(0)) begin
        image_data <= entry_first_word(read_word[ROW_FIELDS_W-1:0]);
      end else if (read_position == FUSE_ADDR_W'(1)) begin
        image_data <= entry_second_word(read_word[REPAIR_W-1:ROW_FIELDS_W], MEM_ID_W'(read_memory));
      end else begin
        image_data <= entry_third_word(image_flags[read_memory]);
      end
    end
  end

endmodule
