// Memory protection shadow of the reference model

#include "pl_tb_mem.h"

#include <algorithm>

namespace pl {

namespace {

// Cycles a read may lag a count it surely shows
constexpr uint64_t kReadSlack = 8;

// Reads numbered k in [from, to) with k mod period equal to residue
uint64_t count_residue(uint64_t from, uint64_t to, uint64_t residue, uint64_t period) {
  if (to <= from) return 0;
  auto upto = [&](uint64_t n) { return n > residue ? (n - residue - 1) / period + 1 : 0; };
  return upto(to) - upto(from);
}

}  // namespace

const char* mem_table_name(int table) {
  static const char* names[] = {"slot table", "order entries", "free list"};
  return table >= 0 && table < kMemTables ? names[table] : "?";
}

int popcount32(uint32_t v) { return __builtin_popcount(v); }

uint32_t mem_check_syndrome(int table, const MemWord& w) {
  int n = kMemDataBits[table];
  if (w.flips != 2 || w.position[0] < n || w.position[1] < n) return 0;
  return (1u << (w.position[0] - n)) ^ (1u << (w.position[1] - n));
}

void MemCounter::range(uint64_t read_cycle, uint64_t* low, uint64_t* high) const {
  uint64_t sure = 0, all = 0;
  for (const auto& c : counts) {
    if (c.cycle > read_cycle) continue;
    all++;
    if (c.sure && c.cycle + MemShadow::kShow + kReadSlack <= read_cycle) sure++;
  }
  *low = std::min<uint64_t>(0xFFFFFFFFull, base + sure);
  *high = unbounded ? 0xFFFFFFFFull : std::min<uint64_t>(0xFFFFFFFFull, base + all);
}

// Dues by a cycle. The count of the first segment starts at 0, so its dues are at least a period apart. A later
// segment starts from an unknown count, taken to fall due as soon as it reaches or passes the interval
uint64_t MemScrub::due_low(uint64_t cycle) const {
  if (!started || cycle <= start) return 0;
  uint64_t total = 0;
  for (size_t i = 0; i < segments.size(); i++) {
    uint64_t from = std::max(segments[i].from, start);
    uint64_t to = i + 1 < segments.size() ? std::min(segments[i + 1].from, cycle + 1) : cycle + 1;
    uint32_t interval = segments[i].interval;
    if (to <= from || interval == 0) continue;
    uint64_t period = interval + 1;
    uint64_t n = (to - from) / period;
    total += i == 0 ? n : (n > 0 ? n - 1 : 0);
  }
  return total;
}

uint64_t MemScrub::due_high(uint64_t cycle) const {
  if (!started || cycle <= start) return 0;
  uint64_t total = 0;
  for (size_t i = 0; i < segments.size(); i++) {
    uint64_t from = std::max(segments[i].from, start);
    uint64_t to = i + 1 < segments.size() ? std::min(segments[i + 1].from, cycle + 1) : cycle + 1;
    uint32_t interval = segments[i].interval;

    // A read already offered when the interval goes to 0 is still selected
    if (to <= from) continue;
    if (interval == 0) {
      total++;
      continue;
    }
    total += (to - from + interval - 1) / interval + 1;
  }
  return total;
}

void MemShadow::reset(uint64_t cycle, bool layout) {
  slot_words = layout ? 32 : kSlots / 2;
  uint32_t handles = layout ? 32 : kLaneHandles;
  pass_reads = std::max(slot_words, handles);
  inject_index = inject_bits = 0;
  armed_cycle = landed_cycle = 0;
  maybe_landed = false;
  records.assign(1, Record{cycle, 0, true});
  scrub_interval = 256;
  for (auto& lane : counters)
    for (auto& table : lane)
      for (auto& c : table) c = MemCounter();
  for (auto& s : scrub) {
    s.segments.assign(1, MemScrub::Segment{cycle, 256});
    s.started = false;
    s.start = 0;
  }
  words.clear();
  for (auto& l : lost) l = 0;
  lost_handles.clear();
}

void MemShadow::init_done(uint64_t cycle) {
  for (auto& s : scrub) {
    s.start = cycle;
    s.started = true;
  }
}

void MemShadow::set_interval(uint32_t interval, uint64_t cycle) {
  scrub_interval = interval;
  for (auto& s : scrub) s.segments.push_back(MemScrub::Segment{cycle, interval});
}

MemWord* MemShadow::find(int table, int lane, uint32_t index) {
  auto it = words.find(key(table, lane, index));
  return it == words.end() ? nullptr : &it->second;
}

void MemShadow::clean(int table, int lane, uint32_t index) { words.erase(key(table, lane, index)); }

// The lane compares the injection one stage ahead of its RAM write, so a write lands when its commit stage is at
// least 2 cycles after the arming write is applied, the cycle after its handshake
void MemShadow::write(int table, int lane, uint32_t index, uint64_t cycle, bool seen) {
  clean(table, lane, index);
  if (!armed() || inject_table() != table || inject_lane() != lane) return;
  if (table != MEM_FREE && inject_local() != index) return;
  if (cycle < armed_cycle + 2) return;
  MemWord w;
  int width = mem_width(table);
  for (int k = 0; k < 2; k++) {
    if (!((inject_bits >> (16 + k)) & 1)) continue;
    int position = (inject_bits >> (8 * k)) & 0xFF;
    if (position >= width) continue;
    if (w.flips == 1 && w.position[0] == position) {
      w.flips = 0;
      continue;
    }
    w.position[w.flips++] = position;
  }
  w.doubtful = !seen;
  w.written = cycle;
  w.scrubbed = cycle;
  if (w.flips) words[key(table, lane, index)] = w;
  inject_bits &= 0x7FFFFFFFu;
  landed_cycle = cycle + 1;
  planted++;
}

bool MemShadow::record_at(uint64_t cycle, uint32_t* value) const {
  *value = 0;
  for (const auto& r : records)
    if (r.cycle <= cycle) *value = r.value;
  return (*value >> 31) != 0;
}

void MemShadow::scrub_reads(int lane, uint64_t cycle, uint64_t* low, uint64_t* high) const {
  const MemScrub& s = scrub[lane];
  *high = cycle > 0 ? s.due_high(cycle - 1) : 0;

  // A read that falls due while the one before waits is dropped, so short intervals bound the reads by the wait
  uint64_t sure = 0;
  if (s.started && cycle > s.start + kScrubWait + 1) {
    uint64_t end = cycle - kScrubWait - 1;
    for (size_t i = 0; i < s.segments.size(); i++) {
      uint64_t from = std::max(s.segments[i].from, s.start);
      uint64_t to = i + 1 < s.segments.size() ? std::min(s.segments[i + 1].from, end + 1) : end + 1;
      uint32_t interval = s.segments[i].interval;
      if (to <= from || interval == 0) continue;
      uint64_t period = interval > kScrubWait + 1 ? interval + 1 : interval + 1 + kScrubWait;
      uint64_t n = (to - from) / period;
      sure += i == 0 ? n : (n > 0 ? n - 1 : 0);
    }
  }
  *low = std::min(sure, *high);
}

void MemShadow::passes(int lane, uint64_t cycle, uint64_t* low, uint64_t* high) const {
  uint64_t lo = 0, hi = 0, lo_dummy = 0, hi_dummy = 0;
  uint64_t late = cycle > kShow + 6 + kReadSlack ? cycle - kShow - 6 - kReadSlack : 0;
  uint64_t early = cycle > 6 + kShow ? cycle - 6 - kShow : 0;
  scrub_reads(lane, late, &lo, &hi_dummy);
  scrub_reads(lane, early, &lo_dummy, &hi);
  *low = lo / pass_reads;
  *high = hi / pass_reads;
}

void MemShadow::scrub_hits(int table, int lane, uint32_t index, uint64_t from, uint64_t to, uint64_t* sure,
                           uint64_t* possible) const {
  *sure = *possible = 0;
  if (table == MEM_FREE || to <= from) return;
  uint64_t low_from = 0, high_from = 0, low_to = 0, high_to = 0;
  scrub_reads(lane, from, &low_from, &high_from);
  scrub_reads(lane, to, &low_to, &high_to);
  std::vector<uint64_t> residues;
  if (table == MEM_ENTRY) {
    if (index < pass_reads) residues.push_back(index);
  } else {
    for (uint64_t r = index; r < pass_reads; r += slot_words) residues.push_back(r);
  }
  for (uint64_t r : residues) {
    *sure += count_residue(high_from, low_to, r, pass_reads);
    *possible += count_residue(low_from, high_to, r, pass_reads);
  }
}

}  // namespace pl
