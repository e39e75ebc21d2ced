// Transaction-level march model and scoreboard

package tb_model_pkg;
  import tb_fault_pkg::*;

  localparam int MODEL_MEM_MAX = 64;
  localparam int MODEL_GROUPS = 16;
  localparam int MODEL_ELEMENTS = 32;

  // Operation codes of the microcode
  localparam int OP_NONE = 0;
  localparam int OP_R0 = 1;
  localparam int OP_R1 = 2;
  localparam int OP_W0 = 3;
  localparam int OP_W1 = 4;
  localparam int OP_DR0 = 5;
  localparam int OP_DR1 = 6;
  localparam int OP_PAUSE = 7;

  localparam int ORDER_UP = 0;
  localparam int ORDER_DOWN = 1;
  localparam int ORDER_EITHER = 2;

  localparam int SCHEME_FAST_COLUMN = 0;
  localparam int SCHEME_FAST_ROW = 1;
  localparam int SCHEME_COMPLEMENT = 2;

  localparam int PROGRAM_UCODE = 0;
  localparam int PROGRAM_MARCH_C = 1;
  localparam int PROGRAM_DIAG_RS = 2;

  localparam int CLASS_NONE = 0;
  localparam int CLASS_STABLE = 1;
  localparam int CLASS_INTERMITTENT = 2;
  localparam int CLASS_RETEST_ONLY = 3;

  localparam int VERDICT_NOT_TESTED = 0;
  localparam int VERDICT_PASS = 1;
  localparam int VERDICT_REPAIRABLE = 2;
  localparam int VERDICT_UNREPAIRABLE = 3;
  localparam int VERDICT_INCOMPLETE = 4;
  localparam int VERDICT_FAIL = 5;
  localparam int VERDICT_UNCONFIRMED = 6;

  localparam int REPEAT_MAX = 255;

  localparam int SERIAL_READ_NO_WRITE = 0;
  localparam int SERIAL_READ_BEFORE_WRITE = 1;
  localparam int SERIAL_READ_AFTER_WRITE = 2;

  localparam int SHIFT_NONE = -1;
  localparam int SUSPECT_UNLOCATED_BIT = 255;

  // Completion records of the power-on sequence
  localparam int OPCODE_RUN = 1;
  localparam int OPCODE_FUSE_LOAD = 2;
  localparam int OPCODE_REPAIR_APPLY = 3;
  localparam int SOURCE_POWER_ON = 2;

  localparam int STATUS_OK = 'h00;
  localparam int STATUS_ABORTED = 'h01;
  localparam int STATUS_TIMEOUT = 'h02;
  localparam int STATUS_SKIPPED = 'h03;
  localparam int STATUS_FUSE_CRC = 'h10;
  localparam int STATUS_FUSE_HEADER = 'h11;
  localparam int STATUS_FUSE_RANGE = 'h12;
  localparam int STATUS_NO_FUSE_IMAGE = 'h15;
  localparam int STATUS_BAD_GROUP = 'h22;
  localparam int STATUS_OVER_BUDGET = 'h24;
  localparam int STATUS_MIXED_GROUP = 'h25;
  localparam int STATUS_NO_FEATURE = 'h26;

  localparam int POWER_ON_ROUNDS = 2;
  localparam int POWER_ON_RUNS = 1 + POWER_ON_ROUNDS;
  localparam int POWER_ON_APPLIES = 2 + POWER_ON_ROUNDS;
  localparam int FUSE_MAGIC = 'hF05E;

  // Spares of one memory: two rows and two physical columns, each with an enable
  typedef struct {
    bit row_en[2];
    int row[2];
    bit column_en[2];
    int column[2];
  } spare_word_t;

  // One step of the power-on sequence. run is the index of its run for a run step that runs,
  // apply the index of its apply for an apply step that runs, -1 otherwise.
  typedef struct {
    int number;
    int opcode;
    bit merge;
    int status;
    int run;
    int apply;
  } power_step_t;

  function automatic spare_word_t empty_spares();
    spare_word_t word;
    for (int s = 0; s < 2; s++) begin
      word.row_en[s] = 1'b0;
      word.row[s] = 0;
      word.column_en[s] = 1'b0;
      word.column[s] = 0;
    end
    return word;
  endfunction

  // Repair word as REPAIR_LO and REPAIR_HI show it
  function automatic logic [55:0] spare_word_pack(spare_word_t word);
    logic [55:0] packed_word;
    packed_word = '0;
    packed_word[13:0] = 14'(word.row_en[0] ? word.row[0] : 0);
    packed_word[14] = word.row_en[0];
    packed_word[28:15] = 14'(word.row_en[1] ? word.row[1] : 0);
    packed_word[29] = word.row_en[1];
    packed_word[41:30] = 12'(word.column_en[0] ? word.column[0] : 0);
    packed_word[42] = word.column_en[0];
    packed_word[54:43] = 12'(word.column_en[1] ? word.column[1] : 0);
    packed_word[55] = word.column_en[1];
    return packed_word;
  endfunction

  function automatic spare_word_t spare_word_unpack(logic [55:0] packed_word);
    spare_word_t word;
    word.row[0] = int'(packed_word[13:0]);
    word.row_en[0] = packed_word[14];
    word.row[1] = int'(packed_word[28:15]);
    word.row_en[1] = packed_word[29];
    word.column[0] = int'(packed_word[41:30]);
    word.column_en[0] = packed_word[42];
    word.column[1] = int'(packed_word[54:43]);
    word.column_en[1] = packed_word[55];
    return word;
  endfunction

  // Enabled lines of one kind, whatever spare carries them
  function automatic bit carries(spare_word_t word, bit column, int line);
    for (int s = 0; s < 2; s++) begin
      if (!column && word.row_en[s] && word.row[s] == line) return 1'b1;
      if (column && word.column_en[s] && word.column[s] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit same_lines(spare_word_t a, spare_word_t b);
    for (int s = 0; s < 2; s++) begin
      if (a.row_en[s] && !carries(b, 1'b0, a.row[s])) return 1'b0;
      if (b.row_en[s] && !carries(a, 1'b0, b.row[s])) return 1'b0;
      if (a.column_en[s] && !carries(b, 1'b1, a.column[s])) return 1'b0;
      if (b.column_en[s] && !carries(a, 1'b1, b.column[s])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string spare_text(spare_word_t word);
    string text;
    text = "";
    for (int s = 0; s < 2; s++) begin
      if (word.row_en[s]) text = {text, $sformatf(" row%0d=%0d", s, word.row[s])};
    end
    for (int s = 0; s < 2; s++) begin
      if (word.column_en[s]) text = {text, $sformatf(" col%0d=%0d", s, word.column[s])};
    end
    return text == "" ? " none" : text;
  endfunction

  // CRC-32 of the fuse image, each word least significant byte first
  function automatic logic [31:0] fuse_crc(logic [31:0] words[$], int count);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      for (int b = 0; b < 4; b++) begin
        crc ^= {24'h0, words[i][8*b+:8]};
        for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // One serial read: its kind, its target, the two shift ends, the pass kind, and whether it
  // observes a cell written straight from serial-in
  typedef struct {
    int mode;
    int target;
    int entry;
    int exit;
    bit locating;
    bit exact;
  } serial_read_t;

  typedef struct {
    int order;
    int scheme;
    int background;
    int select;
    bit shift_right;
    int op_count;
    int ops[8];
  } element_t;

  // Record fields
  typedef struct {
    int memory;
    int address;
    int bit_index;
    int element;
    int operation;
    int background;
    int select;
    bit second;
    bit shift_right;
    bit serial;
    int retest_class;
    bit suspect;
    int repeat_count;
  } record_fields_t;

  function automatic longint unsigned record_key(record_fields_t fields);
    logic [63:0] word;
    word = '0;
    word[5:0] = 6'(fields.memory);
    word[19:6] = 14'(fields.address);
    word[27:20] = 8'(fields.bit_index);
    word[32:28] = 5'(fields.element);
    word[35:33] = 3'(fields.operation);
    word[38:36] = 3'(fields.select);
    word[41:39] = 3'(fields.background);
    word[42] = fields.second;
    word[43] = fields.shift_right;
    word[44] = fields.serial;
    word[46:45] = 2'(fields.retest_class);
    word[47] = fields.suspect;
    return word;
  endfunction

  function automatic record_fields_t record_unpack(logic [63:0] word);
    record_fields_t fields;
    fields.memory = int'(word[5:0]);
    fields.address = int'(word[19:6]);
    fields.bit_index = int'(word[27:20]);
    fields.element = int'(word[32:28]);
    fields.operation = int'(word[35:33]);
    fields.select = int'(word[38:36]);
    fields.background = int'(word[41:39]);
    fields.second = word[42];
    fields.shift_right = word[43];
    fields.serial = word[44];
    fields.retest_class = int'(word[46:45]);
    fields.suspect = word[47];
    fields.repeat_count = int'(word[55:48]);
    return fields;
  endfunction

  function automatic string record_text(logic [63:0] word);
    record_fields_t fields;
    fields = record_unpack(word);
    return $sformatf(
        "mem %0d addr %0d bit %0d elem %0d op %0d bg %0d/%0d second %0d dir %0d serial %0d class %0d suspect %0d",
        fields.memory,
        fields.address,
        fields.bit_index,
        fields.element,
        fields.operation,
        fields.background,
        fields.select,
        fields.second,
        fields.shift_right,
        fields.serial,
        fields.retest_class,
        fields.suspect
    );
  endfunction

  function automatic element_t make_element(
      int order, int scheme, int background, int select, bit shift_right, int op0,
      int op1 = OP_NONE, int op2 = OP_NONE, int op3 = OP_NONE, int op4 = OP_NONE, int op5 = OP_NONE,
      int op6 = OP_NONE, int op7 = OP_NONE);
    element_t element;
    int codes[8];
    codes = '{op0, op1, op2, op3, op4, op5, op6, op7};
    element.order = order;
    element.scheme = scheme;
    element.background = background;
    element.select = select;
    element.shift_right = shift_right;
    element.op_count = 0;
    for (int i = 0; i < 8; i++) begin
      element.ops[i] = codes[i];
      if (codes[i] != OP_NONE && element.op_count == i) element.op_count = i + 1;
    end
    return element;
  endfunction

  // Register images of an element
  function automatic logic [31:0] element_ops_word(element_t element);
    logic [31:0] word;
    word = '0;
    for (int i = 0; i < element.op_count; i++) word[4*i+:4] = 4'(element.ops[i]);
    return word;
  endfunction

  function automatic logic [31:0] element_control_word(element_t element);
    logic [31:0] word;
    word = '0;
    word[1:0] = 2'(element.order);
    word[3:2] = 2'(element.scheme);
    word[6:4] = 3'(element.background);
    word[9:7] = 3'(element.select);
    word[10] = element.shift_right;
    return word;
  endfunction

  // Built-in programs
  function automatic void march_c_program(ref element_t march[$]);
    march.delete();
    march.push_back(make_element(ORDER_EITHER, SCHEME_FAST_COLUMN, BG_SOLID, 0, 0, OP_W0));
    march.push_back(make_element(ORDER_UP, SCHEME_FAST_COLUMN, BG_SOLID, 0, 0, OP_R0, OP_W1));
    march.push_back(make_element(ORDER_UP, SCHEME_FAST_COLUMN, BG_SOLID, 0, 0, OP_R1, OP_W0));
    march.push_back(make_element(ORDER_DOWN, SCHEME_FAST_COLUMN, BG_SOLID, 0, 0, OP_R0, OP_W1));
    march.push_back(make_element(ORDER_DOWN, SCHEME_FAST_COLUMN, BG_SOLID, 0, 0, OP_R1, OP_W0));
    march.push_back(make_element(ORDER_EITHER, SCHEME_FAST_COLUMN, BG_SOLID, 0, 0, OP_R0));
    alternate_shift(march);
  endfunction

  function automatic void diag_rs_program(ref element_t march[$]);
    march.delete();
    march.push_back(make_element(ORDER_EITHER, SCHEME_FAST_COLUMN, BG_SOLID, 0, 0, OP_W0));
    march.push_back(make_element(ORDER_UP, SCHEME_FAST_COLUMN, BG_SOLID, 0, 0, OP_DR0, OP_W1, OP_R1
                    ));
    march.push_back(make_element(ORDER_UP, SCHEME_FAST_COLUMN, BG_SOLID, 0, 0, OP_DR1, OP_W0, OP_R0
                    ));
    march.push_back(make_element(
                    ORDER_DOWN, SCHEME_FAST_COLUMN, BG_SOLID, 0, 0, OP_DR0, OP_W1, OP_R1));
    march.push_back(make_element(
                    ORDER_DOWN, SCHEME_FAST_COLUMN, BG_SOLID, 0, 0, OP_DR1, OP_W0, OP_R0));
    march.push_back(make_element(ORDER_EITHER, SCHEME_FAST_COLUMN, BG_SOLID, 0, 0, OP_DR0));
    for (int k = 0; k < 8; k++) begin
      march.push_back(make_element(ORDER_UP, SCHEME_FAST_COLUMN, BG_BIT_INDEX, k, 0, OP_W0));
      march.push_back(make_element(
                      ORDER_UP, SCHEME_FAST_COLUMN, BG_BIT_INDEX, k, 0, OP_DR0, OP_W1, OP_DR1));
    end
    alternate_shift(march);
  endfunction

  // Shift left in even elements and right in odd ones (serial groups only)
  function automatic void alternate_shift(ref element_t march[$]);
    foreach (march[e]) march[e].shift_right = e % 2 == 1;
  endfunction

  function automatic int operation_cost(int code, int pause_cycles);
    case (code)
      OP_DR0, OP_DR1: return 2;
      OP_PAUSE: return pause_cycles;
      OP_NONE: return 0;
      default: return 1;
    endcase
  endfunction

  function automatic bit pause_only(element_t element);
    for (int i = 0; i < element.op_count; i++) begin
      if (element.ops[i] != OP_PAUSE) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Address visited at step k of an element
  function automatic int step_address(int step, int depth, int mux_log2, int order, int scheme);
    int index;
    int rows;
    index = (order == ORDER_DOWN) ? depth - 1 - step : step;
    rows  = depth >> mux_log2;
    case (scheme)
      SCHEME_FAST_ROW: return ((index % rows) << mux_log2) + (index / rows);
      SCHEME_COMPLEMENT: return (index % 2 == 0) ? index / 2 : depth - 1 - index / 2;
      default: return index;
    endcase
  endfunction

  // Exhaustive spare allocation over failing cells, starting from the active spares. A
  // failure on a line served by an active spare needs another free spare of the same kind.
  function automatic bit repairable(int cell_row[$], int cell_column[$], bit row_en[2],
                                    int spare_row[2], bit column_en[2], int spare_column[2]);
    int rows_free;
    int columns_free;
    int left_row[$];
    int left_column[$];
    int candidate_rows[$];
    int count;
    bit moved_row[2];
    bit moved_column[2];

    rows_free = 2 - int'(row_en[0]) - int'(row_en[1]);
    columns_free = 2 - int'(column_en[0]) - int'(column_en[1]);
    moved_row = '{0, 0};
    moved_column = '{0, 0};

    // Move lines whose active spare failed
    foreach (cell_row[i]) begin
      bit on_row;
      bit on_column;
      on_row = 1'b0;
      on_column = 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (row_en[s] && spare_row[s] == cell_row[i]) begin
          on_row = 1'b1;
          moved_row[s] = 1'b1;
        end
      end
      if (!on_row) begin
        for (int s = 0; s < 2; s++) begin
          if (column_en[s] && spare_column[s] == cell_column[i]) begin
            on_column = 1'b1;
            moved_column[s] = 1'b1;
          end
        end
      end
      if (!on_row && !on_column) begin
        left_row.push_back(cell_row[i]);
        left_column.push_back(cell_column[i]);
      end
    end
    rows_free -= int'(moved_row[0]) + int'(moved_row[1]);
    columns_free -= int'(moved_column[0]) + int'(moved_column[1]);
    if (rows_free < 0 || columns_free < 0) return 1'b0;

    // Try every choice of up to rows_free rows
    foreach (left_row[i]) begin
      bit seen;
      seen = 1'b0;
      foreach (candidate_rows[j]) if (candidate_rows[j] == left_row[i]) seen = 1'b1;
      if (!seen) candidate_rows.push_back(left_row[i]);
    end
    count = candidate_rows.size();
    for (int first = -1; first < count; first++) begin
      for (int second = first; second < count; second++) begin
        int used;
        int columns[$];
        if (second == first && first != -1) continue;
        used = int'(first >= 0) + int'(second >= 0);
        if (used > rows_free) continue;
        foreach (left_row[i]) begin
          bit covered;
          bit seen;
          covered = (first >= 0 && left_row[i] == candidate_rows[first]) ||
              (second >= 0 && left_row[i] == candidate_rows[second]);
          if (covered) continue;
          seen = 1'b0;
          foreach (columns[j]) if (columns[j] == left_column[i]) seen = 1'b1;
          if (!seen) columns.push_back(left_column[i]);
        end
        if (columns.size() <= columns_free) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit holds(int values[$], int value);
    foreach (values[i]) if (values[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  // Good active spares that no failure flagged keep their lines
  function automatic spare_word_t keep_spares(bit row_en[2], int spare_row[2], bit column_en[2],
                                              int spare_column[2], bit flag[4]);
    spare_word_t word;
    word = empty_spares();
    for (int s = 0; s < 2; s++) begin
      if (row_en[s] && !flag[s]) begin
        word.row_en[s] = 1'b1;
        word.row[s] = spare_row[s];
      end
      if (column_en[s] && !flag[2+s]) begin
        word.column_en[s] = 1'b1;
        word.column[s] = spare_column[s];
      end
    end
    return word;
  endfunction

  // Put a line on the lowest spare of its kind that is free and not flagged. The search has
  // found room for it, and the design may pick another cover of the same cells.
  function automatic void place_spare(inout spare_word_t word, input bit column, input int line,
                                      input bit flag[4]);
    if (carries(word, column, line)) return;
    for (int s = 0; s < 2; s++) begin
      if (!column && !word.row_en[s] && !flag[s]) begin
        word.row_en[s] = 1'b1;
        word.row[s] = line;
        return;
      end
      if (column && !word.column_en[s] && !flag[2+s]) begin
        word.column_en[s] = 1'b1;
        word.column[s] = line;
        return;
      end
    end
  endfunction

  // Spare analysis with defective flags, flag order row 0, row 1, column 0, column 1. A
  // flagged active spare gives up its line at the start of the run, and a failure on the line
  // of a good active spare flags it and moves its line. cell_read groups the cells of one
  // read, because a read with three or more failing bits never flags a spare column. A cell
  // that is not exact (a serial read located by the pass rule) on a good active spare column
  // flags nothing and stays covered by that spare.
  function automatic bit analyse_spares(
      int cell_row[$], int cell_column[$], longint unsigned cell_read[$], bit cell_exact[$],
      bit row_en[2], int spare_row[2], bit column_en[2], int spare_column[2], bit flag_in[4],
      output bit flag_out[4], output spare_word_t allocation);
    int moved_rows[$];
    int moved_columns[$];
    int left_row[$];
    int left_column[$];
    int candidate_rows[$];
    int read_bits[longint unsigned];
    int rows_free;
    int columns_free;
    int count;

    flag_out   = flag_in;
    allocation = empty_spares();

    // Lines of flagged active spares that no good active spare serves
    for (int s = 0; s < 2; s++) begin
      bit served;
      if (row_en[s] && flag_in[s]) begin
        served = 1'b0;
        for (int t = 0; t < 2; t++) begin
          if (t != s && row_en[t] && !flag_in[t] && spare_row[t] == spare_row[s]) served = 1'b1;
        end
        if (!served && !holds(moved_rows, spare_row[s])) moved_rows.push_back(spare_row[s]);
      end
      if (column_en[s] && flag_in[2+s]) begin
        served = 1'b0;
        for (int t = 0; t < 2; t++) begin
          if (t != s && column_en[t] && !flag_in[2+t] && spare_column[t] == spare_column[s]) begin
            served = 1'b1;
          end
        end
        if (!served && !holds(moved_columns, spare_column[s])) begin
          moved_columns.push_back(spare_column[s]);
        end
      end
    end

    // Failing bits per read
    foreach (cell_read[i]) begin
      if (read_bits.exists(cell_read[i])) read_bits[cell_read[i]]++;
      else read_bits[cell_read[i]] = 1;
    end

    // Failures on spare lines flag the spare, the rest are left for the search
    foreach (cell_row[i]) begin
      bit covered;
      bit wide_read;
      covered = 1'b0;
      wide_read = i < cell_read.size() && read_bits[cell_read[i]] >= 3;
      for (int s = 0; s < 2 && !covered; s++) begin
        if (row_en[s] && !flag_in[s] && spare_row[s] == cell_row[i]) begin
          flag_out[s] = 1'b1;
          if (!holds(moved_rows, cell_row[i])) moved_rows.push_back(cell_row[i]);
          covered = 1'b1;
        end
      end
      if (!covered && holds(moved_rows, cell_row[i])) covered = 1'b1;
      for (int s = 0; s < 2 && !covered && !wide_read; s++) begin
        if (column_en[s] && !flag_in[2+s] && spare_column[s] == cell_column[i]) begin
          covered = 1'b1;
          if (i >= cell_exact.size() || cell_exact[i]) begin
            flag_out[2+s] = 1'b1;
            if (!holds(moved_columns, cell_column[i])) moved_columns.push_back(cell_column[i]);
          end
        end
      end
      if (!covered && holds(moved_columns, cell_column[i])) covered = 1'b1;
      if (!covered) begin
        left_row.push_back(cell_row[i]);
        left_column.push_back(cell_column[i]);
      end
    end

    // Moved lines take free spares that are not flagged
    rows_free = 0;
    columns_free = 0;
    for (int s = 0; s < 2; s++) begin
      if (!row_en[s] && !flag_in[s]) rows_free++;
      if (!column_en[s] && !flag_in[2+s]) columns_free++;
    end
    rows_free -= moved_rows.size();
    columns_free -= moved_columns.size();
    allocation = keep_spares(row_en, spare_row, column_en, spare_column, flag_out);
    if (rows_free < 0 || columns_free < 0) return 1'b0;

    // The search has no eight-cell store limit and needs none. The analysis takes a spare row
    // as soon as a row has more uncovered failing columns than spare columns left, and a spare
    // column likewise, before it stores the new cell. A stored row therefore holds at most two
    // cells and a stored column at most two, so the spares left cover at most 2 x 2 + 2 x 2 = 8
    // stored cells. A ninth uncovered cell means that no cover exists, and the search below
    // finds the same verdict.

    // Try every choice of up to rows_free rows
    foreach (left_row[i]) begin
      if (!holds(candidate_rows, left_row[i])) candidate_rows.push_back(left_row[i]);
    end
    count = candidate_rows.size();
    for (int first = -1; first < count; first++) begin
      for (int second = first; second < count; second++) begin
        int used;
        int columns[$];
        if (second == first && first != -1) continue;
        used = int'(first >= 0) + int'(second >= 0);
        if (used > rows_free) continue;
        foreach (left_row[i]) begin
          bit row_covered;
          row_covered = (first >= 0 && left_row[i] == candidate_rows[first]) ||
              (second >= 0 && left_row[i] == candidate_rows[second]);
          if (row_covered) continue;
          if (!holds(columns, left_column[i])) columns.push_back(left_column[i]);
        end
        if (columns.size() <= columns_free) begin
          foreach (moved_rows[i]) place_spare(allocation, 1'b0, moved_rows[i], flag_out);
          if (first >= 0) place_spare(allocation, 1'b0, candidate_rows[first], flag_out);
          if (second >= 0) place_spare(allocation, 1'b0, candidate_rows[second], flag_out);
          foreach (moved_columns[i]) place_spare(allocation, 1'b1, moved_columns[i], flag_out);
          foreach (columns[i]) place_spare(allocation, 1'b1, columns[i], flag_out);
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Repair word settled against the flags before an apply: a line on a flagged spare moves
  // to the lowest spare of its kind that the word leaves unused and that is not flagged,
  // unless a good spare of that kind already carries it, and is dropped when none is left
  function automatic void settle_spares(bit flag[4], inout bit row_en[2], inout int spare_row[2],
                                        inout bit column_en[2], inout int spare_column[2]);
    for (int kind = 0; kind < 2; kind++) begin
      bit enable[2];
      int line[2];
      for (int s = 0; s < 2; s++) begin
        enable[s] = kind == 0 ? row_en[s] : column_en[s];
        line[s] = kind == 0 ? spare_row[s] : spare_column[s];
      end
      for (int s = 0; s < 2; s++) begin
        bit carried;
        int target;
        if (!enable[s] || !flag[2*kind+s]) continue;
        enable[s] = 1'b0;
        carried = 1'b0;
        for (int t = 0; t < 2; t++) begin
          if (t != s && enable[t] && !flag[2*kind+t] && line[t] == line[s]) carried = 1'b1;
        end
        if (carried) continue;
        target = -1;
        for (int t = 1; t >= 0; t--) if (t != s && !enable[t] && !flag[2*kind+t]) target = t;
        if (target >= 0) begin
          enable[target] = 1'b1;
          line[target] = line[s];
        end
      end
      if (kind == 0) begin
        row_en = enable;
        spare_row = line;
      end else begin
        column_en = enable;
        spare_column = line;
      end
    end
  endfunction

  class tb_march_model;
    // Memory table and lane registers
    int num_mem;
    int depth[MODEL_MEM_MAX];
    int width[MODEL_MEM_MAX];
    int mux_log2[MODEL_MEM_MAX];
    bit serial[MODEL_MEM_MAX];
    int lane_group[MODEL_MEM_MAX];
    bit lane_enable[MODEL_MEM_MAX];
    int lane_weight[MODEL_MEM_MAX];
    bit has_bira;

    // Program and run options
    element_t ucode[$];
    int pause_cycles;
    int budget;

    // Predictions of the last run
    element_t march[$];
    int unsigned expected[longint unsigned];
    longint unsigned observations;
    bit tested[MODEL_MEM_MAX];
    bit failed[MODEL_MEM_MAX];
    int verdict[MODEL_MEM_MAX];
    longint unsigned group_cycles[MODEL_GROUPS];
    longint unsigned group_span[MODEL_GROUPS];
    int group_boundaries[MODEL_GROUPS];
    bit group_in_run[MODEL_GROUPS];
    int cell_row[MODEL_MEM_MAX][$];
    int cell_column[MODEL_MEM_MAX][$];
    longint unsigned cell_read[MODEL_MEM_MAX][$];
    bit cell_exact[MODEL_MEM_MAX][$];
    int cell_position[MODEL_MEM_MAX][$];

    // Exactness and SRAM read position of the failing observation being recorded
    bit current_exact;
    int current_position;

    // Flags and active spares as the last run found them, for a run that is stopped
    bit flags_before[MODEL_MEM_MAX][4];
    spare_word_t run_spares[MODEL_MEM_MAX];

    // Defective-spare flags, kept until core reset
    bit spare_defect[MODEL_MEM_MAX][4];

    // Repairs: the words active in the collars, the loaded fuse image, and the allocation
    // of each memory whose analysis finished in the last run that included it
    bit has_serial;
    spare_word_t active[MODEL_MEM_MAX];
    bit fuse_valid;
    bit fuse_named[MODEL_MEM_MAX];
    spare_word_t fuse_word[MODEL_MEM_MAX];
    bit analysed[MODEL_MEM_MAX];
    spare_word_t allocation[MODEL_MEM_MAX];
    int located_row[MODEL_MEM_MAX][$];
    int located_column[MODEL_MEM_MAX][$];

    // Power-on prediction: steps, and the groups, records and results of each run
    power_step_t power_steps[$];
    int power_runs;
    int power_applies;
    int run_mask[POWER_ON_RUNS];
    int unsigned run_expected[POWER_ON_RUNS][longint unsigned];
    longint unsigned run_observations[POWER_ON_RUNS];
    int run_verdict[POWER_ON_RUNS][MODEL_MEM_MAX];
    bit run_failed[POWER_ON_RUNS][MODEL_MEM_MAX];
    int run_sram_reads[POWER_ON_RUNS][MODEL_MEM_MAX];
    logic [3:0] run_defect[POWER_ON_RUNS][MODEL_MEM_MAX];
    spare_word_t applied[POWER_ON_APPLIES][MODEL_MEM_MAX];

    // Memories whose faults the testbench removes before a run of the sequence
    bit heal_before_run[POWER_ON_RUNS][MODEL_MEM_MAX];
    longint unsigned memory_observations[MODEL_MEM_MAX];

    // Collar copy of the last word of each serial memory
    word_t serial_copy[MODEL_MEM_MAX];

    // Observations of each memory in read order, with the number of the compared read that
    // made them (retest reads are not counted)
    int compared_reads[MODEL_MEM_MAX];
    int current_read;
    longint unsigned order_key[MODEL_MEM_MAX][$];
    int order_count[MODEL_MEM_MAX][$];
    int order_read[MODEL_MEM_MAX][$];

    // Every read of each memory at its SRAM port, retest reads included, and each failing
    // read with the positions and results of its retests, for runs that are stopped early
    int sram_reads[MODEL_MEM_MAX];
    int read_address[MODEL_MEM_MAX][$];
    int stop_position[MODEL_MEM_MAX][$];
    int stop_retest_first[MODEL_MEM_MAX][$];
    int stop_retest_count[MODEL_MEM_MAX][$];
    int stop_retest_base[MODEL_MEM_MAX][$];
    record_fields_t stop_fields[MODEL_MEM_MAX][$];
    word_t stop_mismatch[MODEL_MEM_MAX][$];
    word_t stop_retest_fail[MODEL_MEM_MAX][$];

    int unsigned stopped[longint unsigned];

    // Double reads by the reads that failed: first only, second only, both
    int double_first_only[MODEL_MEM_MAX];
    int double_second_only[MODEL_MEM_MAX];
    int double_both[MODEL_MEM_MAX];

    function new(int memories);
      num_mem = memories;
      has_bira = 1'b1;
      has_serial = 1'b1;
      fuse_valid = 1'b0;
      power_runs = 0;
      power_applies = 0;
      pause_cycles = 16;
      budget = 1023;
      for (int m = 0; m < MODEL_MEM_MAX; m++) begin
        depth[m] = 0;
        width[m] = 0;
        mux_log2[m] = 0;
        serial[m] = 1'b0;
        lane_group[m] = 0;
        lane_enable[m] = 1'b0;
        lane_weight[m] = 0;
        verdict[m] = VERDICT_NOT_TESTED;
        tested[m] = 1'b0;
        failed[m] = 1'b0;
        serial_copy[m] = '0;
        spare_defect[m] = '{0, 0, 0, 0};
        for (int r = 0; r < POWER_ON_RUNS; r++) heal_before_run[r][m] = 1'b0;
        active[m] = empty_spares();
        fuse_named[m] = 1'b0;
        fuse_word[m] = empty_spares();
        analysed[m] = 1'b0;
        allocation[m] = empty_spares();
      end
    endfunction

    function void set_memory(int memory, int memory_depth, int memory_width, int memory_mux_log2,
                             bit memory_serial, int group, int weight);
      depth[memory] = memory_depth;
      width[memory] = memory_width;
      mux_log2[memory] = memory_mux_log2;
      serial[memory] = memory_serial;
      lane_group[memory] = group;
      lane_enable[memory] = 1'b1;
      lane_weight[memory] = weight;
    endfunction

    // Reset values as the block leaves reset or soft reset
    function void reset_results();
      for (int m = 0; m < MODEL_MEM_MAX; m++) begin
        verdict[m] = VERDICT_NOT_TESTED;
        tested[m] = 1'b0;
        failed[m] = 1'b0;
        serial_copy[m] = '0;
        analysed[m] = 1'b0;
      end
      fuse_valid = 1'b0;
    endfunction

    // Core reset clears the defective-spare flags, soft reset keeps them
    function void clear_defects();
      for (int m = 0; m < MODEL_MEM_MAX; m++) spare_defect[m] = '{0, 0, 0, 0};
    endfunction

    function logic [3:0] defect_flags(int memory);
      return {
        spare_defect[memory][3],
        spare_defect[memory][2],
        spare_defect[memory][1],
        spare_defect[memory][0]
      };
    endfunction

    // Flags loaded from a fuse image are added to those already set
    function void load_defects(int memory, logic [3:0] flags);
      for (int s = 0; s < 4; s++) if (flags[s]) spare_defect[memory][s] = 1'b1;
    endfunction

    function int group_cost(int group);
      int cost;
      cost = 0;
      for (int m = 0; m < num_mem; m++) begin
        if (lane_enable[m] && lane_group[m] == group) cost += lane_weight[m];
      end
      return cost;
    endfunction

    function int group_depth(int group);
      int steps;
      steps = 0;
      for (int m = 0; m < num_mem; m++) begin
        if (lane_enable[m] && lane_group[m] == group && depth[m] > steps) steps = depth[m];
      end
      return steps;
    endfunction

    function int group_width(int group);
      int positions;
      positions = 0;
      for (int m = 0; m < num_mem; m++) begin
        if (lane_enable[m] && lane_group[m] == group && width[m] > positions) begin
          positions = width[m];
        end
      end
      return positions;
    endfunction

    function bit group_serial(int group);
      for (int m = 0; m < num_mem; m++) begin
        if (lane_enable[m] && lane_group[m] == group) return serial[m];
      end
      return 1'b0;
    endfunction

    function int element_cost(element_t element);
      int cost;
      cost = 0;
      for (int i = 0; i < element.op_count; i++) begin
        cost += operation_cost(element.ops[i], pause_cycles);
      end
      return cost;
    endfunction

    // Add observations of one record key
    function void expect_record(record_fields_t fields, int count);
      longint unsigned key;
      int row;
      int column;
      key = record_key(fields);
      if (expected.exists(key)) expected[key] += count;
      else expected[key] = count;
      observations += longint'(count);
      order_key[fields.memory].push_back(key);
      order_count[fields.memory].push_back(count);
      order_read[fields.memory].push_back(current_read);
      memory_observations[fields.memory] += longint'(count);
      failed[fields.memory] = 1'b1;

      // Suspect serial reads stay out of the analysis
      if (fields.suspect) return;
      row = fields.address >> mux_log2[fields.memory];
      column = (fields.bit_index << mux_log2[fields.memory]) +
          (fields.address & ((1 << mux_log2[fields.memory]) - 1));
      cell_row[fields.memory].push_back(row);
      cell_column[fields.memory].push_back(column);
      cell_exact[fields.memory].push_back(!serial[fields.memory] || current_exact);
      cell_position[fields.memory].push_back(current_position);
      fields.bit_index = 0;
      fields.retest_class = 0;

      // A serial read compares one bit, so its cell never counts as a read of three bits
      if (serial[fields.memory]) cell_read[fields.memory].push_back(longint'(current_position));
      else cell_read[fields.memory].push_back(record_key(fields));
    endfunction

    // One compared read with its retests. A serial read compares the one observed bit,
    // and its located bit and suspect flag come from locate_serial.
    function void observe_read(tb_mem_state state, record_fields_t fields, int address,
                               word_t first_data, word_t expected_word, int retest,
                               serial_read_t read, int position, inout int located_target);
      word_t mismatch;
      word_t retest_fail;
      int fail_count[int];
      int first_failing_retest[int];
      int memory;
      int serial_bit;
      memory = fields.memory;

      current_read = compared_reads[memory];
      compared_reads[memory]++;
      mismatch = compare_word(memory, first_data, expected_word);
      if (mismatch == '0) return;

      // Locate the failing serial read once, retests share it
      fields.suspect = 1'b0;
      serial_bit = 0;
      if (serial[memory]) locate_serial(read, located_target, serial_bit, fields.suspect);

      // Keep the read for stopped runs
      fields.bit_index = serial_bit;
      stop_position[memory].push_back(position);
      stop_retest_first[memory].push_back(sram_reads[memory]);
      stop_retest_count[memory].push_back(retest);
      stop_retest_base[memory].push_back(stop_retest_fail[memory].size());
      stop_fields[memory].push_back(fields);
      stop_mismatch[memory].push_back(mismatch);
      current_exact = read.exact;
      current_position = position;

      if (retest == 0) begin
        for (int b = 0; b < width[memory]; b++) begin
          if (!mismatch[b]) continue;
          fields.bit_index = serial[memory] ? serial_bit : b;
          fields.retest_class = CLASS_NONE;
          expect_record(fields, 1);
        end
        return;
      end

      // Retest reads to the failing lane only
      for (int r = 0; r < retest; r++) begin
        word_t data;
        state.now++;
        data = state.read(address);
        sram_reads[memory]++;
        read_address[memory].push_back(address);
        if (serial[memory]) begin
          serial_copy[memory] = data;
          data = serial_view(memory, data, read);
        end
        retest_fail = compare_word(memory, data, expected_word);
        stop_retest_fail[memory].push_back(retest_fail);
        for (int b = 0; b < width[memory]; b++) begin
          if (retest_fail[b]) begin
            if (fail_count.exists(b)) begin
              fail_count[b]++;
            end else begin
              fail_count[b] = 1;
              first_failing_retest[b] = sram_reads[memory] - 1;
            end
          end
        end
      end

      // Classify every bit that failed anywhere
      for (int b = 0; b < width[memory]; b++) begin
        int failures;
        failures = fail_count.exists(b) ? fail_count[b] : 0;
        if (!mismatch[b] && failures == 0) continue;
        fields.bit_index = serial[memory] ? serial_bit : b;
        if (mismatch[b]) begin
          fields.retest_class = (failures == retest) ? CLASS_STABLE : CLASS_INTERMITTENT;
          current_position = position;
          expect_record(fields, 1 + failures);
        end else begin
          fields.retest_class = CLASS_RETEST_ONLY;
          current_position = first_failing_retest[b];
          expect_record(fields, failures);
        end
      end
    endfunction

    // Located bit and suspect flag of a failing serial read. A read after the write of its
    // position is always located at the entry bit. Every other read is located only in a
    // locating pass, at the first failing target and at later reads of that same target.
    // Suspect reads name the located bit of their pass, or 255 outside a locating pass.
    function void locate_serial(serial_read_t read, inout int located_target,
                                output int located_bit, output bit suspect);
      if (read.mode == SERIAL_READ_AFTER_WRITE) begin
        located_bit = read.entry;
        suspect = 1'b0;
        return;
      end
      if (!read.locating) begin
        located_bit = SUSPECT_UNLOCATED_BIT;
        suspect = 1'b1;
        return;
      end
      if (located_target < 0) located_target = read.target;
      located_bit = located_target;
      suspect = located_target != read.target;
    endfunction

    // Backgrounds whose bits of one word all hold the same value on a lane
    function bit uniform_background(int memory, int background);
      case (background)
        BG_SOLID, BG_ROW_STRIPE: return 1'b1;
        BG_CHECKER, BG_COL_STRIPE: return mux_log2[memory] >= 1;
        default: return 1'b0;
      endcase
    endfunction

    // Mismatch vector of a read, or the serial output bit alone at bit 0
    function word_t compare_word(int memory, word_t data, word_t expected_word);
      word_t mismatch;
      mismatch = '0;
      if (serial[memory]) begin
        mismatch[0] = data[0] != expected_word[0];
      end else begin
        for (int b = 0; b < width[memory]; b++) mismatch[b] = data[b] != expected_word[b];
      end
      return mismatch;
    endfunction

    // Bit at the serial output: the target itself in a write-free element, else the exit
    // bit before the write of the position, or the entry bit after it
    function word_t serial_view(int memory, word_t data, serial_read_t read);
      word_t view;
      view = '0;
      case (read.mode)
        SERIAL_READ_NO_WRITE: view[0] = data[read.target];
        SERIAL_READ_BEFORE_WRITE: view[0] = data[read.exit];
        default: view[0] = data[read.entry];
      endcase
      return view;
    endfunction

    // Run one memory through the program on its own copy of the array
    function void run_memory(int memory, tb_mem_state state, int retest,
                             longint unsigned start_time);
      longint unsigned time_now;
      int steps;
      int positions;
      int group;
      int last_write_shift;
      int last_write_background;
      group = lane_group[memory];
      steps = group_depth(group);
      positions = serial[memory] ? group_width(group) : 1;
      time_now = start_time;
      last_write_shift = SHIFT_NONE;
      last_write_background = BG_SOLID;

      foreach (march[e]) begin
        element_t element;
        int cost;
        int write_index;
        bit locating;
        element = march[e];
        cost = element_cost(element);
        if (pause_only(element)) begin
          time_now += longint'(cost);
          continue;
        end
        write_index = -1;
        for (int j = element.op_count - 1; j >= 0; j--) begin
          if (element.ops[j] inside {OP_W0, OP_W1}) write_index = j;
        end

        // Locating pass: shifts against the last earlier write element of the run, and
        // both backgrounds are uniform on the lane
        locating = last_write_shift != SHIFT_NONE &&
            int'(element.shift_right) != last_write_shift &&
            uniform_background(memory, element.background) &&
            uniform_background(memory, last_write_background);
        for (int k = 0; k < depth[memory]; k++) begin
          int address;
          int lane_positions;
          int located_target;
          address = step_address(k, depth[memory], mux_log2[memory], element.order, element.scheme);
          lane_positions = serial[memory] ? width[memory] : 1;
          located_target = -1;
          for (int p = 0; p < lane_positions; p++) begin
            int bit_position;
            serial_read_t read;
            bit_position = element.shift_right ? p : width[memory] - 1 - p;
            read.target = bit_position;
            read.entry = element.shift_right ? width[memory] - 1 : 0;
            read.exit = element.shift_right ? 0 : width[memory] - 1;
            read.locating = locating;
            read.exact = 1'b0;
            for (int j = 0; j < element.op_count; j++) begin
              int code;
              bit data;
              record_fields_t fields;
              code = element.ops[j];
              data = code inside {OP_R1, OP_W1, OP_DR1};
              fields.memory = memory;
              fields.address = address;
              fields.element = e;
              fields.operation = j;
              fields.background = element.background;
              fields.select = element.select;
              fields.second = 1'b0;
              fields.shift_right = serial[memory] ? element.shift_right : 1'b0;
              fields.serial = serial[memory];
              fields.repeat_count = 0;
              case (code)
                OP_PAUSE: begin
                  time_now += longint'(pause_cycles);
                end
                OP_W0, OP_W1: begin
                  word_t word;
                  state.now = time_now;
                  if (serial[memory]) begin
                    bit serial_in;
                    serial_in = background_bit(element.background, element.select, address,
                                               bit_position, mux_log2[memory]) ^ data;
                    word = serial_copy[memory];
                    if (element.shift_right) begin
                      word = word >> 1;
                      word[width[memory]-1] = serial_in;
                    end else begin
                      word = word << 1;
                      word[0] = serial_in;
                    end
                    for (int b = width[memory]; b < FAULT_WORD_W; b++) word[b] = 1'b0;
                    serial_copy[memory] = word;
                  end else begin
                    word = background_word(
                        element.background,
                        element.select,
                        address,
                        width[memory],
                        mux_log2[memory],
                        data
                    );
                  end
                  state.write(address, word);
                  time_now++;
                end
                OP_R0, OP_R1, OP_DR0, OP_DR1: begin
                  word_t expected_word;
                  word_t first_data;
                  word_t second_data;
                  int first_position;
                  bit double_read;
                  double_read = code inside {OP_DR0, OP_DR1};
                  if (write_index < 0) read.mode = SERIAL_READ_NO_WRITE;
                  else if (j < write_index) read.mode = SERIAL_READ_BEFORE_WRITE;
                  else read.mode = SERIAL_READ_AFTER_WRITE;
                  read.exact = read.mode == SERIAL_READ_AFTER_WRITE || (locating && p == 0);
                  if (serial[memory]) begin
                    expected_word = '0;
                    expected_word[0] = background_bit(element.background, element.select, address,
                                                      bit_position, mux_log2[memory]) ^ data;
                  end else begin
                    expected_word = background_word(
                        element.background,
                        element.select,
                        address,
                        width[memory],
                        mux_log2[memory],
                        data
                    );
                  end
                  state.now = time_now;
                  first_data = state.read(address);
                  first_position = sram_reads[memory];
                  sram_reads[memory]++;
                  read_address[memory].push_back(address);
                  if (serial[memory]) serial_copy[memory] = first_data;
                  time_now++;
                  if (double_read) begin
                    state.now   = time_now;
                    second_data = state.read(address);
                    sram_reads[memory]++;
                    read_address[memory].push_back(address);
                    if (serial[memory]) serial_copy[memory] = second_data;
                    time_now++;
                  end
                  if (serial[memory]) first_data = serial_view(memory, first_data, read);
                  if (double_read) begin
                    bit first_fails;
                    bit second_fails;
                    if (serial[memory]) second_data = serial_view(memory, second_data, read);
                    first_fails  = compare_word(memory, first_data, expected_word) != '0;
                    second_fails = compare_word(memory, second_data, expected_word) != '0;
                    if (first_fails && second_fails) double_both[memory]++;
                    else if (first_fails) double_first_only[memory]++;
                    else if (second_fails) double_second_only[memory]++;
                  end
                  observe_read(state, fields, address, first_data, expected_word, retest, read,
                               first_position, located_target);
                  if (double_read) begin
                    fields.second = 1'b1;
                    observe_read(state, fields, address, second_data, expected_word, retest, read,
                                 first_position + 1, located_target);
                  end
                end
                default: ;
              endcase
            end
          end
          if (serial[memory])
            time_now += longint'(int'(positions - width[memory])) * longint'(cost);
        end
        time_now += longint'(int'(steps - depth[memory])) * longint'(cost) * longint'(positions);
        if (write_index >= 0) begin
          last_write_shift = int'(element.shift_right);
          last_write_background = element.background;
        end
      end
    endfunction

    // Cycle counts of a group: the sum of element counts, and the span from its first
    // memory access to its last in an ideal timeline without boundary cycles
    function void group_time(int group);
      longint unsigned total;
      longint unsigned first_access;
      longint unsigned last_access;
      bit any_access;
      int steps;
      int positions;
      steps = group_depth(group);
      positions = group_serial(group) ? group_width(group) : 1;
      total = 0;
      any_access = 1'b0;
      first_access = 0;
      last_access = 0;
      foreach (march[e]) begin
        int cost;
        int first_offset;
        int last_offset;
        int offset;
        int last_position;
        cost = element_cost(march[e]);
        if (pause_only(march[e])) begin
          total += longint'(cost);
          continue;
        end

        // Find the first and last access of one step
        offset = 0;
        first_offset = -1;
        last_offset = -1;
        for (int j = 0; j < march[e].op_count; j++) begin
          int code;
          code = march[e].ops[j];
          if (code != OP_PAUSE) begin
            if (first_offset < 0) first_offset = offset;
            last_offset = offset + operation_cost(code, pause_cycles) - 1;
          end
          offset += operation_cost(code, pause_cycles);
        end

        // The last step is taken by the deepest lanes, up to their widest position
        last_position = 0;
        if (group_serial(group)) begin
          for (int m = 0; m < num_mem; m++) begin
            if (lane_enable[m] && lane_group[m] == group && depth[m] == steps &&
                width[m] - 1 > last_position) begin
              last_position = width[m] - 1;
            end
          end
        end
        if (!any_access) first_access = total + longint'(first_offset);
        any_access = 1'b1;
        last_access = total + (longint'(int'(steps - 1)) * longint'(positions) +
                               longint'(last_position)) * longint'(cost) + longint'(last_offset);
        total += longint'(steps) * longint'(positions) * longint'(cost);
      end
      group_cycles[group] = total;
      group_span[group] = any_access ? last_access - first_access + 1 : 0;
      group_boundaries[group] = march.size() - 1;
    endfunction

    function void select_program(int program_select);
      case (program_select)
        PROGRAM_MARCH_C: march_c_program(march);
        PROGRAM_DIAG_RS: diag_rs_program(march);
        default: march = ucode;
      endcase
    endfunction

    // Predict a run from the current SRAM arrays. Each memory runs on a copy, so the
    // SRAMs are left for the design.
    function void predict(int group_mask, int program_select, int retest);
      tb_mem_state states[MODEL_MEM_MAX];
      for (int m = 0; m < MODEL_MEM_MAX; m++) states[m] = null;
      predict_on(states, group_mask, program_select, retest, 1'b0);
    endfunction

    // Predict a run on the given copies of the arrays, or on fresh copies of the SRAMs where
    // none is given. The copies keep what the run wrote, so a later run can follow on them.
    // In a confirmation run of the power-on sequence a memory that passes reads repairable
    // after repairable or repairable unconfirmed, and stays unrepairable.
    function void predict_on(ref tb_mem_state states[MODEL_MEM_MAX], input int group_mask,
                             input int program_select, input int retest, input bit confirmation);
      expected.delete();
      observations = 0;
      select_program(program_select);
      for (int g = 0; g < MODEL_GROUPS; g++) begin
        group_in_run[g] = group_mask[g] && group_depth(g) > 0;
        group_cycles[g] = 0;
        group_span[g] = 0;
        group_boundaries[g] = 0;
        if (group_in_run[g]) group_time(g);
      end
      for (int m = 0; m < num_mem; m++) begin
        tb_mem_state state;
        int previous_verdict;
        bit flags[4];
        bit covered;
        cell_row[m].delete();
        cell_column[m].delete();
        cell_read[m].delete();
        cell_exact[m].delete();
        cell_position[m].delete();
        flags_before[m] = spare_defect[m];
        memory_observations[m] = 0;
        compared_reads[m] = 0;
        order_key[m].delete();
        order_count[m].delete();
        order_read[m].delete();
        sram_reads[m] = 0;
        read_address[m].delete();
        stop_position[m].delete();
        stop_retest_first[m].delete();
        stop_retest_count[m].delete();
        stop_retest_base[m].delete();
        stop_fields[m].delete();
        stop_mismatch[m].delete();
        stop_retest_fail[m].delete();
        double_first_only[m] = 0;
        double_second_only[m] = 0;
        double_both[m] = 0;
        if (!(lane_enable[m] && group_mask[lane_group[m]])) continue;
        previous_verdict = verdict[m];
        tested[m] = 1'b1;
        failed[m] = 1'b0;
        if (states[m] == null) begin
          if (sram_state[m] != null) begin
            sram_state[m].refresh_faults();
            states[m] = sram_state[m].clone();
          end else begin
            states[m] = new(m, depth[m], width[m], mux_log2[m]);
          end
        end
        state = states[m];
        state.refresh_faults();
        for (int s = 0; s < 2; s++) begin
          run_spares[m].row_en[s] = state.spare_row_en[s];
          run_spares[m].row[s] = state.spare_row[s];
          run_spares[m].column_en[s] = state.spare_col_en[s];
          run_spares[m].column[s] = state.spare_col[s];
        end
        run_memory(m, state, retest, state.now);
        if (!has_bira) begin
          verdict[m] = failed[m] ? VERDICT_FAIL : VERDICT_PASS;
          continue;
        end

        // Analysis from the spares active in the collar
        covered = analyse_spares(
            cell_row[m],
            cell_column[m],
            cell_read[m],
            cell_exact[m],
            state.spare_row_en,
            state.spare_row,
            state.spare_col_en,
            state.spare_col,
            spare_defect[m],
            flags,
            allocation[m]
        );
        analysed[m] = 1'b1;
        located_row[m] = cell_row[m];
        located_column[m] = cell_column[m];
        if (!failed[m]) begin
          if (confirmation && previous_verdict inside {VERDICT_REPAIRABLE, VERDICT_UNCONFIRMED}) begin
            verdict[m] = VERDICT_REPAIRABLE;
          end else if (confirmation && previous_verdict == VERDICT_UNREPAIRABLE) begin
            verdict[m] = VERDICT_UNREPAIRABLE;
          end else begin
            verdict[m] = VERDICT_PASS;
          end
          continue;
        end
        if (!covered) verdict[m] = VERDICT_UNREPAIRABLE;
        // A located serial failure names the first faulty cell of its word only
        else if (serial[m]) verdict[m] = VERDICT_UNCONFIRMED;
        else verdict[m] = VERDICT_REPAIRABLE;
        spare_defect[m] = flags;
      end
    endfunction

    // Fuse load: header, CRC and range checks in the order of the specification. A good image
    // names its memories, and its defective flags are added to those already set.
    function int load_fuse(logic [31:0] words[$]);
      int version;
      int count;
      int per_entry;
      int status;
      spare_word_t loaded[MODEL_MEM_MAX];
      bit named[MODEL_MEM_MAX];
      logic [3:0] flags[MODEL_MEM_MAX];
      fuse_valid = 1'b0;
      for (int m = 0; m < MODEL_MEM_MAX; m++) begin
        fuse_named[m] = 1'b0;
        fuse_word[m] = empty_spares();
        named[m] = 1'b0;
        loaded[m] = empty_spares();
        flags[m] = '0;
      end
      if (words.size() == 0) return STATUS_FUSE_HEADER;
      version = int'(words[0][15:8]);
      count   = int'(words[0][7:0]);
      if (int'(words[0][31:16]) != FUSE_MAGIC || !(version inside {1, 2}) || count > num_mem) begin
        return STATUS_FUSE_HEADER;
      end
      per_entry = version == 2 ? 3 : 2;
      while (words.size() < 2 + per_entry * count) words.push_back('0);
      status = STATUS_OK;
      for (int j = 0; j < count; j++) begin
        logic [31:0] word_a;
        logic [31:0] word_b;
        logic [3:0] entry_flags;
        int memory;
        spare_word_t entry;
        word_a = words[1+per_entry*j];
        word_b = words[2+per_entry*j];
        entry_flags = version == 2 ? words[3+per_entry*j][3:0] : 4'h0;
        memory = int'(word_b[31:26]);
        entry.row_en[0] = word_a[14];
        entry.row[0] = word_a[14] ? int'(word_a[13:0]) : 0;
        entry.row_en[1] = word_a[29];
        entry.row[1] = word_a[29] ? int'(word_a[28:15]) : 0;
        entry.column_en[0] = word_b[12];
        entry.column[0] = word_b[12] ? int'(word_b[11:0]) : 0;
        entry.column_en[1] = word_b[25];
        entry.column[1] = word_b[25] ? int'(word_b[24:13]) : 0;
        if (memory >= num_mem) begin
          status = STATUS_FUSE_RANGE;
          continue;
        end
        for (int s = 0; s < 2; s++) begin
          if (entry.row_en[s] && (entry.row[s] >= depth[memory] >> mux_log2[memory] ||
                                  entry_flags[s])) begin
            status = STATUS_FUSE_RANGE;
          end
          if (entry.column_en[s] && (entry.column[s] >= width[memory] << mux_log2[memory] ||
                                     entry_flags[2+s])) begin
            status = STATUS_FUSE_RANGE;
          end
        end
        named[memory]  = 1'b1;
        loaded[memory] = entry;
        flags[memory]  = entry_flags;
      end
      if (fuse_crc(words, 1 + per_entry * count) != words[1+per_entry*count]) begin
        return STATUS_FUSE_CRC;
      end
      if (status != STATUS_OK) return status;
      fuse_valid = 1'b1;
      for (int m = 0; m < num_mem; m++) begin
        fuse_named[m] = named[m];
        fuse_word[m]  = loaded[m];
        load_defects(m, flags[m]);
      end
      return STATUS_OK;
    endfunction

    // Repair apply. Without merge the fuse image alone is applied. With merge a memory whose
    // analysis finished gets its allocation, and any other memory keeps its active spares with
    // the fuse spares in what is left. Every word is then settled against the flags.
    function int apply_repairs(bit merge);
      int status;
      status = STATUS_OK;
      if (!merge && !fuse_valid) status = STATUS_NO_FUSE_IMAGE;
      for (int m = 0; m < num_mem; m++) begin
        spare_word_t word;
        if (!merge) begin
          word = fuse_valid && fuse_named[m] ? fuse_word[m] : empty_spares();
        end else if (analysed[m]) begin
          word = allocation[m];
        end else begin
          word = active[m];
          if (fuse_valid && fuse_named[m]) begin
            for (int s = 0; s < 2; s++) begin
              if (fuse_word[m].row_en[s])
                place_spare(word, 1'b0, fuse_word[m].row[s], '{0, 0, 0, 0});
              if (fuse_word[m].column_en[s]) begin
                place_spare(word, 1'b1, fuse_word[m].column[s], '{0, 0, 0, 0});
              end
            end
          end
        end
        settle_spares(spare_defect[m], word.row_en, word.row, word.column_en, word.column);
        active[m] = word;
      end
      return status;
    endfunction

    // Validation of a run of the given groups with the reset lane registers
    function int run_status(int group_mask);
      if (group_mask == 0) return STATUS_BAD_GROUP;
      for (int g = 0; g < MODEL_GROUPS; g++) begin
        bit any_serial;
        bit any_parallel;
        if (!group_mask[g]) continue;
        any_serial   = 1'b0;
        any_parallel = 1'b0;
        for (int m = 0; m < num_mem; m++) begin
          if (!(lane_enable[m] && lane_group[m] == g)) continue;
          if (serial[m]) any_serial = 1'b1;
          else any_parallel = 1'b1;
        end
        if (!any_serial && !any_parallel) return STATUS_BAD_GROUP;
        if (any_serial && any_parallel) return STATUS_MIXED_GROUP;
      end
      for (int g = 0; g < MODEL_GROUPS; g++) begin
        if (group_mask[g] && group_serial(g) && !has_serial) return STATUS_NO_FEATURE;
      end
      for (int g = 0; g < MODEL_GROUPS; g++) begin
        if (group_mask[g] && group_cost(g) > budget) return STATUS_OVER_BUDGET;
      end
      return STATUS_OK;
    endfunction

    function int enabled_groups();
      int mask;
      mask = 0;
      for (int m = 0; m < num_mem; m++) if (lane_enable[m]) mask |= 1 << lane_group[m];
      return mask;
    endfunction

    // Groups that hold an enabled lane whose memory reads repairable unconfirmed
    function int unconfirmed_groups();
      int mask;
      mask = 0;
      for (int m = 0; m < num_mem; m++) begin
        if (lane_enable[m] && verdict[m] == VERDICT_UNCONFIRMED) mask |= 1 << lane_group[m];
      end
      return mask;
    endfunction

    function void add_step(int opcode, bit merge, int status, int run, int apply);
      power_step_t step;
      step.number = power_steps.size();
      step.opcode = opcode;
      step.merge = merge;
      step.status = status;
      step.run = run;
      step.apply = apply;
      power_steps.push_back(step);
    endfunction

    // One run of the sequence on the array copies, over the spares active now
    function void power_on_run(ref tb_mem_state states[MODEL_MEM_MAX], input int run,
                               input int group_mask);
      for (int m = 0; m < num_mem; m++) begin
        if (heal_before_run[run][m]) begin
          states[m].faults.delete();
          states[m].stuck_mask.delete();
          states[m].stuck_value.delete();
          states[m].last_write.delete();
          states[m].read_count.delete();
        end
        states[m].set_spares({active[m].row_en[1], active[m].row_en[0]}, active[m].row[0],
                             active[m].row[1], {active[m].column_en[1], active[m].column_en[0]},
                             active[m].column[0], active[m].column[1]);
      end
      predict_on(states, group_mask, PROGRAM_DIAG_RS, 0, run > 0);
      run_mask[run] = group_mask;
      run_expected[run] = expected;
      run_observations[run] = observations;
      for (int m = 0; m < num_mem; m++) begin
        run_verdict[run][m] = verdict[m];
        run_failed[run][m] = group_mask[lane_group[m]] && lane_enable[m] && failed[m];
        run_sram_reads[run][m] = sram_reads[m];
        run_defect[run][m] = defect_flags(m);
      end
    endfunction

    function void power_on_apply(bit merge, int apply);
      add_step(OPCODE_REPAIR_APPLY, merge, apply_repairs(merge), -1, apply);
      for (int m = 0; m < num_mem; m++) applied[apply][m] = active[m];
    endfunction

    // Power-on sequence after a core reset with autostart high, from the SRAM arrays as they
    // are now and the words of the fuse image. It leaves the steps with their records, the
    // groups and the records of every run, the words of every apply, and the verdicts, flags
    // and spares at done. expected then holds the records of all runs together.
    function void predict_power_on(logic [31:0] fuse_words[$]);
      tb_mem_state states[MODEL_MEM_MAX];
      int unsigned all_expected[longint unsigned];
      longint unsigned all_observations;
      int status;
      int mask;
      int run;
      int apply;

      // Core reset
      power_steps.delete();
      reset_results();
      clear_defects();
      for (int m = 0; m < MODEL_MEM_MAX; m++) begin
        active[m] = empty_spares();
        allocation[m] = empty_spares();
        analysed[m] = 1'b0;
        located_row[m].delete();
        located_column[m].delete();
        states[m] = null;
      end
      for (int r = 0; r < POWER_ON_RUNS; r++) begin
        run_mask[r] = 0;
        run_expected[r].delete();
        run_observations[r] = 0;
        for (int m = 0; m < MODEL_MEM_MAX; m++) run_defect[r][m] = '0;
      end
      for (int m = 0; m < num_mem; m++) begin
        if (sram_state[m] != null) begin
          sram_state[m].refresh_faults();
          states[m] = sram_state[m].clone();
        end else begin
          states[m] = new(m, depth[m], width[m], mux_log2[m]);
        end
      end
      all_observations = 0;
      run = 0;
      apply = 0;

      // Fuse load and fuse apply
      add_step(OPCODE_FUSE_LOAD, 1'b0, load_fuse(fuse_words), -1, -1);
      power_on_apply(1'b0, apply++);

      // First run of every group, then the merged apply
      mask   = enabled_groups();
      status = run_status(mask);
      if (status == STATUS_OK) begin
        power_on_run(states, run, mask);
        add_step(OPCODE_RUN, 1'b0, STATUS_OK, run++, -1);
      end else begin
        add_step(OPCODE_RUN, 1'b0, status, -1, -1);
      end
      foreach (expected[key]) all_expected[key] = expected[key];
      all_observations += observations;
      if (has_bira) power_on_apply(1'b1, apply++);

      // Confirmation rounds, each decided when the step before it has posted
      for (int round = 0; round < POWER_ON_ROUNDS && has_bira; round++) begin
        mask = unconfirmed_groups();
        if (mask == 0) begin
          add_step(OPCODE_RUN, 1'b0, STATUS_SKIPPED, -1, -1);
          add_step(OPCODE_REPAIR_APPLY, 1'b1, STATUS_SKIPPED, -1, -1);
          continue;
        end
        power_on_run(states, run, mask);
        add_step(OPCODE_RUN, 1'b0, STATUS_OK, run++, -1);
        foreach (expected[key]) begin
          if (all_expected.exists(key)) all_expected[key] += expected[key];
          else all_expected[key] = expected[key];
        end
        all_observations += observations;
        power_on_apply(1'b1, apply++);
      end
      power_runs = run;
      power_applies = apply;
      expected = all_expected;
      observations = all_observations;
    endfunction

    // Expected records of one run of the sequence
    function void select_power_run(int run);
      expected = run_expected[run];
      observations = run_observations[run];
    endfunction

    // A repair word from the design against the model's. Where the cells allow more than one
    // cover, any cover of the located cells of the memory's last run that uses no more spares
    // and no flagged spare is accepted.
    function bit repair_matches(int memory, spare_word_t seen_word, spare_word_t model_word,
                                output bit alternative);
      int used_seen;
      int used_model;
      alternative = 1'b0;
      if (same_lines(seen_word, model_word)) return 1'b1;
      used_seen  = 0;
      used_model = 0;
      for (int s = 0; s < 2; s++) begin
        if (seen_word.row_en[s] && spare_defect[memory][s]) return 1'b0;
        if (seen_word.column_en[s] && spare_defect[memory][2+s]) return 1'b0;
        used_seen += int'(seen_word.row_en[s]) + int'(seen_word.column_en[s]);
        used_model += int'(model_word.row_en[s]) + int'(model_word.column_en[s]);
      end
      if (used_seen > used_model || located_row[memory].size() == 0) return 1'b0;
      foreach (located_row[memory][i]) begin
        if (!carries(
                seen_word, 1'b0, located_row[memory][i]
            ) && !carries(
                seen_word, 1'b1, located_column[memory][i]
            )) begin
          return 1'b0;
        end
      end
      alternative = 1'b1;
      return 1'b1;
    endfunction

    // Compare a log, read as a multiset, with the prediction. With drops, every logged
    // key must be predicted with at least its count and the observations must balance.
    function int check_log(logic [63:0] records[$], longint unsigned dropped, string tag,
                           int print_limit = 20);
      int unsigned seen[longint unsigned];
      longint unsigned logged;
      int errors;
      int printed;
      logged  = 0;
      errors  = 0;
      printed = 0;
      foreach (records[i]) begin
        longint unsigned key;
        int count;
        key   = longint'(records[i][47:0]);
        count = 1 + int'(records[i][55:48]);
        if (records[i][63:56] != 0) begin
          errors++;
          if (printed++ < print_limit) begin
            $display("%s: record %h has reserved bits set", tag, records[i]);
          end
        end
        if (seen.exists(key)) seen[key] += count;
        else seen[key] = count;
        logged += longint'(count);
      end
      foreach (seen[key]) begin
        int unsigned want;
        want = expected.exists(key) ? expected[key] : 0;
        if (seen[key] > want || (dropped == 0 && seen[key] != want)) begin
          errors++;
          if (printed++ < print_limit) begin
            $display("%s: logged %0d expected %0d of %s", tag, seen[key], want, record_text(
                     64'(key)));
          end
        end
      end
      foreach (expected[key]) begin
        if (!seen.exists(key) && dropped == 0) begin
          errors++;
          if (printed++ < print_limit) begin
            $display("%s: missing %0d of %s", tag, expected[key], record_text(64'(key)));
          end
        end
      end
      if (logged + dropped != observations) begin
        errors++;
        $display("%s: observations %0d, logged %0d plus dropped %0d", tag, observations, logged,
                 dropped);
      end
      return errors;
    endfunction

    // Compare the records of one memory with the prediction, exactly
    function int check_memory(logic [63:0] records[$], int memory, output string difference);
      int unsigned seen[longint unsigned];
      int errors;
      errors = 0;
      difference = "";
      foreach (records[i]) begin
        longint unsigned key;
        if (int'(records[i][5:0]) != memory) continue;
        key = longint'(records[i][47:0]);
        if (seen.exists(key)) seen[key] += 1 + int'(records[i][55:48]);
        else seen[key] = 1 + int'(records[i][55:48]);
      end
      foreach (seen[key]) begin
        int unsigned want;
        want = expected.exists(key) ? expected[key] : 0;
        if (seen[key] != want) begin
          errors++;
          if (errors <= 4) begin
            difference = {
              difference,
              $sformatf(
                  "\n    logged %0d expected %0d of %s", seen[key], want, record_text(64'(key))
              )
            };
          end
        end
      end
      foreach (expected[key]) begin
        if (int'(key & 64'h3f) != memory || seen.exists(key)) continue;
        errors++;
        if (errors <= 4) begin
          difference = {
            difference, $sformatf("\n    missing %0d of %s", expected[key], record_text(64'(key)))
          };
        end
      end
      return errors;
    endfunction

    // Observations of one memory, into stopped, when its run stops after reads_issued reads at
    // its SRAM port. Retests not yet issued are dropped, and each failing read is classified
    // over the retests it received, so a failed bit with no retest received is stable.
    // waiting counts the failing reads cut before their last retest.
    function void stopped_expected(int memory, int reads_issued, output int waiting,
                                   output bit memory_failed);
      stopped.delete();
      waiting = 0;
      memory_failed = 1'b0;
      foreach (stop_position[memory][i]) begin
        record_fields_t fields;
        int received;
        int bits;
        if (stop_position[memory][i] >= reads_issued) continue;
        memory_failed = 1'b1;
        received = 0;
        for (int r = 0; r < stop_retest_count[memory][i]; r++) begin
          if (stop_retest_first[memory][i] + r < reads_issued) received++;
        end
        if (received < stop_retest_count[memory][i]) waiting++;
        fields = stop_fields[memory][i];
        bits   = serial[memory] ? 1 : width[memory];
        for (int b = 0; b < bits; b++) begin
          int failures;
          int count;
          bit read_failed;
          failures = 0;
          for (int r = 0; r < received; r++) begin
            if (stop_retest_fail[memory][stop_retest_base[memory][i]+r][b]) failures++;
          end
          read_failed = stop_mismatch[memory][i][b];
          if (!read_failed && failures == 0) continue;
          if (!serial[memory]) fields.bit_index = b;
          if (stop_retest_count[memory][i] == 0) fields.retest_class = CLASS_NONE;
          else if (!read_failed) fields.retest_class = CLASS_RETEST_ONLY;
          else if (failures == received) fields.retest_class = CLASS_STABLE;
          else fields.retest_class = CLASS_INTERMITTENT;
          count = failures + int'(read_failed);
          if (stopped.exists(record_key(fields))) stopped[record_key(fields)] += count;
          else stopped[record_key(fields)] = count;
        end
      end
    endfunction

    // Results of the last run when an abort or the watchdog stopped it, from the reads that
    // each memory made at its SRAM port. A memory that made every read of the complete run
    // keeps the results of the complete run. Any other memory reads incomplete, its analysis
    // does not finish, and only the failures of the reads it made can flag its spares. The
    // analysis of a memory whose group never started does not finish either.
    function void stop_run(int reads_issued[MODEL_MEM_MAX], int started_groups = -1);
      for (int m = 0; m < num_mem; m++) begin
        int waiting;
        bit memory_failed;
        bit flags[4];
        spare_word_t unused;
        int rows[$];
        int columns[$];
        longint unsigned reads[$];
        bit exact[$];
        if (!(lane_enable[m] && group_in_run[lane_group[m]])) continue;
        if (!started_groups[lane_group[m]]) analysed[m] = 1'b0;
        if (reads_issued[m] >= sram_reads[m]) continue;
        stopped_expected(m, reads_issued[m], waiting, memory_failed);
        verdict[m] = VERDICT_INCOMPLETE;
        failed[m] = memory_failed;
        analysed[m] = 1'b0;
        spare_defect[m] = flags_before[m];
        if (!has_bira) continue;
        foreach (cell_row[m][i]) begin
          if (cell_position[m][i] >= reads_issued[m]) continue;
          rows.push_back(cell_row[m][i]);
          columns.push_back(cell_column[m][i]);
          reads.push_back(cell_read[m][i]);
          exact.push_back(cell_exact[m][i]);
        end
        void'(analyse_spares(
            rows,
            columns,
            reads,
            exact,
            run_spares[m].row_en,
            run_spares[m].row,
            run_spares[m].column_en,
            run_spares[m].column,
            flags_before[m],
            flags,
            unused
        ));
        spare_defect[m] = flags;
      end
    endfunction

    // Compare pass/fail flags, tested flags and verdicts
    function int check_results(logic [63:0] fail_flags, logic [63:0] tested_flags,
                               int design_verdict[MODEL_MEM_MAX], string tag, bit check_verdicts);
      int errors;
      errors = 0;
      for (int m = 0; m < num_mem; m++) begin
        if (tested[m] && fail_flags[m] != failed[m]) begin
          errors++;
          $display("%s: memory %0d pass/fail flag %0d, model %0d", tag, m, fail_flags[m],
                   failed[m]);
        end
        if (tested_flags[m] != tested[m]) begin
          errors++;
          $display("%s: memory %0d tested flag %0d, model %0d", tag, m, tested_flags[m], tested[m]);
        end
        if (check_verdicts && design_verdict[m] != verdict[m]) begin
          errors++;
          $display("%s: memory %0d verdict %0d, model %0d", tag, m, design_verdict[m], verdict[m]);
        end
      end
      return errors;
    endfunction

    // Measured test time of a group against the model
    function int check_time(int group, longint unsigned measured, string tag);
      longint unsigned limit;
      bit in_target;
      limit = group_span[group] + 2 * longint'(group_boundaries[group]);
      in_target = measured >= group_span[group] && measured <= limit;
      $display("test-time: group %0d measured %0d model %0d boundaries %0d (%s, target %0d to %0d)",
               group, measured, group_span[group], group_boundaries[group],
               in_target ? "pass" : "FAIL", group_span[group], limit);
      if (!in_target) $display("%s: group %0d test time outside the target", tag, group);
      return in_target ? 0 : 1;
    endfunction
  endclass

endpackage
