// Microcode store

module rl_ucode_store
  import rl_pkg::*;
#(
    parameter  int UCODE_DEPTH = DEFAULT_UCODE_DEPTH,
    localparam int INDEX_W     = (UCODE_DEPTH > 1) ? $clog2(UCODE_DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    // Register access, word 0 holds the operations and word 1 the control
    input  logic                  write,
    input  logic [   INDEX_W-1:0] index,
    input  logic                  control_word,
    input  logic [APB_DATA_W-1:0] write_data,
    input  logic [APB_STRB_W-1:0] write_strobe,
    output logic [APB_DATA_W-1:0] read_data,

    // Program length
    input logic [ELEM_W:0] program_length,

    // All elements of the program legal and its length in range
    output logic program_ok,

    // No element of the program has two writes, as serial groups need
    output logic program_serial_ok,

    // Some element of the program reads
    output logic program_reads,

    rl_ucode_if.store ucode
);

  localparam int CONTROL_W = UCTL_USED_W;

  logic [UCODE_DEPTH-1:0][APB_DATA_W-1:0] ops_word;
  logic [UCODE_DEPTH-1:0][ CONTROL_W-1:0] control;
  logic [UCODE_DEPTH-1:0]                 legal;
  logic [UCODE_DEPTH-1:0]                 serial_legal;
  logic [UCODE_DEPTH-1:0]                 reads;
  logic [ APB_DATA_W-1:0]                 byte_mask;

  // Expand byte strobes
  always_comb begin
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      byte_mask[BYTE_W*lane+:BYTE_W] = {BYTE_W{write_strobe[lane]}};
    end
  end

  // Check one element
  function automatic logic element_legal(logic [APB_DATA_W-1:0] ops,
                                         logic [UCTL_SHIFT_RIGHT_BIT-1:0] control_bits);
    logic ended;
    logic legal_bits;
    ended = 1'b0;

    // Reject an empty element, codes 8 to 15 and operations after an empty slot
    legal_bits = (ops[OP_CODE_W-1:0] != OP_NONE);
    for (int slot = 0; slot < OPS_PER_ELEM; slot++) begin
      if (ops[OP_CODE_W*slot+OP_CODE_W-1]) begin
        legal_bits = 1'b0;
      end
      if (ops[OP_CODE_W*slot+:OP_CODE_W] == OP_NONE) begin
        ended = 1'b1;
      end else if (ended) begin
        legal_bits = 1'b0;
      end
    end

    // Reject the reserved order and scheme codes
    if (control_bits[UCTL_ORDER_LSB+:ORDER_W] == 2'd3) begin
      legal_bits = 1'b0;
    end
    if (control_bits[UCTL_SCHEME_LSB+:SCHEME_W] == 2'd3) begin
      legal_bits = 1'b0;
    end

    // Reject unknown backgrounds and a select outside the bit-index background
    if (control_bits[UCTL_BG_KIND_LSB+:BG_KIND_W] > BG_BIT_INDEX) begin
      legal_bits = 1'b0;
    end
    if (control_bits[UCTL_BG_KIND_LSB+:BG_KIND_W] != BG_BIT_INDEX
        && control_bits[UCTL_BG_SELECT_LSB+:BG_SELECT_W] != '0) begin
      legal_bits = 1'b0;
    end
    return legal_bits;
  endfunction

  // Check that an element shifts a serial word at most once per bit position
  function automatic logic element_serial_legal(logic [APB_DATA_W-1:0] ops);
    logic ended;
    logic written;
    logic legal_bits;
    ended = 1'b0;
    written = 1'b0;
    legal_bits = 1'b1;
    for (int slot = 0; slot < OPS_PER_ELEM; slot++) begin
      if (ops[OP_CODE_W*slot+:OP_CODE_W] == OP_NONE) begin
        ended = 1'b1;
      end else if (!ended && (ops[OP_CODE_W*slot+:OP_CODE_W] == OP_W0
                              || ops[OP_CODE_W*slot+:OP_CODE_W] == OP_W1)) begin
        if (written) begin
          legal_bits = 1'b0;
        end
        written = 1'b1;
      end
    end
    return legal_bits;
  endfunction

  // Check that an element reads before its list ends
  function automatic logic element_reads(logic [APB_DATA_W-1:0] ops);
    logic [OP_CODE_W-1:0] code;
    logic ended;
    logic found;
    ended = 1'b0;
    found = 1'b0;
    for (int slot = 0; slot < OPS_PER_ELEM; slot++) begin
      code = ops[OP_CODE_W*slot+:OP_CODE_W];
      if (code == OP_NONE) begin
        ended = 1'b1;
      end
      found = found || (!ended && (code == OP_R0 || code == OP_R1 || code == OP_DR0 ||
                                   code == OP_DR1));
    end
    return found;
  endfunction

  // Element storage and legal flags
  for (genvar element = 0; element < UCODE_DEPTH; element++) begin : g_element
    logic                  hit;
    logic [APB_DATA_W-1:0] next_ops;
    logic [ CONTROL_W-1:0] next_control;

    assign hit = write && (index == INDEX_W'(element));
    assign next_ops = (hit && !control_word) ?
        (ops_word[element] & ~byte_mask) | (write_data & byte_mask) : ops_word[element];
    assign next_control = (hit && control_word) ?
        (control[element] & ~byte_mask[CONTROL_W-1:0])
        | (write_data[CONTROL_W-1:0] & byte_mask[CONTROL_W-1:0]) : control[element];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ops_word[element] <= '0;
        control[element] <= '0;
        legal[element] <= 1'b0;
        serial_legal[element] <= 1'b1;
        reads[element] <= 1'b0;
      end else if (hit) begin
        ops_word[element] <= next_ops;
        control[element] <= next_control;
        legal[element] <= element_legal(next_ops, next_control[UCTL_SHIFT_RIGHT_BIT-1:0]);
        serial_legal[element] <= element_serial_legal(next_ops);
        reads[element] <= element_reads(next_ops);
      end
    end

    assign ucode.element[element].ops = ops_word[element];
    assign ucode.element[element].order = order_e'(control[element][UCTL_ORDER_LSB+:ORDER_W]);
    assign ucode.element[element].scheme = scheme_e'(control[element][UCTL_SCHEME_LSB+:SCHEME_W]);
    assign ucode.element[element].background.kind =
        bg_kind_e'(control[element][UCTL_BG_KIND_LSB+:BG_KIND_W]);
    assign ucode.element[element].background.select =
        control[element][UCTL_BG_SELECT_LSB+:BG_SELECT_W];
    assign ucode.element[element].shift_right = control[element][UCTL_SHIFT_RIGHT_BIT];
  end

  assign ucode.legal = legal;
  assign ucode.length = program_length;

  // Read one word
  assign read_data = control_word ? APB_DATA_W'(control[index]) : ops_word[index];

  // Check the program prefix, registered so that it settles before a command reads it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      program_ok <= 1'b0;
    end else begin
      program_ok <= (program_length != '0) && (program_length <= (ELEM_W + 1)'(UCODE_DEPTH));
      for (int element = 0; element < UCODE_DEPTH; element++) begin
        if ((ELEM_W + 1)'(element) < program_length && !legal[element]) begin
          program_ok <= 1'b0;
        end
      end
    end
  end

  // Find the last element of the program that reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      program_reads   <= 1'b0;
      ucode.last_read <= '0;
    end else begin
      program_reads   <= 1'b0;
      ucode.last_read <= '0;
      for (int element = 0; element < UCODE_DEPTH; element++) begin
        if ((ELEM_W + 1)'(element) < program_length && reads[element]) begin
          program_reads   <= 1'b1;
          ucode.last_read <= ELEM_W'(element);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      program_serial_ok <= 1'b1;
    end else begin
      program_serial_ok <= 1'b1;
      for (int element = 0; element < UCODE_DEPTH; element++) begin
        if ((ELEM_W + 1)'(element) < program_length && !serial_legal[element]) begin
          program_serial_ok <= 1'b0;
        end
      end
    end
  end

endmodule
