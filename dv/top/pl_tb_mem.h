// Memory protection shadow of the reference model

#pragma once

#include <map>
#include <set>
#include <vector>

#include "pl_tb.h"

namespace pl {

enum MemTable { MEM_SLOT = 0, MEM_ENTRY = 1, MEM_FREE = 2 };
constexpr int kMemTables = 3;
constexpr int kMemDataBits[kMemTables] = {247, 218, 23};
constexpr int kMemCheckBits[kMemTables] = {9, 9, 6};
inline int mem_width(int table) { return kMemDataBits[table] + kMemCheckBits[table]; }
const char* mem_table_name(int table);

// What an operation finds in a word
enum MemResult { MEM_CLEAN = 0, MEM_CORRECTED = 1, MEM_UNCORRECTABLE = 2 };

// Codeword bits flipped in one stored word. A doubtful word may have been rewritten or written back unseen, so
// it may be clean already
struct MemWord {
  int flips = 0;
  int position[2] = {};
  bool doubtful = false;
  uint64_t written = 0;
  uint64_t scrubbed = 0;
};

// A saturating counter known within a range. Each count keeps its decision cycle, so that a read sees the counts
// that it surely shows and may see the recent ones
struct MemCounter {
  struct Count {
    uint64_t cycle = 0;
    bool sure = true;
  };
  uint32_t base = 0;
  bool unbounded = false;
  std::vector<Count> counts;
  void add(uint64_t cycle, bool sure) { counts.push_back(Count{cycle, sure}); }
  void range(uint64_t read_cycle, uint64_t* low, uint64_t* high) const;
};

// The scrubber of one lane, known as bounds on how many reads it has made
struct MemScrub {
  struct Segment {
    uint64_t from = 0;
    uint32_t interval = 0;
  };
  std::vector<Segment> segments;
  uint64_t start = 0;
  bool started = false;
  uint64_t due_low(uint64_t cycle) const;
  uint64_t due_high(uint64_t cycle) const;
};

class MemShadow {
 public:
  // Reads a scrub read may wait once offered, and the cycles from a decision to its count showing
  static constexpr uint64_t kScrubWait = 64;
  static constexpr uint64_t kShow = 3;

  // Sizes of the build: slot words per lane and reads per pass
  uint32_t slot_words = kSlots / 2;
  uint32_t pass_reads = kSlots / 2 > kLaneHandles ? kSlots / 2 : kLaneHandles;

  // Injection register
  uint32_t inject_index = 0;
  uint32_t inject_bits = 0;
  uint64_t armed_cycle = 0;
  uint64_t landed_cycle = 0;
  bool maybe_landed = false;

  // First uncorrectable word, with the cycles it changed, and whether its syndrome is known
  struct Record {
    uint64_t cycle = 0;
    uint32_t value = 0;
    bool syndrome_known = true;
    bool index_known = true;
  };
  std::vector<Record> records;
  bool held() const { return !records.empty() && (records.back().value >> 31); }

  uint32_t scrub_interval = 256;
  MemCounter counters[kLanes][kMemTables][2];
  MemScrub scrub[kLanes];
  std::map<uint32_t, MemWord> words;
  uint32_t lost[kLanes] = {};
  std::set<uint32_t> lost_handles;
  uint64_t planted = 0;

  void reset(uint64_t cycle, bool layout);
  void init_done(uint64_t cycle);
  static uint32_t key(int table, int lane, uint32_t index) { return uint32_t(table) << 24 | uint32_t(lane) << 16 | index; }
  MemWord* find(int table, int lane, uint32_t index);
  bool armed() const { return inject_bits >> 31; }
  int inject_table() const { return (inject_index >> 28) & 3; }
  int inject_lane() const { return (inject_index >> 16) & 1; }
  uint32_t inject_local() const { return inject_index & 0x1FFF; }

  // A whole-word write at a decision: clears the word and lands an armed injection that names it
  void write(int table, int lane, uint32_t index, uint64_t cycle, bool seen);
  void clean(int table, int lane, uint32_t index);
  bool record_at(uint64_t cycle, uint32_t* value) const;

  // Scrub reads of a lane selected by a cycle: sure and possible, and the passes shown at a cycle
  void scrub_reads(int lane, uint64_t cycle, uint64_t* low, uint64_t* high) const;
  void passes(int lane, uint64_t cycle, uint64_t* low, uint64_t* high) const;
  // Scrub reads that surely and that possibly read the word between two cycles
  void scrub_hits(int table, int lane, uint32_t index, uint64_t from, uint64_t to, uint64_t* sure,
                  uint64_t* possible) const;
  void set_interval(uint32_t interval, uint64_t cycle);
};

// Syndrome of a double flip when both bits are check bits, which needs no matrix; 0 otherwise
uint32_t mem_check_syndrome(int table, const MemWord& w);
int popcount32(uint32_t v);

}  // namespace pl
