// Kill controller checker

module pl_kill_checker
  import pl_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            init_done,
    input logic           [   NUM_SCOPES-1:0]              trip_hit_s1,
    input logic           [   NUM_SCOPES-1:0]              reset_hit_s1,
    input logic           [   NUM_SCOPES-1:0]              arm_hit_s1,
    input logic           [   NUM_SCOPES-1:0]              tripped_q,
    input logic           [   NUM_SCOPES-1:0]              cancel_only_q,
    input pl_kill_state_t                                  kill_state,
    input logic           [   NUM_SCOPES-1:0][        1:0] kill_reg_scope_state,
    input logic           [              1:0]              reg_kill_trip_valid,
    input logic           [              1:0][SCOPE_W-1:0] reg_kill_trip_scope,
    input logic           [ NUM_SESSIONS-1:0]              echo_kill_trip_valid,
    input pl_trip_t       [ NUM_SESSIONS-1:0]              echo_kill_trip,
    input logic           [ NUM_SESSIONS-1:0]              echo_kill_clear,
    input logic           [    NUM_LANES-1:0]              lane_kill_trip_valid,
    input pl_trip_t       [    NUM_LANES-1:0]              lane_kill_trip,
    input logic                                            mem_kill_trip_valid,
    input pl_trip_t                                        mem_kill_trip,
    input logic                                            mem_kill_held,
    input logic           [   NUM_SCOPES-1:0]              cause_clear_s1,
    input logic           [NUM_WATCHDOGS-1:0]              wdog_kill_expire,
    input logic           [   NUM_SESSIONS:0]              action_q,
    input logic           [   NUM_SCOPES-1:0]              kill_action,
    input logic           [    TIMEOUT_W-1:0]              walk_timeout,
    input logic           [ NUM_SESSIONS-1:0]              walk_session_clear,
    input logic           [ NUM_SESSIONS-1:0]              session_inhibit
);

  localparam int unsigned KILL_INPUT_CYCLES = 2;

  logic [NUM_SCOPES-1:0] trip_input;
  logic initialized_q;
  logic [NUM_SCOPES-1:0] state_tripped;
  logic [NUM_SCOPES-1:0] state_cancel_only;
  logic joins;
  logic joined_q;
  logic [NUM_SESSIONS:0] inhibit_scope;
  logic [NUM_SESSIONS:0] inhibit_scope_trip;
  logic [NUM_SESSIONS:0] inhibit_scope_trip_action;
  logic [NUM_SESSIONS:0][TIMEOUT_W:0] since_trip_q;
  logic [NUM_SESSIONS:0][TIMEOUT_W-1:0] timeout_at_trip_q;
  logic [NUM_SESSIONS:0] timed_out;

  // Initialization seen done in the previous cycle, out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      initialized_q <= 1'b0;
    end else begin
      initialized_q <= init_done;
    end
  end

  // Trips presented at the inputs this cycle
  always_comb begin
    trip_input = '0;
    for (int unsigned p = 0; p < 2; p++) begin
      if (reg_kill_trip_valid[p] && reg_kill_trip_scope[p] < SCOPE_W'(NUM_SCOPES)) begin
        trip_input[reg_kill_trip_scope[p]] = 1'b1;
      end
    end
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      if (echo_kill_trip_valid[s] && echo_kill_trip[s].scope < SCOPE_W'(NUM_SCOPES)) begin
        trip_input[echo_kill_trip[s].scope] = 1'b1;
      end
    end
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_kill_trip_valid[lane] && lane_kill_trip[lane].scope < SCOPE_W'(NUM_SCOPES)) begin
        trip_input[lane_kill_trip[lane].scope] = 1'b1;
      end
    end
    if (mem_kill_trip_valid && mem_kill_trip.scope < SCOPE_W'(NUM_SCOPES)) begin
      trip_input[mem_kill_trip.scope] = 1'b1;
    end
    for (int unsigned w = 0; w < NUM_WATCHDOGS; w++) begin
      if (wdog_kill_expire[w]) begin
        if (w < WDOG_DESK) begin
          trip_input[SCOPE_PORT_BASE+w] = 1'b1;
        end else if (w >= WDOG_ECHO_BASE && w < WDOG_REFPRICE) begin
          trip_input[SCOPE_SESSION_BASE+w-WDOG_ECHO_BASE] = 1'b1;
        end else begin
          trip_input[SCOPE_GLOBAL] = 1'b1;
        end
      end
    end
  end

  // Kill state as seen by the lane and egress
  assign state_tripped = {
    kill_state.global_tripped,
    kill_state.session_tripped,
    kill_state.account_tripped,
    kill_state.port_tripped
  };
  assign state_cancel_only = {
    kill_state.global_cancel_only,
    kill_state.session_cancel_only,
    kill_state.account_cancel_only,
    kill_state.port_cancel_only
  };

  // Session scopes then global, as the inhibit outputs see them
  assign inhibit_scope = {tripped_q[SCOPE_GLOBAL], tripped_q[SCOPE_SESSION_BASE+:NUM_SESSIONS]};
  assign inhibit_scope_trip = {
    trip_hit_s1[SCOPE_GLOBAL], trip_hit_s1[SCOPE_SESSION_BASE+:NUM_SESSIONS]
  };
  assign inhibit_scope_trip_action = {
    kill_action[SCOPE_GLOBAL], kill_action[SCOPE_SESSION_BASE+:NUM_SESSIONS]
  };

  // Cycles since each inhibit scope's latest trip, and the walk timeout in force at it
  for (genvar i = 0; i <= NUM_SESSIONS; i++) begin : g_since_trip
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_trip_q[i]      <= '0;
        timeout_at_trip_q[i] <= '0;
      end else if (inhibit_scope_trip[i]) begin
        since_trip_q[i]      <= '0;
        timeout_at_trip_q[i] <= walk_timeout;
      end else if (since_trip_q[i] != '1) begin
        since_trip_q[i] <= since_trip_q[i] + 1'b1;
      end
    end

    assign timed_out[i] = inhibit_scope[i] && timeout_at_trip_q[i] != '0 &&
        since_trip_q[i] >= (TIMEOUT_W + 1)'(timeout_at_trip_q[i]);
  end

  // A cancel-on-kill trip joining the walk in the previous cycle
  assign joins = |(trip_hit_s1 & kill_action);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joined_q <= 1'b0;
    end else begin
      joined_q <= joins;
    end
  end

  // Input trips carry a scope that exists
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_kill_trip_valid[lane] |-> lane_kill_trip[lane].scope < SCOPE_W'(NUM_SCOPES))
    else $error("pl_kill_checker: lane %0d trip names no scope", lane);
  end

  // A memory trip names global, and global's cause stays set while the record is held
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_kill_trip_valid |-> mem_kill_trip.scope == SCOPE_W'(SCOPE_GLOBAL))
  else $error("pl_kill_checker: memory trip names another scope");

  assert property (@(posedge clk) disable iff (!rst_n)
      mem_kill_held |-> !cause_clear_s1[SCOPE_GLOBAL])
  else $error("pl_kill_checker: global cause clear while the memory error is held");

  assert property (@(posedge clk) disable iff (!rst_n)
      mem_kill_held |-> !reset_hit_s1[SCOPE_GLOBAL])
  else $error("pl_kill_checker: global reset while the memory error is held");

  // Two lane trips of one cycle both reach the latches in the next
  assert property (@(posedge clk) disable iff (!rst_n) &lane_kill_trip_valid |=> trip_hit_s1[$past(
      lane_kill_trip[0].scope
  )] && trip_hit_s1[$past(
      lane_kill_trip[1].scope
  )])
  else $error("pl_kill_checker: one of two lane trips in a cycle was lost");

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_echo
    assert property (@(posedge clk) disable iff (!rst_n)
        echo_kill_trip_valid[s] |-> echo_kill_trip[s].scope == SCOPE_W'(SCOPE_SESSION_BASE + s))
    else $error("pl_kill_checker: echo trip of session %0d names another scope", s);

    // The cause level must fall by the time the trip reaches the scope latch
    assert property (@(posedge clk) disable iff (!rst_n)
        echo_kill_trip_valid[s] |-> ##[0:1] !echo_kill_clear[s])
    else $error("pl_kill_checker: echo clear still high after trip of session %0d", s);

    // Once initialized, inhibit only under a tripped session or global scope, and always
    // under an inhibit-only one
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done && initialized_q && session_inhibit[s] |->
        tripped_q[SCOPE_SESSION_BASE+s] || tripped_q[SCOPE_GLOBAL])
    else $error("pl_kill_checker: session_inhibit %0d high with its scopes not tripped", s);

    assert property (@(posedge clk) disable iff (!rst_n)
        init_done && initialized_q && (
        (tripped_q[SCOPE_SESSION_BASE+s] && action_q[s] == ACTION_INHIBIT) ||
        (tripped_q[SCOPE_GLOBAL] && action_q[NUM_SESSIONS] == ACTION_INHIBIT)) |->
        session_inhibit[s])
    else $error("pl_kill_checker: session_inhibit %0d low under an inhibit-only trip", s);

    assert property (@(posedge clk) disable iff (!rst_n) !init_done |=> session_inhibit[s])
    else $error("pl_kill_checker: session_inhibit %0d low before init done", s);

    // A completed walk or the walk timeout raises the output of a scope that stays tripped
    for (genvar i = 0; i <= NUM_SESSIONS; i++) begin : g_raise
      if (i == s || i == NUM_SESSIONS) begin : g_applies
        assert property (@(posedge clk) disable iff (!rst_n)
            inhibit_scope[i] && (walk_session_clear[s] || timed_out[i]) ##1 inhibit_scope[i]
            |-> session_inhibit[s])
        else $error("pl_kill_checker: session_inhibit %0d not raised by scope %0d's walk", s, i);
      end
    end

    // A join drops an output held only by a completed walk in the cycle after its state change
    assert property (@(posedge clk) disable iff (!rst_n)
        joined_q && init_done && !(
        (inhibit_scope[s] && (action_q[s] == ACTION_INHIBIT || timed_out[s])) ||
        (inhibit_scope[NUM_SESSIONS] && (action_q[NUM_SESSIONS] == ACTION_INHIBIT ||
        timed_out[NUM_SESSIONS])) ||
        (inhibit_scope_trip[s] && inhibit_scope_trip_action[s] == ACTION_INHIBIT) ||
        (inhibit_scope_trip[NUM_SESSIONS] &&
        inhibit_scope_trip_action[NUM_SESSIONS] == ACTION_INHIBIT)) |=> !session_inhibit[s])
    else $error("pl_kill_checker: session_inhibit %0d held through a join of the walk", s);
  end

  for (genvar i = 0; i < NUM_SCOPES; i++) begin : g_scope
    // One state at a time
    assert property (@(posedge clk) disable iff (!rst_n) !(tripped_q[i] && cancel_only_q[i]))
    else $error("pl_kill_checker: scope %0d both tripped and cancel-only", i);

    // Kill state and scope state registers agree with the latches
    assert property (@(posedge clk) disable iff (!rst_n)
        state_tripped[i] == tripped_q[i] && state_cancel_only[i] == cancel_only_q[i])
    else $error("pl_kill_checker: kill_state disagrees with scope %0d", i);

    assert property (@(posedge clk) disable iff (!rst_n)
        kill_reg_scope_state[i] == (tripped_q[i] ? SCOPE_TRIPPED :
                                    cancel_only_q[i] ? SCOPE_CANCEL_ONLY : SCOPE_ARMED))
    else $error("pl_kill_checker: scope state register disagrees with scope %0d", i);

    // Only a trip closes a scope, only a reset makes it cancel-only, only an arm opens it
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        tripped_q[i]
    ) && tripped_q[i] |-> $past(
        trip_hit_s1[i]
    ))
    else $error("pl_kill_checker: scope %0d tripped without a cause", i);

    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        cancel_only_q[i]
    ) && cancel_only_q[i] |-> $past(
        reset_hit_s1[i]
    ) && $past(
        tripped_q[i]
    ))
    else $error("pl_kill_checker: scope %0d became cancel-only without a reset", i);

    assert property (@(posedge clk) disable iff (!rst_n) $past(
        tripped_q[i]
    ) && !tripped_q[i] |-> cancel_only_q[i])
    else $error("pl_kill_checker: scope %0d left TRIPPED other than to CANCEL_ONLY", i);

    assert property (@(posedge clk) disable iff (!rst_n) $past(
        cancel_only_q[i]
    ) && !cancel_only_q[i] && !tripped_q[i] |-> $past(
        arm_hit_s1[i]
    ))
    else $error("pl_kill_checker: scope %0d armed without an ARM", i);

    // Fixed trip path: an input trip shows in the kill state two cycles later
    assert property (@(posedge clk) disable iff (!rst_n)
        trip_input[i] |-> ##KILL_INPUT_CYCLES state_tripped[i])
    else
      $error(
          "pl_kill_checker: scope %0d not closed %0d cycles after its trip", i, KILL_INPUT_CYCLES
      );
  end

endmodule
