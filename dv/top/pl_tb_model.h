// Transaction-level reference model

#pragma once

#include <array>
#include <functional>
#include <set>
#include <tuple>

#include "pl_tb.h"
#include "pl_tb_mem.h"
#include "pl_tb_wheel.h"

namespace pl {

// One strategy message as the harness sent it
struct Sent {
  int id = 0;
  int port = 0;
  Msg intent;
  std::vector<uint64_t> beats;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  bool accepted = false;
  bool framer_reject = false;
  int framer_reason = 0;
  bool expects_response = true;
  bool responded = false;
  Response rsp;
  uint64_t rsp_cycle = 0;
  uint64_t rsp_start = 0;
  uint64_t egress_end = 0;
  // KILLED reject from the lane decision (0), from egress with an unwind (1), counted as egress because its lane
  // had another decision in that cycle (2), from either (-1), or not yet placed (-2)
  int killed_source = -2;
  bool egressed = false;
  int egress_session = -1;
  uint64_t egress_start = 0;
  uint64_t token = 0;
  bool decided = false;
  int expected_reason = -1;
  uint16_t framer_seq = 0;
  uint64_t framer_token = 0;
  uint64_t decision_cycle = 0;
  int cancel_account = -1;
  bool before_reset = false;
};

struct SlotState {
  uint32_t long_limit = 0;
  uint32_t short_limit = 0;
  int32_t position = 0;
  int64_t open_buy = 0;
  int64_t open_sell = 0;
  int account = 0;
  int symbol = 0;
};

struct SymbolState {
  uint32_t price = 0;
  uint32_t band = 0;
  bool restricted = false;
  bool valid = false;
};

struct AccountCfg {
  uint64_t buy_limit = 0;
  uint64_t sell_limit = 0;
  uint64_t max_notional = 0;
  uint32_t max_qty = 0;
  uint32_t rate = 0;
  uint32_t depth = 0;
  uint32_t tenant = 0;
};

struct PortCfg {
  uint32_t weight = 0;
  uint32_t rate = 0;
  uint32_t depth = 0;
  uint32_t cancel_rate = 0;
  uint32_t cancel_depth = 0;
  uint32_t quota = 0;
};

enum OrderState { ORDER_FREE = 0, ORDER_LIVE = 1, ORDER_FINISHED = 2 };
enum Request { REQ_NONE = 0, REQ_NEW = 1, REQ_REPLACE = 2 };

struct Order {
  bool allocated = false;
  int state = ORDER_FREE;
  int request = REQ_NONE;
  int cancels = 0;
  bool request_expired = false;
  bool cancel_expired = false;
  bool cancel_gate = false;
  uint32_t generation = 0;
  uint64_t token = 0;
  int port = 0;
  int account = 0;
  int slot = 0;
  int symbol = 0;
  int session = 0;
  int side = 0;
  uint32_t price = 0;
  uint32_t qty = 0;
  uint32_t filled = 0;
  uint32_t new_price = 0;
  uint32_t new_qty = 0;
  uint64_t request_start = 0;
  uint64_t cancel_start = 0;
  int64_t held_qty = 0;
  uint64_t held_notional = 0;
  bool price_tracked = false;
  bool new_price_tracked = false;
  uint64_t freed_cycle = 0;

  // The newest cancel is outstanding and has not expired
  bool cancel_running() const { return cancels && !cancel_expired; }

  // A strategy cancel is refused ORDER_STATE. Without a gate cancel the strategy fills two places only, so that
  // the walk keeps the third
  bool cancel_blocked() const { return cancel_running() || cancels == 3 || (cancels == 2 && !cancel_gate); }

  // The walk writes a gate cancel for this order when it is live in a walked scope
  bool walk_cancels() const { return !cancel_gate && (cancels == 0 || cancel_expired); }

  // One cancel answered. Above 0 the timer and both bits stay, and the last one clears them
  void lower_cancels() {
    if (cancels) cancels--;
    if (!cancels) cancel_expired = cancel_gate = false;
  }

