// Echo comparator cover points

module pl_output_cover
  import pl_pkg::*;
#(
    parameter int unsigned COUNT_W = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic               echo_done,
    input logic               draining,
    input logic               push,
    input logic               pop_one,
    input logic               pop_two,
    input logic               flush,
    input logic               head_expired,
    input logic               trip_now,
    input pl_cause_e          trip_cause,
    input logic [COUNT_W-1:0] count,
    input logic               hold
);

  // Echo outcomes
  cover_echo_match: cover property (@(posedge clk) disable iff (!rst_n)
      echo_done && !draining && pop_one && !trip_now);
  cover_echo_match_with_push: cover property (@(posedge clk) disable iff (!rst_n)
      echo_done && !draining && pop_one && push && count == '0);
  cover_echo_missing_by_next: cover property (@(posedge clk) disable iff (!rst_n)
      echo_done && pop_two);
  cover_echo_missing_by_age: cover property (@(posedge clk) disable iff (!rst_n)
      !echo_done && !draining && head_expired);
  cover_echo_mismatch: cover property (@(posedge clk) disable iff (!rst_n)
      trip_now && trip_cause == CAUSE_ECHO_MISMATCH);
  cover_echo_extra: cover property (@(posedge clk) disable iff (!rst_n)
      trip_now && trip_cause == CAUSE_ECHO_EXTRA);

  // Drain and flush after a trip
  cover_echo_dropped_while_draining: cover property (@(posedge clk) disable iff (!rst_n)
      echo_done && draining);
  cover_echo_flush: cover property (@(posedge clk) disable iff (!rst_n)
      flush && count != '0);
  cover_echo_inflight_full: cover property (@(posedge clk) disable iff (!rst_n)
      hold && !draining);

endmodule
