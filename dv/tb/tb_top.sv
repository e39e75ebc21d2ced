// Reedling-MBIST testbench top

module tb_top;
  import rl_pkg::*;
  import tb_cfg_pkg::*;

  // Clock and reset
  logic clk;
  logic rst_n;
  realtime core_half_period = 1.176;
  longint unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #(core_half_period) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  // TAP
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tdo;
  logic tdo_en;

  // eFuse
  logic fuse_req;
  logic [FUSE_ADDR_W-1:0] fuse_addr;
  logic fuse_ack;
  logic [FUSE_DATA_W-1:0] fuse_rdata;

  // Record stream
  logic rec_valid;
  logic rec_ready;
  logic [RECORD_W-1:0] rec_data;

  // Power-on and status
  logic autostart;
  logic done;
  logic busy;
  logic irq;
  logic [NUM_MEM-1:0] mem_fail;
  logic [NUM_MEM-1:0][2:0] mem_verdict;
  logic repair_busy;
  logic repair_chain_out;

  // Functional ports, idle unless a test drives them
  logic [NUM_MEM-1:0] func_ce;
  logic [NUM_MEM-1:0] func_we;
  logic [NUM_MEM-1:0][ADDR_W-1:0] func_addr;
  logic [NUM_MEM-1:0][DATA_W-1:0] func_wdata;
  logic [NUM_MEM-1:0][DATA_W-1:0] func_rdata;

  // SRAM ports
  logic [NUM_MEM-1:0] sram_ce;
  logic [NUM_MEM-1:0] sram_we;
  logic [NUM_MEM-1:0][ADDR_W-1:0] sram_addr;
  logic [NUM_MEM-1:0][DATA_W-1:0] sram_wdata;
  logic [NUM_MEM-1:0][DATA_W-1:0] sram_rdata;
  logic [NUM_MEM-1:0][DATA_W-1:0] sram_model_rdata;
  logic [NUM_MEM-1:0][1:0] sram_spare_row_en;
  logic [NUM_MEM-1:0][1:0][ADDR_W-1:0] sram_spare_row;
  logic [NUM_MEM-1:0][1:0] sram_spare_col_en;
  logic [NUM_MEM-1:0][1:0][PHYS_COL_W-1:0] sram_spare_col;

  // Read-data bits inverted on the way back, a bus-level fault for directed tests
  logic [NUM_MEM-1:0][DATA_W-1:0] rdata_flip;

  initial begin
    rst_n = 1'b0;
    autostart = 1'b0;
    func_ce = '0;
    func_we = '0;
    func_addr = '0;
    for (int index = 0; index < NUM_MEM; index++) begin
      func_wdata[index] = '0;
      rdata_flip[index] = '0;
    end
  end

`ifdef RL_NETLIST
  // Synthesized layout wrapper, the macro models hold the behavioural SRAMs
  rl_pnr_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .tck              (tck),
      .tms              (tms),
      .tdi              (tdi),
      .trst_n           (trst_n),
      .tdo              (tdo),
      .tdo_en           (tdo_en),
      .fuse_req         (fuse_req),
      .fuse_addr        (fuse_addr),
      .fuse_ack         (fuse_ack),
      .fuse_rdata       (fuse_rdata),
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_data         (rec_data),
      .autostart        (autostart),
      .done             (done),
      .busy             (busy),
      .irq              (irq),
      .mem_fail         (mem_fail),
      .mem_verdict      (mem_verdict),
      .repair_busy      (repair_busy),
      .repair_chain_out (repair_chain_out),
      .func_ce          (func_ce),
      .func_we          (func_we),
      .func_addr        (func_addr),
      .func_wdata       (func_wdata),
      .func_rdata       (func_rdata),
      .sram_spare_row_en(sram_spare_row_en),
      .sram_spare_row   (sram_spare_row),
      .sram_spare_col_en(sram_spare_col_en),
      .sram_spare_col   (sram_spare_col)
  );

  // Macro pins seen by the tests
  assign sram_ce = {dut.u_sram2.ce_in, dut.u_sram1.ce_in, dut.u_sram0.ce_in};
  assign sram_we = {dut.u_sram2.we_in, dut.u_sram1.we_in, dut.u_sram0.we_in};
  assign sram_addr[0] = ADDR_W'(dut.u_sram0.addr_in);
  assign sram_addr[1] = ADDR_W'(dut.u_sram1.addr_in);
  assign sram_addr[2] = ADDR_W'(dut.u_sram2.addr_in);
`else
  rl_top #(
      .NUM_MEM  (NUM_MEM),
      .MEM_TABLE(MEM_TABLE)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .tck              (tck),
      .tms              (tms),
      .tdi              (tdi),
      .trst_n           (trst_n),
      .tdo              (tdo),
      .tdo_en           (tdo_en),
      .fuse_req         (fuse_req),
      .fuse_addr        (fuse_addr),
      .fuse_ack         (fuse_ack),
      .fuse_rdata       (fuse_rdata),
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_data         (rec_data),
      .autostart        (autostart),
      .done             (done),
      .busy             (busy),
      .irq              (irq),
      .mem_fail         (mem_fail),
      .mem_verdict      (mem_verdict),
      .repair_busy      (repair_busy),
      .repair_chain_out (repair_chain_out),
      .func_ce          (func_ce),
      .func_we          (func_we),
      .func_addr        (func_addr),
      .func_wdata       (func_wdata),
      .func_rdata       (func_rdata),
      .sram_ce          (sram_ce),
      .sram_we          (sram_we),
      .sram_addr        (sram_addr),
      .sram_wdata       (sram_wdata),
      .sram_rdata       (sram_rdata),
      .sram_spare_row_en(sram_spare_row_en),
      .sram_spare_row   (sram_spare_row),
      .sram_spare_col_en(sram_spare_col_en),
      .sram_spare_col   (sram_spare_col)
  );
`endif

  tb_apb_bfm apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  tb_tap_bfm tap (
      .tck   (tck),
      .tms   (tms),
      .tdi   (tdi),
      .trst_n(trst_n),
      .tdo   (tdo),
      .tdo_en(tdo_en)
  );

  tb_fuse_model fuse (
      .clk       (clk),
      .fuse_req  (fuse_req),
      .fuse_addr (fuse_addr),
      .fuse_ack  (fuse_ack),
      .fuse_rdata(fuse_rdata)
  );

  tb_stream_sink sink (
      .clk      (clk),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_data (rec_data)
  );

`ifndef RL_NETLIST
  // One behavioural SRAM per memory
  for (genvar index = 0; index < NUM_MEM; index++) begin : g_sram
    tb_sram #(
        .INDEX   (index),
        .DEPTH   (int'(MEM_TABLE[index].depth)),
        .WIDTH   (int'(MEM_TABLE[index].width)),
        .MUX_LOG2(int'(MEM_TABLE[index].mux_log2))
    ) sram (
        .clk         (clk),
        .ce          (sram_ce[index]),
        .we          (sram_we[index]),
        .addr        (sram_addr[index]),
        .wdata       (sram_wdata[index]),
        .rdata       (sram_model_rdata[index]),
        .spare_row_en(sram_spare_row_en[index]),
        .spare_row   (sram_spare_row[index]),
        .spare_col_en(sram_spare_col_en[index]),
        .spare_col   (sram_spare_col[index])
    );

    assign sram_rdata[index] = sram_model_rdata[index] ^ rdata_flip[index];
  end
`endif

  `include "tb_tests.sv"

endmodule
