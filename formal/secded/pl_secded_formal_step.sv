// SECDED syndrome step proof

module pl_secded_formal_step #(
    parameter  int unsigned DATA_W     = 23,
    localparam int unsigned CHECK_W    = pl_secded_pkg::check_width(DATA_W),
    localparam int unsigned CODE_W     = DATA_W + CHECK_W,
    localparam int unsigned POSITION_W = $clog2(CODE_W)
) (
    input logic [    CODE_W-1:0] word,
    input logic [POSITION_W-1:0] position
);

  typedef logic [CODE_W-1:0] code_t;

  function automatic logic [CHECK_W-1:0] code_column(input int unsigned index);
    if (index < DATA_W) begin
      return CHECK_W'(pl_secded_pkg::column(DATA_W, index));
    end
    return CHECK_W'(1) << (index - DATA_W);
  endfunction

  code_t               flipped;
  logic  [CHECK_W-1:0] column;
  logic  [CHECK_W-1:0] word_syndrome;
  logic  [CHECK_W-1:0] flipped_syndrome;

  // Outputs that the step does not involve
  logic  [ DATA_W-1:0] word_data;
  logic                word_corrected;
  logic                word_uncorrectable;
  logic  [ DATA_W-1:0] flipped_data;
  logic                flipped_corrected;
  logic                flipped_uncorrectable;

  // Flip one codeword bit of any word
  always_comb begin
    assume final (32'(position) < CODE_W);
  end

  assign flipped = word ^ (code_t'(1) << position);

  // Look up the column of the flipped bit, check bits last
  always_comb begin
    column = '0;
    for (int unsigned index = 0; index < CODE_W; index++) begin
      if (32'(position) == index) begin
        column = code_column(index);
      end
    end
  end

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

  pl_secded_dec #(
      .DATA_W(DATA_W)
  ) u_flipped (
      .data         (flipped[DATA_W-1:0]),
      .check        (flipped[CODE_W-1:DATA_W]),
      .data_out     (flipped_data),
      .syndrome     (flipped_syndrome),
      .corrected    (flipped_corrected),
      .uncorrectable(flipped_uncorrectable)
  );

  // Flipping a bit adds its column to the syndrome
  always_comb begin
    ast_syndrome_step : assert final (flipped_syndrome == (word_syndrome ^ column));

    cov_step_data : cover final (32'(position) < DATA_W && word_syndrome != '0);

    cov_step_check : cover final (32'(position) >= DATA_W && word_syndrome != '0);
  end

endmodule
