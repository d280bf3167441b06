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

  localparam rows_t ROWS = data_rows();
  localparam columns_t COLUMNS = data_columns();

  // A code that holds every odd-weight column needs no column compare for its flags
  localparam bit EVERY_ODD_COLUMN = DATA_W + CHECK_W == 2 ** (CHECK_W - 1);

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

  // Flag one flipped bit, or a non-zero syndrome that is no column
  if (EVERY_ODD_COLUMN) begin : g_parity_flags
    assign column_match = ^syndrome;
  end else begin : g_column_flags
    logic [CHECK_W-1:0] check_match;

    for (genvar row = 0; row < CHECK_W; row++) begin : g_check
      assign check_match[row] = syndrome == CHECK_W'(1) << row;
    end

    assign column_match = |data_match || |check_match;
  end

  assign corrected = column_match;
  assign uncorrectable = |syndrome && !column_match;

endmodule
