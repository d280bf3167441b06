// Throughput on 100GbE sessions

#include <algorithm>
#include <cmath>
#include <deque>
#include <map>

#include "pl_tb_steps.h"

namespace pl {

namespace {

constexpr int kTradedSlots = 128;
constexpr int kBacklog = 4;
constexpr uint64_t kWarmUp = 1000;
constexpr uint64_t kWindow = 4096;
constexpr double kTarget = 95.0;

// Longer than the run and shorter than the wheel span, so the bucket walk meets no timer before it is due
constexpr uint32_t kLongAckTimeout = 200000;

// Wheel geometry
constexpr uint64_t kTickCycles = 256;
constexpr uint64_t kBuckets = 1024;
constexpr uint64_t kWheelSpan = kTickCycles * kBuckets;

// Orders placed ahead of a new-order run with a long timeout, one per port every 16 cycles for a window's length.
// They hold 256 handles of each port, so such a run doubles the port quota.
constexpr uint64_t kLeadSpacing = 16;

// Running timers the walk must reach inside the window before a long-timeout run counts
constexpr size_t kMetMinimum = 256;

// Live orders each port places before a cancel run, enough for twice the cancels the sessions can carry. Their
// quantity stays above the one-unit fills they can take.
constexpr int kPreloadPerPort = 480;
constexpr uint32_t kPreloadQty = 100;

// Layout sizes: slots 0 to 63 and 32 handles a lane. Each port's quota is 2, so the quotas sum to the 32 handles of
// a lane and no order can meet TABLE_FULL, which the model places at the full size. The traffic counts a handle free
// 64 cycles after its finishing record is queued. The record is decided within about 20 cycles, so the block frees
// the handle well before the traffic counts it free, and no order meets QUOTA either.
constexpr int kLayoutSlots = 64;
constexpr int kLayoutQuota = 2;
constexpr uint64_t kLayoutFreeDelay = 64;

// Cycles between an order's ack record and its cancel, so the cancel meets an acked order
constexpr uint64_t kLayoutCancelDelay = 32;

int draw(Env& env, int low, int high) { return std::uniform_int_distribution<int>(low, high)(env.rng); }

int traded_slots(const Env& env) { return env.opt.layout_sizes ? kLayoutSlots : kTradedSlots; }

// Messages a session's MAC can start in the window
double mac_messages(uint64_t cycles) { return double(cycles) * kMacCycleCredit / kMacFrameCredit; }

// Slots from Setup::slots up get a random account and one of the priced symbols, so every account trades in
// both lanes
void write_random_slots(Env& env, const Setup& s) {
  for (int slot = s.slots; slot < kTradedSlots; slot++)
    write_slot(env, slot, draw(env, 0, kAccounts - 1), slot_symbol(draw(env, 0, s.slots - 1)), s.long_limit,
               s.short_limit, 0);
  env.model->settle(env.cycle);
  report.info("[%8llu] slots %d to %d written with random accounts and symbols", (unsigned long long)env.cycle,
              s.slots, kTradedSlots - 1);
}

// Slots 32 to 63 get the account of the slot 32 below with bit 0 flipped, so every account has one slot in each
// lane
void write_layout_slots(Env& env, const Setup& s) {
  for (int slot = kLayoutSlots / 2; slot < kLayoutSlots; slot++)
    write_slot(env, slot, slot_account(slot) ^ 1, slot_symbol(slot), s.long_limit, s.short_limit, 0);
  env.model->settle(env.cycle);
  report.info("[%8llu] slots %d to %d written so that every account has a slot in each lane",
              (unsigned long long)env.cycle, kLayoutSlots / 2, kLayoutSlots - 1);
}

// Account, symbol, price and quantity from the slot. With every account participating, buys sit a tick below the
// reference and sells a tick above it, so none crosses and each side of a symbol needs one ladder level.
void price_order(Env& env, Msg* m) {
  env.model->fill_from_slot(m, env.rng);
  if (env.opt.smp) m->price = symbol_price(m->symbol) + (m->side ? 1 : -1);
}

// A new order on a random slot and side, and on a random session unless each port keeps to one
Msg random_order(Env& env, int port, uint32_t* counter) {
  Msg m;
  m.type = MSG_NEW;
  m.session = env.opt.sessions == "port" ? port % kSessions : draw(env, 0, kSessions - 1);
  m.slot = draw(env, 0, traded_slots(env) - 1);
  m.side = draw(env, 0, 1);
  price_order(env, &m);
  m.client_id = (uint32_t(port) << 24) | (*counter)++;
  return m;
}

// Traffic of one run: next() gives a port its next message, record() the next drop-copy record once the
// stream is on
struct Load {
  std::function<bool(int, Msg*)> next;
  std::function<void(int, int)> sent;
  std::function<bool(DcRecord*)> record;
  bool dropcopy = false;
  uint64_t first_beat = UINT64_MAX;
};

// Keeps every port's ingress queue at kBacklog messages, and from the first egress beat keeps two records queued
// on the drop-copy stream, which then sends one every 4 cycles
void run_backlogged(Env& env, uint64_t cycles, Load& load) {
  uint64_t end = env.cycle + cycles;
  while (env.cycle < end && !env.hung) {
    for (int p = 0; p < kPorts; p++) {
      Msg m;
      while (env.strategies[p].ingress.depth() < kBacklog && load.next(p, &m)) {
        int id = env.send(p, m);
        if (load.sent) load.sent(p, id);
      }
    }
    DcRecord r;
    while (load.dropcopy && load.first_beat != UINT64_MAX && env.exchange.dropcopy.depth() < 2 && load.record(&r)) {
      StreamSource::Item item;
      item.beats = pack_dc(r);
      env.exchange.dropcopy.queue.push_back(item);
    }
    env.tick();
    if (load.first_beat == UINT64_MAX && env.egress_beat) load.first_beat = env.cycle - 1;
  }
}

// Runs until the window has closed, 1,000 cycles after the first egress beat of the traffic
void measure(Env& env, Load& load) {
  while (load.first_beat == UINT64_MAX && !env.hung) run_backlogged(env, 1, load);
  report.info("[%8llu] first egress beat in cycle %llu", (unsigned long long)env.cycle,
              (unsigned long long)load.first_beat);
  run_backlogged(env, load.first_beat + kWarmUp - env.cycle, load);
  report.info("[%8llu] measuring %llu cycles", (unsigned long long)env.cycle, (unsigned long long)kWindow);
  env.open_window(kWindow);
  run_backlogged(env, kWindow, load);
}

// Times scrub passes of both lanes under the load, from SCRUB_PASSES polled on the safety port every 16 cycles.
// A pass of P reads at the default interval must take at most P x 256 cycles plus 1 percent.
void time_scrub_passes(Env& env, Load& load, uint32_t pass_reads) {
  const uint64_t bound = uint64_t(pass_reads) * 256 * 101 / 100;
  std::vector<uint64_t> steps[kLanes];
  uint32_t last[kLanes] = {};
  bool known = false;
  uint64_t end = env.cycle + 4 * bound + 2000;
  report.info("[%8llu] timing scrub passes of %u reads under the load, bound %llu cycles", (unsigned long long)env.cycle,
              pass_reads, (unsigned long long)bound);
  while (env.cycle < end && !env.hung && (steps[0].size() < 3 || steps[1].size() < 3)) {
    auto lane0 = env.post_read(SAFETY, reg::SCRUB_PASSES);
    auto lane1 = env.post_read(SAFETY, reg::SCRUB_PASSES + 4);
    while (!(lane0->done && lane1->done) && !env.hung) run_backlogged(env, 1, load);
    uint32_t now[kLanes] = {lane0->rdata, lane1->rdata};
    for (int lane = 0; lane < kLanes; lane++) {
      if (known && now[lane] != last[lane]) steps[lane].push_back(env.cycle);
      last[lane] = now[lane];
    }
    known = true;
    run_backlogged(env, 16, load);
  }
  for (int lane = 0; lane < kLanes; lane++) {
    if (steps[lane].size() < 2) {
      report.fail(env.cycle, "lane %d completed %zu scrub passes in %llu cycles under the load (Scrubbing)", lane,
                  steps[lane].size(), (unsigned long long)(4 * bound + 2000));
      continue;
    }
    for (size_t i = 1; i < steps[lane].size(); i++) {
      uint64_t took = steps[lane][i] - steps[lane][i - 1];
      report.info("lane %d scrub pass %zu: %llu cycles, bound %llu", lane, i, (unsigned long long)took,
                  (unsigned long long)bound);
      if (took > bound + 24)
        report.fail(env.cycle, "lane %d scrub pass took %llu cycles, above %llu (Scrubbing)", lane,
                    (unsigned long long)took, (unsigned long long)bound);
    }
  }
}

// Cycle in which the walk first reaches a timer's bucket after the timer's start. Tick k begins 256 k + 2 cycles
// after reset release.
uint64_t first_visit(const Env& env, const Timer& t) {
  uint64_t base = env.reset_release_cycle;
  uint64_t start_tick = (t.start - base - 2) / kTickCycles;
  uint64_t due_tick = (t.due - base + 250) / kTickCycles;
  if (due_tick <= start_tick) return t.due;
  uint64_t tick = due_tick - kBuckets * ((due_tick - start_tick - 1) / kBuckets);
  return base + kTickCycles * tick + 2;
}

// Count running timers, not yet due, whose bucket the walk reaches inside the window. The model must have settled
// past the window.
size_t timers_met(Env& env) {
  size_t met = 0;
  for (const Timer& t : env.model->started_timers()) {
    if (t.due - t.start <= kWheelSpan) continue;
    uint64_t visit = first_visit(env, t);
    if (visit >= env.window_from && visit < env.window_to && visit < t.due && t.closed > visit) met++;
  }
  return met;
}

// Send one new order per port every spacing cycles, which the exchange never answers
std::vector<int> place_lead(Env& env, std::vector<uint32_t>& counter, int rounds, uint64_t spacing) {
  std::vector<int> ids;
  for (int r = 0; r < rounds && !env.hung; r++) {
    for (int p = 0; p < kPorts; p++) ids.push_back(env.send(p, random_order(env, p, &counter[p])));
    env.run(spacing);
  }
  return ids;
}

// Wait for the lead orders' responses, every one an ack
bool lead_answered(Env& env, const std::vector<int>& ids) {
  bool done = env.run_until([&] {
    for (int id : ids)
      if (!env.model->sent[id].responded) return false;
    return true;
  }, 20000, "responses to the orders placed ahead");
  if (!done) return false;
  size_t rejected = 0;
  for (int id : ids)
    if (env.model->sent[id].rsp.kind != RSP_ACK) rejected++;
  report.info("[%8llu] %zu orders placed ahead, %zu rejected", (unsigned long long)env.cycle, ids.size(), rejected);
  if (rejected) report.fail(env.cycle, "%zu of the orders placed ahead were rejected", rejected);
  return !rejected;
}

// Write ACK_TIMEOUT 0 with timers running, wait out the sweep of both wheels, then write the timeout back
bool turn_wheel_off_on(Env& env) {
  uint32_t timeout = env.opt.ack_timeout;
  if (!env.wait_quiet(8000)) return false;
  auto off = env.post_write(DESK, reg::ACK_TIMEOUT, 0);
  if (!env.run_until([&] { return off->done; }, 2000, "the write of ACK_TIMEOUT 0")) return false;
  uint64_t stop = off->bvalid_cycle;

  // Count the timers the write stopped, each started long enough before it to have been linked
  env.run(64);
  env.model->settle(env.cycle);
  size_t stopped = 0;
  for (const Timer& t : env.model->started_timers())
    if (t.stopped && t.start + 64 <= stop) stopped++;
  report.info("[%8llu] ACK_TIMEOUT 0 from cycle %llu, %zu timers stopped", (unsigned long long)env.cycle,
              (unsigned long long)stop, stopped);
  if (!stopped) {
    report.fail(env.cycle, "no timer was running when ACK_TIMEOUT was written 0, so no sweep was needed");
    return false;
  }

  // The sweep clears one word of each bank per cycle, from the second cycle after the stop
  uint64_t sweep_end = stop + 1 + kHandles / 4;
  env.run_until([&] { return env.cycle > sweep_end; }, kHandles, "the end of the sweep");
  auto on = env.post_write(DESK, reg::ACK_TIMEOUT, timeout);
  if (!env.run_until([&] { return on->done; }, 2000, "the write of ACK_TIMEOUT")) return false;
  report.info("[%8llu] sweep over in cycle %llu, ACK_TIMEOUT %u again from cycle %llu", (unsigned long long)env.cycle,
              (unsigned long long)sweep_end, timeout, (unsigned long long)on->bvalid_cycle);
  return !env.hung;
}

// An exchange record for an order as the exchange's book holds it
bool book_record(Env& env, uint64_t token, int type, DcRecord* r) {
  auto it = env.exchange.book.find(token);
  if (it == env.exchange.book.end()) return false;
  const ExchangeOrder& o = it->second;
  *r = DcRecord();
  r->type = type;
  r->session = o.session;
  r->side = o.side;
  r->symbol = o.symbol;
  r->token = token;
  r->price = o.price;
  r->qty = o.qty;
  return true;
}

// Traffic that fits the layout sizes. Handles return only through drop-copy records, so a port sends a new order
// only while it holds fewer than its quota of handles in the order's lane. With new orders only, every started order
// gets an ack and then a fill of its whole quantity. With cancels, each port sends new orders and cancels of its
// acked orders in turn, and every started cancel is answered CANCELLED.
struct LayoutTraffic {
  Env& env;
  bool orders;
  int held[kPorts][kLanes] = {};
  std::deque<std::pair<uint64_t, int>> freeing;
  uint64_t rejected = 0;
  std::vector<int> unanswered;
  std::vector<uint32_t> counter = std::vector<uint32_t>(kPorts, 0);
  std::vector<bool> last_new = std::vector<bool>(kPorts, false);
  std::vector<std::deque<std::pair<uint64_t, int>>> acked = std::vector<std::deque<std::pair<uint64_t, int>>>(kPorts);
  size_t scanned = 0;
  std::deque<int> acks;
  std::deque<std::pair<uint64_t, int>> finishes;
  uint64_t new_orders = 0;
  uint64_t cancels = 0;
  uint64_t records[DC_HEARTBEAT + 1] = {};

