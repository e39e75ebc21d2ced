// Sequencer cover points

module tb_cover_seq
  import rl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic issue_access,
    input op_code_e code,
    input logic second_pending,
    input logic step_is_last,
    input logic [STEP_W-1:0] step,
    input logic down,
    input bg_kind_e background,
    input logic pause_begin,
    input logic element_enter,
    input order_e element_order,
    input scheme_e element_scheme
);

  // Operations
  covergroup cg_operation with function sample (op_code_e operation);
    cp_operation: coverpoint operation {
      bins r0 = {OP_R0};
      bins r1 = {OP_R1};
      bins w0 = {OP_W0};
      bins w1 = {OP_W1};
      bins dr0 = {OP_DR0};
      bins dr1 = {OP_DR1};
      bins pause = {OP_PAUSE};
    }
  endgroup

  // Address order and scheme of every element entered
  covergroup cg_order_scheme with function sample (order_e order, scheme_e scheme);
    cp_order: coverpoint order {
      bins up = {ORDER_UP};
      bins down = {ORDER_DOWN};
      bins either = {ORDER_EITHER};
    }
    cp_scheme: coverpoint scheme {
      bins fast_column = {SCHEME_FAST_COLUMN};
      bins fast_row = {SCHEME_FAST_ROW};
      bins complement = {SCHEME_COMPLEMENT};
    }
    x_order_scheme: cross cp_order, cp_scheme;
  endgroup

  // Background of every access
  covergroup cg_background with function sample (bg_kind_e kind);
    cp_background: coverpoint kind {
      bins solid = {BG_SOLID};
      bins checkerboard = {BG_CHECKER};
      bins row_stripe = {BG_ROW_STRIPE};
      bins column_stripe = {BG_COL_STRIPE};
      bins bit_index = {BG_BIT_INDEX};
    }
  endgroup

  cg_operation operation_cover = new();
  cg_order_scheme order_scheme_cover = new();
  cg_background background_cover = new();

  // Sample on issue and element entry
  always @(posedge clk) begin
    if (rst_n) begin
      if (issue_access && !(code inside {OP_DR0, OP_DR1} && second_pending)) begin
        operation_cover.sample(code);
        background_cover.sample(background);
      end
      if (pause_begin) begin
        operation_cover.sample(OP_PAUSE);
      end
      if (element_enter) begin
        order_scheme_cover.sample(element_order, element_scheme);
      end
    end
  end

  // Double reads at the first and the last step of an element
  logic double_second;
  assign double_second = issue_access && second_pending && (code inside {OP_DR0, OP_DR1});

  c_double_read_first_up :
  cover property (@(posedge clk) disable iff (!rst_n) double_second && !down && step == '0);
  c_double_read_last_up :
  cover property (@(posedge clk) disable iff (!rst_n) double_second && !down && step_is_last);
  c_double_read_first_down :
  cover property (@(posedge clk) disable iff (!rst_n) double_second && down && step == '0);
  c_double_read_last_down :
  cover property (@(posedge clk) disable iff (!rst_n) double_second && down && step_is_last);

endmodule
