// Egress checker

module pl_egress_checker
  import pl_pkg::*;
#(
    parameter int unsigned DEPTH = EGRESS_FIFO_DEPTH
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic             [   NUM_LANES-1:0]       lane_egr_valid,
    input pl_egress_entry_t [   NUM_LANES-1:0]       lane_egr_entry,
    input logic             [NUM_SESSIONS-1:0]       egress_tvalid,
    input logic             [NUM_SESSIONS-1:0]       egress_tready,
    input logic             [NUM_SESSIONS-1:0][63:0] egress_tdata,
    input logic             [NUM_SESSIONS-1:0]       egress_tlast,
    input logic             [NUM_SESSIONS-1:0][ 1:0] egr_arb_credit_count,
    input logic                                      egr_lane_unwind_valid,
    input pl_unwind_t                                egr_lane_unwind,
    input logic                                      lane_egr_unwind_ready,
    input logic             [NUM_SESSIONS-1:0]       egr_rsp_valid,
    input logic             [NUM_SESSIONS-1:0]       egr_rsp_ready,
    input pl_rsp_req_t      [NUM_SESSIONS-1:0]       egr_rsp,
    input logic             [NUM_SESSIONS-1:0]       session_write,
    input logic             [NUM_SESSIONS-1:0]       session_dead,
    input logic             [NUM_SESSIONS-1:0]       session_release,
    input logic             [   NUM_LANES-1:0]       write_dead
);

  localparam int unsigned HELD_W = $clog2(DEPTH + 1);

  logic [NUM_SESSIONS-1:0][HELD_W-1:0] held_q;
  logic [NUM_SESSIONS-1:0][       1:0] beat_q;
  logic [NUM_SESSIONS-1:0][       3:0] mtype_q;

  // Check the egress streams
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    pl_axis_checker #(
        .DATA_W(64)
    ) u_egress_axis (
        .clk   (clk),
        .rst_n (rst_n),
        .tvalid(egress_tvalid[s]),
        .tready(egress_tready[s]),
        .tdata (egress_tdata[s]),
        .tlast (egress_tlast[s])
    );

    // Count beats of each message
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q[s]  <= '0;
        mtype_q[s] <= '0;
      end else if (egress_tvalid[s] && egress_tready[s]) begin
        beat_q[s] <= egress_tlast[s] ? '0 : beat_q[s] + 1'b1;
        if (beat_q[s] == '0) begin
          mtype_q[s] <= egress_tdata[s][3:0];
        end
      end
    end

    // Check that a started message has no gaps and the right length
    assert property (@(posedge clk) disable iff (!rst_n)
        egress_tvalid[s] && egress_tready[s] && !egress_tlast[s] |=> egress_tvalid[s])
    else $error("pl_egress_checker: session %0d message stopped after it started", s);

    assert property (@(posedge clk) disable iff (!rst_n)
        egress_tvalid[s] && beat_q[s] == '0 |-> egress_tdata[s][3:0] inside {
        MSG_NEW, MSG_REPLACE, MSG_CANCEL, MSG_GATE_CANCEL})
    else $error("pl_egress_checker: session %0d sent an unknown message type", s);

    assert property (@(posedge clk) disable iff (!rst_n)
        egress_tvalid[s] && beat_q[s] != '0 |-> egress_tlast[s] == (
        (mtype_q[s] == MSG_NEW || mtype_q[s] == MSG_REPLACE) ? beat_q[s] == 2'd3 : beat_q[s] == 2'd1))
    else $error("pl_egress_checker: session %0d tlast on the wrong beat", s);

    assert property (@(posedge clk) disable iff (!rst_n)
        egress_tvalid[s] && beat_q[s] == '0 |-> !egress_tlast[s])
    else $error("pl_egress_checker: session %0d single-beat message", s);

    // Check the response stream to the response mux
    assert property (@(posedge clk) disable iff (!rst_n)
        egr_rsp_valid[s] && !egr_rsp_ready[s] |=> egr_rsp_valid[s] && $stable(
        egr_rsp[s]
    ))
    else $error("pl_egress_checker: session %0d response changed while stalled", s);

    // Follow entries held through writes and releases, and check that every release
    // comes back as a credit in the next cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[s] <= '0;
      end else begin
        held_q[s] <= held_q[s] + HELD_W'(session_write[s]) - HELD_W'(session_release[s]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        session_write[s] |-> held_q[s] < HELD_W'(DEPTH))
    else $error("pl_egress_checker: session %0d written beyond its credits", s);

    assert property (@(posedge clk) disable iff (!rst_n)
        1'b1 |=> egr_arb_credit_count[s] == 2'($past(
        session_release[s]
    )))
    else $error("pl_egress_checker: session %0d credit count does not match releases", s);

    assert property (@(posedge clk) disable iff (!rst_n) session_dead[s] |-> session_write[s])
    else $error("pl_egress_checker: session %0d dead write not written to its FIFO", s);
  end

  // Check that the two lane writes of a cycle never name one session
  assert property (@(posedge clk) disable iff (!rst_n)
      &lane_egr_valid |-> lane_egr_entry[0].msg.session != lane_egr_entry[1].msg.session)
  else $error("pl_egress_checker: both lanes wrote session %0d", lane_egr_entry[0].msg.session);

  // Check that every lane write goes into its own session's FIFO, and gate cancels live
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_egr_valid[lane] |-> session_write[lane_egr_entry[lane].msg.session])
    else $error("pl_egress_checker: lane %0d write lost", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_egr_valid[lane] && lane_egr_entry[lane].gate |-> !write_dead[lane])
    else $error("pl_egress_checker: lane %0d gate cancel written dead", lane);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      session_write
  ) == $countones(
      lane_egr_valid
  ))
  else $error("pl_egress_checker: queue writes disagree with the lane writes");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      session_dead
  ) == $countones(
      write_dead
  ))
  else $error("pl_egress_checker: dead writes disagree with the closed lane writes");

  // Check the unwind stream
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_lane_unwind_valid && !lane_egr_unwind_ready |=>
      egr_lane_unwind_valid && $stable(
      egr_lane_unwind
  ))
  else $error("pl_egress_checker: unwind changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      egr_lane_unwind_valid |-> egr_lane_unwind.mtype inside {MSG_NEW, MSG_REPLACE, MSG_CANCEL})
  else $error("pl_egress_checker: unwind of an unexpected type");

endmodule
