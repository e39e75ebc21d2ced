// Place-and-route wrapper with fakeram macros

module rl_pnr_top
  import rl_pkg::*;
#(
    parameter int NUM_MEM = 3,
    parameter int NUM_SLOT = 1,
    parameter int FIFO_DEPTH = 4,
    parameter int UCODE_DEPTH = 4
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
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // IEEE 1149.1 TAP
    input  logic tck,
    input  logic tms,
    input  logic tdi,
    input  logic trst_n,
    output logic tdo,
    output logic tdo_en,

    // eFuse word read port
    output logic                   fuse_req,
    output logic [FUSE_ADDR_W-1:0] fuse_addr,
    input  logic                   fuse_ack,
    input  logic [FUSE_DATA_W-1:0] fuse_rdata,

    // Fail-record stream
    output logic                rec_valid,
    input  logic                rec_ready,
    output logic [RECORD_W-1:0] rec_data,

    // Power-on sequence and status
    input  logic                    autostart,
    output logic                    done,
    output logic                    busy,
    output logic                    irq,
    output logic [NUM_MEM-1:0]      mem_fail,
    output logic [NUM_MEM-1:0][2:0] mem_verdict,
    output logic                    repair_busy,
    output logic                    repair_chain_out,

    // Functional ports of the memories
    input  logic [NUM_MEM-1:0]             func_ce,
    input  logic [NUM_MEM-1:0]             func_we,
    input  logic [NUM_MEM-1:0][ADDR_W-1:0] func_addr,
    input  logic [NUM_MEM-1:0][DATA_W-1:0] func_wdata,
    output logic [NUM_MEM-1:0][DATA_W-1:0] func_rdata,

    // Redundancy pins, left as ports because the macros have none
    output logic [NUM_MEM-1:0][1:0]                 sram_spare_row_en,
    output logic [NUM_MEM-1:0][1:0][    ADDR_W-1:0] sram_spare_row,
    output logic [NUM_MEM-1:0][1:0]                 sram_spare_col_en,
    output logic [NUM_MEM-1:0][1:0][PHYS_COL_W-1:0] sram_spare_col
);

  // Memory table, one entry per macro below
  localparam mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = '{
      '{depth: 128, width: 64, mux_log2: 0, serial: 1'b1, weight: 2, group: 1},
      '{depth: 64, width: 21, mux_log2: 0, serial: 1'b0, weight: 1, group: 0},
      '{depth: 256, width: 32, mux_log2: 0, serial: 1'b0, weight: 2, group: 0}
  };

  logic [NUM_MEM-1:0]             sram_ce;
  logic [NUM_MEM-1:0]             sram_we;
  logic [NUM_MEM-1:0][ADDR_W-1:0] sram_addr;
  logic [NUM_MEM-1:0][DATA_W-1:0] sram_wdata;
  logic [NUM_MEM-1:0][DATA_W-1:0] sram_rdata;

  rl_top #(
      .NUM_MEM(NUM_MEM),
      .MEM_TABLE(MEM_TABLE),
      .NUM_SLOT(NUM_SLOT),
      .FIFO_DEPTH(FIFO_DEPTH),
      .UCODE_DEPTH(UCODE_DEPTH),
      .HAS_BIRA(1'b1),
      .HAS_SERIAL(1'b1),
      .HAS_TAP(1'b1)
  ) u_top (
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
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .fuse_req(fuse_req),
      .fuse_addr(fuse_addr),
      .fuse_ack(fuse_ack),
      .fuse_rdata(fuse_rdata),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_data(rec_data),
      .autostart(autostart),
      .done(done),
      .busy(busy),
      .irq(irq),
      .mem_fail(mem_fail),
      .mem_verdict(mem_verdict),
      .repair_busy(repair_busy),
      .repair_chain_out(repair_chain_out),
      .func_ce(func_ce),
      .func_we(func_we),
      .func_addr(func_addr),
      .func_wdata(func_wdata),
      .func_rdata(func_rdata),
      .sram_ce(sram_ce),
      .sram_we(sram_we),
      .sram_addr(sram_addr),
      .sram_wdata(sram_wdata),
      .sram_rdata(sram_rdata),
      .sram_spare_row_en(sram_spare_row_en),
      .sram_spare_row(sram_spare_row),
      .sram_spare_col_en(sram_spare_col_en),
      .sram_spare_col(sram_spare_col)
  );

  // Memory 0, 256 x 32
  fakeram7_256x32 u_sram0 (
      .clk(clk),
      .ce_in(sram_ce[0]),
      .we_in(sram_we[0]),
      .addr_in(sram_addr[0][7:0]),
      .wd_in(sram_wdata[0][31:0]),
      .rd_out(sram_rdata[0][31:0])
  );
  assign sram_rdata[0][DATA_W-1:32] = '0;

  // Memory 1, 64 x 21
  fakeram7_64x21 u_sram1 (
      .clk(clk),
      .ce_in(sram_ce[1]),
      .we_in(sram_we[1]),
      .addr_in(sram_addr[1][5:0]),
      .wd_in(sram_wdata[1][20:0]),
      .rd_out(sram_rdata[1][20:0])
  );
  assign sram_rdata[1][DATA_W-1:21] = '0;

  // Memory 2, 128 x 64, serial collar
  fakeram7_128x64 u_sram2 (
      .clk(clk),
      .ce_in(sram_ce[2]),
      .we_in(sram_we[2]),
      .addr_in(sram_addr[2][6:0]),
      .wd_in(sram_wdata[2][63:0]),
      .rd_out(sram_rdata[2][63:0])
  );
  assign sram_rdata[2][DATA_W-1:64] = '0;

endmodule
