// Redundancy analysis assertions

module rl_bira_checker
  import rl_pkg::*;
  import rl_bira_pkg::*;
#(
    parameter  int NUM_MEM = DEFAULT_NUM_MEM,
    localparam int INDEX_W = (NUM_MEM > 1) ? $clog2(NUM_MEM) : 1
) (
    input logic clk,
    input logic rst_n,

    // Ports of the analysis
    input logic                       event_valid,
    input logic                       event_ready,
    input fail_event_t                event_data,
    input logic                       run_start,
    input logic         [NUM_MEM-1:0] run_lanes,
    input logic                       group_end,
    input logic         [NUM_MEM-1:0] end_lanes,
    input logic                       busy,
    input repair_t      [NUM_MEM-1:0] allocation,
    input logic         [NUM_MEM-1:0] analyzed,
    input spare_flags_t [NUM_MEM-1:0] defective,

    // Internal state
    input bira_state_t [   NUM_MEM-1:0] state,
    input logic                         update_valid,
    input logic        [   INDEX_W-1:0] update_memory,
    input logic                         update_ambiguous,
    input spare_col_t  [SPARE_COLS-1:0] update_columns,
    input spare_col_t  [SPARE_COLS-1:0] updated_columns,
    input logic        [   NUM_MEM-1:0] pending,
    input logic                         done_valid
);

  logic [NUM_MEM-1:0] row_clash;
  logic [NUM_MEM-1:0] col_clash;
  logic [NUM_MEM-1:0] flagged_enabled;
  logic [SPARE_COLS-1:0] column_condemned;

  // Find two spares on one line
  always_comb begin
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      row_clash[mem] = spare_enabled(state[mem].spare_row[0].state) &&
          spare_enabled(state[mem].spare_row[1].state) &&
          (state[mem].spare_row[0].row == state[mem].spare_row[1].row) &&
          !(state[mem].spare_row[0].state == SPARE_ACTIVE &&
            state[mem].spare_row[1].state == SPARE_ACTIVE);
      col_clash[mem] = spare_enabled(state[mem].spare_col[0].state) &&
          spare_enabled(state[mem].spare_col[1].state) &&
          (state[mem].spare_col[0].column == state[mem].spare_col[1].column) &&
          !(state[mem].spare_col[0].state == SPARE_ACTIVE &&
            state[mem].spare_col[1].state == SPARE_ACTIVE);
    end
  end

  // Find spare columns that an update condemns
  always_comb begin
    for (int spare = 0; spare < SPARE_COLS; spare++) begin
      column_condemned[spare] = (update_columns[spare].state != SPARE_BAD) &&
          (updated_columns[spare].state == SPARE_BAD);
    end
  end

  // Find published allocations that enable a defective spare
  always_comb begin
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      flagged_enabled[mem] = analyzed[mem] &&
          (({allocation[mem].col1_en, allocation[mem].col0_en, allocation[mem].row1_en,
             allocation[mem].row0_en} & defective[mem]) != '0);
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Events are held until taken
  event_held :
  assert property (event_valid && !event_ready |=> event_valid && $stable(event_data));

  // A single-bit event carries no second column
  event_second_clear :
  assert property (event_valid && (event_data.bit_count == 2'd1)
                   |-> event_data.column_second == '0);

  // Every taken event is applied in the next cycle
  event_applied :
  assert property (event_valid && event_ready && (32'(event_data.memory) < NUM_MEM) |=>
                   update_valid && (update_memory == $past(
      event_data.memory[INDEX_W-1:0]
  )));

  // No event reaches a memory whose analysis is pending
  event_not_pending :
  assert property (event_valid |-> !pending[event_data.memory[INDEX_W-1:0]]);

  // Boundaries never overlap events of the lanes they name
  run_start_clear :
  assert property (run_start |-> !event_valid || !run_lanes[event_data.memory[INDEX_W-1:0]]);
  group_end_clear :
  assert property (group_end |-> !event_valid || !end_lanes[event_data.memory[INDEX_W-1:0]]);

  // A failure of doubtful bit never condemns a spare column
  doubtful_keeps_columns :
  assert property (update_valid && update_ambiguous |-> column_condemned == '0);

  // One spare per line, apart from a line repeated in the collar image
  one_row_spare_per_line :
  assert property (row_clash == '0);
  one_col_spare_per_line :
  assert property (col_clash == '0);

  // A defective spare is never allocated
  allocation_avoids_defective :
  assert property (flagged_enabled == '0);

  // Busy covers a group end until its results are published
  busy_at_group_end :
  assert property (group_end && (|end_lanes) |-> busy);
  busy_while_pending :
  assert property (pending != '0 |-> busy);
  busy_until_published :
  assert property (done_valid |-> busy);

endmodule

bind rl_bira rl_bira_checker #(
    .NUM_MEM(NUM_MEM)
) u_bira_checker (
    .clk(clk),
    .rst_n(rst_n),
    .event_valid(events.valid),
    .event_ready(events.ready),
    .event_data(events.event_data),
    .run_start(bira.run_start),
    .run_lanes(bira.run_lanes),
    .group_end(bira.group_end),
    .end_lanes(bira.end_lanes),
    .busy(bira.busy),
    .allocation(bira.allocation),
    .analyzed(bira.analyzed),
    .defective(bira.defective),
    .state(state),
    .update_valid(update_valid),
    .update_memory(update_memory),
    .update_ambiguous(update_event.ambiguous),
    .update_columns(update_state.spare_col),
    .updated_columns(updated_state.spare_col),
    .pending(pending),
    .done_valid(done_valid)
);
