// Top-level cover points

module pl_top_cover
  import pl_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n_sync,
    input pl_cfg_t                                   cfg,
    input logic             [   NUM_PORTS-1:0]       response_tvalid,
    input logic             [   NUM_PORTS-1:0]       response_tready,
    input logic             [   NUM_PORTS-1:0][63:0] response_tdata,
    input logic             [   NUM_PORTS-1:0]       response_tlast,
    input logic             [NUM_SESSIONS-1:0]       egress_tvalid,
    input logic             [NUM_SESSIONS-1:0]       egress_tready,
    input logic             [NUM_SESSIONS-1:0][63:0] egress_tdata,
    input logic             [NUM_SESSIONS-1:0]       egress_tlast,
    input logic             [NUM_SESSIONS-1:0]       echo_tvalid,
    input logic             [NUM_SESSIONS-1:0]       echo_tready,
    input logic             [NUM_SESSIONS-1:0]       echo_tlast,
    input logic                                      dropcopy_tvalid,
    input logic                                      dropcopy_tready,
    input logic             [            63:0]       dropcopy_tdata,
    input logic                                      dropcopy_tlast,
    input logic             [             1:0]       reg_kill_trip_valid,
    input logic             [             1:0][SCOPE_W-1:0] reg_kill_trip_scope,
    input logic             [NUM_WATCHDOGS-1:0]      wdog_kill_expire,
    input logic             [NUM_SESSIONS-1:0]       echo_kill_trip_valid,
    input pl_trip_t         [NUM_SESSIONS-1:0]       echo_kill_trip,
    input logic             [   NUM_LANES-1:0]       lane_kill_trip_valid,
    input pl_trip_t         [   NUM_LANES-1:0]       lane_kill_trip,
    input logic             [   NUM_LANES-1:0]       lane_egr_valid,
    input logic             [   NUM_LANES-1:0]       lane_rsp_valid,
    input logic             [   NUM_LANES-1:0]       lane_arb_credit_valid,
    input logic             [   NUM_LANES-1:0]       wheel_lane_report_valid,
    input logic             [   NUM_LANES-1:0]       lane_wheel_report_take,
    input logic             [   NUM_LANES-1:0]       lane_stats_operation,
    input logic                                      lane_stats_paired,
    input logic             [NUM_SESSIONS-1:0]       egr_rsp_valid,
    input logic             [NUM_SESSIONS-1:0]       egr_rsp_ready,
    input pl_rsp_req_t      [NUM_SESSIONS-1:0]       egr_rsp,
    input logic             [NUM_SESSIONS-1:0]       egress_session_dead,
    input logic                                      kill_reg_walk_active,
    input logic                                      lane_kill_walk_done,
    input logic                                      lane_kill_walk_left,
    input logic                                      lane_kill_walk_sent,
    input logic             [NUM_SESSIONS-1:0]       lane_arb_gate_request,
    input logic             [NUM_SESSIONS-1:0]       arb_lane_gate_grant
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned REASONS = 1 << REASON_W;
  localparam int unsigned CAUSES = 1 << CAUSE_W;

  typedef struct packed {
    logic [GEN_W-1:0]     generation;
    logic [SESSION_W-1:0] session;
    logic [COUNT_W-1:0]   push_count;
  } sent_order_t;

  // ---------------------------------------------------------------------------
  // Reject reasons on the response ports
  // ---------------------------------------------------------------------------

  logic [NUM_PORTS-1:0] response_later_beat_q;
  logic [  REASONS-1:0] reject_seen;
  logic                 egress_killed_seen;

  // Track the first beat of each response
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      response_later_beat_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (response_tvalid[port] && response_tready[port]) begin
          response_later_beat_q[port] <= !response_tlast[port];
        end
      end
    end
  end

  // Decode rejects as they leave
  always_comb begin
    reject_seen = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (response_tvalid[port] && response_tready[port] && !response_later_beat_q[port] &&
          response_tdata[port][3:0] == RSP_REJECT) begin
        reject_seen[response_tdata[port][15:8]] = 1'b1;
      end
    end
  end

  always_comb begin
    egress_killed_seen = 1'b0;
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      if (egr_rsp_valid[session] && egr_rsp_ready[session] &&
          egr_rsp[session].rsp.kind == RSP_REJECT && egr_rsp[session].rsp.reason == RSN_KILLED) begin
        egress_killed_seen = 1'b1;
      end
    end
  end

  cover_reject_bad_type: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_BAD_TYPE]);
  cover_reject_bad_length: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_BAD_LENGTH]);
  cover_reject_seq_duplicate: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_SEQ_DUPLICATE]);
  cover_reject_seq_gap: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_SEQ_GAP]);
  cover_reject_bad_reserved: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_BAD_RESERVED]);
  cover_reject_bad_session: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_BAD_SESSION]);
  cover_reject_bad_account: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_BAD_ACCOUNT]);
  cover_reject_bad_slot: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_BAD_SLOT]);
  cover_reject_bad_symbol: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_BAD_SYMBOL]);
  cover_reject_zero_qty: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_ZERO_QTY]);
  cover_reject_killed: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_KILLED]);
  cover_reject_session_mode: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_SESSION_MODE]);
  cover_reject_slot_owner: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_SLOT_OWNER]);
  cover_reject_restricted: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_RESTRICTED]);
  cover_reject_no_price: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_NO_PRICE]);
  cover_reject_collar: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_COLLAR]);
  cover_reject_max_qty: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_MAX_QTY]);
  cover_reject_max_notional: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_MAX_NOTIONAL]);
  cover_reject_unknown_order: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_UNKNOWN_ORDER]);
  cover_reject_not_owner: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_NOT_OWNER]);
  cover_reject_order_mismatch: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_ORDER_MISMATCH]);
  cover_reject_order_state: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_ORDER_STATE]);
  cover_reject_below_filled: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_BELOW_FILLED]);
  cover_reject_slot_limit: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_SLOT_LIMIT]);
  cover_reject_account_limit: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_ACCOUNT_LIMIT]);
  cover_reject_port_rate: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_PORT_RATE]);
  cover_reject_account_rate: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_ACCOUNT_RATE]);
  cover_reject_quota: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_QUOTA]);
  cover_reject_table_full: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_TABLE_FULL]);
  cover_reject_self_match: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_SELF_MATCH]);
  cover_reject_self_match_depth: cover property (@(posedge clk) disable iff (!rst_n_sync)
      reject_seen[RSN_SELF_MATCH_DEPTH]);
  cover_reject_killed_on_egress: cover property (@(posedge clk) disable iff (!rst_n_sync)
      egress_killed_seen);
  cover_egress_dead_at_write: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |egress_session_dead);

  // ---------------------------------------------------------------------------
  // Trip causes and the scopes they hit
  // ---------------------------------------------------------------------------

  logic [    CAUSES-1:0] cause_seen;
  logic [NUM_SCOPES-1:0] trip_scope;

  // Gather the trip requests of this cycle
  always_comb begin
    cause_seen = '0;
    trip_scope = '0;

    for (int port = 0; port < 2; port++) begin
      if (reg_kill_trip_valid[port] && reg_kill_trip_scope[port] < SCOPE_W'(NUM_SCOPES)) begin
        cause_seen[port == 0 ? CAUSE_MANUAL_DESK : CAUSE_MANUAL_SAFETY] = 1'b1;
        trip_scope[reg_kill_trip_scope[port]] = 1'b1;
      end
    end

    for (int index = 0; index < NUM_WATCHDOGS; index++) begin
      if (wdog_kill_expire[index]) begin
        if (index < WDOG_DESK) begin
          cause_seen[CAUSE_WDOG_PORT] = 1'b1;
          trip_scope[SCOPE_PORT_BASE+index] = 1'b1;
        end else if (index >= WDOG_ECHO_BASE && index < WDOG_ECHO_BASE + NUM_SESSIONS) begin
          cause_seen[CAUSE_WDOG_ECHO] = 1'b1;
          trip_scope[SCOPE_SESSION_BASE+index-WDOG_ECHO_BASE] = 1'b1;
        end else begin
          trip_scope[SCOPE_GLOBAL] = 1'b1;
        end
      end
    end
    cause_seen[CAUSE_WDOG_DESK]     = wdog_kill_expire[WDOG_DESK];
    cause_seen[CAUSE_WDOG_SAFETY]   = wdog_kill_expire[WDOG_SAFETY];
    cause_seen[CAUSE_WDOG_DROPCOPY] = wdog_kill_expire[WDOG_DROPCOPY];
    cause_seen[CAUSE_WDOG_REFPRICE] = wdog_kill_expire[WDOG_REFPRICE];

    for (int session = 0; session < NUM_SESSIONS; session++) begin
      if (echo_kill_trip_valid[session]) begin
        cause_seen[echo_kill_trip[session].cause] = 1'b1;
        trip_scope[echo_kill_trip[session].scope] = 1'b1;
      end
    end

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_kill_trip_valid[lane]) begin
        cause_seen[lane_kill_trip[lane].cause] = 1'b1;
        trip_scope[lane_kill_trip[lane].scope] = 1'b1;
      end
    end
  end

  cover_cause_manual_desk: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_MANUAL_DESK]);
  cover_cause_manual_safety: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_MANUAL_SAFETY]);
  cover_cause_wdog_port: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_WDOG_PORT]);
  cover_cause_wdog_desk: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_WDOG_DESK]);
  cover_cause_wdog_safety: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_WDOG_SAFETY]);
  cover_cause_wdog_dropcopy: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_WDOG_DROPCOPY]);
  cover_cause_wdog_echo: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_WDOG_ECHO]);
  cover_cause_wdog_refprice: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_WDOG_REFPRICE]);
  cover_cause_echo_mismatch: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_ECHO_MISMATCH]);
  cover_cause_echo_missing: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_ECHO_MISSING]);
  cover_cause_echo_extra: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_ECHO_EXTRA]);
  cover_cause_dc_unknown_token: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_DC_UNKNOWN_TOKEN]);
  cover_cause_dc_field_mismatch: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_DC_FIELD_MISMATCH]);
  cover_cause_dc_overfill: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_DC_OVERFILL]);
  cover_cause_dc_ack_deadline: cover property (@(posedge clk) disable iff (!rst_n_sync)
      cause_seen[CAUSE_DC_ACK_DEADLINE]);

  // Expiry of each watchdog
  cover_watchdog_port_0: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+0]);
  cover_watchdog_port_1: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+1]);
  cover_watchdog_port_2: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+2]);
  cover_watchdog_port_3: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+3]);
  cover_watchdog_port_4: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+4]);
  cover_watchdog_port_5: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+5]);
  cover_watchdog_port_6: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+6]);
  cover_watchdog_port_7: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+7]);
  cover_watchdog_port_8: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+8]);
  cover_watchdog_port_9: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+9]);
  cover_watchdog_port_10: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+10]);
  cover_watchdog_port_11: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+11]);
  cover_watchdog_port_12: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+12]);
  cover_watchdog_port_13: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+13]);
  cover_watchdog_port_14: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+14]);
  cover_watchdog_port_15: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_PORT_BASE+15]);
  cover_watchdog_desk: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_DESK]);
  cover_watchdog_safety: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_SAFETY]);
  cover_watchdog_dropcopy: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_DROPCOPY]);
  cover_watchdog_echo_0: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_ECHO_BASE+0]);
  cover_watchdog_echo_1: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_ECHO_BASE+1]);
  cover_watchdog_echo_2: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_ECHO_BASE+2]);
  cover_watchdog_echo_3: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_ECHO_BASE+3]);
  cover_watchdog_refprice: cover property (@(posedge clk) disable iff (!rst_n_sync)
      wdog_kill_expire[WDOG_REFPRICE]);

  // Split the tripped scopes by kind and kill action
  logic [NUM_PORTS-1:0] port_trip;
  logic [NUM_ACCOUNTS-1:0] account_trip;
  logic [NUM_SESSIONS-1:0] session_trip;
  logic global_trip;
  logic [NUM_PORTS-1:0] port_action;
  logic [NUM_ACCOUNTS-1:0] account_action;
  logic [NUM_SESSIONS-1:0] session_action;
  logic global_action;

  assign port_trip      = trip_scope[SCOPE_PORT_BASE+:NUM_PORTS];
  assign account_trip   = trip_scope[SCOPE_ACCOUNT_BASE+:NUM_ACCOUNTS];
  assign session_trip   = trip_scope[SCOPE_SESSION_BASE+:NUM_SESSIONS];
  assign global_trip    = trip_scope[SCOPE_GLOBAL];
  assign port_action    = cfg.kill_action[SCOPE_PORT_BASE+:NUM_PORTS];
  assign account_action = cfg.kill_action[SCOPE_ACCOUNT_BASE+:NUM_ACCOUNTS];
  assign session_action = cfg.kill_action[SCOPE_SESSION_BASE+:NUM_SESSIONS];
  assign global_action  = cfg.kill_action[SCOPE_GLOBAL];

  cover_trip_port_inhibit: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |(port_trip & ~port_action));
  cover_trip_port_cancel_on_kill: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |(port_trip & port_action));
  cover_trip_account_inhibit: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |(account_trip & ~account_action));
  cover_trip_account_cancel_on_kill: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |(account_trip & account_action));
  cover_trip_session_inhibit: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |(session_trip & ~session_action));
  cover_trip_session_cancel_on_kill: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |(session_trip & session_action));
  cover_trip_global_inhibit: cover property (@(posedge clk) disable iff (!rst_n_sync)
      global_trip && !global_action);
  cover_trip_global_cancel_on_kill: cover property (@(posedge clk) disable iff (!rst_n_sync)
      global_trip && global_action);

  // ---------------------------------------------------------------------------
  // Mass-cancel walk against session credit
  // ---------------------------------------------------------------------------

  logic walk_active_q;
  logic walk_left_q;
  logic walk_sent_q;
  logic walk_left;
  logic walk_sent;

  assign walk_left = lane_kill_walk_done && lane_kill_walk_left;
  assign walk_sent = lane_kill_walk_done && lane_kill_walk_sent;

  // Remember what the running walk has met
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      walk_active_q <= 1'b0;
      walk_left_q   <= 1'b0;
      walk_sent_q   <= 1'b0;
    end else begin
      walk_active_q <= kill_reg_walk_active;
      walk_left_q   <= kill_reg_walk_active && (walk_left_q || walk_left);
      walk_sent_q   <= kill_reg_walk_active && (walk_sent_q || walk_sent);
    end
  end

  cover_walk_gate_credit_refused: cover property (@(posedge clk) disable iff (!rst_n_sync)
      |(lane_arb_gate_request & ~arb_lane_gate_grant));
  cover_walk_order_left_for_credit: cover property (@(posedge clk) disable iff (!rst_n_sync)
      kill_reg_walk_active && walk_left);
  cover_walk_end_after_credit_stall: cover property (@(posedge clk) disable iff (!rst_n_sync)
      walk_active_q && !kill_reg_walk_active && walk_left_q && walk_sent_q);

  // ---------------------------------------------------------------------------
  // A fill accepted on the drop copy before the order's echo
  // ---------------------------------------------------------------------------

  logic        [ NUM_SESSIONS-1:0][COUNT_W-1:0] push_count_q;
  logic        [ NUM_SESSIONS-1:0][COUNT_W-1:0] echo_count_q;
  logic        [ NUM_SESSIONS-1:0]              echo_fault_q;
  logic        [ NUM_SESSIONS-1:0][        1:0] egress_beat_q;
  logic        [ NUM_SESSIONS-1:0][        3:0] egress_type_q;
  logic        [NUM_HANDLES-1:0]                sent_valid_q;
  sent_order_t                                  sent_q           [NUM_HANDLES];
  logic        [              1:0]              dropcopy_beat_q;
  logic        [              3:0]              dropcopy_type_q;
  logic                                         fill_token_beat;
  pl_token_t                                    fill_token;
  sent_order_t                                  fill_order;
  logic        [      COUNT_W-1:0]              fill_echo_lead;
  logic                                         fill_before_echo;

  // Count messages sent and echoes returned on each session
  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_echo_count
    logic egress_fire;
    logic echo_done;

    assign egress_fire = egress_tvalid[session] && egress_tready[session];
    assign echo_done   = echo_tvalid[session] && echo_tready[session] && echo_tlast[session];

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        push_count_q[session]  <= '0;
        echo_count_q[session]  <= '0;
        echo_fault_q[session]  <= 1'b0;
        egress_beat_q[session] <= '0;
        egress_type_q[session] <= '0;
      end else begin
        if (egress_fire) begin
          egress_beat_q[session] <= egress_tlast[session] ? 2'd0 : egress_beat_q[session] + 2'd1;
        end
        if (egress_fire && egress_beat_q[session] == 2'd0) begin
          egress_type_q[session] <= egress_tdata[session][3:0];
        end
        if (egress_fire && egress_tlast[session]) begin
          push_count_q[session] <= push_count_q[session] + 1'b1;
        end
        if (echo_done) begin
          echo_count_q[session] <= echo_count_q[session] + 1'b1;
        end
        if (echo_kill_trip_valid[session]) begin
          echo_fault_q[session] <= 1'b1;
        end
      end
    end
  end

  // Note where each new order sits in its session's echo order
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      sent_valid_q <= '0;
    end else begin
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        if (egress_tvalid[session] && egress_tready[session] && egress_tlast[session] &&
            egress_beat_q[session] == 2'd3 && egress_type_q[session] == MSG_NEW) begin
          sent_valid_q[egress_tdata[session][HANDLE_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      if (egress_tvalid[session] && egress_tready[session] && egress_tlast[session] &&
          egress_beat_q[session] == 2'd3 && egress_type_q[session] == MSG_NEW) begin
        sent_q[egress_tdata[session][HANDLE_W-1:0]] <= '{
            generation: egress_tdata[session][HANDLE_W+:GEN_W],
            session: SESSION_W'(session),
            push_count: push_count_q[session]
        };
      end
    end
  end

  // Follow drop-copy records to their token beat
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      dropcopy_beat_q <= '0;
      dropcopy_type_q <= '0;
    end else if (dropcopy_tvalid && dropcopy_tready) begin
      dropcopy_beat_q <= dropcopy_tlast ? 2'd0 : dropcopy_beat_q + 2'd1;
      if (dropcopy_beat_q == 2'd0) begin
        dropcopy_type_q <= dropcopy_tdata[3:0];
      end
    end
  end

  // The echo of push n is echo n on a session that has had no echo fault
  assign fill_token_beat = dropcopy_tvalid && dropcopy_tready && dropcopy_beat_q == 2'd1 &&
      dropcopy_type_q == DC_FILL;
  assign fill_token = pl_token_t'(dropcopy_tdata[TOKEN_W-1:0]);
  assign fill_order = sent_q[fill_token.handle];
  assign fill_echo_lead = fill_order.push_count - echo_count_q[fill_order.session];
  assign fill_before_echo = fill_token_beat && sent_valid_q[fill_token.handle] &&
      fill_order.generation == fill_token.generation && !echo_fault_q[fill_order.session] &&
      !fill_echo_lead[COUNT_W-1];

  cover_fill_before_echo: cover property (@(posedge clk) disable iff (!rst_n_sync)
      fill_before_echo);

  // ---------------------------------------------------------------------------
  // Both lanes at the boundary in one cycle
  // ---------------------------------------------------------------------------

  cover_lane_two_trips: cover property (@(posedge clk) disable iff (!rst_n_sync)
      &lane_kill_trip_valid);
  cover_lane_two_egress_writes: cover property (@(posedge clk) disable iff (!rst_n_sync)
      &lane_egr_valid);
  cover_lane_two_responses: cover property (@(posedge clk) disable iff (!rst_n_sync)
      &lane_rsp_valid);
  cover_lane_two_credit_returns: cover property (@(posedge clk) disable iff (!rst_n_sync)
      &lane_arb_credit_valid);
  cover_lane_two_reports_taken: cover property (@(posedge clk) disable iff (!rst_n_sync)
      &(wheel_lane_report_valid & lane_wheel_report_take));
  cover_lane_one_only: cover property (@(posedge clk) disable iff (!rst_n_sync)
      $onehot(lane_stats_operation));
  cover_lane_paired: cover property (@(posedge clk) disable iff (!rst_n_sync)
      lane_stats_paired);

endmodule
