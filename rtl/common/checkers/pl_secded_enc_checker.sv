// SECDED encoder checker

module pl_secded_enc_checker #(
    parameter  int unsigned DATA_W  = 23,
    localparam int unsigned CHECK_W = pl_secded_pkg::check_width(DATA_W)
) (
    input logic [ DATA_W-1:0] data,
    input logic [CHECK_W-1:0] check
);

  logic [CHECK_W-1:0] expected_check;

  // Sum the columns of the set data bits
  always_comb begin
    expected_check = '0;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      if (data[index]) begin
        expected_check ^= CHECK_W'(pl_secded_pkg::column(DATA_W, index));
      end
    end
  end

  // Check the check bits once the data has settled
  always_comb begin
    if (!$isunknown(data)) begin
      assert final (check == expected_check)
      else $error("pl_secded_enc_checker: check bits are not the sum of the data columns");
    end
  end

endmodule
