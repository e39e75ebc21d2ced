// Redundancy analysis types

package rl_bira_pkg;
  import rl_pkg::*;

  localparam int SPARE_ROWS = 2;
  localparam int SPARE_COLS = 2;
  localparam int STORE_CELLS = 8;
  localparam int EVENT_CELLS = 2;
  localparam int CELL_COUNT_W = $clog2(STORE_CELLS + EVENT_CELLS + 1);
  localparam int SPARE_COUNT_W = 2;

  // Life of one spare line during a run. A bad spare is still enabled in the collar, so its
  // line keeps failing; a retired spare is off.
  typedef enum logic [2:0] {
    SPARE_FREE    = 3'd0,
    SPARE_ACTIVE  = 3'd1,
    SPARE_NEW     = 3'd2,
    SPARE_BAD     = 3'd3,
    SPARE_RETIRED = 3'd4
  } spare_state_e;

  typedef struct packed {
    spare_state_e      state;
    logic [ADDR_W-1:0] row;
  } spare_row_t;

  typedef struct packed {
    spare_state_e          state;
    logic [PHYS_COL_W-1:0] column;
  } spare_col_t;

  typedef struct packed {
    logic                  valid;
    logic [ADDR_W-1:0]     row;
    logic [PHYS_COL_W-1:0] column;
  } cell_t;

  // Analysis state of one memory
  typedef struct packed {
    logic                        unrepairable;
    spare_row_t [SPARE_ROWS-1:0] spare_row;
    spare_col_t [SPARE_COLS-1:0] spare_col;
    cell_t [STORE_CELLS-1:0]     entry;
  } bira_state_t;

  function automatic spare_state_e start_state_of(logic enabled, logic flagged);
    if (flagged) begin
      return enabled ? SPARE_BAD : SPARE_RETIRED;
    end
    return enabled ? SPARE_ACTIVE : SPARE_FREE;
  endfunction

  localparam int SPARE_LINES = (SPARE_ROWS > SPARE_COLS) ? SPARE_ROWS : SPARE_COLS;
  localparam int LINE_W = (ADDR_W > PHYS_COL_W) ? ADDR_W : PHYS_COL_W;

  // Spare lines of one kind
  typedef struct packed {
    logic                               unrepairable;
    spare_state_e [SPARE_LINES-1:0]     state;
    logic [SPARE_LINES-1:0][LINE_W-1:0] line;
  } spare_lines_t;

  // Move the lines of flagged spares still in the collar
  function automatic spare_lines_t move_flagged_lines(spare_lines_t lines, int count);
    logic served;
    logic placed;
    for (int spare = 0; spare < SPARE_LINES; spare++) begin
      if ((spare < count) && (lines.state[spare] == SPARE_BAD)) begin
        served = 1'b0;
        placed = 1'b0;
        for (int other = 0; other < SPARE_LINES; other++) begin
          served = served || ((other < count) && (lines.state[other] == SPARE_ACTIVE) &&
                              (lines.line[other] == lines.line[spare]));
        end
        for (int other = 0; other < SPARE_LINES; other++) begin
          if (!served && !placed && (other < count) && (lines.state[other] == SPARE_FREE)) begin
            lines.state[other] = SPARE_NEW;
            lines.line[other] = lines.line[spare];
            placed = 1'b1;
          end
        end
        if (!served && !placed) begin
          lines.unrepairable = 1'b1;
        end
      end
    end
    return lines;
  endfunction

  // Start a memory from the spares active in its collar and its defective flags
  function automatic bira_state_t preload_state(repair_t in_use, spare_flags_t flags);
    bira_state_t  state;
    spare_lines_t rows;
    spare_lines_t columns;

    // Take the spares in the collar
    rows = '0;
    rows.state[0] = start_state_of(in_use.row0_en, flags.row0);
    rows.line[0] = LINE_W'(in_use.row0);
    rows.state[1] = start_state_of(in_use.row1_en, flags.row1);
    rows.line[1] = LINE_W'(in_use.row1);
    columns = '0;
    columns.state[0] = start_state_of(in_use.col0_en, flags.col0);
    columns.line[0] = LINE_W'(in_use.col0);
    columns.state[1] = start_state_of(in_use.col1_en, flags.col1);
    columns.line[1] = LINE_W'(in_use.col1);

    // Move flagged lines per kind
    rows = move_flagged_lines(rows, SPARE_ROWS);
    columns = move_flagged_lines(columns, SPARE_COLS);

    // Fill the analysis state
    state = '0;
    state.unrepairable = rows.unrepairable || columns.unrepairable;
    for (int spare = 0; spare < SPARE_ROWS; spare++) begin
      state.spare_row[spare].state = rows.state[spare];
      state.spare_row[spare].row   = rows.line[spare][ADDR_W-1:0];
    end
    for (int spare = 0; spare < SPARE_COLS; spare++) begin
      state.spare_col[spare].state  = columns.state[spare];
      state.spare_col[spare].column = columns.line[spare][PHYS_COL_W-1:0];
    end
    return state;
  endfunction

  function automatic logic spare_defective(spare_state_e state);
    return (state == SPARE_BAD) || (state == SPARE_RETIRED);
  endfunction

  // Defective flags held by the analysis state
  function automatic spare_flags_t flags_of(spare_row_t [SPARE_ROWS-1:0] spare_row,
                                            spare_col_t [SPARE_COLS-1:0] spare_col);
    spare_flags_t flags;
    flags.row0 = spare_defective(spare_row[0].state);
    flags.row1 = spare_defective(spare_row[1].state);
    flags.col0 = spare_defective(spare_col[0].state);
    flags.col1 = spare_defective(spare_col[1].state);
    return flags;
  endfunction

  function automatic logic spare_enabled(spare_state_e state);
    return (state == SPARE_ACTIVE) || (state == SPARE_NEW);
  endfunction

  // Repair word of the spares kept and allocated so far
  function automatic repair_t allocation_of(spare_row_t [SPARE_ROWS-1:0] spare_row,
                                            spare_col_t [SPARE_COLS-1:0] spare_col);
    repair_t word;
    word.row0_en = spare_enabled(spare_row[0].state);
    word.row0 = word.row0_en ? spare_row[0].row : '0;
    word.row1_en = spare_enabled(spare_row[1].state);
    word.row1 = word.row1_en ? spare_row[1].row : '0;
    word.col0_en = spare_enabled(spare_col[0].state);
    word.col0 = word.col0_en ? spare_col[0].column : '0;
    word.col1_en = spare_enabled(spare_col[1].state);
    word.col1 = word.col1_en ? spare_col[1].column : '0;
    return word;
  endfunction

endpackage