  // The newest cancel unwound. The older ones left have all expired, and with none outstanding nothing changes
  void unwind_cancel() {
    if (!cancels) return;
    cancels--;
    cancel_expired = cancels != 0;
    if (!cancels) cancel_gate = false;
  }
};

// One level of a self-match ladder
struct LadderLevel {
  uint32_t price = 0;
  uint32_t count = 0;
  bool operator==(const LadderLevel& other) const { return price == other.price && count == other.count; }
};

struct Bucket {
  uint64_t level = 0;
  uint64_t updated = 0;
  bool uncertain = false;
};

// Expected or observed trip
struct Trip {
  bool placed = false;
  int kind = 1;
  int slack = 0;
  uint64_t order = 0;
  uint64_t cycle = 0;
  int scope = 0;
  int cause = 0;
  uint32_t detail = 0;
};

struct EgressRecord {
  int session = 0;
  int type = 0;
  int port = -1;
  int sent_id = -1;
  uint64_t start = 0;
  uint64_t end = 0;
  uint64_t token = 0;
  bool checked = false;
};

struct ClosedInterval {
  bool placed = false;
  int slack = 0;
  uint64_t latest = 0;
  int scope = 0;
  int state = 0;
  uint64_t cause = 0;
};

// Ack-deadline timer, from its start on egress
struct Timer {
  uint64_t token = 0;
  bool cancel = false;
  uint64_t start = 0;
  uint64_t due = 0;
  uint64_t closed = UINT64_MAX;
  uint64_t reported = UINT64_MAX;
  uint64_t window_end = UINT64_MAX;
  uint64_t low = 0;
  bool placed = false;
  int account = 0;
  uint64_t infer_low = 0;
  uint64_t infer_high = 0;
  bool stopped = false;
  bool waiting = false;
  bool inferred = false;
  bool ambiguous = false;
};

struct InhibitChange {
  int session = 0;
  bool level = false;
  uint64_t cycle = 0;
};

class Model {
 public:
  explicit Model(const Options& options);

  Options opt;
  uint64_t tod_offset = 0;
  uint64_t dc_latency = 0;
  uint64_t lag = 2048;

  // Harness records
  std::deque<Sent> sent;

  // Reset and time
  void reset(uint64_t cycle);
  void release(uint64_t cycle);
  void tick(uint64_t now);
  void advance(uint64_t now);
  void settle(uint64_t now);
  void final_check(uint64_t now);

  // Stream observations
  int register_msg(int port, const Msg& intent, const std::vector<uint64_t>& beats);
  void on_ingress_first(int id, uint64_t cycle);
  void on_ingress_last(int id, uint64_t cycle);
  void on_response(int port, const std::vector<uint64_t>& beats, uint64_t start, uint64_t cycle);
  void on_egress(int session, const std::vector<uint64_t>& beats, uint64_t start, uint64_t cycle);
  void on_echo(int session, const std::vector<uint64_t>& beats, uint64_t cycle);
  void on_dropcopy(const std::vector<uint64_t>& beats, const std::vector<uint64_t>& accepted, uint64_t cycle);
  void on_price(const std::vector<uint64_t>& beats, uint64_t cycle);
  // cycle is the later of the address and data handshakes, bvalid_cycle the cycle bvalid rose (0 when not seen)
  void on_reg_write(int port, uint32_t addr, uint32_t data, int resp, uint64_t cycle, uint8_t strb = 0xF,
                    uint64_t bvalid_cycle = 0);
  void on_reg_read(int port, uint32_t addr, uint32_t data, int resp, uint64_t cycle);
  void on_table_write(int port, int table, uint32_t index, const uint32_t data[8], bool error, uint64_t cycle);
  // Decision cycle of the table command reported next, for the words it meets; 0 takes its completion
  uint64_t table_decided = 0;
  void on_inhibit(int session, bool level, uint64_t cycle);
  void on_ring_record(const TripRecord& record, uint64_t cycle);
  void on_ring_gap(uint32_t lost, uint64_t cycle, uint64_t through = 0);
  void check_nonce(uint32_t read, uint64_t cycle);

  // Memory protection. mem holds the planted flips, the injection register, the counters, MEM_ERROR and the
  // scrubbers. check_mem_read() checks a read of a memory protection register once the model has settled.
  // mem_table_result() gives what the model expects of a table read of a slot or an order entry, counts it and
  // writes back a corrected word. mem_place_trip() takes the MEMORY_ERROR record of an operation the ports do
  // not show (an unwind, a walk or scrub read, a discarded report) from the event ring.
  MemShadow mem;
  uint64_t mem_init_done = 0;
  void check_mem_read(int port, uint32_t addr, uint32_t data, int resp, uint64_t cycle);
  int mem_table_result(int table, uint32_t index, uint64_t cycle, bool* forwarded);
  void on_table_repair(int port, int table, uint32_t index, const uint32_t data[8], bool error, bool mem_error,
                       uint64_t cycle);
  void mem_place_trip(const TripRecord& record, uint64_t cycle);
  void mem_landed_unseen(uint64_t cycle);
  void mem_catch_up_all(uint64_t cycle);
  void mem_count_range(int lane, int table, bool uncorrectable, uint64_t cycle, uint64_t* low, uint64_t* high) const;
  int mem_flips(int table, int lane, uint32_t index, bool* doubtful = nullptr);
  bool mem_free_listed(int lane, uint32_t handle) const;
  uint32_t mem_unplaced() const { return mem_pending_trips; }
  uint64_t mem_scrub_meets_possible = 0;

