// Top-level harness scenarios

#include "pl_tb_scenarios.h"

#include <algorithm>
#include <cmath>

#include "pl_tb_steps.h"

namespace pl {

namespace {

// Scenarios

void scenario_idle_latency(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  env.wait_quiet(2000);

  if (env.opt.smp) write_smp_accounts(env, 0xFFFFFFFF);
  const Sent& pass = transact(env, 0, new_order(0, 0, 10));
  expect_reason(env, pass, RSN_NONE, "new order on an idle gate");
  env.wait_quiet(2000);
  if (pass.egressed) {
    uint64_t latency = pass.egress_start - pass.first_cycle;
    report.info("idle latency, first ingress beat to first egress beat: %llu cycles (limit 32)",
                (unsigned long long)latency);
    if (latency > 32) report.fail(env.cycle, "idle latency %llu cycles exceeds 32 (Targets)", (unsigned long long)latency);
  } else {
    report.fail(env.cycle, "the passing order was never sent");
  }

  const Sent& reject = transact(env, 1, new_order(1, 0, s.max_qty + 1));
  expect_reason(env, reject, RSN_MAX_QTY, "lane reject on an idle gate");
  if (reject.responded && !env.model->reject_latency[1].empty()) {
    uint64_t latency = env.model->reject_latency[1].back();
    report.info("idle latency, first ingress beat to first response beat of a lane reject: %llu cycles (limit 32)",
                (unsigned long long)latency);
    if (latency > 32) report.fail(env.cycle, "lane reject latency %llu cycles exceeds 32 (Targets)", (unsigned long long)latency);
  }

  // A sell of the same account at the resting buy's price crosses it
  if (env.opt.smp) {
    env.wait_quiet(2000);
    const Sent& cross = transact(env, 3, new_order(0, 1, 5));
    expect_reason(env, cross, RSN_SELF_MATCH, "crossing sell on an idle gate");
    if (cross.responded && !env.model->reject_latency[3].empty()) {
      uint64_t latency = env.model->reject_latency[3].back();
      report.info("idle latency, first ingress beat to first response beat of a SELF_MATCH reject: %llu cycles "
                  "(limit 32)", (unsigned long long)latency);
      if (latency > 32)
        report.fail(env.cycle, "SELF_MATCH reject latency %llu cycles exceeds 32 (Targets)",
                    (unsigned long long)latency);
    }
  }

  Msg bad = new_order(2, 0, 5);
  bad.seq = 7;
  std::vector<uint64_t> beats = pack_msg(bad);
  int id = env.send_raw(2, beats, bad);
  env.run_until([&] { return env.model->sent[id].responded; }, 2000, "framer reject");
  expect_reason(env, env.model->sent[id], RSN_SEQ_GAP, "framer reject on an idle gate");
  if (env.model->sent[id].responded && !env.model->reject_latency[2].empty())
    report.info("idle latency, first ingress beat to first response beat of a framer reject: %llu cycles",
                (unsigned long long)env.model->reject_latency[2].back());
  env.wait_quiet(2000);
}

void scenario_one_port(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  int port = 3;
  int slot = 3;

  // Order, exchange ack, partial fill, replace, replace confirmation, cancel
  Msg order = new_order(slot, 0, 100, 1);
  const Sent& a = transact(env, port, order);
  expect_reason(env, a, RSN_NONE, "new order");
  env.wait_quiet(2000);
  uint64_t token = a.rsp.token;
  report.info("[%8llu] order token 0x%012llx (handle %u, generation %u)", (unsigned long long)env.cycle,
              (unsigned long long)token, token_handle(token), token_generation(token));

  DcRecord r;
  r.session = 1;
  r.side = 0;
  r.symbol = order.symbol;
  r.token = token;
  r.type = DC_ACK;
  r.price = order.price;
  r.qty = order.qty;
  env.send_dropcopy(r);
  r.type = DC_FILL;
  r.qty = 40;
  r.cum = 40;
  env.send_dropcopy(r, 20);
  env.wait_quiet(2000);
  readback_orders(env, {token});
  readback_slots(env, 4);

  const Sent& rep = transact(env, port, replace_of(order, token, order.price + 5, 150));
  expect_reason(env, rep, RSN_NONE, "replace up in price and quantity");
  env.wait_quiet(2000);
  readback_orders(env, {token});
  readback_slots(env, 4);
  r.type = DC_REPLACED;
  r.price = order.price + 5;
  r.qty = 150;
  r.cum = 40;
  env.send_dropcopy(r);
  env.wait_quiet(2000);

  const Sent& c = transact(env, port, cancel_of(token, 1));
  expect_reason(env, c, RSN_NONE, "cancel");
  env.wait_quiet(2000);
  r.type = DC_CANCELLED;
  r.solicited = 1;
  env.send_dropcopy(r);
  env.wait_quiet(2000);
  readback_orders(env, {token});
  readback_slots(env, 4);

  // The token is now stale
  const Sent& stale = transact(env, port, cancel_of(token, 1));
  expect_reason(env, stale, RSN_UNKNOWN_ORDER, "cancel of a freed order");
  env.wait_quiet(2000);
  check_ring(env);
}

void scenario_random(Env& env) {
  env.reset(8);
  Setup s;
  s.port_rate = 16384;
  s.port_depth = 8;
  s.long_limit = 400;
  s.short_limit = 400;
  if (!bring_up(env, s)) return;
  if (env.opt.smp) write_smp_accounts(env, 0xFFFFFFFF);
  set_backpressure(env, env.opt.backpressure);
  env.exchange.policy.lost_ack_prob = 0.01;
  for (auto& se : env.sessions) se.mac_stall_prob = env.opt.backpressure ? 0.0005 : 0.0;
  for (int p = 0; p < kPorts; p++) {
    start_traffic(env, p, env.opt.load);
    env.strategies[p].traffic.malformed_frac = 0.03;
  }
  env.strategies[0].traffic.price_prob = 0.002;

  // On even seeds the exchange answers before the echo comes back
  if (env.opt.seed % 2 == 0) {
    for (auto& se : env.sessions) {
      se.echo_delay_min = 30;
      se.echo_delay_max = 60;
    }
    env.exchange.policy.delay_min = 2;
    env.exchange.policy.delay_max = 12;
  }
  uint64_t end = env.cycle + env.opt.cycles;
  uint64_t next = env.cycle + 5000;
  while (env.cycle < end && !env.hung) {
    env.tick();
    if (env.cycle >= next) {
      report.info("[%8llu] %llu responses, %llu sent, %llu drop-copy records, %d errors", (unsigned long long)env.cycle,
                  (unsigned long long)env.model->responses, (unsigned long long)env.model->egress_messages,
                  (unsigned long long)env.model->dropcopy_applied, report.errors);
      next += 5000;
    }
  }
  stop_traffic(env);
  env.wait_quiet(40000);
  set_backpressure(env, false);
  env.run(200);

  // Latency target of every port, all of which stay within their contract
  if (env.opt.targets) {
    print_latency(env);
    for (int p = 0; p < kPorts; p++) {
      uint64_t p99 = percentile(env.model->gate_latency[p], 99);
      if (p99 > 96)
        report.fail(env.cycle, "port %d: 99th-percentile gate latency %llu cycles above 96 (Targets)", p,
                    (unsigned long long)p99);
    }
  }
  readback_slots(env, s.slots);
  if (env.opt.smp) {
    std::vector<int> symbols;
    for (int i = 0; i < s.slots; i++) symbols.push_back(slot_symbol(i));
    readback_ladders(env, symbols);
  }

  // Every handle ever used, live or free, against the model's order table
  env.model->settle(env.cycle);
  int high = std::min(env.model->handles_high(), 2048);
  for (int h = 0; h < high; h++) readback_order(env, h);
  report.info("[%8llu] read back %d order entries, %d in use", (unsigned long long)env.cycle, high,
              env.model->handles_in_use());
  check_ring(env);
  check_stats(env);
}

// Random traffic with faults: echo errors, exchange overfills and manual trips, each followed by a reset
void scenario_faults(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  set_backpressure(env, env.opt.backpressure);
  env.write(DESK, reg::ECHO_TIMEOUT, 300);
  uint64_t end = env.cycle + env.opt.cycles;
  int round = 0;
  while (env.cycle < end && !env.hung) {
    for (int p = 0; p < kPorts; p++) start_traffic(env, p, 0.04);
    env.run(1000);
    int pick = std::uniform_int_distribution<int>(0, 5)(env.rng);
    int session = std::uniform_int_distribution<int>(0, kSessions - 1)(env.rng);
    static const EchoFault faults[] = {ECHO_CORRUPT, ECHO_LOST, ECHO_DUPLICATE, ECHO_EXTRA};
    if (pick == 0) {
      env.sessions[session].faults.push_back(faults[std::uniform_int_distribution<int>(0, 3)(env.rng)]);
    } else if (pick == 1) {
      env.exchange.policy.overfill_prob = 0.02;
    } else if (pick == 4) {
      env.exchange.policy.unknown_token_prob = 0.01;
    } else if (pick == 5) {
      // A gap in the price feed, then every symbol priced again
      env.send_price(slot_symbol(0), symbol_price(slot_symbol(0)), true);
      env.run(500);
      for (int i = 0; i < s.slots; i++) env.send_price(slot_symbol(i), symbol_price(slot_symbol(i)));
    } else {
      int scope = std::uniform_int_distribution<int>(0, kScopeGlobal)(env.rng);
      env.write(pick == 2 ? DESK : SAFETY, reg::TRIP, scope);
    }
    env.run(2000);
    env.exchange.policy.overfill_prob = 0;
    env.exchange.policy.unknown_token_prob = 0;
    stop_traffic(env);
    env.wait_quiet(40000);
    env.run(400);
    reconcile_scopes(env);
    int reset = 0;
    for (int scope = 0; scope < kScopes; scope++) {
      if (env.model->scope_state(scope) == SCOPE_ARMED) continue;
      if (env.model->scope_state(scope) == SCOPE_TRIPPED) two_key_reset(env, scope);
      arm(env, scope);
      reset++;
    }
    report.info("[%8llu] round %d: fault %d, %d scopes reset, %llu responses, %d errors",
                (unsigned long long)env.cycle, ++round, pick, reset, (unsigned long long)env.model->responses,
                report.errors);
  }
  set_backpressure(env, false);
  env.masters[DESK].ready_prob = 1.0;

  // After all the trips, every session must still reach its full rate, so no credit leaked
  quiet_exchange(env);
  for (int k = 0; k < kSessions; k++) {
    size_t before = env.model->egress_ports[k].size();
    for (int p = 0; p < kPorts; p++) {
      start_traffic(env, p, 1.0, {k});
      Traffic& t = env.strategies[p].traffic;
      t.cancel_frac = 0;
      t.replace_frac = 0;
      t.heartbeat_frac = 0;
      t.malformed_frac = 0;
    }
    env.run(2000);
    stop_traffic(env);
    env.wait_quiet(20000);
    size_t sent = env.model->egress_ports[k].size() - before;
    report.info("[%8llu] session %d sent %zu orders in 2,000 saturated cycles", (unsigned long long)env.cycle, k,
                sent);
    if (sent < 450) report.fail(env.cycle, "session %d sent only %zu orders in 2,000 cycles after the trips", k, sent);
  }
  readback_slots(env, s.slots);
  check_ring(env);
  check_stats(env);
}

void scenario_reset(Env& env) {
  env.strict_reset = true;
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  set_backpressure(env, env.opt.backpressure);
  for (int p = 0; p < kPorts; p++) start_traffic(env, p, 0.05);
  env.run(env.opt.cycles / 2);
  report.info("[%8llu] asserting reset in mid-traffic", (unsigned long long)env.cycle);
  stop_traffic(env);

  // Present a transfer on every port from the first cycle after release
  env.dut_reset_begin();
  for (int p = 0; p < kPorts; p++) env.send(p, new_order(p, 0, 1));
  env.send_price(slot_symbol(0), symbol_price(slot_symbol(0)));
  DcRecord hb;
  hb.type = DC_HEARTBEAT;
  env.exchange.dropcopy.queue.push_back({pack_dc(hb), -1, 0});
  for (int k = 0; k < kSessions; k++) {
    StreamSource::Item echo;
    echo.beats = {MSG_HEARTBEAT};
    env.sessions[k].echo.queue.push_back(echo);
  }
  auto desk = env.post_read(DESK, reg::ID);
  auto safety = env.post_read(SAFETY, reg::ID);
  std::vector<int> first_orders;
  for (int p = 0; p < kPorts; p++) first_orders.push_back(int(env.model->sent.size()) - kPorts + p);
  env.dut_reset_end(6);
  env.run_until([&] { return desk->done && safety->done; }, 200, "control reads after reset");
  env.run_until([&] {
    for (int id : first_orders)
      if (!env.model->sent[id].accepted) return false;
    return true;
  }, 20000, "the first beats presented at release");
  int late = 0;
  for (int p = 0; p < kPorts; p++) {
    const Sent& m = env.model->sent[first_orders[p]];
    if (m.first_cycle != env.first_ready[p] && late++ < 4)
      report.fail(env.cycle, "port %d: first beat taken in cycle %llu, its tready first rose in cycle %llu", p,
                  (unsigned long long)m.first_cycle, (unsigned long long)env.first_ready[p]);
  }
  if (!late)
    report.info("[%8llu] every port took its first beat in the first cycle its tready was high, %llu cycles after "
                "release", (unsigned long long)env.cycle,
                (unsigned long long)(env.first_ready[0] - env.reset_release_cycle));
  report.info("[%8llu] control ports answered %llu and %llu cycles after reset release", (unsigned long long)env.cycle,
              (unsigned long long)(desk->done_cycle - env.reset_release_cycle),
              (unsigned long long)(safety->done_cycle - env.reset_release_cycle));
  if (desk->rdata != reg::BLOCK_ID || safety->rdata != reg::BLOCK_ID)
    report.fail(env.cycle, "ID read in the first cycle after reset gave 0x%08x and 0x%08x", desk->rdata, safety->rdata);

  // The orders presented at release are answered once the gate is configured
  if (!bring_up(env, s)) return;
  env.wait_quiet(20000);

  // The echo probes found nothing in flight, so every session tripped
  for (int k = 0; k < kSessions; k++) {
    expect_scope(env, scope_of_session(k), SCOPE_TRIPPED, "echo with nothing in flight");
    two_key_reset(env, scope_of_session(k));
    arm(env, scope_of_session(k));
  }
  for (int p = 0; p < kPorts; p++) start_traffic(env, p, 0.05);
  env.run(env.opt.cycles / 2);
  stop_traffic(env);
  env.wait_quiet(40000);
  set_backpressure(env, false);
  readback_slots(env, s.slots);
  check_ring(env);
}

void scenario_reset_idle(Env& env) {
  env.strict_reset = true;
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  const Sent& before = transact(env, 0, new_order(0, 0, 1));
  expect_reason(env, before, RSN_NONE, "order before the reset");
  uint64_t old_token = before.rsp.token;
  Msg old_order = before.intent;
  env.wait_quiet(2000);
  report.info("[%8llu] reset with nothing in flight", (unsigned long long)env.cycle);
  env.reset(8);

  // Prices from before the reset are gone until the feed sends them again
  Setup unpriced = s;
  unpriced.prices = false;
  if (!bring_up(env, unpriced)) return;
  expect_reason(env, transact(env, 0, new_order(0, 0, 1)), RSN_NO_PRICE, "order before any price");
  env.send_price(slot_symbol(0), symbol_price(slot_symbol(0)));
  env.wait_quiet(2000);
  env.run(16);
  const Sent& after = transact(env, 0, new_order(0, 0, 1));
  expect_reason(env, after, RSN_NONE, "order after the reset and a price");
  env.wait_quiet(2000);
  report.info("[%8llu] tokens before and after the reset: 0x%012llx and 0x%012llx", (unsigned long long)env.cycle,
              (unsigned long long)old_token, (unsigned long long)after.rsp.token);

  if (env.opt.fault != "stale-token") return;

  // The exchange still knows the order from before the reset, and fills it
  DcRecord fill;
  fill.type = DC_FILL;
  fill.session = old_order.session;
  fill.side = old_order.side;
  fill.symbol = old_order.symbol;
  fill.token = old_token;
  fill.price = old_order.price;
  fill.qty = 1;
  fill.cum = 1;
  env.send_dropcopy(fill);
  env.wait_quiet(2000);
  env.run(16);
  expect_scope(env, kScopeGlobal, SCOPE_TRIPPED, "fill of an order from before the reset");
  check_ring(env);
}

void scenario_flood(Env& env) {
  env.reset(8);
  Setup s;
  s.port_rate = 65536 / 64;
  s.port_depth = 8;
  s.cancel_rate = 65536 / 64;
  s.cancel_depth = 2;
  if (env.opt.quota) s.quota = env.opt.quota;
  if (!bring_up(env, s)) return;
  int flood = env.opt.flood_port;

  // Every account participates. Each port trades its own symbols, so only its own orders can make it reject. The
  // flood quotes a tick either side of the reference, so none of its orders crosses or needs a second level and
  // its load on the sessions stays at line rate.
  if (env.opt.smp) {
    write_smp_accounts(env, 0xFFFFFFFF);
    env.strategies[flood].traffic.price = [](const Msg& m, Rng&) {
      return symbol_price(m.symbol) + (m.side ? 1 : -1);
    };
  }
  for (int p = 0; p < kPorts; p++) {
    start_traffic(env, p, p == flood ? 1.0 : 1.0 / 200, {0, 1, 2, 3});
    Traffic& t = env.strategies[p].traffic;
    t.cancel_frac = p == flood ? 0.4 : 0.1;
    t.replace_frac = p == flood ? 0.0 : 0.05;
    t.max_queue = p == flood ? 4 : 2;

    // On one slot the flood fills its quota in that slot's lane, so fewer of its messages are cancels
    if (p == flood && env.opt.flood_slot >= 0) {
      t.slots = {env.opt.flood_slot};
      t.cancel_frac = 0.1;
    }
  }

  // Open the flooding port's own bucket, so that it reaches its quota in the slot's lane
  if (env.opt.flood_slot >= 0) {
    env.write(DESK, reg::PORT_BASE + flood * reg::PORT_STRIDE + 0x04, 0x1FFFF);
    env.write(DESK, reg::PORT_BASE + flood * reg::PORT_STRIDE + 0x08, 0xFFFF);
    report.info("[%8llu] port %d floods slot %d (lane %d), quota %u", (unsigned long long)env.cycle, flood,
                env.opt.flood_slot, lane_of(env.opt.flood_slot), s.quota);
  }
  report.info("[%8llu] port %d floods new orders and cancels, the others send one message per 200 cycles",
              (unsigned long long)env.cycle, flood);
  if (env.opt.trip_flood) {
    // Trip the flooding port with cancel-on-kill halfway, so the walk runs under the others' traffic
    env.run(env.opt.cycles / 2);
    env.write(DESK, reg::KILL_ACTION, 1u << scope_of_port(flood));
    auto trip = env.post_write(DESK, reg::TRIP, scope_of_port(flood));
    env.run_until([&] { return trip->done; }, 1000, "TRIP write");
    report.info("[%8llu] port %d tripped with cancel-on-kill", (unsigned long long)env.cycle, flood);
    env.run(env.opt.cycles / 2);
  } else {
    env.run(env.opt.cycles);
  }
  stop_traffic(env);
  env.wait_quiet(40000);
  if (env.opt.trip_flood) {
    size_t gates = env.model->gate_cancels.size();
    report.info("gate cancels sent: %zu", gates);
    if (!gates) report.fail(env.cycle, "no gate cancels for the cancel-on-kill trip of port %d (Mass-cancel walk)", flood);
  }
  print_latency(env);
  if (env.opt.flood_slot >= 0) {
    uint64_t quota = env.model->port_reasons[flood][RSN_QUOTA];
    report.info("port %d got %llu QUOTA rejects on slot %d", flood, (unsigned long long)quota, env.opt.flood_slot);
    if (!quota)
      report.fail(env.cycle, "port %d never reached its quota, so the run does not test isolation at it", flood);
  }
  for (int p = 0; p < kPorts; p++) {
    if (p == flood) continue;
    // Rejects that only a neighbour's traffic could cause
    for (int reason : {RSN_KILLED, RSN_PORT_RATE, RSN_ACCOUNT_RATE, RSN_QUOTA, RSN_TABLE_FULL, RSN_SLOT_LIMIT,
                       RSN_ACCOUNT_LIMIT}) {
      auto it = env.model->port_reasons[p].find(reason);
      if (it != env.model->port_reasons[p].end() && it->second)
        report.fail(env.cycle, "port %d got %llu %s rejects while port %d flooded (Targets)", p,
                    (unsigned long long)it->second, reason_name(reason), flood);
    }
    uint64_t p99 = percentile(env.model->gate_latency[p], 99);
    if (p99 > 96) report.fail(env.cycle, "port %d: 99th-percentile gate latency %llu cycles above 96 (Targets)", p,
                              (unsigned long long)p99);
    if (env.model->smp.foreign[p])
      report.fail(env.cycle, "port %d got %llu self-match rejects caused by another port's orders (Targets)", p,
                  (unsigned long long)env.model->smp.foreign[p]);
  }
  if (env.opt.smp) {
    report.info("port  SELF_MATCH  SELF_MATCH_DEPTH");
    for (int p = 0; p < kPorts; p++)
      report.info("%4d  %10llu  %16llu", p, (unsigned long long)env.model->port_reasons[p][RSN_SELF_MATCH],
                  (unsigned long long)env.model->port_reasons[p][RSN_SELF_MATCH_DEPTH]);
    std::vector<int> symbols;
    for (int k = 0; k < 4; k++) symbols.push_back(slot_symbol(flood + 16 * k));
    symbols.push_back(slot_symbol((flood + 1) % kPorts));
    readback_ladders(env, symbols);
  }
  check_ring_now(env);
}

void scenario_kill(Env& env) {
  int scope = 0;
  parse_scope(env.opt.scope, &scope);
  bool walk = env.opt.action == "cancel-on-kill";
  env.reset(8);
  Setup s;
  if (walk) {
    if (scope < 32) s.kill_action0 = 1u << scope;
    else s.kill_action1 = 1u << (scope - 32);
  }
  if (!bring_up(env, s)) return;
  quiet_exchange(env);
  for (int p = 0; p < kPorts; p++) start_traffic(env, p, 0.03);
  env.run(env.opt.cycles / 2);

  // Hold one session's egress from a quiet gate, so that session has no credit for the walk. The model
  // runs no events while the session is held, because a message started on it completes only at release.
  int stalled = walk ? env.opt.stall_session : -1;
  uint64_t model_lag = env.model->lag;
  std::vector<uint64_t> others;
  int held = 0;
  if (stalled >= 0) {
    stop_traffic(env);
    env.wait_quiet(40000);
    env.model->settle(env.cycle);
    env.model->live_orders_in_scope(scope, stalled, -1, &others);
    held = env.model->live_orders_in_scope(scope, -1, stalled);
    report.info("[%8llu] session %d egress held from before the trip: %zu orders of %s on the other sessions and %d "
                "on session %d", (unsigned long long)env.cycle, stalled, others.size(), scope_name(scope).c_str(),
                held, stalled);
    env.model->lag = ~0ULL >> 2;
    env.sessions[stalled].egress.hold = true;
  }
  size_t gate_before = env.model->gate_cancels.size();
  auto trip = env.post_write(DESK, reg::TRIP, scope);
  env.run_until([&] { return trip->done; }, 1000, "TRIP write");
  report.info("[%8llu] %s tripped by the desk (write accepted in cycle %llu), action %s",
              (unsigned long long)env.cycle, scope_name(scope).c_str(), (unsigned long long)trip->accept_cycle,
              env.opt.action.c_str());
  if (stalled >= 0) {
    // The walk must cancel the scope's orders on the other sessions while one session has no credit
    env.run(30000);
    int missing = 0;
    for (uint64_t token : others)
      if (std::find(env.model->gate_cancels.begin(), env.model->gate_cancels.end(), token) ==
          env.model->gate_cancels.end())
        missing++;
    int resp = 0;
    uint32_t status = env.read(DESK, reg::STATUS, &resp);
    report.info("[%8llu] with session %d held: %d of %zu orders on the other sessions without a gate cancel, "
                "STATUS 0x%x", (unsigned long long)env.cycle, stalled, missing, others.size(), status);
    if (missing)
      report.fail(env.cycle, "%d orders of %s on the other sessions got no gate cancel while session %d is held "
                  "(Mass-cancel walk)", missing, scope_name(scope).c_str(), stalled);
    // The held FIFO takes at most 8 gate cancels, so with more orders the walk cannot be complete
    if (held > 8 && !(status & 4))
      report.fail(env.cycle, "the walk ended with orders of session %d left (Mass-cancel walk)", stalled);
    env.sessions[stalled].egress.hold = false;
    env.wait_quiet(40000);
    env.model->lag = model_lag;
  } else {
    env.run(env.opt.cycles / 2);
  }
  stop_traffic(env);
  env.wait_quiet(40000);
  if (walk) {
    wait_walk(env, 200000);
    env.wait_quiet(40000);
  }
  env.model->check_kill_bound(env.cycle);
  expect_scope(env, scope, SCOPE_TRIPPED, "after the trip");

  // Report the latest start of a message of the scope after the cause
  int64_t latest = -1;
  for (const auto& rec : env.model->egress_log) {
    if (rec.sent_id < 0 || rec.start < trip->accept_cycle) continue;
    const Sent& m = env.model->sent[rec.sent_id];
    int account = m.intent.type == MSG_CANCEL ? m.cancel_account : m.intent.account;
    bool in = scope == kScopeGlobal || scope == scope_of_port(m.port) ||
              scope == scope_of_session(rec.session) || (account >= 0 && scope == scope_of_account(account));
    if (in && !(m.intent.type == MSG_CANCEL && env.model->scope_state(scope) == SCOPE_CANCEL_ONLY))
      latest = std::max<int64_t>(latest, int64_t(rec.start - trip->accept_cycle));
  }
  if (latest < 0)
    report.info("no message of %s started after the cause cycle", scope_name(scope).c_str());
  else
    report.info("latest start of a %s message: cause + %lld cycles (bound 8)", scope_name(scope).c_str(),
                (long long)latest);
  // Under cancel-on-kill the inhibit rises once the walk has ended and its gate cancels have left
  for (int k = 0; k < kSessions; k++) {
    bool want = scope == kScopeGlobal || scope == scope_of_session(k);
    if (env.inhibit[k] != want)
      report.fail(env.cycle, "session_inhibit[%d] is %d with %s tripped (Hardware inhibit outputs)", k,
                  env.inhibit[k], scope_name(scope).c_str());
  }

  // Mass cancels sent for the scope
  size_t gates = env.model->gate_cancels.size() - gate_before;
  report.info("gate cancels sent: %zu", gates);
  for (size_t i = gate_before; i < env.model->gate_cancels.size(); i++)
    report.info("  gate cancel token 0x%012llx (handle %u)", (unsigned long long)env.model->gate_cancels[i],
                token_handle(env.model->gate_cancels[i]));
  env.model->settle(env.cycle);
  int left = env.model->live_orders_in_scope(scope);
  if (walk && env.opt.expect_walk && left)
    report.fail(env.cycle, "%d live orders of %s still have no cancel after the walk (Mass-cancel walk)", left,
                scope_name(scope).c_str());
  if (walk && gates == 0) {
    if (env.opt.expect_walk)
      report.fail(env.cycle, "no gate cancels were sent for the cancel-on-kill trip of %s (Mass-cancel walk)",
                  scope_name(scope).c_str());
    else
      report.info("no gate cancels were seen (the mass-cancel walk is checked by the kill-walk test)");
  }

  two_key_reset(env, scope);
  expect_scope(env, scope, SCOPE_CANCEL_ONLY, "after the two-key reset");
  for (int k = 0; k < kSessions; k++)
    if (env.inhibit[k]) report.fail(env.cycle, "session_inhibit[%d] still high after the reset", k);
  arm(env, scope);
  expect_scope(env, scope, SCOPE_ARMED, "after ARM");
  env.model->check_inhibit(env.init_done_cycle, env.cycle);
  for (int p = 0; p < kPorts; p++) start_traffic(env, p, 0.03);
  env.run(2000);
  stop_traffic(env);
  env.wait_quiet(40000);
  check_ring_now(env);
}

// Many orders the exchange never answers, started together on two silent sessions, under traffic on the others
void scenario_deadline_burst(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  uint32_t timeout = env.opt.ack_timeout ? env.opt.ack_timeout : 2000;
  if (!env.opt.ack_timeout) env.write(DESK, reg::ACK_TIMEOUT, timeout);
  set_backpressure(env, false);
  env.exchange.policy.fill_prob = 0.1;
  env.exchange.policy.unsolicited_prob = 0;
  env.exchange.policy.silent_sessions = 0xC;
  for (int p = 0; p < 12; p++) start_traffic(env, p, env.opt.load, {0, 1});
  env.run(3000);

  // Ports 12 to 15 send their orders back to back, alternating between sessions 2 and 3
  const int per_port = 12;
  std::vector<int> ids;
  for (int k = 0; k < per_port; k++)
    for (int p = 12; p < kPorts; p++) ids.push_back(env.send(p, new_order(p + 16 * (k % 4), k % 2, 5, 2 + k % 2)));
  report.info("[%8llu] %zu orders on the silent sessions", (unsigned long long)env.cycle, ids.size());
  env.run_until([&] {
    for (int id : ids)
      if (!env.model->sent[id].responded) return false;
    return true;
  }, 4000, "answers to the burst");

  std::vector<uint64_t> tokens;
  uint64_t first = UINT64_MAX, last = 0;
  for (int id : ids) {
    const Sent& m = env.model->sent[id];
    if (!m.responded || m.rsp.kind != RSP_ACK || !m.egressed) continue;
    tokens.push_back(m.rsp.token);
    first = std::min(first, m.egress_start);
    last = std::max(last, m.egress_start);
  }
  if (tokens.size() != ids.size())
    report.fail(env.cycle, "%zu of the %zu burst orders were sent, expected all", tokens.size(), ids.size());
  if (tokens.empty()) return;
  report.info("[%8llu] %zu burst orders started from cycle %llu to %llu, due from %llu", (unsigned long long)env.cycle,
              tokens.size(), (unsigned long long)first, (unsigned long long)last,
              (unsigned long long)(first + timeout));

  // Outlast the deadlines and their reports under traffic
  uint64_t reports = env.model->deadline_reports;
  env.run(timeout + 4000);
  stop_traffic(env);
  env.wait_quiet(40000);
  env.run(400);

  // Lost ring records widen the report windows, so wait until the model has placed every burst report
  uint64_t limit = env.cycle + 100000;
  while (!env.hung) {
    env.model->settle(env.cycle);
    bool open = std::any_of(tokens.begin(), tokens.end(), [&](uint64_t t) { return env.model->timer_waiting(t); });
    if (!open) break;
    if (env.cycle >= limit) {
      report.fail(env.cycle, "burst timers still wait for their reports 100,000 cycles after the traffic");
      break;
    }
    env.run(256);
  }
  reconcile_scopes(env);
  int expired = 0;
  for (uint64_t t : tokens) {
    const Order* o = env.model->order_by_token(t);
    if (o && o->request_expired) expired++;
  }
  report.info("[%8llu] %d of %zu burst orders expired, %llu missed-deadline reports read", (unsigned long long)env.cycle,
              expired, tokens.size(), (unsigned long long)(env.model->deadline_reports - reports));
  if (expired != int(tokens.size()))
    report.fail(env.cycle, "%d of %zu burst orders expired, expected all (Ack-deadline wheel)", expired,
                tokens.size());
  readback_orders(env, tokens);
  check_ring(env);
  check_stats(env);
}

// Deadline timing shared by the lap runs. Cycles count from reset release, and tick k begins in cycle 256 k + 2.
constexpr uint64_t kTickCycles = 256;
constexpr uint64_t kBuckets = 1024;

uint64_t since_release(const Env& env, uint64_t cycle) { return cycle - env.reset_release_cycle; }

// Due tick of the request timer of a token, from the model's timer
uint64_t request_due_tick(Env& env, uint64_t token) {
  env.model->settle(env.cycle);
  for (const Timer& t : env.model->started_timers())
    if (t.token == token && !t.cancel) return (since_release(env, t.due) + 250) / kTickCycles;
  report.fail(env.cycle, "no request timer was started for token 0x%012llx", (unsigned long long)token);
  return 0;
}

// Run until the next cycle whose offset inside the 256-cycle tick grid is phase
void run_to_phase(Env& env, uint64_t phase) {
  while (!env.hung && since_release(env, env.cycle) % kTickCycles != phase % kTickCycles) env.run(1);
}

// Write ACK_TIMEOUT and return the cycle from which it holds
uint64_t write_ack_timeout(Env& env, uint32_t value) {
  auto op = env.post_write(DESK, reg::ACK_TIMEOUT, value);
  env.run_until([&] { return op->done; }, 2000, "the write of ACK_TIMEOUT");
  return op->bvalid_cycle;
}

// Send orders on ports from first up and wait until each has started on egress
std::vector<int> start_orders(Env& env, const std::vector<Msg>& orders, int first) {
  std::vector<int> ids;
  for (size_t i = 0; i < orders.size(); i++) ids.push_back(env.send(first + int(i) % kPorts, orders[i]));
  env.run_until([&] {
    for (int id : ids)
      if (!env.model->sent[id].egressed) return false;
    return true;
  }, 2000, "egress starts of the orders");
  for (int id : ids) {
    const Sent& m = env.model->sent[id];
    if (!m.responded || m.rsp.kind != RSP_ACK)
      report.fail(env.cycle, "order on port %d slot %d was not acked", m.port, m.intent.slot);
  }
  return ids;
}

// Wait until the model has placed every report of the given orders
bool wait_reports(Env& env, const std::vector<uint64_t>& tokens, uint64_t timeout) {
  uint64_t limit = env.cycle + timeout;
  while (!env.hung) {
    env.model->settle(env.cycle);
    bool open = std::any_of(tokens.begin(), tokens.end(), [&](uint64_t t) { return env.model->timer_waiting(t); });
    if (!open) return true;
    if (env.cycle >= limit) {
      report.fail(env.cycle, "timers still wait for their reports %llu cycles on", (unsigned long long)timeout);
      return false;
    }
    env.run(256);
  }
  return false;
}

// Check the expired bits of the orders, and that every report came in the exact cycle the wheel gives
void check_expired(Env& env, const std::vector<uint64_t>& due, const std::vector<uint64_t>& running,
                   uint64_t reports, uint64_t exact) {
  env.model->settle(env.cycle);
  for (uint64_t t : due) {
    const Order* o = env.model->order_by_token(t);
    if (!o || !o->request_expired)
      report.fail(env.cycle, "the request of token 0x%012llx was not reported expired (Ack-deadline wheel)",
                  (unsigned long long)t);
  }
  for (uint64_t t : running) {
    const Order* o = env.model->order_by_token(t);
    if (o && o->request_expired)
      report.fail(env.cycle, "the request of token 0x%012llx expired before its due time (Ack-deadline wheel)",
                  (unsigned long long)t);
  }
  uint64_t made = env.model->deadline_reports - reports;
  uint64_t placed = env.model->wheel_exact - exact;
  report.info("[%8llu] %llu missed-deadline reports, %llu in the exact cycle the wheel gives, %zu expected",
              (unsigned long long)env.cycle, (unsigned long long)made, (unsigned long long)placed, due.size());
  if (made != due.size() || placed != due.size())
    report.fail(env.cycle, "%llu reports and %llu in their exact cycle, expected %zu of each", (unsigned long long)made,
                (unsigned long long)placed, due.size());
}

// Send exchange acks for orders it has left unanswered
void ack_orders(Env& env, const std::vector<int>& ids) {
  for (int id : ids) {
    const Sent& m = env.model->sent[id];
    DcRecord r;
    r.type = DC_ACK;
    r.session = m.intent.session;
    r.side = m.intent.side;
    r.symbol = m.intent.symbol;
    r.token = m.rsp.token;
    r.price = m.intent.price;
    r.qty = m.intent.qty;
    env.send_dropcopy(r);
  }
  env.wait_quiet(8000);
}

std::vector<uint64_t> tokens_of(Env& env, const std::vector<int>& ids) {
  std::vector<uint64_t> tokens;
  for (int id : ids) tokens.push_back(env.model->sent[id].rsp.token);
  return tokens;
}

// Orders started under a timeout one span plus 1,856 cycles and under 1,856 cycles share buckets, a lap apart.
// Each round starts two long, two short and two long timers inside one tick window, one of each pair in each lane.
// Each wheel then passes a long timer, reports the short one and passes the other long one, so every report depends
// on the pass before it.
constexpr uint32_t kLapLong = 264000;
constexpr uint32_t kLapShort = kLapLong - kBuckets * kTickCycles;
constexpr int kLapRounds = 8;

void scenario_deadline_laps(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  set_backpressure(env, false);
  write_ack_timeout(env, kLapLong);
  report.info("[%8llu] ACK_TIMEOUT %u, and %u for the middle orders of each round", (unsigned long long)env.cycle,
              kLapLong, kLapShort);
  uint64_t reports = env.model->deadline_reports;
  uint64_t exact = env.model->wheel_exact;

  // Start windows of one due tick begin 58 cycles before a tick, since 1,856 + 250 is 8 ticks and 58 cycles
  std::vector<int> long_ids, short_ids;
  for (int round = 0; round < kLapRounds && !env.hung; round++) {
    run_to_phase(env, kTickCycles - (kLapShort + 250) % kTickCycles);
    uint64_t window = since_release(env, env.cycle) + 16;
    std::vector<Msg> first, middle, last;
    for (int k = 0; k < 2; k++) {
      int slot = 16 + (4 * round + k) % 16;
      first.push_back(new_order(slot, 0, 5, k));
      middle.push_back(new_order(2 * round + k, 1, 5, 2 + k));
      last.push_back(new_order(16 + (4 * round + 2 + k) % 16, 1, 5, 2 + k));
    }
    auto a = start_orders(env, first, 0);
    write_ack_timeout(env, kLapShort);
    auto b = start_orders(env, middle, 4);
    write_ack_timeout(env, kLapLong);
    auto c = start_orders(env, last, 8);

    // Every start must fall in the window, so all six timers share one bucket
    uint64_t tick = (window + kLapShort + 250) / kTickCycles;
    for (auto* group : {&a, &c})
      for (int id : *group) {
        if (request_due_tick(env, env.model->sent[id].rsp.token) != tick + kBuckets)
          report.fail(env.cycle, "round %d: a long timer is not due in tick %llu", round,
                      (unsigned long long)(tick + kBuckets));
        long_ids.push_back(id);
      }
    for (int id : b) {
      if (request_due_tick(env, env.model->sent[id].rsp.token) != tick)
        report.fail(env.cycle, "round %d: a short timer is not due in tick %llu", round, (unsigned long long)tick);
      short_ids.push_back(id);
    }
    report.info("[%8llu] round %d: 4 timers due in tick %llu and 2 in tick %llu, bucket %llu",
                (unsigned long long)env.cycle, round, (unsigned long long)(tick + kBuckets), (unsigned long long)tick,
                (unsigned long long)(tick % kBuckets));
  }

  // Outlast the short timers, then answer the long ones
  env.run(kLapShort + 2000);
  env.wait_quiet(8000);
  auto short_tokens = tokens_of(env, short_ids);
  auto long_tokens = tokens_of(env, long_ids);
  wait_reports(env, short_tokens, 20000);
  check_expired(env, short_tokens, long_tokens, reports, exact);
  ack_orders(env, long_ids);
  write_ack_timeout(env, 0);
  reconcile_scopes(env);
  readback_orders(env, short_tokens);
  readback_orders(env, long_tokens);
  check_ring(env);
  check_stats(env);
}

// A bucket keeps the lap of an answered timer, lap C, and holds timers started under a timeout of 16 spans. Once
// ACK_TIMEOUT is rewritten to 261,944 cycles, an order that starts while the walk steps through that bucket is linked
// into it with lap C + 1. It must be reported one span later, in its exact cycle, which fails if the end of the walk
// writes the lap of the other timers over the one the link lowered.
constexpr uint32_t kRewriteLong = 16 * kBuckets * kTickCycles + 3000;
constexpr uint32_t kRewriteAnswered = 2000;
constexpr uint32_t kRewriteShort = 261944;
constexpr int kRewriteTimers = 30;

void scenario_deadline_rewrite(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  set_backpressure(env, false);
  write_ack_timeout(env, kRewriteLong);
  uint64_t reports = env.model->deadline_reports;
  uint64_t exact = env.model->wheel_exact;

  // Start the long timers early in a window of one due tick. Every order of the run uses an even slot, so all of
  // them are timed by the wheel of lane 0.
  run_to_phase(env, kTickCycles - (kRewriteLong + 250) % kTickCycles);
  uint64_t sent = env.cycle;
  std::vector<Msg> orders;
  for (int k = 0; k < kRewriteTimers; k++) orders.push_back(new_order(4 + 2 * k, k % 2, 5, k % kSessions));
  auto held = start_orders(env, orders, 0);
  uint64_t latency = env.model->sent[held[0]].egress_start - sent;
  uint64_t due = request_due_tick(env, env.model->sent[held[0]].rsp.token);
  for (int id : held)
    if (request_due_tick(env, env.model->sent[id].rsp.token) != due)
      report.fail(env.cycle, "the long timers do not share one due tick");
  auto in_lane_0 = [&](const std::vector<int>& ids) {
    for (int id : ids)
      if (lane_of(token_handle(env.model->sent[id].rsp.token)))
        report.fail(env.cycle, "order on slot %d took a handle of lane 1", env.model->sent[id].intent.slot);
  };
  in_lane_0(held);
  uint64_t walk_tick = due - 16 * kBuckets;
  uint64_t walk_cycle = kTickCycles * walk_tick + 2;
  report.info("[%8llu] %d timers due in tick %llu, in the bucket the walk loads in cycle %llu (tick %llu)",
              (unsigned long long)env.cycle, kRewriteTimers, (unsigned long long)due,
              (unsigned long long)(env.reset_release_cycle + walk_cycle), (unsigned long long)walk_tick);

  // Give the bucket the walk's own lap with an order due in that tick, then answer it
  write_ack_timeout(env, kRewriteAnswered);
  uint64_t target = walk_cycle - kRewriteAnswered - 120;
  if (since_release(env, env.cycle) + latency >= target) {
    report.fail(env.cycle, "the bucket comes too soon for an order due in it");
    return;
  }
  env.run(target - latency - since_release(env, env.cycle));
  auto answered = start_orders(env, {new_order(0, 0, 5, 1)}, 1);
  if (request_due_tick(env, env.model->sent[answered[0]].rsp.token) != walk_tick)
    report.fail(env.cycle, "the answered order is not due in tick %llu", (unsigned long long)walk_tick);
  in_lane_0(answered);
  ack_orders(env, answered);

  // Rewrite the timeout with the long timers linked, and start an order while the walk steps through the bucket
  uint64_t rewrite = write_ack_timeout(env, kRewriteShort);
  report.info("[%8llu] ACK_TIMEOUT %u from cycle %llu", (unsigned long long)env.cycle, kRewriteShort,
              (unsigned long long)rewrite);
  target = walk_cycle + kRewriteTimers;
  if (since_release(env, env.cycle) + latency >= target) {
    report.fail(env.cycle, "the walk reaches the bucket before the last order can start");
    return;
  }
  env.run(target - latency - since_release(env, env.cycle));
  auto late = start_orders(env, {new_order(2, 1, 5, 0)}, 0);
  in_lane_0(late);
  const Sent& last = env.model->sent[late[0]];
  int64_t offset = int64_t(since_release(env, last.egress_start)) - int64_t(walk_cycle);
  report.info("[%8llu] last order started %lld cycles after the walk's load of the bucket",
              (unsigned long long)env.cycle, (long long)offset);
  if (offset < 6 || offset > 2 * kRewriteTimers - 6)
    report.fail(env.cycle, "the last order started %lld cycles after the load, outside the walk's steps of the "
                "bucket", (long long)offset);
  if (request_due_tick(env, last.rsp.token) != due - 15 * kBuckets)
    report.fail(env.cycle, "the last order is not due in tick %llu", (unsigned long long)(due - 15 * kBuckets));

  // Wait one span for its report
  env.run(kRewriteShort + 1000);
  env.wait_quiet(8000);
  auto last_tokens = tokens_of(env, late);
  auto held_tokens = tokens_of(env, held);
  wait_reports(env, last_tokens, 20000);
  check_expired(env, last_tokens, held_tokens, reports, exact);
  write_ack_timeout(env, 0);
  ack_orders(env, held);
  reconcile_scopes(env);
  readback_orders(env, last_tokens);
  readback_orders(env, held_tokens);
  check_ring(env);
  check_stats(env);
}

// Self-match prevention under random traffic. Accounts 0 to 9 share symbols 100 to 102 through slots 64 to 93,
// accounts 0 to 6 participate at first, and prices stay within a few ticks of the reference, so that crosses and
// full ladders are frequent.
constexpr int kSmpAccounts = 10;
constexpr int kSmpSymbols = 3;
constexpr int kSmpSlotBase = 64;
constexpr int kSmpPorts = 12;

int smp_slot(int account, int k) { return kSmpSlotBase + account * kSmpSymbols + k; }

void scenario_smp_random(Env& env) {
  env.reset(8);
  Setup s;
  s.port_rate = 16384;
  s.port_depth = 8;
  if (!bring_up(env, s)) return;
  std::vector<int> symbols;
  for (int k = 0; k < kSmpSymbols; k++) symbols.push_back(slot_symbol(k));
  for (int a = 0; a < kSmpAccounts; a++)
    for (int k = 0; k < kSmpSymbols; k++) write_slot(env, smp_slot(a, k), a, symbols[k], s.long_limit, s.short_limit, 0);

  // The traffic takes each order's account and symbol from the model's slots
  env.model->settle(env.cycle);
  uint32_t mask = 0x7F;
  write_smp_accounts(env, mask);
  set_backpressure(env, env.opt.backpressure);
  ExchangePolicy& x = env.exchange.policy;
  x.fill_prob = 0.25;
  x.partial_prob = 0.6;
  x.unsolicited_prob = 0.04;
  x.exch_reject_prob = 0.02;
  x.replace_reject_prob = 0.15;

  // Buys from 9 ticks below the reference to 2 above it, sells the other way round. A replace moves its order
  // by up to 2 ticks, or keeps the price.
  auto price = [](const Msg& m, Rng& rng) -> uint32_t {
    if (m.type == MSG_REPLACE) return m.price;
    uint32_t ref = symbol_price(m.symbol);
    int offset = std::uniform_int_distribution<int>(-2, 9)(rng);
    return m.side == 0 ? ref - offset : ref + offset;
  };
  auto start = [&] {
    for (int p = 0; p < kSmpPorts; p++) {
      start_traffic(env, p, env.opt.load);
      Traffic& t = env.strategies[p].traffic;
      t.slots.clear();
      for (int a : {p % kSmpAccounts, (p + 5) % kSmpAccounts})
        for (int k = 0; k < kSmpSymbols; k++) t.slots.push_back(smp_slot(a, k));
      t.cancel_frac = 0.15;
      t.replace_frac = 0.2;
      t.malformed_frac = 0.01;
      t.price = price;
    }
  };
  auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(env.rng); };

