// Reference model: memory protection registers and table commands

#include <algorithm>

#include "pl_tb_model.h"

namespace pl {

namespace {

constexpr uint64_t kMemReadSlack = 16;

uint32_t bits_of(const uint32_t* data, int lsb, int width) {
  uint64_t v = 0;
  for (int b = 0; b < width; b++) v |= uint64_t((data[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1) << b;
  return uint32_t(v);
}

void put_bits(uint32_t* data, uint32_t* mask, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    if ((value >> b) & 1) data[bit / 32] |= 1u << (bit % 32);
    if (mask) mask[bit / 32] |= 1u << (bit % 32);
  }
}

// A syndrome the model does not know must still be a double error's: not zero, of even weight
bool syndrome_plausible(uint32_t syndrome, int table) {
  uint32_t width_mask = table == MEM_FREE ? 0x3F : 0x1FF;
  return syndrome != 0 && !(syndrome & ~width_mask) && popcount32(syndrome) % 2 == 0;
}

}  // namespace

// Reads of MEM_ERROR, the counters, the injection registers, SCRUB_PASSES, STATUS[5] and the holes between them,
// with the model settled to the read
void Model::check_mem_read(int port, uint32_t addr, uint32_t data, int resp, uint64_t cycle) {
  addr &= 0xFFFC;
  const char* who = port == DESK ? "desk" : "safety";
  mem_catch_up_all(cycle);
  bool hole = (addr > reg::INJECT_BITS && addr < reg::MEM_COUNT) ||
              (addr >= reg::MEM_COUNT && addr < reg::SCRUB_PASSES && (addr & 0x1F) >= 0x18) ||
              (addr >= reg::SCRUB_PASSES + 8 && addr < 0x1500);
  if (hole) {
    if (resp != 2 || data != 0)
      report.fail(cycle, "%s read of unmapped 0x%04x answered %s with 0x%08x, expected SLVERR and 0 (Access rules)",
                  who, addr, resp ? "SLVERR" : "OKAY", data);
    return;
  }
  if (resp != 0 && addr != reg::STATUS) {
    report.fail(cycle, "%s read of 0x%04x answered SLVERR (Memory protection registers)", who, addr);
    return;
  }

  // Record values in force over the read's window
  std::vector<MemShadow::Record> recent;
  for (size_t i = 0; i < mem.records.size(); i++) {
    bool last = i + 1 == mem.records.size();
    bool current = last || mem.records[i + 1].cycle + kMemReadSlack >= cycle;
    if (mem.records[i].cycle <= cycle && current) recent.push_back(mem.records[i]);
  }

  if (addr == reg::STATUS) {
    if (resp) return;
    bool held = data & reg::STATUS_MEM_ERROR;
    bool seen = false;
    for (const auto& r : recent) seen |= bool(r.value >> 31) == held;
    if (!seen)
      report.fail(cycle, "STATUS[5] reads %d, the model %s MEM_ERROR (Common registers)", held,
                  mem.held() ? "holds" : "does not hold");
  } else if (addr == reg::SCRUB_INTERVAL) {
    if (data != mem.scrub_interval)
      report.fail(cycle, "SCRUB_INTERVAL reads %u, the model has %u (Memory protection registers)", data,
                  mem.scrub_interval);
  } else if (addr == reg::MEM_ERROR) {
    bool seen = false;
    for (const auto& r : recent) {
      int table = (r.value >> 28) & 3;
      uint32_t mask = 0xFFFFFFFFu;
      if (!r.syndrome_known) mask &= ~(0x1FFu << 13);
      if (!r.index_known) mask &= ~0x1FFFu;
      bool ok = (data & mask) == (r.value & mask);
      if (ok && !r.syndrome_known && (r.value >> 31)) ok = syndrome_plausible((data >> 13) & 0x1FF, table);
      seen |= ok;
    }
    if (!seen)
      report.fail(cycle, "MEM_ERROR reads 0x%08x, the model has 0x%08x%s (Memory protection registers)", data,
                  mem.records.back().value, mem.records.back().syndrome_known ? "" : " with the syndrome open");
  } else if (addr == reg::MEM_ERROR_CLEAR) {
    if (data) report.fail(cycle, "MEM_ERROR_CLEAR reads 0x%08x, expected 0 (Access rules)", data);
  } else if (addr == reg::INJECT_INDEX) {
    if (data != mem.inject_index)
      report.fail(cycle, "INJECT_INDEX reads 0x%08x, the model has 0x%08x (Memory protection registers)", data,
                  mem.inject_index);
  } else if (addr == reg::INJECT_BITS) {
    bool recent_landing = mem.landed_cycle + kMemReadSlack >= cycle && mem.landed_cycle <= cycle + 4;
    if (mem.armed() && !(data >> 31)) mem_landed_unseen(cycle);
    uint32_t want = mem.inject_bits;
    uint32_t mask = recent_landing ? 0x7FFFFFFFu : 0xFFFFFFFFu;
    if ((data & mask) != (want & mask))
      report.fail(cycle, "INJECT_BITS reads 0x%08x, the model has 0x%08x (Memory protection registers)", data, want);
  } else if (addr >= reg::MEM_COUNT && addr < reg::SCRUB_PASSES) {
    int lane = (addr - reg::MEM_COUNT) / reg::MEM_COUNT_STRIDE;
    int table = (addr & 0x1F) / 8;
    bool uncorrectable = (addr >> 2) & 1;
    uint64_t low = 0, high = 0;
    mem_count_range(lane, table, uncorrectable, cycle, &low, &high);
    if (data < low || data > high)
      report.fail(cycle, "MEM_COUNT of lane %d, %s, %s reads %u, the model has %llu to %llu (Memory protection "
                  "registers)", lane, mem_table_name(table), uncorrectable ? "uncorrectable" : "corrected", data,
                  (unsigned long long)low, (unsigned long long)high);
  } else if (addr == reg::SCRUB_PASSES || addr == reg::SCRUB_PASSES + 4) {
    int lane = (addr - reg::SCRUB_PASSES) / 4;
    uint64_t low = 0, high = 0;
    mem.passes(lane, cycle, &low, &high);
    if (data < uint32_t(low) || data > uint32_t(high))
      report.fail(cycle, "SCRUB_PASSES of lane %d reads %u, the model has %llu to %llu (Scrubbing)", lane, data,
                  (unsigned long long)low, (unsigned long long)high);
  }
}

// A table read of a slot word or an entry: counts it, and writes back a corrected word that is not free
int Model::mem_table_result(int table, uint32_t index, uint64_t cycle, bool* forwarded) {
  *forwarded = false;
  int mt = table == TABLE_SLOT ? MEM_SLOT : table == TABLE_ORDER ? MEM_ENTRY : -1;
  if (mt < 0) return MEM_CLEAN;
  int lane = lane_of(index);
  uint32_t local = lane_index(index);
  if (mt == MEM_ENTRY && local >= fresh[lane]) return MEM_CLEAN;
  bool free_entry = mt == MEM_ENTRY && (!orders[index].allocated || orders[index].state == ORDER_FREE);
  int result = mem_meet(mt, lane, local, cycle, true, free_entry);
  if (result == MEM_CORRECTED && !free_entry) mem.write(mt, lane, local, cycle, true);
  if (result == MEM_UNCORRECTABLE && mem.records.back().syndrome_known && ((mem.records.back().value >> 13) & 0x1FF) == 0)
    *forwarded = true;
  return result;
}

// Raw data bits of an uncorrectable word: the fields as the model holds them, with at most the flipped data bits
// changed. Where the model knows every field of an entry the count is exact. A free entry's raw fields are the
// block's own.
bool Model::check_raw_read(int table, uint32_t index, const uint32_t* data, bool forwarded, uint64_t cycle) {
  int mt = table == TABLE_SLOT ? MEM_SLOT : MEM_ENTRY;
  int lane = lane_of(index);
  uint32_t want[8] = {}, mask[8] = {};
  bool exact = false;
  if (mt == MEM_SLOT) {
    const SlotState& s = slots[index];
    put_bits(want, mask, 0, 32, s.long_limit);
    put_bits(want, mask, 32, 32, s.short_limit);
    put_bits(want, mask, 64, 32, uint32_t(s.position));
    put_bits(want, mask, 96, 32, uint32_t(s.open_buy));
    put_bits(want, mask, 128, 32, uint32_t(s.open_sell));
    put_bits(want, mask, 160, 5, s.account);
    put_bits(want, mask, 176, 12, s.symbol);
  } else {
    const Order& o = orders[index];
    if (!o.allocated || o.state == ORDER_FREE) return true;
    put_bits(want, mask, 0, 32, o.price);
    put_bits(want, mask, 32, 32, o.qty);
    put_bits(want, mask, 64, 32, o.filled);
    if (o.request == REQ_REPLACE) {
      put_bits(want, mask, 96, 32, o.new_price);
      put_bits(want, mask, 128, 32, o.new_qty);
      exact = true;
    }
    put_bits(want, mask, 160, 13, o.slot);
    put_bits(want, mask, 176, 12, o.symbol);
    put_bits(want, mask, 192, 5, o.account);
    put_bits(want, mask, 200, 4, o.port);
    put_bits(want, mask, 208, 2, o.session);
    put_bits(want, mask, 212, 1, o.side);
    put_bits(want, mask, 213, 1, o.price_tracked);
    put_bits(want, mask, 214, 1, o.new_price_tracked);
    put_bits(want, mask, 216, 2, o.state);
    put_bits(want, mask, 218, 2, o.request);
    put_bits(want, mask, 220, 1, 0);
    put_bits(want, mask, 221, 1, o.request_expired);
    put_bits(want, mask, 222, 1, o.cancel_expired);
    put_bits(want, mask, 223, 1, o.cancel_gate);
    put_bits(want, mask, 234, 2, o.cancels);
    put_bits(want, mask, 224, 10, o.generation);
  }
  int data_flips = 0;
  if (MemWord* w = mem.find(mt, lane, lane_index(index)))
    for (int k = 0; k < w->flips; k++) data_flips += w->position[k] < kMemDataBits[mt];
  if (forwarded) data_flips = 0, exact = true;
  int differ = 0, outside = 0;
  for (int i = 0; i < 8; i++) {
    differ += popcount32((data[i] ^ want[i]) & mask[i]);
    if (mt == MEM_ENTRY) outside += popcount32(data[i] & ~mask[i] & (i == 3 || i == 4 ? 0 : 0xFFFFFFFFu));
  }
  bool ok = exact ? differ == data_flips : differ <= data_flips;
  if (!ok || outside)
    report.fail(cycle, "table %d entry %u read uncorrectable: %d field bits differ from the model, which flipped %d "
                "data bits%s, and %d bits outside the fields are set (What an uncorrectable word does)", table, index,
                differ, data_flips, forwarded ? " and forwarded the word as written" : "", outside);
  return ok && !outside;
}

void Model::on_table_repair(int port, int table, uint32_t index, const uint32_t data[8], bool error, bool mem_error,
                            uint64_t cycle) {
  if (mem_error)
    report.fail(cycle, "repair write of table %d entry %u set the memory error bit, but a repair reads nothing "
                "(Repair)", table, index);
  bool refused = port == SAFETY || (table != TABLE_SLOT && table != TABLE_ORDER) ||
                 (table == TABLE_SLOT && index >= kSlots) || (table == TABLE_ORDER && index >= kHandles);
  if (refused) {
    if (!error)
      report.fail(cycle, "repair write of table %d entry %u from %s ended without the error bit (Repair)", table, index,
                  port == DESK ? "desk" : "safety");
    return;
  }
  Event e;
  e.port = table | 0x10;
  e.addr = index;
  e.id = error;
  for (int i = 0; i < 8; i++) e.data[i] = data[i];
  if (table_decided && table_decided <= cycle) e.beats = {table_decided};
  table_decided = 0;
  push_event(cycle, EV_TABLE, e);
}

namespace {

// Encodings of an order entry that some sequence of operations can leave
bool order_entry_reachable(const uint32_t* data) {
  uint32_t state = bits_of(data, 216, 2), request = bits_of(data, 218, 2), cancels = bits_of(data, 234, 2);
  bool request_expired = bits_of(data, 221, 1), cancel_expired = bits_of(data, 222, 1);
  bool cancel_gate = bits_of(data, 223, 1);
  if (state == 3 || request == 3 || (request_expired && request == 0)) return false;
  if (cancels == 0 && (cancel_expired || cancel_gate)) return false;
  if (cancels == 3 && !cancel_gate) return false;
  if (state != ORDER_FREE) return true;

  // A free entry holds its generation and nothing else
  static const int fields[][2] = {{0, 173},  {176, 12}, {192, 5}, {200, 4}, {208, 2},
                                  {212, 3},  {218, 2},  {221, 3}, {234, 2}};
  for (const auto& f : fields)
    for (int b = f[0]; b < f[0] + f[1]; b++)
      if (bits_of(data, b, 1)) return false;
  return true;
}

}  // namespace

void Model::apply_repair(int table, uint32_t index, const uint32_t* data, int flags, uint64_t cycle,
                         uint64_t decided) {
  bool error = flags & 1;
  int lane = lane_of(index);
  uint32_t local = lane_index(index);
  bool want_error = table == TABLE_ORDER && local >= fresh[lane];

  // Refuse an entry that no operation can leave
  if (table == TABLE_ORDER) want_error |= !order_entry_reachable(data);
  if (error != want_error)
    report.fail(cycle, "repair write of table %d entry %u ended with error %d, model expects %d (Repair)", table, index,
                error, want_error);
  if (error || want_error) return;
  if (table == TABLE_SLOT) {
    SlotState& s = slots[index];
    s.long_limit = data[0];
    s.short_limit = data[1];
    s.position = int32_t(data[2]);
    s.open_buy = data[3];
    s.open_sell = data[4];
    s.account = data[5] & 0x1F;
    s.symbol = (data[5] >> 16) & 0xFFF;
    mem.write(MEM_SLOT, lane, local, decided, true);
    return;
  }

  // The entry takes every field, and nothing else changes, so its held values are taken as written
  Order& o = orders[index];
  o.price = data[0];
  o.qty = data[1];
  o.filled = data[2];
  o.new_price = data[3];
  o.new_qty = data[4];
  o.slot = bits_of(data, 160, 13);
  o.symbol = bits_of(data, 176, 12);
  o.account = bits_of(data, 192, 5);
  o.port = bits_of(data, 200, 4);
  o.session = bits_of(data, 208, 2);
  o.side = bits_of(data, 212, 1);
  o.price_tracked = bits_of(data, 213, 1);
  o.new_price_tracked = bits_of(data, 214, 1);
  o.state = bits_of(data, 216, 2);
  o.request = bits_of(data, 218, 2);
  o.cancels = bits_of(data, 234, 2);
  o.request_expired = bits_of(data, 221, 1);
  o.cancel_expired = bits_of(data, 222, 1);
  o.cancel_gate = bits_of(data, 223, 1);
  o.generation = bits_of(data, 224, 10);
  o.token = make_token(epoch, o.generation, index);
  compute_held(o);
  mem.write(MEM_ENTRY, lane, local, decided, true);
}

// A slot table write reads the word for its read-only fields, so an uncorrectable word refuses it
void Model::apply_slot_write(uint32_t index, const uint32_t* data, bool error, uint64_t cycle, uint64_t decided) {
  int lane = lane_of(index);
  uint32_t local = lane_index(index);
  int result = mem_meet(MEM_SLOT, lane, local, decided, true, false);
  bool want_error = result == MEM_UNCORRECTABLE;
  if (error != want_error)
    report.fail(cycle, "slot table write of entry %u ended with error %d, model expects %d (Table access)", index, error,
                want_error);
  if (want_error || error) return;
  apply_table(TABLE_SLOT, index, data, cycle);
  mem.write(MEM_SLOT, lane, local, decided, true);
}

}  // namespace pl
