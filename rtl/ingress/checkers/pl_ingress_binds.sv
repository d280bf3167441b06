// Ingress checker binds

bind pl_framer pl_axis_checker #(
    .DATA_W    (BEAT_W),
    .KNOWN_DATA(1'b1)
) u_ingress_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(ingress_tvalid),
    .tready(ingress_tready),
    .tdata (ingress_tdata),
    .tlast (ingress_tlast)
);

bind pl_framer pl_framer_checker u_framer_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .init_done                (init_done),
    .ingress_tready           (ingress_tready),
    .frm_rsp_valid            (frm_rsp_valid),
    .frm_rsp_ready            (frm_rsp_ready),
    .frm_rsp                  (frm_rsp),
    .rsp_frm_credit           (rsp_frm_credit),
    .frm_wdog_heartbeat       (frm_wdog_heartbeat),
    .frm_stats_accepted       (frm_stats_accepted),
    .frm_arb_order_valid      (frm_arb_order_valid),
    .frm_arb_order_next_valid (frm_arb_order_next_valid),
    .frm_arb_cancel_valid     (frm_arb_cancel_valid),
    .frm_arb_cancel_next_valid(frm_arb_cancel_next_valid),
    .arb_frm_order_pop        (arb_frm_order_pop),
    .arb_frm_cancel_pop       (arb_frm_cancel_pop),
    .push_order               (push_order),
    .push_cancel              (push_cancel),
    .take_credit              (take_credit),
    .credits_q                (credits_q)
);

bind pl_arbiter pl_arbiter_checker u_arbiter_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg_cancel_depth       (cfg.port_cancel_depth),
    .frm_arb_order_valid    (frm_arb_order_valid),
    .frm_arb_order_msg      (frm_arb_order_msg),
    .frm_arb_cancel_valid   (frm_arb_cancel_valid),
    .frm_arb_cancel_msg     (frm_arb_cancel_msg),
    .arb_frm_order_pop      (arb_frm_order_pop),
    .arb_frm_cancel_pop     (arb_frm_cancel_pop),
    .arb_lane_valid         (arb_lane_valid),
    .arb_lane_msg           (arb_lane_msg),
    .lane_arb_pop           (lane_arb_pop),
    .lane_arb_credit_valid  (lane_arb_credit_valid),
    .lane_arb_credit_session(lane_arb_credit_session),
    .egr_arb_credit_count   (egr_arb_credit_count),
    .arb_lane_gate_grant    (arb_lane_gate_grant),
    .credit_take            (credit_take),
    .credit_free            (credit_free),
    .grant_land             (grant_land),
    .merged_words           (merged_words),
    .request_words          (request_words),
    .order_head             (order_head),
    .cancel_head            (cancel_head),
    .credit_ready           (credit_ready),
    .bucket_available       (bucket_available),
    .bucket_debit           (bucket_debit),
    .bucket_refund          (bucket_refund),
    .bucket_tokens          (bucket_tokens),
    .admission_full         (admission_full),
    .admission_count        (admission_count)
);
