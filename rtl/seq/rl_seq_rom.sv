// Built-in march programs

module rl_seq_rom
  import rl_pkg::*;
(
    input  prog_sel_e              program_select,
    input  logic      [ELEM_W-1:0] index,
    output element_t               element,
    output logic      [  ELEM_W:0] length
);

  localparam logic [ELEM_W:0] MARCH_C_LENGTH = (ELEM_W + 1)'(6);
  localparam logic [ELEM_W:0] DIAG_RS_LENGTH = (ELEM_W + 1)'(22);
  localparam bg_t SOLID = '{kind: BG_SOLID, select: 3'd0};

  // Pack one element of up to three operations
  function automatic element_t make_element(order_e order, bg_t background, op_code_e op0,
                                            op_code_e op1, op_code_e op2);
    element_t result;
    result.shift_right = 1'b0;
    result.background = background;
    result.scheme = SCHEME_FAST_COLUMN;
    result.order = order;
    result.ops = {{(OPS_PER_ELEM - 3) {OP_NONE}}, op2, op1, op0};
    return result;
  endfunction

  function automatic bg_t bit_index(logic [BG_SELECT_W-1:0] select);
    return '{kind: BG_BIT_INDEX, select: select};
  endfunction

  // March C-
  function automatic element_t march_c(logic [ELEM_W-1:0] position);
    case (position)
      5'd0: return make_element(ORDER_EITHER, SOLID, OP_W0, OP_NONE, OP_NONE);
      5'd1: return make_element(ORDER_UP, SOLID, OP_R0, OP_W1, OP_NONE);
      5'd2: return make_element(ORDER_UP, SOLID, OP_R1, OP_W0, OP_NONE);
      5'd3: return make_element(ORDER_DOWN, SOLID, OP_R0, OP_W1, OP_NONE);
      5'd4: return make_element(ORDER_DOWN, SOLID, OP_R1, OP_W0, OP_NONE);
      default: return make_element(ORDER_EITHER, SOLID, OP_R0, OP_NONE, OP_NONE);
    endcase
  endfunction

  // DiagRSMarch with double reads and the bit-index passes
  function automatic element_t diag_rs(logic [ELEM_W-1:0] position);
    case (position)
      5'd0: return make_element(ORDER_EITHER, SOLID, OP_W0, OP_NONE, OP_NONE);
      5'd1: return make_element(ORDER_UP, SOLID, OP_DR0, OP_W1, OP_R1);
      5'd2: return make_element(ORDER_UP, SOLID, OP_DR1, OP_W0, OP_R0);
      5'd3: return make_element(ORDER_DOWN, SOLID, OP_DR0, OP_W1, OP_R1);
      5'd4: return make_element(ORDER_DOWN, SOLID, OP_DR1, OP_W0, OP_R0);
      5'd5: return make_element(ORDER_EITHER, SOLID, OP_DR0, OP_NONE, OP_NONE);
      5'd6: return make_element(ORDER_UP, bit_index(3'd0), OP_W0, OP_NONE, OP_NONE);
      5'd7: return make_element(ORDER_UP, bit_index(3'd0), OP_DR0, OP_W1, OP_DR1);
      5'd8: return make_element(ORDER_UP, bit_index(3'd1), OP_W0, OP_NONE, OP_NONE);
      5'd9: return make_element(ORDER_UP, bit_index(3'd1), OP_DR0, OP_W1, OP_DR1);
      5'd10: return make_element(ORDER_UP, bit_index(3'd2), OP_W0, OP_NONE, OP_NONE);
      5'd11: return make_element(ORDER_UP, bit_index(3'd2), OP_DR0, OP_W1, OP_DR1);
      5'd12: return make_element(ORDER_UP, bit_index(3'd3), OP_W0, OP_NONE, OP_NONE);
      5'd13: return make_element(ORDER_UP, bit_index(3'd3), OP_DR0, OP_W1, OP_DR1);
      5'd14: return make_element(ORDER_UP, bit_index(3'd4), OP_W0, OP_NONE, OP_NONE);
      5'd15: return make_element(ORDER_UP, bit_index(3'd4), OP_DR0, OP_W1, OP_DR1);
      5'd16: return make_element(ORDER_UP, bit_index(3'd5), OP_W0, OP_NONE, OP_NONE);
      5'd17: return make_element(ORDER_UP, bit_index(3'd5), OP_DR0, OP_W1, OP_DR1);
      5'd18: return make_element(ORDER_UP, bit_index(3'd6), OP_W0, OP_NONE, OP_NONE);
      5'd19: return make_element(ORDER_UP, bit_index(3'd6), OP_DR0, OP_W1, OP_DR1);
      5'd20: return make_element(ORDER_UP, bit_index(3'd7), OP_W0, OP_NONE, OP_NONE);
      default: return make_element(ORDER_UP, bit_index(3'd7), OP_DR0, OP_W1, OP_DR1);
    endcase
  endfunction

  // Select the program. Serial groups shift left in even elements and right in odd ones.
  always_comb begin
    case (program_select)
      PROG_MARCH_C: begin
        element = march_c(index);
        element.shift_right = index[0];
        length = MARCH_C_LENGTH;
      end
      PROG_DIAG_RS: begin
        element = diag_rs(index);
        element.shift_right = index[0];
        length = DIAG_RS_LENGTH;
      end
      default: begin
        element = '0;
        length  = '0;
      end
    endcase
  end

endmodule
