// Logic BIST access unit checker

module rl_lbist_access_checker
  import rl_lbist_pkg::*;
#(
    parameter int NUM_CHAIN = DEFAULT_NUM_CHAIN
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic                  pready,
    input logic                  pslverr,

    // Commands and completions
    input logic                       cmd_valid,
    input opcode_e                    cmd_opcode,
    input logic                       cmd_error,
    input logic                       abort,
    input logic                       clear_status,
    input logic                       status_busy,
    input logic                       complete,
    input lbist_cfg_t                 cfg,
    input logic       [NUM_CHAIN-1:0] chain_mask,

    // Register file state
    input logic                       busy,
    input logic                       locked,
    input logic                       poweron_cycle,
    input logic                       irq_done_q,
    input logic                       irq_clear,
    input error_e                     error_code_q,
    input logic   [ERROR_COUNT_W-1:0] error_count_q,
    input logic                       lbist_done,
    input logic                       lbist_pass,
    input logic                       tdr_grant
);

  logic outstanding;

  // Track the command that owes a completion. A power-on program that fails its check posts in
  // its own cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
    end else if (cmd_valid) begin
      outstanding <= 1'b1;
    end else if (complete) begin
      outstanding <= 1'b0;
    end
  end

  // APB requester obligations
  apb_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  apb_stable_through_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      pwrite
  ) && $stable(
      paddr
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  apb_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable);

  // APB completer
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  ready_without_wait_states :
  assert property (@(posedge clk) rst_n |-> pready);

  slverr_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  rejection_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |=>
      (error_code_q != ERR_NONE) && (error_count_q != '0));

  tdr_after_apb :
  assert property (@(posedge clk) disable iff (!rst_n) tdr_grant |-> !(psel && penable));

  // Commands
  command_opcode_known :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |->
      (cmd_opcode >= OP_START_LBIST) && (cmd_opcode <= OP_EXIT_TESTER));

  command_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid || cmd_error |-> !status_busy);

  command_or_error :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmd_valid && cmd_error));

  command_error_from_poweron :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_error |-> poweron_cycle);

  abort_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> busy);

  abort_or_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !(abort && clear_status));

  // One completion per accepted command
  completion_owed :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> outstanding || cmd_error);

  error_completes_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_error |-> complete);

  command_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid || cmd_error |-> !outstanding);

  // The completion sets IRQ.DONE at the edge that writes RESULT, after a clear in that cycle
  completion_sets_done :
  assert property (@(posedge clk) disable iff (!rst_n) complete |=> irq_done_q);

  clear_without_completion :
  assert property (@(posedge clk) disable iff (!rst_n) irq_clear && !complete |=> !irq_done_q);

  // Configuration under lock
  config_stable_while_locked :
  assert property (@(posedge clk) disable iff (!rst_n) locked |=> $stable(
      cfg
  ) && $stable(
      chain_mask
  ));

  lock_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) status_busy |-> locked);

  // Power-on outputs hold until reset
  done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) lbist_done |=> lbist_done);

  pass_holds :
  assert property (@(posedge clk) disable iff (!rst_n) lbist_pass |=> lbist_pass);

  pass_needs_done :
  assert property (@(posedge clk) disable iff (!rst_n) lbist_pass |-> lbist_done);

  done_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(lbist_done) |-> $past(complete));

endmodule

bind rl_lbist_access rl_lbist_access_checker #(
    .NUM_CHAIN(NUM_CHAIN)
) u_access_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .cmd_valid(cmd.cmd_valid),
    .cmd_opcode(cmd.cmd_opcode),
    .cmd_error(cmd.cmd_error),
    .abort(cmd.abort),
    .clear_status(cmd.clear_status),
    .status_busy(cmd.status.busy),
    .complete(cmd.complete),
    .cfg(cmd.cfg),
    .chain_mask(cmd.chain_mask),
    .busy(u_regs.busy),
    .locked(u_regs.locked),
    .poweron_cycle(u_regs.poweron_cycle),
    .irq_done_q(u_regs.irq_done_q),
    .irq_clear(u_regs.irq_clear),
    .error_code_q(u_regs.error_code_q),
    .error_count_q(u_regs.error_count_q),
    .lbist_done(lbist_done),
    .lbist_pass(lbist_pass),
    .tdr_grant(tdr_grant)
);
