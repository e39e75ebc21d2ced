// Register header unit testbench

module tb_rl_regs;
  import rl_pkg::*;
  import rl_regs_header_pkg::*;

  localparam int NUM_MEM = DEFAULT_NUM_MEM;
  localparam int UCODE_DEPTH = DEFAULT_UCODE_DEPTH;
  localparam int NUM_REGS = 1 << (APB_ADDR_W - 2);

  // Second build without rl_bira and the TAP, at small sizes
  localparam int LEAN_NUM_MEM = 8;
  localparam int LEAN_NUM_SLOT = 2;
  localparam int LEAN_FIFO_DEPTH = 4;
  localparam int LEAN_UCODE_DEPTH = 4;

  // Clock and resets
  logic clk;
  logic rst_n;
  logic lean_rst_n;
  realtime core_half_period = 5.0;
  longint unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #(core_half_period) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  // TAP
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tdo;
  logic tdo_en;

  // Status and results
  logic autostart;
  logic done;
  logic busy;
  logic irq;
  logic soft_reset;
  logic confirm_run;
  verdict_e [NUM_MEM-1:0] verdict;
  logic [NUM_MEM-1:0] lane_tested;

  rl_ucode_if #(.UCODE_DEPTH(UCODE_DEPTH)) ucode ();
  rl_run_if #(.NUM_MEM(NUM_MEM)) run ();
  rl_log_if #(
      .NUM_MEM(NUM_MEM),
      .FIFO_DEPTH(DEFAULT_FIFO_DEPTH)
  ) log ();
  rl_repair_if #(.NUM_MEM(NUM_MEM)) repair ();

  tb_apb_bfm apb (
      .clk(clk),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  tb_tap_bfm tap (
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en)
  );

  rl_access dut (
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
      .ucode(ucode),
      .run(run),
      .log(log),
      .repair(repair)
  );

  // Lean build
  logic lean_psel;
  logic lean_penable;
  logic lean_pwrite;
  logic [APB_ADDR_W-1:0] lean_paddr;
  logic [APB_DATA_W-1:0] lean_pwdata;
  logic [3:0] lean_pstrb;
  logic [2:0] lean_pprot;
  logic [APB_DATA_W-1:0] lean_prdata;
  logic lean_pready;
  logic lean_pslverr;
  logic lean_tdo;
  logic lean_tdo_en;
  logic lean_done;
  logic lean_busy;
  logic lean_irq;
  logic lean_soft_reset;
  logic lean_confirm_run;
  verdict_e [LEAN_NUM_MEM-1:0] lean_verdict;

  rl_ucode_if #(.UCODE_DEPTH(LEAN_UCODE_DEPTH)) lean_ucode ();
  rl_run_if #(.NUM_MEM(LEAN_NUM_MEM)) lean_run ();
  rl_log_if #(
      .NUM_MEM(LEAN_NUM_MEM),
      .FIFO_DEPTH(LEAN_FIFO_DEPTH)
  ) lean_log ();
  rl_repair_if #(.NUM_MEM(LEAN_NUM_MEM)) lean_repair ();

  tb_apb_bfm lean_apb (
      .clk(clk),
      .psel(lean_psel),
      .penable(lean_penable),
      .pwrite(lean_pwrite),
      .paddr(lean_paddr),
      .pwdata(lean_pwdata),
      .pstrb(lean_pstrb),
      .pprot(lean_pprot),
      .prdata(lean_prdata),
      .pready(lean_pready),
      .pslverr(lean_pslverr)
  );

  rl_access #(
      .NUM_MEM(LEAN_NUM_MEM),
      .NUM_SLOT(LEAN_NUM_SLOT),
      .FIFO_DEPTH(LEAN_FIFO_DEPTH),
      .UCODE_DEPTH(LEAN_UCODE_DEPTH),
      .HAS_BIRA(1'b0),
      .HAS_SERIAL(1'b1),
      .HAS_TAP(1'b0)
  ) lean (
      .clk(clk),
      .rst_n(lean_rst_n),
      .psel(lean_psel),
      .penable(lean_penable),
      .pwrite(lean_pwrite),
      .paddr(lean_paddr),
      .pwdata(lean_pwdata),
      .pstrb(lean_pstrb),
      .pprot(lean_pprot),
      .prdata(lean_prdata),
      .pready(lean_pready),
      .pslverr(lean_pslverr),
      .tck(1'b0),
      .tms(1'b1),
      .tdi(1'b0),
      .trst_n(1'b0),
      .tdo(lean_tdo),
      .tdo_en(lean_tdo_en),
      .autostart(1'b1),
      .done(lean_done),
      .busy(lean_busy),
      .irq(lean_irq),
      .soft_reset(lean_soft_reset),
      .confirm_run(lean_confirm_run),
      .verdict(lean_verdict),
      .lane_tested('0),
      .ucode(lean_ucode),
      .run(lean_run),
      .log(lean_log),
      .repair(lean_repair)
  );

  // Scheduler stand-in. A run ends run_length cycles after its start, unless run_hold keeps it
  // going, and at once after an abort.
  int run_length = 4;
  bit run_hold = 1'b0;
  int run_left;
  run_args_t last_args;

  always @(posedge clk) begin
    run.done <= 1'b0;
    if (!rst_n) begin
      run.busy <= 1'b0;
      run_left <= 0;
    end else if (run.start) begin
      run.busy  <= 1'b1;
      run_left  <= run_length;
      last_args <= run.args;
    end else if (run.busy && (run.abort || (!run_hold && run_left == 0))) begin
      run.busy <= 1'b0;
      run.done <= 1'b1;
    end else if (run.busy && run_left > 0) begin
      run_left <= run_left - 1;
    end
  end

  // Repair stand-in, ends a fuse load or an apply after a few cycles with repair_status
  int repair_left;
  status_e repair_status = ST_OK;

  always_comb repair.status = repair_status;

  always @(posedge clk) begin
    repair.done <= 1'b0;
    if (!rst_n) begin
      repair.busy <= 1'b0;
      repair_left <= 0;
    end else if (repair.fuse_load || repair.apply) begin
      repair.busy <= 1'b1;
      repair_left <= 3;
    end else if (repair.busy && (repair.abort || repair_left == 0)) begin
      repair.busy <= 1'b0;
      repair.done <= 1'b1;
    end else if (repair.busy) begin
      repair_left <= repair_left - 1;
    end
  end

  // Stand-ins of the lean build
  int lean_run_left;
  int lean_repair_left;

  always @(posedge clk) begin
    lean_run.done <= 1'b0;
    lean_repair.done <= 1'b0;
    if (!lean_rst_n) begin
      lean_run.busy <= 1'b0;
      lean_repair.busy <= 1'b0;
      lean_run_left <= 0;
      lean_repair_left <= 0;
    end else begin
      if (lean_run.start) begin
        lean_run.busy <= 1'b1;
        lean_run_left <= 4;
      end else if (lean_run.busy && (lean_run.abort || lean_run_left == 0)) begin
        lean_run.busy <= 1'b0;
        lean_run.done <= 1'b1;
      end else if (lean_run.busy) begin
        lean_run_left <= lean_run_left - 1;
      end
      if (lean_repair.fuse_load || lean_repair.apply) begin
        lean_repair.busy <= 1'b1;
        lean_repair_left <= 3;
      end else if (lean_repair.busy && (lean_repair.abort || lean_repair_left == 0)) begin
        lean_repair.busy <= 1'b0;
        lean_repair.done <= 1'b1;
      end else if (lean_repair.busy) begin
        lean_repair_left <= lean_repair_left - 1;
      end
    end
  end

  // Fail-log stand-in. As in rl_ora_log, the head is not shown while records are streamed.
  logic log_filled;

  always_comb log.head_valid = log_filled && !log.stream_enable;

  // Pulses of the outputs that act once
  int soft_resets = 0;
  int log_clears = 0;
  int log_pops = 0;

  always @(posedge clk) begin
    if (soft_reset) soft_resets <= soft_resets + 1;
    if (log.clear) log_clears <= log_clears + 1;
    if (log.pop) log_pops <= log_pops + 1;
  end

  // Results
  int passed = 0;
  int failed = 0;
  int section_passed;
  int section_failed;
  string section;

  function automatic void check(input string what, input longint unsigned value,
                                input longint unsigned expected);
    if (value == expected) begin
      passed++;
      section_passed++;
    end else begin
      failed++;
      section_failed++;
      $display("MISMATCH %s: %s is 0x%0h, expected 0x%0h", section, what, value, expected);
    end
  endfunction

  task automatic begin_section(input string name);
    section = name;
    section_passed = 0;
    section_failed = 0;
  endtask

  task automatic end_section();
    $display("regs: %s: %0d checks, %0d mismatches", section, section_passed + section_failed,
             section_failed);
  endtask

  // Masks and fields
  function automatic longint unsigned field(input int lsb, input int width);
    return ((64'h1 << width) - 1) << lsb;
  endfunction

  function automatic int lowest(input longint unsigned mask);
    for (int index = 0; index < 64; index++) begin
      if (mask[index]) return index;
    end
    return 0;
  endfunction

  // A field of a word, read through a header mask
  function automatic longint unsigned get(input longint unsigned word, input longint unsigned mask);
    return (word & mask) >> lowest(mask);
  endfunction

  // A value placed into a field given by a header mask
  function automatic longint unsigned put(input longint unsigned value,
                                          input longint unsigned mask);
    return (value << lowest(mask)) & mask;
  endfunction

  // An extractor reads exactly the field and returns it right-aligned
  function automatic void check_extractor(input string what, input longint unsigned mask,
                                          input longint unsigned ones, input int lsb,
                                          input int width);
    check({what, " bits"}, mask, field(lsb, width));
    check({what, " of all ones"}, ones, field(0, width));
  endfunction

  // Whether a value is in a list of header values
  function automatic bit named(input longint unsigned value, input longint unsigned names[]);
    foreach (names[index]) begin
      if (names[index] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Values of an enumeration of the design
  class enum_values #(
      type T = status_e
  );
    static function void collect(ref longint unsigned values[$]);
      T item;
      item = item.first();
      values.delete();
      for (int index = 0; index < item.num(); index++) begin
        values.push_back(item);
        item = item.next();
      end
    endfunction
  endclass

  // Every value has a header name, and the header has no more names than values
  function automatic void check_names(input string what, input longint unsigned values[$],
                                      input longint unsigned names[]);
    foreach (values[index]) begin
      check($sformatf("%s 0x%0h named", what, values[index]), named(values[index], names), 1);
    end
    check({what, " names"}, names.size(), values.size());
  endfunction

  // APB transfers, each started after a rising edge
  task automatic bus(input bit write, input longint unsigned address, input logic [31:0] data,
                     input logic [3:0] strobe, input logic [2:0] protection,
                     output logic [31:0] read_data, output bit error);
    int unsigned cycles;
    @(posedge clk);
    apb.transfer(write, APB_ADDR_W'(address), data, strobe, protection, read_data, error, cycles);
  endtask

  task automatic reg_read(input longint unsigned address, output logic [31:0] value);
    bit error;
    bus(1'b0, address, '0, 4'h0, 3'b001, value, error);
  endtask

  task automatic reg_write(input longint unsigned address, input longint unsigned value,
                           output bit error);
    logic [31:0] unused_data;
    bus(1'b1, address, 32'(value), 4'hF, 3'b001, unused_data, error);
  endtask

  task automatic lean_read(input longint unsigned address, output logic [31:0] value);
    bit error;
    int unsigned cycles;
    @(posedge clk);
    lean_apb.transfer(1'b0, APB_ADDR_W'(address), '0, 4'h0, 3'b001, value, error, cycles);
  endtask

  task automatic lean_write(input longint unsigned address, input longint unsigned value,
                            output bit error);
    logic [31:0] unused_data;
    int unsigned cycles;
    @(posedge clk);
    lean_apb.transfer(1'b1, APB_ADDR_W'(address), 32'(value), 4'hF, 3'b001, unused_data, error,
                      cycles);
  endtask

  // Read ERROR through the header fields, then clear it
  task automatic take_error(output longint unsigned code, output longint unsigned count);
    logic [31:0] value;
    bit error;
    reg_read(H_ERROR, value);
    code  = get(value, H_ERROR_CODE_FIELD);
    count = get(value, H_ERROR_COUNT_FIELD);
    reg_write(H_ERROR, 0, error);
  endtask

  // Submit a command and return its rejection code, or OK when it is accepted
  task automatic submit(input longint unsigned word, output longint unsigned code);
    bit error;
    longint unsigned count;
    reg_write(H_CMD, word, error);
    code = H_ST_OK;
    if (error) take_error(code, count);
  endtask

  // Pop the completion record at the head and return its fields
  task automatic pop_record(output logic [31:0] value);
    bit error;
    reg_read(H_CSTAT, value);
    reg_write(H_CSTAT_POP, 1, error);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // RUN words with the header's field masks
  function automatic longint unsigned run_word(input longint unsigned mask,
                                               input longint unsigned program_select);
    return H_CMD_RUN_BASE | put(mask, H_CMD_RUN_MASK_FIELD) |
        put(program_select, H_CMD_RUN_PROG_FIELD);
  endfunction

  function automatic longint unsigned lane_word(input longint unsigned group,
                                                input longint unsigned weight);
    return put(group, H_LANE_GROUP_FIELD) | H_LANE_ENABLE | put(weight, H_LANE_WEIGHT_FIELD);
  endfunction

  function automatic longint unsigned default_lane(input int index);
    return lane_word(DEFAULT_MEM_TABLE[index].group, DEFAULT_MEM_TABLE[index].weight);
  endfunction

  // REGACC shift word with the header's bit positions
  function automatic logic [63:0] regacc_word(
      input bit go, input bit write, input longint unsigned offset, input logic [31:0] data);
    return 64'(data) | (64'(offset) << H_REGACC_ADDR_LSB) | (64'(write) << H_REGACC_WRITE_BIT)
        | (64'(go) << H_REGACC_GO_BIT);
  endfunction

  task automatic regacc_scan(input bit go, input bit write, input longint unsigned offset,
                             input logic [31:0] data, output logic [63:0] captured);
    tap.dr_scan(regacc_word(go, write, offset, data), TAP_DR_W, captured);
  endtask

  // One TAP register access, polled until it has completed
  task automatic tap_access(input bit write, input longint unsigned offset, input logic [31:0] data,
                            output logic [63:0] captured);
    regacc_scan(1'b1, write, offset, data, captured);
    for (int poll = 0; poll < 20; poll++) begin
      tap.idle(4);
      regacc_scan(1'b0, 1'b0, 0, 0, captured);
      if (captured[H_REGACC_COMPLETED_BIT]) break;
    end
  endtask

  // Header constants against the package
  task automatic compare_package();
    longint unsigned values[$];
    record_t record;
    repair_t word;
    spare_flags_t flags;
    longint unsigned status_names[] = '{
        H_ST_OK,
        H_ST_ABORTED,
        H_ST_TIMEOUT,
        H_ST_SKIPPED,
        H_ST_FUSE_CRC,
        H_ST_FUSE_HEADER,
        H_ST_FUSE_RANGE,
        H_ST_FUSE_NO_ACK,
        H_ST_VERIFY_FAIL,
        H_ST_NO_FUSE_IMAGE,
        H_ST_BAD_OPCODE,
        H_ST_RESERVED_SET,
        H_ST_BAD_GROUP,
        H_ST_BAD_PROGRAM,
        H_ST_OVER_BUDGET,
        H_ST_MIXED_GROUP,
        H_ST_NO_FEATURE,
        H_ST_QUEUE_FULL,
        H_ST_LOCKED,
        H_ST_BAD_ADDRESS
    };
    longint unsigned op_names[] = '{
        H_UOP_NONE,
        H_UOP_R0,
        H_UOP_R1,
        H_UOP_W0,
        H_UOP_W1,
        H_UOP_DR0,
        H_UOP_DR1,
        H_UOP_PAUSE
    };
    longint unsigned opcode_names[] = '{
        H_OP_RUN,
        H_OP_FUSE_LOAD,
        H_OP_REPAIR_APPLY,
        H_OP_CLEAR_LOG,
        H_OP_SOFT_RESET
    };
    longint unsigned verdict_names[] = '{
        H_VERDICT_NOT_TESTED,
        H_VERDICT_PASS,
        H_VERDICT_REPAIRABLE,
        H_VERDICT_UNREPAIRABLE,
        H_VERDICT_INCOMPLETE,
        H_VERDICT_FAIL,
        H_VERDICT_UNCONFIRMED
    };
    longint unsigned class_names[] = '{
        H_CLASS_NONE,
        H_CLASS_STABLE,
        H_CLASS_INTERMITTENT,
        H_CLASS_RETEST_ONLY
    };
    longint unsigned program_names[] = '{H_PROG_UCODE, H_PROG_MARCH_C, H_PROG_DIAG_RS};
    longint unsigned source_names[] = '{H_SOURCE_APB, H_SOURCE_TAP, H_SOURCE_POWER_ON};
    longint unsigned order_names[] = '{H_ORDER_UP, H_ORDER_DOWN, H_ORDER_EITHER};
    longint unsigned scheme_names[] = '{H_SCHEME_FAST_COL, H_SCHEME_FAST_ROW, H_SCHEME_COMPLEMENT};
    longint unsigned bg_names[] = '{
        H_BG_SOLID,
        H_BG_CHECKER,
        H_BG_ROW_STRIPE,
        H_BG_COL_STRIPE,
        H_BG_BIT_INDEX
    };
    begin_section("package constants");

    // Offsets
    check("ID", H_ID, REG_ID);
    check("BUILD", H_BUILD, REG_BUILD);
    check("CTRL", H_CTRL, REG_CTRL);
    check("CMD", H_CMD, REG_CMD);
    check("ABORT", H_ABORT, REG_ABORT);
    check("STATUS", H_STATUS, REG_STATUS);
    check("CSTAT", H_CSTAT, REG_CSTAT);
    check("CSTAT_POP", H_CSTAT_POP, REG_CSTAT_POP);
    check("ERROR", H_ERROR, REG_ERROR);
    check("IRQ_STATUS", H_IRQ_STATUS, REG_IRQ_STATUS);
    check("IRQ_ENABLE", H_IRQ_ENABLE, REG_IRQ_ENABLE);
    check("BUDGET", H_BUDGET, REG_BUDGET);
    check("WATCHDOG", H_WATCHDOG, REG_WATCHDOG);
    check("HOLD_TIMEOUT", H_HOLD_TIMEOUT, REG_HOLD_TIMEOUT);
    check("PAUSE", H_PAUSE, REG_PAUSE);
    check("PROG_LEN", H_PROG_LEN, REG_PROG_LEN);
    check("LOG_COUNT", H_LOG_COUNT, REG_LOG_COUNT);
    check("DROP_COUNT", H_DROP_COUNT, REG_DROP_COUNT);
    check("LOG_POP", H_LOG_POP, REG_LOG_POP);
    check("LOG_LO", H_LOG_LO, REG_LOG_LO);
    check("LOG_HI", H_LOG_HI, REG_LOG_HI);
    check("LOG_VALID", H_LOG_VALID, REG_LOG_VALID);
    check("FAIL_LO", H_FAIL_LO, REG_FAIL_LO);
    check("FAIL_HI", H_FAIL_HI, REG_FAIL_HI);
    check("TESTED_LO", H_TESTED_LO, REG_TESTED_LO);
    check("TESTED_HI", H_TESTED_HI, REG_TESTED_HI);
    check("REPAIR_SEL", H_REPAIR_SEL, REG_REPAIR_SEL);
    check("REPAIR_LO", H_REPAIR_LO, REG_REPAIR_LO);
    check("REPAIR_HI", H_REPAIR_HI, REG_REPAIR_HI);
    check("FUSE_STATUS", H_FUSE_STATUS, REG_FUSE_STATUS);
    check("IMAGE_INDEX", H_IMAGE_INDEX, REG_IMAGE_INDEX);
    check("IMAGE_DATA", H_IMAGE_DATA, REG_IMAGE_DATA);
    check("IMAGE_LEN", H_IMAGE_LEN, REG_IMAGE_LEN);
    check("SPARE_DEFECT", H_SPARE_DEFECT, REG_SPARE_DEFECT);
    foreach (H_VERDICT[index]) begin
      check($sformatf("VERDICT[%0d]", index), H_VERDICT[index], REG_VERDICT + 4 * index);
    end
    foreach (H_LANE[index]) begin
      check($sformatf("LANE[%0d]", index), H_LANE[index], REG_LANE + 4 * index);
    end
    foreach (H_UCODE_OPS[index]) begin
      check($sformatf("UCODE_OPS[%0d]", index), H_UCODE_OPS[index], REG_UCODE + 8 * index);
      check($sformatf("UCODE_CTL[%0d]", index), H_UCODE_CTL[index], REG_UCODE + 8 * index + 4);
    end

    // Reset values and widths
    check("BUDGET reset", H_BUDGET_RESET, BUDGET_RESET);
    check("WATCHDOG reset", H_WATCHDOG_RESET, WATCHDOG_RESET);
    check("HOLD_TIMEOUT reset", H_HOLD_TIMEOUT_RESET, HOLD_TIMEOUT_RESET);
    check("PAUSE reset", H_PAUSE_RESET, PAUSE_RESET);
    check("BUDGET mask", H_BUDGET_MASK, field(0, BUDGET_W));
    check("HOLD_TIMEOUT mask", H_HOLD_TIMEOUT_MASK, field(0, HOLD_TIMEOUT_W));
    check("PAUSE mask", H_PAUSE_MASK, field(0, PAUSE_W));
    check("PROG_LEN mask", H_PROG_LEN_MASK, field(0, ELEM_W + 1));
    check("REPAIR_SEL mask", H_REPAIR_SEL_MASK, field(0, MEM_ID_W));
    check("IMAGE_INDEX mask", H_IMAGE_INDEX_MASK, field(0, FUSE_ADDR_W));
    check("LOG_COUNT mask", H_LOG_COUNT_MASK, field(0, $clog2(DEFAULT_FIFO_DEPTH + 1)));
    check("IMAGE_LEN mask", H_IMAGE_LEN_MASK, field(0, FUSE_ADDR_W));

    // Identification and sources
    check("ID magic", H_ID_MAGIC, ID_MAGIC);
    check("ID version", H_ID_VERSION_1, ID_VERSION);
    check("power-on rounds", H_POWER_ON_ROUNDS, POWER_ON_ROUNDS);
    check("SRC_APB", H_SOURCE_APB, SRC_APB);
    check("SRC_TAP", H_SOURCE_TAP, SRC_TAP);
    check("SRC_AUTO", H_SOURCE_POWER_ON, SRC_AUTO);

    // Commands and codes
    check("CMD_RUN", H_OP_RUN, CMD_RUN);
    check("CMD_FUSE_LOAD", H_OP_FUSE_LOAD, CMD_FUSE_LOAD);
    check("CMD_REPAIR_APPLY", H_OP_REPAIR_APPLY, CMD_REPAIR_APPLY);
    check("CMD_CLEAR_LOG", H_OP_CLEAR_LOG, CMD_CLEAR_LOG);
    check("CMD_SOFT_RESET", H_OP_SOFT_RESET, CMD_SOFT_RESET);
    check("FUSE_LOAD word", H_CMD_FUSE_LOAD, CMD_FUSE_LOAD);
    check("CLEAR_LOG word", H_CMD_CLEAR_LOG, CMD_CLEAR_LOG);
    check("SOFT_RESET word", H_CMD_SOFT_RESET, CMD_SOFT_RESET);
    check("PROG_UCODE", H_PROG_UCODE, PROG_UCODE);
    check("PROG_MARCH_C", H_PROG_MARCH_C, PROG_MARCH_C);
    check("PROG_DIAG_RS", H_PROG_DIAG_RS, PROG_DIAG_RS);
    check("RUN base", H_CMD_RUN_BASE, CMD_RUN);
    check("RUN mask bits", H_CMD_RUN_MASK_FIELD, field(CMD_RUN_MASK_LSB, NUM_GROUP));
    check("RUN program bits", H_CMD_RUN_PROG_FIELD, field(CMD_RUN_PROG_LSB, $bits(prog_sel_e)));
    check("RUN retest bits", H_CMD_RUN_RETEST_FIELD, field(CMD_RUN_RETEST_LSB, RETEST_W));
    check("RUN hold bits", H_CMD_RUN_HOLD_FIELD, field(CMD_RUN_HOLD_BIT, 1));
    check("APPLY base", H_CMD_APPLY_BASE, CMD_REPAIR_APPLY);
    check("APPLY merge bits", H_CMD_APPLY_FIELD, field(CMD_APPLY_MERGE_BIT, 1));
    check("ST_OK", H_ST_OK, ST_OK);
    check("ST_ABORTED", H_ST_ABORTED, ST_ABORTED);
    check("ST_TIMEOUT", H_ST_TIMEOUT, ST_TIMEOUT);
    check("ST_SKIPPED", H_ST_SKIPPED, ST_SKIPPED);
    check("ST_FUSE_CRC", H_ST_FUSE_CRC, ST_FUSE_CRC);
    check("ST_FUSE_HEADER", H_ST_FUSE_HEADER, ST_FUSE_HEADER);
    check("ST_FUSE_RANGE", H_ST_FUSE_RANGE, ST_FUSE_RANGE);
    check("ST_FUSE_NO_ACK", H_ST_FUSE_NO_ACK, ST_FUSE_NO_ACK);
    check("ST_VERIFY_FAIL", H_ST_VERIFY_FAIL, ST_VERIFY_FAIL);
    check("ST_NO_FUSE_IMAGE", H_ST_NO_FUSE_IMAGE, ST_NO_FUSE_IMAGE);
    check("ST_BAD_OPCODE", H_ST_BAD_OPCODE, ST_BAD_OPCODE);
    check("ST_RESERVED_SET", H_ST_RESERVED_SET, ST_RESERVED_SET);
    check("ST_BAD_GROUP", H_ST_BAD_GROUP, ST_BAD_GROUP);
    check("ST_BAD_PROGRAM", H_ST_BAD_PROGRAM, ST_BAD_PROGRAM);
    check("ST_OVER_BUDGET", H_ST_OVER_BUDGET, ST_OVER_BUDGET);
    check("ST_MIXED_GROUP", H_ST_MIXED_GROUP, ST_MIXED_GROUP);
    check("ST_NO_FEATURE", H_ST_NO_FEATURE, ST_NO_FEATURE);
    check("ST_QUEUE_FULL", H_ST_QUEUE_FULL, ST_QUEUE_FULL);
    check("ST_LOCKED", H_ST_LOCKED, ST_LOCKED);
    check("ST_BAD_ADDRESS", H_ST_BAD_ADDRESS, ST_BAD_ADDRESS);

    // Microcode
    check("OP_NONE", H_UOP_NONE, OP_NONE);
    check("OP_R0", H_UOP_R0, OP_R0);
    check("OP_R1", H_UOP_R1, OP_R1);
    check("OP_W0", H_UOP_W0, OP_W0);
    check("OP_W1", H_UOP_W1, OP_W1);
    check("OP_DR0", H_UOP_DR0, OP_DR0);
    check("OP_DR1", H_UOP_DR1, OP_DR1);
    check("OP_PAUSE", H_UOP_PAUSE, OP_PAUSE);
    check("UOPS 0 bits", H_UOPS_FIELD_0, field(0 * OP_CODE_W, OP_CODE_W));
    check("UOPS 1 bits", H_UOPS_FIELD_1, field(1 * OP_CODE_W, OP_CODE_W));
    check("UOPS 2 bits", H_UOPS_FIELD_2, field(2 * OP_CODE_W, OP_CODE_W));
    check("UOPS 3 bits", H_UOPS_FIELD_3, field(3 * OP_CODE_W, OP_CODE_W));
    check("UOPS 4 bits", H_UOPS_FIELD_4, field(4 * OP_CODE_W, OP_CODE_W));
    check("UOPS 5 bits", H_UOPS_FIELD_5, field(5 * OP_CODE_W, OP_CODE_W));
    check("UOPS 6 bits", H_UOPS_FIELD_6, field(6 * OP_CODE_W, OP_CODE_W));
    check("UOPS 7 bits", H_UOPS_FIELD_7, field(7 * OP_CODE_W, OP_CODE_W));
    check("ORDER_UP", H_ORDER_UP, ORDER_UP);
    check("ORDER_DOWN", H_ORDER_DOWN, ORDER_DOWN);
    check("ORDER_EITHER", H_ORDER_EITHER, ORDER_EITHER);
    check("SCHEME_FAST_COLUMN", H_SCHEME_FAST_COL, SCHEME_FAST_COLUMN);
    check("SCHEME_FAST_ROW", H_SCHEME_FAST_ROW, SCHEME_FAST_ROW);
    check("SCHEME_COMPLEMENT", H_SCHEME_COMPLEMENT, SCHEME_COMPLEMENT);
    check("BG_SOLID", H_BG_SOLID, BG_SOLID);
    check("BG_CHECKER", H_BG_CHECKER, BG_CHECKER);
    check("BG_ROW_STRIPE", H_BG_ROW_STRIPE, BG_ROW_STRIPE);
    check("BG_COL_STRIPE", H_BG_COL_STRIPE, BG_COL_STRIPE);
    check("BG_BIT_INDEX", H_BG_BIT_INDEX, BG_BIT_INDEX);
    check("UCTL base", H_UCTL_BASE, 0);
    check("UCTL order bits", H_UCTL_ORDER_FIELD, field(UCTL_ORDER_LSB, ORDER_W));
    check("UCTL scheme bits", H_UCTL_SCHEME_FIELD, field(UCTL_SCHEME_LSB, SCHEME_W));
    check("UCTL background bits", H_UCTL_BG_FIELD, field(UCTL_BG_KIND_LSB, BG_KIND_W));
    check("UCTL select bits", H_UCTL_SELECT_FIELD, field(UCTL_BG_SELECT_LSB, BG_SELECT_W));
    check("UCTL right bits", H_UCTL_RIGHT_FIELD, field(UCTL_SHIFT_RIGHT_BIT, 1));

    // Fail record
    record = '0;
    record.memory = '1;
    check_extractor("record memory", H_REC_MEMORY_FIELD, H_REC_MEMORY_ONES, lowest(record), $bits(
                    record.memory));
    record = '0;
    record.address = '1;
    check_extractor("record address", H_REC_ADDRESS_FIELD, H_REC_ADDRESS_ONES, lowest(record),
                    $bits(record.address));
    record = '0;
    record.bit_index = '1;
    check_extractor("record bit", H_REC_BIT_FIELD, H_REC_BIT_ONES, lowest(record), $bits(
                    record.bit_index));
    record = '0;
    record.element = '1;
    check_extractor("record element", H_REC_ELEMENT_FIELD, H_REC_ELEMENT_ONES, lowest(record),
                    $bits(record.element));
    record = '0;
    record.op_index = '1;
    check_extractor("record operation", H_REC_OPERATION_FIELD, H_REC_OPERATION_ONES, lowest(record),
                    $bits(record.op_index));
    record = '0;
    record.background.select = '1;
    check_extractor("record background select", H_REC_BG_SELECT_FIELD, H_REC_BG_SELECT_ONES, lowest(
                    record), $bits(record.background.select));
    record = '0;
    record.background.kind = bg_kind_e'('1);
    check_extractor("record background", H_REC_BG_CODE_FIELD, H_REC_BG_CODE_ONES, lowest(record),
                    $bits(record.background.kind));
    record = '0;
    record.second = '1;
    check_extractor("record second", H_REC_SECOND_FIELD, H_REC_SECOND_ONES, lowest(record), 1);
    record = '0;
    record.shift_right = '1;
    check_extractor("record right", H_REC_RIGHT_FIELD, H_REC_RIGHT_ONES, lowest(record), 1);
    record = '0;
    record.serial = '1;
    check_extractor("record serial", H_REC_SERIAL_FIELD, H_REC_SERIAL_ONES, lowest(record), 1);
    record = '0;
    record.retest_class = retest_class_e'('1);
    check_extractor("record class", H_REC_CLASS_FIELD, H_REC_CLASS_ONES, lowest(record), $bits(
                    record.retest_class));
    record = '0;
    record.suspect = '1;
    check_extractor("record suspect", H_REC_SUSPECT_FIELD, H_REC_SUSPECT_ONES, lowest(record), 1);
    record = '0;
    record.repeat_count = '1;
    check_extractor("record repeat", H_REC_REPEAT_FIELD, H_REC_REPEAT_ONES, lowest(record), $bits(
                    record.repeat_count));
    check("CLASS_NONE", H_CLASS_NONE, CLASS_NONE);
    check("CLASS_STABLE", H_CLASS_STABLE, CLASS_STABLE);
    check("CLASS_INTERMITTENT", H_CLASS_INTERMITTENT, CLASS_INTERMITTENT);
    check("CLASS_RETEST_ONLY", H_CLASS_RETEST_ONLY, CLASS_RETEST_ONLY);

    // Repair word and spare flags
    word = '0;
    word.row0 = '1;
    check_extractor("repair row0", H_REPAIR_ROW0_FIELD, H_REPAIR_ROW0_ONES, lowest(word), $bits(
                    word.row0));
    word = '0;
    word.row0_en = '1;
    check_extractor("repair row0 enable", H_REPAIR_ROW0_EN_FIELD, H_REPAIR_ROW0_EN_ONES, lowest(word
                    ), 1);
    word = '0;
    word.row1 = '1;
    check_extractor("repair row1", H_REPAIR_ROW1_FIELD, H_REPAIR_ROW1_ONES, lowest(word), $bits(
                    word.row1));
    word = '0;
    word.row1_en = '1;
    check_extractor("repair row1 enable", H_REPAIR_ROW1_EN_FIELD, H_REPAIR_ROW1_EN_ONES, lowest(word
                    ), 1);
    word = '0;
    word.col0 = '1;
    check_extractor("repair col0", H_REPAIR_COL0_FIELD, H_REPAIR_COL0_ONES, lowest(word), $bits(
                    word.col0));
    word = '0;
    word.col0_en = '1;
    check_extractor("repair col0 enable", H_REPAIR_COL0_EN_FIELD, H_REPAIR_COL0_EN_ONES, lowest(word
                    ), 1);
    word = '0;
    word.col1 = '1;
    check_extractor("repair col1", H_REPAIR_COL1_FIELD, H_REPAIR_COL1_ONES, lowest(word), $bits(
                    word.col1));
    word = '0;
    word.col1_en = '1;
    check_extractor("repair col1 enable", H_REPAIR_COL1_EN_FIELD, H_REPAIR_COL1_EN_ONES, lowest(word
                    ), 1);
    flags = '0;
    flags.row0 = 1'b1;
    check("defect row0", H_DEFECT_ROW0, flags);
    flags = '0;
    flags.row1 = 1'b1;
    check("defect row1", H_DEFECT_ROW1, flags);
    flags = '0;
    flags.col0 = 1'b1;
    check("defect col0", H_DEFECT_COL0, flags);
    flags = '0;
    flags.col1 = 1'b1;
    check("defect col1", H_DEFECT_COL1, flags);

    // eFuse image: header {magic, version, entries}, word A the repair word's bits 29:0,
    // word B its bits 55:30 under the memory number, word C the spare flags
    check("fuse magic", H_FUSE_MAGIC, FUSE_MAGIC);
    check("fuse version 1", H_FUSE_VERSION_1, FUSE_VERSION);
    check("fuse version 2", H_FUSE_VERSION_2, FUSE_VERSION_FLAGS);
    check("fuse header base", H_FUSE_HEADER_BASE, {FUSE_MAGIC, 16'h0});
    check("fuse header version bits", H_FUSE_HEADER_VERSION_FIELD, field(FUSE_COUNT_W, 8));
    check("fuse header entries bits", H_FUSE_HEADER_ENTRIES_FIELD, field(0, FUSE_COUNT_W));
    check("fuse header sample", H_SAMPLE_FUSE_HEADER, {FUSE_MAGIC, FUSE_VERSION_FLAGS, 8'h40});
    check("fuse word A base", H_FUSE_WORD_A_BASE, 0);
    check("fuse word A row0", H_FUSE_WORD_A_ROW0_FIELD, H_REPAIR_ROW0_FIELD);
    check("fuse word A row0 enable", H_FUSE_WORD_A_ROW0_EN_FIELD, H_REPAIR_ROW0_EN_FIELD);
    check("fuse word A row1", H_FUSE_WORD_A_ROW1_FIELD, H_REPAIR_ROW1_FIELD);
    check("fuse word A row1 enable", H_FUSE_WORD_A_ROW1_EN_FIELD, H_REPAIR_ROW1_EN_FIELD);
    check("fuse word B base", H_FUSE_WORD_B_BASE, 0);
    check("fuse word B col0", H_FUSE_WORD_B_COL0_FIELD, H_REPAIR_COL0_FIELD >> 30);
    check("fuse word B col0 enable", H_FUSE_WORD_B_COL0_EN_FIELD, H_REPAIR_COL0_EN_FIELD >> 30);
    check("fuse word B col1", H_FUSE_WORD_B_COL1_FIELD, H_REPAIR_COL1_FIELD >> 30);
    check("fuse word B col1 enable", H_FUSE_WORD_B_COL1_EN_FIELD, H_REPAIR_COL1_EN_FIELD >> 30);
    check("fuse word B memory", H_FUSE_WORD_B_MEMORY_FIELD, field(REPAIR_W - 30, MEM_ID_W));
    check("fuse word C base", H_FUSE_WORD_C_BASE, 0);
    check("fuse word C flags", H_FUSE_WORD_C_FIELD, field(0, SPARE_FLAGS_W));

    // Verdicts and TAP
    check("VERDICT_NOT_TESTED", H_VERDICT_NOT_TESTED, VERDICT_NOT_TESTED);
    check("VERDICT_PASS", H_VERDICT_PASS, VERDICT_PASS);
    check("VERDICT_REPAIRABLE", H_VERDICT_REPAIRABLE, VERDICT_REPAIRABLE);
    check("VERDICT_UNREPAIRABLE", H_VERDICT_UNREPAIRABLE, VERDICT_UNREPAIRABLE);
    check("VERDICT_INCOMPLETE", H_VERDICT_INCOMPLETE, VERDICT_INCOMPLETE);
    check("VERDICT_FAIL", H_VERDICT_FAIL, VERDICT_FAIL);
    check("VERDICT_UNCONFIRMED", H_VERDICT_UNCONFIRMED, VERDICT_UNCONFIRMED);
    check("IR_IDCODE", H_TAP_IR_IDCODE, IR_IDCODE);
    check("IR_REGACC", H_TAP_IR_REGACC, IR_REGACC);
    check("IR_BYPASS", H_TAP_IR_BYPASS, IR_BYPASS);
    check("TAP_IDCODE", H_TAP_IDCODE, TAP_IDCODE);
    check("REGACC length", H_REGACC_GO_BIT + 1, TAP_DR_W);

    // Every code of the design has a header name, and the header names no other code
    enum_values#(status_e)::collect(values);
    check_names("status code", values, status_names);
    enum_values#(op_code_e)::collect(values);
    check_names("operation", values, op_names);
    enum_values#(cmd_opcode_e)::collect(values);
    check_names("opcode", values, opcode_names);
    enum_values#(verdict_e)::collect(values);
    check_names("verdict", values, verdict_names);
    enum_values#(retest_class_e)::collect(values);
    check_names("class", values, class_names);
    enum_values#(prog_sel_e)::collect(values);
    check_names("program", values, program_names);
    enum_values#(source_e)::collect(values);
    check_names("source", values, source_names);
    enum_values#(order_e)::collect(values);
    check_names("order", values, order_names);
    enum_values#(scheme_e)::collect(values);
    check_names("scheme", values, scheme_names);
    enum_values#(bg_kind_e)::collect(values);
    check_names("background", values, bg_names);
    end_section();
  endtask

  // Register fields against the specification's register map
  task automatic compare_fields();
    begin_section("register fields");
    check_extractor("ID magic", H_ID_MAGIC_OF_FIELD, H_ID_MAGIC_OF_ONES, 16, 16);
    check_extractor("ID version", H_ID_VERSION_FIELD, H_ID_VERSION_ONES, 8, 8);
    check("ID rl_bira bit", H_ID_HAS_BIRA, field(0, 1));
    check("ID serial bit", H_ID_HAS_SERIAL, field(1, 1));
    check("ID TAP bit", H_ID_HAS_TAP, field(2, 1));
    check_extractor("BUILD NUM_MEM", H_BUILD_NUM_MEM_FIELD, H_BUILD_NUM_MEM_ONES, 0, 7);
    check_extractor("BUILD NUM_SLOT", H_BUILD_NUM_SLOT_FIELD, H_BUILD_NUM_SLOT_ONES, 8, 4);
    check_extractor("BUILD FIFO_DEPTH", H_BUILD_FIFO_DEPTH_FIELD, H_BUILD_FIFO_DEPTH_ONES, 16, 7);
    check_extractor("BUILD UCODE_DEPTH", H_BUILD_UCODE_DEPTH_FIELD, H_BUILD_UCODE_DEPTH_ONES, 24,
                    6);
    check("CTRL stream bit", H_CTRL_STREAM, field(0, 1));
    check("ABORT bit", H_ABORT_GO, field(0, 1));
    check("STATUS running bit", H_STATUS_RUNNING, field(0, 1));
    check_extractor("STATUS queued", H_STATUS_QUEUED_FIELD, H_STATUS_QUEUED_ONES, 1, 3);
    check("STATUS locked bit", H_STATUS_LOCKED, field(4, 1));
    check("STATUS record bit", H_STATUS_CSTAT, field(5, 1));
    check("STATUS log bit", H_STATUS_LOG, field(6, 1));
    check("STATUS overflow bit", H_STATUS_OVERFLOW, field(7, 1));
    check("STATUS power-on done bit", H_STATUS_POWER_ON_DONE, field(8, 1));
    check("STATUS power-on running bit", H_STATUS_POWER_ON_RUNNING, field(9, 1));
    check_extractor("CSTAT sequence", H_CSTAT_SEQ_FIELD, H_CSTAT_SEQ_ONES, 0, 8);
    check_extractor("CSTAT opcode", H_CSTAT_OPCODE_FIELD, H_CSTAT_OPCODE_ONES, 8, 4);
    check_extractor("CSTAT source", H_CSTAT_SOURCE_FIELD, H_CSTAT_SOURCE_ONES, 12, 2);
    check("CSTAT valid bit", H_CSTAT_VALID, field(15, 1));
    check_extractor("CSTAT code", H_CSTAT_CODE_FIELD, H_CSTAT_CODE_ONES, 16, 8);
    check_extractor("ERROR code", H_ERROR_CODE_FIELD, H_ERROR_CODE_ONES, 0, 8);
    check_extractor("ERROR count", H_ERROR_COUNT_FIELD, H_ERROR_COUNT_ONES, 8, 16);
    check("LOG_VALID bit", H_LOG_VALID_HELD, field(0, 1));
    check("IRQ completion bit", H_IRQ_COMPLETION, field(0, 1));
    check("IRQ rejection bit", H_IRQ_REJECTION, field(1, 1));
    check("IRQ overflow bit", H_IRQ_OVERFLOW, field(2, 1));
    check("LANE group base", H_LANE_GROUP_BASE, 0);
    check("LANE group bits", H_LANE_GROUP_FIELD, field(0, GROUP_W));
    check("LANE enable bit", H_LANE_ENABLE, field(4, 1));
    check("LANE weight base", H_LANE_WEIGHT_BASE, 0);
    check("LANE weight bits", H_LANE_WEIGHT_FIELD, field(8, WEIGHT_W));
    check_extractor("LANE group", H_LANE_GROUP_OF_FIELD, H_LANE_GROUP_OF_ONES, 0, GROUP_W);
    check_extractor("LANE weight", H_LANE_WEIGHT_OF_FIELD, H_LANE_WEIGHT_OF_ONES, 8, WEIGHT_W);
    check_extractor("VERDICT 0", H_VERDICT_OF_FIELD_0, H_VERDICT_OF_ONES_0, 0, VERDICT_W);
    check_extractor("VERDICT 1", H_VERDICT_OF_FIELD_1, H_VERDICT_OF_ONES_1, 4, VERDICT_W);
    check_extractor("VERDICT 2", H_VERDICT_OF_FIELD_2, H_VERDICT_OF_ONES_2, 8, VERDICT_W);
    check_extractor("VERDICT 3", H_VERDICT_OF_FIELD_3, H_VERDICT_OF_ONES_3, 12, VERDICT_W);
    check_extractor("VERDICT 4", H_VERDICT_OF_FIELD_4, H_VERDICT_OF_ONES_4, 16, VERDICT_W);
    check_extractor("VERDICT 5", H_VERDICT_OF_FIELD_5, H_VERDICT_OF_ONES_5, 20, VERDICT_W);
    check_extractor("VERDICT 6", H_VERDICT_OF_FIELD_6, H_VERDICT_OF_ONES_6, 24, VERDICT_W);
    check_extractor("VERDICT 7", H_VERDICT_OF_FIELD_7, H_VERDICT_OF_ONES_7, 28, VERDICT_W);
    check("FUSE_STATUS valid bit", H_FUSE_STATUS_VALID, field(0, 1));
    end_section();
  endtask

  // Power-on sequence of both builds, counted in completion records
  task automatic check_power_on();
    logic [31:0] value;
    bit error;
    int records;
    longint unsigned code;
    longint unsigned opcodes[8] = '{
        H_OP_FUSE_LOAD,
        H_OP_REPAIR_APPLY,
        H_OP_RUN,
        H_OP_REPAIR_APPLY,
        H_OP_RUN,
        H_OP_REPAIR_APPLY,
        H_OP_RUN,
        H_OP_REPAIR_APPLY
    };
    begin_section("power-on sequence");
    reg_read(H_STATUS, value);
    check("STATUS running sequence", value & (H_STATUS_POWER_ON_RUNNING | H_STATUS_POWER_ON_DONE),
          H_STATUS_POWER_ON_RUNNING);
    for (int wait_count = 0; wait_count < 2000 && !(done && lean_done); wait_count++) begin
      @(posedge clk);
    end
    check("sequence done", done, 1);
    check("lean sequence done", lean_done, 1);
    reg_read(H_STATUS, value);
    check("STATUS done sequence", value & (H_STATUS_POWER_ON_RUNNING | H_STATUS_POWER_ON_DONE),
          H_STATUS_POWER_ON_DONE);

    // Records 0 to 3 report their steps, the left-out rounds report SKIPPED
    records = 0;
    for (int index = 0; index < 16; index++) begin
      pop_record(value);
      if (!(value & H_CSTAT_VALID)) break;
      records++;
      check($sformatf("step %0d sequence", index), get(value, H_CSTAT_SEQ_FIELD), index);
      check($sformatf("step %0d source", index), get(value, H_CSTAT_SOURCE_FIELD),
            H_SOURCE_POWER_ON);
      check($sformatf("step %0d opcode", index), get(value, H_CSTAT_OPCODE_FIELD),
            opcodes[index%8]);
      check($sformatf("step %0d code", index), get(value, H_CSTAT_CODE_FIELD),
            index < 4 ? H_ST_OK : H_ST_SKIPPED);
    end
    check("power-on steps", records, H_POWER_ON_STEPS);

    // The first command after the sequence takes the next sequence number
    submit(H_CMD_CLEAR_LOG, code);
    check("command after the sequence", code, H_ST_OK);
    wait_cycles(4);
    pop_record(value);
    check("first sequence number", get(value, H_CSTAT_SEQ_FIELD), H_POWER_ON_STEPS);

    // Lean build without rl_bira
    records = 0;
    for (int index = 0; index < 16; index++) begin
      lean_read(H_CSTAT, value);
      lean_write(H_CSTAT_POP, 1, error);
      if (!(value & H_CSTAT_VALID)) break;
      records++;
      check($sformatf("lean step %0d opcode", index), get(value, H_CSTAT_OPCODE_FIELD),
            opcodes[index%8]);
    end
    check("power-on steps without rl_bira", records, H_POWER_ON_STEPS_NO_BIRA);
    end_section();
  endtask

  // Identification of both builds and the feature that the lean one lacks
  task automatic check_builds();
    logic [31:0] value;
    bit error;
    begin_section("build registers");
    reg_read(H_ID, value);
    check("ID magic", get(value, H_ID_MAGIC_OF_FIELD), H_ID_MAGIC);
    check("ID version", get(value, H_ID_VERSION_FIELD), H_ID_VERSION_1);
    check("ID features", value & 32'hFF, H_ID_HAS_BIRA | H_ID_HAS_SERIAL | H_ID_HAS_TAP);
    reg_read(H_BUILD, value);
    check("BUILD NUM_MEM", get(value, H_BUILD_NUM_MEM_FIELD), NUM_MEM);
    check("BUILD NUM_SLOT", get(value, H_BUILD_NUM_SLOT_FIELD), DEFAULT_NUM_SLOT);
    check("BUILD FIFO_DEPTH", get(value, H_BUILD_FIFO_DEPTH_FIELD), DEFAULT_FIFO_DEPTH);
    check("BUILD UCODE_DEPTH", get(value, H_BUILD_UCODE_DEPTH_FIELD), UCODE_DEPTH);
    lean_read(H_ID, value);
    check("lean ID magic", get(value, H_ID_MAGIC_OF_FIELD), H_ID_MAGIC);
    check("lean ID rl_bira", value & H_ID_HAS_BIRA, 0);
    check("lean ID serial", value & H_ID_HAS_SERIAL, H_ID_HAS_SERIAL);
    check("lean ID TAP", value & H_ID_HAS_TAP, 0);
    lean_read(H_BUILD, value);
    check("lean BUILD NUM_MEM", get(value, H_BUILD_NUM_MEM_FIELD), LEAN_NUM_MEM);
    check("lean BUILD NUM_SLOT", get(value, H_BUILD_NUM_SLOT_FIELD), LEAN_NUM_SLOT);
    check("lean BUILD FIFO_DEPTH", get(value, H_BUILD_FIFO_DEPTH_FIELD), LEAN_FIFO_DEPTH);
    check("lean BUILD UCODE_DEPTH", get(value, H_BUILD_UCODE_DEPTH_FIELD), LEAN_UCODE_DEPTH);
    lean_write(H_CMD, H_SAMPLE_APPLY_MERGE, error);
    check("lean merged apply rejected", error, 1);
    lean_read(H_ERROR, value);
    check("lean merged apply code", get(value, H_ERROR_CODE_FIELD), H_ST_NO_FEATURE);
    end_section();
  endtask

  // Reset values after a core reset without the power-on sequence
  task automatic check_reset_values();
    logic [31:0] value;
    begin_section("reset values");
    reg_read(H_BUDGET, value);
    check("BUDGET", value, H_BUDGET_RESET);
    reg_read(H_WATCHDOG, value);
    check("WATCHDOG", value, H_WATCHDOG_RESET);
    reg_read(H_HOLD_TIMEOUT, value);
    check("HOLD_TIMEOUT", value, H_HOLD_TIMEOUT_RESET);
    reg_read(H_PAUSE, value);
    check("PAUSE", value, H_PAUSE_RESET);
    reg_read(H_PROG_LEN, value);
    check("PROG_LEN", value, H_PROG_LEN_RESET);
    reg_read(H_STATUS, value);
    check("STATUS", value, 0);
    for (int index = 0; index < NUM_MEM; index++) begin
      reg_read(H_LANE[index], value);
      check($sformatf("LANE[%0d]", index), value, default_lane(index));
      check($sformatf("LANE[%0d] group", index), get(value, H_LANE_GROUP_OF_FIELD),
            DEFAULT_MEM_TABLE[index].group);
      check($sformatf("LANE[%0d] weight", index), get(value, H_LANE_WEIGHT_OF_FIELD),
            DEFAULT_MEM_TABLE[index].weight);
    end
    end_section();
  endtask

  // Every offset is mapped exactly when the header names it
  task automatic check_map();
    bit mapped[NUM_REGS];
    longint unsigned scalars[] = '{
        H_ID,
        H_BUILD,
        H_CTRL,
        H_CMD,
        H_ABORT,
        H_STATUS,
        H_CSTAT,
        H_CSTAT_POP,
        H_ERROR,
        H_IRQ_STATUS,
        H_IRQ_ENABLE,
        H_BUDGET,
        H_WATCHDOG,
        H_HOLD_TIMEOUT,
        H_PAUSE,
        H_PROG_LEN,
        H_LOG_COUNT,
        H_DROP_COUNT,
        H_LOG_POP,
        H_LOG_LO,
        H_LOG_HI,
        H_LOG_VALID,
        H_FAIL_LO,
        H_FAIL_HI,
        H_TESTED_LO,
        H_TESTED_HI,
        H_REPAIR_SEL,
        H_REPAIR_LO,
        H_REPAIR_HI,
        H_FUSE_STATUS,
        H_IMAGE_INDEX,
        H_IMAGE_DATA,
        H_IMAGE_LEN,
        H_SPARE_DEFECT
    };
    logic [31:0] value;
    bit error;
    int unmapped;
    longint unsigned code;
    longint unsigned count;
    begin_section("register map");
    foreach (mapped[index]) mapped[index] = 1'b0;
    foreach (scalars[index]) mapped[scalars[index]>>2] = 1'b1;
    foreach (H_VERDICT[index]) mapped[H_VERDICT[index]>>2] = 1'b1;
    for (int index = 0; index < NUM_MEM; index++) mapped[H_LANE[index]>>2] = 1'b1;
    for (int index = 0; index < UCODE_DEPTH; index++) begin
      mapped[H_UCODE_OPS[index]>>2] = 1'b1;
      mapped[H_UCODE_CTL[index]>>2] = 1'b1;
    end
    unmapped = 0;
    for (int index = 0; index < NUM_REGS; index++) begin
      bus(1'b0, 4 * index, '0, 4'h0, 3'b001, value, error);
      check($sformatf("offset 0x%03h mapped", 4 * index), !error, mapped[index]);
      if (!mapped[index]) begin
        unmapped++;
        check($sformatf("offset 0x%03h reads", 4 * index), value, 0);
      end
    end
    take_error(code, count);
    check("unmapped read code", code, H_ST_BAD_ADDRESS);
    check("unmapped read count", count, unmapped);
    reg_read(H_IRQ_STATUS, value);
    check("IRQ after unmapped reads", value, H_IRQ_REJECTION);
    end_section();
  endtask

  // Access types, strobes and privilege
  task automatic check_access();
    longint unsigned read_only[] = '{
        H_ID,
        H_BUILD,
        H_STATUS,
        H_CSTAT,
        H_LOG_COUNT,
        H_DROP_COUNT,
        H_LOG_LO,
        H_LOG_HI,
        H_LOG_VALID,
        H_FAIL_LO,
        H_FAIL_HI,
        H_TESTED_LO,
        H_TESTED_HI,
        H_REPAIR_LO,
        H_REPAIR_HI,
        H_FUSE_STATUS,
        H_IMAGE_DATA,
        H_IMAGE_LEN,
        H_SPARE_DEFECT,
        H_VERDICT[0],
        H_VERDICT[7]
    };
    longint unsigned write_only[] = '{H_CMD, H_ABORT, H_CSTAT_POP, H_LOG_POP};
    longint unsigned read_write[] = '{
        H_CTRL,
        H_IRQ_ENABLE,
        H_BUDGET,
        H_WATCHDOG,
        H_HOLD_TIMEOUT,
        H_PAUSE,
        H_PROG_LEN,
        H_REPAIR_SEL,
        H_IMAGE_INDEX,
        H_LANE[0],
        H_LANE[NUM_MEM-1],
        H_UCODE_OPS[0],
        H_UCODE_CTL[UCODE_DEPTH-1]
    };
    longint unsigned writable[] = '{
        H_CTRL_STREAM,
        H_IRQ_COMPLETION | H_IRQ_REJECTION | H_IRQ_OVERFLOW,
        H_BUDGET_MASK,
        32'hFFFF_FFFF,
        H_HOLD_TIMEOUT_MASK,
        H_PAUSE_MASK,
        H_PROG_LEN_MASK,
        H_REPAIR_SEL_MASK,
        H_IMAGE_INDEX_MASK,
        H_LANE_GROUP_FIELD | H_LANE_ENABLE | H_LANE_WEIGHT_FIELD,
        H_LANE_GROUP_FIELD | H_LANE_ENABLE | H_LANE_WEIGHT_FIELD,
        32'hFFFF_FFFF,
        H_UCTL_ORDER_FIELD
        |
        H_UCTL_SCHEME_FIELD
        |
        H_UCTL_BG_FIELD
        |
        H_UCTL_SELECT_FIELD
        |
        H_UCTL_RIGHT_FIELD
    };
    logic [31:0] value;
    logic [31:0] original;
    bit error;
    longint unsigned code;
    longint unsigned count;
    begin_section("access types");

    // IRQ_STATUS is RW1C and needs the strobe of the bit's byte
    bus(1'b1, H_IRQ_STATUS, H_IRQ_REJECTION, 4'h0, 3'b001, value, error);
    reg_read(H_IRQ_STATUS, value);
    check("IRQ_STATUS after a 1 without strobe", value, H_IRQ_REJECTION);
    bus(1'b1, H_IRQ_STATUS, 0, 4'hF, 3'b001, value, error);
    reg_read(H_IRQ_STATUS, value);
    check("IRQ_STATUS after a 0", value, H_IRQ_REJECTION);
    bus(1'b1, H_IRQ_STATUS, H_IRQ_REJECTION, 4'h1, 3'b001, value, error);
    reg_read(H_IRQ_STATUS, value);
    check("IRQ_STATUS after a 1", value, 0);

    // ERROR is WC: any write clears it, whatever its data and strobes
    reg_write(H_ID, 0, error);
    check("write to ID rejected", error, 1);
    reg_read(H_ERROR, value);
    check("ERROR before its clear", get(value, H_ERROR_CODE_FIELD), H_ST_BAD_ADDRESS);
    check("ERROR count before its clear", get(value, H_ERROR_COUNT_FIELD), 1);
    bus(1'b1, H_ERROR, 0, 4'h0, 3'b001, value, error);
    reg_read(H_ERROR, value);
    check("ERROR after a write without strobes", value, 0);

    // RO registers reject writes
    foreach (read_only[index]) begin
      reg_write(read_only[index], 32'hFFFF_FFFF, error);
      check($sformatf("write to RO 0x%03h rejected", read_only[index]), error, 1);
      take_error(code, count);
      check($sformatf("write to RO 0x%03h code", read_only[index]), code, H_ST_BAD_ADDRESS);
    end

    // WO registers read 0 and need every strobe
    foreach (write_only[index]) begin
      bus(1'b0, write_only[index], '0, 4'h0, 3'b001, value, error);
      check($sformatf("read of WO 0x%03h", write_only[index]), {error, value}, 0);
      bus(1'b1, write_only[index], 32'h1, 4'h1, 3'b001, value, error);
      check($sformatf("partial write to WO 0x%03h rejected", write_only[index]), error, 1);
      take_error(code, count);
      check($sformatf("partial write to WO 0x%03h code", write_only[index]), code,
            H_ST_BAD_ADDRESS);
    end

    // A write needs pprot[0]
    bus(1'b1, H_CTRL, 1, 4'hF, 3'b000, value, error);
    check("unprivileged write rejected", error, 1);
    take_error(code, count);
    check("unprivileged write code", code, H_ST_BAD_ADDRESS);

    // RW registers keep their writable bits and take byte strobes
    foreach (read_write[index]) begin
      reg_read(read_write[index], original);
      reg_write(read_write[index], 32'hFFFF_FFFF, error);
      check($sformatf("write to RW 0x%03h accepted", read_write[index]), error, 0);
      reg_read(read_write[index], value);
      check($sformatf("RW 0x%03h writable bits", read_write[index]), value, writable[index]);
      reg_write(read_write[index], original, error);
      bus(1'b1, read_write[index], 32'hFFFF_FFFF, 4'h2, 3'b001, value, error);
      reg_read(read_write[index], value);
      check($sformatf("RW 0x%03h byte 1 alone", read_write[index]), value,
            (original & ~32'h0000_FF00) | (writable[index] & 32'h0000_FF00));
      reg_write(read_write[index], original, error);
    end
    end_section();
  endtask

  // Configuration registers reach the units behind them
  task automatic check_outputs();
    logic [31:0] value;
    bit error;
    begin_section("configuration outputs");
    reg_write(H_BUDGET, 10'h2A5, error);
    reg_write(H_PAUSE, 24'hA5_5A3C, error);
    reg_write(H_HOLD_TIMEOUT, 16'hC3A5, error);
    reg_write(H_REPAIR_SEL, 6'h2D, error);
    reg_write(H_IMAGE_INDEX, 8'hB4, error);
    reg_write(H_PROG_LEN, 6'h13, error);
    reg_write(H_CTRL, H_CTRL_STREAM, error);
    wait_cycles(2);
    check("budget", run.budget, 10'h2A5);
    check("pause cycles", run.pause_cycles, 24'hA5_5A3C);
    check("hold time-out", log.hold_timeout, 16'hC3A5);
    check("repair select", repair.repair_select, 6'h2D);
    check("image index", repair.image_index, 8'hB4);
    check("program length", ucode.length, 6'h13);
    check("stream enable", log.stream_enable, 1);
    reg_write(H_BUDGET, H_BUDGET_RESET, error);
    reg_write(H_PAUSE, H_PAUSE_RESET, error);
    reg_write(H_HOLD_TIMEOUT, H_HOLD_TIMEOUT_RESET, error);
    reg_write(H_REPAIR_SEL, 0, error);
    reg_write(H_IMAGE_INDEX, 0, error);
    reg_write(H_PROG_LEN, H_PROG_LEN_RESET, error);
    reg_write(H_CTRL, 0, error);
    wait_cycles(2);
    check("stream disable", log.stream_enable, 0);

    // Lane and microcode words built with the header macros
    reg_write(H_LANE[3], H_SAMPLE_LANE, error);
    wait_cycles(2);
    check("lane 3 group", run.lane[3].group, 9);
    check("lane 3 enable", run.lane[3].enable, 1);
    check("lane 3 weight", run.lane[3].weight, 6);
    reg_read(H_LANE[3], value);
    check("lane 3 group read back", get(value, H_LANE_GROUP_OF_FIELD), 9);
    check("lane 3 weight read back", get(value, H_LANE_WEIGHT_OF_FIELD), 6);
    reg_write(H_LANE[3], default_lane(3), error);
    reg_write(H_UCODE_OPS[2], H_SAMPLE_UOPS, error);
    reg_write(H_UCODE_CTL[2], H_SAMPLE_UCTL, error);
    reg_write(H_UCODE_OPS[UCODE_DEPTH-1], put(H_UOP_W0, H_UOPS_FIELD_3), error);
    wait_cycles(2);
    check("element 2 operation 0", ucode.element[2].ops[3:0], OP_R0);
    check("element 2 operation 1", ucode.element[2].ops[7:4], OP_W1);
    check("element 2 operation 2", ucode.element[2].ops[11:8], OP_DR1);
    check("element 2 operations 3 to 6", ucode.element[2].ops[27:12], 0);
    check("element 2 operation 7", ucode.element[2].ops[31:28], OP_PAUSE);
    check("element 2 order", ucode.element[2].order, ORDER_DOWN);
    check("element 2 scheme", ucode.element[2].scheme, SCHEME_COMPLEMENT);
    check("element 2 background", ucode.element[2].background.kind, BG_BIT_INDEX);
    check("element 2 select", ucode.element[2].background.select, 5);
    check("element 2 direction", ucode.element[2].shift_right, 1);
    check("last element operation 3", ucode.element[UCODE_DEPTH-1].ops, {16'h0, OP_W0, 12'h0});
    reg_write(H_UCODE_OPS[2], 0, error);
    reg_write(H_UCODE_CTL[2], 0, error);
    reg_write(H_UCODE_OPS[UCODE_DEPTH-1], 0, error);
    end_section();
  endtask

  // Command validation codes
  task automatic check_validation();
    longint unsigned code;
    bit error;
    begin_section("command validation");
    submit(0, code);
    check("opcode 0", code, H_ST_BAD_OPCODE);
    for (int opcode = 6; opcode < 16; opcode++) begin
      submit(opcode, code);
      check($sformatf("opcode %0d", opcode), code, H_ST_BAD_OPCODE);
    end
    submit(H_CMD_FUSE_LOAD | 32'h10, code);
    check("FUSE_LOAD reserved bit", code, H_ST_RESERVED_SET);
    submit(H_CMD_CLEAR_LOG | 32'h8000_0000, code);
    check("CLEAR_LOG reserved bit", code, H_ST_RESERVED_SET);
    submit(H_SAMPLE_APPLY_MERGE | 32'h20, code);
    check("REPAIR_APPLY reserved bit", code, H_ST_RESERVED_SET);
    submit(run_word(1, H_PROG_MARCH_C) | 32'h0400_0000, code);
    check("RUN reserved bit", code, H_ST_RESERVED_SET);
    submit(run_word(0, H_PROG_MARCH_C), code);
    check("RUN empty mask", code, H_ST_BAD_GROUP);
    submit(run_word(16'h8000, H_PROG_MARCH_C), code);
    check("RUN group without lanes", code, H_ST_BAD_GROUP);
    submit(run_word(1, 3), code);
    check("RUN program 3", code, H_ST_BAD_PROGRAM);
    submit(run_word(1, H_PROG_UCODE), code);
    check("RUN illegal microcode", code, H_ST_BAD_PROGRAM);

    // Memory 4 is serial, group 0 parallel
    reg_write(H_LANE[4], lane_word(0, 1), error);
    submit(run_word(1, H_PROG_MARCH_C), code);
    check("RUN mixed group", code, H_ST_MIXED_GROUP);
    reg_write(H_LANE[4], default_lane(4), error);
    reg_write(H_BUDGET, 1, error);
    submit(run_word(1, H_PROG_MARCH_C), code);
    check("RUN over budget", code, H_ST_OVER_BUDGET);
    reg_write(H_BUDGET, H_BUDGET_RESET, error);
    end_section();
  endtask

  // An accepted run, the queue, the lock and the completion records
  task automatic check_commands();
    longint unsigned locked[] = '{
        H_BUDGET,
        H_WATCHDOG,
        H_HOLD_TIMEOUT,
        H_PAUSE,
        H_PROG_LEN,
        H_LANE[0],
        H_LANE[NUM_MEM-1],
        H_UCODE_OPS[0],
        H_UCODE_CTL[UCODE_DEPTH-1]
    };
    longint unsigned unlocked[] = '{H_CTRL, H_IRQ_ENABLE, H_REPAIR_SEL, H_IMAGE_INDEX};
    longint unsigned opcodes[3] = '{H_OP_RUN, H_OP_CLEAR_LOG, H_OP_FUSE_LOAD};
    longint unsigned code;
    longint unsigned count;
    logic [31:0] value;
    bit error;
    int clears;
    int sequence_number;
    begin_section("commands and records");
    reg_write(H_IRQ_STATUS, 32'h7, error);
    run_hold = 1'b1;
    clears   = log_clears;

    // The sample RUN word decodes into its arguments
    submit(H_SAMPLE_RUN, code);
    check("sample RUN accepted", code, H_ST_OK);
    wait_cycles(4);
    check("run group mask", last_args.group_mask, 16'h0085);
    check("run program", last_args.program_select, PROG_DIAG_RS);
    check("run retest", last_args.retest, 5);
    check("run hold policy", last_args.hold_on_full, 1);
    submit(H_CMD_CLEAR_LOG, code);
    check("CLEAR_LOG accepted", code, H_ST_OK);
    submit(H_CMD_FUSE_LOAD, code);
    check("FUSE_LOAD accepted", code, H_ST_OK);
    reg_read(H_STATUS, value);
    check("STATUS running", value & H_STATUS_RUNNING, H_STATUS_RUNNING);
    check("STATUS queued", get(value, H_STATUS_QUEUED_FIELD), 2);
    check("STATUS locked", value & H_STATUS_LOCKED, H_STATUS_LOCKED);
    check("STATUS other bits",
          value & ~(H_STATUS_RUNNING | H_STATUS_QUEUED_FIELD | H_STATUS_LOCKED), 0);

    // Locked and unlocked registers
    foreach (locked[index]) begin
      reg_read(locked[index], value);
      reg_write(locked[index], value, error);
      check($sformatf("locked 0x%03h rejected", locked[index]), error, 1);
      take_error(code, count);
      check($sformatf("locked 0x%03h code", locked[index]), code, H_ST_LOCKED);
    end
    foreach (unlocked[index]) begin
      reg_read(unlocked[index], value);
      reg_write(unlocked[index], value, error);
      check($sformatf("unlocked 0x%03h accepted", unlocked[index]), error, 0);
    end

    // Fill the queue
    code = H_ST_OK;
    for (int index = 0; index < 8 && code == H_ST_OK; index++) submit(H_CMD_CLEAR_LOG, code);
    check("full queue", code, H_ST_QUEUE_FULL);

    // Let the run end: every record posts in order with its opcode and code
    repair_status = ST_VERIFY_FAIL;
    run_hold = 1'b0;
    wait_cycles(40);
    reg_read(H_STATUS, value);
    check("STATUS records", value, H_STATUS_CSTAT);
    reg_read(H_IRQ_STATUS, value);
    check("IRQ completion", value, H_IRQ_COMPLETION | H_IRQ_REJECTION);
    check("log clears", log_clears - clears > 0, 1);
    sequence_number = -1;
    for (int index = 0; index < 16; index++) begin
      pop_record(value);
      if (!(value & H_CSTAT_VALID)) break;
      if (sequence_number >= 0) begin
        check($sformatf("record %0d sequence", index), get(value, H_CSTAT_SEQ_FIELD),
              sequence_number + 1);
      end
      sequence_number = int'(get(value, H_CSTAT_SEQ_FIELD));
      check($sformatf("record %0d source", index), get(value, H_CSTAT_SOURCE_FIELD), H_SOURCE_APB);
      if (index < 3) begin
        check($sformatf("record %0d opcode", index), get(value, H_CSTAT_OPCODE_FIELD),
              opcodes[index]);
        check($sformatf("record %0d code", index), get(value, H_CSTAT_CODE_FIELD),
              index == 2 ? ST_VERIFY_FAIL : ST_OK);
      end
    end
    reg_read(H_CSTAT, value);
    check("CSTAT empty", value, 0);
    repair_status = ST_OK;

    // Abort and watchdog
    reg_write(H_IRQ_STATUS, 32'h7, error);
    run_hold = 1'b1;
    submit(run_word(1, H_PROG_MARCH_C), code);
    wait_cycles(4);
    reg_write(H_ABORT, H_ABORT_GO, error);
    wait_cycles(4);
    pop_record(value);
    check("aborted run", get(value, H_CSTAT_CODE_FIELD), H_ST_ABORTED);
    reg_write(H_WATCHDOG, 20, error);
    submit(run_word(1, H_PROG_MARCH_C), code);
    wait_cycles(40);
    pop_record(value);
    check("run past the watchdog", get(value, H_CSTAT_CODE_FIELD), H_ST_TIMEOUT);
    run_hold = 1'b0;
    reg_write(H_WATCHDOG, H_WATCHDOG_RESET, error);

    // SOFT_RESET and merged REPAIR_APPLY are accepted by the full build
    submit(H_SAMPLE_APPLY_MERGE, code);
    check("merged apply", code, H_ST_OK);
    wait_cycles(10);
    pop_record(value);
    check("merged apply opcode", get(value, H_CSTAT_OPCODE_FIELD), H_OP_REPAIR_APPLY);
    submit(H_CMD_SOFT_RESET, code);
    check("SOFT_RESET accepted", code, H_ST_OK);
    wait_cycles(4);
    check("soft reset pulses", soft_resets, 1);
    pop_record(value);
    check("SOFT_RESET record", get(value, H_CSTAT_OPCODE_FIELD), H_OP_SOFT_RESET);
    end_section();
  endtask

  // Fail-log readout through the record fields
  task automatic check_log();
    record_t record;
    logic [63:0] read_record;
    logic [31:0] value;
    bit error;
    int pops;
    begin_section("fail log");
    reg_write(H_IRQ_STATUS, 32'h7, error);
    record = '0;
    record.memory = 6'h2B;
    record.address = 14'h2D3C;
    record.bit_index = 8'h9E;
    record.element = 5'h15;
    record.op_index = 3'h6;
    record.background.select = 3'h5;
    record.background.kind = BG_ROW_STRIPE;
    record.second = 1'b1;
    record.shift_right = 1'b0;
    record.serial = 1'b1;
    record.retest_class = CLASS_INTERMITTENT;
    record.suspect = 1'b1;
    record.repeat_count = 8'hC7;
    log.head = record;
    log_filled = 1'b1;
    log.count = '1;
    log.dropped = 32'hFFFF_FFFF;
    log.overflow = 1'b1;
    wait_cycles(3);
    reg_read(H_STATUS, value);
    check("STATUS log and overflow", value, H_STATUS_LOG | H_STATUS_OVERFLOW);
    reg_read(H_IRQ_STATUS, value);
    check("IRQ overflow", value & H_IRQ_OVERFLOW, H_IRQ_OVERFLOW);
    reg_read(H_LOG_COUNT, value);
    check("LOG_COUNT", value, H_LOG_COUNT_MASK);
    reg_read(H_DROP_COUNT, value);
    check("DROP_COUNT", value, 32'hFFFF_FFFF);

    // A pop while streaming does nothing
    reg_write(H_CTRL, H_CTRL_STREAM, error);
    wait_cycles(2);
    reg_read(H_STATUS, value);
    check("STATUS log while streaming", value & H_STATUS_LOG, 0);
    pops = log_pops;
    reg_write(H_LOG_POP, 1, error);
    reg_read(H_LOG_VALID, value);
    check("LOG_VALID after a pop while streaming", value, 0);
    reg_write(H_CTRL, 0, error);

    // Pop and read every field back with the header masks
    reg_write(H_LOG_POP, 1, error);
    check("log pops", log_pops - pops, 1);
    reg_read(H_LOG_LO, value);
    read_record[31:0] = value;
    reg_read(H_LOG_HI, value);
    read_record[63:32] = value;
    check("record", read_record, record);
    check("record memory", get(read_record, H_REC_MEMORY_FIELD), record.memory);
    check("record address", get(read_record, H_REC_ADDRESS_FIELD), record.address);
    check("record bit", get(read_record, H_REC_BIT_FIELD), record.bit_index);
    check("record element", get(read_record, H_REC_ELEMENT_FIELD), record.element);
    check("record operation", get(read_record, H_REC_OPERATION_FIELD), record.op_index);
    check("record background select", get(read_record, H_REC_BG_SELECT_FIELD),
          record.background.select);
    check("record background", get(read_record, H_REC_BG_CODE_FIELD), record.background.kind);
    check("record second", get(read_record, H_REC_SECOND_FIELD), record.second);
    check("record right", get(read_record, H_REC_RIGHT_FIELD), record.shift_right);
    check("record serial", get(read_record, H_REC_SERIAL_FIELD), record.serial);
    check("record class", get(read_record, H_REC_CLASS_FIELD), record.retest_class);
    check("record suspect", get(read_record, H_REC_SUSPECT_FIELD), record.suspect);
    check("record repeat", get(read_record, H_REC_REPEAT_FIELD), record.repeat_count);
    reg_read(H_LOG_VALID, value);
    check("LOG_VALID", value, H_LOG_VALID_HELD);

    // A pop of an empty log clears LOG_VALID and keeps the record
    log_filled = 1'b0;
    reg_write(H_LOG_POP, 1, error);
    reg_read(H_LOG_VALID, value);
    check("LOG_VALID after an empty pop", value, 0);
    reg_read(H_LOG_LO, value);
    check("LOG_LO kept", value, read_record[31:0]);

    // Interrupt output
    reg_write(H_IRQ_ENABLE, H_IRQ_OVERFLOW, error);
    wait_cycles(2);
    check("irq raised", irq, 1);
    reg_write(H_IRQ_ENABLE, 0, error);
    wait_cycles(2);
    check("irq masked", irq, 0);
    log.overflow = 1'b0;
    log.count = '0;
    log.dropped = '0;
    end_section();
  endtask

  // Per-memory results, repair word, spare flags and image
  task automatic check_results();
    repair_t word;
    logic [63:0] read_word;
    logic [31:0] value;
    bit error;
    begin_section("results");
    for (int index = 0; index < NUM_MEM; index++) verdict[index] = verdict_e'((index * 5 + 1) % 7);
    log.mem_fail = 64'hF00D_0001_8000_0003;
    lane_tested  = 64'h1234_5678_9ABC_DEF0;
    wait_cycles(2);
    foreach (H_VERDICT[register]) begin
      longint unsigned fields[8] = '{
          H_VERDICT_OF_FIELD_0,
          H_VERDICT_OF_FIELD_1,
          H_VERDICT_OF_FIELD_2,
          H_VERDICT_OF_FIELD_3,
          H_VERDICT_OF_FIELD_4,
          H_VERDICT_OF_FIELD_5,
          H_VERDICT_OF_FIELD_6,
          H_VERDICT_OF_FIELD_7
      };
      reg_read(H_VERDICT[register], value);
      foreach (fields[slot]) begin
        check($sformatf("verdict of memory %0d", 8 * register + slot), get(value, fields[slot]),
              verdict[8*register+slot]);
      end
    end
    reg_read(H_FAIL_LO, value);
    check("FAIL_LO", value, 32'h8000_0003);
    reg_read(H_FAIL_HI, value);
    check("FAIL_HI", value, 32'hF00D_0001);
    reg_read(H_TESTED_LO, value);
    check("TESTED_LO", value, 32'h9ABC_DEF0);
    reg_read(H_TESTED_HI, value);
    check("TESTED_HI", value, 32'h1234_5678);

    // Repair word fields
    word.row0 = 14'h1A5C;
    word.row0_en = 1'b1;
    word.row1 = 14'h0C3B;
    word.row1_en = 1'b0;
    word.col0 = 12'hE71;
    word.col0_en = 1'b1;
    word.col1 = 12'h5A6;
    word.col1_en = 1'b1;
    repair.repair_word = word;
    repair.image_data = 32'hDEAD_BEEF;
    repair.image_length = 8'hC2;
    repair.fuse_valid = 1'b1;
    wait_cycles(2);
    reg_read(H_REPAIR_LO, value);
    read_word[31:0] = value;
    reg_read(H_REPAIR_HI, value);
    read_word[63:32] = value;
    check("repair word", read_word, 64'(word));
    check("repair row0", get(read_word, H_REPAIR_ROW0_FIELD), word.row0);
    check("repair row0 enable", get(read_word, H_REPAIR_ROW0_EN_FIELD), word.row0_en);
    check("repair row1", get(read_word, H_REPAIR_ROW1_FIELD), word.row1);
    check("repair row1 enable", get(read_word, H_REPAIR_ROW1_EN_FIELD), word.row1_en);
    check("repair col0", get(read_word, H_REPAIR_COL0_FIELD), word.col0);
    check("repair col0 enable", get(read_word, H_REPAIR_COL0_EN_FIELD), word.col0_en);
    check("repair col1", get(read_word, H_REPAIR_COL1_FIELD), word.col1);
    check("repair col1 enable", get(read_word, H_REPAIR_COL1_EN_FIELD), word.col1_en);

    // Spare flags one at a time
    for (int flag = 0; flag < SPARE_FLAGS_W; flag++) begin
      longint unsigned names[4] = '{H_DEFECT_ROW0, H_DEFECT_ROW1, H_DEFECT_COL0, H_DEFECT_COL1};
      spare_flags_t flags;
      flags = '0;
      case (flag)
        0: flags.row0 = 1'b1;
        1: flags.row1 = 1'b1;
        2: flags.col0 = 1'b1;
        default: flags.col1 = 1'b1;
      endcase
      repair.defect_flags = flags;
      wait_cycles(2);
      reg_read(H_SPARE_DEFECT, value);
      check($sformatf("SPARE_DEFECT flag %0d", flag), value, names[flag]);
    end
    reg_read(H_FUSE_STATUS, value);
    check("FUSE_STATUS", value, H_FUSE_STATUS_VALID);
    reg_read(H_IMAGE_DATA, value);
    check("IMAGE_DATA", value, 32'hDEAD_BEEF);
    reg_read(H_IMAGE_LEN, value);
    check("IMAGE_LEN", value, 8'hC2 & H_IMAGE_LEN_MASK);
    end_section();
  endtask

  // TAP instructions and the REGACC register with the header's bit positions
  task automatic check_tap();
    logic [TAP_IR_W-1:0] captured_ir;
    logic [63:0] captured;
    logic [31:0] value;
    logic [31:0] id_value;
    bit error;
    begin_section("TAP");
    tap.reset_trst(20, 0);
    tap.ir_scan(TAP_IR_W'(H_TAP_IR_IDCODE), captured_ir);
    tap.dr_scan('0, 32, captured);
    check("IDCODE", captured[31:0], H_TAP_IDCODE);
    tap.ir_scan(TAP_IR_W'(H_TAP_IR_BYPASS), captured_ir);
    tap.dr_scan(64'hA5, 9, captured);
    check("BYPASS", captured[8:0], {8'hA5, 1'b0});

    // A write, a read and a rejected write
    tap.ir_scan(TAP_IR_W'(H_TAP_IR_REGACC), captured_ir);
    tap_access(1'b1, H_CTRL, H_CTRL_STREAM, captured);
    check("TAP write completed", captured[H_REGACC_COMPLETED_BIT], 1);
    check("TAP write accepted", captured[H_REGACC_REJECTED_BIT], 0);
    tap.idle(20);
    regacc_scan(1'b0, 1'b0, 0, 0, captured);
    check("TAP core ready", captured[H_REGACC_CORE_READY_BIT], 1);
    check("TAP nothing pending", captured[H_REGACC_PENDING_BIT], 0);
    check("TAP nothing discarded", captured[H_REGACC_DISCARDED_BIT], 0);
    reg_read(H_CTRL, value);
    check("CTRL written by the TAP", value, H_CTRL_STREAM);
    reg_read(H_ID, id_value);
    tap_access(1'b0, H_ID, 0, captured);
    check("TAP read completed", captured[H_REGACC_COMPLETED_BIT], 1);
    check("TAP read of ID", captured[31:0], id_value);
    tap_access(1'b1, H_ID, 0, captured);
    check("TAP write to ID completed", captured[H_REGACC_COMPLETED_BIT], 1);
    check("TAP write to ID rejected", captured[H_REGACC_REJECTED_BIT], 1);
    reg_write(H_ERROR, 0, error);

    // A command from the TAP posts with the TAP source
    tap_access(1'b1, H_CMD, H_CMD_CLEAR_LOG, captured);
    check("TAP command accepted", captured[H_REGACC_REJECTED_BIT], 0);
    wait_cycles(4);
    pop_record(value);
    check("TAP command source", get(value, H_CSTAT_SOURCE_FIELD), H_SOURCE_TAP);

    // A slow core clock keeps an access pending across the next scan, whose update is discarded
    core_half_period = 400.0;
    @(posedge clk);
    regacc_scan(1'b1, 1'b1, H_CTRL, 0, captured);
    regacc_scan(1'b1, 1'b1, H_CTRL, H_CTRL_STREAM, captured);
    check("TAP access pending", captured[H_REGACC_PENDING_BIT], 1);
    regacc_scan(1'b0, 1'b0, 0, 0, captured);
    check("TAP update discarded", captured[H_REGACC_DISCARDED_BIT], 1);
    core_half_period = 5.0;
    @(posedge clk);
    for (int poll = 0; poll < 20 && !captured[H_REGACC_COMPLETED_BIT]; poll++) begin
      tap.idle(4);
      regacc_scan(1'b0, 1'b0, 0, 0, captured);
    end
    reg_read(H_CTRL, value);
    check("CTRL after the discarded update", value, 0);

    // Core in reset
    rst_n = 1'b0;
    wait_cycles(10);
    regacc_scan(1'b0, 1'b0, 0, 0, captured);
    regacc_scan(1'b0, 1'b0, 0, 0, captured);
    check("TAP core in reset", captured[H_REGACC_CORE_READY_BIT], 0);
    rst_n = 1'b1;
    wait_cycles(10);
    regacc_scan(1'b0, 1'b0, 0, 0, captured);
    regacc_scan(1'b0, 1'b0, 0, 0, captured);
    check("TAP core out of reset", captured[H_REGACC_CORE_READY_BIT], 1);
    end_section();
  endtask

  initial begin
    rst_n = 1'b0;
    lean_rst_n = 1'b0;
    autostart = 1'b1;
    for (int index = 0; index < NUM_MEM; index++) verdict[index] = VERDICT_NOT_TESTED;
    for (int index = 0; index < LEAN_NUM_MEM; index++) lean_verdict[index] = VERDICT_NOT_TESTED;
    lane_tested = '0;
    repair.repair_word = '0;
    repair.defect_flags = '0;
    repair.fuse_valid = 1'b0;
    repair.image_data = '0;
    repair.image_length = '0;
    lean_repair.status = ST_OK;
    lean_repair.repair_word = '0;
    lean_repair.defect_flags = '0;
    lean_repair.fuse_valid = 1'b0;
    lean_repair.image_data = '0;
    lean_repair.image_length = '0;
    log_filled = 1'b0;
    log.head = '0;
    log.count = '0;
    log.dropped = '0;
    log.overflow = 1'b0;
    log.mem_fail = '0;
    lean_log.head_valid = 1'b0;
    lean_log.head = '0;
    lean_log.count = '0;
    lean_log.dropped = '0;
    lean_log.overflow = 1'b0;
    lean_log.mem_fail = '0;
    tap.assert_trst();
    $display("tb_rl_regs: header constants against rl_access, %0d and %0d memories", NUM_MEM,
             LEAN_NUM_MEM);

    compare_package();
    compare_fields();

    // Both builds start with the power-on sequence
    wait_cycles(5);
    rst_n = 1'b1;
    lean_rst_n = 1'b1;
    wait_cycles(2);
    check_power_on();
    check_builds();

    // Core reset without the sequence
    autostart = 1'b0;
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(3);
    check_reset_values();
    check_map();
    check_access();
    check_outputs();
    check_validation();
    check_commands();
    check_log();
    check_results();
    check_tap();

    $display("tb_rl_regs: %0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
