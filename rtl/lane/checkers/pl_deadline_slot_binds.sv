// Missed-deadline lane slot checker binds

bind pl_lane_sequencer pl_deadline_slot_checker u_deadline_slot_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (init_done),
    .pick_dropcopy  (pick_dropcopy),
    .pick_unwind    (pick_unwind),
    .pick_table     (pick_table),
    .pick_deadline  (pick_deadline),
    .pick_message   (pick_message),
    .wheel_seq_valid(wheel_seq_valid)
);
