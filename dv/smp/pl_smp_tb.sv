// Self-match unit testbench

module pl_smp_tb #(
    parameter int unsigned SYMBOL_DEPTH = 64,
    parameter int unsigned SMP_LEVELS   = 8
);

  import pl_pkg::*;
  import pl_lane_pkg::*;
  import pl_smp_model_pkg::*;

  localparam int unsigned MAX_ORDERS = NUM_HANDLES;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned RING = 16;
  localparam int unsigned DISTANCES = 8;
  localparam int unsigned S6_DELAY = 5;
  localparam int unsigned S7_DELAY = 6;

  // Operation kinds the lane presents to the unit
  typedef enum int {
    KIND_NEW,
    KIND_REPLACE,
    KIND_REPLACED,
    KIND_REPLACE_FAIL,
    KIND_FINISH,
    KIND_OTHER,
    KIND_QUIET,
    KIND_READ,
    KIND_IDLE
  } kind_e;

  // Order entry, as far as self-match prevention sees it
  typedef struct {
    bit          live;
    bit          pending;
    bit          price_tracked;
    bit          new_price_tracked;
    int unsigned symbol;
    bit          side;
    bit [31:0]   price;
    bit [31:0]   new_price;
  } order_t;

  // One operation queued by a test
  typedef struct {
    kind_e       kind;
    int          lane;
    int          pair;
    int          order;
    int unsigned symbol;
    bit          side;
    bit [31:0]   price;
    bit          participating;
    bit          finishes;
    bit          optional;
    bit          random_price;
    int          commit;
    int          expect_cross;
    int          expect_depth;
    int          view;
    bit          check_view;
    logic [255:0] expect_view;
  } step_t;

  // One operation in the unit, with what the model expects of it
  typedef struct {
    bit             valid;
    int             lane;
    longint         s1_cycle;
    step_t          step;
    int             order;
    bit             reject_other;
    bit             check;
    pl_smp_update_t update;
    bit             crossing;
    bit             depth;
    bit             commit;
    bit             view_side;
    bit             view_counts;
    logic [255:0]   view;
  } op_t;

  // DUT connections
  logic                                          clk;
  logic                                          rst_n;
  logic                                          smp_lane_init_done;
  logic           [NUM_LANES-1:0]                lane_smp_read_s1;
  logic           [NUM_LANES-1:0][ SYMBOL_W-1:0] lane_smp_symbol_s2;
  logic           [NUM_LANES-1:0]                lane_smp_check_s6;
  pl_smp_update_t [NUM_LANES-1:0]                lane_smp_update_s6;
  logic           [NUM_LANES-1:0]                smp_lane_cross_s6;
  logic           [NUM_LANES-1:0]                smp_lane_depth_s6;
  logic           [NUM_LANES-1:0]                lane_smp_commit_s7;
  logic           [NUM_LANES-1:0]                lane_smp_view_side_s7;
  logic           [NUM_LANES-1:0]                lane_smp_view_counts_s7;
  logic       [NUM_LANES-1:0][TABLE_DATA_W-1:0] smp_lane_view_s7;

  pl_smp #(
      .SYMBOL_DEPTH(SYMBOL_DEPTH),
      .SMP_LEVELS  (SMP_LEVELS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .smp_lane_init_done     (smp_lane_init_done),
      .lane_smp_read_s1       (lane_smp_read_s1),
      .lane_smp_symbol_s2     (lane_smp_symbol_s2),
      .lane_smp_check_s6      (lane_smp_check_s6),
      .lane_smp_update_s6     (lane_smp_update_s6),
      .smp_lane_cross_s6      (smp_lane_cross_s6),
      .smp_lane_depth_s6      (smp_lane_depth_s6),
      .lane_smp_commit_s7     (lane_smp_commit_s7),
      .lane_smp_view_side_s7  (lane_smp_view_side_s7),
      .lane_smp_view_counts_s7(lane_smp_view_counts_s7),
      .smp_lane_view_s7       (smp_lane_view_s7)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Reference model state
  pl_smp_ladders #(.LEVELS(SMP_LEVELS), .COUNT_MAX(NUM_HANDLES)) model;
  order_t orders[MAX_ORDERS];
  int unsigned planned_symbol[MAX_ORDERS];
  bit planned_side[MAX_ORDERS];
  // Operations of each S1 cycle, in the order the model applies them
  op_t ring[RING][NUM_LANES];
  step_t steps[$];
  bit [31:0] no_words[$];

  // Run controls
  longint cycle;
  bit running;
  int unsigned rng_state;
  int unsigned random_orders;
  int unsigned commit_percent;
  int unsigned pair_percent;
  int queue_lane;
  int queue_pair;
  int claimed_order;
  bit trace;

  // Results
  int unsigned errors;
  int unsigned checks;
  int unsigned tests_passed;
  int unsigned tests_failed;
  longint decided;
  longint committed;
  longint crosses_seen;
  longint depths_seen;
  longint meets[DISTANCES+1];
  longint meets_checked[DISTANCES+1];
  longint meets_decided[DISTANCES+1];
  longint meets_read[DISTANCES+1];
  longint cross_meets[DISTANCES+1];
  longint cross_decided[DISTANCES+1];
  longint cross_read[DISTANCES+1];
  longint paired_cycles;
  longint same_bank_cycles;
  longint init_length;
  longint decided_at_start;
  longint committed_at_start;
  longint crosses_at_start;
  longint depths_at_start;
  longint paired_at_start;

  // Draw pseudo-random numbers from a fixed seed
  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void expect_true(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  // Report slips of the model's own bookkeeping
  function automatic void drain_model_errors();
    while (model.errors.size() != 0) fail(model.errors.pop_front());
  endfunction

  function automatic string kind_name(kind_e kind);
    case (kind)
      KIND_NEW: return "new order";
      KIND_REPLACE: return "replace";
      KIND_REPLACED: return "replaced";
      KIND_REPLACE_FAIL: return "replace reject";
      KIND_FINISH: return "finish";
      KIND_OTHER: return "other";
      KIND_QUIET: return "quiet";
      KIND_READ: return "read";
      default: return "idle";
    endcase
  endfunction

  function automatic string describe(op_t op);
    return $sformatf(
        "%s (lane %0d, S1 cycle %0d, symbol %0d, order %0d, check %0b, update ins %0b rm %0b/%0b side %0d ins %0d p %0d p' %0d)",
        kind_name(op.step.kind),
        op.lane,
        op.s1_cycle,
        op.step.symbol,
        op.order,
        op.check,
        op.update.insert,
        op.update.remove_price,
        op.update.remove_new_price,
        op.update.side,
        op.update.insert_price,
        op.update.price,
        op.update.new_price
    );
  endfunction

  function automatic string view_text(logic [255:0] data);
    string text;
    text = "";
    for (int i = 0; i < SMP_LEVELS; i++) text = {text, $sformatf(" %0d", data[32*i+:32])};
    for (int i = SMP_LEVELS; i < 8; i++)
    if (data[32*i+:32] != '0) text = {text, $sformatf(" [%0d] %0d", i, data[32*i+:32])};
    return text;
  endfunction

  // Prices of random traffic: buys low and sells high, overlapping in the middle
  bit [31:0] price_base;
  int unsigned price_span;
  int unsigned price_overlap;

  function automatic bit [31:0] random_price(bit side);
    bit [31:0] extremes[6] = '{32'd0, 32'd1, 32'h7FFF_FFFF, 32'h8000_0000, 32'hFFFF_FFFE,
                               32'hFFFF_FFFF};
    if (chance(2)) return extremes[rand_below(6)];
    return price_base + (side ? price_span - price_overlap : 0) + rand_below(price_span);
  endfunction

  // A price at, or one tick either side of, the best level of the other side
  function automatic bit [31:0] edge_price(int unsigned symbol, bit side);
    bit [31:0] list[$];
    model.prices(symbol, !side, list);
    if (list.size() == 0) return random_price(side);
    return list[0] + rand_below(3) - 1;
  endfunction

  // Live order of a symbol for a random step, or -1
  function automatic int pick_order(int unsigned symbol, bit need_pending, bit need_idle);
    int start;
    int index;
    start = int'(rand_below(random_orders));
    for (int n = 0; n < random_orders; n++) begin
      index = (start + n) % random_orders;
      if (index == claimed_order) continue;
      if (!orders[index].live || orders[index].symbol != symbol) continue;
      if (need_pending && !orders[index].pending) continue;
      if (need_idle && orders[index].pending) continue;
      return index;
    end
    return -1;
  endfunction

  function automatic int free_order();
    int start;
    int index;
    start = int'(rand_below(random_orders));
    for (int n = 0; n < random_orders; n++) begin
      index = (start + n) % random_orders;
      if (index != claimed_order && !orders[index].live) return index;
    end
    return -1;
  endfunction

  function automatic pl_smp_update_t junk_update();
    pl_smp_update_t update;
    update.insert = 1'(rand32());
    update.remove_price = 1'(rand32());
    update.remove_new_price = 1'(rand32());
    update.side = 1'(rand32());
    update.insert_price = rand32();
    update.price = rand32();
    update.new_price = rand32();
    return update;
  endfunction

  // Entry after an answer or other operation that commits
  function automatic order_t entry_after(order_t entry, kind_e kind, bit finishes);
    order_t after;
    after = entry;
    case (kind)
      KIND_REPLACED: begin
        after.price_tracked = entry.new_price_tracked ||
            (entry.price_tracked && entry.new_price == entry.price);
        after.new_price_tracked = 1'b0;
        after.price = entry.new_price;
        after.pending = 1'b0;
      end
      KIND_REPLACE_FAIL: begin
        after.new_price_tracked = 1'b0;
        after.pending = 1'b0;
      end
      KIND_FINISH: after.live = 1'b0;
      default: ;
    endcase
    if (finishes) after.live = 1'b0;
    if (!after.live) begin
      after.price_tracked = 1'b0;
      after.new_price_tracked = 1'b0;
      after.pending = 1'b0;
    end
    return after;
  endfunction

  function automatic bit tracks(order_t entry, bit [31:0] price);
    return entry.live && ((entry.price_tracked && entry.price == price) ||
                          (entry.new_price_tracked && entry.new_price == price));
  endfunction

  // Turn a queued step into the S6 inputs, from the orders as every earlier operation left them
  function automatic void resolve(ref op_t op);
    step_t  step;
    order_t entry;
    order_t after;
    int     order;
    step = op.step;
    op.order = -1;
    op.reject_other = 1'b0;
    op.check = 1'b0;
    op.update = junk_update();
    op.update.insert = 1'b0;
    op.update.remove_price = 1'b0;
    op.update.remove_new_price = 1'b0;

    case (step.kind)
      KIND_NEW: begin
        if (step.random_price && chance(35)) begin
          step.price = edge_price(step.symbol, step.side);
          op.step.price = step.price;
        end
        order = (step.order >= 0) ? step.order : free_order();
        if (order < 0 || orders[order].live) begin
          op.reject_other = 1'b1;
          if (step.order >= 0) fail($sformatf("test enters order %0d, which is live", order));
        end else op.order = order;
        op.check = step.participating;
        op.update.insert = step.participating;
        op.update.side = step.side;
        op.update.insert_price = step.price;
      end

      // A replace with no order to act on is rejected for another reason
      KIND_REPLACE: begin
        order = (step.order >= 0) ? step.order : pick_order(step.symbol, 1'b0, 1'b1);
        if (order < 0 || !orders[order].live || orders[order].pending) begin
          op.reject_other = 1'b1;
          op.update.side = step.side;
          if (step.order >= 0) fail($sformatf("test replaces order %0d, which has no room", order));
        end else begin
          op.order = order;
          entry = orders[order];
          op.update.side = entry.side;
          op.update.price = entry.price;
          op.update.new_price = entry.new_price;
          if (step.random_price) begin
            case (rand_below(4))
              0: step.price = entry.price;
              1: step.price = edge_price(step.symbol, entry.side);
              default: step.price = random_price(entry.side);
            endcase
            op.step.price = step.price;
          end
        end
        op.check = step.participating;
        op.update.insert = step.participating &&
            !(op.order >= 0 && entry.price_tracked && entry.price == step.price);
        op.update.insert_price = step.price;
      end

      KIND_REPLACED, KIND_REPLACE_FAIL, KIND_FINISH, KIND_OTHER: begin
        bit need_pending;
        need_pending = step.kind == KIND_REPLACED || step.kind == KIND_REPLACE_FAIL;
        order = (step.order >= 0) ? step.order : pick_order(step.symbol, need_pending, 1'b0);
        if (order >= 0 && (!orders[order].live || (need_pending && !orders[order].pending))) begin
          if (step.order >= 0 && !step.optional)
            fail($sformatf("test answers order %0d, which has nothing to answer", order));
          order = -1;
        end
        if (order >= 0) begin
          op.order = order;
          entry = orders[order];
          after = entry_after(entry, step.kind, step.finishes);
          op.update.side = entry.side;
          op.update.price = entry.price;
          op.update.new_price = entry.new_price;
          op.update.remove_price = entry.price_tracked && !tracks(after, entry.price);
          op.update.remove_new_price = entry.new_price_tracked && !tracks(after, entry.new_price);
        end
      end

      default: ;
    endcase

    // Model predictions against every earlier commit
    op.crossing = op.check && model.crosses(step.symbol, op.update.side, op.update.insert_price);
    op.depth = op.update.insert &&
        model.needs_level(step.symbol, op.update.side, op.update.insert_price);
    if (step.view >= 0) begin
      op.view_side = step.view[0];
      op.view_counts = step.view[1];
    end else begin
      op.view_side = 1'(rand32());
      op.view_counts = 1'(rand32());
    end
    op.view = model.view(step.symbol, op.view_side, op.view_counts);
  endfunction

  // The lane's commit: a checked operation that fails the check never commits
  function automatic bit decide_commit(op_t op);
    if (op.check && (op.crossing || op.depth)) return 1'b0;
    if (op.reject_other) return 1'b0;
    if (op.step.commit >= 0) return op.step.commit != 0;
    return chance(commit_percent);
  endfunction

  // Operations that take a bank port: checked orders, answers and reads
  function automatic bit reads(step_t step);
    case (step.kind)
      KIND_NEW, KIND_REPLACE: return step.participating;
      KIND_REPLACED, KIND_REPLACE_FAIL, KIND_FINISH, KIND_OTHER, KIND_READ: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic int unsigned bank_of(int unsigned symbol);
    return symbol % 4;
  endfunction

  // Two steps that the pairing rule lets share a cycle, one in each lane
  function automatic bit may_pair(step_t first, step_t second);
    if (first.kind inside {KIND_IDLE, KIND_READ} || second.kind inside {KIND_IDLE, KIND_READ})
      return 1'b0;
    if (first.lane >= 0 && second.lane == first.lane) return 1'b0;
    if (first.order >= 0 && second.order == first.order) return 1'b0;
    if (reads(first) && reads(second) && bank_of(first.symbol) == bank_of(second.symbol))
      return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit changes(op_t op);
    return op.update.insert || op.update.remove_price || op.update.remove_new_price;
  endfunction

  // Apply or take back one update on the model
  function automatic void apply_update(int unsigned symbol, pl_smp_update_t update,
                                      bit check_levels = 1'b1);
    if (update.remove_price) model.remove(symbol, update.side, update.price);
    if (update.remove_new_price) model.remove(symbol, update.side, update.new_price);
    if (update.insert) model.insert(symbol, update.side, update.insert_price, check_levels);
  endfunction

  function automatic void revert_update(int unsigned symbol, pl_smp_update_t update);
    if (update.insert) model.remove(symbol, update.side, update.insert_price);
    if (update.remove_new_price) model.insert(symbol, update.side, update.new_price, 1'b0);
    if (update.remove_price) model.insert(symbol, update.side, update.price, 1'b0);
  endfunction

  // Count the same-symbol changes ahead of an operation in either lane, and those its
  // outcome depends on. An insert whose price a later operation has removed again cannot
  // be taken back alone, so it is not tried.
  function automatic void count_meetings(op_t op);
    for (int d = 1; d <= DISTANCES; d++)
    for (int slot = 0; slot < NUM_LANES; slot++) begin
      op_t ahead;
      bit  crossing;
      bit  depth;
      bit  cross_lane;
      logic [255:0] view;
      ahead = ring[int'((op.s1_cycle - d) % RING)][slot];
      if (!ahead.valid || ahead.s1_cycle != op.s1_cycle - d) continue;
      if (!ahead.commit || !changes(ahead) || ahead.step.symbol != op.step.symbol) continue;
      cross_lane = ahead.lane != op.lane;
      meets[d]++;
      if (cross_lane) cross_meets[d]++;
      if (op.check || op.update.insert) meets_checked[d]++;
      if (ahead.update.insert &&
          model.count(ahead.step.symbol, ahead.update.side, ahead.update.insert_price) == 0)
        continue;
      revert_update(ahead.step.symbol, ahead.update);
      crossing = op.check && model.crosses(op.step.symbol, op.update.side, op.update.insert_price);
      depth = op.update.insert &&
          model.needs_level(op.step.symbol, op.update.side, op.update.insert_price);
      view = model.view(op.step.symbol, op.view_side, op.view_counts);
      apply_update(ahead.step.symbol, ahead.update, 1'b0);
      if (crossing != op.crossing || depth != op.depth) begin
        meets_decided[d]++;
        if (cross_lane) cross_decided[d]++;
      end
      if (reads(op.step) && view != op.view) begin
        meets_read[d]++;
        if (cross_lane) cross_read[d]++;
      end
    end
  endfunction

  // Record a committed operation in the orders
  function automatic void commit_orders(op_t op);
    order_t entry;
    if (op.order < 0) return;
    entry = orders[op.order];
    case (op.step.kind)
      KIND_NEW: begin
        entry = '{default: 0};
        entry.live = 1'b1;
        entry.symbol = op.step.symbol;
        entry.side = op.step.side;
        entry.price = op.step.price;
        entry.price_tracked = op.update.insert;
      end
      KIND_REPLACE: begin
        entry.pending = 1'b1;
        entry.new_price = op.step.price;
        entry.new_price_tracked = op.update.insert;
      end
      KIND_READ, KIND_IDLE: ;
      default: entry = entry_after(entry, op.step.kind, op.step.finishes);
    endcase
    orders[op.order] = entry;
  endfunction

  // Decide the operation in S6: compare, commit, apply
  function automatic bit decide(ref op_t op);
    expect_true(smp_lane_cross_s6[op.lane] === op.crossing, $sformatf(
                "%s: cross %b, model %0b", describe(op), smp_lane_cross_s6[op.lane], op.crossing));
    expect_true(smp_lane_depth_s6[op.lane] === op.depth, $sformatf(
                "%s: depth %b, model %0b", describe(op), smp_lane_depth_s6[op.lane], op.depth));
    if (op.step.expect_cross >= 0)
      expect_true(op.crossing == (op.step.expect_cross != 0), $sformatf(
                  "%s: model cross %0b, the test expects %0d", describe(op), op.crossing,
                  op.step.expect_cross));
    if (op.step.expect_depth >= 0)
      expect_true(op.depth == (op.step.expect_depth != 0), $sformatf(
                  "%s: model depth %0b, the test expects %0d", describe(op), op.depth,
                  op.step.expect_depth));
    count_meetings(op);
    op.commit = decide_commit(op);
    if (op.crossing) crosses_seen++;
    if (op.depth) depths_seen++;
    if (op.commit) begin
      apply_update(op.step.symbol, op.update);
      commit_orders(op);
      committed++;
    end
    drain_model_errors();
    decided++;
    if (trace)
      $display("trace %0d: %s cross %0b depth %0b commit %0b", cycle, describe(op), op.crossing,
               op.depth, op.commit);
    return op.commit;
  endfunction

  // The second operation of a cycle sees the same ladders after the first is applied
  function automatic void check_independent(op_t first, op_t second);
    bit crossing;
    bit depth;
    crossing = second.check &&
        model.crosses(second.step.symbol, second.update.side, second.update.insert_price);
    depth = second.update.insert &&
        model.needs_level(second.step.symbol, second.update.side, second.update.insert_price);
    expect_true(crossing == second.crossing && depth == second.depth, $sformatf(
                "pair not independent: %s changes the check of %s", describe(first),
                describe(second)));
    if (reads(second.step))
      expect_true(model.view(second.step.symbol, second.view_side, second.view_counts) ==
                  second.view, $sformatf("pair not independent: %s changes the read of %s",
                                         describe(first), describe(second)));
  endfunction

  // Compare the readback of an operation in S7 that read the ladders
  function automatic void check_view(op_t op);
    if (!reads(op.step)) return;
    expect_true(smp_lane_view_s7[op.lane] === op.view, $sformatf(
                "%s: %s %s read%s, model%s", describe(op), op.view_side ? "sell" : "buy",
                op.view_counts ? "counts" : "prices", view_text(smp_lane_view_s7[op.lane]),
                view_text(op.view)));
    if (op.step.check_view)
      expect_true(op.view === op.step.expect_view, $sformatf(
                  "%s: model %s %s%s, the test expects%s", describe(op),
                  op.view_side ? "sell" : "buy", op.view_counts ? "counts" : "prices",
                  view_text(op.view), view_text(op.step.expect_view)));
  endfunction

  function automatic bit in_stage(int unsigned index, int slot, longint s1_cycle);
    return s1_cycle >= 0 && ring[index][slot].valid && ring[index][slot].s1_cycle == s1_cycle;
  endfunction

  // Take the next cycle's steps: the head, and the step behind it in the other lane when
  // the pair is allowed and wanted
  function automatic int take_steps(ref step_t taken[NUM_LANES]);
    int count;
    count = 0;
    if (steps.size() == 0) return 0;
    taken[0] = steps.pop_front();
    if (taken[0].kind == KIND_IDLE) return 0;
    count = 1;
    if (taken[0].pair != 0 && steps.size() != 0) begin
      bit wanted;
      wanted = taken[0].pair > 0 || (steps[0].pair != 0 && chance(pair_percent));
      if (wanted && may_pair(taken[0], steps[0])) begin
        taken[1] = steps.pop_front();
        count = 2;
      end else if (taken[0].pair > 0) begin
        fail($sformatf("test pairs a %s on symbol %0d with a %s on symbol %0d, which the rule forbids",
                       kind_name(taken[0].kind), taken[0].symbol, kind_name(steps[0].kind),
                       steps[0].symbol));
      end
    end

    // Place each step in its lane, a free choice where the test gives none
    if (taken[0].lane < 0) taken[0].lane = (count == 2 && taken[1].lane >= 0) ?
        1 - taken[1].lane : int'(rand_below(NUM_LANES));
    if (count == 2) begin
      taken[1].lane = 1 - taken[0].lane;
      paired_cycles++;
      if (bank_of(taken[0].symbol) == bank_of(taken[1].symbol)) same_bank_cycles++;
    end
    return count;
  endfunction

  // One clock of the driver, model and checks. Each lane's inputs are gathered first and
  // driven once, because one nonblocking assignment repeated in a loop keeps only its last
  // element in Verilator.
  always @(posedge clk) begin
    if (running) begin
      int unsigned index;
      logic [NUM_LANES-1:0] commit_next;
      logic [NUM_LANES-1:0] view_side_next;
      logic [NUM_LANES-1:0] view_counts_next;
      logic [NUM_LANES-1:0] check_next;
      pl_smp_update_t [NUM_LANES-1:0] update_next;
      logic [NUM_LANES-1:0] read_next;
      logic [NUM_LANES-1:0][SYMBOL_W-1:0] symbol_next;
      expect_true(smp_lane_init_done === 1'b1, "initialization done fell");

      // Readback of the operations in S7
      index = int'((cycle - S7_DELAY) % RING);
      for (int slot = 0; slot < NUM_LANES; slot++)
      if (in_stage(index, slot, cycle - S7_DELAY)) check_view(ring[index][slot]);

      // Decisions of the operations in S6, committed in S7 from the next cycle
      index = int'((cycle - S6_DELAY) % RING);
      commit_next = '0;
      view_side_next = NUM_LANES'(rand32());
      view_counts_next = NUM_LANES'(rand32());
      for (int slot = 0; slot < NUM_LANES; slot++)
      if (in_stage(index, slot, cycle - S6_DELAY)) begin
        op_t op;
        op = ring[index][slot];
        void'(decide(op));
        ring[index][slot] = op;
        commit_next[op.lane] = op.commit;
        view_side_next[op.lane] = op.view_side;
        view_counts_next[op.lane] = op.view_counts;
        if (slot == 0 && in_stage(index, 1, cycle - S6_DELAY))
          check_independent(op, ring[index][1]);
      end
      lane_smp_commit_s7 <= commit_next;
      lane_smp_view_side_s7 <= view_side_next;
      lane_smp_view_counts_s7 <= view_counts_next;

      // S6 inputs of the next operations, from the model after the decisions above
      index = int'((cycle + 1 - S6_DELAY) % RING);
      check_next = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) update_next[lane] = junk_update();
      claimed_order = -1;
      for (int slot = 0; slot < NUM_LANES; slot++)
      if (in_stage(index, slot, cycle + 1 - S6_DELAY)) begin
        op_t op;
        op = ring[index][slot];
        resolve(op);
        ring[index][slot] = op;
        claimed_order = op.order;
        check_next[op.lane] = op.check;
        update_next[op.lane] = op.update;
      end
      claimed_order = -1;
      lane_smp_check_s6 <= check_next;
      lane_smp_update_s6 <= update_next;

      // Symbols of the operations now in S1, driven while they are in S2. Lanes without
      // one get a random symbol, which the unit must not take.
      index = int'(cycle % RING);
      for (int lane = 0; lane < NUM_LANES; lane++) symbol_next[lane] = SYMBOL_W'(rand32());
      for (int slot = 0; slot < NUM_LANES; slot++)
      if (in_stage(index, slot, cycle))
        symbol_next[ring[index][slot].lane] = SYMBOL_W'(ring[index][slot].step.symbol);
      lane_smp_symbol_s2 <= symbol_next;

      // Next operations into S1
      index = int'((cycle + 1) % RING);
      read_next = '0;
      begin
        step_t taken[NUM_LANES];
        int    count;
        count = take_steps(taken);
        for (int slot = 0; slot < NUM_LANES; slot++) begin
          ring[index][slot].valid = 1'b0;
          if (slot < count) begin
            op_t op;
            op = ring[index][slot];
            op.valid = 1'b1;
            op.lane = taken[slot].lane;
            op.s1_cycle = cycle + 1;
            op.step = taken[slot];
            ring[index][slot] = op;
            read_next[op.lane] = reads(op.step);
          end
        end
      end
      lane_smp_read_s1 <= read_next;
      cycle++;
    end else begin
      lane_smp_read_s1 <= '0;
      lane_smp_check_s6 <= '0;
      lane_smp_commit_s7 <= '0;
    end
  end

  // Clear the model and the orders
  function automatic void clear_model();
    model.clear();
    for (int o = 0; o < MAX_ORDERS; o++) orders[o] = '{default: 0};
    for (int r = 0; r < RING; r++) for (int slot = 0; slot < NUM_LANES; slot++) ring[r][slot].valid = 1'b0;
    steps.delete();
  endfunction

  // Reset, here or under traffic, and count the cycles of the sweep
  task automatic reset_all(int unsigned hold = 4);
    @(negedge clk);
    running = 1'b0;
    rst_n <= 1'b0;
    lane_smp_read_s1 <= '0;
    lane_smp_check_s6 <= '0;
    lane_smp_commit_s7 <= '0;
    clear_model();
    repeat (hold) @(negedge clk);
    expect_true(smp_lane_init_done === 1'b0, "initialization done during reset");

    // Release between edges, then count rising edges until done. The sweep clears one
    // word of each of the four banks per cycle.
    rst_n <= 1'b1;
    init_length = 0;
    while (smp_lane_init_done !== 1'b1 && init_length < 2 * SYMBOL_DEPTH + 16) begin
      @(negedge clk);
      init_length++;
    end
    expect_true(init_length == SYMBOL_DEPTH / 4, $sformatf(
                "initialization done after %0d cycles, SYMBOL_DEPTH is %0d", init_length,
                SYMBOL_DEPTH));
    cycle   = 0;
    running = 1'b1;
  endtask

  task automatic wait_drained();
    while (steps.size() != 0) @(negedge clk);
    repeat (S7_DELAY + 2) @(negedge clk);
  endtask

  task automatic finish_test(string name, int unsigned errors_at_start);
    if (errors == errors_at_start) begin
      tests_passed++;
      $display("PASS %s (%0d operations, %0d committed, %0d cross, %0d depth, %0d paired cycles)",
               name, decided - decided_at_start, committed - committed_at_start,
               crosses_seen - crosses_at_start, depths_seen - depths_at_start,
               paired_cycles - paired_at_start);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_at_start);
    end
  endtask

  // Queue helpers
  function automatic step_t blank_step(kind_e kind);
    step_t step;
    step = '{kind: kind, default: 0};
    step.lane = queue_lane;
    step.pair = queue_pair;
    step.order = -1;
    step.commit = -1;
    step.expect_cross = -1;
    step.expect_depth = -1;
    step.view = -1;
    step.price = rand32();
    step.side = 1'(rand32());
    return step;
  endfunction

  function automatic void queue_idle(int unsigned count);
    repeat (count) steps.push_back(blank_step(KIND_IDLE));
  endfunction

  function automatic void queue_new(int order, int unsigned symbol, bit side, bit [31:0] price,
                                    int commit = 1, int expect_cross = -1,
                                    int expect_depth = -1, bit participating = 1'b1);
    step_t step;
    step = blank_step(KIND_NEW);
    step.order = order;
    step.symbol = symbol;
    step.side = side;
    step.price = price;
    step.participating = participating;
    step.commit = commit;
    step.expect_cross = expect_cross;
    step.expect_depth = expect_depth;
    if (order >= 0) begin
      planned_symbol[order] = symbol;
      planned_side[order] = side;
    end
    steps.push_back(step);
  endfunction

  function automatic void queue_replace(int order, bit [31:0] price, int commit = 1,
                                        int expect_cross = -1, int expect_depth = -1,
                                        bit participating = 1'b1);
    step_t step;
    step = blank_step(KIND_REPLACE);
    step.order = order;
    step.symbol = planned_symbol[order];
    step.side = planned_side[order];
    step.price = price;
    step.participating = participating;
    step.commit = commit;
    step.expect_cross = expect_cross;
    step.expect_depth = expect_depth;
    steps.push_back(step);
  endfunction

  function automatic void queue_answer(kind_e kind, int order, int commit = 1,
                                       bit finishes = 1'b0);
    step_t step;
    step = blank_step(kind);
    step.order = order;
    step.symbol = planned_symbol[order];
    step.finishes = finishes;
    step.commit = commit;
    steps.push_back(step);
  endfunction

  // Table 3 read of one half of one side
  function automatic void queue_read(int unsigned symbol, bit side, bit show_counts);
    step_t step;
    step = blank_step(KIND_READ);
    step.symbol = symbol;
    step.view = {show_counts, side};
    steps.push_back(step);
  endfunction

  // The same, with the words the test expects
  function automatic void queue_read_expect(int unsigned symbol, bit side, bit show_counts,
                                            bit [31:0] words[$]);
    step_t step;
    step = blank_step(KIND_READ);
    step.symbol = symbol;
    step.view = {show_counts, side};
    step.check_view = 1'b1;
    step.expect_view = '0;
    foreach (words[i]) step.expect_view[32*i+:32] = words[i];
    steps.push_back(step);
  endfunction

  // All four halves of a symbol, each compared with the model only
  function automatic void queue_read_all(int unsigned symbol);
    for (int half = 0; half < 4; half++) queue_read(symbol, half[0], half[1]);
  endfunction

  // Reads of every symbol that expect empty ladders
  function automatic void queue_read_empty(int unsigned symbol);
    bit [31:0] none[$];
    for (int half = 0; half < 4; half++) queue_read_expect(symbol, half[0], half[1], none);
  endfunction

  // An operation that takes no bank port, such as a cancel or a walk read
  function automatic void queue_quiet(int unsigned symbol);
    step_t step;
    step = blank_step(KIND_QUIET);
    step.symbol = symbol;
    steps.push_back(step);
  endfunction

  // Put the last queued step in a lane, and pair it with the step queued after it
  function automatic void place_last(int lane, int pair = 0);
    steps[steps.size()-1].lane = lane;
    steps[steps.size()-1].pair = pair;
  endfunction

  `include "pl_smp_tests.svh"

endmodule
