// Lane checker binds

bind pl_lane pl_lane_checker u_lane_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .init_done              (init_done),
    .arb_lane_valid         (arb_lane_valid),
    .lane_arb_pop           (lane_arb_pop),
    .lane_arb_credit_valid  (lane_arb_credit_valid),
    .lane_arb_credit_session(lane_arb_credit_session),
    .dropcopy_tready        (dropcopy_tready),
    .refprice_tready        (refprice_tready),
    .lane_egr_valid         (lane_egr_valid),
    .lane_egr_entry         (lane_egr_entry),
    .lane_rsp_valid         (lane_rsp_valid),
    .lane_rsp               (lane_rsp),
    .reg_lane_req_valid     (reg_lane_req_valid),
    .lane_reg_req_ready     (lane_reg_req_ready),
    .lane_reg_rsp_valid     (lane_reg_rsp_valid),
    .core_reg_rsp_valid     (core_reg_rsp_valid),
    .lane_arb_gate_request  (lane_arb_gate_request),
    .arb_lane_gate_grant    (arb_lane_gate_grant),
    .core_walk_done         (core_walk_done),
    .seq_lane_valid_s0      (seq_lane_valid_s0),
    .seq_lane_op_s0         (seq_lane_op_s0),
    .lane_stats_operation   (lane_stats_operation),
    .lane_stats_paired      (lane_stats_paired),
    .epoch                  (cfg.epoch)
);

bind pl_lane pl_lane_pair_checker u_pair_checker (
    .clk(clk),
    .rst_n(rst_n),
    .consume_s6(lane_shared_consume_s6),
    .consume_port_s6(lane_shared_port_s6),
    .consume_account_s6(lane_shared_rate_account_s6),
    .allocate_s6({g_lane[1].u_core.decide_allocate_s6, g_lane[0].u_core.decide_allocate_s6}),
    .allocate_port_s6({
      g_lane[1].u_core.op_q[6].payload.msg.port, g_lane[0].u_core.op_q[6].payload.msg.port
    }),
    .release_s6({g_lane[1].u_core.decide_release_s6, g_lane[0].u_core.decide_release_s6}),
    .release_port_s6({g_lane[1].u_core.release_port_s6, g_lane[0].u_core.release_port_s6}),
    .ladder_change_s6({
      g_lane[1].u_core.u_commit.decide_commit_s6 &&
                         (g_lane[1].u_core.lane_smp_update_s6.insert ||
                         g_lane[1].u_core.lane_smp_update_s6.remove_price ||
                         g_lane[1].u_core.lane_smp_update_s6.remove_new_price),
      g_lane[0].u_core.u_commit.decide_commit_s6 &&
                         (g_lane[0].u_core.lane_smp_update_s6.insert ||
                         g_lane[0].u_core.lane_smp_update_s6.remove_price ||
                         g_lane[0].u_core.lane_smp_update_s6.remove_new_price)
    }),
    .ladder_symbol_s6({
      (g_lane[1].u_core.op_q[6].source == pl_lane_pkg::SRC_MESSAGE) ?
                         g_lane[1].u_core.op_q[6].payload.msg.symbol :
                         g_lane[1].u_core.u_commit.result_s6_q.entry_before.symbol,
      (g_lane[0].u_core.op_q[6].source == pl_lane_pkg::SRC_MESSAGE) ?
                         g_lane[0].u_core.op_q[6].payload.msg.symbol :
                         g_lane[0].u_core.u_commit.result_s6_q.entry_before.symbol
    }),
    .slot_write_s7({g_lane[1].u_core.u_exposure.commit_s7, g_lane[0].u_core.u_exposure.commit_s7}),
    .slot_s7({
      g_lane[1].u_core.u_exposure.request_s7_q.slot, g_lane[0].u_core.u_exposure.request_s7_q.slot
    }),
    .account_write_s7({
      g_lane[1].u_core.u_exposure.commit_s7 &&
                         g_lane[1].u_core.u_exposure.request_s7_q.op inside
                         {pl_lane_pkg::EXP_CHECK, pl_lane_pkg::EXP_APPLY},
      g_lane[0].u_core.u_exposure.commit_s7 &&
                         g_lane[0].u_core.u_exposure.request_s7_q.op inside
                         {pl_lane_pkg::EXP_CHECK, pl_lane_pkg::EXP_APPLY}
    }),
    .account_s7({
      g_lane[1].u_core.u_exposure.request_s7_q.account,
      g_lane[0].u_core.u_exposure.request_s7_q.account
    }),
    .entry_write_s7({g_lane[1].u_core.entry_write_s7, g_lane[0].u_core.entry_write_s7}),
    .entry_handle_s7({g_lane[1].u_core.entry_handle_s7, g_lane[0].u_core.entry_handle_s7}),
    .egress_valid(lane_egr_valid),
    .egress_session({lane_egr_entry[1].msg.session, lane_egr_entry[0].msg.session}),
    .credit_valid(lane_arb_credit_valid),
    .credit_session(lane_arb_credit_session),
    .response_valid(lane_rsp_valid),
    .response_port({lane_rsp[1].port, lane_rsp[0].port})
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

bind pl_lane_core pl_lane_core_checker #(
    .LANE(LANE)
) u_core_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .valid_s1                (valid_q[1]),
    .op_s1                   (op_q[1]),
    .valid_s7                (valid_q[7]),
    .commit_s7_q             (commit_s7_q),
    .allocate_s7_q           (u_commit.allocate_s7_q),
    .allocated_handle_s7     (u_commit.allocated_s7_q.handle),
    .valid_s6                (valid_q[6]),
    .op_s6                   (op_q[6]),
    .decide_trip_s6          (u_commit.decide_trip_s6),
    .decide_commit_s6        (u_commit.decide_commit_s6),
    .decide_reason_s6        (u_commit.decide_reason_s6),
    .smp_update_s6           (lane_smp_update_s6),
    .entry_write_s7          (entry_write_s7),
    .entry_handle_s7         (entry_handle_s7),
    .entry_final_s7          (entry_final_s7),
    .lane_wheel_unlink_valid (lane_wheel_unlink_valid),
    .lane_wheel_unlink_handle(lane_wheel_unlink_handle),
    .entry_status_s6         (mem_lane_status_s6),
    .repair_s7               (u_commit.repair_s7_q),
    .entry_before_s7         (u_commit.before_s7_q),
    .op_s7                   (op_q[7]),
    .record_write_s6         (commit_record_write_s6)
);

