// Check lane decision and commit

module pl_lane_commit
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic             [       TOD_W-1:0] tod,
    input  pl_cfg_t                             cfg,
    input  pl_kill_state_t                      kill_state,
    input  logic             [     EPOCH_W-1:0] epoch,
    input  logic                                lane_valid_s4,
    input  logic                                lane_valid_s5,
    input  logic                                lane_valid_s6,
    input  pl_lane_op_t                         lane_op_s6,
    input  logic                                lane_valid_s7,
    input  pl_lane_op_t                         lane_op_s7,
    input  logic                                lane_known_s4,
    input  logic                                lane_allocated_s4,
    input  pl_reason_e                          match_lane_reason_s4,
    input  pl_cause_e                           match_lane_cause_s4,
    input  logic                                match_lane_release_ok_s4,
    input  logic                                match_lane_frees_s4,
    input  pl_order_entry_t                     match_lane_before_s4,
    input  pl_order_entry_t                     match_lane_after_s4,
    input  pl_order_entry_t                     match_lane_final_s4,
    input  logic                                match_lane_remove_price_s4,
    input  logic                                match_lane_remove_new_price_s4,
    input  logic                                match_lane_same_price_s4,
    input  pl_reason_e                          static_lane_reason_s6,
    input  logic                                mem_lane_entry_bad_s6,
    input  logic                                mem_lane_entry_fixed_s6,
    input  logic                                exp_lane_slot_bad_s6,
    input  logic                                exp_lane_owner_ok_s6,
    input  logic                                exp_lane_slot_ok_s6,
    input  logic                                shared_lane_account_ok_s6,
    input  logic             [   NUM_PORTS-1:0] shared_lane_port_token,
    input  logic             [NUM_ACCOUNTS-1:0] shared_lane_account_token,
    input  logic             [   NUM_PORTS-1:0] ord_lane_quota_full_s6,
    input  logic                                ord_lane_free_valid_s6,
    input  pl_free_handle_t                     ord_lane_free_handle_s6,
    input  logic                                ord_lane_free_bad_s6,
    input  logic                                walk_lane_commit_s6,
    input  logic                                smp_lane_cross_s6,
    input  logic                                smp_lane_depth_s6,
    input  pl_slot_view_t                       exp_lane_slot_s7,
    input  logic             [            63:0] lane_symbol_view_s7,
    input  logic             [TABLE_DATA_W-1:0] smp_lane_view_s7,
    input  logic             [TABLE_DATA_W-1:0] lane_repair_data,
    output pl_order_entry_t                     commit_final_s6,
    output logic                                commit_record_write_s6,
    output logic                                commit_allocate_s6,
    output logic                                commit_drop_s6,
    output logic                                commit_allocate_s7,
    output logic                                commit_consume_s6,
    output logic                                commit_release_s6,
    output pl_free_handle_t                     commit_release_handle_s6,
    output logic             [      PORT_W-1:0] commit_release_port_s6,
    output logic                                lane_smp_check_s6,
    output pl_smp_update_t                      lane_smp_update_s6,
    output logic                                commit_s7_q,
    output logic                                entry_write_s7,
    output logic             [    HANDLE_W-1:0] entry_handle_s7,
    output pl_order_entry_t                     entry_final_s7,
    output logic                                lane_egr_valid,
    output pl_egress_entry_t                    lane_egr_entry,
    output logic                                lane_rsp_valid,
    output pl_rsp_req_t                         lane_rsp,
    output logic                                lane_arb_credit_valid,
    output logic             [   SESSION_W-1:0] lane_arb_credit_session,
    output logic                                lane_kill_trip_valid,
    output pl_trip_t                            lane_kill_trip,
    output logic                                lane_reg_rsp_valid,
    output pl_table_rsp_t                       lane_reg_rsp,
    output logic                                lane_wheel_unlink_valid,
    output logic             [    HANDLE_W-1:0] lane_wheel_unlink_handle,
    output logic                                lane_wheel_unlink_cancel
);

  // ---------------------------------------------------------------------------
  // S4 and S5: carry results to the decision
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic            known;
    logic            allocated;
    pl_reason_e      order_reason;
    pl_cause_e       cause;
    logic            release_ok;
    logic            frees;
    pl_order_entry_t entry_before;
    pl_order_entry_t entry_after;
    logic            remove_price;
    logic            remove_new_price;
    logic            same_price;
  } result_t;

  result_t         result_s4;
  result_t         result_s5_q;
  result_t         result_s6_q;
  pl_order_entry_t final_s5_q;
  pl_order_entry_t final_s6_q;

  assign result_s4 = '{
          known: lane_known_s4,
          allocated: lane_allocated_s4,
          order_reason: match_lane_reason_s4,
          cause: match_lane_cause_s4,
          release_ok: match_lane_release_ok_s4,
          frees: match_lane_frees_s4,
          entry_before: match_lane_before_s4,
          entry_after: match_lane_after_s4,
          remove_price: match_lane_remove_price_s4,
          remove_new_price: match_lane_remove_new_price_s4,
          same_price: match_lane_same_price_s4
      };

  always_ff @(posedge clk) begin
    if (lane_valid_s4) begin
      result_s5_q <= result_s4;
      final_s5_q  <= match_lane_final_s4;
    end
    if (lane_valid_s5) begin
      result_s6_q <= result_s5_q;
      final_s6_q  <= final_s5_q;
    end
  end

  assign commit_final_s6 = final_s6_q;

  // ---------------------------------------------------------------------------
  // S6: ladder update
  // ---------------------------------------------------------------------------

  pl_msg_t         msg_s6;
  logic            order_s6;
  pl_order_entry_t after_s6;

  assign msg_s6 = lane_op_s6.payload.msg;
  assign order_s6 = lane_valid_s6 && lane_op_s6.source == SRC_MESSAGE &&
      (msg_s6.mtype == MSG_NEW || msg_s6.mtype == MSG_REPLACE);

  // Participation was sampled at select, once, for the check and the flags
  assign lane_smp_check_s6 = order_s6 && lane_op_s6.participate;

  // An admitted order adds its price; an answer, unwind or release removes the entry's own
  always_comb begin
    lane_smp_update_s6 = '0;
    if (lane_op_s6.source == SRC_MESSAGE) begin
      lane_smp_update_s6.insert = lane_smp_check_s6 &&
          (msg_s6.mtype == MSG_NEW || !result_s6_q.same_price);
      lane_smp_update_s6.side = msg_s6.side;
      lane_smp_update_s6.insert_price = msg_s6.price;
    end else begin
      lane_smp_update_s6.remove_price = result_s6_q.remove_price;
      lane_smp_update_s6.remove_new_price = result_s6_q.remove_new_price;
      lane_smp_update_s6.side = result_s6_q.entry_before.side;
      lane_smp_update_s6.price = result_s6_q.entry_before.price;
      lane_smp_update_s6.new_price = result_s6_q.entry_before.new_price;
    end
  end

  // Set the tracked flags of an admitted message
  always_comb begin
    after_s6 = result_s6_q.entry_after;
    if (order_s6 && msg_s6.mtype == MSG_NEW) begin
      after_s6.price_tracked = lane_smp_update_s6.insert;
    end else if (order_s6) begin
      after_s6.new_price_tracked = lane_smp_update_s6.insert;
    end
  end

  // ---------------------------------------------------------------------------
  // S6: decision
  // ---------------------------------------------------------------------------

  logic       decide_commit_s6;
  pl_reason_e decide_reason_s6;
  logic       decide_allocate_s6;
  logic       decide_trip_s6;
  pl_trip_t   decide_trip_record_s6;

  pl_lane_decision u_decision (
      .cfg                    (cfg),
      .kill_state             (kill_state),
      .lane_valid_s6          (lane_valid_s6),
      .lane_op_s6             (lane_op_s6),
      .lane_before_s6         (result_s6_q.entry_before),
      .lane_known_s6          (result_s6_q.known),
      .lane_entry_bad_s6      (mem_lane_entry_bad_s6),
      .exp_lane_slot_bad_s6   (exp_lane_slot_bad_s6),
      .lane_static_reason_s6  (static_lane_reason_s6),
      .lane_order_reason_s6   (result_s6_q.order_reason),
      .lane_cause_s6          (result_s6_q.cause),
      .lane_release_ok_s6     (result_s6_q.release_ok),
      .lane_frees_s6          (result_s6_q.frees),
      .exp_lane_owner_ok_s6   (exp_lane_owner_ok_s6),
      .exp_lane_slot_ok_s6    (exp_lane_slot_ok_s6),
      .exp_lane_account_ok_s6 (shared_lane_account_ok_s6),
      .rate_lane_port_token   (shared_lane_port_token),
      .rate_lane_account_token(shared_lane_account_token),
      .ord_lane_quota_full_s6 (ord_lane_quota_full_s6),
      .ord_lane_free_valid_s6 (ord_lane_free_valid_s6),
      .ord_lane_free_bad_s6   (ord_lane_free_bad_s6),
      .walk_lane_commit_s6    (walk_lane_commit_s6),
      .smp_lane_cross_s6      (smp_lane_cross_s6),
      .smp_lane_depth_s6      (smp_lane_depth_s6),
      .decide_commit_s6       (decide_commit_s6),
      .decide_reason_s6       (decide_reason_s6),
      .decide_allocate_s6     (decide_allocate_s6),
      .decide_consume_s6      (commit_consume_s6),
      .decide_release_s6      (commit_release_s6),
      .decide_drop_s6         (commit_drop_s6),
      .decide_trip_s6         (decide_trip_s6),
      .decide_trip_record_s6  (decide_trip_record_s6)
  );

  assign commit_allocate_s6 = decide_allocate_s6;
  assign commit_release_handle_s6 = '{
          generation: result_s6_q.entry_after.generation,
          handle: lane_op_s6.handle
      };
  assign commit_release_port_s6 = result_s6_q.entry_before.port;

  // A corrected entry that is not free is written back whole, committed or not
  logic writeback_s6;
  logic repair_s6;
  logic mem_error_s6;

  assign writeback_s6 = mem_lane_entry_fixed_s6 && result_s6_q.entry_before.state != ORDER_FREE;
  assign repair_s6 = lane_op_s6.source == SRC_TABLE && lane_op_s6.payload.table_cmd.command.repair;
  // A drop-copy record writes its entry when it has no anomaly or writes it back. This is
  // the decision's outcome for a record, formed from registers so that it stays off the
  // decision path.
  assign commit_record_write_s6 = result_s6_q.cause == CAUSE_NONE || writeback_s6;

  // A table command that met an uncorrectable slot word or entry
  always_comb begin
    case (lane_op_s6.payload.table_cmd.command.table_id)
      TABLE_SLOT: mem_error_s6 = exp_lane_slot_bad_s6;
      TABLE_ORDER: mem_error_s6 = mem_lane_entry_bad_s6;
      default: mem_error_s6 = 1'b0;
    endcase
    mem_error_s6 &= lane_op_s6.source == SRC_TABLE;
  end

  // ---------------------------------------------------------------------------
  // S7: commit
  // ---------------------------------------------------------------------------

  logic                          reject_s7_q;
  pl_reason_e                    reason_s7_q;
  logic            [STAMP_W-1:0] stamp_s7_q;
  pl_free_handle_t               allocated_s7_q;
  logic                          allocate_s7_q;
  pl_order_entry_t               before_s7_q;
  pl_order_entry_t               after_s7_q;
  logic                          allocated_s7_flag_q;
  logic                          writeback_s7_q;
  logic                          repair_s7_q;
  logic                          mem_error_s7_q;
  pl_order_entry_t               repair_entry_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_s7_q   <= 1'b0;
      allocate_s7_q <= 1'b0;
    end else begin
      commit_s7_q   <= decide_commit_s6;
      allocate_s7_q <= decide_allocate_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid_s6) begin
      reject_s7_q         <= lane_op_s6.source == SRC_MESSAGE && decide_reason_s6 != RSN_NONE;
      reason_s7_q         <= decide_reason_s6;
      stamp_s7_q          <= tod[STAMP_W-1:0];
      allocated_s7_q      <= ord_lane_free_handle_s6;
      before_s7_q         <= result_s6_q.entry_before;
      after_s7_q          <= after_s6;
      allocated_s7_flag_q <= result_s6_q.allocated;
      writeback_s7_q      <= writeback_s6;
      repair_s7_q         <= repair_s6;
      mem_error_s7_q      <= mem_error_s6;
    end
  end

  // Entry of a repair write
  assign repair_entry_s7 = order_entry_of(lane_repair_data);

  assign commit_allocate_s7 = allocate_s7_q;

  // Entry written by a committed operation or a write-back; a new order takes its handle here
  always_comb begin
    entry_handle_s7 = allocate_s7_q ? allocated_s7_q.handle : lane_op_s7.handle;
    entry_final_s7  = commit_s7_q ? after_s7_q : before_s7_q;
    if (allocate_s7_q) begin
      entry_final_s7.generation = allocated_s7_q.generation;
    end
    if (repair_s7_q) begin
      entry_final_s7 = repair_entry_s7;
    end
    entry_write_s7 = lane_valid_s7 &&
        ((commit_s7_q && (allocate_s7_q || lane_op_s7.uses_handle)) || writeback_s7_q);
  end

  // Stop the deadline timer of a request, or of the cancels, that a drop-copy record answers
  logic                unlink_request_s7;
  logic                unlink_cancel_s7;
  logic                unlink_valid_s8_q;
  logic [HANDLE_W-1:0] unlink_handle_s8_q;
  logic                unlink_cancel_s8_q;

  assign unlink_request_s7 = before_s7_q.request != REQUEST_NONE && !before_s7_q.request_expired &&
      after_s7_q.request == REQUEST_NONE;
  assign unlink_cancel_s7 = before_s7_q.cancels != 2'd0 && !before_s7_q.cancel_expired &&
      after_s7_q.cancels == 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlink_valid_s8_q <= 1'b0;
    end else begin
      unlink_valid_s8_q <= lane_valid_s7 && commit_s7_q && lane_op_s7.source == SRC_DROPCOPY &&
          (unlink_request_s7 || unlink_cancel_s7);
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid_s7) begin
      unlink_handle_s8_q <= lane_op_s7.handle;
      unlink_cancel_s8_q <= unlink_cancel_s7;
    end
  end

  assign lane_wheel_unlink_valid = unlink_valid_s8_q;
  assign lane_wheel_unlink_handle = unlink_handle_s8_q;
  assign lane_wheel_unlink_cancel = unlink_cancel_s8_q;

  // The trip leaves in the decision cycle, its cause cycle; it is formed from S6
  // registers only, so no decision logic lies on the path to the kill controller
  assign lane_kill_trip_valid = decide_trip_s6;
  assign lane_kill_trip = decide_trip_record_s6;

  // ---------------------------------------------------------------------------
  // S8: output
  // ---------------------------------------------------------------------------

  pl_lane_output u_output (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .epoch                  (epoch),
      .lane_valid_s7          (lane_valid_s7),
      .lane_op_s7             (lane_op_s7),
      .lane_commit_s7         (commit_s7_q),
      .lane_reject_s7         (reject_s7_q),
      .lane_reason_s7         (reason_s7_q),
      .lane_stamp_s7          (stamp_s7_q),
      .lane_allocate_s7       (allocate_s7_q),
      .lane_allocated_s7      (allocated_s7_q),
      .lane_entry_s7          (before_s7_q),
      .lane_entry_used_s7     (allocated_s7_flag_q),
      .lane_mem_error_s7      (mem_error_s7_q),
      .exp_lane_slot_s7       (exp_lane_slot_s7),
      .lane_symbol_view_s7    (lane_symbol_view_s7),
      .smp_lane_view_s7       (smp_lane_view_s7),
      .lane_egr_valid         (lane_egr_valid),
      .lane_egr_entry         (lane_egr_entry),
      .lane_rsp_valid         (lane_rsp_valid),
      .lane_rsp               (lane_rsp),
      .lane_arb_credit_valid  (lane_arb_credit_valid),
      .lane_arb_credit_session(lane_arb_credit_session),
      .lane_reg_rsp_valid     (lane_reg_rsp_valid),
      .lane_reg_rsp           (lane_reg_rsp)
  );

endmodule
