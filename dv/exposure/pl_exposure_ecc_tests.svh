// Slot ECC tests

// Codeword positions: the ends of each headroom and view field, and check bits
localparam int ECC_POSITIONS[20] = '{
    0,
    34,
    35,
    69,
    70,
    81,
    82,
    86,
    87,
    118,
    119,
    150,
    151,
    182,
    183,
    214,
    215,
    246,
    247,
    255
};

// Counters of what a test met, to show that it reached its cases
typedef struct {
  int unsigned injected;
  int unsigned corrected;
  int unsigned uncorrectable;
  int unsigned repaired;
} ecc_counts_t;

function automatic ecc_counts_t ecc_counts();
  return '{injected_writes, corrected_reads, uncorrectable_reads, repairs};
endfunction

// Expect a test to have planted and met at least the given numbers of words
function automatic void expect_ecc_counts(ecc_counts_t start, int unsigned injected,
                                          int unsigned corrected, int unsigned uncorrectable,
                                          int unsigned repaired);
  ecc_counts_t now;
  now = ecc_counts();
  expect_true(
      now.injected - start.injected >= injected &&
                  now.corrected - start.corrected >= corrected &&
                  now.uncorrectable - start.uncorrectable >= uncorrectable &&
                  now.repaired - start.repaired >= repaired,
      $sformatf(
      "test reached %0d injections, %0d corrected, %0d uncorrectable, %0d repairs, wants %0d %0d %0d %0d",
      now.injected - start.injected,
      now.corrected - start.corrected,
      now.uncorrectable - start.uncorrectable,
      now.repaired - start.repaired,
      injected,
      corrected,
      uncorrectable,
      repaired
      ));
endfunction

// Expect a part of a test to have flipped exactly the given number of writes
function automatic void expect_injections(ecc_counts_t start, int unsigned injected, string what);
  expect_true(injected_writes - start.injected == injected, $sformatf(
              "%s: %0d writes took flips, the test plants %0d",
              what,
              injected_writes - start.injected,
              injected
              ));
endfunction

