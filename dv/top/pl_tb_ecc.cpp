// Memory protection top-level tests: registers, single-bit errors and scrubbing

#include "pl_tb_ecc.h"

#include <algorithm>

#include "pl_tb_scenarios.h"

namespace pl {

// Steps shared with the double-error tests

uint32_t mem_count_addr(int lane, int table, bool uncorrectable) {
  return reg::MEM_COUNT + reg::MEM_COUNT_STRIDE * lane + 8 * table + (uncorrectable ? 4 : 0);
}

uint32_t checked_read(Env& env, int port, uint32_t addr, int* resp) {
  env.model->settle(env.cycle);
  int r = 0;
  uint32_t value = env.read(port, addr, &r);
  env.model->settle(env.cycle);
  env.model->check_mem_read(port, addr, value, r, env.cycle);
  if (resp) *resp = r;
  return value;
}

MemCounts read_counts(Env& env) {
  MemCounts c;
  for (int lane = 0; lane < kLanes; lane++)
    for (int table = 0; table < kMemTables; table++)
      for (int kind = 0; kind < 2; kind++) c.value[lane][table][kind] = checked_read(env, DESK, mem_count_addr(lane, table, kind));
  return c;
}

void expect_counts(Env& env, const MemCounts& before, const MemCounts& after, int lane, int table, bool uncorrectable,
                   uint32_t rise, const char* what) {
  bool ok = true;
  for (int l = 0; l < kLanes; l++)
    for (int t = 0; t < kMemTables; t++)
      for (int k = 0; k < 2; k++) {
        uint32_t want = l == lane && t == table && k == int(uncorrectable) ? rise : 0;
        uint32_t got = after.value[l][t][k] - before.value[l][t][k];
        if (got == want) continue;
        ok = false;
        report.fail(env.cycle, "%s: MEM_COUNT of lane %d, %s, %s rose by %u, expected %u (Memory protection "
                    "registers)", what, l, mem_table_name(t), k ? "uncorrectable" : "corrected", got, want);
      }
  if (ok)
    report.info("[%8llu] %-58s lane %d %s %s +%u", (unsigned long long)env.cycle, what, lane, mem_table_name(table),
                uncorrectable ? "uncorrectable" : "corrected", rise);
}

void expect_no_counts(Env& env, const MemCounts& before, const MemCounts& after, const char* what) {
  expect_counts(env, before, after, 0, 0, false, 0, what);
}

void arm_injection(Env& env, int table, int lane, uint32_t index, int first, int second) {
  env.write(DESK, reg::INJECT_INDEX, (index & 0x1FFF) | uint32_t(lane) << 16 | uint32_t(table) << 28);
  uint32_t bits = 1u << 31 | 1u << 16 | uint32_t(first & 0xFF);
  if (second >= 0) bits |= 1u << 17 | uint32_t(second & 0xFF) << 8;
  env.write(DESK, reg::INJECT_BITS, bits);
  env.run(4);
}

bool injection_landed(Env& env, const char* what) {
  uint32_t bits = checked_read(env, DESK, reg::INJECT_BITS);
  if (bits >> 31) {
    report.fail(env.cycle, "%s: INJECT_BITS still armed (0x%08x) after the write of the word it names (Memory "
                "protection registers)", what, bits);
    disarm_injection(env);
    return false;
  }
  return true;
}

void disarm_injection(Env& env) {
  env.write(DESK, reg::INJECT_BITS, 0);
  env.run(4);
}

namespace {

uint32_t table_command(Env& env, int port, uint32_t cmd) {
  auto go = env.post_write(port, reg::TABLE_CMD, cmd);
  env.run_until([&] { return go->done; }, 2000, "table command");
  env.last_table_decision = go->accept_cycle + Model::kGoToDecision;
  uint32_t status = 0;
  uint64_t start = env.cycle;
  do {
    status = env.read(port, reg::TABLE_CMD);
    if (env.hung || env.cycle - start > 4000) {
      report.fail(env.cycle, "table command 0x%03x never finished", cmd);
      break;
    }
  } while (status & reg::CMD_GO);
  return status;
}

}  // namespace

uint32_t ecc_table_read(Env& env, int table, uint32_t index, uint32_t data[8]) {
  env.model->settle(env.cycle);
  int lane = lane_of(index);
  int mt = table == TABLE_SLOT ? MEM_SLOT : MEM_ENTRY;
  bool doubtful = false;
  bool needed = table == TABLE_SLOT || int(lane_index(index)) < env.model->handles_fresh(lane);
  bool bad = needed && env.model->mem_flips(mt, lane, lane_index(index), &doubtful) == 2;
  Order before = env.model->order_entry(index);
  env.table_read(DESK, table, index, data);
  uint32_t cmd = env.last_table_cmd;
  env.model->settle(env.cycle);
  env.model->check_table_read(table, index, data, cmd & reg::CMD_ERROR, env.cycle, &before, env.last_table_decision);
  if (bool(cmd & reg::CMD_MEM_ERROR) != bad)
    report.fail(env.cycle, "table %d read of entry %u: memory error bit %d, expected %d (Table access)", table, index,
                bool(cmd & reg::CMD_MEM_ERROR), bad);
  return cmd;
}

uint32_t ecc_table_write(Env& env, int table, uint32_t index, const uint32_t data[8]) {
  env.model->settle(env.cycle);
  bool bad = table == TABLE_SLOT && env.model->mem_flips(MEM_SLOT, lane_of(index), lane_index(index)) == 2;
  env.table_write(DESK, table, index, data);
  uint32_t cmd = env.last_table_cmd;
  env.model->settle(env.cycle);
  if (table == TABLE_SLOT && bool(cmd & reg::CMD_MEM_ERROR) != bad)
    report.fail(env.cycle, "slot table write of entry %u: memory error bit %d, expected %d (Table access)", index,
                bool(cmd & reg::CMD_MEM_ERROR), bad);
  return cmd;
}

uint32_t repair_write(Env& env, int port, int table, uint32_t index, const uint32_t data[8]) {
  env.model->settle(env.cycle);
  for (int i = 0; i < 8; i++) env.write(port, reg::TABLE_DATA + 4 * i, data[i]);
  env.write(port, reg::TABLE_INDEX, index);
  uint32_t cmd = table_command(env, port, uint32_t(table) | reg::CMD_WRITE | reg::CMD_REPAIR | reg::CMD_GO);
  env.model->table_decided = env.last_table_decision;
  env.model->on_table_repair(port, table, index, data, cmd & reg::CMD_ERROR, cmd & reg::CMD_MEM_ERROR, env.cycle);
  env.model->settle(env.cycle);
  report.info("[%8llu] repair write of table %d entry %u from the %s port: TABLE_CMD 0x%03x",
              (unsigned long long)env.cycle, table, index, port == DESK ? "desk" : "safety", cmd);
  return cmd;
}

void expect_clean(Env& env, int table, uint32_t index, const char* what) {
  uint32_t data[8];
  MemCounts before = read_counts(env);
  ecc_table_read(env, table, index, data);
  ecc_table_read(env, table, index, data);
  MemCounts after = read_counts(env);
  char text[96];
  std::snprintf(text, sizeof text, "%s, then two reads", what);
  expect_no_counts(env, before, after, text);
}

void clear_mem_error(Env& env) {
  env.write(DESK, reg::MEM_ERROR_CLEAR, 1);
  env.run(8);
}

uint32_t mem_error(Env& env) { return checked_read(env, DESK, reg::MEM_ERROR); }

std::vector<TripRecord> memory_trips(Env& env, uint32_t* count) {
  env.model->settle(env.cycle);
  std::vector<TripRecord> trips;
  for (const auto& r : read_ring(env, DESK, count))
    if (r.kind == 1 && r.cause == CAUSE_MEMORY_ERROR) trips.push_back(r);
  return trips;
}

bool ecc_start(Env& env, uint32_t scrub_interval, Setup s) {
  env.reset(8);
  if (!bring_up(env, s)) return false;
  disable_exchange(env);
  env.write(DESK, reg::SCRUB_INTERVAL, scrub_interval);
  env.run(8);
  return !env.hung;
}

Msg ecc_order(int slot, int side, uint32_t qty, int session) {
  static uint32_t client = 0x200000;
  Msg m = new_order(slot, side, qty, session);
  m.client_id = client++;
  return m;
}

DcRecord ecc_record(int type, const Sent& order, uint32_t qty, uint32_t cum, int solicited) {
  DcRecord r;
  r.type = type;
  r.session = order.intent.session;
  r.side = order.intent.side;
  r.symbol = order.intent.symbol;
  r.token = order.rsp.token;
  r.price = order.intent.price;
  r.qty = qty;
  r.cum = cum;
  r.solicited = solicited;
  return r;
}

void dc_answer(Env& env, const DcRecord& r) {
  env.send_dropcopy(r);
  env.wait_quiet(4000);
}

namespace {

// Register types, reset values and the safety port

void expect_value(Env& env, int port, uint32_t addr, uint32_t want, int want_resp, const char* what) {
  int resp = 0;
  uint32_t got = checked_read(env, port, addr, &resp);
  if (got != want || resp != want_resp)
    report.fail(env.cycle, "%s: read of 0x%04x gave 0x%08x %s, expected 0x%08x %s", what, addr, got,
                resp ? "SLVERR" : "OKAY", want, want_resp ? "SLVERR" : "OKAY");
}

void expect_write(Env& env, int port, uint32_t addr, uint32_t data, int want_resp, const char* what) {
  int resp = env.write(port, addr, data);
  if (resp != want_resp)
    report.fail(env.cycle, "%s: %s write of 0x%08x to 0x%04x answered %s, expected %s (Access rules)", what,
                port == DESK ? "desk" : "safety", data, addr, resp ? "SLVERR" : "OKAY", want_resp ? "SLVERR" : "OKAY");
}

void scenario_ecc_registers(Env& env) {
  env.reset(8);
  if (!wait_init(env)) return;

  // Reset values on both ports
  for (int port : {DESK, SAFETY}) {
    expect_value(env, port, reg::VERSION, reg::BLOCK_VERSION, 0, "VERSION");
    expect_value(env, port, reg::SCRUB_INTERVAL, 256, 0, "SCRUB_INTERVAL after reset");
    expect_value(env, port, reg::MEM_ERROR, 0, 0, "MEM_ERROR after reset");
    expect_value(env, port, reg::MEM_ERROR_CLEAR, 0, 0, "MEM_ERROR_CLEAR reads 0");
    expect_value(env, port, reg::INJECT_INDEX, 0, 0, "INJECT_INDEX after reset");
    expect_value(env, port, reg::INJECT_BITS, 0, 0, "INJECT_BITS after reset");
    for (int lane = 0; lane < kLanes; lane++)
      for (int table = 0; table < kMemTables; table++)
        for (int kind = 0; kind < 2; kind++)
          expect_value(env, port, mem_count_addr(lane, table, kind), 0, 0, "MEM_COUNT after reset");
    uint32_t status = env.read(port, reg::STATUS);
    if (status & reg::STATUS_MEM_ERROR) report.fail(env.cycle, "STATUS[5] set after reset (Common registers)");
  }

  // Unmapped holes among the memory protection registers
  for (uint32_t addr : {0x1414u, 0x143Cu, 0x1458u, 0x145Cu, 0x1478u, 0x147Cu, 0x1488u}) {
    expect_value(env, DESK, addr, 0, 2, "unmapped read");
    expect_write(env, DESK, addr, 1, 2, "unmapped write");
  }

  // Types: RW from the desk only, RO, WD
  const uint32_t rw[] = {reg::SCRUB_INTERVAL, reg::INJECT_INDEX, reg::INJECT_BITS, mem_count_addr(0, MEM_SLOT, false),
                         mem_count_addr(1, MEM_FREE, true)};
  for (uint32_t addr : rw) expect_write(env, SAFETY, addr, 0x5A5A, 2, "RW register from the safety port");
  expect_write(env, DESK, reg::MEM_ERROR, 1, 2, "MEM_ERROR is read only");
  expect_write(env, SAFETY, reg::MEM_ERROR, 1, 2, "MEM_ERROR is read only");
  expect_write(env, DESK, reg::SCRUB_PASSES, 1, 2, "SCRUB_PASSES is read only");
  expect_write(env, SAFETY, reg::SCRUB_PASSES + 4, 1, 2, "SCRUB_PASSES is read only");
  expect_write(env, SAFETY, reg::MEM_ERROR_CLEAR, 1, 2, "MEM_ERROR_CLEAR from the safety port");
  expect_write(env, DESK, reg::MEM_ERROR_CLEAR, 1, 0, "MEM_ERROR_CLEAR from the desk");

  // Written values, with the unnamed bits read as 0
  expect_write(env, DESK, reg::SCRUB_INTERVAL, 0, 0, "SCRUB_INTERVAL off");
  expect_value(env, SAFETY, reg::SCRUB_INTERVAL, 0, 0, "SCRUB_INTERVAL written");
  expect_write(env, DESK, reg::INJECT_INDEX, 0xFFFFFFFF, 0, "INJECT_INDEX");
  expect_value(env, DESK, reg::INJECT_INDEX, 0x30011FFF, 0, "INJECT_INDEX named bits");
  expect_write(env, DESK, reg::INJECT_BITS, 0x7FFFFFFF, 0, "INJECT_BITS disarmed");
  expect_value(env, DESK, reg::INJECT_BITS, 0x0003FFFF, 0, "INJECT_BITS named bits");
  expect_write(env, DESK, reg::INJECT_BITS, 0, 0, "INJECT_BITS clear");
  expect_write(env, DESK, reg::INJECT_INDEX, 0, 0, "INJECT_INDEX clear");
  for (int lane = 0; lane < kLanes; lane++)
    for (int table = 0; table < kMemTables; table++)
      for (int kind = 0; kind < 2; kind++) {
        uint32_t value = 0x1000u * (lane + 1) + 0x100u * table + kind;
        expect_write(env, DESK, mem_count_addr(lane, table, kind), value, 0, "MEM_COUNT written");
        expect_value(env, SAFETY, mem_count_addr(lane, table, kind), value, 0, "MEM_COUNT written");
      }
  for (int lane = 0; lane < kLanes; lane++)
    for (int table = 0; table < kMemTables; table++)
      for (int kind = 0; kind < 2; kind++) expect_write(env, DESK, mem_count_addr(lane, table, kind), 0, 0, "MEM_COUNT");

  // TABLE_CMD keeps repair with write, and the repair bit alone reads nothing different
  expect_write(env, DESK, reg::TABLE_CMD, uint32_t(TABLE_SLOT) | reg::CMD_WRITE | reg::CMD_REPAIR, 0, "TABLE_CMD");
  uint32_t cmd = env.read(DESK, reg::TABLE_CMD);
  if ((cmd & 0x7FF) != (reg::CMD_WRITE | reg::CMD_REPAIR))
    report.fail(env.cycle, "TABLE_CMD reads 0x%03x after a write of table 0, write and repair (Table access)", cmd);
  expect_write(env, DESK, reg::TABLE_CMD, 0, 0, "TABLE_CMD");

  // A repair from the safety port and repairs of the other tables end with the error bit
  uint32_t data[8] = {};
  repair_write(env, SAFETY, TABLE_SLOT, 2, data);
  repair_write(env, DESK, TABLE_SYMBOL, 2, data);
  repair_write(env, DESK, TABLE_SMP, 2, data);
  repair_write(env, DESK, TABLE_ORDER, 40, data);
  uint32_t cmd_safety = env.read(SAFETY, reg::TABLE_CMD);
  if (!(cmd_safety & reg::CMD_ERROR) || (cmd_safety & reg::CMD_MEM_ERROR))
    report.fail(env.cycle, "safety TABLE_CMD reads 0x%03x after a repair, expected error without memory error",
                cmd_safety);

  // SCRUB_INTERVAL back to its default, which is on, then a full reset restores every value
  expect_write(env, DESK, reg::SCRUB_INTERVAL, 256, 0, "SCRUB_INTERVAL default");
  expect_write(env, DESK, reg::SCRUB_INTERVAL, 77, 0, "SCRUB_INTERVAL");
  expect_write(env, DESK, mem_count_addr(1, MEM_ENTRY, true), 9, 0, "MEM_COUNT");
  env.reset(8);
  if (!wait_init(env)) return;
  expect_value(env, DESK, reg::SCRUB_INTERVAL, 256, 0, "SCRUB_INTERVAL after a second reset");
  expect_value(env, DESK, mem_count_addr(1, MEM_ENTRY, true), 0, 0, "MEM_COUNT after a second reset");
  expect_value(env, DESK, reg::SCRUB_PASSES, 0, 0, "SCRUB_PASSES after reset");
  report.info("[%8llu] memory protection registers checked", (unsigned long long)env.cycle);
}

// Counters at saturation

void scenario_ecc_saturate(Env& env) {
  if (!ecc_start(env, 0)) return;
  const int slot = 6;
  int lane = lane_of(slot);
  uint32_t index = lane_index(slot);
  env.write(DESK, mem_count_addr(lane, MEM_SLOT, false), 0xFFFFFFFE);
  env.write(DESK, mem_count_addr(lane, MEM_SLOT, true), 0xFFFFFFFE);
  uint32_t data[8];
  for (int round = 0; round < 3; round++) {
    arm_injection(env, MEM_SLOT, lane, index, 3 + round);
    write_slot(env, slot, slot_account(slot), slot_symbol(slot), 1000000, 1000000, 0);
    injection_landed(env, "single flip for saturation");
    ecc_table_read(env, TABLE_SLOT, slot, data);
  }
  expect_value(env, DESK, mem_count_addr(lane, MEM_SLOT, false), 0xFFFFFFFF, 0, "corrected count saturated");

  // Uncorrectable counts saturate too, and the first trips global
  for (int round = 0; round < 3; round++) {
    arm_injection(env, MEM_SLOT, lane, index, 250, 255);
    ecc_table_write(env, TABLE_SLOT, slot, data);
    injection_landed(env, "double flip for saturation");
    ecc_table_read(env, TABLE_SLOT, slot, data);
    env.model->settle(env.cycle);
    const SlotState& s = env.model->slot(slot);
    uint32_t fix[8] = {s.long_limit, s.short_limit, uint32_t(s.position), uint32_t(s.open_buy), uint32_t(s.open_sell),
                       uint32_t(s.account) | uint32_t(s.symbol) << 16, 0, 0};
    repair_write(env, DESK, TABLE_SLOT, slot, fix);
  }
  expect_value(env, DESK, mem_count_addr(lane, MEM_SLOT, true), 0xFFFFFFFF, 0, "uncorrectable count saturated");
  uint32_t count = 0;
  auto trips = memory_trips(env, &count);
  if (trips.size() != 1) report.fail(env.cycle, "%zu MEMORY_ERROR trips, expected 1", trips.size());

  // A desk write still sets a saturated counter
  env.write(DESK, mem_count_addr(lane, MEM_SLOT, false), 5);
  expect_value(env, DESK, mem_count_addr(lane, MEM_SLOT, false), 5, 0, "counter written after saturation");
  clear_mem_error(env);
  two_key_reset(env, kScopeGlobal);
  arm(env, kScopeGlobal);
  check_ring(env);
}

}  // namespace

void ecc_single_scenarios(std::vector<ScenarioEntry>& list);

void ecc_scenarios(std::vector<ScenarioEntry>& list) {
  list.push_back({"ecc-registers", scenario_ecc_registers});
  list.push_back({"ecc-saturate", scenario_ecc_saturate});
  ecc_single_scenarios(list);
  ecc_double_scenarios(list);
}

}  // namespace pl
