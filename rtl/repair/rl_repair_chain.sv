// Soft-repair chain shifter

module rl_repair_chain
  import rl_pkg::*;
#(
    parameter  int NUM_MEM = DEFAULT_NUM_MEM,
    localparam int INDEX_W = (NUM_MEM > 1) ? $clog2(NUM_MEM) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic                  abort,
    output logic    [INDEX_W-1:0] word_index,
    output logic                  verify,
    input  repair_t               word_in,
    output logic                  shift,
    output logic                  update,
    output logic                  capture,
    output logic                  chain_in,
    input  logic                  chain_out,
    output logic                  busy,
    output logic                  done,
    output logic                  mismatch
);

  localparam int BIT_INDEX_W = $clog2(REPAIR_W);
  localparam logic [INDEX_W-1:0] LAST_WORD = INDEX_W'(NUM_MEM - 1);

  typedef enum logic [2:0] {
    CHAIN_IDLE      = 3'd0,
    CHAIN_LOAD      = 3'd1,
    CHAIN_SHIFT_IN  = 3'd2,
    CHAIN_UPDATE    = 3'd3,
    CHAIN_CAPTURE   = 3'd4,
    CHAIN_RELOAD    = 3'd5,
    CHAIN_SHIFT_OUT = 3'd6
  } chain_state_e;

  chain_state_e state;
  logic [REPAIR_W-1:0] word_shift;
  logic [BIT_INDEX_W-1:0] bit_index;
  logic [INDEX_W-1:0] words_left;
  logic last_bit;
  logic shifting;

  assign shifting = (state == CHAIN_SHIFT_IN) || (state == CHAIN_SHIFT_OUT);
  assign last_bit = (bit_index == BIT_INDEX_W'(REPAIR_W - 1));

  // Words go in from the last collar to the first, each least significant bit first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CHAIN_IDLE;
      word_index <= LAST_WORD;
      words_left <= '0;
      bit_index <= '0;
      mismatch <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (abort) begin
        state <= CHAIN_IDLE;
      end else begin
        case (state)
          CHAIN_IDLE: begin
            if (start) begin
              state <= CHAIN_LOAD;
              word_index <= LAST_WORD;
              mismatch <= 1'b0;
            end
          end
          CHAIN_LOAD, CHAIN_RELOAD: begin
            state <= (state == CHAIN_LOAD) ? CHAIN_SHIFT_IN : CHAIN_SHIFT_OUT;
            words_left <= LAST_WORD;
            bit_index <= '0;
            if (word_index != '0) begin
              word_index <= word_index - 1'b1;
            end
          end
          CHAIN_SHIFT_IN, CHAIN_SHIFT_OUT: begin
            if ((state == CHAIN_SHIFT_OUT) && (chain_out != word_shift[0])) begin
              mismatch <= 1'b1;
            end
            if (!last_bit) begin
              bit_index <= bit_index + 1'b1;
            end else if (words_left != '0) begin
              bit_index  <= '0;
              words_left <= words_left - 1'b1;
              if (word_index != '0) begin
                word_index <= word_index - 1'b1;
              end
            end else if (state == CHAIN_SHIFT_IN) begin
              state <= CHAIN_UPDATE;
            end else begin
              state <= CHAIN_IDLE;
              done  <= 1'b1;
            end
          end
          CHAIN_UPDATE: begin
            state <= CHAIN_CAPTURE;
          end
          CHAIN_CAPTURE: begin
            state <= CHAIN_RELOAD;
            word_index <= LAST_WORD;
          end
          default: begin
            state <= CHAIN_IDLE;
          end
        endcase
      end
    end
  end

  // Word shift register, data only
  always_ff @(posedge clk) begin
    if ((state == CHAIN_LOAD) || (state == CHAIN_RELOAD) || (shifting && last_bit)) begin
      word_shift <= word_in;
    end else if (shifting) begin
      word_shift <= word_shift >> 1;
    end
  end

  assign verify = (state == CHAIN_RELOAD) || (state == CHAIN_SHIFT_OUT);
  assign shift = shifting;
  // The abort arrives a cycle after it is performed, so it also holds back the update it meets
  assign update = (state == CHAIN_UPDATE) && !abort;
  assign capture = (state == CHAIN_CAPTURE);
  assign chain_in = word_shift[0];
  assign busy = (state != CHAIN_IDLE);

endmodule
