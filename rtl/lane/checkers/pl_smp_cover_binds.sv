// Self-match cover point binds

bind pl_smp pl_smp_cover #(
    .SMP_LEVELS(SMP_LEVELS)
) u_smp_cover (
    .clk(clk),
    .rst_n(rst_n),
    .read_s1(lane_smp_read_s1),
    .valid(valid_q),
    .symbol_s2(lane_smp_symbol_s2),
    .symbol_s3(symbol_q[3]),
    .symbol_s4(symbol_q[4]),
    .symbol_s5(symbol_q[5]),
    .symbol_s6(symbol_q[6]),
    .symbol_s7(symbol_q[7]),
    .write_s7(write_s7),
    .update_s7(update_s7_q),
    .insert_found_s7({g_lane[1].u_update.insert_found, g_lane[0].u_update.insert_found}),
    .closed_s7({g_lane[1].u_update.closed, g_lane[0].u_update.closed}),
    .full_after_s7({
      result_s7[1].count[SMP_LEVELS-1] != '0, result_s7[0].count[SMP_LEVELS-1] != '0
    }),
    .check_s6(lane_smp_check_s6),
    .same_s7_s6(same_s7_s6_q),
    .cross_s6(smp_lane_cross_s6),
    .depth_s6(smp_lane_depth_s6),
    .view_counts_s7(lane_smp_view_counts_s7),
    .view_s7(smp_lane_view_s7)
);
