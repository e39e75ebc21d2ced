// Comparator types and bit helpers

package rl_ora_pkg;
  import rl_pkg::*;

  localparam int COUNT_W = RETEST_W;

  // Slot op fields the lanes need at read-data time
  typedef struct packed {
    logic              read;
    logic              retest;
    logic              data;
    bg_t               background;
    logic              shift_right;
    logic [BIT_W-1:0]  bit_pos;
    logic [ELEM_W-1:0] element;
    logic [OPIX_W-1:0] op_index;
    logic              second;
    logic              after_write;
    logic              locating;
    logic              locating_muxed;
  } slot_info_t;

  // Context of a queued read that is stored per entry
  typedef struct packed {
    logic [ADDR_W-1:0] address;
    logic [ELEM_W-1:0] element;
    logic [OPIX_W-1:0] op_index;
    bg_t               background;
    logic              second;
  } entry_info_t;

  // Serial location of a queued read
  typedef struct packed {
    logic             shift_right;
    logic [BIT_W-1:0] position;
    logic             suspect;
    logic             ambiguous;
  } entry_place_t;

  // Context of one failing read
  typedef struct packed {
    logic [ADDR_W-1:0] address;
    logic [ELEM_W-1:0] element;
    logic [OPIX_W-1:0] op_index;
    bg_t               background;
    logic              second;
    logic              shift_right;
    logic [BIT_W-1:0]  position;
    logic              suspect;
    logic              ambiguous;
    logic              retest_mode;
  } read_info_t;

  // Inclusive prefix OR, log depth
  function automatic logic [DATA_W-1:0] prefix_any(logic [DATA_W-1:0] value);
    logic [DATA_W-1:0] seen;
    seen = value;
    for (int span = 1; span < DATA_W; span = span * 2) begin
      seen = seen | (seen << span);
    end
    return seen;
  endfunction

  // Inclusive prefix of "at least two ones", log depth
  function automatic logic [DATA_W-1:0] prefix_two(logic [DATA_W-1:0] value);
    logic [DATA_W-1:0] one;
    logic [DATA_W-1:0] two;
    one = value;
    two = '0;
    for (int span = 1; span < DATA_W; span = span * 2) begin
      two = two | (two << span) | (one & (one << span));
      one = one | (one << span);
    end
    return two;
  endfunction

  // Lowest set bit as a one-hot vector
  function automatic logic [DATA_W-1:0] lowest_one(logic [DATA_W-1:0] value);
    return value & ~(prefix_any(value) << 1);
  endfunction

  // Second-lowest set bit as a one-hot vector
  function automatic logic [DATA_W-1:0] second_one(logic [DATA_W-1:0] value);
    return value & (prefix_any(value) << 1) & ~(prefix_two(value) << 1);
  endfunction

  // At least three set bits
  function automatic logic three_or_more(logic [DATA_W-1:0] value);
    return |(value & (prefix_two(value) << 1));
  endfunction

  // Position of a one-hot bit, one OR tree per index bit
  function automatic logic [BIT_W-1:0] one_hot_index(logic [DATA_W-1:0] one_hot);
    logic [ BIT_W-1:0] index;
    logic [DATA_W-1:0] select;
    for (int weight = 0; weight < BIT_W; weight++) begin
      for (int position = 0; position < DATA_W; position++) begin
        select[position] = position[weight];
      end
      index[weight] = |(one_hot & select);
    end
    return index;
  endfunction

endpackage