  // A buy held on a stopped session is tracked from its decision, so a sell of another account at its price is
  // rejected. Killing the buy on egress unwinds it, and the same sell then passes. A message of another symbol
  // goes first, because the head of a held session has already started and can no longer be killed.
  {
    int symbol = symbols[0];
    uint32_t at = symbol_price(symbol) + 1;
    env.sessions[1].egress.hold = true;
    Msg head = new_order(smp_slot(9, 1), 0, 5, 1);
    head.account = 9;
    head.symbol = symbols[1];
    head.price = symbol_price(symbols[1]) - 20;
    env.send(9, head);
    env.run(40);
    Msg buy = new_order(smp_slot(0, 0), 0, 5, 1);
    buy.account = 0;
    buy.symbol = symbol;
    buy.price = at;
    int held = env.send(0, buy);
    env.run(80);
    Msg sell = new_order(smp_slot(1, 0), 1, 5, 0);
    sell.account = 1;
    sell.symbol = symbol;
    sell.price = at;
    expect_reason(env, transact(env, 1, sell), RSN_SELF_MATCH, "sell across a buy held on egress");
    readback_ladder(env, symbol, 0);
    auto trip = env.post_write(DESK, reg::TRIP, scope_of_account(0));
    env.run_until([&] { return trip->done; }, 1000, "TRIP write");
    env.run(20);
    env.sessions[1].egress.hold = false;
    env.wait_quiet(4000);
    expect_reason(env, env.model->sent[held], RSN_KILLED, "held buy after its account's trip");
    readback_ladder(env, symbol, 0);
    const Sent& again = transact(env, 1, sell);
    expect_reason(env, again, RSN_NONE, "the same sell after the unwind");
    env.wait_quiet(4000);
    two_key_reset(env, scope_of_account(0));
    arm(env, scope_of_account(0));
    env.model->settle(env.cycle);
    report.info("[%8llu] %llu self-match outcomes explained by the killed buy", (unsigned long long)env.cycle,
                (unsigned long long)env.model->smp.uncertain);
  }
  auto run_with_reads = [&](uint64_t cycles) {
    uint64_t until = env.cycle + cycles;
    while (env.cycle < until && !env.hung) {
      env.run(400);
      readback_ladder(env, symbols[pick(0, kSmpSymbols - 1)], pick(0, 1));
    }
  };

