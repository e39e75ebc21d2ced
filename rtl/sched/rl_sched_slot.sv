// Scheduler slot control

module rl_sched_slot
  import rl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Admission
    input logic                     admit,
    input logic                     stats_valid,
    input logic      [ GROUP_W-1:0] stats_group,
    input logic      [ DEPTH_W-1:0] stats_max_depth,
    input logic      [ WIDTH_W-1:0] stats_max_width,
    input logic                     stats_serial,
    input prog_sel_e                program_select,
    input logic      [RETEST_W-1:0] retest,

    // Run control
    input logic abort,
    input logic grant,

    // Sequencer
    input  logic      seq_done,
    input  logic      op_read,
    output logic      start,
    output slot_cfg_t cfg,
    output logic      stop,
    output logic      hold,
    output logic      lane_hold,
    output logic      result_valid,
    output logic      result_fail,

    // Lanes of the slot
    input logic lanes_fail,
    input logic lanes_hold,
    input logic log_hold,
    input logic lanes_idle,

    // Slot state
    output logic free,
    output logic finishing,
    output logic stopped
);

  localparam int DRAIN_CYCLES = CMP_LAT + 2;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_ADMIT,
    SLOT_RUN,
    SLOT_DRAIN,
    SLOT_FINISH
  } slot_state_e;

  slot_state_e state_q;
  logic [DRAIN_W-1:0] drain_count_q;
  logic lanes_idle_q;
  logic [CMP_LAT-1:0] read_pending;
  logic run_stop;
  logic skip_start;

  assign free = (state_q == SLOT_FREE);
  assign finishing = (state_q == SLOT_FINISH);

  // Stop a running group that has not ended by itself
  assign run_stop = abort && (state_q == SLOT_RUN) && !seq_done;

  // Skip the start of aborted and empty groups
  assign skip_start = stopped || abort || (stats_max_depth == '0);

  // Pass the lane hold on without a register. Each lane_hold is registered in its lane, so the
  // path is an OR of the slot's lanes, and the lane queues count on the cycle it saves.
  assign lane_hold = lanes_hold;

  // Slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SLOT_FREE;
      drain_count_q <= '0;
      start <= 1'b0;
      stop <= 1'b0;
      stopped <= 1'b0;
    end else begin
      start <= 1'b0;
      stop  <= run_stop;
      if (run_stop || (abort && state_q == SLOT_ADMIT)) begin
        stopped <= 1'b1;
      end
      case (state_q)
        SLOT_FREE: begin
          if (admit) begin
            state_q <= SLOT_ADMIT;
          end
        end
        SLOT_ADMIT: begin
          if (stats_valid) begin
            if (skip_start) begin
              state_q <= SLOT_DRAIN;
              drain_count_q <= DRAIN_W'(DRAIN_CYCLES);
            end else begin
              state_q <= SLOT_RUN;
              start   <= 1'b1;
            end
          end
        end
        SLOT_RUN: begin
          if (seq_done) begin
            state_q <= SLOT_DRAIN;
            drain_count_q <= DRAIN_W'(DRAIN_CYCLES);
          end
        end
        SLOT_DRAIN: begin
          if (drain_count_q != '0) begin
            drain_count_q <= drain_count_q - 1'b1;
          end else if (lanes_idle_q) begin
            state_q <= SLOT_FINISH;
          end
        end
        SLOT_FINISH: begin
          if (grant) begin
            state_q <= SLOT_FREE;
            stopped <= 1'b0;
          end
        end
        default: state_q <= SLOT_FREE;
      endcase
    end
  end

  // Hold the group parameters while the slot runs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= '0;
    end else if (state_q == SLOT_ADMIT && stats_valid) begin
      cfg.group <= stats_group;
      cfg.max_depth <= stats_max_depth;
      cfg.max_width <= stats_max_width;
      cfg.serial <= stats_serial;
      cfg.program_select <= program_select;
      cfg.retest <= retest;
    end
  end

  // Delay each read to its compare result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= '0;
      result_valid <= 1'b0;
      result_fail <= 1'b0;
      hold <= 1'b0;
      lanes_idle_q <= 1'b0;
    end else begin
      read_pending <= {read_pending[CMP_LAT-2:0], op_read};
      result_valid <= read_pending[CMP_LAT-1];
      result_fail <= read_pending[CMP_LAT-1] && lanes_fail;
      hold <= log_hold;
      lanes_idle_q <= lanes_idle;
    end
  end

endmodule
