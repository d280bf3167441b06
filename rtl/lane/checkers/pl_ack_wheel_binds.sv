// Ack-deadline wheel checker binds

bind pl_ack_wheel pl_ack_wheel_checker #(
    .HANDLE_ADDR_W (HANDLE_ADDR_W),
    .BUCKET_W      (BUCKET_W),
    .VALUE_W       (VALUE_W),
    .UNLINK_DEPTH  (UNLINK_DEPTH),
    .UNLINK_COUNT_W(UNLINK_COUNT_W)
) u_ack_wheel_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .off_q                   (off_q),
    .cfg_ack_timeout         (cfg_ack_timeout),
    .slot_capture            (slot_capture),
    .egr_wheel_start_handle  (egr_wheel_start_handle),
    .egr_wheel_start_cancel  (egr_wheel_start_cancel),
    .unlink_push             (unlink_push),
    .unlink_pop              (unlink_pop),
    .unlink_in               (unlink_in),
    .unlink_count_q          (unlink_count_q),
    .state_q                 (state_q),
    .op_timer_q              (op_timer_q),
    .op_bucket_q             (op_bucket_q),
    .removing                (removing),
    .prev_data               (prev_data),
    .next_data               (next_data),
    .head_data               (head_data),
    .head_valid_link         (head_valid_q[op_bucket_q]),
    .walk_bucket             (walk_bucket),
    .step_due                (step_due),
    .step_move               (step_move),
    .report_push             (report_push),
    .wheel_lane_report_valid (wheel_lane_report_valid),
    .wheel_lane_report_handle(wheel_lane_report_handle),
    .wheel_lane_report_cancel(wheel_lane_report_cancel),
    .lane_wheel_report_take  (lane_wheel_report_take)
);
