// Logic BIST access unit

module rl_lbist_access
  import rl_lbist_pkg::*;
#(
    parameter int NUM_CHAIN = DEFAULT_NUM_CHAIN,
    parameter int NUM_SCAN_IN = DEFAULT_NUM_SCAN_IN,
    parameter int NUM_SCAN_OUT = DEFAULT_NUM_SCAN_OUT,
    parameter int NUM_DOMAIN = DEFAULT_NUM_DOMAIN,
    parameter int MAX_SHIFT = DEFAULT_MAX_SHIFT,
    parameter bit HAS_TDR = BUILD_HAS_TDR
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection is ignored
    input  logic [APB_PROT_W-1:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    // IEEE 1687 TDR client
    input  logic tck,
    input  logic tdr_rst_n,
    input  logic tdr_select,
    input  logic tdr_capture,
    input  logic tdr_shift,
    input  logic tdr_update,
    input  logic tdr_tdi,
    output logic tdr_tdo,

    // Power-on program ties
    input  logic                  autostart,
    input  logic [   SHIFT_W-1:0] por_shift_len,
    input  logic [ PATTERN_W-1:0] por_pattern_count,
    input  logic [ TIMEOUT_W-1:0] por_capture_timeout,
    input  logic [    PRPG_W-1:0] por_seed,
    input  logic [    MISR_W-1:0] por_signature,
    input  logic [ NUM_CHAIN-1:0] por_chain_mask,
    input  logic [NUM_DOMAIN-1:0] por_domain_mask,
    input  logic [ DIVIDER_W-1:0] por_divider,
    input  logic [  SETTLE_W-1:0] por_settle,
    output logic                  lbist_done,
    output logic                  lbist_pass,

    rl_lbist_cmd_if.access cmd
);

  // TDR access waiting for its cycle
  logic tdr_pending;
  logic tdr_write;
  logic [WORD_ADDR_W-1:0] tdr_addr;
  logic [APB_DATA_W-1:0] tdr_wdata;
  logic tdr_grant;

  // Access served this cycle
  logic access_valid;
  access_source_e access_source;
  logic access_write;
  logic [WORD_ADDR_W-1:0] access_addr;
  logic [APB_DATA_W-1:0] access_wdata;
  logic access_strobe_all;
  error_e access_code;
  logic [APB_DATA_W-1:0] access_rdata;

  // Setup-phase read
  logic [WORD_ADDR_W-1:0] setup_addr;
  logic [APB_DATA_W-1:0] setup_rdata;

  // APB slave and arbiter
  rl_lbist_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .tdr_pending(tdr_pending),
      .tdr_write(tdr_write),
      .tdr_addr(tdr_addr),
      .tdr_wdata(tdr_wdata),
      .tdr_grant(tdr_grant),
      .setup_addr(setup_addr),
      .setup_rdata(setup_rdata),
      .access_valid(access_valid),
      .access_source(access_source),
      .access_write(access_write),
      .access_addr(access_addr),
      .access_wdata(access_wdata),
      .access_strobe_all(access_strobe_all),
      .access_code(access_code)
  );

  // Registers, checks and power-on program
  rl_lbist_regs #(
      .NUM_CHAIN(NUM_CHAIN),
      .NUM_SCAN_IN(NUM_SCAN_IN),
      .NUM_SCAN_OUT(NUM_SCAN_OUT),
      .NUM_DOMAIN(NUM_DOMAIN),
      .MAX_SHIFT(MAX_SHIFT),
      .HAS_TDR(HAS_TDR)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .access_valid(access_valid),
      .access_source(access_source),
      .access_write(access_write),
      .access_addr(access_addr),
      .access_wdata(access_wdata),
      .access_strobe_all(access_strobe_all),
      .access_code(access_code),
      .access_rdata(access_rdata),
      .setup_addr(setup_addr),
      .setup_rdata(setup_rdata),
      .autostart(autostart),
      .por_shift_len(por_shift_len),
      .por_pattern_count(por_pattern_count),
      .por_capture_timeout(por_capture_timeout),
      .por_seed(por_seed),
      .por_signature(por_signature),
      .por_chain_mask(por_chain_mask),
      .por_domain_mask(por_domain_mask),
      .por_divider(por_divider),
      .por_settle(por_settle),
      .lbist_done(lbist_done),
      .lbist_pass(lbist_pass),
      .irq(irq),
      .cmd(cmd)
  );

  // TDR client, or its ports tied off
  if (HAS_TDR) begin : g_tdr
    rl_lbist_tdr u_tdr (
        .tck(tck),
        .tdr_rst_n(tdr_rst_n),
        .tdr_select(tdr_select),
        .tdr_capture(tdr_capture),
        .tdr_shift(tdr_shift),
        .tdr_update(tdr_update),
        .tdr_tdi(tdr_tdi),
        .tdr_tdo(tdr_tdo),
        .clk(clk),
        .rst_n(rst_n),
        .pending(tdr_pending),
        .pending_write(tdr_write),
        .pending_addr(tdr_addr),
        .pending_wdata(tdr_wdata),
        .grant(tdr_grant),
        .grant_rdata(access_rdata),
        .grant_rejected(access_code != ERR_NONE)
    );
  end else begin : g_no_tdr
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_tdr;
    assign unused_tdr = &{1'b0, tck, tdr_rst_n, tdr_select, tdr_capture, tdr_shift, tdr_update,
                          tdr_tdi, tdr_grant, access_rdata};
    /* verilator lint_on UNUSEDSIGNAL */

    assign tdr_tdo = 1'b0;
    assign tdr_pending = 1'b0;
    assign tdr_write = 1'b0;
    assign tdr_addr = '0;
    assign tdr_wdata = '0;
  end

endmodule
