// Built-in redundancy analysis

module rl_bira
  import rl_pkg::*;
  import rl_bira_pkg::*;
#(
    parameter int NUM_MEM = DEFAULT_NUM_MEM,
    /* verilator lint_off UNUSEDPARAM */
    // Every unit takes the memory table, and events arrive with addresses in range
    parameter mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = DEFAULT_MEM_TABLE[NUM_MEM-1:0],
    /* verilator lint_on UNUSEDPARAM */
    localparam int INDEX_W = (NUM_MEM > 1) ? $clog2(NUM_MEM) : 1
) (
    input logic            clk,
    input logic            rst_n,
          rl_event_if.bira events,
          rl_bira_if.bira  bira
);

  // Analysis state, one per memory
  bira_state_t [NUM_MEM-1:0] state;

  // Event pipeline
  logic ready;
  logic accept;
  logic [INDEX_W-1:0] incoming_memory;
  logic incoming_in_range;
  logic update_valid;
  logic [INDEX_W-1:0] update_memory;
  fail_event_t update_event;
  bira_state_t update_state;
  bira_state_t updated_state;

  // End-of-group allocation
  logic [NUM_MEM-1:0] pending;
  logic [NUM_MEM-1:0] blocked;
  logic [NUM_MEM-1:0] eligible;
  logic pick_valid;
  logic [INDEX_W-1:0] pick_memory;
  logic read_valid;
  logic [INDEX_W-1:0] read_memory;
  logic pivot_busy;
  logic done_valid;
  logic [INDEX_W-1:0] done_memory;
  logic done_repairable;
  repair_t done_allocation;

  // Accept one event per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= 1'b1;
    end
  end

  // Refuse events in the first cycle of a reset too, since the flag clears a cycle late
  assign events.ready = ready && rst_n;
  assign accept = events.valid && ready;
  assign incoming_memory = events.event_data.memory[INDEX_W-1:0];
  assign incoming_in_range = (32'(events.event_data.memory) < NUM_MEM);

  // Read the memory state, forwarding an update of the same memory in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= accept && incoming_in_range;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      update_memory <= incoming_memory;
      update_event  <= events.event_data;
      if (update_valid && (update_memory == incoming_memory)) begin
        update_state <= updated_state;
      end else begin
        update_state <= state[incoming_memory];
      end
    end
  end

  rl_bira_update u_update (
      .state_in (update_state),
      .event_in (update_event),
      .state_out(updated_state)
  );

  // Write back the state
  always_ff @(posedge clk) begin
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      if (!rst_n) begin
        state[mem].unrepairable <= 1'b0;
        for (int spare = 0; spare < SPARE_ROWS; spare++) begin
          state[mem].spare_row[spare].state <= SPARE_FREE;
        end
        for (int spare = 0; spare < SPARE_COLS; spare++) begin
          state[mem].spare_col[spare].state <= SPARE_FREE;
        end
        for (int slot = 0; slot < STORE_CELLS; slot++) begin
          state[mem].entry[slot].valid <= 1'b0;
        end
      end else if (bira.run_start && bira.run_lanes[mem]) begin
        state[mem] <= preload_state(bira.in_use[mem], bira.in_defect[mem]);
      end else if (update_valid && (update_memory == INDEX_W'(mem))) begin
        state[mem] <= updated_state;
      end
    end
  end

  // Keep memories out of the allocation while their events are in flight
  always_comb begin
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      blocked[mem] = (update_valid && (update_memory == INDEX_W'(mem))) ||
          (events.valid && (incoming_memory == INDEX_W'(mem)));
    end
  end

  assign eligible = pending & ~blocked;

  // Pick the lowest pending memory
  always_comb begin
    pick_valid  = 1'b0;
    pick_memory = '0;
    for (int mem = NUM_MEM - 1; mem >= 0; mem--) begin
      if (eligible[mem]) begin
        pick_valid  = 1'b1;
        pick_memory = INDEX_W'(mem);
      end
    end
  end

  // Track memories waiting for allocation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      read_valid <= 1'b0;
      read_memory <= '0;
    end else begin
      for (int mem = 0; mem < NUM_MEM; mem++) begin
        if (bira.run_start && bira.run_lanes[mem]) begin
          pending[mem] <= 1'b0;
        end else if (bira.group_end && bira.end_lanes[mem]) begin
          pending[mem] <= 1'b1;
        end else if (pick_valid && (pick_memory == INDEX_W'(mem))) begin
          pending[mem] <= 1'b0;
        end
      end
      read_valid <= pick_valid;
      if (pick_valid) begin
        read_memory <= pick_memory;
      end
    end
  end

  rl_bira_pivot #(
      .NUM_MEM(NUM_MEM)
  ) u_pivot (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (read_valid),
      .start_memory   (read_memory),
      .start_state    (state[read_memory]),
      .busy           (pivot_busy),
      .done_valid     (done_valid),
      .done_memory    (done_memory),
      .done_repairable(done_repairable),
      .done_allocation(done_allocation)
  );

  // Publish the results
  always_ff @(posedge clk) begin
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      if (!rst_n) begin
        bira.analyzed[mem]   <= 1'b0;
        bira.repairable[mem] <= 1'b0;
        bira.allocation[mem] <= '0;
      end else if (bira.run_start && bira.run_lanes[mem]) begin
        bira.analyzed[mem]   <= 1'b0;
        bira.repairable[mem] <= 1'b0;
        bira.allocation[mem] <= bira.in_use[mem];
      end else if (done_valid && (done_memory == INDEX_W'(mem))) begin
        bira.analyzed[mem]   <= 1'b1;
        bira.repairable[mem] <= done_repairable;
        bira.allocation[mem] <= done_allocation;
      end
    end
  end

  // Report the defective spares as soon as they are found
  always_comb begin
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      bira.defective[mem] = flags_of(state[mem].spare_row, state[mem].spare_col);
    end
  end

  // The group end itself counts as busy so that the run cannot end in that cycle
  assign bira.busy = (bira.group_end && (|bira.end_lanes)) || (|pending) ||
      read_valid || pivot_busy || update_valid;

endmodule
