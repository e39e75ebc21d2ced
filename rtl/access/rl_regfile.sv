// Register file and access engine

module rl_regfile
  import rl_pkg::*;
#(
    parameter  int NUM_MEM     = DEFAULT_NUM_MEM,
    parameter  int NUM_SLOT    = DEFAULT_NUM_SLOT,
    parameter  int FIFO_DEPTH  = DEFAULT_FIFO_DEPTH,
    parameter  int UCODE_DEPTH = DEFAULT_UCODE_DEPTH,
    parameter  bit HAS_BIRA    = BUILD_HAS_BIRA,
    parameter  bit HAS_SERIAL  = BUILD_HAS_SERIAL,
    parameter  bit HAS_TAP     = BUILD_HAS_TAP,
    localparam int LANE_W      = (NUM_MEM > 1) ? $clog2(NUM_MEM) : 1,
    localparam int UCODE_W     = (UCODE_DEPTH > 1) ? $clog2(UCODE_DEPTH) : 1,
    localparam int QUEUE_W     = $clog2(CMD_QUEUE_DEPTH + 1),

    localparam int LOG_COUNT_W = $clog2(FIFO_DEPTH + 1),
    localparam int SEQUENCE_W  = 8
) (
    input logic clk,
    input logic rst_n,

    // APB request, held until the response
    input  logic                  apb_request,
    input  logic                  apb_write,
    input  logic [APB_ADDR_W-1:2] apb_addr,
    input  logic [APB_DATA_W-1:0] apb_wdata,
    input  logic [APB_STRB_W-1:0] apb_strobe,
    input  logic                  apb_privileged,
    output logic                  apb_grant,

    // TAP request, held until the response
    input  logic                  tap_request,
    input  logic                  tap_write,
    input  logic [APB_ADDR_W-1:2] tap_addr,
    input  logic [APB_DATA_W-1:0] tap_wdata,
    output logic                  tap_grant,

    // Response, one cycle after the grant
    output logic                     response_valid,
    output source_e                  response_source,
    output logic    [APB_DATA_W-1:0] response_data,
    output logic                     response_error,

    // Configuration
    output logic                      stream_enable,
    output logic [HOLD_TIMEOUT_W-1:0] hold_timeout,
    output logic [      BUDGET_W-1:0] budget,
    output logic [  RUN_CYCLES_W-1:0] watchdog,
    output logic [       PAUSE_W-1:0] pause_cycles,
    output logic [          ELEM_W:0] program_length,
    output logic [      MEM_ID_W-1:0] repair_select,
    output logic [   FUSE_ADDR_W-1:0] image_index,

    // Lane and microcode windows
    output logic                  window_write_lane,
    output logic [    LANE_W-1:0] lane_index,
    input  logic [APB_DATA_W-1:0] lane_read_data,
    output logic                  window_write_ucode,
    output logic [   UCODE_W-1:0] ucode_index,
    output logic                  ucode_control_word,
    input  logic [APB_DATA_W-1:0] ucode_read_data,
    output logic [APB_DATA_W-1:0] window_write_data,
    output logic [APB_STRB_W-1:0] window_write_strobe,

    // Commands
    output logic    [APB_DATA_W-1:0] command_word,
    input  status_e                  command_status,
    output logic                     command_push,
    output source_e                  command_source,
    output logic                     abort_request,
    output logic                     status_pop,

    // Executor state
    input logic                         status_valid,
    input logic        [SEQUENCE_W-1:0] status_sequence,
    input cmd_opcode_e                  status_opcode,
    input source_e                      status_source,
    input status_e                      status_code,

    input logic               locked,
    input logic [QUEUE_W-1:0] queue_count,

    input logic auto_active,
    input logic done,
    input logic command_running,
    input logic status_posted,
    input logic log_clear,

    // Fail log
    output logic                       log_pop,
    input  logic                       log_head_valid,
    input  record_t                    log_head,
    input  logic    [ LOG_COUNT_W-1:0] log_count,
    input  logic    [DROP_COUNT_W-1:0] log_dropped,
    input  logic                       log_overflow,
    input  logic    [     NUM_MEM-1:0] mem_fail,

    // Repair readout
    input repair_t                        repair_word,
    input spare_flags_t                   spare_defect,
    input logic                           fuse_valid,
    input logic         [FUSE_DATA_W-1:0] image_data,
    input logic         [FUSE_ADDR_W-1:0] image_length,

    // Results
    input verdict_e [NUM_MEM-1:0] verdict,
    input logic     [NUM_MEM-1:0] lane_tested,

    output logic irq
);

  localparam int VERDICT_FIELD_W = 4;
  localparam int VERDICTS_PER_WORD = APB_DATA_W / VERDICT_FIELD_W;
  localparam int ERROR_COUNT_W = 16;
  localparam int IRQ_W = 3;
  localparam int IRQ_STATUS_BIT = 0;
  localparam int IRQ_ERROR_BIT = 1;
  localparam int IRQ_OVERFLOW_BIT = 2;
  localparam int VERDICT_SLOTS = 8;

  // Captured request
  logic request_valid;
  source_e request_source;
  logic request_write;
  logic [APB_ADDR_W-1:0] request_addr;
  logic [APB_DATA_W-1:0] request_wdata;
  logic [APB_STRB_W-1:0] request_strobe;
  logic request_privileged;
  logic cooldown;

  // Decode
  logic mapped;
  logic writable;
  logic lockable;
  logic [APB_DATA_W-1:0] read_value;
  logic in_lane;
  logic in_ucode;
  logic in_verdict;
  logic write_ok;
  status_e reject_code;
  logic reject;
  logic [APB_DATA_W-1:0] merged_write;

  // Register state
  logic [IRQ_W-1:0] irq_enable;


  logic overflow_seen;
  logic command_register;
  status_e error_code;
  logic [ERROR_COUNT_W-1:0] error_count;
  record_t apb_hold;
  logic apb_hold_valid;
  record_t tap_hold;
  logic tap_hold_valid;
  logic [IRQ_W-1:0] irq_status;

  logic [MAX_MEM-1:0] fail_bits;
  logic [MAX_MEM-1:0] tested_bits;
  logic [VERDICT_SLOTS-1:0][APB_DATA_W-1:0] verdict_word;

  // Grant one access at a time, APB ahead of the TAP. The cycle after each access is left
  // idle so that lane aggregates and program checks settle before the next command check.
  assign apb_grant = apb_request && !request_valid && !cooldown;
  assign tap_grant = tap_request && !apb_request && !request_valid && !cooldown;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
      cooldown <= 1'b0;
    end else begin
      request_valid <= apb_grant || tap_grant;
      cooldown <= request_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_grant) begin
      request_source <= SRC_APB;
      request_write <= apb_write;
      request_addr <= {apb_addr, 2'b00};
      request_wdata <= apb_wdata;
      request_strobe <= apb_strobe;
      request_privileged <= apb_privileged;
    end else if (tap_grant) begin
      request_source <= SRC_TAP;
      request_write <= tap_write;
      request_addr <= {tap_addr, 2'b00};
      request_wdata <= tap_wdata;
      request_strobe <= '1;
      request_privileged <= 1'b1;
    end
  end

  // Merge a write under its byte strobes
  function automatic logic [APB_DATA_W-1:0] merge_bytes(logic [APB_DATA_W-1:0] old_value,
                                                        logic [APB_DATA_W-1:0] new_value,
                                                        logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] result;
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      result[BYTE_W*lane+:BYTE_W] =
          strobe[lane] ? new_value[BYTE_W*lane+:BYTE_W] : old_value[BYTE_W*lane+:BYTE_W];
    end
    return result;
  endfunction

  // Readout vectors
  assign fail_bits   = MAX_MEM'(mem_fail);
  assign tested_bits = MAX_MEM'(lane_tested);

  always_comb begin
    verdict_word = '0;
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      verdict_word[mem/VERDICTS_PER_WORD][VERDICT_FIELD_W*(mem%VERDICTS_PER_WORD)+:VERDICT_W] =
          verdict[mem];
    end
  end



  // Windows
  assign in_lane = (request_addr[APB_ADDR_W-1:8] == REG_LANE[APB_ADDR_W-1:8])
      && ({1'b0, request_addr[7:2]} < 7'(NUM_MEM));
  assign in_ucode = (request_addr[APB_ADDR_W-1:8] == REG_UCODE[APB_ADDR_W-1:8])
      && ({1'b0, request_addr[7:3]} < 6'(UCODE_DEPTH));
  assign in_verdict = (request_addr[APB_ADDR_W-1:5] == REG_VERDICT[APB_ADDR_W-1:5]);

  assign lane_index = LANE_W'(request_addr[7:2]);
  assign ucode_index = UCODE_W'(request_addr[7:3]);
  assign ucode_control_word = request_addr[2];

  // Decode the address
  always_comb begin
    mapped = 1'b1;
    writable = 1'b0;
    lockable = 1'b0;
    command_register = 1'b0;
    read_value = '0;
    case (request_addr)
      REG_ID: read_value = {ID_MAGIC, ID_VERSION, 5'b00000, HAS_TAP, HAS_SERIAL, HAS_BIRA};
      REG_BUILD: begin
        read_value = {
          2'b00, 6'(UCODE_DEPTH), 1'b0, 7'(FIFO_DEPTH), 4'h0, 4'(NUM_SLOT), 1'b0, 7'(NUM_MEM)
        };
      end
      REG_CTRL: begin
        writable   = 1'b1;
        read_value = 32'(stream_enable);
      end
      REG_CMD, REG_ABORT, REG_CSTAT_POP, REG_LOG_POP: begin
        writable = 1'b1;
        command_register = 1'b1;
      end
      REG_STATUS: begin
        read_value = {
          22'h0,
          auto_active,
          done,
          log_overflow,
          log_head_valid,
          status_valid,
          locked,
          3'(queue_count),
          command_running
        };
      end
      REG_CSTAT: begin
        // Show zero while empty, because the FIFO storage is not reset
        if (status_valid) begin
          read_value = {
            8'h00, status_code, status_valid, 1'b0, status_source, status_opcode, status_sequence
          };
        end
      end
      REG_ERROR: begin
        writable   = 1'b1;
        read_value = {8'h00, error_count, error_code};
      end
      REG_IRQ_STATUS: begin
        writable   = 1'b1;
        read_value = 32'(irq_status);
      end
      REG_IRQ_ENABLE: begin
        writable   = 1'b1;
        read_value = 32'(irq_enable);
      end
      REG_BUDGET: begin
        writable   = 1'b1;
        lockable   = 1'b1;
        read_value = 32'(budget);
      end
      REG_WATCHDOG: begin
        writable   = 1'b1;
        lockable   = 1'b1;
        read_value = watchdog;
      end
      REG_HOLD_TIMEOUT: begin
        writable   = 1'b1;
        lockable   = 1'b1;
        read_value = 32'(hold_timeout);
      end
      REG_PAUSE: begin
        writable   = 1'b1;
        lockable   = 1'b1;
        read_value = 32'(pause_cycles);
      end
      REG_PROG_LEN: begin
        writable   = 1'b1;
        lockable   = 1'b1;
        read_value = 32'(program_length);
      end
      REG_LOG_COUNT: read_value = 32'(log_count);
      REG_DROP_COUNT: read_value = log_dropped;
      REG_LOG_LO: begin
        read_value = (request_source == SRC_TAP) ?
            tap_hold[APB_DATA_W-1:0] : apb_hold[APB_DATA_W-1:0];
      end
      REG_LOG_HI: begin
        read_value = (request_source == SRC_TAP) ?
            tap_hold[RECORD_W-1:APB_DATA_W] : apb_hold[RECORD_W-1:APB_DATA_W];
      end
      REG_LOG_VALID: begin
        read_value = 32'((request_source == SRC_TAP) ? tap_hold_valid : apb_hold_valid);
      end
      REG_FAIL_LO: read_value = fail_bits[APB_DATA_W-1:0];
      REG_FAIL_HI: read_value = fail_bits[MAX_MEM-1:APB_DATA_W];
      REG_TESTED_LO: read_value = tested_bits[APB_DATA_W-1:0];
      REG_TESTED_HI: read_value = tested_bits[MAX_MEM-1:APB_DATA_W];
      REG_REPAIR_SEL: begin
        writable   = 1'b1;
        read_value = 32'(repair_select);
      end
      REG_REPAIR_LO: read_value = repair_word[APB_DATA_W-1:0];
      REG_REPAIR_HI: read_value = 32'(repair_word[REPAIR_W-1:APB_DATA_W]);
      REG_FUSE_STATUS: read_value = 32'(fuse_valid);
      REG_IMAGE_INDEX: begin
        writable   = 1'b1;
        read_value = 32'(image_index);
      end
      REG_IMAGE_DATA: read_value = image_data;
      REG_IMAGE_LEN: read_value = 32'(image_length);
      REG_SPARE_DEFECT: read_value = 32'(spare_defect);
      default: begin
        if (in_lane) begin
          writable   = 1'b1;
          lockable   = 1'b1;
          read_value = lane_read_data;
        end else if (in_ucode) begin
          writable   = 1'b1;
          lockable   = 1'b1;
          read_value = ucode_read_data;
        end else if (in_verdict) begin
          read_value = verdict_word[request_addr[4:2]];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Reject bad accesses and malformed commands
  always_comb begin
    reject_code = ST_OK;
    if (!mapped) begin
      reject_code = ST_BAD_ADDRESS;
    end else if (request_write) begin
      if (!writable || !request_privileged || (command_register && request_strobe != '1)) begin
        reject_code = ST_BAD_ADDRESS;
      end else if (lockable && locked) begin
        reject_code = ST_LOCKED;
      end else if (request_addr == REG_CMD) begin
        reject_code = command_status;
      end
    end
  end

  assign reject = request_valid && (reject_code != ST_OK);
  assign write_ok = request_valid && request_write && (reject_code == ST_OK);

  assign response_valid = request_valid;
  assign response_source = request_source;
  assign response_data = request_write ? '0 : read_value;
  assign response_error = reject;

  // Actions
  assign command_word = request_wdata;
  assign command_push = write_ok && (request_addr == REG_CMD);
  assign command_source = request_source;
  assign abort_request = write_ok && (request_addr == REG_ABORT) && request_wdata[0];
  assign status_pop = write_ok && (request_addr == REG_CSTAT_POP);
  assign log_pop = write_ok && (request_addr == REG_LOG_POP) && !stream_enable && log_head_valid;

  assign window_write_lane = write_ok && in_lane;
  assign window_write_ucode = write_ok && in_ucode;
  assign window_write_data = request_wdata;
  assign window_write_strobe = request_strobe;

  // Configuration registers
  assign merged_write = merge_bytes(read_value, request_wdata, request_strobe);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_enable <= 1'b0;
      irq_enable <= '0;
      budget <= BUDGET_RESET;
      watchdog <= WATCHDOG_RESET;
      hold_timeout <= HOLD_TIMEOUT_RESET;
      pause_cycles <= PAUSE_RESET;
      program_length <= (ELEM_W + 1)'(1);
      repair_select <= '0;
      image_index <= '0;
    end else if (write_ok) begin
      case (request_addr)
        REG_CTRL: stream_enable <= merged_write[0];
        REG_IRQ_ENABLE: irq_enable <= merged_write[IRQ_W-1:0];
        REG_BUDGET: budget <= merged_write[BUDGET_W-1:0];
        REG_WATCHDOG: watchdog <= merged_write;
        REG_HOLD_TIMEOUT: hold_timeout <= merged_write[HOLD_TIMEOUT_W-1:0];
        REG_PAUSE: pause_cycles <= merged_write[PAUSE_W-1:0];
        REG_PROG_LEN: program_length <= merged_write[ELEM_W:0];
        REG_REPAIR_SEL: repair_select <= merged_write[MEM_ID_W-1:0];
        REG_IMAGE_INDEX: image_index <= merged_write[FUSE_ADDR_W-1:0];
        default: ;
      endcase
    end
  end

  // Sticky error register, any write clears it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_code  <= ST_OK;
      error_count <= '0;
    end else if (reject) begin
      error_code <= reject_code;
      if (error_count != '1) begin
        error_count <= error_count + 1'b1;
      end
    end else if (write_ok && request_addr == REG_ERROR) begin
      error_code  <= ST_OK;
      error_count <= '0;
    end
  end

  // Interrupt status, set by events and cleared by writing 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      overflow_seen <= 1'b0;
    end else begin
      overflow_seen <= log_overflow;
      if (write_ok && request_addr == REG_IRQ_STATUS && request_strobe[0]) begin
        irq_status <= irq_status & ~request_wdata[IRQ_W-1:0];
      end
      if (status_posted) begin
        irq_status[IRQ_STATUS_BIT] <= 1'b1;
      end
      if (reject) begin
        irq_status[IRQ_ERROR_BIT] <= 1'b1;
      end
      if (log_overflow && !overflow_seen) begin
        irq_status[IRQ_OVERFLOW_BIT] <= 1'b1;
      end
    end
  end

  // Fail-log holding registers, one per source
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_hold_valid <= 1'b0;
      tap_hold_valid <= 1'b0;
    end else if (log_clear) begin
      apb_hold_valid <= 1'b0;
      tap_hold_valid <= 1'b0;
    end else if (write_ok && request_addr == REG_LOG_POP && !stream_enable) begin
      if (request_source == SRC_TAP) begin
        tap_hold_valid <= log_head_valid;
      end else begin
        apb_hold_valid <= log_head_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_hold <= '0;
      tap_hold <= '0;
    end else if (log_clear) begin
      apb_hold <= '0;
      tap_hold <= '0;
    end else if (log_pop) begin
      if (request_source == SRC_TAP) begin
        tap_hold <= log_head;
      end else begin
        apb_hold <= log_head;
      end
    end
  end

  // Interrupt
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= ((irq_status & irq_enable) != '0);
    end
  end

endmodule
