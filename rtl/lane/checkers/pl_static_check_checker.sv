// Static check notional checker

module pl_static_check_checker
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             valid_s2,
    input logic [PRICE_W-1:0]               price_s2,
    input logic [QTY_W-1:0]                 qty_s2,
    input logic                             valid_s3,
    input logic [3:0][2*HALF_W-1:0]         notional_partial_s3_q,
    input logic [PRODUCT_W-1:0]             notional_s3
);

  logic [1:0][HALF_W-1:0]   price_half_s3_q;
  logic [1:0][HALF_W-1:0]   qty_half_s3_q;
  logic [3:0][2*HALF_W-1:0] expected_partial_s3;
  logic [PRODUCT_W-1:0]     expected_notional_s3;

  // Keep the price and quantity that stage 2 saw
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      price_half_s3_q <= price_s2;
      qty_half_s3_q <= qty_s2;
    end
  end

  // Form each 16x16 partial whole, as a single-stage multiply would
  always_comb begin
    for (int part = 0; part < 4; part++) begin
      expected_partial_s3[part] = price_half_s3_q[part/2] * qty_half_s3_q[part%2];
    end
    expected_notional_s3 = PRODUCT_W'(price_half_s3_q) * PRODUCT_W'(qty_half_s3_q);
  end

  // Compare with case equality, so that unknown operands must give the same unknown result
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 |->
      notional_partial_s3_q === expected_partial_s3)
  else $error("pl_static_check_checker: notional partial differs from the stage 2 product");

  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 |->
      notional_s3 === expected_notional_s3)
  else $error("pl_static_check_checker: notional differs from price times quantity");

endmodule
