// Model-comparison tests

import tb_lbist_model_pkg::*;

// Completion codes of the interface specification
localparam int DATA_RESULT_PASS = 1;
localparam int DATA_RESULT_FAIL = 2;

// Test state
lbist_core_table data_core;
lbist_model data_model;
int data_failures;
int data_session_captures;

// Harness bindings
function automatic void data_fail(string message);
  data_failures++;
  fail(message);
endfunction

function automatic realtime data_domain_period(int domain);
  return realtime'(dom_period[domain]);
endfunction

function automatic realtime data_clk_period();
  return realtime'(clk_period);
endfunction

// Harness configuration from a model configuration
function automatic lbist_config_t data_harness_config(run_config_t cfg, word_t signature,
                                                      bit pattern_mask_en);
  lbist_config_t value;
  value.shift_len = cfg.shift_len;
  value.pattern_count = cfg.pattern_count;
  value.stop_en = cfg.stop_en;
  value.stop_pattern = cfg.stop_pattern;
  value.pulses = cfg.pulses;
  value.divider = cfg.divider;
  value.settle = cfg.settle;
  value.domain_mask = int'(cfg.domain_mask);
  value.capture_timeout = cfg.capture_timeout;
  value.seed = cfg.seed;
  value.signature = signature;
  value.pattern_mask_en = pattern_mask_en;
  value.chain_mask = '0;
  for (int c = 0; c < NUM_CHAIN; c++) value.chain_mask[c] = cfg.chain_mask[c];
  return value;
endfunction

// One tester edge; out is scan_out after it
task automatic data_edge(bit enable, channel_t data, output channel_t out);
  logic [NUM_SCAN_OUT-1:0] seen;
  u_tester.clock_edge(enable, data[NUM_SCAN_IN-1:0], seen);
  out = '0;
  for (int k = 0; k < NUM_SCAN_OUT; k++) out[k] = seen[k] === 1'b1;
  if ($isunknown(seen)) data_fail($sformatf("scan_out 0x%0h has unknown bits", seen));
endtask

// Capture time-out that covers the slowest domain with margin
function automatic int data_capture_timeout();
  realtime slowest = 0.0;
  int cycles;
  for (int d = 0; d < NUM_DOMAIN; d++) begin
    if (data_domain_period(d) > slowest) slowest = data_domain_period(d);
  end
  cycles = 16 * int'($ceil(slowest / data_clk_period())) + 16;
  return cycles < 64 ? 64 : cycles;
endfunction

// Fresh core table on the testbench core, and a model on it
task automatic data_new_core(bit [63:0] seed, int min_length, int max_length, int x_count);
  data_core = new();
  data_core.build(seed, NUM_CHAIN, NUM_DOMAIN, min_length, max_length, x_count);
  u_core.set_table(data_core);
  for (int d = 0; d < NUM_DOMAIN; d++) u_core.set_domain_period(d, data_domain_period(d));
  data_model = new(data_core, NUM_SCAN_IN, NUM_SCAN_OUT);
  $display("[%0d] core: %0d chains of %0d to %0d flops, %0d flops, %0d X sources", cycle,
           NUM_CHAIN, min_length, max_length, data_core.num_flop, x_count);
endtask

function automatic domain_vec_t data_all_domains();
  return domain_vec_t'((1 << NUM_DOMAIN) - 1);
endfunction

function automatic int data_domain_count(domain_vec_t mask);
  int count = 0;
  for (int d = 0; d < NUM_DOMAIN; d++) count += int'(mask[d]);
  return count;
endfunction

// Default run configuration on the current core
function automatic run_config_t data_default_config(bit [63:0] seed);
  run_config_t cfg;
  cfg.shift_len = data_core.longest();
  cfg.pattern_count = 3;
  cfg.stop_en = 1'b0;
  cfg.stop_pattern = 0;
  cfg.pulses = 2;
  cfg.divider = 1;
  cfg.settle = 2;
  cfg.domain_mask = data_all_domains();
  cfg.capture_timeout = data_capture_timeout();
  cfg.seed = seed == '0 ? 64'h1 : seed;
  cfg.chain_mask = '0;
  return cfg;
endfunction

function automatic string data_config_text(run_config_t cfg);
  return $sformatf(
      "L %0d P %0d%s pulses %0d D %0d S %0d domains 0x%0h seed 0x%016h mask %0d chains",
      cfg.shift_len,
      cfg.pattern_count,
      cfg.stop_en ? $sformatf(
          " stop %0d", cfg.stop_pattern
      ) : "",
      cfg.pulses,
      cfg.divider,
      cfg.settle,
      cfg.domain_mask,
      cfg.seed,
      $countones(
          cfg.chain_mask
      )
  );
endfunction