  uint64_t wheel_late_inputs() const { return wheels[0].late_inputs + wheels[1].late_inputs; }
  uint64_t wheel_reports_exact() const { return wheels[0].reports_exact + wheels[1].reports_exact; }
  uint64_t wheel_reports_span() const { return wheels[0].reports_span + wheels[1].reports_span; }
  uint64_t wheel_reports_blind() const { return wheels[0].reports_blind + wheels[1].reports_blind; }
  uint64_t wheel_buckets_passed() const { return wheels[0].buckets_passed + wheels[1].buckets_passed; }

  // Missed-deadline reports are known through ring_horizon; ring_sync runs the simulation until they are known
  // through the given cycle
  uint64_t ring_horizon = 0;
  std::function<void(uint64_t)> ring_sync;
  bool ring_needed(uint64_t now) const;
  bool wheel_busy() const { return !unfinished.empty(); }
  bool timer_waiting(uint64_t token) const;
  // Every timer started on egress, with its start, due and close cycles
  const std::vector<Timer>& started_timers() const { return timers; }
  void on_scope_state(int scope, int state, uint64_t cycle);

  // Checks called by scenarios once the model has settled. An order read may also take its expired bits from
  // the entry as it was before the command
  void check_table_read(int table, uint32_t index, const uint32_t* data, bool error, uint64_t cycle,
                        const Order* before = nullptr, uint64_t decided = 0);
  Order order_entry(uint32_t handle) const { return orders[handle]; }
  void check_account_notional(int account, uint64_t buy, uint64_t sell, uint64_t cycle);
  void check_ring(const std::vector<TripRecord>& records, uint32_t count, uint32_t lost, uint32_t status,
                  bool allow_loss, uint64_t cycle);
  void check_kill_bound(uint64_t upto);
  int live_orders_in_scope(int scope, int skip_session = -1, int only_session = -1,
                           std::vector<uint64_t>* tokens = nullptr) const;
  void check_inhibit(uint64_t init_done, uint64_t now);

  void check_stats(const uint32_t port_stats[][6], const uint32_t session_stats[][4], const uint32_t feed[4],
                   uint64_t cycle);
  // LANE0, LANE1 and PAIRED of the lane statistics, read while the gate is quiet
  void check_lane_stats(const uint32_t lane_ops[kLanes], uint32_t paired, uint64_t cycle);

  // Self-match prevention
  //
  // smp_accounts_at() gives SMP_ACCOUNTS as a select in that cycle samples it, so a write counts from the
  // cycle its bvalid rose. An operation is selected kSelectToDecision cycles before its decision stamp.
  // smp_ladder() gives the ladder of one symbol and side (0 buy, 1 sell) as the model holds
  // it after the events it has run, most aggressive level first, so call settle() first. check_ladder_read()
  // checks one table 3 read against every state the ladder had from the go write's handshake to the TABLE_CMD
  // read that found the command done, once the model has passed that cycle. Order entries carry price_tracked and
  // new_price_tracked, and order table reads are checked against them.
  uint32_t smp_accounts_at(uint64_t cycle) const;
  static constexpr uint64_t kSelectToDecision = 6;
  // A table command is offered 3 cycles after its go write is applied, the cycle after the handshake
  static constexpr uint64_t kGoToDecision = 1 + 3 + kSelectToDecision;
  static uint64_t select_of(uint64_t decision) {
    return decision >= kSelectToDecision ? decision - kSelectToDecision : 0;
  }
  bool smp_participates(int account, uint64_t select) const { return (smp_accounts_at(select) >> account) & 1; }
  std::vector<LadderLevel> smp_ladder(int symbol, int side) const;
  int smp_levels() const { return opt.smp_levels; }
  void check_ladder_read(uint32_t index, const uint32_t data[8], bool error, uint64_t go_cycle, uint64_t done_cycle);

  // Self-match results since the start of the run. Foreign counts a port's self-match rejects in which another
  // port's tracked order takes part.
  struct SmpCounts {
    uint64_t checked = 0;
    uint64_t self_match = 0;
    uint64_t depth = 0;
    uint64_t uncertain = 0;
    uint64_t inserts = 0;
    uint64_t removals = 0;
    uint64_t reads = 0;
    uint64_t reads_skipped = 0;
    uint64_t participation_writes = 0;
    uint64_t foreign[kPorts] = {};
  } smp;

  // Statistics as the specification counts them, since the last reset
  struct Stats {
    uint32_t port[kPorts][6] = {};
    uint32_t session[kSessions][4] = {};
    uint32_t dc_applied = 0;
    uint32_t dc_heartbeats = 0;
    uint32_t dc_discarded = 0;
    uint32_t px_applied = 0;
    uint32_t px_heartbeats = 0;
    uint32_t px_gaps = 0;

