// Sort and merge network proof properties in simulation

module pl_arb_network_formal_tb;
  import pl_pkg::*;
  import pl_ingress_pkg::*;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  pl_arb_word_t [SORT_WORDS-1:0] sort_in = {SORT_WORDS{ARB_IDLE_WORD}};
  pl_arb_word_t [SORT_WORDS-1:0] merge_in = {SORT_WORDS{ARB_IDLE_WORD}};
  pl_arb_word_t [SORT_WORDS-1:0] sort_out;
  pl_arb_word_t [MERGE_WORDS-1:0] merge_out;
  int live_words;
  int ties;

  always #1 clk = ~clk;

  pl_arb_network_formal u_formal (
      .clk            (clk),
      .rst_n          (rst_n),
      .sort_words_in  (sort_in),
      .merge_words_in (merge_in),
      .sort_words_out (sort_out),
      .merge_words_out(merge_out)
  );

  // Random word with narrow fields, so keys often tie
  function automatic pl_arb_word_t random_word();
    pl_arb_word_t word;
    word = '0;
    word.key.inactive = $urandom_range(99) < 20;
    word.key.session = SESSION_W'($urandom);
    word.key.control = $urandom_range(99) < 90;
    word.key.message_class = $urandom_range(1);
    word.key.offset = OFFSET_W'($urandom_range(3));
    word.key.port = PORT_W'($urandom_range(3));
    word.source_queue = $urandom_range(1);
    return word;
  endfunction

  // Fill both inputs, the merge input in key order
  task automatic drive_words();
    for (int position = 0; position < SORT_WORDS; position++) begin
      sort_in[position]  = random_word();
      merge_in[position] = random_word();
    end
    for (int position = 1; position < SORT_WORDS; position++) begin
      for (int lower = position; lower > 0; lower--) begin
        if (pl_arb_less(merge_in[lower].key, merge_in[lower-1].key)) begin
          pl_arb_word_t word;
          word = merge_in[lower];
          merge_in[lower] = merge_in[lower-1];
          merge_in[lower-1] = word;
        end
      end
    end
  endtask

  initial begin
    $display("pl_arb_network_formal_tb: %0d cycles of random words", CYCLES);
    @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #0.5;
      drive_words();
      if (cycle % 5000 == 4999) begin
        $display("pl_arb_network_formal_tb: cycle %0d, %0d live words out, %0d ties", cycle + 1,
                 live_words, ties);
      end
    end
    if (live_words == 0 || ties == 0) begin
      $error("pl_arb_network_formal_tb: no live word or no tie reached the outputs");
    end
    $display("pl_arb_network_formal_tb: done");
    $finish;
  end

  // Count live words and equal neighbouring keys at the sort output
  always @(posedge clk) begin
    if (rst_n) begin
      for (int position = 0; position < SORT_WORDS; position++) begin
        live_words += int'(!sort_out[position].key.inactive);
        if (position + 1 < SORT_WORDS) begin
          ties += int'(sort_out[position].key == sort_out[position+1].key);
        end
      end
    end
  end

endmodule
