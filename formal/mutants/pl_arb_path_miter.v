// Arbiter word path miter

module pl_arb_path_miter (
    input          clk,
    input          rst_n,
    input  [ 47:0] order_head,
    input  [ 47:0] cancel_head,
    input  [ 15:0] bucket_available,
    input  [1535:0] tag_finish,
    input  [ 95:0] tag_virtual,
    input  [  3:0] credit_ready
);

  // Name the word fields, queue bit lowest. The widths here follow the packages (16 ports,
  // 4 sessions, 33-bit words), and prove.sh refuses a run in which a port was resized.
  localparam WORD_W = 33;
  localparam KEY_LOW = 1;
  localparam CONTROL = 29;
  localparam INACTIVE = 32;
  localparam NUM_WORDS = 16 + 5 * 16 + 3 * 20;

  wire [15:0] gold_debit, gate_debit;
  wire [3:0] gold_take, gate_take;
  wire [15:0] gold_refund, gate_refund;
  wire [119:0] gold_land, gate_land;
  wire [NUM_WORDS*WORD_W-1:0] gold_words, gate_words;

  pl_arb_path_gold u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .order_head      (order_head),
      .cancel_head     (cancel_head),
      .bucket_available(bucket_available),
      .tag_finish      (tag_finish),
      .tag_virtual     (tag_virtual),
      .credit_ready    (credit_ready),
      .bucket_debit    (gold_debit),
      .credit_take     (gold_take),
      .bucket_refund   (gold_refund),
      .grant_land      (gold_land),
      .request_q       (gold_words[0+:16*WORD_W]),
      .sort_q          (gold_words[16*WORD_W+:80*WORD_W]),
      .merge_q         (gold_words[96*WORD_W+:60*WORD_W])
  );

  pl_arb_path_gate u_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .order_head      (order_head),
      .cancel_head     (cancel_head),
      .bucket_available(bucket_available),
      .tag_finish      (tag_finish),
      .tag_virtual     (tag_virtual),
      .credit_ready    (credit_ready),
      .bucket_debit    (gate_debit),
      .credit_take     (gate_take),
      .bucket_refund   (gate_refund),
      .grant_land      (gate_land),
      .request_q       (gate_words[0+:16*WORD_W]),
      .sort_q          (gate_words[16*WORD_W+:80*WORD_W]),
      .merge_q         (gate_words[96*WORD_W+:60*WORD_W])
  );

  // Hold reset in the first cycle
  always @* if ($initstate) assume (!rst_n);

  // Compare every output of the path
  always @* begin
    assert (gold_debit == gate_debit);
    assert (gold_take == gate_take);
    assert (gold_refund == gate_refund);
    assert (gold_land == gate_land);
  end

  // Check each stage register word. These invariants make the proof one cycle deep:
  // both sides hold active words at the same positions with equal keys, and a request
  // word (control set) is equal whole. Inactive words are left free.
  genvar word;
  generate
    for (word = 0; word < NUM_WORDS; word = word + 1) begin : g_word
      wire [WORD_W-1:0] gold_word = gold_words[word*WORD_W+:WORD_W];
      wire [WORD_W-1:0] gate_word = gate_words[word*WORD_W+:WORD_W];

      always @* begin
        assert (gold_word[INACTIVE] == gate_word[INACTIVE]);
        if (!gold_word[INACTIVE]) begin
          assert (gold_word[WORD_W-1:KEY_LOW] == gate_word[WORD_W-1:KEY_LOW]);
          if (gold_word[CONTROL]) assert (gold_word == gate_word);
        end
      end
    end
  endgenerate

endmodule
