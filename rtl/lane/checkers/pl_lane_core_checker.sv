// Lane core checker

module pl_lane_core_checker
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           valid_s1,
    input pl_lane_op_t                    op_s1,
    input logic                           valid_s7,
    input logic                           commit_s7_q,
    input logic                           allocate_s7_q,
    input logic            [HANDLE_W-1:0] allocated_handle_s7,
    input logic                           valid_s6,
    input pl_lane_op_t                    op_s6,
    input logic                           decide_trip_s6,
    input logic                           decide_commit_s6,
    input pl_reason_e                     decide_reason_s6,
    input pl_smp_update_t                 smp_update_s6,
    input logic                           entry_write_s7,
    input logic            [HANDLE_W-1:0] entry_handle_s7,
    input pl_order_entry_t                entry_final_s7,
    input logic                           lane_wheel_unlink_valid,
    input logic            [HANDLE_W-1:0] lane_wheel_unlink_handle,
    input pl_mem_status_t                 entry_status_s6,
    input logic                           repair_s7,
    input pl_order_entry_t                entry_before_s7,
    input pl_lane_op_t                    op_s7,
    input logic                           record_write_s6
);

  localparam int unsigned REUSE_DEPTH = 8;

  pl_msg_t msg_s1;
  pl_msg_t msg_s6;
  logic    replace_s1;
  logic    cross_s6;

  assign msg_s1 = op_s1.payload.msg;
  assign msg_s6 = op_s6.payload.msg;
  assign replace_s1 = op_s1.source == SRC_MESSAGE && msg_s1.mtype == MSG_REPLACE;
  assign cross_s6 = op_s6.source == SRC_MESSAGE && msg_s6.mtype == MSG_REPLACE && lane_of(
      HANDLE_W'(msg_s6.slot)
  ) != lane_of(
      op_s6.handle
  );

  // Every operation entering the lane belongs to it: orders by their slot, the rest by
  // handle. A replace may name a handle of the other lane, and is then rejected.
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && op_s1.source == SRC_MESSAGE &&
      (msg_s1.mtype == MSG_NEW || msg_s1.mtype == MSG_REPLACE) |->
      lane_of(
      HANDLE_W'(msg_s1.slot)
  ) == 1'(LANE))
  else $error("pl_lane_core_checker: order in the lane of another slot");

  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && op_s1.uses_handle &&
      !replace_s1 |-> lane_of(
      op_s1.handle
  ) == 1'(LANE))
  else $error("pl_lane_core_checker: operation on a handle of the other lane");

  assert property (@(posedge clk) disable iff (!rst_n) valid_s6 && cross_s6 |->
      decide_reason_s6 == RSN_ORDER_MISMATCH || (decide_reason_s6 != RSN_NONE &&
      decide_reason_s6 < RSN_UNKNOWN_ORDER))
  else $error("pl_lane_core_checker: replace across lanes not rejected ORDER_MISMATCH");

  // Handles allocated, written and unlinked stay in the lane
  assert property (@(posedge clk) disable iff (!rst_n) allocate_s7_q |-> lane_of(
      allocated_handle_s7
  ) == 1'(LANE))
  else $error("pl_lane_core_checker: allocated a handle of the other lane");

  assert property (@(posedge clk) disable iff (!rst_n) entry_write_s7 |-> lane_of(
      entry_handle_s7
  ) == 1'(LANE))
  else $error("pl_lane_core_checker: entry written for a handle of the other lane");

  assert property (@(posedge clk) disable iff (!rst_n) lane_wheel_unlink_valid |-> lane_of(
      lane_wheel_unlink_handle
  ) == 1'(LANE))
  else $error("pl_lane_core_checker: unlink sent for a handle of the other lane");

  // Commit and allocation flags only ride on an operation in the stage
  assert property (@(posedge clk) disable iff (!rst_n) commit_s7_q |-> valid_s7)
  else $error("pl_lane_core_checker: commit with no operation in the commit stage");

  assert property (@(posedge clk) disable iff (!rst_n) allocate_s7_q |-> commit_s7_q)
  else $error("pl_lane_core_checker: handle allocated without a commit");

  // A finished or free entry holds no tracked price, and a live one never tracks one price twice
  assert property (@(posedge clk) disable iff (!rst_n) entry_write_s7 &&
      entry_final_s7.state != ORDER_LIVE |->
      !entry_final_s7.price_tracked && !entry_final_s7.new_price_tracked)
  else $error("pl_lane_core_checker: finished or free entry written with a tracked price");

  assert property (@(posedge clk) disable iff (!rst_n) entry_write_s7 &&
      entry_final_s7.price_tracked && entry_final_s7.new_price_tracked |->
      entry_final_s7.price != entry_final_s7.new_price)
  else $error("pl_lane_core_checker: entry tracks one price twice");

  // A committed ladder update inserts or removes, and removes two distinct prices
  assert property (@(posedge clk) disable iff (!rst_n) decide_commit_s6 && smp_update_s6.insert |->
      !smp_update_s6.remove_price && !smp_update_s6.remove_new_price)
  else $error("pl_lane_core_checker: ladder update inserts and removes together");

  assert property (@(posedge clk) disable iff (!rst_n) decide_commit_s6 &&
      smp_update_s6.remove_price && smp_update_s6.remove_new_price |->
      smp_update_s6.price != smp_update_s6.new_price)
  else $error("pl_lane_core_checker: ladder update removes one price twice");

  // Nothing is written from an entry read uncorrectable; only an allocation or a repair, which
  // read nothing, may write over one
  logic read_uncorrectable_s7_q;

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      read_uncorrectable_s7_q <= op_s6.uses_handle && entry_status_s6.uncorrectable;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) entry_write_s7 && read_uncorrectable_s7_q |->
      allocate_s7_q || repair_s7)
  else $error("pl_lane_core_checker: entry written from a word read uncorrectable");

  // A write-back never rewrites a free entry, which a new order may take after the read
  assert property (@(posedge clk) disable iff (!rst_n) entry_write_s7 && !commit_s7_q |->
      op_s7.uses_handle && entry_before_s7.state != ORDER_FREE)
  else $error("pl_lane_core_checker: free entry written back");

  // The write a record passes on to a record four behind is the write it makes
  assert property (@(posedge clk) disable iff (!rst_n) valid_s6 && op_s6.source == SRC_DROPCOPY |=>
      entry_write_s7 == $past(
      record_write_s6
  ))
  else $error("pl_lane_core_checker: record forwarded a write it does not make");

  // Entry fields: no combination that repair refuses, a new order with nothing of the order before,
  // and no handle freed while a cancel is outstanding
  assert property (@(posedge clk) disable iff (!rst_n) entry_write_s7 |->
      !order_flags_unreachable(entry_final_s7))
  else $error("pl_lane_core_checker: entry written with state, request or cancel fields no operation leaves");

  assert property (@(posedge clk) disable iff (!rst_n) entry_write_s7 && allocate_s7_q |->
      entry_final_s7.cancels == 2'd0 && !entry_final_s7.cancel_expired && !entry_final_s7.cancel_gate &&
      !entry_final_s7.request_expired && !entry_final_s7.new_price_tracked && entry_final_s7.filled == '0)
  else $error("pl_lane_core_checker: new order written over fields of the order before");

  assert property (@(posedge clk) disable iff (!rst_n) entry_write_s7 && !repair_s7 &&
      entry_final_s7.state == ORDER_FREE |-> entry_final_s7.cancels == 2'd0)
  else $error("pl_lane_core_checker: handle freed with a cancel outstanding");

  // A strategy cancel goes only over expired cancels, and into the third place only after a
  // gate cancel; the walk goes only over expired strategy cancels
  logic cancel_commit_s7;
  logic walk_commit_s7;
  logic cancel_open_s7;

  assign cancel_commit_s7 = valid_s7 && commit_s7_q && op_s7.source == SRC_MESSAGE &&
      op_s7.payload.msg.mtype == MSG_CANCEL;
  assign walk_commit_s7 = valid_s7 && commit_s7_q && op_s7.source == SRC_WALK;
  assign cancel_open_s7 = entry_before_s7.cancels == 2'd0 || entry_before_s7.cancel_expired;

  assert property (@(posedge clk) disable iff (!rst_n) cancel_commit_s7 |-> cancel_open_s7 &&
      (entry_before_s7.cancels < 2'd2 || (entry_before_s7.cancels == 2'd2 && entry_before_s7.cancel_gate)) &&
      entry_final_s7.cancels == entry_before_s7.cancels + 2'd1 && !entry_final_s7.cancel_expired &&
      entry_final_s7.cancel_gate == entry_before_s7.cancel_gate)
  else $error("pl_lane_core_checker: cancel admitted over an outstanding cancel, or counted wrong");

  assert property (@(posedge clk) disable iff (!rst_n) walk_commit_s7 |-> cancel_open_s7 &&
      !entry_before_s7.cancel_gate && entry_final_s7.cancels == entry_before_s7.cancels + 2'd1 &&
      !entry_final_s7.cancel_expired && entry_final_s7.cancel_gate)
  else $error("pl_lane_core_checker: gate cancel over an outstanding cancel, or counted wrong");

  // An answer that leaves a cancel outstanding keeps the expired bit and gate mark
  logic answer_commit_s7;
  pl_dc_rec_t record_s7;

  assign record_s7 = op_s7.payload.dropcopy.record;
  assign answer_commit_s7 = valid_s7 && commit_s7_q && op_s7.source == SRC_DROPCOPY &&
      (record_s7.rtype == DC_CANCEL_REJECT || (record_s7.rtype == DC_CANCELLED && record_s7.solicited));

  assert property (@(posedge clk) disable iff (!rst_n) answer_commit_s7 &&
      entry_before_s7.cancels > 2'd1 |-> entry_final_s7.cancels == entry_before_s7.cancels - 2'd1 &&
      entry_final_s7.cancel_expired == entry_before_s7.cancel_expired &&
      entry_final_s7.cancel_gate == entry_before_s7.cancel_gate)
  else $error("pl_lane_core_checker: answer that leaves a cancel outstanding changed its bits");

  // An unwound cancel leaves the ones before it expired, and changes nothing at a count of 0
  logic unwind_commit_s7;

  assign unwind_commit_s7 = valid_s7 && commit_s7_q && op_s7.source == SRC_UNWIND &&
      op_s7.payload.unwind.unwind.mtype == MSG_CANCEL;

  assert property (@(posedge clk) disable iff (!rst_n) unwind_commit_s7 &&
      entry_before_s7.cancels > 2'd1 |-> entry_final_s7.cancels == entry_before_s7.cancels - 2'd1 &&
      entry_final_s7.cancel_expired && entry_final_s7.cancel_gate == entry_before_s7.cancel_gate)
  else $error("pl_lane_core_checker: unwind that leaves a cancel outstanding did not mark it expired");

  assert property (@(posedge clk) disable iff (!rst_n) unwind_commit_s7 &&
      entry_before_s7.cancels == 2'd0 |-> entry_final_s7 == entry_before_s7)
  else $error("pl_lane_core_checker: unwind changed an entry with no cancel outstanding");

  // Handles taken by the last decisions
  logic [REUSE_DEPTH-2:0]               reuse_valid_q;
  logic [REUSE_DEPTH-2:0][HANDLE_W-1:0] reuse_handle_q;
  logic                                 report_reused_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reuse_valid_q <= '0;
    end else begin
      reuse_valid_q <= {reuse_valid_q[REUSE_DEPTH-3:0], allocate_s7_q};
    end
  end

  always_ff @(posedge clk) begin
    reuse_handle_q <= {reuse_handle_q[REUSE_DEPTH-3:0], allocated_handle_s7};
  end

  always_comb begin
    report_reused_s6 = allocate_s7_q && allocated_handle_s7 == op_s6.handle;
    for (int unsigned i = 0; i < REUSE_DEPTH - 1; i++) begin
      report_reused_s6 |= reuse_valid_q[i] && reuse_handle_q[i] == op_s6.handle;
    end
  end

  // A report decided within 8 cycles of a new order taking its handle belongs to the order
  // before, and must be discarded. A report is decided at most 8 cycles after the record that
  // freed its handle, and the new order's own report at least 16 cycles after its decision.
  assert property (@(posedge clk) disable iff (!rst_n) valid_s6 && op_s6.source == SRC_DEADLINE &&
      report_reused_s6 |-> !decide_trip_s6)
  else
    $error(
        "pl_lane_core_checker: missed-deadline report tripped on a handle a new order just took"
    );

endmodule
