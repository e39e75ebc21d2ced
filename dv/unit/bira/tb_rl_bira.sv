// Redundancy analysis unit testbench

module tb_rl_bira;
  import rl_pkg::*;

  parameter int SEED = 1;
  parameter int MAPS = 5000;

  localparam int NUM_MEM = DEFAULT_NUM_MEM;
  localparam mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = DEFAULT_MEM_TABLE;
  localparam int SPARES = 2;
  localparam int BUSY_LIMIT = 2000;

  // One failing read: its row, column address and failing bits
  typedef struct {
    int mem;
    int row;
    int column_address;
    int bit_total;
    int first_bit;
    int second_bit;
  } read_t;

  typedef struct {
    int mem;
    fail_event_t event_data;
    bit group_end;
    bit complete;
    logic [NUM_MEM-1:0] lanes;
  } stream_item_t;

  typedef struct {
    int row;
    int column;
  } cell_t;

  // Design under test
  logic clk;
  logic rst_n;

  rl_event_if event_bus ();
  rl_bira_if #(.NUM_MEM(NUM_MEM)) bira_bus ();

  rl_bira #(
      .NUM_MEM  (NUM_MEM),
      .MEM_TABLE(MEM_TABLE)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .events(event_bus.bira),
      .bira  (bira_bus.bira)
  );

  // Stimulus state
  bit fail_cells[longint];
  read_t reads[$];
  stream_item_t stream[$];
  repair_t in_use_word[NUM_MEM];
  spare_flags_t defect_word[NUM_MEM];
  logic [NUM_MEM-1:0] aborted_lanes;
  int stick_percent;
  int gap_percent;

  // Results
  int passed;
  int failed;
  int errors;
  int case_errors;
  int maps;
  int model_repairable_count;
  int design_repaired_count;
  int false_repairable_count;
  int missed_count;
  int allocation_error_count;
  int flag_error_count;
  int flagged_maps;
  longint events_sent;
  longint event_cycles;
  int cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog, so that a hang fails instead of running to the wall-clock limit
  longint unsigned max_cycles = 20000000;

  initial begin
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
  end

  always @(posedge clk) begin
    if (longint'(cycle) >= max_cycles) begin
      $display("ERROR cycle %0d: watchdog, no end after %0d cycles", cycle, max_cycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  function automatic void report_error(string message);
    errors++;
    case_errors++;
    if (case_errors <= 10) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int rows_of(int mem);
    return int'(MEM_TABLE[mem].depth) >> MEM_TABLE[mem].mux_log2;
  endfunction

  function automatic int columns_of(int mem);
    return int'(MEM_TABLE[mem].width) << MEM_TABLE[mem].mux_log2;
  endfunction

  function automatic int mux_of(int mem);
    return 1 << MEM_TABLE[mem].mux_log2;
  endfunction

  function automatic int pick(int limit);
    return (limit <= 1) ? 0 : int'($urandom_range(0, limit - 1));
  endfunction

  function automatic longint cell_key(int mem, int row, int column);
    return (longint'(mem) << 32) | (longint'(row) << 12) | longint'(column);
  endfunction

  function automatic void add_cell(int mem, int row, int column);
    fail_cells[cell_key(mem, row, column)] = 1'b1;
  endfunction

  // Group the failing cells into reads
  function automatic void build_reads();
    int group_total[longint];
    int group_first[longint];
    int group_second[longint];
    longint key;
    longint group;
    int mem;
    int row;
    int column;
    int column_address;
    int mux_log2;
    reads.delete();
    if (fail_cells.first(key) != 0) begin
      do begin
        mem = int'(key >> 32);
        row = int'((key >> 12) & 'hFFFFF);
        column = int'(key & 'hFFF);
        mux_log2 = int'(MEM_TABLE[mem].mux_log2);
        column_address = column & ((1 << mux_log2) - 1);
        group = (longint'(mem) << 32) | (longint'(row) << 12) | longint'(column_address);
        if (!group_total.exists(group)) begin
          group_total[group]  = 0;
          group_first[group]  = 0;
          group_second[group] = 0;
        end
        if (group_total[group] == 0) begin
          group_first[group] = column >> mux_log2;
        end else if (group_total[group] == 1) begin
          group_second[group] = column >> mux_log2;
        end
        group_total[group]++;
      end while (fail_cells.next(
          key
      ) != 0);
    end
    if (group_total.first(group) != 0) begin
      do begin
        read_t read;
        read.mem = int'(group >> 32);
        read.row = int'((group >> 12) & 'hFFFFF);
        read.column_address = int'(group & 'hFFF);
        read.bit_total = group_total[group];
        read.first_bit = group_first[group];
        read.second_bit = group_second[group];
        reads.push_back(read);
      end while (group_total.next(
          group
      ) != 0);
    end
  endfunction

  function automatic fail_event_t event_of(read_t read);
    fail_event_t data;
    int mux_log2;
    mux_log2 = int'(MEM_TABLE[read.mem].mux_log2);
    data.memory = MEM_ID_W'(read.mem);
    data.row = ADDR_W'(read.row);
    data.column = PHYS_COL_W'((read.first_bit << mux_log2) | read.column_address);
    data.column_second = (read.bit_total >= 2) ?
        PHYS_COL_W'((read.second_bit << mux_log2) | read.column_address) : '0;
    data.bit_count = (read.bit_total >= 3) ? 2'd3 : 2'(read.bit_total);
    data.ambiguous = 1'b0;
    return data;
  endfunction

  // Active spares of a memory
  function automatic void active_lines(int mem, output int active_rows[$],
                                       output int active_cols[$]);
    repair_t word;
    word = in_use_word[mem];
    active_rows.delete();
    active_cols.delete();
    if (word.row0_en) active_rows.push_back(int'(word.row0));
    if (word.row1_en) active_rows.push_back(int'(word.row1));
    if (word.col0_en) active_cols.push_back(int'(word.col0));
    if (word.col1_en) active_cols.push_back(int'(word.col1));
  endfunction

  function automatic bit in_list(int list[$], int value);
    foreach (list[index]) begin
      if (list[index] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Spares flagged defective before the run
  function automatic void flagged_spares(int mem, output bit row_flag[SPARES],
                                         output bit col_flag[SPARES]);
    row_flag[0] = defect_word[mem].row0;
    row_flag[1] = defect_word[mem].row1;
    col_flag[0] = defect_word[mem].col0;
    col_flag[1] = defect_word[mem].col1;
  endfunction

  // Split a memory's reads into defective spares, forced lines and loose cells. The line of
  // a flagged spare still in the collar is forced whether or not it fails.
  function automatic void classify(int mem, output bit forced_rows[int],
                                   output bit forced_cols[int], output cell_t cells[$],
                                   output int free_rows, output int free_cols);
    int active_rows[$];
    int active_cols[$];
    int mux_log2;
    bit row_flag[SPARES];
    bit col_flag[SPARES];
    bit used_row_en[SPARES];
    int used_row_at[SPARES];
    bit used_col_en[SPARES];
    int used_col_at[SPARES];
    active_lines(mem, active_rows, active_cols);
    flagged_spares(mem, row_flag, col_flag);
    used_row_en[0] = in_use_word[mem].row0_en;
    used_row_at[0] = int'(in_use_word[mem].row0);
    used_row_en[1] = in_use_word[mem].row1_en;
    used_row_at[1] = int'(in_use_word[mem].row1);
    used_col_en[0] = in_use_word[mem].col0_en;
    used_col_at[0] = int'(in_use_word[mem].col0);
    used_col_en[1] = in_use_word[mem].col1_en;
    used_col_at[1] = int'(in_use_word[mem].col1);
    mux_log2 = int'(MEM_TABLE[mem].mux_log2);
    forced_rows.delete();
    forced_cols.delete();
    cells.delete();
    free_rows = 0;
    free_cols = 0;
    for (int spare = 0; spare < SPARES; spare++) begin
      if (used_row_en[spare] && row_flag[spare]) forced_rows[used_row_at[spare]] = 1'b1;
      if (used_col_en[spare] && col_flag[spare]) forced_cols[used_col_at[spare]] = 1'b1;
      if (!used_row_en[spare] && !row_flag[spare]) free_rows++;
      if (!used_col_en[spare] && !col_flag[spare]) free_cols++;
    end
    foreach (reads[index]) begin
      read_t read;
      read = reads[index];
      if (read.mem != mem) continue;
      if (in_list(active_rows, read.row) || (read.bit_total >= 3)) begin
        forced_rows[read.row] = 1'b1;
      end else begin
        for (int part = 0; part < read.bit_total; part++) begin
          cell_t loose_cell;
          loose_cell.row = read.row;
          loose_cell.column = ((part == 0 ? read.first_bit : read.second_bit) << mux_log2) |
              read.column_address;
          if (in_list(active_cols, loose_cell.column)) begin
            forced_cols[loose_cell.column] = 1'b1;
          end else begin
            cells.push_back(loose_cell);
          end
        end
      end
    end
  endfunction

  // Defective flags the analysis must hold after the run: the flags it started from, every
  // active row spare whose row fails, and every active column spare with a failing cell of
  // a narrow read outside the active spare rows
  function automatic spare_flags_t expected_flags(int mem);
    int active_rows[$];
    int active_cols[$];
    bit row_hit[int];
    bit col_hit[int];
    int mux_log2;
    spare_flags_t flags;
    active_lines(mem, active_rows, active_cols);
    mux_log2 = int'(MEM_TABLE[mem].mux_log2);
    foreach (reads[index]) begin
      read_t read;
      read = reads[index];
      if (read.mem != mem) continue;
      row_hit[read.row] = 1'b1;
      if (in_list(active_rows, read.row) || (read.bit_total >= 3)) continue;
      for (int part = 0; part < read.bit_total; part++) begin
        col_hit[((part==0?read.first_bit : read.second_bit)<<mux_log2)|read.column_address] = 1'b1;
      end
    end
    flags = defect_word[mem];
    if (in_use_word[mem].row0_en && row_hit.exists(int'(in_use_word[mem].row0))) flags.row0 = 1;
    if (in_use_word[mem].row1_en && row_hit.exists(int'(in_use_word[mem].row1))) flags.row1 = 1;
    if (in_use_word[mem].col0_en && col_hit.exists(int'(in_use_word[mem].col0))) flags.col0 = 1;
    if (in_use_word[mem].col1_en && col_hit.exists(int'(in_use_word[mem].col1))) flags.col1 = 1;
    return flags;
  endfunction

  // Exhaustive search over the lines of the smaller dimension
  function automatic bit model_repairable(int mem);
    bit forced_rows[int];
    bit forced_cols[int];
    cell_t cells[$];
    cell_t loose[$];
    int free_rows;
    int free_cols;
    int spare_rows;
    int spare_cols;
    int row_list[$];
    int col_list[$];
    bit seen_row[int];
    bit seen_col[int];
    bit by_rows;
    int lines[$];
    int limit;
    int other_limit;
    classify(mem, forced_rows, forced_cols, cells, free_rows, free_cols);
    spare_rows = free_rows - forced_rows.num();
    spare_cols = free_cols - forced_cols.num();
    if ((spare_rows < 0) || (spare_cols < 0)) return 1'b0;
    foreach (cells[index]) begin
      if (forced_rows.exists(cells[index].row) || forced_cols.exists(cells[index].column)) continue;
      loose.push_back(cells[index]);
      if (!seen_row.exists(cells[index].row)) begin
        seen_row[cells[index].row] = 1'b1;
        row_list.push_back(cells[index].row);
      end
      if (!seen_col.exists(cells[index].column)) begin
        seen_col[cells[index].column] = 1'b1;
        col_list.push_back(cells[index].column);
      end
    end
    if (loose.size() == 0) return 1'b1;
    by_rows = (row_list.size() <= col_list.size());
    lines = by_rows ? row_list : col_list;
    limit = by_rows ? spare_rows : spare_cols;
    other_limit = by_rows ? spare_cols : spare_rows;
    for (int first = -1; first < lines.size(); first++) begin
      for (int second = first; second < lines.size(); second++) begin
        int chosen;
        bit other_seen[int];
        chosen = (first < 0) ? 0 : ((second == first) ? 1 : 2);
        if ((first < 0) && (second > first)) continue;
        if (chosen > limit) continue;
        other_seen.delete();
        foreach (loose[index]) begin
          int line;
          int other;
          line  = by_rows ? loose[index].row : loose[index].column;
          other = by_rows ? loose[index].column : loose[index].row;
          if ((first >= 0) && ((line == lines[first]) || (line == lines[second]))) continue;
          other_seen[other] = 1'b1;
        end
        if (other_seen.num() <= other_limit) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Check an allocation against the failures, independently of the design
  function automatic bit allocation_covers(int mem, repair_t word);
    bit forced_rows[int];
    bit forced_cols[int];
    cell_t cells[$];
    int free_rows;
    int free_cols;
    bit row_en[SPARES];
    int row_at[SPARES];
    bit col_en[SPARES];
    int col_at[SPARES];
    bit used_row_en[SPARES];
    int used_row_at[SPARES];
    bit used_col_en[SPARES];
    int used_col_at[SPARES];
    bit row_flag[SPARES];
    bit col_flag[SPARES];
    bit ok;
    ok = 1'b1;
    classify(mem, forced_rows, forced_cols, cells, free_rows, free_cols);
    // Spares taken must not exceed those the memory has
    if (forced_rows.num() > free_rows || forced_cols.num() > free_cols) ok = 1'b0;
    row_en[0] = word.row0_en;
    row_at[0] = int'(word.row0);
    row_en[1] = word.row1_en;
    row_at[1] = int'(word.row1);
    col_en[0] = word.col0_en;
    col_at[0] = int'(word.col0);
    col_en[1] = word.col1_en;
    col_at[1] = int'(word.col1);
    used_row_en[0] = in_use_word[mem].row0_en;
    used_row_at[0] = int'(in_use_word[mem].row0);
    used_row_en[1] = in_use_word[mem].row1_en;
    used_row_at[1] = int'(in_use_word[mem].row1);
    used_col_en[0] = in_use_word[mem].col0_en;
    used_col_at[0] = int'(in_use_word[mem].col0);
    used_col_en[1] = in_use_word[mem].col1_en;
    used_col_at[1] = int'(in_use_word[mem].col1);
    // Good active spares are kept, defective and flagged ones are switched off
    flagged_spares(mem, row_flag, col_flag);
    for (int spare = 0; spare < SPARES; spare++) begin
      if (row_flag[spare] && row_en[spare]) ok = 1'b0;
      if (col_flag[spare] && col_en[spare]) ok = 1'b0;
      if (used_row_en[spare]) begin
        if (forced_rows.exists(used_row_at[spare])) begin
          if (row_en[spare]) ok = 1'b0;
        end else if (!row_en[spare] || (row_at[spare] != used_row_at[spare])) begin
          ok = 1'b0;
        end
      end
      if (used_col_en[spare]) begin
        if (forced_cols.exists(used_col_at[spare])) begin
          if (col_en[spare]) ok = 1'b0;
        end else if (!col_en[spare] || (col_at[spare] != used_col_at[spare])) begin
          ok = 1'b0;
        end
      end
    end
    // Forced lines and loose cells are covered
    foreach (forced_rows[row]) begin
      if (!((row_en[0] && row_at[0] == row) || (row_en[1] && row_at[1] == row))) ok = 1'b0;
    end
    foreach (forced_cols[column]) begin
      if (!((col_en[0] && col_at[0] == column) || (col_en[1] && col_at[1] == column))) ok = 1'b0;
    end
    foreach (cells[index]) begin
      if (!((row_en[0] && row_at[0] == cells[index].row) ||
            (row_en[1] && row_at[1] == cells[index].row) ||
            (col_en[0] && col_at[0] == cells[index].column) ||
            (col_en[1] && col_at[1] == cells[index].column))) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Random spares already active in the collar
  function automatic void random_in_use(int mem, int percent);
    repair_t word;
    int rows;
    int columns;
    rows = rows_of(mem);
    columns = columns_of(mem);
    word = '0;
    if (pick(100) < percent) begin
      word.row0_en = (pick(2) == 0);
      word.row0 = ADDR_W'(pick(rows));
      word.row1_en = (pick(3) == 0);
      word.row1 = ADDR_W'(pick(rows));
      if (word.row0_en && word.row1_en && (word.row0 == word.row1)) word.row1_en = 1'b0;
      word.col0_en = (pick(3) == 0);
      word.col0 = PHYS_COL_W'(pick(columns));
      word.col1_en = (pick(2) == 0);
      word.col1 = PHYS_COL_W'(pick(columns));
      if (word.col0_en && word.col1_en && (word.col0 == word.col1)) word.col1_en = 1'b0;
    end
    if (!word.row0_en) word.row0 = '0;
    if (!word.row1_en) word.row1 = '0;
    if (!word.col0_en) word.col0 = '0;
    if (!word.col1_en) word.col1 = '0;
    in_use_word[mem] = word;
  endfunction

  // Random defective flags, sometimes every spare of one kind
  function automatic void random_flags(int mem, int percent);
    spare_flags_t flags;
    flags = '0;
    if (pick(100) < percent) begin
      case (pick(
          4
      ))
        0: begin
          flags.row0 = 1'b1;
          flags.row1 = 1'b1;
        end
        1: begin
          flags.col0 = 1'b1;
          flags.col1 = 1'b1;
        end
        default: begin
          flags.row0 = (pick(3) == 0);
          flags.row1 = (pick(3) == 0);
          flags.col0 = (pick(3) == 0);
          flags.col1 = (pick(3) == 0);
        end
      endcase
      flagged_maps++;
    end
    defect_word[mem] = flags;
  endfunction

  function automatic void add_full_row(int mem, int row);
    for (int column = 0; column < columns_of(mem); column++) add_cell(mem, row, column);
  endfunction

  function automatic void add_full_column(int mem, int column);
    for (int row = 0; row < rows_of(mem); row++) add_cell(mem, row, column);
  endfunction

  // Random fail map of one memory
  function automatic void random_map(int mem);
    int rows;
    int columns;
    int kind;
    int total;
    int row_pool[4];
    int col_pool[4];
    rows = rows_of(mem);
    columns = columns_of(mem);
    random_in_use(mem, 30);
    random_flags(mem, 25);
    kind = pick(6);
    for (int index = 0; index < 4; index++) begin
      row_pool[index] = pick(rows);
      col_pool[index] = pick(columns);
    end
    case (kind)
      0: begin
        total = 1 + pick(10);
        for (int index = 0; index < total; index++) add_cell(mem, pick(rows), pick(columns));
      end
      1: begin
        total = 2 + pick(9);
        for (int index = 0; index < total; index++) begin
          add_cell(mem, row_pool[pick(4)], col_pool[pick(4)]);
        end
        if (pick(3) == 0) add_cell(mem, pick(rows), pick(columns));
      end
      2: begin
        total = 1 + pick(3);
        for (int index = 0; index < total; index++) add_full_row(mem, row_pool[index]);
        if (pick(2) == 0) add_cell(mem, pick(rows), pick(columns));
      end
      3: begin
        total = 1 + pick(3);
        for (int index = 0; index < total; index++) add_full_column(mem, col_pool[index]);
        if (pick(2) == 0) add_cell(mem, pick(rows), pick(columns));
      end
      4: begin
        if (pick(2) == 0) add_full_row(mem, row_pool[0]);
        if (pick(2) == 0) add_full_column(mem, col_pool[0]);
        total = pick(7);
        for (int index = 0; index < total; index++) begin
          add_cell(mem, row_pool[1+pick(3)], col_pool[1+pick(3)]);
        end
        if (pick(2) == 0) add_cell(mem, pick(rows), pick(columns));
      end
      default: begin
        random_in_use(mem, 100);
        total = 1 + pick(6);
        for (int index = 0; index < total; index++) begin
          add_cell(mem, row_pool[pick(4)], col_pool[pick(4)]);
        end
        if (in_use_word[mem].row0_en && (pick(2) == 0)) begin
          add_cell(mem, int'(in_use_word[mem].row0), pick(columns));
        end
        if (in_use_word[mem].col1_en && (pick(2) == 0)) begin
          add_cell(mem, pick(rows), int'(in_use_word[mem].col1));
        end
        if (in_use_word[mem].col0_en && (pick(3) == 0)) begin
          add_cell(mem, row_pool[0], int'(in_use_word[mem].col0));
        end
      end
    endcase
  endfunction

  // Interleave the reads of two groups, with repeats as later elements would give
  function automatic void build_stream(logic [NUM_MEM-1:0] first_lanes,
                                       logic [NUM_MEM-1:0] second_lanes, bit first_complete);
    fail_event_t queue_of[NUM_MEM][$];
    int order[$];
    int repeats;
    int current;
    int left_first;
    stream_item_t item;
    stream.delete();
    repeats = 1 + pick(3);
    for (int element = 0; element < repeats; element++) begin
      foreach (reads[index]) queue_of[reads[index].mem].push_back(event_of(reads[index]));
    end
    left_first = 0;
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      if (first_lanes[mem]) left_first += queue_of[mem].size();
    end
    if (left_first == 0) begin
      item.mem = 0;
      item.event_data = '0;
      item.group_end = 1'b1;
      item.complete = first_complete;
      item.lanes = first_lanes;
      stream.push_back(item);
    end
    current = -1;
    forever begin
      order.delete();
      for (int mem = 0; mem < NUM_MEM; mem++) begin
        if (queue_of[mem].size() > 0) order.push_back(mem);
      end
      if (order.size() == 0) break;
      if ((current < 0) || (queue_of[current].size() == 0) || (pick(100) >= stick_percent)) begin
        current = order[pick(order.size())];
      end
      item.mem = current;
      item.event_data = queue_of[current].pop_front();
      item.group_end = 1'b0;
      item.complete = 1'b0;
      item.lanes = '0;
      stream.push_back(item);
      if (first_lanes[current]) begin
        left_first--;
        if (left_first == 0) begin
          item.group_end = 1'b1;
          item.complete = first_complete;
          item.lanes = first_lanes;
          stream.push_back(item);
        end
      end
    end
    item.mem = 0;
    item.event_data = '0;
    item.group_end = 1'b1;
    item.complete = 1'b1;
    item.lanes = second_lanes;
    stream.push_back(item);
  endfunction

  task automatic idle_inputs();
    event_bus.valid = 1'b0;
    event_bus.event_data = '0;
    bira_bus.run_start = 1'b0;
    bira_bus.run_lanes = '0;
    bira_bus.group_end = 1'b0;
    bira_bus.end_lanes = '0;
  endtask

  // Start the analysis of a run
  task automatic start_run(logic [NUM_MEM-1:0] lanes);
    @(negedge clk);
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      bira_bus.in_use[mem] = in_use_word[mem];
      bira_bus.in_defect[mem] = defect_word[mem];
    end
    bira_bus.run_start = 1'b1;
    bira_bus.run_lanes = lanes;
    @(negedge clk);
    bira_bus.run_start = 1'b0;
    bira_bus.run_lanes = '0;
  endtask

  // Send the stream, holding each event until it is taken
  task automatic drive_stream();
    foreach (stream[index]) begin
      if (stream[index].group_end) begin
        // A stopped group ends with no lane whose analysis finishes
        bira_bus.group_end = 1'b1;
        bira_bus.end_lanes = stream[index].complete ? stream[index].lanes : '0;
        @(negedge clk);
        bira_bus.group_end = 1'b0;
        bira_bus.end_lanes = '0;
      end else begin
        if (pick(100) < gap_percent) repeat (1 + pick(3)) @(negedge clk);
        event_bus.valid = 1'b1;
        event_bus.event_data = stream[index].event_data;
        @(posedge clk);
        event_cycles++;
        while (!event_bus.ready) begin
          @(posedge clk);
          event_cycles++;
        end
        events_sent++;
        @(negedge clk);
        event_bus.valid = 1'b0;
        event_bus.event_data = '0;
      end
    end
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    @(negedge clk);
    while (bira_bus.busy && (waited < BUSY_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    if (bira_bus.busy) report_error("busy did not fall");
  endtask

  function automatic void dump_map(int mem);
    $display("  memory %0d in use %h flags %b", mem, in_use_word[mem], defect_word[mem]);
    foreach (reads[index]) begin
      if (reads[index].mem != mem) continue;
      $display("  read row %0d column address %0d bits %0d first %0d second %0d", reads[index].row,
               reads[index].column_address, reads[index].bit_total, reads[index].first_bit,
               reads[index].second_bit);
    end
  endfunction

  // Compare every memory of the round with the model
  task automatic check_round(logic [NUM_MEM-1:0] lanes, bit count_maps);
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      bit expected;
      bit failing;
      if (!lanes[mem]) continue;
      failing = 1'b0;
      foreach (reads[index]) begin
        if (reads[index].mem == mem) failing = 1'b1;
      end
      if (bira_bus.defective[mem] != expected_flags(mem)) begin
        flag_error_count++;
        report_error($sformatf(
                     "memory %0d defective flags %b, expected %b",
                     mem,
                     bira_bus.defective[mem],
                     expected_flags(
                         mem
                     )
                     ));
        dump_map(mem);
      end
      if (aborted_lanes[mem]) begin
        if (bira_bus.analyzed[mem]) report_error($sformatf("memory %0d analyzed after abort", mem));
        continue;
      end
      if (!bira_bus.analyzed[mem]) begin
        report_error($sformatf("memory %0d not analyzed", mem));
        continue;
      end
      expected = model_repairable(mem);
      if (count_maps && failing) begin
        maps++;
        if (expected) model_repairable_count++;
        if (expected && bira_bus.repairable[mem]) design_repaired_count++;
      end
      if (bira_bus.repairable[mem] && !expected) begin
        false_repairable_count++;
        report_error($sformatf("memory %0d repairable, model finds it unrepairable", mem));
      end else if (!bira_bus.repairable[mem] && expected) begin
        missed_count++;
        report_error($sformatf("memory %0d unrepairable, model repairs it", mem));
        dump_map(mem);
      end
      if (bira_bus.repairable[mem] && !allocation_covers(mem, bira_bus.allocation[mem])) begin
        allocation_error_count++;
        report_error(
            $sformatf(
            "memory %0d allocation %h does not cover its failures", mem, bira_bus.allocation[mem]));
        dump_map(mem);
      end
    end
  endtask

  task automatic finish_case(string name);
    if (case_errors == 0) begin
      passed++;
      $display("case %s: passed", name);
    end else begin
      failed++;
      $display("case %s: FAILED with %0d errors", name, case_errors);
    end
    case_errors = 0;
  endtask

  // One run of two groups from the current fail maps
  task automatic run_round(logic [NUM_MEM-1:0] first_lanes, logic [NUM_MEM-1:0] second_lanes,
                           bit first_complete, bit count_maps);
    build_reads();
    build_stream(first_lanes, second_lanes, first_complete);
    aborted_lanes = first_complete ? '0 : first_lanes;
    start_run(first_lanes | second_lanes);
    drive_stream();
    wait_idle();
    check_round(first_lanes | second_lanes, count_maps);
  endtask

  function automatic void clear_maps();
    fail_cells.delete();
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      in_use_word[mem] = '0;
      defect_word[mem] = '0;
    end
  endfunction

  // Random maps over random sets of memories
  task automatic test_random_maps();
    int round;
    round = 0;
    while (maps < MAPS) begin
      logic [NUM_MEM-1:0] first_lanes;
      logic [NUM_MEM-1:0] second_lanes;
      int total;
      int mem;
      bit first_complete;
      clear_maps();
      first_lanes = '0;
      second_lanes = '0;
      total = (pick(10) == 0) ? 24 + pick(40) : 1 + pick(8);
      for (int index = 0; index < total; index++) begin
        mem = pick(NUM_MEM);
        if (first_lanes[mem] || second_lanes[mem]) continue;
        if (pick(2) == 0) first_lanes[mem] = 1'b1;
        else second_lanes[mem] = 1'b1;
        random_map(mem);
      end
      stick_percent = pick(4) * 30;
      gap_percent = (pick(3) == 0) ? 30 : 0;
      first_complete = (pick(20) != 0);
      run_round(first_lanes, second_lanes, first_complete, 1'b1);
      round++;
      if (round % 100 == 0) begin
        $display("random maps: round %0d, %0d maps, %0d repairable by model, %0d repaired", round,
                 maps, model_repairable_count, design_repaired_count);
      end
    end
    finish_case("random maps");
  endtask

  // Wordlines 10 and 11 bridged, and a third bad wordline 40
  task automatic test_bridged_wordlines();
    int mem;
    mem = 1;
    for (int variant = 0; variant < 2; variant++) begin
      stream_item_t item;
      clear_maps();
      add_full_row(mem, 10);
      add_full_row(mem, 11);
      if (variant == 0) add_full_row(mem, 40);
      build_reads();
      stream.delete();
      for (int element = 0; element < 3; element++) begin
        for (int column_address = 0; column_address < mux_of(mem); column_address++) begin
          foreach (reads[index]) begin
            if (reads[index].column_address != column_address) continue;
            if ((reads[index].row != 10) && (reads[index].row != 11)) continue;
            item.mem = mem;
            item.event_data = event_of(reads[index]);
            item.group_end = 1'b0;
            stream.push_back(item);
          end
        end
        foreach (reads[index]) begin
          if (reads[index].row != 40) continue;
          item.mem = mem;
          item.event_data = event_of(reads[index]);
          item.group_end = 1'b0;
          stream.push_back(item);
        end
      end
      item.group_end = 1'b1;
      item.complete = 1'b1;
      item.lanes = '0;
      item.lanes[mem] = 1'b1;
      stream.push_back(item);
      gap_percent   = 0;
      aborted_lanes = '0;
      start_run(item.lanes);
      drive_stream();
      wait_idle();
      check_round(item.lanes, 1'b0);
      if (variant == 0 && bira_bus.repairable[mem]) report_error("three bad wordlines repairable");
      if (variant == 1 && !bira_bus.repairable[mem]) report_error("two bad wordlines unrepairable");
    end
    finish_case("bridged wordlines");
  endtask

  // Every memory has one stuck column, events in fast-column order across all of them
  task automatic test_stuck_columns();
    int stuck[NUM_MEM];
    int max_rows;
    stream_item_t item;
    clear_maps();
    max_rows = 0;
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      stuck[mem] = pick(columns_of(mem));
      add_full_column(mem, stuck[mem]);
      if (rows_of(mem) > max_rows) max_rows = rows_of(mem);
    end
    build_reads();
    stream.delete();
    item.group_end = 1'b0;
    for (int row = 0; row < max_rows; row++) begin
      for (int column_address = 0; column_address < 16; column_address++) begin
        for (int mem = 0; mem < NUM_MEM; mem++) begin
          read_t read;
          if (row >= rows_of(mem)) continue;
          if (column_address != (stuck[mem] & (mux_of(mem) - 1))) continue;
          read.mem = mem;
          read.row = row;
          read.column_address = column_address;
          read.bit_total = 1;
          read.first_bit = stuck[mem] >> MEM_TABLE[mem].mux_log2;
          read.second_bit = 0;
          item.mem = mem;
          item.event_data = event_of(read);
          stream.push_back(item);
        end
      end
    end
    item.group_end = 1'b1;
    item.complete = 1'b1;
    item.lanes = '1;
    stream.push_back(item);
    gap_percent   = 0;
    aborted_lanes = '0;
    start_run('1);
    drive_stream();
    wait_idle();
    check_round('1, 1'b0);
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      if (!bira_bus.repairable[mem]) report_error($sformatf("memory %0d not repairable", mem));
    end
    finish_case("stuck column in every memory");
  endtask

  // Failures on active spares
  task automatic test_defective_spares();
    logic [NUM_MEM-1:0] lanes;
    int mem;
    mem = 6;
    lanes = '0;
    lanes[mem] = 1'b1;
    for (int variant = 0; variant < 4; variant++) begin
      clear_maps();
      case (variant)
        0: begin
          in_use_word[mem].row0_en = 1'b1;
          in_use_word[mem].row0 = 5;
          add_cell(mem, 5, 3);
        end
        1: begin
          in_use_word[mem].row0_en = 1'b1;
          in_use_word[mem].row0 = 5;
          in_use_word[mem].row1_en = 1'b1;
          in_use_word[mem].row1 = 9;
          add_cell(mem, 9, 7);
        end
        2: begin
          in_use_word[mem].col1_en = 1'b1;
          in_use_word[mem].col1 = 12;
          add_cell(mem, 20, 12);
          add_cell(mem, 21, 4);
        end
        default: begin
          in_use_word[mem].col0_en = 1'b1;
          in_use_word[mem].col0 = 2;
          in_use_word[mem].col1_en = 1'b1;
          in_use_word[mem].col1 = 3;
          add_cell(mem, 30, 2);
        end
      endcase
      stick_percent = 100;
      gap_percent   = 0;
      run_round('0, lanes, 1'b1, 1'b0);
      if ((variant == 0 || variant == 2) && !bira_bus.repairable[mem]) begin
        report_error($sformatf("variant %0d: spare not replaced", variant));
      end
      if ((variant == 1 || variant == 3) && bira_bus.repairable[mem]) begin
        report_error($sformatf("variant %0d: repairable without a free spare", variant));
      end
    end
    finish_case("defective active spares");
  endtask

  // Keep the flags of the last run as the repair unit does, and apply its allocation
  function automatic void keep_flags(int mem, bit apply);
    defect_word[mem] = defect_word[mem] | bira_bus.defective[mem];
    if (apply) in_use_word[mem] = bira_bus.allocation[mem];
  endfunction

  task automatic run_memory(int mem);
    logic [NUM_MEM-1:0] lanes;
    lanes = '0;
    lanes[mem] = 1'b1;
    stick_percent = 100;
    gap_percent = 0;
    run_round('0, lanes, 1'b1, 1'b0);
  endtask

  // A spare found defective stays out of later runs
  task automatic test_flags_across_runs();
    int mem;
    mem = 6;
    for (int variant = 0; variant < 3; variant++) begin
      // Find spare row 0 defective
      clear_maps();
      in_use_word[mem].row0_en = 1'b1;
      in_use_word[mem].row0 = 5;
      add_cell(mem, 5, 3);
      run_memory(mem);
      if (!bira_bus.defective[mem].row0)
        report_error($sformatf("variant %0d: row 0 not flagged", variant));
      keep_flags(mem, variant != 1);

      // Soft reset of the analysis, flags kept outside it
      if (variant == 2) begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
        if (bira_bus.defective[mem] != '0) report_error("analysis flags survived its reset");
      end

      // A new failure that would have taken spare row 0
      fail_cells.delete();
      if (variant == 1) begin
        add_cell(mem, 5, 3);
        add_cell(mem, 30, 7);
      end else begin
        add_full_row(mem, 20);
      end
      run_memory(mem);
      if (!bira_bus.defective[mem].row0) report_error($sformatf("variant %0d: flag lost", variant));
      if (bira_bus.allocation[mem].row0_en) begin
        report_error($sformatf("variant %0d: defective row 0 allocated again", variant));
      end
      if ((variant != 1) && bira_bus.repairable[mem]) begin
        report_error($sformatf("variant %0d: repairable with a defective spare row", variant));
      end
      if ((variant == 1) && !bira_bus.repairable[mem]) begin
        report_error("flagged active spare row not replaced");
      end
    end

    // Every spare of one kind defective
    for (int variant = 0; variant < 4; variant++) begin
      clear_maps();
      if (variant < 2) begin
        defect_word[mem].col0 = 1'b1;
        defect_word[mem].col1 = 1'b1;
      end else begin
        defect_word[mem].row0 = 1'b1;
        defect_word[mem].row1 = 1'b1;
      end
      add_cell(mem, 1, 1);
      add_cell(mem, 2, 2);
      if (variant == 1) add_cell(mem, 3, 4);
      if (variant == 3) add_cell(mem, 1, 6);
      run_memory(mem);
      if ((variant == 0 || variant == 2) && !bira_bus.repairable[mem]) begin
        report_error($sformatf("kind variant %0d: not repaired by the other kind", variant));
      end
      if ((variant == 1 || variant == 3) && bira_bus.repairable[mem]) begin
        report_error($sformatf("kind variant %0d: repairable beyond the usable spares", variant));
      end
    end
    finish_case("defective flags across runs");
  endtask

  // Reset in the middle of an event stream
  task automatic test_reset_in_traffic();
    logic [NUM_MEM-1:0] lanes;
    clear_maps();
    lanes = '0;
    for (int mem = 0; mem < 8; mem++) begin
      lanes[mem] = 1'b1;
      random_map(mem);
    end
    build_reads();
    build_stream('0, lanes, 1'b1);
    start_run(lanes);
    fork
      drive_stream();
      begin
        repeat (20) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) begin
          @(posedge clk);
          if (event_bus.ready) report_error("ready high in reset");
        end
        @(negedge clk);
        rst_n = 1'b1;
      end
    join_any
    disable fork;
    idle_inputs();
    @(negedge clk);
    @(negedge clk);
    if (bira_bus.analyzed != '0) report_error("analysis survived reset");
    if (bira_bus.busy) report_error("busy after reset");
    if (!event_bus.ready) report_error("ready low after reset");
    // The first cycle after reset accepts a normal run
    clear_maps();
    lanes = '0;
    lanes[3] = 1'b1;
    add_cell(3, 1, 1);
    add_cell(3, 2, 2);
    stick_percent = 0;
    gap_percent   = 0;
    run_round('0, lanes, 1'b1, 1'b0);
    finish_case("reset under traffic");
  endtask

  initial begin
    int seed;
    seed = SEED;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d from the command line", seed);
    end
    process::self().srandom(seed);
    passed = 0;
    failed = 0;
    errors = 0;
    case_errors = 0;
    maps = 0;
    model_repairable_count = 0;
    design_repaired_count = 0;
    false_repairable_count = 0;
    missed_count = 0;
    allocation_error_count = 0;
    flag_error_count = 0;
    flagged_maps = 0;
    events_sent = 0;
    event_cycles = 0;
    stick_percent = 50;
    gap_percent = 0;
    rst_n = 1'b0;
    idle_inputs();
    clear_maps();
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      bira_bus.in_use[mem] = '0;
      bira_bus.in_defect[mem] = '0;
    end
    $display("tb_rl_bira: %0d memories, seed %0d, %0d maps", NUM_MEM, seed, MAPS);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_bridged_wordlines();
    test_defective_spares();
    test_flags_across_runs();
    test_stuck_columns();
    test_reset_in_traffic();
    test_random_maps();

    $display("maps %0d, repairable by model %0d, repaired by design %0d", maps,
             model_repairable_count, design_repaired_count);
    $display("false repairable %0d, missed %0d, allocation errors %0d, flag errors %0d",
             false_repairable_count, missed_count, allocation_error_count, flag_error_count);
    $display("maps with defective flags %0d", flagged_maps);
    $display("events %0d in %0d cycles", events_sent, event_cycles);
    if (false_repairable_count == 0) begin
      passed++;
      $display("target no false repairable: passed");
    end else begin
      failed++;
      $display("target no false repairable: FAILED");
    end
    if ((model_repairable_count > 0) &&
        (design_repaired_count * 100 >= model_repairable_count * 97)) begin
      passed++;
      $display("target 97%% of repairable maps repaired: passed");
    end else begin
      failed++;
      $display("target 97%% of repairable maps repaired: FAILED");
    end
    $display("TEST bira cycles %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
