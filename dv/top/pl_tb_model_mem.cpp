// Reference model: memory protection

#include <algorithm>

#include "pl_tb_model.h"

namespace pl {

namespace {

// Decision of an unwind after its KILLED stamp: offer 3 cycles on, waits behind records, reports and queued
// unwinds, then select to decision
constexpr uint64_t kUnwindEarliest = 9;
constexpr uint64_t kUnwindLatest = 3 + 16 + 6;

// Cycles a register read may lag a change it surely shows
constexpr uint64_t kMemReadSlack = 16;

// Record types that may change the slot and therefore read it
bool record_reads_slot(int type) {
  return type == DC_FILL || type == DC_EXCH_REJECT || type == DC_CANCELLED || type == DC_REPLACED ||
         type == DC_REPLACE_REJECT;
}

uint32_t mem_detail(int table, int lane, uint32_t index) {
  return (index & 0x1FFF) | uint32_t(lane) << 16 | uint32_t(table) << 17;
}

}  // namespace

// Entry ECC results count only where the entry is needed
bool Model::mem_entry_needed(uint64_t token, int lane, uint64_t cycle) const {
  uint32_t h = token_handle(token);
  if (!epoch_written || token_epoch(token) != epoch || lane_of(h) != lane) return false;
  if (lane_index(h) >= fresh[lane]) return false;
  auto it = mem_alloc_cycle.find(h);
  return it == mem_alloc_cycle.end() || it->second + 4 < cycle || it->second >= cycle;
}

// What an operation would find in a word, without counting it
int Model::mem_peek(int table, int lane, uint32_t index, uint64_t cycle) const {
  auto it = mem.words.find(MemShadow::key(table, lane, index));
  if (it == mem.words.end()) return MEM_CLEAN;
  (void)cycle;
  return it->second.flips == 2 ? MEM_UNCORRECTABLE : MEM_CORRECTED;
}

// Scrub and walk reads the ports do not show, between the last look at the word and this one. A sure scrub read
// of a single flip writes it back, except in a free entry. Walk reads are never known, so they leave the word
// doubtful and the counter without an upper bound.
void Model::mem_scrub_catch_up(int table, int lane, uint32_t index, MemWord& w, uint64_t cycle, bool free_entry) {
  uint64_t from = w.scrubbed;
  w.scrubbed = std::max(w.scrubbed, cycle);
  if (cycle <= from) return;
  uint64_t sure = 0, possible = 0;
  if (table == MEM_ENTRY && index >= fresh[lane]) return;
  mem.scrub_hits(table, lane, index, from, cycle, &sure, &possible);
  bool walked = false;
  if (table == MEM_ENTRY)
    for (const auto& episode : walks)
      if (episode.start < cycle && episode.end > from) walked = true;
  if (walked) {
    mem.counters[lane][table][w.flips == 2].unbounded = true;
    if (!free_entry && w.flips == 1) w.doubtful = true;
  }
  if (!possible) return;
  mem_scrub_meets_possible += possible;
  for (uint64_t k = 0; k < possible; k++) mem.counters[lane][table][w.flips == 2].add(from, k < sure);
  if (w.flips == 2) {
    if (!mem.held()) {
      mem_pending_trips++;
      report.info("[%8llu] model: a scrub read may have met the double error of %s word %u in lane %d, which the "
                  "model cannot place", (unsigned long long)cycle, mem_table_name(table), index, lane);
    }
    return;
  }
  if (free_entry) return;

  // An operation selected up to 4 cycles after the scrub read meets the word again before the write-back
  if (sure) {
    mem.counters[lane][table][0].add(from, false);
    mem.clean(table, lane, index);
  } else {
    w.doubtful = true;
  }
}

// An operation decided in cycle meets a word. With sure false it may not have read it.
int Model::mem_meet(int table, int lane, uint32_t index, uint64_t cycle, bool sure, bool free_entry) {
  MemWord* w = mem.find(table, lane, index);
  if (!w) return MEM_CLEAN;
  mem_scrub_catch_up(table, lane, index, *w, cycle, free_entry);
  w = mem.find(table, lane, index);
  if (!w) return MEM_CLEAN;
  bool counted = sure && !w->doubtful;
  if (w->flips == 1) {
    mem.counters[lane][table][0].add(cycle, counted);
    if (!sure) {
      if (!free_entry) w->doubtful = true;
      return MEM_CLEAN;
    }
    return MEM_CORRECTED;
  }
  if (w->doubtful && sure)
    report.info("[%8llu] model: %s word %u of lane %d holds a double error that an unseen write may have cleared",
                (unsigned long long)cycle, mem_table_name(table), index, lane);
  mem.counters[lane][table][1].add(cycle, counted);
  if (!sure) {
    if (!mem.held()) mem_pending_trips++;
    return MEM_CLEAN;
  }

  // A word taken from the operation that wrote it, through the forwarding, shows syndrome 0
  uint64_t distance = cycle - w->written;
  bool forwarded = table == MEM_SLOT ? distance >= 1 && distance <= 4 : table == MEM_ENTRY && distance >= 5 &&
                                                                            distance <= 7;
  uint32_t syndrome = forwarded ? 0 : mem_check_syndrome(table, *w);
  bool known = forwarded || syndrome != 0;
  mem_raise(table, lane, index, syndrome, known, cycle);
  return MEM_UNCORRECTABLE;
}

// The first uncorrectable word is recorded and trips global; later ones are only counted
void Model::mem_raise(int table, int lane, uint32_t index, uint32_t syndrome, bool known, uint64_t cycle) {
  if (mem.held()) return;
  MemShadow::Record r;
  r.cycle = cycle;
  r.value = 1u << 31 | uint32_t(table) << 28 | uint32_t(lane) << 24 | (syndrome & 0x1FF) << 13 | (index & 0x1FFF);
  r.syndrome_known = known;
  r.index_known = table != MEM_FREE;
  mem.records.push_back(r);
  report.debug("[%8llu] model: first uncorrectable word, %s word %u of lane %d", (unsigned long long)cycle,
               mem_table_name(table), index, lane);
  apply_trip(kScopeGlobal, CAUSE_MEMORY_ERROR, cycle, mem_detail(table, lane, index));
}

// Slot word (new order, replace) or entry (replace, cancel) that stops a strategy message
bool Model::mem_message_rejects(const Sent& s, uint64_t cycle, bool* entry_bad) const {
  const Msg& m = s.intent;
  *entry_bad = false;
  uint32_t h = token_handle(m.token);
  int lane = m.type == MSG_CANCEL ? lane_of(h) : lane_of(m.slot);
  bool reads_entry = m.type == MSG_CANCEL || (m.type == MSG_REPLACE && lane_of(h) == lane);
  if (reads_entry && mem_entry_needed(m.token, lane, cycle) &&
      mem_peek(MEM_ENTRY, lane, lane_index(h), cycle) == MEM_UNCORRECTABLE) {
    *entry_bad = true;
    return true;
  }
  return m.type != MSG_CANCEL && mem_peek(MEM_SLOT, lane, lane_index(m.slot), cycle) == MEM_UNCORRECTABLE;
}

// The free-list word a new order of the lane would pop: CLEAN or an error when the model knows which word comes
// next, -1 when several handles are free and one of them holds a double error
int Model::mem_free_pop(int lane, uint64_t cycle) const {
  std::vector<uint32_t> faulty;
  for (const auto& kv : mem.words)
    if ((kv.first >> 24) == MEM_FREE && int((kv.first >> 16) & 1) == lane) faulty.push_back(kv.first & 0xFFFF);
  if (faulty.empty()) return MEM_CLEAN;
  int listed = 0;
  for (uint32_t local = 0; local < fresh[lane]; local++) {
    uint32_t h = 2 * local + uint32_t(lane);
    const Order& o = orders[h];
    if (o.allocated && o.state == ORDER_FREE && o.freed_cycle + kFreeDelay <= cycle && !mem.lost_handles.count(h))
      listed++;
  }
  if (listed == 0) return MEM_CLEAN;
  bool any_double = false;
  for (uint32_t h : faulty) {
    const MemWord& w = mem.words.at(MemShadow::key(MEM_FREE, lane, h));
    if (w.flips == 2) any_double = true;
    if (listed == 1) return w.flips == 2 ? MEM_UNCORRECTABLE : MEM_CORRECTED;
  }
  return any_double ? -1 : MEM_CLEAN;
}

// The words a lane decision of a strategy message read and wrote
void Model::mem_decision(const Sent& s, uint64_t cycle, int observed) {
  const Msg& m = s.intent;
  uint32_t h = token_handle(m.token);
  int lane = m.type == MSG_CANCEL ? lane_of(h) : lane_of(m.slot);
  uint32_t slot_index = lane_index(m.slot);
  bool reads_entry = m.type == MSG_CANCEL || (m.type == MSG_REPLACE && lane_of(h) == lane);
  reads_entry = reads_entry && mem_entry_needed(m.token, lane, cycle);
  bool reads_slot = m.type != MSG_CANCEL;
  const Order& before = orders[h];
  bool entry_free = !before.allocated || before.state == ORDER_FREE;

  // A message killed on egress passed its lane unseen and its unwind reads the words again
  if (observed == RSN_KILLED && s.killed_source != 0) {
    bool touched = false;
    auto unseen = [&](int table, uint32_t index) {
      if (mem.armed() && mem.inject_table() == table && mem.inject_lane() == lane &&
          (table == MEM_FREE || mem.inject_local() == index))
        mem.maybe_landed = true;
      MemWord* w = mem.find(table, lane, index);
      if (!w) return;
      touched = true;
      if (w->flips == 2 && !mem.held()) {
        uint64_t low = cycle + kUnwindEarliest, high = cycle + kUnwindLatest;
        int slack = int((high - low) / 2 + 1);
        mem.counters[lane][table][1].add(low, s.killed_source == 1);
        MemShadow::Record r;
        r.cycle = high;
        r.value = 1u << 31 | uint32_t(table) << 28 | uint32_t(lane) << 24 | (index & 0x1FFF);
        r.syndrome_known = false;
        r.index_known = table != MEM_FREE;
        mem.records.push_back(r);
        apply_trip(kScopeGlobal, CAUSE_MEMORY_ERROR, low + (high - low) / 2, mem_detail(table, lane, index), slack,
                   true);
        return;
      }
      for (int k = 0; k < 2; k++) mem.counters[lane][table][w->flips == 2].add(cycle, false);
      w->doubtful = true;
    };
    if (reads_slot) unseen(MEM_SLOT, slot_index);
    if (reads_entry) unseen(MEM_ENTRY, lane_index(h));
    if (m.type == MSG_NEW) {
      if (mem.armed() && mem.inject_table() == MEM_ENTRY && mem.inject_lane() == lane) mem.maybe_landed = true;

      // The order may have taken any free handle of its lane, whose entry its allocation and unwind rewrote
      for (auto& kv : mem.words) {
        if ((kv.first >> 24) != MEM_ENTRY || int((kv.first >> 16) & 1) != lane) continue;
        const Order& o = orders[2 * (kv.first & 0xFFFF) + uint32_t(lane)];
        if (!o.allocated || o.state == ORDER_FREE) kv.second.doubtful = touched = true;
      }
      for (const auto& kv : mem.words)
        if ((kv.first >> 24) == MEM_FREE && int((kv.first >> 16) & 1) == lane) touched = true;
      if (mem.armed() && mem.inject_table() == MEM_FREE && mem.inject_lane() == lane) mem.maybe_landed = true;
    }
    if (touched)
      report.debug("[%8llu] model: port %d seq %u killed on egress may have met planted words unseen",
                   (unsigned long long)cycle, s.port, m.seq);
    return;
  }

  // Reads, whatever the outcome. A replace reads its own slot even with a bad entry, and the slot word is the
  // one recorded when both are uncorrectable
  int slot = reads_slot ? mem_meet(MEM_SLOT, lane, slot_index, cycle, true, false) : int(MEM_CLEAN);
  int entry = reads_entry ? mem_meet(MEM_ENTRY, lane, lane_index(h), cycle, true, entry_free) : int(MEM_CLEAN);

  if (observed == RSN_NONE) {
    if (m.type == MSG_NEW) {
      uint32_t taken = token_handle(s.rsp.token);
      if (mem.lost_handles.count(taken))
        report.fail(cycle, "handle %u was issued again, although its free-list word was dropped (What an "
                    "uncorrectable word does)", taken);
      if (orders[taken].allocated && lane_of(taken) == lane) {
        if (mem_meet(MEM_FREE, lane, taken, cycle, true, true) == MEM_UNCORRECTABLE)
          report.fail(cycle, "new order took handle %u, whose free-list word holds a double error (What an "
                      "uncorrectable word does)", taken);
        mem.clean(MEM_FREE, lane, taken);
      }
      mem_alloc_cycle[taken] = cycle;
      mem.write(MEM_ENTRY, lane_of(taken), lane_index(taken), cycle, true);
    } else {
      mem.write(MEM_ENTRY, lane, lane_index(h), cycle, true);
    }
    // A replace that leaves the held quantity as it was writes its slot word only to correct it
    if (reads_slot) {
      bool moves = true;
      if (m.type == MSG_REPLACE) {
        Order replaced = before;
        replaced.request = REQ_REPLACE;
        replaced.new_price = m.price;
        replaced.new_qty = m.qty;
        compute_held(replaced);
        moves = replaced.held_qty != before.held_qty;
      }
      if (moves || slot == MEM_CORRECTED) mem.write(MEM_SLOT, lane, slot_index, cycle, true);
    }
    return;
  }

  // A new order rejected for its free-list word drops the word and its handle
  if (observed == RSN_MEMORY_ERROR && m.type == MSG_NEW && slot != MEM_UNCORRECTABLE) {
    std::vector<uint32_t> doubles;
    for (const auto& kv : mem.words)
      if ((kv.first >> 24) == MEM_FREE && int((kv.first >> 16) & 1) == lane && kv.second.flips == 2)
        doubles.push_back(kv.first & 0xFFFF);
    if (doubles.size() == 1) {
      uint32_t lost = doubles[0];
      mem_meet(MEM_FREE, lane, lost, cycle, true, true);
      mem.clean(MEM_FREE, lane, lost);
      mem.lost_handles.insert(lost);
      mem.lost[lane]++;
      report.info("[%8llu] model: handle %u dropped from the free list of lane %d with its uncorrectable word",
                  (unsigned long long)cycle, lost, lane);
    } else {
      report.fail(cycle, "port %d new order seq %u rejected MEMORY_ERROR, but the model holds %zu double errors in "
                  "the free list of lane %d and cannot tell the word popped", s.port, m.seq, doubles.size(), lane);
    }
  }

  // A rejected message writes back only what it corrected
  if (slot == MEM_CORRECTED) mem.write(MEM_SLOT, lane, slot_index, cycle, true);
  if (entry == MEM_CORRECTED && !entry_free) mem.write(MEM_ENTRY, lane, lane_index(h), cycle, true);
}

// A handle pushed onto its lane's free list
void Model::mem_free_write(Order& o, uint32_t handle, uint64_t cycle) {
  (void)o;
  mem.write(MEM_FREE, lane_of(handle), handle, cycle, true);
}

// A missed-deadline report selected for an entry that holds a double error is discarded at its decision
bool Model::mem_report_discarded(const Timer& t, uint64_t low, uint64_t high) {
  uint32_t h = token_handle(t.token);
  int lane = lane_of(h);
  MemWord* w = mem.find(MEM_ENTRY, lane, lane_index(h));
  if (!w || w->flips != 2) return false;
  mem.counters[lane][MEM_ENTRY][1].add(low, true);
  if (!mem.held()) {
    int slack = int((high - low) / 2 + 1);
    MemShadow::Record r;
    r.cycle = high;
    r.value = 1u << 31 | uint32_t(MEM_ENTRY) << 28 | uint32_t(lane) << 24 | lane_index(h);
    r.syndrome_known = false;
    mem.records.push_back(r);
    apply_trip(kScopeGlobal, CAUSE_MEMORY_ERROR, low + (high - low) / 2, mem_detail(MEM_ENTRY, lane, lane_index(h)),
               slack, true);
    closed.back().latest = high;
  }
  report.info("[%8llu] model: missed-deadline report of handle %u discarded for its uncorrectable entry, decided "
              "between cycles %llu and %llu", (unsigned long long)high, h, (unsigned long long)low,
              (unsigned long long)high);
  return true;
}

// Desk writes of the memory protection registers, applied the cycle after their handshake
void Model::mem_config(uint32_t addr, uint32_t data, uint64_t cycle) {
  if (addr == reg::SCRUB_INTERVAL) {
    mem.set_interval(data, cycle + 1);
  } else if (addr == reg::MEM_ERROR_CLEAR) {
    // Keys are timed by their handshake too, and a key in the clear's cycle finds the cause cleared
    MemShadow::Record r;
    r.cycle = cycle;
    mem.records.push_back(r);
  } else if (addr == reg::INJECT_INDEX) {
    mem.inject_index = data & 0x30011FFFu;
  } else if (addr == reg::INJECT_BITS) {
    mem.inject_bits = data & 0x8003FFFFu;
    mem.armed_cycle = cycle;
    mem.maybe_landed = false;
  } else if (addr >= reg::MEM_COUNT && addr < reg::SCRUB_PASSES && (addr & 0x1F) < 0x18) {
    int lane = (addr - reg::MEM_COUNT) / reg::MEM_COUNT_STRIDE;
    int table = (addr & 0x1F) / 8;
    int kind = (addr >> 2) & 1;
    MemCounter& c = mem.counters[lane][table][kind];
    c = MemCounter();
    c.base = data;
  }
}

// An INJECT_BITS read showed the register disarmed where the model saw no write of the word it names
void Model::mem_landed_unseen(uint64_t cycle) {
  if (!mem.armed()) return;
  if (!mem.maybe_landed) {
    report.fail(cycle, "INJECT_BITS reads disarmed, but no write of %s word %u of lane %d has come since it was "
                "armed (Memory protection registers)", mem_table_name(mem.inject_table()), mem.inject_local(),
                mem.inject_lane());
    return;
  }
  int table = mem.inject_table(), lane = mem.inject_lane();
  uint32_t index = mem.inject_local();
  uint64_t armed = mem.armed_cycle;
  mem.armed_cycle = 0;
  mem.write(table, lane, index, std::max<uint64_t>(cycle, 2), false);
  MemWord* w = mem.find(table, lane, index);
  if (!w || table == MEM_FREE) return;
  w->written = armed + 2;

  // The unseen write was a lane pass of a message killed on egress, whose unwind may have read the word since
  mem.counters[lane][table][w->flips == 2].add(armed + 2, false);
  if (w->flips == 2 && !mem.held()) mem_pending_trips++;
}

void Model::mem_count_range(int lane, int table, bool uncorrectable, uint64_t cycle, uint64_t* low,
                            uint64_t* high) const {
  mem.counters[lane][table][uncorrectable].range(cycle, low, high);
}

int Model::mem_flips(int table, int lane, uint32_t index, bool* doubtful) {
  MemWord* w = mem.find(table, lane, index);
  if (doubtful) *doubtful = w && w->doubtful;
  return w ? w->flips : 0;
}

bool Model::mem_free_listed(int lane, uint32_t handle) const {
  return lane_of(handle) == lane && !mem.lost_handles.count(handle);
}

// Every planted word catches up with the scrub and walk reads up to a cycle, before a counter read
void Model::mem_catch_up_all(uint64_t cycle) {
  std::vector<uint32_t> keys;
  for (const auto& kv : mem.words) keys.push_back(kv.first);
  for (uint32_t key : keys) {
    int table = key >> 24, lane = (key >> 16) & 1;
    uint32_t index = key & 0xFFFF;
    if (table == MEM_FREE) continue;
    MemWord* w = mem.find(table, lane, index);
    if (!w) continue;
    uint32_t h = 2 * index + uint32_t(lane);
    bool free_entry = table == MEM_ENTRY && (!orders[h].allocated || orders[h].state == ORDER_FREE);
    mem_scrub_catch_up(table, lane, index, *w, cycle, free_entry);
  }
}

// A MEMORY_ERROR record of a read the ports do not show, taken from the event ring while the model has not yet
// passed its cause cycle
void Model::mem_place_trip(const TripRecord& record, uint64_t cycle) {
  uint64_t cause = record.tod - tod_offset - 2;
  if (!mem_pending_trips) {
    report.fail(cycle, "MEMORY_ERROR record with detail 0x%08x, but the model knows of no unseen read that may have "
                "met a double error (What an uncorrectable word does)", record.detail);
    return;
  }
  mem_pending_trips--;
  MemShadow::Record r;
  r.cycle = cause;
  int table = (record.detail >> 17) & 3, lane = (record.detail >> 16) & 1;
  r.value = 1u << 31 | uint32_t(table) << 28 | uint32_t(lane) << 24 | (record.detail & 0x1FFF);
  r.syndrome_known = false;
  r.index_known = table != MEM_FREE;
  mem.records.push_back(r);
  // The test reads the ring only once the model has settled, so a cycle already passed takes the trip late
  if (cause < processed_until) {
    apply_trip(kScopeGlobal, CAUSE_MEMORY_ERROR, cause, record.detail);
  } else {
    Event e;
    e.port = kScopeGlobal;
    e.addr = CAUSE_MEMORY_ERROR;
    e.data[0] = record.detail;
    push_event(cause, EV_TRIP, e, 40);
  }
  report.info("[%8llu] model: MEMORY_ERROR of an unseen read placed in cycle %llu", (unsigned long long)cycle,
              (unsigned long long)cause);
}

}  // namespace pl
