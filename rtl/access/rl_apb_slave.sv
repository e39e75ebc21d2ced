// APB4 slave

module rl_apb_slave
  import rl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // Address bits 1:0 and PPROT bits 2:1 are ignored
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [APB_PROT_W-1:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Register access
    output logic                     request,
    output logic                     request_write,
    output logic    [APB_ADDR_W-1:2] request_addr,
    output logic    [APB_DATA_W-1:0] request_wdata,
    output logic    [APB_STRB_W-1:0] request_strobe,
    output logic                     request_privileged,
    input  logic                     grant,
    input  logic                     response_valid,
    input  source_e                  response_source,
    input  logic    [APB_DATA_W-1:0] response_data,
    input  logic                     response_error
);

  localparam int PPROT_PRIVILEGED_BIT = 0;

  logic issued;

  // Request once per transfer, in its access phase
  assign request = psel && penable && !issued;
  assign request_write = pwrite;
  assign request_addr = paddr[APB_ADDR_W-1:2];
  assign request_wdata = pwdata;
  assign request_strobe = pwrite ? pstrb : '0;
  assign request_privileged = pprot[PPROT_PRIVILEGED_BIT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= 1'b0;
    end else if (grant) begin
      issued <= 1'b1;
    end else if (pready) begin
      issued <= 1'b0;
    end
  end

  // Registered response, PREADY stays low in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
    end else begin
      pready  <= response_valid && (response_source == SRC_APB);
      pslverr <= response_valid && (response_source == SRC_APB) && response_error;
      if (response_valid && response_source == SRC_APB) begin
        prdata <= response_data;
      end
    end
  end

endmodule
