// Codec clock switch and reset

module rl_lbist_codec_clock (
    input logic clk,
    input logic rst_n,
    input logic scan_clk,

    // Select scan_clk, drop a stopped scan_clk, and the mux's report in clk
    input  logic select_scan,
    input  logic scan_stopped,
    output logic on_clk,
    output logic on_scan_clk,
    output logic scan_selected,

    // Codec clock and reset
    output logic codec_clk,
    output logic codec_rst_n
);

  logic clk_active;
  logic scan_active;
  logic clk_active_sync;
  logic scan_active_sync;

  rl_clock_mux u_codec_clk_mux (
      .clk0(clk),
      .clk1(scan_clk),
      .rst_n(rst_n),
      .select(select_scan),
      .clk1_stopped(scan_stopped),
      .clk_out(codec_clk),
      .clk0_active(clk_active),
      .clk1_active(scan_active)
  );

  rl_reset_sync u_codec_reset (
      .clk(codec_clk),
      .rst_in_n(rst_n),
      .rst_out_n(codec_rst_n)
  );

  // Bring the mux report into clk
  rl_sync u_clk_active_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(clk_active),
      .sync_out(clk_active_sync)
  );

  rl_sync u_scan_active_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(scan_active),
      .sync_out(scan_active_sync)
  );

  assign on_scan_clk = scan_active_sync && !clk_active_sync;
  assign on_clk = clk_active_sync && !scan_active_sync;
  assign scan_selected = scan_active_sync;

endmodule