    // Lane operations counted by lane, unwinds among them, and the KILLED rejects whose unwind the ports leave
    // open. Paired cycles seen, and those that unseen selects may add
    uint32_t lane_ops[kLanes] = {};
    uint32_t unwinds[kLanes] = {};
    uint32_t lane_extra[kLanes] = {};
    uint32_t paired = 0;
    uint32_t paired_extra = 0;
    uint32_t reports_placed[kLanes] = {};
    uint32_t reports_seen = 0;

    // New orders that may have taken a handle unseen, and the probes of the never-used counters
    uint64_t last_unseen_new = 0;
    bool unseen_new = false;
    uint64_t skip_found = 0;
    uint64_t last_counter_take = 0;
    int probe[kLanes] = {};
  } stats;

  // Order table read of the first handle at the model's never-used counter of a lane, which reads all zero
  // unless an unseen allocation took it
  void note_never_used(int lane, bool zero, uint64_t cycle);

  // Mass-cancel walks since reset, from the first cancel-on-kill trip to the read of STATUS that saw it idle
  struct WalkEpisode {
    uint64_t start = 0;
    uint64_t end = UINT64_MAX;
    uint32_t fresh[kLanes] = {};
    bool late_join = false;
    bool timeout = false;
    bool range_moved = false;
    uint32_t beside = 0;
  };
  std::vector<WalkEpisode> walks;

  // Queries
  int scope_state(int scope) const { return scopes[scope]; }
  size_t ring_generated() const { return expected_ring.size(); }
  void ring_loss_bounds(uint64_t* low, uint64_t* high, uint64_t* cycles, bool with_reads = false) const;
  bool walk_blocks_reset(int scope) const { return walk_set[scope]; }
  uint32_t current_nonce() const { return nonce; }
  const Order* order_by_token(uint64_t token) const;
  std::vector<uint64_t> live_tokens(int port) const;
  void fill_from_slot(Msg* m, Rng& rng) const;
  int held_by_port(int port) const { return port_held[port][0] + port_held[port][1]; }
  int held_by_port(int port, int lane) const { return port_held[port][lane]; }
  int handles_in_use() const { return allocated; }
  int handles_in_use(int lane) const { return allocated_lane[lane]; }
  int handles_fresh(int lane) const { return int(fresh[lane]); }
  int handles_high() const { return allocated_high; }
  const SlotState& slot(int index) const { return slots[index]; }
  uint64_t open_buy_notional(int account) const { return account_open_buy[account]; }
  uint64_t open_sell_notional(int account) const { return account_open_sell[account]; }

  // Results
  std::vector<uint64_t> gate_latency[kPorts];
  std::vector<uint64_t> reject_latency[kPorts];
  uint64_t egress_count[kPorts] = {};
  uint64_t ack_count[kPorts] = {};
  uint64_t reject_count[kPorts] = {};
  std::map<int, uint64_t> reason_count;
  std::map<int, uint64_t> port_reasons[kPorts];
  std::vector<uint64_t> gate_cancels;
  std::vector<Trip> predicted_trips;
  std::vector<Trip> manual_trips;
  std::vector<Trip> expected_ring;
  std::vector<EgressRecord> egress_log;
  std::vector<InhibitChange> inhibit_log;
  std::vector<int> egress_ports[kSessions];
  uint64_t responses = 0;
  uint64_t egress_messages = 0;
  uint64_t decisions = 0;
  uint64_t mismatches = 0;
  uint64_t dropcopy_applied = 0;
  uint64_t echoes = 0;
  uint64_t echoes_matched[kSessions] = {};
  uint64_t handles_freed = 0;
  uint64_t handles_allocated = 0;
  uint64_t killed_at_egress = 0;
  uint64_t unwind_pending = 0;
  uint64_t deadline_reports = 0;
  uint64_t deadline_latest = 0;
  uint64_t wheel_exact = 0;
  uint64_t deadline_inferred = 0;
  uint64_t deadline_ambiguous = 0;
  uint64_t watch_lost = 0;
  std::vector<uint64_t> ring_reads;

  // Lane operations the ports show, by the lane the specification routes them to, and the cycles with two
  // decisions, each replayed in both orders
  uint64_t lane_decisions[kLanes] = {};
  uint64_t paired_decisions = 0;
  uint64_t pair_replays = 0;
  uint64_t pair_skipped = 0;
  int resets_done = 0;
  bool epoch_written = false;
  uint32_t epoch = 0;
  uint64_t release_cycle = 0;

