// Sort and merge network proof

module pl_arb_network_formal
  import pl_pkg::*;
  import pl_ingress_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  pl_arb_word_t [ SORT_WORDS-1:0] sort_words_in,
    input  pl_arb_word_t [ SORT_WORDS-1:0] merge_words_in,
    output pl_arb_word_t [ SORT_WORDS-1:0] sort_words_out,
    output pl_arb_word_t [MERGE_WORDS-1:0] merge_words_out
);

  pl_arb_word_t [ SORT_STAGES-1:0][ SORT_WORDS-1:0] sort_history_q;
  pl_arb_word_t [MERGE_STAGES-1:0][MERGE_WORDS-1:0] merge_history_q;
  pl_arb_word_t [ MERGE_WORDS-1:0]                  merge_words_all;
  logic         [  SORT_WORDS-1:0]                  sort_counted;
  logic         [ MERGE_WORDS-1:0]                  merge_counted;

  pl_arb_sorter u_sorter (
      .clk           (clk),
      .rst_n         (rst_n),
      .sort_words_in (sort_words_in),
      .sort_words_out(sort_words_out)
  );

  pl_arb_merger u_merger (
      .clk            (clk),
      .rst_n          (rst_n),
      .merge_words_in (merge_words_in),
      .merge_words_out(merge_words_out)
  );

  // Start in reset, then stay out of it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started == rst_n);

  // The merge takes sorted words, as the sorter gives them
  for (genvar position = 0; position + 1 < SORT_WORDS; position++) begin : g_merge_input
    assume property (@(posedge clk) !rst_n || !pl_arb_less(
        merge_words_in[position+1].key, merge_words_in[position].key
    ));
  end

  // Inserter words join the merge input in session order
  for (genvar position = 0; position < MERGE_WORDS; position++) begin : g_merge_all
    if (position < SORT_WORDS) begin : g_request
      assign merge_words_all[position] = merge_words_in[position];
    end else begin : g_inserter
      assign merge_words_all[position] = '{
              key: '{
                  inactive: 1'b0,
                  session: SESSION_W'(position - SORT_WORDS),
                  control: 1'b0,
                  default: '0
              },
              source_queue: 1'b0
          };
    end
  end

  // Keep the inputs for the latency of each network, idle from reset like its stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_history_q  <= {SORT_STAGES * SORT_WORDS{ARB_IDLE_WORD}};
      merge_history_q <= {MERGE_STAGES * MERGE_WORDS{ARB_IDLE_WORD}};
    end else begin
      sort_history_q[0]  <= sort_words_in;
      merge_history_q[0] <= merge_words_all;
      for (int stage = 1; stage < SORT_STAGES; stage++) begin
        sort_history_q[stage] <= sort_history_q[stage-1];
      end
      for (int stage = 1; stage < MERGE_STAGES; stage++) begin
        merge_history_q[stage] <= merge_history_q[stage-1];
      end
    end
  end

  // An output word appears as often among the outputs as among the inputs it came from.
  // Both sides hold the same number of words, so this makes the output a permutation.
  always_comb begin
    for (int position = 0; position < SORT_WORDS; position++) begin
      int unsigned outputs;
      int unsigned inputs;
      outputs = 0;
      inputs  = 0;
      for (int other = 0; other < SORT_WORDS; other++) begin
        outputs += int'(sort_words_out[other] == sort_words_out[position]);
        inputs += int'(sort_history_q[SORT_STAGES-1][other] == sort_words_out[position]);
      end
      sort_counted[position] = outputs == inputs;
    end
  end

  always_comb begin
    for (int position = 0; position < MERGE_WORDS; position++) begin
      int unsigned outputs;
      int unsigned inputs;
      outputs = 0;
      inputs  = 0;
      for (int other = 0; other < MERGE_WORDS; other++) begin
        outputs += int'(merge_words_out[other] == merge_words_out[position]);
        inputs += int'(merge_history_q[MERGE_STAGES-1][other] == merge_words_out[position]);
      end
      merge_counted[position] = outputs == inputs;
    end
  end

  for (genvar position = 0; position < SORT_WORDS; position++) begin : g_sort
    ast_sort_permutation :
    assert property (@(posedge clk) !rst_n || sort_counted[position]);

    if (position + 1 < SORT_WORDS) begin : g_order
      ast_sort_order :
      assert property (@(posedge clk) !rst_n || !pl_arb_less(
          sort_words_out[position+1].key, sort_words_out[position].key
      ));
    end
  end

  for (genvar position = 0; position < MERGE_WORDS; position++) begin : g_merge
    ast_merge_permutation :
    assert property (@(posedge clk) !rst_n || merge_counted[position]);

    if (position + 1 < MERGE_WORDS) begin : g_order
      ast_merge_order :
      assert property (@(posedge clk) !rst_n || !pl_arb_less(
          merge_words_out[position+1].key, merge_words_out[position].key
      ));
    end
  end

  // Live words of every session at both ends of the sort
  cov_sort_reversed :
  cover property (@(posedge clk) rst_n && sort_history_q[SORT_STAGES-1][0].key.port ==
      PORT_W'(SORT_WORDS - 1) && sort_words_out[SORT_WORDS-1].key.port == '0 &&
      sort_words_out[SORT_WORDS-1].key.inactive == 1'b0 && sort_counted == '1);

  cov_merge_inserter_last :
  cover property (@(posedge clk) rst_n &&
      merge_words_out[MERGE_WORDS-1].key.control == 1'b0 &&
      merge_words_out[MERGE_WORDS-1].key.inactive == 1'b0);

endmodule
