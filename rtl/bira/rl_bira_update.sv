// Redundancy analysis event update

module rl_bira_update
  import rl_pkg::*;
  import rl_bira_pkg::*;
(
    input  bira_state_t state_in,
    /* verilator lint_off UNUSEDSIGNAL */
    // The memory number is decoded by the caller
    input  fail_event_t event_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output bira_state_t state_out
);

  logic wide;
  logic [EVENT_CELLS-1:0] cell_valid;
  logic [EVENT_CELLS-1:0][PHYS_COL_W-1:0] cell_column;

  logic [SPARE_ROWS-1:0] row_active_hit;
  logic [SPARE_ROWS-1:0] row_bad_hit;
  logic [SPARE_ROWS-1:0] row_new_hit;
  logic [SPARE_COLS-1:0][EVENT_CELLS-1:0] col_active_hit;
  logic [SPARE_COLS-1:0][EVENT_CELLS-1:0] col_blamed;
  logic [EVENT_CELLS-1:0] col_doubted;
  logic [SPARE_COLS-1:0][EVENT_CELLS-1:0] col_new_hit;
  logic [STORE_CELLS-1:0] store_row_hit;
  logic [EVENT_CELLS-1:0][STORE_CELLS-1:0] store_col_hit;

  logic row_covered;
  logic [SPARE_COUNT_W-1:0] rows_free;
  logic [SPARE_COUNT_W-1:0] cols_free;
  logic [EVENT_CELLS-1:0] needs_column;
  logic [EVENT_CELLS-1:0] uncovered;
  logic [EVENT_CELLS-1:0] stored;
  logic [EVENT_CELLS-1:0] new_cell;
  logic [CELL_COUNT_W-1:0] row_count;
  logic [EVENT_CELLS-1:0][CELL_COUNT_W-1:0] col_count;
  logic take_row;
  logic [EVENT_CELLS-1:0] take_col;
  logic [EVENT_CELLS-1:0] insert;
  logic placed;
  bira_state_t next;

  function automatic logic [CELL_COUNT_W-1:0] count_ones(logic [STORE_CELLS-1:0] bits);
    logic [CELL_COUNT_W-1:0] total;
    total = '0;
    for (int index = 0; index < STORE_CELLS; index++) begin
      total = total + CELL_COUNT_W'(bits[index]);
    end
    return total;
  endfunction

  // Split the event into cells
  assign wide = (event_in.bit_count == 2'd3);
  assign cell_column[0] = event_in.column;
  assign cell_column[1] = event_in.column_second;
  assign cell_valid[0] = (event_in.bit_count == 2'd1) || (event_in.bit_count == 2'd2);
  assign cell_valid[1] = (event_in.bit_count == 2'd2) &&
      (event_in.column_second != event_in.column);

  // Compare the event with the spares and the store
  always_comb begin
    for (int spare = 0; spare < SPARE_ROWS; spare++) begin
      row_active_hit[spare] = (state_in.spare_row[spare].state == SPARE_ACTIVE) &&
          (state_in.spare_row[spare].row == event_in.row);
      row_bad_hit[spare] = (state_in.spare_row[spare].state == SPARE_BAD) &&
          (state_in.spare_row[spare].row == event_in.row);
      row_new_hit[spare] = (state_in.spare_row[spare].state == SPARE_NEW) &&
          (state_in.spare_row[spare].row == event_in.row);
    end
    for (int spare = 0; spare < SPARE_COLS; spare++) begin
      for (int part = 0; part < EVENT_CELLS; part++) begin
        col_active_hit[spare][part] = cell_valid[part] &&
            (state_in.spare_col[spare].state == SPARE_ACTIVE) &&
            (state_in.spare_col[spare].column == cell_column[part]);
        col_new_hit[spare][part] = (state_in.spare_col[spare].state == SPARE_NEW) &&
            (state_in.spare_col[spare].column == cell_column[part]);
      end
    end
    for (int slot = 0; slot < STORE_CELLS; slot++) begin
      store_row_hit[slot] = state_in.entry[slot].valid &&
          (state_in.entry[slot].row == event_in.row);
      for (int part = 0; part < EVENT_CELLS; part++) begin
        store_col_hit[part][slot] = state_in.entry[slot].valid &&
            (state_in.entry[slot].column == cell_column[part]);
      end
    end
  end

  // Blame an active spare column only for a failure whose bit is certain. A serial failure
  // of doubtful bit may come from a fault elsewhere in the word, so it flags nothing and
  // counts as covered by the column.
  always_comb begin
    for (int part = 0; part < EVENT_CELLS; part++) begin
      col_doubted[part] = 1'b0;
      for (int spare = 0; spare < SPARE_COLS; spare++) begin
        col_blamed[spare][part] = col_active_hit[spare][part] && !event_in.ambiguous;
        col_doubted[part] = col_doubted[part] ||
            (col_active_hit[spare][part] && event_in.ambiguous);
      end
    end
  end

  // Count the free spares
  always_comb begin
    rows_free = '0;
    for (int spare = 0; spare < SPARE_ROWS; spare++) begin
      rows_free = rows_free + SPARE_COUNT_W'(state_in.spare_row[spare].state == SPARE_FREE);
    end
  end

  assign row_covered = |row_new_hit;

  // Apply the event
  always_comb begin
    next = state_in;
    needs_column = '0;
    cols_free = '0;
    uncovered = '0;
    stored = '0;
    new_cell = '0;
    row_count = '0;
    col_count = '0;
    take_row = 1'b0;
    take_col = '0;
    insert = '0;
    placed = 1'b0;

    // A defective spare row stays in the collar until the next apply, so its row keeps
    // failing. The replacement already covers it.
    if ((event_in.bit_count == 2'd0) || (|row_bad_hit)) begin
      next = state_in;
    end else if (|row_active_hit) begin
      // A failure on an active spare row condemns that spare, and the row needs another.
      // The row spare is blamed first when an active column crosses the same cell.
      for (int spare = 0; spare < SPARE_ROWS; spare++) begin
        if (row_active_hit[spare]) begin
          next.spare_row[spare].state = SPARE_BAD;
        end
      end
      take_row = !state_in.unrepairable;
    end else if (state_in.unrepairable) begin
      // Keep condemning failing spares of an unrepairable memory, so that their flags are
      // right, but allocate nothing more
      if (!wide) begin
        for (int spare = 0; spare < SPARE_COLS; spare++) begin
          if (|col_blamed[spare]) begin
            next.spare_col[spare].state = SPARE_BAD;
          end
        end
      end
    end else begin
      // Condemn failing active columns. A wide read takes a spare row anyway and names
      // only two of its bits, so only narrow reads condemn an active column.
      if (!wide) begin
        for (int spare = 0; spare < SPARE_COLS; spare++) begin
          if (|col_blamed[spare]) begin
            next.spare_col[spare].state = SPARE_BAD;
          end
        end
        for (int part = 0; part < EVENT_CELLS; part++) begin
          for (int spare = 0; spare < SPARE_COLS; spare++) begin
            needs_column[part] = needs_column[part] || col_blamed[spare][part];
          end
        end
      end

      // Count the free columns left once the moved columns are placed
      for (int spare = 0; spare < SPARE_COLS; spare++) begin
        cols_free = cols_free + SPARE_COUNT_W'(next.spare_col[spare].state == SPARE_FREE);
      end
      for (int part = 0; part < EVENT_CELLS; part++) begin
        if (needs_column[part] && (cols_free != '0)) begin
          cols_free = cols_free - 1'b1;
        end
      end

      // Find the uncovered cells
      for (int part = 0; part < EVENT_CELLS; part++) begin
        uncovered[part] = cell_valid[part] && !wide && !row_covered && !needs_column[part] &&
            !col_doubted[part];
        for (int spare = 0; spare < SPARE_COLS; spare++) begin
          uncovered[part] = uncovered[part] && !col_new_hit[spare][part];
        end
        for (int slot = 0; slot < STORE_CELLS; slot++) begin
          stored[part] = stored[part] || (store_row_hit[slot] && store_col_hit[part][slot]);
        end
        new_cell[part] = uncovered[part] && !stored[part];
      end

      // Must-repair checks
      row_count = count_ones(store_row_hit) + CELL_COUNT_W'(new_cell[0]) +
          CELL_COUNT_W'(new_cell[1]);
      if (wide) begin
        take_row = !row_covered;
      end else if (!row_covered && (row_count > CELL_COUNT_W'(cols_free))) begin
        take_row = 1'b1;
      end else begin
        for (int part = 0; part < EVENT_CELLS; part++) begin
          col_count[part] = count_ones(store_col_hit[part]) + CELL_COUNT_W'(new_cell[part]);
          take_col[part] = uncovered[part] && (col_count[part] > CELL_COUNT_W'(rows_free));
          insert[part] = new_cell[part] && !take_col[part];
        end
      end
    end

    // Allocate a spare row
    if (take_row) begin
      placed = 1'b0;
      for (int spare = 0; spare < SPARE_ROWS; spare++) begin
        if (!placed && (next.spare_row[spare].state == SPARE_FREE)) begin
          next.spare_row[spare].state = SPARE_NEW;
          next.spare_row[spare].row = event_in.row;
          placed = 1'b1;
        end
      end
      if (!placed) begin
        next.unrepairable = 1'b1;
      end
      for (int slot = 0; slot < STORE_CELLS; slot++) begin
        if (store_row_hit[slot]) begin
          next.entry[slot].valid = 1'b0;
        end
      end
    end

    // Allocate spare columns, for moved and must-repair columns alike
    for (int part = 0; part < EVENT_CELLS; part++) begin
      if (needs_column[part] || take_col[part]) begin
        placed = 1'b0;
        for (int spare = 0; spare < SPARE_COLS; spare++) begin
          if (!placed && (next.spare_col[spare].state == SPARE_FREE)) begin
            next.spare_col[spare].state = SPARE_NEW;
            next.spare_col[spare].column = cell_column[part];
            placed = 1'b1;
          end
        end
        if (!placed) begin
          next.unrepairable = 1'b1;
        end
      end
      if (take_col[part]) begin
        for (int slot = 0; slot < STORE_CELLS; slot++) begin
          if (store_col_hit[part][slot]) begin
            next.entry[slot].valid = 1'b0;
          end
        end
      end
    end

    // Store the remaining cells
    for (int part = 0; part < EVENT_CELLS; part++) begin
      if (insert[part]) begin
        placed = 1'b0;
        for (int slot = 0; slot < STORE_CELLS; slot++) begin
          if (!placed && !next.entry[slot].valid) begin
            next.entry[slot].valid = 1'b1;
            next.entry[slot].row = event_in.row;
            next.entry[slot].column = cell_column[part];
            placed = 1'b1;
          end
        end
        if (!placed) begin
          next.unrepairable = 1'b1;
        end
      end
    end
  end

  assign state_out = next;

endmodule
