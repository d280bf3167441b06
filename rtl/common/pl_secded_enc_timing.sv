// SECDED encoder between registers

module pl_secded_enc_timing #(
    parameter  int unsigned DATA_W  = 247,
    localparam int unsigned CHECK_W = pl_secded_pkg::check_width(DATA_W)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               write_valid,
    input  logic [ DATA_W-1:0] write_data,
    output logic               encode_valid,
    output logic [ DATA_W-1:0] encode_data,
    output logic [CHECK_W-1:0] encode_check
);

  logic               valid_q;
  logic [ DATA_W-1:0] data_q;
  logic               encode_valid_q;
  logic [ DATA_W-1:0] encode_data_q;
  logic [CHECK_W-1:0] encode_check_q;

  logic [CHECK_W-1:0] check;

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      data_q <= write_data;
    end
  end

  pl_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data_q),
      .check(check)
  );

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      encode_valid_q <= 1'b0;
    end else begin
      encode_valid_q <= valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q) begin
      encode_data_q  <= data_q;
      encode_check_q <= check;
    end
  end

  assign encode_valid = encode_valid_q;
  assign encode_data  = encode_data_q;
  assign encode_check = encode_check_q;

endmodule
