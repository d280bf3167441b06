// Memory protection test steps

#pragma once

#include "pl_tb_steps.h"

namespace pl {

// MEM_COUNT of both lanes and the three tables, corrected then uncorrectable
struct MemCounts {
  uint32_t value[kLanes][kMemTables][2] = {};
};

uint32_t mem_count_addr(int lane, int table, bool uncorrectable);
uint32_t checked_read(Env& env, int port, uint32_t addr, int* resp = nullptr);
MemCounts read_counts(Env& env);
// Fails unless only the named counter moved, and by exactly rise
void expect_counts(Env& env, const MemCounts& before, const MemCounts& after, int lane, int table, bool uncorrectable,
                   uint32_t rise, const char* what);
void expect_no_counts(Env& env, const MemCounts& before, const MemCounts& after, const char* what);

// Arms the injection for one word; second < 0 flips one bit only
void arm_injection(Env& env, int table, int lane, uint32_t index, int first, int second = -1);
bool injection_landed(Env& env, const char* what);
void disarm_injection(Env& env);

// Table commands that return TABLE_CMD, checked by the model
uint32_t ecc_table_read(Env& env, int table, uint32_t index, uint32_t data[8]);
uint32_t ecc_table_write(Env& env, int table, uint32_t index, const uint32_t data[8]);
uint32_t repair_write(Env& env, int port, int table, uint32_t index, const uint32_t data[8]);

// A word read twice by table reads without a count: it was clean
void expect_clean(Env& env, int table, uint32_t index, const char* what);

void clear_mem_error(Env& env);
uint32_t mem_error(Env& env);
std::vector<TripRecord> memory_trips(Env& env, uint32_t* count);

// Configured gate with the exchange silent and scrubbing at the interval given
bool ecc_start(Env& env, uint32_t scrub_interval, Setup s = Setup());
Msg ecc_order(int slot, int side, uint32_t qty, int session = 0);
DcRecord ecc_record(int type, const Sent& order, uint32_t qty, uint32_t cum, int solicited = 0);
void dc_answer(Env& env, const DcRecord& r);

// Double-error steps: the desk's copy of a word, the record of the first error, repair and recovery of global
void slot_data(Env& env, int slot, uint32_t data[8]);
void entry_data(Env& env, uint32_t handle, uint32_t data[8]);
// MEM_ERROR, STATUS[5] and exactly one new MEMORY_ERROR record naming the word; syndrome < 0 leaves it open
void expect_recorded(Env& env, int table, int lane, uint32_t index, int syndrome, size_t trips_before,
                     const char* what);
size_t trip_count(Env& env);
void recover(Env& env, bool refused_first);
void repair_slot(Env& env, int slot);
void repair_entry(Env& env, uint32_t handle);

void ecc_double_scenarios(std::vector<ScenarioEntry>& list);
void ecc_unseen_scenarios(std::vector<ScenarioEntry>& list);

}  // namespace pl
