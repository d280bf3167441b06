// Check lane cover points

module pl_lane_cover
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input pl_cfg_t                     cfg,
    input logic                        valid_s6,
    input pl_lane_op_t                 op_s6,
    input pl_reason_e                  decide_reason_s6,
    input logic                        decide_commit_s6,
    input logic                        decide_trip_s6,
    input logic                        ord_lane_free_valid_s6,
    input logic                        allocate_s7,
    input logic       [  HANDLE_W-1:0] allocated_handle_s7,
    input logic       [NUM_SCOPES-1:0] kill_lane_walked,
    input logic                        exposure_slot_hit_d1,
    input logic                        exposure_slot_hit_d2,
    input logic                        exposure_slot_hit_d3,
    input logic                        exposure_slot_hit_d4,
    input pl_smp_update_t              smp_update_s6,
    input pl_order_entry_t             entry_before_s6,
    input logic                        table_index_ok_s6
);

  logic             message_s6;
  pl_msg_t          msg_s6;
  pl_session_mode_e mode_s6;
  logic             walk_s6;
  logic             deadline_s6;

  assign message_s6  = valid_s6 && op_s6.source == SRC_MESSAGE;
  assign msg_s6      = op_s6.payload.msg;
  assign mode_s6     = cfg.session_mode[msg_s6.session];
  assign walk_s6     = valid_s6 && op_s6.source == SRC_WALK;
  assign deadline_s6 = valid_s6 && op_s6.source == SRC_DEADLINE;

  // Self-match removals committed, by the operation that makes them
  pl_dc_type_e record_type_s6;
  pl_msg_type_e unwind_type_s6;
  logic        record_s6;
  logic        unwind_s6;
  logic        remove_old_s6;
  logic        remove_new_s6;
  logic        remove_both_s6;

  assign record_type_s6 = op_s6.payload.dropcopy.record.rtype;
  assign unwind_type_s6 = op_s6.payload.unwind.unwind.mtype;
  assign record_s6 = valid_s6 && decide_commit_s6 && op_s6.source == SRC_DROPCOPY;
  assign unwind_s6 = valid_s6 && decide_commit_s6 && op_s6.source == SRC_UNWIND;
  assign remove_old_s6 = smp_update_s6.remove_price && !smp_update_s6.remove_new_price;
  assign remove_new_s6 = !smp_update_s6.remove_price && smp_update_s6.remove_new_price;
  assign remove_both_s6 = smp_update_s6.remove_price && smp_update_s6.remove_new_price;

  // Participation of each account at its last order decision
  logic [NUM_ACCOUNTS-1:0] decided_q;
  logic [NUM_ACCOUNTS-1:0] participated_q;
  logic                    order_s6;
  logic                    participate_s6;

  assign order_s6 = message_s6 && (msg_s6.mtype == MSG_NEW || msg_s6.mtype == MSG_REPLACE);
  assign participate_s6 = op_s6.participate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q      <= '0;
      participated_q <= '0;
    end else if (order_s6) begin
      decided_q[msg_s6.account]      <= 1'b1;
      participated_q[msg_s6.account] <= participate_s6;
    end
  end

  // Session modes at the decision
  cover_mode_live: cover property (@(posedge clk) disable iff (!rst_n)
      message_s6 && mode_s6 == MODE_LIVE && decide_commit_s6);
  cover_mode_cancel_only_order: cover property (@(posedge clk) disable iff (!rst_n)
      message_s6 && mode_s6 == MODE_CANCEL_ONLY && msg_s6.mtype != MSG_CANCEL &&
      decide_reason_s6 == RSN_SESSION_MODE);
  cover_mode_cancel_only_cancel: cover property (@(posedge clk) disable iff (!rst_n)
      message_s6 && mode_s6 == MODE_CANCEL_ONLY && msg_s6.mtype == MSG_CANCEL &&
      decide_commit_s6);
  cover_mode_inhibited: cover property (@(posedge clk) disable iff (!rst_n)
      message_s6 && mode_s6 == MODE_INHIBITED && msg_s6.mtype == MSG_CANCEL &&
      decide_reason_s6 == RSN_SESSION_MODE);
  cover_mode_three: cover property (@(posedge clk) disable iff (!rst_n)
      message_s6 && mode_s6 == pl_session_mode_e'(2'd3) && decide_reason_s6 == RSN_SESSION_MODE);

  // Replace at or below the filled quantity
  cover_replace_below_filled: cover property (@(posedge clk) disable iff (!rst_n)
      message_s6 && msg_s6.mtype == MSG_REPLACE && decide_reason_s6 == RSN_BELOW_FILLED);

  // Walk over a full order table
  cover_walk_read_table_full: cover property (@(posedge clk) disable iff (!rst_n)
      walk_s6 && !ord_lane_free_valid_s6);
  cover_walk_cancel_table_full: cover property (@(posedge clk) disable iff (!rst_n)
      walk_s6 && decide_commit_s6 && !ord_lane_free_valid_s6);
  cover_table_full_during_walk: cover property (@(posedge clk) disable iff (!rst_n)
      message_s6 && (|kill_lane_walked) && decide_reason_s6 == RSN_TABLE_FULL);

  // Handles taken by the last 8 decisions
  localparam int unsigned REUSE_DEPTH = 8;

  logic [REUSE_DEPTH-2:0]               reuse_valid_q;
  logic [REUSE_DEPTH-2:0][HANDLE_W-1:0] reuse_handle_q;
  logic                                 report_reused_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reuse_valid_q <= '0;
    end else begin
      reuse_valid_q <= {reuse_valid_q[REUSE_DEPTH-3:0], allocate_s7};
    end
  end

  always_ff @(posedge clk) begin
    reuse_handle_q <= {reuse_handle_q[REUSE_DEPTH-3:0], allocated_handle_s7};
  end

  always_comb begin
    report_reused_s6 = allocate_s7 && allocated_handle_s7 == op_s6.handle;
    for (int unsigned i = 0; i < REUSE_DEPTH - 1; i++) begin
      report_reused_s6 |= reuse_valid_q[i] && reuse_handle_q[i] == op_s6.handle;
    end
  end

  // Missed-deadline reports from the wheel
  cover_deadline_report_trips: cover property (@(posedge clk) disable iff (!rst_n)
      deadline_s6 && decide_trip_s6);
  cover_deadline_report_discarded: cover property (@(posedge clk) disable iff (!rst_n)
      deadline_s6 && !decide_trip_s6);
  cover_deadline_report_reused: cover property (@(posedge clk) disable iff (!rst_n)
      deadline_s6 && !decide_trip_s6 && report_reused_s6);

  // Self-match removals by the operation that makes them
  cover_smp_remove_exch_reject: cover property (@(posedge clk) disable iff (!rst_n)
      record_s6 && record_type_s6 == DC_EXCH_REJECT && smp_update_s6.remove_price);
  cover_smp_remove_fill_finished: cover property (@(posedge clk) disable iff (!rst_n)
      record_s6 && record_type_s6 == DC_FILL && smp_update_s6.remove_price);
  cover_smp_remove_fill_replace_pending: cover property (@(posedge clk) disable iff (!rst_n)
      record_s6 && record_type_s6 == DC_FILL && remove_both_s6);
  cover_smp_remove_cancelled: cover property (@(posedge clk) disable iff (!rst_n)
      record_s6 && record_type_s6 == DC_CANCELLED && smp_update_s6.remove_price);
  cover_smp_remove_replaced_old: cover property (@(posedge clk) disable iff (!rst_n)
      record_s6 && record_type_s6 == DC_REPLACED && remove_old_s6);
  cover_smp_remove_replaced_both: cover property (@(posedge clk) disable iff (!rst_n)
      record_s6 && record_type_s6 == DC_REPLACED && remove_both_s6);
  cover_smp_remove_replace_reject_new: cover property (@(posedge clk) disable iff (!rst_n)
      record_s6 && record_type_s6 == DC_REPLACE_REJECT && remove_new_s6);
  cover_smp_remove_replace_reject_both: cover property (@(posedge clk) disable iff (!rst_n)
      record_s6 && record_type_s6 == DC_REPLACE_REJECT && remove_both_s6);
  cover_smp_remove_unwind_new: cover property (@(posedge clk) disable iff (!rst_n)
      unwind_s6 && unwind_type_s6 == MSG_NEW && smp_update_s6.remove_price);
  cover_smp_remove_unwind_replace: cover property (@(posedge clk) disable iff (!rst_n)
      unwind_s6 && unwind_type_s6 == MSG_REPLACE && remove_new_s6);
  cover_smp_remove_unwind_replace_both: cover property (@(posedge clk) disable iff (!rst_n)
      unwind_s6 && unwind_type_s6 == MSG_REPLACE && remove_both_s6);

  // An account's order decided with other participation than its previous order
  cover_smp_participation_change: cover property (@(posedge clk) disable iff (!rst_n)
      order_s6 && decided_q[msg_s6.account] && participated_q[msg_s6.account] != participate_s6);

  // Further cancels, their answers and unwinds, and the commands that meet them
  logic          cancel_s6;
  logic          cancel_refused_s6;
  logic          answer_s6;
  logic          cancel_unwind_s6;
  logic          one_expired_s6;
  pl_table_cmd_t command_s6;
  logic          order_command_s6;

  assign cancel_s6 = message_s6 && msg_s6.mtype == MSG_CANCEL && decide_commit_s6;
  assign cancel_refused_s6 = message_s6 && msg_s6.mtype == MSG_CANCEL &&
      decide_reason_s6 == RSN_ORDER_STATE && entry_before_s6.state == ORDER_LIVE;
  assign answer_s6 = record_s6 && (record_type_s6 == DC_CANCEL_REJECT ||
      (record_type_s6 == DC_CANCELLED && op_s6.payload.dropcopy.record.solicited));
  assign cancel_unwind_s6 = unwind_s6 && unwind_type_s6 == MSG_CANCEL;
  assign one_expired_s6 = entry_before_s6.cancels == 2'd1 && entry_before_s6.cancel_expired;
  assign command_s6 = op_s6.payload.table_cmd.command;
  assign order_command_s6 = valid_s6 && op_s6.source == SRC_TABLE && command_s6.table_id == TABLE_ORDER;

  cover_cancel_over_expired_cancel: cover property (@(posedge clk) disable iff (!rst_n)
      cancel_s6 && one_expired_s6 && !entry_before_s6.cancel_gate);
  cover_gate_over_expired_cancel: cover property (@(posedge clk) disable iff (!rst_n)
      walk_s6 && decide_commit_s6 && one_expired_s6);
  cover_gate_over_two_expired: cover property (@(posedge clk) disable iff (!rst_n)
      walk_s6 && decide_commit_s6 && entry_before_s6.cancels == 2'd2);
  cover_cancel_over_expired_gate: cover property (@(posedge clk) disable iff (!rst_n)
      cancel_s6 && one_expired_s6 && entry_before_s6.cancel_gate);
  cover_cancel_third_after_gate: cover property (@(posedge clk) disable iff (!rst_n)
      cancel_s6 && entry_before_s6.cancels == 2'd2);
  cover_cancel_refused_two_without_gate: cover property (@(posedge clk) disable iff (!rst_n)
      cancel_refused_s6 && entry_before_s6.cancels == 2'd2 && entry_before_s6.cancel_expired &&
      !entry_before_s6.cancel_gate);
  cover_cancel_refused_three: cover property (@(posedge clk) disable iff (!rst_n)
      cancel_refused_s6 && entry_before_s6.cancels == 2'd3 && entry_before_s6.cancel_expired);
  cover_cancel_answer_two_to_one: cover property (@(posedge clk) disable iff (!rst_n)
      answer_s6 && entry_before_s6.cancels == 2'd2);
  cover_cancel_answer_three_to_two: cover property (@(posedge clk) disable iff (!rst_n)
      answer_s6 && entry_before_s6.cancels == 2'd3);
  cover_cancel_unwind_from_two: cover property (@(posedge clk) disable iff (!rst_n)
      cancel_unwind_s6 && entry_before_s6.cancels == 2'd2);
  cover_cancel_unwind_from_three: cover property (@(posedge clk) disable iff (!rst_n)
      cancel_unwind_s6 && entry_before_s6.cancels == 2'd3);
  cover_cancel_unwind_at_zero: cover property (@(posedge clk) disable iff (!rst_n)
      cancel_unwind_s6 && entry_before_s6.cancels == 2'd0 && entry_before_s6.state == ORDER_LIVE);
  cover_walk_refused_by_gate: cover property (@(posedge clk) disable iff (!rst_n)
      walk_s6 && !decide_commit_s6 && entry_before_s6.state == ORDER_LIVE &&
      entry_before_s6.cancel_expired && entry_before_s6.cancel_gate);
  cover_release_two_cancels: cover property (@(posedge clk) disable iff (!rst_n)
      order_command_s6 && command_s6.write && !command_s6.repair && decide_commit_s6 &&
      entry_before_s6.cancels == 2'd2);
  cover_repair_refused: cover property (@(posedge clk) disable iff (!rst_n)
      order_command_s6 && command_s6.repair && command_s6.error && !command_s6.requester &&
      table_index_ok_s6);

  // Exposure forwarding by distance in lane operations
  cover_forward_slot_distance_1: cover property (@(posedge clk) disable iff (!rst_n)
      exposure_slot_hit_d1);
  cover_forward_slot_distance_2: cover property (@(posedge clk) disable iff (!rst_n)
      exposure_slot_hit_d2);
  cover_forward_slot_distance_3: cover property (@(posedge clk) disable iff (!rst_n)
      exposure_slot_hit_d3);
  cover_forward_slot_distance_4: cover property (@(posedge clk) disable iff (!rst_n)
      exposure_slot_hit_d4);

endmodule
