// Register access, commands and TAP

module rl_access
  import rl_pkg::*;
#(
    parameter int NUM_MEM = DEFAULT_NUM_MEM,
    parameter mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = DEFAULT_MEM_TABLE[NUM_MEM-1:0],
    parameter int NUM_SLOT = DEFAULT_NUM_SLOT,
    parameter int FIFO_DEPTH = DEFAULT_FIFO_DEPTH,
    parameter int UCODE_DEPTH = DEFAULT_UCODE_DEPTH,
    parameter bit HAS_BIRA = BUILD_HAS_BIRA,
    parameter bit HAS_SERIAL = BUILD_HAS_SERIAL,
    parameter bit HAS_TAP = BUILD_HAS_TAP
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [APB_PROT_W-1:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // IEEE 1149.1 TAP
    input  logic tck,
    input  logic tms,
    input  logic tdi,
    input  logic trst_n,
    output logic tdo,
    output logic tdo_en,

    // Power-on sequence and status
    input  logic autostart,
    output logic done,
    output logic busy,
    output logic irq,
    output logic soft_reset,
    output logic confirm_run,

    // Results
    input verdict_e [NUM_MEM-1:0] verdict,
    input logic     [NUM_MEM-1:0] lane_tested,

    rl_ucode_if.store ucode,
    rl_run_if.access run,
    rl_log_if.access log,
    rl_repair_if.access repair
);

  localparam int LANE_W = (NUM_MEM > 1) ? $clog2(NUM_MEM) : 1;
  localparam int UCODE_W = (UCODE_DEPTH > 1) ? $clog2(UCODE_DEPTH) : 1;
  localparam int QUEUE_W = $clog2(CMD_QUEUE_DEPTH + 1);

  localparam int SEQUENCE_W = 8;

  // APB side
  logic apb_request;
  logic apb_write;
  logic [APB_ADDR_W-1:2] apb_addr;
  logic [APB_DATA_W-1:0] apb_wdata;
  logic [APB_STRB_W-1:0] apb_strobe;
  logic apb_privileged;
  logic apb_grant;

  // TAP side
  logic tap_request;
  logic tap_write;
  logic [APB_ADDR_W-1:2] tap_addr;
  logic [APB_DATA_W-1:0] tap_wdata;
  logic tap_grant;
  logic tap_cancel;

  // Responses
  logic response_valid;
  source_e response_source;
  logic [APB_DATA_W-1:0] response_data;
  logic response_error;

  // Windows
  logic window_write_lane;
  logic window_write_ucode;
  logic [LANE_W-1:0] lane_index;
  logic [UCODE_W-1:0] ucode_index;
  logic ucode_control_word;
  logic [APB_DATA_W-1:0] lane_read_data;
  logic [APB_DATA_W-1:0] ucode_read_data;
  logic [APB_DATA_W-1:0] window_write_data;
  logic [APB_STRB_W-1:0] window_write_strobe;

  // Configuration
  logic [BUDGET_W-1:0] budget;
  logic [RUN_CYCLES_W-1:0] watchdog;
  logic [ELEM_W:0] program_length;
  logic program_ok;
  logic program_serial_ok;
  logic program_reads;
  logic [NUM_GROUP-1:0] group_empty;
  logic [NUM_GROUP-1:0] group_mixed;
  logic [NUM_GROUP-1:0] group_serial;
  logic [NUM_GROUP-1:0] group_over_budget;

  // Commands
  logic [APB_DATA_W-1:0] command_word;
  status_e command_status;
  logic command_push;
  source_e command_source;
  logic abort_request;
  logic status_pop;
  logic status_valid;
  logic [SEQUENCE_W-1:0] status_sequence;
  cmd_opcode_e status_opcode;
  source_e status_source;
  status_e status_code;

  logic space_ok;
  logic locked;
  logic [QUEUE_W-1:0] queue_count;

  logic auto_active;
  logic command_running;
  logic status_posted;
  logic [NUM_GROUP-1:0] confirm_groups;

  // APB4 slave
  rl_apb_slave u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .request(apb_request),
      .request_write(apb_write),
      .request_addr(apb_addr),
      .request_wdata(apb_wdata),
      .request_strobe(apb_strobe),
      .request_privileged(apb_privileged),
      .grant(apb_grant),
      .response_valid(response_valid),
      .response_source(response_source),
      .response_data(response_data),
      .response_error(response_error)
  );

  // TAP and its clock crossing
  if (HAS_TAP) begin : g_tap
    rl_tap u_tap (
        .clk(clk),
        .rst_n(rst_n),
        .tck(tck),
        .tms(tms),
        .tdi(tdi),
        .trst_n(trst_n),
        .tdo(tdo),
        .tdo_en(tdo_en),
        .request(tap_request),
        .request_write(tap_write),
        .request_addr(tap_addr),
        .request_wdata(tap_wdata),
        .grant(tap_grant),
        .response_valid(response_valid && (response_source == SRC_TAP)),
        .response_data(response_data),
        .response_error(response_error),
        .cancel(tap_cancel)
    );
  end else begin : g_no_tap
    /* verilator lint_off UNUSEDSIGNAL */
    // The TAP pins stay unconnected when the TAP is left out
    logic unused_tap;
    assign unused_tap = tck ^ tms ^ tdi ^ trst_n ^ tap_grant;
    /* verilator lint_on UNUSEDSIGNAL */
    assign tdo = 1'b0;
    assign tdo_en = 1'b0;
    assign tap_request = 1'b0;
    assign tap_write = 1'b0;
    assign tap_addr = '0;
    assign tap_wdata = '0;
    assign tap_cancel = 1'b0;
  end

  // Registers and access engine
  rl_regfile #(
      .NUM_MEM(NUM_MEM),
      .NUM_SLOT(NUM_SLOT),
      .FIFO_DEPTH(FIFO_DEPTH),
      .UCODE_DEPTH(UCODE_DEPTH),
      .HAS_BIRA(HAS_BIRA),
      .HAS_SERIAL(HAS_SERIAL),
      .HAS_TAP(HAS_TAP)
  ) u_regfile (
      .clk(clk),
      .rst_n(rst_n),
      .apb_request(apb_request),
      .apb_write(apb_write),
      .apb_addr(apb_addr),
      .apb_wdata(apb_wdata),
      .apb_strobe(apb_strobe),
      .apb_privileged(apb_privileged),
      .apb_grant(apb_grant),
      .tap_request(tap_request),
      .tap_write(tap_write),
      .tap_addr(tap_addr),
      .tap_wdata(tap_wdata),
      .tap_grant(tap_grant),
      .response_valid(response_valid),
      .response_source(response_source),
      .response_data(response_data),
      .response_error(response_error),
      .stream_enable(log.stream_enable),
      .hold_timeout(log.hold_timeout),
      .budget(budget),
      .watchdog(watchdog),
      .pause_cycles(run.pause_cycles),
      .program_length(program_length),
      .repair_select(repair.repair_select),
      .image_index(repair.image_index),
      .window_write_lane(window_write_lane),
      .lane_index(lane_index),
      .lane_read_data(lane_read_data),
      .window_write_ucode(window_write_ucode),
      .ucode_index(ucode_index),
      .ucode_control_word(ucode_control_word),
      .ucode_read_data(ucode_read_data),
      .window_write_data(window_write_data),
      .window_write_strobe(window_write_strobe),
      .command_word(command_word),
      .command_status(command_status),
      .command_push(command_push),
      .command_source(command_source),
      .abort_request(abort_request),
      .status_pop(status_pop),
      .status_valid(status_valid),
      .status_sequence(status_sequence),
      .status_opcode(status_opcode),
      .status_source(status_source),
      .status_code(status_code),

      .locked(locked),
      .queue_count(queue_count),

      .auto_active(auto_active),
      .done(done),
      .command_running(command_running),
      .status_posted(status_posted),
      .log_clear(log.clear),
      .log_pop(log.pop),
      .log_head_valid(log.head_valid),
      .log_head(log.head),
      .log_count(log.count),
      .log_dropped(log.dropped),
      .log_overflow(log.overflow),
      .mem_fail(log.mem_fail),

      .repair_word(repair.repair_word),
      .spare_defect(repair.defect_flags),
      .fuse_valid(repair.fuse_valid),
      .image_data(repair.image_data),
      .image_length(repair.image_length),
      .verdict(verdict),
      .lane_tested(lane_tested),
      .irq(irq)
  );

  assign run.budget = budget;

  // Lane registers and group aggregates
  rl_lane_table #(
      .NUM_MEM  (NUM_MEM),
      .MEM_TABLE(MEM_TABLE)
  ) u_lane_table (
      .clk(clk),
      .rst_n(rst_n),
      .write(window_write_lane),
      .index(lane_index),
      .write_data(window_write_data),
      .write_strobe(window_write_strobe[1:0]),
      .read_data(lane_read_data),
      .budget(budget),
      .lane(run.lane),
      .group_cost(run.group_cost),
      .group_empty(group_empty),
      .group_mixed(group_mixed),
      .group_serial(group_serial),
      .group_over_budget(group_over_budget)
  );

  // Microcode
  rl_ucode_store #(
      .UCODE_DEPTH(UCODE_DEPTH)
  ) u_ucode_store (
      .clk(clk),
      .rst_n(rst_n),
      .write(window_write_ucode),
      .index(ucode_index),
      .control_word(ucode_control_word),
      .write_data(window_write_data),
      .write_strobe(window_write_strobe),
      .read_data(ucode_read_data),
      .program_length(program_length),
      .program_ok(program_ok),
      .program_serial_ok(program_serial_ok),
      .program_reads(program_reads),
      .ucode(ucode)
  );

  // Flag runs of a microcode program without reads
  assign run.no_read = (run.args.program_select == PROG_UCODE) && !program_reads;

  // Command validation
  rl_cmd_check #(
      .HAS_BIRA  (HAS_BIRA),
      .HAS_SERIAL(HAS_SERIAL)
  ) u_cmd_check (
      .command(command_word),
      .group_empty(group_empty),
      .group_mixed(group_mixed),
      .group_serial(group_serial),
      .group_over_budget(group_over_budget),
      .program_ok(program_ok),
      .program_serial_ok(program_serial_ok),
      .space_ok(space_ok),
      .status(command_status)
  );

  // Collect the groups that hold an unconfirmed memory
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      confirm_groups <= '0;
    end else begin
      confirm_groups <= '0;
      for (int mem = 0; mem < NUM_MEM; mem++) begin
        if (run.lane[mem].enable && verdict[mem] == VERDICT_UNCONFIRMED) begin
          confirm_groups[run.lane[mem].group] <= 1'b1;
        end
      end
    end
  end

  // Command queue and executor
  rl_cmd_exec #(
      .NUM_MEM(NUM_MEM),
      .MEM_TABLE(MEM_TABLE),
      .HAS_BIRA(HAS_BIRA),
      .HAS_SERIAL(HAS_SERIAL)
  ) u_cmd_exec (
      .clk(clk),
      .rst_n(rst_n),
      .autostart(autostart),
      .push(command_push),
      .push_command(command_word),
      .push_source(command_source),
      .abort_request(abort_request),
      .tap_cancel(tap_cancel),
      .watchdog(watchdog),
      .confirm_groups(confirm_groups),
      .status_pop(status_pop),
      .status_valid(status_valid),
      .status_sequence(status_sequence),
      .status_opcode(status_opcode),
      .status_source(status_source),
      .status_code(status_code),

      .space_ok(space_ok),
      .locked(locked),
      .queue_count(queue_count),

      .auto_active(auto_active),
      .done(done),
      .confirm_run(confirm_run),
      .command_running(command_running),
      .status_posted(status_posted),
      .run_start(run.start),
      .run_args(run.args),
      .run_abort(run.abort),
      .run_done(run.done),
      .repair_fuse_load(repair.fuse_load),
      .repair_apply(repair.apply),
      .repair_merge(repair.merge),
      .repair_abort(repair.abort),
      .repair_done(repair.done),
      .repair_status(repair.status),
      .log_clear(log.clear),
      .soft_reset(soft_reset)
  );

  assign busy = locked;

endmodule
