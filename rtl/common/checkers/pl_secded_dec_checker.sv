// SECDED decoder checker

module pl_secded_dec_checker #(
    parameter  int unsigned DATA_W  = 23,
    localparam int unsigned CHECK_W = pl_secded_pkg::check_width(DATA_W)
) (
    input logic [ DATA_W-1:0] data,
    input logic [CHECK_W-1:0] check,
    input logic [ DATA_W-1:0] data_out,
    input logic [CHECK_W-1:0] syndrome,
    input logic               corrected,
    input logic               uncorrectable
);

  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [CHECK_W-1:0] expected_syndrome;
  logic [ CODE_W-1:0] expected_flip;
  logic               inputs_known;

  // Column of one codeword bit, check bits last
  function automatic logic [CHECK_W-1:0] code_column(input int unsigned index);
    if (index < DATA_W) begin
      return CHECK_W'(pl_secded_pkg::column(DATA_W, index));
    end
    return CHECK_W'(1) << (index - DATA_W);
  endfunction

  // Recompute the syndrome bit by bit, then mark every codeword bit it names
  always_comb begin
    expected_syndrome = check;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      if (data[index]) begin
        expected_syndrome ^= code_column(index);
      end
    end

    expected_flip = '0;
    for (int unsigned index = 0; index < CODE_W; index++) begin
      expected_flip[index] = expected_syndrome == code_column(index);
    end
  end

  assign inputs_known = !$isunknown({data, check});

  // Check the outputs once the inputs have settled
  always_comb begin
    if (inputs_known) begin
      assert final (!$isunknown({data_out, syndrome, corrected, uncorrectable}))
      else $error("pl_secded_dec_checker: output unknown from known inputs");

      assert final (syndrome == expected_syndrome)
      else $error("pl_secded_dec_checker: syndrome is not that of the codeword");

      assert final ($countones(expected_flip) <= 1)
      else $error("pl_secded_dec_checker: two codeword bits share a column");

      assert final (corrected == (expected_flip != '0))
      else $error("pl_secded_dec_checker: corrected disagrees with the syndrome");

      assert final (uncorrectable == (expected_syndrome != '0 && expected_flip == '0))
      else $error("pl_secded_dec_checker: uncorrectable disagrees with the syndrome");

      assert final (data_out == (data ^ expected_flip[DATA_W-1:0]))
      else $error("pl_secded_dec_checker: data out is not the data with the named bit flipped");

      // Two flipped bits give a non-zero syndrome of even weight
      assert final (expected_syndrome == '0 || ^expected_syndrome || uncorrectable && !corrected)
      else $error("pl_secded_dec_checker: even syndrome not flagged uncorrectable");
    end
  end

endmodule
