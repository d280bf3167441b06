// Merge of sorted requests with the session inserters

module pl_arb_merger
  import pl_pkg::*;
  import pl_ingress_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  pl_arb_word_t [ SORT_WORDS-1:0] merge_words_in,
    output pl_arb_word_t [MERGE_WORDS-1:0] merge_words_out
);

  pl_arb_word_t [MERGE_STAGES:0][MERGE_WORDS-1:0] stage_words;
  pl_arb_word_t [NUM_SESSIONS-1:0] inserter_words;

  // Inserter words, already in order
  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_inserter
    assign inserter_words[session] = '{
            key: '{inactive: 1'b0, session: SESSION_W'(session), control: 1'b0, default: '0},
            source_queue: 1'b0
        };
  end

  assign stage_words[0] = {inserter_words, merge_words_in};

  // Two levels and a register per stage, one level in an odd last stage
  for (genvar stage = 0; stage < MERGE_STAGES; stage++) begin : g_stage
    pl_arb_cx_stage #(
        .NETWORK    (NETWORK_MERGE),
        .NUM_WORDS  (MERGE_WORDS),
        .FIRST_LEVEL(2 * stage),
        .NUM_LEVELS ((2 * stage + 2 <= MERGE_LEVELS) ? 2 : 1)
    ) u_stage (
        .clk            (clk),
        .rst_n          (rst_n),
        .stage_words_in (stage_words[stage]),
        .stage_words_out(stage_words[stage+1])
    );
  end

  assign merge_words_out = stage_words[MERGE_STAGES];

endmodule
