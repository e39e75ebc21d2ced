// Behavioural core under test

module tb_lbist_core
  import tb_lbist_model_pkg::*;
#(
    parameter int NUM_CHAIN  = 64,
    parameter int NUM_DOMAIN = 4,
    parameter int MAX_LENGTH = 64
) (
    input  logic [NUM_DOMAIN-1:0] cut_clk,
    input  logic                  cut_scan_enable,
    input  logic [ NUM_CHAIN-1:0] chain_si,
    output logic [ NUM_CHAIN-1:0] chain_so
);

  localparam int MAX_FLOP = NUM_CHAIN * MAX_LENGTH;
  localparam int DEFAULT_LENGTH = 4;

  // Table, shared with the model
  lbist_core_table table_handle;
  int num_flop;
  int chain_length[NUM_CHAIN];
  int chain_base[NUM_CHAIN];
  int chain_domain[NUM_CHAIN];
  int flop_domain[MAX_FLOP];
  int flop_input[3*MAX_FLOP];
  bit [7:0] flop_truth[MAX_FLOP];
  bit flop_x_source[MAX_FLOP];
  int flop_fault[MAX_FLOP];
  int domain_flops[NUM_DOMAIN][MAX_FLOP];
  int domain_flop_count[NUM_DOMAIN];

  // Flop state
  bit state[MAX_FLOP];
  bit snapshot[MAX_FLOP];
  bit launch_value[MAX_FLOP];
  realtime snapshot_time;
  logic [NUM_CHAIN-1:0] so_value;

  // Edge timing per domain
  realtime last_capture[NUM_DOMAIN];
  realtime period[NUM_DOMAIN];
  bit period_forced[NUM_DOMAIN];
  bit captured_before[NUM_DOMAIN];
  bit capture_high[NUM_DOMAIN];
  realtime rise_time[NUM_DOMAIN];

  // Counters for the tests
  int shift_edges[NUM_DOMAIN];
  int capture_edges[NUM_DOMAIN];
  int at_speed_edges[NUM_DOMAIN];
  int train_length[NUM_DOMAIN];
  int single_trains[NUM_DOMAIN];
  int double_trains[NUM_DOMAIN];
  int long_trains[NUM_DOMAIN];
  int fault_hits;
  int x_draws;
  bit [63:0] x_hash;

  // X fill
  lbist_random fill;

  // Inputs as they stood before the current time step
  logic [NUM_CHAIN-1:0] si_seen;
  logic [NUM_CHAIN-1:0] si_before;
  realtime si_time;
  logic scan_seen;
  logic scan_before;
  realtime scan_time;
  logic [NUM_DOMAIN-1:0] clock_seen;

  assign chain_so = so_value;

  // Track the pre-edge input values
  always @(chain_si) begin
    if ($realtime != si_time) begin
      si_before = si_seen;
      si_time   = $realtime;
    end
    si_seen = chain_si;
  end

  always @(cut_scan_enable) begin
    if ($realtime != scan_time) begin
      scan_before = scan_seen;
      scan_time   = $realtime;
    end
    scan_seen = cut_scan_enable;
  end

  function automatic logic [NUM_CHAIN-1:0] si_at_edge();
    return si_time == $realtime ? si_before : si_seen;
  endfunction

  function automatic logic scan_at_edge();
    return scan_time == $realtime ? scan_before : scan_seen;
  endfunction

  // Load a table built by the model package
  task automatic set_table(lbist_core_table source);
    int flop;
    if (source.num_chain != NUM_CHAIN || source.num_domain != NUM_DOMAIN) begin
      $fatal(1, "core table has %0d chains and %0d domains, the core %0d and %0d",
             source.num_chain, source.num_domain, NUM_CHAIN, NUM_DOMAIN);
    end
    if (source.longest() > MAX_LENGTH) begin
      $fatal(1, "core table chain of %0d flops exceeds %0d", source.longest(), MAX_LENGTH);
    end
    table_handle = source;
    num_flop = source.num_flop;
    for (int d = 0; d < NUM_DOMAIN; d++) domain_flop_count[d] = 0;
    for (int c = 0; c < NUM_CHAIN; c++) begin
      chain_length[c] = source.chain_length[c];
      chain_base[c]   = source.chain_base[c];
      chain_domain[c] = source.chain_domain[c];
    end
    for (flop = 0; flop < num_flop; flop++) begin
      flop_domain[flop] = source.flop_domain[flop];
      for (int n = 0; n < 3; n++) flop_input[3*flop+n] = source.input_flop[3*flop+n];
      flop_truth[flop] = source.truth[flop];
      flop_x_source[flop] = source.x_source[flop];
      flop_fault[flop] = source.fault[flop];
      domain_flops[flop_domain[flop]][domain_flop_count[flop_domain[flop]]] = flop;
      domain_flop_count[flop_domain[flop]]++;
      state[flop] = 1'b0;
      launch_value[flop] = 1'b0;
    end
    snapshot_time = -1.0;
    update_outputs();
  endtask

  // Faults, kept in the shared table too
  task automatic set_fault(int flop, int kind);
    flop_fault[flop] = kind;
    table_handle.fault[flop] = kind;
  endtask

  task automatic clear_faults();
    for (int flop = 0; flop < num_flop; flop++) set_fault(flop, FAULT_NONE);
  endtask

  task automatic set_fill_seed(bit [63:0] seed);
    fill.reseed(seed);
    x_draws = 0;
    x_hash  = '0;
  endtask

  // A period of 0 makes the core take twice the high time of the previous capture pulse
  task automatic set_domain_period(int domain, realtime value);
    period[domain] = value;
    period_forced[domain] = value > 0.0;
  endtask

  task automatic clear_counters();
    for (int d = 0; d < NUM_DOMAIN; d++) begin
      shift_edges[d] = 0;
      capture_edges[d] = 0;
      at_speed_edges[d] = 0;
      single_trains[d] = 0;
      double_trains[d] = 0;
      long_trains[d] = 0;
    end
    fault_hits = 0;
  endtask

  // Direct chain access; bit k is flop k, flop 0 next to chain_si
  task automatic read_chain(int chain, output bit [MAX_LENGTH-1:0] bits);
    bits = '0;
    for (int k = 0; k < chain_length[chain]; k++) bits[k] = state[chain_base[chain]+k];
  endtask

  task automatic write_chain(int chain, bit [MAX_LENGTH-1:0] bits);
    for (int k = 0; k < chain_length[chain]; k++) state[chain_base[chain]+k] = bits[k];
    snapshot_time = -1.0;
    update_outputs();
  endtask

  function automatic logic [NUM_CHAIN-1:0] outputs();
    logic [NUM_CHAIN-1:0] value;
    for (int c = 0; c < NUM_CHAIN; c++) value[c] = state[chain_base[c]+chain_length[c]-1];
    return value;
  endfunction

  task automatic update_outputs();
    so_value = outputs();
  endtask

  // Pulse trains: runs of capture edges one period apart
  task automatic close_train(int domain);
    case (train_length[domain])
      0: ;
      1: single_trains[domain]++;
      2: double_trains[domain]++;
      default: long_trains[domain]++;
    endcase
    train_length[domain] = 0;
  endtask

  // Count a train whose next edge is overdue as ended
  task automatic settle_trains();
    for (int d = 0; d < NUM_DOMAIN; d++) begin
      if (train_length[d] > 0 && period[d] > 0.0 && $realtime - last_capture[d] > period[d] * 1.125)
      begin
        close_train(d);
      end
    end
  endtask

  // Next-state function on the snapshot
  function automatic bit next_state(int flop);
    int index = 0;
    for (int n = 0; n < 3; n++) index |= int'(snapshot[flop_input[3*flop+n]]) << n;
    return flop_truth[flop][index];
  endfunction

  // Shift edge: every chain of the domain moves one flop
  task automatic shift_domain(int domain, logic [NUM_CHAIN-1:0] data);
    int base;
    for (int c = 0; c < NUM_CHAIN; c++) begin
      if (chain_domain[c] == domain) begin
        base = chain_base[c];
        for (int k = chain_length[c] - 1; k > 0; k--) state[base+k] = snapshot[base+k-1];
        state[base] = data[c];
      end
    end
    shift_edges[domain]++;
  endtask

  // Capture edge: at speed when one period after the domain's previous capture edge
  task automatic capture_domain(int domain);
    realtime interval = $realtime - last_capture[domain];
    bit at_speed;
    bit good;
    bit captured;
    int flop;

    at_speed = captured_before[domain] && period[domain] > 0.0 &&
        interval >= period[domain] * 0.875 && interval <= period[domain] * 1.125;
    last_capture[domain] = $realtime;
    captured_before[domain] = 1'b1;
    capture_edges[domain]++;
    if (at_speed) begin
      at_speed_edges[domain]++;
      train_length[domain]++;
    end else begin
      close_train(domain);
      train_length[domain] = 1;
    end

    for (int n = 0; n < domain_flop_count[domain]; n++) begin
      flop = domain_flops[domain][n];
      good = next_state(flop);
      captured = good;
      case (flop_fault[flop])
        FAULT_STUCK_0: captured = 1'b0;
        FAULT_STUCK_1: captured = 1'b1;
        FAULT_SLOW_RISE: if (at_speed) captured = launch_value[flop] & good;
        FAULT_SLOW_FALL: if (at_speed) captured = launch_value[flop] | good;
        default: ;
      endcase
      if (flop_x_source[flop]) begin
        captured = fill.coin();
        x_draws++;
        x_hash = {x_hash[62:0], x_hash[63] ^ captured};
      end
      if (captured != good && !flop_x_source[flop]) fault_hits++;
      launch_value[flop] = good;
      state[flop] = captured;
    end
  endtask

  // Default table so that every test finds a working core
  initial begin
    lbist_core_table default_table;
    default_table = new();
    fill = new(64'h1);
    si_time = -1.0;
    scan_time = -1.0;
    clock_seen = '0;
    for (int d = 0; d < NUM_DOMAIN; d++) begin
      period[d] = 0.0;
      period_forced[d] = 1'b0;
      last_capture[d] = 0.0;
      rise_time[d] = 0.0;
      capture_high[d] = 1'b0;
      captured_before[d] = 1'b0;
      train_length[d] = 0;
    end
    clear_counters();
    x_draws = 0;
    x_hash = '0;
    si_seen = chain_si;
    scan_seen = cut_scan_enable;
    default_table.build(64'h1, NUM_CHAIN, NUM_DOMAIN, 2, DEFAULT_LENGTH, 0);
    set_table(default_table);
  end

  // Clock edges; outputs change 1 ps after the edge so that no sampler races them
  always @(cut_clk) begin
    logic [NUM_DOMAIN-1:0] rising;
    logic [NUM_CHAIN-1:0] data;
    logic scan;
    logic [NUM_DOMAIN-1:0] falling;
    rising = cut_clk & ~clock_seen;
    falling = ~cut_clk & clock_seen;
    clock_seen = cut_clk;

    // Take the period from the high time of a capture pulse unless a test set it
    for (int d = 0; d < NUM_DOMAIN; d++) begin
      if (falling[d] && capture_high[d] && !period_forced[d]) begin
        period[d] = 2.0 * ($realtime - rise_time[d]);
      end
      if (rising[d]) rise_time[d] = $realtime;
    end

    if (rising != '0 && table_handle != null) begin
      if (snapshot_time != $realtime) begin
        snapshot = state;
        snapshot_time = $realtime;
      end
      data = si_at_edge();
      scan = scan_at_edge();
      for (int d = 0; d < NUM_DOMAIN; d++) begin
        if (rising[d]) begin
          capture_high[d] = !scan;
          if (scan) shift_domain(d, data);
          else capture_domain(d);
        end
      end
      so_value <= #1 outputs();
    end
  end

endmodule
