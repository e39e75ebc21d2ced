// Fail log to the register file

interface rl_log_if #(
    parameter int NUM_MEM = rl_pkg::DEFAULT_NUM_MEM,
    parameter int FIFO_DEPTH = rl_pkg::DEFAULT_FIFO_DEPTH
);
  import rl_pkg::*;

  // Control
  logic clear;
  logic stream_enable;
  logic [HOLD_TIMEOUT_W-1:0] hold_timeout;

  // Register-window readout
  logic pop;
  logic head_valid;
  record_t head;

  // Counters and flags
  logic [$clog2(FIFO_DEPTH+1)-1:0] count;
  logic [DROP_COUNT_W-1:0] dropped;
  logic overflow;
  logic [NUM_MEM-1:0] mem_fail;

  modport access (
      output clear, stream_enable, hold_timeout, pop,
      input head_valid, head, count, dropped, overflow, mem_fail
  );
  modport ora(
      input clear, stream_enable, hold_timeout, pop,
      output head_valid, head, count, dropped, overflow, mem_fail
  );
endinterface
