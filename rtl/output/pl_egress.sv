// Egress mux

module pl_egress
  import pl_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic             [       TOD_W-1:0]       tod,
    input  pl_kill_state_t                            kill_state,
    input  logic             [   NUM_LANES-1:0]       lane_egr_valid,
    input  pl_egress_entry_t [   NUM_LANES-1:0]       lane_egr_entry,
    output logic             [NUM_SESSIONS-1:0]       egress_tvalid,
    input  logic             [NUM_SESSIONS-1:0]       egress_tready,
    output logic             [NUM_SESSIONS-1:0][63:0] egress_tdata,
    output logic             [NUM_SESSIONS-1:0]       egress_tlast,
    input  logic             [NUM_SESSIONS-1:0]       echo_egr_hold,
    output logic             [NUM_SESSIONS-1:0][ 1:0] egr_arb_credit_count,
    output logic                                      egr_lane_unwind_valid,
    output pl_unwind_t                                egr_lane_unwind,
    input  logic                                      lane_egr_unwind_ready,
    output logic             [NUM_SESSIONS-1:0]       egr_rsp_valid,
    input  logic             [NUM_SESSIONS-1:0]       egr_rsp_ready,
    output pl_rsp_req_t      [NUM_SESSIONS-1:0]       egr_rsp,
    output logic             [NUM_SESSIONS-1:0]       egr_stats_gate_cancel,
    output logic             [NUM_SESSIONS-1:0]       egr_kill_gate_done,
    output logic                                      egr_kill_unwind_idle,
    output logic             [NUM_SESSIONS-1:0]       egr_wheel_start_valid,
    output logic             [NUM_SESSIONS-1:0][HANDLE_W-1:0] egr_wheel_start_handle,
    output logic             [NUM_SESSIONS-1:0]       egr_wheel_start_cancel,
    input  logic             [NUM_SESSIONS-1:0]       wheel_egr_hold
);

  localparam int unsigned CREDIT_COUNT_W = 2;

  logic       [     STAMP_W-1:0]                     kill_stamp;

  // Lane writes
  logic             [   NUM_LANES-1:0]                     write_closed;
  logic             [   NUM_LANES-1:0]                     write_dead;
  logic             [NUM_SESSIONS-1:0]                     session_write;
  logic             [NUM_SESSIONS-1:0]                     session_dead;
  pl_egress_entry_t [NUM_SESSIONS-1:0]                     session_entry;

  // Session queues
  logic             [NUM_SESSIONS-1:0]                     session_unwind_valid;
  pl_unwind_t       [NUM_SESSIONS-1:0]                     session_unwind;
  logic             [NUM_SESSIONS-1:0]                     session_unwind_ready;
  logic             [NUM_SESSIONS-1:0]                     session_release;
  logic             [NUM_SESSIONS-1:0]                     session_gate_cancel;
  logic             [NUM_SESSIONS-1:0]                     session_gate_done;

  // Unwind output
  logic                                                    unwind_valid_q;
  pl_unwind_t                                              unwind_q;
  logic                                                    unwind_load_ok;
  logic             [NUM_SESSIONS-1:0]                     unwind_grant;
  logic                                                    unwind_load;
  pl_unwind_t                                              unwind_next;
  logic             [   SESSION_W-1:0]                     unwind_last_q;

  // Credits and statistics
  logic             [NUM_SESSIONS-1:0][CREDIT_COUNT_W-1:0] credit_count_q;
  logic             [NUM_SESSIONS-1:0]                     gate_cancel_q;
  logic             [NUM_SESSIONS-1:0]                     gate_done_q;
  logic                                                    unwind_idle_q;

  assign kill_stamp = tod[STAMP_W-1:0];

  // Mark a lane write dead when its scope is already closed
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    pl_egress_scope u_write_scope (
        .kill_state(kill_state),
        .mtype     (lane_egr_entry[lane].msg.mtype),
        .port      (lane_egr_entry[lane].msg.port),
        .account   (lane_egr_entry[lane].msg.account),
        .session   (lane_egr_entry[lane].msg.session),
        .gate      (lane_egr_entry[lane].gate),
        .closed    (write_closed[lane])
    );

    assign write_dead[lane] = lane_egr_valid[lane] && write_closed[lane];
  end

  // Steer each write to its session. The two writes of a cycle never share a session.
  always_comb begin
    session_write = '0;
    session_dead  = '0;
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      session_entry[s] = lane_egr_entry[0];
    end
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_egr_valid[lane]) begin
        session_entry[lane_egr_entry[lane].msg.session] = lane_egr_entry[lane];
      end
      session_write[lane_egr_entry[lane].msg.session] |= lane_egr_valid[lane];
      session_dead[lane_egr_entry[lane].msg.session]  |= write_dead[lane];
    end
  end

  // Queue each session
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    pl_egress_session #(
        .SESSION(s)
    ) u_session (
        .clk              (clk),
        .rst_n            (rst_n),
        .kill_stamp       (kill_stamp),
        .kill_state       (kill_state),
        .write_valid      (session_write[s]),
        .write_dead       (session_dead[s]),
        .write_entry      (session_entry[s]),
        .hold             (echo_egr_hold[s] || wheel_egr_hold[s]),
        .egress_tvalid    (egress_tvalid[s]),
        .egress_tready    (egress_tready[s]),
        .egress_tdata     (egress_tdata[s]),
        .egress_tlast     (egress_tlast[s]),
        .rsp_valid        (egr_rsp_valid[s]),
        .rsp_ready        (egr_rsp_ready[s]),
        .rsp              (egr_rsp[s]),
        .unwind_valid     (session_unwind_valid[s]),
        .unwind           (session_unwind[s]),
        .unwind_ready     (session_unwind_ready[s]),
        .release_credit   (session_release[s]),
        .gate_cancel_start(session_gate_cancel[s]),
        .gate_cancel_done (session_gate_done[s]),
        .wheel_start       (egr_wheel_start_valid[s]),
        .wheel_start_handle(egr_wheel_start_handle[s]),
        .wheel_start_cancel(egr_wheel_start_cancel[s])
    );
  end

  // Send unwinds of dead entries round robin
  assign unwind_load_ok = !unwind_valid_q || lane_egr_unwind_ready;

  always_comb begin
    logic [SESSION_W-1:0] candidate;
    unwind_grant = '0;
    for (int offset = NUM_SESSIONS; offset >= 1; offset--) begin
      candidate = unwind_last_q + SESSION_W'(offset);
      if (session_unwind_valid[candidate]) begin
        unwind_grant = '0;
        unwind_grant[candidate] = 1'b1;
      end
    end
  end

  assign session_unwind_ready = unwind_load_ok ? unwind_grant : '0;
  assign unwind_load = |session_unwind_ready;

  always_comb begin
    unwind_next = session_unwind[0];
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (unwind_grant[s]) begin
        unwind_next = session_unwind[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unwind_valid_q <= 1'b0;
    end else if (unwind_load_ok) begin
      unwind_valid_q <= unwind_load;
    end
  end

  always_ff @(posedge clk) begin
    if (unwind_load) begin
      unwind_q <= unwind_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unwind_last_q <= '0;
    end else if (unwind_load) begin
      unwind_last_q <= unwind_next.session;
    end
  end

  assign egr_lane_unwind_valid = unwind_valid_q;
  assign egr_lane_unwind = unwind_q;

  // Return credits for entries leaving a queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count_q <= '0;
      gate_cancel_q  <= '0;
      gate_done_q    <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        credit_count_q[s] <= CREDIT_COUNT_W'(session_release[s]);
      end
      gate_cancel_q <= session_gate_cancel;
      gate_done_q   <= session_gate_done;
    end
  end

  // Tell the walk when no dead entry still owes the lane an unwind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unwind_idle_q <= 1'b0;
    end else begin
      unwind_idle_q <= !(|session_unwind_valid) && !unwind_valid_q;
    end
  end

  assign egr_arb_credit_count  = credit_count_q;
  assign egr_stats_gate_cancel = gate_cancel_q;
  assign egr_kill_gate_done    = gate_done_q;
  assign egr_kill_unwind_idle  = unwind_idle_q;

endmodule