  uint64_t end = env.cycle + env.opt.cycles;
  int round = 0;
  while (env.cycle < end && !env.hung) {
    round++;
    start();
    run_with_reads(1200);

    // Flip one account's participation under traffic
    mask ^= 1u << pick(0, kSmpAccounts - 1);
    write_smp_accounts(env, mask);
    run_with_reads(800);

    // Hold one session, so that messages queue there, and trip the account with the most new orders and
    // replaces waiting for it. Those are killed on egress and unwound. Every other round the trip is
    // cancel-on-kill, and the walk cancels the account's orders.
    int session = pick(0, kSessions - 1);
    bool walk = round % 2 == 0;
    env.sessions[session].egress.hold = true;
    env.run(150);
    int waiting[kSmpAccounts] = {};
    for (auto it = env.model->sent.rbegin(); it != env.model->sent.rend() && it - env.model->sent.rbegin() < 400;
         ++it) {
      const Msg& m = it->intent;
      bool order = m.type == MSG_NEW || m.type == MSG_REPLACE;
      if (order && it->accepted && !it->framer_reject && !it->responded && m.session == session &&
          m.account < kSmpAccounts)
        waiting[m.account]++;
    }
    int account = pick(0, kSmpAccounts - 1);
    for (int a = 0; a < kSmpAccounts; a++)
      if (waiting[a] > waiting[account]) account = a;
    int scope = scope_of_account(account);
    if (walk) env.write(DESK, reg::KILL_ACTION, 1u << scope);
    auto trip = env.post_write(DESK, reg::TRIP, scope);
    env.run_until([&] { return trip->done; }, 1000, "TRIP write");
    env.run(30);
    env.sessions[session].egress.hold = false;
    report.info("[%8llu] round %d: account %d tripped%s with session %d held and %d of its messages waiting there",
                (unsigned long long)env.cycle, round, account, walk ? " with cancel-on-kill" : "", session,
                waiting[account]);
    mask ^= 1u << pick(0, kSmpAccounts - 1);
    write_smp_accounts(env, mask);
    run_with_reads(1500);

    // Ladders at rest, then every scope back to service
    stop_traffic(env);
    env.wait_quiet(40000);
    env.model->settle(env.cycle);
    readback_ladders(env, symbols);
    if (walk) wait_walk(env, 200000);
    reconcile_scopes(env);
    for (int sc = 0; sc < kScopes; sc++) {
      if (env.model->scope_state(sc) == SCOPE_ARMED) continue;
      if (env.model->scope_state(sc) == SCOPE_TRIPPED) two_key_reset(env, sc);
      arm(env, sc);
    }
    if (walk) env.write(DESK, reg::KILL_ACTION, 0);
    report.info("[%8llu] round %d done: %llu responses, %llu SELF_MATCH, %llu SELF_MATCH_DEPTH, %d errors",
                (unsigned long long)env.cycle, round, (unsigned long long)env.model->responses,
                (unsigned long long)env.model->smp.self_match, (unsigned long long)env.model->smp.depth,
                report.errors);
  }
  set_backpressure(env, false);
  env.wait_quiet(40000);
  readback_ladders(env, symbols);
  readback_slots(env, kSmpSlotBase + kSmpAccounts * kSmpSymbols);
  env.model->settle(env.cycle);
  int high = std::min(env.model->handles_high(), 2048);
  for (int h = 0; h < high; h++) readback_order(env, h);
  report.info("[%8llu] read back %d order entries, %d in use", (unsigned long long)env.cycle, high,
              env.model->handles_in_use());
  check_ring(env);
  check_stats(env);

