// Two-level compare-exchange stage

module pl_arb_cx_stage
  import pl_ingress_pkg::*;
#(
    parameter int unsigned NETWORK = NETWORK_SORT,
    parameter int unsigned NUM_WORDS = SORT_WORDS,
    parameter int unsigned FIRST_LEVEL = 0,
    parameter int unsigned NUM_LEVELS = 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  pl_arb_word_t [NUM_WORDS-1:0] stage_words_in,
    output pl_arb_word_t [NUM_WORDS-1:0] stage_words_out
);

  pl_arb_word_t [NUM_WORDS-1:0] level1_words;
  pl_arb_word_t [NUM_WORDS-1:0] level2_words;
  logic         [NUM_WORDS-1:0] level1_swap;
  pl_arb_word_t [NUM_WORDS-1:0] stage_words_q;

  for (genvar position = 0; position < NUM_WORDS; position++) begin : g_position
    localparam int unsigned Partner1 = pl_partner(NETWORK, FIRST_LEVEL, position);

    // First level, swap flag kept at both ends of a pair
    if (Partner1 > position) begin : g_level1_low
      assign level1_swap[position] = pl_arb_less(
          stage_words_in[Partner1].key, stage_words_in[position].key
      );
    end else if (Partner1 < position) begin : g_level1_high
      assign level1_swap[position] = pl_arb_less(
          stage_words_in[position].key, stage_words_in[Partner1].key
      );
    end else begin : g_level1_pass
      assign level1_swap[position] = 1'b0;
    end

    assign level1_words[position] = level1_swap[position] ? stage_words_in[Partner1] :
        stage_words_in[position];

    // Second level, compared straight from the stage inputs
    if (NUM_LEVELS == 1) begin : g_single
      assign level2_words[position] = level1_words[position];
    end else begin : g_double
      localparam int unsigned Partner2 = pl_partner(NETWORK, FIRST_LEVEL + 1, position);
      localparam int unsigned Low = (Partner2 < position) ? Partner2 : position;
      localparam int unsigned High = (Partner2 < position) ? position : Partner2;
      localparam int unsigned LowPartner1 = pl_partner(NETWORK, FIRST_LEVEL, Low);
      localparam int unsigned HighPartner1 = pl_partner(NETWORK, FIRST_LEVEL, High);

      logic level2_swap;

      if (Partner2 == position) begin : g_level2_pass
        assign level2_swap = 1'b0;
      end else begin : g_level2_pair
        // Each of the four words that can meet here is compared in parallel with
        // the first level, and the first level's swaps pick the result. Two
        // compares in series do not fit the cycle.
        logic [3:0] cross_less;
        logic [1:0] cross_select;

        assign cross_less[0] = pl_arb_less(stage_words_in[High].key, stage_words_in[Low].key);
        assign cross_less[1] = pl_arb_less(
            stage_words_in[High].key, stage_words_in[LowPartner1].key
        );
        assign cross_less[2] = pl_arb_less(
            stage_words_in[HighPartner1].key, stage_words_in[Low].key
        );
        assign cross_less[3] = pl_arb_less(
            stage_words_in[HighPartner1].key, stage_words_in[LowPartner1].key
        );
        assign cross_select = {level1_swap[High], level1_swap[Low]};
        assign level2_swap = cross_less[cross_select];
      end

      assign level2_words[position] = level2_swap ? level1_words[Partner2] : level1_words[position];
    end
  end

  // Stage register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_words_q <= {NUM_WORDS{ARB_IDLE_WORD}};
    end else begin
      stage_words_q <= level2_words;
    end
  end

  assign stage_words_out = stage_words_q;

endmodule