  LayoutTraffic(Env& e, bool o) : env(e), orders(o) {}

  // Count the handles freed and the messages the lane rejected
  void settle() {
    while (!freeing.empty() && freeing.front().first <= env.cycle) {
      held[freeing.front().second / kLanes][freeing.front().second % kLanes]--;
      freeing.pop_front();
    }
    for (size_t i = 0; i < unanswered.size();) {
      const Sent& m = env.model->sent[unanswered[i]];
      if (!m.responded) {
        i++;
        continue;
      }
      if (m.rsp.kind != RSP_ACK) {
        if (m.intent.type == MSG_NEW) held[m.port][lane_of(m.intent.slot)]--;
        rejected++;
      }
      unanswered[i] = unanswered.back();
      unanswered.pop_back();
    }
  }

  // A new order in a lane with room, trying the other lane of the drawn slot when its own is full
  bool new_order(int p, Msg* m) {
    if (held[p][0] >= kLayoutQuota && held[p][1] >= kLayoutQuota) return false;
    *m = random_order(env, p, &counter[p]);
    if (held[p][lane_of(m->slot)] >= kLayoutQuota) {
      m->slot ^= 1;
      price_order(env, m);
    }
    held[p][lane_of(m->slot)]++;
    new_orders++;
    return true;
  }

