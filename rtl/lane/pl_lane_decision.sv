// Lane decision

module pl_lane_decision
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input  pl_cfg_t                            cfg,
    input  pl_kill_state_t                     kill_state,
    input  logic                               lane_valid_s6,
    input  pl_lane_op_t                        lane_op_s6,
    input  pl_order_entry_t                    lane_before_s6,
    input  logic                               lane_known_s6,
    input  pl_reason_e                         lane_static_reason_s6,
    input  pl_reason_e                         lane_order_reason_s6,
    input  pl_cause_e                          lane_cause_s6,
    input  logic                               lane_release_ok_s6,
    input  logic                               lane_frees_s6,
    input  logic                               lane_entry_bad_s6,
    input  logic                               exp_lane_slot_bad_s6,
    input  logic                               exp_lane_owner_ok_s6,
    input  logic                               exp_lane_slot_ok_s6,
    input  logic                               exp_lane_account_ok_s6,
    input  logic            [   NUM_PORTS-1:0] rate_lane_port_token,
    input  logic            [NUM_ACCOUNTS-1:0] rate_lane_account_token,
    input  logic            [   NUM_PORTS-1:0] ord_lane_quota_full_s6,
    input  logic                               ord_lane_free_valid_s6,
    input  logic                               ord_lane_free_bad_s6,
    input  logic                               walk_lane_commit_s6,
    input  logic                               smp_lane_cross_s6,
    input  logic                               smp_lane_depth_s6,
    output logic                               decide_commit_s6,
    output pl_reason_e                         decide_reason_s6,
    output logic                               decide_allocate_s6,
    output logic                               decide_consume_s6,
    output logic                               decide_release_s6,
    output logic                               decide_drop_s6,
    output logic                               decide_trip_s6,
    output pl_trip_t                           decide_trip_record_s6
);

  localparam int unsigned RECORD_TYPE_LSB = 16;
  localparam int unsigned DEADLINE_CANCEL_BIT = 20;

  pl_msg_t                          msg;
  pl_dc_rec_t                       record;
  pl_table_cmd_t                    command;
  logic                             is_message;
  logic                             is_order;
  logic                             is_new;
  logic                             check_account;
  logic             [ACCOUNT_W-1:0] account;
  logic                             tripped;
  logic                             cancel_only;
  pl_session_mode_e                 mode;
  logic                             mode_blocks;
  pl_reason_e                       reason;
  pl_reason_e                       reason_before_free;

  assign msg = lane_op_s6.payload.msg;
  assign record = lane_op_s6.payload.dropcopy.record;
  assign command = lane_op_s6.payload.table_cmd.command;
  assign is_message = lane_op_s6.source == SRC_MESSAGE;
  assign is_new = msg.mtype == MSG_NEW;
  assign is_order = msg.mtype == MSG_NEW || msg.mtype == MSG_REPLACE;

  // Scopes of the message; a cancel takes its account from a known entry only, and a replace
  // whose entry is uncorrectable is checked as a cancel with an unknown token
  assign check_account = is_order ? !lane_entry_bad_s6 : lane_known_s6;
  assign account = is_order ? msg.account : lane_before_s6.account;
  assign tripped = kill_state.port_tripped[msg.port] || kill_state.session_tripped[msg.session] ||
      kill_state.global_tripped || (check_account && kill_state.account_tripped[account]);
  assign cancel_only = kill_state.port_cancel_only[msg.port] ||
      kill_state.session_cancel_only[msg.session] || kill_state.global_cancel_only ||
      (check_account && kill_state.account_cancel_only[account]);

  // Session mode 3 acts as inhibited
  assign mode = cfg.session_mode[msg.session];
  assign mode_blocks = mode == MODE_INHIBITED || mode == pl_session_mode_e'(2'd3) ||
      (mode == MODE_CANCEL_ONLY && is_order);

  // First reason in the fixed order
  always_comb begin
    reason = RSN_NONE;
    if (tripped || (is_order && cancel_only)) begin
      reason = RSN_KILLED;
    end else if (mode_blocks) begin
      reason = RSN_SESSION_MODE;
    end else if ((is_order && exp_lane_slot_bad_s6) || lane_entry_bad_s6) begin
      reason = RSN_MEMORY_ERROR;
    end else if (is_order && !exp_lane_owner_ok_s6) begin
      reason = RSN_SLOT_OWNER;
    end else if (lane_static_reason_s6 != RSN_NONE) begin
      reason = lane_static_reason_s6;
    end else if (lane_order_reason_s6 != RSN_NONE) begin
      reason = lane_order_reason_s6;
    end else if (is_order && !exp_lane_slot_ok_s6) begin
      reason = RSN_SLOT_LIMIT;
    end else if (is_order && !exp_lane_account_ok_s6) begin
      reason = RSN_ACCOUNT_LIMIT;
    end else if (is_order && !rate_lane_port_token[msg.port]) begin
      reason = RSN_PORT_RATE;
    end else if (is_order && !rate_lane_account_token[msg.account]) begin
      reason = RSN_ACCOUNT_RATE;
    end else if (is_new && ord_lane_quota_full_s6[msg.port]) begin
      reason = RSN_QUOTA;
    end else if (is_new && !ord_lane_free_valid_s6) begin
      reason = RSN_TABLE_FULL;
    end else if (is_order && smp_lane_cross_s6) begin
      reason = RSN_SELF_MATCH;
    end else if (is_order && smp_lane_depth_s6) begin
      reason = RSN_SELF_MATCH_DEPTH;
    end
    reason_before_free = reason;

    // The free-list word is known only when everything else passes
    if (reason == RSN_NONE && is_new && ord_lane_free_bad_s6) begin
      reason = RSN_MEMORY_ERROR;
    end
  end

  // Commit by source
  logic source_commit;

  always_comb begin
    case (lane_op_s6.source)
      SRC_MESSAGE: source_commit = reason == RSN_NONE;
      SRC_DROPCOPY: source_commit = lane_cause_s6 == CAUSE_NONE;
      SRC_UNWIND: source_commit = !lane_entry_bad_s6;
      SRC_DEADLINE: source_commit = lane_cause_s6 == CAUSE_DC_ACK_DEADLINE;
      SRC_TABLE: begin
        source_commit = !command.error && command.write && (command.table_id == TABLE_SLOT ?
            !exp_lane_slot_bad_s6 : lane_release_ok_s6);
      end
      SRC_WALK: source_commit = walk_lane_commit_s6;
      default: source_commit = 1'b0;
    endcase
  end

  assign decide_commit_s6 = lane_valid_s6 && source_commit;
  assign decide_reason_s6 = reason;
  assign decide_allocate_s6 = decide_commit_s6 && is_message && is_new;
  assign decide_consume_s6 = decide_commit_s6 && is_message && is_order;
  assign decide_release_s6 = decide_commit_s6 && !is_message && lane_frees_s6;

  // A new order that passes all else drops an uncorrectable free-list word with its handle
  assign decide_drop_s6 = lane_valid_s6 && is_message && is_new &&
      reason_before_free == RSN_NONE && ord_lane_free_bad_s6;

  // Drop-copy anomaly or missed deadline; a record whose entry is uncorrectable is discarded
  assign decide_trip_s6 = lane_valid_s6 && (lane_op_s6.source == SRC_DROPCOPY ||
      lane_op_s6.source == SRC_DEADLINE) && lane_cause_s6 != CAUSE_NONE && !lane_entry_bad_s6;

  always_comb begin
    decide_trip_record_s6 = '0;
    decide_trip_record_s6.cause = lane_cause_s6;
    decide_trip_record_s6.scope = (lane_cause_s6 == CAUSE_DC_UNKNOWN_TOKEN) ?
        SCOPE_W'(SCOPE_GLOBAL) : SCOPE_W'(SCOPE_ACCOUNT_BASE) + SCOPE_W'(lane_before_s6.account);
    decide_trip_record_s6.detail[HANDLE_W-1:0] = lane_op_s6.handle;
    if (lane_op_s6.source == SRC_DEADLINE) begin
      decide_trip_record_s6.detail[DEADLINE_CANCEL_BIT] =
          lane_op_s6.payload.unwind.unwind.mtype == MSG_CANCEL;
    end else begin
      decide_trip_record_s6.detail[RECORD_TYPE_LSB+:4] = record.rtype;
    end
  end

endmodule
