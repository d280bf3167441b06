// Memory protection top-level tests: single-bit errors read by every kind of operation

#include <algorithm>

#include "pl_tb_ecc.h"

namespace pl {

namespace {

// First, middle and last data bit, first and last check bit
int flip_position(int table, int round) {
  int n = kMemDataBits[table];
  const int positions[] = {0, n / 2, n - 1, n, n + kMemCheckBits[table] - 1};
  return positions[round % 5];
}

const Sent& place(Env& env, int port, int slot, int session, const char* what) {
  const Sent& s = transact(env, port, ecc_order(slot, 0, 10, session));
  expect_reason(env, s, RSN_NONE, what);
  env.wait_quiet(4000);
  return s;
}

void plant_slot(Env& env, int slot, int position) {
  arm_injection(env, MEM_SLOT, lane_of(slot), lane_index(slot), position);
  write_slot(env, slot, slot_account(slot), slot_symbol(slot), 1000000, 1000000, env.model->slot(slot).position);
  injection_landed(env, "slot word planted by a slot write");
}

void plant_entry(Env& env, const Sent& order, int position) {
  uint32_t h = token_handle(order.rsp.token);
  arm_injection(env, MEM_ENTRY, lane_of(h), lane_index(h), position);
  dc_answer(env, ecc_record(DC_ACK, order, order.intent.qty, 0));
  injection_landed(env, "entry planted by an ACK");
}

// Lets the scrubber run at one read a cycle until the counter of the word's table rises
void scrub_until(Env& env, int lane, int table, const MemCounts& before) {
  env.write(DESK, reg::SCRUB_INTERVAL, 1);
  uint64_t start = env.cycle;
  while (env.cycle - start < 80000 && !env.hung) {
    env.run(2000);
    if (env.read(DESK, mem_count_addr(lane, table, false)) != before.value[lane][table][0]) break;
  }
  env.write(DESK, reg::SCRUB_INTERVAL, 0);
  env.run(200);
  report.info("[%8llu] scrub read the word within %llu cycles at SCRUB_INTERVAL 1", (unsigned long long)env.cycle,
              (unsigned long long)(env.cycle - start));
}

// Holds a session behind a started filler so that the next message on it waits unstarted
struct Held {
  int session = 2;
  uint64_t lag = 0;
};

Held hold_session(Env& env, int filler_port, int filler_slot, int session) {
  Held held;
  held.session = session;
  held.lag = env.model->lag;
  env.model->lag = ~0ULL >> 2;
  env.sessions[session].egress.hold = true;
  env.send(filler_port, ecc_order(filler_slot, 0, 5, session));
  env.run(80);
  return held;
}

// Trips the port of the held message, which is marked dead and unwound, then releases the session
void kill_held(Env& env, Held& held, int port) {
  env.write(DESK, reg::TRIP, uint32_t(scope_of_port(port)));
  env.run(120);
  env.sessions[held.session].egress.hold = false;
  env.model->lag = held.lag;
  env.wait_quiet(6000);
  env.model->settle(env.cycle);
  two_key_reset(env, scope_of_port(port));
  arm(env, scope_of_port(port));
}

void slot_cases(Env& env, int* round) {
  const char* readers[] = {"new order", "replace", "fill", "unwind", "table read", "scrub read"};
  for (int k = 0; k < 6 && !env.hung; k++, (*round)++) {
    int slot = 20 + 2 * k + (k & 1);
    int lane = lane_of(slot);
    int port = 1 + k;
    int position = flip_position(MEM_SLOT, *round);
    char what[96];
    std::snprintf(what, sizeof what, "slot %d bit %d read by %s", slot, position, readers[k]);
    report.info("[%8llu] single flip: %s", (unsigned long long)env.cycle, what);
    MemCounts before, after;
    if (k == 0) {
      plant_slot(env, slot, position);
      before = read_counts(env);
      place(env, port, slot, 0, what);
    } else if (k == 1 || k == 2) {
      const Sent& order = place(env, port, slot, 0, "order before the plant");

      // Acknowledge the order first, because a replace behind a pending new order is ORDER_STATE
      if (k == 1) dc_answer(env, ecc_record(DC_ACK, order, order.intent.qty, 0));
      plant_slot(env, slot, position);
      before = read_counts(env);
      if (k == 1) {
        const Sent& s = transact(env, port, replace_of(order.intent, order.rsp.token, order.intent.price, 20));
        expect_reason(env, s, RSN_NONE, what);
      } else {
        dc_answer(env, ecc_record(DC_FILL, order, 1, 1));
      }
      env.wait_quiet(4000);
    } else if (k == 3) {
      before = read_counts(env);
      Held held = hold_session(env, 15, 63, 2);
      arm_injection(env, MEM_SLOT, lane, lane_index(slot), position);
      env.send(port, ecc_order(slot, 0, 10, 2));
      env.run(80);
      kill_held(env, held, port);
      injection_landed(env, "slot word planted by a lane pass");
    } else if (k == 4) {
      plant_slot(env, slot, position);
      before = read_counts(env);
      uint32_t data[8];
      ecc_table_read(env, TABLE_SLOT, slot, data);
    } else {
      plant_slot(env, slot, position);
      before = read_counts(env);
      scrub_until(env, lane, MEM_SLOT, before);
    }
    after = read_counts(env);
    expect_counts(env, before, after, lane, MEM_SLOT, false, 1, what);
    expect_clean(env, TABLE_SLOT, slot, what);
  }
}

void entry_cases(Env& env, int* round) {
  const char* readers[] = {"cancel", "replace", "fill", "unwind", "missed-deadline report", "walk read", "table read",
                           "scrub read"};
  for (int k = 0; k < 8 && !env.hung; k++, (*round)++) {
    int slot = 40 + 2 * k + (k & 1);
    int port = 1 + k;
    int position = flip_position(MEM_ENTRY, *round);
    int account = slot_account(slot);
    if (k == 4) env.write(DESK, reg::ACK_TIMEOUT, 3000);
    const Sent& order = place(env, port, slot, 1, "order before the plant");
    uint32_t h = token_handle(order.rsp.token);
    int lane = lane_of(h);
    char what[96];
    std::snprintf(what, sizeof what, "entry %u bit %d read by %s", h, position, readers[k]);
    report.info("[%8llu] single flip: %s", (unsigned long long)env.cycle, what);
    MemCounts before, after;
    if (k == 3 || k == 4) {
      // The flip lands on a cancel's own write, so that its unwind or its report is the first reader
      dc_answer(env, ecc_record(DC_ACK, order, order.intent.qty, 0));
      before = read_counts(env);
      Held held;
      if (k == 3) held = hold_session(env, 15, 63, 1);
      arm_injection(env, MEM_ENTRY, lane, lane_index(h), position);
      env.send(port, cancel_of(order.rsp.token, 1));
      if (k == 3) {
        env.run(80);
        kill_held(env, held, port);
      } else {
        env.wait_quiet(4000);
        env.run(3600);
        env.model->settle(env.cycle);
        expect_scope(env, scope_of_account(account), SCOPE_TRIPPED, "missed cancel deadline");
        two_key_reset(env, scope_of_account(account));
        arm(env, scope_of_account(account));
        env.write(DESK, reg::ACK_TIMEOUT, 0);
      }
      injection_landed(env, "entry planted by a cancel");
    } else {
      plant_entry(env, order, position);
      before = read_counts(env);
      if (k == 0) {
        expect_reason(env, transact(env, port, cancel_of(order.rsp.token, 1)), RSN_NONE, what);
      } else if (k == 1) {
        const Sent& s = transact(env, port, replace_of(order.intent, order.rsp.token, order.intent.price, 20));
        expect_reason(env, s, RSN_NONE, what);
      } else if (k == 2) {
        dc_answer(env, ecc_record(DC_FILL, order, 2, 2));
      } else if (k == 5) {
        int scope = scope_of_account(account);
        uint32_t action_addr = reg::KILL_ACTION + (scope >= 32 ? 4 : 0);
        env.write(DESK, action_addr, 1u << (scope % 32));
        env.write(DESK, reg::TRIP, uint32_t(scope_of_account(account)));
        env.run(200);
        wait_walk(env, 200000);
        env.wait_quiet(8000);
        two_key_reset(env, scope_of_account(account));
        arm(env, scope_of_account(account));
        env.write(DESK, action_addr, 0);
      } else if (k == 6) {
        uint32_t data[8];
        ecc_table_read(env, TABLE_ORDER, h, data);
      } else {
        scrub_until(env, lane, MEM_ENTRY, before);
      }
      env.wait_quiet(4000);
    }
    after = read_counts(env);
    expect_counts(env, before, after, lane, MEM_ENTRY, false, 1, what);
    expect_clean(env, TABLE_ORDER, h, what);
  }
}

// One handle freed and taken again in lane 0, its free-list word planted at each push
void free_list_cases(Env& env, int* round) {
  const int slot = 2;
  const Sent* order = &place(env, 3, slot, 3, "order before the free-list rounds");
  for (int k = 0; k < 5 && !env.hung; k++, (*round)++) {
    uint32_t h = token_handle(order->rsp.token);
    int position = flip_position(MEM_FREE, *round);
    char what[96];
    std::snprintf(what, sizeof what, "free-list word of handle %u bit %d read by a new order", h, position);
    report.info("[%8llu] single flip: %s", (unsigned long long)env.cycle, what);
    arm_injection(env, MEM_FREE, lane_of(h), 0, position);
    dc_answer(env, ecc_record(DC_EXCH_REJECT, *order, order->intent.qty, 0));
    injection_landed(env, "free-list word planted by a push");
    MemCounts before = read_counts(env);
    order = &place(env, 3, slot, 3, what);
    uint32_t taken = token_handle(order->rsp.token);
    if (taken != h)
      report.fail(env.cycle, "%s: the new order took handle %u, but handle %u was the only one free in lane %d",
                  what, taken, h, lane_of(h));
    MemCounts after = read_counts(env);
    expect_counts(env, before, after, lane_of(h), MEM_FREE, false, 1, what);
  }
}

void scenario_ecc_single(Env& env) {
  if (!ecc_start(env, 0)) return;
  int round = 0;
  free_list_cases(env, &round);
  slot_cases(env, &round);
  entry_cases(env, &round);
  uint32_t status = env.read(DESK, reg::STATUS);
  if (status & reg::STATUS_MEM_ERROR) report.fail(env.cycle, "STATUS[5] set by single-bit errors alone");
  if (mem_error(env)) report.fail(env.cycle, "MEM_ERROR set by single-bit errors alone");
  readback_slots(env, 64);
  check_ring(env);
  check_stats(env);
}

}  // namespace

void ecc_single_scenarios(std::vector<ScenarioEntry>& list) { list.push_back({"ecc-single", scenario_ecc_single}); }

}  // namespace pl
