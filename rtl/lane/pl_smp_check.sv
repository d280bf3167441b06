// Self-match check

module pl_smp_check
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned SMP_LEVELS = NUM_SMP_LEVELS,
    parameter int unsigned COUNT_W    = SMP_COUNT_W
) (
    input  logic           [SMP_LEVELS-1:0][PRICE_W-1:0] buy_price,
    input  logic           [SMP_LEVELS-1:0][COUNT_W-1:0] buy_count,
    input  logic           [SMP_LEVELS-1:0][PRICE_W-1:0] sell_price,
    input  logic           [SMP_LEVELS-1:0][COUNT_W-1:0] sell_count,
    input  logic                                         ahead_apply,
    input  pl_smp_update_t                               ahead_update,
    input  logic                                         check,
    input  pl_smp_update_t                               update,
    output logic                                         smp_cross,
    output logic                                         smp_depth
);

  // Two removals move the best level down by two at most, so levels past the
  // third never decide a cross
  localparam int unsigned CROSS_LEVELS = (SMP_LEVELS < 3) ? SMP_LEVELS : 3;

  logic [  SMP_LEVELS-1:0] buy_taken;
  logic [  SMP_LEVELS-1:0] sell_taken;
  logic [  SMP_LEVELS-1:0] buy_equal;
  logic [  SMP_LEVELS-1:0] sell_equal;
  logic [  SMP_LEVELS-1:0] buy_found;
  logic [  SMP_LEVELS-1:0] sell_found;
  logic [  SMP_LEVELS-1:0] buy_closed;
  logic [  SMP_LEVELS-1:0] sell_closed;
  logic [CROSS_LEVELS-1:0] buy_crossing;
  logic [CROSS_LEVELS-1:0] sell_crossing;

  logic [  SMP_LEVELS-1:0] own_taken;
  logic [  SMP_LEVELS-1:0] own_equal;
  logic [CROSS_LEVELS-1:0] crossing;
  logic [  SMP_LEVELS-1:0] ahead_found;
  logic [  SMP_LEVELS-1:0] ahead_closed;
  logic                    insert_crossing;
  logic                    insert_same;

  logic                    ahead_own;
  logic                    ahead_opposite;
  logic                    ahead_removes;
  logic                    cross_unchanged;
  logic                    cross_after_insert;
  logic                    cross_after_removal;
  logic                    own_full;
  logic                    own_full_after_insert;
  logic                    has_level;
  logic                    has_level_after_removal;
  logic                    depth_unchanged;
  logic                    depth_after_insert;
  logic                    depth_after_removal;

  // Compare every level of both sides in parallel. The side selects come after the
  // compares, on a few bits each, to keep them off the wide ladder buses.
  for (genvar i = 0; i < SMP_LEVELS; i++) begin : g_level
    logic buy_removed;
    logic sell_removed;

    assign buy_taken[i] = buy_count[i] != '0;
    assign sell_taken[i] = sell_count[i] != '0;

    assign buy_equal[i] = buy_taken[i] && buy_price[i] == update.insert_price;
    assign sell_equal[i] = sell_taken[i] && sell_price[i] == update.insert_price;

    assign buy_found[i] = buy_taken[i] && buy_price[i] == ahead_update.insert_price;
    assign sell_found[i] = sell_taken[i] && sell_price[i] == ahead_update.insert_price;

    assign buy_removed = (ahead_update.remove_price && buy_price[i] == ahead_update.price) ||
        (ahead_update.remove_new_price && buy_price[i] == ahead_update.new_price);
    assign sell_removed = (ahead_update.remove_price && sell_price[i] == ahead_update.price) ||
        (ahead_update.remove_new_price && sell_price[i] == ahead_update.new_price);
    assign buy_closed[i] = buy_removed && buy_count[i] == COUNT_W'(1);
    assign sell_closed[i] = sell_removed && sell_count[i] == COUNT_W'(1);
  end

  // A sell crosses buys at or above its price, a buy crosses sells at or below
  for (genvar i = 0; i < CROSS_LEVELS; i++) begin : g_cross
    assign buy_crossing[i]  = buy_taken[i] && buy_price[i] >= update.insert_price;
    assign sell_crossing[i] = sell_taken[i] && sell_price[i] <= update.insert_price;
  end

  assign insert_crossing = update.side ? ahead_update.insert_price >= update.insert_price :
      ahead_update.insert_price <= update.insert_price;
  assign insert_same = ahead_update.insert_price == update.insert_price;

  // Pick the results of each side
  assign own_taken = update.side ? sell_taken : buy_taken;
  assign own_equal = update.side ? sell_equal : buy_equal;
  assign crossing = update.side ? buy_crossing : sell_crossing;
  assign ahead_found = ahead_update.side ? sell_found : buy_found;
  assign ahead_closed = ahead_update.side ? sell_closed : buy_closed;

  // Select the case the operation ahead leaves
  assign ahead_own = ahead_apply && ahead_update.side == update.side;
  assign ahead_opposite = ahead_apply && ahead_update.side != update.side;
  assign ahead_removes = ahead_update.remove_price || ahead_update.remove_new_price;

  // Cross on the opposite side
  assign cross_unchanged = crossing[0];
  assign cross_after_insert = crossing[0] || insert_crossing;
  assign cross_after_removal = |(crossing & ~ahead_closed[CROSS_LEVELS-1:0]);

  always_comb begin
    smp_cross = cross_unchanged;
    if (ahead_opposite && ahead_update.insert) begin
      smp_cross = cross_after_insert;
    end else if (ahead_opposite && ahead_removes) begin
      smp_cross = cross_after_removal;
    end
    smp_cross = check && smp_cross;
  end

  // Depth on the own side
  assign own_full = own_taken[SMP_LEVELS-1];
  if (SMP_LEVELS > 1) begin : g_full_after_insert
    assign own_full_after_insert = (|ahead_found) ? own_full : own_taken[SMP_LEVELS-2];
  end else begin : g_full_after_insert_single
    assign own_full_after_insert = (|ahead_found) ? own_full : 1'b1;
  end

  assign has_level = |own_equal;
  assign has_level_after_removal = |(own_equal & ~ahead_closed);

  assign depth_unchanged = !has_level && own_full;
  assign depth_after_insert = !has_level && !insert_same && own_full_after_insert;
  assign depth_after_removal = !has_level_after_removal && own_full && !(|ahead_closed);

  always_comb begin
    smp_depth = depth_unchanged;
    if (ahead_own && ahead_update.insert) begin
      smp_depth = depth_after_insert;
    end else if (ahead_own && ahead_removes) begin
      smp_depth = depth_after_removal;
    end
    smp_depth = update.insert && smp_depth;
  end

endmodule