 private:
  struct Event {
    int kind = 0;
    int id = 0;
    uint64_t cycle = 0;
    std::vector<uint64_t> beats;
    int port = 0;
    uint32_t addr = 0;
    uint32_t data[8] = {};
  };
  // Same-cycle events are applied in this order
  enum EventKind {
    EV_TRIP,
    EV_CONFIG,
    EV_TABLE,
    EV_PRICE,
    EV_DROPCOPY,
    EV_GATE,
    EV_DECISION,
    EV_DEADLINE,
    EV_WALK_IDLE,
    EV_LADDER_READ
  };
  std::multimap<std::tuple<uint64_t, int, int, int>, Event> events;
  uint64_t processed_until = 0;
  int event_serial = 0;
  void push_event(uint64_t cycle, int kind, Event e, int priority = 0);
  void run_events(uint64_t until);
  void process(const Event& e);

  // Framer
  uint16_t expected_seq[kPorts] = {};
  std::deque<int> framer_pending[kPorts];
  std::map<uint16_t, int> lane_pending[kPorts];
  std::multimap<std::pair<uint64_t, uint64_t>, int> awaiting_egress;
  uint64_t last_lane_reject[kPorts] = {};
  // ORDER_STATE rejects that an earlier message of the same order and class explains only if egress kills it
  struct HiddenPass {
    int id = 0;
    uint64_t cycle = 0;
    std::vector<int> earlier;
  };
  std::vector<HiddenPass> hidden_passes;
  // Exposure that a new order or replace killed on egress may still hold until its unwind is decided
  struct UnwindGhost {
    int account = 0;
    int slot = 0;
    int side = 0;
    int64_t qty = 0;
    int64_t notional = 0;
    uint64_t from = 0;
    uint64_t to = 0;
  };
  std::vector<UnwindGhost> unwind_ghosts;

  // Cancels killed on egress, whose lane pass the model does not see, and those of them it counted at an answer
  // that came between the pass and the kill
  std::vector<int> egress_killed_cancels;
  std::vector<int> hidden_cancels;
  void count_hidden_cancels(uint64_t token, uint64_t cycle);
  void add_unwind_ghost(const Sent& s, uint64_t stamp);
  bool unwind_ghost_explains(const Sent& s, uint64_t cycle, int observed);
  void resolve_hidden_pass(const Sent& s, uint64_t cycle);
  void frame(Sent& s);
  uint64_t stamp_to_cycle(uint32_t stamp, uint64_t now) const;

  // Lane state
  std::array<int, kSessions> session_mode{};
  std::array<int, kScopes> scopes{};
  std::array<uint64_t, kScopes> cause_clear_at{};
  std::array<uint64_t, kScopes> last_trip_scope_cycle{};
  std::array<uint8_t, kScopes> kill_action{};
  std::array<PortCfg, kPorts> ports{};
  std::array<AccountCfg, kAccounts> accounts{};
  std::vector<SlotState> slots;
  std::vector<SymbolState> symbols;
  std::vector<Order> orders;
  std::vector<uint64_t> symbol_changed;
  uint64_t prices_cleared_at = 0;
  uint64_t account_open_buy[kAccounts] = {};
  uint64_t account_open_sell[kAccounts] = {};
  Bucket port_bucket[kPorts];
  Bucket account_bucket[kAccounts];
  // Handles held per port and lane, handles in use and the never-used counter of each lane
  int port_held[kPorts][kLanes] = {};
  int allocated = 0;
  int allocated_lane[kLanes] = {};
  uint32_t fresh[kLanes] = {};
  int allocated_high = 0;

  // A new order that passes its lane unseen and is killed on egress takes a handle too, so a lane's counter can
  // skip indices. Each skipped index must be explained by a new order of that lane killed on egress, and it may
  // come back later from the free list with a later generation
  struct CounterSkips {
    std::set<uint32_t> indices;
    uint32_t skipped = 0;
    uint32_t killed_new = 0;
  } skips[kLanes];

  // A freed handle stays on its port's count and out of the free list until 4 cycles after its free
  struct RecentFree {
    uint64_t cycle = 0;
    int port = 0;
    int lane = 0;
  };
  std::deque<RecentFree> recent_frees;
  static constexpr uint64_t kFreeDelay = 4;
  int still_held(int port, int lane, uint64_t cycle) const;
  void settle_skips(uint64_t cycle);
  bool handle_uncertain = false;
  bool px_seq_known = false;
  uint32_t px_expected = 0;
  std::vector<ClosedInterval> closed;

  // Kill controller
  uint32_t nonce = 0;
  uint64_t nonce_changed_cycle = UINT64_MAX;
  std::set<uint64_t> nonce_cycles;
  // Register spans of reports placed from the responses, and the cycles of every other trip, since the last NONCE read
  std::vector<std::pair<uint64_t, uint64_t>> loose_trips;
  std::set<uint64_t> loose_cycles;
  uint32_t loose_shared() const;
  struct Key {
    bool valid = false;
    int scope = 0;
    uint64_t cycle = 0;
    uint64_t expires = 0;
  } keys[2];
  uint32_t reset_window = 0;
  // ECHO_TIMEOUT values, each with the first cycle the register holds it
  std::vector<std::pair<uint64_t, uint32_t>> echo_timeouts;
  uint32_t echo_timeout_held(uint64_t cycle) const;
  uint32_t ack_timeout = 0;
  uint32_t walk_timeout = 0;

