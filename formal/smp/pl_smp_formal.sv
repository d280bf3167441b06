// Self-match ladder proof

module pl_smp_formal
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter  int unsigned SMP_LEVELS  = 3,
    parameter  int unsigned COUNT_W     = 3,
    parameter  int unsigned HANDLES     = 2 ** COUNT_W - 1,
    parameter  int unsigned VALUE_W     = 3,
    parameter  bit          FREE_PRICES = 1'b0,
    localparam int unsigned VALUES      = 2 ** VALUE_W,
    localparam int unsigned HANDLE_W    = $clog2(HANDLES),
    localparam int unsigned SHADOW_W    = COUNT_W + 1,
    localparam int unsigned DISTINCT_W  = $clog2(VALUES + 1)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    // Prices that the updates use, taken in reset when free
    input  logic           [  VALUES-1:0][PRICE_W-1:0] lane_smp_prices,
    // Committed update and the handle whose prices it changes
    input  logic           [HANDLE_W-1:0]              lane_smp_handle,
    input  pl_smp_update_t                             lane_smp_update,
    // Checked operation, with the committed update as its ahead case when applied
    input  logic                                       lane_smp_ahead_apply,
    input  pl_smp_update_t                             lane_smp_idle_update,
    input  logic                                       lane_smp_check,
    input  pl_smp_update_t                             lane_smp_query,
    output logic                                       smp_lane_cross,
    output logic                                       smp_lane_depth
);

  // Shadow multiset, and the handles that track each price
  typedef logic [1:0][VALUES-1:0][SHADOW_W-1:0] shadow_t;
  typedef logic [1:0][VALUES-1:0][HANDLES-1:0] tracker_t;

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Neighbours differ in the lowest bit, across bit 16, in the highest bit and at both ends
  localparam logic [7:0][PRICE_W-1:0] EDGE_PRICES = {
    32'hFFFF_FFFF,
    32'hFFFF_FFFE,
    32'h8000_0000,
    32'h7FFF_FFFF,
    32'h0001_0000,
    32'h0000_FFFF,
    32'h0000_0001,
    32'h0000_0000
  };

  logic           [    VALUES-1:0][   PRICE_W-1:0]              price_table;
  logic           [           1:0][SMP_LEVELS-1:0][PRICE_W-1:0] ladder_price_q;
  logic           [           1:0][SMP_LEVELS-1:0][COUNT_W-1:0] ladder_count_q;
  logic           [SMP_LEVELS-1:0][   PRICE_W-1:0]              updated_price;
  logic           [SMP_LEVELS-1:0][   COUNT_W-1:0]              updated_count;
  tracker_t                                                     tracker_q;
  tracker_t                                                     tracker_next;
  shadow_t                                                      shadow_q;
  shadow_t                                                      shadow_next;
  logic           [           1:0][DISTINCT_W-1:0]              distinct;
  logic           [           1:0][DISTINCT_W-1:0]              distinct_next;
  logic           [   VALUE_W-1:0]                              insert_value;
  logic           [   VALUE_W-1:0]                              remove_value;
  logic           [   VALUE_W-1:0]                              remove_new_value;
  pl_smp_update_t                                               ahead_update;
  logic                                                         update_legal;
  logic                                                         expect_cross;
  logic                                                         expect_cross_next;
  logic                                                         expect_depth;
  logic                                                         expect_depth_next;

  function automatic logic [DISTINCT_W-1:0] distinct_prices(input shadow_t counts,
                                                            input logic side);
    distinct_prices = '0;
    for (int value = 0; value < VALUES; value++) begin
      distinct_prices += DISTINCT_W'(counts[side][value] != '0);
    end
  endfunction

  function automatic logic listed(input logic [PRICE_W-1:0] price);
    listed = 1'b0;
    for (int value = 0; value < VALUES; value++) begin
      listed |= price_table[value] == price;
    end
  endfunction

  function automatic logic [VALUE_W-1:0] value_of(input logic [PRICE_W-1:0] price);
    value_of = '0;
    for (int value = 0; value < VALUES; value++) begin
      if (price_table[value] == price) begin
        value_of = VALUE_W'(value);
      end
    end
  endfunction

  function automatic logic held(input shadow_t counts, input logic side,
                                input logic [PRICE_W-1:0] price);
    return listed(price) && counts[side][value_of(price)] != '0;
  endfunction

  // Buy at x crosses a sell at or below x, sell at x a buy at or above x
  function automatic logic crosses(input shadow_t counts, input logic side,
                                   input logic [PRICE_W-1:0] price);
    crosses = 1'b0;
    for (int value = 0; value < VALUES; value++) begin
      if (counts[!side][value] != '0 && (side == SIDE_BUY ? price_table[value] <= price :
          price_table[value] >= price)) begin
        crosses = 1'b1;
      end
    end
  endfunction

  // Start in reset, then stay out of it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started == rst_n);

  // Take the edge prices, or any increasing prices fixed after reset
  if (FREE_PRICES) begin : g_free_prices
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        price_table <= lane_smp_prices;
      end
    end

    for (genvar value = 1; value < VALUES; value++) begin : g_order
      assume property (@(posedge clk) !rst_n || price_table[value-1] < price_table[value]);
    end
  end else begin : g_edge_prices
    if (VALUES != 8) begin : g_size
      $error("pl_smp_formal: the edge prices need VALUE_W = 3");
    end

    assign price_table = EDGE_PRICES;
  end

  // Legal updates: an insert the depth rule allows, by a handle that does not track the
  // price yet, or removal of prices the handle tracks. Inserts are not refused for
  // crossing, so the proof also covers crossed ladders, which the lane never builds.
  assign insert_value     = value_of(lane_smp_update.insert_price);
  assign remove_value     = value_of(lane_smp_update.price);
  assign remove_new_value = value_of(lane_smp_update.new_price);

  always_comb begin
    update_legal = 32'(lane_smp_handle) < HANDLES;
    if (lane_smp_update.insert) begin
      update_legal &= !lane_smp_update.remove_price && !lane_smp_update.remove_new_price;
      update_legal &= listed(lane_smp_update.insert_price);
      update_legal &= !tracker_q[lane_smp_update.side][insert_value][lane_smp_handle];
      update_legal &= held(
          shadow_q, lane_smp_update.side, lane_smp_update.insert_price
      ) || distinct[lane_smp_update.side] < DISTINCT_W'(SMP_LEVELS);
    end
    if (lane_smp_update.remove_price) begin
      update_legal &= listed(lane_smp_update.price);
      update_legal &= tracker_q[lane_smp_update.side][remove_value][lane_smp_handle];
    end
    if (lane_smp_update.remove_new_price) begin
      update_legal &= listed(lane_smp_update.new_price);
      update_legal &= tracker_q[lane_smp_update.side][remove_new_value][lane_smp_handle];
    end
    if (lane_smp_update.remove_price && lane_smp_update.remove_new_price) begin
      update_legal &= lane_smp_update.price != lane_smp_update.new_price;
    end
  end

  assume property (@(posedge clk) !rst_n || update_legal);

  // Only a participating operation adds a price
  assume property (@(posedge clk) !rst_n || !lane_smp_query.insert || lane_smp_check);

  // Apply the update to the shadow and to the handles that track each price
  always_comb begin
    shadow_next  = shadow_q;
    tracker_next = tracker_q;
    if (lane_smp_update.insert) begin
      shadow_next[lane_smp_update.side][insert_value] += 1'b1;
      tracker_next[lane_smp_update.side][insert_value][lane_smp_handle] = 1'b1;
    end
    if (lane_smp_update.remove_price) begin
      shadow_next[lane_smp_update.side][remove_value] -= 1'b1;
      tracker_next[lane_smp_update.side][remove_value][lane_smp_handle] = 1'b0;
    end
    if (lane_smp_update.remove_new_price) begin
      shadow_next[lane_smp_update.side][remove_new_value] -= 1'b1;
      tracker_next[lane_smp_update.side][remove_new_value][lane_smp_handle] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q  <= '0;
      tracker_q <= '0;
    end else begin
      shadow_q  <= shadow_next;
      tracker_q <= tracker_next;
    end
  end

  assign distinct[0]      = distinct_prices(shadow_q, 1'b0);
  assign distinct[1]      = distinct_prices(shadow_q, 1'b1);
  assign distinct_next[0] = distinct_prices(shadow_next, 1'b0);
  assign distinct_next[1] = distinct_prices(shadow_next, 1'b1);

  // Ladder side held in registers, updated when the update names it
  pl_smp_update #(
      .SMP_LEVELS(SMP_LEVELS),
      .COUNT_W   (COUNT_W)
  ) u_update (
      .ladder_price (ladder_price_q[lane_smp_update.side]),
      .ladder_count (ladder_count_q[lane_smp_update.side]),
      .update       (lane_smp_update),
      .updated_price(updated_price),
      .updated_count(updated_count)
  );

  for (genvar side = 0; side < 2; side++) begin : g_ladder
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ladder_price_q[side] <= '0;
        ladder_count_q[side] <= '0;
      end else if (lane_smp_update.side == 1'(side)) begin
        ladder_price_q[side] <= updated_price;
        ladder_count_q[side] <= updated_count;
      end
    end
  end

  // Check against the registered ladders, the committed update one ahead when applied
  assign ahead_update = lane_smp_ahead_apply ? lane_smp_update : lane_smp_idle_update;

  pl_smp_check #(
      .SMP_LEVELS(SMP_LEVELS),
      .COUNT_W   (COUNT_W)
  ) u_check (
      .buy_price   (ladder_price_q[SIDE_BUY]),
      .buy_count   (ladder_count_q[SIDE_BUY]),
      .sell_price  (ladder_price_q[SIDE_SELL]),
      .sell_count  (ladder_count_q[SIDE_SELL]),
      .ahead_apply (lane_smp_ahead_apply),
      .ahead_update(ahead_update),
      .check       (lane_smp_check),
      .update      (lane_smp_query),
      .smp_cross   (smp_lane_cross),
      .smp_depth   (smp_lane_depth)
  );

  assign expect_cross = lane_smp_check && crosses(
      shadow_q, lane_smp_query.side, lane_smp_query.insert_price
  );
  assign expect_cross_next = lane_smp_check && crosses(
      shadow_next, lane_smp_query.side, lane_smp_query.insert_price
  );
  assign expect_depth = lane_smp_query.insert && !held(
      shadow_q, lane_smp_query.side, lane_smp_query.insert_price
  ) && distinct[lane_smp_query.side] >= DISTINCT_W'(SMP_LEVELS);
  assign expect_depth_next = lane_smp_query.insert && !held(
      shadow_next, lane_smp_query.side, lane_smp_query.insert_price
  ) && distinct_next[lane_smp_query.side] >= DISTINCT_W'(SMP_LEVELS);

  // Check answers
  ast_cross :
  assert property (@(posedge clk) !rst_n || smp_lane_cross ==
      (lane_smp_ahead_apply ? expect_cross_next : expect_cross));

  ast_depth :
  assert property (@(posedge clk) !rst_n || smp_lane_depth ==
      (lane_smp_ahead_apply ? expect_depth_next : expect_depth));

  // Counts have room for every handle
  ast_count_room :
  assert property (@(posedge clk) !rst_n || !lane_smp_update.insert ||
      shadow_q[lane_smp_update.side][insert_value] < SHADOW_W'(COUNT_MAX));

  // Every shadow count is the number of handles that track the price
  for (genvar side = 0; side < 2; side++) begin : g_tracker
    for (genvar value = 0; value < VALUES; value++) begin : g_value
      ast_shadow_tracked :
      assert property (@(posedge clk) !rst_n || shadow_q[side][value] == SHADOW_W'($countones(
          tracker_q[side][value]
      )));
    end
  end

  // Ladder equals the shadow multiset
  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar level = 0; level < SMP_LEVELS; level++) begin : g_level
      logic [PRICE_W-1:0] price;
      logic [COUNT_W-1:0] count;

      assign price = ladder_price_q[side][level];
      assign count = ladder_count_q[side][level];

      ast_level_count :
      assert property (@(posedge clk) !rst_n || count == '0 || (listed(
          price
      ) && SHADOW_W'(count) == shadow_q[side][value_of(
          price
      )]));

      ast_free_zero :
      assert property (@(posedge clk) !rst_n || count != '0 || price == '0);

      if (level > 0) begin : g_above
        logic [PRICE_W-1:0] price_above;
        logic [COUNT_W-1:0] count_above;

        assign price_above = ladder_price_q[side][level-1];
        assign count_above = ladder_count_q[side][level-1];

        ast_contiguous :
        assert property (@(posedge clk) !rst_n || count == '0 || count_above != '0);

        ast_order :
        assert property (@(posedge clk) !rst_n || count == '0 || (side == SIDE_BUY ?
            price_above > price : price_above < price));
      end
    end

    for (genvar value = 0; value < VALUES; value++) begin : g_value
      logic [SMP_LEVELS-1:0] level_match;

      for (genvar level = 0; level < SMP_LEVELS; level++) begin : g_level
        assign level_match[level] = ladder_count_q[side][level] != '0 &&
            ladder_price_q[side][level] == price_table[value];
      end

      ast_shadow_level :
      assert property (@(posedge clk) !rst_n || shadow_q[side][value] == '0 || |level_match);
    end

    // Full side, count at its maximum, lowest and highest prices taken
    cov_full :
    cover property (@(posedge clk) rst_n && ladder_count_q[side][SMP_LEVELS-1] != '0);

    cov_count_max :
    cover property (@(posedge clk) rst_n && ladder_count_q[side][0] == COUNT_MAX);

    cov_price_ends :
    cover property (@(posedge clk) rst_n && ladder_count_q[side][SMP_LEVELS-1] != '0 &&
        ladder_price_q[side][0] == (side == SIDE_BUY ? '1 : '0) &&
        ladder_price_q[side][SMP_LEVELS-1] == (side == SIDE_BUY ? '0 : '1));
  end

  // Update shapes: insert ahead of level 0, two levels closing up on a full side
  cov_insert_front :
  cover property (@(posedge clk) rst_n && lane_smp_update.insert &&
      ladder_count_q[lane_smp_update.side][0] != '0 &&
      !held(
      shadow_q, lane_smp_update.side, lane_smp_update.insert_price
  ) && (lane_smp_update.side == SIDE_BUY ? lane_smp_update.insert_price >
        ladder_price_q[SIDE_BUY][0] : lane_smp_update.insert_price < ladder_price_q[SIDE_SELL][0]));

  if (SMP_LEVELS > 2) begin : g_between
    cov_insert_between :
    cover property (@(posedge clk) rst_n && lane_smp_update.insert &&
        ladder_count_q[lane_smp_update.side][1] != '0 &&
        !held(
        shadow_q, lane_smp_update.side, lane_smp_update.insert_price
    ) && (lane_smp_update.side == SIDE_BUY ? lane_smp_update.insert_price < ladder_price_q[
          SIDE_BUY][0] && lane_smp_update.insert_price > ladder_price_q[SIDE_BUY][1] :
          lane_smp_update.insert_price > ladder_price_q[SIDE_SELL][0] &&
          lane_smp_update.insert_price < ladder_price_q[SIDE_SELL][1]));
  end

  // With three levels or more, the last level moves up past both removed levels
  cov_close_two :
  cover property (@(posedge clk) rst_n && lane_smp_update.remove_price &&
      lane_smp_update.remove_new_price &&
      ladder_count_q[lane_smp_update.side][SMP_LEVELS-1] != '0 &&
      shadow_q[lane_smp_update.side][remove_value] == SHADOW_W'(1) &&
      shadow_q[lane_smp_update.side][remove_new_value] == SHADOW_W'(1) &&
      (SMP_LEVELS == 2 ||
      ladder_price_q[lane_smp_update.side][SMP_LEVELS-1] != lane_smp_update.price &&
      ladder_price_q[lane_smp_update.side][SMP_LEVELS-1] != lane_smp_update.new_price));

  // Check answers, the ahead update changing each
  cov_cross_equal :
  cover property (@(posedge clk) rst_n && !lane_smp_ahead_apply && expect_cross && !crosses(
      shadow_q,
      lane_smp_query.side,
      lane_smp_query.side == SIDE_BUY ?
      lane_smp_query.insert_price - 1'b1 : lane_smp_query.insert_price + 1'b1
  ));

  cov_depth :
  cover property (@(posedge clk) rst_n && !lane_smp_ahead_apply && expect_depth && !expect_cross);

  cov_ahead_cross_set :
  cover property (@(posedge clk) rst_n && lane_smp_ahead_apply && expect_cross_next &&
      !expect_cross);

  cov_ahead_cross_clear :
  cover property (@(posedge clk) rst_n && lane_smp_ahead_apply && !expect_cross_next &&
      expect_cross);

  cov_ahead_depth_set :
  cover property (@(posedge clk) rst_n && lane_smp_ahead_apply && expect_depth_next &&
      !expect_depth);

  cov_ahead_depth_clear :
  cover property (@(posedge clk) rst_n && lane_smp_ahead_apply && !expect_depth_next &&
      expect_depth);

endmodule
