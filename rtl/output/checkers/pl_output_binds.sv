// Output area checker binds

bind pl_egress pl_egress_checker #(
    .DEPTH(pl_pkg::EGRESS_FIFO_DEPTH)
) u_egress_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lane_egr_valid       (lane_egr_valid),
    .lane_egr_entry       (lane_egr_entry),
    .egress_tvalid        (egress_tvalid),
    .egress_tready        (egress_tready),
    .egress_tdata         (egress_tdata),
    .egress_tlast         (egress_tlast),
    .egr_arb_credit_count (egr_arb_credit_count),
    .egr_lane_unwind_valid(egr_lane_unwind_valid),
    .egr_lane_unwind      (egr_lane_unwind),
    .lane_egr_unwind_ready(lane_egr_unwind_ready),
    .egr_rsp_valid        (egr_rsp_valid),
    .egr_rsp_ready        (egr_rsp_ready),
    .egr_rsp              (egr_rsp),
    .session_write        (session_write),
    .session_dead         (session_dead),
    .session_release      (session_release),
    .write_dead           (write_dead)
);

bind pl_response pl_response_mux_checker u_response_mux_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .lane_rsp_valid(lane_rsp_valid),
    .lane_rsp      (lane_rsp),
    .lane_select   (lane_select),
    .lane_port_rsp (lane_port_rsp)
);

bind pl_egress_session pl_egress_session_checker #(
    .DEPTH  (DEPTH),
    .INDEX_W(INDEX_W)
) u_session_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .kill_state  (kill_state),
    .write_valid (write_valid),
    .write_dead  (write_dead),
    .write_index (write_index_q),
    .read_index  (read_index_q),
    .rsp_index   (rsp_index),
    .unwind_index(unwind_index),
    .valid       (valid_q),
    .dead        (dead_q),
    .rsp_pending (rsp_pending_q),
    .unwind_pending(unwind_pending_q),
    .head_gate   (head.gate),
    .head_msg    (head.msg),
    .head_start  (head_start),
    .beat_load   (beat_load),
    .head_started(head_started),
    .ack_push    (ack_push),
    .killed_push (killed_push),
    .unwind_valid(unwind_valid),
    .unwind_ready(unwind_ready),
    .pop         (pop),
    .hold        (hold)
);

bind pl_response_port pl_response_checker #(
    .NUM_SOURCES(NUM_SOURCES)
) u_response_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .lane_valid     (lane_valid),
    .source_valid   (source_valid),
    .source_ready   (source_ready),
    .source_rsp     (source_rsp),
    .credit         (credit),
    .response_tvalid(response_tvalid),
    .response_tready(response_tready),
    .response_tdata (response_tdata),
    .response_tlast (response_tlast),
    .push           (push),
    .queue_full     (u_queue.full)
);

bind pl_echo_session pl_echo_checker #(
    .SESSION(SESSION),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_echo_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .egress_tvalid(egress_tvalid),
    .egress_tready(egress_tready),
    .egress_tlast (egress_tlast),
    .echo_tvalid  (echo_tvalid),
    .echo_tdata   (echo_tdata),
    .echo_tlast   (echo_tlast),
    .push         (push),
    .pop_one      (pop_one),
    .pop_two      (pop_two),
    .flush        (flush),
    .count        (count_q),
    .draining     (state_q == STATE_DRAIN),
    .hold         (hold),
    .trip_valid   (trip_valid),
    .trip         (trip),
    .cause_clear  (cause_clear)
);