  // Ack-deadline wheels, one per lane, each holding the timers of its lane's handles
  Wheel wheels[kLanes];
  Wheel& wheel_of(uint32_t handle) { return wheels[lane_of(handle)]; }
  std::vector<Timer> timers;
  std::map<uint32_t, std::vector<size_t>> handle_timers;
  std::multimap<uint64_t, size_t> timers_by_due;
  std::multimap<uint64_t, size_t> unfinished;
  std::vector<size_t> waiting;
  std::array<uint32_t, 2> table_index{};
  bool syncing = false;

  // Spans of cycles whose trip records the ring watch lost, and what the ports then tell of the reports in them
  struct BlindSpan {
    uint64_t from = 0;
    uint64_t to = UINT64_MAX;
    uint64_t through = 0;
    uint64_t lost = 0;
  };
  std::vector<BlindSpan> blind;
  bool blind_open() const { return !blind.empty() && blind.back().to == UINT64_MAX; }
  uint32_t ambiguous_open = 0;
  uint32_t ambiguous_confirmed = 0;
  std::array<uint64_t, kAccounts> account_last_pass{};
  bool blind_overlap(uint64_t low, uint64_t high, uint64_t* from, uint64_t* to) const;
  void infer_report(size_t index, uint64_t low, uint64_t high, const char* why, uint64_t trip_low = UINT64_MAX,
                    uint64_t trip_high = 0);
  void infer_from_killed(int account, uint64_t cycle);
  void start_timer(uint64_t token, bool cancel, uint64_t start);
  bool timer_open(const Timer& t) const;
  void finish_timer(size_t index, uint64_t cycle);
  void close_timers(uint32_t handle, uint64_t cycle);
  void timer_due(size_t index, uint64_t cycle);
  void apply_report(uint32_t detail, int scope, uint64_t cycle);
  uint64_t window_end(size_t index, uint64_t known) const;
  void wheel_advance(uint64_t limit);
  void wheel_placed(uint32_t handle, bool cancel, uint64_t start, uint64_t low, uint64_t high);
  void check_report_slot(const Timer& t, uint64_t cycle);
  void dropcopy_unlinks(const std::vector<uint64_t>& beats, uint64_t cycle);
  void check_windows(uint64_t upto);
  void stop_timers(uint64_t cycle);
  void apply_release(uint32_t handle, const uint32_t* data, bool error, uint64_t cycle, uint64_t decided);
  uint64_t last_trip_cycle = UINT64_MAX;
  uint64_t last_trip_register = UINT64_MAX;
  uint64_t last_reset_done = UINT64_MAX;
  int last_reset_scope = -1;

  // Watchdogs
  struct Watchdog {
    uint32_t timeout = 0;
    uint64_t restart = 0;
    bool expired = false;
  } watchdogs[kWatchdogs];
  uint64_t wd_trip_time[kWatchdogs] = {};
  uint64_t wd_clear_time[kWatchdogs] = {};
  std::array<uint32_t, kScopes> wd_pending{};
  void watchdog_heartbeat(int index, uint64_t cycle);
  bool cause_cleared(int scope, uint64_t cycle) const;
  void apply_gate(uint64_t token, int session, uint64_t start, uint64_t cycle);
  std::array<bool, kScopes> walked{};

  // Walked set that refuses a two-key reset, and the cycle each scope joined it
  std::array<bool, kScopes> walk_set{};
  std::array<uint64_t, kScopes> walk_join{};
  uint64_t walk_last_join = 0;
  uint32_t walk_join_timeout = 0;
  void walk_idle(uint64_t cycle);
  void walk_timeout_check(uint64_t cycle);
  void walk_begin(uint64_t cycle, bool running);
  void walk_close(uint64_t cycle);
  bool walk_open() const { return !walks.empty() && walks.back().end == UINT64_MAX; }
  std::string walk_reads(const WalkEpisode& w, uint64_t now, uint32_t* per_lane, uint32_t* pass_reads) const;
  bool closed_to(const Sent& s, uint64_t cycle) const;
  int killed_source(const Sent& s, uint64_t stamp) const;
  void place_killed_by_order();

  // Echo comparator
  std::deque<std::pair<uint32_t, uint64_t>> inflight[kSessions];
  uint64_t echo_hold_until[kSessions] = {};
  bool echo_flush_pending[kSessions] = {};
  uint64_t echo_last_cycle[kSessions] = {};
  uint64_t echo_aged_until = 0;

