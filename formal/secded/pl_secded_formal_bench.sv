// SECDED proof harnesses under random inputs

module pl_secded_formal_bench #(
    parameter  int unsigned DATA_W     = 23,
    parameter  int unsigned STEPS      = 20000,
    localparam int unsigned CHECK_W    = pl_secded_pkg::check_width(DATA_W),
    localparam int unsigned CODE_W     = DATA_W + CHECK_W,
    localparam int unsigned POSITION_W = $clog2(CODE_W)
) (
    input  logic start,
    output logic done
);

  typedef logic [CODE_W-1:0] code_t;

  logic  [    DATA_W-1:0] data = '0;
  logic  [POSITION_W-1:0] first_position = POSITION_W'(0);
  logic  [POSITION_W-1:0] second_position = POSITION_W'(1);
  code_t                  word = '0;
  code_t                  step_word = '0;
  logic  [POSITION_W-1:0] step_position = '0;
  int                     corrected_words;
  int                     uncorrectable_words;

  pl_secded_formal #(
      .DATA_W(DATA_W)
  ) u_formal (
      .data           (data),
      .first_position (first_position),
      .second_position(second_position),
      .word           (word)
  );

  pl_secded_formal_step #(
      .DATA_W(DATA_W)
  ) u_step (
      .word    (step_word),
      .position(step_position)
  );

  function automatic code_t random_code();
    logic [(CODE_W+31)/32*32-1:0] value;
    for (int unsigned base = 0; base < CODE_W; base += 32) begin
      value[base+:32] = $urandom;
    end
    return CODE_W'(value);
  endfunction

  // Zero data now and then, and any word with up to three flips from a codeword
  initial begin
    done = 1'b0;
    corrected_words = 0;
    uncorrectable_words = 0;
    wait (start);
    for (int unsigned step = 0; step < STEPS; step++) begin
      code_t codeword;
      data = $urandom_range(15) == 0 ? '0 : DATA_W'(random_code());
      first_position = POSITION_W'($urandom_range(CODE_W - 1));
      second_position = POSITION_W'($urandom_range(CODE_W - 2));
      if (second_position >= first_position) begin
        second_position++;
      end
      step_word = random_code();
      step_position = POSITION_W'($urandom_range(CODE_W - 1));
      #1;

      // Flip one to three bits of the settled codeword, or take a random word
      codeword = {u_formal.check, data};
      word = $urandom_range(3) == 0 ? random_code() : codeword;
      for (int unsigned flip = $urandom_range(3); flip > 0; flip--) begin
        word[$urandom_range(CODE_W-1)] ^= 1'b1;
      end
      #1;
      corrected_words += int'(u_formal.word_corrected);
      uncorrectable_words += int'(u_formal.word_uncorrectable);
    end
    $display("pl_secded_formal_bench[%0d]: %0d steps, %0d words corrected, %0d uncorrectable",
             DATA_W, STEPS, corrected_words, uncorrectable_words);
    if (corrected_words == 0 || uncorrectable_words == 0) begin
      $error("pl_secded_formal_bench[%0d]: the words missed a corrected or an uncorrectable case",
             DATA_W);
    end
    done = 1'b1;
  end

endmodule
