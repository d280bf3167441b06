// Top-level harness scenarios

#include "pl_tb_scenarios.h"

#include <algorithm>
#include <cmath>

#include "pl_tb_env.h"
#include "pl_tb_model.h"

namespace pl {

namespace {

// Standard configuration of a run
struct Setup {
  uint32_t weight[kPorts];
  uint32_t port_rate = 65536;
  uint32_t port_depth = 64;
  uint32_t cancel_rate = 4096;
  uint32_t cancel_depth = 4;
  uint32_t quota = 2048;
  uint64_t buy_limit = 1ULL << 44;
  uint64_t sell_limit = 1ULL << 44;
  uint64_t max_notional = 1ULL << 34;
  uint32_t max_qty = 100000;
  uint32_t account_rate = 65536;
  uint32_t account_depth = 64;
  int slots = 64;
  uint32_t long_limit = 1000000;
  uint32_t short_limit = 1000000;
  uint32_t band = 0x1000;
  uint32_t kill_action0 = 0;
  uint32_t kill_action1 = 0;
  bool live = true;
  Setup() {
    for (int p = 0; p < kPorts; p++) weight[p] = 1;
  }
};

// Slot i belongs to account i mod 32 and trades symbol 100 + i
int slot_account(int slot) { return slot % kAccounts; }
int slot_symbol(int slot) { return 100 + slot; }
uint32_t symbol_price(int symbol) { return 10000 + 10 * symbol; }

void set_backpressure(Env& env, bool on) {
  double p = on ? 0.7 : 1.0;
  for (auto& st : env.strategies) {
    st.response.ready_prob = on ? 0.8 : 1.0;
    st.ingress.gap_prob = on ? 0.2 : 0.0;
  }
  for (auto& se : env.sessions) se.egress.ready_prob = p;
  env.exchange.dropcopy.gap_prob = on ? 0.3 : 0.0;
  env.exchange.refprice.gap_prob = on ? 0.3 : 0.0;
  env.masters[DESK].ready_prob = on ? 0.7 : 1.0;
  env.masters[SAFETY].ready_prob = on ? 0.7 : 1.0;
}

bool wait_init(Env& env) {
  uint64_t start = env.cycle;
  env.run(6);
  while (true) {
    int resp = 0;
    uint32_t status = env.read(DESK, reg::STATUS, &resp);
    if (env.hung) return false;
    if (status & 1) break;
    if (env.cycle - start > uint64_t(kSlots) + 400) {
      report.fail(env.cycle, "STATUS[0] never rose after reset (Reset and initialization)");
      return false;
    }
    env.run(64);
  }
  report.info("[%8llu] initialization done %llu cycles after reset release", (unsigned long long)env.cycle,
              (unsigned long long)(env.cycle - env.reset_release_cycle));
  return true;
}

void write_slot(Env& env, int slot, int account, int symbol, uint32_t long_limit, uint32_t short_limit,
                int32_t position) {
  uint32_t data[8] = {};
  data[0] = long_limit;
  data[1] = short_limit;
  data[2] = uint32_t(position);
  data[5] = uint32_t(account) | (uint32_t(symbol) << 16);
  env.table_write(DESK, TABLE_SLOT, slot, data);
}

void write_symbol(Env& env, int symbol, uint32_t band, bool restricted) {
  uint32_t data[8] = {};
  data[1] = band | (restricted ? 1u << 16 : 0);
  env.table_write(DESK, TABLE_SYMBOL, symbol, data);
}

void write64(Env& env, uint32_t addr, uint64_t value) {
  env.write(DESK, addr, uint32_t(value));
  env.write(DESK, addr + 4, uint32_t(value >> 32));
}

void configure_port(Env& env, int p, const Setup& s) {
  uint32_t base = reg::PORT_BASE + p * reg::PORT_STRIDE;
  env.write(DESK, base + 0x00, s.weight[p]);
  env.write(DESK, base + 0x04, s.port_rate);
  env.write(DESK, base + 0x08, s.port_depth);
  env.write(DESK, base + 0x0C, s.cancel_rate);
  env.write(DESK, base + 0x10, s.cancel_depth);
  env.write(DESK, base + 0x14, s.quota);
}

void configure_account(Env& env, int a, const Setup& s) {
  uint32_t base = reg::ACCOUNT_BASE + a * reg::ACCOUNT_STRIDE;
  write64(env, base + 0x00, s.buy_limit);
  write64(env, base + 0x08, s.sell_limit);
  write64(env, base + 0x10, s.max_notional);
  env.write(DESK, base + 0x18, s.max_qty);
  env.write(DESK, base + 0x1C, s.account_rate);
  env.write(DESK, base + 0x20, s.account_depth);
  env.write(DESK, base + 0x24, a % 8);
}

bool bring_up(Env& env, const Setup& s) {
  if (!wait_init(env)) return false;
  if (env.read(SAFETY, reg::ID) != reg::BLOCK_ID) report.fail(env.cycle, "safety port ID read failed");
  for (int p = 0; p < kPorts; p++) configure_port(env, p, s);
  for (int a = 0; a < kAccounts; a++) configure_account(env, a, s);
  env.write(DESK, reg::KILL_ACTION, s.kill_action0);
  env.write(DESK, reg::KILL_ACTION + 4, s.kill_action1);
  env.write(DESK, reg::RESET_WINDOW, 64);
  for (int i = 0; i < s.slots; i++) {
    write_slot(env, i, slot_account(i), slot_symbol(i), s.long_limit, s.short_limit, 0);
    write_symbol(env, slot_symbol(i), s.band, false);
  }
  for (int i = 0; i < s.slots; i++) env.send_price(slot_symbol(i), symbol_price(slot_symbol(i)));
  env.run_until([&] { return env.exchange.refprice.depth() == 0; }, 20000, "price feed");
  if (s.live)
    for (int k = 0; k < kSessions; k++) env.write(DESK, reg::SESSION_MODE + 4 * k, MODE_LIVE);
  env.run(20);
  report.info("[%8llu] configuration done: %d ports, %d accounts, %d slots and symbols priced, sessions %s",
              (unsigned long long)env.cycle, kPorts, kAccounts, s.slots, s.live ? "live" : "inhibited");
  return !env.hung;
}

Msg new_order(int slot, int side, uint32_t qty, int session = 0, int price_offset = 0) {
  Msg m;
  m.type = MSG_NEW;
  m.session = session;
  m.side = side;
  m.slot = slot;
  m.account = slot_account(slot);
  m.symbol = slot_symbol(slot);
  m.price = symbol_price(m.symbol) + price_offset;
  m.qty = qty;
  return m;
}

Msg cancel_of(uint64_t token, int session) {
  Msg m;
  m.type = MSG_CANCEL;
  m.session = session;
  m.token = token;
  return m;
}

Msg replace_of(const Msg& order, uint64_t token, uint32_t price, uint32_t qty) {
  Msg m = order;
  m.type = MSG_REPLACE;
  m.token = token;
  m.price = price;
  m.qty = qty;
  return m;
}

// Sends one message and waits for its response
const Sent& transact(Env& env, int port, const Msg& m, uint64_t timeout = 4000) {
  int id = env.send(port, m);
  env.run_until([&] { return env.model->sent[id].responded || !env.model->sent[id].expects_response; }, timeout,
                "a response");
  return env.model->sent[id];
}

int expect_reason(Env& env, const Sent& s, int reason, const char* what) {
  int got = s.rsp.kind == RSP_ACK ? RSN_NONE : s.rsp.reason;
  if (!s.responded) got = -1;
  if (got != reason)
    report.fail(env.cycle, "%s: got %s, expected %s", what, got < 0 ? "no response" : got ? reason_name(got) : "ack",
                reason ? reason_name(reason) : "ack");
  else
    report.info("[%8llu] %-40s %s", (unsigned long long)env.cycle, what, reason ? reason_name(reason) : "ack");
  return got;
}

void disable_exchange(Env& env) { env.exchange.policy.enabled = false; }

void quiet_exchange(Env& env) {
  ExchangePolicy& p = env.exchange.policy;
  p.fill_prob = 0;
  p.unsolicited_prob = 0;
  p.exch_reject_prob = 0;
  p.lost_ack_prob = 0;
  p.overfill_prob = 0;
  p.unknown_token_prob = 0;
}

std::vector<TripRecord> read_ring(Env& env, int port, uint32_t* count) {
  std::vector<TripRecord> records;
  *count = env.read(port, reg::RING_BASE);
  uint32_t n = std::min<uint32_t>(*count, kRingDepth);
  for (uint32_t i = *count - n; i < *count; i++) {
    env.write(port, reg::RING_BASE + 4, i % kRingDepth);
    uint32_t words[4];
    for (int w = 0; w < 4; w++) words[w] = env.read(port, reg::RING_BASE + 0x10 + 4 * w);
    records.push_back(unpack_trip(words));
  }
  return records;
}

void print_ring(const std::vector<TripRecord>& records, uint32_t count) {
  static const char* kinds[] = {"?", "trip", "reset", "re-arm"};
  report.info("event ring: %u records", count);
  for (const auto& r : records)
    report.info("  #%-3u %-7s %-11s cause %-17s detail 0x%08x tod %llu", r.serial, r.kind < 4 ? kinds[r.kind] : "?",
                scope_name(r.scope).c_str(), cause_name(r.cause), r.detail, (unsigned long long)r.tod);
}

void check_ring(Env& env) {
  env.wait_quiet(20000);
  env.run(32);
  env.model->settle(env.cycle);
  uint32_t count = 0;
  std::vector<TripRecord> records = read_ring(env, DESK, &count);
  env.model->check_ring(records, count, env.cycle);
}

int read_scope_state(Env& env, int scope) {
  uint32_t word = env.read(DESK, reg::SCOPE_STATE + 4 * (scope / 16));
  return (word >> (2 * (scope % 16))) & 3;
}

void expect_scope(Env& env, int scope, int state, const char* when) {
  static const char* names[] = {"ARMED", "TRIPPED", "CANCEL_ONLY", "3"};
  env.model->settle(env.cycle);
  int got = read_scope_state(env, scope);
  int model = env.model->scope_state(scope);
  if (got != state || model != state)
    report.fail(env.cycle, "%s: %s reads %s, model %s, expected %s", when, scope_name(scope).c_str(), names[got],
                names[model], names[state]);
  else
    report.info("[%8llu] %s: %s is %s", (unsigned long long)env.cycle, when, scope_name(scope).c_str(), names[got]);
}

// Both ports write their key in the same cycle
bool two_key_reset(Env& env, int scope, int gap = 0) {
  uint32_t nonce = env.read(DESK, reg::NONCE) & 0xFFFFFF;
  uint32_t safety_nonce = env.read(SAFETY, reg::NONCE) & 0xFFFFFF;
  if (nonce != safety_nonce) report.fail(env.cycle, "NONCE reads 0x%06x on desk, 0x%06x on safety", nonce, safety_nonce);
  env.model->settle(env.cycle);
  if (nonce != env.model->current_nonce())
    report.fail(env.cycle, "NONCE reads 0x%06x, model has 0x%06x", nonce, env.model->current_nonce());
  uint32_t key = (uint32_t(scope) << 24) | nonce;
  auto desk = env.post_write(DESK, reg::RESET_KEY, key);
  if (gap) env.run(gap);
  auto safety = env.post_write(SAFETY, reg::RESET_KEY, key);
  env.run_until([&] { return desk->done && safety->done; }, 2000, "reset keys");
  env.run(8);
  report.info("[%8llu] two-key reset of %s written with nonce 0x%06x", (unsigned long long)env.cycle,
              scope_name(scope).c_str(), nonce);
  return desk->resp == 0 && safety->resp == 0;
}

void arm(Env& env, int scope) {
  env.write(DESK, reg::ARM, scope);
  env.run(8);
}

void print_latency(Env& env) {
  report.info("port  egress  share   p99 gate  max gate  rejects");
  uint64_t total = 0;
  for (int p = 0; p < kPorts; p++) total += env.model->egress_count[p];
  for (int p = 0; p < kPorts; p++) {
    const auto& lat = env.model->gate_latency[p];
    report.info("%4d  %6llu  %5.1f%%  %8llu  %8llu  %7llu", p, (unsigned long long)env.model->egress_count[p],
                total ? 100.0 * env.model->egress_count[p] / total : 0.0, (unsigned long long)percentile(lat, 99),
                (unsigned long long)(lat.empty() ? 0 : *std::max_element(lat.begin(), lat.end())),
                (unsigned long long)env.model->reject_count[p]);
  }
}

void start_traffic(Env& env, int port, double rate, std::vector<int> sessions = {0, 1, 2, 3}) {
  Traffic& t = env.strategies[port].traffic;
  t.enabled = true;
  t.rate = rate;
  t.sessions = sessions;
  t.slots = {port, port + 16, port + 32, port + 48};
}

void stop_traffic(Env& env) {
  for (auto& st : env.strategies) st.traffic.enabled = false;
}

void readback_slots(Env& env, int count) {
  env.model->settle(env.cycle);
  for (int i = 0; i < count; i++) {
    uint32_t data[8];
    bool ok = env.table_read(DESK, TABLE_SLOT, i, data);
    env.model->check_table_read(TABLE_SLOT, i, data, !ok, env.cycle);
  }
  for (int a = 0; a < kAccounts; a++) {
    uint32_t base = reg::ACCOUNT_BASE + a * reg::ACCOUNT_STRIDE;
    uint64_t buy = env.read(DESK, base + 0x28);
    buy |= uint64_t(env.read(DESK, base + 0x2C)) << 32;
    uint64_t sell = env.read(DESK, base + 0x30);
    sell |= uint64_t(env.read(DESK, base + 0x34)) << 32;
    env.model->check_account_notional(a, buy, sell, env.cycle);
  }
  report.info("[%8llu] read back %d slots and %d account notionals", (unsigned long long)env.cycle, count, kAccounts);
}

void readback_orders(Env& env, const std::vector<uint64_t>& tokens) {
  env.model->settle(env.cycle);
  for (uint64_t t : tokens) {
    uint32_t data[8];
    bool ok = env.table_read(DESK, TABLE_ORDER, token_handle(t), data);
    env.model->check_table_read(TABLE_ORDER, token_handle(t), data, !ok, env.cycle);
  }
}

// Scenarios

void scenario_idle_latency(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  env.wait_quiet(2000);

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
  set_backpressure(env, env.opt.backpressure);
  for (int p = 0; p < kPorts; p++) {
    start_traffic(env, p, 0.04);
    env.strategies[p].traffic.malformed_frac = 0.03;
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
  readback_slots(env, s.slots);
  check_ring(env);
}

void scenario_reset(Env& env) {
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
  env.dut_reset_end(6);
  env.run_until([&] { return desk->done && safety->done; }, 200, "control reads after reset");
  report.info("[%8llu] control ports answered %llu and %llu cycles after reset release", (unsigned long long)env.cycle,
              (unsigned long long)(desk->done_cycle - env.reset_release_cycle),
              (unsigned long long)(safety->done_cycle - env.reset_release_cycle));
  if (desk->rdata != reg::BLOCK_ID || safety->rdata != reg::BLOCK_ID)
    report.fail(env.cycle, "ID read in the first cycle after reset gave 0x%08x and 0x%08x", desk->rdata, safety->rdata);

  // The orders presented at release are answered once the gate is configured
  if (!bring_up(env, s)) return;
  env.wait_quiet(20000);
  for (int p = 0; p < kPorts; p++) start_traffic(env, p, 0.05);
  env.run(env.opt.cycles / 2);
  stop_traffic(env);
  env.wait_quiet(40000);
  set_backpressure(env, false);
  readback_slots(env, s.slots);
  check_ring(env);
}

void scenario_flood(Env& env) {
  env.reset(8);
  Setup s;
  s.port_rate = 65536 / 64;
  s.port_depth = 8;
  s.cancel_rate = 65536 / 64;
  s.cancel_depth = 2;
  if (!bring_up(env, s)) return;
  int flood = env.opt.flood_port;
  for (int p = 0; p < kPorts; p++) {
    start_traffic(env, p, p == flood ? 1.0 : 1.0 / 200, {0, 1, 2, 3});
    Traffic& t = env.strategies[p].traffic;
    t.cancel_frac = p == flood ? 0.4 : 0.1;
    t.replace_frac = p == flood ? 0.0 : 0.05;
    t.max_queue = p == flood ? 4 : 2;
  }
  report.info("[%8llu] port %d floods new orders and cancels, the others send one message per 200 cycles",
              (unsigned long long)env.cycle, flood);
  env.run(env.opt.cycles);
  stop_traffic(env);
  env.wait_quiet(40000);
  print_latency(env);
  for (int p = 0; p < kPorts; p++) {
    if (p == flood) continue;
    uint64_t p99 = percentile(env.model->gate_latency[p], 99);
    if (p99 > 96) report.fail(env.cycle, "port %d: 99th-percentile gate latency %llu cycles above 96 (Targets)", p,
                              (unsigned long long)p99);
  }
  env.model->settle(env.cycle);
  uint32_t count = 0;
  std::vector<TripRecord> records = read_ring(env, DESK, &count);
  print_ring(records, count);
  env.model->check_ring(records, count, env.cycle);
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

  size_t gate_before = env.model->gate_cancels.size();
  auto trip = env.post_write(DESK, reg::TRIP, scope);
  env.run_until([&] { return trip->done; }, 1000, "TRIP write");
  report.info("[%8llu] %s tripped by the desk (write accepted in cycle %llu), action %s",
              (unsigned long long)env.cycle, scope_name(scope).c_str(), (unsigned long long)trip->accept_cycle,
              env.opt.action.c_str());
  env.run(env.opt.cycles / 2);
  stop_traffic(env);
  env.wait_quiet(40000);
  env.model->check_kill_bound(env.cycle);
  expect_scope(env, scope, SCOPE_TRIPPED, "after the trip");

  // Mass cancels sent for the scope
  size_t gates = env.model->gate_cancels.size() - gate_before;
  report.info("gate cancels sent: %zu", gates);
  for (size_t i = gate_before; i < env.model->gate_cancels.size(); i++)
    report.info("  gate cancel token 0x%012llx (handle %u)", (unsigned long long)env.model->gate_cancels[i],
                token_handle(env.model->gate_cancels[i]));
  if (walk && gates == 0) {
    if (env.opt.expect_walk)
      report.fail(env.cycle, "no gate cancels were sent for the cancel-on-kill trip of %s (Mass-cancel walk)",
                  scope_name(scope).c_str());
    else
      report.info("no gate cancels were seen (the mass-cancel walk is checked by the kill-walk test)");
  }

  two_key_reset(env, scope);
  expect_scope(env, scope, SCOPE_CANCEL_ONLY, "after the two-key reset");
  arm(env, scope);
  expect_scope(env, scope, SCOPE_ARMED, "after ARM");
  for (int p = 0; p < kPorts; p++) start_traffic(env, p, 0.03);
  env.run(2000);
  stop_traffic(env);
  env.wait_quiet(40000);
  uint32_t count = 0;
  env.model->settle(env.cycle);
  std::vector<TripRecord> records = read_ring(env, DESK, &count);
  print_ring(records, count);
  env.model->check_ring(records, count, env.cycle);
}

struct Entry {
  const char* name;
  void (*run)(Env&);
};

const Entry kScenarios[] = {
    {"idle-latency", scenario_idle_latency},
    {"one-port", scenario_one_port},
    {"random", scenario_random},
    {"reset", scenario_reset},
    {"flood", scenario_flood},
    {"kill", scenario_kill},
};

}  // namespace

std::vector<std::string> scenario_names() {
  std::vector<std::string> names;
  for (const auto& e : kScenarios) names.push_back(e.name);
  return names;
}

bool run_scenario(Env& env, const std::string& name) {
  for (const auto& e : kScenarios) {
    if (name == e.name) {
      e.run(env);
      return true;
    }
  }
  return false;
}

}  // namespace pl
