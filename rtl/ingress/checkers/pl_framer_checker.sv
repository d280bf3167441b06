// Framer checker

module pl_framer_checker
  import pl_pkg::*;
#(
    parameter int unsigned CREDIT_W = $clog2(RESPONSE_CREDITS + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   init_done,
    input logic                   ingress_tready,
    input logic                   frm_rsp_valid,
    input logic                   frm_rsp_ready,
    input pl_rsp_t                frm_rsp,
    input logic                   rsp_frm_credit,
    input logic                   frm_wdog_heartbeat,
    input logic                   frm_stats_accepted,
    input logic                   frm_arb_order_valid,
    input logic                   frm_arb_order_next_valid,
    input logic                   frm_arb_cancel_valid,
    input logic                   frm_arb_cancel_next_valid,
    input logic                   arb_frm_order_pop,
    input logic                   arb_frm_cancel_pop,
    input logic                   push_order,
    input logic                   push_cancel,
    input logic                   take_credit,
    input logic    [CREDIT_W-1:0] credits_q
);

  int unsigned outstanding_q;

  // No transfer before the tables are initialized
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !ingress_tready)
  else $error("pl_framer_checker: tready high before init_done");

  // Reject response handshake
  assert property (@(posedge clk) disable iff (!rst_n) frm_rsp_valid && !frm_rsp_ready |=>
      frm_rsp_valid && $stable(
      frm_rsp
  ))
  else $error("pl_framer_checker: reject response dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) frm_rsp_valid |->
      frm_rsp.kind == RSP_REJECT && frm_rsp.reason != RSN_NONE)
  else $error("pl_framer_checker: framer response is not a reject with a reason");

  // Response credits: every message that will be answered holds one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + 32'(take_credit) - 32'(rsp_frm_credit);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rsp_frm_credit |-> outstanding_q != 0)
  else $error("pl_framer_checker: response credit returned that was never taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      32'(credits_q) + outstanding_q == RESPONSE_CREDITS)
  else $error("pl_framer_checker: free plus held response credits differ from the limit");

  assert property (@(posedge clk) disable iff (!rst_n) take_credit |-> credits_q != '0)
  else $error("pl_framer_checker: message accepted without a response credit");

  // Queues
  assert property (@(posedge clk) disable iff (!rst_n) arb_frm_order_pop |-> frm_arb_order_valid)
  else $error("pl_framer_checker: order queue popped while empty");

  assert property (@(posedge clk) disable iff (!rst_n) arb_frm_cancel_pop |-> frm_arb_cancel_valid)
  else $error("pl_framer_checker: cancel queue popped while empty");

  assert property (@(posedge clk) disable iff (!rst_n)
      frm_arb_order_next_valid |-> frm_arb_order_valid)
  else $error("pl_framer_checker: order next entry without a head");

  assert property (@(posedge clk) disable iff (!rst_n)
      frm_arb_cancel_next_valid |-> frm_arb_cancel_valid)
  else $error("pl_framer_checker: cancel next entry without a head");

  assert property (@(posedge clk) disable iff (!rst_n) !(push_order && push_cancel))
  else $error("pl_framer_checker: one message pushed into both queues");

  // Event pulses
  assert property (@(posedge clk) disable iff (!rst_n) frm_wdog_heartbeat |-> frm_stats_accepted)
  else $error("pl_framer_checker: heartbeat pulse without an accepted message");

  assert property (@(posedge clk) disable iff (!rst_n) frm_stats_accepted |-> $past(
      take_credit
  ) != frm_wdog_heartbeat)
  else $error("pl_framer_checker: accepted message must either hold a credit or be a heartbeat");

  assert property (@(posedge clk) disable iff (!rst_n) push_order || push_cancel |-> take_credit)
  else $error("pl_framer_checker: message queued without a response credit");

endmodule