  bool cancel(int p, Msg* m) {
    if (acked[p].empty() || acked[p].front().first > env.cycle) return false;
    const Sent& order = env.model->sent[acked[p].front().second];
    acked[p].pop_front();
    *m = cancel_of(order.rsp.token, order.intent.session);
    cancels++;
    return true;
  }

  bool next(int p, Msg* m) {
    settle();
    bool sent = false;
    if (orders) sent = new_order(p, m);
    else if (last_new[p]) sent = cancel(p, m) || new_order(p, m);
    else sent = new_order(p, m) || cancel(p, m);
    if (sent) last_new[p] = m->type == MSG_NEW;
    return sent;
  }

  void sent(int id) { unanswered.push_back(id); }

  // Queue fills and CANCELLED records ahead of acks, so handles come back early
  bool record(DcRecord* r) {
    const auto& log = env.model->egress_log;
    for (; scanned < log.size(); scanned++) {
      if (log[scanned].sent_id < 0) continue;
      if (log[scanned].type == MSG_NEW) acks.push_back(log[scanned].sent_id);
      if (log[scanned].type == MSG_CANCEL) finishes.emplace_back(log[scanned].token, log[scanned].port);
    }
    if (!finishes.empty()) {
      uint64_t token = finishes.front().first;
      if (!book_record(env, token, orders ? DC_FILL : DC_CANCELLED, r)) return false;
      if (orders) r->cum = r->qty;
      else r->solicited = 1;
      int port = finishes.front().second;
      freeing.emplace_back(env.cycle + kLayoutFreeDelay, port * kLanes + lane_of(token_handle(token)));
      finishes.pop_front();
      records[r->type]++;
      return true;
    }
    if (acks.empty()) return false;
    const Sent& order = env.model->sent[acks.front()];
    if (!book_record(env, order.token, DC_ACK, r)) return false;
    if (orders) finishes.emplace_back(order.token, order.port);
    else acked[order.port].emplace_back(env.cycle + kLayoutCancelDelay, order.id);
    acks.pop_front();
    records[DC_ACK]++;
    return true;
  }
};

void scenario_throughput(Env& env) {
  bool orders = env.opt.mix == "orders";
  bool dropcopy = env.opt.dropcopy == "full";
  if (env.opt.mac != "100g") {
    report.fail(env.cycle, "the throughput scenario measures against the 100GbE session model, run it with --mac=100g");
    return;
  }
  if (env.opt.layout_sizes && !dropcopy) {
    report.fail(env.cycle, "at the layout sizes handles come back only through drop-copy records, run it with "
                "--dropcopy=full");
    return;
  }
  if (env.opt.layout_sizes && env.opt.wheel_off_on) {
    report.fail(env.cycle, "--wheel-off-on is not available with --layout-sizes");
    return;
  }
  if (!env.opt.ack_timeout) env.opt.ack_timeout = kLongAckTimeout;
  bool long_timeout = env.opt.ack_timeout > kWheelSpan;
  uint64_t offset = env.opt.ack_timeout % kWheelSpan;
  bool lead_ahead = orders && long_timeout && offset > kWarmUp + kWindow / 2;

  // One-lane figures of the architecture, printed beside the measurement
  double reference = orders ? (dropcopy ? 75 : NAN) : (dropcopy ? 67 : 89);

  // Quota and buckets leave no new order to a QUOTA or rate reject
  env.reset(8);
  Setup s;
  s.quota = env.opt.layout_sizes ? kLayoutQuota : kHandles / (lead_ahead ? 16 : 32);
  s.port_rate = 0x1FFFF;
  s.port_depth = 0xFFFF;
  s.account_rate = 0x1FFFF;
  s.account_depth = 0xFFFF;
  if (!bring_up(env, s)) return;
  uint64_t traffic_start = env.cycle;
  if (env.opt.layout_sizes) write_layout_slots(env, s);
  else write_random_slots(env, s);
  if (env.opt.smp) write_smp_accounts(env, 0xFFFFFFFF);
  set_backpressure(env, false);
  disable_exchange(env);
  report.info("[%8llu] %s on 100GbE sessions, drop copy %s, ack timeout %u cycles%s", (unsigned long long)env.cycle,
              orders ? "new orders" : "cancels of live orders", dropcopy ? "at full rate" : "idle",
              env.opt.ack_timeout, env.opt.smp ? ", every account participating" : "");

  std::vector<uint32_t> counter(kPorts, 0);
  Load load;
  load.dropcopy = dropcopy;
  std::vector<std::vector<int>> cancels(kPorts);
  std::vector<size_t> next_cancel(kPorts, 0);
  LayoutTraffic layout(env, orders);
  if (env.opt.layout_sizes) {
    report.info("[%8llu] layout sizes: slots 0 to %d, port quota %d, %s", (unsigned long long)env.cycle,
                kLayoutSlots - 1, kLayoutQuota,
                orders ? "every order acked and filled in full" : "new orders and cancels in turn on every port");
    load.next = [&](int p, Msg* m) { return layout.next(p, m); };
    load.sent = [&](int, int id) { layout.sent(id); };
    load.record = [&](DcRecord* r) { return layout.record(r); };
    measure(env, load);
    if (env.opt.scrub_pass) time_scrub_passes(env, load, 32);
  } else if (orders) {
    if (env.opt.wheel_off_on) {
      if (!lead_answered(env, place_lead(env, counter, 16, 16))) return;
      if (!turn_wheel_off_on(env)) return;
    }

    // Far above a span the walk reaches the run's own timers only after the window, so orders placed ahead by
    // that offset give it running timers to pass inside the window
    if (lead_ahead) {
      uint64_t lead_start = env.cycle;
      auto lead = place_lead(env, counter, int(kWindow / kLeadSpacing), kLeadSpacing);
      if (!lead_answered(env, lead)) return;
      uint64_t begin = lead_start + offset - kWarmUp;
      if (env.cycle < begin) env.run(begin - env.cycle);
    }

    // Acks of the measured orders, in start order
    size_t acked = 0;
    int first_id = int(env.model->sent.size());
    load.next = [&](int p, Msg* m) {
      *m = random_order(env, p, &counter[p]);
      return true;
    };
    load.record = [&](DcRecord* r) {
      const auto& log = env.model->egress_log;
      while (acked < log.size() && (log[acked].type != MSG_NEW || log[acked].sent_id < first_id)) acked++;
      if (acked >= log.size()) return false;
      return book_record(env, log[acked++].token, DC_ACK, r);
    };
    measure(env, load);
  } else {
    // Place the live orders, then cancel them in random order from every port
    std::vector<std::vector<int>> placed(kPorts);
    Load preload;
    preload.next = [&](int p, Msg* m) {
      if (placed[p].size() >= size_t(kPreloadPerPort)) return false;
      *m = random_order(env, p, &counter[p]);
      m->qty = kPreloadQty;
      return true;
    };
    preload.sent = [&](int p, int id) { placed[p].push_back(id); };
    uint64_t preload_start = env.cycle;
    while (!env.hung) {
      run_backlogged(env, 256, preload);
      bool all = true;
      for (int p = 0; p < kPorts && all; p++) {
        if (placed[p].size() < size_t(kPreloadPerPort)) all = false;
        for (int id : placed[p])
          if (!env.model->sent[id].responded) all = false;
      }
      if (all) break;
      if (env.cycle - preload_start > 100000) {
        report.fail(env.cycle, "the live orders were not all answered within 100,000 cycles");
        return;
      }
    }
    env.wait_quiet(8000);
    int rejected = 0;
    for (int p = 0; p < kPorts; p++) {
      for (int id : placed[p]) {
        const Sent& m = env.model->sent[id];
        if (m.rsp.kind == RSP_ACK) cancels[p].push_back(id);
        else if (rejected++ < 5)
          report.info("  port %d order seq %u rejected %s", p, m.intent.seq, reason_name(m.rsp.reason));
      }
      std::shuffle(cancels[p].begin(), cancels[p].end(), env.rng);
    }
    report.info("[%8llu] %d live orders placed in %llu cycles, %d rejected", (unsigned long long)env.cycle,
                kPorts * kPreloadPerPort - rejected, (unsigned long long)(env.cycle - preload_start), rejected);
    if (rejected) report.fail(env.cycle, "%d of the orders placed for the cancel run were rejected", rejected);
    if (env.opt.wheel_off_on && !turn_wheel_off_on(env)) return;

    // One-unit fills on live orders whose cancel is not yet queued
    std::map<uint64_t, uint32_t> filled;
    load.next = [&](int p, Msg* m) {
      if (next_cancel[p] >= cancels[p].size()) return false;
      const Sent& order = env.model->sent[cancels[p][next_cancel[p]++]];
      *m = cancel_of(order.rsp.token, order.intent.session);
      return true;
    };
    load.record = [&](DcRecord* r) {
      for (int tries = 0; tries < 64; tries++) {
        int p = draw(env, 0, kPorts - 1);
        if (next_cancel[p] + 1 >= cancels[p].size()) continue;
        const Sent& order = env.model->sent[cancels[p][draw(env, int(next_cancel[p]) + 1, int(cancels[p].size()) - 1)]];
        uint32_t& cum = filled[order.rsp.token];
        if (cum + 2 > order.intent.qty) continue;
        if (!book_record(env, order.rsp.token, DC_FILL, r)) continue;
        r->qty = 1;
        r->cum = ++cum;
        return true;
      }
      return false;
    };
    measure(env, load);
    for (int p = 0; p < kPorts; p++)
      if (next_cancel[p] >= cancels[p].size())
        report.fail(env.cycle, "port %d ran out of live orders to cancel inside the window", p);
  }
  uint64_t window_end = env.cycle;

  // Apply the limit only to traffic the targets cover, in which each port keeps to one session
  bool limited = env.opt.sessions == "port" && !env.opt.layout_sizes;
  if (env.opt.layout_sizes)
    report.info("at the layout sizes the handles bound the traffic, so the figures are printed and not checked");
  else if (!limited)
    report.info("messages on random sessions lie outside the targets, so the figures are not checked");

  // Figures per session
  report.info("drop-copy records in the window: %llu (full rate %llu)", (unsigned long long)env.window_dropcopy,
              (unsigned long long)(kWindow / 4));
  if (dropcopy && !env.opt.layout_sizes && env.window_dropcopy + 1 < kWindow / 4)
    report.fail(env.cycle, "the drop-copy stream was not at full rate in the window");
  if (!dropcopy && env.window_dropcopy)
    report.fail(env.cycle, "the drop-copy stream was not idle in the window");
  if (env.opt.layout_sizes) {
    double rate = mac_messages(kWindow);
    report.info("session  busy cycles  busy  messages  of MAC rate");
    for (int k = 0; k < kSessions; k++)
      report.info("%7d  %11llu  %3.0f%%  %8llu  %9.1f%%", k, (unsigned long long)env.sessions[k].window_beats,
                  100.0 * env.sessions[k].window_beats / kWindow, (unsigned long long)env.sessions[k].window_starts,
                  100.0 * env.sessions[k].window_starts / rate);
    report.info("sent so far: %llu new orders, %llu cancels. Records queued: %llu acks, %llu fills, %llu cancelled",
                (unsigned long long)layout.new_orders, (unsigned long long)layout.cancels,
                (unsigned long long)layout.records[DC_ACK], (unsigned long long)layout.records[DC_FILL],
                (unsigned long long)layout.records[DC_CANCELLED]);
    layout.settle();
    if (layout.rejected)
      report.fail(env.cycle, "%llu new orders and cancels were rejected", (unsigned long long)layout.rejected);
  } else if (orders) {
    report.info("session  busy cycles  window  figure  limit  one lane");
    for (int k = 0; k < kSessions; k++) {
      double figure = 100.0 * env.sessions[k].window_beats / kWindow;
      char one_lane[16] = "-";
      if (!std::isnan(reference)) std::snprintf(one_lane, sizeof one_lane, "%.0f%%", reference);
      report.info("%7d  %11llu  %6llu  %5.1f%%  %4.0f%%  %8s", k, (unsigned long long)env.sessions[k].window_beats,
                  (unsigned long long)kWindow, figure, kTarget, one_lane);
      if (limited && figure < kTarget)
        report.fail(env.cycle, "session %d: %.1f%% of egress cycles busy, below %.0f%% (Targets)", k, figure, kTarget);
    }
  } else {
    double rate = mac_messages(kWindow);
    report.info("session  messages  MAC rate  figure  limit  one lane");
    for (int k = 0; k < kSessions; k++) {
      double figure = 100.0 * env.sessions[k].window_starts / rate;
      report.info("%7d  %8llu  %8.1f  %5.1f%%  %4.0f%%  %7.0f%%", k, (unsigned long long)env.sessions[k].window_starts,
                  rate, figure, kTarget, reference);
      if (limited && figure < kTarget)
        report.fail(env.cycle, "session %d: %.1f%% of the MAC's message rate, below %.0f%% (Targets)", k, figure,
                    kTarget);
    }
  }
  report.info("lane decisions so far: %llu in lane 0, %llu in lane 1, %llu cycles with two",
              (unsigned long long)env.model->lane_decisions[0], (unsigned long long)env.model->lane_decisions[1],
              (unsigned long long)env.model->paired_decisions);
  if (env.opt.layout_sizes && !env.model->paired_decisions)
    report.fail(env.cycle, "no cycle decided an operation in each lane");

  // Every message and record is still checked by the model to the end
  load.dropcopy = false;
  if (!env.wait_quiet(40000)) return;
  env.run(64);
  if (env.cycle - traffic_start >= env.opt.ack_timeout)
    report.fail(env.cycle, "the run outlasted the ack timeout of %u cycles", env.opt.ack_timeout);
  report.info("[%8llu] window closed %llu cycles after bring-up, within the ack timeout", (unsigned long long)env.cycle,
              (unsigned long long)(window_end - traffic_start));
  env.model->settle(env.cycle);

  // Above the span the window must hold visits of the walk to buckets of running timers
  if (long_timeout && !env.opt.layout_sizes) {
    size_t met = timers_met(env);
    report.info("the walk reached the buckets of %zu running timers inside the window, before they were due", met);
    if (met < kMetMinimum)
      report.fail(env.cycle, "the walk reached only %zu running timers inside the window, fewer than %zu, so the run "
                  "does not measure a long ack timeout", met, kMetMinimum);
  }
  for (uint32_t h = 0; h < 64; h++) readback_order(env, h);
  readback_slots(env, traded_slots(env));
  check_ring(env);
  check_stats(env);
}

}  // namespace

void throughput_scenarios(std::vector<ScenarioEntry>& list) { list.push_back({"throughput", scenario_throughput}); }

}  // namespace pl
