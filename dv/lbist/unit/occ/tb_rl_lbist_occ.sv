// OCC unit testbench

`timescale 1ps / 1ps

module tb_rl_lbist_occ;

  localparam int CLK_HALF = 1176;
  localparam int CODEC_HALF = 1176;
  localparam int WAIT_LIMIT = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dom_clk = 1'b0;
  logic codec_clk = 1'b0;
  logic shift_gate_en = 1'b0;
  logic cut_clk;

  int dom_half = 1176;
  int dom_halves[4] = '{1176, 1500, 4000, 18816};
  logic stop_levels[2] = '{1'b1, 1'b0};
  bit dom_run = 1'b1;
  int passed = 0;
  int failed = 0;

  // Edge bookkeeping on the domain clock
  int dom_edges = 0;
  int pulse_edges[$];
  int done_edge = -1;
  bit watch = 1'b0;
  int cut_edges = 0;

  rl_lbist_occ_if occ_bus ();

  rl_lbist_occ u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .dom_clk(dom_clk),
      .codec_clk(codec_clk),
      .shift_gate_en(shift_gate_en),
      .cut_clk(cut_clk),
      .occ(occ_bus.occ)
  );

  // Clocks
  always #(CLK_HALF) clk = ~clk;

  initial begin
    #(CODEC_HALF / 3);
    forever #(CODEC_HALF) codec_clk = ~codec_clk;
  end

  always begin
    #(dom_half);
    if (dom_run) begin
      dom_clk = ~dom_clk;
    end
  end

  // Note every domain edge that carried a pulse and the edge at which done rose
  always @(posedge dom_clk) begin
    dom_edges++;
    #1;
    if (watch && cut_clk) begin
      pulse_edges.push_back(dom_edges);
    end
    if (watch && done_edge < 0 && u_dut.done_q) begin
      done_edge = dom_edges;
    end
  end

  always @(posedge cut_clk) cut_edges++;

  // Every cut_clk high phase is a whole half period of its source clock
  realtime rise_time;
  int narrow_pulses = 0;

  always @(posedge cut_clk) rise_time = $realtime;

  always @(negedge cut_clk) begin
    if ($realtime - rise_time < CODEC_HALF - 2) begin
      narrow_pulses++;
      $display("FAIL narrow cut_clk pulse of %0t ps at %0t", $realtime - rise_time, $time);
    end
  end

  // Checks
  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s (time %0t)", what, $time);
    end
  endtask

  task automatic clk_cycles(input int count);
    repeat (count) @(posedge clk);
    #10;
  endtask

  task automatic wait_level(ref logic signal, input logic value, output bit seen);
    seen = 1'b0;
    for (int cycle = 0; cycle < WAIT_LIMIT; cycle++) begin
      if (signal === value) begin
        seen = 1'b1;
        break;
      end
      clk_cycles(1);
    end
  endtask

  task automatic dom_cycles(input int count);
    repeat (count) @(posedge dom_clk);
    #10;
  endtask

  // Count cut_clk edges against dom_clk edges over a window
  task automatic check_pass_through(input string what);
    int start_dom;
    int start_cut;
    start_dom = dom_edges;
    start_cut = cut_edges;
    dom_cycles(20);
    check(cut_edges - start_cut == dom_edges - start_dom, {what, ": cut_clk follows dom_clk"});
  endtask

  task automatic check_silent(input int cycles, input string what);
    int start_cut;
    start_cut = cut_edges;
    clk_cycles(cycles);
    check(cut_edges == start_cut, {what, ": no cut_clk pulse"});
  endtask

  task automatic enter_test(input string what);
    bit seen;
    @(posedge clk);
    #10 occ_bus.test_mode = 1'b1;
    wait_level(occ_bus.test_ack, 1'b1, seen);
    check(seen, {what, ": test_ack rises"});
    check(u_dut.u_functional_gate.enable_latch === 1'b0 || !dom_run, {
          what, ": functional gate closed at test_ack"});
  endtask

  task automatic leave_test(input string what);
    bit seen;
    @(posedge clk);
    #10 occ_bus.test_mode = 1'b0;
    wait_level(occ_bus.test_ack, 1'b0, seen);
    check(seen, {what, ": test_ack falls"});
  endtask

  // One capture request with the rules of the OCC table
  task automatic capture(input int pulses, input string what);
    bit seen;
    int request_edge;
    pulse_edges.delete();
    done_edge = -1;
    occ_bus.two_pulse = pulses == 2;
    @(posedge clk);
    #10;
    request_edge = dom_edges;
    watch = 1'b1;
    occ_bus.request = 1'b1;
    wait_level(occ_bus.done, 1'b1, seen);
    check(seen, {what, ": done rises"});
    check(pulse_edges.size() == pulses, $sformatf(
          "%s: %0d pulses, seen %0d", what, pulses, pulse_edges.size()));
    if (pulse_edges.size() > 0) begin
      check(pulse_edges[0] - request_edge inside {3, 4}, $sformatf(
            "%s: first pulse at edge %0d after the request", what, pulse_edges[0] - request_edge));
      check(done_edge == pulse_edges[$] + 1, $sformatf(
            "%s: done at edge %0d, last pulse at %0d",
            what,
            done_edge - request_edge,
            pulse_edges[$] - request_edge
            ));
    end
    if (pulse_edges.size() == 2) begin
      check(pulse_edges[1] == pulse_edges[0] + 1, {what, ": pulses at consecutive edges"});
    end
    @(posedge clk);
    #10 occ_bus.request = 1'b0;
    wait_level(occ_bus.done, 1'b0, seen);
    check(seen, {what, ": done falls"});
    dom_cycles(4);
    check(pulse_edges.size() == pulses, {what, ": no pulse after done"});
    watch = 1'b0;
  endtask

  // Shift pulses through the shift gate
  task automatic shift_pulses(input int count, input int expected, input bit functional,
                              input string what);
    int start_cut;
    int start_dom;
    start_cut = cut_edges;
    start_dom = dom_edges;
    repeat (count) begin
      @(negedge codec_clk);
      shift_gate_en = 1'b1;
      @(negedge codec_clk);
      shift_gate_en = 1'b0;
      @(negedge codec_clk);
    end
    if (functional) begin
      expected += dom_edges - start_dom;
    end
    check(cut_edges - start_cut == expected, $sformatf(
          "%s: %0d cut_clk pulses, seen %0d", what, expected, cut_edges - start_cut));
  endtask

  task automatic reset_block(input int cycles);
    @(posedge clk);
    #10 rst_n = 1'b0;
    clk_cycles(cycles);
    @(posedge clk);
    #10 rst_n = 1'b1;
  endtask

  initial begin
    int start_cut;
    int release_edges;
    bit seen;
    occ_bus.test_mode = 1'b0;
    occ_bus.request   = 1'b0;
    occ_bus.two_pulse = 1'b1;
    $display("OCC unit test");

    // Reset release two domain edges after rst_n
    clk_cycles(4);
    @(posedge clk);
    #10 rst_n = 1'b1;
    release_edges = dom_edges;
    wait (u_dut.dom_rst_n === 1'b1);
    check(dom_edges - release_edges == 2, $sformatf(
          "reset releases at domain edge %0d", dom_edges - release_edges));

    $display("functional pass-through");
    check_pass_through("functional");
    shift_pulses(4, 0, 1'b1, "functional shift gate");

    foreach (dom_halves[index]) begin
      dom_half = dom_halves[index];
      $display("domain half period %0d ps", dom_half);
      enter_test($sformatf("entry %0d", dom_half));
      check_silent(40, "test mode idle");
      capture(2, $sformatf("two pulses %0d", dom_half));
      capture(1, $sformatf("one pulse %0d", dom_half));
      capture(2, $sformatf("two pulses again %0d", dom_half));
      shift_pulses(5, 5, 1'b0, "test-mode shift gate");
      leave_test($sformatf("exit %0d", dom_half));
      check_pass_through($sformatf("functional after exit %0d", dom_half));
    end
    dom_half = 1500;

    // Stop the domain clock after the first of two pulses, withdraw, restart
    $display("domain clock stopped mid-capture");
    enter_test("stop entry");
    pulse_edges.delete();
    occ_bus.two_pulse = 1'b1;
    watch = 1'b1;
    @(posedge clk);
    #10 occ_bus.request = 1'b1;
    wait (pulse_edges.size() == 1);
    #100 dom_run = 1'b0;
    clk_cycles(30);
    check(pulse_edges.size() == 1, "stopped: one pulse so far");
    occ_bus.request = 1'b0;
    clk_cycles(10);
    start_cut = cut_edges;
    dom_run   = 1'b1;
    dom_cycles(12);
    check(cut_edges == start_cut, "restarted: no stale pulse");
    check(occ_bus.done === 1'b0 && u_dut.done_q === 1'b0, "restarted: no stale done");
    watch = 1'b0;
    capture(2, "capture after restart");
    leave_test("stop exit");

    // Reset with the domain clock stopped high and low in test mode
    foreach (stop_levels[index]) begin
      $display("core reset with dom_clk stopped %0b", stop_levels[index]);
      enter_test("reset entry");
      wait (dom_clk === stop_levels[index]);
      #10 dom_run = 1'b0;
      @(posedge clk);
      #10 rst_n = 1'b0;
      #1;
      check(u_dut.state_q[1] === 1'b1, "reset opens the functional gate without a clock");
      clk_cycles(4);
      check(occ_bus.test_ack === 1'b0, "reset clears test_ack");
      occ_bus.test_mode = 1'b0;
      @(posedge clk);
      #10 rst_n = 1'b1;
      clk_cycles(10);
      dom_run = 1'b1;
      dom_cycles(4);
      check_pass_through("functional after reset");
    end

    // Reset with the codec clock stopped while shifting
    $display("core reset in mid-capture with the domain clock running");
    enter_test("reset capture entry");
    occ_bus.request = 1'b1;
    dom_cycles(3);
    reset_block(3);
    occ_bus.request   = 1'b0;
    occ_bus.test_mode = 1'b0;
    clk_cycles(10);
    check_pass_through("functional after mid-capture reset");

    check(narrow_pulses == 0, "no narrow cut_clk pulse");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "OCC unit test failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(200_000_000);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "OCC unit test timed out");
  end

endmodule
