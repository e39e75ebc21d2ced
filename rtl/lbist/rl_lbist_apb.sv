// Logic BIST APB4 slave and access arbiter

module rl_lbist_apb
  import rl_lbist_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // Address bits 1:0 are ignored
    input  logic [APB_ADDR_W-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // TDR access waiting for its cycle
    input  logic                   tdr_pending,
    input  logic                   tdr_write,
    input  logic [WORD_ADDR_W-1:0] tdr_addr,
    input  logic [ APB_DATA_W-1:0] tdr_wdata,
    output logic                   tdr_grant,

    // Setup-phase read
    output logic [WORD_ADDR_W-1:0] setup_addr,
    input  logic [ APB_DATA_W-1:0] setup_rdata,

    // Access served this cycle
    output logic                             access_valid,
    output access_source_e                   access_source,
    output logic                             access_write,
    output logic           [WORD_ADDR_W-1:0] access_addr,
    output logic           [ APB_DATA_W-1:0] access_wdata,
    output logic                             access_strobe_all,
    input  error_e                           access_code
);

  logic setup_phase;
  logic access_phase;

  // Transfer as presented in its setup phase
  logic apb_write;
  logic [WORD_ADDR_W-1:0] apb_addr;
  logic [APB_DATA_W-1:0] apb_wdata;
  logic apb_strobe_all;
  logic [APB_DATA_W-1:0] read_data;

  assign setup_phase  = psel && !penable;
  assign access_phase = rst_n && psel && penable;
  assign setup_addr   = paddr[APB_ADDR_W-1:2];

  // Capture the setup phase even in the last reset cycle, so that an access phase in the
  // first cycle after reset is served with its own address and data.
  always_ff @(posedge clk) begin
    if (setup_phase) begin
      apb_write <= pwrite;
      apb_addr <= paddr[APB_ADDR_W-1:2];
      apb_wdata <= pwdata;
      apb_strobe_all <= &pstrb;
      read_data <= pwrite ? '0 : setup_rdata;
    end else if (!rst_n) begin
      apb_write <= 1'b0;
      apb_addr <= '0;
      apb_wdata <= '0;
      apb_strobe_all <= 1'b0;
      read_data <= '0;
    end
  end

  // Serve APB first, the TDR in a cycle without an access phase
  assign tdr_grant = tdr_pending && !access_phase;
  assign access_valid = access_phase || tdr_grant;
  assign access_source = access_phase ? SRC_APB : SRC_TDR;
  assign access_write = access_phase ? apb_write : tdr_write;
  assign access_addr = access_phase ? apb_addr : tdr_addr;
  assign access_wdata = access_phase ? apb_wdata : tdr_wdata;
  assign access_strobe_all = access_phase ? apb_strobe_all : 1'b1;

  // Respond with no wait states, never in reset
  assign pready = rst_n;
  assign pslverr = access_phase && (access_code != ERR_NONE);
  assign prdata = read_data;

endmodule
