// Self-match checker binds

bind pl_smp pl_smp_checker #(
    .SMP_LEVELS(SMP_LEVELS),
    .COUNT_W   (pl_lane_pkg::SMP_COUNT_W)
) u_smp_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done_q     (init_done_q),
    .lane_smp_read_s1(lane_smp_read_s1),
    .valid_s6        (valid_q[6]),
    .buy_price_s6    (buy_s6_q.price),
    .buy_count_s6    (buy_s6_q.count),
    .sell_price_s6   (sell_s6_q.price),
    .sell_count_s6   (sell_s6_q.count),
    .write_s7        (write_s7),
    .update_s7       (update_s7_q),
    .own_price_s7    (own_s7_q.price),
    .own_count_s7    (own_s7_q.count),
    .result_price_s7 (result_s7.price),
    .result_count_s7 (result_s7.count)
);
