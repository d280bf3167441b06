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
    input logic       [NUM_SCOPES-1:0] kill_lane_walked,
    input logic                        wheel_lane_report_valid,
    input logic                        lane_wheel_report_take,
    input logic                        exposure_slot_hit_d1,
    input logic                        exposure_slot_hit_d2,
    input logic                        exposure_slot_hit_d3,
    input logic                        exposure_slot_hit_d4,
    input logic                        exposure_account_hit_d1,
    input logic                        exposure_account_hit_d2,
    input logic                        exposure_account_hit_d3,
    input logic                        exposure_account_hit_d4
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

  // Missed-deadline reports from the wheel
  cover_deadline_report_waits: cover property (@(posedge clk) disable iff (!rst_n)
      wheel_lane_report_valid && !lane_wheel_report_take);
  cover_deadline_report_trips: cover property (@(posedge clk) disable iff (!rst_n)
      deadline_s6 && decide_trip_s6);
  cover_deadline_report_discarded: cover property (@(posedge clk) disable iff (!rst_n)
      deadline_s6 && !decide_trip_s6);

  // Exposure forwarding by distance in lane operations
  cover_forward_slot_distance_1: cover property (@(posedge clk) disable iff (!rst_n)
      exposure_slot_hit_d1);
  cover_forward_slot_distance_2: cover property (@(posedge clk) disable iff (!rst_n)
      exposure_slot_hit_d2);
  cover_forward_slot_distance_3: cover property (@(posedge clk) disable iff (!rst_n)
      exposure_slot_hit_d3);
  cover_forward_slot_distance_4: cover property (@(posedge clk) disable iff (!rst_n)
      exposure_slot_hit_d4);
  cover_forward_account_distance_1: cover property (@(posedge clk) disable iff (!rst_n)
      exposure_account_hit_d1);
  cover_forward_account_distance_2: cover property (@(posedge clk) disable iff (!rst_n)
      exposure_account_hit_d2);
  cover_forward_account_distance_3: cover property (@(posedge clk) disable iff (!rst_n)
      exposure_account_hit_d3);
  cover_forward_account_distance_4: cover property (@(posedge clk) disable iff (!rst_n)
      exposure_account_hit_d4);

endmodule
