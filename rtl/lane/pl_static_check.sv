// Static order checks

module pl_static_check
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  pl_cfg_t                    cfg,
    input  logic                       lane_static_valid_s1,
    input  logic                       lane_static_order_s1,
    input  logic       [  PRICE_W-1:0] lane_static_price_s1,
    input  logic       [    QTY_W-1:0] lane_static_qty_s1,
    input  logic       [ACCOUNT_W-1:0] lane_static_account_s1,
    input  logic       [  PRICE_W-1:0] sym_static_price_s1,
    input  logic       [   BAND_W-1:0] sym_static_band_s1,
    input  logic                       sym_static_restricted_s1,
    input  logic                       sym_static_price_valid_s1,
    output pl_reason_e                 static_lane_reason_s4
);

  localparam int unsigned BAND_PRODUCT_W = PRICE_W + BAND_W;
  localparam int unsigned BOUND_W = PRICE_W + 1;

  typedef logic [2*HALF_W-1:0] partial_t;

  // ---------------------------------------------------------------------------
  // S1: partial products and the quantity check
  // ---------------------------------------------------------------------------

  logic                     valid_s2_q;
  logic                     valid_s3_q;
  logic                     order_s2_q;
  logic                     order_s3_q;
  partial_t [          3:0] notional_partial_s2_q;
  partial_t [          1:0] band_partial_s2_q;
  logic     [  PRICE_W-1:0] price_s2_q;
  logic     [  PRICE_W-1:0] price_s3_q;
  logic     [  PRICE_W-1:0] reference_s2_q;
  logic     [  PRICE_W-1:0] reference_s3_q;
  logic                     restricted_s2_q;
  logic                     restricted_s3_q;
  logic                     priced_s2_q;
  logic                     priced_s3_q;
  logic                     over_qty_s2_q;
  logic                     over_qty_s3_q;
  logic     [ACCOUNT_W-1:0] account_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else begin
      valid_s2_q <= lane_static_valid_s1;
      valid_s3_q <= valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_static_valid_s1) begin
      order_s2_q <= lane_static_order_s1;
      notional_partial_s2_q[0] <= lane_static_price_s1[HALF_W-1:0] * lane_static_qty_s1[HALF_W-1:0];
      notional_partial_s2_q[1] <= lane_static_price_s1[HALF_W-1:0] *
          lane_static_qty_s1[QTY_W-1:HALF_W];
      notional_partial_s2_q[2] <= lane_static_price_s1[PRICE_W-1:HALF_W] *
          lane_static_qty_s1[HALF_W-1:0];
      notional_partial_s2_q[3] <= lane_static_price_s1[PRICE_W-1:HALF_W] *
          lane_static_qty_s1[QTY_W-1:HALF_W];
      band_partial_s2_q[0] <= sym_static_price_s1[HALF_W-1:0] * sym_static_band_s1;
      band_partial_s2_q[1] <= sym_static_price_s1[PRICE_W-1:HALF_W] * sym_static_band_s1;
      price_s2_q <= lane_static_price_s1;
      reference_s2_q <= sym_static_price_s1;
      restricted_s2_q <= sym_static_restricted_s1;
      priced_s2_q <= sym_static_price_valid_s1;
      over_qty_s2_q <= lane_static_qty_s1 > cfg.account_max_qty[lane_static_account_s1];
      account_s2_q <= lane_static_account_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // S2: notional and collar band
  // ---------------------------------------------------------------------------

  logic [     PRODUCT_W-1:0] notional_s2;
  logic [BAND_PRODUCT_W-1:0] band_product_s2;
  logic [       PRICE_W-1:0] band_s3_q;
  logic                      over_notional_s3_q;
  logic [    NOTIONAL_W-1:0] max_notional_s2;

  assign notional_s2 = {notional_partial_s2_q[3], notional_partial_s2_q[0]} +
      {{HALF_W{1'b0}}, notional_partial_s2_q[1], {HALF_W{1'b0}}} +
      {{HALF_W{1'b0}}, notional_partial_s2_q[2], {HALF_W{1'b0}}};
  assign band_product_s2 = {band_partial_s2_q[1], {HALF_W{1'b0}}} +
      BAND_PRODUCT_W'(band_partial_s2_q[0]);
  assign max_notional_s2 = cfg.account_max_notional[account_s2_q];

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      order_s3_q <= order_s2_q;
      band_s3_q <= band_product_s2[BAND_PRODUCT_W-1:BAND_W];
      over_notional_s3_q <= notional_s2 > max_notional_s2;
      price_s3_q <= price_s2_q;
      reference_s3_q <= reference_s2_q;
      restricted_s3_q <= restricted_s2_q;
      priced_s3_q <= priced_s2_q;
      over_qty_s3_q <= over_qty_s2_q;
    end
  end

  // ---------------------------------------------------------------------------
  // S3: collar and the first static reason
  // ---------------------------------------------------------------------------

  logic       [BOUND_W-1:0] upper_s3;
  logic       [BOUND_W-1:0] lower_s3;
  logic                     outside_collar_s3;
  pl_reason_e               reason_s3;

  assign upper_s3 = BOUND_W'(reference_s3_q) + BOUND_W'(band_s3_q);
  assign lower_s3 = BOUND_W'(price_s3_q) + BOUND_W'(band_s3_q);
  assign outside_collar_s3 = BOUND_W'(price_s3_q) > upper_s3 || lower_s3 < BOUND_W'(reference_s3_q);

  always_comb begin
    reason_s3 = RSN_NONE;
    if (order_s3_q) begin
      if (restricted_s3_q) begin
        reason_s3 = RSN_RESTRICTED;
      end else if (!priced_s3_q) begin
        reason_s3 = RSN_NO_PRICE;
      end else if (outside_collar_s3) begin
        reason_s3 = RSN_COLLAR;
      end else if (over_qty_s3_q) begin
        reason_s3 = RSN_MAX_QTY;
      end else if (over_notional_s3_q) begin
        reason_s3 = RSN_MAX_NOTIONAL;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      static_lane_reason_s4 <= reason_s3;
    end
  end

endmodule
