// Top-level harness steps shared by the scenarios

#pragma once

#include "pl_tb_env.h"
#include "pl_tb_model.h"

namespace pl {

// Standard configuration of a run
struct Setup {
  uint32_t weight[kPorts];
  uint32_t port_rate = 65536;
  uint32_t port_depth = 64;
  uint32_t cancel_rate = 4096;
  uint32_t cancel_depth = 4;
  uint32_t quota = 2048;
  uint64_t buy_limit = 1ULL << 44;
  uint64_t sell_limit = 1ULL << 44;
  uint64_t max_notional = 1ULL << 34;
  uint32_t max_qty = 100000;
  uint32_t account_rate = 65536;
  uint32_t account_depth = 64;
  int slots = 64;
  uint32_t long_limit = 1000000;
  uint32_t short_limit = 1000000;
  uint32_t band = 0x1000;
  uint32_t kill_action0 = 0;
  uint32_t kill_action1 = 0;
  bool live = true;
  bool prices = true;
  bool epoch = true;
  Setup() {
    for (int p = 0; p < kPorts; p++) weight[p] = 1;
  }
};

int slot_account(int slot);
int slot_symbol(int slot);
uint32_t symbol_price(int symbol);
void set_backpressure(Env& env, bool on);
bool wait_init(Env& env);
bool wait_walk(Env& env, uint64_t timeout);
void write_slot(Env& env, int slot, int account, int symbol, uint32_t long_limit, uint32_t short_limit,
                int32_t position);
void write_symbol(Env& env, int symbol, uint32_t band, bool restricted);
void write64(Env& env, uint32_t addr, uint64_t value);
void configure_port(Env& env, int p, const Setup& s);
void configure_account(Env& env, int a, const Setup& s);
bool bring_up(Env& env, const Setup& s);
Msg new_order(int slot, int side, uint32_t qty, int session = 0, int price_offset = 0);
Msg cancel_of(uint64_t token, int session);
Msg replace_of(const Msg& order, uint64_t token, uint32_t price, uint32_t qty);
const Sent& transact(Env& env, int port, const Msg& m, uint64_t timeout = 4000);
int expect_reason(Env& env, const Sent& s, int reason, const char* what);
void disable_exchange(Env& env);
void quiet_exchange(Env& env);
std::vector<TripRecord> read_ring(Env& env, int port, uint32_t* count, uint32_t* lost = nullptr,
                                  uint32_t* status = nullptr);
void print_ring(const std::vector<TripRecord>& records, uint32_t count);
void check_ring_now(Env& env, bool allow_loss = false);
void check_ring(Env& env, bool allow_loss = false);
bool write_epoch(Env& env);
void check_stats(Env& env);
void reconcile_scopes(Env& env);
int read_scope_state(Env& env, int scope);
void expect_scope(Env& env, int scope, int state, const char* when);
bool two_key_reset(Env& env, int scope, int gap = 0);
void arm(Env& env, int scope);
void print_latency(Env& env);
void start_traffic(Env& env, int port, double rate, std::vector<int> sessions = {0, 1, 2, 3});
void stop_traffic(Env& env);
void readback_slots(Env& env, int count);
void readback_order(Env& env, uint32_t handle);
void readback_orders(Env& env, const std::vector<uint64_t>& tokens);

// Self-match prevention: SMP_ACCOUNTS from the desk, and table 3 reads of both halves of one side or of both sides
// of a list of symbols, each checked once the model has passed it
int write_smp_accounts(Env& env, uint32_t mask);
void readback_ladder(Env& env, int symbol, int side);
void readback_ladders(Env& env, const std::vector<int>& symbols);


struct ScenarioEntry {
  const char* name;
  void (*run)(Env&);
};
void directed_scenarios(std::vector<ScenarioEntry>& list);
void kill_scenarios(std::vector<ScenarioEntry>& list);
void smp_scenarios(std::vector<ScenarioEntry>& list);
void throughput_scenarios(std::vector<ScenarioEntry>& list);
void lane_scenarios(std::vector<ScenarioEntry>& list);
void ecc_scenarios(std::vector<ScenarioEntry>& list);
void config_scenarios(std::vector<ScenarioEntry>& list);
void cancel_scenarios(std::vector<ScenarioEntry>& list);
void notional_scenarios(std::vector<ScenarioEntry>& list);

}  // namespace pl
