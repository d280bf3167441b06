// Kill controller top-level tests

#include <algorithm>

#include "pl_tb_scenarios.h"
#include "pl_tb_steps.h"

namespace pl {

namespace {

const char* kStateNames[] = {"ARMED", "TRIPPED", "CANCEL_ONLY", "3"};

// Reads a register and fails unless it answers OKAY with the value wanted under the mask
uint32_t expect_read(Env& env, int port, uint32_t addr, uint32_t mask, uint32_t want, const char* what) {
  int resp = 0;
  uint32_t got = env.read(port, addr, &resp);
  if (resp || (got & mask) != want)
    report.fail(env.cycle, "%s: 0x%04x reads 0x%08x %s, expected 0x%08x under mask 0x%08x", what, addr, got,
                resp ? "SLVERR" : "OKAY", want, mask);
  else
    report.info("[%8llu] %-48s 0x%08x", (unsigned long long)env.cycle, what, got);
  return got;
}

void expect_write(Env& env, int port, uint32_t addr, uint32_t data, int want, const char* what) {
  int resp = env.write(port, addr, data);
  if (resp != want)
    report.fail(env.cycle, "%s: %s write of 0x%08x to 0x%04x answered %s, expected %s", what,
                port == DESK ? "desk" : "safety", data, addr, resp ? "SLVERR" : "OKAY", want ? "SLVERR" : "OKAY");
  else
    report.info("[%8llu] %-48s %s", (unsigned long long)env.cycle, what, resp ? "SLVERR" : "OKAY");
}

// Scope state read straight from SCOPE_STATE, without the model
int raw_scope_state(Env& env, int scope) {
  uint32_t word = env.read(DESK, reg::SCOPE_STATE + 4 * (scope / 16));
  return (word >> (2 * (scope % 16))) & 3;
}

// Both keys in one cycle with the nonce read back, for use while the model is held back
uint32_t raw_keys(Env& env, int scope) {
  uint32_t nonce = env.read(DESK, reg::NONCE) & 0xFFFFFF;
  uint32_t key = (uint32_t(scope) << 24) | nonce;
  auto desk = env.post_write(DESK, reg::RESET_KEY, key);
  auto safety = env.post_write(SAFETY, reg::RESET_KEY, key);
  env.run_until([&] { return desk->done && safety->done; }, 2000, "reset keys");
  env.run(8);
  if (desk->resp || safety->resp) report.fail(env.cycle, "a reset key got SLVERR");
  report.info("[%8llu] both keys for %s written in cycle %llu with nonce 0x%06x", (unsigned long long)env.cycle,
              scope_name(scope).c_str(), (unsigned long long)desk->accept_cycle, nonce);
  return nonce;
}

// Every scope state register against the model
void compare_scopes(Env& env, const char* when) {
  env.model->settle(env.cycle);
  int tripped = 0;
  for (int scope = 0; scope < kScopes; scope++) {
    int got = read_scope_state(env, scope);
    int want = env.model->scope_state(scope);
    if (got != want)
      report.fail(env.cycle, "%s: %s reads %s, model has %s (Scopes)", when, scope_name(scope).c_str(),
                  kStateNames[got], kStateNames[want]);
    tripped += want == SCOPE_TRIPPED;
  }
  report.info("[%8llu] %s: all %d scope states match the model, %d tripped", (unsigned long long)env.cycle, when,
              kScopes, tripped);
}

// A storm of trips from every source that overflows the event ring queue
void scenario_ring_overflow(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  env.write(DESK, reg::ECHO_TIMEOUT, 200);

  // Orders of accounts 8 to 15 that the drop-copy anomalies name
  std::vector<std::pair<Msg, uint64_t>> victims;
  for (int a = 8; a < 16; a++) {
    Msg m = new_order(a, 0, 10, a % kSessions);
    const Sent& placed = transact(env, a, m);
    expect_reason(env, placed, RSN_NONE, "order for a drop-copy anomaly");
    victims.push_back({m, placed.rsp.token});
  }
  env.wait_quiet(4000);

  // Port watchdogs of ports 4 to 15, which then expire together after each common heartbeat
  const uint32_t timeout = 40;
  for (int p = 4; p < kPorts; p++) env.write(DESK, reg::WATCHDOG_BASE + 4 * p, timeout);

  // Ports 0 to 3 keep trading on every account, so the lane meets every account trip
  env.model->settle(env.cycle);
  for (int p = 0; p < 4; p++) {
    start_traffic(env, p, 0.08);
    env.strategies[p].traffic.slots.clear();
    for (int slot = 0; slot < 64; slot++) env.strategies[p].traffic.slots.push_back(slot);
  }
  std::vector<int> manual;
  for (int p = 4; p < kPorts; p++) manual.push_back(scope_of_port(p));
  for (int a = 4; a < 16; a++) manual.push_back(scope_of_account(a));
  for (int a = 20; a < 32; a++) manual.push_back(scope_of_account(a));

  report.info("[%8llu] storm: port watchdogs every 48 cycles, TRIP writes from both ports, drop-copy anomalies "
              "back to back, and echo faults on every session halfway", (unsigned long long)env.cycle);
  const uint64_t length = 1600;
  uint64_t start = env.cycle;
  uint64_t next_heartbeat = start;
  size_t manual_next = 0;
  size_t victim_next = 0;
  bool echo_faults = false;
  uint64_t desk_trips = 0, safety_trips = 0, anomalies = 0, bursts = 0;
  while (env.cycle < start + length && !env.hung) {
    if (env.cycle >= next_heartbeat) {
      Msg hb;
      hb.type = MSG_HEARTBEAT;
      for (int p = 4; p < kPorts; p++) env.send(p, hb);
      next_heartbeat += 48;
      bursts++;
    }
    for (int port : {DESK, SAFETY}) {
      if (!env.masters[port].idle()) continue;
      env.post_write(port, reg::TRIP, manual[manual_next++ % manual.size()]);
      (port == DESK ? desk_trips : safety_trips)++;
    }
    if (env.exchange.dropcopy.depth() < 2 && env.exchange.scheduled.empty()) {
      const auto& v = victims[victim_next++ % victims.size()];
      DcRecord r;
      r.type = DC_FILL;
      r.session = v.first.session;
      r.side = v.first.side;
      r.symbol = v.first.symbol + 1;
      r.token = v.second;
      r.price = v.first.price;
      r.qty = 1;
      r.cum = 1;
      env.send_dropcopy(r);
      anomalies++;
    }
    if (!echo_faults && env.cycle >= start + length / 2) {
      for (auto& session : env.sessions) session.faults.push_back(ECHO_CORRUPT);
      echo_faults = true;
    }
    env.tick();
  }
  stop_traffic(env);
  report.info("[%8llu] storm over: %llu heartbeat rounds, %llu desk and %llu safety TRIP writes, %llu drop-copy "
              "anomalies", (unsigned long long)env.cycle, (unsigned long long)bursts,
              (unsigned long long)desk_trips, (unsigned long long)safety_trips, (unsigned long long)anomalies);
  env.wait_quiet(40000);
  for (int p = 4; p < kPorts; p++) env.write(DESK, reg::WATCHDOG_BASE + 4 * p, 0);
  env.run(400);
  env.wait_quiet(20000);

  // The kill path and the scope latches never wait for the ring
  env.model->check_kill_bound(env.cycle);
  compare_scopes(env, "after the storm");
  for (int k = 0; k < kSessions; k++)
    if (env.model->scope_state(scope_of_session(k)) != SCOPE_TRIPPED)
      report.fail(env.cycle, "session %d was not tripped by its echo fault", k);
  env.model->settle(env.cycle);
  uint32_t nonce = env.read(DESK, reg::NONCE) & 0xFFFFFF;
  if (nonce != env.model->current_nonce())
    report.fail(env.cycle, "NONCE reads 0x%06x after the storm, model has 0x%06x (Two-key reset)", nonce,
                env.model->current_nonce());
  env.model->check_inhibit(env.init_done_cycle, env.cycle);

  // Written plus lost records match the model, with some lost
  check_ring(env, true);
  uint32_t lost = env.read(DESK, reg::RING_LOST);
  uint32_t status = env.read(DESK, reg::STATUS);
  report.info("[%8llu] RING_LOST %u, STATUS[3] %d", (unsigned long long)env.cycle, lost,
              bool(status & reg::STATUS_RING_OVERFLOW));
  if (lost == 0) report.fail(env.cycle, "the storm lost no event ring record, so the overflow was not reached");
  uint64_t low = 0, high = 0, cycles = 0;
  env.model->ring_loss_bounds(&low, &high, &cycles);
  report.info("[%8llu] the queue rule of 8 cycles loses %llu to %llu records", (unsigned long long)env.cycle,
              (unsigned long long)low, (unsigned long long)high);
  if (lost < low || lost > high)
    report.fail(env.cycle, "RING_LOST is %u, but the queue of 8 cycles loses %llu to %llu records (Event ring)", lost,
                (unsigned long long)low, (unsigned long long)high);
  if (!(status & reg::STATUS_RING_OVERFLOW)) report.fail(env.cycle, "STATUS[3] is low after the ring overflowed");

  // The kill controller still resets and re-arms, and the overflow flag stays
  int scope = scope_of_account(20);
  two_key_reset(env, scope);
  expect_scope(env, scope, SCOPE_CANCEL_ONLY, "after the storm and the two-key reset");
  arm(env, scope);
  expect_scope(env, scope, SCOPE_ARMED, "after ARM");
  check_ring(env, true);
  expect_read(env, DESK, reg::RING_LOST, 0xFFFFFFFF, lost, "RING_LOST unchanged by later records");
  expect_read(env, SAFETY, reg::STATUS, reg::STATUS_RING_OVERFLOW, reg::STATUS_RING_OVERFLOW,
              "STATUS[3] still set");

  // Reset clears the count and the flag
  report.info("[%8llu] reset after the overflow", (unsigned long long)env.cycle);
  env.reset(8);
  if (!bring_up(env, s)) return;
  expect_read(env, DESK, reg::RING_LOST, 0xFFFFFFFF, 0, "RING_LOST after reset");
  expect_read(env, DESK, reg::STATUS, reg::STATUS_RING_OVERFLOW, 0, "STATUS[3] after reset");
  env.write(DESK, reg::TRIP, scope_of_port(1));
  check_ring(env);
}

// A two-key reset of a walked scope is refused until the walk ends, by completion or by walk_timeout
void walk_phase(Env& env, int scope, int stalled, uint32_t walk_timeout) {
  int port = 7;
  int slot = 7;
  env.write(DESK, reg::WALK_TIMEOUT, walk_timeout);
  for (int i = 0; i < 12; i++) {
    const Sent& placed = transact(env, port, new_order(slot, i % 2, 5 + i, stalled));
    expect_reason(env, placed, RSN_NONE, "order on the session to be held");
  }
  for (int k = 0; k < kSessions; k++) {
    if (k == stalled) continue;
    const Sent& placed = transact(env, port, new_order(slot, 0, 3, k));
    expect_reason(env, placed, RSN_NONE, "order on another session");
  }
  env.wait_quiet(20000);
  env.model->settle(env.cycle);
  int held = env.model->live_orders_in_scope(scope, -1, stalled);
  report.info("[%8llu] %d live orders of %s on session %d, walk_timeout %u", (unsigned long long)env.cycle, held,
              scope_name(scope).c_str(), stalled, walk_timeout);
  if (held <= kSessionCredits)
    report.fail(env.cycle, "only %d orders on session %d, too few to keep the walk from completing", held, stalled);

  // Hold the session's egress, so its walk cannot complete. The model runs no events while the session is
  // held, because a message started on it completes only at release.
  uint64_t model_lag = env.model->lag;
  env.model->lag = ~0ULL >> 2;
  env.sessions[stalled].egress.hold = true;
  auto trip = env.post_write(DESK, reg::TRIP, scope);
  env.run_until([&] { return trip->done; }, 1000, "TRIP write");
  uint64_t trip_cycle = trip->accept_cycle;
  report.info("[%8llu] %s tripped with cancel-on-kill in cycle %llu, session %d held", (unsigned long long)env.cycle,
              scope_name(scope).c_str(), (unsigned long long)trip_cycle, stalled);

  // Make the keys well inside a short walk_timeout, which would otherwise end the walk first
  if (walk_timeout && walk_timeout < 400)
    report.fail(env.cycle, "--walk-timeout=%u leaves no time for keys during the walk, use 400 or more", walk_timeout);
  env.run(walk_timeout ? std::min<uint32_t>(1500, walk_timeout / 2) : 1500);

  // Keys during the walk are refused and leave the nonce alone
  expect_read(env, DESK, reg::STATUS, reg::STATUS_WALK_ACTIVE, reg::STATUS_WALK_ACTIVE, "STATUS[2] during the walk");
  uint32_t nonce = raw_keys(env, scope);
  int state = raw_scope_state(env, scope);
  uint32_t nonce_after = env.read(DESK, reg::NONCE) & 0xFFFFFF;
  if (state != SCOPE_TRIPPED)
    report.fail(env.cycle, "two-key reset of %s during its walk left it %s, expected TRIPPED (Two-key reset)",
                scope_name(scope).c_str(), kStateNames[state]);
  else
    report.info("[%8llu] reset of %s refused during the walk", (unsigned long long)env.cycle,
                scope_name(scope).c_str());
  if (nonce_after != nonce)
    report.fail(env.cycle, "NONCE moved from 0x%06x to 0x%06x on a refused reset", nonce, nonce_after);
  if (walk_timeout && env.cycle >= trip_cycle + 3 + walk_timeout)
    report.fail(env.cycle, "the keys during the walk ended %llu cycles after the trip, past walk_timeout %u",
                (unsigned long long)(env.cycle - trip_cycle), walk_timeout);

  if (walk_timeout) {
    // The timeout ends the walk while the session is still held, and the reset then succeeds
    uint64_t end = trip_cycle + 3 + walk_timeout;
    if (env.cycle + 64 < end) env.run(end + 64 - env.cycle);
    report.info("[%8llu] %llu cycles after the trip, walk_timeout %u", (unsigned long long)env.cycle,
                (unsigned long long)(env.cycle - trip_cycle), walk_timeout);
    expect_read(env, DESK, reg::STATUS, reg::STATUS_WALK_ACTIVE, 0, "STATUS[2] after the walk timeout");
    raw_keys(env, scope);
    state = raw_scope_state(env, scope);
    if (state != SCOPE_CANCEL_ONLY)
      report.fail(env.cycle, "two-key reset of %s after the walk timeout left it %s, expected CANCEL_ONLY "
                  "(Mass-cancel walk)", scope_name(scope).c_str(), kStateNames[state]);
    env.sessions[stalled].egress.hold = false;
    env.wait_quiet(40000);
    env.model->lag = model_lag;
    expect_scope(env, scope, SCOPE_CANCEL_ONLY, "after the walk timeout and the two-key reset");
  } else {
    // Only completion ends the walk, after the session is released
    env.sessions[stalled].egress.hold = false;
    env.wait_quiet(40000);
    env.model->lag = model_lag;
    expect_scope(env, scope, SCOPE_TRIPPED, "after the refused reset");
    wait_walk(env, 200000);
    env.wait_quiet(40000);
    env.model->settle(env.cycle);
    int left = env.model->live_orders_in_scope(scope);
    if (left)
      report.fail(env.cycle, "%d live orders of %s have no cancel after the walk (Mass-cancel walk)", left,
                  scope_name(scope).c_str());
    two_key_reset(env, scope);
    expect_scope(env, scope, SCOPE_CANCEL_ONLY, "after the walk and the two-key reset");
  }
  arm(env, scope);
  expect_scope(env, scope, SCOPE_ARMED, "after ARM");
  env.wait_quiet(40000);
}

void scenario_reset_during_walk(Env& env) {
  int scope = scope_of_account(7);
  int stalled = 2;
  env.reset(8);
  Setup s;
  s.kill_action0 = 1u << scope;
  if (!bring_up(env, s)) return;
  quiet_exchange(env);
  walk_phase(env, scope, stalled, env.opt.walk_timeout);
  env.model->check_kill_bound(env.cycle);

  // The account trades again after the reset
  const Sent& placed = transact(env, 7, new_order(7, 0, 4, 0));
  expect_reason(env, placed, RSN_NONE, "order after re-arming");
  env.wait_quiet(20000);
  check_ring(env);
  check_stats(env);
  env.model->check_inhibit(env.init_done_cycle, env.cycle);
}

// EPOCH gates the sessions, is written once, and makes tokens from before a reset unknown
void scenario_epoch(Env& env) {
  env.reset(8);
  Setup s;
  s.epoch = false;
  s.live = false;
  if (!bring_up(env, s)) return;
  disable_exchange(env);

  report.info("before EPOCH is written");
  expect_read(env, DESK, reg::STATUS, reg::STATUS_EPOCH_SET, 0, "STATUS[4] after reset");
  for (int k = 0; k < kSessions; k++) {
    expect_write(env, DESK, reg::SESSION_MODE + 4 * k, MODE_LIVE, 2, "SESSION_MODE live before EPOCH");
    expect_write(env, DESK, reg::SESSION_MODE + 4 * k, MODE_CANCEL_ONLY, 2, "SESSION_MODE cancel-only before EPOCH");
    expect_read(env, SAFETY, reg::SESSION_MODE + 4 * k, 3, MODE_INHIBITED, "SESSION_MODE still inhibited");
  }
  expect_write(env, DESK, reg::SESSION_MODE + 4, 3, 0, "SESSION_MODE 3 before EPOCH");
  expect_write(env, DESK, reg::SESSION_MODE + 4, MODE_INHIBITED, 0, "SESSION_MODE inhibited before EPOCH");
  expect_reason(env, transact(env, 5, new_order(5, 0, 10, 1)), RSN_SESSION_MODE, "order before EPOCH");
  expect_write(env, SAFETY, reg::EPOCH, 0x123456, 2, "EPOCH from the safety port");
  expect_read(env, DESK, reg::STATUS, reg::STATUS_EPOCH_SET, 0, "STATUS[4] after the safety write");

  report.info("EPOCH written once");
  uint32_t first_epoch = env.epoch_value();
  expect_write(env, DESK, reg::EPOCH, first_epoch, 0, "first EPOCH write");
  expect_read(env, DESK, reg::STATUS, reg::STATUS_EPOCH_SET, reg::STATUS_EPOCH_SET, "STATUS[4] after EPOCH");
  expect_read(env, DESK, reg::EPOCH, 0xFFFFFFFF, 0, "EPOCH reads 0");
  expect_write(env, DESK, reg::EPOCH, first_epoch ^ 0x5A5A5A, 2, "second EPOCH write");
  for (int k = 0; k < kSessions; k++)
    expect_write(env, DESK, reg::SESSION_MODE + 4 * k, MODE_LIVE, 0, "SESSION_MODE live after EPOCH");
  env.run(8);

  // The first order after reset takes handle 0, generation 0
  Msg order = new_order(5, 0, 10, 1);
  const Sent& before = transact(env, 5, order);
  expect_reason(env, before, RSN_NONE, "first order after reset");
  uint64_t old_token = before.rsp.token;
  if (token_epoch(old_token) != first_epoch)
    report.fail(env.cycle, "token 0x%012llx carries epoch 0x%06x, EPOCH was written 0x%06x (Order token)",
                (unsigned long long)old_token, token_epoch(old_token), first_epoch);
  env.wait_quiet(4000);

  // Reset so that tod[23:0] at release repeats, as a second reset in one day can
  uint64_t old_release_tod = env.reset_release_cycle + env.opt.tod_offset;
  env.dut_reset_begin();
  uint64_t release = env.cycle + 8;
  uint64_t offset = old_release_tod + (1ULL << 24) - release;
  env.opt.tod_offset = offset;
  env.model->tod_offset = offset;
  env.dut_reset_end(8);
  report.info("[%8llu] reset released with tod 0x%llx, the first release had 0x%llx (same tod[23:0])",
              (unsigned long long)env.cycle, (unsigned long long)(env.reset_release_cycle + offset),
              (unsigned long long)old_release_tod);

  Setup quiet = s;
  if (!bring_up(env, quiet)) return;
  expect_read(env, DESK, reg::STATUS, reg::STATUS_EPOCH_SET, 0, "STATUS[4] after the second reset");
  write_epoch(env);
  for (int k = 0; k < kSessions; k++) env.write(DESK, reg::SESSION_MODE + 4 * k, MODE_LIVE);
  env.run(8);

  // The same order again takes the same handle and generation under a new epoch
  const Sent& after = transact(env, 5, order);
  expect_reason(env, after, RSN_NONE, "the same order after the reset");
  uint64_t new_token = after.rsp.token;
  report.info("[%8llu] tokens 0x%012llx before and 0x%012llx after the reset", (unsigned long long)env.cycle,
              (unsigned long long)old_token, (unsigned long long)new_token);
  if (token_handle(new_token) != token_handle(old_token) ||
      token_generation(new_token) != token_generation(old_token))
    report.fail(env.cycle, "the order after the reset took handle %u generation %u, not handle %u generation %u",
                token_handle(new_token), token_generation(new_token), token_handle(old_token),
                token_generation(old_token));
  if (token_epoch(new_token) == token_epoch(old_token))
    report.fail(env.cycle, "both tokens carry epoch 0x%06x across the reset (Order token)", token_epoch(new_token));
  env.wait_quiet(4000);

  // A fill naming the old token is an unknown token, and leaves the new order unfilled
  DcRecord fill;
  fill.type = DC_FILL;
  fill.session = order.session;
  fill.side = order.side;
  fill.symbol = order.symbol;
  fill.token = old_token;
  fill.price = order.price;
  fill.qty = 1;
  fill.cum = 1;
  env.send_dropcopy(fill);
  env.wait_quiet(4000);
  env.run(16);
  expect_scope(env, kScopeGlobal, SCOPE_TRIPPED, "fill of the token from before the reset");
  readback_orders(env, {new_token});
  check_ring(env);
  env.model->check_inhibit(env.init_done_cycle, env.cycle);
}

// Dead entries held behind an unwind whose handle a stalled drop-copy record names

void scenario_dead_head_record(Env& env) {
  const int slot = 7;
  const int live_slot = 12;
  const int order_port = 6;
  const int blocker_port = 9;
  const int dead_count = 3;
  const uint64_t stall = 2000;
  int scope = scope_of_account(slot_account(slot));
  env.reset(8);
  Setup s;
  s.kill_action0 = 1u << scope;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  if (slot_account(slot) == slot_account(live_slot)) {
    report.fail(env.cycle, "slots %d and %d share an account", slot, live_slot);
    return;
  }

  // Place orders O on session 0 and P on session 1 in the account to be tripped, acked by the exchange
  report.info("orders O and P in account %d, live traffic in account %d", slot_account(slot), slot_account(live_slot));
  Msg o = new_order(slot, 0, 50, 0);
  const Sent& placed_o = transact(env, order_port, o);
  expect_reason(env, placed_o, RSN_NONE, "order O");
  uint64_t token_o = placed_o.rsp.token;
  Msg p = new_order(slot, 1, 20, 1);
  const Sent& placed_p = transact(env, order_port, p);
  expect_reason(env, placed_p, RSN_NONE, "order P");
  uint64_t token_p = placed_p.rsp.token;
  for (auto [m, token] : {std::make_pair(o, token_o), std::make_pair(p, token_p)}) {
    DcRecord r;
    r.type = DC_ACK;
    r.session = m.session;
    r.side = m.side;
    r.symbol = m.symbol;
    r.token = token;
    r.price = m.price;
    r.qty = m.qty;
    env.send_dropcopy(r);
  }
  env.wait_quiet(4000);

  // Hold every session's egress behind a started message of the live account. The model runs no events while
  // the sessions are held, because their started messages complete only at release.
  uint64_t model_lag = env.model->lag;
  env.model->lag = ~0ULL >> 2;
  for (int k = 0; k < kSessions; k++) env.sessions[k].egress.hold = true;
  for (int k = 0; k < kSessions; k++) env.send(blocker_port, new_order(live_slot, 0, 1, k));
  env.run(80);

  // Queue the cancel of O on session 0, then orders of the tripped account and one live order on every session
  int cancel_id = env.send(order_port, cancel_of(token_o, 0));
  env.run(80);
  std::vector<int> dead;
  std::vector<int> live;
  for (int k = 0; k < kSessions; k++)
    for (int i = 0; i < dead_count; i++) dead.push_back(env.send(2 + k, new_order(slot, i % 2, 2 + i, k)));
  for (int k = 0; k < kSessions; k++) live.push_back(env.send(10 + k, new_order(live_slot, 1, 3, k)));
  env.run(200);

  // Stall a fill of O after its token beat
  StreamSource::Item fill;
  DcRecord r;
  r.type = DC_FILL;
  r.session = o.session;
  r.side = o.side;
  r.symbol = o.symbol;
  r.token = token_o;
  r.price = o.price;
  r.qty = 1;
  r.cum = 1;
  fill.beats = pack_dc(r);
  fill.pause_beat = 2;
  fill.pause_until = env.cycle + stall;
  env.exchange.dropcopy.queue.push_back(fill);
  env.run_until([&] {
    return !env.exchange.dropcopy.queue.empty() && env.exchange.dropcopy.queue.front().accepted.size() == 2;
  }, 200, "the token beat of the fill of O");
  uint64_t release = fill.pause_until;

  // Trip the account, which marks the queued cancel of O and the queued orders dead, then release the sessions
  auto trip = env.post_write(DESK, reg::TRIP, scope);
  env.run_until([&] { return trip->done; }, 1000, "TRIP write");
  report.info("[%8llu] %s tripped with cancel-on-kill, fill of O stalled until cycle %llu",
              (unsigned long long)env.cycle, scope_name(scope).c_str(), (unsigned long long)release);
  env.run(16);
  size_t logged = env.model->egress_log.size();
  for (int k = 0; k < kSessions; k++) env.sessions[k].egress.hold = false;
  uint64_t open_at = env.cycle;

  // While the record stalls, the held unwind keeps a dead entry with no unwind passed on at the head of every
  // session, so nothing starts and the walk writes no gate cancel (Starts held by dead entries)
  env.run(release - 64 - env.cycle);
  env.model->lag = model_lag;
  int blockers = 0;
  for (size_t i = logged; i < env.model->egress_log.size(); i++) {
    const EgressRecord& rec = env.model->egress_log[i];
    if (rec.start < open_at) {
      blockers++;
      continue;
    }
    report.fail(env.cycle, "session %d started %s in cycle %llu while the unwind of the cancel of O was held by the "
                "stalled fill (Starts held by dead entries)", rec.session, type_name(rec.type),
                (unsigned long long)rec.start);
  }
  if (blockers != kSessions)
    report.fail(env.cycle, "%d of the %d held messages completed after the release", blockers, kSessions);
  report.info("[%8llu] %llu cycles after the release, %zu messages left egress, all started before it",
              (unsigned long long)env.cycle, (unsigned long long)(env.cycle - open_at),
              env.model->egress_log.size() - logged);

  // Once the fill ends, the unwinds go on, the dead entries drain and the walk cancels O and P
  env.run_until([&] { return env.exchange.dropcopy.queue.empty(); }, stall, "the rest of the fill of O");
  uint64_t fill_end = env.cycle;
  env.wait_quiet(8000);
  wait_walk(env, 20000);
  env.wait_quiet(8000);
  expect_reason(env, env.model->sent[cancel_id], RSN_KILLED, "cancel of O");
  for (int id : dead) expect_reason(env, env.model->sent[id], RSN_KILLED, "order of the tripped account");
  for (int id : live) {
    const Sent& s = env.model->sent[id];
    expect_reason(env, s, RSN_NONE, "live order behind the dead entries");
    if (s.egressed && s.egress_start < fill_end)
      report.fail(env.cycle, "live order on session %d started in cycle %llu, before the fill ended in %llu",
                  s.intent.session, (unsigned long long)s.egress_start, (unsigned long long)fill_end);
  }
  bool gate_o = false, gate_p = false;
  for (size_t i = logged; i < env.model->egress_log.size(); i++) {
    const EgressRecord& rec = env.model->egress_log[i];
    if (rec.type != MSG_GATE_CANCEL) continue;
    if (rec.start < fill_end)
      report.fail(env.cycle, "gate cancel on session %d started in cycle %llu, before the fill ended in %llu",
                  rec.session, (unsigned long long)rec.start, (unsigned long long)fill_end);
    gate_o |= rec.token == token_o;
    gate_p |= rec.token == token_p;
  }
  if (!gate_o || !gate_p) report.fail(env.cycle, "the walk sent no gate cancel for %s", gate_o ? "P" : "O");
  env.model->settle(env.cycle);
  int left = env.model->live_orders_in_scope(scope);
  if (left) report.fail(env.cycle, "%d live orders of %s have no cancel after the walk", left, scope_name(scope).c_str());
  readback_orders(env, {token_o, token_p});
  check_ring(env);
  check_stats(env);
}

}  // namespace

void kill_scenarios(std::vector<ScenarioEntry>& list) {
  list.push_back({"ring-overflow", scenario_ring_overflow});
  list.push_back({"reset-during-walk", scenario_reset_during_walk});
  list.push_back({"epoch", scenario_epoch});
  list.push_back({"dead-head-record", scenario_dead_head_record});
}

}  // namespace pl
