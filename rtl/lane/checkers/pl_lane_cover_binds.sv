// Check lane cover point binds

bind pl_lane_core pl_lane_cover u_lane_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .valid_s6(valid_q[6]),
    .op_s6(op_q[6]),
    .decide_reason_s6(u_commit.decide_reason_s6),
    .decide_commit_s6(u_commit.decide_commit_s6),
    .decide_trip_s6(u_commit.decide_trip_s6),
    .ord_lane_free_valid_s6(ord_lane_free_valid_s6),
    .allocate_s7(u_commit.allocate_s7_q),
    .allocated_handle_s7(u_commit.allocated_s7_q.handle),
    .kill_lane_walked(kill_lane_walked),
    .exposure_slot_hit_d1(u_exposure.slot_hit_ahead_s6_q && u_exposure.commit_s7),
    .exposure_slot_hit_d2(u_exposure.slot_hit_s7_for_s5 && u_exposure.commit_s7),
    .exposure_slot_hit_d3(u_exposure.slot_hit_s7_for_s4 && u_exposure.commit_s7),
    .exposure_slot_hit_d4(u_exposure.slot_hit_s8_for_s4),
    .smp_update_s6(lane_smp_update_s6),
    .entry_before_s6(u_commit.result_s6_q.entry_before),
    .table_index_ok_s6(32'(op_q[6].payload.table_cmd.command.index) < HANDLE_DEPTH)
);

bind pl_lane pl_lane_pair_cover u_pair_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .smp_accounts           (cfg.smp_accounts),
    .seq_lane_valid_s0      (seq_lane_valid_s0),
    .seq_lane_op_s0         (seq_lane_op_s0),
    .arb_lane_valid         (arb_lane_valid),
    .arb_lane_msg           (arb_lane_msg),
    .lane_arb_pop           (lane_arb_pop),
    .wheel_lane_report_valid(wheel_lane_report_valid),
    .lane_wheel_report_take (lane_wheel_report_take)
);

bind pl_lane_core pl_lane_mem_cover u_mem_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid_s7       (valid_q[7]),
    .op_s7          (op_q[7]),
    .mem_event_valid(lane_mem_event_valid),
    .mem_event      (lane_mem_event),
    .entry_fixed_s6 (mem_lane_entry_fixed_s6),
    .entry_free_s6  (u_commit.result_s6_q.entry_before.state == ORDER_FREE),
    .inject         (lane_inject),
    .inject_done    (lane_inject_done)
);

bind pl_lane pl_lane_scrub_cover u_scrub_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_lane_valid_s0(seq_lane_valid_s0),
    .seq_lane_op_s0   (seq_lane_op_s0),
    .scrub_take       (u_sequencer.pick[u_sequencer.CAND_SCRUB+:NUM_LANES]),
    .scrub_urgent     (u_sequencer.scrub_urgent),
    .scrub_pass       (lane_mem_scrub_pass)
);
