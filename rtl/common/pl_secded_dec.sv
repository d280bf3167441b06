// SECDED decoder

module pl_secded_dec #(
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

  typedef logic [CHECK_W-1:0][DATA_W-1:0] rows_t;
  typedef logic [DATA_W-1:0][CHECK_W-1:0] columns_t;
  typedef logic [2**CHECK_W-1:0] syndrome_set_t;

  // Gather the parity-check rows and columns from the column table
  function automatic rows_t data_rows();
    rows_t rows = '0;
    pl_secded_pkg::pl_secded_column_t column;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      column = pl_secded_pkg::column(DATA_W, index);
      for (int unsigned row = 0; row < CHECK_W; row++) begin
        rows[row][index] = column[row];
      end
    end
    return rows;
  endfunction

  function automatic columns_t data_columns();
    columns_t columns = '0;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      columns[index] = CHECK_W'(pl_secded_pkg::column(DATA_W, index));
    end
    return columns;
  endfunction

  // Mark the odd-weight syndromes above weight 1 that are no data column
  function automatic syndrome_set_t odd_unused();
    syndrome_set_t unused = '0;
    for (int unsigned value = 0; value < 2 ** CHECK_W; value++) begin
      unused[value] = $countones(value) % 2 == 1 && $countones(value) > 1;
      for (int unsigned index = 0; index < DATA_W; index++) begin
        if (CHECK_W'(pl_secded_pkg::column(DATA_W, index)) == CHECK_W'(value)) begin
          unused[value] = 1'b0;
        end
      end
    end
    return unused;
  endfunction

  localparam rows_t ROWS = data_rows();
  localparam columns_t COLUMNS = data_columns();
  localparam syndrome_set_t ODD_UNUSED = odd_unused();

  logic [DATA_W-1:0] data_match;
  logic              column_match;

  // Syndrome parity trees
  for (genvar row = 0; row < CHECK_W; row++) begin : g_syndrome
    assign syndrome[row] = ^(data & ROWS[row]) ^ check[row];
  end

  // Compare the syndrome with every data column
  for (genvar index = 0; index < DATA_W; index++) begin : g_match
    assign data_match[index] = syndrome == COLUMNS[index];
  end

  assign data_out = data ^ data_match;

  // Flag one flipped bit, or a non-zero syndrome that is no column. Every column has odd
  // weight, so the parity and the few odd values that the code leaves out (none at 247 bits)
  // decide the flags without the wide OR of the column compares.
  assign column_match = ^syndrome && !ODD_UNUSED[syndrome];

  assign corrected = column_match;
  assign uncorrectable = |syndrome && !column_match;

endmodule
