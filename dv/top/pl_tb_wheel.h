// Ack-deadline wheel model

#pragma once

#include <array>
#include <deque>
#include <functional>
#include <list>
#include <map>
#include <set>
#include <unordered_map>
#include <vector>

#include "pl_tb.h"

namespace pl {

// Replays the wheel's links, removals and bucket walk cycle by cycle, and places each missed-deadline report
// in its lane slot
class Wheel {
 public:
  // Harness inputs
  void reset();
  void release(uint64_t cycle);
  void set_timeout(uint64_t cycle, uint32_t value);
  uint32_t timeout_at(uint64_t cycle) const;
  void start(int session, uint64_t cycle, uint32_t handle, bool cancel);
  void unlink(uint64_t cycle, uint32_t handle, bool cancel);
  void dropcopy(uint64_t token, uint64_t select, uint32_t handle);
  void dropcopy_hold(uint64_t from, uint64_t to, uint32_t handle);
  void lane_op(uint64_t select, uint32_t handle);
  void pass_entered(int id, uint32_t handle, uint64_t cycle);
  void pass_decided(int id, bool killed, uint64_t decision);
  void unwind(uint64_t cycle, uint32_t handle);
  void table_command(uint64_t cycle, bool slot_write, int handle);
  void observe(uint32_t handle, bool cancel, uint64_t decision);

  // Simulates every cycle before limit that the known inputs and ring records allow
  static void advance(Wheel* wheels, int count, uint64_t limit);

  int lane = 0;
  uint64_t now = 0;
  uint64_t ring_known = 0;
  std::function<bool()> walk_running;
  std::function<bool(uint64_t)> ring_blind;
  // A report selected by the lane: its timer and the span of decision cycles the rules allow
  std::function<void(uint32_t handle, bool cancel, uint64_t start, uint64_t low, uint64_t high)> on_select;

  uint64_t late_inputs = 0;
  uint64_t reports_placed = 0;
  uint64_t reports_exact = 0;
  uint64_t reports_span = 0;
  uint64_t reports_blind = 0;
  uint64_t buckets_passed = 0;

 private:
  using Key = uint32_t;
  static Key key_of(uint32_t handle, bool cancel) { return handle * 2 + (cancel ? 1 : 0); }

  enum OpKind { OP_NONE, OP_LINK_START, OP_LINK_MOVED, OP_REMOVE, OP_LOAD, OP_STEP };
  struct Op {
    OpKind kind = OP_NONE;
    Key key = 0;
    int session = -1;
    uint64_t due_tick = 0;
    uint64_t start = 0;
    uint32_t bucket = 0;
  };
  struct Start {
    Key key = 0;
    uint64_t start = 0;
    uint64_t due_tick = 0;
    uint64_t captured = 0;
    int session = 0;
    bool withdrawn = false;
  };
  struct TimerState {
    bool linked = false;
    uint64_t due_tick = 0;
    uint64_t start = 0;
    uint32_t bucket = 0;
    std::list<Key>::iterator position;
  };
  struct Pass {
    uint32_t handle = 0;
    uint64_t entered = 0;
    bool killed = false;
    uint64_t killed_at = 0;
  };
  struct Report {
    Key key = 0;
    uint64_t start = 0;
    uint64_t offered = 0;
    uint64_t late_offered = 0;
    bool withdrawn = false;
    bool eligible_seen = false;
    uint64_t first_eligible = 0;
  };

  bool released = false;
  uint64_t base = 0;
  uint64_t cycle = 0;

  // Register and on/off state
  std::vector<std::pair<uint64_t, uint32_t>> timeouts;
  bool was_on = false;
  uint64_t on_since = 0;
  uint64_t sweep_end = 0;
  bool linked_since_sweep = false;

  // Queues
  std::array<std::deque<Start>, kSessions> starts;
  std::multimap<uint64_t, Start> arriving;
  std::array<bool, kSessions> session_writing{};
  int last_session = kSessions - 1;
  std::deque<std::pair<Key, uint64_t>> unlinks;
  std::multimap<uint64_t, Key> unlink_arrivals;
  std::deque<Report> reports;

  // Latest selects a lost ring span allows, of the report ahead and of the last 4 to leave the queue, and how far
  // the block's walk can be behind the model's
  uint64_t late_select = 0;
  std::deque<uint64_t> late_leaves;
  uint64_t walk_lag = 0;

  // Timer RAMs and walk
  std::unordered_map<Key, TimerState> state;
  std::array<std::list<Key>, 1024> buckets;
  uint64_t walk_tick = 0;
  bool loaded = false;
  bool has_cursor = false;
  std::list<Key>::iterator cursor;
  bool relink_pending = false;
  Op relink;
  bool turn_walk = false;
  Op writing;

  // Bucket laps and the running lap of the loaded bucket
  std::array<uint16_t, 1024> laps{};
  bool running_lap_valid = false;
  uint16_t running_lap = 0;
  int ending_bucket = -1;

  // Lane occupancy
  std::multimap<uint64_t, uint32_t> dropcopy_selects;
  std::multimap<uint64_t, std::pair<uint64_t, uint32_t>> record_holds;
  std::map<int, Pass> passes;
  std::multimap<uint64_t, uint32_t> handle_ops;
  std::multimap<uint64_t, std::pair<bool, int>> table_commands;
  std::multimap<uint64_t, uint32_t> unwinds;
  std::map<Key, std::multiset<uint64_t>> observed;

  uint64_t tick_of(uint64_t at) const { return at < base + 2 ? 0 : (at - base - 2) / 256; }
  bool can_step(uint64_t limit) const;
  bool running(uint64_t at) const;
  void turn_off();
  void step_cycle();
  Op choose(uint64_t at, std::array<bool, kSessions>& dropping);
  bool needs_ring(uint64_t at) const;
  bool lane_eligible(uint64_t at, uint32_t handle) const;
  bool unknown_possible(const Report& report, uint64_t at) const;
  uint64_t hidden_passes(uint32_t handle, uint64_t from, uint64_t to) const;
  void select_reports(uint64_t at);
  void remove_timer(Key key);
  void link_timer(Key key, uint64_t due_tick, uint64_t start, uint32_t bucket);
  uint32_t link_bucket(uint64_t due_tick) const;
  void write_stage(const Op& op, uint64_t at, const Op& issued, bool was_loaded, uint64_t was_tick);
  void lower_running_lap(uint64_t due_tick);
  void leave_queue(uint64_t late);
  void withdraw(Key key);
  void prune(uint64_t at);
};

}  // namespace pl
