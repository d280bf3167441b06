// Check lane cover point binds

bind pl_lane pl_lane_cover u_lane_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .valid_s6(valid_q[6]),
    .op_s6(op_q[6]),
    .decide_reason_s6(decide_reason_s6),
    .decide_commit_s6(decide_commit_s6),
    .decide_trip_s6(decide_trip_s6),
    .ord_lane_free_valid_s6(ord_lane_free_valid_s6),
    .allocate_s7(allocate_s7_q),
    .allocated_handle_s7(allocated_s7_q.handle),
    .kill_lane_walked(kill_lane_walked),
    .wheel_lane_report_valid(wheel_lane_report_valid),
    .lane_wheel_report_take(lane_wheel_report_take),
    .exposure_slot_hit_d1(u_exposure.slot_hit_ahead_s6_q && u_exposure.commit_s7),
    .exposure_slot_hit_d2(u_exposure.slot_hit_s7_for_s5 && u_exposure.commit_s7),
    .exposure_slot_hit_d3(u_exposure.slot_hit_s7_for_s4 && u_exposure.commit_s7),
    .exposure_slot_hit_d4(u_exposure.slot_hit_s8_for_s4),
    .exposure_account_hit_d1(u_exposure.account_hit_ahead_s6_q && u_exposure.account_commit_s7 &&
        u_exposure.request_s7_q.slot != u_exposure.request_s6_q.slot),
    .exposure_account_hit_d2(u_exposure.account_hit_s7_for_s5 && u_exposure.account_commit_s7 &&
        u_exposure.request_s7_q.slot != u_exposure.request_s5_q.slot),
    .exposure_account_hit_d3(u_exposure.account_hit_s7_for_s4 && u_exposure.account_commit_s7 &&
        u_exposure.request_s7_q.slot != u_exposure.request_s4_q.slot),
    .exposure_account_hit_d4(u_exposure.account_hit_s7_for_s3 && u_exposure.account_commit_s7 &&
        u_exposure.request_s7_q.slot != u_exposure.lane_exp_slot_s3),
    .smp_update_s6(lane_smp_update_s6)
);
