// SECDED encoder

module pl_secded_enc #(
    parameter  int unsigned DATA_W  = 23,
    localparam int unsigned CHECK_W = pl_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    output logic [CHECK_W-1:0] check
);

  typedef logic [CHECK_W-1:0][DATA_W-1:0] rows_t;

  // Gather the parity-check rows from the column table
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

  localparam rows_t ROWS = data_rows();

  // Check bit parity trees
  for (genvar row = 0; row < CHECK_W; row++) begin : g_check
    assign check[row] = ^(data & ROWS[row]);
  end

endmodule
