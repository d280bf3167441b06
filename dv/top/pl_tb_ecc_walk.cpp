// Memory protection top-level tests: the walk and unwind cases, scrubbing and random injection

#include <algorithm>
#include <set>

#include "pl_tb_ecc.h"

namespace pl {

namespace {

int check_bit(int table, int j) { return kMemDataBits[table] + j; }

const Sent& place(Env& env, int port, int slot, int session, const char* what, uint32_t qty = 10) {
  const Sent& s = transact(env, port, ecc_order(slot, 0, qty, session));
  expect_reason(env, s, RSN_NONE, what);
  env.wait_quiet(4000);
  return s;
}

uint32_t memory_records(Env& env) {
  uint32_t count = 0;
  return uint32_t(memory_trips(env, &count).size());
}

// Places the MEMORY_ERROR of an unseen read from the newest record of the ring
void place_from_ring(Env& env) {
  uint32_t count = 0;
  auto trips = memory_trips(env, &count);
  if (trips.empty()) {
    report.fail(env.cycle, "no MEMORY_ERROR record in the event ring");
    return;
  }
  env.model->mem_place_trip(trips.back(), env.cycle);
}

// EW-2: double errors in a live entry and a slot word under a cancel-on-kill walk of global
void scenario_ecc_walk(Env& env) {
  Setup s;
  s.kill_action1 = 1u << (kScopeGlobal - 32);
  if (!ecc_start(env, 0, s)) return;
  std::vector<const Sent*> live;
  for (int k = 0; k < 8; k++) live.push_back(&place(env, 1 + k, 10 + k, k % 4, "live order"));
  const Sent& victim = *live[3];
  uint32_t h = token_handle(victim.rsp.token);
  const int bad_slot = 40;

  // Plant the entry through an ACK and the slot word through a slot write
  arm_injection(env, MEM_ENTRY, lane_of(h), lane_index(h), 5, check_bit(MEM_ENTRY, 2));
  dc_answer(env, ecc_record(DC_ACK, victim, victim.intent.qty, 0));
  injection_landed(env, "entry planted by an ACK");
  arm_injection(env, MEM_SLOT, lane_of(bad_slot), lane_index(bad_slot), 33, 200);
  write_slot(env, bad_slot, slot_account(bad_slot), slot_symbol(bad_slot), 1000000, 1000000, 0);
  injection_landed(env, "slot word planted by a slot write");
  MemCounts before = read_counts(env);

  // A new order on the slot meets the first error: global trips and the walk reads the entry
  expect_reason(env, transact(env, 12, ecc_order(bad_slot, 0, 10, 1)), RSN_MEMORY_ERROR, "new order on the bad slot");
  env.run(100);
  if (!wait_walk(env, 400000)) return;
  env.wait_quiet(8000);
  MemCounts after = read_counts(env);
  uint32_t entry_reads = after.value[lane_of(h)][MEM_ENTRY][1] - before.value[lane_of(h)][MEM_ENTRY][1];
  uint32_t slot_reads = after.value[lane_of(bad_slot)][MEM_SLOT][1] - before.value[lane_of(bad_slot)][MEM_SLOT][1];
  report.info("[%8llu] walk done: %u uncorrectable entry reads, %u slot reads", (unsigned long long)env.cycle,
              entry_reads, slot_reads);
  if (entry_reads < 1) report.fail(env.cycle, "the walk never counted the uncorrectable entry of handle %u", h);
  if (slot_reads != 1) report.fail(env.cycle, "%u uncorrectable slot reads, expected 1", slot_reads);

  // Every live order but the bad entry's got its gate cancel
  env.model->settle(env.cycle);
  for (const Sent* o : live) {
    Order e = env.model->order_entry(token_handle(o->rsp.token));
    bool bad = o == &victim;
    if ((e.cancels != 0) == bad)
      report.fail(env.cycle, "handle %u: %d cancels after the walk, expected %s", token_handle(o->rsp.token),
                  e.cancels, bad ? "none for the uncorrectable entry" : "a gate cancel");
  }

  // The reset is refused with MEM_ERROR held. The desk repairs both words as they were, clears MEM_ERROR and
  // resets global, then trips the order's account with cancel-on-kill so that a new walk cancels it
  two_key_reset(env, kScopeGlobal);
  expect_scope(env, kScopeGlobal, SCOPE_TRIPPED, "reset of global with MEM_ERROR held");
  env.model->settle(env.cycle);
  Order o = env.model->order_entry(h);
  uint32_t data[8] = {o.price, o.qty, o.filled, o.new_price, o.new_qty,
                      uint32_t(o.slot) | uint32_t(o.symbol) << 16,
                      uint32_t(o.account) | uint32_t(o.port) << 8 | uint32_t(o.session) << 16 |
                          uint32_t(o.side) << 20 | uint32_t(o.state) << 24 | uint32_t(o.request) << 26,
                      o.generation};
  uint32_t cmd = repair_write(env, DESK, TABLE_ORDER, h, data);
  if (cmd & reg::CMD_ERROR) report.fail(env.cycle, "repair of entry %u refused: 0x%03x", h, cmd);
  const SlotState& sl = env.model->slot(bad_slot);
  uint32_t slot_words[8] = {sl.long_limit, sl.short_limit, uint32_t(sl.position), uint32_t(sl.open_buy),
                            uint32_t(sl.open_sell), uint32_t(sl.account) | uint32_t(sl.symbol) << 16, 0, 0};
  cmd = repair_write(env, DESK, TABLE_SLOT, bad_slot, slot_words);
  if (cmd & reg::CMD_ERROR) report.fail(env.cycle, "repair of slot %d refused: 0x%03x", bad_slot, cmd);
  expect_clean(env, TABLE_ORDER, h, "repaired entry");
  expect_clean(env, TABLE_SLOT, bad_slot, "repaired slot word");
  two_key_reset(env, kScopeGlobal);
  expect_scope(env, kScopeGlobal, SCOPE_TRIPPED, "reset of global after the repairs, before the clear");
  clear_mem_error(env);
  two_key_reset(env, kScopeGlobal);
  expect_scope(env, kScopeGlobal, SCOPE_CANCEL_ONLY, "reset of global after the clear");
  arm(env, kScopeGlobal);

  int account = victim.intent.account;
  int scope = scope_of_account(account);
  uint32_t action_addr = reg::KILL_ACTION + (scope >= 32 ? 4 : 0);
  uint32_t kept = scope >= 32 ? 1u << (kScopeGlobal - 32) : 0;
  env.write(DESK, action_addr, kept | 1u << (scope % 32));
  env.write(DESK, reg::TRIP, uint32_t(scope_of_account(account)));
  env.run(100);
  wait_walk(env, 400000);
  env.wait_quiet(8000);
  env.model->settle(env.cycle);
  if (!env.model->order_entry(h).cancels)
    report.fail(env.cycle, "the walk after the repair sent no gate cancel for handle %u", h);
  dc_answer(env, ecc_record(DC_CANCELLED, victim, 0, 0, 1));
  env.model->settle(env.cycle);
  if (env.model->order_entry(h).state != ORDER_FREE)
    report.fail(env.cycle, "handle %u not freed by the CANCELLED answer to its gate cancel", h);
  two_key_reset(env, scope_of_account(account));
  arm(env, scope_of_account(account));
  env.write(DESK, action_addr, kept);
  if (memory_records(env) != 1) report.fail(env.cycle, "MEMORY_ERROR records: %u, expected 1", memory_records(env));
  place(env, victim.port, victim.intent.slot, victim.intent.session, "order after the recovery");
  readback_slots(env, 64);
  check_ring(env);
  check_stats(env);
}

// EW-5: an unwind and a CANCELLED record on a slot word with a double error
void scenario_ecc_unwind(Env& env) {
  if (!ecc_start(env, 0)) return;
  const int slot = 21;
  const int port = 5;
  int account = slot_account(slot);
  write_smp_accounts(env, 1u << account);
  const Sent& resting = place(env, 6, slot, 0, "resting order on the slot");
  dc_answer(env, ecc_record(DC_ACK, resting, resting.intent.qty, 0));
  env.write(DESK, reg::PORT_BASE + port * reg::PORT_STRIDE + 0x14, 1);
  MemCounts before = read_counts(env);

  // The new order's own lane pass writes the slot word with the two flips; the port trip then kills it
  uint64_t lag = env.model->lag;
  env.model->lag = ~0ULL >> 2;
  env.sessions[2].egress.hold = true;
  env.send(15, ecc_order(63, 0, 5, 2));
  env.run(80);
  arm_injection(env, MEM_SLOT, lane_of(slot), lane_index(slot), check_bit(MEM_SLOT, 0), check_bit(MEM_SLOT, 7));
  int killed = env.send(port, ecc_order(slot, 0, 25, 2));
  env.run(80);
  env.write(DESK, reg::TRIP, uint32_t(scope_of_port(port)));
  env.run(200);
  env.sessions[2].egress.hold = false;
  env.model->lag = lag;
  env.wait_quiet(6000);
  expect_reason(env, env.model->sent[killed], RSN_KILLED, "new order killed on egress");
  injection_landed(env, "slot word planted by the killed order's lane pass");
  place_from_ring(env);

  // A CANCELLED record of the resting order meets the same word
  dc_answer(env, ecc_record(DC_CANCELLED, resting, 0, 0));
  env.run(64);
  MemCounts after = read_counts(env);
  expect_counts(env, before, after, lane_of(slot), MEM_SLOT, true, 2, "unwind and CANCELLED on the bad slot word");
  if (memory_records(env) != 1) report.fail(env.cycle, "MEMORY_ERROR records: %u, expected 1", memory_records(env));

  // Entry, port count, notional and ladder as if the slot word had been good
  readback_order(env, token_handle(resting.rsp.token));
  readback_slots(env, 0);
  readback_ladder(env, slot_symbol(slot), 0);
  // The slot word still holds the killed order's quantity, which the model never saw, so only the status is checked
  uint32_t data[8];
  env.table_read(DESK, TABLE_SLOT, slot, data);
  bool forwarded = false;
  env.model->settle(env.cycle);
  env.model->mem_table_result(TABLE_SLOT, slot, env.last_table_decision, &forwarded);
  uint32_t cmd = env.last_table_cmd;
  if ((cmd & (reg::CMD_ERROR | reg::CMD_MEM_ERROR)) != (reg::CMD_ERROR | reg::CMD_MEM_ERROR))
    report.fail(env.cycle, "slot %d read ended with TABLE_CMD 0x%03x, expected error and memory error", slot, cmd);
  if (data[3] != 35)
    report.fail(env.cycle, "slot %d raw open_buy %u, expected 35: the resting 10 and the killed order's 25, which "
                "neither the unwind nor the CANCELLED record may remove from the bad word", slot, data[3]);
  clear_mem_error(env);
  two_key_reset(env, kScopeGlobal);
  arm(env, kScopeGlobal);
  two_key_reset(env, scope_of_port(port));
  arm(env, scope_of_port(port));

  // Port 5 holds no handle in the lane after its unwind, so its quota of 1 lets one order through
  expect_reason(env, transact(env, port, ecc_order(slot + 2, 0, 5, 0)), RSN_NONE, "port count after the unwind");
  expect_reason(env, transact(env, port, ecc_order(slot + 4, 0, 5, 0)), RSN_QUOTA, "quota of 1 reached");
  env.model->settle(env.cycle);
  const SlotState& sl = env.model->slot(slot);
  uint32_t fix[8] = {sl.long_limit, sl.short_limit, uint32_t(sl.position), uint32_t(sl.open_buy),
                     uint32_t(sl.open_sell), uint32_t(sl.account) | uint32_t(sl.symbol) << 16, 0, 0};
  repair_write(env, DESK, TABLE_SLOT, slot, fix);
  expect_clean(env, TABLE_SLOT, slot, "repaired slot word");
  check_ring(env);
  check_stats(env);
}

// Scrubbing off: no read, no pass
void scenario_ecc_scrub_off(Env& env) {
  if (!ecc_start(env, 0)) return;
  const int slot = 0;
  arm_injection(env, MEM_SLOT, 0, 0, 9);
  write_slot(env, slot, slot_account(slot), slot_symbol(slot), 1000000, 1000000, 0);
  injection_landed(env, "slot word planted");
  uint32_t passes[2] = {checked_read(env, DESK, reg::SCRUB_PASSES), checked_read(env, DESK, reg::SCRUB_PASSES + 4)};
  MemCounts before = read_counts(env);
  env.run(40000);
  MemCounts after = read_counts(env);
  expect_no_counts(env, before, after, "40,000 cycles with SCRUB_INTERVAL 0");
  for (int lane = 0; lane < kLanes; lane++)
    if (checked_read(env, DESK, reg::SCRUB_PASSES + 4 * lane) != passes[lane])
      report.fail(env.cycle, "SCRUB_PASSES of lane %d moved with SCRUB_INTERVAL 0", lane);

  // Back on: the scrubber corrects the word within a pass at interval 1
  env.write(DESK, reg::SCRUB_INTERVAL, 1);
  uint64_t start = env.cycle;
  while (env.cycle - start < 80000 && !env.hung && env.read(DESK, mem_count_addr(0, MEM_SLOT, false)) == 0)
    env.run(1000);
  env.write(DESK, reg::SCRUB_INTERVAL, 0);
  env.run(200);
  MemCounts last = read_counts(env);
  expect_counts(env, after, last, 0, MEM_SLOT, false, 1, "scrub read at SCRUB_INTERVAL 1");
  expect_clean(env, TABLE_SLOT, slot, "scrubbed slot word");
}

// Random traffic with single flips planted in live slot words and entries of both lanes
void scenario_ecc_random(Env& env) {
  env.reset(8);
  Setup s;
  s.port_rate = 16384;
  s.port_depth = 8;
  s.long_limit = 400;
  s.short_limit = 400;
  if (!bring_up(env, s)) return;
  set_backpressure(env, env.opt.backpressure);
  for (int p = 0; p < kPorts; p++) start_traffic(env, p, env.opt.load);
  std::set<std::pair<int, uint32_t>> planted;
  uint64_t end = env.cycle + env.opt.cycles;
  uint64_t next = env.cycle + 500;
  int plants = 0, landed = 0, free_landed = 0;
  while (env.cycle < end && !env.hung) {
    env.run(50);
    if (env.cycle < next) continue;
    next = env.cycle + 400 + env.rng() % 400;

    // A word of a traded slot, of a live order or the next free-list push, in either lane, at a random codeword
    // bit. Every third plant is a free-list word.
    bool free_word = plants % 3 == 2;
    bool entry = !free_word && env.rng() % 2;
    int table = free_word ? MEM_FREE : entry ? MEM_ENTRY : MEM_SLOT;
    uint32_t index = 0;
    if (free_word) {
      index = uint32_t(env.rng() % 2);
    } else if (entry) {
      env.model->settle(env.cycle > 4000 ? env.cycle - 4000 : 0);
      std::vector<uint64_t> tokens = env.model->live_tokens(int(env.rng() % kPorts));
      if (tokens.empty()) continue;
      index = token_handle(tokens[env.rng() % tokens.size()]);
    } else {
      index = uint32_t(env.rng() % 64);
    }
    int position = int(env.rng() % mem_width(table));
    auto op = env.post_write(DESK, reg::INJECT_INDEX, (lane_index(index) & 0x1FFF) | uint32_t(lane_of(index)) << 16 |
                                                          uint32_t(table) << 28);
    env.post_write(DESK, reg::INJECT_BITS, 1u << 31 | 1u << 16 | uint32_t(position));
    plants++;

    // Wait for the landing, or give the word up after 2,000 cycles
    uint64_t give_up = env.cycle + 2000;
    bool done = false;
    while (env.cycle < give_up && !env.hung && !done) {
      env.run(100);
      auto read = env.post_read(DESK, reg::INJECT_BITS);
      env.run_until([&] { return read->done; }, 2000, "INJECT_BITS");
      done = !(read->rdata >> 31);
    }
    if (done) {
      landed++;
      if (free_word) free_landed++;
      else planted.insert({table, index});
    } else {
      env.write(DESK, reg::INJECT_BITS, 0);
    }
  }
  stop_traffic(env);
  env.wait_quiet(40000);
  set_backpressure(env, false);
  env.run(200);
  report.info("[%8llu] %d injections armed, %d landed, %d of them in the free list", (unsigned long long)env.cycle,
              plants, landed, free_landed);
  if (landed == 0) report.fail(env.cycle, "no injection landed under traffic");
  if (free_landed == 0) report.fail(env.cycle, "no free-list injection landed under traffic");

  // Every planted word is clean once read: the model bounds the first read's count, the second must add none
  for (const auto& word : planted) {
    uint32_t data[8];
    read_counts(env);
    ecc_table_read(env, word.first == MEM_SLOT ? TABLE_SLOT : TABLE_ORDER, word.second, data);
    read_counts(env);
    env.model->settle(env.cycle);
    bool free_entry = word.first == MEM_ENTRY && env.model->order_entry(word.second).state == ORDER_FREE;
    if (!free_entry) expect_clean(env, word.first == MEM_SLOT ? TABLE_SLOT : TABLE_ORDER, word.second, "planted word");
  }
  if (mem_error(env)) report.fail(env.cycle, "MEM_ERROR set by single-bit errors alone");
  readback_slots(env, s.slots);
  check_ring(env);
  check_stats(env);
}

}  // namespace

void ecc_walk_scenarios(std::vector<ScenarioEntry>& list) {
  list.push_back({"ecc-walk", scenario_ecc_walk});
  list.push_back({"ecc-unwind", scenario_ecc_unwind});
  list.push_back({"ecc-scrub-off", scenario_ecc_scrub_off});
  list.push_back({"ecc-random", scenario_ecc_random});
}

}  // namespace pl
