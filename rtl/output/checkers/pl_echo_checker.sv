// Echo session checker

module pl_echo_checker
  import pl_pkg::*;
#(
    parameter int unsigned SESSION = 0,
    parameter int unsigned DEPTH   = INFLIGHT_DEPTH,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   init_done,
    input logic                   egress_tvalid,
    input logic                   egress_tready,
    input logic                   egress_tlast,
    input logic                   echo_tvalid,
    input logic     [ BEAT_W-1:0] echo_tdata,
    input logic                   echo_tlast,
    input logic                   push,
    input logic                   pop_one,
    input logic                   pop_two,
    input logic                   flush,
    input logic     [COUNT_W-1:0] count,
    input logic                   draining,
    input logic                   hold,
    input logic                   trip_valid,
    input pl_trip_t               trip,
    input logic                   cause_clear
);

  localparam logic [SCOPE_W-1:0] SESSION_SCOPE = SCOPE_W'(SCOPE_SESSION_BASE + SESSION);

  // Check that the harness follows AXI-Stream on the echo input
  pl_axis_checker #(
      .DATA_W(BEAT_W)
  ) u_echo_axis (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(echo_tvalid),
      .tready(init_done),
      .tdata (echo_tdata),
      .tlast (echo_tlast)
  );

  // Bound the in-flight queue
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH) || flush)
  else $error("pl_echo_checker: in-flight FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("pl_echo_checker: in-flight count above depth");

  assert property (@(posedge clk) disable iff (!rst_n) pop_one |-> count != '0 || push)
  else $error("pl_echo_checker: pop of an empty in-flight FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) pop_two |-> count > COUNT_W'(1) || (count != '0 && push))
  else $error("pl_echo_checker: double pop without two entries");

  assert property (@(posedge clk) disable iff (!rst_n) push == (egress_tvalid && egress_tready && egress_tlast))
  else $error("pl_echo_checker: push does not follow the last egress beat");

  // Hold while draining and near full
  assert property (@(posedge clk) disable iff (!rst_n) draining |-> hold)
  else $error("pl_echo_checker: starts not held while draining");

  assert property (@(posedge clk) disable iff (!rst_n) $past(count) >= COUNT_W'(DEPTH - 2) |-> hold)
  else $error("pl_echo_checker: starts not held near full");

  // Check the trip requests
  assert property (@(posedge clk) disable iff (!rst_n)
      trip_valid |-> trip.scope == SESSION_SCOPE
      && trip.cause inside {CAUSE_ECHO_MISMATCH, CAUSE_ECHO_MISSING, CAUSE_ECHO_EXTRA})
  else $error("pl_echo_checker: malformed trip request");

  assert property (@(posedge clk) disable iff (!rst_n) trip_valid |-> !cause_clear && draining)
  else $error("pl_echo_checker: trip raised with the cause clear");

  assert property (@(posedge clk) disable iff (!rst_n) trip_valid |=> !trip_valid)
  else $error("pl_echo_checker: trip request longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) cause_clear == !draining)
  else $error("pl_echo_checker: cause clear disagrees with the drain state");

  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count <= COUNT_W'(1))
  else $error("pl_echo_checker: FIFO not emptied by the flush");

endmodule
