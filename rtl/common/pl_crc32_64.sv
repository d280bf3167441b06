// CRC-32 over one 64-bit beat

module pl_crc32_64 (
    input  logic [31:0] crc_in,
    input  logic [63:0] data,
    output logic [31:0] crc_out
);

  localparam int unsigned CRC_W = 32;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned INPUT_W = CRC_W + DATA_W;
  localparam logic [CRC_W-1:0] POLY_REFLECTED = 32'hEDB88320;

  // Build the XOR matrix at elaboration by running the bit-serial reflected CRC on
  // symbolic inputs. Each state bit is a mask over {data, crc_in}, and row j ends up
  // holding the inputs whose XOR is crc_out[j].
  typedef logic [INPUT_W-1:0] term_t;
  typedef term_t [CRC_W-1:0] matrix_t;

  function automatic matrix_t crc_matrix();
    matrix_t state;
    term_t   feedback;
    for (int unsigned j = 0; j < CRC_W; j++) begin
      state[j] = term_t'(1) << j;
    end
    for (int unsigned i = 0; i < DATA_W; i++) begin
      feedback = state[0] ^ (term_t'(1) << (CRC_W + i));
      for (int unsigned j = 0; j < CRC_W - 1; j++) begin
        state[j] = state[j+1] ^ (POLY_REFLECTED[j] ? feedback : '0);
      end
      state[CRC_W-1] = POLY_REFLECTED[CRC_W-1] ? feedback : '0;
    end
    return state;
  endfunction

  localparam matrix_t MATRIX = crc_matrix();

  logic [INPUT_W-1:0] inputs;

  assign inputs = {data, crc_in};

  // Reduce each row
  for (genvar j = 0; j < CRC_W; j++) begin : g_row
    assign crc_out[j] = ^(inputs & MATRIX[j]);
  end

endmodule
