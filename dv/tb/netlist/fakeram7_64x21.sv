// Netlist model of fakeram7_64x21 with injectable faults

module fakeram7_64x21 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [20:0] wd_in,
    output logic [20:0] rd_out
);

  logic [143:0] read_data;

  // Hold the array in the testbench SRAM of memory 1, spares and bus faults included
  tb_sram #(
      .INDEX(1),
      .DEPTH(64),
      .WIDTH(21),
      .MUX_LOG2(0)
  ) sram (
      .clk(clk),
      .ce(ce_in),
      .we(we_in),
      .addr(14'(addr_in)),
      .wdata(144'(wd_in)),
      .rdata(read_data),
      .spare_row_en(tb_top.sram_spare_row_en[1]),
      .spare_row(tb_top.sram_spare_row[1]),
      .spare_col_en(tb_top.sram_spare_col_en[1]),
      .spare_col(tb_top.sram_spare_col[1])
  );

  assign rd_out = read_data[20:0] ^ tb_top.rdata_flip[1][20:0];

endmodule
