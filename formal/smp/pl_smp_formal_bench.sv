// Self-match ladder harness under random updates

module pl_smp_formal_bench
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter  int unsigned SMP_LEVELS = 3,
    parameter  int unsigned COUNT_W    = 3,
    parameter  int unsigned HANDLES    = 2 ** COUNT_W - 1,
    parameter  int unsigned VALUE_W    = 3,
    parameter  int          CYCLES     = 20000,
    localparam int unsigned VALUES     = 2 ** VALUE_W,
    localparam int unsigned HANDLE_W   = $clog2(HANDLES)
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int COUNT_MAX = 2 ** COUNT_W - 1;

  logic           [  VALUES-1:0][PRICE_W-1:0] prices;
  logic           [HANDLE_W-1:0]              handle = '0;
  pl_smp_update_t                             update = '0;
  logic                                       ahead_apply = 1'b0;
  pl_smp_update_t                             idle_update = '0;
  logic                                       check = 1'b0;
  pl_smp_update_t                             query = '0;
  logic                                       cross_answer;
  logic                                       depth_answer;
  int                                         inserts;
  int                                         removals;
  int                                         double_removals;
  int                                         full_sides;
  int                                         count_max;
  int                                         crosses;
  int                                         depths;
  int                                         ahead_changes;

  pl_smp_formal #(
      .SMP_LEVELS (SMP_LEVELS),
      .COUNT_W    (COUNT_W),
      .HANDLES    (HANDLES),
      .VALUE_W    (VALUE_W),
      .FREE_PRICES(1'b1)
  ) u_formal (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lane_smp_prices     (prices),
      .lane_smp_handle     (handle),
      .lane_smp_update     (update),
      .lane_smp_ahead_apply(ahead_apply),
      .lane_smp_idle_update(idle_update),
      .lane_smp_check      (check),
      .lane_smp_query      (query),
      .smp_lane_cross      (cross_answer),
      .smp_lane_depth      (depth_answer)
  );

  function automatic pl_smp_update_t random_update();
    pl_smp_update_t value;
    value.insert           = $urandom_range(1);
    value.remove_price     = $urandom_range(1);
    value.remove_new_price = $urandom_range(1);
    value.side             = $urandom_range(1);
    value.insert_price     = $urandom;
    value.price            = $urandom;
    value.new_price        = $urandom;
    return value;
  endfunction

  // Increasing prices, narrow or wide, sometimes with both ends of the range
  task automatic pick_prices();
    logic [PRICE_W-1:0] list [$];
    bit                 wide;
    bit                 ends;
    wide = $urandom_range(1);
    ends = $urandom_range(1);
    if (ends) begin
      list.push_back('0);
      list.push_back('1);
    end
    while (list.size() < VALUES) begin
      logic [PRICE_W-1:0] price;
      price = wide ? $urandom : PRICE_W'($urandom_range(4 * VALUES));
      if (!(price inside {list})) begin
        list.push_back(price);
      end
    end
    list.sort();
    for (int value = 0; value < VALUES; value++) begin
      prices[value] = list[value];
    end
    $display("pl_smp_formal_bench: %0d levels, prices %0d to %0d", SMP_LEVELS, prices[0],
             prices[VALUES-1]);
  endtask

  // Query at a listed price, next to one, or anywhere
  function automatic logic [PRICE_W-1:0] random_price();
    logic [PRICE_W-1:0] price;
    int                 roll;
    price = prices[$urandom_range(VALUES-1)];
    roll  = $urandom_range(99);
    if (roll < 60) begin
      return price;
    end else if (roll < 80) begin
      return $urandom_range(1) ? price + 1'b1 : price - 1'b1;
    end
    return $urandom;
  endfunction

  // Insert a price the depth rule allows, by a handle that does not track it
  task automatic pick_insert(input bit fill);
    logic side;
    side = $urandom_range(1);
    for (int attempt = 0; attempt < 8; attempt++) begin
      int value;
      value = $urandom_range(VALUES - 1);
      if (fill && attempt < 4) begin
        for (int held = 0; held < VALUES; held++) begin
          if (u_formal.shadow_q[side][held] != '0 && $urandom_range(1)) begin
            value = held;
          end
        end
      end
      if (!u_formal.tracker_q[side][value][handle] &&
          (u_formal.shadow_q[side][value] != '0 || u_formal.distinct[side] < SMP_LEVELS)) begin
        update.insert       = 1'b1;
        update.side         = side;
        update.insert_price = prices[value];
        return;
      end
    end
  endtask

  // Remove one or two prices that the handle tracks
  task automatic pick_removal();
    logic side;
    int   first;
    int   second;
    side   = $urandom_range(1);
    first  = -1;
    second = -1;
    for (int value = 0; value < VALUES; value++) begin
      if (u_formal.tracker_q[side][value][handle]) begin
        if (first < 0 || $urandom_range(1)) begin
          second = first;
          first  = value;
        end else if (second < 0) begin
          second = value;
        end
      end
    end
    if (first < 0) begin
      return;
    end
    update.side = side;
    if (second >= 0 && $urandom_range(1)) begin
      update.remove_price     = 1'b1;
      update.remove_new_price = 1'b1;
      update.price            = prices[first];
      update.new_price        = prices[second];
    end else if ($urandom_range(1)) begin
      update.remove_price = 1'b1;
      update.price        = prices[first];
    end else begin
      update.remove_new_price = 1'b1;
      update.new_price        = prices[first];
    end
  endtask

  function automatic bit at_count_max();
    for (int side = 0; side < 2; side++) begin
      for (int level = 0; level < SMP_LEVELS; level++) begin
        if (u_formal.ladder_count_q[side][level] == COUNT_W'(COUNT_MAX)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Drive one cycle, filling or draining the ladders in phases
  task automatic drive(input int cycle);
    bit fill;
    int roll;
    fill                    = (cycle / 300) % 2 == 0;
    handle                  = HANDLE_W'($urandom_range(HANDLES - 1));
    update                  = random_update();
    update.insert           = 1'b0;
    update.remove_price     = 1'b0;
    update.remove_new_price = 1'b0;
    roll                    = $urandom_range(99);
    if (roll < (fill ? 60 : 20)) begin
      pick_insert(fill);
    end else if (roll < 90) begin
      pick_removal();
    end
    ahead_apply        = $urandom_range(1);
    idle_update        = random_update();
    check              = $urandom_range(99) < 80;
    query              = random_update();
    query.insert_price = random_price();
    query.insert       = check && $urandom_range(99) < 70;
  endtask

  initial begin
    done = 1'b0;
    $display("pl_smp_formal_bench: %0d levels, %0d-bit counts, %0d handles, %0d prices, %0d cycles",
             SMP_LEVELS, COUNT_W, HANDLES, VALUES, CYCLES);
    pick_prices();
    @(posedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #0.5;
      drive(cycle);
      if (cycle % 5000 == 4999) begin
        $display("pl_smp_formal_bench: %0d levels, cycle %0d, %0d inserts, %0d removals",
                 SMP_LEVELS, cycle + 1, inserts, removals);
      end
    end
    @(posedge clk);
    $display("pl_smp_formal_bench: %0d levels, %0d double removals, %0d full sides", SMP_LEVELS,
             double_removals, full_sides);
    $display("pl_smp_formal_bench: %0d levels, %0d cycles at a count maximum, %0d crosses",
             SMP_LEVELS, count_max, crosses);
    $display("pl_smp_formal_bench: %0d levels, %0d depth answers, %0d changed by the ahead update",
             SMP_LEVELS, depths, ahead_changes);
    if (double_removals == 0 || full_sides == 0 || crosses == 0 || depths == 0 ||
        ahead_changes == 0 || (COUNT_MAX <= HANDLES && count_max == 0)) begin
      $error("pl_smp_formal_bench: %0d levels, a case was never reached", SMP_LEVELS);
    end
    done = 1'b1;
  end

  // Count what the properties look at
  always @(posedge clk) begin
    if (rst_n) begin
      inserts <= inserts + int'(update.insert);
      removals <= removals + int'(update.remove_price) + int'(update.remove_new_price);
      double_removals <= double_removals + int'(update.remove_price && update.remove_new_price);
      full_sides      <= full_sides + int'(u_formal.ladder_count_q[0][SMP_LEVELS-1] != '0) +
          int'(u_formal.ladder_count_q[1][SMP_LEVELS-1] != '0);
      count_max <= count_max + int'(at_count_max());
      crosses <= crosses + int'(cross_answer);
      depths <= depths + int'(depth_answer);
      ahead_changes   <= ahead_changes + int'(ahead_apply &&
          (u_formal.expect_cross != u_formal.expect_cross_next ||
          u_formal.expect_depth != u_formal.expect_depth_next));
    end
  end

endmodule
