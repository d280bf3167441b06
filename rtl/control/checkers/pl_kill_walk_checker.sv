// Mass-cancel walk checker

module pl_kill_walk_checker
  import pl_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic [             1:0]      state_q,
    input logic [  NUM_SCOPES-1:0]      walked_q,
    input logic [  NUM_SCOPES-1:0]      lane_walked_q,
    input logic [             4:0]      outstanding_q,
    input logic [      HANDLE_W:0]      count_q,
    input logic [    HANDLE_W-1:0]      position_q,
    input logic [NUM_SESSIONS-1:0][3:0] pending_q,
    input logic                         kill_lane_walk_valid,
    input logic                         lane_kill_walk_ready,
    input logic                         lane_kill_walk_done,
    input logic [NUM_SESSIONS-1:0]      egr_kill_gate_done,
    input logic [   TIMEOUT_W-1:0]      walk_timeout,
    input logic [  NUM_SCOPES-1:0]      kill_action,
    input logic [  NUM_SCOPES-1:0]      trip_hit,
    input logic                         finish
);

  localparam logic [1:0] WALK_IDLE = 2'd0;

  logic                 joins;
  logic [  TIMEOUT_W:0] since_join_q;
  logic [TIMEOUT_W-1:0] timeout_at_join_q;
  logic                 timed_out;

  // Cycles since the last cancel-on-kill trip joined, and the timeout in force at that join
  assign joins = |(trip_hit & kill_action);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_join_q      <= '0;
      timeout_at_join_q <= '0;
    end else if (joins) begin
      since_join_q      <= '0;
      timeout_at_join_q <= walk_timeout;
    end else if (since_join_q != '1) begin
      since_join_q <= since_join_q + 1'b1;
    end
  end

  assign timed_out = state_q != WALK_IDLE && timeout_at_join_q != '0 && !joins &&
      since_join_q >= (TIMEOUT_W + 1)'(timeout_at_join_q);

  // Reads name handles that have been allocated
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_lane_walk_valid |-> {1'b0, position_q} < count_q)
  else $error("pl_kill_walk_checker: walk read beyond the highest handle allocated");

  // Idle means no scope walked and no read in flight
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == WALK_IDLE |-> walked_q == '0 && lane_walked_q == '0 && outstanding_q == '0 &&
      !kill_lane_walk_valid)
  else $error("pl_kill_walk_checker: idle walk with scopes or reads left");

  // A running walk has scopes, and an idle one none
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == WALK_IDLE) == (walked_q == '0))
  else $error("pl_kill_walk_checker: walked scopes disagree with the walk state");

  // Past the timeout the walk reads nothing more, and ends once its reads are back
  assert property (@(posedge clk) disable iff (!rst_n) timed_out |-> !kill_lane_walk_valid)
  else $error("pl_kill_walk_checker: walk read after the timeout");

  assert property (@(posedge clk) disable iff (!rst_n)
      timed_out && outstanding_q == '0 |=> state_q == WALK_IDLE && walked_q == '0)
  else $error("pl_kill_walk_checker: walk not ended after its timeout");

  // Without the timeout, only completion ends the walk, after a settled round
  assert property (@(posedge clk) disable iff (!rst_n) finish && !timed_out |-> state_q == 2'd3)
  else $error("pl_kill_walk_checker: walk ended outside a settled round before its timeout");

  // The lane tests against scopes that have joined
  assert property (@(posedge clk) disable iff (!rst_n) (lane_walked_q & ~walked_q) == '0)
  else $error("pl_kill_walk_checker: lane walks a scope that never joined");

  // Every report matches a read handed over, and the walk ends with none in flight
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_kill_walk_done |-> outstanding_q != '0 || (kill_lane_walk_valid && lane_kill_walk_ready))
  else $error("pl_kill_walk_checker: walk report without a read in flight");

  assert property (@(posedge clk) disable iff (!rst_n) finish |-> outstanding_q == '0)
  else $error("pl_kill_walk_checker: walk ended with reads in flight");

  // Gate cancels leave only after they were written, and never more than the FIFO holds
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    assert property (@(posedge clk) disable iff (!rst_n)
        egr_kill_gate_done[s] |-> pending_q[s] != '0)
    else $error("pl_kill_walk_checker: gate cancel of session %0d left without being written", s);

    assert property (@(posedge clk) disable iff (!rst_n) 32'(pending_q[s]) <= EGRESS_FIFO_DEPTH)
    else $error("pl_kill_walk_checker: more gate cancels of session %0d than the FIFO holds", s);
  end

endmodule
