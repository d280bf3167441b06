// Memory protection top-level tests: reads the ports do not show, and records that write nothing

#include "pl_tb_ecc.h"

namespace pl {

namespace {

int check_bit(int table, int j) { return kMemDataBits[table] + j; }
uint32_t check_syndrome(int j, int k) { return (1u << j) | (1u << k); }

const Sent& place(Env& env, int port, int slot, int session, const char* what, uint32_t qty = 10) {
  const Sent& s = transact(env, port, ecc_order(slot, 0, qty, session));
  expect_reason(env, s, RSN_NONE, what);
  env.wait_quiet(4000);
  return s;
}

// Places the MEMORY_ERROR of a read the model cannot see from the newest record of the ring
void place_from_ring(Env& env) {
  uint32_t count = 0;
  auto trips = memory_trips(env, &count);
  if (trips.empty()) {
    report.fail(env.cycle, "no MEMORY_ERROR record in the event ring");
    return;
  }
  env.model->mem_place_trip(trips.back(), env.cycle);
}

// Records whose held quantity does not move change nothing in the slot word, so they must not write it
void scenario_ecc_quiet_writes(Env& env) {
  if (!ecc_start(env, 0)) return;
  struct Case {
    const char* what;
    int type;
    uint32_t new_qty;
  };
  const Case cases[] = {{"REPLACED to a larger quantity", DC_REPLACED, 11},
                        {"REPLACE_REJECT of a smaller quantity", DC_REPLACE_REJECT, 2}};
  for (int k = 0; k < 4 && !env.hung; k++) {
    const Case& c = cases[k % 2];
    int slot = 50 + k;
    int lane = lane_of(slot);
    int port = 3 + k;
    report.info("[%8llu] %s on slot %d in lane %d", (unsigned long long)env.cycle, c.what, slot, lane);
    const Sent& order = place(env, port, slot, 0, "order before the replace", 4);
    dc_answer(env, ecc_record(DC_ACK, order, order.intent.qty, 0));
    const Sent& replace = transact(env, port, replace_of(order.intent, order.rsp.token, order.intent.price, c.new_qty));
    expect_reason(env, replace, RSN_NONE, "replace before the answer");
    env.wait_quiet(4000);

    // Arm a flip of the slot word, then answer the replace
    arm_injection(env, MEM_SLOT, lane, lane_index(slot), 7);
    MemCounts before = read_counts(env);
    dc_answer(env, ecc_record(c.type, order, c.type == DC_REPLACED ? c.new_qty : order.intent.qty, 0));
    env.run(32);
    uint32_t bits = env.read(DESK, reg::INJECT_BITS);
    if (!(bits >> 31))
      report.fail(env.cycle, "%s on slot %d: INJECT_BITS disarmed (0x%08x), so the record wrote the slot word, "
                  "although it changes nothing in it (Reading a word)", c.what, slot, bits);
    disarm_injection(env);
    MemCounts after = read_counts(env);
    expect_no_counts(env, before, after, c.what);
    expect_clean(env, TABLE_SLOT, slot, c.what);
    readback_slots(env, 64);
  }
  check_ring(env);
  check_stats(env);
}

// Double errors met by a missed-deadline report, a scrub read and the unwind of a cancel
void report_case(Env& env) {
  const char* what = "missed-deadline report on an entry";
  const int slot = 45;
  const int port = 6;
  int account = slot_account(slot);
  size_t trips = trip_count(env);
  env.write(DESK, reg::ACK_TIMEOUT, 3000);
  const Sent& order = place(env, port, slot, 1, "order before the plant");
  dc_answer(env, ecc_record(DC_ACK, order, order.intent.qty, 0));
  uint32_t h = token_handle(order.rsp.token);
  int lane = lane_of(h);
  report.info("[%8llu] double flip: %s, handle %u", (unsigned long long)env.cycle, what, h);

  // The cancel's own write lands the flips, so that the report is the first reader
  MemCounts before = read_counts(env);
  arm_injection(env, MEM_ENTRY, lane, lane_index(h), check_bit(MEM_ENTRY, 2), check_bit(MEM_ENTRY, 6));
  expect_reason(env, transact(env, port, cancel_of(order.rsp.token, 1)), RSN_NONE, "cancel before the plant");
  injection_landed(env, "entry planted by a cancel");
  env.wait_quiet(4000);
  env.run(3600);
  MemCounts after = read_counts(env);
  expect_counts(env, before, after, lane, MEM_ENTRY, true, 1, what);
  expect_recorded(env, MEM_ENTRY, lane, lane_index(h), int(check_syndrome(2, 6)), trips, what);
  expect_scope(env, scope_of_account(account), SCOPE_ARMED, "account of a discarded report");
  env.write(DESK, reg::ACK_TIMEOUT, 0);

  // The desk writes the cancel back expired, because its report was discarded
  uint32_t data[8];
  entry_data(env, h, data);
  data[6] |= 1u << 30;
  uint32_t cmd = repair_write(env, DESK, TABLE_ORDER, h, data);
  if (cmd & (reg::CMD_ERROR | reg::CMD_MEM_ERROR)) report.fail(env.cycle, "repair of entry %u refused: 0x%03x", h, cmd);
  recover(env, false);
  expect_clean(env, TABLE_ORDER, h, what);
  dc_answer(env, ecc_record(DC_CANCELLED, order, 0, 0, 1));
}

void scrub_case(Env& env) {
  const char* what = "scrub read on a slot word";
  const int slot = 37;
  int lane = lane_of(slot);
  size_t trips = trip_count(env);
  report.info("[%8llu] double flip: %s, slot %d", (unsigned long long)env.cycle, what, slot);
  arm_injection(env, MEM_SLOT, lane, lane_index(slot), check_bit(MEM_SLOT, 3), check_bit(MEM_SLOT, 8));
  write_slot(env, slot, slot_account(slot), slot_symbol(slot), 1000000, 1000000, env.model->slot(slot).position);
  injection_landed(env, "slot word planted by a slot write");

  // A pass takes at least 8,192 cycles at interval 1, so the loop stops before a second read
  MemCounts before = read_counts(env);
  env.write(DESK, reg::SCRUB_INTERVAL, 1);
  uint64_t start = env.cycle;
  while (env.cycle - start < 80000 && !env.hung &&
         env.read(DESK, mem_count_addr(lane, MEM_SLOT, true)) == before.value[lane][MEM_SLOT][1])
    env.run(1000);
  env.write(DESK, reg::SCRUB_INTERVAL, 0);
  env.run(200);
  report.info("[%8llu] scrub read met the word within %llu cycles", (unsigned long long)env.cycle,
              (unsigned long long)(env.cycle - start));

  // The counter reads bring the model's scrub bounds up to date before the ring places the trip
  MemCounts after = read_counts(env);
  place_from_ring(env);
  expect_counts(env, before, after, lane, MEM_SLOT, true, 1, what);
  expect_recorded(env, MEM_SLOT, lane, lane_index(slot), int(check_syndrome(3, 8)), trips, what);
  repair_slot(env, slot);
  recover(env, false);
  expect_clean(env, TABLE_SLOT, slot, what);
}

void unwind_case(Env& env) {
  const char* what = "unwind of a cancel on an entry";
  const int slot = 47;
  const int port = 9;
  size_t trips = trip_count(env);
  const Sent& order = place(env, port, slot, 1, "order before the plant");
  dc_answer(env, ecc_record(DC_ACK, order, order.intent.qty, 0));
  uint32_t h = token_handle(order.rsp.token);
  int lane = lane_of(h);
  report.info("[%8llu] double flip: %s, handle %u", (unsigned long long)env.cycle, what, h);
  MemCounts before = read_counts(env);

  // Hold session 1 behind a started filler, so that the cancel waits unstarted, then trip its port
  uint64_t lag = env.model->lag;
  env.model->lag = ~0ULL >> 2;
  env.sessions[1].egress.hold = true;
  env.send(15, ecc_order(63, 0, 5, 1));
  env.run(80);
  arm_injection(env, MEM_ENTRY, lane, lane_index(h), check_bit(MEM_ENTRY, 0), check_bit(MEM_ENTRY, 5));
  int cancel = env.send(port, cancel_of(order.rsp.token, 1));
  env.run(80);
  env.write(DESK, reg::TRIP, uint32_t(scope_of_port(port)));
  env.run(200);
  env.sessions[1].egress.hold = false;
  env.model->lag = lag;
  env.wait_quiet(6000);
  expect_reason(env, env.model->sent[cancel], RSN_KILLED, "cancel killed on egress");
  injection_landed(env, "entry planted by the cancel's lane pass");
  place_from_ring(env);
  MemCounts after = read_counts(env);
  expect_counts(env, before, after, lane, MEM_ENTRY, true, 1, what);
  expect_recorded(env, MEM_ENTRY, lane, lane_index(h), int(check_syndrome(0, 5)), trips, what);

  // The order is still live with no cancel, as the desk knows it
  repair_entry(env, h);
  recover(env, false);
  two_key_reset(env, scope_of_port(port));
  arm(env, scope_of_port(port));
  expect_clean(env, TABLE_ORDER, h, what);
  readback_order(env, h);
  expect_reason(env, transact(env, port, cancel_of(order.rsp.token, 1)), RSN_NONE, "cancel after the repair");
  dc_answer(env, ecc_record(DC_CANCELLED, order, 0, 0, 1));
}

void scenario_ecc_double_unseen(Env& env) {
  if (!ecc_start(env, 0)) return;
  report_case(env);
  if (!env.hung) scrub_case(env);
  if (!env.hung) unwind_case(env);
  readback_slots(env, 64);
  check_ring(env);
  check_stats(env);
}

}  // namespace

void ecc_unseen_scenarios(std::vector<ScenarioEntry>& list) {
  list.push_back({"ecc-quiet-writes", scenario_ecc_quiet_writes});
  list.push_back({"ecc-double-unseen", scenario_ecc_double_unseen});
}

}  // namespace pl
