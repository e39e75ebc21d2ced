// Logic BIST and scan-compression top

module rl_lbist_top
  import rl_lbist_pkg::*;
#(
    parameter int NUM_CHAIN = DEFAULT_NUM_CHAIN,
    parameter int NUM_SCAN_IN = DEFAULT_NUM_SCAN_IN,
    parameter int NUM_SCAN_OUT = DEFAULT_NUM_SCAN_OUT,
    parameter int NUM_DOMAIN = DEFAULT_NUM_DOMAIN,
    parameter int MAX_SHIFT = DEFAULT_MAX_SHIFT,
    parameter bit HAS_TDR = BUILD_HAS_TDR
) (
    // Core clock and reset
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [APB_PROT_W-1:0] pprot,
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

    // Tester
    input  logic                    scan_clk,
    input  logic                    scan_en,
    input  logic [ NUM_SCAN_IN-1:0] scan_in,
    output logic [NUM_SCAN_OUT-1:0] scan_out,
    output logic                    test_mode,

    // Core under test
    output logic [ NUM_CHAIN-1:0] chain_si,
    input  logic [ NUM_CHAIN-1:0] chain_so,
    input  logic [NUM_DOMAIN-1:0] dom_clk,
    output logic [NUM_DOMAIN-1:0] cut_clk,
    output logic                  cut_scan_enable
);

  // Codec clock and reset from the controller
  logic codec_clk;
  logic codec_rst_n;

  // Shift-gate enable from the PRPG, codec clock
  logic shift_gate_en;

  rl_lbist_cmd_if #(.NUM_CHAIN(NUM_CHAIN)) cmd_bus ();
  rl_lbist_codec_if #(.NUM_CHAIN(NUM_CHAIN)) codec_bus ();
  rl_lbist_tester_if tester_bus ();
  rl_lbist_occ_if occ_bus[NUM_DOMAIN] ();

  // Registers, TDR and power-on program
  rl_lbist_access #(
      .NUM_CHAIN(NUM_CHAIN),
      .NUM_SCAN_IN(NUM_SCAN_IN),
      .NUM_SCAN_OUT(NUM_SCAN_OUT),
      .NUM_DOMAIN(NUM_DOMAIN),
      .MAX_SHIFT(MAX_SHIFT),
      .HAS_TDR(HAS_TDR)
  ) u_access (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .tck(tck),
      .tdr_rst_n(tdr_rst_n),
      .tdr_select(tdr_select),
      .tdr_capture(tdr_capture),
      .tdr_shift(tdr_shift),
      .tdr_update(tdr_update),
      .tdr_tdi(tdr_tdi),
      .tdr_tdo(tdr_tdo),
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
      .cmd(cmd_bus.access)
  );

  // Session, sequence, capture and codec clock
  rl_lbist_ctrl #(
      .NUM_CHAIN (NUM_CHAIN),
      .NUM_DOMAIN(NUM_DOMAIN)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .scan_clk(scan_clk),
      .scan_en(scan_en),
      .codec_clk(codec_clk),
      .codec_rst_n(codec_rst_n),
      .cut_scan_enable(cut_scan_enable),
      .test_mode(test_mode),
      .cmd(cmd_bus.ctrl),
      .codec(codec_bus.ctrl),
      .occ(occ_bus.ctrl)
  );

  // PRPG, decompressor and phase shifter
  rl_lbist_prpg #(
      .NUM_CHAIN(NUM_CHAIN),
      .NUM_SCAN_IN(NUM_SCAN_IN),
      .NUM_SCAN_OUT(NUM_SCAN_OUT)
  ) u_prpg (
      .codec_clk(codec_clk),
      .codec_rst_n(codec_rst_n),
      .scan_en(scan_en),
      .scan_in(scan_in),
      .chain_so(chain_so),
      .chain_si(chain_si),
      .shift_gate_en(shift_gate_en),
      .codec(codec_bus.prpg),
      .tester(tester_bus.prpg)
  );

  // Masks, compactor and MISR
  rl_lbist_compact #(
      .NUM_CHAIN(NUM_CHAIN),
      .NUM_SCAN_IN(NUM_SCAN_IN),
      .NUM_SCAN_OUT(NUM_SCAN_OUT)
  ) u_compact (
      .codec_clk(codec_clk),
      .codec_rst_n(codec_rst_n),
      .scan_in(scan_in),
      .chain_so(chain_so),
      .scan_out(scan_out),
      .codec(codec_bus.compact),
      .tester(tester_bus.compact)
  );

  // One clock controller per domain
  for (genvar domain = 0; domain < NUM_DOMAIN; domain++) begin : g_occ
    rl_lbist_occ u_occ (
        .clk(clk),
        .rst_n(rst_n),
        .dom_clk(dom_clk[domain]),
        .codec_clk(codec_clk),
        .shift_gate_en(shift_gate_en),
        .cut_clk(cut_clk[domain]),
        .occ(occ_bus[domain].occ)
    );
  end

endmodule
