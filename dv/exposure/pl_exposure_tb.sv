// Exposure unit testbench

module pl_exposure_tb;

  import pl_pkg::*;
  import pl_lane_pkg::*;

  localparam int unsigned SLOT_DEPTH = 64;
  localparam int unsigned MAX_ORDERS = 512;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned RING = 16;
  localparam int unsigned HANDLE_SPACING = 5;
  localparam longint LONG_CAP_MAX = 64'h7FFF_FFFF;
  localparam longint SHORT_CAP_MAX = 64'h8000_0000;

  // Operation kinds the lane presents
  typedef enum int {
    KIND_NEW,
    KIND_REPLACE,
    KIND_FILL,
    KIND_EXCH_REJECT,
    KIND_CANCELLED,
    KIND_REPLACED,
    KIND_REPLACE_REJECT,
    KIND_UNWIND_NEW,
    KIND_UNWIND_REPLACE,
    KIND_READ,
    KIND_WRITE,
    KIND_SET_LIMITS,
    KIND_IDLE
  } kind_e;

  // Orders as the lane's order table holds them
  typedef struct {
    bit          live;
    bit          finished;
    bit          replace_pending;
    int unsigned slot;
    int unsigned account;
    bit          side;
    int unsigned symbol;
    longint      price;
    longint      quantity;
    longint      filled;
    longint      new_price;
    longint      new_quantity;
    longint      last_cycle;
  } order_t;

  // Slot table entry
  typedef struct {
    int unsigned account;
    int unsigned symbol;
    longint      long_limit;
    longint      short_limit;
    longint      position;
    longint      open_buy;
    longint      open_sell;
  } slot_t;

  // One operation queued by a test
  typedef struct {
    kind_e       kind;
    int          order;
    int unsigned slot;
    int unsigned account;
    bit          side;
    int unsigned symbol;
    longint      price;
    longint      quantity;
    longint      long_limit;
    longint      short_limit;
    longint      position;
    bit          other_ok;
    int          expect_pass;
  } step_t;

  // One request in flight, with what the model expects of it
  typedef struct {
    bit         valid;
    step_t      step;
    pl_exp_op_e op;
    longint     price_before;
    longint     qty_before;
    longint     price_after;
    longint     qty_after;
    longint     fill;
    bit         owner_ok;
    bit         slot_ok;
    bit         account_ok;
    bit         commit;
    slot_t      slot_after;
  } request_t;

  // DUT connections
  logic                                             clk;
  logic                                             rst_n;
  pl_cfg_t                                          cfg;
  pl_cfg_t                                          cfg_next;
  logic                                             exp_lane_init_done;
  logic                                             lane_exp_valid_s3;
  pl_exp_op_e                                       lane_exp_op_s3;
  logic          [      SLOT_W-1:0]                 lane_exp_slot_s3;
  logic          [   ACCOUNT_W-1:0]                 lane_exp_account_s3;
  logic                                             lane_exp_side_s3;
  logic          [    SYMBOL_W-1:0]                 lane_exp_symbol_s3;
  logic          [     PRICE_W-1:0]                 lane_exp_held_price_before_s3;
  logic          [       QTY_W-1:0]                 lane_exp_held_qty_before_s3;
  logic          [     PRICE_W-1:0]                 lane_exp_held_price_after_s3;
  logic          [       QTY_W-1:0]                 lane_exp_held_qty_after_s3;
  logic          [       QTY_W-1:0]                 lane_exp_fill_s3;
  logic          [            31:0]                 lane_exp_long_limit_s3;
  logic          [            31:0]                 lane_exp_short_limit_s3;
  logic          [            31:0]                 lane_exp_position_s3;
  logic                                             exp_lane_owner_ok_s6;
  logic                                             exp_lane_slot_ok_s6;
  logic                                             exp_lane_account_ok_s6;
  logic                                             lane_exp_commit_s7;
  pl_slot_view_t                                    exp_lane_slot_s7;
  logic          [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] exp_lane_open_buy;
  logic          [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] exp_lane_open_sell;

  pl_exposure #(
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cfg                          (cfg),
      .exp_lane_init_done           (exp_lane_init_done),
      .lane_exp_valid_s3            (lane_exp_valid_s3),
      .lane_exp_op_s3               (lane_exp_op_s3),
      .lane_exp_slot_s3             (lane_exp_slot_s3),
      .lane_exp_account_s3          (lane_exp_account_s3),
      .lane_exp_side_s3             (lane_exp_side_s3),
      .lane_exp_symbol_s3           (lane_exp_symbol_s3),
      .lane_exp_held_price_before_s3(lane_exp_held_price_before_s3),
      .lane_exp_held_qty_before_s3  (lane_exp_held_qty_before_s3),
      .lane_exp_held_price_after_s3 (lane_exp_held_price_after_s3),
      .lane_exp_held_qty_after_s3   (lane_exp_held_qty_after_s3),
      .lane_exp_fill_s3             (lane_exp_fill_s3),
      .lane_exp_long_limit_s3       (lane_exp_long_limit_s3),
      .lane_exp_short_limit_s3      (lane_exp_short_limit_s3),
      .lane_exp_position_s3         (lane_exp_position_s3),
      .exp_lane_owner_ok_s6         (exp_lane_owner_ok_s6),
      .exp_lane_slot_ok_s6          (exp_lane_slot_ok_s6),
      .exp_lane_account_ok_s6       (exp_lane_account_ok_s6),
      .lane_exp_commit_s7           (lane_exp_commit_s7),
      .exp_lane_slot_s7             (exp_lane_slot_s7),
      .exp_lane_open_buy            (exp_lane_open_buy),
      .exp_lane_open_sell           (exp_lane_open_sell)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Reference model state
  order_t             orders        [MAX_ORDERS];
  slot_t              slots         [SLOT_DEPTH];
  logic        [65:0] open_notional [         2] [NUM_ACCOUNTS];
  logic        [65:0] shown_notional[      RING] [           2] [NUM_ACCOUNTS];
  logic        [63:0] limit_ring    [      RING] [           2] [NUM_ACCOUNTS];
  request_t           in_flight     [      RING];
  step_t              steps         [         $];

  // Run controls
  longint             cycle;
  bit                 running;
  bit                 blank_next;
  int unsigned        rng_state;

  // Results
  int unsigned        errors;
  int unsigned        checks;
  int unsigned        tests_passed;
  int unsigned        tests_failed;
  int unsigned        decided;
  int unsigned        committed;
  int unsigned        expect_misses;
  longint             init_cycle;
  bit                 trace;
  bit                 static_limits;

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

  function automatic longint max64(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint min64(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  // Held values of an order, worst case while a replace is pending
  function automatic longint held_price(order_t order);
    return order.replace_pending ? max64(order.price, order.new_price) : order.price;
  endfunction

  function automatic longint held_qty(order_t order);
    longint quantity;
    if (!order.live || order.finished) return 0;
    quantity = order.replace_pending ? max64(order.quantity, order.new_quantity) : order.quantity;
    return (quantity > order.filled) ? quantity - order.filled : 0;
  endfunction

  // Signed 32-bit view of a position field
  function automatic longint signed32(longint value);
    return longint'($signed(value[31:0]));
  endfunction

  // Translate a queued step into request fields from the order table as it is now
  function automatic request_t make_request(step_t step);
    request_t request;
    order_t   order;
    order_t   after;
    request.valid = 1'b1;
    request.step = step;
    request.price_before = 0;
    request.qty_before = 0;
    request.price_after = 0;
    request.qty_after = 0;
    request.fill = 0;
    request.owner_ok = 1'b0;
    request.slot_ok = 1'b0;
    request.account_ok = 1'b0;
    request.commit = 1'b0;
    request.slot_after = '{default: 0};
    case (step.kind)
      KIND_NEW, KIND_REPLACE: request.op = EXP_CHECK;
      KIND_READ: request.op = EXP_READ;
      KIND_WRITE: request.op = EXP_WRITE;
      default: request.op = EXP_APPLY;
    endcase
    if (step.kind == KIND_READ || step.kind == KIND_WRITE) return request;

    order = orders[step.order];
    if (step.kind == KIND_NEW) begin
      order = '{default: 0};
      order.slot = step.slot;
      order.account = step.account;
      order.side = step.side;
      order.symbol = step.symbol;
      order.price = step.price;
      order.quantity = step.quantity;
    end else begin
      request.step.slot = order.slot;
      request.step.account = order.account;
      request.step.side = order.side;
      request.step.symbol = order.symbol;
    end
    request.price_before = held_price(order);
    request.qty_before = (step.kind == KIND_NEW) ? 0 : held_qty(order);

    after = order;
    after.live = 1'b1;
    case (step.kind)
      KIND_REPLACE: begin
        after.replace_pending = 1'b1;
        after.new_price = step.price;
        after.new_quantity = step.quantity;
      end
      KIND_FILL: begin
        request.fill = step.quantity;
        after.filled = order.filled + step.quantity;
        if (!order.replace_pending && after.filled >= order.quantity) after.finished = 1'b1;
      end
      KIND_EXCH_REJECT, KIND_CANCELLED, KIND_UNWIND_NEW: after.finished = 1'b1;
      KIND_REPLACED: begin
        after.replace_pending = 1'b0;
        after.price = order.new_price;
        after.quantity = order.new_quantity;
        if (after.filled >= after.quantity) after.finished = 1'b1;
      end
      KIND_REPLACE_REJECT, KIND_UNWIND_REPLACE: begin
        after.replace_pending = 1'b0;
        if (after.filled >= after.quantity) after.finished = 1'b1;
      end
      default: ;
    endcase
    request.price_after = held_price(after);
    request.qty_after   = held_qty(after);
    return request;
  endfunction

  // Apply a decided request to the order table
  function automatic void update_order(request_t request);
    step_t  step;
    order_t order;
    step = request.step;
    if (step.kind == KIND_NEW) begin
      order = '{default: 0};
      order.live = 1'b1;
      order.slot = step.slot;
      order.account = step.account;
      order.side = step.side;
      order.symbol = step.symbol;
      order.price = step.price;
      order.quantity = step.quantity;
      order.last_cycle = orders[step.order].last_cycle;
      orders[step.order] = order;
      return;
    end
    order = orders[step.order];
    case (step.kind)
      KIND_REPLACE: begin
        order.replace_pending = 1'b1;
        order.new_price = step.price;
        order.new_quantity = step.quantity;
      end
      KIND_FILL: begin
        order.filled += step.quantity;
        if (!order.replace_pending && order.filled >= order.quantity) order.finished = 1'b1;
      end
      KIND_EXCH_REJECT, KIND_CANCELLED, KIND_UNWIND_NEW: order.finished = 1'b1;
      KIND_REPLACED: begin
        order.replace_pending = 1'b0;
        order.price = order.new_price;
        order.quantity = order.new_quantity;
        if (order.filled >= order.quantity) order.finished = 1'b1;
      end
      KIND_REPLACE_REJECT, KIND_UNWIND_REPLACE: begin
        order.replace_pending = 1'b0;
        if (order.filled >= order.quantity) order.finished = 1'b1;
      end
      default: ;
    endcase
    if (order.finished) order.live = 1'b0;
    orders[step.order] = order;
  endfunction

  // Decide a request three cycles after it was presented, against every earlier commit
  function automatic void decide(ref request_t request, input longint presented);
    slot_t         slot;
    longint        dq;
    logic   [65:0] notional_before;
    logic   [65:0] notional_after;
    logic   [66:0] dn;
    logic   [66:0] room;
    int            side;
    logic   [63:0] limit;
    step_t         step;

    step = request.step;
    slot = slots[step.slot];
    side = step.side ? 1 : 0;
    dq = request.qty_after - request.qty_before;
    notional_before = 66'(request.price_before) * 66'(request.qty_before);
    notional_after = 66'(request.price_after) * 66'(request.qty_after);
    dn = {1'b0, notional_after} - {1'b0, notional_before};
    limit = limit_ring[int'((presented+1)%RING)][side][step.account];

    // Owner, slot and account checks
    request.owner_ok = slot.account == step.account && slot.symbol == step.symbol;
    if (dq <= 0) request.slot_ok = 1'b1;
    else if (!step.side)
      request.slot_ok = signed32(
          slot.position
      ) + slot.open_buy + dq <= min64(
          slot.long_limit, LONG_CAP_MAX
      );
    else
      request.slot_ok = slot.open_sell + dq - signed32(
          slot.position
      ) <= min64(
          slot.short_limit, SHORT_CAP_MAX
      );
    if ($signed(dn) <= 0) request.account_ok = 1'b1;
    else begin
      room = {1'b0, open_notional[side][step.account]} + dn;
      request.account_ok = room <= 67'(limit);
    end

    // The lane commits a check only when every resource passes
    case (request.op)
      EXP_CHECK:
      request.commit = request.owner_ok && request.slot_ok && request.account_ok && step.other_ok;
      EXP_APPLY: request.commit = step.other_ok;
      EXP_WRITE: request.commit = 1'b1;
      default: request.commit = 1'b0;
    endcase

    // Apply the commit to the slot and account
    if (request.commit && (request.op == EXP_CHECK || request.op == EXP_APPLY)) begin
      if (!step.side) begin
        slot.open_buy = slot.open_buy + dq;
        slot.position = signed32(slot.position + request.fill);
      end else begin
        slot.open_sell = slot.open_sell + dq;
        slot.position  = signed32(slot.position - request.fill);
      end
      open_notional[side][step.account] = 66'(open_notional[side][step.account] + dn);
      update_order(request);
      committed++;
      if (trace)
        $display(
            "trace %0d: commit %s account %0d side %0d dn %0d open now %0d",
            cycle,
            step.kind.name(),
            step.account,
            side,
            $signed(
                dn
            ),
            open_notional[side][step.account]
        );
    end else if (request.op == EXP_WRITE) begin
      slot.account = step.account;
      slot.symbol = step.symbol;
      slot.long_limit = step.long_limit;
      slot.short_limit = step.short_limit;
      slot.position = signed32(step.position);
    end
    slots[step.slot]   = slot;
    request.slot_after = slot;
    decided++;
  endfunction

  // Compare one slot entry from the DUT with the model
  function automatic void compare_slot(pl_slot_view_t seen, slot_t expected, string what);
    expect_true(
        seen.account == ACCOUNT_W'(expected.account) &&
                seen.symbol == SYMBOL_W'(expected.symbol) &&
                seen.long_limit == 32'(expected.long_limit) &&
                seen.short_limit == 32'(expected.short_limit) &&
                seen.position == 32'(expected.position) &&
                seen.open_buy == 32'(expected.open_buy) &&
                seen.open_sell == 32'(expected.open_sell),
        $sformatf(
        {
          "%s: slot account %0d symbol %0d limits %0d/%0d position %0d open ",
          "%0d/%0d, model %0d %0d %0d/%0d %0d %0d/%0d"
        },
        what,
        seen.account,
        seen.symbol,
        seen.long_limit,
        seen.short_limit,
        $signed(
            seen.position
        ),
        seen.open_buy,
        seen.open_sell,
        expected.account,
        expected.symbol,
        expected.long_limit,
        expected.short_limit,
        expected.position,
        expected.open_buy,
        expected.open_sell
        ));
  endfunction

  // Describe a request for messages
  function automatic string describe(request_t request, longint presented);
    return $sformatf(
        "%s presented in cycle %0d (order %0d slot %0d account %0d %s)",
        request.step.kind.name(),
        presented,
        request.step.order,
        request.step.slot,
        request.step.account,
        request.step.side ? "sell" : "buy"
    );
  endfunction

  // One clock of the driver, model and checks
  always @(posedge clk) begin
    if (running) begin
      int unsigned slot_index;

      // Record the limits the DUT samples in this cycle
      for (int a = 0; a < NUM_ACCOUNTS; a++) begin
        limit_ring[int'(cycle%RING)][0][a] = cfg.account_buy_limit[a];
        limit_ring[int'(cycle%RING)][1][a] = cfg.account_sell_limit[a];
      end

      // Outputs of the request presented three cycles ago
      slot_index = int'((cycle + RING - 3) % RING);
      if (in_flight[slot_index].valid) begin
        request_t request;
        request = in_flight[slot_index];
        decide(request, cycle - 3);
        if (request.op == EXP_CHECK) begin
          expect_true(exp_lane_owner_ok_s6 == request.owner_ok, $sformatf(
                      "%s: owner ok %0b, model %0b",
                      describe(
                          request, cycle - 3
                      ),
                      exp_lane_owner_ok_s6,
                      request.owner_ok
                      ));
          expect_true(exp_lane_slot_ok_s6 == request.slot_ok, $sformatf(
                      "%s: slot ok %0b, model %0b",
                      describe(
                          request, cycle - 3
                      ),
                      exp_lane_slot_ok_s6,
                      request.slot_ok
                      ));
          if (exp_lane_account_ok_s6 != request.account_ok && errors < MAX_ERRORS) begin
            int unsigned a;
            int unsigned d;
            a = request.step.account;
            d = request.step.side ? 1 : 0;
            $display("  open %0d, before %0d x %0d, after %0d x %0d", open_notional[d][a],
                     request.price_before, request.qty_before, request.price_after,
                     request.qty_after);
            for (int k = 6; k >= 0; k--)
            $display(
                "  limit in cycle %0d: %0d", cycle - k, limit_ring[int'((cycle-k)%RING)][d][a]
            );
          end
          expect_true(exp_lane_account_ok_s6 == request.account_ok, $sformatf(
                      "%s: account ok %0b, model %0b",
                      describe(
                          request, cycle - 3
                      ),
                      exp_lane_account_ok_s6,
                      request.account_ok
                      ));
          if (request.step.expect_pass >= 0) begin
            bit passed;
            passed = request.owner_ok && request.slot_ok && request.account_ok;
            if (passed != (request.step.expect_pass == 1)) expect_misses++;
            expect_true(passed == (request.step.expect_pass == 1), $sformatf(
                        "%s: checks %s, the test expects %s",
                        describe(
                            request, cycle - 3
                        ),
                        passed ? "pass" : "fail",
                        (request.step.expect_pass == 1) ? "a pass" : "a fail"
                        ));
          end
        end
        in_flight[slot_index] = request;
        lane_exp_commit_s7 <= request.commit;
        if (trace)
          $display("trace %0d: decided %s commit %0b", cycle, describe(request, cycle - 3),
                   request.commit);
      end else begin
        lane_exp_commit_s7 <= 1'b0;
      end

      // Slot entry of the request presented four cycles ago
      slot_index = int'((cycle + RING - 4) % RING);
      if (in_flight[slot_index].valid) begin
        if (in_flight[slot_index].op != EXP_APPLY && in_flight[slot_index].op != EXP_CHECK)
          compare_slot(exp_lane_slot_s7, in_flight[slot_index].slot_after, describe(
                       in_flight[slot_index], cycle - 4));
        in_flight[slot_index].valid = 1'b0;
      end

      // Open notional shows commits up to the previous cycle
      for (int a = 0; a < NUM_ACCOUNTS; a++) begin
        logic [65:0] buy;
        logic [65:0] sell;
        buy  = shown_notional[int'((cycle+RING-2)%RING)][0][a];
        sell = shown_notional[int'((cycle+RING-2)%RING)][1][a];
        expect_true(exp_lane_open_buy[a] == buy[63:0] && exp_lane_open_sell[a] == sell[63:0],
                    $sformatf(
                    "account %0d open notional %0d/%0d, model %0d/%0d",
                    a,
                    exp_lane_open_buy[a],
                    exp_lane_open_sell[a],
                    buy,
                    sell
                    ));
      end
      for (int side = 0; side < 2; side++)
      for (int a = 0; a < NUM_ACCOUNTS; a++)
      shown_notional[int'(cycle%RING)][side][a] = open_notional[side][a];

      // Next request
      in_flight[int'((cycle+1)%RING)].valid = 1'b0;
      if (!blank_next && steps.size() != 0 && steps[0].kind == KIND_IDLE) begin
        void'(steps.pop_front());
        lane_exp_valid_s3 <= 1'b0;
      end else if (!blank_next && steps.size() != 0 && steps[0].kind == KIND_SET_LIMITS) begin
        step_t step;
        step = steps.pop_front();
        cfg_next.account_buy_limit[step.account] = step.long_limit;
        cfg_next.account_sell_limit[step.account] = step.short_limit;
        lane_exp_valid_s3 <= 1'b0;
      end else if (!blank_next && steps.size() != 0) begin
        request_t request;
        request = make_request(steps.pop_front());
        in_flight[int'((cycle+1)%RING)] = request;
        if (request.step.kind != KIND_READ && request.step.kind != KIND_WRITE)
          orders[request.step.order].last_cycle = cycle + 1;
        blank_next = request.op == EXP_WRITE;
        lane_exp_valid_s3 <= 1'b1;
        lane_exp_op_s3 <= request.op;
        lane_exp_slot_s3 <= SLOT_W'(request.step.slot);
        lane_exp_account_s3 <= ACCOUNT_W'(request.step.account);
        lane_exp_side_s3 <= request.step.side;
        lane_exp_symbol_s3 <= SYMBOL_W'(request.step.symbol);
        lane_exp_held_price_before_s3 <= PRICE_W'(request.price_before);
        lane_exp_held_qty_before_s3 <= QTY_W'(request.qty_before);
        lane_exp_held_price_after_s3 <= PRICE_W'(request.price_after);
        lane_exp_held_qty_after_s3 <= QTY_W'(request.qty_after);
        lane_exp_fill_s3 <= QTY_W'(request.fill);
        lane_exp_long_limit_s3 <= 32'(request.step.long_limit);
        lane_exp_short_limit_s3 <= 32'(request.step.short_limit);
        lane_exp_position_s3 <= 32'(request.step.position);
      end else begin
        blank_next = 1'b0;
        lane_exp_valid_s3 <= 1'b0;
        lane_exp_op_s3 <= pl_exp_op_e'(rand_below(4));
        lane_exp_slot_s3 <= SLOT_W'(rand32());
        lane_exp_account_s3 <= ACCOUNT_W'(rand32());
        lane_exp_held_qty_after_s3 <= QTY_W'(rand32());
        lane_exp_fill_s3 <= QTY_W'(rand32());
      end
      cycle++;
    end else begin
      lane_exp_valid_s3  <= 1'b0;
      lane_exp_commit_s7 <= 1'b0;
    end

    // Configuration changes take effect from the next cycle
    cfg <= cfg_next;
  end

  // Reset the DUT and the model, then wait for initialization
  task automatic reset_all();
    running = 1'b0;
    rst_n <= 1'b0;
    for (int o = 0; o < MAX_ORDERS; o++) begin
      orders[o] = '{default: 0};
      orders[o].last_cycle = -100;
    end
    for (int s = 0; s < SLOT_DEPTH; s++) slots[s] = '{default: 0};
    for (int side = 0; side < 2; side++)
      for (int a = 0; a < NUM_ACCOUNTS; a++) begin
        open_notional[side][a] = '0;
        for (int r = 0; r < RING; r++) shown_notional[r][side][a] = '0;
      end
    for (int r = 0; r < RING; r++) in_flight[r].valid = 1'b0;
    steps.delete();
    blank_next = 1'b0;
    repeat (4) @(posedge clk);

    // Release between edges and count the cycles until initialization is done
    @(negedge clk);
    rst_n <= 1'b1;
    init_cycle = 0;
    @(negedge clk);
    while (!exp_lane_init_done && init_cycle < 4 * SLOT_DEPTH) begin
      @(negedge clk);
      init_cycle++;
    end
    expect_true(
        exp_lane_init_done == 1'b1 && init_cycle >= SLOT_DEPTH - 1 && init_cycle <= SLOT_DEPTH + 2,
        $sformatf("initialization done after %0d cycles, SLOT_DEPTH is %0d", init_cycle, SLOT_DEPTH
        ));
    cycle   = 0;
    running = 1'b1;
  endtask

  // Account limits, wide by default
  task automatic set_account_limits(int unsigned account, longint unsigned buy_limit,
                                    longint unsigned sell_limit);
    cfg_next.account_buy_limit[account]  = buy_limit;
    cfg_next.account_sell_limit[account] = sell_limit;
    if (trace)
      $display(
          "trace %0d: account %0d limits %0d/%0d, open %0d/%0d",
          cycle,
          account,
          buy_limit,
          sell_limit,
          open_notional[0][account],
          open_notional[1][account]
      );
  endtask

  task automatic wait_drained();
    while (steps.size() != 0) @(negedge clk);
    repeat (8) @(negedge clk);
  endtask

  task automatic finish_test(string name, int unsigned errors_at_start);
    if (errors == errors_at_start) begin
      tests_passed++;
      $display("PASS %s (%0d requests, %0d committed)", name, decided, committed);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_at_start);
    end
  endtask

  // Queue helpers
  function automatic step_t blank_step();
    step_t step;
    step.kind = KIND_IDLE;
    step.order = 0;
    step.slot = 0;
    step.account = 0;
    step.side = 1'b0;
    step.symbol = 0;
    step.price = 0;
    step.quantity = 0;
    step.long_limit = 0;
    step.short_limit = 0;
    step.position = 0;
    step.other_ok = 1'b1;
    step.expect_pass = -1;
    return step;
  endfunction

  function automatic void queue_write(int unsigned slot, int unsigned account, int unsigned symbol,
                                      longint long_limit, longint short_limit, longint position);
    step_t step;
    step = blank_step();
    step.kind = KIND_WRITE;
    step.slot = slot;
    step.account = account;
    step.symbol = symbol;
    step.long_limit = long_limit;
    step.short_limit = short_limit;
    step.position = position;
    steps.push_back(step);
  endfunction

  function automatic void queue_limits(int unsigned account, longint unsigned buy_limit,
                                       longint unsigned sell_limit);
    step_t step;
    step = blank_step();
    step.kind = KIND_SET_LIMITS;
    step.account = account;
    step.long_limit = buy_limit;
    step.short_limit = sell_limit;
    steps.push_back(step);
  endfunction

  function automatic void queue_idle(int unsigned count);
    step_t step;
    step = blank_step();
    step.kind = KIND_IDLE;
    repeat (count) steps.push_back(step);
  endfunction

  function automatic void queue_read(int unsigned slot);
    step_t step;
    step = blank_step();
    step.kind = KIND_READ;
    step.slot = slot;
    steps.push_back(step);
  endfunction

  function automatic void queue_new(int order, int unsigned slot, int unsigned account, bit side,
                                    int unsigned symbol, longint price, longint quantity,
                                    bit other_ok, int expect_pass);
    step_t step;
    step = blank_step();
    step.kind = KIND_NEW;
    step.order = order;
    step.slot = slot;
    step.account = account;
    step.side = side;
    step.symbol = symbol;
    step.price = price;
    step.quantity = quantity;
    step.other_ok = other_ok;
    step.expect_pass = expect_pass;
    steps.push_back(step);
  endfunction

  function automatic void queue_op(kind_e kind, int order, longint price, longint quantity,
                                   bit other_ok, int expect_pass);
    step_t step;
    step = blank_step();
    step.kind = kind;
    step.order = order;
    step.price = price;
    step.quantity = quantity;
    step.other_ok = other_ok;
    step.expect_pass = expect_pass;
    steps.push_back(step);
  endfunction

  `include "pl_exposure_tests.svh"

endmodule
