// Lane walk reads

module pl_lane_walk
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic            [  NUM_SCOPES-1:0] kill_lane_walked,
    input  logic                               lane_walk_valid_s2,
    input  logic                               lane_walk_current_s2,
    input  pl_order_entry_t                    lane_walk_entry_s2,
    output logic            [NUM_SESSIONS-1:0] lane_arb_gate_request,
    input  logic            [NUM_SESSIONS-1:0] arb_lane_gate_grant,
    output logic                               walk_lane_commit_s6,
    output logic                               lane_kill_walk_done,
    output logic                               lane_kill_walk_left,
    output logic                               lane_kill_walk_sent,
    output logic            [   SESSION_W-1:0] lane_kill_walk_session
);

  localparam int unsigned FIRST = 3;
  localparam int unsigned LAST = 8;

  logic [NUM_SCOPES-1:0]                walked_q;
  logic                                 walked_scope_s2;
  logic                                 want_s2;

  logic [    LAST:FIRST]                walk_q;
  logic [    LAST:FIRST]                want_q;
  logic [  LAST:FIRST+1]                granted_q;
  logic [    LAST:FIRST][SESSION_W-1:0] session_q;
  logic                                 granted_s3;

  // Hold the walked scopes next to the lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_q <= '0;
    end else begin
      walked_q <= kill_lane_walked;
    end
  end

  // Decide whether the entry needs a gate cancel: none outstanding, or only expired strategy
  // cancels. An entry of a handle its lane has not allocated since reset is stale.
  assign walked_scope_s2 = walked_q[SCOPE_PORT_BASE+32'(lane_walk_entry_s2.port)] ||
      walked_q[SCOPE_ACCOUNT_BASE+32'(lane_walk_entry_s2.account)] ||
      walked_q[SCOPE_SESSION_BASE+32'(lane_walk_entry_s2.session)] || walked_q[SCOPE_GLOBAL];
  assign want_s2 = lane_walk_current_s2 && lane_walk_entry_s2.state == ORDER_LIVE &&
      walked_scope_s2 && !lane_walk_entry_s2.cancel_gate &&
      (lane_walk_entry_s2.cancels == 2'd0 || lane_walk_entry_s2.cancel_expired);

  // Ask for the session credit from a register, because the grant comes back at once
  always_comb begin
    lane_arb_gate_request = '0;
    lane_arb_gate_request[session_q[FIRST]] = walk_q[FIRST] && want_q[FIRST];
  end

  assign granted_s3 = |(lane_arb_gate_request & arb_lane_gate_grant);

  // Carry each walk read to the output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= '0;
    end else begin
      walk_q <= {walk_q[LAST-1:FIRST], lane_walk_valid_s2};
    end
  end

  always_ff @(posedge clk) begin
    if (lane_walk_valid_s2) begin
      want_q[FIRST]    <= want_s2;
      session_q[FIRST] <= lane_walk_entry_s2.session;
    end
    if (walk_q[FIRST]) begin
      granted_q[FIRST+1] <= granted_s3;
    end
  end

  for (genvar s = FIRST + 1; s <= LAST; s++) begin : g_carry
    always_ff @(posedge clk) begin
      if (walk_q[s-1]) begin
        want_q[s]    <= want_q[s-1];
        session_q[s] <= session_q[s-1];
      end
    end

    if (s > FIRST + 1) begin : g_grant
      always_ff @(posedge clk) begin
        if (walk_q[s-1]) begin
          granted_q[s] <= granted_q[s-1];
        end
      end
    end
  end

  assign walk_lane_commit_s6 = walk_q[6] && granted_q[6];

  // Report each read in the cycle its gate cancel is written
  assign lane_kill_walk_done = walk_q[LAST];
  assign lane_kill_walk_left = walk_q[LAST] && want_q[LAST] && !granted_q[LAST];
  assign lane_kill_walk_sent = walk_q[LAST] && want_q[LAST] && granted_q[LAST];
  assign lane_kill_walk_session = session_q[LAST];

endmodule
