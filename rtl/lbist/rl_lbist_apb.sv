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
  logic setup_seen;
  logic access_phase;

  // Transfer as presented in its setup phase
  logic apb_write;
  logic [WORD_ADDR_W-1:0] apb_addr;
  logic [APB_DATA_W-1:0] apb_wdata;
  logic apb_strobe_all;
  logic [APB_DATA_W-1:0] read_data;

  assign setup_phase = psel && !penable;
  assign setup_addr  = paddr[APB_ADDR_W-1:2];

  // Capture the setup phase even in reset, and keep it while the access phase waits for the
  // reset to end, so that an access phase in the first cycle after reset is served with its
  // own address and data.
  always_ff @(posedge clk) begin
    if (setup_phase) begin
      setup_seen <= 1'b1;
      apb_write <= pwrite;
      apb_addr <= paddr[APB_ADDR_W-1:2];
      apb_wdata <= pwdata;
      apb_strobe_all <= &pstrb;
      read_data <= pwrite ? '0 : setup_rdata;
    end else if (!rst_n && !psel) begin
      setup_seen <= 1'b0;
      apb_write <= 1'b0;
      apb_addr <= '0;
      apb_wdata <= '0;
      apb_strobe_all <= 1'b0;
      read_data <= '0;
    end else if (rst_n && (!psel || penable)) begin
      setup_seen <= 1'b0;
    end
  end

  // Serve APB first, the TDR in a cycle without an access phase. The arbiter follows the
  // registered setup so that no input reaches the register file select.
  assign access_phase = setup_seen && psel && penable && rst_n;
  assign tdr_grant = tdr_pending && !setup_seen;
  assign access_valid = access_phase || tdr_grant;
  assign access_source = setup_seen ? SRC_APB : SRC_TDR;
  assign access_write = setup_seen ? apb_write : tdr_write;
  assign access_addr = setup_seen ? apb_addr : tdr_addr;
  assign access_wdata = setup_seen ? apb_wdata : tdr_wdata;
  assign access_strobe_all = setup_seen ? apb_strobe_all : 1'b1;

  // Respond with no wait states, never in reset
  assign pready = rst_n;
  assign pslverr = access_phase && (access_code != ERR_NONE);
  assign prdata = read_data;

endmodule
