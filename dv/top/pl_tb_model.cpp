// Transaction-level reference model

#include "pl_tb_model.h"

#include <algorithm>

namespace pl {

namespace {

constexpr uint64_t kOrderRsvdMask = 0xFFFF0000FF00E0F0ULL;
constexpr uint64_t kCancelRsvdMask = 0xFFFF0000FFFFF0F0ULL;
constexpr uint64_t kHeartbeatRsvdMask = 0xFFFFFFFFFFFFFFF0ULL;
constexpr uint64_t kTokenRsvdMask = 0xFFFF000000000000ULL;
constexpr uint64_t kOneToken = 65536;

// Cycles from a cause to the lane seeing the closed scope, and to egress blocking starts
constexpr uint64_t kLaneKillDelay = 3;
constexpr uint64_t kEgressKillDelay = 4;
// Cycles from a scope change to the event ring record time
constexpr uint64_t kRingDelay = 2;
// Cycles from the walk's lane decision that writes a gate cancel to its start from an empty egress FIFO. A gate
// cancel that waited behind other messages was written earlier, which the model does not see.
constexpr uint64_t kGateWriteToStart = 4;
// Cycles from a strategy heartbeat's accepted beat to the heartbeat cycle h of its watchdog. The
// specification does not give this cycle, and the block's port watchdog expiries place it here.
constexpr uint64_t kStrategyHeartbeatDelay = 2;

// Cycles from a ring word read's RAM access to its rvalid, at most
constexpr uint64_t kRingReadLead = 4;

// Cycles from the ACK_TIMEOUT write that stops the wheel to the decision of the last report it can send, one
// selected in the cycle before bvalid rises
constexpr uint64_t kStopGrace = 7;

// Unwind of a message killed on egress: earliest lane decision after the message's last beat, offer after the
// marking, the cycles it may wait behind records, reports and queued unwinds, and select to decision
constexpr uint64_t kUnwindPassLatency = 8;
constexpr uint64_t kUnwindOffer = 3;
constexpr uint64_t kUnwindWait = 16;
// A cancel's KILLED reject stamped this long after its last beat is taken to come from egress, after a lane pass.
// Both kinds of KILLED reject are out 4 cycles after their stamp, so only the delay tells them apart.
constexpr uint64_t kQueuedKill = 256;
constexpr uint64_t kLaneDecision = 6;

// A free-list word's RAM address is the block's own, so a MEMORY_ERROR record of the free list is matched without
// its index
bool ring_detail_matches(uint32_t got, const Trip& want) {
  if (want.kind == 1 && want.cause == CAUSE_MEMORY_ERROR && ((want.detail >> 17) & 3) == MEM_FREE)
    return (got & ~0x1FFFu) == (want.detail & ~0x1FFFu);
  return got == want.detail;
}

int beats_of(int type) {
  switch (type) {
    case MSG_NEW:
    case MSG_REPLACE: return 4;
    case MSG_CANCEL:
    case MSG_GATE_CANCEL: return 2;
    case MSG_HEARTBEAT: return 1;
    default: return 0;
  }
}

}  // namespace

Model::Model(const Options& options) : opt(options) {
  slots.resize(kSlots);
  symbols.resize(kSymbols);
  orders.resize(kHandles);
  ladders.resize(2 * kSymbols);
  tracked_handles.resize(2 * kSymbols);
  ladder_states.resize(2 * kSymbols);
  dc_latency = options.dc_latency >= 0 ? options.dc_latency : 0;
  for (int lane = 0; lane < kLanes; lane++) {
    Wheel& wheel = wheels[lane];
    wheel.lane = lane;
    wheel.on_select = [this](uint32_t handle, bool cancel, uint64_t start, uint64_t low, uint64_t high) {
      wheel_placed(handle, cancel, start, low, high);
    };
    wheel.walk_running = [this] { return std::any_of(walk_set.begin(), walk_set.end(), [](bool b) { return b; }); };
    wheel.ring_blind = [this](uint64_t at) {
      uint64_t from = 0, to = 0;
      return blind_overlap(at, at, &from, &to);
    };
  }
  reset(0);
}

// Reset and time

void Model::reset(uint64_t cycle) {
  settle(cycle);

  // A new order cut by the reset may have taken a handle unseen
  for (const auto& s : sent)
    if (s.accepted && !s.framer_reject && !s.responded && !s.before_reset && s.intent.type == MSG_NEW)
      skips[lane_of(s.intent.slot)].killed_new++;
  settle_skips(cycle);

  // Messages cut by the reset are never decided
  hidden_passes.clear();
  unwind_ghosts.clear();
  egress_killed_cancels.clear();
  hidden_cancels.clear();

  // Timers die with the reset, so nothing waits for their reports
  timers.clear();
  handle_timers.clear();
  timers_by_due.clear();
  unfinished.clear();
  waiting.clear();
  for (auto& wheel : wheels) wheel.reset();
  ring_horizon = cycle;
  blind.clear();
  ambiguous_open = 0;
  ambiguous_confirmed = 0;
  account_last_pass.fill(0);
  for (auto& s : sent)
    if (s.accepted && s.expects_response && !s.responded) s.expects_response = false;
  for (auto& s : sent) {
    if (!s.accepted) s.expects_response = false;
    s.before_reset = true;
  }
  events.clear();
  awaiting_egress.clear();
  processed_until = cycle;
  for (int p = 0; p < kPorts; p++) {
    expected_seq[p] = 0;
    last_lane_reject[p] = 0;
    framer_pending[p].clear();
    lane_pending[p].clear();
    port_bucket[p] = Bucket();
    for (int lane = 0; lane < kLanes; lane++) port_held[p][lane] = 0;
    ports[p] = PortCfg();
  }
  for (int a = 0; a < kAccounts; a++) {
    accounts[a] = AccountCfg();
    account_bucket[a] = Bucket();
    account_open_buy[a] = account_open_sell[a] = 0;
  }
  session_mode.fill(MODE_INHIBITED);
  scopes.fill(SCOPE_ARMED);
  walked.fill(false);
  wd_pending.fill(0);
  for (auto& w : watchdogs) w = Watchdog();
  kill_action.fill(0);
  std::fill(slots.begin(), slots.end(), SlotState());
  std::fill(symbols.begin(), symbols.end(), SymbolState());
  std::fill(orders.begin(), orders.end(), Order());
  allocated = 0;
  allocated_high = 0;
  for (int lane = 0; lane < kLanes; lane++) allocated_lane[lane] = 0, fresh[lane] = 0, skips[lane] = CounterSkips();
  recent_frees.clear();
  handle_uncertain = false;
  px_seq_known = false;
  nonce = 0;
  keys[0] = keys[1] = Key();
  nonce_changed_cycle = UINT64_MAX;
  nonce_cycles.clear();
  loose_trips.clear();
  loose_cycles.clear();
  reset_window = 0;
  echo_timeouts.assign(1, {0, 0});
  ack_timeout = 0;
  walk_timeout = 0;
  walk_set.fill(false);
  walk_join.fill(0);
  walk_last_join = 0;
  walk_join_timeout = 0;
  for (int s = 0; s < kSessions; s++) {
    inflight[s].clear();
    echo_hold_until[s] = 0;
    echo_flush_pending[s] = false;
    echo_last_cycle[s] = 0;
  }
  epoch_written = false;
  epoch = 0;
  stats = Stats();
  walks.clear();
  inhibit_log.clear();
  closed.clear();
  egress_log.clear();
  cause_clear_at.fill(0);
  last_trip_cycle = UINT64_MAX;
  last_trip_register = UINT64_MAX;
  last_reset_done = UINT64_MAX;
  symbol_changed.assign(kSymbols, 0);
  prices_cleared_at = 0;
  expected_ring.clear();
  ring_reads.clear();

  // Every ladder is empty and no account participates
  smp_history.assign(1, SmpValue{cycle, 0});
  for (auto& l : ladders) l.clear();
  for (auto& t : tracked_handles) t.clear();
  for (auto& h : ladder_states) h.clear();
  smp_killed.clear();
  smp_doubts.clear();

  // Memory protection registers, counters and planted words
  mem.reset(cycle, opt.layout_sizes);
  mem_alloc_cycle.clear();
  mem_pending_trips = 0;
  mem_init_done = 0;
}

void Model::release(uint64_t cycle) {
  release_cycle = cycle;
  processed_until = cycle;
  for (auto& wheel : wheels) wheel.release(cycle);

  // Scrub cycle counters start when initialization is done, N + 3 cycles after release
  uint64_t sweep = opt.layout_sizes ? 256 : kSlots / 2;
  mem_init_done = cycle + sweep + 3;
  mem.init_done(mem_init_done);
}

void Model::push_event(uint64_t cycle, int kind, Event e, int priority) {
  e.kind = kind;
  e.cycle = cycle;
  if (cycle < processed_until) {
    report.fail(cycle, "model: %s event for cycle %llu arrived after the model passed cycle %llu",
                kind == EV_DECISION ? "decision" : "state", (unsigned long long)cycle,
                (unsigned long long)processed_until);
  }
  events.emplace(std::make_tuple(cycle, kind, priority, event_serial++), e);
}

void Model::advance(uint64_t now) {
  if (now > lag) run_events(now - lag);
}

void Model::settle(uint64_t now) {
  syncing = true;
  run_events(now + 1);
  syncing = false;
}

// A cycle with a timer due is processed only once every missed-deadline report up to it has been read from the
// event ring
bool Model::ring_needed(uint64_t now) const { return !unfinished.empty() && unfinished.begin()->first <= now; }

void Model::run_events(uint64_t until) {
  if (until == 0) return;
  while (true) {
    bool more = !events.empty() && std::get<0>(events.begin()->first) < until;
    uint64_t next = more ? std::get<0>(events.begin()->first) : until - 1;
    if (next > ring_horizon && ring_needed(next)) {
      if (!syncing || !ring_sync) return;
      uint64_t before = ring_horizon;
      syncing = false;
      ring_sync(next);
      syncing = true;
      if (ring_horizon <= before) return;
      continue;
    }
    wheel_advance(next + 1);
    if (!more) {
      check_windows(next);
      return;
    }
    if (next > 0) check_windows(next - 1);
    Event e = events.begin()->second;
    events.erase(events.begin());
    if (e.cycle > processed_until) processed_until = e.cycle;
    if (!lane_event(e)) {
      process(e);
      continue;
    }

    // Gather the cycle's other lane decisions
    std::vector<Event> group{e};
    for (auto it = events.begin(); it != events.end() && std::get<0>(it->first) == e.cycle;) {
      if (lane_event(it->second)) {
        group.push_back(it->second);
        it = events.erase(it);
      } else {
        ++it;
      }
    }
    run_lane_group(group, e.cycle);
  }
}

// Drop-copy records that enter the lane, strategy decisions and missed-deadline reports
bool Model::lane_event(const Event& e) const {
  if (e.kind == EV_DECISION) return true;
  if (e.kind == EV_DEADLINE) return e.id < 0;
  if (e.kind != EV_DROPCOPY || e.beats.size() != 4) return false;
  int type = e.beats[0] & 0xF;
  return type >= DC_ACK && type < DC_HEARTBEAT;
}

// Lane of a decision, or -1 for a KILLED reject, which egress may have stamped
int Model::event_lane(const Event& e) const {
  if (e.kind == EV_DROPCOPY) return lane_of(token_handle(e.beats[1]));
  if (e.kind == EV_DEADLINE) return lane_of(e.addr & 0x3FFF);
  const Sent& s = sent[e.id];
  if (s.rsp.kind == RSP_REJECT && s.rsp.reason == RSN_KILLED && s.killed_source != 0) return -1;
  if (s.intent.type == MSG_CANCEL) return lane_of(token_handle(s.intent.token));
  return lane_of(s.intent.slot);
}

std::string Model::event_text(const Event& e) const {
  char text[160];
  if (e.kind == EV_DROPCOPY)
    std::snprintf(text, sizeof text, "drop-copy record type %d on handle %u", int(e.beats[0] & 0xF),
                  token_handle(e.beats[1]));
  else if (e.kind == EV_DEADLINE)
    std::snprintf(text, sizeof text, "missed-deadline report of the %s of handle %u",
                  (e.addr >> 20) & 1 ? "cancel" : "request", e.addr & 0x3FFF);
  else
    std::snprintf(text, sizeof text, "port %d %s seq %u", sent[e.id].port, type_name(sent[e.id].intent.type),
                  sent[e.id].intent.seq);
  return text;
}

void Model::run_lane_group(std::vector<Event> group, uint64_t cycle) {
  // Place KILLED rejects
  for (const auto& e : group) {
    if (e.kind != EV_DECISION) continue;
    Sent& s = sent[e.id];
    if (s.rsp.kind == RSP_REJECT && s.rsp.reason == RSN_KILLED && s.killed_source == -2) {
      s.killed_source = killed_source(s, cycle);
      report.debug("[%8llu] model: KILLED reject of port %d seq %u out in cycle %llu, from %s",
                   (unsigned long long)cycle, s.port, s.intent.seq, (unsigned long long)s.rsp_start,
                   s.killed_source == 0 ? "the lane" : s.killed_source == 1 ? "egress" : "the lane or egress");
    }
  }

  // Count the decisions of each lane. KILLED rejects that egress may have stamped are left out
  int per_lane[kLanes] = {};
  for (const auto& e : group) {
    int lane = event_lane(e);
    if (lane < 0) continue;
    per_lane[lane]++;
    lane_decisions[lane]++;
  }

  // Place open KILLED rejects by lane capacity. A lane decides one operation a cycle, so at most one of them
  // can be its lane's decision, and none beside a stamped decision or a record of the lane. Reports are left
  // out, because a report placed from the responses may move.
  bool taken[kLanes] = {};
  for (const auto& e : group)
    if (e.kind != EV_DEADLINE && event_lane(e) >= 0) taken[event_lane(e)] = true;
  for (const auto& e : group) {
    if (e.kind != EV_DECISION) continue;
    Sent& s = sent[e.id];
    if (s.killed_source != -1) continue;
    int lane = s.intent.type == MSG_CANCEL ? lane_of(token_handle(s.intent.token)) : lane_of(s.intent.slot);
    if (taken[lane]) s.killed_source = 2;
    taken[lane] = true;
  }
  for (int lane = 0; lane < kLanes; lane++)
    if (per_lane[lane] > 1) {
      report.fail(cycle, "lane %d decided %d operations in one cycle (Check lane)", lane, per_lane[lane]);
      for (const auto& e : group)
        if (event_lane(e) == lane) report.info("  %s", event_text(e).c_str());
    }
  if (per_lane[0] && per_lane[1]) {
    paired_decisions++;
    stats.paired++;
    const Event* first = nullptr;
    const Event* second = nullptr;
    for (const auto& e : group) {
      if (event_lane(e) == 0 && !first) first = &e;
      if (event_lane(e) == 1 && !second) second = &e;
    }
    check_pairing(*first, *second, cycle);
  } else if (walk_open()) {
    // A record or report alone may have a walk read beside it
    for (const auto& e : group)
      if (e.kind != EV_DECISION && event_lane(e) >= 0) walks.back().beside++;
  }

  // Lane 0 goes first, then lane 1, then the KILLED rejects
  auto rank = [&](const Event& e) { int lane = event_lane(e); return lane < 0 ? kLanes : lane; };
  std::stable_sort(group.begin(), group.end(), [&](const Event& a, const Event& b) { return rank(a) < rank(b); });
  if (group.size() == 1) {
    process(group[0]);
    return;
  }

  // A report placed from the responses moves between timers, so cycles in a blind span of the ring watch are
  // not replayed
  if (!blind.empty()) {
    pair_skipped++;
    for (const auto& e : group) process(e);
    return;
  }

  // Replay the other order quietly, then go on from lane 0 first
  PairSnapshot snap = pair_save(group, cycle);
  replaying = true;
  report.quiet = true;
  for (auto it = group.rbegin(); it != group.rend(); ++it) process(*it);
  auto reversed = pair_digest(group, snap);
  report.quiet = false;
  replaying = false;
  pair_restore(snap);
  for (const auto& e : group) process(e);
  auto forward = pair_digest(group, snap);
  pair_replays++;
  if (forward == reversed) return;

  std::string ops;
  for (const auto& e : group) ops += (ops.empty() ? "" : " and ") + event_text(e);
  report.fail(cycle, "the decisions of one cycle give different results in the two orders: %s (Check lane)",
              ops.c_str());
  int shown = 0;
  for (size_t i = 0; i < forward.size() && i < reversed.size() && shown < 6; i++)
    if (forward[i] != reversed[i]) {
      report.info("  %s: %llu in lane order, %llu the other way round", forward[i].first.c_str(),
                  (unsigned long long)forward[i].second, (unsigned long long)reversed[i].second);
      shown++;
    }
}

// Two operations the ports show decided in one cycle, against the pairing rule
void Model::check_pairing(const Event& first, const Event& second, uint64_t cycle) {
  auto kind = [&](const Event& e) {
    if (e.kind == EV_DROPCOPY) return 'D';
    if (e.kind == EV_DEADLINE) return 'M';
    return sent[e.id].intent.type == MSG_CANCEL ? 'C' : 'N';
  };
  char a = kind(first), b = kind(second);
  std::string why;
  if (a == 'M' || b == 'M') return;
  if (a == 'D' || b == 'D') {
    if (a == 'D' && b == 'D') why = "two drop-copy records";
    else if ((a == 'D' ? b : a) != 'C') why = "a drop-copy record beside a new order or replace";
  } else {
    const Sent& x = sent[first.id];
    const Sent& y = sent[second.id];
    bool orders = a == 'N' && b == 'N';
    bool ladders = orders && smp_participates(x.intent.account, select_of(cycle)) &&
                   smp_participates(y.intent.account, select_of(cycle));
    if (x.port == y.port) why = "the same port";
    else if (x.intent.session == y.intent.session) why = "the same session";
    else if (orders && x.intent.account == y.intent.account) why = "the same account";
    else if (ladders && (x.intent.symbol & 3) == (y.intent.symbol & 3)) why = "the same ladder bank";
  }
  if (why.empty()) return;
  report.fail(cycle, "%s in lane 0 and %s in lane 1 were decided in one cycle with %s, which the pairing rule "
              "forbids (Pairing)", event_text(first).c_str(), event_text(second).c_str(), why.c_str());
}

Model::PairSnapshot Model::pair_save(const std::vector<Event>& group, uint64_t cycle) const {
  PairSnapshot snap;
  snap.cycle = cycle;
  snap.mem = mem;
  snap.mem_alloc_cycle = mem_alloc_cycle;
  snap.mem_pending_trips = mem_pending_trips;

  // Collect the handles, slots and ladders the decisions can touch
  auto add_handle = [&](uint32_t h) {
    h &= kHandles - 1;
    if (std::find(snap.handles.begin(), snap.handles.end(), h) == snap.handles.end()) snap.handles.push_back(h);
  };
  auto add_slot = [&](int slot) {
    if (std::find(snap.slot_list.begin(), snap.slot_list.end(), slot) == snap.slot_list.end())
      snap.slot_list.push_back(slot);
  };
  auto add_symbol = [&](int symbol) {
    for (int side = 0; side < 2; side++) {
      int key = 2 * (symbol & (kSymbols - 1)) + side;
      if (std::find(snap.ladder_keys.begin(), snap.ladder_keys.end(), key) == snap.ladder_keys.end())
        snap.ladder_keys.push_back(key);
    }
  };
  for (const auto& e : group) {
    if (e.kind == EV_DROPCOPY) add_handle(token_handle(e.beats[1]));
    else if (e.kind == EV_DEADLINE) add_handle(e.addr & 0x3FFF);
    else {
      const Sent& s = sent[e.id];
      snap.sent.push_back({e.id, s});
      if (s.intent.type != MSG_NEW) add_handle(token_handle(s.intent.token));
      else if (s.rsp.kind == RSP_ACK) add_handle(token_handle(s.rsp.token));
      if (s.intent.type != MSG_CANCEL) {
        add_slot(s.intent.slot & (kSlots - 1));
        add_symbol(s.intent.symbol);
      }
    }
  }
  for (uint32_t h : snap.handles) {
    add_slot(orders[h].slot);
    add_symbol(orders[h].symbol);
  }

  for (uint32_t h : snap.handles) {
    snap.orders.push_back(orders[h]);
    auto it = handle_timers.find(h);
    if (it == handle_timers.end()) continue;
    for (size_t index : it->second) {
      snap.timers.push_back({index, timers[index]});
      bool in = false;
      auto range = unfinished.equal_range(timers[index].due);
      for (auto u = range.first; u != range.second; ++u) in |= u->second == index;
      snap.unfinished.push_back({index, in});
    }
  }
  for (int slot : snap.slot_list) snap.slots.push_back(slots[slot]);
  // Keep the ladders, whether each touched handle tracks a price there, and how many ladder states this cycle
  // already left
  for (int key : snap.ladder_keys) {
    snap.ladders.push_back(ladders[key]);
    std::vector<std::pair<uint32_t, bool>> members;
    for (uint32_t h : snap.handles) members.push_back({h, tracked_handles[key].count(h) != 0});
    snap.tracked.push_back(members);
    size_t tail = 0;
    for (auto it = ladder_states[key].rbegin(); it != ladder_states[key].rend() && it->cycle == cycle; ++it) tail++;
    snap.ladder_tail.push_back(tail);
  }
  snap.waiting = waiting;
  std::copy(std::begin(account_open_buy), std::end(account_open_buy), snap.account_open_buy);
  std::copy(std::begin(account_open_sell), std::end(account_open_sell), snap.account_open_sell);
  std::copy(std::begin(port_bucket), std::end(port_bucket), snap.port_bucket);
  std::copy(std::begin(account_bucket), std::end(account_bucket), snap.account_bucket);
  for (int p = 0; p < kPorts; p++)
    for (int lane = 0; lane < kLanes; lane++) snap.port_held[p][lane] = port_held[p][lane];
  snap.allocated = allocated;
  for (int lane = 0; lane < kLanes; lane++) {
    snap.allocated_lane[lane] = allocated_lane[lane];
    snap.fresh[lane] = fresh[lane];
  }
  snap.allocated_high = allocated_high;
  snap.recent_frees = recent_frees;
  for (int lane = 0; lane < kLanes; lane++) snap.skips[lane] = skips[lane];
  snap.handle_uncertain = handle_uncertain;
  snap.scopes = scopes;
  snap.cause_clear_at = cause_clear_at;
  snap.last_trip_scope_cycle = last_trip_scope_cycle;
  snap.walked = walked;
  snap.walk_set = walk_set;
  snap.walk_join = walk_join;
  snap.walk_last_join = walk_last_join;
  snap.walk_join_timeout = walk_join_timeout;
  snap.nonce = nonce;
  snap.nonce_changed_cycle = nonce_changed_cycle;
  snap.nonce_cycles = nonce_cycles;
  snap.keys[0] = keys[0];
  snap.keys[1] = keys[1];
  snap.last_trip_cycle = last_trip_cycle;
  snap.last_trip_register = last_trip_register;
  snap.closed_size = closed.size();
  snap.predicted_size = predicted_trips.size();

  // Ring records of one cycle are inserted among the last few
  snap.ring_size = expected_ring.size();
  size_t tail = std::min<size_t>(expected_ring.size(), 64);
  snap.ring_tail.assign(expected_ring.end() - tail, expected_ring.end());
  snap.account_last_pass = account_last_pass;
  snap.stats = stats;
  snap.walks = walks;
  snap.smp = smp;
  snap.hidden_passes = hidden_passes;
  snap.unwind_ghosts = unwind_ghosts;
  snap.hidden_cancels = hidden_cancels;
  snap.smp_doubts = smp_doubts;
  snap.smp_killed = smp_killed;
  uint64_t counters[12] = {decisions,         mismatches,        dropcopy_applied,   handles_freed,
                           handles_allocated, killed_at_egress,  deadline_reports,   deadline_latest,
                           wheel_exact,       deadline_inferred, deadline_ambiguous, unwind_pending};
  std::copy(std::begin(counters), std::end(counters), snap.counters);
  snap.errors = report.errors;
  snap.kinds = report.kinds;
  return snap;
}

void Model::pair_restore(const PairSnapshot& snap) {
  mem = snap.mem;
  mem_alloc_cycle = snap.mem_alloc_cycle;
  mem_pending_trips = snap.mem_pending_trips;
  for (size_t i = 0; i < snap.handles.size(); i++) orders[snap.handles[i]] = snap.orders[i];
  for (const auto& kv : snap.timers) timers[kv.first] = kv.second;
  for (const auto& kv : snap.unfinished) {
    const Timer& t = timers[kv.first];
    bool in = false;
    auto range = unfinished.equal_range(t.due);
    for (auto u = range.first; u != range.second; ++u) in |= u->second == kv.first;
    if (kv.second && !in) unfinished.emplace(t.due, kv.first);
  }
  waiting = snap.waiting;
  for (size_t i = 0; i < snap.slot_list.size(); i++) slots[snap.slot_list[i]] = snap.slots[i];
  for (size_t i = 0; i < snap.ladder_keys.size(); i++) {
    int key = snap.ladder_keys[i];
    ladders[key] = snap.ladders[i];
    for (const auto& member : snap.tracked[i]) {
      if (member.second) tracked_handles[key].insert(member.first);
      else tracked_handles[key].erase(member.first);
    }
    auto& states = ladder_states[key];
    size_t tail = 0;
    for (auto it = states.rbegin(); it != states.rend() && it->cycle == snap.cycle; ++it) tail++;
    for (; tail > snap.ladder_tail[i]; tail--) states.pop_back();
  }
  for (const auto& kv : snap.sent) sent[kv.first] = kv.second;
  std::copy(std::begin(snap.account_open_buy), std::end(snap.account_open_buy), account_open_buy);
  std::copy(std::begin(snap.account_open_sell), std::end(snap.account_open_sell), account_open_sell);
  std::copy(std::begin(snap.port_bucket), std::end(snap.port_bucket), port_bucket);
  std::copy(std::begin(snap.account_bucket), std::end(snap.account_bucket), account_bucket);
  for (int p = 0; p < kPorts; p++)
    for (int lane = 0; lane < kLanes; lane++) port_held[p][lane] = snap.port_held[p][lane];
  allocated = snap.allocated;
  for (int lane = 0; lane < kLanes; lane++) {
    allocated_lane[lane] = snap.allocated_lane[lane];
    fresh[lane] = snap.fresh[lane];
  }
  allocated_high = snap.allocated_high;
  recent_frees = snap.recent_frees;
  for (int lane = 0; lane < kLanes; lane++) skips[lane] = snap.skips[lane];
  handle_uncertain = snap.handle_uncertain;
  scopes = snap.scopes;
  cause_clear_at = snap.cause_clear_at;
  last_trip_scope_cycle = snap.last_trip_scope_cycle;
  walked = snap.walked;
  walk_set = snap.walk_set;
  walk_join = snap.walk_join;
  walk_last_join = snap.walk_last_join;
  walk_join_timeout = snap.walk_join_timeout;
  nonce = snap.nonce;
  nonce_changed_cycle = snap.nonce_changed_cycle;
  nonce_cycles = snap.nonce_cycles;
  keys[0] = snap.keys[0];
  keys[1] = snap.keys[1];
  last_trip_cycle = snap.last_trip_cycle;
  last_trip_register = snap.last_trip_register;
  closed.resize(snap.closed_size);
  predicted_trips.resize(snap.predicted_size);
  expected_ring.resize(snap.ring_size - snap.ring_tail.size());
  expected_ring.insert(expected_ring.end(), snap.ring_tail.begin(), snap.ring_tail.end());
  account_last_pass = snap.account_last_pass;
  stats = snap.stats;
  walks = snap.walks;
  smp = snap.smp;
  hidden_passes = snap.hidden_passes;
  unwind_ghosts = snap.unwind_ghosts;
  hidden_cancels = snap.hidden_cancels;
  smp_doubts = snap.smp_doubts;
  smp_killed = snap.smp_killed;
  uint64_t* counters[12] = {&decisions,         &mismatches,        &dropcopy_applied,   &handles_freed,
                            &handles_allocated, &killed_at_egress,  &deadline_reports,   &deadline_latest,
                            &wheel_exact,       &deadline_inferred, &deadline_ambiguous, &unwind_pending};
  for (int i = 0; i < 12; i++) *counters[i] = snap.counters[i];
  report.errors = snap.errors;
  report.kinds = snap.kinds;
}

// What the decisions of a cycle decide and leave behind, apart from the order of the event ring records
std::vector<std::pair<std::string, uint64_t>> Model::pair_digest(const std::vector<Event>& group,
                                                                 const PairSnapshot& snap) const {
  std::vector<std::pair<std::string, uint64_t>> d;
  auto add = [&](const std::string& name, uint64_t value) { d.push_back({name, value}); };
  for (const auto& e : group)
    if (e.kind == EV_DECISION)
      add("expected reason of " + event_text(e), uint64_t(int64_t(sent[e.id].expected_reason)));
  for (uint32_t h : snap.handles) {
    const Order& o = orders[h];
    std::string name = "handle " + std::to_string(h) + " ";
    add(name + "state", o.state);
    add(name + "request", o.request);
    add(name + "cancels", o.cancels);
    add(name + "request_expired", o.request_expired);
    add(name + "cancel_expired", o.cancel_expired);
    add(name + "cancel_gate", o.cancel_gate);
    add(name + "generation", o.generation);
    add(name + "price", o.price);
    add(name + "quantity", o.qty);
    add(name + "filled", o.filled);
    add(name + "new_price", o.new_price);
    add(name + "new_qty", o.new_qty);
    add(name + "price_tracked", o.price_tracked);
    add(name + "new_price_tracked", o.new_price_tracked);
  }
  for (int slot : snap.slot_list) {
    std::string name = "slot " + std::to_string(slot) + " ";
    add(name + "position", uint32_t(slots[slot].position));
    add(name + "open_buy", uint64_t(slots[slot].open_buy));
    add(name + "open_sell", uint64_t(slots[slot].open_sell));
  }
  for (int a = 0; a < kAccounts; a++) {
    add("account " + std::to_string(a) + " open buy notional", account_open_buy[a]);
    add("account " + std::to_string(a) + " open sell notional", account_open_sell[a]);
    add("account " + std::to_string(a) + " bucket", account_bucket[a].level);
  }
  for (int p = 0; p < kPorts; p++) {
    add("port " + std::to_string(p) + " bucket", port_bucket[p].level);
    for (int lane = 0; lane < kLanes; lane++)
      add("port " + std::to_string(p) + " handles in lane " + std::to_string(lane), uint64_t(port_held[p][lane]));
  }
  for (int lane = 0; lane < kLanes; lane++) {
    add("handles in use in lane " + std::to_string(lane), uint64_t(allocated_lane[lane]));
    add("never-used counter of lane " + std::to_string(lane), fresh[lane]);
  }
  for (int key : snap.ladder_keys)
    for (const auto& kv : ladders[key])
      add("symbol " + std::to_string(key / 2) + (key % 2 ? " sell" : " buy") + " level " + std::to_string(kv.first),
          kv.second);
  for (int scope = 0; scope < kScopes; scope++) add("scope " + scope_name(scope), uint64_t(scopes[scope]));
  add("nonce", nonce);
  std::vector<std::tuple<int, int, uint32_t>> trips;
  for (size_t i = snap.predicted_size; i < predicted_trips.size(); i++)
    trips.emplace_back(predicted_trips[i].scope, predicted_trips[i].cause, predicted_trips[i].detail);
  std::sort(trips.begin(), trips.end());
  for (const auto& t : trips)
    add("trip of " + scope_name(std::get<0>(t)) + " cause " + cause_name(std::get<1>(t)), std::get<2>(t));
  return d;
}

void Model::process(const Event& e) {
  switch (e.kind) {
    case EV_TRIP:
      apply_trip(e.port, e.addr, e.cycle, e.data[0], e.data[1]);
      break;
    case EV_GATE: apply_gate(e.beats[0], e.port, e.beats[1], e.cycle); break;
    case EV_DEADLINE:
      if (e.id >= 0) timer_due(e.id, e.cycle);
      else apply_report(e.addr, e.port, e.cycle);
      break;
    case EV_CONFIG: apply_config(e.port, e.addr, e.data[0], e.cycle); break;
    case EV_TABLE: {
      uint64_t decided = e.beats.empty() ? e.cycle : e.beats[0];
      if (e.port & 0x10) apply_repair(e.port & 3, e.addr, e.data, e.id, e.cycle, decided);
      else if (e.port == TABLE_ORDER) apply_release(e.addr, e.data, e.id, e.cycle, decided);
      else if (e.port == TABLE_SLOT) apply_slot_write(e.addr, e.data, e.id, e.cycle, decided);
      else apply_table(e.port, e.addr, e.data, e.cycle);
      break;
    }
    case EV_PRICE: apply_price(e.beats, e.cycle); break;
    case EV_DROPCOPY: dropcopy_unlinks(e.beats, e.cycle); break;
    case EV_DECISION: decide(sent[e.id], e.cycle); break;
    case EV_WALK_IDLE: walk_idle(e.cycle); break;
    case EV_LADDER_READ: apply_ladder_read(e); break;
    default: break;
  }
}

// Harness records and framing

int Model::register_msg(int port, const Msg& intent, const std::vector<uint64_t>& beats) {
  Sent s;
  s.id = int(sent.size());
  s.port = port;
  s.intent = intent;
  s.beats = beats;
  sent.push_back(s);
  return s.id;
}

void Model::on_ingress_first(int id, uint64_t cycle) { sent[id].first_cycle = cycle; }

void Model::on_ingress_last(int id, uint64_t cycle) {
  Sent& s = sent[id];
  s.accepted = true;
  s.last_cycle = cycle;
  stats.port[s.port][0]++;
  frame(s);
}

void Model::frame(Sent& s) {
  const std::vector<uint64_t>& b = s.beats;
  int type = b[0] & 0xF;
  int n = int(b.size());
  int reason = RSN_NONE;
  int token_beat = type == MSG_REPLACE ? 3 : type == MSG_CANCEL ? 1 : -1;
  s.framer_seq = type != MSG_HEARTBEAT ? uint16_t(b[0] >> 32) : 0;
  s.framer_token = (token_beat >= 0 && n > token_beat) ? (b[token_beat] & kTokenMask) : 0;

  if (type < MSG_NEW || type > MSG_HEARTBEAT) {
    reason = RSN_BAD_TYPE;
  } else if (n != beats_of(type)) {
    reason = RSN_BAD_LENGTH;
  } else if (type == MSG_HEARTBEAT) {
    if (b[0] & kHeartbeatRsvdMask) reason = RSN_BAD_RESERVED;
  } else {
    uint16_t seq = uint16_t(b[0] >> 32);
    uint16_t diff = uint16_t(seq - expected_seq[s.port]);
    if (diff >= 0x8000) {
      reason = RSN_SEQ_DUPLICATE;
    } else if (diff != 0) {
      reason = RSN_SEQ_GAP;
      expected_seq[s.port] = seq + 1;
    } else {
      expected_seq[s.port] = seq + 1;
    }
    if (!reason) {
      uint64_t mask = type == MSG_CANCEL ? kCancelRsvdMask : kOrderRsvdMask;
      bool rsvd = b[0] & mask;
      if (type == MSG_NEW && b[3]) rsvd = true;
      if (type == MSG_REPLACE && (b[3] & kTokenRsvdMask)) rsvd = true;
      if (type == MSG_CANCEL && (b[1] & kTokenRsvdMask)) rsvd = true;
      int session = (b[0] >> 8) & 0xF;
      if (rsvd) reason = RSN_BAD_RESERVED;
      else if (session > 3) reason = RSN_BAD_SESSION;
      else if (type != MSG_CANCEL) {
        int account = (b[0] >> 16) & 0xFF;
        int slot = (b[1] >> 32) & 0xFFFF;
        int symbol = (b[1] >> 48) & 0xFFFF;
        uint32_t qty = b[2] >> 32;
        if (account >= kAccounts) reason = RSN_BAD_ACCOUNT;
        else if (slot >= kSlots) reason = RSN_BAD_SLOT;
        else if (symbol >= kSymbols) reason = RSN_BAD_SYMBOL;
        else if (qty == 0) reason = RSN_ZERO_QTY;
      }
    }
  }

  if (type == MSG_HEARTBEAT && reason == RSN_NONE) {
    watchdog_heartbeat(s.port, s.last_cycle + kStrategyHeartbeatDelay);
    s.expects_response = false;
    return;
  }
  if (reason != RSN_NONE) {
    s.framer_reject = true;
    s.framer_reason = reason;
    framer_pending[s.port].push_back(s.id);
    return;
  }
  s.intent = unpack_msg(b);
  s.intent.token &= kTokenMask;
  uint16_t seq = s.intent.seq;
  if (lane_pending[s.port].count(seq))
    report.fail(s.last_cycle, "harness: port %d reused seq %u while it was outstanding", s.port, seq);
  lane_pending[s.port][seq] = s.id;
  awaiting_egress.emplace(std::make_pair(b[0], b[1]), s.id);
  // A replace whose slot lies in the other lane never reaches its handle's lane
  uint32_t handle = token_handle(s.intent.token);
  bool handle_lane = type == MSG_CANCEL || (type == MSG_REPLACE && lane_of(s.intent.slot) == lane_of(handle));
  if (handle_lane) wheel_of(handle).pass_entered(s.id, handle, s.last_cycle);
}

uint64_t Model::stamp_to_cycle(uint32_t stamp, uint64_t now) const {
  uint64_t tod_now = now + tod_offset;
  uint32_t back = uint32_t(tod_now) - stamp;
  return tod_now - back - tod_offset;
}

// Responses

void Model::on_response(int port, const std::vector<uint64_t>& beats, uint64_t start, uint64_t cycle) {
  responses++;
  Response r = unpack_response(beats);
  if (!r.well_formed) report.fail(cycle, "response %d: malformed response (%zu beats)", port, beats.size());
  if (r.kind != RSP_ACK && r.kind != RSP_REJECT) {
    report.fail(cycle, "response %d: kind %d", port, r.kind);
    return;
  }
  if (r.kind == RSP_ACK && r.reason != 0) report.fail(cycle, "response %d: ack with reason 0x%02x", port, r.reason);
  stats.port[port][r.kind == RSP_ACK ? 1 : 2]++;
  if (r.kind == RSP_REJECT && r.reason == RSN_KILLED) stats.port[port][3]++;
  if (r.kind == RSP_REJECT && r.reason == RSN_SELF_MATCH) stats.port[port][4]++;
  if (r.kind == RSP_REJECT && r.reason == RSN_SELF_MATCH_DEPTH) stats.port[port][5]++;

  // Framer rejects come in message order
  if (r.kind == RSP_REJECT && r.reason < RSN_KILLED) {
    if (framer_pending[port].empty()) {
      report.fail(cycle, "response %d: framer reject %s seq %u with no malformed message outstanding", port,
                  reason_name(r.reason), r.seq);
      return;
    }
    Sent& s = sent[framer_pending[port].front()];
    framer_pending[port].pop_front();
    s.responded = true;
    s.rsp = r;
    s.rsp_cycle = cycle;
    reject_count[port]++;
    reason_count[r.reason]++;
    reject_latency[port].push_back(start - s.first_cycle);
    // Framer stamps come at least one cycle after the last beat, later while the framer holds it
    uint32_t stamp = uint32_t(s.last_cycle + 1 + tod_offset);
    uint32_t stamp_late = uint32_t(start + tod_offset);
    bool stamp_ok = r.stamp - stamp <= stamp_late - stamp;
    int type = s.beats[0] & 0xF;
    if (r.reason != s.framer_reason || r.type != type || r.seq != s.framer_seq || r.token != s.framer_token ||
        !stamp_ok)
      report.fail(cycle,
                  "response %d: framer reject got reason %s type %d seq %u token 0x%llx stamp 0x%08x, expected "
                  "%s type %d seq %u token 0x%llx stamp 0x%08x (Framer checks)",
                  port, reason_name(r.reason), r.type, r.seq, (unsigned long long)r.token, r.stamp,
                  reason_name(s.framer_reason), type, s.framer_seq, (unsigned long long)s.framer_token, stamp);
    return;
  }

  auto it = lane_pending[port].find(r.seq);
  if (it == lane_pending[port].end()) {
    // A message the framer should have rejected
    for (auto f = framer_pending[port].begin(); f != framer_pending[port].end(); ++f) {
      Sent& s = sent[*f];
      if (s.framer_seq != r.seq) continue;
      s.responded = true;
      s.rsp = r;
      s.rsp_cycle = cycle;
      report.fail(cycle, "response %d: %s %s for seq %u, expected framer reject %s (Framer checks)", port,
                  r.kind == RSP_ACK ? "ack" : "reject", reason_name(r.reason), r.seq,
                  reason_name(s.framer_reason));
      framer_pending[port].erase(f);
      return;
    }
    report.fail(cycle, "response %d: %s %s for seq %u, which has no outstanding message", port,
                r.kind == RSP_ACK ? "ack" : "reject", reason_name(r.reason), r.seq);
    return;
  }
  Sent& s = sent[it->second];
  lane_pending[port].erase(it);
  s.responded = true;
  s.rsp = r;
  s.rsp_cycle = cycle;
  s.rsp_start = start;
  if (r.type != s.intent.type)
    report.fail(cycle, "response %d: seq %u answered as type %d, sent type %d", port, r.seq, r.type, s.intent.type);
  if (r.kind == RSP_ACK) {
    ack_count[port]++;
  } else {
    reject_count[port]++;
    reason_count[r.reason]++;
    port_reasons[port][r.reason]++;
    reject_latency[port].push_back(start - s.first_cycle);
  }
  uint64_t decision = stamp_to_cycle(r.stamp, cycle);
  if (decision < s.last_cycle || decision > cycle)
    report.fail(cycle, "response %d: seq %u stamp 0x%08x is outside the message's life", port, r.seq, r.stamp);
  s.decision_cycle = decision;

  // Tell the wheel model which lane slots the message took
  bool killed = r.kind == RSP_REJECT && r.reason == RSN_KILLED;
  uint32_t handle = token_handle(s.intent.token);
  bool names_handle = s.intent.type == MSG_CANCEL ||
                      (s.intent.type == MSG_REPLACE && lane_of(s.intent.slot) == lane_of(handle));
  if (names_handle) wheel_of(handle).pass_decided(s.id, killed, decision);
  if (killed && s.intent.type == MSG_NEW)
    wheels[lane_of(s.intent.slot)].unwind(decision, UINT32_MAX);
  else if (killed && names_handle)
    wheel_of(handle).unwind(decision, handle);
  else if (names_handle)
    wheel_of(handle).lane_op(select_of(decision), handle);
  if (r.kind == RSP_REJECT && r.reason != RSN_KILLED) {
    if (decision < last_lane_reject[port])
      report.fail(cycle, "response %d: lane reject of seq %u overtook a later lane reject (Response order)", port,
                  r.seq);
    last_lane_reject[port] = decision;
  }
  if (r.kind == RSP_REJECT && r.reason == RSN_KILLED && (s.intent.type == MSG_NEW || s.intent.type == MSG_REPLACE))
    smp_killed.push_back(s.id);
  if (killed && s.intent.type == MSG_CANCEL && decision > s.last_cycle + kQueuedKill) egress_killed_cancels.push_back(s.id);
  Event e;
  e.id = s.id;
  push_event(decision, EV_DECISION, e);
}

// Egress

void Model::on_egress(int session, const std::vector<uint64_t>& beats, uint64_t start, uint64_t cycle) {
  egress_messages++;
  stats.session[session][0]++;
  if ((beats[0] & 0xF) == MSG_GATE_CANCEL) stats.session[session][3]++;
  inflight[session].push_back({crc_of(beats), cycle});
  int type = beats[0] & 0xF;
  Msg m = unpack_msg(beats);
  if (int(beats.size()) != beats_of(type)) {
    report.fail(cycle, "egress %d: type %d message of %zu beats", session, type, beats.size());
    return;
  }
  if (m.session != session) report.fail(cycle, "egress %d: message names session %d", session, m.session);
  if (beats[beats.size() - 1] & kTokenRsvdMask)
    report.fail(cycle, "egress %d: token beat has reserved bits set", session);
  if (type != MSG_HEARTBEAT) {
    bool cancel = type == MSG_CANCEL || type == MSG_GATE_CANCEL;
    Wheel& wheel = wheel_of(token_handle(m.token));
    wheel.start(session, start, token_handle(m.token), cancel);
    if (wheel.timeout_at(start)) start_timer(m.token & kTokenMask, cancel, start);
  }
  EgressRecord rec;
  rec.session = session;
  rec.start = start;
  rec.end = cycle;
  rec.type = type;
  rec.token = m.token & kTokenMask;

  if (type == MSG_GATE_CANCEL) {
    if (m.seq != 0 || (beats[0] & kCancelRsvdMask))
      report.fail(cycle, "egress %d: gate cancel header 0x%016llx", session, (unsigned long long)beats[0]);
    gate_cancels.push_back(rec.token);
    Event e;
    e.beats = {rec.token, start};
    e.port = session;
    push_event(start - kGateWriteToStart, EV_GATE, e);
    rec.sent_id = -1;
    egress_log.push_back(rec);
    egress_ports[session].push_back(-1);
    return;
  }

  // Find the strategy message this is
  Sent* match = nullptr;
  auto range = awaiting_egress.equal_range(std::make_pair(beats[0], beats[1]));
  for (auto it = range.first; it != range.second; ++it) {
    Sent& s = sent[it->second];
    bool same = true;
    for (size_t i = 0; i + 1 < beats.size(); i++) same &= beats[i] == s.beats[i];
    if (type != MSG_NEW) same &= beats.back() == s.beats.back();
    if (same && !s.egressed) {
      match = &s;
      awaiting_egress.erase(it);
      break;
    }
  }
  if (!match) {
    report.fail(cycle, "egress %d: %s seq %u matches no outstanding strategy message", session, type_name(type),
                m.seq);
    return;
  }
  Sent& s = *match;
  s.egressed = true;
  s.egress_session = session;
  s.egress_start = start;
  if (type == MSG_NEW) {
    s.token = rec.token;
    if (beats[3] & kTokenRsvdMask) report.fail(cycle, "egress %d: new order token beat 0x%016llx", session,
                                               (unsigned long long)beats[3]);
    check_epoch(rec.token, cycle);
  }
  rec.sent_id = s.id;
  rec.port = s.port;
  s.egress_start = start;
  s.egress_end = cycle;
  egress_log.push_back(rec);
  egress_count[s.port]++;
  egress_ports[session].push_back(s.port);
  gate_latency[s.port].push_back(start - s.first_cycle);
}

void Model::check_epoch(uint64_t token, uint64_t cycle) {
  uint32_t epoch_seen = token_epoch(token);
  if (!epoch_written)
    report.fail(cycle, "token 0x%012llx issued before EPOCH was written (Order token)", (unsigned long long)token);
  else if (epoch_seen != epoch)
    report.fail(cycle, "token 0x%012llx has epoch 0x%06x, EPOCH holds 0x%06x (Order token)",
                (unsigned long long)token, epoch_seen, epoch);
}

// Echo comparator

void Model::watchdog_heartbeat(int index, uint64_t cycle) {
  Watchdog& w = watchdogs[index];
  // The count is 0 in the cycle after the heartbeat
  w.restart = cycle + 1;
  if (w.expired) wd_clear_time[index] = cycle;
  w.expired = false;
}

bool Model::cause_cleared(int scope, uint64_t cycle) const {
  if (cause_clear_at[scope] > cycle) return false;
  std::vector<int> sources;
  if (scope < kScopeAccountBase) sources = {scope};
  else if (scope >= kScopeSessionBase && scope < kScopeGlobal) sources = {19 + scope - kScopeSessionBase};
  else if (scope == kScopeGlobal) sources = {16, 17, 18, 23};
  uint32_t record = 0;
  if (scope == kScopeGlobal && mem.record_at(cycle, &record)) return false;
  for (int i : sources) {
    bool expired = wd_trip_time[i] && wd_trip_time[i] <= cycle;
    bool cleared = wd_clear_time[i] > wd_trip_time[i] && wd_clear_time[i] <= cycle;
    if (expired && !cleared) return false;
  }
  return true;
}

void Model::tick(uint64_t now) {
  for (auto& wheel : wheels) wheel.now = now;

  // Watchdogs
  for (int i = 0; i < kWatchdogs; i++) {
    Watchdog& w = watchdogs[i];
    if (i >= 19 && i <= 22 && inflight[i - 19].empty()) w.restart = now + 1;
    if (w.timeout == 0 || w.expired || now < w.restart + w.timeout) continue;
    w.expired = true;
    wd_trip_time[i] = w.restart + w.timeout;
    Event e;
    int cause = CAUSE_WDOG_PORT;
    e.port = scope_of_port(i);
    if (i == 16) e.port = kScopeGlobal, cause = CAUSE_WDOG_DESK;
    if (i == 17) e.port = kScopeGlobal, cause = CAUSE_WDOG_SAFETY;
    if (i == 18) e.port = kScopeGlobal, cause = CAUSE_WDOG_DROPCOPY;
    if (i >= 19 && i <= 22) e.port = scope_of_session(i - 19), cause = CAUSE_WDOG_ECHO;
    if (i == 23) e.port = kScopeGlobal, cause = CAUSE_WDOG_REFPRICE;
    e.addr = cause;
    e.data[0] = i;
    e.data[1] = 3;
    e.data[2] = i + 1;
    push_event(w.restart + w.timeout, EV_TRIP, e, 2 + i);
  }

  // Age the heads, then empty the FIFOs whose drain ends in this cycle
  for (int s = 0; s < kSessions; s++) {
    age_echoes(s, now);
    if (echo_flush_pending[s] && now >= echo_hold_until[s] + 2) {
      while (!inflight[s].empty() && inflight[s].front().second < now) inflight[s].pop_front();
      echo_flush_pending[s] = false;
    }
  }
  echo_aged_until = now;
}

uint32_t Model::echo_timeout_held(uint64_t cycle) const {
  uint32_t value = 0;
  for (const auto& v : echo_timeouts)
    if (v.first <= cycle) value = v.second;
  return value;
}

// Called once a cycle, after the pushes and the echo of that cycle. Ageing in cycle c uses the register as held
// in cycle c - 3 and pauses in a cycle in which an echo finishes. A head ages only once it was the head in the
// cycle before, which is from the second cycle after its push and from the second cycle after the echo that
// popped the entry ahead of it.
void Model::age_echoes(int s, uint64_t now) {
  if (echo_flush_pending[s] || inflight[s].empty() || echo_last_cycle[s] == now || now < 3) return;
  if (now < inflight[s].front().second + 2 || echo_last_cycle[s] + 1 == now) return;
  uint32_t timeout = echo_timeout_held(now - 3);
  if (timeout == 0 || now - inflight[s].front().second < timeout) return;
  echo_trip(s, CAUSE_ECHO_MISSING, now, inflight[s].front().first);
}

void Model::echo_trip(int s, int cause, uint64_t cycle, uint32_t detail) {
  Event e;
  e.port = scope_of_session(s);
  e.addr = cause;
  e.data[0] = detail;
  push_event(cycle, EV_TRIP, e, 30 + s);
  stats.session[s][2]++;
  // The comparator waits one timeout, then empties its FIFO
  echo_hold_until[s] = cycle + echo_timeout_held(cycle);
  echo_flush_pending[s] = true;
}

void Model::on_echo(int session, const std::vector<uint64_t>& beats, uint64_t cycle) {
  echoes++;
  int s = session;
  watchdog_heartbeat(19 + s, cycle);
  echo_last_cycle[s] = cycle;
  if (echo_flush_pending[s]) return;
  uint32_t crc = crc_of(beats);
  auto& fifo = inflight[s];
  if (fifo.empty()) {
    echo_trip(s, CAUSE_ECHO_EXTRA, cycle, crc);
  } else if (fifo[0].first == crc) {
    fifo.pop_front();
    echoes_matched[s]++;
    stats.session[s][1]++;
  } else if (fifo.size() > 1 && fifo[1].first == crc) {
    uint32_t head = fifo[0].first;
    fifo.pop_front();
    fifo.pop_front();
    echo_trip(s, CAUSE_ECHO_MISSING, cycle, head);
  } else {
    echo_trip(s, CAUSE_ECHO_MISMATCH, cycle, crc);
  }
}

// Drop copy and prices

void Model::on_dropcopy(const std::vector<uint64_t>& beats, const std::vector<uint64_t>& accepted,
                        uint64_t cycle) {
  watchdog_heartbeat(18, cycle);
  int type = beats[0] & 0xF;

  // Hold the record's handle in the wheel model from the cycle after beat 1
  bool enters = beats.size() == 4 && type >= 1 && type < DC_HEARTBEAT;
  uint64_t token = accepted.size() > 1 ? accepted[1] : cycle;
  uint32_t handle = beats.size() > 1 ? token_handle(beats[1]) : 0;
  if (enters) wheel_of(handle).dropcopy(token, cycle + 3, handle);
  else if (beats.size() > 1 && accepted.size() == beats.size())
    wheel_of(handle).dropcopy_hold(token + 1, accepted[std::min<size_t>(beats.size(), 4) - 1], handle);
  if (beats.size() != 4 || type == 0 || type > DC_HEARTBEAT) stats.dc_discarded++;
  else if (type == DC_HEARTBEAT) stats.dc_heartbeats++;
  Event e;
  e.beats = beats;
  push_event(cycle + dc_latency, EV_DROPCOPY, e);
}

void Model::on_price(const std::vector<uint64_t>& beats, uint64_t cycle) {
  int type = beats[0] & 0xF;
  if (beats.size() == 2 && (type == 1 || type == 2)) watchdog_heartbeat(23, cycle);
  Event e;
  e.beats = beats;
  push_event(cycle + 1, EV_PRICE, e);
}

void Model::apply_price(const std::vector<uint64_t>& beats, uint64_t cycle) {
  if (beats.size() != 2) return;
  int type = beats[0] & 0xF;
  if (type == 2) stats.px_heartbeats++;
  if (type != 1) return;
  stats.px_applied++;
  uint32_t seq = beats[0] >> 32;
  int symbol = (beats[0] >> 16) & 0xFFF;
  if (px_seq_known && seq != px_expected) {
    stats.px_gaps++;
    for (auto& sym : symbols) sym.valid = false;
    prices_cleared_at = cycle;
  }
  px_seq_known = true;
  px_expected = seq + 1;
  symbols[symbol].price = uint32_t(beats[1]);
  symbols[symbol].valid = true;
  symbol_changed[symbol] = cycle;
}

// Register writes

bool Model::expected_write_resp(int port, uint32_t addr, uint32_t data, int* resp) const {
  addr &= 0xFFFC;
  bool desk = port == DESK;
  auto rw = [&] { *resp = desk ? 0 : 2; return true; };
  if (addr == reg::ID || addr == reg::VERSION || addr == reg::STATUS || addr == reg::NONCE ||
      addr == reg::ERROR_ADDR) {
    *resp = 2;
    return true;
  }
  if (addr == reg::HEARTBEAT) { *resp = 0; return true; }
  if (addr == reg::RESET_KEY) { *resp = (data >> 24) > 52 ? 2 : 0; return true; }
  if (addr == reg::TRIP) { *resp = (data & 0xFF) > 52 ? 2 : 0; return true; }
  if (addr == reg::ARM) { *resp = (!desk || (data & 0xFF) > 52) ? 2 : 0; return true; }
  if (addr >= reg::RESET_WINDOW && addr <= reg::WALK_TIMEOUT) return rw();

  // EPOCH takes one desk write after each reset, and a session goes live or cancel-only only after it
  if (addr == reg::EPOCH) {
    *resp = desk && !epoch_written ? 0 : 2;
    return true;
  }
  if (addr >= reg::SESSION_MODE && addr < reg::SESSION_MODE + 16) {
    *resp = desk && (epoch_written || (data & 3) >= MODE_INHIBITED) ? 0 : 2;
    return true;
  }
  if (addr == reg::RING_LOST) {
    *resp = 2;
    return true;
  }
  if (addr == reg::KILL_ACTION || addr == reg::KILL_ACTION + 4 || addr == reg::SMP_ACCOUNTS) return rw();
  if (addr >= reg::SCOPE_STATE && addr < reg::SCOPE_STATE + 16) { *resp = 2; return true; }
  if (addr >= reg::PORT_BASE && addr < reg::PORT_BASE + kPorts * reg::PORT_STRIDE) {
    if ((addr & 0x1F) <= 0x14) return rw();
    return false;
  }
  if (addr >= reg::WATCHDOG_BASE && addr < reg::WATCHDOG_BASE + 4 * kWatchdogs) return rw();
  if (addr >= reg::ACCOUNT_BASE && addr < reg::ACCOUNT_BASE + kAccounts * reg::ACCOUNT_STRIDE) {
    uint32_t off = addr & 0x3F;
    if (off <= 0x24) return rw();
    if (off <= 0x34) { *resp = 2; return true; }
    return false;
  }
  if (addr >= reg::TENANT_BASE && addr < reg::TENANT_BASE + 8 * reg::TENANT_STRIDE) { *resp = 2; return true; }

  // Memory protection registers, and the holes between them, which are outside the map
  if (addr == reg::SCRUB_INTERVAL || addr == reg::INJECT_INDEX || addr == reg::INJECT_BITS) return rw();
  if (addr == reg::MEM_ERROR_CLEAR) { *resp = desk ? 0 : 2; return true; }
  if (addr == reg::MEM_ERROR) { *resp = 2; return true; }
  if (addr >= reg::MEM_COUNT && addr < reg::SCRUB_PASSES) {
    if ((addr & 0x1F) < 0x18) return rw();
    *resp = 2;
    return true;
  }
  if (addr == reg::SCRUB_PASSES || addr == reg::SCRUB_PASSES + 4) { *resp = 2; return true; }
  if ((addr > reg::INJECT_BITS && addr < reg::MEM_COUNT) || addr == reg::SCRUB_PASSES + 8) {
    *resp = 2;
    return true;
  }
  return false;
}

void Model::on_reg_write(int port, uint32_t addr, uint32_t data, int resp, uint64_t cycle, uint8_t strb,
                         uint64_t bvalid_cycle) {
  int expected = 2;
  bool known = expected_write_resp(port, addr, data, &expected);
  if (strb != 0xF) known = true, expected = 2;
  if (known && expected != resp)
    report.fail(cycle, "%s write of 0x%08x to 0x%04x answered %s, expected %s (Access rules)",
                port == DESK ? "desk" : "safety", data, addr, resp ? "SLVERR" : "OKAY", expected ? "SLVERR" : "OKAY");
  if (resp != 0) return;
  addr &= 0xFFFC;
  if (addr >= reg::WATCHDOG_BASE && addr < reg::WATCHDOG_BASE + 4 * kWatchdogs) {
    int i = (addr - reg::WATCHDOG_BASE) / 4;
    watchdogs[i].timeout = data;
    watchdogs[i].restart = cycle + 2;
    if (watchdogs[i].expired || data == 0) wd_clear_time[i] = cycle;
    watchdogs[i].expired = false;
  }
  if (addr == reg::HEARTBEAT) watchdog_heartbeat(port == DESK ? 16 : 17, cycle + 1);
  if (addr == reg::ACK_TIMEOUT && port == DESK) {
    ack_timeout = data;
    for (auto& wheel : wheels) wheel.set_timeout(cycle + 2, data);
  }
  if (addr == reg::TABLE_INDEX) table_index[port] = data;
  if (addr == reg::TABLE_CMD && (data & (1u << 8))) {
    int table = data & 3;

    // A table command takes one slot of the lane of its index, symbol and ladder commands lane 0. A write from
    // the safety port never reaches the lane
    bool indexed = table == TABLE_SLOT || table == TABLE_ORDER;
    if (port == DESK || !(data & (1u << 4))) stats.lane_ops[indexed ? lane_of(table_index[port]) : 0]++;
    for (auto& wheel : wheels)
      wheel.table_command(cycle, table == TABLE_SLOT && (data & (1u << 4)),
                        table == TABLE_ORDER ? int(table_index[port]) : -1);
  }
  if (addr == reg::EPOCH && port == DESK && !epoch_written) {
    epoch_written = true;
    epoch = data & 0xFFFFFF;
  }
  // Ageing takes a new timeout from 3 cycles after bvalid, which the model may already have passed
  if (addr == reg::ECHO_TIMEOUT && port == DESK) {
    uint64_t from = bvalid_cycle ? bvalid_cycle : cycle + 2;
    bool in_flight = false;
    for (int s = 0; s < kSessions; s++) in_flight |= !inflight[s].empty();
    if (from + 3 <= echo_aged_until && in_flight && data != echo_timeout_held(echo_aged_until - 3))
      report.fail(cycle, "model: ECHO_TIMEOUT write for ageing from cycle %llu arrived after the model aged cycle %llu",
                  (unsigned long long)(from + 3), (unsigned long long)echo_aged_until);
    while (echo_timeouts.size() > 1 && echo_timeouts.back().first >= from) echo_timeouts.pop_back();
    echo_timeouts.push_back({from, data});
  }

  // Decisions from the cycle bvalid rises see the new participation
  if (addr == reg::SMP_ACCOUNTS && port == DESK) {
    uint64_t from = cycle + 2;
    if (bvalid_cycle && bvalid_cycle != from)
      report.fail(bvalid_cycle, "SMP_ACCOUNTS write accepted in cycle %llu raised bvalid in cycle %llu, expected %llu "
                  "(Access rules)", (unsigned long long)cycle, (unsigned long long)bvalid_cycle,
                  (unsigned long long)from);
    if (bvalid_cycle) from = bvalid_cycle;
    if (from < processed_until)
      report.fail(cycle, "model: SMP_ACCOUNTS write for cycle %llu arrived after the model passed cycle %llu",
                  (unsigned long long)from, (unsigned long long)processed_until);
    while (smp_history.size() > 1 && smp_history.back().from >= from) smp_history.pop_back();
    smp_history.push_back(SmpValue{from, data});
    smp.participation_writes++;
    report.debug("[%8llu] model: SMP_ACCOUNTS 0x%08x from cycle %llu", (unsigned long long)cycle, data,
                 (unsigned long long)from);
  }
  Event e;
  e.port = port;
  e.addr = addr;
  e.data[0] = data;
  if (addr == reg::TRIP) {
    Trip t;
    t.cycle = cycle;
    t.scope = data & 0xFF;
    t.cause = port == DESK ? CAUSE_MANUAL_DESK : CAUSE_MANUAL_SAFETY;
    manual_trips.push_back(t);
    e.port = t.scope;
    e.addr = t.cause;
    e.data[0] = 0;
    push_event(cycle, EV_TRIP, e, port);
    return;
  }
  push_event(cycle, EV_CONFIG, e);
}

void Model::on_reg_read(int port, uint32_t addr, uint32_t data, int resp, uint64_t cycle) {
  if ((addr & 0xFFF0) == reg::RING_BASE + 0x10) ring_reads.push_back(cycle);
  if ((addr & 0xFFFC) == reg::STATUS && !resp) {
    // Desk reads are ordered with the desk's own EPOCH write
    if (port == DESK && bool(data & reg::STATUS_EPOCH_SET) != epoch_written)
      report.fail(cycle, "STATUS[4] reads %d, but EPOCH was %swritten since reset (Common registers)",
                  bool(data & reg::STATUS_EPOCH_SET), epoch_written ? "" : "not ");
    // An idle walk seen at the read tells the model that the walked set has been cleared
    if (!(data & reg::STATUS_WALK_ACTIVE)) {
      Event e;
      push_event(std::max(cycle - 3, processed_until), EV_WALK_IDLE, e);
    }
  }
  if (addr == reg::ID && (data != reg::BLOCK_ID || resp))
    report.fail(cycle, "%s read of ID gave 0x%08x resp %d", port == DESK ? "desk" : "safety", data, resp);
  if (addr == reg::VERSION && (data != reg::BLOCK_VERSION || resp))
    report.fail(cycle, "%s read of VERSION gave 0x%08x, expected 0x%08x (Common registers)",
                port == DESK ? "desk" : "safety", data, reg::BLOCK_VERSION);

  // The register may change while the read is on its way
  if ((addr & 0xFFFC) == reg::SMP_ACCOUNTS && !resp) {
    bool seen = false;
    for (size_t i = 0; i < smp_history.size(); i++) {
      uint64_t until = i + 1 < smp_history.size() ? smp_history[i + 1].from : UINT64_MAX;
      bool recent = until == UINT64_MAX || until + 8 >= cycle;
      if (smp_history[i].mask == data && recent && smp_history[i].from <= cycle + 1) seen = true;
    }
    if (!seen)
      report.fail(cycle, "%s read of SMP_ACCOUNTS gave 0x%08x, the model has 0x%08x (Common registers)",
                  port == DESK ? "desk" : "safety", data, smp_history.back().mask);
  }
}

// A pass in cycle T leaves min(level + rate, cap) - 65536 at the start of T + 1
void Model::take_token(Bucket& b, uint32_t rate, uint32_t depth, uint64_t cycle) {
  refill(b, rate, depth, cycle);
  uint64_t cap = uint64_t(depth) << 16;
  uint64_t level = std::min(b.level + rate, cap);
  b.level = level >= kOneToken ? level - kOneToken : 0;
  b.updated = cycle + 1;
}

void Model::refill(Bucket& b, uint32_t rate, uint32_t depth, uint64_t cycle) const {
  // A full bucket is exact again after an unknown debit
  if (cycle <= b.updated) return;
  uint64_t cap = uint64_t(depth) << 16;
  uint64_t gain = uint64_t(rate) * (cycle - b.updated);
  b.level = std::min(b.level + gain, cap);
  b.updated = cycle;
  if (b.level == cap) b.uncertain = false;
}

void Model::apply_config(int port, uint32_t addr, uint32_t data, uint64_t cycle) {
  if (addr >= reg::SESSION_MODE && addr < reg::SESSION_MODE + 16) {
    int mode = data & 3;
    session_mode[(addr - reg::SESSION_MODE) / 4] = mode == 3 ? MODE_INHIBITED : mode;
  } else if (addr == reg::KILL_ACTION) {
    for (int i = 0; i < 32; i++) kill_action[i] = (data >> i) & 1;
  } else if (addr == reg::KILL_ACTION + 4) {
    for (int i = 0; i < 21; i++) kill_action[32 + i] = (data >> i) & 1;
  } else if (addr == reg::RESET_WINDOW) {
    reset_window = data;
  } else if (addr == reg::ACK_TIMEOUT && port == DESK) {
    if (data == 0) stop_timers(cycle);
  } else if (addr == reg::WALK_TIMEOUT) {
    walk_timeout = data;
  } else if (addr >= reg::PORT_BASE && addr < reg::PORT_BASE + kPorts * reg::PORT_STRIDE) {
    int p = (addr - reg::PORT_BASE) / reg::PORT_STRIDE;
    PortCfg& c = ports[p];
    refill(port_bucket[p], c.rate, c.depth, cycle + 1);
    switch (addr & 0x1F) {
      case 0x00: c.weight = data & 0xF; break;
      case 0x04: c.rate = data & 0x1FFFF; break;
      case 0x08: c.depth = data & 0xFFFF; break;
      case 0x0C: c.cancel_rate = data & 0x1FFFF; break;
      case 0x10: c.cancel_depth = data & 0xFFFF; break;
      case 0x14: c.quota = data & 0x7FFF; break;
    }
    port_bucket[p].level = std::min(port_bucket[p].level, uint64_t(c.depth) << 16);
  } else if (addr >= reg::ACCOUNT_BASE && addr < reg::ACCOUNT_BASE + kAccounts * reg::ACCOUNT_STRIDE) {
    int a = (addr - reg::ACCOUNT_BASE) / reg::ACCOUNT_STRIDE;
    AccountCfg& c = accounts[a];
    refill(account_bucket[a], c.rate, c.depth, cycle + 1);
    auto set_lo = [&](uint64_t& v) { v = (v & 0xFFFFFFFF00000000ULL) | data; };
    auto set_hi = [&](uint64_t& v) { v = (v & 0xFFFFFFFFULL) | (uint64_t(data) << 32); };
    switch (addr & 0x3F) {
      case 0x00: set_lo(c.buy_limit); break;
      case 0x04: set_hi(c.buy_limit); break;
      case 0x08: set_lo(c.sell_limit); break;
      case 0x0C: set_hi(c.sell_limit); break;
      case 0x10: set_lo(c.max_notional); break;
      case 0x14: set_hi(c.max_notional); break;
      case 0x18: c.max_qty = data; break;
      case 0x1C: c.rate = data & 0x1FFFF; break;
      case 0x20: c.depth = data & 0xFFFF; break;
      case 0x24: c.tenant = data & 7; break;
    }
    account_bucket[a].level = std::min(account_bucket[a].level, uint64_t(c.depth) << 16);
  } else if (addr == reg::ARM) {
    int scope = data & 0xFF;
    if (scope < kScopes && scopes[scope] == SCOPE_CANCEL_ONLY && last_trip_scope_cycle[scope] != cycle) {
      scopes[scope] = SCOPE_ARMED;
      closed_set(scope, SCOPE_ARMED, cycle);
      ring_expect(scope, 0, 3, 0, cycle);
    }
  } else if (addr == reg::RESET_KEY) {
    apply_key(port, data >> 24, data & 0xFFFFFF, cycle);
  } else if (addr >= reg::SCRUB_INTERVAL && addr < reg::SCRUB_PASSES + 8 && port == DESK) {
    mem_config(addr, data, cycle);
  }
}

// Kill controller

// Steps once per cycle in which the kill controller registers any trip or reset
void Model::nonce_step(uint64_t register_cycle) {
  // Lane trips register a cycle ahead of the others, so a cycle can be reached twice out of order
  if (nonce_cycles.count(register_cycle)) return;
  while (!nonce_cycles.empty() && *nonce_cycles.begin() + 64 < register_cycle) nonce_cycles.erase(nonce_cycles.begin());
  nonce_cycles.insert(register_cycle);
  loose_cycles.insert(register_cycle);
  nonce_changed_cycle = register_cycle;
  nonce = (nonce + 1) & 0xFFFFFF;
  keys[0].valid = keys[1].valid = false;
}

void Model::apply_key(int port, int scope, uint32_t key_nonce, uint64_t cycle) {
  // Keys expire with the window in force when they were written
  for (auto& k : keys)
    if (k.valid && cycle > k.expires) k.valid = false;
  if (key_nonce != nonce) {
    keys[port].valid = false;
    return;
  }
  keys[port] = {true, scope, cycle, cycle + reset_window};
  Key& other = keys[1 - port];
  if (!other.valid) return;
  bool same = other.scope == scope && cycle <= other.expires;
  keys[0].valid = keys[1].valid = false;
  if (!same) {
    keys[port] = {true, scope, cycle, cycle + reset_window};
    return;
  }
  walk_timeout_check(cycle);
  if (scopes[scope] != SCOPE_TRIPPED || !cause_cleared(scope, cycle) || last_trip_register == cycle + 2 ||
      walk_set[scope]) {
    report.debug("[%8llu] model: two-key reset of %s refused%s", (unsigned long long)cycle, scope_name(scope).c_str(),
                 walk_set[scope] ? " during the walk" : "");
    return;
  }
  scopes[scope] = SCOPE_CANCEL_ONLY;
  closed_set(scope, SCOPE_CANCEL_ONLY, cycle + kLaneKillDelay);
  last_reset_done = cycle;
  last_reset_scope = scope;
  nonce_step(cycle + 2);
  ring_expect(scope, 0, 2, key_nonce, cycle);
  resets_done++;
}

void Model::apply_trip(int scope, int cause, uint64_t cycle, uint32_t detail, int slack, bool placed) {
  // A trip in the same cycle as a completed reset wins
  // Lane causes reach the kill controller one cycle ahead of the others
  bool lane = lane_cause(cause);
  uint64_t register_cycle = cycle + (lane ? 1 : 2);
  last_trip_cycle = cycle;
  last_trip_register = register_cycle;
  last_trip_scope_cycle[scope] = cycle;
  scopes[scope] = SCOPE_TRIPPED;
  closed_set(scope, SCOPE_TRIPPED, cycle, slack);
  closed.back().placed = placed;

  // A report placed in a span steps the nonce on its own, but it may share its cycle with another trip
  if (placed && slack > 0) {
    nonce = (nonce + 1) & 0xFFFFFF;
    keys[0].valid = keys[1].valid = false;
    uint64_t span = uint64_t(slack - 1);
    loose_trips.push_back({register_cycle > span ? register_cycle - span : 0, register_cycle + span});
  } else {
    nonce_step(register_cycle);
  }
  uint64_t clear = cycle;
  if (cause >= CAUSE_ECHO_MISMATCH && cause <= CAUSE_ECHO_EXTRA) clear = cycle + echo_timeout_held(cycle) + 3;
  if (clear > cause_clear_at[scope]) cause_clear_at[scope] = clear;
  Trip t;
  t.cycle = cycle;
  t.scope = scope;
  t.cause = cause;
  t.detail = detail;
  predicted_trips.push_back(t);
  ring_expect(scope, cause, 1, detail, cycle, slack, placed);
  if (kill_action[scope]) {
    walk_begin(cycle, std::any_of(walk_set.begin(), walk_set.end(), [](bool b) { return b; }));
    walked[scope] = true;
    walk_set[scope] = true;
    walk_join[scope] = cycle;
    walk_last_join = cycle;
    walk_join_timeout = walk_timeout;
  }
  report.debug("[%8llu] model: trip %s cause %s", (unsigned long long)cycle, scope_name(scope).c_str(),
               cause_name(cause));
}

void Model::ring_expect(int scope, int cause, int kind, uint32_t detail, uint64_t cycle, int slack, bool placed) {
  Trip t;
  t.placed = placed;
  t.slack = slack;
  t.cycle = cycle;
  t.scope = scope;
  t.cause = cause;
  t.detail = detail;
  t.kind = kind;
  if (kind != 1) {
    expected_ring.push_back(t);
    return;
  }

  // Order trips by the cycle the kill controller registers them, then desk, safety, watchdogs, echo, lane 0 and
  // lane 1. The handle in the detail of a lane cause gives its lane
  int rank = 31 + lane_of(detail);
  if (cause == CAUSE_MANUAL_DESK) rank = 0;
  else if (cause == CAUSE_MANUAL_SAFETY) rank = 1;
  else if (cause >= CAUSE_WDOG_PORT && cause <= CAUSE_WDOG_REFPRICE) rank = 2 + int(detail);
  else if (cause >= CAUSE_ECHO_MISMATCH && cause <= CAUSE_ECHO_EXTRA) rank = 26 + scope - kScopeSessionBase;
  else if (cause == CAUSE_MEMORY_ERROR) rank = 30;
  uint64_t register_cycle = cycle + (rank >= 31 ? 1 : 2);
  t.order = register_cycle * 64 + rank;
  size_t at = expected_ring.size();
  while (at > 0 && expected_ring[at - 1].kind == 1 && expected_ring[at - 1].order > t.order) at--;
  expected_ring.insert(expected_ring.begin() + at, t);
}

// Records the ring queue must lose, replaying its rule over the cycles the kill controller registers them.
// Whether a cycle's first record can be written in the cycle it arrives is left open, so both are replayed. With
// reads, each ring word read takes the RAM from the writer for one cycle a few cycles before its rvalid, and the
// high bound is the largest over those placements
void Model::ring_loss_bounds(uint64_t* low, uint64_t* high, uint64_t* cycles, bool with_reads) const {
  std::map<uint64_t, uint64_t> groups;
  for (const auto& t : expected_ring) groups[t.kind == 1 ? t.order / 64 : t.cycle + 2]++;
  auto replay = [&](bool same_cycle, const std::set<uint64_t>& taken, uint64_t* lost_cycles) {
    std::deque<uint64_t> queue;
    uint64_t now = 0, lost = 0;
    auto write = [&] {
      if (queue.empty() || taken.count(now)) return;
      if (--queue.front() == 0) queue.pop_front();
    };
    for (const auto& g : groups) {
      // Write one record a cycle up to the cycle before the arrival
      while (now < g.first && !queue.empty()) {
        write();
        now++;
      }
      now = g.first;
      bool leaving = !queue.empty() && queue.front() == 1 && !taken.count(now);
      if (!same_cycle) write();
      if (queue.size() >= 8 && !leaving) {
        lost += g.second;
        (*lost_cycles)++;
      } else {
        queue.push_back(g.second);
      }
      if (same_cycle) write();
      now++;
    }
    return lost;
  };

  uint64_t lost[2] = {};
  uint64_t lost_cycles[2] = {};
  const std::set<uint64_t> none;
  for (int same_cycle = 0; same_cycle < 2; same_cycle++) lost[same_cycle] = replay(same_cycle, none, &lost_cycles[same_cycle]);
  *low = std::min(lost[0], lost[1]);
  *high = std::max(lost[0], lost[1]);
  *cycles = groups.size();
  if (with_reads) {
    for (uint64_t lead = 1; lead <= kRingReadLead; lead++) {
      std::set<uint64_t> taken;
      for (uint64_t at : ring_reads)
        if (at >= lead) taken.insert(at - lead);
      for (int same_cycle = 0; same_cycle < 2; same_cycle++) {
        uint64_t ignored = 0;
        *high = std::max(*high, replay(same_cycle, taken, &ignored));
      }
    }
  }
  report.info("  ring queue replay: %zu cycles with records, %llu or %llu of them lost whole%s",
              groups.size(), (unsigned long long)lost_cycles[0], (unsigned long long)lost_cycles[1],
              with_reads ? ", up to " + std::to_string(*high) + " records with the ring reads" : "");
}

// The walk has been seen idle, so every scope that joined it well before is out of the walked set
void Model::walk_idle(uint64_t cycle) {
  for (int scope = 0; scope < kScopes; scope++)
    if (walk_set[scope] && walk_join[scope] + 16 <= cycle) walk_set[scope] = false;
  walk_close(cycle);
}

// A non-zero walk timeout, as it was when the last cancel-on-kill trip joined, ends the walk that many
// cycles later
void Model::walk_timeout_check(uint64_t cycle) {
  if (walk_join_timeout && cycle > walk_last_join + walk_join_timeout + 16) walk_set.fill(false);
  walk_close(cycle);
}

// Opens a walk on a cancel-on-kill trip, or joins the running one. A join whose trip comes no later than 6
// cycles after the first still finds the walk before its first read, so the single pass begins at handle 0.
void Model::walk_begin(uint64_t cycle, bool running) {
  if (!running || !walk_open()) {
    WalkEpisode w;
    w.start = cycle;
    for (int lane = 0; lane < kLanes; lane++) w.fresh[lane] = fresh[lane];
    w.timeout = walk_timeout != 0;
    walks.push_back(w);
    return;
  }
  WalkEpisode& w = walks.back();
  if (cycle > w.start + 6) w.late_join = true;
  if (walk_timeout) w.timeout = true;
}

void Model::note_never_used(int lane, bool zero, uint64_t cycle) {
  stats.probe[lane] = zero ? 1 : 2;
  report.info("[%8llu] never-used counter of lane %d %s %u", (unsigned long long)cycle, lane,
              zero ? "reads as the model's" : "lies above the model's", fresh[lane]);
}

void Model::walk_close(uint64_t cycle) {
  if (walk_open() && std::none_of(walk_set.begin(), walk_set.end(), [](bool b) { return b; }))
    walks.back().end = cycle;
}

// Reads of one walk in each lane, or the reason the ports leave them open. Without a late join or a timeout,
// every pass covers 2 x max(U0, U1) handles, half in each lane, and pass_reads gives that half once the
// counters are known. Without an order left for want of credit the walk makes one pass.
std::string Model::walk_reads(const WalkEpisode& w, uint64_t now, uint32_t* per_lane, uint32_t* pass_reads) const {
  *pass_reads = 0;
  if (w.late_join) return "a scope joined after the walk may have read";
  if (w.timeout) return "a walk timeout may have cut the walk";
  if (w.range_moved) return "a never-used counter rose during the walk";
  uint32_t range = std::max(w.fresh[0], w.fresh[1]);

  // The probes confirm the counters at the trip when nothing was found taken unseen since, or the counters now
  // when no handle was taken from them after the walk's first read
  bool probed = stats.probe[0] == 1 && stats.probe[1] == 1;
  bool pinned = probed && stats.skip_found < w.start;
  bool settled = probed && stats.last_counter_take < w.start + 6 &&
                 (!stats.unseen_new || stats.last_unseen_new < w.start + 8);
  if (stats.unseen_new && stats.last_unseen_new <= std::min(w.end, now) && !pinned && !settled)
    return "a new order killed on egress may have taken a never-used handle";
  if (!pinned && settled) range = std::max(fresh[0], fresh[1]);
  uint64_t end = std::min(w.end, now);
  if (!range) return "no handle was ever allocated";
  *pass_reads = range;

  // Hold intervals of each session's credits over the walk
  std::vector<std::pair<uint64_t, int>> edges[kSessions];
  auto hold = [&](int session, uint64_t from, uint64_t to) {
    if (session < 0 || session >= kSessions || to < w.start || from > end) return;
    edges[session].push_back({std::max(from, w.start), 1});
    edges[session].push_back({std::min(to, end) + 1, -1});
  };
  for (const Sent& s : sent) {
    if (!s.accepted || s.framer_reject || s.intent.type == MSG_HEARTBEAT || s.before_reset) continue;
    uint64_t to = end;
    if (s.egressed) to = s.egress_end;
    else if (s.responded && !(s.rsp.kind == RSP_REJECT && s.rsp.reason == RSN_KILLED)) to = s.rsp_cycle;
    hold(s.intent.session, s.first_cycle, to);
  }
  // The first pass reads handle h no earlier than 8 + h cycles after the trip and writes its gate cancel 6
  // cycles after that
  for (const EgressRecord& rec : egress_log)
    if (rec.type == MSG_GATE_CANCEL) hold(rec.session, w.start + 14 + token_handle(rec.token), rec.end);
  for (int session = 0; session < kSessions; session++) {
    std::sort(edges[session].begin(), edges[session].end());
    int held = 0;
    for (const auto& edge : edges[session]) {
      held += edge.second;
      if (held >= kSessionCredits) return "session " + std::to_string(session) + " may have run out of credit";
    }
  }
  for (int lane = 0; lane < kLanes; lane++) per_lane[lane] += range;
  return "";
}

void Model::closed_set(int scope, int state, uint64_t cause_cycle, int slack) {
  ClosedInterval c;
  c.slack = slack;
  c.scope = scope;
  c.state = state;
  c.cause = cause_cycle;
  closed.push_back(c);
}

// State of a scope as the lane sees it at a decision, from the log of changes
int Model::scope_state_at(int scope, uint64_t cycle, bool* uncertain) const {
  int state = SCOPE_ARMED;
  for (const auto& c : closed) {
    if (c.scope != scope) continue;
    if (c.state == SCOPE_TRIPPED) {
      uint64_t from = c.cause + kLaneKillDelay;
      if (from <= cycle) state = SCOPE_TRIPPED;
      if (uncertain && from + 1 + c.slack >= cycle && from <= cycle + 1 + c.slack) *uncertain = true;
    } else {
      if (c.cause <= cycle) state = c.state;
      if (uncertain && c.cause + 4 >= cycle && c.cause <= cycle + 4) *uncertain = true;
    }
  }
  return state;
}

// Whether a scope of the message surely closed it to a lane decision in the given cycle
bool Model::closed_to(const Sent& s, uint64_t cycle) const {
  const Msg& m = s.intent;
  bool order = m.type == MSG_NEW || m.type == MSG_REPLACE;
  std::vector<int> msg_scopes{scope_of_port(s.port), scope_of_session(m.session), kScopeGlobal};
  const Order& entry = orders[token_handle(m.token)];
  if (order) msg_scopes.push_back(scope_of_account(m.account));
  else if (entry.allocated && entry.state != ORDER_FREE && entry.token == m.token)
    msg_scopes.push_back(scope_of_account(entry.account));
  for (int scope : msg_scopes) {
    bool uncertain = false;
    int state = scope_state_at(scope, cycle, &uncertain);
    if (!uncertain && (state == SCOPE_TRIPPED || (order && state == SCOPE_CANCEL_ONLY))) return true;
  }
  return false;
}

// Places a KILLED reject stamped in cycle t. A lane reject is written in t + 2 and is out from t + 4, so a first
// beat before that came from egress. Egress stamps a dead write at the write, 2 cycles after a pass, or the marking
// cycle of a queued message, so a scope that was already closed in t - 2 leaves only the lane.
int Model::killed_source(const Sent& s, uint64_t stamp) const {
  if (s.rsp_start && s.rsp_start < stamp + 4) return 1;
  if (stamp >= 2 && closed_to(s, stamp - 2)) return 0;
  return -1;
}

// Lane decisions

int Model::predict(const Sent& s, uint64_t cycle, bool* uncertain_kill, bool* uncertain_rate, bool* uncertain_px) {
  const Msg& m = s.intent;
  bool order = m.type == MSG_NEW || m.type == MSG_REPLACE;
  const Order* entry = nullptr;
  bool current = false;
  uint32_t h = token_handle(m.token);
  if (m.type != MSG_NEW) {
    const Order& o = orders[h];
    current = epoch_written && token_epoch(m.token) == epoch && o.allocated && o.state != ORDER_FREE &&
              o.generation == token_generation(m.token);
    if (current) entry = &o;
  }

  // An uncorrectable entry leaves a cancel the scopes of an unknown token
  bool entry_bad = false;
  bool memory_error = mem_message_rejects(s, cycle, &entry_bad);
  if (entry_bad) entry = nullptr;

  // KILLED
  std::vector<int> msg_scopes{scope_of_port(s.port), scope_of_session(m.session), kScopeGlobal};
  if (order) msg_scopes.push_back(scope_of_account(m.account));
  else if (entry) msg_scopes.push_back(scope_of_account(entry->account));
  for (int sc : msg_scopes) {
    int st = scope_state_at(sc, cycle, uncertain_kill);
    if (st == SCOPE_TRIPPED || (order && st == SCOPE_CANCEL_ONLY)) return RSN_KILLED;
  }

  int mode = session_mode[m.session];
  if (mode == MODE_INHIBITED || (order && mode == MODE_CANCEL_ONLY)) return RSN_SESSION_MODE;
  if (memory_error) return RSN_MEMORY_ERROR;

  if (order) {
    const SlotState& slot = slots[m.slot];
    const SymbolState& sym = symbols[m.symbol];
    const AccountCfg& acct = accounts[m.account];
    if (cycle < symbol_changed[m.symbol] + 16 || cycle < prices_cleared_at + 16) *uncertain_px = true;
    if (slot.account != m.account || slot.symbol != m.symbol) return RSN_SLOT_OWNER;
    if (sym.restricted) return RSN_RESTRICTED;
    if (!sym.valid) return RSN_NO_PRICE;
    uint64_t band = (uint64_t(sym.price) * sym.band) >> 16;
    if (uint64_t(m.price) > uint64_t(sym.price) + band || uint64_t(m.price) + band < uint64_t(sym.price))
      return RSN_COLLAR;
    if (m.qty > acct.max_qty) return RSN_MAX_QTY;
    if (uint64_t(m.price) * m.qty > acct.max_notional) return RSN_MAX_NOTIONAL;
  }

  // A replace whose token names a handle of the other lane cannot reach its order
  if (m.type == MSG_REPLACE && lane_of(m.slot) != lane_of(h)) return RSN_ORDER_MISMATCH;

  if (m.type != MSG_NEW) {
    if (!entry) return RSN_UNKNOWN_ORDER;
    if (entry->port != s.port) return RSN_NOT_OWNER;
    if (entry->session != m.session) return RSN_ORDER_MISMATCH;
    if (m.type == MSG_REPLACE && (entry->account != m.account || entry->slot != m.slot ||
                                  entry->symbol != m.symbol || entry->side != m.side))
      return RSN_ORDER_MISMATCH;
    if (entry->state == ORDER_FINISHED) return RSN_ORDER_STATE;
    if (m.type == MSG_CANCEL && entry->cancel_blocked()) return RSN_ORDER_STATE;
    if (m.type == MSG_REPLACE && (entry->request != REQ_NONE || entry->cancels)) return RSN_ORDER_STATE;
    if (m.type == MSG_REPLACE && m.qty <= entry->filled) return RSN_BELOW_FILLED;
  }
  if (m.type == MSG_CANCEL) return RSN_NONE;

  // Exposure
  Order after;
  int64_t before_qty = 0;
  uint64_t before_notional = 0;
  if (m.type == MSG_NEW) {
    after.state = ORDER_LIVE;
    after.price = m.price;
    after.qty = m.qty;
    after.side = m.side;
  } else {
    after = *entry;
    before_qty = entry->held_qty;
    before_notional = entry->held_notional;
    after.request = REQ_REPLACE;
    after.new_price = m.price;
    after.new_qty = m.qty;
  }
  compute_held(after);
  int64_t dq = after.held_qty - before_qty;
  int64_t dn = int64_t(after.held_notional) - int64_t(before_notional);
  const SlotState& slot = slots[m.slot];
  if (dq > 0) {
    int64_t long_cap = std::min<int64_t>(slot.long_limit, 0x7FFFFFFFLL);
    int64_t short_cap = std::min<int64_t>(slot.short_limit, 0x80000000LL);
    if (m.side == 0 && int64_t(slot.position) + slot.open_buy + dq > long_cap) return RSN_SLOT_LIMIT;
    if (m.side == 1 && slot.open_sell + dq - int64_t(slot.position) > short_cap) return RSN_SLOT_LIMIT;
  }
  if (dn > 0) {
    uint64_t open = m.side == 0 ? account_open_buy[m.account] : account_open_sell[m.account];
    uint64_t limit = m.side == 0 ? accounts[m.account].buy_limit : accounts[m.account].sell_limit;
    if (open + uint64_t(dn) > limit || open + uint64_t(dn) < open) return RSN_ACCOUNT_LIMIT;
  }

  // Rate buckets, with a cycle of slack either way on the refill
  const PortCfg& pc = ports[s.port];
  const AccountCfg& ac = accounts[m.account];
  auto has_token = [&](const Bucket& b, uint32_t rate, uint32_t depth, bool* edge) {
    Bucket lo = b, hi = b;
    refill(lo, rate, depth, cycle > 1 ? cycle - 1 : 0);
    refill(hi, rate, depth, cycle + 1);
    if ((lo.level >= kOneToken) != (hi.level >= kOneToken) || b.uncertain) *edge = true;
    Bucket now = b;
    refill(now, rate, depth, cycle);
    return now.level >= kOneToken;
  };
  if (!has_token(port_bucket[s.port], pc.rate, pc.depth, uncertain_rate)) return RSN_PORT_RATE;
  if (!has_token(account_bucket[m.account], ac.rate, ac.depth, uncertain_rate)) return RSN_ACCOUNT_RATE;
  // Quota and free handles count in the lane of the slot
  if (m.type == MSG_NEW) {
    int lane = lane_of(m.slot);
    if (port_held[s.port][lane] + still_held(s.port, lane, cycle) >= int(pc.quota)) return RSN_QUOTA;
    if (allocated_lane[lane] + still_held(-1, lane, cycle) + int(mem.lost[lane]) >= kLaneHandles)
      return RSN_TABLE_FULL;
  }

  // The free-list word is known only once every other check has passed
  int smp_reason = smp_predict(s, cycle).exact;
  if (smp_reason != RSN_NONE || m.type != MSG_NEW) return smp_reason;
  return mem_free_pop(lane_of(m.slot), cycle) == MEM_UNCORRECTABLE ? RSN_MEMORY_ERROR : RSN_NONE;
}

// Indices a lane's counter skipped need as many new orders of that lane killed on egress
void Model::settle_skips(uint64_t cycle) {
  for (int lane = 0; lane < kLanes; lane++)
    if (skips[lane].skipped > skips[lane].killed_new)
      report.fail(cycle, "the never-used counter of lane %d skipped %u indices, but only %u new orders of the lane "
                  "were killed and may have taken one unseen (Handles)", lane, skips[lane].skipped,
                  skips[lane].killed_new);
}

// Handles freed too recently to be back on the free list, of one port or of any port (port -1)
int Model::still_held(int port, int lane, uint64_t cycle) const {
  int count = 0;
  for (const auto& f : recent_frees)
    if (f.cycle + kFreeDelay > cycle && f.lane == lane && (port < 0 || f.port == port)) count++;
  return count;
}

void Model::compute_held(Order& o) const {
  if (o.state != ORDER_LIVE) {
    o.held_qty = 0;
    o.held_notional = 0;
    return;
  }
  bool replace = o.request == REQ_REPLACE;
  uint64_t price = replace ? std::max(o.price, o.new_price) : o.price;
  int64_t qty = int64_t(replace ? std::max(o.qty, o.new_qty) : o.qty) - int64_t(o.filled);
  if (qty < 0) qty = 0;
  o.held_qty = qty;
  o.held_notional = price * uint64_t(qty);
}

void Model::hold(Order& o, int sign) {
  SlotState& slot = slots[o.slot];
  if (o.side == 0) {
    slot.open_buy += sign * o.held_qty;
    account_open_buy[o.account] += uint64_t(sign) * o.held_notional;
  } else {
    slot.open_sell += sign * o.held_qty;
    account_open_sell[o.account] += uint64_t(sign) * o.held_notional;
  }
}

void Model::set_held(Order& o) {
  hold(o, -1);
  compute_held(o);
  hold(o, 1);
}

void Model::decide(Sent& s, uint64_t cycle) {
  decisions++;
  s.decided = true;
  const Msg& m = s.intent;
  int observed = s.rsp.kind == RSP_ACK ? RSN_NONE : s.rsp.reason;

  if (m.type == MSG_CANCEL) {
    const Order& o = orders[token_handle(m.token)];
    if (o.allocated && o.state != ORDER_FREE && o.token == m.token) s.cancel_account = o.account;
  }

  // Count the lane slot, and the unwind of a message killed on egress
  int lane = m.type == MSG_CANCEL ? lane_of(token_handle(m.token)) : lane_of(m.slot);
  stats.lane_ops[lane]++;
  if (observed == RSN_KILLED) {
    if (s.killed_source == -2) s.killed_source = killed_source(s, cycle);
    if (s.killed_source == 1 || s.killed_source == 2) {
      stats.lane_ops[lane]++;
      stats.unwinds[lane]++;
    } else if (s.killed_source < 0) {
      stats.lane_extra[lane]++;
    }
    if (s.killed_source != 0) stats.paired_extra += 2;
    if (s.killed_source != 0 && m.type == MSG_NEW) {
      stats.unseen_new = true;
      stats.last_unseen_new = cycle;
    }
  }

  bool uk = false, ur = false, upx = false;
  int expected = predict(s, cycle, &uk, &ur, &upx);
  int account = m.type == MSG_CANCEL ? s.cancel_account : m.account;
  if (observed == RSN_KILLED && expected != RSN_KILLED && !uk && account >= 0 && !blind.empty()) {
    uint64_t before = deadline_inferred;
    infer_from_killed(account, cycle);
    if (deadline_inferred != before) {
      uk = ur = upx = false;
      expected = predict(s, cycle, &uk, &ur, &upx);
    }
  }
  if (observed != RSN_KILLED && account >= 0) account_last_pass[account] = cycle;
  report.debug("[%8llu] model: port %d %s seq %u session %d token 0x%012llx decided %s, model %s, port bucket %llu, "
               "account bucket %llu, response in cycle %llu", (unsigned long long)cycle, s.port, type_name(m.type),
               m.seq, m.session, (unsigned long long)(m.type == MSG_NEW ? s.rsp.token : m.token),
               observed ? reason_name(observed) : "ack", expected ? reason_name(expected) : "ack",
               (unsigned long long)port_bucket[s.port].level,
               (unsigned long long)(m.type == MSG_CANCEL ? 0 : account_bucket[m.account].level),
               (unsigned long long)s.rsp_cycle);
  s.expected_reason = expected;
  bool ok = expected == observed;
  if (!ok && uk && (expected == RSN_KILLED || observed == RSN_KILLED)) ok = true;
  if (!ok && ur && (expected == RSN_PORT_RATE || expected == RSN_ACCOUNT_RATE || observed == RSN_PORT_RATE ||
                    observed == RSN_ACCOUNT_RATE))
    ok = true;
  if (!ok && upx && (expected == RSN_NO_PRICE || expected == RSN_COLLAR || observed == RSN_NO_PRICE ||
                     observed == RSN_COLLAR))
    ok = true;

  // With several free handles and a double error among their words, the model cannot tell the word popped
  if (!ok && m.type == MSG_NEW && (expected == RSN_NONE || expected == RSN_MEMORY_ERROR) &&
      (observed == RSN_NONE || observed == RSN_MEMORY_ERROR) && mem_free_pop(lane_of(m.slot), cycle) < 0)
    ok = true;

  // Self-match outcomes that a message killed on egress after an unseen lane pass can explain
  while (!smp_killed.empty() && sent[smp_killed.front()].decision_cycle + 1024 < cycle)
    smp_killed.erase(smp_killed.begin());
  SmpPrediction smp_case = smp_predict(s, cycle);
  auto smp_stage = [](int r) { return r == RSN_NONE || r == RSN_SELF_MATCH || r == RSN_SELF_MATCH_DEPTH; };
  if (smp_case.applies && expected == smp_case.exact) smp.checked++;
  if (!ok && smp_case.applies && expected == smp_case.exact && smp_stage(observed) && smp_case.allows(observed)) {
    ok = true;
    SmpDoubt doubt;
    doubt.id = s.id;
    doubt.cycle = cycle;
    doubt.ghosts = observed == RSN_SELF_MATCH ? smp_case.cross_ghosts : smp_case.depth_ghosts;
    char what[160];
    std::snprintf(what, sizeof what, "port %d %s seq %u got %s, model expects %s", s.port, type_name(m.type), m.seq,
                  observed ? reason_name(observed) : "ack", expected ? reason_name(expected) : "ack");
    doubt.what = what;
    smp_doubt(doubt);
  }
  if (ok && observed != expected && (observed == RSN_SELF_MATCH || observed == RSN_SELF_MATCH_DEPTH) &&
      !smp_case.allows(observed)) {
    mismatches++;
    report.fail(cycle, "lane decision: port %d %s seq %u (account %d symbol %d side %d price %u) got %s, but no "
                "tracked price explains it (Self-match prevention)", s.port, type_name(m.type), m.seq, m.account,
                m.symbol, m.side, m.price, reason_name(observed));
  }
  if (observed == RSN_SELF_MATCH || observed == RSN_SELF_MATCH_DEPTH) {
    if (observed == RSN_SELF_MATCH) smp.self_match++;
    else smp.depth++;
    smp_attribute(s, observed);
  }
  if (observed == RSN_KILLED && m.type != MSG_CANCEL) {
    // A KILLED reject may come from egress after an earlier lane pass, which took a handle and rate tokens
    port_bucket[s.port].uncertain = true;
    account_bucket[m.account].uncertain = true;
    if (m.type == MSG_NEW) {
      handle_uncertain = true;
      skips[lane_of(m.slot)].killed_new++;
    }
  }
  if (!ok && observed == RSN_KILLED && s.rsp.kind == RSP_REJECT) {
    // KILLED from egress is stamped when the entry becomes dead, after an earlier lane pass
    bool any_closed = false;
    std::vector<int> sc{scope_of_port(s.port), scope_of_session(m.session), kScopeGlobal,
                        scope_of_account(m.account)};
    if (m.type == MSG_CANCEL) {
      const Order& o = orders[token_handle(m.token)];
      sc.back() = scope_of_account(o.account);
    }
    for (int x : sc) {
      int st = scope_state_at(x, cycle + 1, nullptr);
      if (st == SCOPE_TRIPPED || (m.type != MSG_CANCEL && st == SCOPE_CANCEL_ONLY)) any_closed = true;
    }
    if (any_closed) {
      ok = true;
      killed_at_egress++;
    }
  }

  // An earlier cancel (or replace) of the same order from this port is decided before this one, because one
  // port's messages of a class and session keep their order. If the model has not decided it yet, it passed
  // the lane unseen and waits in an egress FIFO, where a kill will stamp its KILLED reject after this decision.
  // Until then the order has that request pending.
  if (!ok && observed == RSN_ORDER_STATE && expected == RSN_NONE && m.type != MSG_NEW) {
    HiddenPass pass;
    pass.id = s.id;
    pass.cycle = cycle;
    for (int i = s.id - 1; i >= 0; i--) {
      const Sent& x = sent[i];
      if (x.port == s.port && x.intent.type == m.type && x.intent.token == m.token && x.accepted &&
          !x.framer_reject && !x.decided && !x.before_reset)
        pass.earlier.push_back(i);
    }
    if (!pass.earlier.empty()) {
      hidden_passes.push_back(pass);
      ok = true;
      report.debug("[%8llu] model: port %d %s seq %u may find an unseen %s of its order pending",
                   (unsigned long long)cycle, s.port, type_name(m.type), m.seq, type_name(m.type));
    }
  }
  if (!ok && unwind_ghost_explains(s, cycle, observed)) {
    ok = true;
    unwind_pending++;
  }
  if (observed == RSN_KILLED && (m.type == MSG_NEW || m.type == MSG_REPLACE)) add_unwind_ghost(s, cycle);
  resolve_hidden_pass(s, cycle);
  smp_resolve(s, cycle);
  if (!ok) {
    mismatches++;
    report.fail(cycle, "lane decision: port %d %s seq %u (session %d account %d slot %d price %u qty %u) got %s, "
                "model expects %s (Lane reject reasons)",
                s.port, type_name(m.type), m.seq, m.session, m.account, m.slot, m.price, m.qty,
                observed == RSN_NONE ? "ack" : reason_name(observed),
                expected == RSN_NONE ? "ack" : reason_name(expected));
    if (smp_case.applies) {
      auto print = [&](int side) {
        std::string text;
        for (const auto& level : smp_ladder(m.symbol, side))
          text += " " + std::to_string(level.price) + "x" + std::to_string(level.count);
        return text;
      };
      report.info("  participating, price %u; buy ladder:%s; sell ladder:%s", m.price, print(0).c_str(),
                  print(1).c_str());
    }
    if (m.type != MSG_CANCEL) {
      const SlotState& sl = slots[m.slot];
      report.info("  side %d; slot %d: position %d open buy %lld open sell %lld limits %u/%u; account %d open "
                  "notional buy %llu sell %llu", m.side, m.slot, sl.position, (long long)sl.open_buy,
                  (long long)sl.open_sell, sl.long_limit, sl.short_limit, m.account,
                  (unsigned long long)account_open_buy[m.account], (unsigned long long)account_open_sell[m.account]);
    }
    if (m.type != MSG_NEW) {
      const Order& o = orders[token_handle(m.token)];
      report.info("  token 0x%012llx; entry token 0x%012llx state %d request %d%s cancels %d%s%s, request started "
                  "in cycle %llu, cancel in cycle %llu", (unsigned long long)m.token, (unsigned long long)o.token,
                  o.state, o.request, o.request_expired ? " expired" : "", o.cancels,
                  o.cancel_expired ? " expired" : "", o.cancel_gate ? " gate" : "", (unsigned long long)o.request_start,
                  (unsigned long long)o.cancel_start);
    }
  }

  mem_decision(s, cycle, observed);

  // Check the response token
  if (s.rsp.kind == RSP_REJECT) {
    uint64_t want = m.type == MSG_NEW ? 0 : m.token;
    if (s.rsp.token != want)
      report.fail(cycle, "response %d: reject of %s seq %u carries token 0x%llx, expected 0x%llx", s.port,
                  type_name(m.type), m.seq, (unsigned long long)s.rsp.token, (unsigned long long)want);

    // Unwind a killed cancel that the model counted from its lane pass
    auto hidden = std::find(hidden_cancels.begin(), hidden_cancels.end(), s.id);
    if (hidden != hidden_cancels.end()) {
      hidden_cancels.erase(hidden);
      Order& o = orders[token_handle(m.token)];
      if (o.allocated && o.state != ORDER_FREE && o.token == m.token) {
        report.debug("[%8llu] model: unwind of the cancel of handle %u from %d cancels", (unsigned long long)cycle,
                     token_handle(m.token), o.cancels);
        o.unwind_cancel();
        free_if_done(o, token_handle(m.token), cycle);
      }
    }
    return;
  }

  // Apply the admitted message as the design decided it
  if (m.type == MSG_NEW) {
    uint64_t token = s.rsp.token;
    uint32_t h = token_handle(token);
    check_epoch(token, cycle);
    if (s.egressed && s.token != token)
      report.fail(cycle, "ack token 0x%012llx differs from the egress token 0x%012llx", (unsigned long long)token,
                  (unsigned long long)s.token);
    if (h >= kHandles) {
      report.fail(cycle, "handle %u out of range", h);
      return;
    }
    Order& o = orders[h];
    if (o.allocated && o.state != ORDER_FREE) {
      report.fail(cycle, "handle %u allocated to port %d seq %u while still in use (Handles)", h, s.port, m.seq);
      return;
    }
    if (o.allocated && o.freed_cycle + kFreeDelay > cycle)
      report.fail(cycle, "handle %u freed in cycle %llu was issued again in cycle %llu, before it is back in the free "
                  "list (Handles)", h, (unsigned long long)o.freed_cycle, (unsigned long long)cycle);

    // The handle lies in the lane of the slot, and one never used since reset is the lane's counter value
    int lane = lane_of(m.slot);
    if (lane_of(h) != lane)
      report.fail(cycle, "handle %u issued to port %d seq %u on slot %d, which lies in lane %d (Handles)", h, s.port,
                  m.seq, m.slot, lane);
    CounterSkips& skip = skips[lane_of(h)];
    uint32_t index = lane_index(h);
    bool unseen_before = false;
    if (!o.allocated && index > fresh[lane_of(h)]) {
      for (uint32_t i = fresh[lane_of(h)]; i < index; i++) skip.indices.insert(i);
      skip.skipped += index - fresh[lane_of(h)];
      stats.skip_found = cycle;
    } else if (!o.allocated && index < fresh[lane_of(h)]) {
      unseen_before = skip.indices.erase(index) != 0;
      if (!unseen_before)
        report.fail(cycle, "handle %u issued to port %d seq %u was never used since reset, but lies below the "
                    "never-used counter %u of lane %d (Handles)", h, s.port, m.seq, fresh[lane_of(h)], lane_of(h));
    }
    uint32_t gen = token_generation(token);
    if (!o.allocated && index >= fresh[lane_of(h)]) {
      fresh[lane_of(h)] = index + 1;

      // A generation above 0 shows that an unseen new order took the handle from the counter before
      if (gen) {
        stats.skip_found = cycle;
      } else {
        stats.last_counter_take = cycle;
        if (walk_open()) walks.back().range_moved = true;
      }
    }
    if (!handle_uncertain && !unseen_before && gen != o.generation)
      report.fail(cycle, "handle %u issued with generation %u, expected %u (Handles)", h, gen, o.generation);
    o = Order();
    if (int(h) >= allocated_high) allocated_high = h + 1;
    o.allocated = true;
    o.state = ORDER_LIVE;
    o.request = REQ_NEW;
    o.generation = gen;
    o.token = token;
    o.port = s.port;
    o.account = m.account;
    o.slot = m.slot;
    o.symbol = m.symbol;
    o.session = m.session;
    o.side = m.side;
    o.price = m.price;
    o.qty = m.qty;
    o.request_start = s.egress_start;
    o.price_tracked = smp_participates(m.account, select_of(cycle));
    if (o.price_tracked && ladder_crosses(ladders[2 * m.symbol + 1 - m.side], m.side, m.price))
      report.fail(cycle, "self-match: new order of participating account %d (port %d seq %u, symbol %d side %d "
                  "price %u) was admitted across a tracked price (Self-match prevention)", m.account, s.port, m.seq,
                  m.symbol, m.side, m.price);
    smp_apply(o, h, false, false, 0, 0, cycle);
    set_held(o);
    port_held[s.port][lane_of(h)]++;
    allocated++;
    allocated_lane[lane_of(h)]++;
    handles_allocated++;
    take_token(port_bucket[s.port], ports[s.port].rate, ports[s.port].depth, cycle);
    take_token(account_bucket[m.account], accounts[m.account].rate, accounts[m.account].depth, cycle);
    check_exposure(o, cycle);
  } else {
    if (s.rsp.token != m.token)
      report.fail(cycle, "ack of %s seq %u carries token 0x%llx, sent 0x%llx", type_name(m.type), m.seq,
                  (unsigned long long)s.rsp.token, (unsigned long long)m.token);
    Order& o = orders[token_handle(m.token)];
    if (m.type == MSG_CANCEL) {
      if (o.cancels == 3)
        report.fail(cycle, "cancel of handle %u admitted with three cancels outstanding (Order checks)",
                    token_handle(m.token));
      else
        o.cancels++;
      o.cancel_expired = false;
      o.cancel_start = s.egress_start;
    } else {
      bool price_tracked = o.price_tracked, new_price_tracked = o.new_price_tracked;
      uint32_t old_new_price = o.new_price;
      o.request = REQ_REPLACE;
      o.request_start = s.egress_start;
      o.new_price = m.price;
      o.new_qty = m.qty;
      bool participates = smp_participates(m.account, select_of(cycle));
      o.new_price_tracked = participates && !(o.price_tracked && m.price == o.price);
      if (participates && ladder_crosses(ladders[2 * m.symbol + 1 - m.side], m.side, m.price))
        report.fail(cycle, "self-match: replace of participating account %d (port %d seq %u, handle %u, side %d price "
                    "%u) was admitted across a tracked price (Self-match prevention)", m.account, s.port, m.seq,
                    token_handle(m.token), m.side, m.price);
      smp_apply(o, token_handle(m.token), price_tracked, new_price_tracked, o.price, old_new_price, cycle);
      set_held(o);
      take_token(port_bucket[s.port], ports[s.port].rate, ports[s.port].depth, cycle);
      take_token(account_bucket[m.account], accounts[m.account].rate, accounts[m.account].depth, cycle);
      check_exposure(o, cycle);
    }
  }
}

// A KILLED reject of a new order or replace stamped at its marking on egress follows a lane pass that took
// exposure. Its unwind is offered 3 cycles after the marking and decided 6 after its select, so decisions up to
// then may still see that exposure. The model cannot tell a marking from a lane reject, so it allows both
void Model::add_unwind_ghost(const Sent& s, uint64_t stamp) {
  const Msg& m = s.intent;
  if (s.last_cycle + kUnwindPassLatency > stamp) return;
  Order after;
  int64_t before_qty = 0, before_notional = 0;
  if (m.type == MSG_NEW) {
    after.state = ORDER_LIVE;
    after.price = m.price;
    after.qty = m.qty;
    after.side = m.side;
  } else {
    const Order& o = orders[token_handle(m.token)];
    if (!o.allocated || o.token != m.token) return;
    after = o;
    before_qty = o.held_qty;
    before_notional = int64_t(o.held_notional);
    after.request = REQ_REPLACE;
    after.new_price = m.price;
    after.new_qty = m.qty;
  }
  compute_held(after);
  UnwindGhost ghost;
  ghost.account = m.account;
  ghost.slot = m.slot;
  ghost.side = m.side;
  ghost.qty = std::max<int64_t>(0, after.held_qty - before_qty);
  ghost.notional = std::max<int64_t>(0, int64_t(after.held_notional) - before_notional);
  ghost.from = stamp + 1;
  ghost.to = stamp + kUnwindOffer + kUnwindWait + kLaneDecision;
  if (ghost.qty || ghost.notional) unwind_ghosts.push_back(ghost);
}

// A limit reject that the exposure of a message killed on egress explains while its unwind may be pending
bool Model::unwind_ghost_explains(const Sent& s, uint64_t cycle, int observed) {
  const Msg& m = s.intent;
  while (!unwind_ghosts.empty() && unwind_ghosts.front().to + 1024 < cycle) unwind_ghosts.erase(unwind_ghosts.begin());
  if ((observed != RSN_SLOT_LIMIT && observed != RSN_ACCOUNT_LIMIT) || m.type == MSG_CANCEL) return false;

  // Add every ghost that may still be held, predict again, and restore
  std::vector<const UnwindGhost*> active;
  for (const auto& ghost : unwind_ghosts)
    if (ghost.from <= cycle && cycle <= ghost.to && ghost.side == m.side &&
        (ghost.account == m.account || ghost.slot == m.slot))
      active.push_back(&ghost);
  if (active.empty()) return false;
  for (const UnwindGhost* ghost : active) {
    (ghost->side == 0 ? slots[ghost->slot].open_buy : slots[ghost->slot].open_sell) += ghost->qty;
    (ghost->side == 0 ? account_open_buy : account_open_sell)[ghost->account] += uint64_t(ghost->notional);
  }
  bool uk = false, ur = false, upx = false;
  int with_ghosts = predict(s, cycle, &uk, &ur, &upx);
  for (const UnwindGhost* ghost : active) {
    (ghost->side == 0 ? slots[ghost->slot].open_buy : slots[ghost->slot].open_sell) -= ghost->qty;
    (ghost->side == 0 ? account_open_buy : account_open_sell)[ghost->account] -= uint64_t(ghost->notional);
  }
  if (with_ghosts != observed) return false;
  report.debug("[%8llu] model: port %d seq %u got %s while the unwind of a message killed on egress may be pending",
               (unsigned long long)cycle, s.port, m.seq, reason_name(observed));
  return true;
}

// An earlier message named by a pending ORDER_STATE check is decided. Only a KILLED reject stamped after the
// later decision shows that it had passed the lane unseen.
void Model::resolve_hidden_pass(const Sent& s, uint64_t cycle) {
  for (size_t i = 0; i < hidden_passes.size();) {
    HiddenPass& pass = hidden_passes[i];
    auto it = std::find(pass.earlier.begin(), pass.earlier.end(), s.id);
    if (it == pass.earlier.end()) {
      i++;
      continue;
    }
    bool killed = s.rsp.kind == RSP_REJECT && s.rsp.reason == RSN_KILLED && cycle > pass.cycle;
    pass.earlier.erase(it);
    if (!killed && pass.earlier.empty()) {
      const Sent& later = sent[pass.id];
      mismatches++;
      report.fail(pass.cycle, "lane decision: port %d %s seq %u got ORDER_STATE, model expects ack, and the earlier "
                  "%s seq %u was decided %s in cycle %llu, not killed on egress (Lane reject reasons)", later.port,
                  type_name(later.intent.type), later.intent.seq, type_name(s.intent.type), s.intent.seq,
                  s.rsp.kind == RSP_ACK ? "ack" : reason_name(s.rsp.reason), (unsigned long long)cycle);
    }
    if (killed || pass.earlier.empty()) {
      hidden_passes.erase(hidden_passes.begin() + i);
      continue;
    }
    i++;
  }
}

void Model::check_exposure(const Order& o, uint64_t cycle) {
  const SlotState& slot = slots[o.slot];
  int64_t long_cap = std::min<int64_t>(slot.long_limit, 0x7FFFFFFFLL);
  int64_t short_cap = std::min<int64_t>(slot.short_limit, 0x80000000LL);
  if (o.side == 0 && int64_t(slot.position) + slot.open_buy > long_cap)
    report.fail(cycle, "slot %d: position %d plus open buys %lld exceed the long limit after an admission", o.slot,
                slot.position, (long long)slot.open_buy);
  if (o.side == 1 && slot.open_sell - int64_t(slot.position) > short_cap)
    report.fail(cycle, "slot %d: open sells %lld less position %d exceed the short limit after an admission",
                o.slot, (long long)slot.open_sell, slot.position);
  uint64_t open = o.side == 0 ? account_open_buy[o.account] : account_open_sell[o.account];
  uint64_t limit = o.side == 0 ? accounts[o.account].buy_limit : accounts[o.account].sell_limit;
  if (open > limit)
    report.fail(cycle, "account %d: open %s notional %llu exceeds its limit %llu after an admission", o.account,
                o.side ? "sell" : "buy", (unsigned long long)open, (unsigned long long)limit);
}

void Model::free_if_done(Order& o, uint32_t h, uint64_t cycle) {
  if (o.state != ORDER_FINISHED || o.request != REQ_NONE || o.cancels) return;
  o.state = ORDER_FREE;
  o.freed_cycle = cycle;
  o.generation = (o.generation + 1) & 0x3FF;
  port_held[o.port][lane_of(h)]--;
  allocated--;
  allocated_lane[lane_of(h)]--;
  while (!recent_frees.empty() && recent_frees.front().cycle + kFreeDelay <= cycle) recent_frees.pop_front();
  recent_frees.push_back(RecentFree{cycle, o.port, lane_of(h)});
  handles_freed++;
  mem_free_write(o, h, cycle);
  report.debug("[%8llu] model: handle %u freed", (unsigned long long)cycle, h);
}

void Model::apply_dropcopy(const std::vector<uint64_t>& beats, uint64_t cycle) {
  if (beats.size() != 4) return;
  DcRecord r;
  r.type = beats[0] & 0xF;
  if (r.type == 0 || r.type > DC_HEARTBEAT || r.type == DC_HEARTBEAT) return;
  r.session = (beats[0] >> 8) & 3;
  r.side = (beats[0] >> 12) & 1;
  r.solicited = (beats[0] >> 13) & 1;
  r.symbol = (beats[0] >> 48) & 0xFFF;
  r.token = beats[1] & kTokenMask;
  r.price = uint32_t(beats[2]);
  r.qty = beats[2] >> 32;
  r.cum = uint32_t(beats[3]);

  // Count every record that enters the lane, anomalies included
  stats.dc_applied++;
  stats.lane_ops[lane_of(token_handle(r.token))]++;

  uint32_t h = token_handle(r.token);
  Order& o = orders[h];
  bool current = epoch_written && token_epoch(r.token) == epoch && o.allocated && o.state != ORDER_FREE &&
                 o.generation == token_generation(r.token);
  uint32_t detail = h | (uint32_t(r.type) << 16);

  // An uncorrectable entry discards the record. A corrected one is written back unless it is free
  int lane = lane_of(h);
  uint32_t local = lane_index(h);
  bool entry_free = !o.allocated || o.state == ORDER_FREE;
  int entry_word = mem_entry_needed(r.token, lane, cycle) ? mem_meet(MEM_ENTRY, lane, local, cycle, true, entry_free)
                                                          : int(MEM_CLEAN);
  if (entry_word == MEM_UNCORRECTABLE) return;
  bool slot_type = r.type == DC_FILL || r.type == DC_EXCH_REJECT || r.type == DC_CANCELLED || r.type == DC_REPLACED ||
                   r.type == DC_REPLACE_REJECT;
  auto write_back = [&] {
    if (entry_word == MEM_CORRECTED && !entry_free) mem.write(MEM_ENTRY, lane, local, cycle, true);
  };
  if (!current) {
    write_back();
    apply_trip(kScopeGlobal, CAUSE_DC_UNKNOWN_TOKEN, cycle, detail);
    return;
  }
  report.debug("[%8llu] model: drop copy %d handle %u price %u qty %u cum %u; entry state %d request %d cancels %d "
               "p %u q %u f %u p' %u q' %u side %d/%d", (unsigned long long)cycle, r.type, h, r.price, r.qty, r.cum, o.state,
               o.request, o.cancels, o.price, o.qty, o.filled, o.new_price, o.new_qty, r.side, o.side);
  bool pending_replace = o.request == REQ_REPLACE;
  bool fields = r.session == o.session && r.side == o.side && r.symbol == o.symbol;
  bool ok = fields;
  bool over = false;
  switch (r.type) {
    case DC_ACK: ok &= o.request == REQ_NEW && r.price == o.price && r.qty == o.qty; break;
    case DC_EXCH_REJECT: ok &= o.request == REQ_NEW; break;
    case DC_FILL: {
      uint32_t held_price = pending_replace ? std::max(o.price, o.new_price) : o.price;
      uint32_t low_price = pending_replace ? std::min(o.price, o.new_price) : o.price;
      ok &= o.state == ORDER_LIVE && r.qty > 0 && r.cum == uint32_t(o.filled + r.qty);
      ok &= o.side == 0 ? r.price <= held_price : r.price >= low_price;
      uint64_t top = pending_replace ? std::max(o.qty, o.new_qty) : o.qty;
      over = uint64_t(o.filled) + r.qty > top;
      break;
    }
    case DC_CANCELLED: ok &= o.state == ORDER_LIVE && (!r.solicited || o.cancels); break;
    case DC_REPLACED:
      ok &= pending_replace && r.price == o.new_price && r.qty == o.new_qty;
      over = o.filled > o.new_qty;
      break;
    case DC_CANCEL_REJECT: ok &= o.cancels != 0; break;
    case DC_REPLACE_REJECT: ok &= pending_replace; break;
  }
  if (!ok || over) {
    write_back();
    if (slot_type && mem_meet(MEM_SLOT, lane, lane_index(o.slot), cycle, true, false) == MEM_CORRECTED)
      mem.write(MEM_SLOT, lane, lane_index(o.slot), cycle, true);
    apply_trip(scope_of_account(o.account), ok ? CAUSE_DC_OVERFILL : CAUSE_DC_FIELD_MISMATCH, cycle, detail);
    return;
  }
  dropcopy_applied++;
  int slot_number = o.slot;
  SlotState slot_before = slots[slot_number];
  bool price_tracked = o.price_tracked, new_price_tracked = o.new_price_tracked;
  uint32_t old_price = o.price, old_new_price = o.new_price;
  switch (r.type) {
    case DC_ACK: o.request = REQ_NONE; o.request_expired = false; break;
    case DC_EXCH_REJECT: o.request = REQ_NONE; o.request_expired = false; o.state = ORDER_FINISHED; break;
    case DC_FILL:
      o.filled += r.qty;
      slots[o.slot].position += o.side == 0 ? int32_t(r.qty) : -int32_t(r.qty);
      if (!pending_replace && o.filled == o.qty) o.state = ORDER_FINISHED;
      break;
    case DC_CANCELLED:
      o.state = ORDER_FINISHED;
      if (r.solicited) o.lower_cancels();
      break;
    case DC_REPLACED:
      o.price = o.new_price;
      o.qty = o.new_qty;
      o.request = REQ_NONE;
      o.request_expired = false;
      if (o.filled == o.qty) o.state = ORDER_FINISHED;
      break;
    case DC_CANCEL_REJECT: o.lower_cancels(); break;
    case DC_REPLACE_REJECT:
      // Fills above the kept quantity can arrive while the replace was pending; such an order is done too
      o.request = REQ_NONE;
      o.request_expired = false;
      if (o.filled >= o.qty) o.state = ORDER_FINISHED;
      break;
  }

  // The confirmed replace keeps the new price tracked, and an answered replace no longer holds one
  if (r.type == DC_REPLACED) {
    o.price_tracked = new_price_tracked || (price_tracked && old_new_price == old_price);
    o.new_price_tracked = false;
  }
  if (r.type == DC_REPLACE_REJECT) o.new_price_tracked = false;

  // A fill up to the larger quantity leaves nothing to rest at either price, although the order waits for its
  // replace's answer
  if (r.type == DC_FILL && pending_replace && o.filled >= std::max(o.qty, o.new_qty))
    o.price_tracked = o.new_price_tracked = false;
  smp_apply(o, h, price_tracked, new_price_tracked, old_price, old_new_price, cycle);
  set_held(o);

  // A record that changes the slot reads it, and leaves an uncorrectable slot word as it is
  const SlotState& slot_after = slots[slot_number];
  bool slot_changed = slot_after.position != slot_before.position || slot_after.open_buy != slot_before.open_buy ||
                      slot_after.open_sell != slot_before.open_sell;
  int slot_word = MEM_CLEAN;
  if (slot_type) slot_word = mem_meet(MEM_SLOT, lane, lane_index(slot_number), cycle, true, false);
  if (slot_word == MEM_UNCORRECTABLE) slots[slot_number] = slot_before;
  else if (slot_changed || slot_word == MEM_CORRECTED) mem.write(MEM_SLOT, lane, lane_index(slot_number), cycle, true);
  mem.write(MEM_ENTRY, lane, local, cycle, true);
  free_if_done(o, h, cycle);
  close_timers(h, cycle);
}

// Release command on the order table
void Model::apply_release(uint32_t handle, const uint32_t* data, bool error, uint64_t cycle, uint64_t decided) {
  Order& o = orders[handle];
  uint32_t gen = data[7] & 0x3FF;

  // The command reads the entry first
  int lane = lane_of(handle);
  uint32_t local = lane_index(handle);
  bool entry_free = !o.allocated || o.state == ORDER_FREE;
  int entry_word = local < fresh[lane] ? mem_meet(MEM_ENTRY, lane, local, decided, true, entry_free) : int(MEM_CLEAN);
  if (entry_word == MEM_UNCORRECTABLE) {
    if (!error)
      report.fail(cycle, "release of handle %u, whose entry is uncorrectable, ended without its error bit (What an "
                  "uncorrectable word does)", handle);
    return;
  }
  bool request_open = o.request != REQ_NONE && !o.request_expired;
  bool ok = o.allocated && o.state == ORDER_FINISHED && !request_open && !o.cancel_running() && gen == o.generation;
  if (ok == error)
    report.fail(cycle, "release of handle %u ended with error %d, model expects %d (Releasing a handle)", handle,
                error, !ok);
  if (!ok) {
    if (entry_word == MEM_CORRECTED && !entry_free) mem.write(MEM_ENTRY, lane, local, decided, true);
    return;
  }
  mem.write(MEM_ENTRY, lane, local, decided, true);
  o.request = REQ_NONE;
  o.cancels = 0;
  o.cancel_expired = o.cancel_gate = false;
  smp_apply(o, handle, o.price_tracked, o.new_price_tracked, o.price, o.new_price, cycle);
  free_if_done(o, handle, cycle);
  close_timers(handle, cycle);
}

// A gate cancel was written for an order of a walked scope. It counts from the walk's write, and its timer
// runs from its start on egress
void Model::apply_gate(uint64_t token, int session, uint64_t start, uint64_t cycle) {
  Order& o = orders[token_handle(token)];
  bool current = o.allocated && o.state != ORDER_FREE && o.token == token;
  if (!current || o.state != ORDER_LIVE || !o.walk_cancels() || o.session != session) {
    report.fail(cycle, "gate cancel on session %d for token 0x%012llx, which is not a live order of that session "
                "that the walk cancels (cancels %d%s%s) (Mass-cancel walk)", session, (unsigned long long)token,
                current ? o.cancels : -1, current && o.cancel_expired ? " expired" : "",
                current && o.cancel_gate ? ", cancel_gate set" : "");
    return;
  }
  if (mem_flips(MEM_ENTRY, lane_of(token_handle(token)), lane_index(token_handle(token))) == 2)
    report.fail(cycle, "gate cancel for handle %u, whose entry holds a double error, so the walk must discard its read "
                "(What an uncorrectable word does)", token_handle(token));
  mem_meet(MEM_ENTRY, lane_of(token_handle(token)), lane_index(token_handle(token)), cycle, true, false);
  mem.write(MEM_ENTRY, lane_of(token_handle(token)), lane_index(token_handle(token)), cycle, true);
  bool in_scope = walked[scope_of_port(o.port)] || walked[scope_of_account(o.account)] ||
                  walked[scope_of_session(o.session)] || walked[kScopeGlobal];
  if (!in_scope)
    report.fail(cycle, "gate cancel for handle %u, whose scopes were never walked", token_handle(token));
  o.cancels++;
  o.cancel_expired = false;
  o.cancel_gate = true;
  o.cancel_start = start;
  close_timers(token_handle(token), cycle);
}

// Ack-deadline wheel

void Model::start_timer(uint64_t token, bool cancel, uint64_t start) {
  Timer t;
  t.token = token;
  t.cancel = cancel;
  t.start = start;
  t.due = start + wheels[0].timeout_at(start);
  size_t index = timers.size();
  timers.push_back(t);
  handle_timers[token_handle(token)].push_back(index);
  timers_by_due.emplace(t.due, index);
  unfinished.emplace(t.due, index);
  Event e;
  e.id = int(index);
  push_event(t.due, EV_DEADLINE, e, 0);
}

// A timer of this token is due and neither reported nor closed by the end of its window yet
bool Model::timer_waiting(uint64_t token) const {
  auto it = handle_timers.find(token_handle(token));
  if (it == handle_timers.end()) return false;
  for (size_t index : it->second)
    if (timers[index].token == token && timers[index].waiting) return true;
  return false;
}

bool Model::timer_open(const Timer& t) const {
  const Order& o = orders[token_handle(t.token)];
  if (!o.allocated || o.state == ORDER_FREE || o.token != t.token) return false;
  if (t.cancel) return o.cancel_running() && o.cancel_start == t.start;
  return o.request != REQ_NONE && !o.request_expired && o.request_start == t.start;
}

void Model::finish_timer(size_t index, uint64_t cycle) {
  Timer& t = timers[index];
  if (t.closed == UINT64_MAX) t.closed = cycle;
  t.waiting = false;
  auto range = unfinished.equal_range(t.due);
  for (auto it = range.first; it != range.second; ++it)
    if (it->second == index) {
      unfinished.erase(it);
      break;
    }
  waiting.erase(std::remove(waiting.begin(), waiting.end(), index), waiting.end());
}

// The lane cleared a request or a cancel, which unlinks its timer
void Model::close_timers(uint32_t handle, uint64_t cycle) {
  auto it = handle_timers.find(handle);
  if (it == handle_timers.end()) return;
  for (size_t index : it->second) {
    Timer& t = timers[index];
    if (t.closed != UINT64_MAX || t.start > cycle || timer_open(t)) continue;

    // Answered in its window while the ring watch was blind, so the block may have reported it first
    uint64_t from = 0, to = 0;
    if (t.waiting && cycle > t.due && blind_overlap(t.due, cycle - 1, &from, &to)) {
      t.ambiguous = true;
      deadline_ambiguous++;
      ambiguous_open++;
      t.infer_low = std::max(t.due, from);
      t.infer_high = std::min(cycle - 1, to);
    }
    finish_timer(index, cycle);
  }
}

// The timer falls due; from here the block may report it
void Model::timer_due(size_t index, uint64_t cycle) {
  Timer& t = timers[index];
  if (t.closed != UINT64_MAX) return;
  if (!timer_open(t)) {
    finish_timer(index, cycle);
    return;
  }
  t.waiting = true;
  t.account = orders[token_handle(t.token)].account;
  waiting.push_back(index);
  report.debug("[%8llu] model: %s timer of handle %u due, started in cycle %llu", (unsigned long long)cycle,
               t.cancel ? "cancel" : "request", token_handle(t.token), (unsigned long long)t.start);
}

// First cycle after the report window of a due timer. The window is open until the wheel model places the
// report in its lane slot
uint64_t Model::window_end(size_t index, uint64_t known) const {
  (void)known;
  const Timer& t = timers[index];
  return t.placed ? t.window_end : UINT64_MAX;
}

void Model::wheel_advance(uint64_t limit) {
  for (auto& wheel : wheels) wheel.ring_known = ring_horizon;
  Wheel::advance(wheels, kLanes, limit);
}

// The wheel model selected a report for the lane. Its decision must fall from the cycle the rules give in a
// quiet lane to the cycle that unseen table commands, unwinds and walk reads can delay it to
void Model::wheel_placed(uint32_t handle, bool cancel, uint64_t start, uint64_t low, uint64_t high) {
  stats.lane_ops[lane_of(handle)]++;
  stats.reports_placed[lane_of(handle)]++;
  auto it = handle_timers.find(handle);
  if (it == handle_timers.end()) return;
  for (size_t index : it->second) {
    Timer& t = timers[index];
    if (t.cancel != cancel || t.start != start || t.placed) continue;
    t.placed = true;
    t.low = low;
    t.window_end = high + 1;
    report.debug("[%8llu] model: %s of handle %u placed for decision in cycles %llu to %llu",
                 (unsigned long long)low, cancel ? "cancel" : "request", handle, (unsigned long long)low,
                 (unsigned long long)high);
    if (t.reported != UINT64_MAX && !t.inferred) check_report_slot(t, t.reported);
    return;
  }
}

void Model::check_report_slot(const Timer& t, uint64_t cycle) {
  const char* kind = t.cancel ? "cancel" : "request";
  uint32_t handle = token_handle(t.token);
  if (cycle < t.low)
    report.fail(cycle, "missed-deadline report of the %s of handle %u decided in cycle %llu, %llu cycles before "
                "cycle %llu, which the wheel's walk and lane slot give (Buckets and reports)", kind, handle,
                (unsigned long long)cycle, (unsigned long long)(t.low - cycle), (unsigned long long)t.low);
  else if (cycle >= t.window_end)
    report.fail(cycle, "missed-deadline report of the %s of handle %u decided in cycle %llu, expected in cycle "
                "%llu, or by %llu with the unseen lane operations (Buckets and reports)", kind, handle,
                (unsigned long long)cycle, (unsigned long long)t.low, (unsigned long long)(t.window_end - 1));
  if (cycle == t.low) wheel_exact++;
}

// A drop-copy record that clears an unexpired request or cancel unlinks its timer two cycles after its decision
void Model::dropcopy_unlinks(const std::vector<uint64_t>& beats, uint64_t cycle) {
  uint32_t handle = token_handle(beats.size() > 1 ? beats[1] : 0);
  if (beats.size() > 1) count_hidden_cancels(beats[1] & kTokenMask, cycle);
  const Order& o = orders[handle];
  auto open = [&](bool cancel) {
    if (!o.allocated || o.state == ORDER_FREE) return false;
    return cancel ? o.cancel_running() : o.request != REQ_NONE && !o.request_expired;
  };
  bool request_before = open(false), cancel_before = open(true);
  uint64_t request_start = o.request_start, cancel_start = o.cancel_start;
  apply_dropcopy(beats, cycle);
  if (replaying) return;
  if (request_before && (!open(false) || o.request_start != request_start))
    wheel_of(handle).unlink(cycle + 2, handle, false);
  if (cancel_before && (!open(true) || o.cancel_start != cancel_start))
    wheel_of(handle).unlink(cycle + 2, handle, true);
}

// The model decides a cancel killed on egress at its KILLED stamp, as if it had never passed its lane. That holds
// unless a drop-copy record of its order comes between the pass and the kill, so such a record first counts the
// cancel from its earliest pass, and the KILLED decision then unwinds it. The cancel never started, so it has no
// timer of its own.
void Model::count_hidden_cancels(uint64_t token, uint64_t cycle) {
  while (!egress_killed_cancels.empty() && sent[egress_killed_cancels.front()].decision_cycle + 1024 < cycle)
    egress_killed_cancels.erase(egress_killed_cancels.begin());
  Order& o = orders[token_handle(token)];
  if (!o.allocated || o.state == ORDER_FREE || o.token != token) return;
  for (int id : egress_killed_cancels) {
    const Sent& s = sent[id];
    if (s.intent.token != token || s.decision_cycle <= cycle || s.last_cycle + kUnwindPassLatency > cycle) continue;
    if (std::find(hidden_cancels.begin(), hidden_cancels.end(), id) != hidden_cancels.end()) continue;
    if (o.cancel_blocked()) {
      report.fail(cycle, "port %d cancel seq %u of handle %u was killed on egress, so it passed its lane, but the "
                  "model's entry refuses it (Order checks)", s.port, s.intent.seq, token_handle(token));
      continue;
    }
    report.debug("[%8llu] model: cancel seq %u of handle %u passed its lane before this record and is killed on "
                 "egress in cycle %llu", (unsigned long long)cycle, s.intent.seq, token_handle(token),
                 (unsigned long long)s.decision_cycle);
    hidden_cancels.push_back(id);
    o.cancels++;
    o.cancel_expired = false;
    o.cancel_start = 0;
  }
}

// A due timer whose window has closed without a report
void Model::check_windows(uint64_t upto) {
  if (waiting.empty()) return;
  std::vector<size_t> list = waiting;
  for (size_t index : list) {
    Timer& t = timers[index];
    if (!timer_open(t)) {
      finish_timer(index, upto);
      continue;
    }
    uint64_t end = window_end(index, upto);
    if (end > upto) continue;
    uint64_t from = 0, to = 0;
    if (blind_overlap(t.due, end - 1, &from, &to)) {
      uint64_t low = std::max({t.due, from, t.placed ? t.low : 0});
      uint64_t pass = account_last_pass[t.account];
      if (pass > 3 && pass - 3 > low) low = pass - 3;
      infer_report(index, low, std::min(end - 1, to), "its window ended");
      continue;
    }
    if (mem_report_discarded(t, t.due, end - 1)) {
      t.window_end = end;
      t.reported = end - 1;
      finish_timer(index, end);
      continue;
    }
    report.fail(end, "ack deadline: %s of handle %u started in cycle %llu, due in cycle %llu, has no missed-deadline "
                "report by cycle %llu, the end of its window (Ack-deadline wheel)", t.cancel ? "cancel" : "request",
                token_handle(t.token), (unsigned long long)t.start, (unsigned long long)t.due,
                (unsigned long long)(end - 1));
    t.window_end = end;
    finish_timer(index, end);
  }
}

// ACK_TIMEOUT set to 0 stops every running timer
void Model::stop_timers(uint64_t cycle) {
  std::vector<size_t> running;
  for (const auto& kv : unfinished)
    if (timers[kv.second].start < cycle) running.push_back(kv.second);
  for (size_t index : running) {
    timers[index].stopped = true;
    finish_timer(index, cycle);
  }
}

// Every missed-deadline trip record read from the event ring becomes a report in its lane decision cycle
void Model::on_ring_record(const TripRecord& record, uint64_t cycle) {
  uint64_t decision = record.tod - tod_offset - 1;
  if (blind_open()) blind.back().to = std::max({blind.back().from, blind.back().through, decision});
  if (record.kind != 1 || record.cause != CAUSE_DC_ACK_DEADLINE) return;
  wheel_of(record.detail & 0x3FFF).observe(record.detail & 0x3FFF, (record.detail >> 20) & 1, decision);
  if (decision < processed_until) {
    report.fail(cycle, "missed-deadline record of handle %u with time %llu was read after the model passed cycle "
                "%llu", record.detail & 0x3FFF, (unsigned long long)record.tod, (unsigned long long)processed_until);
    return;
  }
  Event e;
  e.id = -1;
  e.addr = record.detail;
  e.port = record.scope;
  push_event(decision, EV_DEADLINE, e, 1);
}

// The ring watch lost records, whose times lie from the last known cycle up to the next record it reads, and at
// least up to cycle through
void Model::on_ring_gap(uint32_t lost, uint64_t cycle, uint64_t through) {
  watch_lost += lost;
  if (!blind_open()) {
    BlindSpan span;
    span.from = ring_horizon + 1;
    blind.push_back(span);
  }
  blind.back().lost += lost;
  blind.back().through = std::max(blind.back().through, through);
  report.info("[%8llu] ring watch: %u trip records lost from cycle %llu, so reports there are taken from the "
              "responses", (unsigned long long)cycle, lost, (unsigned long long)blind.back().from);
}

bool Model::blind_overlap(uint64_t low, uint64_t high, uint64_t* from, uint64_t* to) const {
  bool any = false;
  auto take = [&](uint64_t a, uint64_t b) {
    if (b < low || a > high) return;
    *from = any ? std::min(*from, a) : a;
    *to = any ? std::max(*to, b) : b;
    any = true;
  };
  for (const auto& span : blind) take(span.from, span.to);
  return any;
}

// A report the ring watch could not read, placed in the span the ports allow
void Model::infer_report(size_t index, uint64_t low, uint64_t high, const char* why, uint64_t trip_low,
                         uint64_t trip_high) {
  Timer& t = timers[index];
  uint32_t handle = token_handle(t.token);
  if (high < low) {
    report.fail(high, "ack deadline: the %s of handle %u, due in cycle %llu, must have been reported (%s), but no "
                "cycle from %llu to %llu fits the responses of account %d (Ack-deadline wheel)",
                t.cancel ? "cancel" : "request", handle, (unsigned long long)t.due, why, (unsigned long long)low,
                (unsigned long long)high, t.account);
    low = high;
  }
  // An answered timer that NONCE already showed as reported does not step it again
  bool counted = false;
  if (t.ambiguous) {
    t.ambiguous = false;
    if (ambiguous_confirmed) {
      ambiguous_confirmed--;
      counted = true;
    } else {
      ambiguous_open--;
    }
  }
  if (timer_open(t)) {
    Order& o = orders[handle];
    if (t.cancel) o.cancel_expired = true;
    else o.request_expired = true;
  }
  t.inferred = true;
  t.infer_low = low;
  t.infer_high = high;
  if (t.reported == UINT64_MAX) t.reported = high;
  if (t.waiting) finish_timer(index, high);
  deadline_inferred++;
  report.debug("[%8llu] model: %s of handle %u reported between cycles %llu and %llu (%s)",
               (unsigned long long)high, t.cancel ? "cancel" : "request", handle, (unsigned long long)low,
               (unsigned long long)high, why);
  uint32_t detail = handle | (t.cancel ? 1u << 20 : 0);
  uint32_t kept = nonce;

  // The trip may be another candidate timer's, so its span covers them all
  trip_low = std::min(trip_low, low);
  trip_high = std::max(trip_high, high);
  report.debug("[%8llu] model: trip of account %d placed between cycles %llu and %llu", (unsigned long long)high,
               t.account, (unsigned long long)trip_low, (unsigned long long)trip_high);
  int slack = trip_low == trip_high ? 0 : int((trip_high - trip_low + 1) / 2 + 1);
  apply_trip(scope_of_account(t.account), CAUSE_DC_ACK_DEADLINE, trip_low + (trip_high - trip_low) / 2, detail, slack,
             true);
  closed.back().latest = trip_high;
  if (counted) nonce = kept;
}

// An account the block shows tripped while the model holds it armed was tripped by a report the ring watch lost
void Model::on_scope_state(int scope, int state, uint64_t cycle) {
  if (scope < kScopeAccountBase || scope >= kScopeSessionBase) return;
  if (state != SCOPE_TRIPPED || scopes[scope] != SCOPE_ARMED) return;
  int account = scope - kScopeAccountBase;
  uint64_t pass = account_last_pass[account];
  uint64_t floor = pass > 3 ? pass - 3 : 0;
  size_t best = SIZE_MAX;
  uint64_t union_low = UINT64_MAX, union_high = 0;
  for (size_t i = 0; i < timers.size(); i++) {
    const Timer& t = timers[i];
    if (!t.ambiguous || t.account != account || t.infer_high < floor) continue;
    union_low = std::min(union_low, std::max(t.infer_low, floor));
    union_high = std::max(union_high, std::min(t.infer_high, cycle));
    if (best == SIZE_MAX || t.due < timers[best].due) best = i;
  }
  if (best == SIZE_MAX) return;
  infer_report(best, std::max(timers[best].infer_low, floor), std::min(timers[best].infer_high, cycle),
               "SCOPE_STATE", union_low, union_high);
}

// A KILLED response for an account the model holds open means a report the ring watch did not see
void Model::infer_from_killed(int account, uint64_t cycle) {
  if (cycle < 2) return;
  uint64_t pass = account_last_pass[account];
  uint64_t floor = pass > 3 ? pass - 3 : 0;
  size_t best = SIZE_MAX;
  uint64_t best_low = 0, best_high = 0;
  uint64_t union_low = UINT64_MAX, union_high = 0;

  // Name the earliest due candidate, but any candidate may have made the trip
  auto consider = [&](size_t index, uint64_t low, uint64_t high) {
    low = std::max(low, floor);
    if (low > high) return;
    union_low = std::min(union_low, low);
    union_high = std::max(union_high, high);
    if (best != SIZE_MAX && timers[index].due >= timers[best].due) return;
    best = index;
    best_low = low;
    best_high = high;
  };
  uint64_t from = 0, to = 0;
  for (const auto& kv : unfinished) {
    if (kv.first > cycle - 2) break;
    const Timer& t = timers[kv.second];
    if (t.waiting && t.account == account && blind_overlap(t.due, cycle - 2, &from, &to))
      consider(kv.second, std::max(t.due, from), std::min(cycle - 2, to));
  }
  for (size_t i = 0; i < timers.size(); i++) {
    const Timer& t = timers[i];
    if (t.ambiguous && t.account == account) consider(i, t.infer_low, std::min(t.infer_high, cycle - 2));
  }
  if (best != SIZE_MAX) infer_report(best, best_low, best_high, "a KILLED response", union_low, union_high);
}

// Reports placed in a span that holds another trip's cycle, or overlaps another such span, may have stepped the
// nonce together with it
uint32_t Model::loose_shared() const {
  uint32_t shared = 0;
  for (size_t i = 0; i < loose_trips.size(); i++) {
    auto [low, high] = loose_trips[i];
    bool hit = loose_cycles.lower_bound(low) != loose_cycles.end() && *loose_cycles.lower_bound(low) <= high;
    for (size_t k = 0; k < loose_trips.size() && !hit; k++)
      hit = k != i && loose_trips[k].first <= high && loose_trips[k].second >= low;
    if (hit) shared++;
  }
  return shared;
}

// NONCE is read at the two-key reset. Reports of timers answered in a blind span may have stepped it
void Model::check_nonce(uint32_t read, uint64_t cycle) {
  uint32_t behind = (nonce - read) & 0xFFFFFF;
  uint32_t shared = loose_shared();
  loose_trips.clear();
  loose_cycles.clear();
  if (behind != 0 && behind <= shared) {
    report.info("[%8llu] NONCE is %u behind the model, so %u of the %u reports placed from the responses that could "
                "share a cycle with another trip did", (unsigned long long)cycle, behind, behind, shared);
    nonce = read;
    keys[0].valid = keys[1].valid = false;
    return;
  }
  uint32_t ahead = (read - nonce) & 0xFFFFFF;
  if (ahead == 0) return;
  if (ahead > ambiguous_open) {
    report.fail(cycle, "NONCE reads 0x%06x, model has 0x%06x", read, nonce);
    return;
  }
  report.info("[%8llu] NONCE is %u ahead of the model, so %u of the %u timers answered while the ring watch was blind "
              "were reported first", (unsigned long long)cycle, ahead, ahead, ambiguous_open);
  ambiguous_open -= ahead;
  ambiguous_confirmed += ahead;
  nonce = read;
  keys[0].valid = keys[1].valid = false;
}

// The block reported a missed deadline in this lane decision cycle
void Model::apply_report(uint32_t detail, int scope, uint64_t cycle) {
  uint32_t handle = detail & 0x3FFF;
  bool cancel = (detail >> 20) & 1;
  const char* kind = cancel ? "cancel" : "request";
  deadline_reports++;
  stats.reports_seen++;

  // The timer of that handle and kind started last before the report
  size_t found = SIZE_MAX;
  auto it = handle_timers.find(handle);
  if (it != handle_timers.end())
    for (size_t index : it->second)
      if (timers[index].cancel == cancel && timers[index].start < cycle) found = index;
  if (found == SIZE_MAX || (detail & ~0x103FFFu)) {
    report.fail(cycle, "missed-deadline trip of %s with detail 0x%08x names no %s timer that has started "
                "(Ack-deadline wheel)", scope_name(scope).c_str(), detail, kind);
    if (it != handle_timers.end())
      for (size_t index : it->second)
        report.info("  %s timer of token 0x%012llx started in cycle %llu", timers[index].cancel ? "cancel" : "request",
                    (unsigned long long)timers[index].token, (unsigned long long)timers[index].start);
    apply_trip(scope, CAUSE_DC_ACK_DEADLINE, cycle, detail);
    return;
  }
  Timer& t = timers[found];
  Order& o = orders[handle];
  {
    bool entry_free = !o.allocated || o.state == ORDER_FREE;
    int word = mem_meet(MEM_ENTRY, lane_of(handle), lane_index(handle), cycle, true, entry_free);
    if (word == MEM_UNCORRECTABLE)
      report.fail(cycle, "missed-deadline trip of handle %u, whose entry holds a double error, so the report must be "
                  "discarded (What an uncorrectable word does)", handle);
    if (word == MEM_CORRECTED && !entry_free) mem.write(MEM_ENTRY, lane_of(handle), lane_index(handle), cycle, true);
  }
  if (t.inferred) {
    if (cycle >= t.infer_low && cycle <= t.infer_high) return;

    // The placed report was another timer's of the same account, whose record was lost
    size_t other = SIZE_MAX;
    uint64_t from = 0, to = 0;
    for (size_t i = 0; i < timers.size() && other == SIZE_MAX; i++) {
      const Timer& u = timers[i];
      if (i == found || u.account != t.account || u.inferred) continue;
      if ((u.waiting && u.due <= t.infer_high && blind_overlap(u.due, t.infer_high, &from, &to)) ||
          (u.ambiguous && u.infer_low <= t.infer_high && u.infer_high >= t.infer_low))
        other = i;
    }
    if (other == SIZE_MAX) {
      report.fail(cycle, "missed-deadline report of the %s of handle %u in cycle %llu, outside cycles %llu to %llu, "
                  "where the responses placed it (Ack-deadline wheel)", kind, handle, (unsigned long long)cycle,
                  (unsigned long long)t.infer_low, (unsigned long long)t.infer_high);
      return;
    }
    Timer& u = timers[other];
    if (u.ambiguous) {
      u.ambiguous = false;
      if (ambiguous_confirmed) ambiguous_confirmed--;
      else ambiguous_open--;
    }
    if (timer_open(u)) {
      Order& uo = orders[token_handle(u.token)];
      if (u.cancel) uo.cancel_expired = true;
      else uo.request_expired = true;
    }
    u.inferred = true;
    u.infer_low = std::max(t.infer_low, u.due);
    u.infer_high = t.infer_high;
    if (u.reported == UINT64_MAX) u.reported = t.infer_high;
    if (u.waiting) finish_timer(other, t.infer_high);
    report.debug("[%8llu] model: placed report moved from handle %u to handle %u", (unsigned long long)cycle, handle,
                 token_handle(u.token));
    t.inferred = false;
    t.reported = UINT64_MAX;
    t.closed = UINT64_MAX;
    if (o.allocated && o.token == t.token) {
      if (t.cancel && o.cancels && o.cancel_start == t.start) o.cancel_expired = false;
      if (!t.cancel && o.request != REQ_NONE && o.request_start == t.start) o.request_expired = false;
    }
  }
  bool open = timer_open(t);
  if (cycle < t.due)
    report.fail(cycle, "missed-deadline report of the %s of handle %u in cycle %llu, %llu cycles before its due "
                "time %llu (start %llu plus ack timeout %llu) (Ack-deadline wheel)", kind, handle,
                (unsigned long long)cycle, (unsigned long long)(t.due - cycle), (unsigned long long)t.due,
                (unsigned long long)t.start, (unsigned long long)(t.due - t.start));
  else if (t.reported != UINT64_MAX)
    report.fail(cycle, "second missed-deadline report of the %s of handle %u, first in cycle %llu", kind, handle,
                (unsigned long long)t.reported);
  else if (t.stopped && cycle > t.closed + kStopGrace)
    report.fail(cycle, "missed-deadline report of the %s of handle %u, whose timer ACK_TIMEOUT stopped in cycle "
                "%llu (Ack-deadline wheel)", kind, handle, (unsigned long long)t.closed);
  else if (!open && !t.stopped)
    report.fail(cycle, "missed-deadline report of the %s of handle %u, which the lane had cleared in cycle %llu, so "
                "the lane must discard it (Ack-deadline wheel)", kind, handle, (unsigned long long)t.closed);
  else {
    // A report the wheel model has not placed yet is checked when it is placed
    if (t.placed) check_report_slot(t, cycle);
    if (!t.stopped && cycle - t.due > deadline_latest) deadline_latest = cycle - t.due;
  }
  report.debug("[%8llu] model: missed-deadline report of the %s of handle %u, due %llu", (unsigned long long)cycle,
               kind, handle, (unsigned long long)t.due);

  // Follow the block from its report cycle
  if (open) {
    if (cancel) o.cancel_expired = true;
    else o.request_expired = true;
    if (scope != scope_of_account(o.account))
      report.fail(cycle, "missed-deadline trip of handle %u names %s, the order's account is %d", handle,
                  scope_name(scope).c_str(), o.account);
  }
  t.reported = cycle;
  finish_timer(found, cycle);
  apply_trip(scope, CAUSE_DC_ACK_DEADLINE, cycle, detail);
}

// Table access

void Model::on_table_write(int port, int table, uint32_t index, const uint32_t data[8], bool error, uint64_t cycle) {
  bool want_error = table == 3 || port == SAFETY || (table == TABLE_SLOT && index >= kSlots) ||
                    (table == TABLE_SYMBOL && index >= kSymbols) || (table == TABLE_ORDER && index >= kHandles);
  if ((table == TABLE_ORDER || table == TABLE_SLOT) && !want_error) {
    Event e;
    e.port = table;
    e.addr = index;
    e.id = error;
    for (int i = 0; i < 8; i++) e.data[i] = data[i];
    if (table_decided && table_decided <= cycle) e.beats = {table_decided};
    table_decided = 0;
    push_event(cycle, EV_TABLE, e);
    return;
  }
  if (want_error != error)
    report.fail(cycle, "table %d write of entry %u from %s ended with error %d, expected %d (Table access)", table,
                index, port == DESK ? "desk" : "safety", error, want_error);
  if (error) return;
  Event e;
  e.port = table;
  e.addr = index;
  for (int i = 0; i < 8; i++) e.data[i] = data[i];
  push_event(cycle, EV_TABLE, e);
}

void Model::apply_table(int table, uint32_t index, const uint32_t* data, uint64_t cycle) {
  if (table == TABLE_SLOT) {
    SlotState& s = slots[index];
    s.long_limit = data[0];
    s.short_limit = data[1];
    s.position = int32_t(data[2]);
    s.account = data[5] & 0x1F;
    s.symbol = (data[5] >> 16) & 0xFFF;
  } else if (table == TABLE_SYMBOL) {
    SymbolState& s = symbols[index];
    s.band = data[1] & 0xFFFF;
    s.restricted = (data[1] >> 16) & 1;
    symbol_changed[index] = cycle;
  }
}

void Model::check_table_read(int table, uint32_t index, const uint32_t* data, bool error, uint64_t cycle,
                             const Order* before, uint64_t decided) {
  // An uncorrectable word returns its raw data with the error bit
  bool forwarded = false;
  bool in_range = (table == TABLE_SLOT && index < kSlots) || (table == TABLE_ORDER && index < kHandles);
  if (in_range && mem_table_result(table, index, decided ? decided : cycle, &forwarded) == MEM_UNCORRECTABLE) {
    if (!error)
      report.fail(cycle, "table %d read of entry %u, which holds a double error, ended without its error bit (What "
                  "an uncorrectable word does)", table, index);
    else
      check_raw_read(table, index, data, forwarded, cycle);
    return;
  }
  if (error) {
    report.fail(cycle, "table %d read of entry %u ended with an error", table, index);
    return;
  }
  auto field = [&](int lsb, int width) {
    uint64_t v = 0;
    for (int b = 0; b < width; b++) {
      int bit = lsb + b;
      v |= uint64_t((data[bit / 32] >> (bit % 32)) & 1) << b;
    }
    return v;
  };
  auto expect = [&](const char* name, uint64_t got, uint64_t want) {
    if (got != want)
      report.fail(cycle, "table %d entry %u: %s reads 0x%llx, model has 0x%llx (Table layouts)", table, index, name,
                  (unsigned long long)got, (unsigned long long)want);
  };
  if (table == TABLE_SLOT) {
    const SlotState& s = slots[index];
    expect("long_limit", field(0, 32), s.long_limit);
    expect("short_limit", field(32, 32), s.short_limit);
    expect("position", field(64, 32), uint32_t(s.position));
    expect("open_buy", field(96, 32), uint32_t(s.open_buy));
    expect("open_sell", field(128, 32), uint32_t(s.open_sell));
    expect("account", field(160, 5), s.account);
    expect("symbol", field(176, 12), s.symbol);
  } else if (table == TABLE_SYMBOL) {
    const SymbolState& s = symbols[index];
    expect("ref_price", field(0, 32), s.valid ? s.price : field(0, 32));
    expect("band_fraction", field(32, 16), s.band);
    expect("restricted", field(48, 1), s.restricted);
    expect("price_valid", field(49, 1), s.valid);
  } else if (table == TABLE_ORDER) {
    const Order& o = orders[index];
    if (!o.allocated || o.state == ORDER_FREE) {
      expect("state", field(216, 2), ORDER_FREE);
      expect("price_tracked", field(213, 1), 0);
      expect("new_price_tracked", field(214, 1), 0);
      if (!handle_uncertain) expect("generation", field(224, 10), o.generation);
      return;
    }
    expect("price", field(0, 32), o.price);
    expect("quantity", field(32, 32), o.qty);
    expect("filled", field(64, 32), o.filled);
    if (o.request == REQ_REPLACE) {
      expect("new_price", field(96, 32), o.new_price);
      expect("new_qty", field(128, 32), o.new_qty);
    }
    expect("slot", field(160, 13), o.slot);
    expect("symbol", field(176, 12), o.symbol);
    expect("account", field(192, 5), o.account);
    expect("port", field(200, 4), o.port);
    expect("session", field(208, 2), o.session);
    expect("side", field(212, 1), o.side);
    expect("price_tracked", field(213, 1), o.price_tracked);
    expect("new_price_tracked", field(214, 1), o.new_price_tracked);
    expect("state", field(216, 2), o.state);
    expect("request", field(218, 2), o.request);
    expect("bit 220", field(220, 1), 0);
    expect("cancel_gate", field(223, 1), o.cancel_gate);
    expect("cancels", field(234, 2), o.cancels);
    if (!before || field(221, 1) != before->request_expired)
      expect("request_expired", field(221, 1), o.request_expired);
    if (!before || field(222, 1) != before->cancel_expired)
      expect("cancel_expired", field(222, 1), o.cancel_expired);
    expect("generation", field(224, 10), o.generation);
  }
}

void Model::check_account_notional(int account, uint64_t buy, uint64_t sell, uint64_t cycle) {
  if (buy != account_open_buy[account] || sell != account_open_sell[account])
    report.fail(cycle, "account %d: open notional reads buy %llu sell %llu, model has buy %llu sell %llu", account,
                (unsigned long long)buy, (unsigned long long)sell, (unsigned long long)account_open_buy[account],
                (unsigned long long)account_open_sell[account]);
}

// Statistics counters

// Places open KILLED rejects by the order of one port's messages of one class and session, which are decided in
// arrival order. A later message decided in the lane by the stamp, or written dead by egress from a decision
// before it, means this one was decided earlier and passed. An earlier message decided 2 cycles before the stamp or
// later means this one was not decided before it, so the lane rejected it.
void Model::place_killed_by_order() {
  std::map<std::tuple<int, bool, int>, std::vector<int>> queues;
  bool open = false;
  for (const Sent& s : sent) {
    if (s.before_reset || !s.decided || s.intent.type == MSG_HEARTBEAT) continue;
    queues[std::make_tuple(s.port, s.intent.type == MSG_CANCEL, s.intent.session)].push_back(s.id);
    open |= s.killed_source == -1;
  }
  if (!open) return;
  auto killed = [&](const Sent& s) { return s.rsp.kind == RSP_REJECT && s.rsp.reason == RSN_KILLED; };
  auto in_lane = [&](const Sent& s) { return !killed(s) || s.killed_source == 0; };
  for (bool changed = true; changed;) {
    changed = false;
    for (auto& entry : queues) {
      std::vector<int>& ids = entry.second;
      std::stable_sort(ids.begin(), ids.end(),
                       [&](int a, int b) { return sent[a].first_cycle < sent[b].first_cycle; });
      for (size_t i = 0; i < ids.size(); i++) {
        Sent& s = sent[ids[i]];
        if (s.killed_source != -1) continue;
        uint64_t stamp = s.decision_cycle;
        int source = -1;
        for (size_t j = i + 1; j < ids.size() && source < 0; j++) {
          const Sent& later = sent[ids[j]];
          if ((in_lane(later) && later.decision_cycle <= stamp) ||
              (later.killed_source == 1 && later.decision_cycle <= stamp + 1))
            source = 1;
        }
        for (size_t j = 0; j < i && source < 0; j++) {
          const Sent& earlier = sent[ids[j]];
          if (in_lane(earlier) && earlier.decision_cycle + 2 >= stamp) source = 0;
        }
        if (source < 0) continue;
        s.killed_source = source;
        changed = true;
        int lane = s.intent.type == MSG_CANCEL ? lane_of(token_handle(s.intent.token)) : lane_of(s.intent.slot);
        stats.lane_extra[lane]--;
        if (source == 1) {
          stats.lane_ops[lane]++;
          stats.unwinds[lane]++;
        }
        report.debug("model: KILLED reject of port %d seq %u stamped %llu placed in %s by its queue order", s.port,
                     s.intent.seq, (unsigned long long)stamp, source ? "egress" : "the lane");
      }
    }
  }
}

void Model::check_lane_stats(const uint32_t lane_ops[kLanes], uint32_t paired, uint64_t cycle) {
  place_killed_by_order();
  // Add the walk reads
  uint64_t low[kLanes] = {stats.lane_ops[0], stats.lane_ops[1]};
  std::vector<std::string> open;
  uint32_t beside = 0;
  uint32_t open_passes = 0;
  uint32_t pass_reads = 0;
  for (const WalkEpisode& w : walks) {
    uint32_t reads[kLanes] = {};
    uint32_t range = 0;
    std::string why = walk_reads(w, cycle, reads, &range);
    if (!why.empty() && range) {
      open_passes++;
      pass_reads = range;
    }
    if (!why.empty()) open.push_back("walk from cycle " + std::to_string(w.start) + ": " + why);
    for (int lane = 0; lane < kLanes; lane++) low[lane] += reads[lane];
    beside += w.beside;
  }

  // One walk whose only open figure is its number of passes read pass_reads handles in each lane per pass
  bool passes_solved = false;
  if (open_passes == 1 && open.size() == 1) {
    uint64_t slack[kLanes];
    for (int lane = 0; lane < kLanes; lane++) slack[lane] = stats.lane_extra[lane] + waiting.size();
    for (uint64_t passes = 1; passes * pass_reads <= lane_ops[0] && !passes_solved; passes++) {
      bool fits = true;
      for (int lane = 0; lane < kLanes; lane++) {
        uint64_t expect = low[lane] + passes * pass_reads;
        fits &= lane_ops[lane] >= expect && lane_ops[lane] <= expect + slack[lane];
      }
      if (!fits) continue;
      passes_solved = true;
      for (int lane = 0; lane < kLanes; lane++) low[lane] += passes * pass_reads;
      report.info("[%8llu] lane statistics: the walk made %llu passes of %u reads in each lane",
                  (unsigned long long)cycle, (unsigned long long)passes, pass_reads);
    }
    if (!passes_solved)
      report.fail(cycle, "statistics: lane operations read %u and %u, which no number of walk passes of %u reads "
                  "in each lane beside the model's %llu and %llu gives (Statistics)", lane_ops[0], lane_ops[1],
                  pass_reads, (unsigned long long)low[0], (unsigned long long)low[1]);
    else
      open.clear();
  }

  // Reports still waiting for a lane slot may be selected before the read
  uint64_t open_reports = waiting.size();
  uint32_t placed = stats.reports_placed[0] + stats.reports_placed[1];
  uint64_t discarded = placed > stats.reports_seen ? placed - stats.reports_seen : 0;
  bool walk_open_reads =
      std::any_of(open.begin(), open.end(), [](const std::string& t) { return t.rfind("walk", 0) == 0; });

  // Passes that begin at handle 0 and run to the end cover 2 x max(U0, U1) handles, so without a late join or a
  // timeout the open walk reads are the same in both lanes and at least one pass of the counters at the start
  bool full_passes =
      std::none_of(walks.begin(), walks.end(), [](const WalkEpisode& w) { return w.late_join || w.timeout; });
  if (walk_open_reads && full_passes) {
    uint64_t least = 0;
    for (const WalkEpisode& w : walks) {
      uint32_t reads[kLanes] = {};
      uint32_t range = 0;
      if (!walk_reads(w, cycle, reads, &range).empty()) least += std::max(w.fresh[0], w.fresh[1]);
    }
    int64_t left[kLanes];
    for (int lane = 0; lane < kLanes; lane++) left[lane] = int64_t(lane_ops[lane]) - int64_t(low[lane]);
    int64_t difference = left[0] - left[1];
    int64_t slack[kLanes];
    for (int lane = 0; lane < kLanes; lane++) slack[lane] = int64_t(stats.lane_extra[lane] + waiting.size());
    if (difference < -slack[1] || difference > slack[0] || left[0] < int64_t(least) || left[1] < int64_t(least))
      report.fail(cycle, "statistics: lane operations read %u and %u, model counts %llu and %llu, which leaves walk "
                  "reads of %lld and %lld, but full passes read the same number in each lane, at least %llu "
                  "(Statistics)",
                  lane_ops[0], lane_ops[1], (unsigned long long)low[0], (unsigned long long)low[1],
                  (long long)left[0], (long long)left[1], (unsigned long long)least);
    else
      report.info("[%8llu] lane statistics: walk reads of %lld and %lld in the two lanes, from full passes",
                  (unsigned long long)cycle, (long long)left[0], (long long)left[1]);
  }
  for (int lane = 0; lane < kLanes; lane++)
    if (stats.lane_extra[lane])
      open.push_back(std::to_string(stats.lane_extra[lane]) + " KILLED rejects in lane " + std::to_string(lane) +
                     " from the lane or egress");
  for (int lane = 0; lane < kLanes; lane++) {
    uint64_t high = walk_open_reads ? UINT64_MAX : low[lane] + stats.lane_extra[lane] + open_reports;
    if (lane_ops[lane] < low[lane] || lane_ops[lane] > high)
      report.fail(cycle, "statistics: lane %d operations reads %u, model counts %llu%s (Statistics)", lane,
                  lane_ops[lane], (unsigned long long)low[lane],
                  high == low[lane] ? "" : high == UINT64_MAX ? " or more" : (" to " + std::to_string(high)).c_str());
  }

  // A walk read pairs only with a record or report that had its other lane to itself
  uint64_t paired_low = stats.paired;
  uint64_t paired_high = paired_low + stats.paired_extra + discarded + open_reports + beside;
  if (paired < paired_low || paired > paired_high)
    report.fail(cycle, "statistics: paired cycles reads %u, model counts %llu%s (Statistics)", paired,
                (unsigned long long)paired_low,
                paired_high == paired_low ? "" : (" to " + std::to_string(paired_high)).c_str());
  if (paired > std::min(lane_ops[0], lane_ops[1]))
    report.fail(cycle, "statistics: paired cycles reads %u, more than either lane's operations %u and %u (Statistics)",
                paired, lane_ops[0], lane_ops[1]);
  report.info("[%8llu] lane statistics: lane 0 %u, lane 1 %u, paired %u; model %llu, %llu, %u, with %u and %u unwinds "
              "and %zu walks", (unsigned long long)cycle, lane_ops[0], lane_ops[1], paired, (unsigned long long)low[0],
              (unsigned long long)low[1], stats.paired, stats.unwinds[0], stats.unwinds[1], walks.size());
  if (open.empty() && !open_reports)
    report.info("[%8llu] lane statistics: lane counts exact%s", (unsigned long long)cycle,
                paired_high == paired_low ? ", paired count exact" : ", paired count within the unseen selects");
  for (const std::string& t : open)
    report.info("[%8llu] lane statistics: not exact, %s (Statistics)", (unsigned long long)cycle, t.c_str());
}

void Model::check_stats(const uint32_t port_stats[][6], const uint32_t session_stats[][4], const uint32_t feed[4],
                        uint64_t cycle) {
  static const char* port_names[] = {"messages",   "acks", "rejects", "KILLED rejects", "SELF_MATCH rejects",
                                     "SELF_MATCH_DEPTH rejects"};
  static const char* session_names[] = {"messages sent", "echoes that matched the head", "echo trips",
                                        "gate cancels"};
  for (int p = 0; p < kPorts; p++)
    for (int i = 0; i < 6; i++)
      if (port_stats[p][i] != stats.port[p][i])
        report.fail(cycle, "statistics: port %d %s reads %u, model counts %u (Statistics)", p, port_names[i],
                    port_stats[p][i], stats.port[p][i]);
  for (int s = 0; s < kSessions; s++)
    for (int i = 0; i < 4; i++)
      if (session_stats[s][i] != stats.session[s][i])
        report.fail(cycle, "statistics: session %d %s reads %u, model counts %u (Statistics)", s, session_names[i],
                    session_stats[s][i], stats.session[s][i]);
  if (feed[0] != stats.dc_applied && feed[0] != stats.dc_applied + stats.dc_heartbeats)
    report.fail(cycle, "statistics: drop-copy records applied reads %u, model counts %u (%u with heartbeats)", feed[0],
                stats.dc_applied, stats.dc_applied + stats.dc_heartbeats);
  if (feed[1] != stats.dc_discarded)
    report.fail(cycle, "statistics: drop-copy records discarded reads %u, model counts %u", feed[1], stats.dc_discarded);
  if (feed[2] != stats.px_applied && feed[2] != stats.px_applied + stats.px_heartbeats)
    report.fail(cycle, "statistics: price records applied reads %u, model counts %u", feed[2], stats.px_applied);
  if (feed[3] != stats.px_gaps)
    report.fail(cycle, "statistics: price gaps reads %u, model counts %u", feed[3], stats.px_gaps);
}

// Event ring

void Model::check_ring(const std::vector<TripRecord>& records, uint32_t count, uint32_t lost, uint32_t status,
                       bool allow_loss, uint64_t cycle) {
  bool overflow = status & reg::STATUS_RING_OVERFLOW;
  if (overflow != (lost > 0))
    report.fail(cycle, "STATUS[3] reads %d with RING_LOST %u (Event ring)", overflow, lost);
  // Reports of both lanes can fill the ring's write rate, and every ring word read delays the writer. Reports
  // placed from the other ports carry no exact cycle and may bunch up in the replay, so they give no low bound
  if (lost && !allow_loss) {
    uint64_t low = 0, high = 0, cycles = 0;
    ring_loss_bounds(&low, &high, &cycles, true);
    if (deadline_inferred || deadline_ambiguous) low = 0;
    if (lost < low || lost > high)
      report.fail(cycle, "the event ring lost %u records, but the queue of 8 cycles with the ring reads loses %llu to "
                  "%llu (Event ring)", lost, (unsigned long long)low, (unsigned long long)high);
  }
  if (deadline_inferred || deadline_ambiguous || watch_lost) {
    check_ring_loose(records, count, lost, cycle);
    return;
  }

  // Every record generated is either written or counted as lost
  if (uint64_t(count) + lost != expected_ring.size())
    report.fail(cycle, "RING_COUNT %u plus RING_LOST %u is %llu, the model generated %zu records (Event ring)", count,
                lost, (unsigned long long)(uint64_t(count) + lost), expected_ring.size());

  auto matches = [&](const TripRecord& got, const Trip& want, uint64_t* want_tod) {
    // Lane causes are presented in the decision cycle, one cycle ahead of the others
    bool early = want.kind == 1 && lane_cause(want.cause);
    *want_tod = want.cycle + (early ? kRingDelay - 1 : kRingDelay) + tod_offset;
    bool tod_ok = want.kind == 1 ? (got.tod + want.slack >= *want_tod && got.tod <= *want_tod + want.slack)
                                 : (got.tod >= want.cycle + tod_offset && got.tod <= want.cycle + 8 + tod_offset);
    return got.scope == want.scope && got.cause == want.cause && got.kind == want.kind &&
           ring_detail_matches(got.detail, want) && tod_ok;
  };

  // Records read back are the last ones written, and with nothing lost they are the model's last ones
  uint64_t first_written = uint64_t(count) - records.size();
  if (lost == 0) {
    size_t n = std::min<size_t>(records.size(), expected_ring.size());
    size_t first = expected_ring.size() > records.size() ? expected_ring.size() - records.size() : 0;
    for (size_t i = 0; i < n; i++) {
      const TripRecord& got = records[i];
      const Trip& want = expected_ring[first + i];
      uint64_t want_tod = 0;
      if (got.serial != uint8_t(first_written + i) || !matches(got, want, &want_tod))
        report.fail(cycle,
                    "event ring record %zu: serial %u kind %d %s cause %s detail 0x%x tod %llu, model expects kind "
                    "%d %s cause %s detail 0x%x tod %llu (Event ring)",
                    first + i, got.serial, got.kind, scope_name(got.scope).c_str(), cause_name(got.cause),
                    got.detail, (unsigned long long)got.tod, want.kind, scope_name(want.scope).c_str(),
                    cause_name(want.cause), want.detail, (unsigned long long)want_tod);
    }
    return;
  }

  // With records lost, written record w is generated record g, where w <= g <= w + lost, in rising order
  size_t next = 0;
  size_t unmatched = 0;
  for (size_t i = 0; i < records.size(); i++) {
    const TripRecord& got = records[i];
    uint64_t written = first_written + i;
    if (got.serial != uint8_t(written))
      report.fail(cycle, "event ring record %llu has serial %u (Event ring)", (unsigned long long)written,
                  got.serial);
    size_t from = std::max<size_t>(next, written);
    size_t to = std::min<size_t>(expected_ring.size(), written + lost + 1);
    size_t found = to;
    uint64_t want_tod = 0;
    for (size_t g = from; g < to && found == to; g++)
      if (matches(got, expected_ring[g], &want_tod)) found = g;
    if (found == to) {
      // List the generated records near the first one that fails
      if (unmatched == 0 && i > 0)
        report.info("  previous record read: kind %d %s cause %s detail 0x%x tod %llu, matched generated %zu",
                    records[i - 1].kind, scope_name(records[i - 1].scope).c_str(), cause_name(records[i - 1].cause),
                    records[i - 1].detail, (unsigned long long)records[i - 1].tod, next - 1);
      if (unmatched == 0)
        for (size_t g = next > 12 ? next - 12 : 0; g < std::min(expected_ring.size(), next + 4); g++) {
          const Trip& want = expected_ring[g];
          matches(got, want, &want_tod);
          report.info("  generated record %zu: kind %d %s cause %s detail 0x%x tod %llu", g, want.kind,
                      scope_name(want.scope).c_str(), cause_name(want.cause), want.detail,
                      (unsigned long long)want_tod);
        }
      if (++unmatched <= 8)
        report.fail(cycle, "event ring record %llu (kind %d %s cause %s detail 0x%x tod %llu) is not among the "
                    "generated records %zu to %zu that follow the previous one in order (Event ring)",
                    (unsigned long long)written, got.kind, scope_name(got.scope).c_str(), cause_name(got.cause),
                    got.detail, (unsigned long long)got.tod, from, to);
      continue;
    }
    next = found + 1;
  }
  report.info("[%8llu] event ring: %zu records read back in generation order, %u lost, %u written",
              (unsigned long long)cycle, records.size() - unmatched, lost, count);
}

// With reports placed from the responses, missed-deadline records are matched by handle within their span, and
// reports of timers answered in a blind span may add records. Records the ring lost are the only ones that may
// be missing from the span read.
void Model::check_ring_loose(const std::vector<TripRecord>& records, uint32_t count, uint32_t lost, uint64_t cycle) {
  uint64_t low = expected_ring.size() + ambiguous_confirmed;
  uint64_t generated = uint64_t(count) + lost;
  if (generated < low || generated > low + ambiguous_open)
    report.fail(cycle, "RING_COUNT %u plus RING_LOST %u is %llu, model expects %llu to %llu (Event ring)", count, lost,
                (unsigned long long)generated, (unsigned long long)low, (unsigned long long)(low + ambiguous_open));
  if (records.empty()) return;
  auto want_tod = [&](const Trip& t) {
    bool early = t.kind == 1 && lane_cause(t.cause);
    return t.cycle + (early ? kRingDelay - 1 : kRingDelay) + tod_offset;
  };
  auto is_deadline = [](int kind, int cause) { return kind == 1 && cause == CAUSE_DC_ACK_DEADLINE; };
  uint64_t first_tod = records.front().tod, last_tod = records.back().tod;
  std::vector<bool> used(expected_ring.size(), false);
  std::vector<bool> matched(records.size(), false);
  size_t next_other = 0;
  uint64_t first_written = uint64_t(count) - records.size();
  for (size_t i = 0; i < records.size(); i++)
    if (records[i].serial != uint8_t(first_written + i))
      report.fail(cycle, "event ring record %llu has serial %u (Event ring)", (unsigned long long)(first_written + i),
                  records[i].serial);

  // Exact records first, then reports of answered timers, then placed reports, which name the earliest timer of
  // their account that fits and so are matched by account alone
  for (int pass = 0; pass < 3; pass++)
    for (size_t i = 0; i < records.size(); i++) {
      const TripRecord& got = records[i];
      if (matched[i]) continue;
      if (!is_deadline(got.kind, got.cause)) {
        if (pass) continue;
        for (size_t k = next_other; k < expected_ring.size() && !matched[i]; k++) {
          const Trip& want = expected_ring[k];
          if (used[k] || is_deadline(want.kind, want.cause)) continue;
          uint64_t tod = want_tod(want);
          bool tod_ok = want.kind == 1 ? (got.tod + want.slack >= tod && got.tod <= tod + want.slack)
                                       : (got.tod >= want.cycle + tod_offset && got.tod <= want.cycle + 8 + tod_offset);
          if (want.kind == got.kind && want.scope == got.scope && want.cause == got.cause &&
              ring_detail_matches(got.detail, want) && tod_ok) {
            used[k] = matched[i] = true;
            next_other = k + 1;
          }
        }
        continue;
      }
      if (pass == 1) {
        for (const Timer& t : timers)
          if (t.ambiguous && (token_handle(t.token) | (t.cancel ? 1u << 20 : 0)) == got.detail &&
              got.tod >= t.infer_low + 1 + tod_offset && got.tod <= t.infer_high + 1 + tod_offset)
            matched[i] = true;
        continue;
      }
      for (size_t k = 0; k < expected_ring.size() && !matched[i]; k++) {
        const Trip& want = expected_ring[k];
        if (used[k] || !is_deadline(want.kind, want.cause) || want.scope != got.scope ||
            (pass == 0 && !ring_detail_matches(got.detail, want)) || (pass == 2 && !want.placed))
          continue;
        uint64_t tod = want_tod(want);
        if (got.tod + want.slack >= tod && got.tod <= tod + want.slack) used[k] = matched[i] = true;
      }
    }
  for (size_t i = 0; i < records.size(); i++) {
    const TripRecord& got = records[i];
    if (matched[i]) continue;
    report.fail(cycle, "event ring record serial %u: kind %d %s cause %s detail 0x%x tod %llu matches no record the "
                "model expects (Event ring)", got.serial, got.kind, scope_name(got.scope).c_str(),
                cause_name(got.cause), got.detail, (unsigned long long)got.tod);
  }

  // Every expected record well inside the span read must be there, unless RING_LOST counts it
  std::vector<size_t> missing;
  for (size_t k = 0; k < expected_ring.size(); k++) {
    const Trip& want = expected_ring[k];
    uint64_t tod = want_tod(want);
    if (used[k] || want.placed || tod < first_tod + want.slack + 8 || tod + want.slack + 8 > last_tod) continue;
    missing.push_back(k);
  }
  if (missing.size() <= lost) {
    if (!missing.empty())
      report.info("[%8llu] event ring: %zu expected records missing from the span read, within RING_LOST %u",
                  (unsigned long long)cycle, missing.size(), lost);
    return;
  }
  if (lost)
    report.fail(cycle, "event ring misses %zu expected records in the span read, but RING_LOST is %u (Event ring)",
                missing.size(), lost);
  for (size_t k : missing) {
    const Trip& want = expected_ring[k];
    report.fail(cycle, "event ring has no record of kind %d %s cause %s detail 0x%x near tod %llu (Event ring)",
                want.kind, scope_name(want.scope).c_str(), cause_name(want.cause), want.detail,
                (unsigned long long)want_tod(want));
  }
}

// Inhibit outputs

int Model::live_orders_in_scope(int scope, int skip_session, int only_session,
                                std::vector<uint64_t>* tokens) const {
  int count = 0;
  for (const auto& o : orders) {
    if (!o.allocated || o.state != ORDER_LIVE || !o.walk_cancels()) continue;
    if (o.session == skip_session || (only_session >= 0 && o.session != only_session)) continue;
    bool in = scope == kScopeGlobal || scope == scope_of_port(o.port) || scope == scope_of_account(o.account) ||
              scope == scope_of_session(o.session);
    if (in && tokens) tokens->push_back(o.token);
    if (in && ++count <= 10)
      report.info("  live without a cancel: handle %u port %d session %d request %d", token_handle(o.token), o.port,
                  o.session, o.request);
  }
  return count;
}

// Every high period of session_inhibit after initialization lies in a trip of the session or global scope, and
// every inhibit-only trip raises it within a cycle of the scope state
void Model::check_inhibit(uint64_t init_done, uint64_t now) {
  for (int s = 0; s < kSessions; s++) {
    struct Period {
      uint64_t from, to;
      bool must;
    };
    std::vector<Period> tripped;
    for (int scope : {scope_of_session(s), kScopeGlobal}) {
      for (size_t i = 0; i < closed.size(); i++) {
        const auto& c = closed[i];
        if (c.scope != scope || c.state != SCOPE_TRIPPED) continue;
        uint64_t end = now;
        for (size_t j = i + 1; j < closed.size(); j++)
          if (closed[j].scope == scope && closed[j].state != SCOPE_TRIPPED) {
            end = closed[j].cause;
            break;
          }
        tripped.push_back({c.cause + kLaneKillDelay, end, kill_action[scope] == 0});
      }
    }
    bool level = false;
    uint64_t rose = 0;
    // A high period must lie in the union of the trip periods, with a few cycles of slack at each end
    auto high_ok = [&](uint64_t from, uint64_t to) {
      uint64_t at = from;
      bool moved = true;
      while (moved) {
        moved = false;
        for (const auto& t : tripped)
          if (at + 1 >= t.from && at <= t.to + 4 && t.to + 6 > at) {
            at = t.to + 6;
            moved = true;
          }
        if (at >= to) return true;
      }
      return false;
    };
    for (const auto& ch : inhibit_log) {
      if (ch.session != s || ch.cycle <= init_done) continue;
      if (ch.level && !level) rose = ch.cycle;
      if (!ch.level && level && !high_ok(rose, ch.cycle))
        report.fail(ch.cycle, "session_inhibit[%d] was high from cycle %llu with no trip of its scopes (Hardware "
                    "inhibit outputs)", s, (unsigned long long)rose);
      level = ch.level;
    }
    if (level && !high_ok(rose, now))
      report.fail(now, "session_inhibit[%d] high from cycle %llu with no trip of its scopes", s,
                  (unsigned long long)rose);
    for (const auto& t : tripped) {
      if (!t.must || t.to < t.from + 4) continue;
      bool high_at = false;
      bool lvl = false;
      for (const auto& ch : inhibit_log) {
        if (ch.session != s) continue;
        if (ch.cycle > t.from + 1) break;
        lvl = ch.level;
      }
      high_at = lvl;
      if (!high_at)
        report.fail(t.from, "session_inhibit[%d] not high by cycle %llu, one after the scope state (Hardware inhibit "
                    "outputs)", s, (unsigned long long)(t.from + 1));
    }
  }
}

void Model::on_inhibit(int session, bool level, uint64_t cycle) {
  inhibit_log.push_back({session, level, cycle});
}

// Final checks

void Model::check_kill_bound(uint64_t upto) {
  for (const auto& rec : egress_log) {
    if (rec.checked || rec.start >= upto) continue;
    if (rec.type == MSG_GATE_CANCEL) continue;
    std::vector<int> sc{scope_of_session(rec.session), kScopeGlobal};
    int account = -1;
    bool order = rec.type != MSG_CANCEL;
    if (rec.sent_id >= 0) {
      const Sent& s = sent[rec.sent_id];
      sc.push_back(scope_of_port(s.port));
      account = s.intent.type == MSG_CANCEL ? s.cancel_account : s.intent.account;
      if (account >= 0) sc.push_back(scope_of_account(account));
    }
    for (int x : sc) {
      for (const auto& c : closed) {
        if (c.scope != x) continue;
        if (!(c.state == SCOPE_TRIPPED || (order && c.state == SCOPE_CANCEL_ONLY))) continue;
        // A placed trip is checked from the latest cycle its cause can have taken
        if (rec.start <= (c.placed ? c.latest : c.cause) + kKillBound) continue;
        // Open again before the start?
        bool reopened = false;
        for (const auto& d : closed)
          if (d.scope == x && d.cause > c.cause && d.cause <= rec.start &&
              (d.state == SCOPE_ARMED || (d.state == SCOPE_CANCEL_ONLY && !order)))
            reopened = true;
        if (!reopened) {
          uint64_t from = c.placed ? c.latest : c.cause;
          report.fail(rec.start, "kill bound: %s on session %d started %llu cycles after %s closed%s (Kill bound)",
                      type_name(rec.type), rec.session, (unsigned long long)(rec.start - from),
                      scope_name(x).c_str(), c.placed ? " at the latest cycle the responses allow" : "");
          if (rec.sent_id >= 0)
            report.info("  port %d seq %u, cause cycle %llu", sent[rec.sent_id].port,
                        sent[rec.sent_id].intent.seq, (unsigned long long)from);
          break;
        }
      }
    }
  }
  for (auto& rec : egress_log)
    if (rec.start < upto) rec.checked = true;
}

void Model::final_check(uint64_t now) {
  settle(now);
  for (const auto& pass : hidden_passes)
    report.fail(pass.cycle, "lane decision: port %d %s seq %u got ORDER_STATE, model expects ack, and no earlier "
                "message of its order was killed on egress (Lane reject reasons)", sent[pass.id].port,
                type_name(sent[pass.id].intent.type), sent[pass.id].intent.seq);
  for (int p = 0; p < kPorts; p++) {
    for (int id : framer_pending[p])
      if (sent[id].expects_response)
        report.fail(now, "port %d: no framer reject for malformed message seq %u (reason %s)", p, sent[id].framer_seq,
                    reason_name(sent[id].framer_reason));
    for (auto& kv : lane_pending[p])
      if (sent[kv.second].expects_response)
        report.fail(now, "port %d: no response for %s seq %u", p, type_name(sent[kv.second].intent.type), kv.first);
  }
  for (const auto& s : sent) {
    if (s.before_reset || !s.responded || s.rsp.kind != RSP_ACK) continue;
    if (!s.egressed) report.fail(now, "port %d seq %u was acknowledged but never sent", s.port, s.intent.seq);
  }
  for (const auto& s : sent)
    if (!s.before_reset && s.egressed && !(s.responded && s.rsp.kind == RSP_ACK))
      report.fail(now, "port %d seq %u was sent on session %d without an ack", s.port, s.intent.seq, s.egress_session);

  // Messages of one port, class and session are decided in arrival order
  std::map<std::tuple<int, int, int>, uint64_t> last_decision;
  for (const auto& s : sent) {
    if (s.before_reset || !s.responded || s.framer_reject ||
        (s.rsp.kind == RSP_REJECT && s.rsp.reason == RSN_KILLED))
      continue;
    auto key = std::make_tuple(s.port, s.intent.type == MSG_CANCEL ? 1 : 0, s.intent.session);
    auto it = last_decision.find(key);
    if (it != last_decision.end() && s.decision_cycle < it->second)
      report.fail(s.decision_cycle, "port %d: %s seq %u was decided before an earlier message of its class and "
                  "session (Message order)", s.port, type_name(s.intent.type), s.intent.seq);
    last_decision[key] = s.decision_cycle;
  }

  // Sent in arrival order per port, class and session, and acknowledged no earlier than the start
  std::map<std::tuple<int, int, int>, uint64_t> last_start;
  for (const auto& s : sent) {
    if (s.before_reset || !s.egressed) continue;
    if (s.responded && s.rsp.kind == RSP_ACK && s.rsp_cycle < s.egress_start)
      report.fail(s.rsp_cycle, "port %d seq %u: ack arrived before the message started on egress", s.port,
                  s.intent.seq);
    auto key = std::make_tuple(s.port, s.intent.type == MSG_CANCEL ? 1 : 0, s.egress_session);
    auto it = last_start.find(key);
    if (it != last_start.end() && s.egress_start < it->second)
      report.fail(s.egress_start, "port %d: %s seq %u started before an earlier message of its class and session "
                  "(Message order)", s.port, type_name(s.intent.type), s.intent.seq);
    last_start[key] = s.egress_start;
  }

  // Egress order per session follows the lane decisions
  uint64_t last[kSessions] = {};
  for (const auto& rec : egress_log) {
    if (rec.sent_id < 0) continue;
    const Sent& s = sent[rec.sent_id];
    if (!s.responded || s.rsp.kind != RSP_ACK) continue;
    if (s.decision_cycle < last[rec.session])
      report.fail(rec.start, "egress %d: port %d seq %u sent after a message decided later", rec.session, s.port,
                  s.intent.seq);
    last[rec.session] = s.decision_cycle;
  }
  check_kill_bound(UINT64_MAX);
  smp_final_check(now);
  settle_skips(now);
  report.info("[%8llu] model: lane decisions %llu in lane 0, %llu in lane 1, %llu cycles with two, %llu of them "
              "replayed in both orders, %llu not replayed", (unsigned long long)now,
              (unsigned long long)lane_decisions[0], (unsigned long long)lane_decisions[1],
              (unsigned long long)paired_decisions, (unsigned long long)pair_replays,
              (unsigned long long)pair_skipped);
}

// Self-match prevention

uint32_t Model::smp_accounts_at(uint64_t cycle) const {
  uint32_t mask = 0;
  for (const auto& v : smp_history) {
    if (v.from > cycle) break;
    mask = v.mask;
  }
  return mask;
}

std::vector<LadderLevel> Model::smp_ladder(int symbol, int side) const {
  std::vector<LadderLevel> levels;
  const auto& ladder = ladders[2 * symbol + side];
  if (side == 0) {
    for (auto it = ladder.rbegin(); it != ladder.rend(); ++it) levels.push_back({it->first, it->second});
  } else {
    for (const auto& kv : ladder) levels.push_back({kv.first, kv.second});
  }
  return levels;
}

// A buy at price crosses a sell at or below it, a sell a buy at or above it
bool Model::ladder_crosses(const std::map<uint32_t, uint32_t>& opposite, int side, uint32_t price) const {
  if (opposite.empty()) return false;
  return side == 0 ? opposite.begin()->first <= price : opposite.rbegin()->first >= price;
}

// Prices that new orders and replaces killed on egress, or still unanswered, may hold in the block's ladders of
// one symbol at some cycle from..to. Such a message passed the lane between its last beat and its KILLED stamp,
// and its unwind comes some cycles after the stamp. A killed replace may also have kept its order's price
// tracked past a fill that finished the order in the model.
std::vector<Model::SmpGhost> Model::smp_ghosts(uint64_t from, uint64_t to, int symbol, int exclude) const {
  std::vector<SmpGhost> ghosts;
  auto participated = [&](int account, uint64_t low, uint64_t high) {
    for (size_t i = 0; i < smp_history.size(); i++) {
      uint64_t until = i + 1 < smp_history.size() ? smp_history[i + 1].from : UINT64_MAX;
      if (until > low && smp_history[i].from <= high && ((smp_history[i].mask >> account) & 1)) return true;
    }
    return false;
  };
  auto consider = [&](const Sent& g, uint64_t end) {
    const Msg& m = g.intent;
    if (g.id == exclude || m.symbol != symbol || g.before_reset) return;
    uint64_t begin = g.last_cycle + 8;
    if (begin > to || end < from) return;
    if (!participated(m.account, begin, std::min(end, to))) return;
    SmpGhost ghost;
    ghost.id = g.id;
    ghost.symbol = m.symbol;
    ghost.side = m.side;
    ghost.prices.push_back(m.price);
    if (m.type == MSG_REPLACE) {
      const Order& o = orders[token_handle(m.token)];
      if (o.allocated && o.token == m.token) ghost.prices.push_back(o.price);
    }
    ghosts.push_back(ghost);
  };
  for (int id : smp_killed) consider(sent[id], sent[id].decision_cycle + 64);
  for (int p = 0; p < kPorts; p++)
    for (const auto& kv : lane_pending[p]) {
      const Sent& g = sent[kv.second];
      if (g.intent.type == MSG_NEW || g.intent.type == MSG_REPLACE) consider(g, UINT64_MAX);
    }
  return ghosts;
}

Model::SmpPrediction Model::smp_predict(const Sent& s, uint64_t cycle) const {
  SmpPrediction r;
  const Msg& m = s.intent;
  if ((m.type != MSG_NEW && m.type != MSG_REPLACE) || !smp_participates(m.account, select_of(cycle))) return r;
  const Order* entry = nullptr;
  if (m.type == MSG_REPLACE) {
    if (lane_of(m.slot) != lane_of(token_handle(m.token))) return r;
    const Order& o = orders[token_handle(m.token)];
    bool current = epoch_written && token_epoch(m.token) == epoch && o.allocated && o.state != ORDER_FREE &&
                   o.generation == token_generation(m.token);
    if (!current) return r;
    entry = &o;
  }
  r.applies = true;
  r.adds = !entry || !(entry->price_tracked && entry->price == m.price);
  const auto& own = ladders[2 * m.symbol + m.side];
  const auto& opposite = ladders[2 * m.symbol + 1 - m.side];
  bool cross = ladder_crosses(opposite, m.side, m.price);
  bool full = r.adds && !own.count(m.price) && int(own.size()) >= opt.smp_levels;
  r.exact = cross ? RSN_SELF_MATCH : full ? RSN_SELF_MATCH_DEPTH : RSN_NONE;

  // Any subset of the unseen prices may have been in the ladders at the decision
  std::vector<SmpGhost> ghosts = smp_ghosts(cycle, cycle, m.symbol, s.id);
  if (ghosts.empty()) return r;
  std::map<uint32_t, uint32_t> own_all = own, opposite_all = opposite;
  for (const auto& g : ghosts) {
    bool crosses = false, takes_level = false;
    for (uint32_t price : g.prices) {
      (g.side == m.side ? own_all : opposite_all)[price]++;
      if (g.side != m.side && (m.side == 0 ? price <= m.price : price >= m.price)) crosses = true;
      if (g.side == m.side && price != m.price && !own.count(price)) takes_level = true;
    }
    if (crosses) r.cross_ghosts.push_back(g.id);
    if (takes_level) r.depth_ghosts.push_back(g.id);
  }
  r.allow_cross = ladder_crosses(opposite_all, m.side, m.price);
  own_all.erase(m.price);
  r.allow_depth = !cross && r.adds && !own.count(m.price) && int(own_all.size()) >= opt.smp_levels;
  return r;
}

// Applies the difference between an entry's tracked prices before an operation and after it
void Model::smp_apply(Order& o, uint32_t handle, bool price_tracked, bool new_price_tracked, uint32_t price,
                      uint32_t new_price, uint64_t cycle) {
  if (o.state != ORDER_LIVE) o.price_tracked = o.new_price_tracked = false;
  if (o.price_tracked && o.new_price_tracked && o.price == o.new_price)
    report.fail(cycle, "model: handle %u tracks its price %u twice", handle, o.price);
  std::map<uint32_t, int> delta;
  if (price_tracked) delta[price]--;
  if (new_price_tracked) delta[new_price]--;
  if (o.price_tracked) delta[o.price]++;
  if (o.new_price_tracked) delta[o.new_price]++;
  bool changed = false;
  for (const auto& kv : delta) {
    if (!kv.second) continue;
    ladder_change(o.symbol, o.side, kv.first, kv.second, cycle);
    changed = true;
  }
  int key = 2 * o.symbol + o.side;
  if (o.price_tracked || o.new_price_tracked) tracked_handles[key].insert(handle);
  else tracked_handles[key].erase(handle);
  if (!changed) return;

  // More distinct prices than levels means the block admitted a price its ladder had no room for
  if (int(ladders[key].size()) > opt.smp_levels)
    report.fail(cycle, "self-match: the %s ladder of symbol %d holds %zu distinct prices after handle %u, more than "
                "SMP_LEVELS %d (Ladders)", o.side ? "sell" : "buy", o.symbol, ladders[key].size(), handle,
                opt.smp_levels);

  // Keep the states a readback in flight may see
  auto& states = ladder_states[key];
  states.push_back(LadderState{cycle, smp_ladder(o.symbol, o.side)});
  while (states.size() > 2 && states[1].cycle + 8192 < processed_until) states.pop_front();
}

void Model::ladder_change(int symbol, int side, uint32_t price, int delta, uint64_t cycle) {
  auto& ladder = ladders[2 * symbol + side];
  uint32_t& count = ladder[price];
  if (delta < 0 && count < uint32_t(-delta)) {
    report.fail(cycle, "model: removal of price %u from the %s ladder of symbol %d, which holds it %u times", price,
                side ? "sell" : "buy", symbol, count);
    ladder.erase(price);
    return;
  }
  count += delta;
  if (count > uint32_t(kHandles))
    report.fail(cycle, "model: price %u of the %s ladder of symbol %d counts %u entries, more than HANDLE_DEPTH",
                price, side ? "sell" : "buy", symbol, count);
  if (delta > 0) smp.inserts += delta;
  else smp.removals += -delta;
  if (count == 0) ladder.erase(price);
}

// Counts a self-match reject of an in-contract port that another port's tracked order caused
void Model::smp_attribute(const Sent& s, int reason) {
  const Msg& m = s.intent;
  int side = reason == RSN_SELF_MATCH ? 1 - m.side : m.side;
  for (uint32_t h : tracked_handles[2 * m.symbol + side]) {
    const Order& o = orders[h];
    if (o.port == s.port) continue;
    if (reason == RSN_SELF_MATCH) {
      auto crosses = [&](uint32_t price) { return m.side == 0 ? price <= m.price : price >= m.price; };
      if (!((o.price_tracked && crosses(o.price)) || (o.new_price_tracked && crosses(o.new_price)))) continue;
    }
    smp.foreign[s.port]++;
    return;
  }
}

// A message named by a doubt is decided. Only a KILLED reject stamped when a scope of the message has just closed
// can come from egress after a lane pass: marking is stamped in the cycle the lane first sees the scope closed, a
// dead write at the FIFO write at most one cycle later, and the lane rejects everything of a scope closed before that.
bool Model::killed_after_pass(const Sent& s) const {
  uint64_t cycle = s.decision_cycle;
  if (!s.decided || s.rsp.kind != RSP_REJECT || s.rsp.reason != RSN_KILLED || cycle < 2) return false;
  const Msg& m = s.intent;
  bool uncertain = false;
  bool open = true;
  for (int scope : {scope_of_port(s.port), scope_of_session(m.session), kScopeGlobal, scope_of_account(m.account)})
    if (scope_state_at(scope, cycle - 2, &uncertain) != SCOPE_ARMED) open = false;
  return open || uncertain;
}

// Keeps a doubt until one of its messages is decided, settling it at once by those decided already
void Model::smp_doubt(SmpDoubt doubt) {
  std::vector<int> open;
  for (int id : doubt.ghosts) {
    if (!sent[id].decided) {
      open.push_back(id);
      continue;
    }
    if (killed_after_pass(sent[id])) {
      smp.uncertain++;
      report.debug("[%8llu] model: %s, explained by port %d seq %u killed on egress", (unsigned long long)doubt.cycle,
                   doubt.what.c_str(), sent[id].port, sent[id].intent.seq);
      return;
    }
  }
  if (open.empty()) {
    if (doubt.id >= 0) mismatches++;
    report.fail(doubt.cycle, "self-match: %s, and no message that could have held a price then was killed on egress "
                "(Self-match prevention)", doubt.what.c_str());
    return;
  }
  doubt.ghosts = open;
  smp_doubts.push_back(doubt);
}

void Model::smp_resolve(const Sent& s, uint64_t cycle) {
  if (smp_doubts.empty()) return;
  bool possible = killed_after_pass(s);
  for (size_t i = 0; i < smp_doubts.size();) {
    SmpDoubt& d = smp_doubts[i];
    auto it = std::find(d.ghosts.begin(), d.ghosts.end(), s.id);
    if (it == d.ghosts.end()) {
      i++;
      continue;
    }
    d.ghosts.erase(it);
    if (possible) {
      smp.uncertain++;
      report.debug("[%8llu] model: %s, explained by port %d seq %u killed on egress", (unsigned long long)cycle,
                   d.what.c_str(), s.port, s.intent.seq);
      smp_doubts.erase(smp_doubts.begin() + i);
      continue;
    }
    if (d.ghosts.empty()) {
      if (d.id >= 0) mismatches++;
      report.fail(d.cycle, "self-match: %s, and no message that could have held a price then was killed on egress "
                  "(Self-match prevention)", d.what.c_str());
      smp_doubts.erase(smp_doubts.begin() + i);
      continue;
    }
    i++;
  }
}

void Model::check_ladder_read(uint32_t index, const uint32_t data[8], bool error, uint64_t go_cycle,
                              uint64_t done_cycle) {
  Event e;
  e.addr = index;
  e.id = error;
  for (int i = 0; i < 8; i++) e.data[i] = data[i];
  e.beats = {go_cycle, done_cycle};
  push_event(std::max(done_cycle, processed_until), EV_LADDER_READ, e);
}

// A table 3 read may have reached the lane in any cycle from its go write to the read that found it done
void Model::apply_ladder_read(const Event& e) {
  smp.reads++;
  uint32_t index = e.addr;
  int symbol = index & 0xFFF;
  int side = (index >> 12) & 1;
  bool counts = (index >> 13) & 1;
  bool want_error = symbol >= kSymbols;
  if (bool(e.id) != want_error)
    report.fail(e.cycle, "table 3 read of index 0x%04x ended with error %d, expected %d (Table access)", index, e.id,
                want_error);
  if (e.id) return;
  uint64_t go = e.beats[0], done = e.beats[1];
  const auto& states = ladder_states[2 * symbol + side];
  std::vector<std::vector<LadderLevel>> candidates;
  candidates.push_back({});
  for (const auto& st : states) {
    if (st.cycle <= go) candidates[0] = st.levels;
    else if (st.cycle < done) candidates.push_back(st.levels);
  }
  auto matches = [&](const std::vector<LadderLevel>& levels) {
    for (int i = 0; i < kSmpLevelsMax; i++) {
      uint32_t want = 0;
      if (i < int(levels.size()) && i < opt.smp_levels) want = counts ? levels[i].count : levels[i].price;
      if (e.data[i] != want) return false;
    }
    return true;
  };
  for (const auto& c : candidates)
    if (matches(c)) return;

  std::string got;
  for (int i = 0; i < kSmpLevelsMax; i++) got += " " + std::to_string(e.data[i]);

  // The block's ladder may also have held the price of a message killed on egress
  SmpDoubt doubt;
  for (const auto& g : smp_ghosts(go, done, symbol, -1))
    if (g.side == side) doubt.ghosts.push_back(g.id);
  if (!doubt.ghosts.empty()) {
    smp.reads_skipped++;
    doubt.cycle = e.cycle;
    doubt.what = std::string("table 3 read of the ") + (side ? "sell" : "buy") + " ladder of symbol " +
                 std::to_string(symbol) + (counts ? " counts" : " prices") + got;
    smp_doubt(doubt);
    return;
  }
  report.fail(e.cycle, "table 3: %s ladder of symbol %d reads %s%s, which matches no state of the model from cycle "
              "%llu to %llu (Reading the ladders)", side ? "sell" : "buy", symbol, counts ? "counts" : "prices",
              got.c_str(), (unsigned long long)go, (unsigned long long)done);
  for (const auto& c : candidates) {
    std::string text;
    for (const auto& level : c) text += " " + std::to_string(level.price) + "x" + std::to_string(level.count);
    report.info("  model state:%s", text.empty() ? " empty" : text.c_str());
  }
}

// Rebuilds every ladder from the order entries and compares it with the one kept along the way
void Model::smp_final_check(uint64_t now) {
  for (const auto& d : smp_doubts)
    report.fail(d.cycle, "self-match: %s, and the messages that could explain it were never decided", d.what.c_str());
  std::vector<std::map<uint32_t, uint32_t>> rebuilt(2 * kSymbols);
  int errors = 0;
  for (uint32_t h = 0; h < uint32_t(kHandles); h++) {
    const Order& o = orders[h];
    if (!o.allocated) continue;
    if (o.state != ORDER_LIVE && (o.price_tracked || o.new_price_tracked) && errors++ < 8)
      report.fail(now, "model: handle %u is %s with a tracked price", h, o.state == ORDER_FREE ? "free" : "finished");
    if (o.state != ORDER_LIVE) continue;
    if (o.price_tracked) rebuilt[2 * o.symbol + o.side][o.price]++;
    if (o.new_price_tracked) rebuilt[2 * o.symbol + o.side][o.new_price]++;
  }
  for (int key = 0; key < 2 * kSymbols; key++)
    if (rebuilt[key] != ladders[key] && errors++ < 8)
      report.fail(now, "model: the %s ladder of symbol %d differs from the tracked prices of its entries",
                  key % 2 ? "sell" : "buy", key / 2);
}

// Helpers for traffic

const Order* Model::order_by_token(uint64_t token) const {
  const Order& o = orders[token_handle(token)];
  if (!o.allocated || o.token != token) return nullptr;
  return &o;
}

std::vector<uint64_t> Model::live_tokens(int port) const {
  std::vector<uint64_t> tokens;
  for (size_t h = 0; h < size_t(allocated_high) && tokens.size() < 64; h++) {
    const Order& o = orders[h];
    if (o.allocated && o.state == ORDER_LIVE && o.port == port) tokens.push_back(o.token);
  }
  return tokens;
}

void Model::fill_from_slot(Msg* m, Rng& rng) const {
  const SlotState& slot = slots[m->slot];
  m->account = slot.account;
  m->symbol = slot.symbol;
  const SymbolState& sym = symbols[slot.symbol];
  uint32_t ref = sym.price ? sym.price : 1000;
  uint32_t band = uint32_t((uint64_t(ref) * sym.band) >> 16);
  int64_t offset = std::uniform_int_distribution<int64_t>(-int64_t(band), int64_t(band))(rng);
  m->price = uint32_t(int64_t(ref) + offset);
  m->qty = std::uniform_int_distribution<uint32_t>(1, 20)(rng);
}

}  // namespace pl
