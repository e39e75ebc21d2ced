// Command rejection proof harness

module rl_reject_formal
  import rl_pkg::*;
(
    input logic clk,

    // APB4 master, held to the protocol by assumptions
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,

    // Run, repair and log sides
    input logic    autostart,
    input logic    run_done,
    input logic    repair_done,
    input status_e repair_status
);

  localparam int NUM_MEM = 2;
  localparam int NUM_SLOT = 2;
  localparam int FIFO_DEPTH = 4;
  localparam int UCODE_DEPTH = 4;
  localparam int REJECT_BOUND = 64;
  localparam int ANSWER_BOUND = 6;
  localparam int AUTO_QUEUED = BUILD_HAS_BIRA ? 4 : 3;
  localparam int AUTO_COUNT = AUTO_QUEUED + (BUILD_HAS_BIRA ? CONFIRM_STEPS : 0);
  localparam int AGE_W = 7;
  localparam int STATUS_W = $clog2(STATUS_FIFO_DEPTH + 1);
  localparam int SEQUENCE_W = 8;
  localparam int RUN_USED_W = CMD_RUN_HOLD_BIT + 1;
  localparam int APPLY_USED_W = CMD_APPLY_MERGE_BIT + 1;

  function automatic mem_cfg_t lane_table(int group);
    mem_cfg_t cfg;
    cfg = '0;
    cfg.depth = DEPTH_W'(4);
    cfg.width = WIDTH_W'(4);
    cfg.weight = WEIGHT_W'(1);
    cfg.group = GROUP_W'(group);
    return cfg;
  endfunction

  localparam mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = {lane_table(1), lane_table(0)};

  logic started = 1'b0;
  logic rst_n;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic done;
  logic busy;
  logic irq;
  logic soft_reset;
  verdict_e [NUM_MEM-1:0] verdict;

  rl_ucode_if #(.UCODE_DEPTH(UCODE_DEPTH)) ucode_bus ();
  rl_run_if #(.NUM_MEM(NUM_MEM)) run_bus ();
  rl_log_if #(
      .NUM_MEM(NUM_MEM),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) log_bus ();
  rl_repair_if #(.NUM_MEM(NUM_MEM)) repair_bus ();

  // Reset in the first cycle only
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  rl_access #(
      .NUM_MEM(NUM_MEM),
      .MEM_TABLE(MEM_TABLE),
      .NUM_SLOT(NUM_SLOT),
      .FIFO_DEPTH(FIFO_DEPTH),
      .UCODE_DEPTH(UCODE_DEPTH),
      .HAS_BIRA(BUILD_HAS_BIRA),
      .HAS_SERIAL(BUILD_HAS_SERIAL),
      .HAS_TAP(1'b0)
  ) dut (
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
      .tck(1'b0),
      .tms(1'b1),
      .tdi(1'b0),
      .trst_n(1'b0),
      .tdo(),
      .tdo_en(),
      .autostart(autostart),
      .done(done),
      .busy(busy),
      .irq(irq),
      .soft_reset(soft_reset),
      .confirm_run(),
      .verdict(verdict),
      .lane_tested('0),
      .ucode(ucode_bus.store),
      .run(run_bus.access),
      .log(log_bus.access),
      .repair(repair_bus.access)
  );

  assign verdict = '0;

  // Quiet fail log
  assign log_bus.head_valid = 1'b0;
  assign log_bus.head = '0;
  assign log_bus.count = '0;
  assign log_bus.dropped = '0;
  assign log_bus.overflow = 1'b0;
  assign log_bus.mem_fail = '0;

  assign repair_bus.status = repair_status;
  assign repair_bus.busy = 1'b0;
  assign repair_bus.repair_word = '0;
  assign repair_bus.fuse_valid = 1'b0;
  assign repair_bus.image_data = '0;
  assign repair_bus.image_length = '0;
  assign repair_bus.done = repair_done;

  // Run and repair sides end only what was started
  logic run_active;
  logic repair_active;

  assign run_bus.done = run_done;
  assign run_bus.busy = run_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_active <= 1'b0;
      repair_active <= 1'b0;
    end else begin
      if (run_bus.start) begin
        run_active <= 1'b1;
      end else if (run_done) begin
        run_active <= 1'b0;
      end
      if (repair_bus.fuse_load || repair_bus.apply) begin
        repair_active <= 1'b1;
      end else if (repair_done) begin
        repair_active <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!run_done || run_active);
      assume (!repair_done || repair_active);
    end
  end

  // APB master keeps to the protocol
  logic last_psel;
  logic last_penable;
  logic last_pready;
  logic last_pwrite;
  logic [APB_ADDR_W-1:0] last_paddr;
  logic [APB_DATA_W-1:0] last_pwdata;
  logic [3:0] last_pstrb;
  logic [2:0] last_pprot;
  logic transfer_open;

  always_ff @(posedge clk) begin
    last_psel <= psel;
    last_penable <= penable;
    last_pready <= pready;
    last_pwrite <= pwrite;
    last_paddr <= paddr;
    last_pwdata <= pwdata;
    last_pstrb <= pstrb;
    last_pprot <= pprot;
  end

  assign transfer_open = started && last_psel && !(last_penable && last_pready);

  always_comb begin
    if (!started) begin
      assume (!psel);
    end
    assume (!penable || psel);
    if (transfer_open) begin
      assume (psel && penable);
      assume (pwrite == last_pwrite && paddr == last_paddr && pwdata == last_pwdata);
      assume (pstrb == last_pstrb && pprot == last_pprot);
    end else begin
      assume (!penable);
    end
  end

  // Commands accepted, completions posted and records waiting to be popped. The power-on
  // confirmation steps still to post have entries of their own.
  logic [STATUS_W-1:0] in_flight;
  logic [STATUS_W-1:0] records;
  logic [STATUS_W-1:0] confirm_waiting;
  logic push;
  logic post;
  logic record_pop;
  logic confirm_post;

  assign push = dut.command_push;
  assign post = dut.status_posted;
  assign record_pop = dut.status_pop && records != '0;
  assign confirm_post = post && dut.u_cmd_exec.post_record.source == SRC_AUTO
      && dut.u_cmd_exec.post_record.sequence_number >= SEQUENCE_W'(AUTO_QUEUED);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
      records <= '0;
      confirm_waiting <= '0;
    end else if (dut.u_cmd_exec.auto_load) begin
      in_flight <= STATUS_W'(AUTO_COUNT);
      records <= '0;
      confirm_waiting <= STATUS_W'(AUTO_COUNT - AUTO_QUEUED);
    end else begin
      in_flight <= in_flight + STATUS_W'(push) - STATUS_W'(post);
      records <= records + STATUS_W'(post) - STATUS_W'(record_pop);
      confirm_waiting <= confirm_waiting - STATUS_W'(confirm_post);
    end
  end

  // Confirmation steps waiting outside the queue
  logic deciding;
  logic running_step;
  logic running_confirm;
  logic [STATUS_W-1:0] pending_confirm;
  logic [STATUS_W-1:0] queued_auto;

  assign deciding = dut.u_cmd_exec.confirm_deciding;
  assign running_step = dut.command_running && !deciding;
  assign running_confirm = running_step && dut.u_cmd_exec.current_source == SRC_AUTO
      && dut.u_cmd_exec.current_sequence >= SEQUENCE_W'(AUTO_QUEUED);
  assign pending_confirm = STATUS_W'(dut.u_cmd_exec.confirm_left) - STATUS_W'(running_confirm);

  always_comb begin
    queued_auto = '0;
    for (int offset = 0; offset < CMD_QUEUE_DEPTH; offset++) begin
      if (3'(offset) < dut.queue_count && dut.u_cmd_exec.queue[(int'(dut.u_cmd_exec.read_ptr)
          + offset) % CMD_QUEUE_DEPTH].source == SRC_AUTO) begin
        queued_auto = queued_auto + 1'b1;
      end
    end
  end

  // Expected outcome of a command write, from the setup phase on
  logic setup;
  logic command_write;
  logic [3:0] opcode;
  logic [NUM_GROUP-1:0] mask;
  logic [1:0] program_select;
  logic reserved_set;
  logic known;
  logic group_bad;
  logic no_space;
  logic must_reject;

  assign setup = psel && !penable;
  assign command_write = pwrite && paddr[APB_ADDR_W-1:2] == REG_CMD[APB_ADDR_W-1:2];
  assign opcode = pwdata[3:0];
  assign mask = pwdata[CMD_RUN_MASK_LSB+:NUM_GROUP];
  assign program_select = pwdata[CMD_RUN_PROG_LSB+:2];

  always_comb begin
    known = 1'b1;
    reserved_set = 1'b0;
    case (opcode)
      4'(CMD_RUN): reserved_set = pwdata[APB_DATA_W-1:RUN_USED_W] != '0;
      4'(CMD_REPAIR_APPLY): reserved_set = pwdata[APB_DATA_W-1:APPLY_USED_W] != '0;
      4'(CMD_FUSE_LOAD), 4'(CMD_CLEAR_LOG), 4'(CMD_SOFT_RESET): begin
        reserved_set = pwdata[APB_DATA_W-1:4] != '0;
      end
      default: known = 1'b0;
    endcase
  end

  assign group_bad = mask == '0;
  assign no_space = (STATUS_W + 1)'(in_flight) + (STATUS_W + 1)'(records) >=
      (STATUS_W + 1)'(STATUS_DEPTH) + (STATUS_W + 1)'(confirm_waiting);
  assign must_reject = !known || reserved_set || pstrb != 4'hF || !pprot[0] || no_space
      || (opcode == 4'(CMD_RUN) && (group_bad || program_select == 2'd3))
      || (opcode == 4'(CMD_REPAIR_APPLY) && pwdata[CMD_APPLY_MERGE_BIT] && !BUILD_HAS_BIRA);

  // Follow each transfer from its setup phase
  logic [AGE_W-1:0] transfer_age;
  logic tracking;
  logic expect_reject;
  logic [1:0] pushes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      transfer_age <= '0;
      tracking <= 1'b0;
      expect_reject <= 1'b0;
      pushes <= '0;
    end else if (setup) begin
      transfer_age <= AGE_W'(1);
      tracking <= command_write;
      expect_reject <= must_reject;
      pushes <= 2'(push);
    end else if (psel) begin
      if (transfer_age != '1) begin
        transfer_age <= transfer_age + 1'b1;
      end
      if (push && pushes != '1) begin
        pushes <= pushes + 1'b1;
      end
    end
  end

  // Properties on registered state
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Every transfer, a rejected command write included, ends within the bound
      assert (!psel || !penable || transfer_age < AGE_W'(REJECT_BOUND));

      // The access engine answers within a few cycles, which also closes the induction
      assert (!psel || !penable || transfer_age <= AGE_W'(ANSWER_BOUND));

      // A malformed command is rejected and never queued
      if (tracking && pready) begin
        assert (!expect_reject || pslverr);
        assert (pslverr || pushes + 2'(push) == 2'd1);
        assert (!pslverr || pushes + 2'(push) == 2'd0);
      end

      // Nothing is queued outside a command write
      assert (!push || (tracking && psel && penable));

      // Counts agree with the executor
      assert (in_flight == dut.u_cmd_exec.outstanding);
      assert (records == dut.u_cmd_exec.status_count);
      assert (in_flight == STATUS_W'(dut.queue_count) + STATUS_W'(running_step) + pending_confirm);
      assert (confirm_waiting == STATUS_W'(dut.u_cmd_exec.confirm_left));
      if (deciding) begin
        assert (dut.u_cmd_exec.confirm_left != '0);
        assert (dut.u_cmd_exec.auto_remaining == dut.u_cmd_exec.confirm_left);
      end
      if (running_confirm) begin
        assert (dut.u_cmd_exec.confirm_left != '0);
        assert (dut.u_cmd_exec.current_sequence == SEQUENCE_W'(AUTO_COUNT)
            - SEQUENCE_W'(dut.u_cmd_exec.confirm_left));
      end
      assert (STATUS_W'(dut.u_cmd_exec.confirm_left) <= STATUS_W'(AUTO_COUNT - AUTO_QUEUED));
      assert (STATUS_W'(dut.u_cmd_exec.auto_remaining) == queued_auto + pending_confirm
          + STATUS_W'(running_step && dut.u_cmd_exec.current_source == SRC_AUTO));
      if (queued_auto != '0 || (running_step && dut.u_cmd_exec.current_source == SRC_AUTO
                                && !running_confirm)) begin
        assert (STATUS_W'(dut.u_cmd_exec.confirm_left) == STATUS_W'(AUTO_COUNT - AUTO_QUEUED));
      end
      if (running_step && dut.u_cmd_exec.current_source != SRC_AUTO) begin
        assert (pending_confirm == '0);
      end

      // Confirmation steps start only once every queued power-on step has posted
      if (deciding || running_confirm) begin
        assert (queued_auto == '0);
      end

      // Due confirmation steps are being decided or run, never left waiting
      if (dut.u_cmd_exec.confirm_left != '0 && dut.u_cmd_exec.auto_remaining == dut.u_cmd_exec.confirm_left) begin
        assert (deciding || running_confirm);
      end

      // An issued APB access is in the register engine or being answered
      assert (!dut.u_apb.issued || pready ||
              (dut.u_regfile.request_valid && dut.u_regfile.request_source == SRC_APB));
      assert (!(dut.u_regfile.request_valid && dut.u_regfile.request_source == SRC_APB) ||
              dut.u_apb.issued);
      assert (!pready || dut.u_apb.issued);

      // Queued commands are well formed and the queue pointers agree with its count
      assert (dut.u_cmd_exec.write_ptr == 2'(dut.u_cmd_exec.read_ptr + 2'(dut.queue_count)));
      assert (dut.queue_count <= 3'(CMD_QUEUE_DEPTH));
      for (int slot = 0; slot < CMD_QUEUE_DEPTH; slot++) begin
        if (2'(slot - int'(dut.u_cmd_exec.read_ptr)) < 3'(dut.queue_count) ||
            dut.queue_count == 3'(CMD_QUEUE_DEPTH)) begin
          assert (dut.u_cmd_exec.queue[slot].opcode >= CMD_RUN);
          assert (dut.u_cmd_exec.queue[slot].opcode <= CMD_SOFT_RESET);
          if (dut.u_cmd_exec.queue[slot].source == SRC_AUTO) begin
            assert (dut.u_cmd_exec.queue[slot].sequence_number < SEQUENCE_W'(AUTO_QUEUED));
          end
        end
      end

      // Queued power-on steps come before every queued command
      for (int offset = 0; offset < CMD_QUEUE_DEPTH; offset++) begin
        if (3'(offset) < dut.queue_count) begin
          assert ((dut.u_cmd_exec.queue[(int'(dut.u_cmd_exec.read_ptr) + offset)
              % CMD_QUEUE_DEPTH].source == SRC_AUTO) == (STATUS_W'(offset) < queued_auto));
        end
      end

      // Completion records and commands in flight never exceed the status FIFO
      assert ((STATUS_W + 1)'(in_flight) + (STATUS_W + 1)'(records) <=
              (STATUS_W + 1)'(STATUS_FIFO_DEPTH));
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (tracking && pready && pslverr && no_space);
      cover (tracking && pready && pslverr && !expect_reject);
      cover (tracking && pready && !pslverr);
    end
  end

endmodule