  // Self-match state: SMP_ACCOUNTS by the first decision cycle that sees each value, one ladder per symbol and
  // side (price to count), the entries that track a price there, and the ladder's recent states for readbacks
  struct SmpValue {
    uint64_t from = 0;
    uint32_t mask = 0;
  };
  std::vector<SmpValue> smp_history;
  std::vector<std::map<uint32_t, uint32_t>> ladders;
  std::vector<std::set<uint32_t>> tracked_handles;
  struct LadderState {
    uint64_t cycle = 0;
    std::vector<LadderLevel> levels;
  };
  std::vector<std::deque<LadderState>> ladder_states;
  std::vector<int> smp_killed;

  // Outcome of the self-match check for one strategy message. A message that passed the lane unseen and was
  // killed on egress held its price in the block's ladder from its decision until its unwind, so near such a
  // message the other outcomes it can cause are allowed too.
  struct SmpPrediction {
    bool applies = false;
    bool adds = false;
    int exact = RSN_NONE;
    bool allow_cross = false;
    bool allow_depth = false;
    std::vector<int> cross_ghosts;
    std::vector<int> depth_ghosts;
    bool allows(int reason) const {
      return reason == exact || (reason == RSN_SELF_MATCH && allow_cross) ||
             (reason == RSN_SELF_MATCH_DEPTH && allow_depth);
    }
  };
  SmpPrediction smp_predict(const Sent& s, uint64_t cycle) const;
  bool ladder_crosses(const std::map<uint32_t, uint32_t>& opposite, int side, uint32_t price) const;
  struct SmpGhost {
    int id = 0;
    int symbol = 0;
    int side = 0;
    std::vector<uint32_t> prices;
  };
  std::vector<SmpGhost> smp_ghosts(uint64_t from, uint64_t to, int symbol, int exclude) const;
  void smp_apply(Order& o, uint32_t handle, bool price_tracked, bool new_price_tracked, uint32_t price,
                 uint32_t new_price, uint64_t cycle);
  void ladder_change(int symbol, int side, uint32_t price, int delta, uint64_t cycle);
  void smp_attribute(const Sent& s, int reason);

  // Outcomes that only a message killed on egress explains, until the decisions of those messages show whether
  // one of them passed the lane before its kill
  struct SmpDoubt {
    int id = -1;
    uint64_t cycle = 0;
    std::string what;
    std::vector<int> ghosts;
  };
  std::vector<SmpDoubt> smp_doubts;
  void smp_resolve(const Sent& s, uint64_t cycle);
  void smp_doubt(SmpDoubt doubt);
  bool killed_after_pass(const Sent& s) const;
  void apply_ladder_read(const Event& e);
  void smp_final_check(uint64_t now);

  // Lane operations of one cycle. Two decisions in one cycle are replayed in both orders, which must give the
  // same result, and the model then goes on from lane 0 first
  bool replaying = false;
  bool lane_event(const Event& e) const;
  int event_lane(const Event& e) const;
  std::string event_text(const Event& e) const;
  void run_lane_group(std::vector<Event> group, uint64_t cycle);
  void check_pairing(const Event& first, const Event& second, uint64_t cycle);
  struct PairSnapshot {
    std::vector<uint32_t> handles;
    std::vector<int> slot_list;
    std::vector<int> ladder_keys;
    std::vector<Order> orders;
    std::vector<SlotState> slots;
    std::vector<std::map<uint32_t, uint32_t>> ladders;
    std::vector<std::vector<std::pair<uint32_t, bool>>> tracked;
    std::vector<size_t> ladder_tail;
    uint64_t cycle = 0;
    std::vector<std::pair<size_t, Timer>> timers;
    std::vector<std::pair<size_t, bool>> unfinished;
    std::vector<size_t> waiting;
    std::vector<std::pair<int, Sent>> sent;
    uint64_t account_open_buy[kAccounts] = {};
    uint64_t account_open_sell[kAccounts] = {};
    Bucket port_bucket[kPorts];
    Bucket account_bucket[kAccounts];
    int port_held[kPorts][kLanes] = {};
    int allocated = 0;
    int allocated_lane[kLanes] = {};
    uint32_t fresh[kLanes] = {};
    int allocated_high = 0;
    std::deque<RecentFree> recent_frees;
    CounterSkips skips[kLanes];
    bool handle_uncertain = false;
    std::array<int, kScopes> scopes{};
    std::array<uint64_t, kScopes> cause_clear_at{};
    std::array<uint64_t, kScopes> last_trip_scope_cycle{};
    std::array<bool, kScopes> walked{};
    std::array<bool, kScopes> walk_set{};
    std::array<uint64_t, kScopes> walk_join{};
    uint64_t walk_last_join = 0;
    uint32_t walk_join_timeout = 0;
    uint32_t nonce = 0;
    uint64_t nonce_changed_cycle = 0;
    std::set<uint64_t> nonce_cycles;
    Key keys[2];
    uint64_t last_trip_cycle = 0;
    uint64_t last_trip_register = 0;
    size_t closed_size = 0;
    size_t predicted_size = 0;
    size_t ring_size = 0;
    std::vector<Trip> ring_tail;
    std::array<uint64_t, kAccounts> account_last_pass{};
    Stats stats;
    std::vector<WalkEpisode> walks;
    SmpCounts smp;
    std::vector<HiddenPass> hidden_passes;
    std::vector<UnwindGhost> unwind_ghosts;
    std::vector<int> hidden_cancels;
    std::vector<SmpDoubt> smp_doubts;
    std::vector<int> smp_killed;
    uint64_t counters[12] = {};
    MemShadow mem;
    std::map<uint32_t, uint64_t> mem_alloc_cycle;
    uint32_t mem_pending_trips = 0;
    int errors = 0;
    std::map<const char*, int> kinds;
  };
  PairSnapshot pair_save(const std::vector<Event>& group, uint64_t cycle) const;
  void pair_restore(const PairSnapshot& snap);
  std::vector<std::pair<std::string, uint64_t>> pair_digest(const std::vector<Event>& group,
                                                            const PairSnapshot& snap) const;

