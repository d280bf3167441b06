// Static order checks

module pl_static_check
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  pl_cfg_t                    cfg,
    input  logic                       lane_static_valid_s1,
    input  logic       [  PRICE_W-1:0] lane_static_price_s1,
    input  logic       [    QTY_W-1:0] lane_static_qty_s1,
    input  logic                       lane_static_valid_s2,
    input  logic                       lane_static_order_s2,
    input  logic       [  PRICE_W-1:0] lane_static_price_s2,
    input  logic       [    QTY_W-1:0] lane_static_qty_s2,
    input  logic       [ACCOUNT_W-1:0] lane_static_account_s2,
    input  logic       [  PRICE_W-1:0] sym_static_price_s2,
    input  logic       [   BAND_W-1:0] sym_static_band_s2,
    input  logic                       sym_static_restricted_s2,
    input  logic                       sym_static_price_valid_s2,
    output pl_reason_e                 static_lane_reason_s6
);

  localparam int unsigned BAND_PRODUCT_W = PRICE_W + BAND_W;
  localparam int unsigned BOUND_W = PRICE_W + 1;
  localparam int unsigned NOTIONAL_PARTS = 4;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned SLICE_W = HALF_W + BYTE_W;

  typedef logic [2*HALF_W-1:0] partial_t;

  // Price half times the high and low bytes of a quantity half
  typedef struct packed {
    logic [SLICE_W-1:0] high;
    logic [SLICE_W-1:0] low;
  } slice_pair_t;

  function automatic slice_pair_t slices_of(logic [HALF_W-1:0] price, logic [HALF_W-1:0] qty);
    return '{high: price * qty[HALF_W-1:BYTE_W], low: price * qty[BYTE_W-1:0]};
  endfunction

  function automatic partial_t partial_of(slice_pair_t slices);
    return {slices.high, {BYTE_W{1'b0}}} + partial_t'(slices.low);
  endfunction

  // Fields carried to the collar compare
  typedef struct packed {
    logic                 order;
    logic [PRICE_W-1:0]   price;
    logic [PRICE_W-1:0]   ref_price;
    logic                 restricted;
    logic                 priced;
    logic                 over_qty;
    logic [ACCOUNT_W-1:0] account;
  } carry_t;

  logic   [5:3] valid_q;
  carry_t       carry_s3_q;
  carry_t       carry_s4_q;
  carry_t       carry_s5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[4:3], lane_static_valid_s2};
    end
  end

  // ---------------------------------------------------------------------------
  // S1: notional slices
  // ---------------------------------------------------------------------------

  logic        [1:0][HALF_W-1:0] price_half_s1;
  logic        [1:0][HALF_W-1:0] qty_half_s1;
  slice_pair_t [NOTIONAL_PARTS-1:0] notional_slice_s2_q;

  assign price_half_s1 = lane_static_price_s1;
  assign qty_half_s1 = lane_static_qty_s1;

  // Start each 16x16 partial a stage early as two 16x8 products
  always_ff @(posedge clk) begin
    if (lane_static_valid_s1) begin
      notional_slice_s2_q[0] <= slices_of(price_half_s1[0], qty_half_s1[0]);
      notional_slice_s2_q[1] <= slices_of(price_half_s1[0], qty_half_s1[1]);
      notional_slice_s2_q[2] <= slices_of(price_half_s1[1], qty_half_s1[0]);
      notional_slice_s2_q[3] <= slices_of(price_half_s1[1], qty_half_s1[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // S2: notional partial products and the quantity check; symbol data registered
  // ---------------------------------------------------------------------------

  partial_t [NOTIONAL_PARTS-1:0] notional_partial_s3_q;
  logic     [        BAND_W-1:0] band_s3_q;

  always_ff @(posedge clk) begin
    if (lane_static_valid_s2) begin
      for (int part = 0; part < NOTIONAL_PARTS; part++) begin
        notional_partial_s3_q[part] <= partial_of(notional_slice_s2_q[part]);
      end
      band_s3_q <= sym_static_band_s2;
      carry_s3_q <= '{
          order: lane_static_order_s2,
          price: lane_static_price_s2,
          ref_price: sym_static_price_s2,
          restricted: sym_static_restricted_s2,
          priced: sym_static_price_valid_s2,
          over_qty: lane_static_qty_s2 > cfg.account_max_qty[lane_static_account_s2],
          account: lane_static_account_s2
      };
    end
  end

  // ---------------------------------------------------------------------------
  // S3: notional sum, band partial products
  // ---------------------------------------------------------------------------

  logic     [PRODUCT_W-1:0] notional_s3;
  logic     [PRODUCT_W-1:0] notional_s4_q;
  partial_t [          1:0] band_partial_s4_q;

  assign notional_s3 = {notional_partial_s3_q[3], notional_partial_s3_q[0]} +
      {{HALF_W{1'b0}}, notional_partial_s3_q[1], {HALF_W{1'b0}}} +
      {{HALF_W{1'b0}}, notional_partial_s3_q[2], {HALF_W{1'b0}}};

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      notional_s4_q <= notional_s3;
      band_partial_s4_q[0] <= carry_s3_q.ref_price[HALF_W-1:0] * band_s3_q;
      band_partial_s4_q[1] <= carry_s3_q.ref_price[PRICE_W-1:HALF_W] * band_s3_q;
      carry_s4_q <= carry_s3_q;
    end
  end

  // ---------------------------------------------------------------------------
  // S4: collar band and the notional check
  // ---------------------------------------------------------------------------

  logic [BAND_PRODUCT_W-1:0] band_product_s4;
  logic [       PRICE_W-1:0] band_s5_q;
  logic                      over_notional_s5_q;

  // Band = ref_price * fraction / 65536
  assign band_product_s4 = {band_partial_s4_q[1], {HALF_W{1'b0}}} +
      BAND_PRODUCT_W'(band_partial_s4_q[0]);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      band_s5_q <= band_product_s4[BAND_PRODUCT_W-1:BAND_W];
      over_notional_s5_q <= notional_s4_q > cfg.account_max_notional[carry_s4_q.account];
      carry_s5_q <= carry_s4_q;
    end
  end

  // ---------------------------------------------------------------------------
  // S5: collar and the first static reason
  // ---------------------------------------------------------------------------

  logic       [BOUND_W-1:0] upper_s5;
  logic       [BOUND_W-1:0] lower_s5;
  logic                     outside_collar_s5;
  pl_reason_e               reason_s5;

  assign upper_s5 = BOUND_W'(carry_s5_q.ref_price) + BOUND_W'(band_s5_q);
  assign lower_s5 = BOUND_W'(carry_s5_q.price) + BOUND_W'(band_s5_q);
  assign outside_collar_s5 = BOUND_W'(carry_s5_q.price) > upper_s5 ||
      lower_s5 < BOUND_W'(carry_s5_q.ref_price);

  always_comb begin
    reason_s5 = RSN_NONE;
    if (carry_s5_q.order) begin
      if (carry_s5_q.restricted) begin
        reason_s5 = RSN_RESTRICTED;
      end else if (!carry_s5_q.priced) begin
        reason_s5 = RSN_NO_PRICE;
      end else if (outside_collar_s5) begin
        reason_s5 = RSN_COLLAR;
      end else if (carry_s5_q.over_qty) begin
        reason_s5 = RSN_MAX_QTY;
      end else if (over_notional_s5_q) begin
        reason_s5 = RSN_MAX_NOTIONAL;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      static_lane_reason_s6 <= reason_s5;
    end
  end

endmodule
