// Pair sequencer checker binds

bind pl_pair_sequencer pl_pair_sequencer_checker #(
    .SLOT_DEPTH  (SLOT_DEPTH),
    .HANDLE_DEPTH(HANDLE_DEPTH)
) u_sequencer_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .init_done             (init_done),
    .cfg_seq_smp_accounts  (cfg_seq_smp_accounts),
    .cfg_seq_scrub_interval(cfg_seq_scrub_interval),
    .lane_seq_fresh_count  (lane_seq_fresh_count),
    .dc_seq_valid_s0       (dc_seq_valid_s0),
    .dc_seq_record_s0      (dc_seq_record_s0),
    .dc_seq_ahead_valid    (dc_seq_ahead_valid),
    .dc_seq_ahead_handle   (dc_seq_ahead_handle),
    .unwind_seq_valid      (unwind_seq_valid),
    .seq_unwind_take       (seq_unwind_take),
    .table_seq_valid       (table_seq_valid),
    .table_seq_command     (table_seq_command),
    .seq_table_take        (seq_table_take),
    .walk_seq_valid        (walk_seq_valid),
    .seq_walk_take         (seq_walk_take),
    .wheel_seq_valid       (wheel_seq_valid),
    .wheel_seq_handle      (wheel_seq_handle),
    .seq_wheel_take        (seq_wheel_take),
    .arb_lane_valid        (arb_lane_valid),
    .lane_arb_pop          (lane_arb_pop),
    .lane_seq_busy_valid   (lane_seq_busy_valid),
    .lane_seq_busy_handle  (lane_seq_busy_handle),
    .seq_lane_valid_s0     (seq_lane_valid_s0),
    .seq_lane_op_s0        (seq_lane_op_s0),
    .scrub_offer           (scrub_offer),
    .scrub_urgent          (scrub_urgent),
    .scrub_index           (scrub_index)
);
