// Arbiter word path for mutant miters

module pl_arb_path
  import pl_pkg::*;
  import pl_ingress_pkg::*;
(
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  pl_arb_head_t  [   NUM_PORTS-1:0]                              order_head,
    input  pl_arb_head_t  [   NUM_PORTS-1:0]                              cancel_head,
    input  logic          [   NUM_PORTS-1:0]                              bucket_available,
    input  logic          [   NUM_PORTS-1:0][NUM_SESSIONS-1:0][TAG_W-1:0] tag_finish,
    input  logic          [NUM_SESSIONS-1:0][       TAG_W-1:0]            tag_virtual,
    input  logic          [NUM_SESSIONS-1:0]                              credit_ready,
    output logic          [   NUM_PORTS-1:0]                              bucket_debit,
    output logic          [NUM_SESSIONS-1:0]                              credit_take,
    output logic          [   NUM_PORTS-1:0]                              bucket_refund,
    output pl_arb_grant_t [NUM_SESSIONS-1:0]                              grant_land,
    output pl_arb_word_t  [  SORT_WORDS-1:0]                              request_q,
    output pl_arb_word_t  [ SORT_STAGES-1:0][SORT_WORDS-1:0]              sort_q,
    output pl_arb_word_t  [MERGE_STAGES-1:0][MERGE_WORDS-1:0]             merge_q
);

  pl_arb_word_t [ SORT_WORDS-1:0] request_words;
  pl_arb_word_t [ SORT_WORDS-1:0] sorted_words;
  pl_arb_word_t [MERGE_WORDS-1:0] merged_words;

  // Wire the blocks as in the arbiter
  pl_arb_request u_request (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .head_request_order      (order_head),
      .head_request_cancel     (cancel_head),
      .bucket_request_available(bucket_available),
      .tags_request_finish     (tag_finish),
      .tags_request_virtual    (tag_virtual),
      .request_bucket_debit    (bucket_debit),
      .request_sort_words      (request_words)
  );

  pl_arb_sorter u_sorter (
      .clk           (clk),
      .rst_n         (rst_n),
      .sort_words_in (request_words),
      .sort_words_out(sorted_words)
  );

  pl_arb_merger u_merger (
      .clk            (clk),
      .rst_n          (rst_n),
      .merge_words_in (sorted_words),
      .merge_words_out(merged_words)
  );

  pl_arb_grant u_grant (
      .clk                (clk),
      .rst_n              (rst_n),
      .merge_grant_words  (merged_words),
      .head_grant_order   (order_head),
      .head_grant_cancel  (cancel_head),
      .credit_grant_ready (credit_ready),
      .grant_credit_take  (credit_take),
      .grant_bucket_refund(bucket_refund),
      .grant_dequeue      (grant_land)
  );

  // Expose the stage registers to the miter's invariants
  assign request_q = u_request.word_q;
  for (genvar stage = 0; stage < SORT_STAGES; stage++) begin : g_sort
    assign sort_q[stage] = u_sorter.g_stage[stage].u_stage.stage_words_q;
  end
  for (genvar stage = 0; stage < MERGE_STAGES; stage++) begin : g_merge
    assign merge_q[stage] = u_merger.g_stage[stage].u_stage.stage_words_q;
  end

endmodule
