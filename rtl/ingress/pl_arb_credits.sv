// Session credit counters

module pl_arb_credits
  import pl_pkg::*;
#(
    localparam int unsigned CREDIT_W = $clog2(SESSION_CREDITS + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [NUM_SESSIONS-1:0]               grant_credit_take,
    input  logic [NUM_SESSIONS-1:0]               lane_arb_gate_request,
    input  logic                                  lane_arb_credit_valid,
    input  logic [   SESSION_W-1:0]               lane_arb_credit_session,
    input  logic [NUM_SESSIONS-1:0][         1:0] egr_arb_credit_count,
    output logic [NUM_SESSIONS-1:0]               arb_lane_gate_grant,
    output logic [NUM_SESSIONS-1:0]               credit_grant_ready,
    output logic [NUM_SESSIONS-1:0][CREDIT_W-1:0] credit_free
);

  logic [NUM_SESSIONS-1:0][CREDIT_W-1:0] free_q;

  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_session
    logic                lane_return;
    logic [CREDIT_W-1:0] free_next;

    // Gate cancels take a credit ahead of grants
    assign arb_lane_gate_grant[session] = lane_arb_gate_request[session] && free_q[session] != '0;
    assign credit_grant_ready[session] = free_q[session] > CREDIT_W'(arb_lane_gate_grant[session]);

    // Count takes and returns, the sum stays below 2^CREDIT_W
    assign lane_return = lane_arb_credit_valid && lane_arb_credit_session == SESSION_W'(session);
    assign free_next = free_q[session] + CREDIT_W'(lane_return) +
        CREDIT_W'(egr_arb_credit_count[session]) - CREDIT_W'(grant_credit_take[session]) -
        CREDIT_W'(arb_lane_gate_grant[session]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_q[session] <= CREDIT_W'(SESSION_CREDITS);
      end else begin
        free_q[session] <= free_next;
      end
    end
  end

  assign credit_free = free_q;

endmodule
