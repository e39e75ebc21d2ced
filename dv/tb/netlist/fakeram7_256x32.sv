// Netlist model of fakeram7_256x32 with injectable faults

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [143:0] read_data;

  // Hold the array in the testbench SRAM of memory 0, spares and bus faults included
  tb_sram #(
      .INDEX(0),
      .DEPTH(256),
      .WIDTH(32),
      .MUX_LOG2(0)
  ) sram (
      .clk(clk),
      .ce(ce_in),
      .we(we_in),
      .addr(14'(addr_in)),
      .wdata(144'(wd_in)),
      .rdata(read_data),
      .spare_row_en(tb_top.sram_spare_row_en[0]),
      .spare_row(tb_top.sram_spare_row[0]),
      .spare_col_en(tb_top.sram_spare_col_en[0]),
      .spare_col(tb_top.sram_spare_col[0])
  );

  assign rd_out = read_data[31:0] ^ tb_top.rdata_flip[0][31:0];

endmodule
