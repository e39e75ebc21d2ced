// eFuse load, repair merge and soft-repair chain

module rl_repair
  import rl_pkg::*;
#(
    parameter  int                     NUM_MEM   = DEFAULT_NUM_MEM,
    parameter  mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = DEFAULT_MEM_TABLE                  [NUM_MEM-1:0],
    localparam int                     INDEX_W   = (NUM_MEM > 1) ? $clog2(NUM_MEM) : 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 unit_rst_n,
    output logic                                 fuse_req,
    output logic               [FUSE_ADDR_W-1:0] fuse_addr,
    input  logic                                 fuse_ack,
    input  logic               [FUSE_DATA_W-1:0] fuse_rdata,
           rl_repair_if.repair                   cmd,
           rl_bira_if.repair                     bira,
           rl_chain_if.repair                    chain,
    output logic                                 repair_busy
);

  localparam int SPARE_LINES = 2;

  typedef enum logic [1:0] {
    REPAIR_IDLE  = 2'd0,
    REPAIR_FUSE  = 2'd1,
    REPAIR_CHAIN = 2'd2,
    REPAIR_IMAGE = 2'd3
  } repair_state_e;

  repair_state_e state;
  logic merge;
  status_e apply_status;

  // Repair words
  repair_t [NUM_MEM-1:0] applied;
  repair_t [NUM_MEM-1:0] target;
  repair_t [NUM_MEM-1:0] fuse_word;
  repair_t [NUM_MEM-1:0] fuse_entry;
  spare_flags_t [NUM_MEM-1:0] fuse_flags;
  spare_flags_t [NUM_MEM-1:0] defective;
  logic [NUM_MEM-1:0] fuse_named;
  logic fuse_valid;
  logic fuse_commit;

  // Unit handshakes
  logic abort;
  logic fuse_start;
  logic fuse_done;
  status_e fuse_status;
  logic chain_start;
  logic chain_busy;
  logic chain_done;
  logic chain_mismatch;
  logic [INDEX_W-1:0] word_index;
  logic verify;
  repair_t chain_word;
  logic image_start;
  logic image_done;

  typedef logic [SPARE_LINES-1:0][ADDR_W-1:0] lines_t;

  // Keep the lines on good spares, then place the lines of flagged spares and the added
  // lines, each on the lowest spare that is neither used nor flagged
  function automatic void settle_lines(input logic [SPARE_LINES-1:0] kept_en, input lines_t kept,
                                       input logic [SPARE_LINES-1:0] added_en, input lines_t added,
                                       input logic [SPARE_LINES-1:0] flagged,
                                       output logic [SPARE_LINES-1:0] out_en, output lines_t out);
    logic [2*SPARE_LINES-1:0] want_en;
    logic [2*SPARE_LINES-1:0][ADDR_W-1:0] want;
    logic present;
    logic placed;
    for (int spare = 0; spare < SPARE_LINES; spare++) begin
      out_en[spare] = kept_en[spare] && !flagged[spare];
      out[spare] = out_en[spare] ? kept[spare] : '0;
      want_en[spare] = kept_en[spare] && flagged[spare];
      want[spare] = kept[spare];
      want_en[SPARE_LINES+spare] = added_en[spare];
      want[SPARE_LINES+spare] = added[spare];
    end
    for (int line = 0; line < 2 * SPARE_LINES; line++) begin
      present = 1'b0;
      placed  = 1'b0;
      for (int spare = 0; spare < SPARE_LINES; spare++) begin
        present = present || (out_en[spare] && (out[spare] == want[line]));
      end
      for (int spare = 0; spare < SPARE_LINES; spare++) begin
        if (want_en[line] && !present && !placed && !out_en[spare] && !flagged[spare]) begin
          out_en[spare] = 1'b1;
          out[spare] = want[line];
          placed = 1'b1;
        end
      end
    end
  endfunction

  // Repair word of one memory with no line on a flagged spare
  function automatic repair_t settle_word(repair_t kept, repair_t added, spare_flags_t flags);
    repair_t settled;
    logic [SPARE_LINES-1:0] kept_en;
    logic [SPARE_LINES-1:0] added_en;
    logic [SPARE_LINES-1:0] flagged;
    logic [SPARE_LINES-1:0] out_en;
    lines_t kept_lines;
    lines_t added_lines;
    lines_t out;

    // Rows
    kept_en = {kept.row1_en, kept.row0_en};
    kept_lines = {kept.row1, kept.row0};
    added_en = {added.row1_en, added.row0_en};
    added_lines = {added.row1, added.row0};
    flagged = {flags.row1, flags.row0};
    settle_lines(kept_en, kept_lines, added_en, added_lines, flagged, out_en, out);
    settled.row0_en = out_en[0];
    settled.row0 = out[0];
    settled.row1_en = out_en[1];
    settled.row1 = out[1];

    // Columns
    kept_en = {kept.col1_en, kept.col0_en};
    kept_lines = {ADDR_W'(kept.col1), ADDR_W'(kept.col0)};
    added_en = {added.col1_en, added.col0_en};
    added_lines = {ADDR_W'(added.col1), ADDR_W'(added.col0)};
    flagged = {flags.col1, flags.col0};
    settle_lines(kept_en, kept_lines, added_en, added_lines, flagged, out_en, out);
    settled.col0_en = out_en[0];
    settled.col0 = PHYS_COL_W'(out[0]);
    settled.col1_en = out_en[1];
    settled.col1 = PHYS_COL_W'(out[1]);
    return settled;
  endfunction

  assign abort = cmd.abort && (state != REPAIR_IDLE);

  // Words to apply, per memory. Each memory has its own block to keep the loops of the
  // settle function out of one large unrolled block.
  for (genvar mem = 0; mem < NUM_MEM; mem++) begin : g_target
    repair_t kept_word;
    repair_t added_word;

    assign fuse_entry[mem] = (fuse_valid && fuse_named[mem]) ? fuse_word[mem] : '0;
    assign kept_word = !merge ? fuse_entry[mem] :
        (bira.analyzed[mem] ? bira.allocation[mem] : applied[mem]);
    assign added_word = (merge && !bira.analyzed[mem]) ? fuse_entry[mem] : '0;
    assign target[mem] = settle_word(kept_word, added_word, defective[mem]);
  end

  // Keep the defective-spare flags until core reset
  always_ff @(posedge clk) begin
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      if (!rst_n) begin
        defective[mem] <= '0;
      end else begin
        defective[mem] <= defective[mem] | bira.defective[mem] |
            ((fuse_commit && fuse_named[mem]) ? fuse_flags[mem] : '0);
      end
    end
  end

  // Sequence the commands
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      state <= REPAIR_IDLE;
      merge <= 1'b0;
      apply_status <= ST_OK;
      cmd.done <= 1'b0;
      cmd.status <= ST_OK;
    end else begin
      cmd.done <= 1'b0;
      if (abort) begin
        state <= REPAIR_IDLE;
        cmd.done <= 1'b1;
        cmd.status <= ST_ABORTED;
      end else begin
        case (state)
          REPAIR_IDLE: begin
            if (cmd.fuse_load) begin
              state <= REPAIR_FUSE;
            end else if (cmd.apply) begin
              state <= REPAIR_CHAIN;
              merge <= cmd.merge;
            end
          end
          REPAIR_FUSE: begin
            if (fuse_done) begin
              state <= REPAIR_IDLE;
              cmd.done <= 1'b1;
              cmd.status <= fuse_status;
            end
          end
          REPAIR_CHAIN: begin
            if (chain_done) begin
              state <= REPAIR_IMAGE;
              if (chain_mismatch) begin
                apply_status <= ST_VERIFY_FAIL;
              end else if (!merge && !fuse_valid) begin
                apply_status <= ST_NO_FUSE_IMAGE;
              end else begin
                apply_status <= ST_OK;
              end
            end
          end
          default: begin
            if (image_done) begin
              state <= REPAIR_IDLE;
              cmd.done <= 1'b1;
              cmd.status <= apply_status;
            end
          end
        endcase
      end
    end
  end

  assign fuse_start  = (state == REPAIR_IDLE) && cmd.fuse_load;
  assign chain_start = (state == REPAIR_IDLE) && !cmd.fuse_load && cmd.apply;
  assign image_start = (state == REPAIR_CHAIN) && chain_done && !abort;

  rl_repair_fuse #(
      .NUM_MEM  (NUM_MEM),
      .MEM_TABLE(MEM_TABLE)
  ) u_fuse (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .start       (fuse_start),
      .abort       (abort),
      .fuse_req    (fuse_req),
      .fuse_addr   (fuse_addr),
      .fuse_ack    (fuse_ack),
      .fuse_rdata  (fuse_rdata),
      .done        (fuse_done),
      .status      (fuse_status),
      .image_valid (fuse_valid),
      .image_commit(fuse_commit),
      .fuse_word   (fuse_word),
      .fuse_flags  (fuse_flags),
      .fuse_named  (fuse_named)
  );

  // Shift the new words in, then the applied words back in while checking them
  assign chain_word = verify ? applied[word_index] : target[word_index];

  rl_repair_chain #(
      .NUM_MEM(NUM_MEM)
  ) u_chain (
      .clk       (clk),
      .rst_n     (unit_rst_n),
      .start     (chain_start),
      .abort     (abort),
      .word_index(word_index),
      .verify    (verify),
      .word_in   (chain_word),
      .shift     (chain.shift),
      .update    (chain.update),
      .capture   (chain.capture),
      .chain_in  (chain.chain_in),
      .chain_out (chain.chain_out),
      .busy      (chain_busy),
      .done      (chain_done),
      .mismatch  (chain_mismatch)
  );

  // Track the words active in the collars, kept across a soft reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      applied <= '0;
    end else if (chain.update) begin
      applied <= target;
    end
  end

  rl_repair_image #(
      .NUM_MEM(NUM_MEM)
  ) u_image (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .start       (image_start),
      .abort       (abort),
      .invalidate  (chain.update),
      .applied     (applied),
      .defective   (defective),
      .image_index (cmd.image_index),
      .done        (image_done),
      .image_data  (cmd.image_data),
      .image_length(cmd.image_length)
  );

  // Show the applied word and the flags of one memory
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd.repair_word  <= '0;
      cmd.defect_flags <= '0;
    end else if (32'(cmd.repair_select) < NUM_MEM) begin
      cmd.repair_word  <= applied[cmd.repair_select[INDEX_W-1:0]];
      cmd.defect_flags <= defective[cmd.repair_select[INDEX_W-1:0]];
    end else begin
      cmd.repair_word  <= '0;
      cmd.defect_flags <= '0;
    end
  end

  assign bira.in_use = applied;
  assign bira.in_defect = defective;
  assign cmd.fuse_valid = fuse_valid;
  assign cmd.busy = (state != REPAIR_IDLE);
  assign repair_busy = chain_busy;

endmodule
