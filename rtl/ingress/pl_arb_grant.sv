// Grant stage

module pl_arb_grant
  import pl_pkg::*;
  import pl_ingress_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  pl_arb_word_t  [ MERGE_WORDS-1:0] merge_grant_words,
    input  pl_arb_head_t  [   NUM_PORTS-1:0] head_grant_order,
    input  pl_arb_head_t  [   NUM_PORTS-1:0] head_grant_cancel,
    input  logic          [NUM_SESSIONS-1:0] credit_grant_ready,
    output logic          [NUM_SESSIONS-1:0] grant_credit_take,
    output logic          [   NUM_PORTS-1:0] grant_bucket_refund,
    output pl_arb_grant_t [NUM_SESSIONS-1:0] grant_dequeue
);

  logic          [ MERGE_WORDS-1:0]                  word_request;
  logic          [ MERGE_WORDS-1:0]                  word_priority;
  logic          [ MERGE_WORDS-1:0]                  word_match;
  logic          [ MERGE_WORDS-1:0]                  word_granted;
  logic          [NUM_SESSIONS-1:0][MERGE_WORDS-1:0] inserter_at;
  logic          [NUM_SESSIONS-1:0][MERGE_WORDS-1:0] inserter_below;
  logic          [NUM_SESSIONS-1:0][MERGE_WORDS-1:0] candidate;
  logic          [NUM_SESSIONS-1:0][MERGE_WORDS-1:0] pick;
  pl_arb_grant_t [NUM_SESSIONS-1:0]                  grant;
  pl_arb_grant_t [NUM_SESSIONS-1:0]                  grant_q;

  // Classify words and look up each word's queue head
  for (genvar position = 0; position < MERGE_WORDS; position++) begin : g_word
    pl_arb_word_t                 word;
    pl_arb_head_t                 head;
    logic         [SESSION_W-1:0] word_session;

    assign word = merge_grant_words[position];
    assign word_session = word.key.session;
    assign head = (word.source_queue == QUEUE_CANCEL) ? head_grant_cancel[word.key.port] :
        head_grant_order[word.key.port];
    assign word_request[position] = !word.key.inactive && word.key.control;
    assign word_priority[position] = word_request[position] &&
        word.key.message_class == CLASS_PRIORITY;

    // A stale copy whose port no longer queues a message of its session is skipped
    assign word_match[position] = word_request[position] && head.valid &&
        head.session == word_session;

    for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_inserter
      assign inserter_at[session][position] = !word.key.inactive && !word.key.control &&
          word_session == SESSION_W'(session);
    end
  end

  // Pick the first matching word above each inserter. This is the address-inserter
  // conflict resolution of Batcher's paper (section Applications), widened from the word
  // next to the inserter to the first word whose port still queues a message for it.
  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_session
    always_comb begin
      inserter_below[session][0] = 1'b0;
      for (int position = 1; position < MERGE_WORDS; position++) begin
        inserter_below[session][position] = inserter_below[session][position-1] ||
            inserter_at[session][position-1];
      end
    end

    for (genvar position = 0; position < MERGE_WORDS; position++) begin : g_candidate
      assign candidate[session][position] = word_match[position] &&
          merge_grant_words[position].key.session == SESSION_W'(session) &&
          inserter_below[session][position] && credit_grant_ready[session];
    end

    assign pick[session] = candidate[session] & (~candidate[session] + 1'b1);

    // Select with an AND-OR tree, the pick is one-hot
    always_comb begin
      grant[session] = '0;
      grant[session].valid = |pick[session];
      for (int position = 0; position < MERGE_WORDS; position++) begin
        grant[session].port = grant[session].port |
            ({PORT_W{pick[session][position]}} & merge_grant_words[position].key.port);
        grant[session].source_queue = grant[session].source_queue |
            (pick[session][position] & merge_grant_words[position].source_queue);
        grant[session].message_class = grant[session].message_class |
            (pick[session][position] & merge_grant_words[position].key.message_class);
        grant[session].offset = grant[session].offset |
            ({OFFSET_W{pick[session][position]}} & merge_grant_words[position].key.offset);
      end
    end

    assign grant_credit_take[session] = grant[session].valid;
  end

  // Refund every priority word that did not win
  always_comb begin
    word_granted = '0;
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      word_granted = word_granted | pick[session];
    end
  end

  always_comb begin
    grant_bucket_refund = '0;
    for (int position = 0; position < MERGE_WORDS; position++) begin
      if (word_priority[position] && !word_granted[position]) begin
        grant_bucket_refund[merge_grant_words[position].key.port] = 1'b1;
      end
    end
  end

  // Grant register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant;
    end
  end

  assign grant_dequeue = grant_q;

endmodule
