// Fail log conservation proof harness

module rl_ora_log_formal
  import rl_pkg::*;
(
    input logic        clk,
    input logic        in_valid,
    input logic [11:0] in_key,
    input logic        in_repeat_max,
    input logic        hold_on_full,
    input logic [15:0] hold_timeout,
    input logic        stream_enable,
    input logic        clear,
    input logic        pop,
    input logic        rec_ready
);

  localparam int FIFO_DEPTH = 4;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int PTR_W = $clog2(FIFO_DEPTH);

  logic rst_n;
  logic started;
  logic in_ready;
  record_t in_record;
  logic log_hold;
  logic head_valid;
  record_t head;
  logic rec_valid;
  logic [RECORD_W-1:0] rec_data;
  record_t stream_record;
  logic [COUNT_W-1:0] count;
  logic [31:0] dropped;
  logic overflow;
  logic [31:0] observed;

  // Reset in the first cycle only, formal harness
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // Keys differ in a bit of every record field, so that a compare that leaves out a field
  // shows, while the solver can still make keys collide. Records arrive with no repeat or
  // with the largest, so merges count up from one end and saturate at the other.
  always_comb begin
    in_record = '0;
    in_record.memory[MEM_ID_W-1] = in_key[0];
    in_record.address[0] = in_key[1];
    in_record.address[ADDR_W-1] = in_key[2];
    in_record.bit_index[BIT_W-1] = in_key[3];
    in_record.element[0] = in_key[4];
    in_record.op_index[OPIX_W-1] = in_key[5];
    in_record.background.select[2] = in_key[6];
    in_record.second = in_key[7];
    in_record.shift_right = in_key[8];
    in_record.serial = in_key[9];
    in_record.retest_class = retest_class_e'({in_key[10], 1'b0});
    in_record.suspect = in_key[11];
    in_record.repeat_count = in_repeat_max ? REPEAT_W'(REPEAT_MAX) : '0;
  end

  rl_ora_log #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_record(in_record),
      .hold_on_full(hold_on_full),
      .hold_timeout(hold_timeout),
      .stream_enable(stream_enable),
      .clear(clear),
      .log_hold(log_hold),
      .pop(pop),
      .head_valid(head_valid),
      .head(head),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_data(rec_data),
      .count(count),
      .dropped(dropped),
      .overflow(overflow),
      .observed(observed)
  );

  assign stream_record = rec_data;

  // Internal state of the log
  logic [FIFO_DEPTH-1:0] entry_valid;
  logic [FIFO_DEPTH-1:0][RECORD_KEY_W-1:0] entry_key;
  logic [FIFO_DEPTH-1:0][REPEAT_W-1:0] entry_repeat;
  logic search_valid;
  logic [REPEAT_W-1:0] search_repeat;
  logic update_valid;
  logic [REPEAT_W-1:0] update_repeat;
  logic [FIFO_DEPTH-1:0] update_match;
  logic [REPEAT_W:0] drop_pending;
  logic [RECORD_KEY_W-1:0] update_key;
  logic [RECORD_KEY_W-1:0] search_key;
  logic [REPEAT_W:0] drop_amount;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;

  assign entry_valid = dut.entry_valid;
  assign entry_key = dut.entry_key;
  assign entry_repeat = dut.entry_repeat;
  assign search_valid = dut.search_valid;
  assign search_repeat = dut.search_repeat;
  assign update_valid = dut.update_valid;
  assign update_repeat = dut.update_repeat;
  assign update_match = dut.update_match;
  assign drop_pending = dut.drop_pending;
  assign update_key = dut.update_key;
  assign search_key = dut.search_key;
  assign drop_amount = dut.drop_amount;
  assign read_ptr = dut.read_ptr;
  assign write_ptr = dut.write_ptr;

  // One key, chosen by the solver and then fixed, is followed through the log. Conservation
  // for every key, with every drop attributed to one key, gives the global rule. The per-key
  // balance stays below 2,048 observations, so its arithmetic is narrow enough to solve.
  localparam int WATCH_W = 11;

  logic [RECORD_KEY_W-1:0] watch_key;

  always @(posedge clk) watch_key <= watch_key;


  // Count observations in and out at the ports
  logic [31:0] accepted_sum;
  logic [31:0] accepted_now;
  logic [31:0] drop_attributed;
  logic [WATCH_W-1:0] watch_in_now;
  logic [WATCH_W-1:0] watch_out_now;
  logic [WATCH_W-1:0] watch_drop_now;
  logic [WATCH_W-1:0] watch_balance;

  assign accepted_now   = (in_valid && in_ready) ? 32'(in_record.repeat_count) + 32'd1 : '0;
  assign watch_in_now   = (in_record[RECORD_KEY_W-1:0] == watch_key) ? WATCH_W'(accepted_now) : '0;
  assign watch_drop_now = (update_key == watch_key) ? WATCH_W'(drop_amount) : '0;

  always_comb begin
    watch_out_now = '0;
    if (head_valid && pop && head[RECORD_KEY_W-1:0] == watch_key) begin
      watch_out_now = WATCH_W'(head.repeat_count) + 1'b1;
    end
    if (rec_valid && rec_ready && stream_record[RECORD_KEY_W-1:0] == watch_key) begin
      watch_out_now += WATCH_W'(stream_record.repeat_count) + 1'b1;
    end
  end

  // Keep the watched observations still inside the log
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      accepted_sum <= '0;
      drop_attributed <= '0;
      watch_balance <= '0;
    end else begin
      accepted_sum <= accepted_sum + accepted_now;
      drop_attributed <= drop_attributed + 32'(drop_amount);
      watch_balance <= watch_balance + watch_in_now - watch_out_now - watch_drop_now;
    end
  end

  // Find what the log holds now
  logic [FIFO_DEPTH-1:0] update_entries;
  logic [FIFO_DEPTH-1:0] watch_entries;
  logic [FIFO_DEPTH-1:0] occupied;
  logic [COUNT_W-1:0] valid_count;
  logic duplicate;
  logic [REPEAT_W-1:0] watch_repeat;
  logic [WATCH_W-1:0] watch_stored;
  logic [WATCH_W-1:0] watch_stream;
  logic [WATCH_W-1:0] watch_pending;
  logic [31:0] search_sum;

  always_comb begin
    valid_count = '0;
    duplicate = 1'b0;
    watch_repeat = '0;
    for (int index = 0; index < FIFO_DEPTH; index++) begin
      update_entries[index] = entry_valid[index] && entry_key[index] == update_key;
      watch_entries[index]  = entry_valid[index] && entry_key[index] == watch_key;
      if (entry_valid[index]) valid_count += 1'b1;
      if (watch_entries[index]) watch_repeat |= entry_repeat[index];
      for (int other = index + 1; other < FIFO_DEPTH; other++) begin
        if (entry_valid[index] && entry_valid[other] && entry_key[index] == entry_key[other]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // Entries from the read pointer on, count of them
  always_comb begin
    for (int index = 0; index < FIFO_DEPTH; index++) begin
      occupied[index] = (PTR_W'(index - int'(read_ptr)) < count) || (count == COUNT_W'(FIFO_DEPTH));
    end
  end

  assign watch_stored = (watch_entries != '0) ? WATCH_W'(watch_repeat) + 1'b1 : '0;
  assign watch_stream = (rec_valid && stream_record[RECORD_KEY_W-1:0] == watch_key) ?
      WATCH_W'(stream_record.repeat_count) + 1'b1 : '0;
  assign search_sum = search_valid ? 32'(search_repeat) + 32'd1 : '0;
  assign watch_pending = ((search_key == watch_key) ? WATCH_W'(search_sum) : '0) +
      ((update_valid && update_key == watch_key) ? WATCH_W'(update_repeat) + 1'b1 : '0);

  // Properties on registered state
  always_comb begin
    if (rst_n) begin
`ifndef RL_LOG_INVARIANTS_ONLY
      // Conservation of the watched key
      assert (watch_balance == watch_stored + watch_stream + watch_pending);
`endif

`ifndef RL_LOG_CONSERVATION_ONLY
      // Every drop counted once, every accepted observation seen
      if (dropped != '1) assert (dropped + 32'(drop_pending) == drop_attributed);
      assert (observed + search_sum == accepted_sum);
      assert (dropped == '0 || overflow);

      // Unique keys
      assert (!duplicate);
      assert ((watch_entries & (watch_entries - 1'b1)) == '0);

      // Occupancy
      assert (count <= COUNT_W'(FIFO_DEPTH));
      assert (valid_count == count);
      assert (entry_valid == occupied);
      assert (write_ptr == PTR_W'(read_ptr + PTR_W'(count)));

      // Update stage holds exactly the entry of its key, if one is present
      assert (!update_valid || update_match == update_entries);
      assert (!update_valid || (update_match & (update_match - 1'b1)) == '0);
`endif
    end
  end

  // Reachability of the interesting cases
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (dut.do_drop && count == COUNT_W'(FIFO_DEPTH));
      cover (dut.do_merge && dut.merge_saturated);
      cover (dut.do_merge && dut.head_merge && dut.head_take);
      cover (dut.search_forward && dut.do_append && search_valid);
      cover (hold_on_full && !log_hold && count == COUNT_W'(FIFO_DEPTH) && in_valid);
    end
  end

endmodule
