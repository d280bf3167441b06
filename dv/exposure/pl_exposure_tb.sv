// Exposure and shared lane state testbench

module pl_exposure_tb;

  import pl_pkg::*;
  import pl_lane_pkg::*;

  localparam int unsigned SLOT_DEPTH = 64;
  localparam int unsigned LANES = NUM_LANES;
  localparam longint ONE_TOKEN = 65536;
  localparam int unsigned BUCKETS = NUM_PORTS + NUM_ACCOUNTS;
  localparam int unsigned MAX_ORDERS = 512;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned RING = 16;
  localparam int unsigned HANDLE_SPACING = 5;
  localparam longint LONG_CAP_MAX = 64'h7FFF_FFFF;
  localparam longint SHORT_CAP_MAX = 64'h8000_0000;
  localparam int unsigned DATA_BITS = $bits(pl_slot_entry_t);
  localparam int unsigned CODE_BITS = DATA_BITS + SYNDROME_W;
  localparam int unsigned VIEW_LSB = DATA_BITS - $bits(pl_slot_view_t);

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
    KIND_REPAIR,
    KIND_ARM,
    KIND_IDLE
  } kind_e;

  // Orders as the lane's order table holds them
  typedef struct {
    bit          live;
    bit          finished;
    bit          replace_pending;
    int unsigned slot;
    int unsigned account;
    int unsigned port;
    bit          side;
    int unsigned symbol;
    longint      price;
    longint      quantity;
    longint      filled;
    longint      new_price;
    longint      new_quantity;
    longint      last_cycle;
  } order_t;

  // Slot table entry, with the bits flipped in its stored codeword and the cycle of
  // its last write
  typedef struct {
    int unsigned          account;
    int unsigned          symbol;
    longint               long_limit;
    longint               short_limit;
    longint               position;
    longint               open_buy;
    longint               open_sell;
    logic [CODE_BITS-1:0] flips;
    longint               last_write;
    bit                   diverged;
  } slot_t;

  // One operation queued by a test
  typedef struct {
    kind_e       kind;
    bit          paired;
    int          order;
    int unsigned slot;
    int unsigned account;
    int unsigned port;
    bit          side;
    int unsigned symbol;
    longint      price;
    longint      quantity;
    longint      long_limit;
    longint      short_limit;
    longint      position;
    longint      open_buy;
    longint      open_sell;
    pl_inject_t  inject;
    bit          write_commit;
    bit          other_ok;
    int          expect_pass;
  } step_t;

  // One request in flight, with what the model expects of it
  typedef struct {
    bit                   valid;
    bit                   decided;
    int unsigned          lane;
    step_t                step;
    pl_exp_op_e           op;
    longint               price_before;
    longint               qty_before;
    longint               price_after;
    longint               qty_after;
    longint               fill;
    bit                   owner_ok;
    bit                   slot_ok;
    bit                   account_ok;
    bit                   port_token;
    bit                   account_token;
    bit                   commit;
    bit                   corrected;
    bit                   uncorrectable;
    bit                   written;
    bit                   writes;
    logic [CODE_BITS-1:0] flips_seen;
    slot_t                slot_after;
  } request_t;

  // DUT connections, one element per lane
  logic                                             clk;
  logic                                             rst_n;
  pl_cfg_t                                          cfg;
  pl_cfg_t                                          cfg_next;
  logic          [       LANES-1:0]                 exp_lane_init_done;
  logic          [       LANES-1:0]                 lane_exp_valid_s3;
  pl_exp_op_e    [       LANES-1:0]                 lane_exp_op_s3;
  logic          [       LANES-1:0][    SLOT_W-1:0] lane_exp_slot_s3;
  logic          [       LANES-1:0][ ACCOUNT_W-1:0] lane_exp_account_s3;
  logic          [       LANES-1:0]                 lane_exp_side_s3;
  logic          [       LANES-1:0][  SYMBOL_W-1:0] lane_exp_symbol_s3;
  logic          [       LANES-1:0][   PRICE_W-1:0] lane_exp_held_price_before_s3;
  logic          [       LANES-1:0][     QTY_W-1:0] lane_exp_held_qty_before_s3;
  logic          [       LANES-1:0][   PRICE_W-1:0] lane_exp_held_price_after_s3;
  logic          [       LANES-1:0][     QTY_W-1:0] lane_exp_held_qty_after_s3;
  logic          [       LANES-1:0][     QTY_W-1:0] lane_exp_fill_s3;
  logic          [       LANES-1:0][          31:0] lane_exp_long_limit_s3;
  logic          [       LANES-1:0][          31:0] lane_exp_short_limit_s3;
  logic          [       LANES-1:0][          31:0] lane_exp_position_s3;
  logic          [       LANES-1:0]                 lane_exp_repair_s3;
  logic          [       LANES-1:0][     QTY_W-1:0] lane_exp_open_buy_s3;
  logic          [       LANES-1:0][     QTY_W-1:0] lane_exp_open_sell_s3;
  pl_inject_t                                       inject;
  logic          [       LANES-1:0]                 exp_lane_inject_done;
  logic          [       LANES-1:0]                 exp_lane_corrected_s6;
  logic          [       LANES-1:0]                 exp_lane_uncorrectable_s6;
  logic          [       LANES-1:0][SYNDROME_W-1:0] exp_lane_syndrome_s6;
  logic          [       LANES-1:0]                 exp_lane_owner_ok_s6;
  logic          [       LANES-1:0]                 exp_lane_slot_ok_s6;
  logic          [       LANES-1:0]                 shared_lane_account_ok_s6;
  logic          [       LANES-1:0]                 lane_consume_s6;
  logic          [       LANES-1:0][    PORT_W-1:0] lane_port_s6;
  logic          [       LANES-1:0][ ACCOUNT_W-1:0] lane_rate_account_s6;
  logic          [   NUM_PORTS-1:0]                 shared_lane_port_token;
  logic          [NUM_ACCOUNTS-1:0]                 shared_lane_account_token;
  logic          [       LANES-1:0]                 lane_commit_s7;
  pl_slot_view_t [       LANES-1:0]                 exp_lane_slot_s7;
  logic          [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] shared_reg_open_buy;
  logic          [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] shared_reg_open_sell;

  // Slot half of each lane
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    pl_exposure #(
        .LANE      (l),
        .SLOT_DEPTH(SLOT_DEPTH)
    ) u_exposure (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .exp_lane_init_done         (exp_lane_init_done[l]),
        .lane_exp_inject            (inject),
        .exp_lane_inject_done       (exp_lane_inject_done[l]),
        .lane_exp_valid_s3          (lane_exp_valid_s3[l]),
        .lane_exp_op_s3             (lane_exp_op_s3[l]),
        .lane_exp_slot_s3           (lane_exp_slot_s3[l]),
        .lane_exp_account_s3        (lane_exp_account_s3[l]),
        .lane_exp_side_s3           (lane_exp_side_s3[l]),
        .lane_exp_symbol_s3         (lane_exp_symbol_s3[l]),
        .lane_exp_held_qty_before_s3(lane_exp_held_qty_before_s3[l]),
        .lane_exp_held_qty_after_s3 (lane_exp_held_qty_after_s3[l]),
        .lane_exp_fill_s3           (lane_exp_fill_s3[l]),
        .lane_exp_long_limit_s3     (lane_exp_long_limit_s3[l]),
        .lane_exp_short_limit_s3    (lane_exp_short_limit_s3[l]),
        .lane_exp_position_s3       (lane_exp_position_s3[l]),
        .lane_exp_repair_s3         (lane_exp_repair_s3[l]),
        .lane_exp_open_buy_s3       (lane_exp_open_buy_s3[l]),
        .lane_exp_open_sell_s3      (lane_exp_open_sell_s3[l]),
        .exp_lane_owner_ok_s6       (exp_lane_owner_ok_s6[l]),
        .exp_lane_slot_ok_s6        (exp_lane_slot_ok_s6[l]),
        .exp_lane_corrected_s6      (exp_lane_corrected_s6[l]),
        .exp_lane_uncorrectable_s6  (exp_lane_uncorrectable_s6[l]),
        .exp_lane_syndrome_s6       (exp_lane_syndrome_s6[l]),
        .lane_exp_commit_s7         (lane_commit_s7[l]),
        .exp_lane_slot_s7           (exp_lane_slot_s7[l])
    );
  end

  // Account notional and rate buckets of both lanes
  pl_lane_shared u_shared (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .cfg                             (cfg),
      .lane_shared_valid_s3            (lane_exp_valid_s3),
      .lane_shared_op_s3               (lane_exp_op_s3),
      .lane_shared_account_s3          (lane_exp_account_s3),
      .lane_shared_side_s3             (lane_exp_side_s3),
      .lane_shared_held_price_before_s3(lane_exp_held_price_before_s3),
      .lane_shared_held_qty_before_s3  (lane_exp_held_qty_before_s3),
      .lane_shared_held_price_after_s3 (lane_exp_held_price_after_s3),
      .lane_shared_held_qty_after_s3   (lane_exp_held_qty_after_s3),
      .shared_lane_account_ok_s6       (shared_lane_account_ok_s6),
      .lane_shared_consume_s6          (lane_consume_s6),
      .lane_shared_port_s6             (lane_port_s6),
      .lane_shared_rate_account_s6     (lane_rate_account_s6),
      .shared_lane_port_token          (shared_lane_port_token),
      .shared_lane_account_token       (shared_lane_account_token),
      .lane_shared_commit_s7           (lane_commit_s7),
      .shared_reg_open_buy             (shared_reg_open_buy),
      .shared_reg_open_sell            (shared_reg_open_sell)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Reference model state
  order_t                       orders              [MAX_ORDERS];
  slot_t                        slots               [SLOT_DEPTH];
  logic        [          65:0] open_notional       [         2] [NUM_ACCOUNTS];
  logic        [          65:0] shown_notional      [      RING] [           2] [NUM_ACCOUNTS];
  logic        [          63:0] limit_ring          [      RING] [           2] [NUM_ACCOUNTS];
  request_t                     in_flight           [      RING] [       LANES];
  longint                       bucket_level        [   BUCKETS];
  step_t                        steps               [         $];

  // Injection register as the model sees it, the done pulses it expects, and the
  // syndromes seen for single data flips
  pl_inject_t                   model_inject;
  pl_inject_t                   consumed_inject     [      RING];
  bit                           done_expected       [      RING] [       LANES];
  logic        [SYNDROME_W-1:0] column_seen         [ CODE_BITS];
  bit                           column_known        [ CODE_BITS];
  int unsigned                  injected_writes;
  int unsigned                  corrected_reads;
  int unsigned                  uncorrectable_reads;
  int unsigned                  repairs;

  // Run controls
  longint                       cycle;
  bit                           running;
  bit                           blank_next;
  int unsigned                  rng_state;

  // Results
  int unsigned                  errors;
  int unsigned                  checks;
  int unsigned                  tests_passed;
  int unsigned                  tests_failed;
  int unsigned                  decided;
  int unsigned                  committed;
  int unsigned                  expect_misses;
  int unsigned                  paired_cycles;
  int unsigned                  rate_rejects;
  longint                       init_cycle;
  bit                           trace;
  bit                           static_limits;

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
    request.decided = 1'b0;
    request.step = step;
    request.price_before = 0;
    request.qty_before = 0;
    request.price_after = 0;
    request.qty_after = 0;
    request.fill = 0;
    request.owner_ok = 1'b0;
    request.slot_ok = 1'b0;
    request.account_ok = 1'b0;
    request.port_token = 1'b0;
    request.account_token = 1'b0;
    request.commit = 1'b0;
    request.corrected = 1'b0;
    request.uncorrectable = 1'b0;
    request.written = 1'b0;
    request.writes = 1'b0;
    request.flips_seen = '0;
    request.slot_after = '{default: 0};
    request.lane = step.slot % LANES;
    case (step.kind)
      KIND_NEW, KIND_REPLACE: request.op = EXP_CHECK;
      KIND_READ: request.op = EXP_READ;
      KIND_WRITE, KIND_REPAIR: request.op = EXP_WRITE;
      default: request.op = EXP_APPLY;
    endcase

    // A repair with a negative held quantity -1 - k writes k more than the orders hold
    // at its presentation
    if (step.kind == KIND_REPAIR && step.open_buy < 0) begin
      slot_sums(step.slot, request.step.open_buy, request.step.open_sell);
      request.step.open_buy += -1 - step.open_buy;
      request.step.open_sell += -1 - step.open_sell;
    end
    if (is_table_kind(step.kind)) return request;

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
      request.step.port = order.port;
      request.lane = order.slot % LANES;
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
      order.port = step.port;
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
    slot_t              slot;
    longint             dq;
    logic        [65:0] notional_before;
    logic        [65:0] notional_after;
    logic        [66:0] dn;
    logic        [66:0] room;
    int                 side;
    logic        [63:0] limit;
    step_t              step;
    int unsigned        flip_count;
    bit                 slot_changes;

    step = request.step;
    slot = slots[step.slot];

    // Status of the word as the operations ahead left it, and whether it came from
    // a write still in flight at the read
    flip_count = $countones(slot.flips);
    request.written = slot.last_write >= presented;
    request.flips_seen = slot.flips;
    request.corrected = step.kind != KIND_REPAIR && flip_count == 1;
    request.uncorrectable = step.kind != KIND_REPAIR && flip_count > 1;
    if (request.corrected) corrected_reads++;
    if (request.uncorrectable) uncorrectable_reads++;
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
    request.port_token = bucket_level[step.port] >= ONE_TOKEN;
    request.account_token = bucket_level[NUM_PORTS+step.account] >= ONE_TOKEN;

    // The lane commits a check only when every resource passes and the slot word is
    // good. A record still commits, and a refused slot write may or may not.
    case (request.op)
      EXP_CHECK:
      request.commit = request.owner_ok && request.slot_ok && request.account_ok &&
          request.port_token && request.account_token && step.other_ok &&
          !request.uncorrectable;
      EXP_APPLY: request.commit = step.other_ok;
      EXP_WRITE: request.commit = !request.uncorrectable || step.write_commit;
      default: request.commit = 1'b0;
    endcase
    slot_changes = request.commit && !request.uncorrectable;

    // Apply the commit to the slot and account; an uncorrectable slot word stays as it is
    if (request.commit && (request.op == EXP_CHECK || request.op == EXP_APPLY)) begin
      if (!slot_changes) begin
        slot.diverged = 1'b1;
      end else if (!step.side) begin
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
    end else if (slot_changes && request.op == EXP_WRITE) begin
      slot.account = step.account;
      slot.symbol = step.symbol;
      slot.long_limit = step.long_limit;
      slot.short_limit = step.short_limit;
      slot.position = signed32(step.position);
      if (step.kind == KIND_REPAIR) begin
        longint buy;
        longint sell;
        slot_sums(step.slot, buy, sell);
        slot.open_buy  = step.open_buy;
        slot.open_sell = step.open_sell;
        slot.diverged  = slot.open_buy != buy || slot.open_sell != sell;
        repairs++;
      end
    end

    // Write the word whole when a commit changes it or it was corrected, taking the
    // injected flips. A commit that moves neither position nor held quantity leaves it.
    request.writes = (slot_changes && (request.op == EXP_WRITE ||
        ((request.op == EXP_CHECK || request.op == EXP_APPLY) && (dq != 0 || request.fill != 0)))) ||
        request.corrected;
    if (request.writes) begin
      slot.flips = '0;
      slot.last_write = presented + 4;
      if (model_inject.armed && model_inject.table_id == MEM_SLOT &&
          model_inject.lane == 1'(request.lane) &&
          model_inject.index == MEM_INDEX_W'(step.slot / LANES)) begin
        for (int k = 0; k < 2; k++)
        if (model_inject.enable[k]) slot.flips[model_inject.position[k]] ^= 1'b1;
        consumed_inject[int'((presented+4)%RING)] = model_inject;
        model_inject.armed = 1'b0;
        done_expected[int'((presented+4)%RING)][request.lane] = 1'b1;
        injected_writes++;
        if (trace)
          $display(
              "trace %0d: injection into slot %0d, %0d bits",
              cycle,
              step.slot,
              $countones(
                  slot.flips
              )
          );
      end
    end
    slots[step.slot]   = slot;
    request.slot_after = slot;
    decided++;
  endfunction

  // Held quantities of a slot's live orders
  function automatic void slot_sums(int unsigned slot, output longint buy, output longint sell);
    buy  = 0;
    sell = 0;
    for (int o = 0; o < MAX_ORDERS; o++) begin
      if (!orders[o].live || orders[o].slot != slot) continue;
      if (orders[o].side) sell += held_qty(orders[o]);
      else buy += held_qty(orders[o]);
    end
  endfunction

  // Table requests: reads, writes and repairs
  function automatic bit is_table_kind(kind_e kind);
    return kind == KIND_READ || kind == KIND_WRITE || kind == KIND_REPAIR;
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

  // Slot view as the desk sees it
  function automatic pl_slot_view_t to_view(slot_t slot);
    pl_slot_view_t view;
    view.long_limit = 32'(slot.long_limit);
    view.short_limit = 32'(slot.short_limit);
    view.position = 32'(slot.position);
    view.open_buy = 32'(slot.open_buy);
    view.open_sell = 32'(slot.open_sell);
    view.account = ACCOUNT_W'(slot.account);
    view.symbol = SYMBOL_W'(slot.symbol);
    return view;
  endfunction

  // Compare a table request's slot view: an uncorrectable word read from the RAM shows its
  // raw data bits, one taken from a write in flight the bits as written
  function automatic void compare_table_view(pl_slot_view_t seen, request_t request, string what);
    pl_slot_view_t expected;
    expected = to_view(request.slot_after);
    if (request.uncorrectable && !request.written) begin
      expected = expected ^ request.flips_seen[DATA_BITS-1:VIEW_LSB];
    end
    expect_true(seen == expected, $sformatf("%s: slot view %h, model %h", what, seen, expected));
  endfunction

  // Syndrome of a flip mask where the model can tell it: check bits are the unit columns,
  // and a data bit's column is taken from its first single flip
  function automatic void check_syndrome(logic [SYNDROME_W-1:0] seen, request_t request,
                                         string what);
    logic [ CODE_BITS-1:0] flips;
    logic [SYNDROME_W-1:0] expected;
    bit                    known;
    flips = request.flips_seen;
    if (request.step.kind == KIND_REPAIR || (!request.corrected && !request.uncorrectable) ||
        request.written) begin
      expect_true(seen == '0, $sformatf("%s: syndrome %h, model 0", what, seen));
      return;
    end
    expected = '0;
    known = 1'b1;
    for (int b = 0; b < int'(CODE_BITS); b++) begin
      if (!flips[b]) continue;
      if (b >= int'(DATA_BITS)) expected[b-DATA_BITS] ^= 1'b1;
      else if (column_known[b]) expected ^= column_seen[b];
      else known = 1'b0;
    end
    if (known) begin
      expect_true(seen == expected, $sformatf("%s: syndrome %h, model %h", what, seen, expected));
    end else if (request.corrected) begin
      int b;
      b = 0;
      while (!flips[b]) b++;
      expect_true($countones(seen) >= 3 && ^seen, $sformatf(
                  "%s: syndrome %h of data bit %0d is no data column", what, seen, b));
      for (int other = 0; other < int'(DATA_BITS); other++)
      expect_true(!column_known[other] || column_seen[other] != seen, $sformatf(
                  "%s: data bits %0d and %0d share syndrome %h", what, b, other, seen));
      column_seen[b]  = seen;
      column_known[b] = 1'b1;
    end else begin
      expect_true(seen != '0 && !(^seen), $sformatf(
                  "%s: syndrome %h of a double flip is not of even weight", what, seen));
    end
  endfunction

  // Describe a request for messages
  function automatic string describe(request_t request, longint presented);
    return $sformatf(
        "%s presented in cycle %0d in lane %0d (order %0d slot %0d account %0d port %0d %s)",
        request.step.kind.name(),
        presented,
        request.lane,
        request.step.order,
        request.step.slot,
        request.step.account,
        request.step.port,
        request.step.side ? "sell" : "buy"
    );
  endfunction

  // Bucket settings, ports first
  function automatic longint bucket_rate(int unsigned bucket);
    return (bucket < NUM_PORTS) ? longint'(cfg.port_rate[bucket]) :
        longint'(cfg.account_rate[bucket-NUM_PORTS]);
  endfunction

  function automatic longint bucket_cap(int unsigned bucket);
    return ONE_TOKEN * ((bucket < NUM_PORTS) ? longint'(cfg.port_depth[bucket]) :
        longint'(cfg.account_depth[bucket-NUM_PORTS]));
  endfunction

  // Compare the tokens the DUT shows this cycle, then refill and take as the DUT does
  function automatic void step_buckets();
    for (int unsigned b = 0; b < BUCKETS; b++) begin
      bit shown;
      bit taken;
      shown = (b < NUM_PORTS) ? shared_lane_port_token[b] : shared_lane_account_token[b-NUM_PORTS];
      expect_true(shown == (bucket_level[b] >= ONE_TOKEN), $sformatf(
                  "%s bucket %0d token %0b, model level %0d",
                  (b < NUM_PORTS) ? "port" : "account",
                  (b < NUM_PORTS) ? b : b - NUM_PORTS,
                  shown,
                  bucket_level[b]
                  ));
      taken = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (lane_consume_s6[l] && ((b < NUM_PORTS) ? lane_port_s6[l] == PORT_W'(b) :
                                   lane_rate_account_s6[l] == ACCOUNT_W'(b - NUM_PORTS)))
          taken = 1'b1;
      end
      bucket_level[b] = min64(bucket_level[b] + bucket_rate(b), bucket_cap(b)) -
          (taken ? ONE_TOKEN : 0);
    end
  endfunction

  // Compare the S6 outputs of a request with the model's decision, and commit it in S7
  function automatic void check_decision(request_t request, longint presented);
    int unsigned l;
    l = request.lane;

    // Status of the copy the request uses
    expect_true(
        exp_lane_corrected_s6[l] == request.corrected &&
                    exp_lane_uncorrectable_s6[l] == request.uncorrectable,
        $sformatf(
        "%s: corrected %0b uncorrectable %0b, model %0b %0b",
        describe(
            request, presented
        ),
        exp_lane_corrected_s6[l],
        exp_lane_uncorrectable_s6[l],
        request.corrected,
        request.uncorrectable
        ));
    check_syndrome(exp_lane_syndrome_s6[l], request, describe(request, presented));
    if (request.op != EXP_CHECK) return;

    // Owner and slot results of an uncorrectable word are free
    if (!request.uncorrectable) begin
      expect_true(exp_lane_owner_ok_s6[l] == request.owner_ok, $sformatf(
                  "%s: owner ok %0b, model %0b",
                  describe(
                      request, presented
                  ),
                  exp_lane_owner_ok_s6[l],
                  request.owner_ok
                  ));
      expect_true(exp_lane_slot_ok_s6[l] == request.slot_ok, $sformatf(
                  "%s: slot ok %0b, model %0b",
                  describe(
                      request, presented
                  ),
                  exp_lane_slot_ok_s6[l],
                  request.slot_ok
                  ));
    end
    if (shared_lane_account_ok_s6[l] != request.account_ok && errors < MAX_ERRORS) begin
      int unsigned a;
      int unsigned d;
      a = request.step.account;
      d = request.step.side ? 1 : 0;
      $display("  open %0d, before %0d x %0d, after %0d x %0d", open_notional[d][a],
               request.price_before, request.qty_before, request.price_after, request.qty_after);
    end
    expect_true(shared_lane_account_ok_s6[l] == request.account_ok, $sformatf(
                "%s: account ok %0b, model %0b",
                describe(
                    request, presented
                ),
                shared_lane_account_ok_s6[l],
                request.account_ok
                ));
    if (request.step.expect_pass >= 0 && !request.uncorrectable) begin
      bit passed;
      passed = request.owner_ok && request.slot_ok && request.account_ok && request.port_token &&
          request.account_token;
      if (passed != (request.step.expect_pass == 1)) expect_misses++;
      expect_true(passed == (request.step.expect_pass == 1), $sformatf(
                  "%s: checks %s (tokens %0b/%0b), the test expects %s",
                  describe(
                      request, presented
                  ),
                  passed ? "pass" : "fail",
                  request.port_token,
                  request.account_token,
                  (request.step.expect_pass == 1) ? "a pass" : "a fail"
                  ));
    end
  endfunction

  // Drive one request into its lane
  task automatic present(request_t request);
    int unsigned l;
    l = request.lane;
    lane_exp_valid_s3[l] <= 1'b1;
    lane_exp_op_s3[l] <= request.op;
    lane_exp_slot_s3[l] <= SLOT_W'(request.step.slot);
    lane_exp_account_s3[l] <= ACCOUNT_W'(request.step.account);
    lane_exp_side_s3[l] <= request.step.side;
    lane_exp_symbol_s3[l] <= SYMBOL_W'(request.step.symbol);
    lane_exp_held_price_before_s3[l] <= PRICE_W'(request.price_before);
    lane_exp_held_qty_before_s3[l] <= QTY_W'(request.qty_before);
    lane_exp_held_price_after_s3[l] <= PRICE_W'(request.price_after);
    lane_exp_held_qty_after_s3[l] <= QTY_W'(request.qty_after);
    lane_exp_fill_s3[l] <= QTY_W'(request.fill);
    lane_exp_long_limit_s3[l] <= 32'(request.step.long_limit);
    lane_exp_short_limit_s3[l] <= 32'(request.step.short_limit);
    lane_exp_position_s3[l] <= 32'(request.step.position);
    lane_exp_repair_s3[l] <= request.step.kind == KIND_REPAIR;
    lane_exp_open_buy_s3[l] <= QTY_W'(request.step.open_buy);
    lane_exp_open_sell_s3[l] <= QTY_W'(request.step.open_sell);
  endtask

  // Idle lanes carry random values, which the DUT must ignore
  task automatic present_idle(int unsigned l);
    lane_exp_valid_s3[l] <= 1'b0;
    lane_exp_op_s3[l] <= pl_exp_op_e'(rand_below(4));
    lane_exp_slot_s3[l] <= SLOT_W'(rand32());
    lane_exp_account_s3[l] <= ACCOUNT_W'(rand32());
    lane_exp_held_qty_after_s3[l] <= QTY_W'(rand32());
    lane_exp_held_price_after_s3[l] <= PRICE_W'(rand32());
    lane_exp_fill_s3[l] <= QTY_W'(rand32());
    lane_exp_repair_s3[l] <= 1'(rand32());
    lane_exp_open_buy_s3[l] <= QTY_W'(rand32());
    lane_exp_open_sell_s3[l] <= QTY_W'(rand32());
  endtask

  // Two requests of one cycle must meet the pairing rule
  function automatic void check_pair(request_t first, request_t second);
    expect_true(first.lane != second.lane, $sformatf(
                "test error: %s paired in its own lane", describe(second, cycle + 1)));
    expect_true(
        first.op != EXP_READ && first.op != EXP_WRITE && second.op != EXP_READ &&
                    second.op != EXP_WRITE,
        $sformatf("test error: %s paired with a table request", describe(second, cycle + 1)));
    expect_true(
        first.step.account != second.step.account, $sformatf(
        "test error: %s paired on the account of the other lane", describe(second, cycle + 1)));
    expect_true(
        first.op != EXP_CHECK || second.op != EXP_CHECK || first.step.port != second.step.port,
        $sformatf("test error: %s paired on the port of the other lane", describe(second, cycle + 1)
        ));
  endfunction

  // One clock of the driver, model and checks
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BUCKETS; b++) bucket_level[b] = 0;
    end else begin
      step_buckets();
    end

    if (running) begin
      int unsigned slot_index;
      bit          arm_now;
      bit          done_now;
      bit          done_next;

      // Check the injection done pulses of this cycle
      done_now  = 1'b0;
      done_next = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        expect_true(exp_lane_inject_done[l] == done_expected[int'(cycle%RING)][l], $sformatf(
                    "lane %0d injection done %0b, model %0b",
                    l,
                    exp_lane_inject_done[l],
                    done_expected[int'(cycle%RING)][l]
                    ));
        done_now = done_now || done_expected[int'(cycle%RING)][l];
        done_next = done_next || done_expected[int'((cycle+1)%RING)][l];
        done_expected[int'(cycle%RING)][l] = 1'b0;
      end

      // Write the injection register ahead of this cycle's decisions, which are the first
      // whose writes it can reach. The register disarms at the end of a done cycle, so a
      // value written in that cycle is lost, and one written in the cycle before reaches
      // the writes of this cycle's decisions alone. Written again with the value that
      // takes the flips in the next cycle, it reaches none.
      arm_now = !blank_next && steps.size() != 0 && steps[0].kind == KIND_ARM;
      if (arm_now) begin
        step_t step;
        bit    lost;
        step = steps.pop_front();
        inject <= step.inject;
        lost = done_now || (done_next && step.inject.armed && step.inject[$bits(pl_inject_t)-2:0] ==
                            consumed_inject[int'((cycle+1)%RING)][$bits(pl_inject_t)-2:0]);
        if (!lost) model_inject = step.inject;
        if (trace)
          $display(
              "trace %0d: injection register %s%s",
              cycle,
              step.inject.armed ? "armed" : "disarmed",
              lost ? ", lost to a done" : ""
          );
      end
      if (done_now) model_inject.armed = 1'b0;
      if (|exp_lane_inject_done) inject.armed <= 1'b0;

      // Record the limits the DUT samples in this cycle
      for (int a = 0; a < NUM_ACCOUNTS; a++) begin
        limit_ring[int'(cycle%RING)][0][a] = cfg.account_buy_limit[a];
        limit_ring[int'(cycle%RING)][1][a] = cfg.account_sell_limit[a];
      end

      // Decide the requests presented two cycles ago, which reach S6 in the next cycle,
      // so that the token take is driven in their decision cycle
      slot_index = int'((cycle + RING - 2) % RING);
      lane_consume_s6 <= '0;
      for (int l = 0; l < LANES; l++) begin
        if (in_flight[slot_index][l].valid) begin
          request_t request;
          request = in_flight[slot_index][l];
          decide(request, cycle - 2);
          request.decided = 1'b1;
          if (request.op == EXP_CHECK && request.owner_ok && request.slot_ok &&
              request.account_ok && request.step.other_ok && !request.uncorrectable &&
              !request.commit)
            rate_rejects++;
          in_flight[slot_index][l] = request;
          lane_consume_s6[l] <= request.commit && request.op == EXP_CHECK;
          lane_port_s6[l] <= PORT_W'(request.step.port);
          lane_rate_account_s6[l] <= ACCOUNT_W'(request.step.account);
          if (trace)
            $display(
                "trace %0d: decided %s commit %0b",
                cycle,
                describe(
                    request, cycle - 2
                ),
                request.commit
            );
        end else begin
          lane_port_s6[l] <= PORT_W'(rand32());
          lane_rate_account_s6[l] <= ACCOUNT_W'(rand32());
        end
      end

      // Outputs of the requests presented three cycles ago, now in S6
      slot_index = int'((cycle + RING - 3) % RING);
      for (int l = 0; l < LANES; l++) begin
        if (in_flight[slot_index][l].valid) begin
          check_decision(in_flight[slot_index][l], cycle - 3);
          lane_commit_s7[l] <= in_flight[slot_index][l].commit;
        end else begin
          expect_true(
              !exp_lane_corrected_s6[l] && !exp_lane_uncorrectable_s6[l] &&
                          exp_lane_syndrome_s6[l] == '0,
              $sformatf("lane %0d: memory status without a request", l));
          lane_commit_s7[l] <= 1'b0;
        end
      end

      // Slot entries of the requests presented four cycles ago
      slot_index = int'((cycle + RING - 4) % RING);
      for (int l = 0; l < LANES; l++) begin
        if (in_flight[slot_index][l].valid) begin
          if (in_flight[slot_index][l].op != EXP_APPLY && in_flight[slot_index][l].op != EXP_CHECK)
            compare_table_view(exp_lane_slot_s7[l], in_flight[slot_index][l], describe(
                               in_flight[slot_index][l], cycle - 4));
          in_flight[slot_index][l].valid = 1'b0;
        end
      end

      // Open notional shows commits decided up to three cycles ago
      for (int a = 0; a < NUM_ACCOUNTS; a++) begin
        logic [65:0] buy;
        logic [65:0] sell;
        buy  = shown_notional[int'((cycle+RING-3)%RING)][0][a];
        sell = shown_notional[int'((cycle+RING-3)%RING)][1][a];
        expect_true(shared_reg_open_buy[a] == buy[63:0] && shared_reg_open_sell[a] == sell[63:0],
                    $sformatf(
                    "account %0d open notional %0d/%0d, model %0d/%0d",
                    a,
                    shared_reg_open_buy[a],
                    shared_reg_open_sell[a],
                    buy,
                    sell
                    ));
      end
      for (int side = 0; side < 2; side++)
      for (int a = 0; a < NUM_ACCOUNTS; a++)
      shown_notional[int'(cycle%RING)][side][a] = open_notional[side][a];

      // Next requests: one, or two in different lanes
      for (int l = 0; l < LANES; l++) in_flight[int'((cycle+1)%RING)][l].valid = 1'b0;
      if (arm_now) begin
        for (int l = 0; l < LANES; l++) present_idle(l);
      end else if (!blank_next && steps.size() != 0 && steps[0].kind == KIND_IDLE) begin
        void'(steps.pop_front());
        for (int l = 0; l < LANES; l++) present_idle(l);
      end else if (!blank_next && steps.size() != 0 && steps[0].kind == KIND_SET_LIMITS) begin
        step_t step;
        step = steps.pop_front();
        cfg_next.account_buy_limit[step.account] = step.long_limit;
        cfg_next.account_sell_limit[step.account] = step.short_limit;
        for (int l = 0; l < LANES; l++) present_idle(l);
      end else if (!blank_next && steps.size() != 0) begin
        request_t request;
        request_t second;
        bit       pair;
        pair = steps[0].paired && steps.size() > 1;
        request = make_request(steps.pop_front());
        if (pair) begin
          second = make_request(steps.pop_front());
          check_pair(request, second);
          paired_cycles++;
        end
        for (int l = 0; l < LANES; l++) present_idle(l);
        in_flight[int'((cycle+1)%RING)][request.lane] = request;
        present(request);
        if (!is_table_kind(request.step.kind)) orders[request.step.order].last_cycle = cycle + 1;
        if (pair) begin
          in_flight[int'((cycle+1)%RING)][second.lane] = second;
          present(second);
          orders[second.step.order].last_cycle = cycle + 1;
        end
        blank_next = request.op == EXP_WRITE;
      end else begin
        blank_next = 1'b0;
        for (int l = 0; l < LANES; l++) present_idle(l);
      end
      cycle++;
    end else begin
      lane_exp_valid_s3 <= '0;
      lane_commit_s7    <= '0;
      lane_consume_s6   <= '0;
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
    for (int s = 0; s < SLOT_DEPTH; s++) begin
      slots[s] = '{default: 0};
      slots[s].last_write = -100;
    end
    for (int side = 0; side < 2; side++)
      for (int a = 0; a < NUM_ACCOUNTS; a++) begin
        open_notional[side][a] = '0;
        for (int r = 0; r < RING; r++) shown_notional[r][side][a] = '0;
      end
    for (int r = 0; r < RING; r++) for (int l = 0; l < LANES; l++) in_flight[r][l].valid = 1'b0;
    steps.delete();
    blank_next = 1'b0;
    inject <= '0;
    model_inject = '0;
    for (int r = 0; r < RING; r++) for (int l = 0; l < LANES; l++) done_expected[r][l] = 1'b0;
    open_buckets();
    repeat (4) @(posedge clk);

    // Release between edges and count the cycles until initialization is done
    @(negedge clk);
    rst_n <= 1'b1;
    init_cycle = 0;
    @(negedge clk);
    while (!(&exp_lane_init_done) && init_cycle < 4 * SLOT_DEPTH) begin
      @(negedge clk);
      init_cycle++;
    end
    expect_true(
        &exp_lane_init_done && init_cycle >= SLOT_DEPTH / LANES - 1 &&
                    init_cycle <= SLOT_DEPTH / LANES + 2,
        $sformatf(
        "initialization done after %0d cycles, each lane holds %0d slots",
        init_cycle,
        SLOT_DEPTH / LANES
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

  // Bucket settings in whole tokens and 1/65,536 token per cycle
  task automatic set_port_bucket(int unsigned port, longint rate, longint depth);
    cfg_next.port_rate[port]  = RATE_W'(rate);
    cfg_next.port_depth[port] = DEPTH_W'(depth);
  endtask

  task automatic set_account_bucket(int unsigned account, longint rate, longint depth);
    cfg_next.account_rate[account]  = RATE_W'(rate);
    cfg_next.account_depth[account] = DEPTH_W'(depth);
  endtask

  // One token a cycle and four in hand, so a bucket never runs dry unless a test says so
  task automatic open_buckets();
    for (int p = 0; p < NUM_PORTS; p++) set_port_bucket(p, ONE_TOKEN, 4);
    for (int a = 0; a < NUM_ACCOUNTS; a++) set_account_bucket(a, ONE_TOKEN, 4);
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
    step.paired = 1'b0;
    step.order = 0;
    step.slot = 0;
    step.account = 0;
    step.port = 0;
    step.side = 1'b0;
    step.symbol = 0;
    step.price = 0;
    step.quantity = 0;
    step.long_limit = 0;
    step.short_limit = 0;
    step.position = 0;
    step.open_buy = 0;
    step.open_sell = 0;
    step.inject = '0;
    step.write_commit = 1'b0;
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

  // A repair writes every field, the held quantities included
  function automatic void queue_repair(int unsigned slot, int unsigned account, int unsigned symbol,
                                       longint long_limit, longint short_limit, longint position,
                                       longint open_buy, longint open_sell);
    queue_write(slot, account, symbol, long_limit, short_limit, position);
    steps[$].kind = KIND_REPAIR;
    steps[$].open_buy = open_buy;
    steps[$].open_sell = open_sell;
  endfunction

  // Injection register writes: any value, or an arming on a slot with one or two codeword
  // positions (a negative position is not enabled)
  function automatic void queue_inject(pl_inject_t value);
    step_t step;
    step = blank_step();
    step.kind = KIND_ARM;
    step.inject = value;
    steps.push_back(step);
  endfunction

  function automatic pl_inject_t slot_injection(int unsigned slot, int first, int second);
    pl_inject_t value;
    value = '0;
    value.armed = 1'b1;
    value.table_id = MEM_SLOT;
    value.lane = 1'(slot % LANES);
    value.index = MEM_INDEX_W'(slot / LANES);
    value.enable = {second >= 0, first >= 0};
    value.position[0] = CODE_POS_W'((first >= 0) ? first : 0);
    value.position[1] = CODE_POS_W'((second >= 0) ? second : 0);
    return value;
  endfunction

  function automatic void queue_arm(int unsigned slot, int first, int second);
    queue_inject(slot_injection(slot, first, second));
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

  // An order on a given port
  function automatic void queue_order(int order, int unsigned slot, int unsigned account,
                                      int unsigned port, bit side, int unsigned symbol,
                                      longint price, longint quantity, int expect_pass);
    queue_new(order, slot, account, side, symbol, price, quantity, 1'b1, expect_pass);
    steps[$].port = port;
  endfunction

  // Issue the last queued step in one cycle with the next one, in the other lane
  function automatic void pair_next();
    steps[$].paired = 1'b1;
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

  `include "pl_exposure_ecc_tests.svh"
  `include "pl_exposure_tests.svh"

endmodule
