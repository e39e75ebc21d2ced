// TAP instruction and data registers

module rl_tap_dr
  import rl_pkg::*;
(
    input logic tck,
    input logic trst_n,
    input logic tdi,

    // Controller states
    input logic test_logic_reset,
    input logic capture_dr,
    input logic shift_dr,
    input logic update_dr,
    input logic capture_ir,
    input logic shift_ir,
    input logic update_ir,

    output logic tdo,
    output logic tdo_en,

    // Request to the core, payload held while the request is high
    output logic                  request,
    output logic                  request_write,
    output logic [APB_ADDR_W-1:2] request_addr,
    output logic [APB_DATA_W-1:0] request_wdata,

    // Core side, asynchronous to TCK
    input logic                  acknowledge,
    input logic                  core_ready,
    input logic [APB_DATA_W-1:0] response_data,
    input logic                  response_error,

    // TAP reset notice to the core
    output logic reset_notice,
    input  logic reset_notice_ack
);

  localparam logic [TAP_IR_W-1:0] IR_CAPTURE = 4'b0001;
  localparam int DR_WDATA_LSB = 0;
  localparam int DR_ADDR_LSB = 32;
  localparam int DR_WRITE_BIT = 44;
  localparam int DR_GO_BIT = 45;
  localparam int IDCODE_W = 32;
  localparam int SHIFT_COUNT_W = $clog2(TAP_DR_W + 1);

  logic [TAP_IR_W-1:0] instruction;
  logic [TAP_IR_W-1:0] ir_shift;
  logic [TAP_DR_W-1:0] dr_shift;
  logic [SHIFT_COUNT_W-1:0] shift_count;
  logic full_shift;
  logic select_regacc;
  logic select_idcode;

  logic tap_active;
  logic acknowledge_sync;
  logic core_ready_sync;
  logic reset_notice_ack_sync;
  logic launch;
  logic go;
  logic complete;
  logic access_valid;
  logic access_error;
  logic overrun;
  logic [APB_DATA_W-1:0] access_data;
  logic [TAP_DR_W-1:0] status_word;

  // Synchronizers from the core
  assign tap_active = !test_logic_reset;

  rl_sync u_acknowledge_sync (
      .clk(tck),
      .rst_n(tap_active),
      .async_in(acknowledge),
      .sync_out(acknowledge_sync)
  );

  rl_sync u_ready_sync (
      .clk(tck),
      .rst_n(tap_active),
      .async_in(core_ready),
      .sync_out(core_ready_sync)
  );

  rl_sync u_notice_sync (
      .clk(tck),
      .rst_n(tap_active),
      .async_in(reset_notice_ack),
      .sync_out(reset_notice_ack_sync)
  );

  // Instruction register, reset asynchronously with the controller
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      instruction <= IR_IDCODE;
    end else if (test_logic_reset) begin
      instruction <= IR_IDCODE;
    end else if (update_ir) begin
      instruction <= ir_shift;
    end
  end

  always_ff @(posedge tck) begin
    if (capture_ir) begin
      ir_shift <= IR_CAPTURE;
    end else if (shift_ir) begin
      ir_shift <= {tdi, ir_shift[TAP_IR_W-1:1]};
    end
  end

  assign select_regacc = (instruction == IR_REGACC);
  assign select_idcode = (instruction == IR_IDCODE);

  // Capture and shift the selected data register
  assign status_word = TAP_DR_W'({
    overrun, request || acknowledge_sync, core_ready_sync, access_error, access_valid, access_data
  });

  always_ff @(posedge tck) begin
    if (test_logic_reset) begin
      dr_shift <= '0;
    end else if (capture_dr) begin
      if (select_regacc) begin
        dr_shift <= status_word;
      end else if (select_idcode) begin
        dr_shift <= TAP_DR_W'(TAP_IDCODE);
      end else begin
        dr_shift <= '0;
      end
    end else if (shift_dr) begin
      if (select_regacc) begin
        dr_shift <= {tdi, dr_shift[TAP_DR_W-1:1]};
      end else if (select_idcode) begin
        dr_shift[IDCODE_W-1:0] <= {tdi, dr_shift[IDCODE_W-1:1]};
      end else begin
        dr_shift[0] <= tdi;
      end
    end
  end

  // Count the bits shifted since Capture-DR, saturating at the register length
  always_ff @(posedge tck) begin
    if (test_logic_reset || capture_dr) begin
      shift_count <= '0;
    end else if (shift_dr && !full_shift) begin
      shift_count <= shift_count + 1'b1;
    end
  end

  assign full_shift = (shift_count == SHIFT_COUNT_W'(TAP_DR_W));

  // Launch an access on Update-DR
  // A reset by TMS from Shift-DR passes Update-DR, so a partly shifted register must not
  // launch an access.
  assign go = update_dr && select_regacc && full_shift && dr_shift[DR_GO_BIT];
  assign launch = go && !request && !acknowledge_sync && core_ready_sync;
  assign complete = request && acknowledge_sync;

  // The request flop is reset asynchronously so that TRST withdraws it with TCK stopped
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      request <= 1'b0;
    end else if (test_logic_reset || complete) begin
      request <= 1'b0;
    end else if (launch) begin
      request <= 1'b1;
    end
  end

  always_ff @(posedge tck) begin
    if (launch) begin
      request_write <= dr_shift[DR_WRITE_BIT];
      request_addr  <= dr_shift[DR_ADDR_LSB+2+:APB_ADDR_W-2];
      request_wdata <= dr_shift[DR_WDATA_LSB+:APB_DATA_W];
    end
  end

  // Access result and flags
  always_ff @(posedge tck) begin
    if (test_logic_reset) begin
      access_valid <= 1'b0;
      access_error <= 1'b0;
      overrun <= 1'b0;
      access_data <= '0;
    end else begin
      if (capture_dr && select_regacc) begin
        access_valid <= 1'b0;
        overrun <= 1'b0;
      end
      if (go && (request || acknowledge_sync)) begin
        overrun <= 1'b1;
      end
      if (complete) begin
        access_valid <= 1'b1;
        access_error <= response_error;
        access_data  <= response_data;
      end
    end
  end

  // Tell the core about a TAP reset until it has seen it
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      reset_notice <= 1'b1;
    end else if (test_logic_reset) begin
      reset_notice <= 1'b1;
    end else if (reset_notice_ack_sync) begin
      reset_notice <= 1'b0;
    end
  end

  // TDO changes on the falling edge of TCK as IEEE 1149.1 requires, so these two flops use
  // the negative edge.
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo <= 1'b0;
      tdo_en <= 1'b0;
    end else begin
      tdo <= shift_ir ? ir_shift[0] : dr_shift[0];
      tdo_en <= shift_ir || shift_dr;
    end
  end

endmodule
