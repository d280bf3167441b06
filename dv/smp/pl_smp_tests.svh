// Self-match unit tests

int unsigned next_symbol;
int next_order;

// Save the counters at the start of a test
function automatic int unsigned begin_test();
  decided_at_start = decided;
  committed_at_start = committed;
  crosses_at_start = crosses_seen;
  depths_at_start = depths_seen;
  paired_at_start = paired_cycles;
  return errors;
endfunction

// Fresh symbol and order numbers for directed cases, reset when they run out
task automatic fresh_symbol(output int unsigned symbol);
  if (next_symbol >= SYMBOL_DEPTH) begin
    wait_drained();
    reset_all();
    next_symbol = 0;
  end
  symbol = next_symbol;
  next_symbol++;
endtask

function automatic int take_order();
  int order;
  order = next_order;
  next_order = (next_order + 1) % MAX_ORDERS;
  return order;
endfunction

// Prices of a side in ladder order, most aggressive first
function automatic void sort_ladder(bit side, ref bit [31:0] list[$]);
  list.sort();
  if (!side) list.reverse();
endfunction

// Levels of a side as the test built it, for reads that expect exact words
function automatic void queue_expect_side(int unsigned symbol, bit side, bit [31:0] prices[$],
                                          int unsigned counts[$]);
  bit [31:0] words[$];
  bit [31:0] sorted[$];
  sorted = prices;
  sort_ladder(side, sorted);
  queue_read_expect(symbol, side, 1'b0, sorted);
  words.delete();
  foreach (sorted[i])
  foreach (prices[j]) if (prices[j] == sorted[i]) words.push_back(counts[j]);
  queue_read_expect(symbol, side, 1'b1, words);
endfunction

// A price that takes level k of the ladder step*1..step*n of one side
function automatic bit [31:0] ladder_price(bit side, int unsigned base, int unsigned step,
                                           int unsigned level);
  return side ? base + step * level : base - step * level;
endfunction

// Every ladder reads empty after reset, and again after traffic and a second reset
task automatic test_reset();
  int unsigned errors_at_start;
  errors_at_start = begin_test();
  $display("test reset: empty ladders after reset, sweep of %0d symbols", SYMBOL_DEPTH);
  reset_all();
  $display("  initialization took %0d cycles", init_length);
  for (int s = 0; s < SYMBOL_DEPTH; s++) queue_read_empty(s);
  wait_drained();

  // Fill one level of each side of every symbol, then reset
  for (int s = 0; s < SYMBOL_DEPTH; s++) begin
    queue_new(2 * s, s, 1'b0, 32'd100 + s, 1, 0, 0);
    queue_new(2 * s + 1, s, 1'b1, 32'd200 + s, 1, 0, 0);
  end
  for (int s = 0; s < SYMBOL_DEPTH; s += 1 + SYMBOL_DEPTH / 8) queue_read_all(s);
  wait_drained();
  reset_all(2);
  for (int s = 0; s < SYMBOL_DEPTH; s++) queue_read_empty(s);
  wait_drained();

  // Reset under traffic, with operations in every stage
  for (int s = 0; s < SYMBOL_DEPTH; s++) queue_new(s, s, 1'b1, 32'd300, 1, 0, 0);
  repeat (SYMBOL_DEPTH / 2 + 3) @(negedge clk);
  reset_all(1);
  for (int s = 0; s < SYMBOL_DEPTH; s++) queue_read_empty(s);
  wait_drained();
  finish_test("reset", errors_at_start);
endtask

// Fill a side to every level, then a price beyond the depth
task automatic test_fill();
  int unsigned errors_at_start;
  errors_at_start = begin_test();
  $display("test fill: %0d levels a side, then a price more", SMP_LEVELS);
  reset_all();
  next_symbol = 0;
  for (int side = 0; side < 2; side++) begin
    int unsigned symbol;
    bit [31:0] prices[$];
    int unsigned counts[$];
    bit [31:0] order_list[$];
    int order_ids[$];
    bit [31:0] far_price;
    bit [31:0] near_price;
    fresh_symbol(symbol);

    // Levels in a shuffled order, read back after each
    for (int k = 0; k < SMP_LEVELS; k++) order_list.push_back(ladder_price(side, 5000, 10, k));
    order_list.shuffle();
    foreach (order_list[k]) begin
      int order;
      order = take_order();
      order_ids.push_back(order);
      queue_new(order, symbol, side, order_list[k], 1, 0, 0);
      prices.push_back(order_list[k]);
      counts.push_back(1);
      queue_expect_side(symbol, side, prices, counts);
    end

    // A ninth price at the most and least aggressive ends and in the middle
    far_price = ladder_price(side, 5000, 10, SMP_LEVELS);
    near_price = side ? 32'd4990 : 32'd5010;
    queue_new(take_order(), symbol, side, near_price, 1, 0, 1);
    queue_new(take_order(), symbol, side, far_price, 1, 0, 1);
    queue_new(take_order(), symbol, side, ladder_price(side, 5000, 10, 0) + (side ? 5 : -5), 1, 0,
              1);
    queue_expect_side(symbol, side, prices, counts);

    // A price already held adds to its count
    begin
      int order;
      order = take_order();
      queue_new(order, symbol, side, prices[0], 1, 0, 0);
      counts[0]++;
      queue_expect_side(symbol, side, prices, counts);
    end

    // The other side is free, and is checked against the full side
    queue_new(take_order(), symbol, !side, side ? 32'd4000 : 32'd6000, 1, 0, 0);
    queue_new(take_order(), symbol, !side, ladder_price(side, 5000, 10, SMP_LEVELS - 1), 1, 1, 0);
    queue_new(take_order(), symbol, side, side ? 32'd3000 : 32'd7000, 1, 1, 1);

    // A replace to a new price needs a free level, a replace to a held one does not
    queue_replace(order_ids[0], near_price, 1, 0, 1);
    queue_replace(order_ids[1], prices[0], 1, 0, 0);
    queue_answer(KIND_REPLACED, order_ids[1]);
    counts[0]++;
    counts[1]--;
    for (int k = counts.size() - 1; k >= 0; k--)
    if (counts[k] == 0) begin
      prices.delete(k);
      counts.delete(k);
    end
    queue_expect_side(symbol, side, prices, counts);
    queue_new(take_order(), symbol, side, near_price, 1, 0, 0);
    prices.push_back(near_price);
    counts.push_back(1);
    queue_expect_side(symbol, side, prices, counts);
    wait_drained();
  end
  finish_test("fill", errors_at_start);
endtask

// Quotes moved away from the market one at a time leave no level behind
task automatic test_quote_moves();
  int unsigned errors_at_start;
  int unsigned symbol;
  int order_ids[$];
  bit [31:0] prices[$];
  int unsigned counts[$];
  errors_at_start = begin_test();
  $display("test quote moves: %0d sell quotes each replaced five ticks up", SMP_LEVELS - 1);
  reset_all();
  next_symbol = 0;
  fresh_symbol(symbol);
  for (int k = 0; k < SMP_LEVELS - 1; k++) begin
    order_ids.push_back(take_order());
    queue_new(order_ids[k], symbol, 1'b1, 32'd101 + k, 1, 0, 0);
  end
  for (int round = 0; round < 3; round++)
  for (int k = SMP_LEVELS - 2; k >= 0; k--) begin
    queue_replace(order_ids[k], 32'd101 + k + 5 * (round + 1), 1, 0, 0);
    queue_answer(KIND_REPLACED, order_ids[k]);
  end
  for (int k = 0; k < SMP_LEVELS - 1; k++) begin
    prices.push_back(32'd101 + k + 15);
    counts.push_back(1);
  end
  queue_expect_side(symbol, 1'b1, prices, counts);
  queue_new(take_order(), symbol, 1'b0, 32'd115, 1, 0, 0);
  queue_new(take_order(), symbol, 1'b0, 32'd116, 1, 1, 0);
  queue_new(take_order(), symbol, 1'b1, 32'd200, 1, 0, 0);
  queue_new(take_order(), symbol, 1'b1, 32'd201, 1, 0, 1);
  wait_drained();
  finish_test("quote moves", errors_at_start);
endtask

// Removals close up one and two levels at every place
task automatic test_close_up();
  int unsigned errors_at_start;
  errors_at_start = begin_test();
  $display("test close-up: removal of one and two levels of a full side");
  reset_all();
  next_symbol = 0;
  for (int side = 0; side < 2; side++) begin

    // One level, with a count of one or two
    for (int level = 0; level < SMP_LEVELS; level++)
    for (int twice = 0; twice < 2; twice++) begin
      int unsigned symbol;
      int order_ids[$];
      bit [31:0] prices[$];
      int unsigned counts[$];
      fresh_symbol(symbol);
      for (int k = 0; k < SMP_LEVELS; k++) begin
        order_ids.push_back(take_order());
        prices.push_back(ladder_price(side, 700, 3, k));
        counts.push_back((k == level && twice) ? 2 : 1);
        queue_new(order_ids[k], symbol, side, prices[k], 1, 0, 0);
      end
      if (twice) queue_new(take_order(), symbol, side, prices[level], 1, 0, 0);
      queue_answer(KIND_FINISH, order_ids[level]);
      if (twice) counts[level] = 1;
      else begin
        prices.delete(level);
        counts.delete(level);
      end
      queue_expect_side(symbol, side, prices, counts);
      queue_new(take_order(), symbol, side, ladder_price(side, 700, 3, SMP_LEVELS) + 1, 1, 0, twice);
    end

    // Two levels of one order, by finishing it or by the answer to its replace
    for (int first = 0; first < SMP_LEVELS; first++)
    for (int second = 0; second < SMP_LEVELS; second++) begin
      if (first == second) continue;
      for (int way = 0; way < 4; way++) begin
        int unsigned symbol;
        int order;
        bit [31:0] prices[$];
        int unsigned counts[$];
        kind_e kind;
        fresh_symbol(symbol);
        order = take_order();
        queue_new(order, symbol, side, ladder_price(side, 900, 7, first), 1, 0, 0);
        queue_replace(order, ladder_price(side, 900, 7, second), 1, 0, 0);
        for (int k = 0; k < SMP_LEVELS; k++) begin
          prices.push_back(ladder_price(side, 900, 7, k));
          counts.push_back(1);
          if (k != first && k != second)
            queue_new(take_order(), symbol, side, prices[k], 1, 0, 0);
        end
        queue_expect_side(symbol, side, prices, counts);
        case (way)
          0: kind = KIND_FINISH;
          1: kind = KIND_REPLACED;
          2: kind = KIND_REPLACE_FAIL;
          default: kind = KIND_REPLACED;
        endcase
        queue_answer(kind, order, 1, way == 3);
        for (int k = SMP_LEVELS - 1; k >= 0; k--) begin
          bit gone;
          gone = (k == first && way != 2) || (k == second && way != 1);
          if (gone) begin
            prices.delete(k);
            counts.delete(k);
          end
        end
        queue_expect_side(symbol, side, prices, counts);
      end
      wait_drained();
    end
  end
  finish_test("close-up", errors_at_start);
endtask

// An insert at every place of a side one level short of full
task automatic test_ends();
  int unsigned errors_at_start;
  errors_at_start = begin_test();
  $display("test ends: inserts at the most and least aggressive ends and between");
  reset_all();
  next_symbol = 0;
  for (int side = 0; side < 2; side++) begin
    int unsigned symbol;
    bit [31:0] prices[$];
    int unsigned counts[$];
    fresh_symbol(symbol);
    for (int k = 0; k < SMP_LEVELS - 1; k++) begin
      prices.push_back(ladder_price(side, 40000, 20, k + 1));
      counts.push_back(1);
      queue_new(take_order(), symbol, side, prices[k], 1, 0, 0);
    end
    queue_expect_side(symbol, side, prices, counts);
    for (int place = 0; place < SMP_LEVELS; place++) begin
      int order;
      bit [31:0] grown[$];
      int unsigned grown_counts[$];
      bit [31:0] price;
      price = ladder_price(side, 40000, 20, place) + (side ? 10 : -10);
      order = take_order();
      queue_new(order, symbol, side, price, 1, 0, 0);
      grown = prices;
      grown_counts = counts;
      grown.push_back(price);
      grown_counts.push_back(1);
      queue_expect_side(symbol, side, grown, grown_counts);
      queue_new(take_order(), symbol, side, price + (side ? 1 : -1), 1, 0, 1);
      queue_answer(KIND_FINISH, order);
      queue_expect_side(symbol, side, prices, counts);
    end
  end
  wait_drained();
  finish_test("ends", errors_at_start);
endtask

// Gap of d - 1 cycles between two operations, in one of four forms. The last puts an
// operation without a bank port on the symbol itself, beside a check on the next symbol.
function automatic void queue_gap(int unsigned slots, int unsigned form, int unsigned symbol);
  for (int n = 0; n < slots; n++)
  case ((form + n) % 4)
    0: queue_idle(1);
    1: queue_read((symbol + 1) % SYMBOL_DEPTH, n % 2, n % 3 == 0);
    2: queue_new(take_order(), (symbol + 1 + n % 2) % SYMBOL_DEPTH, 1'b0, 32'd1, 0, 0, 0);
    default: begin
      queue_new(take_order(), (symbol + 1) % SYMBOL_DEPTH, 1'b0, 32'd1, 0, 0, 0);
      place_last(n % 2, 1);
      queue_quiet(symbol);
    end
  endcase
endfunction

// Put the last queued step in a lane, with a partner in the other lane: none, an
// operation that takes no bank port on the same symbol or on another symbol of the same
// bank, or a check in the next bank
function automatic void place_with_partner(int lane, int unsigned partner, int unsigned symbol,
                                           bit side);
  place_last(lane, partner != 0);
  case (partner)
    0: ;
    1: queue_quiet(symbol);
    2: queue_quiet((symbol + 4) % SYMBOL_DEPTH);
    default: queue_new(take_order(), symbol ^ 1, !side, 32'd1000, 0);
  endcase
endfunction

// Clean up a symbol's orders so that its ladders end empty
function automatic void queue_cleanup(int unsigned symbol, int first_order, int last_order);
  step_t step;
  for (int order = first_order; order != last_order; order = (order + 1) % MAX_ORDERS)
  if (planned_symbol[order] == symbol) begin
    step = blank_step(KIND_FINISH);
    step.order = order;
    step.symbol = symbol;
    step.optional = 1'b1;
    step.commit = 1;
    steps.push_back(step);
  end
  queue_read_empty(symbol);
endfunction

// Changes one to eight cycles ahead of a check, insert, removal or read on the same symbol,
// from the same lane and from the other, each alone or beside a partner
task automatic test_ahead();
  int unsigned errors_at_start;
  int unsigned cases;
  errors_at_start = begin_test();
  $display("test ahead: changes 1 to %0d cycles ahead of a same-symbol operation, both lanes",
           DISTANCES);
  reset_all();
  next_symbol = 0;
  queue_pair = 0;
  cases = 0;
  for (int distance = 1; distance <= DISTANCES; distance++)
  for (int form = 0; form < 4; form++)
  for (int commit = 0; commit < 2; commit++)
  for (int scenario = 0; scenario < 8; scenario++)
  for (int lanes = 0; lanes < 4; lanes++) begin
    int unsigned symbol;
    int unsigned partner;
    int first_order;
    int order;
    int ahead_lane;
    int behind_lane;
    bit side;
    fresh_symbol(symbol);
    first_order = next_order;
    side = scenario % 2;
    ahead_lane = lanes % 2;
    behind_lane = lanes / 2;
    partner = (distance + form + scenario + lanes) % 4;
    case (scenario)

      // Insert ahead of a crossing check
      0, 1: begin
        queue_new(take_order(), symbol, side, 32'd1000, commit, 0, 0);
        place_with_partner(ahead_lane, partner, symbol, side);
        queue_gap(distance - 1, form, symbol);
        queue_new(take_order(), symbol, !side, 32'd1000, 1, commit, 0);
        place_with_partner(behind_lane, partner, symbol, !side);
      end

      // Removal of the only crossing order ahead of a check
      2, 3: begin
        order = take_order();
        queue_new(order, symbol, side, 32'd1000, 1, 0, 0);
        queue_new(take_order(), symbol, side, side ? 32'd1010 : 32'd990, 1, 0, 0);
        queue_idle(8);
        queue_answer(KIND_FINISH, order, commit);
        place_with_partner(ahead_lane, partner, symbol, side);
        queue_gap(distance - 1, form, symbol);
        queue_new(take_order(), symbol, !side, 32'd1000, 1, !commit, 0);
        place_with_partner(behind_lane, partner, symbol, !side);
      end

      // Removal of two levels ahead of a check on the inner one
      4, 5: begin
        order = take_order();
        queue_new(order, symbol, side, 32'd1000, 1, 0, 0);
        queue_replace(order, side ? 32'd1001 : 32'd999, 1, 0, 0);
        if (SMP_LEVELS > 2)
          queue_new(take_order(), symbol, side, side ? 32'd1010 : 32'd990, 1, 0, 0);
        queue_idle(8);
        queue_answer(scenario == 4 ? KIND_FINISH : KIND_REPLACED, order, commit, scenario == 5);
        place_with_partner(ahead_lane, partner, symbol, side);
        queue_gap(distance - 1, form, symbol);
        queue_new(take_order(), symbol, !side, side ? 32'd1001 : 32'd999, 1, !commit, 0);
        place_with_partner(behind_lane, partner, symbol, !side);
        queue_read_all(symbol);
      end

      // Insert ahead of an insert that needs the last level
      6: begin
        for (int k = 0; k < SMP_LEVELS - 1; k++)
        queue_new(take_order(), symbol, side, 32'd500 - 2 * k, 1, 0, 0);
        queue_idle(8);
        queue_new(take_order(), symbol, side, 32'd600, commit, 0, 0);
        place_with_partner(ahead_lane, partner, symbol, side);
        queue_gap(distance - 1, form, symbol);
        queue_new(take_order(), symbol, side, 32'd100, 1, 0, commit);
        place_with_partner(behind_lane, partner, symbol, side);
        queue_read_all(symbol);
      end

      // Removal ahead of an insert into a full side, and a read behind it
      default: begin
        for (int k = 0; k < SMP_LEVELS; k++) begin
          if (k == 1) order = next_order;
          queue_new(take_order(), symbol, side, 32'd800 + 3 * k, 1, 0, 0);
        end
        queue_idle(8);
        queue_answer(KIND_FINISH, order, commit);
        place_with_partner(ahead_lane, partner, symbol, side);
        queue_gap(distance - 1, form, symbol);
        queue_new(take_order(), symbol, side, 32'd801, 1, 0, !commit);
        place_with_partner(behind_lane, partner, symbol, side);
        queue_read_all(symbol);
      end
    endcase
    queue_idle(2);
    queue_cleanup(symbol, first_order, next_order);
    cases++;
    if (steps.size() > 200) wait_drained();
    if (cases % 1000 == 0)
      $display("  ahead: %0d cases, distance %0d, %0d errors", cases, distance, errors);
  end
  wait_drained();

  // Back-to-back chains on one symbol, each operation in a random lane
  begin
    int unsigned symbol;
    int first_order;
    int order;
    fresh_symbol(symbol);
    first_order = next_order;
    for (int k = 0; k <= SMP_LEVELS; k++)
    queue_new(take_order(), symbol, 1'b0, 32'd300 - k, 1, 0, k == SMP_LEVELS);
    for (int k = 0; k < 4; k++) begin
      order = take_order();
      queue_new(order, symbol, 1'b1, 32'd400, 1, 0, 0);
      queue_answer(KIND_FINISH, order);
      queue_new(take_order(), symbol, 1'b0, 32'd400, 1, 0, 1);
    end
    queue_new(take_order(), symbol, 1'b1, 32'd400, 1, 0, 0);
    queue_new(take_order(), symbol, 1'b0, 32'd400, 1, 1, 1);
    queue_new(take_order(), symbol, 1'b1, 32'd300, 1, 1, 0);
    queue_read_all(symbol);
    queue_cleanup(symbol, first_order, next_order);
  end

  // A sell, a cancel on another symbol and a crossing buy back to back
  if (SYMBOL_DEPTH > 9) begin
    int order;
    wait_drained();
    reset_all();
    next_symbol = SYMBOL_DEPTH;
    order = take_order();
    queue_new(order, 9, 1'b1, 32'd100, 1, 0, 0);
    queue_idle(8);
    queue_new(take_order(), 7, 1'b1, 32'd100, 1, 0, 0);
    queue_answer(KIND_OTHER, order);
    queue_new(take_order(), 7, 1'b0, 32'd100, 1, 1, 0);
  end
  wait_drained();
  queue_pair = -1;
  finish_test("ahead", errors_at_start);
endtask

// Lowest and highest prices, and the order across the sign bit
task automatic test_extremes();
  int unsigned errors_at_start;
  int unsigned symbol;
  int order;
  bit [31:0] prices[$];
  int unsigned counts[$];
  errors_at_start = begin_test();
  $display("test extremes: prices 0, 2^31 - 1, 2^31 and 2^32 - 1");
  reset_all();
  next_symbol = 0;
  fresh_symbol(symbol);
  order = take_order();
  queue_new(order, symbol, 1'b0, 32'd0, 1, 0, 0);
  prices = '{32'd0};
  counts = '{1};
  queue_expect_side(symbol, 1'b0, prices, counts);
  queue_new(take_order(), symbol, 1'b1, 32'd1, 1, 0, 0);
  queue_new(take_order(), symbol, 1'b1, 32'd0, 1, 1, 0);
  queue_answer(KIND_FINISH, order);
  queue_read_expect(symbol, 1'b0, 1'b0, no_words);
  queue_read_expect(symbol, 1'b0, 1'b1, no_words);
  queue_new(take_order(), symbol, 1'b0, 32'd1, 1, 1, 0);

  fresh_symbol(symbol);
  queue_new(take_order(), symbol, 1'b1, 32'hFFFF_FFFF, 1, 0, 0);
  queue_new(take_order(), symbol, 1'b0, 32'hFFFF_FFFE, 1, 0, 0);
  queue_new(take_order(), symbol, 1'b0, 32'hFFFF_FFFF, 1, 1, 0);
  queue_new(take_order(), symbol, 1'b1, 32'hFFFF_FFFE, 1, 1, 0);

  for (int side = 0; side < 2; side++) begin
    bit [31:0] values[$];
    fresh_symbol(symbol);
    values = '{32'h8000_0000, 32'h7FFF_FFFF, 32'h0000_0001, 32'hFFFF_FFFF, 32'h0000_0000,
               32'h8000_0001, 32'h7FFF_FFFE, 32'hFFFF_FFFE};
    prices.delete();
    counts.delete();
    for (int k = 0; k < SMP_LEVELS; k++) begin
      queue_new(take_order(), symbol, side, values[k], 1, 0, 0);
      prices.push_back(values[k]);
      counts.push_back(1);
    end
    queue_expect_side(symbol, side, prices, counts);
    queue_new(take_order(), symbol, side, 32'h4000_0000, 1, 0, 1);
  end

  fresh_symbol(symbol);
  queue_new(take_order(), symbol, 1'b1, 32'h8000_0000, 1, 0, 0);
  queue_new(take_order(), symbol, 1'b0, 32'h7FFF_FFFF, 1, 0, 0);
  queue_new(take_order(), symbol, 1'b0, 32'h8000_0000, 1, 1, 0);
  queue_new(take_order(), symbol, 1'b1, 32'h7FFF_FFFF, 1, 1, 0);
  queue_read_all(symbol);
  wait_drained();
  finish_test("extremes", errors_at_start);
endtask

// Operations of accounts that do not participate, and replaces at the tracked price
task automatic test_participation();
  int unsigned errors_at_start;
  int unsigned symbol;
  int order;
  int quiet;
  int full[$];
  bit [31:0] prices[$];
  int unsigned counts[$];
  errors_at_start = begin_test();
  $display("test participation: unchecked accounts and replaces at the same price");
  reset_all();
  next_symbol = 0;
  fresh_symbol(symbol);

  // Not checked and not tracked
  queue_new(take_order(), symbol, 1'b1, 32'd50, 1, 0, 0);
  quiet = take_order();
  queue_new(quiet, symbol, 1'b0, 32'd60, 1, 0, 0, 1'b0);
  queue_read_expect(symbol, 1'b0, 1'b0, no_words);
  queue_replace(quiet, 32'd70, 1, 0, 0, 1'b0);
  queue_read_expect(symbol, 1'b0, 1'b0, no_words);
  queue_answer(KIND_REPLACED, quiet);

  // A replace decided after the account joins adds its new price
  queue_replace(quiet, 32'd70, 1, 1, 0);
  queue_replace(quiet, 32'd40, 1, 0, 0);
  queue_read_expect(symbol, 1'b0, 1'b0, '{32'd40});
  queue_answer(KIND_REPLACED, quiet);
  queue_read_expect(symbol, 1'b0, 1'b1, '{32'd1});
  queue_new(take_order(), symbol, 1'b1, 32'd40, 1, 1, 0);

  // A replace at the tracked price is checked but adds nothing, even on a full side
  fresh_symbol(symbol);
  for (int k = 0; k < SMP_LEVELS; k++) begin
    full.push_back(take_order());
    queue_new(full[k], symbol, 1'b1, 32'd900 + k, 1, 0, 0);
    prices.push_back(32'd900 + k);
    counts.push_back(1);
  end
  queue_new(take_order(), symbol, 1'b0, 32'd899, 1, 0, 0);
  queue_replace(full[0], 32'd900, 1, 0, 0);
  queue_replace(full[1], 32'd950, 1, 0, 1);
  queue_replace(full[SMP_LEVELS-1], 32'd950, 1, 0, 0, 1'b0);
  queue_expect_side(symbol, 1'b1, prices, counts);
  queue_answer(KIND_REPLACED, full[0]);
  queue_answer(KIND_REPLACED, full[SMP_LEVELS-1]);
  prices.delete(SMP_LEVELS - 1);
  counts.delete(SMP_LEVELS - 1);
  queue_expect_side(symbol, 1'b1, prices, counts);
  queue_new(take_order(), symbol, 1'b0, 32'd900, 1, 1, 0);

  // An order from before its account joined, replaced at its own price
  fresh_symbol(symbol);
  order = take_order();
  queue_new(order, symbol, 1'b0, 32'd20, 1, 0, 0, 1'b0);
  queue_replace(order, 32'd20, 1, 0, 0);
  queue_read_expect(symbol, 1'b0, 1'b1, '{32'd1});
  queue_answer(KIND_REPLACED, order);
  queue_read_expect(symbol, 1'b0, 1'b1, '{32'd1});
  queue_new(take_order(), symbol, 1'b1, 32'd20, 1, 1, 0);
  queue_answer(KIND_FINISH, order);
  queue_read_empty(symbol);
  queue_new(take_order(), symbol, 1'b1, 32'd20, 1, 0, 0, 1'b0);
  wait_drained();
  finish_test("participation", errors_at_start);
endtask

// Every handle at one price, each with a replace to the same price pending
task automatic test_counts(int unsigned handles);
  int unsigned errors_at_start;
  int unsigned symbol;
  errors_at_start = begin_test();
  $display("test counts: %0d orders at one price", handles);
  reset_all();
  symbol = SYMBOL_DEPTH - 1;
  for (int order = 0; order < handles; order++) begin
    queue_new(order, symbol, 1'b0, 32'd5000, 1, 0, 0);
    if (steps.size() > 64) @(negedge clk);
  end
  for (int order = 0; order < handles; order++) begin
    queue_replace(order, 32'd5000, 1, 0, 0);
    if (steps.size() > 64) @(negedge clk);
  end
  queue_read_expect(symbol, 1'b0, 1'b0, '{32'd5000});
  queue_read_expect(symbol, 1'b0, 1'b1, '{handles});
  queue_new(-1, symbol, 1'b1, 32'd5000, 1, 1, 0);
  queue_new(-1, symbol, 1'b1, 32'd5001, 1, 0, 0);
  for (int order = 0; order < handles; order++) begin
    queue_answer(KIND_REPLACED, order);
    if (steps.size() > 64) @(negedge clk);
  end
  queue_read_expect(symbol, 1'b0, 1'b1, '{handles});
  for (int order = 0; order < handles; order++) begin
    queue_answer(KIND_FINISH, order);
    if (order == handles / 2) queue_read_expect(symbol, 1'b0, 1'b1, '{handles - 1 - order});
    if (steps.size() > 64) @(negedge clk);
  end
  queue_read_empty(symbol);
  queue_new(0, symbol, 1'b1, 32'd5000, 1, 0, 0);
  wait_drained();
  finish_test("counts", errors_at_start);
endtask

// The model's ladders hold exactly the tracked prices of the live orders
function automatic void check_orders_against_model(int unsigned symbols[$]);
  pl_smp_ladders #(.LEVELS(SMP_LEVELS), .COUNT_MAX(NUM_HANDLES)) rebuilt;
  rebuilt = new();
  for (int o = 0; o < MAX_ORDERS; o++) begin
    if (!orders[o].live) continue;
    if (orders[o].price_tracked)
      rebuilt.insert(orders[o].symbol, orders[o].side, orders[o].price, 1'b0);
    if (orders[o].new_price_tracked)
      rebuilt.insert(orders[o].symbol, orders[o].side, orders[o].new_price, 1'b0);
  end
  foreach (symbols[i])
  for (int half = 0; half < 4; half++)
  expect_true(rebuilt.view(symbols[i], half[0], half[1]) == model.view(symbols[i], half[0], half[1]),
              $sformatf("model ladders of symbol %0d differ from the tracked prices of the orders",
                        symbols[i]));
endfunction

// Random operations on a few symbols and a narrow range of prices
task automatic test_random(int unsigned operations, int unsigned resets);
  int unsigned errors_at_start;
  int unsigned symbols[$];
  int unsigned next_reset;
  errors_at_start = begin_test();
  $display("test random: %0d operations on 4 symbols in both lanes, %0d resets under traffic",
           operations, resets);
  reset_all();
  random_orders = 160;

  // Two of the symbols share bank 0, so some same-bank pairs are refused
  symbols = '{0, SYMBOL_DEPTH - 1, 4, 1 + rand_below(SYMBOL_DEPTH - 2)};
  next_reset = (resets == 0) ? operations : operations / (resets + 1);
  for (int n = 0; n < operations; n++) begin
    step_t step;
    int unsigned live;
    int unsigned pick;
    while (steps.size() > 16) @(negedge clk);

    // Reset with operations in every stage
    if (n == next_reset) begin
      repeat (rand_below(6)) @(negedge clk);
      check_orders_against_model(symbols);
      reset_all(1 + rand_below(4));
      foreach (symbols[i]) queue_read_empty(symbols[i]);
      next_reset += operations / (resets + 1);
    end

    if (chance(12)) queue_idle(1 + rand_below(3));
    live = 0;
    for (int o = 0; o < random_orders; o++) live += orders[o].live;
    pick = rand_below(100);
    if (live > random_orders * 3 / 4 && pick < 40) pick += 40;
    if (pick < 30) step = blank_step(KIND_NEW);
    else if (pick < 46) step = blank_step(KIND_REPLACE);
    else if (pick < 56) step = blank_step(KIND_REPLACED);
    else if (pick < 62) step = blank_step(KIND_REPLACE_FAIL);
    else if (pick < 80) step = blank_step(KIND_FINISH);
    else if (pick < 86) step = blank_step(KIND_OTHER);
    else if (pick < 92) step = blank_step(KIND_QUIET);
    else step = blank_step(KIND_READ);
    step.symbol = chance(96) ? symbols[rand_below(symbols.size())] : rand_below(SYMBOL_DEPTH);
    step.price = random_price(step.side);
    step.random_price = 1'b1;
    step.participating = chance(85);
    step.finishes = chance(15);
    steps.push_back(step);
    if (n % 20000 == 19999)
      $display("  random: %0d operations, %0d committed, %0d cross, %0d depth, %0d paired cycles, %0d errors",
               decided, committed, crosses_seen, depths_seen, paired_cycles, errors);
  end
  wait_drained();
  check_orders_against_model(symbols);

  // Same-symbol changes ahead of each operation, by distance in cycles, and those of them
  // made in the other lane
  $display("  %0d paired cycles, %0d of them with both operations in one bank", paired_cycles,
           same_bank_cycles);
  $display("  distance: changes ahead, of checked operations, that decided a check, seen in a read;");
  $display("            from the other lane, that decided a check, seen in a read");
  for (int d = 1; d <= DISTANCES; d++)
  $display("  distance %0d: %0d %0d %0d %0d; %0d %0d %0d", d, meets[d], meets_checked[d],
           meets_decided[d], meets_read[d], cross_meets[d], cross_decided[d], cross_read[d]);
  for (int d = 1; d <= 6; d++) begin
    expect_true(meets_decided[d] != 0 && meets_read[d] != 0, $sformatf(
                "no check or read depended on a change %0d cycles ahead", d));
    expect_true(cross_decided[d] != 0 && cross_read[d] != 0, $sformatf(
                "no check or read depended on a change %0d cycles ahead in the other lane", d));
  end
  expect_true(paired_cycles != 0 && same_bank_cycles != 0,
              "no paired cycles, or none with an operation beside a read of its bank");
  finish_test("random", errors_at_start);
endtask

// Test selection
initial begin
  string test_name;
  int unsigned seed;
  int unsigned operations;
  int unsigned resets;
  int unsigned handles;
  model = new();
  errors = 0;
  checks = 0;
  tests_passed = 0;
  tests_failed = 0;
  decided = 0;
  committed = 0;
  crosses_seen = 0;
  depths_seen = 0;
  for (int d = 0; d <= DISTANCES; d++) begin
    cross_meets[d] = 0;
    cross_decided[d] = 0;
    cross_read[d] = 0;
    meets[d] = 0;
    meets_checked[d] = 0;
    meets_decided[d] = 0;
    meets_read[d] = 0;
  end
  next_symbol = 0;
  next_order = 0;
  random_orders = 0;
  commit_percent = 80;
  queue_lane = -1;
  queue_pair = -1;
  claimed_order = -1;
  paired_cycles = 0;
  same_bank_cycles = 0;
  price_base = 32'd1000;
  price_span = 12;
  price_overlap = 6;
  running = 1'b0;
  cycle = 0;
  rst_n = 1'b0;
  lane_smp_read_s1 = '0;
  lane_smp_symbol_s2 = '0;
  lane_smp_check_s6 = '0;
  lane_smp_update_s6 = '0;
  lane_smp_commit_s7 = '0;
  lane_smp_view_side_s7 = '0;
  lane_smp_view_counts_s7 = '0;
  if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("operations=%d", operations)) operations = 50000;
  if (!$value$plusargs("resets=%d", resets)) resets = 0;
  if (!$value$plusargs("handles=%d", handles)) handles = NUM_HANDLES;
  if (!$value$plusargs("pair_percent=%d", pair_percent)) pair_percent = 70;
  trace = $test$plusargs("trace");
  rng_state = seed * 2654435761 + 12345;
  if (rng_state == 0) rng_state = 1;
  $display("self-match testbench: test %s, seed %0d, SYMBOL_DEPTH %0d, SMP_LEVELS %0d", test_name,
           seed, SYMBOL_DEPTH, SMP_LEVELS);

  if (test_name == "directed" || test_name == "reset") test_reset();
  if (test_name == "directed" || test_name == "fill") test_fill();
  if (test_name == "directed" || test_name == "quote_moves") test_quote_moves();
  if (test_name == "directed" || test_name == "close_up") test_close_up();
  if (test_name == "directed" || test_name == "ends") test_ends();
  if (test_name == "directed" || test_name == "ahead") test_ahead();
  if (test_name == "directed" || test_name == "extremes") test_extremes();
  if (test_name == "directed" || test_name == "participation") test_participation();
  if (test_name == "counts") test_counts(handles);
  if (test_name == "random") test_random(operations, resets);

  $display("self-match testbench: %0d checks, %0d errors, %0d operations decided", checks, errors,
           decided);
  if (tests_passed + tests_failed == 0) begin
    $display("unknown test %s", test_name);
    tests_failed = 1;
  end
  $display("%0d passed, %0d failed", tests_passed, tests_failed);
  if (tests_failed != 0) $error("self-match testbench failed");
  $finish;
end
