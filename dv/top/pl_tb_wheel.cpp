// Ack-deadline wheel model

#include "pl_tb_wheel.h"

#include <algorithm>

namespace pl {

namespace {

constexpr uint64_t kTickCycles = 256;
constexpr uint64_t kBuckets = 1024;
constexpr uint64_t kReportQueue = 4;
// Each lane's wheel times the two timers of each of its HANDLE_DEPTH/2 handles, 4 words per cycle
constexpr uint64_t kSweepCycles = kHandles / 4;
constexpr uint64_t kReportDecision = 6;

// Lane stages after select in which an operation holds its handle, and the last cycle after a report's first
// offer that an unseen operation on its handle can still hold
constexpr uint64_t kHandleStages = 4;
constexpr uint64_t kHiddenReach = kHandleStages - 1;

// Cycles before a possible select in which an order table command or an unwind on the report's handle can still
// be waiting
constexpr uint64_t kCommandReach = 64;
constexpr uint64_t kUnwindReach = 16;

// Cycles behind the harness that a start may still be unseen, because its last beat has not left
constexpr uint64_t kInputLag = 64;

uint16_t lap_of(uint64_t tick) { return uint16_t(tick / kBuckets); }

// Lap a is after lap b when (a - b) mod 2^16 lies from 1 to 2^15 - 1
bool lap_after(uint16_t a, uint16_t b) {
  uint16_t distance = uint16_t(a - b);
  return distance >= 1 && distance <= 0x7FFF;
}

}  // namespace

// Inputs

void Wheel::reset() {
  released = false;
  timeouts.clear();
  for (auto& q : starts) q.clear();
  arriving.clear();
  unlinks.clear();
  unlink_arrivals.clear();
  reports.clear();
  state.clear();
  for (auto& b : buckets) b.clear();
  dropcopy_selects.clear();
  record_holds.clear();
  passes.clear();
  handle_ops.clear();
  table_commands.clear();
  unwinds.clear();
  observed.clear();
}

void Wheel::release(uint64_t at) {
  reset();
  released = true;
  base = at;
  cycle = at;
  was_on = false;
  on_since = 0;
  sweep_end = base + 2 + kSweepCycles - 1;
  linked_since_sweep = false;
  last_session = kSessions - 1;
  walk_tick = 0;
  loaded = false;
  has_cursor = false;
  relink_pending = false;
  turn_walk = false;
  writing = Op();
  late_select = 0;
  late_leaves.clear();
  walk_lag = 0;

  // Lap words keep their contents over a reset, but none is read before a link writes it
  laps.fill(0);
  running_lap_valid = false;
  ending_bucket = -1;
}

void Wheel::set_timeout(uint64_t at, uint32_t value) {
  auto it = std::upper_bound(timeouts.begin(), timeouts.end(), std::make_pair(at, UINT32_MAX));
  timeouts.insert(it, {at, value});
}

uint32_t Wheel::timeout_at(uint64_t at) const {
  auto it = std::upper_bound(timeouts.begin(), timeouts.end(), std::make_pair(at, UINT32_MAX));
  return it == timeouts.begin() ? 0 : std::prev(it)->second;
}

void Wheel::start(int session, uint64_t at, uint32_t handle, bool cancel) {
  if (!released || at < base) return;
  Start s;
  s.key = key_of(handle, cancel);
  s.start = at;
  s.session = session;
  if (at < cycle) late_inputs++;
  arriving.emplace(std::max(at, cycle), s);
}

void Wheel::unlink(uint64_t at, uint32_t handle, bool cancel) {
  if (!released) return;
  if (at < cycle) late_inputs++;
  unlink_arrivals.emplace(std::max(at, cycle), key_of(handle, cancel));
}

// A record in the lane holds its handle from the cycle after its token beat until 4 cycles after its select
void Wheel::dropcopy(uint64_t token, uint64_t select, uint32_t handle) {
  if (!released) return;
  if (token + 1 < cycle) late_inputs++;
  dropcopy_selects.emplace(select, handle);
  record_holds.emplace(select + kHandleStages, std::make_pair(token + 1, handle));
}

// A record that never enters the lane still holds the handle of its beat 1 while its beats arrive
void Wheel::dropcopy_hold(uint64_t from, uint64_t to, uint32_t handle) {
  if (!released || from > to) return;
  if (from < cycle) late_inputs++;
  record_holds.emplace(to, std::make_pair(from, handle));
}

void Wheel::lane_op(uint64_t select, uint32_t handle) {
  if (!released) return;
  if (select < cycle) late_inputs++;
  handle_ops.emplace(select, handle);
}

// A replace or cancel may pass the lane unseen from its last beat until its response. Only a KILLED reject
// leaves it unseen after that
void Wheel::pass_entered(int id, uint32_t handle, uint64_t at) {
  if (!released) return;
  Pass& pass = passes[id];
  pass.handle = handle;
  pass.entered = at;
}

void Wheel::pass_decided(int id, bool killed, uint64_t decision) {
  auto it = passes.find(id);
  if (it == passes.end()) return;
  if (!killed) {
    passes.erase(it);
    return;
  }
  it->second.killed = true;
  it->second.killed_at = decision;
}

void Wheel::unwind(uint64_t at, uint32_t handle) {
  if (released) unwinds.emplace(at, handle);
}

void Wheel::table_command(uint64_t at, bool slot_write, int handle) {
  if (released) table_commands.emplace(at, std::make_pair(slot_write, handle));
}

void Wheel::observe(uint32_t handle, bool cancel, uint64_t decision) {
  if (released) observed[key_of(handle, cancel)].insert(decision);
}

// Simulation

bool Wheel::running(uint64_t at) const { return was_on && at > on_since && at > sweep_end; }

bool Wheel::can_step(uint64_t limit) const {
  return released && cycle < limit && cycle + kInputLag <= now && !needs_ring(cycle);
}

void Wheel::advance(Wheel* wheels, int count, uint64_t limit) {
  while (true) {
    // Step the wheel that is furthest behind, and the others only up to it
    Wheel* next = nullptr;
    for (int i = 0; i < count; i++) {
      Wheel& w = wheels[i];
      if (!w.released) continue;
      if (!next || w.cycle < next->cycle) next = &w;
    }
    if (!next || !next->can_step(limit)) return;
    next->step_cycle();
    next->cycle++;
    if ((next->cycle & 255) == 0) next->prune(next->cycle);
  }
}

// A report that an unseen lane operation may hold back is placed from the ring, so the records must be known
// through its earliest decision
bool Wheel::needs_ring(uint64_t at) const {
  if (reports.empty()) return false;
  const Report& r = reports.front();
  if (r.withdrawn || r.offered > at || at > r.offered + kHiddenReach || !unknown_possible(r, at)) return false;
  if (ring_blind && ring_blind(at + kReportDecision)) return false;
  return ring_known < at + kReportDecision;
}

void Wheel::turn_off() {
  writing = Op();
  for (auto& q : starts) q.clear();
  unlinks.clear();
  reports.clear();
  relink_pending = false;
  loaded = false;
  has_cursor = false;
  running_lap_valid = false;
  ending_bucket = -1;
  walk_lag = 0;
  state.clear();
  for (auto& b : buckets) b.clear();
  if (linked_since_sweep) sweep_end = cycle + 2 + kSweepCycles - 1;
  linked_since_sweep = false;
}

uint32_t Wheel::link_bucket(uint64_t due_tick) const {
  if (due_tick > walk_tick) return due_tick % kBuckets;
  return (loaded ? walk_tick + 1 : walk_tick) % kBuckets;
}

void Wheel::link_timer(Key key, uint64_t due_tick, uint64_t start_cycle, uint32_t bucket) {
  buckets[bucket].push_front(key);
  TimerState& t = state[key];
  t.linked = true;
  t.due_tick = due_tick;
  t.start = start_cycle;
  t.bucket = bucket;
  t.position = buckets[bucket].begin();
  linked_since_sweep = true;
}

void Wheel::remove_timer(Key key) {
  auto it = state.find(key);
  if (it == state.end() || !it->second.linked) return;
  TimerState& t = it->second;
  if (has_cursor && cursor == t.position) {
    ++cursor;
    if (cursor == buckets[t.bucket].end()) has_cursor = false;
  }
  buckets[t.bucket].erase(t.position);
  t.linked = false;
}

void Wheel::lower_running_lap(uint64_t due_tick) {
  uint16_t lap = lap_of(due_tick);
  if (!running_lap_valid || lap_after(running_lap, lap)) running_lap = lap;
  running_lap_valid = true;
}

// Keep the latest cycles the last 4 reports can have left the queue
void Wheel::leave_queue(uint64_t late) {
  late_leaves.push_back(late);
  if (late_leaves.size() > kReportQueue) late_leaves.pop_front();
}

void Wheel::withdraw(Key key) {
  for (auto& q : starts)
    for (auto& s : q)
      if (s.key == key) s.withdrawn = true;
  for (auto& r : reports)
    if (r.key == key) r.withdrawn = true;
  if (relink_pending && relink.key == key) relink_pending = false;
}

void Wheel::write_stage(const Op& op, uint64_t at, const Op& issued, bool was_loaded, uint64_t was_tick) {
  auto linked = [&](Key key) {
    auto it = state.find(key);
    return it != state.end() && it->second.linked;
  };

  // Write the lap of a link. The bucket counts as loaded through the cycle of its end, whose lap write then
  // takes the lowered running lap
  auto write_lap = [&](const Op& link) {
    uint16_t lap = lap_of(link.due_tick);
    if (was_loaded && link.bucket == was_tick % kBuckets) lower_running_lap(link.due_tick);
    else if (buckets[link.bucket].empty() || lap_after(laps[link.bucket], lap)) laps[link.bucket] = lap;
  };

  switch (op.kind) {
    case OP_LINK_START: {
      // A start that finds its timer linked only removes it and is issued again
      if (linked(op.key)) {
        remove_timer(op.key);
        break;
      }
      write_lap(op);
      link_timer(op.key, op.due_tick, op.start, op.bucket);
      auto& q = starts[op.session];
      auto it = std::find_if(q.begin(), q.end(), [&](const Start& s) { return s.key == op.key; });
      if (it != q.end()) q.erase(it);
      break;
    }
    case OP_LINK_MOVED:
      if (linked(op.key)) break;
      write_lap(op);
      link_timer(op.key, op.due_tick, op.start, op.bucket);
      break;
    case OP_REMOVE: remove_timer(op.key); break;
    case OP_LOAD: {
      // Bypass a bucket that holds a timer and whose lap has not come
      uint32_t bucket = walk_tick % kBuckets;
      if (!buckets[bucket].empty() && lap_after(laps[bucket], lap_of(walk_tick))) {
        loaded = false;
        has_cursor = false;
        walk_tick++;
        buckets_passed++;
        break;
      }
      running_lap_valid = false;
      has_cursor = !buckets[bucket].empty();
      if (has_cursor) cursor = buckets[bucket].begin();
      break;
    }
    case OP_STEP: {
      if (!linked(op.key)) break;
      TimerState& t = state[op.key];
      // An unlink issued as a removal in this cycle left the queue only in the model, so it still counts
      bool unlinking = std::any_of(unlinks.begin(), unlinks.end(), [&](const auto& u) { return u.first == op.key; }) ||
                       (issued.kind == OP_REMOVE && issued.key == op.key);
      if (unlinking) {
        remove_timer(op.key);
      } else if (t.due_tick <= walk_tick) {
        Report r;
        r.key = op.key;
        r.start = t.start;
        r.offered = at + 1;

        // In a lost ring span the block's walk issues this step only once the report 4 ahead has left its queue
        size_t ahead = kReportQueue - reports.size();
        if (late_leaves.size() >= ahead) {
          uint64_t ready = late_leaves[late_leaves.size() - ahead] + 1;
          if (ready > at - 1 + walk_lag) walk_lag = ready - (at - 1);
        }
        r.late_offered = r.offered + walk_lag;
        remove_timer(op.key);
        reports.push_back(r);
      } else if (t.due_tick % kBuckets != walk_tick % kBuckets) {
        relink_pending = true;
        relink.kind = OP_LINK_MOVED;
        relink.key = op.key;
        relink.due_tick = t.due_tick;
        relink.start = t.start;
        remove_timer(op.key);
      } else {
        lower_running_lap(t.due_tick);
        if (has_cursor && cursor == t.position) {
          ++cursor;
          if (cursor == buckets[t.bucket].end()) has_cursor = false;
        }
      }
      break;
    }
    default: break;
  }
}

Wheel::Op Wheel::choose(uint64_t at, std::array<bool, kSessions>& dropping) {
  Op issue;
  for (int s = 0; s < kSessions; s++) dropping[s] = !starts[s].empty() && starts[s].front().withdrawn;
  bool walk_busy = writing.kind == OP_LOAD || writing.kind == OP_STEP || relink_pending;
  bool walk_ready = !walk_busy && ((!loaded && walk_tick <= tick_of(at)) ||
                                   (loaded && (!has_cursor || reports.size() < kReportQueue)));
  bool walk_waiting = !walk_busy && !loaded && walk_tick > tick_of(at);
  int chosen = -1;
  for (int i = 1; i <= kSessions && chosen < 0; i++) {
    int s = (last_session + i) % kSessions;
    bool in_write = writing.kind == OP_LINK_START && writing.session == s;
    if (!dropping[s] && !in_write && !starts[s].empty() && starts[s].front().captured < at) chosen = s;
  }

  if (!unlinks.empty() && unlinks.front().second <= at) {
    issue.kind = OP_REMOVE;
    issue.key = unlinks.front().first;
    unlinks.pop_front();
  } else if (relink_pending) {
    issue = relink;
    issue.bucket = link_bucket(relink.due_tick);
    relink_pending = false;
  } else if (chosen >= 0 && !(turn_walk && walk_ready)) {
    const Start& s = starts[chosen].front();
    issue.kind = OP_LINK_START;
    issue.key = s.key;
    issue.session = chosen;
    issue.due_tick = s.due_tick;
    issue.start = s.start;
    issue.bucket = link_bucket(s.due_tick);
    last_session = chosen;
    turn_walk = true;
  } else if (walk_ready) {
    uint32_t bucket = walk_tick % kBuckets;
    bool aimed = (writing.kind == OP_LINK_START || writing.kind == OP_LINK_MOVED) && writing.bucket == bucket;
    if (!loaded && (!buckets[bucket].empty() || aimed)) {
      issue.kind = OP_LOAD;
      loaded = true;
    } else if (!loaded) {
      walk_tick++;
    } else if (has_cursor) {
      issue.kind = OP_STEP;
      issue.key = *cursor;
    } else {
      ending_bucket = int(bucket);
      walk_tick++;
      loaded = false;
    }
    turn_walk = false;
  }

  // The block's walk catches up with the model's in a cycle in which the model's walk waits for the clock and
  // nothing is issued
  if (walk_waiting && issue.kind == OP_NONE && walk_lag) walk_lag--;
  return issue;
}

void Wheel::step_cycle() {
  uint64_t at = cycle;

  // Follow the register
  uint32_t timeout = timeout_at(at);
  bool stopping = timeout == 0 && was_on;
  if (timeout != 0 && !was_on) {
    was_on = true;
    on_since = at;
  }
  bool run = running(at);

  // Stop in the bvalid cycle of a write of 0. The operation chosen in that cycle is dropped, but a start
  // chosen there still moves the session round robin. The turn stays as the last issued operation left it
  if (stopping) {
    if (run) {
      std::array<bool, kSessions> dropping{};
      bool turn = turn_walk;
      choose(at, dropping);
      turn_walk = turn;
    }
    was_on = false;
    turn_off();
    walk_tick = tick_of(at);
    unlink_arrivals.erase(unlink_arrivals.begin(), unlink_arrivals.upper_bound(at));
    arriving.erase(arriving.begin(), arriving.upper_bound(at));
    return;
  }
  if (!run) {
    walk_tick = tick_of(at);
    loaded = false;
    has_cursor = false;
    running_lap_valid = false;
    walk_lag = 0;
  }

  // Choose the operation from the state at the start of the cycle
  Op issue;
  std::array<bool, kSessions> dropping{};
  bool was_loaded = loaded;
  uint64_t was_tick = walk_tick;
  if (run) issue = choose(at, dropping);
  std::array<Start, kSessions> dropped{};
  for (int s = 0; s < kSessions; s++)
    if (dropping[s]) dropped[s] = starts[s].front();

  // Queue the unlinks arriving now
  std::vector<Key> arrived;
  for (auto it = unlink_arrivals.begin(); it != unlink_arrivals.end() && it->first <= at;) {
    arrived.push_back(it->second);
    if (run) unlinks.push_back({it->second, at + 1});
    it = unlink_arrivals.erase(it);
  }

  // Write stage of the operation issued last cycle
  if (run) write_stage(writing, at, issue, was_loaded, was_tick);
  writing = run ? issue : Op();

  // Write the lap of an ended bucket
  if (ending_bucket >= 0 && running_lap_valid) laps[ending_bucket] = running_lap;
  if (ending_bucket >= 0) running_lap_valid = false;
  ending_bucket = -1;

  // Drop withdrawn heads. A start that its write stage linked has already left its queue
  for (int s = 0; s < kSessions; s++) {
    if (!dropping[s] || starts[s].empty()) continue;
    const Start& head = starts[s].front();
    if (head.withdrawn && head.key == dropped[s].key && head.captured == dropped[s].captured) starts[s].pop_front();
  }

  // Capture the starts of this cycle
  for (auto it = arriving.begin(); it != arriving.end() && it->first <= at;) {
    Start s = it->second;
    it = arriving.erase(it);
    uint32_t timeout = timeout_at(s.start);
    if (timeout == 0) continue;
    uint64_t due = s.start + timeout;
    s.due_tick = (due - base + kTickCycles - 6) / kTickCycles;
    s.captured = at;
    starts[s.session].push_back(s);
  }

  // Offer the head report, then withdraw for the unlinks of this cycle. A report selected now is still sent
  select_reports(at);
  for (Key key : arrived) withdraw(key);
}

// Lane slot of the report at the head of the queue

// An eligible cycle has no drop-copy select and no operation the ports show on the report's handle
bool Wheel::lane_eligible(uint64_t at, uint32_t handle) const {
  if (dropcopy_selects.count(at)) return false;
  for (auto it = record_holds.lower_bound(at); it != record_holds.end(); ++it)
    if (it->second.second == handle && it->second.first <= at) return false;
  for (auto it = handle_ops.lower_bound(at >= kHandleStages ? at - kHandleStages : 0);
       it != handle_ops.end() && it->first < at; ++it)
    if (it->second == handle) return false;
  return true;
}

// Only an unseen operation on the report's handle can hold it back: an order table command or an unwind on the
// handle, a replace or cancel killed on egress after its lane pass, or a walk read
bool Wheel::unknown_possible(const Report& report, uint64_t at) const {
  uint32_t handle = report.key / 2;
  for (auto it = table_commands.lower_bound(at >= kCommandReach ? at - kCommandReach : 0);
       it != table_commands.end() && it->first <= at; ++it)
    if (it->second.second == int(handle)) return true;
  for (auto it = unwinds.lower_bound(at >= kUnwindReach ? at - kUnwindReach : 0);
       it != unwinds.end() && it->first <= at; ++it)
    if (it->second == handle) return true;
  uint64_t from = report.offered >= kHandleStages ? report.offered - kHandleStages : 0;
  if (hidden_passes(handle, from, at)) return true;
  return walk_running && walk_running();
}

// Replaces and cancels on the handle that may have passed the lane unseen from cycle from to cycle to
uint64_t Wheel::hidden_passes(uint32_t handle, uint64_t from, uint64_t to) const {
  uint64_t count = 0;
  for (const auto& kv : passes) {
    const Pass& pass = kv.second;
    if (pass.handle == handle && pass.entered <= to && (!pass.killed || pass.killed_at >= from)) count++;
  }
  return count;
}

void Wheel::select_reports(uint64_t at) {
  if (reports.empty()) return;
  Report& r = reports.front();
  if (r.offered > at) return;
  if (r.withdrawn) {
    late_select = std::max({at, late_select + 1, r.late_offered});
    leave_queue(late_select);
    reports.pop_front();
    return;
  }
  // Select reports only in even cycles of the lane
  uint32_t handle = r.key / 2;
  if ((at - base) & 1) return;
  if (!lane_eligible(at, handle)) return;
  if (!r.eligible_seen) {
    r.eligible_seen = true;
    r.first_eligible = at;
  }

  // Hold the report while the ring shows it later. An unseen operation on the handle, selected before the first
  // offer, can keep it busy through offer + 3 and no later
  auto& seen = observed[r.key];
  auto match = seen.lower_bound(r.offered + kReportDecision);
  if (at <= r.offered + kHiddenReach && unknown_possible(r, at)) {
    bool hold;
    if (match != seen.end())
      hold = *match > at + kReportDecision;
    else
      hold = !(ring_blind && ring_blind(at + kReportDecision));
    if (hold) return;
  }
  bool recorded = match != seen.end() && *match == at + kReportDecision;
  if (recorded) seen.erase(match);

  // Find the latest select a blind span allows. The report is taken at its first placement, but an unseen
  // operation can hold it to its second, a report held back holds the one behind it, and a full queue holds the
  // walk and so the offer
  uint64_t latest = at;
  if (!recorded && ring_blind && ring_blind(at + kReportDecision)) {
    uint64_t from = std::max(r.late_offered, late_select + 1);
    if (unknown_possible(r, at)) from = std::max(from, r.late_offered + kHiddenReach + 1);
    if ((from - base) & 1) from++;
    while (!lane_eligible(from, handle)) from += 2;
    latest = std::max(at, from);
  }
  late_select = latest;
  leave_queue(latest);
  handle_ops.emplace(at, handle);
  reports_placed++;
  if (latest == r.first_eligible) reports_exact++;
  else reports_span++;
  if (latest > at) reports_blind++;
  if (on_select) on_select(handle, r.key & 1, r.start, r.first_eligible + kReportDecision, latest + kReportDecision);
  reports.pop_front();
}

void Wheel::prune(uint64_t at) {
  uint64_t floor = at > 4 * kCommandReach ? at - 4 * kCommandReach : 0;
  dropcopy_selects.erase(dropcopy_selects.begin(), dropcopy_selects.lower_bound(floor));
  record_holds.erase(record_holds.begin(), record_holds.lower_bound(floor));
  for (auto it = passes.begin(); it != passes.end();) {
    if (it->second.killed && it->second.killed_at < floor) it = passes.erase(it);
    else ++it;
  }
  handle_ops.erase(handle_ops.begin(), handle_ops.lower_bound(floor));
  table_commands.erase(table_commands.begin(), table_commands.lower_bound(floor));
  unwinds.erase(unwinds.begin(), unwinds.lower_bound(floor));
}

}  // namespace pl
