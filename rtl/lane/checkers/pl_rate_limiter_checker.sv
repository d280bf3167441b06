// Rate limiter checker

module pl_rate_limiter_checker
  import pl_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    lane_rate_consume_s6,
    input logic [      PORT_W-1:0] lane_rate_port_s6,
    input logic [   ACCOUNT_W-1:0] lane_rate_account_s6,
    input logic [   NUM_PORTS-1:0] rate_lane_port_token,
    input logic [NUM_ACCOUNTS-1:0] rate_lane_account_token
);

  // A token is taken only from buckets that hold one
  assert property (@(posedge clk) disable iff (!rst_n) lane_rate_consume_s6 |->
      rate_lane_port_token[lane_rate_port_s6] && rate_lane_account_token[lane_rate_account_s6])
  else $error("pl_rate_limiter_checker: token taken from an empty bucket");

endmodule
