// SECDED decoder between registers

module pl_secded_dec_timing #(
    parameter  int unsigned DATA_W  = 247,
    localparam int unsigned CHECK_W = pl_secded_pkg::check_width(DATA_W)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               read_valid,
    input  logic [ DATA_W-1:0] read_data,
    input  logic [CHECK_W-1:0] read_check,
    output logic               decode_valid,
    output logic [ DATA_W-1:0] decode_data,
    output logic [CHECK_W-1:0] decode_syndrome,
    output logic               decode_corrected,
    output logic               decode_uncorrectable
);

  logic               valid_q;
  logic [ DATA_W-1:0] data_q;
  logic [CHECK_W-1:0] check_q;
  logic               decode_valid_q;
  logic [ DATA_W-1:0] decode_data_q;
  logic [CHECK_W-1:0] decode_syndrome_q;
  logic               decode_corrected_q;
  logic               decode_uncorrectable_q;

  logic [ DATA_W-1:0] data_out;
  logic [CHECK_W-1:0] syndrome;
  logic               corrected;
  logic               uncorrectable;

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      data_q  <= read_data;
      check_q <= read_check;
    end
  end

  pl_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data         (data_q),
      .check        (check_q),
      .data_out     (data_out),
      .syndrome     (syndrome),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid_q <= 1'b0;
    end else begin
      decode_valid_q <= valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q) begin
      decode_data_q          <= data_out;
      decode_syndrome_q      <= syndrome;
      decode_corrected_q     <= corrected;
      decode_uncorrectable_q <= uncorrectable;
    end
  end

  assign decode_valid         = decode_valid_q;
  assign decode_data          = decode_data_q;
  assign decode_syndrome      = decode_syndrome_q;
  assign decode_corrected     = decode_corrected_q;
  assign decode_uncorrectable = decode_uncorrectable_q;

endmodule
