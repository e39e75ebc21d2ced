// Netlist model of fakeram7_128x64 with injectable faults

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [143:0] read_data;

  // Hold the array in the testbench SRAM of memory 2, spares and bus faults included
  tb_sram #(
      .INDEX(2),
      .DEPTH(128),
      .WIDTH(64),
      .MUX_LOG2(0)
  ) sram (
      .clk(clk),
      .ce(ce_in),
      .we(we_in),
      .addr(14'(addr_in)),
      .wdata(144'(wd_in)),
      .rdata(read_data),
      .spare_row_en(tb_top.sram_spare_row_en[2]),
      .spare_row(tb_top.sram_spare_row[2]),
      .spare_col_en(tb_top.sram_spare_col_en[2]),
      .spare_col(tb_top.sram_spare_col[2])
  );

  assign rd_out = read_data[63:0] ^ tb_top.rdata_flip[2][63:0];

endmodule
