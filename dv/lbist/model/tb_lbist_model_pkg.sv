// Logic BIST reference model

package tb_lbist_model_pkg;

  // Sizes
  localparam int PRPG_BITS = 64;
  localparam int MISR_BITS = 64;
  localparam int CHAIN_LIMIT = 256;
  localparam int CHANNEL_LIMIT = 16;
  localparam int DOMAIN_LIMIT = 8;
  localparam int LENGTH_LIMIT = 64;
  localparam int FLOP_LIMIT = CHAIN_LIMIT * LENGTH_LIMIT;
  localparam int ENCODE_VARS = 2048;

  typedef bit [PRPG_BITS-1:0] word_t;
  typedef bit [CHANNEL_LIMIT-1:0] channel_t;
  typedef bit [CHAIN_LIMIT-1:0] chain_vec_t;
  typedef bit [DOMAIN_LIMIT-1:0] domain_vec_t;
  typedef bit [ENCODE_VARS-1:0] form_t;

  // Three-valued flop values
  typedef bit [1:0] tri_t;
  localparam tri_t T0 = 2'd0;
  localparam tri_t T1 = 2'd1;
  localparam tri_t TX = 2'd2;

  // Fault kinds at the functional input of a flop
  localparam int FAULT_NONE = 0;
  localparam int FAULT_STUCK_0 = 1;
  localparam int FAULT_STUCK_1 = 2;
  localparam int FAULT_SLOW_RISE = 3;
  localparam int FAULT_SLOW_FALL = 4;

  // Tester session kinds
  localparam int SESSION_NONE = 0;
  localparam int SESSION_COMPRESSION = 1;
  localparam int SESSION_BYPASS = 2;

  // Phase-shifter taps, three PRPG bits per chain
  localparam int PS_TAPS[CHAIN_LIMIT][3] = '{
      '{45, 52, 54},
      '{15, 44, 57},
      '{11, 14, 42},
      '{3, 21, 61},
      '{30, 31, 63},
      '{15, 53, 56},
      '{25, 45, 47},
      '{26, 30, 61},
      '{19, 36, 63},
      '{45, 55, 61},
      '{26, 44, 53},
      '{18, 45, 54},
      '{9, 32, 51},
      '{2, 30, 57},
      '{18, 44, 59},
      '{13, 53, 57},
      '{25, 31, 44},
      '{16, 18, 38},
      '{38, 47, 57},
      '{6, 8, 35},
      '{5, 23, 51},
      '{1, 37, 62},
      '{14, 29, 41},
      '{28, 41, 50},
      '{0, 15, 35},
      '{12, 30, 48},
      '{33, 42, 47},
      '{38, 53, 58},
      '{4, 53, 54},
      '{12, 18, 63},
      '{18, 26, 28},
      '{50, 59, 63},
      '{11, 46, 55},
      '{7, 20, 21},
      '{13, 25, 47},
      '{16, 23, 43},
      '{3, 29, 34},
      '{11, 20, 62},
      '{13, 25, 58},
      '{17, 33, 60},
      '{18, 41, 42},
      '{13, 36, 63},
      '{35, 38, 42},
      '{23, 55, 63},
      '{2, 21, 36},
      '{17, 53, 62},
      '{18, 28, 62},
      '{4, 15, 38},
      '{5, 9, 33},
      '{7, 52, 63},
      '{39, 50, 59},
      '{11, 38, 57},
      '{3, 49, 58},
      '{0, 55, 58},
      '{18, 59, 61},
      '{7, 25, 35},
      '{4, 8, 45},
      '{29, 46, 48},
      '{4, 40, 50},
      '{23, 45, 56},
      '{14, 18, 21},
      '{27, 28, 33},
      '{21, 38, 55},
      '{21, 57, 61},
      '{10, 37, 60},
      '{3, 36, 61},
      '{33, 41, 49},
      '{6, 55, 61},
      '{32, 43, 47},
      '{15, 17, 57},
      '{19, 27, 53},
      '{4, 33, 51},
      '{3, 32, 54},
      '{25, 46, 50},
      '{11, 51, 59},
      '{2, 5, 12},
      '{15, 39, 54},
      '{6, 16, 60},
      '{6, 25, 44},
      '{21, 27, 53},
      '{17, 20, 39},
      '{43, 45, 55},
      '{0, 19, 23},
      '{11, 24, 60},
      '{6, 23, 43},
      '{17, 47, 63},
      '{14, 32, 60},
      '{17, 21, 50},
      '{22, 34, 37},
      '{0, 10, 59},
      '{0, 45, 50},
      '{33, 50, 53},
      '{11, 31, 36},
      '{3, 14, 49},
      '{8, 23, 51},
      '{17, 21, 39},
      '{44, 56, 62},
      '{11, 18, 43},
      '{6, 7, 39},
      '{16, 34, 42},
      '{18, 32, 45},
      '{32, 44, 59},
      '{10, 27, 58},
      '{5, 36, 44},
      '{9, 36, 51},
      '{4, 23, 37},
      '{25, 33, 49},
      '{18, 34, 48},
      '{0, 32, 45},
      '{22, 28, 35},
      '{8, 19, 48},
      '{11, 19, 24},
      '{16, 28, 33},
      '{5, 36, 58},
      '{4, 5, 49},
      '{30, 33, 54},
      '{12, 34, 61},
      '{28, 40, 52},
      '{11, 23, 43},
      '{4, 46, 51},
      '{15, 20, 57},
      '{12, 23, 29},
      '{3, 38, 62},
      '{19, 56, 61},
      '{25, 30, 41},
      '{8, 12, 54},
      '{11, 39, 62},
      '{7, 12, 60},
      '{3, 42, 50},
      '{19, 37, 50},
      '{10, 22, 63},
      '{3, 12, 20},
      '{0, 50, 53},
      '{37, 45, 49},
      '{20, 26, 51},
      '{10, 25, 48},
      '{3, 21, 58},
      '{34, 47, 62},
      '{1, 41, 62},
      '{9, 24, 57},
      '{2, 16, 19},
      '{20, 42, 54},
      '{4, 7, 36},
      '{5, 47, 61},
      '{39, 51, 59},
      '{28, 39, 62},
      '{42, 53, 62},
      '{31, 40, 59},
      '{0, 9, 52},
      '{25, 32, 59},
      '{12, 23, 60},
      '{14, 18, 22},
      '{9, 42, 52},
      '{22, 36, 43},
      '{44, 49, 60},
      '{13, 33, 35},
      '{21, 38, 43},
      '{3, 9, 58},
      '{19, 20, 56},
      '{8, 12, 22},
      '{0, 56, 60},
      '{0, 5, 53},
      '{0, 9, 15},
      '{33, 48, 57},
      '{8, 22, 48},
      '{12, 24, 50},
      '{27, 43, 63},
      '{16, 53, 55},
      '{39, 49, 53},
      '{29, 31, 36},
      '{26, 55, 57},
      '{21, 22, 59},
      '{12, 53, 54},
      '{39, 43, 59},
      '{16, 34, 51},
      '{28, 29, 45},
      '{32, 40, 52},
      '{9, 12, 55},
      '{7, 20, 50},
      '{7, 30, 37},
      '{14, 26, 55},
      '{6, 26, 32},
      '{16, 48, 62},
      '{18, 53, 62},
      '{36, 48, 61},
      '{6, 9, 19},
      '{13, 20, 53},
      '{12, 33, 35},
      '{11, 12, 42},
      '{3, 7, 10},
      '{16, 45, 51},
      '{5, 39, 49},
      '{31, 53, 60},
      '{16, 36, 52},
      '{11, 47, 53},
      '{10, 32, 61},
      '{2, 36, 59},
      '{6, 8, 32},
      '{27, 45, 50},
      '{34, 51, 56},
      '{44, 47, 54},
      '{38, 45, 52},
      '{34, 35, 60},
      '{12, 27, 58},
      '{5, 35, 63},
      '{30, 57, 61},
      '{2, 40, 49},
      '{25, 38, 48},
      '{1, 50, 59},
      '{1, 29, 48},
      '{13, 17, 52},
      '{30, 36, 54},
      '{14, 16, 19},
      '{9, 54, 55},
      '{10, 16, 53},
      '{0, 26, 55},
      '{14, 21, 33},
      '{6, 35, 40},
      '{22, 35, 39},
      '{35, 37, 42},
      '{18, 42, 63},
      '{1, 28, 46},
      '{9, 31, 47},
      '{8, 15, 35},
      '{51, 57, 61},
      '{4, 28, 52},
      '{17, 32, 43},
      '{41, 47, 55},
      '{34, 38, 52},
      '{23, 33, 43},
      '{6, 21, 55},
      '{9, 21, 53},
      '{31, 51, 54},
      '{35, 40, 56},
      '{27, 28, 52},
      '{12, 27, 61},
      '{1, 56, 57},
      '{5, 10, 39},
      '{8, 35, 52},
      '{21, 32, 37},
      '{8, 35, 63},
      '{17, 33, 56},
      '{5, 50, 63},
      '{1, 12, 17},
      '{16, 47, 58},
      '{17, 22, 54},
      '{1, 38, 41},
      '{11, 13, 58},
      '{10, 35, 49},
      '{15, 25, 41},
      '{26, 43, 44},
      '{5, 47, 60},
      '{5, 6, 19},
      '{0, 14, 61},
      '{14, 16, 60},
      '{11, 40, 54}
  };

  // Derived lengths
  function automatic int init_length(int num_scan_in);
    return (PRPG_BITS + num_scan_in - 1) / num_scan_in;
  endfunction

  function automatic int preamble_length(int num_chain, int num_scan_in);
    return (num_chain + num_scan_in - 1) / num_scan_in;
  endfunction

  function automatic int path_count(int num_chain, int num_scan_in, int num_scan_out);
    int paths;
    paths = num_scan_in < num_scan_out ? num_scan_in : num_scan_out;
    return paths < num_chain ? paths : num_chain;
  endfunction

  // One PRPG step: x^64 + x^61 + x^34 + x^9 + 1, Galois form
  function automatic word_t prpg_next(word_t state);
    word_t next;
    next[0] = state[63];
    for (int b = 1; b < PRPG_BITS; b++) next[b] = state[b-1];
    next[9]  = next[9] ^ state[63];
    next[34] = next[34] ^ state[63];
    next[61] = next[61] ^ state[63];
    return next;
  endfunction

  // One MISR step: x^64 + x^4 + x^3 + x + 1, Galois form
  function automatic word_t misr_next(word_t state, word_t data);
    word_t next;
    next[0] = state[63] ^ data[0];
    for (int b = 1; b < MISR_BITS; b++) next[b] = state[b-1] ^ data[b];
    next[1] = next[1] ^ state[63];
    next[3] = next[3] ^ state[63];
    next[4] = next[4] ^ state[63];
    return next;
  endfunction

  // Unknown bits after one MISR step
  function automatic word_t misr_next_unknown(word_t unknown, word_t data_unknown);
    word_t next;
    next[0] = unknown[63] | data_unknown[0];
    for (int b = 1; b < MISR_BITS; b++) next[b] = unknown[b-1] | data_unknown[b];
    next[1] = next[1] | unknown[63];
    next[3] = next[3] | unknown[63];
    next[4] = next[4] | unknown[63];
    return next;
  endfunction

  // Phase-shifter output of one chain
  function automatic bit phase_shift(word_t state, int chain);
    return state[PS_TAPS[chain][0]] ^ state[PS_TAPS[chain][1]] ^ state[PS_TAPS[chain][2]];
  endfunction

  // Injector of channel k: PRPG bit floor(64 k / NUM_SCAN_IN)
  function automatic int inject_bit(int channel, int num_scan_in);
    return (PRPG_BITS * channel) / num_scan_in;
  endfunction

  // Injection vector of one edge
  function automatic word_t injection(channel_t data, int num_scan_in);
    word_t vector = '0;
    for (int k = 0; k < num_scan_in; k++) vector[inject_bit(k, num_scan_in)] = data[k];
    return vector;
  endfunction

  // Three-valued gates
  function automatic tri_t tri_and(tri_t a, tri_t b);
    if (a == T0 || b == T0) return T0;
    if (a == T1 && b == T1) return T1;
    return TX;
  endfunction

  function automatic tri_t tri_or(tri_t a, tri_t b);
    if (a == T1 || b == T1) return T1;
    if (a == T0 && b == T0) return T0;
    return TX;
  endfunction

  function automatic tri_t tri_xor(tri_t a, tri_t b);
    if (a == TX || b == TX) return TX;
    return tri_t'({1'b0, a[0] ^ b[0]});
  endfunction

  function automatic string tri_text(tri_t value);
    return value == TX ? "x" : (value == T1 ? "1" : "0");
  endfunction

  // Deterministic generator (xorshift64), the same in every simulator
  class lbist_random;
    local bit [63:0] state;

    function new(bit [63:0] seed);
      reseed(seed);
    endfunction

    function void reseed(bit [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == '0) state = 64'h1;
      void'(next());
      void'(next());
    endfunction

    function bit [63:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int below(int limit);
      bit [63:0] value;
      if (limit <= 1) return 0;
      value = next();
      return int'(value[62:31] % 32'(limit));
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit coin();
      bit [63:0] value;
      value = next();
      return value[40];
    endfunction

    // True with probability percent / 100
    function bit chance(int percent);
      return below(100) < percent;
    endfunction

    function channel_t channels();
      bit [63:0] value;
      value = next();
      return value[47:32];
    endfunction
  endclass

  // Testbench core: chains, next-state table, X sources and faults
  class lbist_core_table;
    int num_chain;
    int num_domain;
    int num_flop;
    int chain_length[CHAIN_LIMIT];
    int chain_domain[CHAIN_LIMIT];
    int chain_base[CHAIN_LIMIT];
    int flop_chain[FLOP_LIMIT];
    int flop_domain[FLOP_LIMIT];
    int input_count[FLOP_LIMIT];
    int input_flop[3*FLOP_LIMIT];
    bit [7:0] truth[FLOP_LIMIT];
    bit x_source[FLOP_LIMIT];
    int fault[FLOP_LIMIT];

    // Draw chains, domains and next-state functions from a seed
    function void build(bit [63:0] seed, int chains, int domains, int min_length, int max_length,
                        int x_count);
      lbist_random random = new(seed);
      int flop;
      int longest_chain;

      if (chains > CHAIN_LIMIT || max_length > LENGTH_LIMIT || domains > DOMAIN_LIMIT) begin
        $fatal(1, "core table of %0d chains, %0d flops, %0d domains is beyond the model", chains,
               max_length, domains);
      end
      num_chain  = chains;
      num_domain = domains;

      // Spread chains over every domain, then draw lengths
      num_flop   = 0;
      for (int c = 0; c < chains; c++) begin
        chain_domain[c] = c < domains ? c : random.below(domains);
        chain_length[c] = random.range(min_length, max_length);
      end
      longest_chain = random.below(chains);
      chain_length[longest_chain] = max_length;
      if (max_length > min_length) begin
        chain_length[(longest_chain+1)%chains] = min_length;
      end
      for (int c = 0; c < chains; c++) begin
        chain_base[c] = num_flop;
        num_flop += chain_length[c];
      end

      // Draw a function of two or three flops for every flop
      for (int c = 0; c < chains; c++) begin
        for (int k = 0; k < chain_length[c]; k++) begin
          flop = chain_base[c] + k;
          flop_chain[flop] = c;
          flop_domain[flop] = chain_domain[c];
          input_count[flop] = random.range(2, 3);
          for (int n = 0; n < 3; n++) begin
            input_flop[3*flop+n] = n < input_count[flop] ? random.below(num_flop) : 0;
          end
          truth[flop] = 8'(random.next());
          if (input_count[flop] == 2) truth[flop][7:4] = truth[flop][3:0];
          x_source[flop] = 1'b0;
          fault[flop] = FAULT_NONE;
        end
      end

      // Place the X sources
      for (int n = 0; n < x_count && n < num_flop; n++) begin
        do flop = random.below(num_flop); while (x_source[flop]);
        x_source[flop] = 1'b1;
      end
    endfunction

    function int longest();
      int length = 0;
      for (int c = 0; c < num_chain; c++) if (chain_length[c] > length) length = chain_length[c];
      return length;
    endfunction

    function int flop_index(int chain, int position);
      return chain_base[chain] + position;
    endfunction

    function void clear_faults();
      for (int f = 0; f < num_flop; f++) fault[f] = FAULT_NONE;
    endfunction

    // Chains that hold an X source
    function chain_vec_t x_chains();
      chain_vec_t chains = '0;
      for (int f = 0; f < num_flop; f++) if (x_source[f]) chains[flop_chain[f]] = 1'b1;
      return chains;
    endfunction

    function string fault_text(int flop);
      string kind;
      case (fault[flop])
        FAULT_STUCK_0:   kind = "stuck-at-0";
        FAULT_STUCK_1:   kind = "stuck-at-1";
        FAULT_SLOW_RISE: kind = "slow-to-rise";
        FAULT_SLOW_FALL: kind = "slow-to-fall";
        default:         kind = "none";
      endcase
      return $sformatf(
          "%s at chain %0d flop %0d (domain %0d)",
          kind,
          flop_chain[flop],
          flop - chain_base[flop_chain[flop]],
          flop_domain[flop]
      );
    endfunction
  endclass

  // Configuration of one LBIST run
  typedef struct {
    int shift_len;
    int pattern_count;
    bit stop_en;
    int stop_pattern;
    int pulses;
    int divider;
    int settle;
    domain_vec_t domain_mask;
    int capture_timeout;
    word_t seed;
    chain_vec_t chain_mask;
  } run_config_t;

  // Care bit of a test cube
  typedef struct {
    int chain;
    int position;
    bit value;
  } care_bit_t;

  // Transaction-level model of the codec, the masks and the core
  class lbist_model;
    lbist_core_table core;
    int num_chain;
    int num_scan_in;
    int num_scan_out;
    int num_domain;

    // Core state
    tri_t flop[FLOP_LIMIT];
    tri_t launch[FLOP_LIMIT];

    // Codec state
    word_t prpg;
    word_t misr;
    word_t misr_unknown;
    chain_vec_t chain_mask;
    chain_vec_t pattern_mask;

    // Tester session
    int session;
    bit pattern_mask_en;
    int shift_len;
    int phase_edge;

    // Run results
    word_t pattern_signature[$];
    word_t pattern_unknown[$];
    int captures;
    chain_vec_t x_chains;

    function new(lbist_core_table table_handle, int scan_in, int scan_out);
      core = table_handle;
      num_chain = table_handle.num_chain;
      num_domain = table_handle.num_domain;
      num_scan_in = scan_in;
      num_scan_out = scan_out;
      forget();
      pattern_mask = '0;
      chain_mask = '0;
      session = SESSION_NONE;
    endfunction

    // Chain contents
    function tri_t chain_out(int chain);
      return flop[core.chain_base[chain]+core.chain_length[chain]-1];
    endfunction

    function tri_t value(int chain, int position);
      return flop[core.chain_base[chain]+position];
    endfunction

    function void set_value(int chain, int position, tri_t bit_value);
      flop[core.chain_base[chain]+position] = bit_value;
    endfunction

    function void shift_chain(int chain, tri_t data);
      int base = core.chain_base[chain];
      for (int k = core.chain_length[chain] - 1; k > 0; k--) flop[base+k] = flop[base+k-1];
      flop[base] = data;
    endfunction

    function void forget();
      for (int f = 0; f < core.num_flop; f++) begin
        flop[f]   = TX;
        launch[f] = TX;
      end
    endfunction

    function bit chain_known(int chain);
      for (int k = 0; k < core.chain_length[chain]; k++) if (value(chain, k) == TX) return 1'b0;
      return 1'b1;
    endfunction

    // Next-state function on a snapshot, three-valued
    function tri_t next_state(int index, const ref tri_t state[FLOP_LIMIT]);
      tri_t inputs[3];
      int count = core.input_count[index];
      bit seen0 = 1'b0;
      bit seen1 = 1'b0;
      for (int n = 0; n < 3; n++) inputs[n] = n < count ? state[core.input_flop[3*index+n]] : T0;

      // Try every value of the unknown inputs
      for (int combo = 0; combo < 8; combo++) begin
        bit consistent = 1'b1;
        for (int n = 0; n < 3; n++) begin
          if (n >= count && combo[n]) consistent = 1'b0;
          if (n < count && inputs[n] != TX && inputs[n][0] != combo[n]) consistent = 1'b0;
        end
        if (consistent) begin
          if (core.truth[index][combo]) seen1 = 1'b1;
          else seen0 = 1'b1;
        end
      end
      if (seen0 && seen1) return TX;
      return seen1 ? T1 : T0;
    endfunction

    // One capture pulse of one domain; at_speed marks the second of two
    function void pulse(int domain, bit at_speed);
      tri_t state[FLOP_LIMIT] = flop;
      tri_t good;
      tri_t captured;
      for (int f = 0; f < core.num_flop; f++) begin
        if (core.flop_domain[f] == domain) begin
          good = next_state(f, state);
          captured = good;
          case (core.fault[f])
            FAULT_STUCK_0: captured = T0;
            FAULT_STUCK_1: captured = T1;
            FAULT_SLOW_RISE: if (at_speed) captured = tri_and(launch[f], good);
            FAULT_SLOW_FALL: if (at_speed) captured = tri_or(launch[f], good);
            default: ;
          endcase
          if (core.x_source[f]) begin
            good = TX;
            captured = TX;
          end
          launch[f] = good;
          flop[f]   = captured;
        end
      end
    endfunction

    // Staggered capture over the enabled domains in index order
    function void capture(domain_vec_t domains, int pulses);
      for (int d = 0; d < num_domain; d++) begin
        if (domains[d]) begin
          for (int p = 0; p < pulses; p++) pulse(d, p == 1);
        end
      end
    endfunction

    // Fold the masked chain outputs onto 64 MISR inputs
    function void misr_input(chain_vec_t mask, output word_t data, output word_t unknown);
      tri_t out;
      data = '0;
      unknown = '0;
      for (int c = 0; c < num_chain; c++) begin
        if (!mask[c]) begin
          out = chain_out(c);
          if (out == TX) unknown[c%MISR_BITS] = 1'b1;
          else data[c%MISR_BITS] = data[c%MISR_BITS] ^ out[0];
        end
      end
      data = data & ~unknown;
    endfunction

    // Full LBIST run; the signature is left in misr and misr_unknown
    function void lbist_run(run_config_t cfg);
      int last_phase = cfg.stop_en ? cfg.stop_pattern + 1 : cfg.pattern_count;
      word_t data;
      word_t unknown;
      forget();
      prpg = cfg.seed;
      misr = '0;
      misr_unknown = '0;
      captures = 0;
      pattern_signature.delete();
      pattern_unknown.delete();
      x_chains = '0;

      for (int phase = 0; phase <= last_phase; phase++) begin
        // Shift, compacting from phase 1 on
        for (int j = 0; j < cfg.shift_len; j++) begin
          if (phase > 0) begin
            for (int c = 0; c < num_chain; c++) if (chain_out(c) == TX) x_chains[c] = 1'b1;
            misr_input(cfg.chain_mask, data, unknown);
            misr_unknown = misr_next_unknown(misr_unknown, unknown);
            misr = misr_next(misr, data) & ~misr_unknown;
          end
          for (int c = 0; c < num_chain; c++) shift_chain(c, tri_t'(phase_shift(prpg, c)));
          prpg = prpg_next(prpg);
        end
        if (phase > 0) begin
          pattern_signature.push_back(misr);
          pattern_unknown.push_back(misr_unknown);
        end

        // Capture
        if (phase != last_phase) begin
          capture(cfg.domain_mask, cfg.pulses);
          captures++;
        end
      end
    endfunction

    // Tester session entry; the chains keep their contents
    function void enter_session(int kind, int length, bit mask_en, chain_vec_t static_mask);
      session = kind;
      shift_len = length;
      pattern_mask_en = mask_en;
      chain_mask = static_mask;
      phase_edge = 0;
    endfunction

    function chain_vec_t active_mask();
      return chain_mask | (pattern_mask_en ? pattern_mask : '0);
    endfunction

    // Compactor output before an edge
    function void compact(output channel_t data, output channel_t unknown);
      chain_vec_t mask = active_mask();
      tri_t out;
      data = '0;
      unknown = '0;
      for (int c = 0; c < num_chain; c++) begin
        if (!mask[c]) begin
          out = chain_out(c);
          if (out == TX) unknown[c%num_scan_out] = 1'b1;
          else data[c%num_scan_out] = data[c%num_scan_out] ^ out[0];
        end
      end
      data = data & ~unknown;
    endfunction

    // Bypass path outputs before an edge
    function void bypass_out(output channel_t data, output channel_t unknown);
      int paths = path_count(num_chain, num_scan_in, num_scan_out);
      int last;
      data = '0;
      unknown = '0;
      for (int p = 0; p < paths; p++) begin
        last = p;
        while (last + paths < num_chain) last += paths;
        if (chain_out(last) == TX) unknown[p] = 1'b1;
        else data[p] = chain_out(last) == T1;
      end
    endfunction

    function int part_of(int edge_index);
      int preamble = pattern_mask_en ? preamble_length(num_chain, num_scan_in) : 0;
      if (edge_index < preamble) return 0;
      if (edge_index < preamble + init_length(num_scan_in)) return 1;
      return 2;
    endfunction

    // One scan_clk edge of a tester session; out is scan_out after the edge
    function void tester_edge(bit scan_en, channel_t data, output channel_t out,
                              output channel_t unknown);
      int preamble = pattern_mask_en ? preamble_length(num_chain, num_scan_in) : 0;
      int init = init_length(num_scan_in);
      int paths = path_count(num_chain, num_scan_in, num_scan_out);
      tri_t outs[CHAIN_LIMIT];

      if (session == SESSION_BYPASS) bypass_out(out, unknown);
      else compact(out, unknown);
      if (!scan_en) begin
        phase_edge = 0;
        return;
      end

      // Bypass: every chain shifts from scan_in or from its predecessor
      if (session == SESSION_BYPASS) begin
        for (int c = 0; c < num_chain; c++) outs[c] = chain_out(c);
        for (int c = 0; c < num_chain; c++) begin
          shift_chain(c, c < paths ? tri_t'(data[c]) : outs[c-paths]);
        end
        return;
      end

      // Compression: preamble, initialization, chain shift
      if (phase_edge < preamble) begin
        for (int k = 0; k < num_scan_in; k++) begin
          if (phase_edge * num_scan_in + k < num_chain) begin
            pattern_mask[phase_edge*num_scan_in+k] = data[k];
          end
        end
      end else if (phase_edge < preamble + init) begin
        if (phase_edge == preamble) prpg = injection(data, num_scan_in);
        else prpg = prpg_next(prpg) ^ injection(data, num_scan_in);
      end else begin
        for (int c = 0; c < num_chain; c++) shift_chain(c, tri_t'(phase_shift(prpg, c)));
        prpg = prpg_next(prpg) ^ injection(data, num_scan_in);
      end
      phase_edge++;
      if (phase_edge == preamble + init + shift_len) phase_edge = 0;
    endfunction

    // Edges of one compression shift phase
    function int phase_edges();
      int preamble = pattern_mask_en ? preamble_length(num_chain, num_scan_in) : 0;
      return preamble + init_length(num_scan_in) + shift_len;
    endfunction
  endclass

  // Solver of test cubes onto the channel bits of one compression shift phase
  class lbist_encoder;
    lbist_core_table core;
    int num_scan_in;
    int shift_len;
    int variables;
    form_t pivot_row[$];
    bit pivot_value[$];
    int pivot_column[$];
    channel_t data[];
    form_t edge_row[];
    int rank;

    function new(lbist_core_table table_handle, int scan_in, int length);
      core = table_handle;
      num_scan_in = scan_in;
      shift_len = length;
      variables = (init_length(scan_in) + length) * scan_in;
      if (variables <= ENCODE_VARS) prepare();
    endfunction

    // Register contents before every chain-shift edge as forms of the channel bits
    function void prepare();
      form_t row[PRPG_BITS];
      int init = init_length(num_scan_in);
      edge_row = new[shift_len * PRPG_BITS];
      foreach (row[b]) row[b] = '0;
      for (int e = 0; e < init; e++) begin
        if (e > 0) step(row);
        inject(row, e);
      end
      for (int j = 0; j < shift_len; j++) begin
        for (int b = 0; b < PRPG_BITS; b++) edge_row[j*PRPG_BITS+b] = row[b];
        step(row);
        inject(row, init + j);
      end
    endfunction

    // Symbolic PRPG step
    function void step(ref form_t row[PRPG_BITS]);
      form_t next[PRPG_BITS];
      next[0] = row[63];
      for (int b = 1; b < PRPG_BITS; b++) next[b] = row[b-1];
      next[9] = next[9] ^ row[63];
      next[34] = next[34] ^ row[63];
      next[61] = next[61] ^ row[63];
      row = next;
    endfunction

    function void inject(ref form_t row[PRPG_BITS], input int edge_index);
      int position;
      for (int k = 0; k < num_scan_in; k++) begin
        position = inject_bit(k, num_scan_in);
        row[position][edge_index*num_scan_in+k] = ~row[position][edge_index*num_scan_in+k];
      end
    endfunction

    // Reduce one equation; returns 0 when it contradicts the earlier ones
    function bit add_equation(form_t equation, bit rhs);
      int column = -1;
      foreach (pivot_row[i]) begin
        if (equation[pivot_column[i]]) begin
          equation = equation ^ pivot_row[i];
          rhs = rhs ^ pivot_value[i];
        end
      end
      for (int v = 0; v < variables && column < 0; v++) if (equation[v]) column = v;
      if (column < 0) return !rhs;

      // Keep every pivot row free of the other pivot columns
      foreach (pivot_row[i]) begin
        if (pivot_row[i][column]) begin
          pivot_row[i]   = pivot_row[i] ^ equation;
          pivot_value[i] = pivot_value[i] ^ rhs;
        end
      end
      pivot_row.push_back(equation);
      pivot_value.push_back(rhs);
      pivot_column.push_back(column);
      return 1'b1;
    endfunction

    // Solve a cube; on success data holds the channel bits of the
    // initialization and chain-shift edges, free bits drawn from fill_seed
    function bit encode(care_bit_t cube[$], bit [63:0] fill_seed);
      form_t equation;
      form_t solution;
      form_t pivots;
      int init = init_length(num_scan_in);
      int edge_index;
      bit solvable = 1'b1;
      lbist_random random = new(fill_seed);

      if (variables > ENCODE_VARS) begin
        $display("encoder: %0d channel bits exceed the solver's %0d", variables, ENCODE_VARS);
        return 1'b0;
      end
      pivot_row.delete();
      pivot_value.delete();
      pivot_column.delete();

      // Position k of a chain loads at chain-shift edge L - 1 - k
      foreach (cube[n]) begin
        edge_index = shift_len - 1 - cube[n].position;
        equation = edge_row[edge_index*PRPG_BITS+PS_TAPS[cube[n].chain][0]] ^
            edge_row[edge_index*PRPG_BITS+PS_TAPS[cube[n].chain][1]] ^
            edge_row[edge_index*PRPG_BITS+PS_TAPS[cube[n].chain][2]];
        if (!add_equation(equation, cube[n].value)) solvable = 1'b0;
      end
      rank = pivot_row.size();
      if (!solvable) return 1'b0;

      // Free bits at random, then each pivot from its row
      solution = '0;
      pivots   = '0;
      foreach (pivot_column[i]) pivots[pivot_column[i]] = 1'b1;
      for (int v = 0; v < variables; v++) solution[v] = random.coin() & ~pivots[v];
      foreach (pivot_row[i]) begin
        solution[pivot_column[i]] = pivot_value[i] ^ (^(pivot_row[i] & solution));
      end

      data = new[init + shift_len];
      for (edge_index = 0; edge_index < init + shift_len; edge_index++) begin
        data[edge_index] = '0;
        for (int k = 0; k < num_scan_in; k++)
        data[edge_index][k] = solution[edge_index*num_scan_in+k];
      end
      return 1'b1;
    endfunction
  endclass

  // Random cube with a share of care bits in tenths of a percent
  function automatic void random_cube(lbist_core_table core, int per_mille, bit [63:0] seed,
                                      ref care_bit_t cube[$]);
    lbist_random random = new(seed);
    int cells = 0;
    int wanted;
    int chain;
    int position;
    int flop;
    bit taken[];
    cube.delete();
    for (int c = 0; c < core.num_chain; c++) cells += core.chain_length[c];
    wanted = (cells * per_mille + 999) / 1000;
    taken  = new[core.num_flop];
    while (cube.size() < wanted) begin
      flop = random.below(core.num_flop);
      chain = core.flop_chain[flop];
      position = flop - core.chain_base[chain];
      if (!taken[flop]) begin
        taken[flop] = 1'b1;
        cube.push_back('{chain: chain, position: position, value: random.coin()});
      end
    end
  endfunction

endpackage
