// Grant landing and admission queues

module pl_arb_admission
  import pl_pkg::*;
  import pl_ingress_pkg::*;
#(
    localparam int unsigned AdmissionCountW = $clog2(ADMISSION_QUEUE_DEPTH + 1)
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  pl_arb_grant_t [NUM_SESSIONS-1:0]                      grant_dequeue,
    input  pl_msg_t       [   NUM_PORTS-1:0]                      frm_arb_order_msg,
    input  pl_msg_t       [   NUM_PORTS-1:0]                      frm_arb_cancel_msg,
    output logic          [   NUM_PORTS-1:0]                      arb_frm_order_pop,
    output logic          [   NUM_PORTS-1:0]                      arb_frm_cancel_pop,
    output logic          [NUM_SESSIONS-1:0]                      arb_lane_valid,
    output pl_msg_t       [NUM_SESSIONS-1:0]                      arb_lane_msg,
    input  logic          [NUM_SESSIONS-1:0]                      lane_arb_pop,
    output logic          [NUM_SESSIONS-1:0]                      admission_full,
    output logic          [NUM_SESSIONS-1:0][AdmissionCountW-1:0] admission_count
);

  // Pop the granted heads
  always_comb begin
    arb_frm_order_pop  = '0;
    arb_frm_cancel_pop = '0;
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      if (grant_dequeue[session].valid) begin
        if (grant_dequeue[session].source_queue == QUEUE_CANCEL) begin
          arb_frm_cancel_pop[grant_dequeue[session].port] = 1'b1;
        end else begin
          arb_frm_order_pop[grant_dequeue[session].port] = 1'b1;
        end
      end
    end
  end

  // Move each granted message into its session's queue
  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_session
    pl_msg_t landed_msg;
    logic    queue_empty;

    assign landed_msg = (grant_dequeue[session].source_queue == QUEUE_CANCEL) ?
        frm_arb_cancel_msg[grant_dequeue[session].port] :
        frm_arb_order_msg[grant_dequeue[session].port];

    // A session credit guarantees space
    pl_fifo #(
        .WIDTH($bits(pl_msg_t)),
        .DEPTH(ADMISSION_QUEUE_DEPTH)
    ) u_admission_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (grant_dequeue[session].valid),
        .push_data(landed_msg),
        .pop      (lane_arb_pop[session]),
        .pop_data (arb_lane_msg[session]),
        .empty    (queue_empty),
        .full     (admission_full[session]),
        .count    (admission_count[session])
    );

    assign arb_lane_valid[session] = !queue_empty;
  end

endmodule
