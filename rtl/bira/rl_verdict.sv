// Per-memory verdict

module rl_verdict
  import rl_pkg::*;
#(
    parameter int NUM_MEM = DEFAULT_NUM_MEM,
    parameter mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = DEFAULT_MEM_TABLE[NUM_MEM-1:0],
    parameter bit HAS_BIRA = BUILD_HAS_BIRA
) (
    input logic clk,
    input logic rst_n,
    input logic confirm_run,
    input logic [NUM_MEM-1:0] lane_tested,
    input logic [NUM_MEM-1:0] lane_incomplete,
    input logic [NUM_MEM-1:0] mem_fail,
    rl_bira_if.verdict bira,
    output verdict_e [NUM_MEM-1:0] verdict
);

  verdict_e [NUM_MEM-1:0] verdict_next;
  logic [NUM_MEM-1:0] repairable_before;
  logic [NUM_MEM-1:0] unrepairable_before;

  // Remember the verdicts that a memory passing a confirmation run keeps. In the run_start
  // cycle the verdicts still show the previous run, because the run clears its flags a
  // cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repairable_before   <= '0;
      unrepairable_before <= '0;
    end else if (bira.run_start) begin
      for (int mem = 0; mem < NUM_MEM; mem++) begin
        if (bira.run_lanes[mem]) begin
          repairable_before[mem] <= HAS_BIRA && confirm_run
              && verdict[mem] inside {VERDICT_REPAIRABLE, VERDICT_UNCONFIRMED};
          unrepairable_before[mem] <= HAS_BIRA && confirm_run
              && verdict[mem] == VERDICT_UNREPAIRABLE;
        end
      end
    end
  end

  // Classify each memory
  always_comb begin
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      if (!lane_tested[mem]) begin
        verdict_next[mem] = VERDICT_NOT_TESTED;
      end else if (lane_incomplete[mem]) begin
        verdict_next[mem] = VERDICT_INCOMPLETE;
      end else if (!mem_fail[mem] && repairable_before[mem]) begin
        verdict_next[mem] = VERDICT_REPAIRABLE;
      end else if (!mem_fail[mem] && unrepairable_before[mem]) begin
        verdict_next[mem] = VERDICT_UNREPAIRABLE;
      end else if (!mem_fail[mem]) begin
        verdict_next[mem] = VERDICT_PASS;
      end else if (HAS_BIRA && bira.analyzed[mem] && !bira.repairable[mem]) begin
        verdict_next[mem] = VERDICT_UNREPAIRABLE;
      end else if (HAS_BIRA && bira.analyzed[mem]) begin
        // A located serial failure names the first faulty cell of its word, not the last, so
        // a failing serial memory is repairable only once a confirmation run passes
        verdict_next[mem] = MEM_TABLE[mem].serial ? VERDICT_UNCONFIRMED : VERDICT_REPAIRABLE;
      end else begin
        // A failing memory reads as FAIL until its analysis ends
        verdict_next[mem] = VERDICT_FAIL;
      end
    end
  end

  // Register the verdicts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict <= '{default: VERDICT_NOT_TESTED};
    end else begin
      verdict <= verdict_next;
    end
  end

endmodule