  // Memory protection hooks
  uint32_t mem_pending_trips = 0;
  std::map<uint32_t, uint64_t> mem_alloc_cycle;
  bool mem_entry_needed(uint64_t token, int lane, uint64_t cycle) const;
  int mem_peek(int table, int lane, uint32_t index, uint64_t cycle) const;
  int mem_meet(int table, int lane, uint32_t index, uint64_t cycle, bool sure, bool free_entry);
  void mem_raise(int table, int lane, uint32_t index, uint32_t syndrome, bool syndrome_known, uint64_t cycle);
  void mem_scrub_catch_up(int table, int lane, uint32_t index, MemWord& w, uint64_t cycle, bool free_entry);
  void mem_decision(const Sent& s, uint64_t cycle, int observed);
  bool mem_message_rejects(const Sent& s, uint64_t cycle, bool* entry_bad) const;
  int mem_free_pop(int lane, uint64_t cycle) const;
  void mem_config(uint32_t addr, uint32_t data, uint64_t cycle);
  bool mem_report_discarded(const Timer& t, uint64_t low, uint64_t high);
  void mem_free_write(Order& o, uint32_t handle, uint64_t cycle);
  void apply_slot_write(uint32_t index, const uint32_t* data, bool error, uint64_t cycle, uint64_t decided);
  void apply_repair(int table, uint32_t index, const uint32_t* data, int flags, uint64_t cycle, uint64_t decided);
  bool check_raw_read(int table, uint32_t index, const uint32_t* data, bool forwarded, uint64_t cycle);

  void decide(Sent& s, uint64_t cycle);
  int predict(const Sent& s, uint64_t cycle, bool* uncertain_kill, bool* uncertain_rate, bool* uncertain_price);
  int scope_state_at(int scope, uint64_t cycle, bool* uncertain) const;
  void refill(Bucket& b, uint32_t rate, uint32_t depth, uint64_t cycle) const;
  void take_token(Bucket& b, uint32_t rate, uint32_t depth, uint64_t cycle);
  void compute_held(Order& o) const;
  void hold(Order& o, int sign);
  void set_held(Order& o);
  void check_exposure(const Order& o, uint64_t cycle);
  void free_if_done(Order& o, uint32_t handle, uint64_t cycle);
  void apply_dropcopy(const std::vector<uint64_t>& beats, uint64_t cycle);
  void apply_price(const std::vector<uint64_t>& beats, uint64_t cycle);
  void apply_table(int table, uint32_t index, const uint32_t* data, uint64_t cycle);
  void apply_config(int port, uint32_t addr, uint32_t data, uint64_t cycle);
  void apply_key(int port, int scope, uint32_t key_nonce, uint64_t cycle);
  void apply_trip(int scope, int cause, uint64_t cycle, uint32_t detail, int slack = 0, bool placed = false);
  void nonce_step(uint64_t register_cycle);
  void check_ring_loose(const std::vector<TripRecord>& records, uint32_t count, uint32_t lost, uint64_t cycle);
  void ring_expect(int scope, int cause, int kind, uint32_t detail, uint64_t cycle, int slack = 0,
                   bool placed = false);
  void closed_set(int scope, int state, uint64_t cause_cycle, int slack = 0);
  bool expected_write_resp(int port, uint32_t addr, uint32_t data, int* resp) const;
  void check_epoch(uint64_t token, uint64_t cycle);
  void age_echoes(int session, uint64_t now);
  void echo_trip(int session, int cause, uint64_t cycle, uint32_t detail);
};

}  // namespace pl
