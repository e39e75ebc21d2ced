// Pulse monitor of one cut_clk

`timescale 1ps / 1ps

module tb_lbist_clock_monitor
  import tb_lbist_tb_pkg::*;
#(
    parameter int DOMAIN = 0
) (
    input  logic          cut_clk,
    input  logic          dom_clk,
    input  logic          clk,
    input  logic          scan_clk,
    input  logic          cut_scan_enable,
    input  bit            enable,
    input  bit            session,
    input  bit            capture_window,
    input  int unsigned   pulses,
    input  int unsigned   dom_period,
    input  int unsigned   clk_period,
    input  int unsigned   scan_period,
    input  longint        cycle,
    input  int unsigned   clear_count,
    output clock_report_t report
);

  typedef enum int {
    KIND_CAPTURE,
    KIND_SHIFT,
    KIND_GLITCH
  } kind_e;

  typedef struct {
    longint rise;
    kind_e  kind;
    bit     shift_window;
    bit     in_session;
    bit     in_capture;
  } pulse_t;

  // What the monitor saw since the last clear, and errors since the start
  int errors;
  int all_errors = 0;
  int capture_trains;
  int capture_pulses;
  int bad_trains;
  int shift_pulses;
  int dom_pulses;
  int window_errors;
  int width_errors;
  int spacing_errors;
  int functional_missing;
  int longest_train;
  longint min_width;
  longint last_spacing;
  longint last_dom_pulse;
  longint last_shift_pulse;
  longint last_dom_pulse_cycle;
  int last_train_length;
  bit unknown_seen;

  // Recent source edges and pulses
  longint dom_rise[2];
  longint clk_rise[2];
  longint scan_rise[2];
  longint cut_rise;
  bit cut_rise_window;
  bit cut_rise_session;
  bit cut_rise_capture;
  logic enable_before;
  longint enable_change;
  pulse_t recent[8];
  int recent_next;

  // Capture train in progress
  int train_length;
  bit train_exempt;
  longint train_first;

  function automatic void clear();
    errors = 0;
    capture_trains = 0;
    capture_pulses = 0;
    bad_trains = 0;
    shift_pulses = 0;
    dom_pulses = 0;
    window_errors = 0;
    width_errors = 0;
    spacing_errors = 0;
    functional_missing = 0;
    longest_train = 0;
    min_width = 0;
    last_spacing = 0;
    last_dom_pulse = 0;
    last_shift_pulse = 0;
    last_dom_pulse_cycle = -1;
    last_train_length = 0;
    unknown_seen = 1'b0;
  endfunction

  function automatic void error(input string message);
    errors++;
    all_errors++;
    $display("[%0d] ERROR: cut_clk[%0d] %s", cycle, DOMAIN, message);
  endfunction

  initial begin
    clear();
    foreach (dom_rise[index]) begin
      dom_rise[index]  = -1;
      clk_rise[index]  = -1;
      scan_rise[index] = -1;
    end
    cut_rise = -1;
    recent_next = 0;
    foreach (recent[index]) recent[index].rise = -1;
    train_length  = 0;
    train_exempt  = 1'b1;
    enable_before = 1'b0;
    enable_change = -1;
  end

  // Clear on request. An always block here is taken by Verilator as combinational logic,
  // which never runs because clear reads nothing, so the wait is written out.
  initial begin
    forever begin
      @(clear_count);
      clear();
    end
  end

  assign report = '{
          errors: errors,
          all_errors: all_errors,
          capture_trains: capture_trains,
          capture_pulses: capture_pulses,
          bad_trains: bad_trains,
          shift_pulses: shift_pulses,
          dom_pulses: dom_pulses,
          window_errors: window_errors,
          width_errors: width_errors,
          spacing_errors: spacing_errors,
          functional_missing: functional_missing,
          longest_train: longest_train,
          last_train_length: last_train_length,
          min_width: min_width,
          last_spacing: last_spacing,
          last_dom_pulse: last_dom_pulse,
          last_dom_pulse_cycle: last_dom_pulse_cycle,
          last_shift_pulse: last_shift_pulse
      };

  // Record source edges
  always @(posedge clk) begin
    clk_rise[1] = clk_rise[0];
    clk_rise[0] = $time;
  end

  always @(posedge scan_clk) begin
    scan_rise[1] = scan_rise[0];
    scan_rise[0] = $time;
  end

  // Keep the scan enable as it stood at the start of each time step
  initial begin
    forever begin
      @(cut_scan_enable);
      if (enable_change != $time) enable_before = !cut_scan_enable;
      enable_change = $time;
    end
  end

  function automatic bit shift_window_now();
    return enable_change == $time ? enable_before : cut_scan_enable === 1'b1;
  endfunction

  always @(posedge cut_clk) begin
    cut_rise = $time;
    cut_rise_window = shift_window_now();
    cut_rise_session = session;
    cut_rise_capture = capture_window;
  end

  // Classify each pulse when it ends, once every edge of its longint step has been seen
  always @(negedge cut_clk) begin
    bit from_dom;
    bit from_codec;
    longint width;
    longint limit;
    pulse_t pulse;
    if (enable && cut_rise >= 0) begin
      from_dom = cut_rise == dom_rise[0] || cut_rise == dom_rise[1];
      from_codec = cut_rise == clk_rise[0] || cut_rise == clk_rise[1] ||
          cut_rise == scan_rise[0] || cut_rise == scan_rise[1];
      width = $time - cut_rise;
      pulse.rise = cut_rise;
      pulse.shift_window = cut_rise_window;
      pulse.in_session = cut_rise_session;
      pulse.in_capture = cut_rise_capture;
      if (from_codec && (cut_rise_window || !from_dom)) begin
        pulse.kind = KIND_SHIFT;
      end else if (from_dom) begin
        pulse.kind = KIND_CAPTURE;
      end else begin
        pulse.kind = KIND_GLITCH;
      end

      // Width against half the shorter period of the sources
      limit = dom_period;
      if (cut_rise == scan_rise[0] || cut_rise == scan_rise[1]) begin
        if (scan_period < limit) limit = scan_period;
      end else if (clk_period < limit) begin
        limit = clk_period;
      end
      if (min_width == 0 || width < min_width) min_width = width;
      if (2 * width < limit) begin
        width_errors++;
        error($sformatf(
              "pulse of %0d ps at %0t is narrower than half of %0d ps", width, cut_rise, limit));
      end

      case (pulse.kind)
        KIND_SHIFT: begin
          shift_pulses++;
          last_shift_pulse = cut_rise;
          if (!cut_rise_window) begin
            window_errors++;
            error($sformatf("shift pulse at %0t outside a shift window", cut_rise));
          end else if (cut_rise_capture) begin
            window_errors++;
            error($sformatf("shift pulse at %0t during a capture", cut_rise));
          end
        end
        KIND_CAPTURE: begin
          dom_pulses++;
          last_dom_pulse = cut_rise;
          last_dom_pulse_cycle = cycle;
        end
        default: begin
          window_errors++;
          error($sformatf("pulse at %0t on no source clock edge", cut_rise));
        end
      endcase
      recent[recent_next] = pulse;
      recent_next = (recent_next + 1) % 8;
    end
  end

  function automatic bit find_capture(input longint rise, output pulse_t pulse);
    foreach (recent[index]) begin
      if (recent[index].rise == rise && recent[index].kind == KIND_CAPTURE) begin
        pulse = recent[index];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Follow trains of dom_clk pulses, deciding each edge at the next one
  always @(posedge dom_clk) begin
    pulse_t pulse;
    longint previous;
    previous = dom_rise[0];
    dom_rise[1] = dom_rise[0];
    dom_rise[0] = $time;
    if ($isunknown(cut_clk) && enable && !unknown_seen) begin
      unknown_seen = 1'b1;
      error("is unknown");
    end
    if (enable && previous >= 0) begin
      if (find_capture(previous, pulse)) begin
        if (train_length == 0) begin
          train_exempt = !pulse.in_session;
          train_first  = previous;
        end
        train_length++;
        if (train_length == 2) begin
          last_spacing = previous - train_first;
          if (!train_exempt && pulses == 2 && last_spacing != dom_period) begin
            spacing_errors++;
            error($sformatf(
                  "launch to capture %0d ps, not one period of %0d ps", last_spacing, dom_period));
          end
        end
        if (pulse.shift_window && pulse.in_session && !train_exempt && !pulse.in_capture) begin
          window_errors++;
          error($sformatf("capture pulse at %0t inside a shift window", previous));
        end
      end else begin
        if (train_length > 0) end_train();
        if (!session) functional_missing++;
      end
    end
  end

  function automatic void end_train();
    last_train_length = train_length;
    if (train_length > longest_train) longest_train = train_length;
    if (!train_exempt) begin
      if (train_length == pulses) begin
        capture_trains++;
        capture_pulses += train_length;
      end else begin
        bad_trains++;
        error($sformatf(
              "train of %0d pulses from %0t, expected %0d", train_length, train_first, pulses));
      end
    end
    train_length = 0;
  endfunction

  // A train still running when the session closes is the return to functional mode
  always @(negedge session) begin
    if (train_length > 0) train_exempt = 1'b1;
  end

endmodule
