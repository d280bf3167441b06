// Control area checker binds

bind pl_kill pl_kill_checker u_kill_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .init_done           (init_done),
    .trip_hit_s1         (trip_hit_s1),
    .reset_hit_s1        (reset_hit_s1),
    .arm_hit_s1          (arm_hit_s1),
    .tripped_q           (tripped_q),
    .cancel_only_q       (cancel_only_q),
    .kill_state          (kill_state),
    .kill_reg_scope_state(kill_reg_scope_state),
    .reg_kill_trip_valid (reg_kill_trip_valid),
    .reg_kill_trip_scope (reg_kill_trip_scope),
    .echo_kill_trip_valid(echo_kill_trip_valid),
    .echo_kill_trip      (echo_kill_trip),
    .echo_kill_clear     (echo_kill_clear),
    .lane_kill_trip_valid(lane_kill_trip_valid),
    .lane_kill_trip      (lane_kill_trip),
    .wdog_kill_expire    (wdog_kill_expire),
    .action_q            (action_q),
    .session_inhibit     (session_inhibit)
);

bind pl_kill_reset pl_kill_reset_checker u_reset_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .reset_window     (reset_window),
    .key_valid        (key_valid),
    .key_scope        (key_scope),
    .key_nonce        (key_nonce),
    .trip_any         (trip_any),
    .scope_tripped    (scope_tripped),
    .scope_cause_clear(scope_cause_clear),
    .nonce            (nonce),
    .reset_valid      (reset_valid),
    .reset_scope      (reset_scope)
);

bind pl_kill_ring pl_kill_ring_checker u_ring_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .batch_push    (batch_push),
    .batch_pop     (batch_pop),
    .batch_full    (batch_full),
    .batch_empty   (batch_empty),
    .batch_valid_in(batch_in.valid),
    .record_valid_q(record_valid_q),
    .ram_write     (ram_write),
    .ring_read     (ring_read),
    .count_q       (count_q)
);

bind pl_regfile pl_regfile_checker u_regfile_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .desk_awvalid      (desk_awvalid),
    .desk_awready      (desk_awready),
    .desk_awaddr       (desk_awaddr),
    .desk_awprot       (desk_awprot),
    .desk_wvalid       (desk_wvalid),
    .desk_wready       (desk_wready),
    .desk_wdata        (desk_wdata),
    .desk_wstrb        (desk_wstrb),
    .desk_bvalid       (desk_bvalid),
    .desk_bready       (desk_bready),
    .desk_bresp        (desk_bresp),
    .desk_arvalid      (desk_arvalid),
    .desk_arready      (desk_arready),
    .desk_araddr       (desk_araddr),
    .desk_arprot       (desk_arprot),
    .desk_rvalid       (desk_rvalid),
    .desk_rready       (desk_rready),
    .desk_rdata        (desk_rdata),
    .desk_rresp        (desk_rresp),
    .safety_awvalid    (safety_awvalid),
    .safety_awready    (safety_awready),
    .safety_awaddr     (safety_awaddr),
    .safety_awprot     (safety_awprot),
    .safety_wvalid     (safety_wvalid),
    .safety_wready     (safety_wready),
    .safety_wdata      (safety_wdata),
    .safety_wstrb      (safety_wstrb),
    .safety_bvalid     (safety_bvalid),
    .safety_bready     (safety_bready),
    .safety_bresp      (safety_bresp),
    .safety_arvalid    (safety_arvalid),
    .safety_arready    (safety_arready),
    .safety_araddr     (safety_araddr),
    .safety_arprot     (safety_arprot),
    .safety_rvalid     (safety_rvalid),
    .safety_rready     (safety_rready),
    .safety_rdata      (safety_rdata),
    .safety_rresp      (safety_rresp),
    .reg_lane_req_valid(reg_lane_req_valid),
    .reg_lane_req      (reg_lane_req),
    .lane_reg_req_ready(lane_reg_req_ready),
    .lane_reg_rsp_valid(lane_reg_rsp_valid),
    .lane_reg_rsp      (lane_reg_rsp)
);

bind pl_watchdog pl_watchdog_checker u_watchdog_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg             (cfg),
    .wdog_heartbeat  (wdog_heartbeat),
    .wdog_kill_expire(wdog_kill_expire),
    .wdog_kill_clear (wdog_kill_clear)
);

bind pl_kill_walk pl_kill_walk_checker u_walk_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .state_q             (state_q),
    .walked_q            (walked_q),
    .lane_walked_q       (lane_walked_q),
    .outstanding_q       (outstanding_q),
    .count_q             (count_q),
    .position_q          (position_q),
    .pending_q           (pending_q),
    .kill_lane_walk_valid(kill_lane_walk_valid),
    .lane_kill_walk_ready(lane_kill_walk_ready),
    .lane_kill_walk_done (lane_kill_walk_done),
    .egr_kill_gate_done  (egr_kill_gate_done),
    .finish              (finish)
);