  // The run must have reached both new rejects
  env.model->settle(env.cycle);
  if (!env.model->smp.self_match) report.fail(env.cycle, "no SELF_MATCH reject in the whole run");
  if (!env.model->smp.depth) report.fail(env.cycle, "no SELF_MATCH_DEPTH reject in the whole run");
  report.info("[%8llu] %llu participating messages checked, %llu SELF_MATCH and %llu SELF_MATCH_DEPTH rejects, %llu "
              "ladder reads", (unsigned long long)env.cycle, (unsigned long long)env.model->smp.checked,
              (unsigned long long)env.model->smp.self_match, (unsigned long long)env.model->smp.depth,
              (unsigned long long)env.model->smp.reads);
}

const ScenarioEntry kScenarios[] = {
    {"idle-latency", scenario_idle_latency},
    {"one-port", scenario_one_port},
    {"random", scenario_random},
    {"reset", scenario_reset},
    {"reset-idle", scenario_reset_idle},
    {"faults", scenario_faults},
    {"flood", scenario_flood},
    {"kill", scenario_kill},
    {"deadline-burst", scenario_deadline_burst},
    {"deadline-laps", scenario_deadline_laps},
    {"deadline-rewrite", scenario_deadline_rewrite},
    {"smp-random", scenario_smp_random},
};

std::vector<ScenarioEntry> all_scenarios() {
  std::vector<ScenarioEntry> list(std::begin(kScenarios), std::end(kScenarios));
  directed_scenarios(list);
  kill_scenarios(list);
  smp_scenarios(list);
  throughput_scenarios(list);
  lane_scenarios(list);
  ecc_scenarios(list);
  config_scenarios(list);
  cancel_scenarios(list);
  notional_scenarios(list);
  return list;
}

}  // namespace

std::vector<std::string> scenario_names() {
  std::vector<std::string> names;
  for (const auto& e : all_scenarios()) names.push_back(e.name);
  return names;
}

bool run_scenario(Env& env, const std::string& name) {
  for (const auto& e : all_scenarios()) {
    if (name == e.name) {
      e.run(env);
      return true;
    }
  }
  return false;
}

}  // namespace pl
