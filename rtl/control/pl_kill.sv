// Kill controller

module pl_kill
  import pl_pkg::*;
  import pl_control_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic           [            TOD_W-1:0]              tod,
    input  logic                                                init_done,
    input  pl_cfg_t                                             cfg,
    input  logic           [NUM_CONTROL_PORTS-1:0]              reg_kill_trip_valid,
    input  logic           [NUM_CONTROL_PORTS-1:0][SCOPE_W-1:0] reg_kill_trip_scope,
    input  logic           [NUM_CONTROL_PORTS-1:0]              reg_kill_key_valid,
    input  logic           [NUM_CONTROL_PORTS-1:0][       31:0] reg_kill_key,
    input  logic                                                reg_kill_arm_valid,
    input  logic           [          SCOPE_W-1:0]              reg_kill_arm_scope,
    input  logic           [     NUM_SESSIONS-1:0]              echo_kill_trip_valid,
    input  pl_trip_t       [     NUM_SESSIONS-1:0]              echo_kill_trip,
    input  logic           [     NUM_SESSIONS-1:0]              echo_kill_clear,
    input  logic           [        NUM_LANES-1:0]              lane_kill_trip_valid,
    input  pl_trip_t       [        NUM_LANES-1:0]              lane_kill_trip,
    input  logic                                                mem_kill_trip_valid,
    input  pl_trip_t                                            mem_kill_trip,
    input  logic                                                mem_kill_held,
    input  logic           [    NUM_WATCHDOGS-1:0]              wdog_kill_expire,
    input  logic           [    NUM_WATCHDOGS-1:0]              wdog_kill_clear,
    output pl_kill_state_t                                      kill_state,
    output logic           [       NUM_SCOPES-1:0][        1:0] kill_reg_scope_state,
    output logic           [          NONCE_W-1:0]              kill_reg_nonce,
    input  logic                                                reg_kill_ring_read,
    input  logic           [                  7:0]              reg_kill_ring_select,
    output pl_event_t                                           kill_reg_ring_record,
    output logic           [                 31:0]              kill_reg_ring_count,
    output logic           [                 31:0]              kill_reg_ring_lost,
    output logic                                                kill_reg_ring_overflow,
    input  logic           [           HANDLE_W:0]              lane_kill_handle_count,
    input  logic                                                egr_kill_unwind_idle,
    output logic                                                kill_lane_walk_valid,
    output logic           [         HANDLE_W-1:0]              kill_lane_walk_handle,
    input  logic                                                lane_kill_walk_ready,
    output logic           [       NUM_SCOPES-1:0]              kill_lane_walked,
    input  logic                                                lane_kill_walk_done,
    input  logic                                                lane_kill_walk_left,
    input  logic                                                lane_kill_walk_sent,
    input  logic           [        SESSION_W-1:0]              lane_kill_walk_session,
    input  logic           [     NUM_SESSIONS-1:0]              egr_kill_gate_done,
    output logic                                                kill_reg_walk_active,
    output logic           [     NUM_SESSIONS-1:0]              session_inhibit
);

  localparam int unsigned KEY_SCOPE_W = 8;
  localparam int unsigned KEY_SCOPE_LSB = 24;
  localparam int unsigned INHIBIT_SCOPES = NUM_SESSIONS + 1;
  localparam int unsigned INHIBIT_GLOBAL = NUM_SESSIONS;

  // Cause stage registers
  logic [NUM_CONTROL_PORTS-1:0] manual_valid_s1;
  logic [NUM_CONTROL_PORTS-1:0][SCOPE_W-1:0] manual_scope_s1;
  logic [NUM_CONTROL_PORTS-1:0] key_valid_s1;
  logic [NUM_CONTROL_PORTS-1:0][31:0] key_s1;
  logic arm_valid_s1;
  logic [SCOPE_W-1:0] arm_scope_s1;
  logic [NUM_SESSIONS-1:0] echo_valid_s1;
  pl_trip_t [NUM_SESSIONS-1:0] echo_trip_s1;
  logic [NUM_SESSIONS-1:0] echo_clear_s1;
  logic [NUM_LANES-1:0] lane_valid_s1;
  pl_trip_t [NUM_LANES-1:0] lane_trip_s1;
  logic mem_valid_s1;
  pl_trip_t mem_trip_s1;
  logic [NUM_WATCHDOGS-1:0] wdog_expire_s1;
  logic [NUM_WATCHDOGS-1:0] wdog_clear_s1;

  // Cause stage decode
  logic [NUM_CONTROL_PORTS-1:0] manual_applied_s1;
  logic [NUM_SESSIONS-1:0] echo_applied_s1;
  logic [NUM_LANES-1:0] lane_applied_s1;
  logic mem_applied_s1;
  logic [NUM_SCOPES-1:0] trip_hit_s1;
  logic trip_any_s1;
  logic [NUM_SCOPES-1:0] cause_clear_s1;
  logic [NUM_CONTROL_PORTS-1:0][KEY_SCOPE_W-1:0] key_scope_s1;
  logic [NUM_CONTROL_PORTS-1:0][NONCE_W-1:0] key_nonce_s1;
  logic reset_valid_s1;
  logic [SCOPE_W-1:0] reset_scope_s1;
  logic [NUM_SCOPES-1:0] reset_hit_s1;
  logic [NUM_SCOPES-1:0] arm_hit_s1;
  logic arm_applied_s1;
  logic [NONCE_W-1:0] nonce;
  logic [NUM_SCOPES-1:0] walk_scopes;

  // Scope latches, the registered kill state
  logic [NUM_SCOPES-1:0] tripped_q;
  logic [NUM_SCOPES-1:0] cancel_only_q;
  logic [NUM_SCOPES-1:0] tripped_next;
  logic [NUM_SCOPES-1:0] cancel_only_next;
  logic [NUM_SCOPES-1:0] scope_enable;
  logic [NUM_SESSIONS-1:0] session_inhibit_q;

  // Inhibit scopes: the four sessions, then global
  logic [INHIBIT_SCOPES-1:0] inhibit_trip;
  logic [INHIBIT_SCOPES-1:0] inhibit_tripped_q;
  logic [INHIBIT_SCOPES-1:0] inhibit_tripped_next;
  logic [INHIBIT_SCOPES-1:0] inhibit_trip_action;
  logic [INHIBIT_SCOPES-1:0] action_q;
  logic [INHIBIT_SCOPES-1:0][TIMEOUT_W-1:0] timeout_left_q;
  logic [INHIBIT_SCOPES-1:0] timeout_armed_q;
  logic [INHIBIT_SCOPES-1:0] walk_timed_out;
  logic [INHIBIT_SCOPES-1:0][NUM_SESSIONS-1:0] inhibit_next;
  logic [NUM_SESSIONS-1:0] walk_session_clear;

  // Register causes, keys and arms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      manual_valid_s1 <= '0;
      key_valid_s1    <= '0;
      arm_valid_s1    <= 1'b0;
      echo_valid_s1   <= '0;
      lane_valid_s1   <= '0;
      mem_valid_s1    <= 1'b0;
      wdog_expire_s1  <= '0;
      echo_clear_s1   <= '1;
      wdog_clear_s1   <= '1;
    end else begin
      manual_valid_s1 <= reg_kill_trip_valid;
      key_valid_s1    <= reg_kill_key_valid;
      arm_valid_s1    <= reg_kill_arm_valid;
      echo_valid_s1   <= echo_kill_trip_valid;
      lane_valid_s1   <= lane_kill_trip_valid;
      mem_valid_s1    <= mem_kill_trip_valid;
      wdog_expire_s1  <= wdog_kill_expire;
      echo_clear_s1   <= echo_kill_clear;
      wdog_clear_s1   <= wdog_kill_clear;
    end
  end

  for (genvar p = 0; p < NUM_CONTROL_PORTS; p++) begin : g_port_s1
    always_ff @(posedge clk) begin
      if (reg_kill_trip_valid[p]) begin
        manual_scope_s1[p] <= reg_kill_trip_scope[p];
      end
    end

    always_ff @(posedge clk) begin
      if (reg_kill_key_valid[p]) begin
        key_s1[p] <= reg_kill_key[p];
      end
    end
  end

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_echo_s1
    always_ff @(posedge clk) begin
      if (echo_kill_trip_valid[s]) begin
        echo_trip_s1[s] <= echo_kill_trip[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reg_kill_arm_valid) begin
      arm_scope_s1 <= reg_kill_arm_scope;
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_s1
    always_ff @(posedge clk) begin
      if (lane_kill_trip_valid[lane]) begin
        lane_trip_s1[lane] <= lane_kill_trip[lane];
      end
    end

    assign lane_applied_s1[lane] = lane_valid_s1[lane] &&
        lane_trip_s1[lane].scope < SCOPE_W'(NUM_SCOPES);
  end

  always_ff @(posedge clk) begin
    if (mem_kill_trip_valid) begin
      mem_trip_s1 <= mem_kill_trip;
    end
  end

  assign mem_applied_s1 = mem_valid_s1 && mem_trip_s1.scope < SCOPE_W'(NUM_SCOPES);

  // Drop requests naming no scope
  for (genvar p = 0; p < NUM_CONTROL_PORTS; p++) begin : g_manual_applied
    assign manual_applied_s1[p] = manual_valid_s1[p] && manual_scope_s1[p] < SCOPE_W'(NUM_SCOPES);
  end

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_echo_applied
    assign echo_applied_s1[s] = echo_valid_s1[s] && echo_trip_s1[s].scope < SCOPE_W'(NUM_SCOPES);
  end

  // Collect trips per scope
  always_comb begin
    trip_hit_s1 = '0;
    for (int unsigned p = 0; p < NUM_CONTROL_PORTS; p++) begin
      if (manual_applied_s1[p]) begin
        trip_hit_s1[manual_scope_s1[p]] = 1'b1;
      end
    end
    for (int unsigned w = 0; w < NUM_WATCHDOGS; w++) begin
      if (wdog_expire_s1[w]) begin
        trip_hit_s1[pl_wdog_scope(w)] = 1'b1;
      end
    end
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      if (echo_applied_s1[s]) begin
        trip_hit_s1[echo_trip_s1[s].scope] = 1'b1;
      end
    end
    if (mem_applied_s1) begin
      trip_hit_s1[mem_trip_s1.scope] = 1'b1;
    end
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_applied_s1[lane]) begin
        trip_hit_s1[lane_trip_s1[lane].scope] = 1'b1;
      end
    end
  end

  assign trip_any_s1 = |trip_hit_s1;

  // Clear a scope's cause once every source that can hold it is healthy. The memory error
  // record is already a register that rises with the trip at this stage, so it is not
  // registered again.
  always_comb begin
    cause_clear_s1 = '1;
    for (int unsigned w = 0; w < NUM_WATCHDOGS; w++) begin
      if (!wdog_clear_s1[w]) begin
        cause_clear_s1[pl_wdog_scope(w)] = 1'b0;
      end
    end
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      if (!echo_clear_s1[s]) begin
        cause_clear_s1[SCOPE_SESSION_BASE+s] = 1'b0;
      end
    end
    if (mem_kill_held) begin
      cause_clear_s1[SCOPE_GLOBAL] = 1'b0;
    end
  end

  // Decide two-key resets
  for (genvar p = 0; p < NUM_CONTROL_PORTS; p++) begin : g_key_fields
    assign key_scope_s1[p] = key_s1[p][KEY_SCOPE_LSB+:KEY_SCOPE_W];
    assign key_nonce_s1[p] = key_s1[p][NONCE_W-1:0];
  end

  pl_kill_reset u_reset (
      .clk              (clk),
      .rst_n            (rst_n),
      .reset_window     (cfg.reset_window),
      .key_valid        (key_valid_s1),
      .key_scope        (key_scope_s1),
      .key_nonce        (key_nonce_s1),
      .trip_any         (trip_any_s1),
      .scope_tripped    (tripped_q),
      .scope_cause_clear(cause_clear_s1),
      .scope_walked     (walk_scopes),
      .nonce            (nonce),
      .reset_valid      (reset_valid_s1),
      .reset_scope      (reset_scope_s1)
  );

  always_comb begin
    reset_hit_s1 = '0;
    if (reset_valid_s1) begin
      reset_hit_s1[reset_scope_s1] = 1'b1;
    end
  end

  // Re-arm a cancel-only scope unless it trips in the same cycle
  always_comb begin
    arm_hit_s1 = '0;
    if (arm_valid_s1 && arm_scope_s1 < SCOPE_W'(NUM_SCOPES)) begin
      arm_hit_s1[arm_scope_s1] = 1'b1;
    end
    arm_hit_s1 = arm_hit_s1 & cancel_only_q & ~trip_hit_s1;
  end

  assign arm_applied_s1 = |arm_hit_s1;

  // Update the scope latches
  assign tripped_next = trip_hit_s1 | (tripped_q & ~reset_hit_s1);
  assign cancel_only_next = ~trip_hit_s1 & ((cancel_only_q & ~arm_hit_s1) | reset_hit_s1);
  assign scope_enable = trip_hit_s1 | reset_hit_s1 | arm_hit_s1;

  for (genvar i = 0; i < NUM_SCOPES; i++) begin : g_scope
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tripped_q[i]     <= 1'b0;
        cancel_only_q[i] <= 1'b0;
      end else if (scope_enable[i]) begin
        tripped_q[i]     <= tripped_next[i];
        cancel_only_q[i] <= cancel_only_next[i];
      end
    end

    assign kill_reg_scope_state[i] = {cancel_only_q[i], tripped_q[i]};
  end

  // Drive the kill state straight from the latches
  assign kill_state.port_tripped = tripped_q[SCOPE_PORT_BASE+:NUM_PORTS];
  assign kill_state.account_tripped = tripped_q[SCOPE_ACCOUNT_BASE+:NUM_ACCOUNTS];
  assign kill_state.session_tripped = tripped_q[SCOPE_SESSION_BASE+:NUM_SESSIONS];
  assign kill_state.global_tripped = tripped_q[SCOPE_GLOBAL];
  assign kill_state.port_cancel_only = cancel_only_q[SCOPE_PORT_BASE+:NUM_PORTS];
  assign kill_state.account_cancel_only = cancel_only_q[SCOPE_ACCOUNT_BASE+:NUM_ACCOUNTS];
  assign kill_state.session_cancel_only = cancel_only_q[SCOPE_SESSION_BASE+:NUM_SESSIONS];
  assign kill_state.global_cancel_only = cancel_only_q[SCOPE_GLOBAL];

  // Walk the order table for cancel-on-kill scopes
  pl_kill_walk u_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .kill_action           (cfg.kill_action),
      .walk_timeout          (cfg.walk_timeout),
      .trip_hit              (trip_hit_s1),
      .lane_kill_handle_count(lane_kill_handle_count),
      .egr_kill_unwind_idle  (egr_kill_unwind_idle),
      .kill_lane_walk_valid  (kill_lane_walk_valid),
      .kill_lane_walk_handle (kill_lane_walk_handle),
      .lane_kill_walk_ready  (lane_kill_walk_ready),
      .kill_lane_walked      (kill_lane_walked),
      .lane_kill_walk_done   (lane_kill_walk_done),
      .lane_kill_walk_left   (lane_kill_walk_left),
      .lane_kill_walk_sent   (lane_kill_walk_sent),
      .lane_kill_walk_session(lane_kill_walk_session),
      .egr_kill_gate_done    (egr_kill_gate_done),
      .walk_active           (kill_reg_walk_active),
      .walk_scopes           (walk_scopes),
      .walk_session_clear    (walk_session_clear)
  );

  // Gather the session and global scopes that drive the inhibit outputs
  assign inhibit_trip = {trip_hit_s1[SCOPE_GLOBAL], trip_hit_s1[SCOPE_SESSION_BASE+:NUM_SESSIONS]};
  assign inhibit_tripped_q = {tripped_q[SCOPE_GLOBAL], tripped_q[SCOPE_SESSION_BASE+:NUM_SESSIONS]};
  assign inhibit_tripped_next = {
    tripped_next[SCOPE_GLOBAL], tripped_next[SCOPE_SESSION_BASE+:NUM_SESSIONS]
  };
  assign inhibit_trip_action = {
    cfg.kill_action[SCOPE_GLOBAL], cfg.kill_action[SCOPE_SESSION_BASE+:NUM_SESSIONS]
  };

  // Latch each scope's action and walk timeout at its trip
  for (genvar i = 0; i < INHIBIT_SCOPES; i++) begin : g_inhibit_scope
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        action_q[i] <= ACTION_INHIBIT;
      end else if (inhibit_trip[i]) begin
        action_q[i] <= inhibit_trip_action[i];
      end
    end

    // Count the timeout down from the trip, so a later write cannot drop a raised output
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timeout_left_q[i]  <= '0;
        timeout_armed_q[i] <= 1'b0;
      end else if (inhibit_trip[i]) begin
        timeout_left_q[i]  <= cfg.walk_timeout;
        timeout_armed_q[i] <= cfg.walk_timeout != '0;
      end else if (timeout_left_q[i] != '0) begin
        timeout_left_q[i] <= timeout_left_q[i] - 1'b1;
      end
    end

    assign walk_timed_out[i] = inhibit_tripped_q[i] && timeout_armed_q[i] &&
        timeout_left_q[i] == '0;
  end

  // Each output follows its scope's conditions while the scope is TRIPPED. A join makes the
  // session's walk incomplete and drops a completed walk's output, so the joining scope's
  // gate cancels are not held at the encoder.
  for (genvar i = 0; i < INHIBIT_SCOPES; i++) begin : g_condition
    for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
      if (i == INHIBIT_GLOBAL || i == s) begin : g_applies
        logic raise;

        assign raise = (inhibit_trip[i] && inhibit_trip_action[i] == ACTION_INHIBIT) ||
            (inhibit_tripped_q[i] && (action_q[i] == ACTION_INHIBIT || walk_session_clear[s] ||
            walk_timed_out[i]));
        assign inhibit_next[i][s] = inhibit_tripped_next[i] && raise;
      end else begin : g_other
        assign inhibit_next[i][s] = 1'b0;
      end
    end
  end

  // Drive the inhibit from the conditions, and hold it high through reset and init
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_inhibit_q <= '1;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        session_inhibit_q[s] <= !init_done || inhibit_next[s][s] || inhibit_next[INHIBIT_GLOBAL][s];
      end
    end
  end

  assign session_inhibit = session_inhibit_q;
  assign kill_reg_nonce  = nonce;

  // Record events in the ring
  pl_kill_ring u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .tod          (tod),
      .manual_valid (manual_applied_s1),
      .manual_scope (manual_scope_s1),
      .wdog_valid   (wdog_expire_s1),
      .echo_valid   (echo_applied_s1),
      .echo_trip    (echo_trip_s1),
      .mem_valid    (mem_applied_s1),
      .mem_trip     (mem_trip_s1),
      .lane_valid   (lane_applied_s1),
      .lane_trip    (lane_trip_s1),
      .reset_valid  (reset_valid_s1),
      .reset_scope  (reset_scope_s1),
      .reset_nonce  (nonce),
      .arm_valid    (arm_applied_s1),
      .arm_scope    (arm_scope_s1),
      .ring_read    (reg_kill_ring_read),
      .ring_select  (reg_kill_ring_select),
      .ring_record  (kill_reg_ring_record),
      .ring_count   (kill_reg_ring_count),
      .ring_lost    (kill_reg_ring_lost),
      .ring_overflow(kill_reg_ring_overflow)
  );

endmodule
