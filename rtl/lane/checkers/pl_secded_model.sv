// SECDED reference decode

module pl_secded_model #(
    parameter  int unsigned DATA_W  = 23,
    localparam int unsigned CHECK_W = pl_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    input  logic [CHECK_W-1:0] check,
    output logic [ DATA_W-1:0] data_out,
    output logic [CHECK_W-1:0] syndrome,
    output logic               corrected,
    output logic               uncorrectable
);

  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [CODE_W-1:0] flip;

  // Column of one codeword bit, check bits last
  function automatic logic [CHECK_W-1:0] code_column(input int unsigned index);
    if (index < DATA_W) begin
      return CHECK_W'(pl_secded_pkg::column(DATA_W, index));
    end
    return CHECK_W'(1) << (index - DATA_W);
  endfunction

  // Sum the columns of the set data bits, then mark the codeword bit the syndrome names
  always_comb begin
    syndrome = check;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      if (data[index]) begin
        syndrome ^= code_column(index);
      end
    end

    flip = '0;
    for (int unsigned index = 0; index < CODE_W; index++) begin
      flip[index] = syndrome == code_column(index);
    end
  end

  assign data_out = data ^ flip[DATA_W-1:0];
  assign corrected = flip != '0;
  assign uncorrectable = syndrome != '0 && flip == '0;

endmodule
