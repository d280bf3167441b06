// Batcher sort of the request words

module pl_arb_sorter
  import pl_ingress_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  pl_arb_word_t [SORT_WORDS-1:0] sort_words_in,
    output pl_arb_word_t [SORT_WORDS-1:0] sort_words_out
);

  pl_arb_word_t [SORT_STAGES:0][SORT_WORDS-1:0] stage_words;

  assign stage_words[0] = sort_words_in;

  // Two levels and a register per stage, one level in an odd last stage
  for (genvar stage = 0; stage < SORT_STAGES; stage++) begin : g_stage
    pl_arb_cx_stage #(
        .NETWORK    (NETWORK_SORT),
        .NUM_WORDS  (SORT_WORDS),
        .FIRST_LEVEL(2 * stage),
        .NUM_LEVELS ((2 * stage + 2 <= SORT_LEVELS) ? 2 : 1)
    ) u_stage (
        .clk            (clk),
        .rst_n          (rst_n),
        .stage_words_in (stage_words[stage]),
        .stage_words_out(stage_words[stage+1])
    );
  end

  assign sort_words_out = stage_words[SORT_STAGES];

endmodule
