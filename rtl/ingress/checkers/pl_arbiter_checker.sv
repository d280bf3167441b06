// Arbiter checker

module pl_arbiter_checker
  import pl_pkg::*;
  import pl_ingress_pkg::*;
#(
    parameter int unsigned CREDIT_W = $clog2(SESSION_CREDITS + 1),
    parameter int unsigned ADMISSION_COUNT_W = $clog2(ADMISSION_QUEUE_DEPTH + 1)
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic          [   NUM_PORTS-1:0][          DEPTH_W-1:0] cfg_cancel_depth,
    input logic          [   NUM_PORTS-1:0]                        frm_arb_order_valid,
    input pl_msg_t       [   NUM_PORTS-1:0]                        frm_arb_order_msg,
    input logic          [   NUM_PORTS-1:0]                        frm_arb_cancel_valid,
    input pl_msg_t       [   NUM_PORTS-1:0]                        frm_arb_cancel_msg,
    input logic          [   NUM_PORTS-1:0]                        arb_frm_order_pop,
    input logic          [   NUM_PORTS-1:0]                        arb_frm_cancel_pop,
    input logic          [NUM_SESSIONS-1:0]                        arb_lane_valid,
    input pl_msg_t       [NUM_SESSIONS-1:0]                        arb_lane_msg,
    input logic          [NUM_SESSIONS-1:0]                        lane_arb_pop,
    input logic          [   NUM_LANES-1:0]                        lane_arb_credit_valid,
    input logic          [   NUM_LANES-1:0][        SESSION_W-1:0] lane_arb_credit_session,
    input logic          [NUM_SESSIONS-1:0][                  1:0] egr_arb_credit_count,
    input logic          [NUM_SESSIONS-1:0]                        arb_lane_gate_grant,
    input logic          [NUM_SESSIONS-1:0]                        credit_take,
    input logic          [NUM_SESSIONS-1:0][         CREDIT_W-1:0] credit_free,
    input pl_arb_grant_t [NUM_SESSIONS-1:0]                        grant_land,
    input pl_arb_word_t  [ MERGE_WORDS-1:0]                        merged_words,
    input pl_arb_word_t  [  SORT_WORDS-1:0]                        request_words,
    input pl_arb_head_t  [   NUM_PORTS-1:0]                        order_head,
    input pl_arb_head_t  [   NUM_PORTS-1:0]                        cancel_head,
    input logic          [NUM_SESSIONS-1:0]                        credit_ready,
    input logic          [   NUM_PORTS-1:0]                        bucket_available,
    input logic          [   NUM_PORTS-1:0]                        bucket_debit,
    input logic          [   NUM_PORTS-1:0]                        bucket_refund,
    input logic          [   NUM_PORTS-1:0][          DEPTH_W-1:0] bucket_tokens,
    input logic          [NUM_SESSIONS-1:0]                        admission_full,
    input logic          [NUM_SESSIONS-1:0][ADMISSION_COUNT_W-1:0] admission_count
);

  // Priority words live from the request register to the grant stage
  localparam int unsigned PriorityInFlightMax = 1 + SORT_STAGES + MERGE_STAGES;

  // Request register to grant stage
  localparam int unsigned NetworkDelay = SORT_STAGES + MERGE_STAGES;

  int                                                    held_q            [NUM_SESSIONS];
  int                                                    in_flight_q       [   NUM_PORTS];

  logic [NUM_SESSIONS-1:0]                               first_valid;
  logic [NUM_SESSIONS-1:0][      PORT_W-1:0]             first_port;
  logic [NUM_SESSIONS-1:0]                               first_queue;
  logic [NetworkDelay-1:0][NUM_SESSIONS-1:0]             first_valid_q;
  logic [NetworkDelay-1:0][NUM_SESSIONS-1:0][PORT_W-1:0] first_port_q;
  logic [NetworkDelay-1:0][NUM_SESSIONS-1:0]             first_queue_q;
  logic [NUM_SESSIONS-1:0]                               first_due;
  logic [NUM_SESSIONS-1:0]                               first_due_q;
  logic [NUM_SESSIONS-1:0][      PORT_W-1:0]             first_due_port_q;
  logic [NUM_SESSIONS-1:0]                               first_due_queue_q;

  // Find the first request of each session in key order as it leaves the request register
  always_comb begin
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      pl_arb_key_t first_key;
      first_valid[session] = 1'b0;
      first_port[session] = '0;
      first_queue[session] = 1'b0;
      first_key = '0;
      for (int port = 0; port < SORT_WORDS; port++) begin
        if (!request_words[port].key.inactive && request_words[port].key.control &&
            request_words[port].key.session == SESSION_W'(session) &&
            (!first_valid[session] || pl_arb_less(
                request_words[port].key, first_key
            ))) begin
          first_valid[session] = 1'b1;
          first_port[session] = request_words[port].key.port;
          first_queue[session] = request_words[port].source_queue;
          first_key = request_words[port].key;
        end
      end
    end
  end

  // Carry it to the grant stage, where it is due if still queued and the session is free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= '0;
      first_port_q <= '0;
      first_queue_q <= '0;
      first_due_q <= '0;
      first_due_port_q <= '0;
      first_due_queue_q <= '0;
    end else begin
      first_valid_q <= {first_valid_q[NetworkDelay-2:0], first_valid};
      first_port_q <= {first_port_q[NetworkDelay-2:0], first_port};
      first_queue_q <= {first_queue_q[NetworkDelay-2:0], first_queue};
      first_due_q <= first_due;
      first_due_port_q <= first_port_q[NetworkDelay-1];
      first_due_queue_q <= first_queue_q[NetworkDelay-1];
    end
  end

  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_due
    logic [PORT_W-1:0] port;
    pl_arb_head_t head;

    assign port = first_port_q[NetworkDelay-1][session];
    assign head = first_queue_q[NetworkDelay-1][session] == QUEUE_CANCEL ? cancel_head[port] :
        order_head[port];
    assign first_due[session] = first_valid_q[NetworkDelay-1][session] && head.valid &&
        head.session == SESSION_W'(session) && credit_ready[session];
  end

  // Two lane credit returns of one cycle never name one session
  assert property (@(posedge clk) disable iff (!rst_n)
      &lane_arb_credit_valid |-> lane_arb_credit_session[0] != lane_arb_credit_session[1])
  else
    $error(
        "pl_arbiter_checker: both lanes returned a credit for session %0d",
        lane_arb_credit_session[0]
    );

  // Session credits: free plus held equals the limit
  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_session
    int taken;
    int returned;

    assign taken = int'(credit_take[session]) + int'(arb_lane_gate_grant[session]);
    always_comb begin
      returned = int'(egr_arb_credit_count[session]);
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        returned += int'(lane_arb_credit_valid[lane] &&
            lane_arb_credit_session[lane] == SESSION_W'(session));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[session] <= 0;
      end else begin
        held_q[session] <= held_q[session] + taken - returned;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        int'(credit_free[session]) + held_q[session] == SESSION_CREDITS)
    else
      $error(
          "pl_arbiter_checker: session %0d free plus held credits differ from the limit", session
      );

    assert property (@(posedge clk) disable iff (!rst_n) returned <= held_q[session] + taken)
    else $error("pl_arbiter_checker: session %0d returned a credit it never took", session);

    assert property (@(posedge clk) disable iff (!rst_n)
        int'(admission_count[session]) <= held_q[session])
    else
      $error("pl_arbiter_checker: session %0d queues more messages than it holds credits", session);

    // One grant per session, landing on a head of its own session
    assert property (@(posedge clk) disable iff (!rst_n) grant_land[session].valid |->
        !admission_full[session] || lane_arb_pop[session])
    else $error("pl_arbiter_checker: session %0d admission queue overflow", session);

    assert property (@(posedge clk) disable iff (!rst_n)
        grant_land[session].valid && grant_land[session].source_queue == QUEUE_ORDER |->
        frm_arb_order_valid[grant_land[session].port] &&
        frm_arb_order_msg[grant_land[session].port].session == SESSION_W'(session))
    else $error("pl_arbiter_checker: session %0d order grant found no matching head", session);

    assert property (@(posedge clk) disable iff (!rst_n)
        grant_land[session].valid && grant_land[session].source_queue == QUEUE_CANCEL |->
        frm_arb_cancel_valid[grant_land[session].port] &&
        frm_arb_cancel_msg[grant_land[session].port].session == SESSION_W'(session))
    else $error("pl_arbiter_checker: session %0d cancel grant found no matching head", session);

    assert property (@(posedge clk) disable iff (!rst_n)
        grant_land[session].valid && grant_land[session].message_class == CLASS_PRIORITY |->
        grant_land[session].source_queue == QUEUE_CANCEL)
    else
      $error("pl_arbiter_checker: session %0d priority grant not from the cancel queue", session);

    assert property (@(posedge clk) disable iff (!rst_n) arb_lane_valid[session] |->
        arb_lane_msg[session].session == SESSION_W'(session))
    else $error("pl_arbiter_checker: session %0d admission queue holds another session", session);

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_arb_pop[session] |-> arb_lane_valid[session])
    else $error("pl_arbiter_checker: session %0d admission queue popped while empty", session);

    // The first request in key order lands one network delay and two registers later
    assert property (@(posedge clk) disable iff (!rst_n) first_due_q[session] |->
        grant_land[session].valid && grant_land[session].port == first_due_port_q[session] &&
        grant_land[session].source_queue == first_due_queue_q[session])
    else
      $error(
          "pl_arbiter_checker: session %0d first request of port %0d not granted",
          session,
          first_due_port_q[session]
      );
  end

  // A port is granted at most once per cycle
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [NUM_SESSIONS-1:0] port_granted;
    logic                    priority_at_grant;
    logic [     DEPTH_W-1:0] cancel_depth_q;

    for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_grant
      assign port_granted[session] = grant_land[session].valid &&
          grant_land[session].port == PORT_W'(port);
    end

    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_granted))
    else $error("pl_arbiter_checker: port %0d granted by two sessions in one cycle", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        !(arb_frm_order_pop[port] && arb_frm_cancel_pop[port]))
    else $error("pl_arbiter_checker: port %0d popped from both queues", port);

    // Token accounting: each debit resolves at the grant stage, as a win or a refund
    always_comb begin
      priority_at_grant = 1'b0;
      for (int position = 0; position < MERGE_WORDS; position++) begin
        if (!merged_words[position].key.inactive && merged_words[position].key.control &&
            merged_words[position].key.message_class == CLASS_PRIORITY &&
            merged_words[position].key.port == PORT_W'(port)) begin
          priority_at_grant = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_flight_q[port] <= 0;
      end else begin
        in_flight_q[port] <= in_flight_q[port] + int'(bucket_debit[port]) - int'(priority_at_grant);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        in_flight_q[port] >= 0 && in_flight_q[port] <= PriorityInFlightMax)
    else
      $error(
          "pl_arbiter_checker: port %0d has %0d priority words in flight", port, in_flight_q[port]
      );

    assert property (@(posedge clk) disable iff (!rst_n) bucket_refund[port] |-> priority_at_grant)
    else $error("pl_arbiter_checker: port %0d refunded without a priority word", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        bucket_debit[port] |-> bucket_available[port])
    else $error("pl_arbiter_checker: port %0d debited an empty bucket", port);

    // Compare the count with the depth of the cycle that made it, because a desk write
    // can change the depth in the cycle the count shows
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cancel_depth_q <= '0;
      end else begin
        cancel_depth_q <= cfg_cancel_depth[port];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) bucket_tokens[port] <= cancel_depth_q)
    else $error("pl_arbiter_checker: port %0d bucket above its depth", port);
  end

endmodule
