// March sequencer slot

module rl_seq
  import rl_pkg::*;
#(
    parameter int SLOT = 0,
    parameter int NUM_SLOT = DEFAULT_NUM_SLOT,
    parameter int UCODE_DEPTH = DEFAULT_UCODE_DEPTH
) (
    input logic clk,
    input logic rst_n,
    rl_slot_if.seq slots,
    rl_ucode_if.fetch ucode
);

  localparam int UCODE_INDEX_W = $clog2(UCODE_DEPTH);
  localparam logic [ELEM_W:0] UCODE_LIMIT = (ELEM_W + 1)'(UCODE_DEPTH);
  localparam logic [DEPTH_W-1:0] DEPTH_LIMIT = DEPTH_W'(MAX_DEPTH);
  localparam int READ_COUNT_W = 2;
  localparam int RETEST_COUNT_W = 4;

  // Reject a slot index past the built slots
  if (SLOT >= NUM_SLOT) begin : g_bad_slot
    $error("rl_seq: SLOT %0d is not below NUM_SLOT %0d", SLOT, NUM_SLOT);
  end

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_LOAD,
    STATE_RUN
  } state_e;

  // Element as the issue logic sees it
  typedef struct packed {
    logic [OPS_PER_ELEM-1:0][OP_CODE_W-1:0] ops;
    logic [OPS_PER_ELEM-1:0]                issue_mask;
    logic [OPS_PER_ELEM-1:0]                read_mask;
    logic [OPS_PER_ELEM-1:0]                write_before;
    logic                                   no_write;
    logic                                   pause_only;
    bg_t                                    background;
    scheme_e                                scheme;
    logic                                   down;
    logic                                   shift_right;
  } plan_t;

  // Decode an element. The list ends at the first NONE or illegal code. Pauses take no slot
  // in the list when the pause length is zero, so that they cost no cycle.
  function automatic plan_t plan_element(element_t descriptor, logic skip_pause);
    plan_t plan;
    logic [OP_CODE_W-1:0] code;
    logic listed;
    logic only_pause;
    logic written;
    listed = 1'b1;
    only_pause = 1'b1;
    written = 1'b0;
    plan.ops = descriptor.ops;
    for (int index = 0; index < OPS_PER_ELEM; index++) begin
      code = descriptor.ops[index*OP_CODE_W+:OP_CODE_W];
      listed = listed && (code != OP_NONE) && !code[OP_CODE_W-1];
      plan.issue_mask[index] = listed && !(skip_pause && code == OP_PAUSE);
      plan.read_mask[index] = listed && (code == OP_R0 || code == OP_R1 || code == OP_DR0 ||
                                         code == OP_DR1);
      plan.write_before[index] = written;
      if (listed && (code == OP_W0 || code == OP_W1)) begin
        written = 1'b1;
      end
      if (listed && code != OP_PAUSE) begin
        only_pause = 1'b0;
      end
    end
    plan.no_write = !written;
    plan.pause_only = only_pause;
    plan.background = descriptor.background;
    plan.scheme = descriptor.scheme;
    plan.down = (descriptor.order == ORDER_DOWN);
    plan.shift_right = descriptor.shift_right;
    return plan;
  endfunction

  // Backgrounds that give every bit of a word one value, on every lane or with a column mux
  function automatic logic uniform_any(bg_kind_e kind);
    return (kind == BG_SOLID) || (kind == BG_ROW_STRIPE);
  endfunction

  function automatic logic uniform_muxed(bg_kind_e kind);
    return uniform_any(kind) || (kind == BG_CHECKER) || (kind == BG_COL_STRIPE);
  endfunction

  function automatic logic [OPIX_W-1:0] lowest_index(logic [OPS_PER_ELEM-1:0] mask);
    logic [OPIX_W-1:0] result;
    result = '0;
    for (int index = OPS_PER_ELEM - 1; index >= 0; index--) begin
      if (mask[index]) begin
        result = OPIX_W'(index);
      end
    end
    return result;
  endfunction

  // Slot inputs
  logic start;
  logic [DEPTH_W-1:0] max_depth;
  logic [WIDTH_W-1:0] max_width;
  logic serial;
  prog_sel_e cfg_program;
  logic [RETEST_W-1:0] cfg_retest;
  logic stop;
  logic hold;
  logic lane_hold;
  logic result_valid;
  logic result_fail;

  assign start = slots.start[SLOT];
  assign max_depth = slots.cfg[SLOT].max_depth;
  assign max_width = slots.cfg[SLOT].max_width;
  assign serial = slots.cfg[SLOT].serial;
  assign cfg_program = slots.cfg[SLOT].program_select;
  assign cfg_retest = slots.cfg[SLOT].retest;
  assign stop = slots.stop[SLOT];
  assign hold = slots.hold[SLOT];
  assign lane_hold = slots.lane_hold[SLOT];
  assign result_valid = slots.result_valid[SLOT];
  assign result_fail = slots.result_fail[SLOT];

  // Run settings
  state_e state;
  prog_sel_e program_select;
  logic [RETEST_W-1:0] retest_count;
  logic [PAUSE_W-1:0] pause_length;
  logic skip_pause;
  logic [STEP_W-1:0] last_step;
  logic [STEP_W-1:0] step_before_last;
  logic [BIT_W-1:0] last_bit;
  logic [BIT_W-1:0] bit_before_last;
  logic [DEPTH_W-1:0] depth_clamped;
  logic [WIDTH_W-1:0] width_used;

  // Element fetch
  logic [ELEM_W:0] next_element;
  element_t rom_element;
  logic [ELEM_W:0] rom_length;
  element_t fetched_element;
  plan_t fetched_plan;
  logic [ELEM_W:0] program_length;
  logic at_program_end;
  logic [ELEM_W-1:0] last_read_element;

  // Cursor
  plan_t plan;
  logic [ELEM_W-1:0] element;
  logic program_end;
  logic [OPIX_W-1:0] op_index;
  logic [STEP_W-1:0] step;
  logic step_is_last;
  logic [BIT_W-1:0] bit_pos;
  logic bit_is_last;
  logic second_pending;
  logic first_pending;
  logic advance_pending;
  logic pausing;
  logic [PAUSE_W-1:0] pause_left;

  // Shift direction of the last write element
  logic plan_loaded;
  logic write_seen;
  logic write_right;
  bg_kind_e write_background;
  logic locating;
  logic locating_muxed;
  logic plan_writes;
  logic write_seen_next;
  logic write_right_next;
  bg_kind_e write_background_next;
  logic reverses;

  // Position after the current operation
  logic [OPS_PER_ELEM-1:0] later_mask;
  logic op_is_last;
  logic final_read;
  logic [OPIX_W-1:0] after_op_index;
  logic [STEP_W-1:0] after_step;
  logic after_step_is_last;
  logic [BIT_W-1:0] after_bit;
  logic after_bit_is_last;
  logic after_advance_pending;
  logic end_of_element;

  // Current operation
  op_code_e code;
  logic code_read;
  logic code_write;
  logic code_double;
  logic code_pause;
  logic code_data;
  slot_op_t access_op;

  // Retest interlock
  logic check_pending;
  logic [READ_COUNT_W-1:0] reads_in_flight;
  logic [RETEST_COUNT_W-1:0] retests_in_flight;
  logic last_read_second;
  logic fail_first;
  logic fail_second;
  logic [RETEST_W-1:0] retests_first_left;
  logic [RETEST_W-1:0] retests_second_left;
  slot_op_t retest_op;
  logic result_for_retest;
  logic result_for_read;
  logic result_is_second;
  logic [READ_COUNT_W-1:0] reads_after_result;
  logic fail_first_now;
  logic fail_second_now;
  logic resolve;
  logic resolve_pass;
  logic blocked;
  logic lane_held;

  // Issue decisions
  logic start_accept;
  logic running;
  logic issue_retest;
  logic cursor_ready;
  logic finish;
  logic skip_element;
  logic issue_access;
  logic pause_begin;
  logic pause_end;
  logic move;
  logic enter;
  logic read_issued;

  // Outputs
  slot_op_t op_q;
  logic busy_q;
  logic done_q;

  // Fetch the next element descriptor
  rl_seq_rom u_rom (
      .program_select(program_select),
      .index(next_element[ELEM_W-1:0]),
      .element(rom_element),
      .length(rom_length)
  );

  assign fetched_element = (program_select == PROG_UCODE) ?
      ucode.element[next_element[UCODE_INDEX_W-1:0]] : rom_element;
  assign fetched_plan = plan_element(fetched_element, skip_pause);

  // Clamp the program length to the built store
  always_comb begin
    if (program_select == PROG_UCODE) begin
      program_length = (ucode.length > UCODE_LIMIT) ? UCODE_LIMIT : ucode.length;
    end else begin
      program_length = rom_length;
    end
  end

  assign at_program_end = (next_element >= program_length);

  // Element that holds the last read of the program. Every built-in program ends with a read.
  assign last_read_element = (program_select == PROG_UCODE) ? ucode.last_read :
      ELEM_W'(rom_length - 1'b1);

  // Track the direction and background of the last element that wrote. A serial read pass
  // locates a fault only when it shifts against that direction and both backgrounds are
  // uniform on the lane. The element itself does not count.
  assign plan_writes = plan_loaded && !plan.no_write;
  assign write_seen_next = write_seen || plan_writes;
  assign write_right_next = plan_writes ? plan.shift_right : write_right;
  assign write_background_next = plan_writes ? plan.background.kind : write_background;
  assign reverses = write_seen_next && (fetched_plan.shift_right != write_right_next);

  // Derive loop limits from the group
  assign depth_clamped = (max_depth > DEPTH_LIMIT) ? DEPTH_LIMIT : max_depth;
  assign width_used = serial ? max_width : WIDTH_W'(1);

  // Decode the current operation
  assign code = op_code_e'(plan.ops[op_index]);
  assign code_read = (code == OP_R0) || (code == OP_R1) || (code == OP_DR0) || (code == OP_DR1);
  assign code_write = (code == OP_W0) || (code == OP_W1);
  assign code_double = (code == OP_DR0) || (code == OP_DR1);
  assign code_pause = (code == OP_PAUSE);
  assign code_data = (code == OP_R1) || (code == OP_W1) || (code == OP_DR1);

  // Step to the next operation, bit position, address step or element
  assign later_mask = plan.issue_mask & ({OPS_PER_ELEM{1'b1}} << ({1'b0, op_index} + 1'b1));
  assign op_is_last = (later_mask == '0);

  // Mark the last read of the program at each step and bit position
  assign final_read = code_read && (element == last_read_element) &&
      ((later_mask & plan.read_mask) == '0) && (!code_double || second_pending);

  always_comb begin
    after_op_index = lowest_index(later_mask);
    after_step = step;
    after_step_is_last = step_is_last;
    after_bit = bit_pos;
    after_bit_is_last = bit_is_last;
    after_advance_pending = 1'b0;
    end_of_element = 1'b0;
    if (op_is_last) begin
      after_op_index = lowest_index(plan.issue_mask);
      if (plan.pause_only) begin
        end_of_element = 1'b1;
      end else if (!bit_is_last) begin
        after_bit = bit_pos + 1'b1;
        after_bit_is_last = (bit_pos == bit_before_last);
      end else begin
        after_bit = '0;
        after_bit_is_last = (last_bit == '0);
        if (!step_is_last) begin
          after_step = step + 1'b1;
          after_step_is_last = (step == step_before_last);
          after_advance_pending = 1'b1;
        end else begin
          end_of_element = 1'b1;
        end
      end
    end
  end

  // Attribute read results. Retest results come back before the result of any later read.
  assign result_for_retest = result_valid && (retests_in_flight != '0);
  assign result_for_read = result_valid && (retests_in_flight == '0) && (reads_in_flight != '0);
  assign result_is_second = (reads_in_flight == READ_COUNT_W'(1)) && last_read_second;
  assign reads_after_result = reads_in_flight - READ_COUNT_W'(result_for_read);
  assign fail_first_now = fail_first || (result_for_read && !result_is_second && result_fail);
  assign fail_second_now = fail_second || (result_for_read && result_is_second && result_fail);
  assign resolve = check_pending && (reads_after_result == '0);
  assign resolve_pass = resolve && !fail_first_now && !fail_second_now;
  assign blocked = check_pending && !resolve_pass;

  // Stop the cursor on a lane hold. Retests still go, and with retest on so does the second read
  // of a double read, because the lane queues keep room for them and their entries cannot
  // complete without them.
  assign lane_held = lane_hold && !(second_pending && retest_count != '0);

  // Choose what this cycle does
  assign start_accept = (state == STATE_IDLE) && start;
  assign running = (state == STATE_RUN) && !stop && !hold;
  assign issue_retest = running && ((retests_first_left != '0) || (retests_second_left != '0));
  assign cursor_ready = running && !issue_retest && !blocked && !lane_held;
  assign finish = cursor_ready && program_end;
  assign skip_element = cursor_ready && !program_end && (plan.issue_mask == '0);
  assign issue_access = cursor_ready && !program_end && !skip_element && !code_pause;
  assign pause_begin = cursor_ready && !program_end && !skip_element && code_pause && !pausing;
  assign pause_end = cursor_ready && !program_end && !skip_element && code_pause &&
      (pausing ? (pause_left == PAUSE_W'(1)) : (pause_length == PAUSE_W'(1)));
  assign move = (issue_access && !(code_double && !second_pending)) || pause_end;
  assign enter = (state == STATE_LOAD && !stop) || skip_element || (move && end_of_element);
  assign read_issued = issue_access && code_read && (retest_count != '0);

  // Build the access
  always_comb begin
    access_op = '0;
    access_op.valid = 1'b1;
    access_op.write = code_write;
    access_op.data = code_data;
    access_op.second = second_pending;
    access_op.first = first_pending;
    access_op.advance = advance_pending;
    access_op.after_write = plan.write_before[op_index];
    access_op.no_write = plan.no_write;
    access_op.locating = locating;
    access_op.locating_muxed = locating_muxed;
    access_op.final_read = final_read;
    access_op.retest_on = (retest_count != '0);
    access_op.element = element;
    access_op.op_index = op_index;
    access_op.background = plan.background;
    access_op.scheme = plan.scheme;
    access_op.down = plan.down;
    access_op.shift_right = plan.shift_right;
    access_op.step = step;
    access_op.bit_pos = bit_pos;
  end

  // Run state and settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      program_select <= PROG_UCODE;
      retest_count <= '0;
      pause_length <= '0;
      skip_pause <= 1'b0;
      last_step <= '0;
      step_before_last <= '0;
      last_bit <= '0;
      bit_before_last <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_accept) begin
        state <= STATE_LOAD;
        busy_q <= 1'b1;
        program_select <= cfg_program;
        retest_count <= cfg_retest;
        pause_length <= slots.pause_cycles;
        skip_pause <= (slots.pause_cycles == '0);
        last_step <= (depth_clamped == '0) ? '0 : STEP_W'(depth_clamped - 1'b1);
        step_before_last <= (depth_clamped == '0) ? '0 : STEP_W'(depth_clamped - 2'd2);
        last_bit <= (width_used == '0) ? '0 : BIT_W'(width_used - 1'b1);
        bit_before_last <= (width_used == '0) ? '0 : BIT_W'(width_used - 2'd2);
      end else if (state != STATE_IDLE && stop) begin
        state  <= STATE_IDLE;
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end else if (finish) begin
        state  <= STATE_IDLE;
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end else if (state == STATE_LOAD) begin
        state <= STATE_RUN;
      end
    end
  end

  // Element, step, bit position and operation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan <= '0;
      element <= '0;
      next_element <= '0;
      program_end <= 1'b0;
      op_index <= '0;
      step <= '0;
      step_is_last <= 1'b0;
      bit_pos <= '0;
      bit_is_last <= 1'b0;
      second_pending <= 1'b0;
      first_pending <= 1'b0;
      advance_pending <= 1'b0;
      pausing <= 1'b0;
      pause_left <= '0;
      plan_loaded <= 1'b0;
      write_seen <= 1'b0;
      write_right <= 1'b0;
      write_background <= BG_SOLID;
      locating <= 1'b0;
      locating_muxed <= 1'b0;
    end else if (start_accept) begin
      next_element <= '0;
      program_end <= 1'b0;
      pausing <= 1'b0;
      second_pending <= 1'b0;
      plan_loaded <= 1'b0;
      write_seen <= 1'b0;
      write_right <= 1'b0;
    end else if (enter) begin
      if (at_program_end) begin
        program_end <= 1'b1;
      end else begin
        plan <= fetched_plan;
        element <= next_element[ELEM_W-1:0];
        next_element <= next_element + 1'b1;
        locating <= reverses && uniform_any(
            fetched_plan.background.kind
        ) && uniform_any(
            write_background_next
        );
        locating_muxed <= reverses && uniform_muxed(
            fetched_plan.background.kind
        ) && uniform_muxed(
            write_background_next
        );
      end
      plan_loaded <= !at_program_end;
      write_seen <= write_seen_next;
      write_right <= write_right_next;
      write_background <= write_background_next;
      op_index <= lowest_index(fetched_plan.issue_mask);
      step <= '0;
      step_is_last <= (last_step == '0);
      bit_pos <= '0;
      bit_is_last <= (last_bit == '0);
      second_pending <= 1'b0;
      first_pending <= 1'b1;
      advance_pending <= 1'b0;
      pausing <= 1'b0;
    end else if (move) begin
      op_index <= after_op_index;
      step <= after_step;
      step_is_last <= after_step_is_last;
      bit_pos <= after_bit;
      bit_is_last <= after_bit_is_last;
      second_pending <= 1'b0;
      pausing <= 1'b0;
      if (issue_access) begin
        first_pending   <= 1'b0;
        advance_pending <= after_advance_pending;
      end else begin
        advance_pending <= advance_pending || after_advance_pending;
      end
    end else if (issue_access) begin
      // First read of a double read, the second follows on the same position
      second_pending  <= 1'b1;
      first_pending   <= 1'b0;
      advance_pending <= 1'b0;
    end else if (pause_begin) begin
      pausing <= 1'b1;
      pause_left <= pause_length - 1'b1;
    end else if (pausing && cursor_ready) begin
      pause_left <= pause_left - 1'b1;
    end
  end

  // Retest interlock
  always_ff @(posedge clk) begin
    if (!rst_n || start_accept) begin
      check_pending <= 1'b0;
      reads_in_flight <= '0;
      retests_in_flight <= '0;
      last_read_second <= 1'b0;
      fail_first <= 1'b0;
      fail_second <= 1'b0;
      retests_first_left <= '0;
      retests_second_left <= '0;
    end else begin
      // Count results and issued reads
      reads_in_flight <= reads_after_result + READ_COUNT_W'(read_issued);
      retests_in_flight <= retests_in_flight - RETEST_COUNT_W'(result_for_retest) +
          RETEST_COUNT_W'(issue_retest);
      if (result_for_read) begin
        fail_first  <= fail_first_now;
        fail_second <= fail_second_now;
      end

      // Resolve the last read and queue its retests
      if (resolve) begin
        check_pending <= 1'b0;
        fail_first <= 1'b0;
        fail_second <= 1'b0;
        retests_first_left <= fail_first_now ? retest_count : '0;
        retests_second_left <= fail_second_now ? retest_count : '0;
      end

      // Issue retests of the first read before those of the second
      if (issue_retest) begin
        if (retests_first_left != '0) begin
          retests_first_left <= retests_first_left - 1'b1;
        end else begin
          retests_second_left <= retests_second_left - 1'b1;
        end
      end

      // Wait after a read, but not between the reads of a double read
      if (read_issued) begin
        last_read_second <= second_pending;
        if (!code_double || second_pending) begin
          check_pending <= 1'b1;
        end
      end

      // Drop everything on stop
      if (state != STATE_IDLE && stop) begin
        check_pending <= 1'b0;
        retests_first_left <= '0;
        retests_second_left <= '0;
      end
    end
  end

  // Keep the read for its retests
  always_ff @(posedge clk) begin
    if (read_issued) begin
      retest_op <= access_op;
      retest_op.retest <= 1'b1;
      retest_op.first <= 1'b0;
      retest_op.advance <= 1'b0;
      retest_op.second <= 1'b0;
    end
  end

  // Operation register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_q <= '0;
    end else if (issue_retest) begin
      op_q <= retest_op;
      op_q.second <= (retests_first_left == '0);
      op_q.retest_last <= (retests_first_left != '0) ? (retests_first_left == RETEST_W'(1)) :
          (retests_second_left == RETEST_W'(1));
    end else if (issue_access) begin
      op_q <= access_op;
    end else begin
      op_q.valid <= 1'b0;
    end
  end

  assign slots.op[SLOT]   = op_q;
  assign slots.busy[SLOT] = busy_q;
  assign slots.done[SLOT] = done_q;

endmodule
