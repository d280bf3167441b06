// Lane walk checker

module pl_lane_walk_checker
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic             [  NUM_SCOPES-1:0] kill_lane_walked,
    input logic                                valid_s7,
    input pl_lane_op_t                         op_s7,
    input logic                                commit_s7,
    input pl_order_entry_t                     before_s7,
    input logic                                lane_egr_valid,
    input pl_egress_entry_t                    lane_egr_entry,
    input logic             [NUM_SESSIONS-1:0] lane_arb_gate_request,
    input logic             [NUM_SESSIONS-1:0] arb_lane_gate_grant,
    input logic                                lane_kill_walk_done,
    input logic                                lane_kill_walk_sent
);

  logic [NUM_SCOPES-1:0] walked_q;
  logic                  walked_scope_s7;
  logic                  gate_ok_s7;
  logic                  gate_write_s7;
  logic                  gate_ok_q;
  logic                  gate_write_q;
  logic [ SESSION_W-1:0] session_q;
  logic [  HANDLE_W-1:0] handle_q;

  // The lane tests entries against the walked set one cycle late; the set changes only
  // while no walk read is in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_q <= '0;
    end else begin
      walked_q <= kill_lane_walked;
    end
  end

  // A committed walk read must have found a live order of a walked scope with no cancel
  // outstanding, or only expired strategy cancels
  assign walked_scope_s7 = walked_q[SCOPE_PORT_BASE+32'(before_s7.port)] ||
      walked_q[SCOPE_ACCOUNT_BASE+32'(before_s7.account)] ||
      walked_q[SCOPE_SESSION_BASE+32'(before_s7.session)] || walked_q[SCOPE_GLOBAL];
  assign gate_write_s7 = valid_s7 && op_s7.source == SRC_WALK && commit_s7;
  assign gate_ok_s7 = before_s7.state == ORDER_LIVE && walked_scope_s7 &&
      !before_s7.cancel_gate && (before_s7.cancels == 2'd0 || before_s7.cancel_expired);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_write_q <= 1'b0;
    end else begin
      gate_write_q <= gate_write_s7;
    end
  end

  always_ff @(posedge clk) begin
    gate_ok_q <= gate_ok_s7;
    session_q <= before_s7.session;
    handle_q  <= op_s7.handle;
  end

  assert property (@(posedge clk) disable iff (!rst_n) gate_write_s7 |-> gate_ok_s7)
  else $error("pl_lane_walk_checker: gate cancel for an entry the walk must pass over");

  // Every gate cancel written comes from a committed walk read, for the order's session
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_egr_valid && lane_egr_entry.gate |-> gate_write_q && gate_ok_q &&
      lane_egr_entry.msg.mtype == MSG_GATE_CANCEL && lane_egr_entry.msg.seq == '0 &&
      lane_egr_entry.msg.session == session_q && lane_egr_entry.handle == handle_q &&
      lane_egr_entry.msg.token[HANDLE_W-1:0] == handle_q)
  else $error("pl_lane_walk_checker: gate cancel written without its walk read");

  assert property (@(posedge clk) disable iff (!rst_n)
      gate_write_q |-> lane_egr_valid && lane_egr_entry.gate)
  else $error("pl_lane_walk_checker: committed walk read wrote no gate cancel");

  // The walk reports exactly the gate cancels written
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_egr_valid && lane_egr_entry.gate) == (lane_kill_walk_done && lane_kill_walk_sent))
  else $error("pl_lane_walk_checker: walk report disagrees with the gate cancels written");

  // One gate credit a cycle, granted only when asked
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_arb_gate_request))
  else $error("pl_lane_walk_checker: gate credit asked for two sessions");

  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_lane_gate_grant & ~lane_arb_gate_request) == '0)
  else $error("pl_lane_walk_checker: gate credit granted without a request");

endmodule