bind pl_lane_core pl_lane_walk_checker u_walk_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .kill_lane_walked     (kill_lane_walked),
    .valid_s7             (valid_q[7]),
    .op_s7                (op_q[7]),
    .commit_s7            (commit_s7_q),
    .before_s7            (u_commit.before_s7_q),
    .lane_egr_valid       (lane_egr_valid),
    .lane_egr_entry       (lane_egr_entry),
    .lane_arb_gate_request(lane_arb_gate_request),
    .arb_lane_gate_grant  (arb_lane_gate_grant & lane_arb_gate_request),
    .lane_kill_walk_done  (lane_kill_walk_done),
    .lane_kill_walk_sent  (lane_kill_walk_sent)
);

bind pl_order_table pl_order_table_checker #(
    .LANE        (LANE),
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
    .held                      (held_q),
    .lowering                  (lower_valid_q),
    .lane_ord_drop_s6          (lane_ord_drop_s6),
    .entry_write_s7            (lane_ord_write_s7),
    .entry_code_s7             (u_entry_ram.write_code_s7),
    .entry_flip_s7             (u_entry_ram.flip_s7),
    .free_code_s7              ({push_check, push_data_q} ^ push_flip),
    .free_flip_s7              (push_flip)
);

bind pl_exposure pl_exposure_checker u_exposure_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_done_q       (init_done_q),
    .lane_exp_valid_s3 (lane_exp_valid_s3),
    .lane_exp_op_s3    (lane_exp_op_s3),
    .valid_s7_q        (valid_s7_q),
    .write_op_s7       (request_s7_q.op),
    .uncorrectable_s7  (uncorrectable_s7_q),
    .lane_exp_commit_s7(lane_exp_commit_s7)
);

bind pl_exposure pl_exposure_ecc_checker #(
    .DEPTH(LANE_SLOTS)
) u_exposure_ecc_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_done_q        (init_done_q),
    .ram_write_enable   (ram_write_enable),
    .ram_write_addr     (ram_write_addr),
    .ram_write_word     (u_slot_ram.write_word),
    .ram_write_data     (ram_write_data),
    .inject_done        (exp_lane_inject_done),
    .write_corrected    (ram_write_corrected),
    .write_uncorrectable(ram_write_uncorrectable),
    .valid_s6_q         (valid_s6_q),
    .repair_s6          (request_s6_q.repair),
    .addr_s6            (request_s6_q.slot[SLOT_ADDR_W:1]),
    .slot_base_s6       (slot_base_s6),
    .corrected_s6       (exp_lane_corrected_s6),
    .uncorrectable_s6   (exp_lane_uncorrectable_s6),
    .syndrome_s6        (exp_lane_syndrome_s6),
    .valid_s7_q         (valid_s7_q),
    .repair_s7          (request_s7_q.repair),
    .uncorrectable_s7   (uncorrectable_s7_q)
);

bind pl_static_check pl_static_check_checker u_static_check_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .valid_s2             (lane_static_valid_s2),
    .price_s2             (lane_static_price_s2),
    .qty_s2               (lane_static_qty_s2),
    .valid_s3             (valid_q[3]),
    .notional_partial_s3_q(notional_partial_s3_q),
    .notional_s3          (notional_s3)
);
