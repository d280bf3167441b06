// Request word formation

module pl_arb_request
  import pl_pkg::*;
  import pl_ingress_pkg::*;
(
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  pl_arb_head_t [   NUM_PORTS-1:0]                              head_request_order,
    input  pl_arb_head_t [   NUM_PORTS-1:0]                              head_request_cancel,
    input  logic         [   NUM_PORTS-1:0]                              bucket_request_available,
    input  logic         [   NUM_PORTS-1:0][NUM_SESSIONS-1:0][TAG_W-1:0] tags_request_finish,
    input  logic         [NUM_SESSIONS-1:0][       TAG_W-1:0]            tags_request_virtual,
    output logic         [   NUM_PORTS-1:0]                              request_bucket_debit,
    output pl_arb_word_t [   NUM_PORTS-1:0]                              request_sort_words
);

  pl_arb_word_t [NUM_PORTS-1:0] word;
  pl_arb_word_t [NUM_PORTS-1:0] word_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic                 offer_priority;
    logic                 offer_cancel;
    logic                 offer_active;
    logic [SESSION_W-1:0] offer_session;
    logic [    TAG_W-1:0] start_offset;
    logic                 start_behind;

    // Pick the offer: priority cancel, order, then cancel at order class
    assign offer_priority = bucket_request_available[port] && head_request_cancel[port].valid;
    assign offer_cancel = offer_priority || !head_request_order[port].valid;
    assign offer_active = head_request_order[port].valid || head_request_cancel[port].valid;
    assign offer_session = offer_cancel ? head_request_cancel[port].session :
        head_request_order[port].session;

    // Start tag offset from the session's virtual time, zero when behind
    assign start_offset = tags_request_finish[port][offer_session] -
        tags_request_virtual[offer_session];
    assign start_behind = start_offset[TAG_W-1];

    always_comb begin
      word[port] = ARB_IDLE_WORD;
      word[port].key.port = PORT_W'(port);
      if (offer_active) begin
        word[port].key.inactive = 1'b0;
        word[port].key.session = offer_session;
        word[port].key.control = 1'b1;
        word[port].key.message_class = offer_priority ? CLASS_PRIORITY : CLASS_ORDER;
        word[port].key.offset = start_behind ? '0 : start_offset[OFFSET_W-1:0];
        word[port].source_queue = offer_cancel ? QUEUE_CANCEL : QUEUE_ORDER;
      end
    end

    assign request_bucket_debit[port] = offer_priority;
  end

  // Request word register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= {NUM_PORTS{ARB_IDLE_WORD}};
    end else begin
      word_q <= word;
    end
  end

  assign request_sort_words = word_q;

endmodule
