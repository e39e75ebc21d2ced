// End-of-group spare allocation

module rl_bira_pivot
  import rl_pkg::*;
  import rl_bira_pkg::*;
#(
    parameter  int NUM_MEM = DEFAULT_NUM_MEM,
    localparam int INDEX_W = (NUM_MEM > 1) ? $clog2(NUM_MEM) : 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start_valid,
    input  logic        [INDEX_W-1:0] start_memory,
    input  bira_state_t               start_state,
    output logic                      busy,
    output logic                      done_valid,
    output logic        [INDEX_W-1:0] done_memory,
    output logic                      done_repairable,
    output repair_t                   done_allocation
);

  localparam int COMBOS = 1 + STORE_CELLS * (STORE_CELLS + 1) / 2;
  localparam int COMBO_W = $clog2(COMBOS);

  typedef logic [STORE_CELLS-1:0][STORE_CELLS-1:0] match_matrix_t;

  localparam int ENTRY_INDEX_W = $clog2(STORE_CELLS);

  typedef logic [COMBOS-1:0][ENTRY_INDEX_W-1:0] combo_table_t;

  // Cell pair of every row assignment, combination 0 assigns no row
  function automatic combo_table_t combo_table(bit second_of_pair);
    combo_table_t table_out;
    int index;
    table_out = '0;
    index = 1;
    for (int first = 0; first < STORE_CELLS; first++) begin
      for (int second = first; second < STORE_CELLS; second++) begin
        table_out[index] = ENTRY_INDEX_W'(second_of_pair ? second : first);
        index++;
      end
    end
    return table_out;
  endfunction

  localparam combo_table_t COMBO_FIRST = combo_table(1'b0);
  localparam combo_table_t COMBO_SECOND = combo_table(1'b1);

  function automatic logic [SPARE_COUNT_W-1:0] free_rows_of(spare_row_t [SPARE_ROWS-1:0] spare_row);
    logic [SPARE_COUNT_W-1:0] total;
    total = '0;
    for (int spare = 0; spare < SPARE_ROWS; spare++) begin
      total = total + SPARE_COUNT_W'(spare_row[spare].state == SPARE_FREE);
    end
    return total;
  endfunction

  function automatic logic [SPARE_COUNT_W-1:0] free_cols_of(spare_col_t [SPARE_COLS-1:0] spare_col);
    logic [SPARE_COUNT_W-1:0] total;
    total = '0;
    for (int spare = 0; spare < SPARE_COLS; spare++) begin
      total = total + SPARE_COUNT_W'(spare_col[spare].state == SPARE_FREE);
    end
    return total;
  endfunction

  // Stage 1 registers
  logic match_valid;
  logic [INDEX_W-1:0] match_memory;
  bira_state_t match_state;
  match_matrix_t row_equal;
  match_matrix_t column_equal;
  logic [SPARE_COUNT_W-1:0] match_rows_free;
  logic [SPARE_COUNT_W-1:0] match_cols_free;

  // Stage 2 registers
  logic choice_valid;
  logic [INDEX_W-1:0] choice_memory;
  bira_state_t choice_state;
  logic choice_found;
  logic [COMBO_W-1:0] choice_combo;
  logic choice_two_rows;
  logic [STORE_CELLS-1:0] choice_columns;

  // Chosen assignment of one memory
  typedef struct packed {
    logic                   found;
    logic [COMBO_W-1:0]     combo;
    logic                   two_rows;
    logic [STORE_CELLS-1:0] columns;
  } choice_t;

  // Compare the stored cells pairwise
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_valid <= 1'b0;
    end else begin
      match_valid <= start_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      match_memory <= start_memory;
      match_state <= start_state;
      match_rows_free <= free_rows_of(start_state.spare_row);
      match_cols_free <= free_cols_of(start_state.spare_col);
      for (int first = 0; first < STORE_CELLS; first++) begin
        for (int second = 0; second < STORE_CELLS; second++) begin
          row_equal[first][second] <= start_state.entry[first].row == start_state.entry[second].row;
          column_equal[first][second] <=
              start_state.entry[first].column == start_state.entry[second].column;
        end
      end
    end
  end

  // Try every assignment of the free spare rows and take the first feasible one
  function automatic choice_t first_feasible(
      cell_t [STORE_CELLS-1:0] entry, match_matrix_t row_same, match_matrix_t column_same,
      logic [SPARE_COUNT_W-1:0] rows_free, logic [SPARE_COUNT_W-1:0] cols_free);
    logic [COMBOS-1:0] feasible;
    logic [COMBOS-1:0][STORE_CELLS-1:0] combo_columns;
    logic [COMBOS-1:0] combo_two_rows;
    logic [COMBOS-1:0] combo_legal;
    logic [COMBOS-1:0][STORE_CELLS-1:0] combo_uncovered;
    logic [COMBOS-1:0][CELL_COUNT_W-1:0] combo_columns_needed;
    choice_t choice;

    for (int combo = 0; combo < COMBOS; combo++) begin
      for (int slot = 0; slot < STORE_CELLS; slot++) begin
        combo_uncovered[combo][slot] = entry[slot].valid;
        if (combo != 0) begin
          combo_uncovered[combo][slot] = combo_uncovered[combo][slot] &&
              !row_same[slot][COMBO_FIRST[combo]] && !row_same[slot][COMBO_SECOND[combo]];
        end
      end
      combo_two_rows[combo] = (combo != 0) && !row_same[COMBO_FIRST[combo]][COMBO_SECOND[combo]];
      if (combo == 0) begin
        combo_legal[combo] = 1'b1;
      end else begin
        combo_legal[combo] = entry[COMBO_FIRST[combo]].valid &&
            entry[COMBO_SECOND[combo]].valid &&
            (rows_free >= (combo_two_rows[combo] ? SPARE_COUNT_W'(2) : SPARE_COUNT_W'(1)));
      end
      combo_columns_needed[combo] = '0;
      for (int slot = 0; slot < STORE_CELLS; slot++) begin
        combo_columns[combo][slot] = combo_uncovered[combo][slot];
        for (int earlier = 0; earlier < slot; earlier++) begin
          combo_columns[combo][slot] = combo_columns[combo][slot] &&
              !(combo_uncovered[combo][earlier] && column_same[slot][earlier]);
        end
        combo_columns_needed[combo] = combo_columns_needed[combo] +
            CELL_COUNT_W'(combo_columns[combo][slot]);
      end
      feasible[combo] = combo_legal[combo] &&
          (combo_columns_needed[combo] <= CELL_COUNT_W'(cols_free));
    end

    // Take the first feasible assignment
    choice.found = 1'b0;
    choice.combo = '0;
    for (int combo = COMBOS - 1; combo >= 0; combo--) begin
      if (feasible[combo]) begin
        choice.found = 1'b1;
        choice.combo = COMBO_W'(combo);
      end
    end
    choice.two_rows = combo_two_rows[choice.combo];
    choice.columns  = combo_columns[choice.combo];
    return choice;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      choice_valid <= 1'b0;
    end else begin
      choice_valid <= match_valid;
    end
  end

  // Pick the lines of the chosen assignment and place them in free spares
  function automatic repair_t place_lines(
      cell_t [STORE_CELLS-1:0] entry, spare_row_t [SPARE_ROWS-1:0] spare_row,
      spare_col_t [SPARE_COLS-1:0] spare_col, logic found, logic [COMBO_W-1:0] combo_index,
      logic two_rows, logic [STORE_CELLS-1:0] columns);
    logic [ADDR_W-1:0] first_row;
    logic [ADDR_W-1:0] second_row;
    logic [PHYS_COL_W-1:0] first_column;
    logic [PHYS_COL_W-1:0] second_column;
    logic first_column_valid;
    logic second_column_valid;
    spare_row_t [SPARE_ROWS-1:0] final_row;
    spare_col_t [SPARE_COLS-1:0] final_col;
    logic placed;

    first_row  = '0;
    second_row = '0;
    for (int combo = 1; combo < COMBOS; combo++) begin
      if (combo_index == COMBO_W'(combo)) begin
        first_row  = entry[COMBO_FIRST[combo]].row;
        second_row = entry[COMBO_SECOND[combo]].row;
      end
    end

    // Pick the first two columns left uncovered
    first_column = '0;
    second_column = '0;
    first_column_valid = 1'b0;
    second_column_valid = 1'b0;
    for (int slot = 0; slot < STORE_CELLS; slot++) begin
      if (columns[slot]) begin
        if (!first_column_valid) begin
          first_column = entry[slot].column;
          first_column_valid = 1'b1;
        end else if (!second_column_valid) begin
          second_column = entry[slot].column;
          second_column_valid = 1'b1;
        end
      end
    end

    // Place them
    final_row = spare_row;
    final_col = spare_col;
    placed = 1'b0;
    if (found && (combo_index != '0)) begin
      placed = 1'b0;
      for (int spare = 0; spare < SPARE_ROWS; spare++) begin
        if (!placed && (final_row[spare].state == SPARE_FREE)) begin
          final_row[spare].state = SPARE_NEW;
          final_row[spare].row = first_row;
          placed = 1'b1;
        end
      end
      if (two_rows) begin
        placed = 1'b0;
        for (int spare = 0; spare < SPARE_ROWS; spare++) begin
          if (!placed && (final_row[spare].state == SPARE_FREE)) begin
            final_row[spare].state = SPARE_NEW;
            final_row[spare].row = second_row;
            placed = 1'b1;
          end
        end
      end
    end
    if (found && first_column_valid) begin
      placed = 1'b0;
      for (int spare = 0; spare < SPARE_COLS; spare++) begin
        if (!placed && (final_col[spare].state == SPARE_FREE)) begin
          final_col[spare].state = SPARE_NEW;
          final_col[spare].column = first_column;
          placed = 1'b1;
        end
      end
    end
    if (found && second_column_valid) begin
      placed = 1'b0;
      for (int spare = 0; spare < SPARE_COLS; spare++) begin
        if (!placed && (final_col[spare].state == SPARE_FREE)) begin
          final_col[spare].state = SPARE_NEW;
          final_col[spare].column = second_column;
          placed = 1'b1;
        end
      end
    end
    return allocation_of(final_row, final_col);
  endfunction

  // Search only in the cycle that loads the stage, so that simulation skips the search in
  // every other cycle. Synthesis builds the same logic as for a combinational block.
  always_ff @(posedge clk) begin : choice_stage
    choice_t choice;
    if (match_valid) begin
      choice = first_feasible(match_state.entry, row_equal, column_equal, match_rows_free,
                              match_cols_free);
      choice_memory <= match_memory;
      choice_state <= match_state;
      choice_found <= choice.found;
      choice_combo <= choice.combo;
      choice_two_rows <= choice.two_rows;
      choice_columns <= choice.columns;
    end
  end

  // Register the result, placing the lines only in the cycle that loads it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done_memory <= '0;
      done_repairable <= 1'b0;
      done_allocation <= '0;
    end else begin
      done_valid <= choice_valid;
      if (choice_valid) begin
        done_memory <= choice_memory;
        done_repairable <= choice_found && !choice_state.unrepairable;
        done_allocation <= place_lines(
            choice_state.entry,
            choice_state.spare_row,
            choice_state.spare_col,
            choice_found,
            choice_combo,
            choice_two_rows,
            choice_columns
        );
      end
    end
  end

  assign busy = start_valid || match_valid || choice_valid || done_valid;

endmodule
