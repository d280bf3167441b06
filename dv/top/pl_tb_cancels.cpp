// Outstanding cancel count tests

#include <algorithm>

#include "pl_tb_ecc.h"
#include "pl_tb_scenarios.h"
#include "pl_tb_steps.h"

namespace pl {

namespace {

// Order table read fields of the cancel count
constexpr int kStateLsb = 216;
constexpr int kCancelBit = 220;
constexpr int kCancelExpiredBit = 222;
constexpr int kCancelGateBit = 223;
constexpr int kGenerationLsb = 224;
constexpr int kCancelsLsb = 234;
constexpr uint32_t kCancelDetail = 1u << 20;

// One order of account 9 on port 6 and session 1, acknowledged before the ack timeout is set
struct Case {
  int port = 6;
  int slot = 9;
  int session = 1;
  int scope = 0;
  uint32_t timeout = 600;
  Msg order;
  uint64_t token = 0;
  int held = 0;
  size_t egress_before = 0;
};

uint32_t field(const uint32_t* data, int lsb, int width) {
  uint32_t v = 0;
  for (int b = 0; b < width; b++) v |= ((data[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1u) << b;
  return v;
}

void set_action(Setup& s, int scope) {
  if (scope < 32) s.kill_action0 |= 1u << scope;
  else s.kill_action1 |= 1u << (scope - 32);
}

void send(Env& env, int type, const Case& c, int solicited, uint64_t delay = 0) {
  DcRecord r;
  r.type = type;
  r.session = c.order.session;
  r.side = c.order.side;
  r.symbol = c.order.symbol;
  r.token = c.token;
  r.price = c.order.price;
  r.qty = c.order.qty;
  r.cum = type == DC_FILL ? c.order.qty : 0;
  r.solicited = solicited;
  env.send_dropcopy(r, delay);
}

void answer(Env& env, int type, const Case& c, int solicited = 1) {
  report.info("[%8llu] exchange sends %s%s for handle %u", (unsigned long long)env.cycle,
              type == DC_CANCELLED ? "CANCELLED" : type == DC_CANCEL_REJECT ? "CANCEL_REJECT" : "FILL",
              type == DC_CANCELLED && solicited ? " (solicited)" : "", token_handle(c.token));
  send(env, type, c, solicited);
  env.wait_quiet(4000);
}

bool begin(Env& env, Case& c, const std::vector<int>& walked) {
  c.scope = scope_of_account(slot_account(c.slot));
  env.reset(8);
  Setup s;
  for (int scope : walked) set_action(s, scope);
  if (!bring_up(env, s)) return false;
  disable_exchange(env);
  env.write(DESK, reg::WALK_TIMEOUT, 0);
  c.order = new_order(c.slot, 0, 50, c.session);
  const Sent& placed = transact(env, c.port, c.order);
  expect_reason(env, placed, RSN_NONE, "order");
  env.wait_quiet(4000);
  c.token = placed.rsp.token;
  send(env, DC_ACK, c, 0);
  env.wait_quiet(4000);
  env.write(DESK, reg::ACK_TIMEOUT, c.timeout);
  env.model->settle(env.cycle);
  c.held = env.model->held_by_port(c.port);
  c.egress_before = env.model->egress_log.size();
  report.info("[%8llu] order of account %d acknowledged, handle %u generation %u, ACK_TIMEOUT %u",
              (unsigned long long)env.cycle, c.order.account, token_handle(c.token), token_generation(c.token),
              c.timeout);
  return true;
}

// Reads the entry and checks the cancel fields against the rule and the whole entry against the model
void expect_entry(Env& env, const Case& c, int state, int cancels, int expired, int gate, const char* what) {
  env.wait_quiet(4000);
  env.model->settle(env.cycle);
  uint32_t h = token_handle(c.token);
  Order before = env.model->order_entry(h);
  uint32_t data[8];
  bool ok = env.table_read(DESK, TABLE_ORDER, h, data);
  env.model->settle(env.cycle);
  env.model->check_table_read(TABLE_ORDER, h, data, !ok, env.cycle, &before, env.last_table_decision);
  int got_state = field(data, kStateLsb, 2), got_cancels = field(data, kCancelsLsb, 2);
  int got_expired = field(data, kCancelExpiredBit, 1), got_gate = field(data, kCancelGateBit, 1);
  report.info("[%8llu] %s: state %d cancels %d cancel_expired %d cancel_gate %d", (unsigned long long)env.cycle, what,
              got_state, got_cancels, got_expired, got_gate);
  if (!ok) {
    report.fail(env.cycle, "%s: read of handle %u ended with its error bit", what, h);
    return;
  }
  if (state == ORDER_FREE) {
    uint32_t want_generation = (token_generation(c.token) + 1) & 0x3FF;
    if (got_state != ORDER_FREE || field(data, kGenerationLsb, 10) != want_generation)
      report.fail(env.cycle, "%s: handle %u reads state %d generation %u, expected free at generation %u (Handles)",
                  what, h, got_state, field(data, kGenerationLsb, 10), want_generation);
    return;
  }
  if (got_state != state || got_cancels != cancels || got_expired != expired || got_gate != gate ||
      field(data, kCancelBit, 1))
    report.fail(env.cycle, "%s: handle %u reads state %d cancels %d cancel_expired %d cancel_gate %d bit 220 %u, "
                "expected state %d cancels %d cancel_expired %d cancel_gate %d bit 220 0 (Order table layout)", what,
                h, got_state, got_cancels, got_expired, got_gate, field(data, kCancelBit, 1), state, cancels, expired,
                gate);
}

void expect_held(Env& env, const Case& c, int want, const char* what) {
  env.model->settle(env.cycle);
  if (env.model->held_by_port(c.port) != want)
    report.fail(env.cycle, "%s: port %d holds %d handles in the model, expected %d", what, c.port,
                env.model->held_by_port(c.port), want);
}

// Polls SCOPE_STATE until the scope trips
bool wait_trip(Env& env, int scope, uint64_t limit, const char* what) {
  uint64_t start = env.cycle;
  while (!env.hung && env.cycle - start < limit) {
    if (read_scope_state(env, scope) == SCOPE_TRIPPED) {
      report.info("[%8llu] %s tripped: %s", (unsigned long long)env.cycle, scope_name(scope).c_str(), what);
      return true;
    }
    env.run(64);
  }
  report.fail(env.cycle, "%s not tripped within %llu cycles: %s", scope_name(scope).c_str(),
              (unsigned long long)limit, what);
  return false;
}

// Strategy cancel that the exchange leaves unanswered until its missed deadline trips the account
uint64_t lost_cancel(Env& env, const Case& c, const char* what) {
  const Sent& s = transact(env, c.port, cancel_of(c.token, c.session));
  expect_reason(env, s, RSN_NONE, what);
  env.wait_quiet(4000);
  if (!s.egressed) report.fail(env.cycle, "%s was acknowledged but never sent", what);
  report.info("[%8llu] %s started in cycle %llu", (unsigned long long)env.cycle, what,
              (unsigned long long)s.egress_start);
  return s.egress_start;
}

std::vector<uint64_t> gate_starts(Env& env, const Case& c, uint64_t token) {
  std::vector<uint64_t> starts;
  for (size_t i = c.egress_before; i < env.model->egress_log.size(); i++) {
    const EgressRecord& rec = env.model->egress_log[i];
    if (rec.type == MSG_GATE_CANCEL && rec.token == token) starts.push_back(rec.start);
  }
  return starts;
}

void expect_gates(Env& env, const Case& c, uint64_t token, size_t want, const char* what) {
  std::vector<uint64_t> starts = gate_starts(env, c, token);
  for (uint64_t start : starts)
    report.info("[%8llu] gate cancel for handle %u started in cycle %llu", (unsigned long long)env.cycle,
                token_handle(token), (unsigned long long)start);
  if (starts.size() != want)
    report.fail(env.cycle, "%s: %zu gate cancels for handle %u, expected %zu (Mass-cancel walk)", what, starts.size(),
                token_handle(token), want);
}

// Missed-deadline trips of the handle's cancels, and no drop-copy anomaly, from the event ring
void expect_ring(Env& env, const Case& c, int deadlines, const char* what) {
  env.wait_quiet(4000);
  uint32_t count = 0;
  std::vector<TripRecord> records = read_ring(env, DESK, &count);
  int seen = 0, anomalies = 0;
  for (const TripRecord& r : records) {
    if (r.kind != 1) continue;
    if (r.cause == CAUSE_DC_ACK_DEADLINE && r.detail == (token_handle(c.token) | kCancelDetail)) seen++;
    if (r.cause == CAUSE_DC_UNKNOWN_TOKEN || r.cause == CAUSE_DC_FIELD_MISMATCH || r.cause == CAUSE_DC_OVERFILL) {
      anomalies++;
      report.fail(env.cycle, "%s: event ring holds a %s trip of %s, detail 0x%08x (Anomalies)", what,
                  cause_name(r.cause), scope_name(r.scope).c_str(), r.detail);
    }
  }
  report.info("[%8llu] %s: %d missed-deadline trips of the cancels of handle %u, %d drop-copy anomalies",
              (unsigned long long)env.cycle, what, seen, token_handle(c.token), anomalies);
  if (seen != deadlines)
    report.fail(env.cycle, "%s: %d missed-deadline trips of the cancels of handle %u, expected %d "
                "(Ack-deadline wheel)", what, seen, token_handle(c.token), deadlines);
  expect_scope(env, kScopeGlobal, SCOPE_ARMED, what);
}

// The freed handle comes back once from its lane's free list
void expect_reuse(Env& env, const Case& c) {
  env.write(DESK, reg::ACK_TIMEOUT, 0);
  int port = c.port + 1;
  int slot = c.slot + 2;
  const Sent& first = transact(env, port, new_order(slot, 0, 5, c.session));
  expect_reason(env, first, RSN_NONE, "first order after the free");
  env.wait_quiet(4000);
  const Sent& second = transact(env, port, new_order(slot, 1, 5, c.session));
  expect_reason(env, second, RSN_NONE, "second order after the free");
  env.wait_quiet(4000);
  uint32_t h = token_handle(c.token);
  uint32_t want_generation = (token_generation(c.token) + 1) & 0x3FF;
  report.info("[%8llu] new orders took handle %u generation %u and handle %u generation %u",
              (unsigned long long)env.cycle, token_handle(first.rsp.token), token_generation(first.rsp.token),
              token_handle(second.rsp.token), token_generation(second.rsp.token));
  if (token_handle(first.rsp.token) != h || token_generation(first.rsp.token) != want_generation)
    report.fail(env.cycle, "the first new order of lane %d took handle %u generation %u, expected the freed handle "
                "%u at generation %u (Handles)", lane_of(h), token_handle(first.rsp.token),
                token_generation(first.rsp.token), h, want_generation);
  if (token_handle(second.rsp.token) == h)
    report.fail(env.cycle, "handle %u was issued twice, so it was freed twice (Handles)", h);
}

void finish(Env& env) {
  env.write(DESK, reg::ACK_TIMEOUT, 0);
  env.wait_quiet(20000);
  readback_slots(env, 64);
  check_ring(env);
  check_stats(env);
  env.model->check_inhibit(env.init_done_cycle, env.cycle);
}

void reset_and_arm(Env& env, int scope) {
  two_key_reset(env, scope);
  expect_scope(env, scope, SCOPE_CANCEL_ONLY, "after the two-key reset");
  arm(env, scope);
  expect_scope(env, scope, SCOPE_ARMED, "after ARM");
}

// Places and acknowledges a second order of the case's session on another slot and account
Case other_order(Env& env, const Case& c, int slot, const char* what) {
  Case other = c;
  other.slot = slot;
  other.scope = scope_of_account(slot_account(slot));
  other.order = new_order(slot, 0, 30, c.session);
  env.write(DESK, reg::ACK_TIMEOUT, 0);
  const Sent& placed = transact(env, other.port, other.order);
  expect_reason(env, placed, RSN_NONE, what);
  env.wait_quiet(4000);
  other.token = placed.rsp.token;
  send(env, DC_ACK, other, 0);
  env.wait_quiet(4000);
  env.write(DESK, reg::ACK_TIMEOUT, c.timeout);
  env.model->settle(env.cycle);
  other.held = env.model->held_by_port(other.port);
  return other;
}

void set_kill_action(Env& env, int scope, bool walk) {
  uint32_t addr = reg::KILL_ACTION + (scope >= 32 ? 4 : 0);
  uint32_t value = env.read(DESK, addr);
  uint32_t bit = 1u << (scope % 32);
  env.write(DESK, addr, walk ? value | bit : value & ~bit);
}

// A strategy cancel that must be refused ORDER_STATE
void refused_cancel(Env& env, const Case& c, const char* what) {
  const Sent& s = transact(env, c.port, cancel_of(c.token, c.session));
  expect_reason(env, s, RSN_ORDER_STATE, what);
}

// Waits out a gate cancel's deadline while its account is already tripped, and checks its report in the ring
void gate_expires(Env& env, const Case& c, int reports, const char* what) {
  std::vector<uint64_t> gates = gate_starts(env, c, c.token);
  uint64_t due = gates.empty() ? env.cycle : gates.back() + c.timeout;
  if (env.cycle < due + 200) env.run(due + 200 - env.cycle);
  wait_walk(env, 20000);
  expect_ring(env, c, reports, what);
}

// Order entry encodings that no operation leaves, each refused by a repair. Word 6 holds bits [223:192], and word
// 7 the generation and cancels. A bare word keeps only the generation of the entry
struct BadEntry {
  uint32_t set6;
  uint32_t clear6;
  int cancels;
  bool bare;
  const char* what;
};

const BadEntry kBadEntries[] = {
    {3u << 24, 0, -1, false, "state 3"},
    {3u << 26, 0, -1, false, "request 3"},
    {1u << 29, 3u << 26, -1, false, "request_expired with request 0"},
    {1u << 30, 3u << 30, 0, false, "cancel_expired with cancels 0"},
    {1u << 31, 3u << 30, 0, false, "cancel_gate with cancels 0"},
    {0, 1u << 31, 3, false, "cancels 3 with cancel_gate clear"},
    {0, 3u << 24, -1, false, "state free with the order's fields"},
    {0, 0, 1, true, "state free with cancels 1"},
};

// The entry of the model as a repair word
void repair_word(Env& env, uint32_t h, uint32_t word[8]) {
  env.model->settle(env.cycle);
  Order o = env.model->order_entry(h);
  word[0] = o.price;
  word[1] = o.qty;
  word[2] = o.filled;
  word[3] = o.new_price;
  word[4] = o.new_qty;
  word[5] = uint32_t(o.slot) | uint32_t(o.symbol) << 16;
  word[6] = uint32_t(o.account) | uint32_t(o.port) << 8 | uint32_t(o.session) << 16 | uint32_t(o.side) << 20 |
            uint32_t(o.price_tracked) << 21 | uint32_t(o.new_price_tracked) << 22 | uint32_t(o.state) << 24 |
            uint32_t(o.request) << 26 | uint32_t(o.request_expired) << 29 | uint32_t(o.cancel_expired) << 30 |
            uint32_t(o.cancel_gate) << 31;
  word[7] = o.generation | uint32_t(o.cancels) << 10;
}

// Sends every refused repair of the entry and checks the error bit of each
void refused_repairs(Env& env, uint32_t h) {
  uint32_t word[8];
  repair_word(env, h, word);
  for (const BadEntry& b : kBadEntries) {
    uint32_t repair[8];
    std::copy(word, word + 8, repair);
    if (b.bare) std::fill(repair, repair + 7, 0u), repair[7] &= 0x3FF;
    repair[6] = (repair[6] & ~b.clear6) | b.set6;
    if (b.cancels >= 0) repair[7] = (repair[7] & ~(3u << 10)) | uint32_t(b.cancels) << 10;
    uint32_t cmd = repair_write(env, DESK, TABLE_ORDER, h, repair);
    report.info("[%8llu] repair of handle %u with %s: TABLE_CMD 0x%03x", (unsigned long long)env.cycle, h, b.what,
                cmd);
    if (!(cmd & reg::CMD_ERROR)) report.fail(env.cycle, "repair with %s ended without its error bit (Repair)", b.what);
  }
}

// A strategy cancel lost, the walk's gate cancel over it, and both answered 40 cycles apart

void scenario_cancel_over_walk(Env& env) {
  Case c;
  if (!begin(env, c, {scope_of_account(slot_account(9))})) return;

  report.info("strategy cancel with no answer from the exchange");
  uint64_t start = lost_cancel(env, c, "strategy cancel");
  expect_entry(env, c, ORDER_LIVE, 1, 0, 0, "after the strategy cancel");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the strategy cancel");
  env.run_until([&] { return !gate_starts(env, c, c.token).empty(); }, 20000, "gate cancel of the walk");
  wait_walk(env, 20000);
  expect_gates(env, c, c.token, 1, "walk over the lost strategy cancel");
  std::vector<uint64_t> gates = gate_starts(env, c, c.token);
  if (!gates.empty() && gates[0] < start + c.timeout)
    report.fail(env.cycle, "gate cancel started in cycle %llu, before the strategy cancel's due time %llu",
                (unsigned long long)gates[0], (unsigned long long)(start + c.timeout));
  expect_entry(env, c, ORDER_LIVE, 2, 0, 1, "after the gate cancel");

  report.info("exchange answers the strategy cancel, and the gate cancel 40 cycles later");
  send(env, DC_CANCELLED, c, 1);
  send(env, DC_CANCEL_REJECT, c, 0, 40);
  env.wait_quiet(4000);
  expect_entry(env, c, ORDER_FREE, 0, 0, 0, "after both answers");
  expect_held(env, c, c.held - 1, "after both answers");

  // Outlast the gate cancel's deadline, which its answer stopped
  env.run(c.timeout + 1000);
  expect_ring(env, c, 1, "after the gate cancel's deadline");
  expect_scope(env, c.scope, SCOPE_TRIPPED, "after the answers");
  reset_and_arm(env, c.scope);
  expect_reuse(env, c);
  finish(env);
}

// The strategy re-sends its cancel over the expired one, and both are answered

void scenario_cancel_over_resent(Env& env) {
  Case c;
  if (!begin(env, c, {})) return;

  report.info("strategy cancel lost, account reset to cancel-only, cancel sent again");
  lost_cancel(env, c, "first cancel");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the first cancel");
  expect_entry(env, c, ORDER_LIVE, 1, 1, 0, "after the missed deadline");
  two_key_reset(env, c.scope);
  expect_scope(env, c.scope, SCOPE_CANCEL_ONLY, "after the two-key reset");
  lost_cancel(env, c, "second cancel");
  expect_entry(env, c, ORDER_LIVE, 2, 0, 0, "after the second cancel");

  report.info("exchange answers CANCELLED, then CANCEL_REJECT");
  answer(env, DC_CANCELLED, c);
  expect_entry(env, c, ORDER_FINISHED, 1, 0, 0, "after CANCELLED");
  expect_held(env, c, c.held, "after CANCELLED");
  answer(env, DC_CANCEL_REJECT, c);
  expect_entry(env, c, ORDER_FREE, 0, 0, 0, "after CANCEL_REJECT");
  expect_held(env, c, c.held - 1, "after CANCEL_REJECT");

  env.run(c.timeout + 1000);
  expect_ring(env, c, 1, "after the second cancel's deadline");
  expect_scope(env, c.scope, SCOPE_CANCEL_ONLY, "after the answers");
  arm(env, c.scope);
  expect_reuse(env, c);
  finish(env);
}

// Both cancels rejected: the order stays live with no cancel, and can be cancelled again

void scenario_cancel_two_rejects(Env& env) {
  Case c;
  if (!begin(env, c, {})) return;

  lost_cancel(env, c, "first cancel");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the first cancel");
  two_key_reset(env, c.scope);
  lost_cancel(env, c, "second cancel");
  expect_entry(env, c, ORDER_LIVE, 2, 0, 0, "after the second cancel");

  report.info("exchange rejects both cancels");
  answer(env, DC_CANCEL_REJECT, c);
  expect_entry(env, c, ORDER_LIVE, 1, 0, 0, "after the first CANCEL_REJECT");
  answer(env, DC_CANCEL_REJECT, c);
  expect_entry(env, c, ORDER_LIVE, 0, 0, 0, "after the second CANCEL_REJECT");
  env.run(c.timeout + 1000);
  expect_ring(env, c, 1, "after both rejects");
  expect_scope(env, c.scope, SCOPE_CANCEL_ONLY, "after both rejects");

  report.info("a third cancel is admitted and answered");
  lost_cancel(env, c, "third cancel");
  expect_entry(env, c, ORDER_LIVE, 1, 0, 0, "after the third cancel");
  answer(env, DC_CANCELLED, c);
  expect_entry(env, c, ORDER_FREE, 0, 0, 0, "after CANCELLED");
  expect_held(env, c, c.held - 1, "after CANCELLED");
  arm(env, c.scope);
  expect_reuse(env, c);
  finish(env);
}

// Without a gate cancel a third cancel is refused while two are outstanding, the newer running or expired. Over
// an expired gate cancel and an expired strategy cancel a third is admitted, and a fourth refused

void scenario_cancel_third(Env& env) {
  Case c;
  if (!begin(env, c, {})) return;

  lost_cancel(env, c, "first cancel");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the first cancel");
  two_key_reset(env, c.scope);
  lost_cancel(env, c, "second cancel");
  const Sent& third = transact(env, c.port, cancel_of(c.token, c.session));
  expect_reason(env, third, RSN_ORDER_STATE, "third cancel, the second running");
  expect_entry(env, c, ORDER_LIVE, 2, 0, 0, "after the refused third cancel");

  report.info("the second cancel misses its deadline too");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the second cancel");
  expect_entry(env, c, ORDER_LIVE, 2, 1, 0, "after the second missed deadline");
  two_key_reset(env, c.scope);
  expect_scope(env, c.scope, SCOPE_CANCEL_ONLY, "after the second two-key reset");
  const Sent& fourth = transact(env, c.port, cancel_of(c.token, c.session));
  expect_reason(env, fourth, RSN_ORDER_STATE, "third cancel, both expired");
  expect_entry(env, c, ORDER_LIVE, 2, 1, 0, "after the refused cancel over two expired ones");

  answer(env, DC_CANCELLED, c);
  expect_entry(env, c, ORDER_FINISHED, 1, 1, 0, "after CANCELLED");
  answer(env, DC_CANCEL_REJECT, c);
  expect_entry(env, c, ORDER_FREE, 0, 0, 0, "after CANCEL_REJECT");
  expect_held(env, c, c.held - 1, "after both answers");
  expect_ring(env, c, 2, "after both answers");
  arm(env, c.scope);

  report.info("order K of account %d: a gate cancel first, then the strategy fills the third place",
              slot_account(10));
  Case k = other_order(env, c, 10, "order K");
  set_kill_action(env, k.scope, true);
  env.write(DESK, reg::TRIP, uint32_t(k.scope));
  env.run_until([&] { return !gate_starts(env, k, k.token).empty(); }, 20000, "gate cancel of K");
  wait_walk(env, 20000);
  set_kill_action(env, k.scope, false);
  expect_entry(env, k, ORDER_LIVE, 1, 0, 1, "K after the walk");
  gate_expires(env, k, 1, "K after the gate cancel's deadline");
  expect_entry(env, k, ORDER_LIVE, 1, 1, 1, "K after the gate cancel's deadline");
  two_key_reset(env, k.scope);
  expect_scope(env, k.scope, SCOPE_CANCEL_ONLY, "K's account after the two-key reset");
  lost_cancel(env, k, "strategy cancel of K over the expired gate cancel");
  refused_cancel(env, k, "third cancel of K, the second running");
  expect_entry(env, k, ORDER_LIVE, 2, 0, 1, "K after the second cancel");
  wait_trip(env, k.scope, k.timeout + 2000, "missed deadline of K's strategy cancel");
  expect_entry(env, k, ORDER_LIVE, 2, 1, 1, "K after the second missed deadline");
  two_key_reset(env, k.scope);
  lost_cancel(env, k, "third cancel of K, both expired and one a gate cancel");
  expect_entry(env, k, ORDER_LIVE, 3, 0, 1, "K after the third cancel");
  refused_cancel(env, k, "fourth cancel of K");
  wait_trip(env, k.scope, k.timeout + 2000, "missed deadline of K's third cancel");
  two_key_reset(env, k.scope);
  refused_cancel(env, k, "fourth cancel of K, all three expired");
  expect_entry(env, k, ORDER_LIVE, 3, 1, 1, "K after the refused fourth cancel");
  expect_gates(env, k, k.token, 1, "K after the third missed deadline");

  answer(env, DC_CANCEL_REJECT, k);
  answer(env, DC_CANCELLED, k);
  expect_entry(env, k, ORDER_FINISHED, 1, 1, 1, "K after two answers");
  expect_held(env, k, k.held, "K after two answers");
  answer(env, DC_CANCEL_REJECT, k);
  expect_entry(env, k, ORDER_FREE, 0, 0, 0, "K after three answers");
  expect_held(env, k, k.held - 1, "K after three answers");
  expect_ring(env, k, 3, "K after three answers");
  arm(env, k.scope);
  expect_reuse(env, c);
  finish(env);
}

// A later walk leaves an order whose own gate cancel expired, but cancels another order

void scenario_cancel_walk_own(Env& env) {
  Case c;
  int session_scope = scope_of_session(1);
  if (!begin(env, c, {scope_of_account(slot_account(9)), session_scope})) return;
  Case other = c;
  other.slot = 10;
  other.order = new_order(other.slot, 0, 30, other.session);
  env.write(DESK, reg::ACK_TIMEOUT, 0);
  const Sent& placed = transact(env, other.port, other.order);
  expect_reason(env, placed, RSN_NONE, "order K of account 10");
  env.wait_quiet(4000);
  other.token = placed.rsp.token;
  send(env, DC_ACK, other, 0);
  env.wait_quiet(4000);
  env.write(DESK, reg::ACK_TIMEOUT, c.timeout);

  report.info("desk trips account %d: the walk sends a gate cancel that the exchange never answers",
              c.order.account);
  env.write(DESK, reg::TRIP, uint32_t(c.scope));
  env.run_until([&] { return !gate_starts(env, c, c.token).empty(); }, 20000, "gate cancel of the first walk");
  wait_walk(env, 20000);
  expect_entry(env, c, ORDER_LIVE, 1, 0, 1, "after the first walk");

  // The gate cancel's missed deadline is reported while the account is tripped
  env.run(c.timeout + 1000);
  expect_entry(env, c, ORDER_LIVE, 1, 1, 1, "after the gate cancel's deadline");
  expect_ring(env, c, 1, "after the gate cancel's deadline");

  report.info("desk trips session %d: the second walk cancels K and leaves the order", c.session);
  env.write(DESK, reg::TRIP, uint32_t(session_scope));
  env.run_until([&] { return !gate_starts(env, c, other.token).empty(); }, 20000, "gate cancel of K");
  wait_walk(env, 20000);
  env.wait_quiet(4000);
  expect_gates(env, c, c.token, 1, "after the second walk");
  expect_gates(env, c, other.token, 1, "after the second walk");
  expect_entry(env, c, ORDER_LIVE, 1, 1, 1, "after the second walk");

  report.info("exchange answers both gate cancels");
  answer(env, DC_CANCELLED, c);
  expect_entry(env, c, ORDER_FREE, 0, 0, 0, "after the answer to its gate cancel");
  answer(env, DC_CANCELLED, other);
  expect_entry(env, other, ORDER_FREE, 0, 0, 0, "K after the answer to its gate cancel");
  expect_held(env, c, c.held - 1, "after the answers");
  expect_ring(env, c, 1, "after the answers");
  reset_and_arm(env, session_scope);
  reset_and_arm(env, c.scope);
  expect_reuse(env, c);
  finish(env);
}

// The release command with two cancels outstanding, the newer running and then expired

void scenario_cancel_release(Env& env) {
  Case c;
  if (!begin(env, c, {})) return;

  lost_cancel(env, c, "first cancel");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the first cancel");
  two_key_reset(env, c.scope);
  lost_cancel(env, c, "second cancel");
  answer(env, DC_FILL, c, 0);
  expect_entry(env, c, ORDER_FINISHED, 2, 0, 0, "after the fill of the whole quantity");
  expect_held(env, c, c.held, "after the fill");

  uint32_t h = token_handle(c.token);
  uint32_t data[8] = {};
  data[7] = token_generation(c.token);
  bool ok = env.table_write(DESK, TABLE_ORDER, h, data);
  report.info("[%8llu] release with the newer cancel running: %s", (unsigned long long)env.cycle,
              ok ? "done" : "error");
  if (ok) report.fail(env.cycle, "release freed handle %u with the newer cancel running (Releasing a handle)", h);
  expect_entry(env, c, ORDER_FINISHED, 2, 0, 0, "after the refused release");

  report.info("the second cancel misses its deadline");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the second cancel");
  expect_entry(env, c, ORDER_FINISHED, 2, 1, 0, "after the second missed deadline");

  // Refuse every repair of an encoding that no operation leaves
  report.info("repairs of unreachable encodings are refused");
  refused_repairs(env, h);
  expect_entry(env, c, ORDER_FINISHED, 2, 1, 0, "after the refused repairs");

  report.info("the release frees the handle with both cancels expired");
  ok = env.table_write(DESK, TABLE_ORDER, h, data);
  report.info("[%8llu] release with both cancels expired: %s", (unsigned long long)env.cycle, ok ? "done" : "error");
  if (!ok) report.fail(env.cycle, "release of handle %u refused with both cancels expired (Releasing a handle)", h);
  env.run(16);
  expect_entry(env, c, ORDER_FREE, 0, 0, 0, "after the release");
  expect_held(env, c, c.held - 1, "after the release");
  expect_ring(env, c, 2, "after the release");
  two_key_reset(env, c.scope);
  arm(env, c.scope);
  expect_reuse(env, c);
  finish(env);
}

// A second strategy cancel killed on egress is unwound from 2, and the walk then cancels the order

void scenario_cancel_unwind_second(Env& env) {
  Case c;
  if (!begin(env, c, {})) return;

  lost_cancel(env, c, "first cancel");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the first cancel");
  two_key_reset(env, c.scope);
  expect_scope(env, c.scope, SCOPE_CANCEL_ONLY, "after the two-key reset");

  // Hold the session behind an order of account 10, which starts and so keeps the second cancel queued
  report.info("session %d held, second cancel queued, account tripped with cancel-on-kill", c.session);
  uint64_t model_lag = env.model->lag;
  env.model->lag = ~0ULL >> 2;
  env.sessions[c.session].egress.hold = true;
  Case blocker = c;
  blocker.port = c.port + 1;
  blocker.order = new_order(10, 0, 20, c.session);
  int first = env.send(blocker.port, blocker.order);
  env.run_until([&] { return env.model->sent[first].responded; }, 4000, "ack of the order ahead");
  expect_reason(env, env.model->sent[first], RSN_NONE, "order ahead of the second cancel");
  blocker.token = env.model->sent[first].rsp.token;
  send(env, DC_ACK, blocker, 0);
  int second = env.send(c.port, cancel_of(c.token, c.session));
  env.run(200);
  uint32_t action_addr = reg::KILL_ACTION + (c.scope >= 32 ? 4 : 0);
  env.write(DESK, action_addr, 1u << (c.scope % 32));
  env.write(DESK, reg::TRIP, uint32_t(c.scope));
  env.run_until([&] { return env.model->sent[second].responded; }, 4000, "KILLED reject of the second cancel");
  expect_reason(env, env.model->sent[second], RSN_KILLED, "second cancel killed on egress");
  env.run(2000);
  env.sessions[c.session].egress.hold = false;
  env.wait_quiet(40000);
  env.model->lag = model_lag;
  if (env.model->sent[second].egressed) report.fail(env.cycle, "the killed second cancel was sent");
  wait_walk(env, 20000);
  expect_gates(env, c, c.token, 1, "walk after the unwind");
  expect_entry(env, c, ORDER_LIVE, 2, 0, 1, "after the unwind and the walk");

  report.info("exchange answers the first cancel and the gate cancel");
  answer(env, DC_CANCELLED, c);
  expect_entry(env, c, ORDER_FINISHED, 1, 0, 1, "after CANCELLED");
  answer(env, DC_CANCEL_REJECT, c);
  expect_entry(env, c, ORDER_FREE, 0, 0, 0, "after CANCEL_REJECT");
  expect_held(env, c, c.held - 1, "after both answers");
  env.run(c.timeout + 1000);
  expect_ring(env, c, 1, "after the gate cancel's deadline");
  reset_and_arm(env, c.scope);
  env.write(DESK, action_addr, 0);
  expect_reuse(env, c);
  finish(env);
}

// The exchange answers the newer cancel first, so the older one's missed deadline is reported again

void scenario_cancel_answer_order(Env& env) {
  Case c;
  if (!begin(env, c, {})) return;

  lost_cancel(env, c, "first cancel");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the first cancel");
  two_key_reset(env, c.scope);
  uint64_t start = lost_cancel(env, c, "second cancel");

  report.info("exchange rejects the second cancel at once");
  answer(env, DC_CANCEL_REJECT, c);
  expect_entry(env, c, ORDER_LIVE, 1, 0, 0, "after the answer to the newer cancel");
  if (env.cycle >= start + c.timeout)
    report.fail(env.cycle, "the answer came after the second cancel's due time %llu",
                (unsigned long long)(start + c.timeout));

  report.info("the timer runs on for the older cancel and reports its deadline again");
  wait_trip(env, c.scope, c.timeout + 2000, "second missed-deadline report");
  expect_entry(env, c, ORDER_LIVE, 1, 1, 0, "after the second report");
  expect_ring(env, c, 2, "after the second report");

  answer(env, DC_CANCELLED, c);
  expect_entry(env, c, ORDER_FREE, 0, 0, 0, "after CANCELLED");
  expect_held(env, c, c.held - 1, "after CANCELLED");
  expect_ring(env, c, 2, "after CANCELLED");
  reset_and_arm(env, c.scope);
  expect_reuse(env, c);
  finish(env);
}

// Two strategy cancels lost, then a cancel-on-kill trip: the walk still has the third place

void scenario_cancel_lost_twice(Env& env) {
  Case c;
  if (!begin(env, c, {})) return;

  lost_cancel(env, c, "first cancel");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the first cancel");
  two_key_reset(env, c.scope);
  lost_cancel(env, c, "second cancel");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the second cancel");
  expect_entry(env, c, ORDER_LIVE, 2, 1, 0, "after two lost cancels");
  two_key_reset(env, c.scope);
  refused_cancel(env, c, "third strategy cancel, no gate cancel written");

  report.info("desk sets cancel-on-kill and trips account %d", c.order.account);
  set_kill_action(env, c.scope, true);
  env.write(DESK, reg::TRIP, uint32_t(c.scope));
  env.run_until([&] { return !gate_starts(env, c, c.token).empty(); }, 20000, "gate cancel of the walk");
  wait_walk(env, 20000);
  expect_gates(env, c, c.token, 1, "walk over two lost strategy cancels");
  expect_entry(env, c, ORDER_LIVE, 3, 0, 1, "after the gate cancel");
  gate_expires(env, c, 3, "after the gate cancel's deadline");
  expect_entry(env, c, ORDER_LIVE, 3, 1, 1, "after the gate cancel's deadline");
  set_kill_action(env, c.scope, false);
  two_key_reset(env, c.scope);
  refused_cancel(env, c, "fourth cancel, three expired");

  report.info("exchange answers all three cancels");
  answer(env, DC_CANCELLED, c);
  expect_entry(env, c, ORDER_FINISHED, 2, 1, 1, "after CANCELLED");
  answer(env, DC_CANCEL_REJECT, c);
  expect_entry(env, c, ORDER_FINISHED, 1, 1, 1, "after the first CANCEL_REJECT");
  answer(env, DC_CANCEL_REJECT, c);
  expect_entry(env, c, ORDER_FREE, 0, 0, 0, "after the second CANCEL_REJECT");
  expect_held(env, c, c.held - 1, "after three answers");
  expect_ring(env, c, 3, "after three answers");
  arm(env, c.scope);
  expect_reuse(env, c);
  finish(env);
}

// A strategy cancel and the walk's gate cancel both lost. The strategy may send the third cancel, and no later
// walk repeats the gate cancel

void scenario_cancel_gate_lost(Env& env) {
  Case c;
  if (!begin(env, c, {scope_of_account(slot_account(9))})) return;

  lost_cancel(env, c, "strategy cancel");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the strategy cancel");
  env.run_until([&] { return !gate_starts(env, c, c.token).empty(); }, 20000, "gate cancel of the walk");
  wait_walk(env, 20000);
  expect_entry(env, c, ORDER_LIVE, 2, 0, 1, "after the gate cancel");
  gate_expires(env, c, 2, "after the gate cancel's deadline");
  expect_entry(env, c, ORDER_LIVE, 2, 1, 1, "after the gate cancel's deadline");

  report.info("account reset to cancel-only, and the strategy cancels again");
  two_key_reset(env, c.scope);
  expect_scope(env, c.scope, SCOPE_CANCEL_ONLY, "after the two-key reset");
  lost_cancel(env, c, "third cancel, over an expired gate cancel");
  expect_entry(env, c, ORDER_LIVE, 3, 0, 1, "after the third cancel");
  refused_cancel(env, c, "fourth cancel, the third running");

  // The third cancel's report trips the account again, and its walk leaves the order
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the third cancel");
  wait_walk(env, 20000);
  expect_gates(env, c, c.token, 1, "after the second walk");
  expect_entry(env, c, ORDER_LIVE, 3, 1, 1, "after the third cancel's deadline");
  two_key_reset(env, c.scope);
  refused_cancel(env, c, "fourth cancel, all three expired");

  answer(env, DC_CANCEL_REJECT, c);
  answer(env, DC_CANCEL_REJECT, c);
  expect_entry(env, c, ORDER_LIVE, 1, 1, 1, "after two CANCEL_REJECTs");
  answer(env, DC_CANCELLED, c);
  expect_entry(env, c, ORDER_FREE, 0, 0, 0, "after CANCELLED");
  expect_held(env, c, c.held - 1, "after three answers");
  expect_ring(env, c, 3, "after three answers");
  arm(env, c.scope);
  expect_reuse(env, c);
  finish(env);
}

// A queued cancel answered before it is sent, then killed on egress: its unwind finds no cancel and changes
// nothing

void scenario_cancel_unwind_zero(Env& env) {
  Case c;
  if (!begin(env, c, {})) return;

  // Hold the session behind an order of account 10, which starts and so keeps the cancel queued. The model runs
  // late, so that it sees the cancel's KILLED reject before the answer that came ahead of it
  report.info("session %d held, cancel queued behind an order of account 10", c.session);
  uint64_t model_lag = env.model->lag;
  env.model->lag = ~0ULL >> 2;
  env.sessions[c.session].egress.hold = true;
  Case blocker = c;
  blocker.port = c.port + 1;
  blocker.order = new_order(10, 0, 20, c.session);
  int first = env.send(blocker.port, blocker.order);
  env.run_until([&] { return env.model->sent[first].responded; }, 4000, "ack of the order ahead");
  expect_reason(env, env.model->sent[first], RSN_NONE, "order ahead of the cancel");
  blocker.token = env.model->sent[first].rsp.token;
  send(env, DC_ACK, blocker, 0);
  int cancel = env.send(c.port, cancel_of(c.token, c.session));
  env.run(200);

  report.info("[%8llu] exchange rejects the queued cancel before it is sent", (unsigned long long)env.cycle);
  send(env, DC_CANCEL_REJECT, c, 0);
  env.run(400);
  report.info("[%8llu] desk trips account %d, which kills the queued cancel", (unsigned long long)env.cycle,
              c.order.account);
  env.write(DESK, reg::TRIP, uint32_t(c.scope));
  env.run_until([&] { return env.model->sent[cancel].responded; }, 4000, "KILLED reject of the cancel");
  expect_reason(env, env.model->sent[cancel], RSN_KILLED, "cancel killed on egress");
  env.run(2000);
  env.sessions[c.session].egress.hold = false;
  env.wait_quiet(40000);
  env.model->lag = model_lag;
  if (env.model->sent[cancel].egressed) report.fail(env.cycle, "the killed cancel was sent");
  expect_entry(env, c, ORDER_LIVE, 0, 0, 0, "after the unwind");
  expect_held(env, c, c.held, "after the unwind");
  expect_ring(env, c, 0, "after the unwind");

  report.info("the order is cancelled again and freed once");
  two_key_reset(env, c.scope);
  lost_cancel(env, c, "cancel after the reset");
  expect_entry(env, c, ORDER_LIVE, 1, 0, 0, "after the new cancel");
  answer(env, DC_CANCELLED, c);
  expect_entry(env, c, ORDER_FREE, 0, 0, 0, "after CANCELLED");
  expect_held(env, c, c.held - 1, "after CANCELLED");
  expect_ring(env, c, 0, "after CANCELLED");
  arm(env, c.scope);
  expect_reuse(env, c);
  finish(env);
}

// Each unreachable encoding is refused by a repair and leaves the entry as it was

void scenario_cancel_repair_refused(Env& env) {
  Case c;
  if (!begin(env, c, {})) return;
  uint32_t h = token_handle(c.token);

  lost_cancel(env, c, "first cancel");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the first cancel");
  two_key_reset(env, c.scope);
  lost_cancel(env, c, "second cancel");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the second cancel");
  expect_entry(env, c, ORDER_LIVE, 2, 1, 0, "before the repairs");

  report.info("repairs of unreachable encodings are refused");
  uint32_t before[8], after[8];
  bool read_before = env.table_read(DESK, TABLE_ORDER, h, before);
  refused_repairs(env, h);
  expect_entry(env, c, ORDER_LIVE, 2, 1, 0, "after the refused repairs");
  bool read_after = env.table_read(DESK, TABLE_ORDER, h, after);
  if (!read_before || !read_after || !std::equal(before, before + 8, after))
    report.fail(env.cycle, "entry of handle %u changed under refused repairs (Repair)", h);

  // A repair of the entry as it is, and one of three cancels with the gate mark, are taken
  report.info("repairs of reachable encodings are taken");
  uint32_t word[8];
  repair_word(env, h, word);
  uint32_t cmd = repair_write(env, DESK, TABLE_ORDER, h, word);
  if (cmd & reg::CMD_ERROR) report.fail(env.cycle, "repair of the entry as it is ended with the error bit (Repair)");
  word[6] |= 1u << 31;
  word[7] = (word[7] & 0x3FF) | 3u << 10;
  cmd = repair_write(env, DESK, TABLE_ORDER, h, word);
  if (cmd & reg::CMD_ERROR)
    report.fail(env.cycle, "repair with cancels 3 and cancel_gate set ended with the error bit (Repair)");
  expect_entry(env, c, ORDER_LIVE, 3, 1, 1, "after the repair to three cancels");

  answer(env, DC_CANCEL_REJECT, c);
  answer(env, DC_CANCEL_REJECT, c);
  answer(env, DC_CANCELLED, c);
  expect_entry(env, c, ORDER_FREE, 0, 0, 0, "after three answers");
  expect_held(env, c, c.held - 1, "after three answers");
  expect_ring(env, c, 2, "after three answers");
  two_key_reset(env, c.scope);
  arm(env, c.scope);
  expect_reuse(env, c);
  finish(env);
}

// The release command frees an entry that still holds cancels, and the next new order on the handle reads every
// cancel field 0

void scenario_cancel_new_order_clear(Env& env) {
  Case c;
  if (!begin(env, c, {scope_of_account(slot_account(9))})) return;
  uint32_t h = token_handle(c.token);

  lost_cancel(env, c, "strategy cancel");
  wait_trip(env, c.scope, c.timeout + 2000, "missed deadline of the strategy cancel");
  env.run_until([&] { return !gate_starts(env, c, c.token).empty(); }, 20000, "gate cancel of the walk");
  wait_walk(env, 20000);
  gate_expires(env, c, 2, "after the gate cancel's deadline");
  answer(env, DC_FILL, c, 0);
  expect_entry(env, c, ORDER_FINISHED, 2, 1, 1, "after the fill of the whole quantity");

  uint32_t data[8] = {};
  data[7] = token_generation(c.token);
  bool ok = env.table_write(DESK, TABLE_ORDER, h, data);
  report.info("[%8llu] release with both cancels expired: %s", (unsigned long long)env.cycle, ok ? "done" : "error");
  if (!ok) report.fail(env.cycle, "release of handle %u refused with both cancels expired (Releasing a handle)", h);
  env.run(16);
  expect_entry(env, c, ORDER_FREE, 0, 0, 0, "after the release");
  expect_held(env, c, c.held - 1, "after the release");

  report.info("a new order of account %d takes the handle again", slot_account(c.slot + 2));
  env.write(DESK, reg::ACK_TIMEOUT, 0);
  Case next = c;
  next.port = c.port + 1;
  next.slot = c.slot + 2;
  next.scope = scope_of_account(slot_account(next.slot));
  next.order = new_order(next.slot, 1, 40, c.session);
  const Sent& placed = transact(env, next.port, next.order);
  expect_reason(env, placed, RSN_NONE, "new order on the released handle");
  env.wait_quiet(4000);
  next.token = placed.rsp.token;
  if (token_handle(next.token) != h)
    report.fail(env.cycle, "the new order took handle %u, expected the released handle %u (Handles)",
                token_handle(next.token), h);
  expect_entry(env, next, ORDER_LIVE, 0, 0, 0, "new order on the released handle");
  uint32_t read[8];
  if (env.table_read(DESK, TABLE_ORDER, token_handle(next.token), read)) {
    int request = field(read, 218, 2), request_expired = field(read, 221, 1);
    report.info("[%8llu] new order reads request %d request_expired %d filled %u", (unsigned long long)env.cycle,
                request, request_expired, read[2]);
    if (request != 1 || request_expired || read[2] || read[3] || read[4])
      report.fail(env.cycle, "new order on handle %u reads request %d request_expired %d filled %u new_price %u "
                  "new_qty %u, expected a new order request and the rest 0 (Order lifecycle)",
                  token_handle(next.token), request, request_expired, read[2], read[3], read[4]);
  }

  report.info("the new order is acknowledged, cancelled and freed");
  send(env, DC_ACK, next, 0);
  env.wait_quiet(4000);
  const Sent& cancel = transact(env, next.port, cancel_of(next.token, next.session));
  expect_reason(env, cancel, RSN_NONE, "cancel of the new order");
  env.wait_quiet(4000);
  expect_entry(env, next, ORDER_LIVE, 1, 0, 0, "after the cancel of the new order");
  answer(env, DC_CANCELLED, next);
  expect_entry(env, next, ORDER_FREE, 0, 0, 0, "after CANCELLED");
  expect_ring(env, c, 2, "after the new order's answers");
  two_key_reset(env, c.scope);
  arm(env, c.scope);
  finish(env);
}

}  // namespace

void cancel_scenarios(std::vector<ScenarioEntry>& list) {
  list.push_back({"cancel-over-walk", scenario_cancel_over_walk});
  list.push_back({"cancel-over-resent", scenario_cancel_over_resent});
  list.push_back({"cancel-two-rejects", scenario_cancel_two_rejects});
  list.push_back({"cancel-third", scenario_cancel_third});
  list.push_back({"cancel-walk-own", scenario_cancel_walk_own});
  list.push_back({"cancel-release", scenario_cancel_release});
  list.push_back({"cancel-unwind-second", scenario_cancel_unwind_second});
  list.push_back({"cancel-answer-order", scenario_cancel_answer_order});
  list.push_back({"cancel-lost-twice", scenario_cancel_lost_twice});
  list.push_back({"cancel-gate-lost", scenario_cancel_gate_lost});
  list.push_back({"cancel-unwind-zero", scenario_cancel_unwind_zero});
  list.push_back({"cancel-repair-refused", scenario_cancel_repair_refused});
  list.push_back({"cancel-new-order-clear", scenario_cancel_new_order_clear});
}

}  // namespace pl
