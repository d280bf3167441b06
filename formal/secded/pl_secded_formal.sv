// SECDED codec proof

module pl_secded_formal #(
    parameter  int unsigned DATA_W     = 23,
    localparam int unsigned CHECK_W    = pl_secded_pkg::check_width(DATA_W),
    localparam int unsigned CODE_W     = DATA_W + CHECK_W,
    localparam int unsigned POSITION_W = $clog2(CODE_W)
) (
    input logic [    DATA_W-1:0] data,
    input logic [POSITION_W-1:0] first_position,
    input logic [POSITION_W-1:0] second_position,
    input logic [    CODE_W-1:0] word
);

  typedef logic [CODE_W-1:0] code_t;

  function automatic logic [CHECK_W-1:0] code_column(input int unsigned index);
    if (index < DATA_W) begin
      return CHECK_W'(pl_secded_pkg::column(DATA_W, index));
    end
    return CHECK_W'(1) << (index - DATA_W);
  endfunction

  logic  [CHECK_W-1:0] check;
  code_t               code;
  code_t               single_code;
  code_t               double_code;
  logic  [CHECK_W-1:0] first_column;
  logic  [CHECK_W-1:0] second_column;

  // Clean, single-flip and double-flip decodes
  logic  [ DATA_W-1:0] clean_data;
  logic  [CHECK_W-1:0] clean_syndrome;
  logic                clean_corrected;
  logic                clean_uncorrectable;
  logic  [ DATA_W-1:0] single_data;
  logic  [CHECK_W-1:0] single_syndrome;
  logic                single_corrected;
  logic                single_uncorrectable;
  logic  [ DATA_W-1:0] double_data;
  logic  [CHECK_W-1:0] double_syndrome;
  logic                double_corrected;
  logic                double_uncorrectable;

  // Decode of any word, and the codeword bits its syndrome names
  logic  [ DATA_W-1:0] word_data;
  logic  [CHECK_W-1:0] word_syndrome;
  logic                word_corrected;
  logic                word_uncorrectable;
  code_t               named_bits;

  // Flip two distinct codeword bits
  always_comb begin
    assume final (32'(first_position) < CODE_W);
    assume final (32'(second_position) < CODE_W);
    assume final (first_position != second_position);
  end

  pl_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data),
      .check(check)
  );

  assign code        = {check, data};
  assign single_code = code ^ (code_t'(1) << first_position);
  assign double_code = single_code ^ (code_t'(1) << second_position);

  // Look up the columns of the flipped bits, check bits last
  always_comb begin
    first_column  = '0;
    second_column = '0;
    for (int unsigned index = 0; index < CODE_W; index++) begin
      if (32'(first_position) == index) begin
        first_column = code_column(index);
      end
      if (32'(second_position) == index) begin
        second_column = code_column(index);
      end
    end
  end

  pl_secded_dec #(
      .DATA_W(DATA_W)
  ) u_clean (
      .data         (code[DATA_W-1:0]),
      .check        (code[CODE_W-1:DATA_W]),
      .data_out     (clean_data),
      .syndrome     (clean_syndrome),
      .corrected    (clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  pl_secded_dec #(
      .DATA_W(DATA_W)
  ) u_single (
      .data         (single_code[DATA_W-1:0]),
      .check        (single_code[CODE_W-1:DATA_W]),
      .data_out     (single_data),
      .syndrome     (single_syndrome),
      .corrected    (single_corrected),
      .uncorrectable(single_uncorrectable)
  );

  pl_secded_dec #(
      .DATA_W(DATA_W)
  ) u_double (
      .data         (double_code[DATA_W-1:0]),
      .check        (double_code[CODE_W-1:DATA_W]),
      .data_out     (double_data),
      .syndrome     (double_syndrome),
      .corrected    (double_corrected),
      .uncorrectable(double_uncorrectable)
  );

  pl_secded_dec #(
      .DATA_W(DATA_W)
  ) u_word (
      .data         (word[DATA_W-1:0]),
      .check        (word[CODE_W-1:DATA_W]),
      .data_out     (word_data),
      .syndrome     (word_syndrome),
      .corrected    (word_corrected),
      .uncorrectable(word_uncorrectable)
  );

  always_comb begin
    for (int unsigned index = 0; index < CODE_W; index++) begin
      named_bits[index] = word_syndrome == code_column(index);
    end
  end

  // Take two instances of the syndrome step, which pl_secded_formal_step proves for every
  // word and bit. The solver then need not find the cancellation of the data terms in the
  // parity trees again, which took it up to 22 minutes at 247 bits.
  always_comb begin
    assume final (single_syndrome == (clean_syndrome ^ first_column));
    assume final (double_syndrome == (single_syndrome ^ second_column));
  end

  // The harness has no state, so every property is checked on the settled values of one
  // step, and a bounded check of depth 1 covers every input.
  always_comb begin
    // Zero data, zero check bits
    ast_zero_check : assert final (data != '0 || check == '0);

    // Clean codeword
    ast_clean_data : assert final (clean_data == data);

    ast_clean_syndrome : assert final (clean_syndrome == '0);

    ast_clean_flags : assert final (!clean_corrected && !clean_uncorrectable);

    // One flipped bit
    ast_single_data : assert final (single_data == data);

    ast_single_syndrome : assert final (single_syndrome == first_column);

    ast_single_flags : assert final (single_corrected && !single_uncorrectable);

    // Two flipped bits
    ast_double_flags : assert final (double_uncorrectable && !double_corrected);

    // Any word: a syndrome that names a bit corrects it, any other non-zero one is uncorrectable
    ast_word_data : assert final (word_data == (word[DATA_W-1:0] ^ named_bits[DATA_W-1:0]));

    ast_word_corrected : assert final (word_corrected == (named_bits != '0));

    ast_word_uncorrectable :
    assert final (word_uncorrectable == (word_syndrome != '0 && named_bits == '0));

    // Flips of the lowest and highest data bits and of the top check bit
    cov_single_data_low : cover final (first_position == '0 && single_corrected);

    cov_single_data_high : cover final (32'(first_position) == DATA_W - 1 && single_corrected);

    cov_single_check : cover final (32'(first_position) == CODE_W - 1 && single_corrected);

    // Double flips in the data, in the check bits and across both
    cov_double_data :
    cover final (32'(first_position) < DATA_W && 32'(second_position) < DATA_W &&
                 double_uncorrectable);

    cov_double_check :
    cover final (32'(first_position) >= DATA_W && 32'(second_position) >= DATA_W &&
                 double_uncorrectable);

    cov_double_mixed :
    cover final (32'(first_position) < DATA_W && 32'(second_position) >= DATA_W &&
                 double_uncorrectable);
  end

endmodule
