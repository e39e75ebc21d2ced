// Logic BIST TDR client

module rl_lbist_tdr
  import rl_lbist_pkg::*;
(
    // TDR, tck side
    input  logic tck,
    input  logic tdr_rst_n,
    input  logic tdr_select,
    input  logic tdr_capture,
    input  logic tdr_shift,
    input  logic tdr_update,
    input  logic tdr_tdi,
    output logic tdr_tdo,

    // Core side
    input logic clk,
    input logic rst_n,

    // Access waiting for its cycle
    output logic                   pending,
    output logic                   pending_write,
    output logic [WORD_ADDR_W-1:0] pending_addr,
    output logic [ APB_DATA_W-1:0] pending_wdata,
    input  logic                   grant,
    input  logic [ APB_DATA_W-1:0] grant_rdata,
    input  logic                   grant_rejected
);

  localparam int SYNC_STAGES = 2;
  localparam logic [TDR_COUNT_W-1:0] COUNT_FULL = TDR_COUNT_W'(TDR_W);
  localparam logic [TDR_COUNT_W-1:0] COUNT_INVALID = '1;

  typedef enum logic [1:0] {
    LINK_IDLE,
    LINK_REQUEST,
    LINK_RELEASE
  } link_state_e;

  typedef enum logic [1:0] {
    SERVE_WAIT_LOW,
    SERVE_IDLE,
    SERVE_PENDING,
    SERVE_ACK
  } serve_state_e;

  // Handshake levels
  logic request;
  logic acknowledge;
  logic request_core;
  logic acknowledge_tck;
  logic core_rst_tck_n;

  // TCK side state
  logic [TDR_W-1:0] shift_reg;
  logic [TDR_W-1:0] capture_frame;
  logic [TDR_COUNT_W-1:0] shift_count;
  logic ready;
  logic ready_captured;
  logic send;
  link_state_e link_state;
  logic request_write;
  logic [WORD_ADDR_W-1:0] request_addr;
  logic [APB_DATA_W-1:0] request_wdata;
  logic [APB_DATA_W-1:0] read_data;
  logic error_flag;

  // Core side state
  serve_state_e serve_state;
  logic [APB_DATA_W-1:0] result_data;
  logic result_error;

  logic select_capture;
  logic select_shift;
  logic select_update;

  assign select_capture = tdr_select && tdr_capture;
  assign select_shift   = tdr_select && tdr_shift;
  assign select_update  = tdr_select && tdr_update;

  // Bring the core reset and the acknowledge into tck
  rl_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_core_reset_sync (
      .clk(tck),
      .rst_in_n(rst_n),
      .rst_out_n(core_rst_tck_n)
  );

  // Reset to high so that READY waits for a real low acknowledge after a TDR reset
  rl_sync #(
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_acknowledge_sync (
      .clk(tck),
      .rst_n(tdr_rst_n),
      .async_in(acknowledge),
      .sync_out(acknowledge_tck)
  );

  // Bring the request into clk
  rl_sync #(
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_request_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(request),
      .sync_out(request_core)
  );

  assign ready = (link_state == LINK_IDLE) && core_rst_tck_n;
  assign send = tdr_rst_n && select_update && ready_captured && ready &&
      (shift_count == COUNT_FULL);
  assign tdr_tdo = shift_reg[0];

  // Assemble the capture frame
  always_comb begin
    capture_frame = '0;
    capture_frame[APB_DATA_W-1:0] = read_data;
    capture_frame[TDR_ERROR_BIT] = error_flag;
    capture_frame[TDR_READY_BIT] = ready;
  end

  // Shift register and shift count
  always_ff @(posedge tck) begin
    if (!tdr_rst_n) begin
      shift_reg <= '0;
      shift_count <= COUNT_INVALID;
      ready_captured <= 1'b0;
    end else if (select_capture) begin
      shift_reg <= capture_frame;
      shift_count <= '0;
      ready_captured <= ready;
    end else if (select_shift) begin
      shift_reg <= {tdr_tdi, shift_reg[TDR_W-1:1]};
      if (shift_count != COUNT_INVALID) begin
        shift_count <= shift_count + 1'b1;
      end
    end else if (select_update) begin
      shift_count <= COUNT_INVALID;
      ready_captured <= 1'b0;
    end
  end

  // Keep the access fields without a reset. A TDR reset withdraws the request, and clearing
  // the fields then could change them while the core side is still taking them.
  always_ff @(posedge tck) begin
    if (send) begin
      request_write <= shift_reg[TDR_WRITE_BIT];
      request_addr  <= shift_reg[TDR_ADDR_LSB+:WORD_ADDR_W];
      request_wdata <= shift_reg[APB_DATA_W-1:0];
    end
  end

  // Request side of the handshake
  always_ff @(posedge tck) begin
    if (!tdr_rst_n) begin
      link_state <= LINK_RELEASE;
      request <= 1'b0;
      read_data <= '0;
      error_flag <= 1'b0;
    end else if (!core_rst_tck_n) begin
      link_state <= LINK_RELEASE;
      request <= 1'b0;
      if (select_update) begin
        error_flag <= 1'b1;
      end
    end else begin
      case (link_state)
        LINK_IDLE: begin
          if (send) begin
            request <= 1'b1;
            link_state <= LINK_REQUEST;
          end
        end
        LINK_REQUEST: begin
          if (acknowledge_tck) begin
            request <= 1'b0;
            error_flag <= result_error;
            if (!request_write) begin
              read_data <= result_data;
            end
            link_state <= LINK_RELEASE;
          end
        end
        default: begin
          if (!acknowledge_tck) begin
            link_state <= LINK_IDLE;
          end
        end
      endcase

      // Mark a dropped update
      if (select_update && !send) begin
        error_flag <= 1'b1;
      end
    end
  end

  assign pending = (serve_state == SERVE_PENDING) && request_core;

  // Acknowledge side of the handshake. After a core reset a request still high is one that
  // was launched before it, so the core waits for it to fall and never serves it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serve_state   <= SERVE_WAIT_LOW;
      acknowledge   <= 1'b0;
      pending_write <= 1'b0;
      pending_addr  <= '0;
      pending_wdata <= '0;
      result_data   <= '0;
      result_error  <= 1'b0;
    end else begin
      case (serve_state)
        SERVE_WAIT_LOW: begin
          if (!request_core) begin
            serve_state <= SERVE_IDLE;
          end
        end
        SERVE_IDLE: begin
          if (request_core) begin
            pending_write <= request_write;
            pending_addr  <= request_addr;
            pending_wdata <= request_wdata;
            serve_state   <= SERVE_PENDING;
          end
        end
        SERVE_PENDING: begin
          if (!request_core) begin
            serve_state <= SERVE_IDLE;
          end else if (grant) begin
            result_data  <= grant_rdata;
            result_error <= grant_rejected;
            acknowledge  <= 1'b1;
            serve_state  <= SERVE_ACK;
          end
        end
        default: begin
          if (!request_core) begin
            acknowledge <= 1'b0;
            serve_state <= SERVE_IDLE;
          end
        end
      endcase
    end
  end

endmodule
