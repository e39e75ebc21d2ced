// Repair unit assertions

module rl_repair_checker
  import rl_pkg::*;
#(
    parameter int NUM_MEM = DEFAULT_NUM_MEM
) (
    input logic clk,
    input logic rst_n,
    input logic unit_rst_n,

    // eFuse port
    input logic                   fuse_req,
    input logic [FUSE_ADDR_W-1:0] fuse_addr,
    input logic                   fuse_ack,

    // Commands
    input logic fuse_load,
    input logic apply,
    input logic abort,
    input logic done,
    input logic busy,

    // Chain
    input logic chain_start,
    input logic chain_done,
    input logic shift,
    input logic update,
    input logic capture,

    // Defective-spare flags
    input spare_flags_t [NUM_MEM-1:0] defective,
    input spare_flags_t [NUM_MEM-1:0] analysis_defective,
    input repair_t      [NUM_MEM-1:0] target
);

  localparam int ACK_LIMIT = 256;
  localparam int CHAIN_LENGTH = NUM_MEM * REPAIR_W;
  localparam int COUNT_W = $clog2(CHAIN_LENGTH + 1);

  localparam int WAIT_W = $clog2(ACK_LIMIT + 1);

  logic [WAIT_W-1:0] wait_cycles;
  logic [COUNT_W-1:0] shift_count;
  spare_flags_t [NUM_MEM-1:0] analysis_seen;
  logic [NUM_MEM-1:0] target_flagged;

  // Find words to apply that enable a flagged spare
  always_comb begin
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      target_flagged[mem] = ({target[mem].col1_en, target[mem].col0_en, target[mem].row1_en,
                              target[mem].row0_en} & defective[mem]) != '0;
    end
  end

  // Remember the flags the analysis held a cycle ago
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      analysis_seen <= '0;
    end else begin
      analysis_seen <= analysis_defective;
    end
  end

  // Count the cycles of an open request
  always_ff @(posedge clk) begin
    if (!unit_rst_n || !fuse_req || fuse_ack) begin
      wait_cycles <= '0;
    end else begin
      wait_cycles <= wait_cycles + 1'b1;
    end
  end

  // Count shifts since the chain started or captured
  always_ff @(posedge clk) begin
    if (!unit_rst_n || chain_start || capture) begin
      shift_count <= '0;
    end else if (shift) begin
      shift_count <= shift_count + 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  // No request while in reset
  fuse_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n || !unit_rst_n |-> !fuse_req);

  // Flags clear only on core reset, and take every flag of the analysis a cycle later
  flags_never_clear :
  assert property (disable iff (!rst_n) ($past(defective) & ~defective) == '0);
  flags_follow_analysis :
  assert property (disable iff (!rst_n) (analysis_seen & ~defective) == '0);

  default disable iff (!unit_rst_n);

  // No apply enables a flagged spare
  apply_avoids_flags :
  assert property (update |-> target_flagged == '0);

  // A request holds its address until acknowledged, and gives up only at the limit or on abort
  fuse_address_stable :
  assert property (fuse_req && !fuse_ack |=> !fuse_req || $stable(fuse_addr));
  fuse_request_held :
  assert property (fuse_req && !fuse_ack && !abort && (wait_cycles < WAIT_W'(ACK_LIMIT - 1))
                   |=> fuse_req || abort);
  request_held_on_abort :
  assert property (abort |-> !fuse_req);
  fuse_wait_bounded :
  assert property (fuse_req |-> wait_cycles < WAIT_W'(ACK_LIMIT));
  fuse_request_closed :
  assert property (fuse_ack && fuse_req |=> !fuse_req);

  // The chain shifts exactly its length each way
  chain_length_in :
  assert property (update |-> shift_count == COUNT_W'(CHAIN_LENGTH));
  chain_length_out :
  assert property (chain_done |-> shift_count == COUNT_W'(CHAIN_LENGTH));
  update_held_on_abort :
  assert property (abort |-> !update);
  capture_after_update :
  assert property (update |=> capture);
  chain_controls_exclusive :
  assert property ($onehot0({shift, update, capture}));

  // Commands arrive only while idle, and each ends once
  command_when_idle :
  assert property (fuse_load || apply |-> !busy);
  done_ends_busy :
  assert property (done |-> !busy);

endmodule

bind rl_repair rl_repair_checker #(
    .NUM_MEM(NUM_MEM)
) u_repair_checker (
    .clk(clk),
    .rst_n(rst_n),
    .unit_rst_n(unit_rst_n),
    .fuse_req(fuse_req),
    .fuse_addr(fuse_addr),
    .fuse_ack(fuse_ack),
    .fuse_load(cmd.fuse_load),
    .apply(cmd.apply),
    .abort(abort),
    .done(cmd.done),
    .busy(cmd.busy),
    .chain_start(chain_start),
    .chain_done(chain_done),
    .shift(chain.shift),
    .update(chain.update),
    .capture(chain.capture),
    .defective(defective),
    .analysis_defective(bira.defective),
    .target(target)
);
