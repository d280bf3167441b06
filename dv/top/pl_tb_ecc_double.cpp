// Memory protection top-level tests: double-bit errors, the error walkthroughs and random injection

#include <algorithm>

#include "pl_tb_ecc.h"

namespace pl {

namespace {

// Two check bits give a syndrome known without the matrix
int check_bit(int table, int j) { return kMemDataBits[table] + j; }
uint32_t check_syndrome(int j, int k) { return (1u << j) | (1u << k); }

const Sent& place(Env& env, int port, int slot, int session, const char* what, uint32_t qty = 10) {
  const Sent& s = transact(env, port, ecc_order(slot, 0, qty, session));
  expect_reason(env, s, RSN_NONE, what);
  env.wait_quiet(4000);
  return s;
}

void plant_slot(Env& env, int slot, int first, int second) {
  arm_injection(env, MEM_SLOT, lane_of(slot), lane_index(slot), first, second);
  write_slot(env, slot, slot_account(slot), slot_symbol(slot), 1000000, 1000000, env.model->slot(slot).position);
  injection_landed(env, "slot word planted by a slot write");
}

void plant_entry(Env& env, const Sent& order, int first, int second) {
  uint32_t h = token_handle(order.rsp.token);
  arm_injection(env, MEM_ENTRY, lane_of(h), lane_index(h), first, second);
  dc_answer(env, ecc_record(DC_ACK, order, order.intent.qty, 0));
  injection_landed(env, "entry planted by an ACK");
}

}  // namespace

void slot_data(Env& env, int slot, uint32_t data[8]) {
  env.model->settle(env.cycle);
  const SlotState& s = env.model->slot(slot);
  uint32_t words[8] = {s.long_limit, s.short_limit, uint32_t(s.position), uint32_t(s.open_buy), uint32_t(s.open_sell),
                       uint32_t(s.account) | uint32_t(s.symbol) << 16, 0, 0};
  std::copy(words, words + 8, data);
}

void entry_data(Env& env, uint32_t handle, uint32_t data[8]) {
  env.model->settle(env.cycle);
  Order o = env.model->order_entry(handle);
  std::fill(data, data + 8, 0);
  data[0] = o.price;
  data[1] = o.qty;
  data[2] = o.filled;
  data[3] = o.new_price;
  data[4] = o.new_qty;
  data[5] = uint32_t(o.slot) | uint32_t(o.symbol) << 16;
  data[6] = uint32_t(o.account) | uint32_t(o.port) << 8 | uint32_t(o.session) << 16 | uint32_t(o.side) << 20 |
            uint32_t(o.price_tracked) << 21 | uint32_t(o.new_price_tracked) << 22 | uint32_t(o.state) << 24 |
            uint32_t(o.request) << 26 | uint32_t(o.request_expired) << 29 | uint32_t(o.cancel_expired) << 30 |
            uint32_t(o.cancel_gate) << 31;
  data[7] = o.generation | uint32_t(o.cancels) << 10;
}

// MEM_ERROR, STATUS[5] and exactly one new MEMORY_ERROR record naming the word
void expect_recorded(Env& env, int table, int lane, uint32_t index, int syndrome, size_t trips_before,
                     const char* what) {
  env.wait_quiet(4000);
  env.run(32);
  uint32_t value = mem_error(env);
  uint32_t want = 1u << 31 | uint32_t(table) << 28 | uint32_t(lane) << 24 | (index & 0x1FFF);
  uint32_t mask = 0xFFFFFFFFu & ~(0x1FFu << 13);
  if ((value & mask) != (want & mask))
    report.fail(env.cycle, "%s: MEM_ERROR reads 0x%08x, expected 0x%08x outside the syndrome", what, value, want);
  if (syndrome >= 0 && int((value >> 13) & 0x1FF) != syndrome)
    report.fail(env.cycle, "%s: MEM_ERROR syndrome 0x%03x, expected 0x%03x from the two check bits", what,
                (value >> 13) & 0x1FF, syndrome);
  if (!(env.read(DESK, reg::STATUS) & reg::STATUS_MEM_ERROR)) report.fail(env.cycle, "%s: STATUS[5] not set", what);
  uint32_t count = 0;
  auto trips = memory_trips(env, &count);
  if (trips.size() != trips_before + 1)
    report.fail(env.cycle, "%s: %zu MEMORY_ERROR records, expected %zu", what, trips.size(), trips_before + 1);
  else if (trips.back().scope != kScopeGlobal ||
           trips.back().detail != ((index & 0x1FFF) | uint32_t(lane) << 16 | uint32_t(table) << 17))
    report.fail(env.cycle, "%s: MEMORY_ERROR record names %s with detail 0x%08x", what,
                scope_name(trips.back().scope).c_str(), trips.back().detail);
  else
    report.info("[%8llu] %s: MEM_ERROR 0x%08x, one MEMORY_ERROR record on global", (unsigned long long)env.cycle, what,
                value);
}

size_t trip_count(Env& env) {
  uint32_t count = 0;
  return memory_trips(env, &count).size();
}

// Clears the record and resets global, refused while MEM_ERROR is held
void recover(Env& env, bool refused_first) {
  if (refused_first) {
    two_key_reset(env, kScopeGlobal);
    expect_scope(env, kScopeGlobal, SCOPE_TRIPPED, "reset of global with MEM_ERROR held");
  }
  clear_mem_error(env);
  if (mem_error(env)) report.fail(env.cycle, "MEM_ERROR not cleared by MEM_ERROR_CLEAR");
  wait_walk(env, 400000);
  two_key_reset(env, kScopeGlobal);
  expect_scope(env, kScopeGlobal, SCOPE_CANCEL_ONLY, "reset of global after the clear");
  arm(env, kScopeGlobal);
}

void repair_slot(Env& env, int slot) {
  uint32_t data[8];
  slot_data(env, slot, data);
  uint32_t cmd = repair_write(env, DESK, TABLE_SLOT, slot, data);
  if (cmd & (reg::CMD_ERROR | reg::CMD_MEM_ERROR)) report.fail(env.cycle, "repair of slot %d refused: 0x%03x", slot, cmd);
}

void repair_entry(Env& env, uint32_t handle) {
  uint32_t data[8];
  entry_data(env, handle, data);
  uint32_t cmd = repair_write(env, DESK, TABLE_ORDER, handle, data);
  if (cmd & (reg::CMD_ERROR | reg::CMD_MEM_ERROR))
    report.fail(env.cycle, "repair of entry %u refused: 0x%03x", handle, cmd);
}

namespace {

// One double error per operation kind
void scenario_ecc_double(Env& env) {
  if (!ecc_start(env, 0)) return;
  uint32_t data[8];
  int j0 = 1, j1 = 4;
  uint32_t syndrome = check_syndrome(j0, j1);
  int cs0 = check_bit(MEM_SLOT, j0), cs1 = check_bit(MEM_SLOT, j1);
  int ce0 = check_bit(MEM_ENTRY, j0), ce1 = check_bit(MEM_ENTRY, j1);

  struct Case {
    const char* name;
    int table;
  };
  const Case cases[] = {{"new order on a slot word", MEM_SLOT},   {"replace on a slot word", MEM_SLOT},
                        {"replace on an entry", MEM_ENTRY},       {"cancel on an entry", MEM_ENTRY},
                        {"fill on an entry", MEM_ENTRY},          {"fill on a slot word", MEM_SLOT},
                        {"slot table write", MEM_SLOT},           {"release on an entry", MEM_ENTRY},
                        {"table read of a data and a check bit", MEM_ENTRY}};
  for (int k = 0; k < int(sizeof cases / sizeof cases[0]) && !env.hung; k++) {
    const char* what = cases[k].name;
    int slot = 8 + 2 * k + (k & 1);
    int port = 1 + k;
    int lane = lane_of(slot);
    report.info("[%8llu] double flip: %s", (unsigned long long)env.cycle, what);
    size_t trips = trip_count(env);
    const Sent* order = nullptr;
    if (k != 0 && k != 6) order = &place(env, port, slot, k & 3, "order before the plant");
    uint32_t h = order ? token_handle(order->rsp.token) : 0;
    if (cases[k].table == MEM_SLOT) plant_slot(env, slot, cs0, cs1);
    else if (k == 8) plant_entry(env, *order, 17, ce1);
    else plant_entry(env, *order, ce0, ce1);
    env.model->settle(env.cycle);
    Order entry_before = order ? env.model->order_entry(h) : Order();
    uint64_t notional_before = env.model->open_buy_notional(slot_account(slot));
    MemCounts before = read_counts(env);
    int index = cases[k].table == MEM_SLOT ? int(lane_index(slot)) : int(lane_index(h));
    int want_syndrome = int(syndrome);
    switch (k) {
      case 0: expect_reason(env, transact(env, port, ecc_order(slot, 0, 10, 0)), RSN_MEMORY_ERROR, what); break;
      case 1:
      case 2:
        expect_reason(env, transact(env, port, replace_of(order->intent, order->rsp.token, order->intent.price, 20)),
                      RSN_MEMORY_ERROR, what);
        break;
      case 3: expect_reason(env, transact(env, port, cancel_of(order->rsp.token, k & 3)), RSN_MEMORY_ERROR, what); break;
      case 4:
      case 5: dc_answer(env, ecc_record(DC_FILL, *order, 3, 3)); break;
      case 6: {
        slot_data(env, slot, data);
        uint32_t cmd = ecc_table_write(env, TABLE_SLOT, slot, data);
        if ((cmd & (reg::CMD_ERROR | reg::CMD_MEM_ERROR)) != (reg::CMD_ERROR | reg::CMD_MEM_ERROR))
          report.fail(env.cycle, "%s: TABLE_CMD 0x%03x, expected error and memory error", what, cmd);
        break;
      }
      case 7: {
        entry_data(env, h, data);
        env.table_write(DESK, TABLE_ORDER, h, data);
        if ((env.last_table_cmd & (reg::CMD_ERROR | reg::CMD_MEM_ERROR)) != (reg::CMD_ERROR | reg::CMD_MEM_ERROR))
          report.fail(env.cycle, "%s: TABLE_CMD 0x%03x, expected error and memory error", what, env.last_table_cmd);
        break;
      }
      case 8: {
        want_syndrome = -1;
        uint32_t cmd = ecc_table_read(env, TABLE_ORDER, h, data);
        if ((cmd & (reg::CMD_ERROR | reg::CMD_MEM_ERROR)) != (reg::CMD_ERROR | reg::CMD_MEM_ERROR))
          report.fail(env.cycle, "%s: TABLE_CMD 0x%03x, expected error and memory error", what, cmd);
        break;
      }
    }
    MemCounts after = read_counts(env);
    expect_counts(env, before, after, lane, cases[k].table, true, 1, what);
    expect_recorded(env, cases[k].table, lane, index, want_syndrome, trips, what);

    // Nothing changed: the entry, the slot through a raw read, the notional. A fill on a bad slot word changes
    // everything outside it
    env.model->settle(env.cycle);
    if (order) {
      Order now = env.model->order_entry(h);
      bool filled = k == 5;
      if (!filled && (now.state != entry_before.state || now.filled != entry_before.filled ||
                      now.request != entry_before.request || now.cancels != entry_before.cancels))
        report.fail(env.cycle, "%s: the model changed the entry", what);
      if (filled && now.filled != entry_before.filled + 3) report.fail(env.cycle, "%s: the fill was not applied", what);
      if (!filled && env.model->open_buy_notional(slot_account(slot)) != notional_before)
        report.fail(env.cycle, "%s: the account notional changed", what);
    }
    ecc_table_read(env, cases[k].table == MEM_SLOT ? TABLE_SLOT : TABLE_ORDER,
                   cases[k].table == MEM_SLOT ? uint32_t(slot) : h, data);
    readback_slots(env, 0);

    // Repair and recover, with the reset refused before the clear in the first case
    if (cases[k].table == MEM_SLOT) repair_slot(env, slot);
    else repair_entry(env, h);
    recover(env, k == 0);
    if (cases[k].table == MEM_SLOT) expect_clean(env, TABLE_SLOT, slot, what);
    else expect_clean(env, TABLE_ORDER, h, what);
  }

  // The free list: the only free handle of lane 0 dropped with its word
  {
    const char* what = "new order on a free-list word";
    size_t trips = trip_count(env);
    const Sent& order = place(env, 14, 30, 2, "order before the free-list plant");
    uint32_t h = token_handle(order.rsp.token);
    arm_injection(env, MEM_FREE, lane_of(h), 0, check_bit(MEM_FREE, 0), check_bit(MEM_FREE, 5));
    dc_answer(env, ecc_record(DC_EXCH_REJECT, order, order.intent.qty, 0));
    injection_landed(env, "free-list word planted by a push");
    MemCounts before = read_counts(env);
    expect_reason(env, transact(env, 14, ecc_order(30, 0, 10, 2)), RSN_MEMORY_ERROR, what);
    MemCounts after = read_counts(env);
    expect_counts(env, before, after, lane_of(h), MEM_FREE, true, 1, what);
    expect_recorded(env, MEM_FREE, lane_of(h), 0, int(check_syndrome(0, 5)), trips, what);
    recover(env, false);
    const Sent& next = place(env, 14, 30, 2, "order after the free-list word was dropped");
    if (token_handle(next.rsp.token) == h)
      report.fail(env.cycle, "%s: handle %u issued again after its free-list word was dropped", what, h);
  }

  readback_slots(env, 64);
  check_ring(env);
  check_stats(env);
}

// EW-1: a single flip in a free entry at the head of the free list, read by a walk read, a scrub read and a
// stale-token record in the cycle after the new order that takes the handle
void scenario_ecc_free_entry(Env& env) {
  Setup s;
  s.kill_action0 = 1u << (kScopeAccountBase + 9);
  if (!ecc_start(env, 0, s)) return;
  const int slot = 4;
  const int port = 2;

  // Idle latency from a new order's first beat to its decision
  int probe = env.send(port, ecc_order(6, 0, 1, 0));
  env.strategies[port].ingress.queue.back().not_before = env.cycle + 8;
  env.run_until([&] { return env.model->sent[probe].responded; }, 2000, "a latency probe");
  env.wait_quiet(4000);
  uint64_t order_latency = env.model->sent[probe].decision_cycle - env.model->sent[probe].first_cycle;
  int reached = -1000;
  int64_t shift = 0;
  for (int attempt = 0; attempt < 3 && reached != 1 && !env.hung; attempt++) {
    const Sent& old = place(env, port, slot, 0, "order whose handle is freed");
    uint32_t h = token_handle(old.rsp.token);
    int lane = lane_of(h);
    arm_injection(env, MEM_ENTRY, lane, lane_index(h), 100);
    dc_answer(env, ecc_record(DC_EXCH_REJECT, old, old.intent.qty, 0));
    injection_landed(env, "free entry planted by the free");

    // Walk read and scrub read of the free entry, each counted and neither written back
    MemCounts before = read_counts(env);
    env.write(DESK, reg::TRIP, uint32_t(scope_of_account(9)));
    env.run(100);
    wait_walk(env, 200000);
    MemCounts after = read_counts(env);
    expect_counts(env, before, after, lane, MEM_ENTRY, false, 1, "walk read of the free entry");
    two_key_reset(env, scope_of_account(9));
    arm(env, scope_of_account(9));
    before = read_counts(env);
    env.write(DESK, reg::SCRUB_INTERVAL, 1);
    uint64_t start = env.cycle;
    while (env.cycle - start < 80000 && !env.hung &&
           env.read(DESK, mem_count_addr(lane, MEM_ENTRY, false)) == before.value[lane][MEM_ENTRY][0])
      env.run(1000);
    env.write(DESK, reg::SCRUB_INTERVAL, 0);
    env.run(200);
    after = read_counts(env);
    if (after.value[lane][MEM_ENTRY][0] == before.value[lane][MEM_ENTRY][0])
      report.fail(env.cycle, "no scrub read of the free entry %u within 80,000 cycles at SCRUB_INTERVAL 1", h);
    uint32_t data[8];
    before = read_counts(env);
    ecc_table_read(env, TABLE_ORDER, h, data);
    after = read_counts(env);
    expect_counts(env, before, after, lane, MEM_ENTRY, false, 1, "free entry still flipped after the scrub");
    uint32_t generation = data[7] & 0x3FF;

    // A stale record alone reads the free entry, which is needed for its token check, and trips global
    env.wait_quiet(4000);
    before = read_counts(env);
    dc_answer(env, ecc_record(DC_FILL, old, 1, 1));
    env.run(64);
    after = read_counts(env);
    expect_counts(env, before, after, lane, MEM_ENTRY, false, 1, "stale record on the free entry");
    expect_scope(env, kScopeGlobal, SCOPE_TRIPPED, "stale record on the free entry");
    two_key_reset(env, kScopeGlobal);
    arm(env, kScopeGlobal);

    // The new order takes the handle; the stale record is decided one cycle later
    env.wait_quiet(4000);
    MemCounts timed = read_counts(env);
    env.run(64);
    uint64_t base = env.cycle + 200;
    int id = env.send(port, ecc_order(slot, 0, 10, 0));
    env.strategies[port].ingress.queue.back().not_before = base - order_latency;
    StreamSource::Item item;
    item.beats = pack_dc(ecc_record(DC_FILL, old, 1, 1));
    item.not_before = uint64_t(int64_t(base + 1 - env.model->dc_latency - 3) + shift);
    env.exchange.dropcopy.queue.push_back(item);
    env.run_until([&] { return env.model->sent[id].responded && env.exchange.dropcopy.depth() == 0; }, 4000,
                  "the order and the stale record");
    env.wait_quiet(4000);
    const Sent& fresh = env.model->sent[id];
    uint64_t record_decision = env.last_dropcopy_cycle + env.model->dc_latency;
    uint64_t decided = fresh.decision_cycle;

    // The record's trip kills the order on egress, and a KILLED reject from egress carries the stamp of its
    // marking, 2 cycles after the record. The order passed its lane when its unwind freed the handle with the
    // next generation, and it was then decided the idle latency after its first beat.
    bool taken = fresh.rsp.kind == RSP_ACK;
    if (!taken && fresh.rsp.reason == RSN_KILLED) {
      uint32_t now[8];
      ecc_table_read(env, TABLE_ORDER, h, now);
      bool passed = (now[7] & 0x3FF) == ((generation + 1) & 0x3FF);
      bool marked = fresh.decision_cycle == record_decision + 2;
      report.info("[%8llu] new order killed, stamped %llu, handle %u at generation %u after %u", (unsigned long long)env.cycle,
                  (unsigned long long)fresh.decision_cycle, h, now[7] & 0x3FF, generation);
      if (passed && marked) decided = fresh.first_cycle + order_latency;
    }
    reached = int(int64_t(record_decision) - int64_t(decided));
    report.info("[%8llu] stale record decided %d cycles after the new order", (unsigned long long)env.cycle, reached);

    // Move the record by the distance missed for the next attempt
    shift += 1 - reached;

    // The allocation, and the unwind after a kill, rewrite the entry whole over the flip
    if (taken && token_handle(fresh.rsp.token) != h)
      report.fail(env.cycle, "the new order took handle %u, but handle %u heads the free list of lane %d",
                  token_handle(fresh.rsp.token), h, lane);
    if (reached >= 1 && reached <= 4) {
      after = read_counts(env);
      expect_no_counts(env, timed, after, "stale record behind the allocation");
      expect_clean(env, TABLE_ORDER, h, "the new order's entry");
    }
    two_key_reset(env, kScopeGlobal);
    arm(env, kScopeGlobal);
    if (taken) dc_answer(env, ecc_record(DC_EXCH_REJECT, fresh, fresh.intent.qty, 0));
  }
  if (reached != 1) report.fail(env.cycle, "the stale record was never decided one cycle after the new order");
  check_ring(env);
  check_stats(env);
}

}  // namespace

void ecc_walk_scenarios(std::vector<ScenarioEntry>& list);

void ecc_double_scenarios(std::vector<ScenarioEntry>& list) {
  list.push_back({"ecc-double", scenario_ecc_double});
  list.push_back({"ecc-free-entry", scenario_ecc_free_entry});
  ecc_walk_scenarios(list);
  ecc_unseen_scenarios(list);
}

}  // namespace pl
