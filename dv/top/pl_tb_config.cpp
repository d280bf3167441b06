// Configuration writes with work in flight

#include <algorithm>

#include "pl_tb_scenarios.h"
#include "pl_tb_steps.h"

namespace pl {

namespace {

// The event ring stamps a record with tod two cycles after its cause cycle
constexpr uint64_t kRecordDelay = 2;
constexpr uint32_t kEchoTimeout = 350;
constexpr uint32_t kFullDepth = 8;
constexpr uint32_t kLowDepth = 1;

void run_to(Env& env, uint64_t cycle) {
  if (env.cycle < cycle) env.run(cycle - env.cycle);
}

// Measures the cycles from posting a desk write to its later handshake
int desk_write_lag(Env& env, uint32_t addr, uint32_t data) {
  uint64_t posted = env.cycle;
  auto op = env.post_write(DESK, addr, data);
  if (!env.run_until([&] { return op->done; }, 2000, "desk write")) return -1;
  if (op->resp) report.fail(env.cycle, "desk write of 0x%08x to 0x%04x got SLVERR", data, addr);
  return int(op->accept_cycle - posted);
}

// Posts a desk write so that its later handshake falls in cycle at, and returns the handshake cycle
uint64_t desk_write_at(Env& env, uint32_t addr, uint32_t data, uint64_t at, int lag) {
  if (env.cycle + lag > at) {
    report.fail(env.cycle, "desk write wanted in cycle %llu, which has passed", (unsigned long long)at);
    return 0;
  }
  run_to(env, at - lag);
  auto op = env.post_write(DESK, addr, data);
  if (!env.run_until([&] { return op->done; }, 2000, "desk write")) return 0;
  if (op->resp) report.fail(env.cycle, "desk write of 0x%08x to 0x%04x got SLVERR", data, addr);
  if (op->accept_cycle != at)
    report.fail(env.cycle, "desk write handshake in cycle %llu, wanted %llu", (unsigned long long)op->accept_cycle,
                (unsigned long long)at);
  report.info("[%8llu] ECHO_TIMEOUT %u written, handshake in cycle %llu", (unsigned long long)env.cycle, data,
              (unsigned long long)op->accept_cycle);
  return op->accept_cycle;
}

// Sends one new order on the session and returns the cycle its CRC was pushed
uint64_t push_one(Env& env, int port, int session) {
  int id = env.send(port, new_order(port, 0, 1, session));
  if (!env.run_until([&] { return env.model->sent[id].egressed; }, 2000, "order on egress")) return 0;
  const Sent& s = env.model->sent[id];
  expect_reason(env, s, RSN_NONE, "order for the echo FIFO");
  report.info("[%8llu] order of port %d left session %d, CRC pushed in cycle %llu", (unsigned long long)env.cycle,
              port, session, (unsigned long long)s.egress_end);
  return s.egress_end;
}

// Checks the session's ECHO_MISSING records against the expected cause cycles
void expect_echo_missing(Env& env, int session, const std::vector<uint64_t>& cause_cycles) {
  uint32_t count = 0;
  std::vector<TripRecord> records = read_ring(env, DESK, &count);
  int scope = scope_of_session(session);
  std::vector<uint64_t> got;
  for (const auto& r : records)
    if (r.kind == 1 && r.scope == scope) {
      if (r.cause != CAUSE_ECHO_MISSING)
        report.fail(env.cycle, "%s: trip record #%u has cause %s, expected ECHO_MISSING", scope_name(scope).c_str(),
                    r.serial, cause_name(r.cause));
      got.push_back(r.tod - env.opt.tod_offset - kRecordDelay);
    }
  if (got.size() != cause_cycles.size()) {
    report.fail(env.cycle, "%s: %zu echo trip records, expected %zu", scope_name(scope).c_str(), got.size(),
                cause_cycles.size());
    return;
  }
  for (size_t i = 0; i < got.size(); i++) {
    if (got[i] != cause_cycles[i])
      report.fail(env.cycle, "%s: ECHO_MISSING record for cause cycle %llu, expected %llu",
                  scope_name(scope).c_str(), (unsigned long long)got[i], (unsigned long long)cause_cycles[i]);
    else
      report.info("[%8llu] %s: ECHO_MISSING record for cause cycle %llu as expected", (unsigned long long)env.cycle,
                  scope_name(scope).c_str(), (unsigned long long)got[i]);
  }
}

void reset_session(Env& env, int session) {
  int scope = scope_of_session(session);
  two_key_reset(env, scope);
  arm(env, scope);
  expect_scope(env, scope, SCOPE_ARMED, "after reset and ARM");
}

// Echo ageing turned on and off with a message in flight. The variants are an echo that comes in time (in-time),
// one that never comes (lost), and writes of 0 around the end of ageing (off).
void scenario_echo_timeout(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  quiet_exchange(env);
  std::string variant = env.opt.fault.empty() ? "in-time" : env.opt.fault;
  int lag = desk_write_lag(env, reg::ECHO_TIMEOUT, 0);
  env.run(20);
  report.info("[%8llu] desk writes take %d cycles to their handshake", (unsigned long long)env.cycle, lag);
  if (lag < 0) return;

  if (variant == "in-time" || variant == "lost") {
    // Write 350 with the head 20 cycles old
    int session = variant == "lost" ? 1 : 0;
    int scope = scope_of_session(session);
    if (variant == "lost") env.sessions[session].faults.push_back(ECHO_LOST);
    else env.sessions[session].echo_delay_min = env.sessions[session].echo_delay_max = 120;
    uint64_t push = push_one(env, 2, session);
    uint64_t h = desk_write_at(env, reg::ECHO_TIMEOUT, kEchoTimeout, push + 20, lag);
    if (h < push + 10 || h > push + 30)
      report.fail(env.cycle, "head %llu cycles old at the write, wanted 10 to 30", (unsigned long long)(h - push));
    run_to(env, push + kEchoTimeout + 40);
    env.model->check_kill_bound(env.cycle);
    if (variant == "in-time") {
      expect_scope(env, scope, SCOPE_ARMED, "echo returned before the timeout");
      expect_echo_missing(env, session, {});
    } else {
      expect_scope(env, scope, SCOPE_TRIPPED, "echo never returned");
      expect_echo_missing(env, session, {push + kEchoTimeout});
      env.run(kEchoTimeout + 10);
      reset_session(env, session);
    }

    // The session carries clean traffic with ageing on
    for (int p = 0; p < 4; p++) start_traffic(env, p, 0.05, {session});
    env.run(2000);
    stop_traffic(env);
    env.wait_quiet(20000);
    env.run(kEchoTimeout + 50);
    expect_scope(env, scope, SCOPE_ARMED, "after clean traffic");
  } else if (variant == "off") {
    // Ageing is on when the register holds 0 from h + 2 but ageing in h + 4 still uses 350
    desk_write_at(env, reg::ECHO_TIMEOUT, kEchoTimeout, env.cycle + lag + 1, lag);
    env.run(10);
    env.sessions[2].faults.push_back(ECHO_LOST);
    uint64_t push = push_one(env, 2, 2);
    desk_write_at(env, reg::ECHO_TIMEOUT, 0, push + kEchoTimeout - 4, lag);
    run_to(env, push + kEchoTimeout + 40);
    expect_scope(env, scope_of_session(2), SCOPE_TRIPPED, "zero written 4 cycles before the head's timeout");
    expect_echo_missing(env, 2, {push + kEchoTimeout});
    env.run(20);
    reset_session(env, 2);

    // A write of 0 one cycle earlier stops ageing before the head's timeout
    desk_write_at(env, reg::ECHO_TIMEOUT, kEchoTimeout, env.cycle + lag + 1, lag);
    env.run(10);
    env.sessions[3].faults.push_back(ECHO_LOST);
    push = push_one(env, 3, 3);
    desk_write_at(env, reg::ECHO_TIMEOUT, 0, push + kEchoTimeout - 5, lag);
    run_to(env, push + 2 * kEchoTimeout);
    expect_scope(env, scope_of_session(3), SCOPE_ARMED, "zero written 5 cycles before the head's timeout");
    expect_echo_missing(env, 3, {});

    // A head already past a new timeout ages out in the first cycle that timeout applies
    uint64_t h = desk_write_at(env, reg::ECHO_TIMEOUT, kEchoTimeout, env.cycle + lag + 1, lag);
    env.run(40);
    expect_scope(env, scope_of_session(3), SCOPE_TRIPPED, "timeout written with the head past it");
    expect_echo_missing(env, 3, {h + 5});
    env.run(kEchoTimeout + 10);
    reset_session(env, 3);
  } else {
    report.fail(env.cycle, "unknown --fault=%s for echo-timeout (in-time, lost or off)", variant.c_str());
    return;
  }
  env.model->check_kill_bound(env.cycle);
  env.wait_quiet(20000);
  readback_slots(env, 64);
  check_ring(env);
  check_stats(env);
  env.model->check_inhibit(env.init_done_cycle, env.cycle);
}

// Fills a bucket at a rate of 0x1FFFF to its full depth over 100 idle cycles, then lowers the depth
void fill_and_lower(Env& env, uint32_t rate_addr, uint32_t depth_addr, const char* what) {
  env.write(DESK, rate_addr, 0x1FFFF);
  env.write(DESK, depth_addr, kFullDepth);
  env.run(100);
  env.write(DESK, depth_addr, kLowDepth);
  report.info("[%8llu] %s: rate 0x1FFFF, depth %u, 100 idle cycles, depth %u", (unsigned long long)env.cycle, what,
              kFullDepth, kLowDepth);
  env.run(20);
}

// A cancel bucket lowered from 8 tokens to a depth of 1, then cancels queued behind an order of the same port that
// waits for a held session. Only a cancel with a token is offered ahead of that order, so the cancels that leave on
// the free session while the other is held count the bucket's tokens.
void scenario_cancel_depth_lower(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  quiet_exchange(env);
  const int port = 5;
  const int filler = 6;
  const int held = 0;
  const int free_session = 1;
  const int cancels = 3;
  uint32_t base = reg::PORT_BASE + port * reg::PORT_STRIDE;

  // Place the orders that the cancels will name
  std::vector<uint64_t> tokens;
  for (int n = 0; n < cancels; n++) {
    const Sent& placed = transact(env, port, new_order(port, 0, 1, free_session));
    expect_reason(env, placed, RSN_NONE, "order to cancel later");
    tokens.push_back(placed.rsp.token);
  }
  env.wait_quiet(4000);
  fill_and_lower(env, base + 0x0C, base + 0x10, "cancel bucket");

  // Stop the refill, so the bucket keeps the tokens the new depth leaves it
  env.write(DESK, base + 0x0C, 0);
  uint32_t bucket = std::min(kFullDepth, kLowDepth);
  env.run(20);

  // Take every credit of the held session with another port's orders
  env.sessions[held].egress.hold = true;
  std::vector<int> fillers;
  for (int n = 0; n < 8; n++) fillers.push_back(env.send(filler, new_order(filler + 16 * (n % 4), 0, 1, held)));
  env.run(200);

  // Queue the port's order for the held session, then its cancels for the free one
  int blocked = env.send(port, new_order(port, 0, 1, held));
  std::vector<int> cancel_ids;
  for (uint64_t token : tokens) cancel_ids.push_back(env.send(port, cancel_of(token, free_session)));
  env.run(400);
  uint32_t early = 0;
  for (int id : cancel_ids) early += env.model->sent[id].egressed;
  if (env.model->sent[blocked].egressed)
    report.fail(env.cycle, "order for the held session %d left before its release", held);
  if (early != bucket)
    report.fail(env.cycle, "%u cancels left session %d ahead of the port's waiting order, the bucket held %u tokens "
                "(Request words)", early, free_session, bucket);
  else
    report.info("[%8llu] %u cancel left session %d ahead of the port's waiting order, as the bucket's %u token "
                "allows", (unsigned long long)env.cycle, early, free_session, bucket);

  // Release the session and check that everything leaves
  env.sessions[held].egress.hold = false;
  env.wait_quiet(8000);
  expect_reason(env, env.model->sent[blocked], RSN_NONE, "order behind the held session");
  for (int id : fillers) expect_reason(env, env.model->sent[id], RSN_NONE, "order of another port");
  for (int id : cancel_ids) {
    const Sent& c = env.model->sent[id];
    expect_reason(env, c, RSN_NONE, "cancel behind the waiting order");
    if (!c.egressed) report.fail(env.cycle, "cancel seq %u never left session %d", c.intent.seq, free_session);
  }

  // Cancels flow at the low depth with the refill back on
  env.write(DESK, base + 0x0C, 0x1FFFF);
  env.strategies[port].traffic.cancel_frac = 0.5;
  for (int p = 0; p < 8; p++) start_traffic(env, p, 0.08);
  env.run(6000);
  stop_traffic(env);
  env.wait_quiet(20000);
  env.model->check_kill_bound(env.cycle);
  env.run(100);
  readback_slots(env, 64);
  check_ring(env);
  check_stats(env);
}

// Port and account rate buckets lowered from 8 tokens to a depth of 1, then bursts checked against the model
void scenario_rate_depth_lower(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  quiet_exchange(env);
  const int port = 4;
  const int account_port = 9;
  uint32_t base = reg::PORT_BASE + port * reg::PORT_STRIDE;
  uint32_t account = reg::ACCOUNT_BASE + slot_account(account_port) * reg::ACCOUNT_STRIDE;
  fill_and_lower(env, base + 0x04, base + 0x08, "port rate bucket");
  fill_and_lower(env, account + 0x1C, account + 0x20, "account rate bucket");

  // Slow the refills to one token per 2,000 cycles, so a burst shows the tokens held
  env.write(DESK, base + 0x04, 65536 / 2000);
  env.write(DESK, account + 0x1C, 65536 / 2000);
  env.run(20);
  for (int pass = 0; pass < 2; pass++) {
    int which = pass == 0 ? port : account_port;
    int reason = pass == 0 ? RSN_PORT_RATE : RSN_ACCOUNT_RATE;
    int ids[3];
    for (int n = 0; n < 3; n++) ids[n] = env.send(which, new_order(which, 0, 1));
    env.wait_quiet(4000);
    expect_reason(env, env.model->sent[ids[0]], RSN_NONE, "first of a burst at depth 1");
    expect_reason(env, env.model->sent[ids[1]], reason, "second of a burst at depth 1");
    expect_reason(env, env.model->sent[ids[2]], reason, "third of a burst at depth 1");
  }

  // Orders flow at the low depths with the fast refill back on
  env.write(DESK, base + 0x04, 0x1FFFF);
  env.write(DESK, account + 0x1C, 0x1FFFF);
  for (int p = 0; p < 12; p++) start_traffic(env, p, 0.08);
  env.run(6000);
  stop_traffic(env);
  env.wait_quiet(20000);
  env.run(100);
  readback_slots(env, 64);
  check_ring(env);
  check_stats(env);
}

}  // namespace

void config_scenarios(std::vector<ScenarioEntry>& list) {
  list.push_back({"echo-timeout", scenario_echo_timeout});
  list.push_back({"cancel-depth-lower", scenario_cancel_depth_lower});
  list.push_back({"rate-depth-lower", scenario_rate_depth_lower});
}

}  // namespace pl
