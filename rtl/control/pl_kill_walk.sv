// Mass-cancel walk

module pl_kill_walk
  import pl_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [  NUM_SCOPES-1:0] kill_action,
    input  logic [   TIMEOUT_W-1:0] walk_timeout,
    input  logic [  NUM_SCOPES-1:0] trip_hit,
    input  logic [      HANDLE_W:0] lane_kill_handle_count,
    input  logic                    egr_kill_unwind_idle,
    output logic                    kill_lane_walk_valid,
    output logic [    HANDLE_W-1:0] kill_lane_walk_handle,
    input  logic                    lane_kill_walk_ready,
    output logic [  NUM_SCOPES-1:0] kill_lane_walked,
    input  logic                    lane_kill_walk_done,
    input  logic                    lane_kill_walk_left,
    input  logic                    lane_kill_walk_sent,
    input  logic [   SESSION_W-1:0] lane_kill_walk_session,
    input  logic [NUM_SESSIONS-1:0] egr_kill_gate_done,
    output logic                    walk_active,
    output logic [  NUM_SCOPES-1:0] walk_scopes,
    output logic [NUM_SESSIONS-1:0] walk_session_clear
);

  localparam int unsigned FLUSH_W = 3;
  localparam int unsigned OUTSTANDING_W = 5;
  localparam int unsigned PENDING_W = 4;
  localparam int unsigned COUNT_W = HANDLE_W + 1;

  // Dropped writes reach the egress unwind queues within 3 cycles of the kill state
  // change, so the unwind idle flag is trusted only after this many cycles.
  localparam logic [FLUSH_W-1:0] FLUSH_CYCLES = FLUSH_W'(6);

  typedef enum logic [1:0] {
    WALK_IDLE  = 2'd0,
    WALK_FLUSH = 2'd1,
    WALK_READ  = 2'd2,
    WALK_DRAIN = 2'd3
  } walk_state_e;

  walk_state_e                                    state_q;
  walk_state_e                                    state_next;
  logic        [   NUM_SCOPES-1:0]                walked_q;
  logic        [   NUM_SCOPES-1:0]                lane_walked_q;
  logic        [      FLUSH_W-1:0]                flush_q;
  logic        [OUTSTANDING_W-1:0]                outstanding_q;
  logic        [      COUNT_W-1:0]                count_q;
  logic        [     HANDLE_W-1:0]                position_q;
  logic        [     HANDLE_W-1:0]                checkpoint_q;
  logic                                           restart_q;
  logic        [ NUM_SESSIONS-1:0]                left_q;
  logic        [ NUM_SESSIONS-1:0]                complete_q;
  logic        [ NUM_SESSIONS-1:0][PENDING_W-1:0] pending_q;
  logic        [    TIMEOUT_W-1:0]                timeout_left_q;
  logic                                           timeout_armed_q;

  logic        [   NUM_SCOPES-1:0]                join_scopes;
  logic                                           scope_joins;
  logic                                           trip_any;
  logic                                           issue;
  logic        [     HANDLE_W-1:0]                position_next;
  logic                                           round_issued;
  logic                                           resume;
  logic                                           settled;
  logic        [ NUM_SESSIONS-1:0]                complete_next;
  logic                                           give_up;
  logic                                           finish;

  // Scopes joining the walk: cancel-on-kill trips, the action read at the trip
  assign join_scopes = trip_hit & kill_action;
  assign scope_joins = |join_scopes;
  assign trip_any = |trip_hit;

  // Give up once the timeout has run out since the last join
  assign give_up = state_q != WALK_IDLE && timeout_armed_q && timeout_left_q == '0 && !scope_joins;

  // Step through the handles ever allocated, wrapping at the top
  assign issue = state_q == WALK_READ && count_q != '0 && !give_up;
  assign position_next = (COUNT_W'(position_q) + 1'b1 == count_q) ? '0 : position_q + 1'b1;
  assign round_issued = issue && lane_kill_walk_ready && position_next == checkpoint_q;

  // Every trip pauses the walk until its flush unwinds have entered the lane
  assign resume = state_q == WALK_FLUSH && flush_q == '0 && egr_kill_unwind_idle &&
      outstanding_q == '0 && !trip_any;

  // A round is settled once its last read has left the lane
  assign settled = state_q == WALK_DRAIN && outstanding_q == '0;
  assign complete_next = complete_q | ~left_q;
  assign finish = (settled && !scope_joins && (&complete_next)) || (give_up && outstanding_q == '0);

  always_comb begin
    state_next = state_q;
    case (state_q)
      WALK_IDLE: begin
        if (scope_joins) begin
          state_next = WALK_FLUSH;
        end
      end
      WALK_FLUSH: begin
        if (resume) begin
          state_next = (count_q == '0) ? WALK_DRAIN : WALK_READ;
        end
      end
      WALK_READ: begin
        if (scope_joins) begin
          state_next = WALK_FLUSH;
        end else if (count_q == '0 || round_issued) begin
          state_next = WALK_DRAIN;
        end else if (trip_any) begin
          state_next = WALK_FLUSH;
        end
      end
      default: begin
        if (scope_joins) begin
          state_next = WALK_FLUSH;
        end else if (settled) begin
          state_next = WALK_FLUSH;
        end
      end
    endcase
    if (finish) begin
      state_next = WALK_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // Walked scopes, and the copy the lane tests entries against
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_q      <= '0;
      lane_walked_q <= '0;
    end else begin
      if (finish) begin
        walked_q <= '0;
      end else if (scope_joins) begin
        walked_q <= walked_q | join_scopes;
      end
      if (finish) begin
        lane_walked_q <= '0;
      end else if (resume) begin
        lane_walked_q <= walked_q;
      end
    end
  end

  // Count the timeout down from each join. A count down keeps the wide compare off the
  // issue and finish paths, and takes the timeout in force when the scope joined.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_left_q  <= '0;
      timeout_armed_q <= 1'b0;
    end else if (scope_joins) begin
      timeout_left_q  <= walk_timeout;
      timeout_armed_q <= walk_timeout != '0;
    end else if (timeout_left_q != '0) begin
      timeout_left_q <= timeout_left_q - 1'b1;
    end
  end

  // Flush wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= '0;
    end else if (trip_any) begin
      flush_q <= FLUSH_CYCLES;
    end else if (flush_q != '0) begin
      flush_q <= flush_q - 1'b1;
    end
  end

  // Reads handed to the lane and not yet reported
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if ((issue && lane_kill_walk_ready) != lane_kill_walk_done) begin
      outstanding_q <= lane_kill_walk_done ? outstanding_q - 1'b1 : outstanding_q + 1'b1;
    end
  end

  // Highest handle ever allocated, plus one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= lane_kill_handle_count;
    end
  end

  // Position; a scope joining mid-walk starts a new round at the current position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q   <= '0;
      checkpoint_q <= '0;
      restart_q    <= 1'b0;
    end else begin
      if (finish) begin
        position_q <= '0;
      end else if (issue && lane_kill_walk_ready) begin
        position_q <= position_next;
      end
      if (resume && restart_q) begin
        checkpoint_q <= position_q;
      end
      if (scope_joins) begin
        restart_q <= 1'b1;
      end else if (resume) begin
        restart_q <= 1'b0;
      end
    end
  end

  // Sessions left in this round, and sessions complete
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q     <= '0;
      complete_q <= '0;
    end else begin
      if ((resume && restart_q) || settled) begin
        left_q <= '0;
      end else if (lane_kill_walk_done && lane_kill_walk_left) begin
        left_q[lane_kill_walk_session] <= 1'b1;
      end
      if (scope_joins) begin
        complete_q <= '0;
      end else if (settled) begin
        complete_q <= complete_next;
      end
    end
  end

  // Gate cancels written and not yet out of the egress FIFO
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_pending
    logic written;

    assign written = lane_kill_walk_done && lane_kill_walk_sent &&
        lane_kill_walk_session == SESSION_W'(s);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[s] <= '0;
      end else if (written != egr_kill_gate_done[s]) begin
        pending_q[s] <= written ? pending_q[s] + 1'b1 : pending_q[s] - 1'b1;
      end
    end

    assign walk_session_clear[s] = complete_q[s] && pending_q[s] == '0;
  end

  assign kill_lane_walk_valid  = issue;
  assign kill_lane_walk_handle = position_q;
  assign kill_lane_walked      = lane_walked_q;
  assign walk_active           = state_q != WALK_IDLE;
  assign walk_scopes           = walked_q;

endmodule
