// Self-match checker binds

bind pl_smp pl_smp_checker #(
    .SMP_LEVELS(SMP_LEVELS),
    .COUNT_W   (pl_lane_pkg::SMP_COUNT_W)
) u_smp_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_done_q       (init_done_q),
    .lane_smp_read_s1  (lane_smp_read_s1),
    .lane_smp_symbol_s2(lane_smp_symbol_s2),
    .valid             (valid_q),
    .symbol_s7         (symbol_q[7]),
    .lane_smp_check_s6 (lane_smp_check_s6),
    .lane_smp_update_s6(lane_smp_update_s6),
    .lane_smp_commit_s7(lane_smp_commit_s7),
    .same_s7_s6        (same_s7_s6_q),
    .same_s7_s5        (same_s7_s5_q),
    .same_s8_s5        (same_s8_s5_q),
    .buy_s6            (buy_s6_q),
    .sell_s6           (sell_s6_q),
    .write_s7          (write_s7),
    .update_s7         (update_s7_q),
    .own_s7            (own_s7_q),
    .result_s7         (result_s7)
);
