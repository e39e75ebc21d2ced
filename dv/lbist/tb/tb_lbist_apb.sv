// APB4 driver

`timescale 1ps / 1ps

module tb_lbist_apb
  import rl_lbist_pkg::*;
(
    input  logic                    clk,
    input  longint                  cycle,
    output logic                    psel,
    output logic                    penable,
    output logic                    pwrite,
    output logic   [APB_ADDR_W-1:0] paddr,
    output logic   [APB_DATA_W-1:0] pwdata,
    output logic   [APB_STRB_W-1:0] pstrb,
    output logic   [APB_PROT_W-1:0] pprot,
    input  logic   [APB_DATA_W-1:0] prdata,
    input  logic                    pready,
    input  logic                    pslverr
);

  // Longest wait for pready before a transfer is abandoned
  int unsigned max_wait = 2000;
  bit trace;

  // Request to the bus process
  bit busy;
  bit request;
  bit request_write;
  longint request_cycle;
  logic [APB_ADDR_W-1:0] request_address;
  logic [APB_DATA_W-1:0] request_data;
  logic [APB_STRB_W-1:0] request_strobe;

  // Response of the last transfer
  logic [APB_DATA_W-1:0] response_data;
  bit response_error;
  bit response_timeout;
  bit response_late;
  longint response_cycle;
  int unsigned transfers;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    busy = 1'b0;
    request = 1'b0;
    transfers = 0;
    trace = $test$plusargs("apb_trace");
  end

  // Drive on the falling edge, sample on the rising edge. Blocking writes keep back-to-back
  // transfers in order within one time step.
  initial begin
    forever begin
      @(negedge clk);
      if (!request || (request_cycle >= 0 && cycle < request_cycle - 1)) begin
        psel = 1'b0;
        penable = 1'b0;
        pwrite = 1'b0;
        pstrb = '0;
        continue;
      end
      response_late = request_cycle >= 0 && cycle > request_cycle - 1;

      // Setup phase
      psel = 1'b1;
      penable = 1'b0;
      pwrite = request_write;
      paddr = request_address;
      pwdata = request_write ? request_data : $urandom();
      pstrb = request_strobe;
      pprot = 3'b010;
      @(posedge clk);

      // Access phase, held until pready
      @(negedge clk);
      penable = 1'b1;
      response_timeout = 1'b1;
      for (int unsigned waited = 0; waited <= max_wait; waited++) begin
        @(posedge clk);
        if (pready === 1'b1) begin
          response_timeout = 1'b0;
          break;
        end
      end
      response_cycle = cycle;
      response_data  = prdata;
      response_error = pslverr === 1'b1 && !response_timeout;
      transfers++;
      if (trace)
        $display(
            "[%0d] apb %s 0x%03h data 0x%08h strobe %b error %0b",
            cycle,
            request_write ? "write" : "read",
            request_address,
            request_write ? request_data : response_data,
            request_strobe,
            response_error
        );
      request = 1'b0;
    end
  end

  // One transfer. With access_cycle >= 0 its access phase is placed in that clk cycle; with
  // -1 the setup phase is driven in the current cycle, so calls made right after a rising edge
  // give back-to-back transfers. Returns the cycle of the access phase.
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] data, input logic [APB_STRB_W-1:0] strobe,
                          input longint access_cycle, output logic [APB_DATA_W-1:0] read_data,
                          output bit error, output longint done_cycle, output bit timeout);
    while (busy) @(posedge clk);
    busy = 1'b1;
    request_write = write;
    request_address = address;
    request_data = data;
    request_strobe = strobe;
    request_cycle = access_cycle;
    request = 1'b1;
    wait (!request);
    read_data = response_data;
    error = response_error;
    done_cycle = response_cycle;
    timeout = response_timeout || (access_cycle >= 0 && response_late);
    busy = 1'b0;
  endtask

endmodule