// Model signature with or without the injected faults
task automatic data_model_run(run_config_t cfg, bit with_faults, output word_t signature,
                              output word_t unknown);
  int saved[FLOP_LIMIT];
  if (!with_faults) begin
    for (int f = 0; f < data_core.num_flop; f++) saved[f] = data_core.fault[f];
    data_core.clear_faults();
  end
  data_model.lbist_run(cfg);
  signature = data_model.misr;
  unknown   = data_model.misr_unknown;
  if (!with_faults) begin
    for (int f = 0; f < data_core.num_flop; f++) data_core.fault[f] = saved[f];
  end
endtask

// Chains that show X at any compacting shift, with and without the faults
task automatic data_x_chains(run_config_t cfg, output chain_vec_t chains);
  word_t signature;
  word_t unknown;
  data_model_run(cfg, 1'b0, signature, unknown);
  chains = data_model.x_chains;
  data_model_run(cfg, 1'b1, signature, unknown);
  chains = chains | data_model.x_chains;
endtask

// One START_LBIST on the RTL through the harness
task automatic data_run_rtl(run_config_t cfg, word_t signature, output int result,
                            output word_t misr, output int captures);
  result_e result_value;
  logic [MISR_W-1:0] misr_value;
  status_t status;
  read_status(status);
  if (status.codec_scan || status.mode != MODE_IDLE) begin
    note($sformatf("before START: MODE %s, CODEC_SCAN %0b", status.mode.name(), status.codec_scan));
  end
  run_lbist(data_harness_config(cfg, signature, 1'b0), -1, result_value, misr_value);
  read_status(status);
  if (result_value == RESULT_TIMEOUT) begin
    note($sformatf(
         "time-out source %0d, OCC_READY %0b, OCC_TEST %0b, CODEC_SCAN %0b",
         status.timeout_source,
         status.occ_ready,
         status.occ_test,
         status.codec_scan
         ));
  end
  result = int'(result_value);
  misr = word_t'(misr_value);
  captures = int'(status.captures);
endtask

// Run on the RTL against the model: result, signature, captures and pulse trains
task automatic data_check_run(string label, run_config_t cfg, output bit match,
                              output bit detected);
  word_t good;
  word_t good_unknown;
  word_t faulty;
  word_t faulty_unknown;
  word_t misr;
  int result;
  int captures;
  int expected_result;
  int single_before[NUM_DOMAIN];
  int double_before[NUM_DOMAIN];
  int single_expected;
  int double_expected;

  // Predict
  data_model_run(cfg, 1'b0, good, good_unknown);
  data_model_run(cfg, 1'b1, faulty, faulty_unknown);
  match = 1'b1;
  detected = faulty != good;
  if (good_unknown != '0 || faulty_unknown != '0) begin
    data_fail($sformatf(
              "%s: model signature has unknown bits 0x%016h, a chain with X is unmasked",
              label,
              good_unknown | faulty_unknown
              ));
    match = 1'b0;
    return;
  end
  expected_result = detected ? DATA_RESULT_FAIL : DATA_RESULT_PASS;

  // Run
  u_core.settle_trains();
  for (int d = 0; d < NUM_DOMAIN; d++) begin
    single_before[d] = u_core.single_trains[d];
    double_before[d] = u_core.double_trains[d];
  end
  data_run_rtl(cfg, good, result, misr, captures);
  wait_cycles(16);
  u_core.settle_trains();

  // Compare
  if (result != expected_result) begin
    data_fail(
        $sformatf(
        "%s: result %0d, model %0d (%s)", label, result, expected_result, data_config_text(cfg)));
    match = 1'b0;
  end
  if (misr != faulty) begin
    data_fail($sformatf(
              "%s: MISR 0x%016h, model 0x%016h (%s)", label, misr, faulty, data_config_text(cfg)));
    match = 1'b0;
  end
  if (captures != data_model.captures) begin
    data_fail($sformatf("%s: CAPTURES %0d, model %0d", label, captures, data_model.captures));
    match = 1'b0;
  end
  for (int d = 0; d < NUM_DOMAIN; d++) begin
    single_expected = cfg.domain_mask[d] && cfg.pulses == 1 ? data_model.captures : 0;
    double_expected = cfg.domain_mask[d] && cfg.pulses == 2 ? data_model.captures : 0;
    if (u_core.single_trains[d] - single_before[d] != single_expected ||
        u_core.double_trains[d] - double_before[d] != double_expected) begin
      data_fail($sformatf(
                "%s: domain %0d saw %0d single and %0d at-speed double trains, model %0d and %0d",
                label,
                d,
                u_core.single_trains[d] - single_before[d],
                u_core.double_trains[d] - double_before[d],
                single_expected,
                double_expected
                ));
      match = 1'b0;
    end
  end
endtask

// Random run configuration on the current core
function automatic run_config_t data_random_config(lbist_random random);
  run_config_t cfg = data_default_config(random.next());
  int dividers[4] = '{1, 2, 4, 8};
  cfg.pattern_count = random.range(1, 4);
  cfg.stop_en = random.chance(25) && cfg.pattern_count > 1;
  cfg.stop_pattern = cfg.stop_en ? random.below(cfg.pattern_count) : 0;
  cfg.pulses = random.range(1, 2);
  cfg.divider = dividers[random.below(4)];
  cfg.settle = random.range(0, 4);
  do
  cfg.domain_mask = domain_vec_t'(random.next()) & data_all_domains();
  while (cfg.domain_mask == '0);
  if (random.chance(40)) begin
    for (int c = 0; c < NUM_CHAIN; c++) cfg.chain_mask[c] = random.chance(10);
  end
  return cfg;
endfunction

// Random fault on the core; returns the flop, or -1 for none
task automatic data_random_fault(lbist_random random, int stuck_percent, int transition_percent,
                                 output int flop);
  int pick = random.below(100);
  int kind;
  flop = -1;
  if (pick < stuck_percent) kind = random.coin() ? FAULT_STUCK_1 : FAULT_STUCK_0;
  else if (pick < stuck_percent + transition_percent)
    kind = random.coin() ? FAULT_SLOW_RISE : FAULT_SLOW_FALL;
  else return;
  do flop = random.below(data_core.num_flop); while (data_core.x_source[flop]);
  u_core.set_fault(flop, kind);
endtask

// Model against values computed from the specification's equations
task automatic test_lbist_model_check();
  word_t state;
  word_t misr;
  word_t data;
  word_t hash;
  bit [CHAIN_LIMIT-1:0] outputs;
  lbist_core_table cube_core = new();
  lbist_model cube_model;
  lbist_encoder encoder;
  care_bit_t cube[$];
  channel_t out;
  channel_t unknown;
  int encoded = 0;

  // PRPG steps
  state = 64'h0123_4567_89AB_CDEF;
  if (prpg_next(state) != 64'h0246_8ACF_1357_9BDE) data_fail("PRPG step from 0x0123456789abcdef");
  for (int n = 0; n < 1000; n++) state = prpg_next(state);
  if (state != 64'hBE25_45B5_EEB1_2031)
    data_fail($sformatf("PRPG after 1000 steps 0x%016h", state));

  // MISR fed with the PRPG sequence of seed 1
  misr = '0;
  data = 64'h1;
  for (int n = 0; n < 1000; n++) begin
    misr = misr_next(misr, data);
    data = prpg_next(data);
  end
  if (misr != 64'h7603_A645_3032_B2B4) data_fail($sformatf("MISR after 1000 steps 0x%016h", misr));

  // Phase shifter over all 256 chains, folded into a MISR
  hash  = '0;
  state = 64'h0123_4567_89AB_CDEF;
  for (int n = 0; n < 100; n++) begin
    for (int c = 0; c < CHAIN_LIMIT; c++) outputs[c] = phase_shift(state, c);
    for (int w = 0; w < 4; w++) hash = misr_next(hash, outputs[64*w+:64]);
    state = prpg_next(state);
  end
  if (hash != 64'h8286_673C_6B85_E021) data_fail($sformatf("phase-shifter hash 0x%016h", hash));
  $display("[%0d] PRPG, MISR and phase shifter checked", cycle);

  // Encoded cubes load in the model
  cube_core.build(64'h5EED, NUM_CHAIN, NUM_DOMAIN, 8, 24, 0);
  cube_model = new(cube_core, NUM_SCAN_IN, NUM_SCAN_OUT);
  cube_model.enter_session(SESSION_COMPRESSION, 24, 1'b0, '0);
  encoder = new(cube_core, NUM_SCAN_IN, 24);
  for (int n = 0; n < 50; n++) begin
    random_cube(cube_core, 20, 64'(n + 1), cube);
    if (encoder.encode(cube, 64'(n + 100))) begin
      encoded++;
      foreach (encoder.data[e]) cube_model.tester_edge(1'b1, encoder.data[e], out, unknown);
      foreach (cube[i]) begin
        if (cube_model.value(cube[i].chain, cube[i].position) != tri_t'(cube[i].value)) begin
          data_fail(
              $sformatf(
              "model load of cube %0d misses chain %0d flop %0d", n, cube[i].chain, cube[i].position
              ));
        end
      end
    end
  end
  $display("[%0d] model: %0d of 50 cubes encoded and loaded", cycle, encoded);
endtask

// Fault-free runs over every divider and both pulse counts
task automatic test_lbist_run_basic();
  run_config_t cfg;
  bit match;
  bit detected;
  int dividers[4] = '{1, 2, 4, 8};
  lbist_random random = new(64'(test_seed));

  for (int table_index = 0; table_index < 2; table_index++) begin
    data_new_core(random.next(), 2 + table_index, 6 + 3 * table_index, 0);
    foreach (dividers[i]) begin
      for (int pulses = 1; pulses <= 2; pulses++) begin
        cfg = data_default_config(random.next());
        cfg.divider = dividers[i];
        cfg.pulses = pulses;
        cfg.settle = random.range(0, 3);
        cfg.pattern_count = random.range(2, 4);
        if (table_index == 1) begin
          for (int c = 0; c < NUM_CHAIN; c++) cfg.chain_mask[c] = random.chance(15);
        end
        data_check_run($sformatf("run D %0d pulses %0d", cfg.divider, pulses), cfg, match,
                       detected);
        if (detected) data_fail("fault-free run predicted to fail");
        $display("[%0d] %s: %s", cycle, data_config_text(cfg), match ? "match" : "MISMATCH");
      end
    end
  end

  // One domain alone, and a stop pattern
  cfg = data_default_config(random.next());
  cfg.domain_mask = domain_vec_t'(1 << (NUM_DOMAIN - 1));
  data_check_run("last domain alone", cfg, match, detected);
  cfg = data_default_config(random.next());
  cfg.pattern_count = 4;
  cfg.stop_en = 1'b1;
  cfg.stop_pattern = 1;
  data_check_run("stop pattern 1", cfg, match, detected);
  $display("[%0d] %s: %s", cycle, data_config_text(cfg), match ? "match" : "MISMATCH");
endtask

// Faulty runs: stuck-at and transition faults, one and two pulses, every divider
task automatic test_lbist_run_faults();
  run_config_t cfg;
  bit match;
  bit detected;
  int dividers[4] = '{1, 2, 4, 8};
  int kinds[4] = '{FAULT_STUCK_0, FAULT_STUCK_1, FAULT_SLOW_RISE, FAULT_SLOW_FALL};
  int runs = 0;
  int detections = 0;
  int flop;
  lbist_random random = new(64'(test_seed) + 64'h100);

  data_new_core(random.next(), 3, 8, 0);
  foreach (kinds[k]) begin
    foreach (dividers[i]) begin
      cfg = data_default_config(random.next());
      cfg.divider = dividers[i];
      cfg.pulses = 1 + i % 2;
      cfg.pattern_count = random.range(2, 4);
      flop = random.below(data_core.num_flop);
      u_core.set_fault(flop, kinds[k]);
      data_check_run(data_core.fault_text(flop), cfg, match, detected);
      $display("[%0d] %s, %s: %s, %s", cycle, data_core.fault_text(flop), data_config_text(cfg),
               detected ? "detected" : "not detected", match ? "match" : "MISMATCH");
      u_core.clear_faults();
      runs++;
      detections += int'(detected);
    end
  end
  $display("[%0d] faulty runs: %0d runs, %0d detected by the model", cycle, runs, detections);
  if (detections == 0) data_fail("no injected fault was detected, the test shows nothing");
endtask

// First failing pattern found by halving the stop pattern
task automatic test_lbist_stop_pattern();
  run_config_t cfg;
  word_t good[$];
  word_t faulty[$];
  word_t misr;
  word_t unknown;
  int first_fail = -1;
  int low;
  int high;
  int middle;
  int result;
  int captures;
  int flop;
  int tries = 0;
  lbist_random random = new(64'(test_seed) + 64'h200);

  data_new_core(random.next(), 3, 7, 0);
  cfg = data_default_config(random.next());
  cfg.pattern_count = 12;

  // Find a stuck-at fault that fails only from a later pattern on
  while (first_fail < 2 && tries < 200) begin
    u_core.clear_faults();
    flop = random.below(data_core.num_flop);
    u_core.set_fault(flop, random.coin() ? FAULT_STUCK_1 : FAULT_STUCK_0);
    data_model_run(cfg, 1'b0, misr, unknown);
    good = data_model.pattern_signature;
    data_model_run(cfg, 1'b1, misr, unknown);
    faulty = data_model.pattern_signature;
    first_fail = -1;
    foreach (good[k]) if (first_fail < 0 && good[k] != faulty[k]) first_fail = k;
    tries++;
  end
  if (first_fail < 2) begin
    data_fail("no fault with a late first failing pattern found");
    return;
  end
  $display("[%0d] %s: model's first failing pattern %0d", cycle, data_core.fault_text(flop),
           first_fail);

  // Halve: a run stopped at K passes against the good signature of K when K is before the fail
  low  = 0;
  high = cfg.pattern_count - 1;
  while (low < high) begin
    middle = (low + high) / 2;
    cfg.stop_en = 1'b1;
    cfg.stop_pattern = middle;
    data_run_rtl(cfg, good[middle], result, misr, captures);
    if (misr != faulty[middle]) begin
      data_fail($sformatf("stop %0d: MISR 0x%016h, model 0x%016h", middle, misr, faulty[middle]));
    end
    if (captures != middle + 1) data_fail($sformatf("stop %0d: CAPTURES %0d", middle, captures));
    if (result != (middle < first_fail ? DATA_RESULT_PASS : DATA_RESULT_FAIL)) begin
      data_fail($sformatf("stop %0d: result %0d", middle, result));
    end
    $display("[%0d] stop %0d: result %0d", cycle, middle, result);
    if (result == DATA_RESULT_PASS) low = middle + 1;
    else high = middle;
  end
  if (low != first_fail)
    data_fail($sformatf("halving found pattern %0d, model %0d", low, first_fail));
  else $display("[%0d] halving found the first failing pattern %0d", cycle, low);
  u_core.clear_faults();
endtask

// At least 500 runs over faults and configurations
task automatic test_lbist_campaign();
  localparam int GROUPS = 25;
  localparam int RUNS_PER_GROUP = 21;
  run_config_t cfg;
  chain_vec_t x_chains;
  bit match;
  bit detected;
  int runs = 0;
  int matched = 0;
  int detections = 0;
  int faulty_runs = 0;
  int flop;
  int x_count;
  lbist_random random = new(64'(test_seed) + 64'h300);

  for (int group = 0; group < GROUPS; group++) begin
    x_count = group % 5 == 4 ? 3 : 0;
    data_new_core(random.next(), random.range(1, 4), random.range(4, 9), x_count);
    for (int n = 0; n < RUNS_PER_GROUP; n++) begin
      cfg = data_random_config(random);
      data_random_fault(random, 40, 40, flop);
      if (x_count > 0) begin
        data_x_chains(cfg, x_chains);
        cfg.chain_mask = cfg.chain_mask | x_chains;
      end
      data_check_run($sformatf("campaign run %0d", runs), cfg, match, detected);
      runs++;
      matched += int'(match);
      faulty_runs += int'(flop >= 0);
      detections += int'(detected);
      u_core.clear_faults();
    end
    $display("[%0d] campaign: %0d runs, %0d match, %0d with a fault, %0d detected", cycle, runs,
             matched, faulty_runs, detections);
  end
  $display("lbist campaign: %0d runs, %0d match", runs, matched);
  if (runs < 500) data_fail($sformatf("campaign ran %0d runs, fewer than 500", runs));
endtask

// X sources in masked chains: the model's signature under two fills
task automatic test_lbist_x_mask();
  run_config_t cfg;
  chain_vec_t x_chains;
  word_t signature;
  word_t unknown;
  word_t misr[2];
  bit [63:0] x_hash[2];
  int x_draws[2];
  int result;
  int captures;
  lbist_random random = new(64'(test_seed) + 64'h400);

  data_new_core(random.next(), 3, 8, 4);
  for (int run = 0; run < 2; run++) begin
    cfg = data_default_config(random.next());
    cfg.pulses = 1 + run;
    cfg.pattern_count = 4;

    // Mask what the model sees carrying X, and nothing is left unknown
    data_x_chains(cfg, x_chains);
    cfg.chain_mask = x_chains;
    data_model_run(cfg, 1'b1, signature, unknown);
    $display("[%0d] %0d X chains masked of %0d, %0d chains hold a source", cycle,
             $countones(x_chains), NUM_CHAIN, $countones(data_core.x_chains()));
    if (unknown != '0) data_fail("model signature unknown with the X chains masked");
    if ($countones(x_chains) == 0) data_fail("no chain carries X, the test shows nothing");

    // Two fills
    for (int fill = 0; fill < 2; fill++) begin
      u_core.set_fill_seed(random.next());
      data_run_rtl(cfg, signature, result, misr[fill], captures);
      x_hash[fill]  = u_core.x_hash;
      x_draws[fill] = u_core.x_draws;
      $display("[%0d] pulses %0d fill %0d: %0d X values drawn, MISR 0x%016h, result %0d", cycle,
               cfg.pulses, fill, x_draws[fill], misr[fill], result);
      if (misr[fill] != signature) begin
        data_fail($sformatf("fill %0d: MISR 0x%016h, model 0x%016h", fill, misr[fill], signature));
      end
      if (result != DATA_RESULT_PASS) data_fail($sformatf("fill %0d: result %0d", fill, result));
    end
    if (x_draws[0] == 0 || x_hash[0] == x_hash[1])
      data_fail("the two fills gave the same X values");
  end
endtask

// Transition faults: detected with two pulses, never with one
task automatic test_lbist_transition_pulses();
  run_config_t cfg;
  bit match;
  bit detected;
  word_t good;
  word_t faulty;
  word_t unknown;
  int chosen = 0;
  int tries = 0;
  int flop;
  int kind;
  lbist_random random = new(64'(test_seed) + 64'h500);

  data_new_core(random.next(), 3, 8, 0);
  cfg = data_default_config(random.next());
  cfg.pattern_count = 4;
  while (chosen < 4 && tries < 400) begin
    flop = random.below(data_core.num_flop);
    kind = random.coin() ? FAULT_SLOW_RISE : FAULT_SLOW_FALL;
    tries++;

    // Keep faults that the model detects with two pulses
    u_core.clear_faults();
    u_core.set_fault(flop, kind);
    cfg.pulses = 2;
    data_model_run(cfg, 1'b0, good, unknown);
    data_model_run(cfg, 1'b1, faulty, unknown);
    if (good == faulty) continue;
    chosen++;

    for (int pulses = 2; pulses >= 1; pulses--) begin
      cfg.pulses  = pulses;
      cfg.divider = pulses == 2 ? 2 : 1;
      data_check_run($sformatf("%s, %0d pulses", data_core.fault_text(flop), pulses), cfg, match,
                     detected);
      $display("[%0d] %s, %0d pulses: %s, %s", cycle, data_core.fault_text(flop), pulses,
               detected ? "detected" : "not detected", match ? "match" : "MISMATCH");
      if (detected != (pulses == 2)) begin
        data_fail($sformatf(
                  "model: %s %s with %0d pulses",
                  data_core.fault_text(
                      flop
                  ),
                  detected ? "detected" : "not detected",
                  pulses
                  ));
      end
    end
  end
  u_core.clear_faults();
  if (chosen < 4)
    data_fail($sformatf("only %0d transition faults detectable in %0d tries", chosen, tries));
endtask

// Tester session entry with the run's capture settings
task automatic data_enter_session(bit bypass, run_config_t cfg, bit pattern_mask_en);
  result_e result;
  configure(data_harness_config(cfg, '0, pattern_mask_en));
  enter_tester(bypass, int'(RESULT_PASS), result);
  data_session_captures = 0;
  data_model.enter_session(bypass ? SESSION_BYPASS : SESSION_COMPRESSION, cfg.shift_len,
                           pattern_mask_en, cfg.chain_mask);
endtask

task automatic data_exit_session();
  result_e result;
  exit_tester(int'(RESULT_PASS), result);
  data_model.session = SESSION_NONE;

  // Outside the tester modes scan_out is low
  wait_cycles(4);
  if (scan_out !== '0) data_fail($sformatf("scan_out 0x%0h after the session ended", scan_out));
endtask

// Random chain contents, in the core and the model alike
task automatic data_fill_chains(lbist_random random);
  bit [63:0] bits;
  for (int c = 0; c < NUM_CHAIN; c++) begin
    bits = random.next();
    u_core.write_chain(c, bits);
    for (int k = 0; k < data_core.chain_length[c]; k++) data_model.set_value(c, k, tri_t'(bits[k]));
  end
endtask

// Drive edges and compare scan_out after each with the model
task automatic data_drive(string label, channel_t data[$], output int mismatches,
                          output int compared);
  channel_t out;
  channel_t expected;
  channel_t unknown;
  channel_t used = channel_t'((1 << NUM_SCAN_OUT) - 1);
  int part;
  string parts[3] = '{"preamble", "initialization", "chain shift"};
  mismatches = 0;
  compared   = 0;
  foreach (data[e]) begin
    part = data_model.part_of(data_model.phase_edge);
    data_edge(1'b1, data[e], out);
    data_model.tester_edge(1'b1, data[e], expected, unknown);
    compared += $countones(used & ~unknown);
    if (((out ^ expected) & used & ~unknown) != '0) begin
      mismatches++;
      if (mismatches <= 4) begin
        data_fail($sformatf(
                  "%s edge %0d (%s): scan_out 0x%0h, model 0x%0h, unknown 0x%0h",
                  label,
                  e,
                  data_model.session == SESSION_BYPASS ? "bypass" : parts[part],
                  out,
                  expected,
                  unknown
                  ));
      end
    end
  end
endtask

// Chain contents in the core against the model
task automatic data_check_chains(string label, output int mismatches);
  bit [63:0] bits;
  tri_t expected;
  mismatches = 0;
  for (int c = 0; c < NUM_CHAIN; c++) begin
    u_core.read_chain(c, bits);
    for (int k = 0; k < data_core.chain_length[c]; k++) begin
      expected = data_model.value(c, k);
      if (expected != TX && expected != tri_t'(bits[k])) begin
        mismatches++;
        if (mismatches <= 4) begin
          data_fail(
              $sformatf(
              "%s: chain %0d flop %0d holds %0d, model %s", label, c, k, bits[k], tri_text(expected)
              ));
        end
      end
    end
  end
endtask

// Tester capture: scan_en low for the stated bound, then the model's capture
task automatic data_tester_capture(run_config_t cfg);
  status_t status;
  tester_capture(1'b0);
  data_model.capture(cfg.domain_mask, cfg.pulses);

  // CAPTURES counts the captures of the session
  data_session_captures++;
  read_status(status);
  if (int'(status.captures) != data_session_captures) begin
    data_fail($sformatf(
              "CAPTURES %0d after tester capture %0d", status.captures, data_session_captures));
  end
endtask

// Preamble bits for a per-pattern mask
function automatic void data_preamble(chain_vec_t mask, ref channel_t data[$]);
  channel_t word;
  for (int c = 0; c < preamble_length(NUM_CHAIN, NUM_SCAN_IN); c++) begin
    word = '0;
    for (int k = 0; k < NUM_SCAN_IN; k++) begin
      if (c * NUM_SCAN_IN + k < NUM_CHAIN) word[k] = mask[c*NUM_SCAN_IN+k];
    end
    data.push_back(word);
  end
endfunction

// Chains whose contents hold X in the model now
function automatic chain_vec_t data_unknown_chains();
  chain_vec_t chains = '0;
  for (int c = 0; c < NUM_CHAIN; c++) chains[c] = !data_model.chain_known(c);
  return chains;
endfunction

// Compression patterns from random channel data
task automatic test_compression_random();
  run_config_t cfg;
  channel_t data[$];
  chain_vec_t mask;
  int mismatches;
  int compared;
  int total_compared = 0;
  int chain_errors;
  int patterns = 5;
  lbist_random random = new(64'(test_seed) + 64'h600);

  data_new_core(random.next(), 4, 12, 3);
  for (int pass = 0; pass < 2; pass++) begin
    bit mask_en = pass == 0;
    cfg = data_default_config(random.next());
    cfg.pulses = 2 - pass;
    for (int c = 0; c < NUM_CHAIN; c++) cfg.chain_mask[c] = random.chance(10);
    if (!mask_en) cfg.chain_mask = cfg.chain_mask | data_core.x_chains();
    data_enter_session(1'b0, cfg, mask_en);
    data_fill_chains(random);

    for (int pattern = 0; pattern <= patterns; pattern++) begin
      data.delete();

      // Mask the chains that hold X now, plus a few at random
      if (mask_en) begin
        mask = data_unknown_chains();
        for (int c = 0; c < NUM_CHAIN; c++) if (random.chance(15)) mask[c] = 1'b1;
        data_preamble(mask, data);
      end
      for (int e = 0; e < init_length(NUM_SCAN_IN) + cfg.shift_len; e++) begin
        data.push_back(random.channels());
      end
      data_drive($sformatf("session %0d pattern %0d", pass, pattern), data, mismatches, compared);
      total_compared += compared;
      data_check_chains($sformatf("session %0d pattern %0d load", pass, pattern), chain_errors);
      $display("[%0d] session %0d pattern %0d: %0d edges, %0d scan_out bits compared, %0d %s",
               cycle, pass, pattern, data.size(), compared, mismatches + chain_errors,
               mismatches + chain_errors == 0 ? "mismatches" : "MISMATCHES");
      if (pattern < patterns) data_tester_capture(cfg);
    end
    data_exit_session();
  end
  if (total_compared == 0) data_fail("no scan_out bit compared");
endtask

// Encoded cubes: the share that encodes, and every care bit loaded through the RTL
task automatic test_compression_encoded();
  localparam int CUBES = 200;
  localparam int CARE_PER_MILLE = 20;
  run_config_t cfg;
  lbist_encoder encoder;
  care_bit_t cube[$];
  channel_t data[$];
  chain_vec_t mask;
  bit [63:0] bits;
  int encoded = 0;
  int care_checked = 0;
  int care_errors = 0;
  int mismatches;
  int compared;
  int chain_errors;
  real share;
  lbist_random random = new(64'(test_seed) + 64'h700);

  data_new_core(random.next(), 16, 32, 0);
  cfg = data_default_config(random.next());
  data_enter_session(1'b0, cfg, 1'b1);
  data_fill_chains(random);
  encoder = new(data_core, NUM_SCAN_IN, cfg.shift_len);
  $display("[%0d] encoder: %0d channel bits per phase", cycle, encoder.variables);

  for (int n = 0; n < CUBES; n++) begin
    random_cube(data_core, CARE_PER_MILLE, random.next(), cube);
    if (!encoder.encode(cube, random.next())) begin
      $display("[%0d] cube %0d of %0d care bits is unsolvable (rank %0d)", cycle, n, cube.size(),
               encoder.rank);
      continue;
    end
    encoded++;

    // Load through the RTL with a random per-pattern mask
    data.delete();
    for (int c = 0; c < NUM_CHAIN; c++) mask[c] = random.chance(10);
    data_preamble(mask, data);
    foreach (encoder.data[e]) data.push_back(encoder.data[e]);
    data_drive($sformatf("cube %0d", n), data, mismatches, compared);
    data_check_chains($sformatf("cube %0d load", n), chain_errors);

    // Every care bit as read from the core
    foreach (cube[i]) begin
      u_core.read_chain(cube[i].chain, bits);
      care_checked++;
      if (bits[cube[i].position] != cube[i].value) begin
        care_errors++;
        if (care_errors <= 4) begin
          data_fail($sformatf(
                    "cube %0d: chain %0d flop %0d loaded %0d, care bit %0d",
                    n,
                    cube[i].chain,
                    cube[i].position,
                    bits[cube[i].position],
                    cube[i].value
                    ));
        end
      end
    end
    if (n % 10 == 9) data_tester_capture(cfg);
    if (n % 50 == 49) begin
      $display("[%0d] cubes %0d: %0d encoded, %0d care bits checked, %0d wrong", cycle, n + 1,
               encoded, care_checked, care_errors);
    end
  end
  data_exit_session();

  share = 100.0 * real'(encoded) / real'(CUBES);
  $display("encoder: %0d of %0d cubes encoded (%0.1f%%)", encoded, CUBES, share);
  $display("encoder: %0d care bits loaded through the RTL, %0d wrong", care_checked, care_errors);

  // The 98% target is stated for the default build
  if (NUM_CHAIN == 64 && NUM_SCAN_IN == 4 && share < 98.0) begin
    data_fail($sformatf("encoded share %0.1f%% is below 98%%", share));
  end
endtask

// Bypass paths: data through, unused outputs low
task automatic test_bypass_data();
  run_config_t cfg;
  channel_t data[$];
  int paths = path_count(NUM_CHAIN, NUM_SCAN_IN, NUM_SCAN_OUT);
  int longest_path = 0;
  int length;
  int mismatches;
  int compared;
  int chain_errors;
  lbist_random random = new(64'(test_seed) + 64'h800);

  data_new_core(random.next(), 2, 8, 0);
  for (int p = 0; p < paths; p++) begin
    length = 0;
    for (int c = p; c < NUM_CHAIN; c += paths) length += data_core.chain_length[c];
    if (length > longest_path) longest_path = length;
  end
  $display("[%0d] bypass: %0d paths, longest %0d flops", cycle, paths, longest_path);

  // A static mask is set to show that bypass ignores it
  cfg = data_default_config(random.next());
  for (int c = 0; c < NUM_CHAIN; c++) cfg.chain_mask[c] = random.chance(30);
  data_enter_session(1'b1, cfg, 1'b0);
  data_fill_chains(random);

  for (int pass = 0; pass < 3; pass++) begin
    data.delete();
    for (int e = 0; e < longest_path + 2; e++) data.push_back(random.channels());
    data_drive($sformatf("bypass pass %0d", pass), data, mismatches, compared);
    data_check_chains($sformatf("bypass pass %0d load", pass), chain_errors);
    $display("[%0d] bypass pass %0d: %0d edges, %0d scan_out bits compared, %0d mismatches", cycle,
             pass, data.size(), compared, mismatches + chain_errors);
    if (pass < 2) data_tester_capture(cfg);
  end
  data_exit_session();
endtask

task automatic run_data_test(input string name, output bit found);
  found = 1'b1;
  data_failures = 0;
  case (name)
    "lbist_model_check", "lbist_run_basic", "lbist_run_faults", "lbist_stop_pattern",
        "lbist_campaign", "lbist_x_mask", "lbist_transition_pulses", "compression_random",
        "compression_encoded", "bypass_data":
    reset_dut();
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  case (name)
    "lbist_model_check": test_lbist_model_check();
    "lbist_run_basic": test_lbist_run_basic();
    "lbist_run_faults": test_lbist_run_faults();
    "lbist_stop_pattern": test_lbist_stop_pattern();
    "lbist_campaign": test_lbist_campaign();
    "lbist_x_mask": test_lbist_x_mask();
    "lbist_transition_pulses": test_lbist_transition_pulses();
    "compression_random": test_compression_random();
    "compression_encoded": test_compression_encoded();
    "bypass_data": test_bypass_data();
    default: found = 1'b0;
  endcase
endtask
