// IEEE 1687 TDR driver

`timescale 1ps / 1ps

module tb_lbist_tdr
  import rl_lbist_pkg::*;
(
    input  logic   tck,
    input  longint cycle,
    output logic   tdr_rst_n,
    output logic   tdr_select,
    output logic   tdr_capture,
    output logic   tdr_shift,
    output logic   tdr_update,
    output logic   tdr_tdi,
    input  logic   tdr_tdo
);

  // Frame of the last scan, as captured
  logic [TDR_W-1:0] captured;
  int unsigned scans;
  bit busy;
  bit trace;

  // Time and clk cycle of the rising tck edge of the last Update-DR
  longint update_time;
  longint update_cycle;

  initial begin
    tdr_rst_n = 1'b1;
    #1 tdr_rst_n = 1'b0;
  end

  initial begin
    tdr_select = 1'b0;
    tdr_capture = 1'b0;
    tdr_shift = 1'b0;
    tdr_update = 1'b0;
    tdr_tdi = 1'b0;
    scans = 0;
    busy = 1'b0;
    update_time = 0;
    update_cycle = -1;
    trace = $test$plusargs("tdr_trace");
  end

  // Frame of an access
  function automatic logic [TDR_W-1:0] frame(input bit write, input logic [APB_ADDR_W-1:0] address,
                                             input logic [APB_DATA_W-1:0] data);
    logic [TDR_W-1:0] value;
    value = '0;
    value[APB_DATA_W-1:0] = data;
    value[TDR_ADDR_LSB+:WORD_ADDR_W] = address[APB_ADDR_W-1:2];
    value[TDR_WRITE_BIT] = write;
    return value;
  endfunction

  // Idle cycles with the TDR deselected
  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge tck);
      tdr_select  = 1'b0;
      tdr_capture = 1'b0;
      tdr_shift   = 1'b0;
      tdr_update  = 1'b0;
    end
  endtask

  // Request to the scan process
  bit request = 1'b0;
  logic [TDR_W-1:0] request_data;
  int unsigned request_shifts;
  bit request_update;

  // One DR scan: Capture-DR, shift_count Shift-DR cycles, then Update-DR if update is set. The
  // TAP states change after a falling edge and act at the next rising edge; tdr_tdo is read
  // before each shifting edge. Bits past the frame are shifted as zero. One process does the
  // work, so that the call sites stay small.
  task automatic scan(input logic [TDR_W-1:0] data, input int unsigned shift_count,
                      input bit update, output logic [TDR_W-1:0] seen);
    wait (!busy);
    busy = 1'b1;
    request_data = data;
    request_shifts = shift_count;
    request_update = update;
    request = 1'b1;
    wait (!request);
    seen = captured;
    busy = 1'b0;
  endtask

  initial begin
    logic [TDR_W-1:0] seen;
    forever begin
      wait (request);
      seen = '0;

      // Capture-DR
      @(negedge tck);
      tdr_select  = 1'b1;
      tdr_capture = 1'b1;
      tdr_shift   = 1'b0;
      tdr_update  = 1'b0;

      // Shift-DR
      for (int unsigned bit_index = 0; bit_index < request_shifts; bit_index++) begin
        @(negedge tck);
        tdr_capture = 1'b0;
        tdr_shift   = 1'b1;
        if (bit_index < TDR_W) seen[bit_index] = tdr_tdo;
        tdr_tdi = bit_index < TDR_W ? request_data[bit_index] : 1'b0;
      end

      // Exit1-DR, then Update-DR
      @(negedge tck);
      tdr_capture = 1'b0;
      tdr_shift   = 1'b0;
      if (request_update) begin
        @(negedge tck);
        tdr_update = 1'b1;
        @(posedge tck);
        update_time  = $time;
        update_cycle = cycle;
        @(negedge tck);
        tdr_update = 1'b0;
      end
      tdr_select = 1'b0;
      captured   = seen;
      scans++;
      if (trace)
        $display(
            "tdr scan shifts %0d update %0b sent 0x%011h captured 0x%011h",
            request_shifts,
            request_update,
            request_data,
            seen
        );
      request = 1'b0;
    end
  end

  // Full 43-bit access; returns the frame captured at its start
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] data, output logic [TDR_W-1:0] seen);
    scan(frame(write, address, data), TDR_W, 1'b1, seen);
  endtask

  // TDR reset held for a number of tck cycles, synchronous to tck
  task automatic reset(input int unsigned cycles);
    @(negedge tck);
    tdr_rst_n = 1'b0;
    repeat (cycles) @(negedge tck);
    tdr_rst_n = 1'b1;
  endtask

endmodule
