// Cover point binds

bind rl_seq tb_cover_seq u_cover_seq (
    .clk           (clk),
    .rst_n         (rst_n),
    .issue_access  (issue_access),
    .code          (code),
    .second_pending(second_pending),
    .step_is_last  (step_is_last),
    .step          (step),
    .down          (plan.down),
    .background    (plan.background.kind),
    .pause_begin   (pause_begin),
    .element_enter (enter && !at_program_end && state != STATE_IDLE),
    .element_order (fetched_element.order),
    .element_scheme(fetched_element.scheme)
);

bind rl_sched_lane tb_cover_lane u_cover_lane (
    .clk     (clk),
    .rst_n   (rst_n),
    .assigned(assigned),
    .op_valid(op.valid),
    .in_depth(in_depth),
    .in_width(in_width)
);

bind rl_sched_admit tb_cover_admit #(
    .NUM_SLOT(NUM_SLOT)
) u_cover_admit (
    .clk          (clk),
    .rst_n        (rst_n),
    .pending      (pending),
    .fit          (fit_q),
    .stale        (stale_q),
    .tokens_in_use(tokens_in_use),
    .admit_valid  (admit_valid),
    .admit_slot   (admit_slot),
    .slot_free    (slot_free)
);

bind rl_ora_log tb_cover_log u_cover_log (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_ready       (in_ready),
    .in_class       (in_record.retest_class),
    .search_valid   (search_valid),
    .search_forward (search_forward),
    .do_merge       (do_merge),
    .merge_saturated(merge_saturated),
    .head_merge     (head_merge),
    .head_take      (head_take),
    .do_drop        (do_drop),
    .hold_condition (hold_condition),
    .log_hold       (log_hold),
    .clear          (clear),
    .log_not_empty  (count != '0)
);

bind rl_access tb_cover_status u_cover_status (
    .clk        (clk),
    .rst_n      (rst_n),
    .post       (u_cmd_exec.post),
    .post_status(u_cmd_exec.post_record.status),
    .post_source(u_cmd_exec.post_record.source),
    .reject     (u_regfile.reject),
    .reject_code(u_regfile.reject_code),
    .from_tap   (u_regfile.request_source == rl_pkg::SRC_TAP)
);

bind rl_top tb_cover_reset u_cover_reset (
    .clk          (clk),
    .rst_n        (rst_n),
    .core_rst_n   (core_rst_n),
    .busy         (busy),
    .psel         (psel),
    .pready       (pready),
    .trst_n       (trst_n),
    .tap_request  (u_access.tap_request),
    .tap_cancel   (u_access.tap_cancel),
    .fuse_req     (fuse_req),
    .repair_busy  (repair_busy),
    .soft_reset   (soft_reset),
    .log_not_empty(log_bus.count != '0),
    .rec_valid    (rec_valid)
);
