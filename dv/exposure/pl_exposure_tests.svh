// Exposure unit tests

// Ways the first request of a pair fails, in the order the tests walk them
localparam int unsigned REASONS = 7;
localparam int unsigned REASON_PORT_RATE = 0;
localparam int unsigned REASON_ACCOUNT_RATE = 1;
localparam int unsigned REASON_QUOTA = 2;
localparam int unsigned REASON_TABLE_FULL = 3;
localparam int unsigned REASON_SLOT_LIMIT = 4;
localparam int unsigned REASON_ACCOUNT_LIMIT = 5;
localparam int unsigned REASON_SLOT_OWNER = 6;
localparam int unsigned REASON_NONE = 7;

function automatic string reason_name(int unsigned reason);
  case (reason)
    REASON_PORT_RATE: return "port rate";
    REASON_ACCOUNT_RATE: return "account rate";
    REASON_QUOTA: return "quota";
    REASON_TABLE_FULL: return "table full";
    REASON_SLOT_LIMIT: return "slot limit";
    REASON_ACCOUNT_LIMIT: return "account limit";
    REASON_SLOT_OWNER: return "slot owner";
    default: return "none";
  endcase
endfunction

// Check the model's own bookkeeping: open values equal the sums of held values
function automatic void check_model_sums();
  longint        slot_buy [SLOT_DEPTH];
  longint        slot_sell[SLOT_DEPTH];
  logic   [65:0] notional [         2] [NUM_ACCOUNTS];
  for (int s = 0; s < SLOT_DEPTH; s++) begin
    slot_buy[s]  = 0;
    slot_sell[s] = 0;
  end
  for (int side = 0; side < 2; side++)
  for (int a = 0; a < NUM_ACCOUNTS; a++) notional[side][a] = '0;
  for (int o = 0; o < MAX_ORDERS; o++) begin
    if (!orders[o].live) continue;
    if (orders[o].side) slot_sell[orders[o].slot] += held_qty(orders[o]);
    else slot_buy[orders[o].slot] += held_qty(orders[o]);
    notional[orders[o].side][orders[o].account] += 66'(held_price(
        orders[o]
    )) * 66'(held_qty(
        orders[o]
    ));
  end
  // A slot left alone by a record on an uncorrectable word no longer adds up
  for (int s = 0; s < SLOT_DEPTH; s++)
  if (!slots[s].diverged)
    expect_true(slot_buy[s] == slots[s].open_buy && slot_sell[s] == slots[s].open_sell, $sformatf(
                "model slot %0d open %0d/%0d, orders hold %0d/%0d",
                s,
                slots[s].open_buy,
                slots[s].open_sell,
                slot_buy[s],
                slot_sell[s]
                ));
  for (int side = 0; side < 2; side++)
  for (int a = 0; a < NUM_ACCOUNTS; a++)
  expect_true(notional[side][a] == open_notional[side][a], $sformatf(
              "model account %0d side %0d notional %0d, orders hold %0d",
              a,
              side,
              open_notional[side][a],
              notional[side][a]
              ));
endfunction

