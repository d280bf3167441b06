// Self-match ladder model

package pl_smp_model_pkg;

  // Tracked prices of every symbol and side as a multiset: a count for each price,
  // in one associative array a side, which keeps its prices in ascending order
  class pl_smp_ladders #(
      int unsigned LEVELS = 8,
      int unsigned COUNT_MAX = 16384
  );

    int unsigned counts[int unsigned][bit [31:0]];
    string       errors[$];

    function automatic int unsigned ladder(int unsigned symbol, bit side);
      return 2 * symbol + side;
    endfunction

    function automatic void clear();
      counts.delete();
      errors.delete();
    endfunction

    function automatic int unsigned count(int unsigned symbol, bit side, bit [31:0] price);
      int unsigned index;
      index = ladder(symbol, side);
      if (!counts.exists(index) || !counts[index].exists(price)) return 0;
      return counts[index][price];
    endfunction

    // Prices of one side, most aggressive first
    function automatic void prices(int unsigned symbol, bit side, ref bit [31:0] list[$]);
      int unsigned index;
      int unsigned side_counts[bit [31:0]];
      list.delete();
      index = ladder(symbol, side);
      if (!counts.exists(index)) return;
      side_counts = counts[index];
      foreach (side_counts[price]) begin
        if (side) list.push_back(price);
        else list.push_front(price);
      end
    endfunction

    function automatic int unsigned levels(int unsigned symbol, bit side);
      int unsigned index;
      index = ladder(symbol, side);
      return counts.exists(index) ? counts[index].size() : 0;
    endfunction

    // A buy at x crosses a sell at or below x, a sell at x a buy at or above x
    function automatic bit crosses(int unsigned symbol, bit side, bit [31:0] price);
      bit [31:0] list[$];
      prices(symbol, !side, list);
      if (list.size() == 0) return 1'b0;
      return side ? (list[0] >= price) : (list[0] <= price);
    endfunction

    // A new price on a side whose levels are all taken
    function automatic bit needs_level(int unsigned symbol, bit side, bit [31:0] price);
      return count(symbol, side, price) == 0 && levels(symbol, side) >= LEVELS;
    endfunction

    // Add one order at a price. Reverting a removal may pass the level limit
    // for a moment, so only real inserts check it.
    function automatic void insert(int unsigned symbol, bit side, bit [31:0] price,
                                   bit check_levels = 1'b1);
      int unsigned index;
      int unsigned held;
      index = ladder(symbol, side);
      if (check_levels && needs_level(symbol, side, price))
        errors.push_back($sformatf("model: insert of %0d on symbol %0d side %0d needs a level",
                                   price, symbol, side));
      held = count(symbol, side, price);
      counts[index][price] = held + 1;
      if (held + 1 > COUNT_MAX)
        errors.push_back($sformatf("model: count of %0d on symbol %0d side %0d passes %0d", price,
                                   symbol, side, COUNT_MAX));
    endfunction

    function automatic void remove(int unsigned symbol, bit side, bit [31:0] price);
      int unsigned index;
      int unsigned held;
      index = ladder(symbol, side);
      held = count(symbol, side, price);
      if (held == 0) begin
        errors.push_back($sformatf("model: removal of %0d on symbol %0d side %0d, not held", price,
                                   symbol, side));
        return;
      end
      if (held == 1) begin
        counts[index].delete(price);
        if (counts[index].size() == 0) counts.delete(index);
      end else counts[index][price] = held - 1;
    endfunction

    // Table 3 data: word i holds level i's price, or its count
    function automatic logic [255:0] view(int unsigned symbol, bit side, bit show_counts);
      bit   [ 31:0] list[$];
      logic [255:0] data;
      prices(symbol, side, list);
      data = '0;
      for (int i = 0; i < list.size() && i < 8; i++)
        data[32*i+:32] = show_counts ? 32'(count(symbol, side, list[i])) : list[i];
      return data;
    endfunction

    function automatic bit empty();
      return counts.size() == 0;
    endfunction

  endclass

endpackage
