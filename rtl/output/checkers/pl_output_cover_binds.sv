// Echo comparator cover point binds

bind pl_echo_session pl_output_cover #(
    .COUNT_W(COUNT_W)
) u_output_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .echo_done   (echo_done),
    .draining    (state_q == STATE_DRAIN),
    .push        (push),
    .pop_one     (pop_one),
    .pop_two     (pop_two),
    .flush       (flush),
    .head_expired(head_expired),
    .trip_now    (trip_now),
    .trip_cause  (trip_cause),
    .count       (count_q),
    .hold        (hold)
);

bind pl_egress_session pl_egress_cover #(
    .DEPTH  (DEPTH),
    .INDEX_W(INDEX_W)
) u_egress_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .write_valid      (write_valid),
    .write_dead       (write_dead),
    .valid            (valid_q),
    .dead             (dead_q),
    .rsp_pending      (rsp_pending_q),
    .unwind_pending   (unwind_pending_q),
    .read_index       (read_index_q),
    .killed_queue_full(killed_queue_full)
);
