// Session, sequence and capture controller

module rl_lbist_ctrl
  import rl_lbist_pkg::*;
#(
    parameter int NUM_CHAIN  = DEFAULT_NUM_CHAIN,
    parameter int NUM_DOMAIN = DEFAULT_NUM_DOMAIN
) (
    input logic clk,
    input logic rst_n,

    // Tester clock and scan enable
    input logic scan_clk,
    input logic scan_en,

    // Codec clock and reset
    output logic codec_clk,
    output logic codec_rst_n,

    // Core scan enable and tester-mode status
    output logic cut_scan_enable,
    output logic test_mode,

    rl_lbist_cmd_if.ctrl   cmd,
    rl_lbist_codec_if.ctrl codec,
    rl_lbist_occ_if.ctrl   occ  [NUM_DOMAIN]
);

  typedef enum logic [3:0] {
    ST_IDLE           = 4'd0,
    ST_SWITCH         = 4'd1,
    ST_ENTER          = 4'd2,
    ST_SEED           = 4'd3,
    ST_SETTLE_RISE    = 4'd4,
    ST_SHIFT          = 4'd5,
    ST_SETTLE_FALL    = 4'd6,
    ST_CAPTURE        = 4'd7,
    ST_COMPARE        = 4'd8,
    ST_LEAVE          = 4'd9,
    ST_SWITCH_BACK    = 4'd10,
    ST_TESTER_SETTLE  = 4'd11,
    ST_TESTER_CAPTURE = 4'd12
  } ctrl_state_e;

  localparam int COUNT_W = (TIMEOUT_W > SWITCH_COUNT_W) ? TIMEOUT_W : SWITCH_COUNT_W;
  localparam int DIVIDE_W = DIVIDER_W;

  // Session and sequence state
  ctrl_state_e state_q, state_d;
  opcode_e command_q, command_d;
  mode_e mode_q, mode_d;
  logic busy_q, busy_d;
  logic select_q, select_d;
  logic scan_stopped_q, scan_stopped_d;
  logic occ_test_q, occ_test_d;
  logic scan_enable_q, scan_enable_d;
  logic permit_q, permit_d;
  logic abort_q, abort_d;
  logic timeout_q, timeout_d;
  logic [SOURCE_W-1:0] pending_source_q, pending_source_d;
  result_e verdict_q, verdict_d;
  logic [COUNT_W-1:0] count_q, count_d;
  logic [SHIFT_W-1:0] shift_q, shift_d;
  logic [DIVIDE_W-1:0] divide_q, divide_d;
  logic [PATTERN_W-1:0] phase_q, phase_d;

  // Status
  result_e result_q, result_d;
  logic [SOURCE_W-1:0] source_q, source_d;
  logic tester_protocol_q, tester_protocol_d;
  logic tester_timeout_q, tester_timeout_d;
  logic permit_hold_q, permit_hold_d;
  logic [PATTERN_W-1:0] captures_q, captures_d;

  // Completion in this cycle
  logic post;
  result_e post_result;
  logic [SOURCE_W-1:0] post_source;
  result_e final_result;

  // Clock switch and synchronized levels
  logic scan_en_sync;
  logic scan_en_seen_q;
  logic scan_en_fell;
  logic on_scan_clk;
  logic scan_selected;
  logic on_clk;

  // OCC levels
  logic [NUM_DOMAIN-1:0] test_ack;
  logic [NUM_DOMAIN-1:0] done;
  logic [NUM_DOMAIN-1:0] request;
  logic all_test;
  logic all_functional;
  logic [SOURCE_W-1:0] missing_test;
  logic [SOURCE_W-1:0] missing_functional;

  // Capture and watchdog
  logic capture_start;
  logic capture_cancel;
  logic capture_withdraw;
  logic capture_finished;
  logic capture_timed_out;
  logic [SOURCE_W-1:0] capture_domain;
  logic watchdog_start;
  logic watchdog_expired;

  // Configuration in use
  logic stop;
  logic wait_over;
  logic switch_over;
  logic settle_last;
  logic divide_last;
  logic shift_last;
  logic [PATTERN_W-1:0] last_phase;
  logic tester_mode;
  logic exit_pending;
  logic shift_strobe;

  // Codec clock and reset
  rl_lbist_codec_clock u_codec_clock (
      .clk(clk),
      .rst_n(rst_n),
      .scan_clk(scan_clk),
      .select_scan(select_q),
      .scan_stopped(scan_stopped_q),
      .on_clk(on_clk),
      .on_scan_clk(on_scan_clk),
      .scan_selected(scan_selected),
      .codec_clk(codec_clk),
      .codec_rst_n(codec_rst_n)
  );

  // Watch scan_en in clk
  rl_sync u_scan_en_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(scan_en),
      .sync_out(scan_en_sync)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_en_seen_q <= 1'b0;
    end else begin
      scan_en_seen_q <= scan_en_sync;
    end
  end

  assign scan_en_fell = scan_en_seen_q && !scan_en_sync;

  // Gather the OCC levels
  for (genvar domain = 0; domain < NUM_DOMAIN; domain++) begin : g_occ
    assign test_ack[domain] = occ[domain].test_ack;
    assign done[domain] = occ[domain].done;
    assign occ[domain].test_mode = occ_test_q;
    assign occ[domain].request = request[domain];
    assign occ[domain].two_pulse = cmd.cfg.pulses == POWERON_PULSES;
  end

  assign all_test = &test_ack;
  assign all_functional = ~|test_ack;

  // Name the lowest domain whose report is missing
  always_comb begin
    missing_test = '0;
    missing_functional = '0;
    for (int domain = NUM_DOMAIN - 1; domain >= 0; domain--) begin
      if (!test_ack[domain]) begin
        missing_test = SOURCE_W'(domain);
      end
      if (test_ack[domain]) begin
        missing_functional = SOURCE_W'(domain);
      end
    end
  end

  // Capture handshakes
  rl_lbist_capture #(
      .NUM_DOMAIN(NUM_DOMAIN)
  ) u_capture (
      .clk(clk),
      .rst_n(rst_n),
      .start(capture_start),
      .cancel(capture_cancel),
      .withdraw(capture_withdraw),
      .domain_mask(cmd.cfg.domain_mask[NUM_DOMAIN-1:0]),
      .capture_timeout(cmd.cfg.capture_timeout),
      .finished(capture_finished),
      .timed_out(capture_timed_out),
      .timeout_domain(capture_domain),
      .done(done),
      .request(request)
  );

  // Run watchdog
  assign watchdog_start = cmd.cmd_valid && cmd.cmd_opcode == OP_START_LBIST;

  rl_lbist_watchdog #(
      .NUM_DOMAIN(NUM_DOMAIN)
  ) u_watchdog (
      .clk(clk),
      .rst_n(rst_n),
      .start(watchdog_start),
      .stop(post),
      .shift_len(cmd.cfg.shift_len),
      .pattern_count(cmd.cfg.pattern_count),
      .divider(cmd.cfg.divider),
      .settle(cmd.cfg.settle),
      .domain_mask(cmd.cfg.domain_mask[NUM_DOMAIN-1:0]),
      .capture_timeout(cmd.cfg.capture_timeout),
      .expired(watchdog_expired)
  );

  // Counters of the current step
  assign stop = abort_q || cmd.abort;
  assign shift_strobe = state_q == ST_SHIFT && divide_last;
  assign wait_over = count_q == COUNT_W'(cmd.cfg.capture_timeout) - 1'b1;
  assign switch_over = count_q == COUNT_W'(SWITCH_TIMEOUT - 1);
  assign settle_last = count_q == COUNT_W'(cmd.cfg.settle) - 1'b1;
  assign divide_last = divide_q == cmd.cfg.divider - 1'b1;
  assign shift_last = shift_q == cmd.cfg.shift_len - 1'b1;
  assign last_phase = cmd.cfg.stop_en ? cmd.cfg.stop_pattern + 1'b1 : cmd.cfg.pattern_count;
  assign tester_mode = mode_q == MODE_COMPRESSION || mode_q == MODE_BYPASS;

  // Request no more domains after the handshake in progress
  assign exit_pending = busy_q && command_q == OP_EXIT_TESTER;
  assign capture_cancel = (state_q == ST_CAPTURE && stop) ||
      (state_q == ST_TESTER_CAPTURE && (scan_en_sync || exit_pending));

  // Result of a command that leaves test mode normally
  always_comb begin
    unique case (command_q)
      OP_START_LBIST: final_result = verdict_q;
      OP_EXIT_TESTER: begin
        final_result = tester_protocol_q || tester_timeout_q ? RESULT_ERROR : RESULT_PASS;
      end
      default: final_result = RESULT_PASS;
    endcase
  end

  // Sequence
  always_comb begin
    state_d = state_q;
    command_d = command_q;
    mode_d = mode_q;
    busy_d = busy_q;
    select_d = select_q;
    scan_stopped_d = 1'b0;
    occ_test_d = occ_test_q;
    scan_enable_d = scan_enable_q;
    permit_d = permit_q;
    abort_d = abort_q || (cmd.abort && busy_q);
    timeout_d = timeout_q;
    pending_source_d = pending_source_q;
    verdict_d = verdict_q;
    count_d = count_q + 1'b1;
    shift_d = shift_q;
    divide_d = divide_q;
    phase_d = phase_q;
    captures_d = captures_q;
    tester_protocol_d = tester_protocol_q && !cmd.clear_status;
    tester_timeout_d = tester_timeout_q && !cmd.clear_status;
    permit_hold_d = permit_hold_q;
    capture_start = 1'b0;
    capture_withdraw = 1'b0;
    post = 1'b0;
    post_result = RESULT_NONE;
    post_source = pending_source_q;

    unique case (state_q)
      // Launch an accepted command, or watch the tester in a session
      ST_IDLE: begin
        count_d = '0;
        if (!busy_q && mode_q == MODE_IDLE) begin
          occ_test_d = 1'b0;
        end
        if (busy_q) begin
          unique case (command_q)
            OP_START_LBIST: begin
              state_d = ST_ENTER;
              mode_d = MODE_LBIST;
              occ_test_d = 1'b1;
            end
            OP_ENTER_COMPRESSION, OP_ENTER_BYPASS: begin
              state_d  = ST_SWITCH;
              select_d = 1'b1;
            end
            OP_EXIT_TESTER: begin
              state_d  = ST_SWITCH;
              select_d = 1'b0;
              permit_d = 1'b0;
            end
            default: ;
          endcase
        end else if (tester_mode && scan_en_fell) begin
          permit_d = 1'b0;
          if (cmd.cfg.settle == '0) begin
            state_d = ST_TESTER_CAPTURE;
            capture_start = 1'b1;
          end else begin
            state_d = ST_TESTER_SETTLE;
          end
        end else if (tester_mode && !scan_en_sync && !permit_hold_q) begin
          permit_d = 1'b1;
        end
      end

      // Codec clock switch. ENTER and EXIT run to their end when aborted.
      ST_SWITCH: begin
        if (select_q ? on_scan_clk : on_clk) begin
          count_d = '0;
          if (select_q) begin
            state_d = ST_ENTER;
            occ_test_d = 1'b1;
          end else begin
            state_d = ST_LEAVE;
            mode_d = MODE_IDLE;
            occ_test_d = 1'b0;
          end
        end else if (switch_over) begin
          post = 1'b1;
          post_result = RESULT_TIMEOUT;
          post_source = SOURCE_SWITCH;
          select_d = !select_q;
          scan_stopped_d = select_q;
          permit_d = select_q ? permit_q : !permit_hold_q;
        end
      end

      // Test-mode entry at every OCC
      ST_ENTER: begin
        if (stop && command_q == OP_START_LBIST) begin
          state_d = ST_LEAVE;
          occ_test_d = 1'b0;
          count_d = '0;
        end else if (all_test && (on_clk || command_q != OP_START_LBIST)) begin
          count_d = '0;
          if (command_q == OP_START_LBIST) begin
            state_d = ST_SEED;
          end else begin
            post = 1'b1;
            post_result = abort_q ? RESULT_ABORTED : RESULT_PASS;
            mode_d = command_q == OP_ENTER_BYPASS ? MODE_BYPASS : MODE_COMPRESSION;
            permit_d = 1'b1;
          end
        end else if (wait_over) begin
          state_d = ST_LEAVE;
          occ_test_d = 1'b0;
          count_d = '0;
          timeout_d = 1'b1;
          pending_source_d = all_test ? SOURCE_SWITCH : missing_test;
        end
      end

      // PRPG seed and MISR clear, then the first phase
      ST_SEED: begin
        count_d  = '0;
        shift_d  = '0;
        divide_d = '0;
        if (stop) begin
          state_d = ST_LEAVE;
          occ_test_d = 1'b0;
        end else begin
          state_d = cmd.cfg.settle == '0 ? ST_SHIFT : ST_SETTLE_RISE;
          scan_enable_d = 1'b1;
          permit_d = 1'b1;
        end
      end

      ST_SETTLE_RISE: begin
        if (stop) begin
          state_d = ST_LEAVE;
          occ_test_d = 1'b0;
          scan_enable_d = 1'b0;
          permit_d = 1'b0;
          count_d = '0;
        end else if (settle_last) begin
          state_d = ST_SHIFT;
        end
      end

      // One shift every D cycles, at the last cycle of each D
      ST_SHIFT: begin
        count_d  = '0;
        divide_d = divide_q + 1'b1;
        if (divide_last) begin
          divide_d = '0;
          shift_d  = shift_q + 1'b1;
        end
        if (stop || (divide_last && shift_last)) begin
          scan_enable_d = 1'b0;
          permit_d = 1'b0;
        end
        // Test mode falls one cycle after the stop, so that no OCC opens its functional gate
        // while the shift gate still passes the pulse of this cycle's shift.
        if (stop) begin
          state_d = ST_LEAVE;
        end else if (divide_last && shift_last) begin
          if (phase_q == last_phase) begin
            state_d = ST_COMPARE;
          end else if (cmd.cfg.settle == '0) begin
            state_d = ST_CAPTURE;
            capture_start = 1'b1;
          end else begin
            state_d = ST_SETTLE_FALL;
          end
        end
      end

      ST_SETTLE_FALL: begin
        if (stop) begin
          state_d = ST_LEAVE;
          occ_test_d = 1'b0;
          count_d = '0;
        end else if (settle_last) begin
          state_d = ST_CAPTURE;
          capture_start = 1'b1;
        end
      end

      // Staggered capture; an abort lets the handshake in progress finish
      ST_CAPTURE: begin
        count_d = '0;
        if (capture_timed_out) begin
          state_d = ST_LEAVE;
          occ_test_d = 1'b0;
          timeout_d = 1'b1;
          pending_source_d = capture_domain;
        end else if (capture_finished) begin
          captures_d = captures_q + 1'b1;
          phase_d = phase_q + 1'b1;
          shift_d = '0;
          divide_d = '0;
          if (stop) begin
            state_d = ST_LEAVE;
            occ_test_d = 1'b0;
          end else begin
            state_d = cmd.cfg.settle == '0 ? ST_SHIFT : ST_SETTLE_RISE;
            scan_enable_d = 1'b1;
            permit_d = 1'b1;
          end
        end
      end

      ST_COMPARE: begin
        count_d = '0;
        verdict_d = codec.misr == cmd.cfg.signature ? RESULT_PASS : RESULT_FAIL;
        state_d = ST_LEAVE;
        occ_test_d = 1'b0;
      end

      // Wait for every OCC to report functional mode
      ST_LEAVE: begin
        if (occ_test_q) begin
          occ_test_d = 1'b0;
          count_d = '0;
        end else if (all_functional || wait_over) begin
          count_d = '0;
          if (!all_functional && !timeout_q) begin
            pending_source_d = missing_functional;
            post_source = missing_functional;
          end
          if (command_q inside {OP_ENTER_COMPRESSION, OP_ENTER_BYPASS}) begin
            state_d  = ST_SWITCH_BACK;
            select_d = 1'b0;
          end else begin
            post   = 1'b1;
            mode_d = MODE_IDLE;
            if (timeout_q || !all_functional) begin
              post_result = RESULT_TIMEOUT;
            end else if (abort_q && (command_q == OP_START_LBIST || final_result == RESULT_PASS)) begin
              post_result = RESULT_ABORTED;
            end else begin
              post_result = final_result;
            end
          end
        end
      end

      // Return the codec clock after a failed entry. This time-out and the entry switch's own
      // drop the scan_clk side without a scan_clk edge. A scan_clk that restarts in the last few
      // cycles of the bound can then have one pulse cut short, which reaches no chain because the
      // codec is idle.
      ST_SWITCH_BACK: begin
        if (on_clk || switch_over) begin
          post = 1'b1;
          post_result = RESULT_TIMEOUT;
          scan_stopped_d = !on_clk;
        end
      end

      // Tester capture after scan_en fell
      ST_TESTER_SETTLE: begin
        if (scan_en_sync) begin
          tester_protocol_d = 1'b1;
          state_d = ST_IDLE;
        end else if (exit_pending) begin
          state_d = ST_IDLE;
        end else if (settle_last) begin
          state_d = ST_TESTER_CAPTURE;
          capture_start = 1'b1;
        end
      end

      ST_TESTER_CAPTURE: begin
        count_d = '0;
        if (scan_en_sync) begin
          tester_protocol_d = 1'b1;
        end
        if (capture_timed_out) begin
          tester_timeout_d = 1'b1;
          permit_hold_d = 1'b1;
          state_d = ST_IDLE;
        end else if (capture_finished) begin
          captures_d = captures_q + 1'b1;
          state_d = ST_IDLE;
          permit_d = !scan_en_sync && !permit_hold_q;
        end
      end

      default: state_d = ST_IDLE;
    endcase

    // The run watchdog ends the run at once
    if (watchdog_expired && !post) begin
      post = 1'b1;
      post_result = RESULT_TIMEOUT;
      post_source = SOURCE_WATCHDOG;
      capture_withdraw = 1'b1;
      state_d = ST_IDLE;
      mode_d = MODE_IDLE;
      occ_test_d = shift_strobe && occ_test_q;
      scan_enable_d = 1'b0;
      permit_d = 1'b0;
    end

    // Power-on program that failed a check
    if (cmd.cmd_error && !busy_q) begin
      post = 1'b1;
      post_result = RESULT_ERROR;
    end

    // An abort in the posting cycle wins
    if (post && cmd.abort) begin
      post_result = RESULT_ABORTED;
    end

    if (post) begin
      busy_d = 1'b0;
      abort_d = 1'b0;
      timeout_d = 1'b0;
      state_d = ST_IDLE;
    end

    // Accept a command
    if (cmd.cmd_valid) begin
      busy_d = 1'b1;
      command_d = cmd.cmd_opcode;
      abort_d = cmd.abort;
      timeout_d = 1'b0;
      pending_source_d = '0;
      unique case (cmd.cmd_opcode)
        OP_START_LBIST: begin
          captures_d = '0;
          phase_d = '0;
          verdict_d = RESULT_NONE;
        end
        OP_ENTER_COMPRESSION, OP_ENTER_BYPASS: begin
          captures_d = '0;
          tester_protocol_d = 1'b0;
          tester_timeout_d = 1'b0;
          permit_hold_d = 1'b0;
        end
        default: ;
      endcase
    end
  end

  // Status, cleared first and then written by a completion in the same cycle
  always_comb begin
    result_d = result_q;
    source_d = source_q;
    if (cmd.clear_status) begin
      result_d = RESULT_NONE;
      source_d = '0;
    end
    if (state_q == ST_TESTER_CAPTURE && capture_timed_out) begin
      source_d = capture_domain;
    end
    if (post) begin
      result_d = post_result;
      if (post_result == RESULT_TIMEOUT) begin
        source_d = post_source;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      command_q <= OP_NONE;
      mode_q <= MODE_IDLE;
      busy_q <= 1'b0;
      select_q <= 1'b0;
      scan_stopped_q <= 1'b0;
      occ_test_q <= 1'b0;
      scan_enable_q <= 1'b0;
      permit_q <= 1'b0;
      abort_q <= 1'b0;
      timeout_q <= 1'b0;
      pending_source_q <= '0;
      verdict_q <= RESULT_NONE;
      count_q <= '0;
      shift_q <= '0;
      divide_q <= '0;
      phase_q <= '0;
      result_q <= RESULT_NONE;
      source_q <= '0;
      tester_protocol_q <= 1'b0;
      tester_timeout_q <= 1'b0;
      permit_hold_q <= 1'b0;
      captures_q <= '0;
    end else begin
      state_q <= state_d;
      command_q <= command_d;
      mode_q <= mode_d;
      busy_q <= busy_d;
      select_q <= select_d;
      scan_stopped_q <= scan_stopped_d;
      occ_test_q <= occ_test_d;
      scan_enable_q <= scan_enable_d;
      permit_q <= permit_d;
      abort_q <= abort_d;
      timeout_q <= timeout_d;
      pending_source_q <= pending_source_d;
      verdict_q <= verdict_d;
      count_q <= count_d;
      shift_q <= shift_d;
      divide_q <= divide_d;
      phase_q <= phase_d;
      result_q <= result_d;
      source_q <= source_d;
      tester_protocol_q <= tester_protocol_d;
      tester_timeout_q <= tester_timeout_d;
      permit_hold_q <= permit_hold_d;
      captures_q <= captures_d;
    end
  end

  // Status and completion
  assign cmd.status = '{
          busy: busy_q,
          mode: mode_q,
          codec_scan: scan_selected,
          result: result_q,
          timeout_source: source_q,
          tester_protocol: tester_protocol_q,
          tester_timeout: tester_timeout_q,
          occ_ready: ~|(test_ack | done),
          occ_test: all_test,
          captures: captures_q
      };
  assign cmd.complete = post;
  assign cmd.complete_pass = post_result == RESULT_PASS;
  assign cmd.misr = codec.misr;

  // Core scan enable and tester-mode level
  always_comb begin
    unique case (mode_q)
      MODE_LBIST: cut_scan_enable = scan_enable_q;
      MODE_COMPRESSION, MODE_BYPASS: cut_scan_enable = scan_en;
      default: cut_scan_enable = 1'b0;
    endcase
  end

  assign test_mode = tester_mode;

  // Codec controls
  assign codec.mode = mode_q;
  assign codec.shift_len = cmd.cfg.shift_len;
  assign codec.pattern_mask_en = cmd.cfg.pattern_mask_en;
  assign codec.chain_mask = cmd.chain_mask[NUM_CHAIN-1:0];
  assign codec.seed = cmd.cfg.seed;
  assign codec.prpg_load = state_q == ST_SEED;
  assign codec.misr_clear = state_q == ST_SEED;
  assign codec.lbist_shift = shift_strobe;
  assign codec.misr_enable = state_q == ST_SHIFT && phase_q != '0;
  assign codec.permit = permit_q;

endmodule
