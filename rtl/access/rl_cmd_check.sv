// Command validation

module rl_cmd_check
  import rl_pkg::*;
#(
    parameter bit HAS_BIRA   = BUILD_HAS_BIRA,
    parameter bit HAS_SERIAL = BUILD_HAS_SERIAL
) (
    input logic [APB_DATA_W-1:0] command,

    // Settled configuration state
    input logic [NUM_GROUP-1:0] group_empty,
    input logic [NUM_GROUP-1:0] group_mixed,
    input logic [NUM_GROUP-1:0] group_serial,
    input logic [NUM_GROUP-1:0] group_over_budget,
    input logic                 program_ok,
    input logic                 program_serial_ok,
    input logic                 space_ok,

    output status_e status
);

  localparam int RUN_USED_W = CMD_RUN_HOLD_BIT + 1;
  localparam int APPLY_USED_W = CMD_APPLY_MERGE_BIT + 1;
  localparam int OPCODE_W = 4;

  logic [OPCODE_W-1:0] opcode;
  logic [NUM_GROUP-1:0] mask;
  prog_sel_e program_select;
  logic merge;
  logic reserved_set;
  logic known;

  assign opcode = command[OPCODE_W-1:0];
  assign mask = command[CMD_RUN_MASK_LSB+:NUM_GROUP];
  assign program_select = prog_sel_e'(command[CMD_RUN_PROG_LSB+:$bits(prog_sel_e)]);
  assign merge = command[CMD_APPLY_MERGE_BIT];

  // Decode the opcode and its reserved bits
  always_comb begin
    known = 1'b1;
    reserved_set = 1'b0;
    case (opcode)
      CMD_RUN:          reserved_set = (command[APB_DATA_W-1:RUN_USED_W] != '0);
      CMD_REPAIR_APPLY: reserved_set = (command[APB_DATA_W-1:APPLY_USED_W] != '0);
      CMD_FUSE_LOAD, CMD_CLEAR_LOG, CMD_SOFT_RESET: begin
        reserved_set = (command[APB_DATA_W-1:OPCODE_W] != '0);
      end
      default:          known = 1'b0;
    endcase
  end

  // Pick the first failing check
  always_comb begin
    status = ST_OK;
    if (!known) begin
      status = ST_BAD_OPCODE;
    end else if (reserved_set) begin
      status = ST_RESERVED_SET;
    end else if (opcode == CMD_RUN) begin
      if (mask == '0 || (mask & group_empty) != '0) begin
        status = ST_BAD_GROUP;
      end else if (program_select == PROG_UCODE && !program_ok) begin
        status = ST_BAD_PROGRAM;
      end else if (program_select == PROG_UCODE && !program_serial_ok
                   && (mask & group_serial) != '0) begin
        status = ST_BAD_PROGRAM;
      end else if (program_select != PROG_UCODE && program_select != PROG_MARCH_C
                   && program_select != PROG_DIAG_RS) begin
        status = ST_BAD_PROGRAM;
      end else if ((mask & group_mixed) != '0) begin
        status = ST_MIXED_GROUP;
      end else if (!HAS_SERIAL && (mask & group_serial) != '0) begin
        status = ST_NO_FEATURE;
      end else if ((mask & group_over_budget) != '0) begin
        status = ST_OVER_BUDGET;
      end
    end else if (opcode == CMD_REPAIR_APPLY && merge && !HAS_BIRA) begin
      status = ST_NO_FEATURE;
    end
    if (status == ST_OK && !space_ok) begin
      status = ST_QUEUE_FULL;
    end
  end

endmodule
