// Reedling-MBIST top level

module rl_top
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
    // Core clock and reset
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

    // eFuse word read port
    output logic                   fuse_req,
    output logic [FUSE_ADDR_W-1:0] fuse_addr,
    input  logic                   fuse_ack,
    input  logic [FUSE_DATA_W-1:0] fuse_rdata,

    // Fail-record stream
    output logic                rec_valid,
    input  logic                rec_ready,
    output logic [RECORD_W-1:0] rec_data,

    // Power-on sequence and status
    input  logic                              autostart,
    output logic                              done,
    output logic                              busy,
    output logic                              irq,
    output logic [NUM_MEM-1:0]                mem_fail,
    output logic [NUM_MEM-1:0][VERDICT_W-1:0] mem_verdict,
    output logic                              repair_busy,
    output logic                              repair_chain_out,

    // Functional ports of the memories
    input  logic [NUM_MEM-1:0]             func_ce,
    input  logic [NUM_MEM-1:0]             func_we,
    input  logic [NUM_MEM-1:0][ADDR_W-1:0] func_addr,
    input  logic [NUM_MEM-1:0][DATA_W-1:0] func_wdata,
    output logic [NUM_MEM-1:0][DATA_W-1:0] func_rdata,

    // SRAM ports
    output logic [NUM_MEM-1:0]                             sram_ce,
    output logic [NUM_MEM-1:0]                             sram_we,
    output logic [NUM_MEM-1:0][ADDR_W-1:0]                 sram_addr,
    output logic [NUM_MEM-1:0][DATA_W-1:0]                 sram_wdata,
    input  logic [NUM_MEM-1:0][DATA_W-1:0]                 sram_rdata,
    output logic [NUM_MEM-1:0][       1:0]                 sram_spare_row_en,
    output logic [NUM_MEM-1:0][       1:0][    ADDR_W-1:0] sram_spare_row,
    output logic [NUM_MEM-1:0][       1:0]                 sram_spare_col_en,
    output logic [NUM_MEM-1:0][       1:0][PHYS_COL_W-1:0] sram_spare_col
);

  logic core_rst_n;
  logic unit_rst_n;
  logic soft_reset;
  logic confirm_run;
  logic [NUM_MEM-1:0] lane_tested;
  logic [NUM_MEM-1:0] lane_incomplete;
  verdict_e [NUM_MEM-1:0] verdict;

  rl_ucode_if #(.UCODE_DEPTH(UCODE_DEPTH)) ucode_bus ();
  rl_run_if #(.NUM_MEM(NUM_MEM)) run_bus ();
  rl_slot_if #(.NUM_SLOT(NUM_SLOT)) slot_bus ();
  rl_collar_if collar_bus[NUM_MEM] ();
  rl_result_if #(.NUM_MEM(NUM_MEM)) result_bus ();
  rl_log_if #(
      .NUM_MEM(NUM_MEM),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) log_bus ();
  rl_event_if event_bus ();
  rl_bira_if #(.NUM_MEM(NUM_MEM)) bira_bus ();
  rl_repair_if #(.NUM_MEM(NUM_MEM)) repair_bus ();
  rl_chain_if chain_bus ();
  rl_chain_if chain_link[NUM_MEM] ();

  // Core reset
  rl_reset_sync u_reset_sync (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(core_rst_n)
  );

  // Soft reset clears run state, not configuration or active repairs
  assign unit_rst_n = core_rst_n && !soft_reset;

  // Registers, commands, TAP
  rl_access #(
      .NUM_MEM(NUM_MEM),
      .MEM_TABLE(MEM_TABLE),
      .NUM_SLOT(NUM_SLOT),
      .FIFO_DEPTH(FIFO_DEPTH),
      .UCODE_DEPTH(UCODE_DEPTH),
      .HAS_BIRA(HAS_BIRA),
      .HAS_SERIAL(HAS_SERIAL),
      .HAS_TAP(HAS_TAP)
  ) u_access (
      .clk(clk),
      .rst_n(core_rst_n),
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
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .autostart(autostart),
      .done(done),
      .busy(busy),
      .irq(irq),
      .soft_reset(soft_reset),
      .confirm_run(confirm_run),
      .verdict(verdict),
      .lane_tested(lane_tested),
      .ucode(ucode_bus.store),
      .run(run_bus.access),
      .log(log_bus.access),
      .repair(repair_bus.access)
  );

  // March engines, one per slot
  for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_seq
    rl_seq #(
        .SLOT(slot),
        .NUM_SLOT(NUM_SLOT),
        .UCODE_DEPTH(UCODE_DEPTH)
    ) u_seq (
        .clk  (clk),
        .rst_n(unit_rst_n),
        .slots(slot_bus.seq),
        .ucode(ucode_bus.fetch)
    );
  end

  // Groups, lanes and addresses
  rl_sched #(
      .NUM_MEM(NUM_MEM),
      .MEM_TABLE(MEM_TABLE),
      .NUM_SLOT(NUM_SLOT),
      .HAS_SERIAL(HAS_SERIAL)
  ) u_sched (
      .clk(clk),
      .rst_n(unit_rst_n),
      .run(run_bus.sched),
      .slots(slot_bus.sched),
      .collar(collar_bus.sched),
      .result(result_bus.sched),
      .bira(bira_bus.sched),
      .lane_tested(lane_tested),
      .lane_incomplete(lane_incomplete)
  );

  // Collars
  for (genvar mem = 0; mem < NUM_MEM; mem++) begin : g_collar
    rl_collar #(
        .CFG(port_kind(MEM_TABLE[mem])),
        .HAS_SERIAL(HAS_SERIAL)
    ) u_collar (
        .clk(clk),
        .rst_n(core_rst_n),
        .unit_rst_n(unit_rst_n),
        .collar(collar_bus[mem].collar),
        .chain(chain_link[mem].collar),
        .func_ce(func_ce[mem]),
        .func_we(func_we[mem]),
        .func_addr(func_addr[mem]),
        .func_wdata(func_wdata[mem]),
        .func_rdata(func_rdata[mem]),
        .sram_ce(sram_ce[mem]),
        .sram_we(sram_we[mem]),
        .sram_addr(sram_addr[mem]),
        .sram_wdata(sram_wdata[mem]),
        .sram_rdata(sram_rdata[mem]),
        .sram_spare_row_en(sram_spare_row_en[mem]),
        .sram_spare_row(sram_spare_row[mem]),
        .sram_spare_col_en(sram_spare_col_en[mem]),
        .sram_spare_col(sram_spare_col[mem])
    );
  end

  // Comparators and fail log
  rl_ora #(
      .NUM_MEM(NUM_MEM),
      .MEM_TABLE(MEM_TABLE),
      .NUM_SLOT(NUM_SLOT),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_ora (
      .clk(clk),
      .rst_n(unit_rst_n),
      .slots(slot_bus.monitor),
      .collar(collar_bus.ora),
      .result(result_bus.ora),
      .log(log_bus.ora),
      .events(event_bus.ora),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_data(rec_data)
  );

  assign mem_fail = log_bus.mem_fail;

  // Redundancy analysis
  if (HAS_BIRA) begin : g_bira
    rl_bira #(
        .NUM_MEM  (NUM_MEM),
        .MEM_TABLE(MEM_TABLE)
    ) u_bira (
        .clk(clk),
        .rst_n(unit_rst_n),
        .events(event_bus.bira),
        .bira(bira_bus.bira)
    );
  end else begin : g_no_bira
    assign event_bus.ready = 1'b1;
    assign bira_bus.busy = 1'b0;
    assign bira_bus.allocation = '0;
    assign bira_bus.analyzed = '0;
    assign bira_bus.repairable = '0;
    assign bira_bus.defective = '0;
  end

  // Per-memory verdicts
  rl_verdict #(
      .NUM_MEM  (NUM_MEM),
      .MEM_TABLE(MEM_TABLE),
      .HAS_BIRA (HAS_BIRA)
  ) u_verdict (
      .clk(clk),
      .rst_n(unit_rst_n),
      .confirm_run(confirm_run),
      .lane_tested(lane_tested),
      .lane_incomplete(lane_incomplete),
      .mem_fail(log_bus.mem_fail),
      .bira(bira_bus.verdict),
      .verdict(verdict)
  );

  for (genvar mem = 0; mem < NUM_MEM; mem++) begin : g_verdict_out
    assign mem_verdict[mem] = verdict[mem];
  end

  // eFuse, merge and repair chain
  rl_repair #(
      .NUM_MEM  (NUM_MEM),
      .MEM_TABLE(MEM_TABLE)
  ) u_repair (
      .clk(clk),
      .rst_n(core_rst_n),
      .unit_rst_n(unit_rst_n),
      .fuse_req(fuse_req),
      .fuse_addr(fuse_addr),
      .fuse_ack(fuse_ack),
      .fuse_rdata(fuse_rdata),
      .cmd(repair_bus.repair),
      .bira(bira_bus.repair),
      .chain(chain_bus.repair),
      .repair_busy(repair_busy)
  );

  // Link the collars into one repair chain, memory 0 first
  for (genvar mem = 0; mem < NUM_MEM; mem++) begin : g_chain
    assign chain_link[mem].shift   = chain_bus.shift;
    assign chain_link[mem].update  = chain_bus.update;
    assign chain_link[mem].capture = chain_bus.capture;
    if (mem == 0) begin : g_head
      assign chain_link[mem].chain_in = chain_bus.chain_in;
    end else begin : g_next
      assign chain_link[mem].chain_in = chain_link[mem-1].chain_out;
    end
  end

  assign chain_bus.chain_out = chain_link[NUM_MEM-1].chain_out;
  assign repair_chain_out = chain_link[NUM_MEM-1].chain_out;

endmodule
