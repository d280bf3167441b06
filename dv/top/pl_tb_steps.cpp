// Top-level harness steps shared by the scenarios

#include "pl_tb_steps.h"

#include <algorithm>

namespace pl {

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

// Poll STATUS until the mass-cancel walk has ended
bool wait_walk(Env& env, uint64_t timeout) {
  uint64_t start = env.cycle;
  while (true) {
    int resp = 0;
    uint32_t status = env.read(DESK, reg::STATUS, &resp);
    if (env.hung) return false;
    if (!(status & 4)) break;
    if (env.cycle - start > timeout) {
      report.fail(env.cycle, "STATUS[2] still shows the walk active %llu cycles on (Mass-cancel walk)",
                  (unsigned long long)timeout);
      return false;
    }
    env.run(64);
  }
  report.info("[%8llu] walk inactive (STATUS[2] low)", (unsigned long long)env.cycle);
  return true;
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
  env.init_done_cycle = env.cycle;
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

// Writes this reset's EPOCH, which must come before any session goes live
bool write_epoch(Env& env) {
  uint32_t value = env.epoch_value();
  int resp = env.write(DESK, reg::EPOCH, value);
  report.info("[%8llu] EPOCH 0x%06x written (%s)", (unsigned long long)env.cycle, value, resp ? "SLVERR" : "OKAY");
  return resp == 0;
}

bool bring_up(Env& env, const Setup& s) {
  if (!wait_init(env)) return false;
  if (env.read(SAFETY, reg::ID) != reg::BLOCK_ID) report.fail(env.cycle, "safety port ID read failed");
  if (s.epoch) write_epoch(env);
  for (int p = 0; p < kPorts; p++) configure_port(env, p, s);
  for (int a = 0; a < kAccounts; a++) configure_account(env, a, s);
  env.write(DESK, reg::KILL_ACTION, s.kill_action0);
  env.write(DESK, reg::KILL_ACTION + 4, s.kill_action1);
  env.write(DESK, reg::RESET_WINDOW, 64);
  for (int i = 0; i < s.slots; i++) {
    write_slot(env, i, slot_account(i), slot_symbol(i), s.long_limit, s.short_limit, 0);
    write_symbol(env, slot_symbol(i), s.band, false);
  }
  if (s.prices)
    for (int i = 0; i < s.slots; i++) env.send_price(slot_symbol(i), symbol_price(slot_symbol(i)));
  env.run_until([&] { return env.exchange.refprice.depth() == 0; }, 20000, "price feed");
  if (s.live)
    for (int k = 0; k < kSessions; k++) env.write(DESK, reg::SESSION_MODE + 4 * k, MODE_LIVE);
  if (env.opt.ack_timeout) {
    env.write(DESK, reg::ACK_TIMEOUT, env.opt.ack_timeout);
    report.info("[%8llu] ack timeout %u cycles", (unsigned long long)env.cycle, env.opt.ack_timeout);
  }
  env.run(20);
  report.info("[%8llu] configuration done: %d ports, %d accounts, %d slots and symbols priced, sessions %s",
              (unsigned long long)env.cycle, kPorts, kAccounts, s.slots, s.live ? "live" : "inhibited");
  return !env.hung;
}

Msg new_order(int slot, int side, uint32_t qty, int session, int price_offset) {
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
const Sent& transact(Env& env, int port, const Msg& m, uint64_t timeout) {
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

std::vector<TripRecord> read_ring(Env& env, int port, uint32_t* count, uint32_t* lost, uint32_t* status) {
  std::vector<TripRecord> records;
  if (lost) {
    int resp = 0;
    *lost = env.read(port, reg::RING_LOST, &resp);
    if (resp) report.fail(env.cycle, "RING_LOST read got SLVERR (Event ring)");
  }
  if (status) *status = env.read(port, reg::STATUS);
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

void check_stats(Env& env) {
  env.wait_quiet(20000);
  env.run(32);
  env.model->settle(env.cycle);
  uint32_t port_stats[kPorts][6];
  uint32_t session_stats[kSessions][4];
  uint32_t feed[4];
  for (int p = 0; p < kPorts; p++)
    for (int i = 0; i < 6; i++) port_stats[p][i] = env.read(SAFETY, reg::PORT_STATS_BASE + p * reg::PORT_STATS_STRIDE + 4 * i);
  for (int s = 0; s < kSessions; s++)
    for (int i = 0; i < 4; i++)
      session_stats[s][i] = env.read(SAFETY, reg::SESSION_STATS_BASE + s * reg::SESSION_STATS_STRIDE + 4 * i);
  for (int i = 0; i < 4; i++) feed[i] = env.read(SAFETY, 0x1280 + 4 * i);
  env.model->check_stats(port_stats, session_stats, feed, env.cycle);

  env.check_lane_counters();
  report.info("[%8llu] statistics counters checked", (unsigned long long)env.cycle);
}

void check_ring_now(Env& env, bool allow_loss) {
  env.model->settle(env.cycle);
  uint32_t count = 0, lost = 0, status = 0;
  std::vector<TripRecord> records = read_ring(env, DESK, &count, &lost, &status);
  print_ring(records, count);
  report.info("[%8llu] RING_COUNT %u, RING_LOST %u, STATUS 0x%02x, model generated %zu records",
              (unsigned long long)env.cycle, count, lost, status, env.model->ring_generated());
  env.model->check_ring(records, count, lost, status, allow_loss, env.cycle);
}

void check_ring(Env& env, bool allow_loss) {
  env.wait_quiet(20000);
  env.run(32);
  check_ring_now(env, allow_loss);
}

// Lets the model place the reports of scopes it cannot otherwise tell are tripped
void reconcile_scopes(Env& env) {
  env.model->settle(env.cycle);
  for (int word = 0; word * 16 < kScopes; word++) {
    uint32_t bits = env.read(DESK, reg::SCOPE_STATE + 4 * word);
    for (int i = 0; i < 16 && word * 16 + i < kScopes; i++)
      env.model->on_scope_state(word * 16 + i, (bits >> (2 * i)) & 3, env.cycle);
  }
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
bool two_key_reset(Env& env, int scope, int gap) {
  uint32_t nonce = env.read(DESK, reg::NONCE) & 0xFFFFFF;
  uint32_t safety_nonce = env.read(SAFETY, reg::NONCE) & 0xFFFFFF;
  if (nonce != safety_nonce) report.fail(env.cycle, "NONCE reads 0x%06x on desk, 0x%06x on safety", nonce, safety_nonce);
  env.model->settle(env.cycle);
  env.model->check_nonce(nonce, env.cycle);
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

void start_traffic(Env& env, int port, double rate, std::vector<int> sessions) {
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
    env.model->check_table_read(TABLE_SLOT, i, data, !ok, env.cycle, nullptr, env.last_table_decision);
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

// A missed-deadline report can reach the lane between the command's go and its decision, so each expired bit
// may match the entry as the model had it before the read or after it
void readback_order(Env& env, uint32_t handle) {
  env.model->settle(env.cycle);
  Order before = env.model->order_entry(handle);
  uint32_t data[8];
  bool ok = env.table_read(DESK, TABLE_ORDER, handle, data);
  env.model->settle(env.cycle);
  env.model->check_table_read(TABLE_ORDER, handle, data, !ok, env.cycle, &before, env.last_table_decision);
}

void readback_orders(Env& env, const std::vector<uint64_t>& tokens) {
  for (uint64_t t : tokens) readback_order(env, token_handle(t));
}

int write_smp_accounts(Env& env, uint32_t mask) {
  auto op = env.post_write(DESK, reg::SMP_ACCOUNTS, mask);
  env.run_until([&] { return op->done; }, 2000, "SMP_ACCOUNTS write");
  report.info("[%8llu] SMP_ACCOUNTS 0x%08x, seen by decisions from cycle %llu", (unsigned long long)env.cycle, mask,
              (unsigned long long)op->bvalid_cycle);
  return op->resp;
}

void readback_ladder(Env& env, int symbol, int side) {
  for (int half = 0; half < 2; half++) {
    uint32_t index = uint32_t(symbol) | uint32_t(side) << 12 | uint32_t(half) << 13;
    uint32_t data[8];
    uint64_t go = 0, done = 0;
    bool ok = env.table_read(DESK, TABLE_SMP, index, data, &go, &done);
    env.model->check_ladder_read(index, data, !ok, go, done);
  }
}

void readback_ladders(Env& env, const std::vector<int>& symbols) {
  for (int symbol : symbols)
    for (int side = 0; side < 2; side++) readback_ladder(env, symbol, side);
}

}  // namespace pl
