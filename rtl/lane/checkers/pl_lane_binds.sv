// Lane checker binds

bind pl_lane pl_lane_checker u_lane_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .init_done            (init_done),
    .arb_lane_valid       (arb_lane_valid),
    .lane_arb_pop         (lane_arb_pop),
    .lane_arb_credit_valid(lane_arb_credit_valid),
    .dropcopy_tready      (dropcopy_tready),
    .refprice_tready      (refprice_tready),
    .lane_egr_valid       (lane_egr_valid),
    .lane_rsp_valid       (lane_rsp_valid),
    .reg_lane_req_valid   (reg_lane_req_valid),
    .lane_reg_req_ready   (lane_reg_req_ready),
    .lane_reg_rsp_valid   (lane_reg_rsp_valid),
    .epoch                (epoch),
    .valid_s7             (valid_q[7]),
    .commit_s7_q          (commit_s7_q),
    .allocate_s7_q        (allocate_s7_q),
    .allocated_handle_s7  (allocated_s7_q.handle),
    .valid_s6             (valid_q[6]),
    .op_s6                (op_q[6]),
    .decide_trip_s6       (decide_trip_s6),
    .decide_commit_s6     (decide_commit_s6),
    .smp_update_s6        (lane_smp_update_s6),
    .entry_write_s7       (entry_write_s7),
    .entry_final_s7       (entry_final_s7)
);

bind pl_lane pl_axis_checker #(
    .DATA_W(pl_pkg::BEAT_W)
) u_dropcopy_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(dropcopy_tvalid),
    .tready(dropcopy_tready),
    .tdata (dropcopy_tdata),
    .tlast (dropcopy_tlast)
);

bind pl_lane pl_axis_checker #(
    .DATA_W(pl_pkg::BEAT_W)
) u_refprice_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(refprice_tvalid),
    .tready(refprice_tready),
    .tdata (refprice_tdata),
    .tlast (refprice_tlast)
);

bind pl_lane_sequencer pl_lane_sequencer_checker u_sequencer_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .init_done           (init_done),
    .dc_seq_valid_s0     (dc_seq_valid_s0),
    .pick_dropcopy       (pick_dropcopy),
    .pick_unwind         (pick_unwind),
    .pick_table          (pick_table),
    .pick_walk           (pick_walk),
    .pick_message        (pick_message),
    .bubble_q            (bubble_q),
    .seq_lane_valid_s0   (seq_lane_valid_s0),
    .seq_lane_op_s0      (seq_lane_op_s0),
    .lane_seq_busy_valid (lane_seq_busy_valid),
    .lane_seq_busy_handle(lane_seq_busy_handle),
    .dc_seq_ahead_valid  (dc_seq_ahead_valid),
    .dc_seq_ahead_handle (dc_seq_ahead_handle),
    .table_seq_valid     (table_seq_valid),
    .table_seq_command   (table_seq_command),
    .new_order_q         (new_order_q),
    .table_wait_q        (table_wait_q),
    .arb_lane_valid      (arb_lane_valid),
    .unwind_seq_valid    (unwind_seq_valid)
);

bind pl_lane pl_lane_walk_checker u_walk_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .kill_lane_walked     (kill_lane_walked),
    .valid_s7             (valid_q[7]),
    .op_s7                (op_q[7]),
    .commit_s7            (commit_s7_q),
    .before_s7            (before_s7_q),
    .lane_egr_valid       (lane_egr_valid),
    .lane_egr_entry       (lane_egr_entry),
    .lane_arb_gate_request(lane_arb_gate_request),
    .arb_lane_gate_grant  (arb_lane_gate_grant),
    .lane_kill_walk_done  (lane_kill_walk_done),
    .lane_kill_walk_sent  (lane_kill_walk_sent)
);

bind pl_order_table pl_order_table_checker #(
    .HANDLE_DEPTH(HANDLE_DEPTH)
) u_order_table_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .lane_ord_allocate_s6      (lane_ord_allocate_s6),
    .ord_lane_free_valid_s6    (ord_lane_free_valid_s6),
    .ord_lane_free_handle_s6   (ord_lane_free_handle_s6),
    .lane_ord_release_s6       (lane_ord_release_s6),
    .lane_ord_release_handle_s6(lane_ord_release_handle_s6),
    .fresh_q                   (fresh_q),
    .stored_q                  (stored_q),
    .prefetch_count_q          (prefetch_count_q),
    .inflight_q                (inflight_q),
    .push_q                    (push_q),
    .held                      (held_q)
);

bind pl_exposure pl_exposure_checker u_exposure_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_done_q       (init_done_q),
    .lane_exp_valid_s3 (lane_exp_valid_s3),
    .lane_exp_op_s3    (lane_exp_op_s3),
    .valid_s7_q        (valid_s7_q),
    .write_op_s7       (request_s7_q.op),
    .lane_exp_commit_s7(lane_exp_commit_s7)
);

bind pl_rate_limiter pl_rate_limiter_checker u_rate_limiter_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .lane_rate_consume_s6   (lane_rate_consume_s6),
    .lane_rate_port_s6      (lane_rate_port_s6),
    .lane_rate_account_s6   (lane_rate_account_s6),
    .rate_lane_port_token   (rate_lane_port_token),
    .rate_lane_account_token(rate_lane_account_token)
);