// Slots read as zero after initialization, and a write reads back
task automatic test_reads();
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display("test reads: every slot after initialization, then writes read back");
  reset_all();
  for (int s = 0; s < SLOT_DEPTH; s++) queue_read(s);
  queue_write(3, 31, 4095, 64'hFFFF_FFFF, 64'hFFFF_FFFF, -5);
  queue_read(3);
  queue_write(4, 0, 0, 0, 0, 64'h7FFF_FFFF);
  queue_read(4);
  queue_read(3);
  queue_write(3, 7, 9, 100, 200, -64'sd2147483648);
  queue_write(5, 8, 10, 1, 2, 3);
  queue_read(5);
  queue_read(3);
  wait_drained();
  finish_test("reads", errors_at_start);
endtask

// Pairs and runs on one slot in adjacent cycles, the first rejected for each reason in turn
task automatic test_slot_forwarding();
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display("test slot forwarding: adjacent requests on one slot, first rejected by each reason");
  reset_all();
  for (int side = 0; side < 2; side++) begin
    for (int reason = 0; reason <= REASONS; reason++) begin
      int unsigned slot;
      int unsigned account;
      int unsigned symbol;
      int base;
      slot = 2 + side * 10 + reason;
      account = 1 + reason;
      symbol = 100 + reason;
      base = 20 * (side * 10 + reason);

      // Headroom of 100 on the order's side, with the position working against it
      queue_write(slot, account, symbol, 120, 120, side ? -20 : 20);
      set_account_limits(account, 1000000, 1000000);
      set_account_limits(account + 16, 64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF);

      // First request: rejected for the reason, or committed when there is none
      case (reason)
        REASON_SLOT_LIMIT: queue_new(base, slot, account, side, symbol, 10, 101, 1'b1, 0);
        REASON_ACCOUNT_LIMIT: queue_new(base, slot, account, side, symbol, 20000, 70, 1'b1, 0);
        REASON_SLOT_OWNER: queue_new(base, slot, account + 16, side, symbol, 10, 70, 1'b1, 0);
        REASON_NONE: queue_new(base, slot, account, side, symbol, 10, 70, 1'b1, 1);
        default: queue_new(base, slot, account, side, symbol, 10, 70, 1'b0, 1);
      endcase

      // The rest see the first only if it committed
      if (reason == REASON_NONE) begin
        queue_new(base + 1, slot, account, side, symbol, 10, 31, 1'b1, 0);
        queue_new(base + 2, slot, account, side, symbol, 10, 30, 1'b1, 1);
        queue_new(base + 3, slot, account, side, symbol, 10, 1, 1'b1, 0);
      end else begin
        queue_new(base + 1, slot, account, side, symbol, 10, 40, 1'b1, 1);
        queue_new(base + 2, slot, account, side, symbol, 10, 61, 1'b1, 0);
        queue_new(base + 3, slot, account, side, symbol, 10, 60, 1'b1, 1);
        queue_new(base + 4, slot, account, side, symbol, 10, 1, 1'b1, 0);
      end
      wait_drained();
      $display("  %s side, first rejected by %s: %0d errors so far", side ? "sell" : "buy",
               reason_name(reason), errors);
    end
  end

  // A run that alternates committed and rejected requests
  $display("test slot forwarding: a run alternating commits and rejects");
  queue_write(30, 3, 33, 1000, 1000, 0);
  for (int k = 0; k < 24; k++) queue_new(400 + k, 30, 3, k % 3 == 2, 33, 5, 40 + k, k % 2 == 0, -1);
  wait_drained();
  check_model_sums();
  finish_test("slot_forwarding", errors_at_start);
endtask

// The same on one account across slots, through the notional
task automatic test_account_forwarding();
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display(
      "test account forwarding: adjacent requests on one account, first rejected by each reason");
  reset_all();
  for (int side = 0; side < 2; side++) begin
    for (int reason = 0; reason <= REASONS; reason++) begin
      int unsigned account;
      int unsigned first_slot;
      int base;
      account = 1 + side * 10 + reason;
      first_slot = 4 * (side * 8 + reason) % SLOT_DEPTH;
      base = 20 * (side * 10 + reason);
      set_account_limits(account, 1000000, 1000000);

      // Four slots of the account, the first with a small limit
      for (int k = 0; k < 4; k++)
      queue_write((first_slot + k) % SLOT_DEPTH, account, 50 + k, (k == 0) ? 50 : 100000,
                  (k == 0) ? 50 : 100000, 0);

      case (reason)
        REASON_SLOT_LIMIT: queue_new(base, first_slot, account, side, 50, 6000, 100, 1'b1, 0);
        REASON_ACCOUNT_LIMIT:
        queue_new(base, (first_slot + 1) % SLOT_DEPTH, account, side, 51, 20000, 51, 1'b1, 0);
        REASON_SLOT_OWNER:
        queue_new(base, (first_slot + 1) % SLOT_DEPTH, account, side, 99, 6000, 50, 1'b1, 0);
        REASON_NONE:
        queue_new(base, (first_slot + 1) % SLOT_DEPTH, account, side, 51, 12000, 50, 1'b1, 1);
        default:
        queue_new(base, (first_slot + 1) % SLOT_DEPTH, account, side, 51, 12000, 50, 1'b0, 1);
      endcase
      if (reason == REASON_NONE) begin
        queue_new(base + 1, (first_slot + 2) % SLOT_DEPTH, account, side, 52, 4001, 100, 1'b1, 0);
        queue_new(base + 2, (first_slot + 3) % SLOT_DEPTH, account, side, 53, 4000, 100, 1'b1, 1);
        queue_new(base + 3, (first_slot + 2) % SLOT_DEPTH, account, side, 52, 1, 1, 1'b1, 0);
      end else begin
        queue_new(base + 1, (first_slot + 2) % SLOT_DEPTH, account, side, 52, 5000, 100, 1'b1, 1);
        queue_new(base + 2, (first_slot + 3) % SLOT_DEPTH, account, side, 53, 5001, 100, 1'b1, 0);
        queue_new(base + 3, (first_slot + 3) % SLOT_DEPTH, account, side, 53, 5000, 100, 1'b1, 1);
        queue_new(base + 4, (first_slot + 2) % SLOT_DEPTH, account, side, 52, 1, 1, 1'b1, 0);
      end
      wait_drained();
      $display("  %s side, first rejected by %s: %0d errors so far", side ? "sell" : "buy",
               reason_name(reason), errors);
    end
  end
  check_model_sums();
  finish_test("account_forwarding", errors_at_start);
endtask

// Limits exactly met and exceeded by one, at small values and at the caps
task automatic test_limits();
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display("test limits: slot long and short limits met and exceeded by one");
  reset_all();
  set_account_limits(1, 64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF);

  // Long and short limits with positions on both sides of zero
  queue_write(1, 1, 1, 500, 300, -200);
  queue_new(1, 1, 1, 0, 1, 7, 700, 1'b1, 1);
  queue_new(2, 1, 1, 0, 1, 7, 1, 1'b1, 0);
  queue_new(3, 1, 1, 1, 1, 7, 101, 1'b1, 0);
  queue_new(4, 1, 1, 1, 1, 7, 100, 1'b1, 1);
  queue_new(5, 1, 1, 1, 1, 7, 1, 1'b1, 0);
  queue_write(2, 1, 2, 100, 100, 60);
  queue_new(6, 2, 1, 0, 2, 7, 41, 1'b1, 0);
  queue_new(7, 2, 1, 0, 2, 7, 40, 1'b1, 1);
  queue_new(8, 2, 1, 1, 2, 7, 160, 1'b1, 1);
  queue_new(9, 2, 1, 1, 2, 7, 1, 1'b1, 0);

  // Caps: the long limit saturates at 2^31 - 1 and the short limit at 2^31
  queue_write(3, 1, 3, 64'hFFFF_FFFF, 64'hFFFF_FFFF, 0);
  queue_new(10, 3, 1, 0, 3, 1, 64'h8000_0000, 1'b1, 0);
  queue_new(11, 3, 1, 0, 3, 1, 64'h7FFF_FFFF, 1'b1, 1);
  queue_new(12, 3, 1, 0, 3, 1, 1, 1'b1, 0);
  queue_new(13, 3, 1, 1, 3, 1, 64'h8000_0001, 1'b1, 0);
  queue_new(14, 3, 1, 1, 3, 1, 64'h8000_0000, 1'b1, 1);
  queue_new(15, 3, 1, 1, 3, 1, 1, 1'b1, 0);
  queue_write(4, 1, 4, 0, 0, 0);
  queue_new(16, 4, 1, 0, 4, 1, 1, 1'b1, 0);
  queue_new(17, 4, 1, 1, 4, 1, 1, 1'b1, 0);
  queue_read(3);
  wait_drained();

  $display("test limits: account buy and sell notional met and exceeded by one");
  set_account_limits(2, 1000000, 250000);
  queue_write(5, 2, 5, 100000, 100000, 0);
  queue_new(20, 5, 2, 0, 5, 333, 3000, 1'b1, 1);
  queue_new(21, 5, 2, 0, 5, 1, 1001, 1'b1, 0);
  queue_new(22, 5, 2, 0, 5, 1, 1000, 1'b1, 1);
  queue_new(23, 5, 2, 0, 5, 1, 1, 1'b1, 0);
  queue_new(24, 5, 2, 1, 5, 250001, 1, 1'b1, 0);
  queue_new(25, 5, 2, 1, 5, 125000, 2, 1'b1, 1);
  queue_new(26, 5, 2, 1, 5, 1, 1, 1'b1, 0);

  // A zero limit rejects every rise
  set_account_limits(3, 0, 0);
  queue_write(6, 3, 6, 100, 100, 0);
  queue_new(27, 6, 3, 0, 6, 1, 1, 1'b1, 0);
  queue_new(28, 6, 3, 1, 6, 1, 1, 1'b1, 0);

  // Notional near 2^64 needs the 65th bit
  set_account_limits(4, 64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF);
  for (int k = 0; k < 3; k++) queue_write(8 + k, 4, 8 + k, 64'hFFFF_FFFF, 64'hFFFF_FFFF, 0);
  queue_new(30, 8, 4, 0, 8, 64'hFFFF_FFFF, 64'h7FFF_FFFF, 1'b1, 1);
  queue_new(31, 9, 4, 0, 9, 64'hFFFF_FFFF, 64'h7FFF_FFFF, 1'b1, 1);
  queue_new(32, 10, 4, 0, 10, 64'hFFFF_FFFF, 4, 1'b1, 0);
  queue_new(33, 10, 4, 0, 10, 64'hFFFF_FFFF, 3, 1'b1, 1);
  queue_new(34, 10, 4, 0, 10, 1, 1, 1'b1, 0);
  queue_new(35, 10, 4, 1, 10, 64'hFFFF_FFFF, 64'h7FFF_FFFF, 1'b1, 1);
  wait_drained();
  check_model_sums();
  finish_test("limits", errors_at_start);
endtask

// Replaces up and down in price and quantity at the account and slot limits
task automatic test_replaces();
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display("test replaces: price and quantity moves at the account limit");
  reset_all();

  // Open buy notional 995,000 of a 1,000,000 limit, with 1,000 at 50 in the order to replace
  set_account_limits(5, 1000000, 1000000);
  queue_write(1, 5, 1, 100000, 100000, 0);
  queue_write(2, 5, 2, 100000, 100000, 0);
  queue_new(1, 1, 5, 0, 1, 1000, 945, 1'b1, 1);
  queue_new(2, 2, 5, 0, 2, 50, 1000, 1'b1, 1);
  queue_idle(5);

  // Up in price only: no quantity rise, but the notional rise must be checked
  queue_op(KIND_REPLACE, 2, 60, 1000, 1'b1, 0);
  queue_idle(5);
  queue_op(KIND_REPLACE, 2, 56, 1000, 1'b1, 0);
  queue_idle(5);
  queue_op(KIND_REPLACE, 2, 55, 1000, 1'b1, 1);
  queue_idle(5);
  queue_op(KIND_REPLACE_REJECT, 2, 0, 0, 1'b1, -1);
  queue_idle(5);

  // Down in quantity but up in notional: the larger of old and new is held
  queue_op(KIND_REPLACE, 2, 56, 900, 1'b1, 0);
  queue_idle(5);
  queue_op(KIND_REPLACE, 2, 55, 990, 1'b1, 1);
  queue_idle(5);
  queue_op(KIND_REPLACED, 2, 0, 0, 1'b1, -1);
  queue_idle(5);

  // Down in both always passes, even above a lowered limit
  wait_drained();
  set_account_limits(5, 10, 10);
  queue_op(KIND_REPLACE, 2, 40, 500, 1'b1, 1);
  queue_idle(5);
  queue_op(KIND_REPLACED, 2, 0, 0, 1'b1, -1);
  queue_idle(5);
  wait_drained();

  $display("test replaces: quantity moves at the slot limit");
  set_account_limits(6, 64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF);
  queue_write(3, 6, 3, 300, 300, 0);
  queue_new(10, 3, 6, 0, 3, 10, 100, 1'b1, 1);
  queue_new(11, 3, 6, 0, 3, 10, 150, 1'b1, 1);
  queue_idle(4);
  queue_op(KIND_REPLACE, 10, 10, 151, 1'b1, 0);
  queue_idle(5);
  queue_op(KIND_REPLACE, 10, 10, 150, 1'b1, 1);
  queue_op(KIND_REPLACE, 11, 20, 150, 1'b1, 1);
  queue_new(12, 3, 6, 0, 3, 10, 1, 1'b1, 0);
  queue_idle(4);
  queue_op(KIND_FILL, 10, 0, 120, 1'b1, -1);
  queue_new(13, 3, 6, 1, 3, 10, 300, 1'b1, 1);
  queue_new(14, 3, 6, 1, 3, 10, 121, 1'b1, 0);
  queue_new(15, 3, 6, 1, 3, 10, 120, 1'b1, 1);
  queue_idle(4);
  queue_op(KIND_REPLACE_REJECT, 10, 0, 0, 1'b1, -1);
  queue_op(KIND_REPLACED, 11, 0, 0, 1'b1, -1);
  queue_new(16, 3, 6, 0, 3, 10, 31, 1'b1, 0);
  queue_new(17, 3, 6, 0, 3, 10, 30, 1'b1, 1);
  wait_drained();
  check_model_sums();
  finish_test("replaces", errors_at_start);
endtask

// Fills, cancels, rejects and unwinds next to checks on the same slot and account
task automatic test_fills();
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display("test fills: releases and position moves in adjacent cycles");
  reset_all();
  set_account_limits(7, 100000, 100000);
  queue_write(1, 7, 1, 200, 200, 0);
  queue_new(1, 1, 7, 0, 1, 100, 150, 1'b1, 1);
  queue_new(2, 1, 7, 1, 1, 100, 200, 1'b1, 1);
  queue_idle(4);

  // A buy fill raises the position, so the short side gains room in the next cycle
  queue_op(KIND_FILL, 1, 0, 60, 1'b1, -1);
  queue_new(3, 1, 7, 1, 1, 1, 60, 1'b1, 1);
  queue_new(4, 1, 7, 1, 1, 1, 1, 1'b1, 0);
  queue_idle(4);

  // A fill the lane does not apply must not move anything
  queue_op(KIND_FILL, 2, 0, 50, 1'b0, -1);
  queue_new(5, 1, 7, 0, 1, 1, 51, 1'b1, 0);
  queue_new(6, 1, 7, 0, 1, 1, 50, 1'b1, 1);
  queue_idle(4);

  // A sell fill lowers the position and gives the long side room
  queue_op(KIND_FILL, 2, 0, 50, 1'b1, -1);
  queue_new(7, 1, 7, 0, 1, 1, 50, 1'b1, 1);
  queue_new(8, 1, 7, 0, 1, 1, 1, 1'b1, 0);
  queue_idle(4);

  // Cancels, exchange rejects and unwinds release, next to checks that need the room
  queue_op(KIND_CANCELLED, 1, 0, 0, 1'b1, -1);
  queue_new(9, 1, 7, 0, 1, 1, 90, 1'b1, 1);
  queue_op(KIND_EXCH_REJECT, 3, 0, 0, 1'b1, -1);
  queue_op(KIND_UNWIND_NEW, 6, 0, 0, 1'b1, -1);
  queue_new(10, 1, 7, 1, 1, 1, 60, 1'b1, 1);
  queue_new(11, 1, 7, 1, 1, 1, 1, 1'b1, 0);
  queue_idle(4);

  // A fill releases notional for a check in the next cycle at the account limit
  wait_drained();
  set_account_limits(7, 40050, 100000);
  queue_op(KIND_FILL, 9, 0, 90, 1'b1, -1);
  queue_new(12, 1, 7, 0, 1, 800, 50, 1'b1, 1);
  queue_new(13, 1, 7, 0, 1, 1, 1, 1'b1, 0);
  wait_drained();
  check_model_sums();
  finish_test("fills", errors_at_start);
endtask

// Account limit changes: the sampling cycle, a limit below the open notional, and a change
// in the cycle of a commit
task automatic test_limit_changes();
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display("test limit changes: a limit lowered below the open notional");
  reset_all();
  set_account_limits(9, 1000000, 1000000);
  queue_write(1, 9, 1, 100000, 100000, 0);
  queue_new(1, 1, 9, 0, 1, 5000, 100, 1'b1, 1);
  queue_new(2, 1, 9, 1, 1, 5000, 100, 1'b1, 1);
  wait_drained();
  set_account_limits(9, 400000, 400000);
  queue_idle(2);
  queue_new(3, 1, 9, 0, 1, 1, 1, 1'b1, 0);
  queue_new(4, 1, 9, 1, 1, 1, 1, 1'b1, 0);
  queue_new(5, 1, 9, 0, 1, 1000, 1, 1'b1, 0);
  wait_drained();

  // Releases while the account is still over its lowered limit leave no room
  set_account_limits(9, 1000000, 1000000);
  queue_write(2, 9, 2, 100000, 100000, 0);
  queue_new(40, 2, 9, 0, 2, 10, 100, 1'b1, 1);
  wait_drained();
  set_account_limits(9, 400000, 400000);
  queue_idle(2);
  queue_op(KIND_CANCELLED, 40, 0, 0, 1'b1, -1);
  queue_new(41, 1, 9, 0, 1, 1, 1, 1'b1, 0);
  queue_new(42, 1, 9, 0, 1, 10, 100, 1'b1, 0);
  queue_idle(4);
  queue_op(KIND_FILL, 2, 0, 10, 1'b1, -1);
  queue_new(43, 1, 9, 1, 1, 1, 1, 1'b1, 0);
  queue_new(44, 1, 9, 1, 1, 100, 10, 1'b1, 0);
  wait_drained();
  set_account_limits(9, 500001, 450001);
  queue_idle(2);
  queue_new(6, 1, 9, 0, 1, 1, 1, 1'b1, 1);
  queue_new(7, 1, 9, 0, 1, 1, 1, 1'b1, 0);
  queue_new(8, 1, 9, 1, 1, 1, 1, 1'b1, 1);
  queue_new(9, 1, 9, 1, 1, 1, 1, 1'b1, 0);
  wait_drained();

  $display("test limit changes: a limit change in the cycle after the request");
  set_account_limits(10, 1000000, 1000000);
  queue_write(2, 10, 2, 100000, 100000, 0);
  queue_idle(2);
  queue_new(10, 2, 10, 0, 2, 5000, 100, 1'b1, 0);
  queue_limits(10, 400000, 1000000);
  wait_drained();
  set_account_limits(10, 400000, 400000);
  queue_idle(2);
  queue_new(11, 2, 10, 1, 2, 5000, 100, 1'b1, 1);
  queue_limits(10, 400000, 1000000);
  wait_drained();

  $display("test limit changes: a limit change in each cycle around a commit");
  for (int offset = 0; offset < 8; offset++) begin
    int unsigned account;
    int unsigned slot;
    account = 12 + offset;
    slot = 3 + offset;
    set_account_limits(account, 1000000, 1000000);
    queue_write(slot, account, slot, 100000, 100000, 0);
    queue_idle(2);
    queue_new(20 + 4 * offset, slot, account, 0, slot, 5000, 100, 1'b1, 1);
    queue_idle(offset);
    queue_limits(account, 501000, 1000000);
    queue_idle(8);
    queue_new(21 + 4 * offset, slot, account, 0, slot, 1, 1001, 1'b1, 0);
    queue_new(22 + 4 * offset, slot, account, 0, slot, 1, 1000, 1'b1, 1);
    queue_new(23 + 4 * offset, slot, account, 0, slot, 1, 1, 1'b1, 0);
    wait_drained();
    $display("  limit change %0d cycles after the request: %0d errors so far", offset + 1, errors);
  end

  $display("test limit changes: a limit lowered below the open notional around a commit");
  reset_all();
  for (int offset = 0; offset < 8; offset++) begin
    int unsigned account;
    int unsigned slot;
    account = 12 + offset;
    slot = 3 + offset;
    set_account_limits(account, 1000000, 1000000);
    queue_write(slot, account, slot, 100000, 100000, 0);
    queue_idle(2);
    queue_new(20 + 4 * offset, slot, account, 0, slot, 5000, 100, 1'b1, (offset == 0) ? -1 : 1);
    queue_idle(offset);
    queue_limits(account, 300000, 1000000);
    queue_idle(8);
    queue_new(21 + 4 * offset, slot, account, 0, slot, 1, 1, 1'b1, (offset == 0) ? -1 : 0);
    queue_new(22 + 4 * offset, slot, account, 0, slot, 1000, 100, 1'b1, (offset == 0) ? -1 : 0);
    wait_drained();
    $display("  limit lowered %0d cycles after the request: %0d errors so far", offset + 1, errors);
  end

  $display("test limit changes: a limit lowered below the open notional around a release");
  reset_all();
  for (int offset = 0; offset < 8; offset++) begin
    int unsigned account;
    int unsigned slot;
    account = 12 + offset;
    slot = 3 + offset;
    set_account_limits(account, 1000000, 1000000);
    queue_write(slot, account, slot, 100000, 100000, 0);
    queue_idle(2);
    queue_new(20 + 4 * offset, slot, account, 0, slot, 5000, 100, 1'b1, 1);
    queue_new(21 + 4 * offset, slot, account, 0, slot, 10, 100, 1'b1, 1);
    queue_idle(5);
    queue_op(KIND_CANCELLED, 21 + 4 * offset, 0, 0, 1'b1, -1);
    queue_idle(offset);
    queue_limits(account, 300000, 2000000);
    queue_idle(8);
    queue_new(22 + 4 * offset, slot, account, 0, slot, 1, 1, 1'b1, 0);
    queue_new(23 + 4 * offset, slot, account, 0, slot, 10, 100, 1'b1, 0);
    wait_drained();
    $display("  limit lowered %0d cycles after the release: %0d errors so far", offset + 1, errors);
  end

  $display("test limit changes: a lowered limit in the cycle after a request, with open notional");
  reset_all();
  for (int offset = 0; offset < 4; offset++) begin
    int unsigned account;
    int unsigned slot;
    account = 12 + offset;
    slot = 3 + offset;
    set_account_limits(account, 1000000, 1000000);
    queue_write(slot, account, slot, 100000, 100000, 0);
    queue_idle(2);
    queue_new(20 + 5 * offset, slot, account, 0, slot, 5000, 100, 1'b1, 1);
    queue_idle(6);
    queue_new(21 + 5 * offset, slot, account, 0, slot, 10, 100, 1'b1, (offset == 0) ? 0 : 1);
    queue_idle(offset);
    queue_limits(account, 300000, 1000000);
    queue_idle(8);
    queue_new(22 + 5 * offset, slot, account, 0, slot, 1, 1, 1'b1, 0);
    queue_new(23 + 5 * offset, slot, account, 0, slot, 10, 100, 1'b1, 0);
    wait_drained();
    $display("  limit lowered %0d cycles after the request: %0d errors so far", offset + 1, errors);
  end

  $display("test limit changes: both limits lowered in the cycle of a commit on one side");
  reset_all();
  for (int offset = 0; offset < 6; offset++) begin
    int unsigned account;
    int unsigned slot;
    account = 12 + offset;
    slot = 3 + offset;
    set_account_limits(account, 1000000, 1000000);
    queue_write(slot, account, slot, 100000, 100000, 0);
    queue_idle(2);
    queue_new(20 + 6 * offset, slot, account, 0, slot, 5000, 100, 1'b1, 1);
    queue_new(21 + 6 * offset, slot, account, 1, slot, 5000, 100, 1'b1, 1);
    queue_idle(6);
    queue_op(KIND_REPLACE, 20 + 6 * offset, 5000, 100, 1'b1, 1);
    queue_idle(offset);
    queue_limits(account, 300000, 300000);
    queue_idle(8);
    queue_new(22 + 6 * offset, slot, account, 0, slot, 1, 1, 1'b1, 0);
    queue_new(23 + 6 * offset, slot, account, 1, slot, 1, 1, 1'b1, 0);
    wait_drained();
    $display("  limits lowered %0d cycles after a buy commit with no rise: %0d errors so far",
             offset, errors);
  end

  $display("test limit changes: probes in every cycle after a lowered limit, on every account");
  reset_all();
  for (int account = 0; account < NUM_ACCOUNTS; account++) begin
    set_account_limits(account, 1000000, 1000000);
    queue_write(account, account, account, 100000, 100000, 0);
    queue_new(200 + account, account, account, 0, account, 5000, 100, 1'b1, 1);
  end
  wait_drained();
  for (int account = 0; account < NUM_ACCOUNTS; account++) begin
    queue_limits(account, 300000, 1000000);
    for (int k = 0; k < 40; k++)
    queue_new(300 + k, account, account, 0, account, 1, 1, 1'b1, (k == 0) ? -1 : 0);
    wait_drained();
  end
  $display("  probes after lowered limits: %0d errors so far", errors);

  $display("test limit changes: a check right behind a commit on the other side");
  reset_all();
  for (int variant = 0; variant < 4; variant++) begin
    int unsigned account;
    int unsigned slot;
    account = 20 + variant;
    slot = 20 + variant;
    set_account_limits(account, 1000000, 1000000);
    queue_write(slot, account, slot, 100000, 100000, 0);
    queue_idle(2);
    queue_new(60 + 6 * variant, slot, account, 1, slot, 5000, 100, 1'b1, 1);
    wait_drained();

    // The sell side is over its lowered limit, or exactly at an unchanged one
    if (variant < 2) set_account_limits(account, 1000000, 300000);
    else set_account_limits(account, 1000000, 500000);
    queue_idle(20);
    queue_new(61 + 6 * variant, slot, account, 0, slot, 10, 10, 1'b1, 1);
    queue_new(62 + 6 * variant, slot, account, 1, slot, 1, 1, 1'b1, 0);
    queue_new(63 + 6 * variant, slot, account, variant % 2, slot, 10, 10, 1'b1,
              (variant % 2 == 0) ? 1 : 0);
    queue_new(64 + 6 * variant, slot, account, 1, slot, 1, 1, 1'b1, 0);
    wait_drained();
    $display("  variant %0d: %0d errors so far", variant, errors);
  end

  $display("test limit changes: a release and an increase across a lowered limit");
  reset_all();
  for (int offset = 0; offset < 4; offset++) begin
    int unsigned account;
    int unsigned slot;
    account = 12 + offset;
    slot = 3 + offset;
    set_account_limits(account, 1000000, 1000000);
    queue_write(slot, account, slot, 100000, 100000, 0);
    queue_idle(2);
    queue_new(20 + 5 * offset, slot, account, 0, slot, 5000, 100, 1'b1, 1);
    queue_new(21 + 5 * offset, slot, account, 0, slot, 10, 100, 1'b1, 1);
    queue_idle(5);
    queue_op(KIND_CANCELLED, 21 + 5 * offset, 0, 0, 1'b1, -1);
    queue_idle(offset);
    queue_new(22 + 5 * offset, slot, account, 0, slot, 10, 100, 1'b1, -1);
    queue_limits(account, 300000, 2000000);
    queue_idle(2);
    queue_new(23 + 5 * offset, slot, account, 0, slot, 1, 1, 1'b1, 0);
    queue_new(24 + 5 * offset, slot, account, 0, slot, 10, 100, 1'b1, 0);
    wait_drained();
    $display("  release %0d cycles before the increase: %0d errors so far", offset + 1, errors);
  end
  check_model_sums();
  finish_test("limit_changes", errors_at_start);
endtask

// Reset in mid-traffic clears every slot and account, and a request right after works
task automatic test_reset_traffic();
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display("test reset: reset with requests in flight, then slots read as zero");
  for (int round = 0; round < 2; round++) begin
    reset_all();
    set_account_limits(round, 64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF);
    for (int s = 0; s < 8; s++) queue_write(s, round, s, 1000, 1000, s);
    for (int k = 0; k < 40; k++) queue_new(k, k % 8, round, k % 2, k % 8, 10 + k, 5 + k, 1'b1, 1);
    repeat (20 + 9 * round) @(negedge clk);
    expect_true(steps.size() != 0, "traffic drained before the reset");
    reset_all();
    queue_new(100, 1, 0, 0, 0, 10, 1, 1'b1, 0);
    for (int s = 0; s < 8; s++) queue_read(s);
    queue_write(1, 0, 0, 5, 5, 0);
    queue_new(101, 1, 0, 0, 0, 10, 5, 1'b1, 1);
    wait_drained();
  end
  check_model_sums();
  finish_test("reset", errors_at_start);
endtask

// Orders of other accounts that keep both lanes busy around a test's own requests
int filler_order;

function automatic void queue_filler(int unsigned lane);
  queue_order(filler_order, 40 + lane, 30 + lane, 10 + lane, 0, 40 + lane, 1, 1, 1);
  filler_order++;
endfunction

// Filler slots of accounts 30 and 31, one in each lane
task automatic queue_filler_slots();
  for (int l = 0; l < LANES; l++)
    queue_write(40 + l, 30 + l, 40 + l, 64'hFFFF_FFFF, 64'hFFFF_FFFF, 0);
  set_account_limits(30, 64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF);
  set_account_limits(31, 64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF);
endtask

// The gap between two requests: idle cycles, or fillers in both lanes
function automatic void queue_gap(int unsigned cycles, bit fill);
  for (int k = 0; k < int'(cycles); k++) begin
    if (fill) begin
      queue_filler(0);
      pair_next();
      queue_filler(1);
    end else begin
      queue_idle(1);
    end
  end
endfunction

// One account trading on slots of both lanes, the second request at every distance from
// the first, with the first committed, rejected or releasing
task automatic test_lane_accounts();
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display("test lane accounts: one account on slots of both lanes at distances 1 to 6");
  for (int fill = 0; fill < 2; fill++) begin
    for (int first_lane = 0; first_lane < int'(LANES); first_lane++) begin
      for (int variant = 0; variant < 3; variant++) begin
        reset_all();
        filler_order = 300;
        queue_filler_slots();
        for (int distance = 1; distance <= 6; distance++) begin
          int unsigned account;
          int unsigned first_slot;
          int unsigned second_slot;
          int          base;
          account = distance;
          first_slot = 2 * distance + first_lane;
          second_slot = 2 * distance + 1 - first_lane;
          base = 20 * distance;
          set_account_limits(account, 1000000, 1000000);
          queue_write(first_slot, account, first_slot, 100000, 100000, 0);
          queue_write(second_slot, account, second_slot, 100000, 100000, 0);

          // A release needs an order to release, placed well ahead
          if (variant == 2) begin
            queue_order(base + 5, first_slot, account, 1, 0, first_slot, 6000, 100, 1);
            queue_idle(8);
          end
          queue_idle(2);

          // First request, beside a filler in the other lane
          case (variant)
            0: queue_order(base, first_slot, account, 1, 0, first_slot, 6000, 100, 1);
            1: queue_new(base, first_slot, account, 0, first_slot, 6000, 100, 1'b0, 1);
            default: queue_op(KIND_CANCELLED, base + 5, 0, 0, 1'b1, -1);
          endcase
          steps[$].port = 1;
          if (fill) begin
            pair_next();
            queue_filler(1 - first_lane);
          end
          queue_gap(distance - 1, fill);

          // Second request in the other lane: 500,000 fits only if the first left room
          queue_order(base + 1, second_slot, account, 2, 0, second_slot, 5000, 100,
                      (variant == 0) ? 0 : 1);
          if (fill) begin
            pair_next();
            queue_filler(first_lane);
          end

          // The rest of the limit, exactly, one cycle later in the first lane
          queue_order(base + 2, first_slot, account, 1, 0, first_slot, (variant == 0) ? 4000 : 5000,
                      100, 1);
          queue_order(base + 3, second_slot, account, 2, 0, second_slot, 1, 1, 0);
          wait_drained();
        end
        check_model_sums();
        $display("  %s, first request in lane %0d %s: %0d errors so far",
                 fill ? "fillers in both lanes" : "idle between", first_lane,
                 (variant == 0) ? "committed" : (variant == 1) ? "rejected" : "releasing", errors);
      end
    end
  end

  // Each lane works its own account in the same cycles, both sides, at the limit
  $display("test lane accounts: two accounts in both lanes of every cycle");
  reset_all();
  set_account_limits(8, 50000, 50000);
  set_account_limits(9, 50000, 50000);
  queue_write(16, 8, 16, 100000, 100000, 0);
  queue_write(17, 9, 17, 100000, 100000, 0);
  queue_write(18, 9, 18, 100000, 100000, 0);
  queue_write(19, 8, 19, 100000, 100000, 0);
  queue_idle(2);
  for (int k = 0; k < 12; k++) begin
    int unsigned even_account;
    even_account = (k % 2 == 0) ? 8 : 9;
    queue_order(100 + 2 * k, 16 + 2 * (k % 2), even_account, 1, k / 6, 16, 1000, 10,
                (k % 6 < 5) ? 1 : 0);
    steps[$].symbol = 16 + 2 * (k % 2);
    pair_next();
    queue_order(101 + 2 * k, 17 + 2 * (k % 2), 17 - even_account, 2, k / 6, 17, 1000, 10,
                (k % 6 < 5) ? 1 : 0);
    steps[$].symbol = 17 + 2 * (k % 2);
  end
  wait_drained();
  check_model_sums();
  finish_test("lane_accounts", errors_at_start);
endtask

// Port and account buckets taken in one lane and checked in the other
task automatic test_lane_buckets();
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display("test lane buckets: a token taken in one lane, checked in the other");
  for (int first_lane = 0; first_lane < int'(LANES); first_lane++) begin
    for (int bucket = 0; bucket < 2; bucket++) begin
      reset_all();
      for (int a = 1; a <= 4; a++) set_account_limits(a, 64'hFFFF_FFFF, 64'hFFFF_FFFF);
      for (int s = 0; s < 8; s++) queue_write(s, 1 + s / 2, s, 100000, 100000, 0);

      // Half a token a cycle into a bucket of one token
      if (bucket == 0) for (int p = 3; p <= 6; p++) set_port_bucket(p, ONE_TOKEN / 2, 1);
      else for (int a = 1; a <= 4; a++) set_account_bucket(a, ONE_TOKEN / 2, 1);
      queue_idle(4);

      // Second order 1, 2 and 3 cycles after the first took the token
      for (int distance = 1; distance <= 3; distance++) begin
        int unsigned port;
        int unsigned account;
        int unsigned first_slot;
        int unsigned second_slot;
        port = 2 + distance;
        account = distance;
        first_slot = 2 * (distance - 1) + first_lane;
        second_slot = 2 * (distance - 1) + 1 - first_lane;
        queue_order(10 * distance, first_slot, account, port, 0, first_slot, 1, 1, 1);
        queue_idle(distance - 1);
        queue_order(10 * distance + 1, second_slot, account, (bucket == 0) ? port : 7 + distance, 0,
                    second_slot, 1, 1, (distance == 3) ? 1 : 0);
        wait_drained();
        queue_idle(4);
      end

      // A first order rejected by another check takes nothing
      queue_new(40, first_lane, 1, 0, first_lane, 1, 1, 1'b0, 1);
      steps[$].port = 3;
      queue_order(41, 1 - first_lane, 1, 3, 0, 1 - first_lane, 1, 1, 1);
      wait_drained();
      queue_idle(4);

      // Both lanes take from their own buckets in one cycle, and neither has one next
      queue_order(50, 2 + first_lane, 2, 4, 0, 2 + first_lane, 1, 1, 1);
      pair_next();
      queue_order(51, 5 - first_lane, 3, 5, 0, 5 - first_lane, 1, 1, 1);
      queue_order(52, 5 - first_lane, 3, 5, 0, 5 - first_lane, 1, 1, 0);
      pair_next();
      queue_order(53, 2 + first_lane, 2, 4, 0, 2 + first_lane, 1, 1, 0);
      wait_drained();
      $display("  %s bucket, first take in lane %0d: %0d errors so far",
               (bucket == 0) ? "port" : "account", first_lane, errors);
    end
  end
  finish_test("lane_buckets", errors_at_start);
endtask

// Account of the order a step works on
function automatic int unsigned step_account(step_t step);
  return (step.kind == KIND_NEW) ? step.account : orders[step.order].account;
endfunction

// Lane of the slot a step works on
function automatic int unsigned step_lane(step_t step);
  return ((step.kind == KIND_NEW || is_table_kind(step.kind)) ? step.slot :
          orders[step.order].slot) % LANES;
endfunction

function automatic bit step_checks(step_t step);
  return step.kind == KIND_NEW || step.kind == KIND_REPLACE;
endfunction

// Draw one order operation in the given lane, or fail. A second operation of a cycle
// keeps the pairing rule against the first.
function automatic bit random_order_step(
    output step_t step, input int unsigned lane, input bit second, input step_t first,
    input longint presented, input int unsigned slot_count, input int unsigned account_count,
    input int unsigned port_count);
  int order;
  step  = blank_step();
  order = rand_below(64);
  if (orders[order].last_cycle + longint'(HANDLE_SPACING) > presented) return 1'b0;
  if (second && order == first.order) return 1'b0;
  step.order = order;
  if (!orders[order].live) begin
    int unsigned slot;
    slot = LANES * rand_below(slot_count / LANES) + lane;
    step.kind = KIND_NEW;
    step.slot = slot;
    step.account = chance(95) ? slots[slot].account : rand_below(account_count);
    step.port = rand_below(port_count);
    step.symbol = chance(95) ? slots[slot].symbol : rand_below(8);
    step.side = chance(50);
    step.price = chance(3) ? rand32() : 1 + rand_below(1000);
    step.quantity = 1 + rand_below(120);
    step.other_ok = chance(75);
  end else begin
    order_t entry;
    entry = orders[order];
    if (entry.slot % LANES != lane) return 1'b0;
    step.other_ok = 1'b1;
    if (entry.replace_pending && chance(40)) begin
      case (rand_below(
          3
      ))
        0: step.kind = KIND_REPLACED;
        1: step.kind = KIND_REPLACE_REJECT;
        default: step.kind = KIND_UNWIND_REPLACE;
      endcase
    end else if (!entry.replace_pending && chance(30)) begin
      step.kind = KIND_REPLACE;
      step.port = entry.port;
      step.price = chance(50) ? entry.price : 1 + rand_below(1000);
      step.quantity = chance(30) ? entry.quantity : 1 + rand_below(150);
      step.other_ok = chance(75) && step.quantity > entry.filled;
    end else if (held_qty(entry) > 0 && chance(60)) begin
      step.kind = KIND_FILL;
      step.quantity = 1 + rand_below(int'(held_qty(entry)));
      step.other_ok = chance(95);
    end else begin
      case (rand_below(
          3
      ))
        0: step.kind = KIND_CANCELLED;
        1: step.kind = KIND_EXCH_REJECT;
        default:
        step.kind = (entry.filled == 0 && !entry.replace_pending) ? KIND_UNWIND_NEW :
            KIND_CANCELLED;
      endcase
    end
  end

  // Pairing rule: another account, and another port where both take tokens
  if (second && step_account(step) == step_account(first)) return 1'b0;
  if (second && step_checks(step) && step_checks(first) && step.port == first.port) return 1'b0;
  return 1'b1;
endfunction

// Random traffic on a few slots, accounts and ports, adjacent whenever possible and in
// both lanes of a cycle as often as the pairing rule allows
task automatic test_random(int unsigned requests, int unsigned pair_percent, bit tight_buckets,
                           int unsigned inject_percent);
  int unsigned errors_at_start;
  int unsigned slot_count;
  int unsigned account_count;
  int unsigned port_count;
  ecc_counts_t ecc_start;
  errors_at_start = errors;
  ecc_start = ecc_counts();
  reset_all();
  slot_count = 6;
  account_count = 3;
  port_count = 3;
  for (int a = 0; a < NUM_ACCOUNTS; a++)
    set_account_limits(a, 20000 + rand_below(400000), 20000 + rand_below(400000));

  // Scarce tokens, so that rate rejects follow takes in either lane
  if (tight_buckets) begin
    for (int p = 0; p < int'(port_count); p++)
    set_port_bucket(p, ONE_TOKEN / (2 + rand_below(6)), 1 + rand_below(2));
    for (int a = 0; a < int'(account_count); a++)
    set_account_bucket(a, ONE_TOKEN / (2 + rand_below(6)), 1 + rand_below(2));
  end
  for (int s = 0; s < slot_count; s++)
    queue_write(s, rand_below(account_count), s, 50 + rand_below(400), 50 + rand_below(400),
                longint'(rand_below(200)) - 100);
  for (int n = 0; n < requests; n++) begin
    step_t  step;
    step_t  second;
    int     choice;
    longint presented;
    while (steps.size() != 0) @(negedge clk);
    presented = cycle + 1;
    choice = rand_below(100);
    if (choice < 2) begin
      int unsigned slot;
      slot = rand_below(slot_count);
      step = blank_step();
      step.kind = KIND_WRITE;
      step.slot = slot;
      step.account = chance(90) ? slots[slot].account : rand_below(account_count);
      step.symbol = chance(90) ? slots[slot].symbol : rand_below(8);
      step.long_limit = chance(5) ? 64'hFFFF_FFFF : 50 + rand_below(400);
      step.short_limit = chance(5) ? 64'hFFFF_FFFF : 50 + rand_below(400);
      step.position = signed32(slots[slot].position + rand_below(21) - 10);
      step.write_commit = chance(50);
      steps.push_back(step);
    end else if (choice < 4) begin
      step = blank_step();
      step.kind = KIND_READ;
      step.slot = rand_below(slot_count);
      steps.push_back(step);
    end else if (choice < 6 && !static_limits) begin
      int unsigned account;
      account = rand_below(account_count);
      set_account_limits(account, 20000 + rand_below(400000), 20000 + rand_below(400000));
      queue_idle(1);
    end else if (choice >= 6 && choice < 6 + inject_percent) begin
      random_ecc_step(slot_count, account_count);
    end else begin
      int unsigned lane;
      lane = rand_below(LANES);
      if (!random_order_step(
              step, lane, 1'b0, step, presented, slot_count, account_count, port_count
          )) begin
        queue_idle(1);
      end else begin
        steps.push_back(step);

        // Try a few draws for the other lane before leaving it idle
        if (chance(pair_percent)) begin
          for (int attempt = 0; attempt < 4; attempt++) begin
            if (random_order_step(
                    second, 1 - lane, 1'b1, step, presented, slot_count, account_count, port_count
                )) begin
              pair_next();
              steps.push_back(second);
              break;
            end
          end
        end
      end
    end
    if (n % 5000 == 4999)
      $display(
          "  random: %0d requests, %0d committed, %0d paired cycles, %0d rate rejects, %0d errors",
          decided,
          committed,
          paired_cycles,
          rate_rejects,
          errors
      );
  end
  wait_drained();
  check_model_sums();
  $display("  random: %0d paired cycles, %0d rate rejects", paired_cycles, rate_rejects);
  expect_true(pair_percent == 0 || paired_cycles > requests / 20, "too few paired cycles");
  expect_true(!tight_buckets || rate_rejects > requests / 100, "too few rate rejects");
  if (inject_percent != 0) begin
    ecc_counts_t now;
    now = ecc_counts();
    $display(
        "  random: %0d injected writes, %0d corrected and %0d uncorrectable words met, %0d repairs",
        now.injected - ecc_start.injected, now.corrected - ecc_start.corrected,
        now.uncorrectable - ecc_start.uncorrectable, now.repaired - ecc_start.repaired);
    expect_ecc_counts(ecc_start, requests / 1000, requests / 1000, requests / 1000,
                      requests / 1000);
  end
  finish_test("random", errors_at_start);
endtask

// Test selection
initial begin
  string test_name;
  int unsigned seed;
  int unsigned requests;
  int unsigned pair_percent;
  int unsigned inject_percent;
  bit tight_buckets;
  errors = 0;
  paired_cycles = 0;
  rate_rejects = 0;
  checks = 0;
  tests_passed = 0;
  tests_failed = 0;
  decided = 0;
  committed = 0;
  expect_misses = 0;
  running = 1'b0;
  rst_n = 1'b0;
  cfg_next = '0;
  if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("requests=%d", requests)) requests = 20000;
  if (!$value$plusargs("pairs=%d", pair_percent)) pair_percent = 0;
  if (!$value$plusargs("inject=%d", inject_percent)) inject_percent = 0;
  tight_buckets = $test$plusargs("tight_buckets");
  trace = $test$plusargs("trace");
  static_limits = $test$plusargs("static_limits");
  rng_state = seed * 2654435761 + 777;
  if (rng_state == 0) rng_state = 1;
  $display("exposure testbench: test %s, seed %0d, %0d percent paired", test_name, seed,
           pair_percent);

  if (test_name == "directed" || test_name == "reads") test_reads();
  if (test_name == "directed" || test_name == "slot_forwarding") test_slot_forwarding();
  if (test_name == "directed" || test_name == "account_forwarding") test_account_forwarding();
  if (test_name == "directed" || test_name == "limits") test_limits();
  if (test_name == "directed" || test_name == "replaces") test_replaces();
  if (test_name == "directed" || test_name == "fills") test_fills();
  if (test_name == "directed" || test_name == "limit_changes") test_limit_changes();
  if (test_name == "directed" || test_name == "reset") test_reset_traffic();
  if (test_name == "lanes" || test_name == "lane_accounts") test_lane_accounts();
  if (test_name == "lanes" || test_name == "lane_buckets") test_lane_buckets();
  if (test_name == "ecc" || test_name == "ecc_single") test_ecc_single();
  if (test_name == "ecc" || test_name == "ecc_double") test_ecc_double();
  if (test_name == "ecc" || test_name == "ecc_distances") test_ecc_distances();
  if (test_name == "ecc" || test_name == "ecc_injection") test_ecc_injection();
  if (test_name == "ecc" || test_name == "ecc_repair") test_ecc_repair();
  if (test_name == "random") test_random(requests, pair_percent, tight_buckets, inject_percent);

  $display("exposure testbench: %0d checks, %0d errors, %0d requests decided", checks, errors,
           decided);
  if (tests_passed + tests_failed == 0) begin
    $display("unknown test %s", test_name);
    tests_failed = 1;
  end
  $display("%0d passed, %0d failed", tests_passed, tests_failed);
  if (tests_failed != 0) $error("exposure testbench failed");
  $finish;
end