// A single flip in every field and in the check bits, met by reads and checks, then
// written back
task automatic test_ecc_single();
  int unsigned errors_at_start;
  ecc_counts_t start;
  errors_at_start = errors;
  start = ecc_counts();
  $display("test ecc single: one flipped bit in each field, corrected and written back");
  reset_all();
  set_account_limits(1, 64'hFFFF_FFFF, 64'hFFFF_FFFF);
  foreach (ECC_POSITIONS[k]) begin
    int unsigned slot;
    slot = (2 * k + k / 9) % SLOT_DEPTH;

    // Leave 100 of headroom on each side, then flip one bit in the order's write
    queue_write(slot, 1, slot, 200, 200, 0);
    queue_new(20 * k, slot, 1, 0, slot, 10, 100, 1'b1, 1);
    queue_idle(6);
    queue_arm(slot, ECC_POSITIONS[k], -1);
    queue_new(20 * k + 1, slot, 1, 1, slot, 10, 100, 1'b1, 1);
    queue_idle(6);

    // Met from the RAM: corrected, decided as if clean, and written back
    queue_read(slot);
    queue_idle(6);
    queue_new(20 * k + 2, slot, 1, 0, slot, 10, 101, 1'b1, 0);
    queue_new(20 * k + 3, slot, 1, 0, slot, 10, 100, 1'b1, 1);
    queue_idle(6);
    queue_read(slot);
    wait_drained();
    $display("  position %0d in slot %0d: %0d errors so far", ECC_POSITIONS[k], slot, errors);
  end

  // A corrected word met first by a check that is rejected still goes back clean
  $display("test ecc single: a rejected check and an unapplied record write back");
  queue_write(5, 1, 5, 200, 200, 0);
  queue_new(400, 5, 1, 0, 5, 10, 50, 1'b1, 1);
  queue_idle(6);
  queue_arm(5, 100, -1);
  queue_new(401, 5, 1, 0, 5, 10, 10, 1'b1, 1);
  queue_idle(6);
  queue_new(402, 5, 1, 0, 5, 10, 10, 1'b0, 1);
  queue_idle(6);
  queue_arm(5, 3, -1);
  queue_new(403, 5, 1, 1, 5, 10, 10, 1'b1, 1);
  queue_idle(6);
  queue_op(KIND_FILL, 400, 0, 20, 1'b0, -1);
  queue_idle(6);
  queue_read(5);
  wait_drained();
  check_model_sums();
  expect_ecc_counts(start, $size(ECC_POSITIONS) + 2, $size(ECC_POSITIONS) + 2, 0, 0);
  expect_injections(start, $size(ECC_POSITIONS) + 2, "single flips");
  finish_test("ecc_single", errors_at_start);
endtask

// Double flips: every operation kind meets the word, none writes it, and a repair
// makes it good
task automatic test_ecc_double();
  int unsigned errors_at_start;
  ecc_counts_t start;
  int pairs[6][2] = '{'{0, 1}, '{69, 200}, '{247, 255}, '{100, 250}, '{70, 246}, '{34, 35}};
  errors_at_start = errors;
  start = ecc_counts();
  $display("test ecc double: two flipped bits met by each operation kind, then a repair");
  reset_all();
  set_account_limits(2, 64'hFFFF_FFFF, 64'hFFFF_FFFF);
  foreach (pairs[k]) begin
    int unsigned slot;
    slot = 4 * k + 1;
    queue_write(slot, 2, slot, 500, 500, 0);
    queue_new(10 * k, slot, 2, 0, slot, 10, 100, 1'b1, 1);
    queue_idle(6);
    queue_arm(slot, pairs[k][0], pairs[k][1]);
    queue_new(10 * k + 1, slot, 2, 1, slot, 10, 50, 1'b1, 1);
    queue_idle(6);

    // Table read with the raw data, a rejected check, an applied fill, refused writes
    queue_read(slot);
    queue_idle(6);
    queue_new(10 * k + 2, slot, 2, 0, slot, 10, 1, 1'b1, -1);
    queue_idle(6);
    queue_op(KIND_FILL, 10 * k, 0, 30, 1'b1, -1);
    queue_idle(6);
    queue_write(slot, 3, 7, 9, 9, 9);
    steps[$].write_commit = 1'b1;
    queue_idle(6);
    queue_write(slot, 3, 7, 9, 9, 9);
    queue_idle(6);
    queue_read(slot);
    queue_idle(6);

    // Repair with the held quantities of the live orders, then use the slot again
    queue_repair(slot, 2, slot, 500, 500, 30, -1, -1);
    queue_idle(6);
    queue_read(slot);
    queue_new(10 * k + 3, slot, 2, 0, slot, 10, 401, 1'b1, 0);
    queue_new(10 * k + 4, slot, 2, 0, slot, 10, 400, 1'b1, 1);
    wait_drained();
    expect_true(!slots[slot].diverged, $sformatf("slot %0d not reconciled by its repair", slot));
    $display("  positions %0d and %0d in slot %0d: %0d errors so far", pairs[k][0], pairs[k][1],
             slot, errors);
  end
  check_model_sums();
  expect_ecc_counts(start, $size(pairs), 0, 6 * $size(pairs), $size(pairs));
  expect_injections(start, $size(pairs), "double flips");
  finish_test("ecc_double", errors_at_start);
endtask

// The operation ahead on one slot at distances 1 to 6: a write with flips, or a corrected
// or uncorrectable word met ahead, committed or not
task automatic test_ecc_distances();
  int unsigned errors_at_start;
  ecc_counts_t start;
  int unsigned case_count;
  errors_at_start = errors;
  start = ecc_counts();
  case_count = 0;
  $display("test ecc distances: status through every forwarding distance");
  reset_all();
  set_account_limits(3, 64'hFFFF_FFFF, 64'hFFFF_FFFF);
  for (int variant = 0; variant < 4; variant++) begin
    for (int commit = 0; commit < 2; commit++) begin
      for (int distance = 1; distance <= 6; distance++) begin
        int unsigned slot;
        int          base;
        slot = 12 * variant + 6 * commit + distance - 1;
        base = 100 * variant + 50 * commit + 6 * distance;
        queue_write(slot, 3, slot, 1000, 1000, 0);
        queue_new(base, slot, 3, 0, slot, 10, 200, 1'b1, 1);
        queue_idle(6);

        // Variants 0 and 1 flip the first operation's own write; 2 and 3 plant the
        // word ahead of it
        case (variant)
          0: queue_arm(slot, 40 + distance, -1);
          1: queue_arm(slot, 40 + distance, 250);
          2: begin
            queue_arm(slot, 120 + distance, -1);
            queue_op(KIND_FILL, base, 0, 10, 1'b1, -1);
            queue_idle(6);
          end
          default: begin
            queue_arm(slot, 120 + distance, 170);
            queue_op(KIND_FILL, base, 0, 10, 1'b1, -1);
            queue_idle(6);
          end
        endcase

        // First operation: a check that commits or is rejected elsewhere, or a fill
        // that the lane applies or not
        if (variant < 2) queue_new(base + 1, slot, 3, 1, slot, 10, 20, commit == 1, 1);
        else queue_op(KIND_FILL, base, 0, 10, commit == 1, -1);
        queue_idle(distance - 1);

        // Second operation: a check or a read, then a read from the RAM
        if (distance % 2 == 0) queue_read(slot);
        else queue_new(base + 2, slot, 3, 0, slot, 10, 1, 1'b1, -1);
        queue_idle(6);
        queue_read(slot);
        wait_drained();
        case_count++;
      end
      $display(
          "  %s, first operation %s: %0d errors so far",
          (variant == 0) ? "single flip in its write" : (variant == 1) ? "double flip in its write" : (variant == 2) ? "corrected word met" : "uncorrectable word met",
          commit ? "committed" : "not committed", errors);
    end
  end
  expect_ecc_counts(start, case_count - 6, 12, 12, 0);
  expect_injections(start, case_count - 6, "distances");
  finish_test("ecc_distances", errors_at_start);
endtask

// Injection timing: writes already in flight, two writes in a row, writes that do not
// happen, other tables and lanes, cancelling positions, disarming and re-arming
task automatic test_ecc_injection();
  int unsigned errors_at_start;
  ecc_counts_t start;
  ecc_counts_t part;
  pl_inject_t  value;
  errors_at_start = errors;
  start = ecc_counts();
  $display("test ecc injection: arming against writes in flight");
  part = ecc_counts();
  reset_all();
  set_account_limits(4, 64'hFFFF_FFFF, 64'hFFFF_FFFF);
  for (int lead = 0; lead < 5; lead++) begin
    int unsigned slot;
    slot = 2 + 2 * lead;
    queue_write(slot, 4, slot, 1000, 1000, 0);
    queue_idle(2);
    queue_new(10 * lead, slot, 4, 0, slot, 10, 10, 1'b1, 1);
    queue_idle(lead);
    queue_arm(slot, 7, 8);
    queue_idle(8);
    queue_new(10 * lead + 1, slot, 4, 0, slot, 10, 10, 1'b1, -1);
    queue_idle(6);
    queue_read(slot);
    wait_drained();
    $display("  arming %0d cycles after the write's request: %0d errors so far", lead + 1, errors);
  end

  expect_injections(part, 5, "arming against writes in flight");
  $display("test ecc injection: one write per arming");
  part = ecc_counts();
  for (int gap = 0; gap < 4; gap++) begin
    int unsigned slot;
    slot = 20 + 2 * gap;
    queue_write(slot, 4, slot, 1000, 1000, 0);
    queue_arm(slot, 9, -1);
    queue_new(100 + 10 * gap, slot, 4, 0, slot, 10, 10, 1'b1, 1);
    queue_idle(gap);
    queue_new(101 + 10 * gap, slot, 4, 1, slot, 10, 10, 1'b1, 1);
    queue_idle(6);
    queue_read(slot);
    wait_drained();
  end

  expect_injections(part, 4, "one write per arming");
  $display("test ecc injection: a rejected check on a clean word does not take the flips");
  part = ecc_counts();
  queue_write(40, 4, 40, 1000, 1000, 0);
  queue_arm(40, 11, -1);
  queue_new(200, 40, 4, 0, 40, 10, 10, 1'b0, 1);
  queue_read(40);
  queue_new(201, 40, 4, 0, 40, 10, 10, 1'b1, 1);
  queue_idle(6);
  queue_read(40);
  wait_drained();

  expect_injections(part, 1, "a rejected check");
  $display("test ecc injection: other tables, the other lane, equal positions, disarming");
  part = ecc_counts();
  value = slot_injection(42, 12, 13);
  value.table_id = MEM_ENTRY;
  queue_inject(value);
  queue_write(42, 4, 42, 1000, 1000, 0);
  value.table_id = MEM_FREE;
  queue_inject(value);
  queue_write(42, 4, 42, 1000, 1000, 0);
  queue_arm(43, 12, 13);
  queue_write(42, 4, 42, 1000, 1000, 0);
  queue_write(43, 4, 43, 1000, 1000, 0);
  queue_idle(4);
  queue_arm(44, 14, 14);
  queue_write(44, 4, 44, 1000, 1000, 0);
  queue_idle(4);
  queue_arm(46, 15, 16);
  queue_inject('0);
  queue_idle(2);
  queue_write(46, 4, 46, 1000, 1000, 0);
  queue_idle(6);
  for (int s = 42; s <= 46; s++) queue_read(s);
  wait_drained();

  expect_injections(part, 2, "other tables, the other lane, equal positions, disarming");

  // The done of one arming clears every value written before it, so a second arming
  // takes the second write when written before the first write's decision or after
  // the done, the first write when written in the three cycles between
  $display("test ecc injection: re-arming around a done");
  part = ecc_counts();
  for (int gap = 2; gap <= 6; gap++) begin
    int unsigned first_slot;
    int unsigned second_slot;
    first_slot  = 52 + 2 * (gap - 2);
    second_slot = first_slot + 1;
    queue_write(first_slot, 4, first_slot, 1000, 1000, 0);
    queue_write(second_slot, 4, second_slot, 1000, 1000, 0);
    queue_idle(4);
    queue_arm(first_slot, 20, -1);
    queue_new(300 + 10 * gap, first_slot, 4, 0, first_slot, 10, 10, 1'b1, 1);
    queue_idle(gap);
    queue_arm(second_slot, 21, 22);
    queue_idle(6);
    queue_new(301 + 10 * gap, second_slot, 4, 0, second_slot, 10, 10, 1'b1, 1);
    queue_idle(6);
    queue_read(first_slot);
    queue_read(second_slot);
    queue_inject('0);
    wait_drained();
    $display("  second arming %0d cycles after the first write's request: %0d errors so far",
             gap + 1, errors);
  end

  expect_injections(part, 7, "re-arming around a done");

  // A new arming written in the cycle before another arming's done reaches a write one
  // cycle after the done, in either lane, unless it repeats the value that took the flips
  $display("test ecc injection: re-arming in the cycle before a done");
  part = ecc_counts();
  for (int target = 0; target < 3; target++) begin
    int unsigned first_slot;
    int unsigned second_slot;
    first_slot  = 30 + 4 * target;
    second_slot = (target == 0) ? first_slot + 2 : (target == 1) ? first_slot + 1 : first_slot;
    queue_write(first_slot, 4, first_slot, 1000, 1000, 0);
    queue_write(second_slot, 4, second_slot, 1000, 1000, 0);
    queue_idle(4);
    queue_arm(first_slot, 23, -1);
    queue_new(400 + 10 * target, first_slot, 4, 0, first_slot, 10, 10, 1'b1, 1);
    queue_new(401 + 10 * target, second_slot, 4, 1, second_slot, 10, 10, 1'b1, 1);
    queue_idle(2);
    if (target == 2) queue_arm(first_slot, 23, -1);
    else queue_arm(second_slot, 24, 25);
    queue_idle(6);
    queue_read(first_slot);
    queue_read(second_slot);
    queue_inject('0);
    wait_drained();
    $display(
        "  second arming %s: %0d errors so far",
        (target == 0) ? "in the same lane" : (target == 1) ? "in the other lane" : "repeating the first",
        errors);
  end
  expect_injections(part, 5, "re-arming in the cycle before a done");
  check_model_sums();
  expect_ecc_counts(start, 24, 9, 12, 0);
  finish_test("ecc_injection", errors_at_start);
endtask

// Repairs: every field from the request, right behind other operations on the slot,
// with injected flips, and read back by the operations behind it
task automatic test_ecc_repair();
  int unsigned errors_at_start;
  ecc_counts_t start;
  errors_at_start = errors;
  start = ecc_counts();
  $display("test ecc repair: repairs at each distance behind a commit on the slot");
  reset_all();
  set_account_limits(5, 64'hFFFF_FFFF, 64'hFFFF_FFFF);
  set_account_limits(6, 64'hFFFF_FFFF, 64'hFFFF_FFFF);
  for (int distance = 1; distance <= 5; distance++) begin
    int unsigned slot;
    slot = 2 * distance + 1;
    queue_write(slot, 5, slot, 1000, 1000, 0);
    queue_new(10 * distance, slot, 5, 0, slot, 10, 100, 1'b1, 1);
    queue_idle(6);
    queue_new(10 * distance + 1, slot, 5, 1, slot, 10, 100, 1'b1, 1);
    queue_idle(distance - 1);

    // Held quantities that differ from the orders are written as given
    queue_repair(slot, 6, 60 + distance, 300, 400, -7, 11 * distance, 13 * distance);
    queue_new(10 * distance + 2, slot, 6, 0, 60 + distance, 10, 308 - 11 * distance, 1'b1, 0);
    queue_new(10 * distance + 3, slot, 6, 0, 60 + distance, 10, 307 - 11 * distance, 1'b1, 1);
    queue_idle(6);
    queue_read(slot);
    wait_drained();
  end

  $display("test ecc repair: repairs of uncorrectable words and with injected flips");
  for (int k = 0; k < 4; k++) begin
    int unsigned slot;
    slot = 20 + 2 * k;
    queue_write(slot, 5, slot, 1000, 1000, 0);
    queue_arm(slot, 30 + k, 200 + k);
    queue_new(100 + 10 * k, slot, 5, 0, slot, 10, 100, 1'b1, 1);
    queue_idle(6);
    queue_read(slot);
    if (k >= 2) queue_arm(slot, 60 + k, (k == 3) ? 61 + k : -1);
    queue_repair(slot, 5, slot, 1000, 1000, 0, -1, -1);
    queue_idle(k);
    queue_read(slot);
    queue_idle(6);
    queue_read(slot);
    queue_idle(6);
    queue_read(slot);
    wait_drained();
  end
  expect_ecc_counts(start, 6, 1, 5, 9);
  expect_injections(start, 6, "repairs");
  finish_test("ecc_repair", errors_at_start);
endtask

// One injection register write or repair in random traffic. Broken slots are
// repaired with the held quantities of their orders, others sometimes with more, but
// never less, or releases would take them below zero.
function automatic void random_ecc_step(int unsigned slot_count, int unsigned account_count);
  int broken;
  broken = -1;
  for (int s = 0; s < int'(slot_count); s++)
  if ($countones(slots[s].flips) > 1 || slots[s].diverged) broken = s;
  if (broken >= 0 && chance(40)) begin
    queue_idle(3);
    queue_repair(broken, slots[broken].account, slots[broken].symbol, 50 + rand_below(400),
                 50 + rand_below(400), signed32(slots[broken].position), -1, -1);
  end else if (chance(85)) begin
    pl_inject_t value;
    int         first;
    int         second;
    first  = rand_below(CODE_BITS);
    second = chance(30) ? (chance(5) ? first : rand_below(CODE_BITS)) : -1;
    value  = slot_injection(rand_below(slot_count), first, second);
    if (chance(4)) value.table_id = MEM_ENTRY;
    if (chance(4)) value.armed = 1'b0;
    queue_inject(value);
  end else begin
    int unsigned slot;
    slot = rand_below(slot_count);
    queue_idle(3);
    queue_repair(slot, rand_below(account_count), slot, 50 + rand_below(400), 50 + rand_below(400),
                 signed32(slots[slot].position), -1 - rand_below(200), -1 - rand_below(200));
  end
endfunction
