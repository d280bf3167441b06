// Self-match prevention top-level tests

#include <algorithm>
#include <string>

#include "pl_tb_ecc.h"
#include "pl_tb_scenarios.h"

namespace pl {

namespace {

// The depth test lays out the default of 8 levels
constexpr int kLevels = kSmpLevelsMax;
constexpr int kBuy = 0;
constexpr int kSell = 1;

const char* outcome_name(int reason) { return reason == RSN_NONE ? "ack" : reason_name(reason); }

// One account's slot on a symbol, and the port and session it trades from
struct Trader {
  int account = 0;
  int slot = 0;
  int symbol = 0;
  int port = 0;
  int session = 0;
};

// An order the test follows, with the price and quantity in force
struct Live {
  Msg msg;
  uint64_t token = 0;
  int port = 0;
};

using Levels = std::vector<std::pair<uint32_t, uint32_t>>;

Trader trader(Env& env, int account, int slot, int symbol, int port, int session = 0) {
  write_slot(env, slot, account, symbol, 1000000, 1000000, 0);
  Trader t;
  t.account = account;
  t.slot = slot;
  t.symbol = symbol;
  t.port = port;
  t.session = session;
  return t;
}

Msg order_of(const Trader& t, int side, uint32_t price, uint32_t qty = 10) {
  Msg m;
  m.type = MSG_NEW;
  m.session = t.session;
  m.side = side;
  m.account = t.account;
  m.slot = t.slot;
  m.symbol = t.symbol;
  m.price = price;
  m.qty = qty;
  return m;
}

uint32_t bit(int account) { return 1u << account; }

void set_participants(Env& env, uint32_t mask) {
  int resp = env.write(DESK, reg::SMP_ACCOUNTS, mask);
  if (resp) report.fail(env.cycle, "SMP_ACCOUNTS write of 0x%08x answered SLVERR (Common registers)", mask);
  uint32_t got = env.read(DESK, reg::SMP_ACCOUNTS, &resp);
  if (resp || got != mask)
    report.fail(env.cycle, "SMP_ACCOUNTS reads 0x%08x%s after a write of 0x%08x (Common registers)", got,
                resp ? " with SLVERR" : "", mask);
  else
    report.info("[%8llu] SMP_ACCOUNTS 0x%08x", (unsigned long long)env.cycle, mask);
}

int outcome(const Sent& s) {
  if (!s.responded) return -1;
  return s.rsp.kind == RSP_ACK ? RSN_NONE : s.rsp.reason;
}

int check(Env& env, const Sent& s, int reason, const char* what) {
  int got = outcome(s);
  if (got != reason)
    report.fail(env.cycle, "%s: got %s, expected %s", what, got < 0 ? "no response" : outcome_name(got),
                outcome_name(reason));
  else
    report.info("[%8llu] %-60s %s", (unsigned long long)env.cycle, what, outcome_name(got));
  return got;
}

const Sent& decide(Env& env, int port, const Msg& m, int reason, const char* what) {
  const Sent& s = transact(env, port, m);
  check(env, s, reason, what);
  env.wait_quiet(4000);
  return s;
}

DcRecord record_of(int type, const Live& o, uint32_t price, uint32_t qty, uint32_t cum, int solicited) {
  DcRecord r;
  r.type = type;
  r.session = o.msg.session;
  r.side = o.msg.side;
  r.symbol = o.msg.symbol;
  r.token = o.token;
  r.price = price;
  r.qty = qty;
  r.cum = cum;
  r.solicited = solicited;
  return r;
}

// Sends one exchange record for an order the gate has sent, and lets it reach the lane
void answer(Env& env, int type, const Live& o, uint32_t price, uint32_t qty, uint32_t cum = 0, int solicited = 0) {
  if (!o.token) {
    report.fail(env.cycle, "no token to answer: the order it names was never acked");
    return;
  }
  env.send_dropcopy(record_of(type, o, price, qty, cum, solicited));
  env.wait_quiet(4000);
}

void exchange_reject(Env& env, const Live& o) { answer(env, DC_EXCH_REJECT, o, o.msg.price, o.msg.qty); }

// Places an order that must pass, and acks it on the exchange unless told not to
Live rest(Env& env, const Trader& t, int side, uint32_t price, const char* what, bool exchange_ack = true,
          uint32_t qty = 10) {
  Live o;
  o.msg = order_of(t, side, price, qty);
  o.port = t.port;
  const Sent& s = decide(env, t.port, o.msg, RSN_NONE, what);
  if (s.responded && s.rsp.kind == RSP_ACK) o.token = s.rsp.token;
  if (exchange_ack && o.token) answer(env, DC_ACK, o, price, qty);
  return o;
}

const Sent& replace(Env& env, const Live& o, uint32_t price, uint32_t qty, int reason, const char* what) {
  return decide(env, o.port, replace_of(o.msg, o.token, price, qty), reason, what);
}

// Confirms a pending replace on the exchange
void replaced(Env& env, Live& o, uint32_t price, uint32_t qty) {
  answer(env, DC_REPLACED, o, price, qty);
  o.msg.price = price;
  o.msg.qty = qty;
}

// Reads an order entry or one half of a ladder side and has the model check it
bool read_table(Env& env, int table, uint32_t index, uint32_t data[8]) {
  env.model->settle(env.cycle);
  Order before = table == TABLE_ORDER ? env.model->order_entry(index) : Order();
  uint64_t go = 0, done = 0;
  bool ok = env.table_read(DESK, table, index, data, &go, &done);
  env.model->settle(env.cycle);
  if (table == TABLE_SMP) env.model->check_ladder_read(index, data, !ok, go, done);
  else env.model->check_table_read(table, index, data, !ok, env.cycle, &before);
  return ok;
}

uint32_t ladder_index(int symbol, int side, bool counts) {
  return uint32_t(symbol) | (uint32_t(side) << 12) | (counts ? 1u << 13 : 0u);
}

std::string levels_text(const Levels& levels) {
  std::string text;
  for (const auto& l : levels) text += " " + std::to_string(l.first) + "x" + std::to_string(l.second);
  return text.empty() ? " empty" : text;
}

// Reads both halves of one side of a ladder and compares them with the levels given, most aggressive first
void expect_ladder(Env& env, int symbol, int side, Levels want, const char* what, bool model_check = true) {
  std::sort(want.begin(), want.end(), [side](const std::pair<uint32_t, uint32_t>& a,
                                             const std::pair<uint32_t, uint32_t>& b) {
    return side == kBuy ? a.first > b.first : a.first < b.first;
  });
  uint32_t prices[8] = {}, counts[8] = {};
  bool ok = true;
  if (model_check) {
    ok = read_table(env, TABLE_SMP, ladder_index(symbol, side, false), prices);
    ok = read_table(env, TABLE_SMP, ladder_index(symbol, side, true), counts) && ok;
  } else {
    ok = env.table_read(DESK, TABLE_SMP, ladder_index(symbol, side, false), prices);
    ok = env.table_read(DESK, TABLE_SMP, ladder_index(symbol, side, true), counts) && ok;
  }
  const char* side_name = side == kBuy ? "buy" : "sell";
  if (!ok) {
    report.fail(env.cycle, "%s: read of the %s ladder of symbol %d ended with the error bit (Reading the ladders)",
                what, side_name, symbol);
    return;
  }
  Levels got;
  bool same = true;
  for (int i = 0; i < 8; i++) {
    uint32_t want_price = i < int(want.size()) ? want[i].first : 0;
    uint32_t want_count = i < int(want.size()) ? want[i].second : 0;
    uint32_t count = counts[i] & 0x7FFF;
    if (prices[i] != want_price || count != want_count) same = false;
    if (prices[i] || count) got.push_back({prices[i], count});
  }
  if (!same)
    report.fail(env.cycle, "%s: %s ladder of symbol %d reads%s, expected%s (Ladders)", what, side_name, symbol,
                levels_text(got).c_str(), levels_text(want).c_str());
  else
    report.info("[%8llu] %s: %s ladder of symbol %d%s", (unsigned long long)env.cycle, what, side_name, symbol,
                levels_text(got).c_str());
}

void expect_empty(Env& env, int symbol, const char* what) {
  expect_ladder(env, symbol, kBuy, {}, what);
  expect_ladder(env, symbol, kSell, {}, what);
}

// Reads an order entry and checks its state, request, price in force and tracked flags
void expect_entry(Env& env, const Live& o, int state, int request, int price_tracked, int new_price_tracked,
                  const char* what) {
  uint32_t data[8] = {};
  if (!read_table(env, TABLE_ORDER, token_handle(o.token), data)) {
    report.fail(env.cycle, "%s: order table read ended with the error bit", what);
    return;
  }
  int got_state = (data[6] >> 24) & 3;
  int got_request = (data[6] >> 26) & 3;
  int got_pt = (data[6] >> 21) & 1;
  int got_npt = (data[6] >> 22) & 1;
  uint32_t want_price = state == ORDER_FREE ? 0 : o.msg.price;
  if (got_state != state || got_request != request || got_pt != price_tracked || got_npt != new_price_tracked ||
      data[0] != want_price)
    report.fail(env.cycle, "%s: handle %u reads state %d request %d price %u tracked %d/%d, expected state %d "
                "request %d price %u tracked %d/%d (Tracked prices)", what, token_handle(o.token), got_state,
                got_request, data[0], got_pt, got_npt, state, request, want_price, price_tracked, new_price_tracked);
  else
    report.info("[%8llu] %s: handle %u state %d request %d price %u tracked %d/%d", (unsigned long long)env.cycle,
                what, token_handle(o.token), got_state, got_request, data[0], got_pt, got_npt);
}

// Compares both self-match counters of every port with the rejects the ports received since the last reset
void check_smp_counters(Env& env) {
  env.wait_quiet(20000);
  env.run(32);
  uint32_t want[kPorts][2] = {};
  for (const auto& s : env.model->sent) {
    if (s.before_reset || !s.responded || s.framer_reject || s.rsp.kind != RSP_REJECT) continue;
    if (s.rsp.reason == RSN_SELF_MATCH) want[s.port][0]++;
    if (s.rsp.reason == RSN_SELF_MATCH_DEPTH) want[s.port][1]++;
  }
  uint32_t total[2] = {};
  for (int p = 0; p < kPorts; p++) {
    for (int i = 0; i < 2; i++) {
      uint32_t addr = reg::PORT_STATS_BASE + p * reg::PORT_STATS_STRIDE + 0x10 + 4 * i;
      int resp = 0;
      uint32_t got = env.read(SAFETY, addr, &resp);
      if (resp || got != want[p][i])
        report.fail(env.cycle, "statistics: port %d %s rejects read %u%s, %u were received (Statistics)", p,
                    i ? "SELF_MATCH_DEPTH" : "SELF_MATCH", got, resp ? " with SLVERR" : "", want[p][i]);
      total[i] += want[p][i];
    }
  }
  report.info("[%8llu] self-match counters checked: %u SELF_MATCH and %u SELF_MATCH_DEPTH rejects",
              (unsigned long long)env.cycle, total[0], total[1]);
}

void finish(Env& env) {
  check_smp_counters(env);
  readback_slots(env, 64);
  check_ring(env);
  check_stats(env);
}

// Holds a session's egress. A message starts as soon as its first beat is presented, so a held stream alone
// does not keep one from starting. A buy of account 3 on its own symbol is therefore sent first, and it starts
// and waits at the head, so the messages behind it stay queued and unstarted.
int hold_session(Env& env, int session) {
  env.sessions[session].egress.hold = true;
  int id = env.send(3, new_order(3, kBuy, 1, session));
  env.run(60);
  return id;
}

void release_session(Env& env, int session, int blocker) {
  env.sessions[session].egress.hold = false;
  env.wait_quiet(20000);
  const Sent& s = env.model->sent[blocker];
  check(env, s, RSN_NONE, "buy at the head of the held session");
  if (outcome(s) == RSN_NONE) {
    Live o;
    o.msg = s.intent;
    o.token = s.rsp.token;
    exchange_reject(env, o);
  }
}

// Brings the gate up with the exchange silent, so every record in these tests is sent by hand
bool start(Env& env, Setup s = Setup()) {
  env.reset(8);
  if (!bring_up(env, s)) return false;
  disable_exchange(env);
  return true;
}

// Crosses at equal prices in both directions, an account crossing itself, and cancels

void scenario_smp_cross(Env& env) {
  if (!start(env)) return;
  int symbol = slot_symbol(20);
  uint32_t p = symbol_price(symbol);
  Trader a = trader(env, 10, 200, symbol, 1);
  Trader b = trader(env, 11, 201, symbol, 2, 1);
  set_participants(env, bit(a.account) | bit(b.account));

  report.info("buy onto a resting sell at the same price");
  Live sell = rest(env, a, kSell, p, "account 10 sells at p");
  expect_entry(env, sell, ORDER_LIVE, REQ_NONE, 1, 0, "resting sell");
  expect_ladder(env, symbol, kSell, {{p, 1}}, "resting sell");
  decide(env, b.port, order_of(b, kBuy, p), RSN_SELF_MATCH, "account 11 buys at p");
  decide(env, b.port, order_of(b, kBuy, p + 7), RSN_SELF_MATCH, "account 11 buys above p");
  expect_ladder(env, symbol, kBuy, {}, "after the rejected buys");

  report.info("sell onto a resting buy at the same price");
  Live buy = rest(env, b, kBuy, p - 1, "account 11 buys one tick under the sell");
  decide(env, a.port, order_of(a, kSell, p - 1), RSN_SELF_MATCH, "account 10 sells at the buy's price");
  decide(env, a.port, order_of(a, kSell, p - 5), RSN_SELF_MATCH, "account 10 sells under the buy");
  Live second = rest(env, a, kSell, p, "account 10 sells again at p", false);
  expect_ladder(env, symbol, kSell, {{p, 2}}, "two sells at p");
  expect_ladder(env, symbol, kBuy, {{p - 1, 1}}, "one buy under them");

  report.info("account crossing itself");
  decide(env, a.port, order_of(a, kBuy, p), RSN_SELF_MATCH, "account 10 buys onto its own sell");
  decide(env, b.port, order_of(b, kSell, p - 1), RSN_SELF_MATCH, "account 11 sells onto its own buy");

  report.info("the best level decides after levels come and go");
  Live high = rest(env, a, kSell, p + 4, "account 10 sells at p + 4", false);
  decide(env, b.port, order_of(b, kBuy, p + 3), RSN_SELF_MATCH, "buy at p + 3 meets the sells at p");
  exchange_reject(env, second);
  answer(env, DC_CANCELLED, sell, p, sell.msg.qty);
  expect_ladder(env, symbol, kSell, {{p + 4, 1}}, "sells at p gone");
  Live between = rest(env, b, kBuy, p + 3, "buy at p + 3 once the sells at p are gone", false);
  decide(env, b.port, order_of(b, kBuy, p + 4), RSN_SELF_MATCH, "buy at p + 4");
  expect_ladder(env, symbol, kBuy, {{p + 3, 1}, {p - 1, 1}}, "two buys");

  report.info("cancels are never checked and remove nothing until the exchange answers");
  decide(env, b.port, cancel_of(buy.token, b.session), RSN_NONE, "cancel of the buy at p - 1");
  expect_ladder(env, symbol, kBuy, {{p + 3, 1}, {p - 1, 1}}, "cancel pending");
  answer(env, DC_CANCELLED, buy, buy.msg.price, buy.msg.qty, 0, 1);
  expect_ladder(env, symbol, kBuy, {{p + 3, 1}}, "cancel answered");
  expect_entry(env, buy, ORDER_FREE, REQ_NONE, 0, 0, "cancelled buy");

  exchange_reject(env, between);
  exchange_reject(env, high);
  expect_empty(env, symbol, "all orders finished");
  finish(env);
}

// A non-participating account is neither checked nor tracked

void scenario_smp_nonparticipant(Env& env) {
  if (!start(env)) return;
  int symbol = slot_symbol(21);
  uint32_t p = symbol_price(symbol);
  Trader a = trader(env, 10, 210, symbol, 1);
  Trader b = trader(env, 11, 211, symbol, 2);
  Trader n = trader(env, 13, 212, symbol, 3, 2);

  report.info("no account participates: crosses pass and nothing is tracked");
  set_participants(env, 0);
  Live a_sell = rest(env, a, kSell, p, "account 10 sells at p", false);
  Live b_buy = rest(env, b, kBuy, p, "account 11 buys at p", false);
  expect_entry(env, a_sell, ORDER_LIVE, REQ_NEW, 0, 0, "sell without participation");
  expect_empty(env, symbol, "nothing participates");
  exchange_reject(env, a_sell);
  exchange_reject(env, b_buy);

  report.info("accounts 10 and 11 participate, account 13 does not");
  set_participants(env, bit(a.account) | bit(b.account));
  Live n_sell = rest(env, n, kSell, p, "account 13 sells at p");
  expect_entry(env, n_sell, ORDER_LIVE, REQ_NONE, 0, 0, "non-participating sell");
  expect_empty(env, symbol, "non-participating sell");
  Live a_buy = rest(env, a, kBuy, p, "account 10 buys onto account 13's price");
  expect_entry(env, a_buy, ORDER_LIVE, REQ_NONE, 1, 0, "participating buy");
  expect_ladder(env, symbol, kBuy, {{p, 1}}, "participating buy");

  report.info("account 13 crosses the tracked buy and is not checked");
  Live n_cross = rest(env, n, kSell, p - 3, "account 13 sells under the tracked buy", false);
  expect_entry(env, n_cross, ORDER_LIVE, REQ_NEW, 0, 0, "non-participating crossing sell");
  replace(env, n_sell, p - 2, 10, RSN_NONE, "account 13 replaces its sell under the buy");
  expect_entry(env, n_sell, ORDER_LIVE, REQ_REPLACE, 0, 0, "non-participating replace");
  replaced(env, n_sell, p - 2, 10);
  expect_entry(env, n_sell, ORDER_LIVE, REQ_NONE, 0, 0, "non-participating replace confirmed");
  expect_ladder(env, symbol, kBuy, {{p, 1}}, "ladders unchanged by account 13");
  expect_ladder(env, symbol, kSell, {}, "ladders unchanged by account 13");

  report.info("participating orders cross account 13's prices freely");
  Live b_buy2 = rest(env, b, kBuy, p - 2, "account 11 buys at account 13's sell price", false);
  decide(env, b.port, order_of(b, kSell, p), RSN_SELF_MATCH, "account 11 sells onto account 10's buy");
  answer(env, DC_FILL, n_sell, p - 2, 10, 10);
  expect_entry(env, n_sell, ORDER_FREE, REQ_NONE, 0, 0, "non-participating order filled");
  expect_ladder(env, symbol, kBuy, {{p, 1}, {p - 2, 1}}, "after account 13's fill");

  exchange_reject(env, n_cross);
  exchange_reject(env, b_buy2);
  answer(env, DC_CANCELLED, a_buy, p, 10);
  expect_empty(env, symbol, "all orders finished");
  finish(env);
}

// A replace that would cross is rejected and leaves its order as it was

void scenario_smp_replace(Env& env) {
  if (!start(env)) return;
  int symbol = slot_symbol(22);
  uint32_t p = symbol_price(symbol);
  Trader a = trader(env, 10, 220, symbol, 1);
  Trader b = trader(env, 11, 221, symbol, 2, 3);
  set_participants(env, bit(a.account) | bit(b.account));
  Live buy = rest(env, a, kBuy, p, "account 10 buys at p");
  Live sell = rest(env, b, kSell, p + 5, "account 11 sells at p + 5");

  report.info("replaces that would cross");
  const Sent& up = replace(env, buy, p + 5, 10, RSN_SELF_MATCH, "buy replaced to the sell's price");
  if (up.responded && up.rsp.token != buy.token)
    report.fail(env.cycle, "SELF_MATCH reject of a replace carries token 0x%012llx, expected 0x%012llx",
                (unsigned long long)up.rsp.token, (unsigned long long)buy.token);
  replace(env, buy, p + 9, 12, RSN_SELF_MATCH, "buy replaced above the sell");
  expect_entry(env, buy, ORDER_LIVE, REQ_NONE, 1, 0, "original after the rejected replaces");
  expect_ladder(env, symbol, kBuy, {{p, 1}}, "original after the rejected replaces");
  replace(env, sell, p, 10, RSN_SELF_MATCH, "sell replaced to the buy's price");
  expect_entry(env, sell, ORDER_LIVE, REQ_NONE, 1, 0, "sell after its rejected replace");
  expect_ladder(env, symbol, kSell, {{p + 5, 1}}, "sell after its rejected replace");

  report.info("a replace short of the sell adds its new price until the exchange answers");
  replace(env, buy, p + 4, 10, RSN_NONE, "buy replaced to p + 4");
  expect_entry(env, buy, ORDER_LIVE, REQ_REPLACE, 1, 1, "replace pending");
  expect_ladder(env, symbol, kBuy, {{p + 4, 1}, {p, 1}}, "replace pending");
  decide(env, b.port, order_of(b, kSell, p + 2), RSN_SELF_MATCH, "sell at p + 2 meets the pending price");
  replaced(env, buy, p + 4, 10);
  expect_entry(env, buy, ORDER_LIVE, REQ_NONE, 1, 0, "replace confirmed");
  expect_ladder(env, symbol, kBuy, {{p + 4, 1}}, "replace confirmed");
  decide(env, b.port, order_of(b, kSell, p + 3), RSN_SELF_MATCH, "sell at p + 3 meets the new price");

  report.info("a replace at the price already tracked adds nothing");
  replace(env, buy, p + 4, 20, RSN_NONE, "buy replaced to 20 lots at p + 4");
  expect_entry(env, buy, ORDER_LIVE, REQ_REPLACE, 1, 0, "same-price replace pending");
  expect_ladder(env, symbol, kBuy, {{p + 4, 1}}, "same-price replace pending");
  replaced(env, buy, p + 4, 20);
  expect_entry(env, buy, ORDER_LIVE, REQ_NONE, 1, 0, "same-price replace confirmed");

  report.info("a refused replace removes its new price only");
  replace(env, buy, p + 1, 20, RSN_NONE, "buy replaced down to p + 1");
  expect_ladder(env, symbol, kBuy, {{p + 4, 1}, {p + 1, 1}}, "replace down pending");
  answer(env, DC_REPLACE_REJECT, buy, p + 1, 20);
  expect_entry(env, buy, ORDER_LIVE, REQ_NONE, 1, 0, "replace refused");
  expect_ladder(env, symbol, kBuy, {{p + 4, 1}}, "replace refused");

  answer(env, DC_CANCELLED, buy, buy.msg.price, buy.msg.qty);
  answer(env, DC_CANCELLED, sell, sell.msg.price, sell.msg.qty);
  expect_empty(env, symbol, "both orders cancelled");
  finish(env);
}

// The four ways an order with two tracked prices is finished, each followed by sells at both prices

void sells_at_both(Env& env, const Trader& seller, int symbol, uint32_t p, const char* what) {
  expect_empty(env, symbol, what);
  Live low = rest(env, seller, kSell, p, "sell at the old price", false);
  Live high = rest(env, seller, kSell, p + 1, "sell at the replace's price", false);
  expect_ladder(env, symbol, kBuy, {}, "after both sells");
  expect_ladder(env, symbol, kSell, {{p, 1}, {p + 1, 1}}, "after both sells");
  exchange_reject(env, low);
  exchange_reject(env, high);
  expect_empty(env, symbol, "both sells finished");
}

void scenario_smp_finish(Env& env) {
  if (!start(env)) return;

  // Every fill with a replace pending stays under the larger quantity, because a fill that reaches it would
  // remove both prices before the finishing operation under test
  Trader buyers[4], sellers[4];
  int symbols[4];
  for (int k = 0; k < 4; k++) {
    symbols[k] = slot_symbol(24 + k);
    buyers[k] = trader(env, 10, 240 + 2 * k, symbols[k], 1, k == 2 ? 2 : 0);
    sellers[k] = trader(env, 11, 241 + 2 * k, symbols[k], 5, 1);
  }
  set_participants(env, bit(10) | bit(11));

  report.info("partial and full fills with no replace pending");
  {
    int symbol = slot_symbol(28);
    uint32_t p = symbol_price(symbol);
    Trader buyer = trader(env, 10, 248, symbol, 1);
    Trader seller = trader(env, 11, 249, symbol, 5, 1);
    Live o = rest(env, buyer, kBuy, p, "buy 10 at p");
    answer(env, DC_FILL, o, p, 4, 4);
    expect_entry(env, o, ORDER_LIVE, REQ_NONE, 1, 0, "partly filled");
    expect_ladder(env, symbol, kBuy, {{p, 1}}, "partly filled");
    answer(env, DC_FILL, o, p, 6, 10);
    expect_entry(env, o, ORDER_FREE, REQ_NONE, 0, 0, "filled");
    Live sell = rest(env, seller, kSell, p, "sell at the filled buy's price", false);
    exchange_reject(env, sell);
    expect_empty(env, symbol, "filled");
  }

  report.info("too-late replace reject after a full fill");
  {
    uint32_t p = symbol_price(symbols[0]);
    Live o = rest(env, buyers[0], kBuy, p, "buy 10 at p");
    replace(env, o, p + 1, 20, RSN_NONE, "replace to 20 at p + 1");
    answer(env, DC_FILL, o, p, 10, 10);
    expect_entry(env, o, ORDER_LIVE, REQ_REPLACE, 1, 1, "filled with the replace pending");
    expect_ladder(env, symbols[0], kBuy, {{p + 1, 1}, {p, 1}}, "filled with the replace pending");
    answer(env, DC_REPLACE_REJECT, o, p + 1, 20, 10);
    expect_entry(env, o, ORDER_FREE, REQ_NONE, 0, 0, "replace rejected too late");
    sells_at_both(env, sellers[0], symbols[0], p, "replace rejected too late");
  }

  report.info("REPLACED at full fill");
  {
    uint32_t p = symbol_price(symbols[1]);
    Live o = rest(env, buyers[1], kBuy, p, "buy 10 at p");
    replace(env, o, p + 1, 6, RSN_NONE, "replace to 6 at p + 1");
    answer(env, DC_FILL, o, p, 6, 6);
    expect_entry(env, o, ORDER_LIVE, REQ_REPLACE, 1, 1, "6 filled with the replace pending");
    answer(env, DC_REPLACED, o, p + 1, 6);
    expect_entry(env, o, ORDER_FREE, REQ_NONE, 0, 0, "replaced at full fill");
    sells_at_both(env, sellers[1], symbols[1], p, "replaced at full fill");
  }

  report.info("killed replace unwound after a full fill");
  {
    uint32_t p = symbol_price(symbols[2]);
    const Trader& t = buyers[2];
    Live o = rest(env, t, kBuy, p, "buy 10 at p on session 2");
    uint64_t lag = env.model->lag;
    env.model->lag = ~0ULL >> 2;
    int blocker = hold_session(env, 2);
    int id = env.send(t.port, replace_of(o.msg, o.token, p + 1, 20));
    env.run(100);
    report.info("[%8llu] replace held in session 2's egress FIFO, now the full fill", (unsigned long long)env.cycle);
    env.send_dropcopy(record_of(DC_FILL, o, p, 10, 10, 0));
    env.run(40);
    auto trip = env.post_write(DESK, reg::TRIP, scope_of_port(t.port));
    env.run_until([&] { return trip->done; }, 1000, "TRIP write");
    env.run(40);
    release_session(env, 2, blocker);
    env.model->lag = lag;
    check(env, env.model->sent[id], RSN_KILLED, "replace marked dead in the FIFO");
    expect_entry(env, o, ORDER_FREE, REQ_NONE, 0, 0, "replace unwound");
    sells_at_both(env, sellers[2], symbols[2], p, "replace unwound");
    two_key_reset(env, scope_of_port(t.port));
    arm(env, scope_of_port(t.port));
  }

  report.info("release of a handle whose replace expired");
  {
    uint32_t p = symbol_price(symbols[3]);
    Live o = rest(env, buyers[3], kBuy, p, "buy 10 at p");
    const uint32_t timeout = 600;
    env.write(DESK, reg::ACK_TIMEOUT, timeout);
    replace(env, o, p + 1, 10, RSN_NONE, "replace to p + 1, never answered");
    env.run(timeout + 1600);
    env.write(DESK, reg::ACK_TIMEOUT, 0);
    env.wait_quiet(4000);
    expect_scope(env, scope_of_account(10), SCOPE_TRIPPED, "after the replace's missed deadline");
    expect_ladder(env, symbols[3], kBuy, {{p + 1, 1}, {p, 1}}, "replace expired");
    answer(env, DC_CANCELLED, o, p, 10);
    expect_entry(env, o, ORDER_FINISHED, REQ_REPLACE, 0, 0, "cancelled with the expired replace outstanding");
    expect_ladder(env, symbols[3], kBuy, {}, "cancelled with the expired replace outstanding");
    uint32_t data[8] = {};
    data[7] = token_generation(o.token);
    bool ok = env.table_write(DESK, TABLE_ORDER, token_handle(o.token), data);
    if (!ok) report.fail(env.cycle, "release of handle %u ended with the error bit (Releasing a handle)",
                         token_handle(o.token));
    env.run(16);
    expect_entry(env, o, ORDER_FREE, REQ_NONE, 0, 0, "released");
    sells_at_both(env, sellers[3], symbols[3], p, "released");
    two_key_reset(env, scope_of_account(10));
    arm(env, scope_of_account(10));
  }
  finish(env);
}

// Same-symbol operations at lane distances 1 to 6

// Decision latency of an idle gate from a message's first ingress beat, by message length
struct Latency {
  uint64_t order = 0;
  uint64_t cancel = 0;
};

Latency measure_latency(Env& env, int port) {
  Latency lat;
  for (int type : {MSG_NEW, MSG_CANCEL}) {
    Msg m = type == MSG_NEW ? new_order(port, 0, 1000000) : cancel_of(0x123, 0);
    int id = env.send(port, m);
    env.strategies[port].ingress.queue.back().not_before = env.cycle + 8;
    env.run_until([&] { return env.model->sent[id].responded; }, 2000, "a latency probe");
    env.wait_quiet(2000);
    const Sent& s = env.model->sent[id];
    uint64_t cycles = s.decision_cycle - s.first_cycle;
    (type == MSG_NEW ? lat.order : lat.cancel) = cycles;
  }
  report.info("[%8llu] idle lane decision %llu cycles after the first beat of an order, %llu of a cancel",
              (unsigned long long)env.cycle, (unsigned long long)lat.order, (unsigned long long)lat.cancel);
  return lat;
}

// A message whose first beat is held back so that it is decided in the given cycle on an idle gate
int message_at(Env& env, int port, const Msg& m, uint64_t decision, const Latency& lat) {
  int id = env.send(port, m);
  env.strategies[port].ingress.queue.back().not_before = decision - (m.type == MSG_CANCEL ? lat.cancel : lat.order);
  return id;
}

// A drop-copy record whose last beat is accepted so that it is decided in the given cycle
void record_at(Env& env, const DcRecord& r, uint64_t decision) {
  StreamSource::Item item;
  item.beats = pack_dc(r);
  item.not_before = decision - env.model->dc_latency - 3;
  env.exchange.dropcopy.queue.push_back(item);
}

// The first operation of a pair is a strategy message or a drop-copy record, the second always a message
struct Pair {
  bool first_is_record = false;
  int first_port = 0;
  Msg first;
  DcRecord record;
  int second_port = 0;
  Msg second;
};

// Runs the pair and returns the distance reached between its two decisions. Lane slots cannot be placed
// directly, so the distance is reached by timing on an idle gate: each message's first beat is held back by its
// measured latency, and a record's last beat comes 9 cycles ahead of its decision. Cancels of unknown tokens on
// other symbols fill every lane cycle between the two, so an unrelated operation is always one ahead.
int run_pair(Env& env, const Pair& pair, int distance, const Latency& lat, int* first_id, int* second_id,
             int offset) {
  env.wait_quiet(4000);
  env.run(32);
  uint64_t base = env.cycle + 64;
  *first_id = -1;
  if (pair.first_is_record) record_at(env, pair.record, base);
  else *first_id = message_at(env, pair.first_port, pair.first, base, lat);
  for (int k = 1; k < distance; k++) message_at(env, 7 + k, cancel_of(0x123, 1), base + k, lat);
  *second_id = message_at(env, pair.second_port, pair.second, base + distance + offset, lat);

  // An ack comes only when its message starts, after the lane reject of a message decided later
  env.run_until([&] {
    return env.model->sent[*second_id].responded && (*first_id < 0 || env.model->sent[*first_id].responded);
  }, 4000, "both responses of a pair");
  uint64_t first_decision = pair.first_is_record ? env.last_dropcopy_cycle + env.model->dc_latency
                                                 : env.model->sent[*first_id].decision_cycle;
  env.wait_quiet(4000);
  if (!pair.first_is_record && !env.model->sent[*first_id].responded) return -1000;
  return int(int64_t(env.model->sent[*second_id].decision_cycle) - int64_t(first_decision));
}

// Each case sets its state up, runs its pair, checks the outcome and cleans up, leaving the ladders of its
// symbol as they were
struct DistanceCase {
  const char* name;
  std::function<Pair()> setup;
  int first_reason;
  int second_reason;
  std::function<void(const Sent*, const Sent&)> after;
};

void scenario_smp_distance(Env& env) {
  if (!start(env)) return;
  int symbols[5];
  uint32_t prices[5];
  Trader a[5], b[5], a2[5];
  for (int k = 0; k < 5; k++) {
    symbols[k] = slot_symbol(30 + k);
    prices[k] = symbol_price(symbols[k]);
    a[k] = trader(env, 10, 300 + 3 * k, symbols[k], 0);
    b[k] = trader(env, 11, 301 + 3 * k, symbols[k], 1);
    a2[k] = trader(env, 12, 302 + 3 * k, symbols[k], 2);
  }
  set_participants(env, bit(10) | bit(11) | bit(12));
  Latency lat = measure_latency(env, 15);

  // Orders that stay for the whole test
  Live resting_replace = rest(env, a[1], kSell, prices[1] + 20, "sell at p + 20 for the replace case");
  Live resting_buy = rest(env, b[3], kBuy, prices[3], "buy at p for the unchanged case", false);
  std::vector<Live> quotes;
  for (int i = 0; i < 7; i++)
    quotes.push_back(rest(env, a[4], kSell, prices[4] + 30 + i, "sell quote for the same-side cases", false));
  Levels seven;
  for (int i = 0; i < 7; i++) seven.push_back({prices[4] + 30 + i, 1});
  expect_ladder(env, symbols[4], kSell, seven, "seven sell levels");

  Live pending;
  Live eighth;
  std::vector<DistanceCase> cases;

  cases.push_back({"insert, opposite side", [&] {
                     Pair pair;
                     pair.first_port = a[0].port;
                     pair.first = order_of(a[0], kSell, prices[0]);
                     pair.second_port = b[0].port;
                     pair.second = order_of(b[0], kBuy, prices[0]);
                     return pair;
                   },
                   RSN_NONE, RSN_SELF_MATCH, [&](const Sent* first, const Sent&) {
                     expect_ladder(env, symbols[0], kSell, {{prices[0], 1}}, "sell inserted");
                     expect_ladder(env, symbols[0], kBuy, {}, "buy rejected");
                     Live z;
                     z.msg = first->intent;
                     z.token = first->rsp.token;
                     if (outcome(*first) == RSN_NONE) exchange_reject(env, z);
                     expect_empty(env, symbols[0], "cleaned up");
                   }});

  cases.push_back({"replace insert, opposite side", [&] {
                     Pair pair;
                     pair.first_port = a[1].port;
                     pair.first = replace_of(resting_replace.msg, resting_replace.token, prices[1], 10);
                     pair.second_port = b[1].port;
                     pair.second = order_of(b[1], kBuy, prices[1]);
                     return pair;
                   },
                   RSN_NONE, RSN_SELF_MATCH, [&](const Sent* first, const Sent&) {
                     expect_ladder(env, symbols[1], kSell, {{prices[1], 1}, {prices[1] + 20, 1}}, "replace pending");
                     if (outcome(*first) == RSN_NONE) answer(env, DC_REPLACE_REJECT, resting_replace, prices[1], 10);
                     expect_ladder(env, symbols[1], kSell, {{prices[1] + 20, 1}}, "cleaned up");
                     expect_ladder(env, symbols[1], kBuy, {}, "cleaned up");
                   }});

  cases.push_back({"removal of two prices, opposite side", [&] {
                     pending = rest(env, a[2], kSell, prices[2], "sell at p");
                     replace(env, pending, prices[2] + 1, 10, RSN_NONE, "sell replaced to p + 1");
                     expect_ladder(env, symbols[2], kSell, {{prices[2], 1}, {prices[2] + 1, 1}}, "two prices");
                     Pair pair;
                     pair.first_is_record = true;
                     pair.record = record_of(DC_CANCELLED, pending, prices[2], 10, 0, 0);
                     pair.second_port = b[2].port;
                     pair.second = order_of(b[2], kBuy, prices[2] + 1);
                     return pair;
                   },
                   RSN_NONE, RSN_NONE, [&](const Sent*, const Sent& second) {
                     expect_ladder(env, symbols[2], kSell, {}, "both prices removed");
                     expect_ladder(env, symbols[2], kBuy, {{prices[2] + 1, 1}}, "buy inserted");
                     answer(env, DC_REPLACE_REJECT, pending, prices[2] + 1, 10);
                     Live buy;
                     buy.msg = second.intent;
                     buy.token = second.rsp.token;
                     if (outcome(second) == RSN_NONE) exchange_reject(env, buy);
                     expect_empty(env, symbols[2], "cleaned up");
                   }});

  cases.push_back({"rejected first, opposite side", [&] {
                     Pair pair;
                     pair.first_port = a[3].port;
                     pair.first = order_of(a[3], kSell, prices[3]);
                     pair.second_port = b[3].port;
                     pair.second = order_of(b[3], kBuy, prices[3]);
                     return pair;
                   },
                   RSN_SELF_MATCH, RSN_NONE, [&](const Sent*, const Sent& second) {
                     expect_ladder(env, symbols[3], kSell, {}, "rejected sell added nothing");
                     expect_ladder(env, symbols[3], kBuy, {{prices[3], 2}}, "second buy at p");
                     Live buy;
                     buy.msg = second.intent;
                     buy.token = second.rsp.token;
                     if (outcome(second) == RSN_NONE) exchange_reject(env, buy);
                     expect_ladder(env, symbols[3], kBuy, {{prices[3], 1}}, "cleaned up");
                   }});

  cases.push_back({"insert, same side, ninth price", [&] {
                     Pair pair;
                     pair.first_port = a[4].port;
                     pair.first = order_of(a[4], kSell, prices[4] + 40);
                     pair.second_port = a2[4].port;
                     pair.second = order_of(a2[4], kSell, prices[4] + 41);
                     return pair;
                   },
                   RSN_NONE, RSN_SELF_MATCH_DEPTH, [&](const Sent* first, const Sent&) {
                     Levels eight = seven;
                     eight.push_back({prices[4] + 40, 1});
                     expect_ladder(env, symbols[4], kSell, eight, "eighth level taken");
                     Live z;
                     z.msg = first->intent;
                     z.token = first->rsp.token;
                     if (outcome(*first) == RSN_NONE) exchange_reject(env, z);
                     expect_ladder(env, symbols[4], kSell, seven, "cleaned up");
                   }});

  cases.push_back({"insert, same side, same price", [&] {
                     Pair pair;
                     pair.first_port = a[4].port;
                     pair.first = order_of(a[4], kSell, prices[4] + 40);
                     pair.second_port = a2[4].port;
                     pair.second = order_of(a2[4], kSell, prices[4] + 40);
                     return pair;
                   },
                   RSN_NONE, RSN_NONE, [&](const Sent* first, const Sent& second) {
                     Levels eight = seven;
                     eight.push_back({prices[4] + 40, 2});
                     expect_ladder(env, symbols[4], kSell, eight, "two sells at the eighth level");
                     for (const Sent* s : {first, &second}) {
                       Live z;
                       z.msg = s->intent;
                       z.token = s->rsp.token;
                       if (outcome(*s) == RSN_NONE) exchange_reject(env, z);
                     }
                     expect_ladder(env, symbols[4], kSell, seven, "cleaned up");
                   }});

  cases.push_back({"removal, same side, full ladder", [&] {
                     eighth = rest(env, a[4], kSell, prices[4] + 37, "eighth sell level");
                     Pair pair;
                     pair.first_is_record = true;
                     pair.record = record_of(DC_CANCELLED, eighth, prices[4] + 37, 10, 0, 0);
                     pair.second_port = a2[4].port;
                     pair.second = order_of(a2[4], kSell, prices[4] + 42);
                     return pair;
                   },
                   RSN_NONE, RSN_NONE, [&](const Sent*, const Sent& second) {
                     Levels eight = seven;
                     eight.push_back({prices[4] + 42, 1});
                     expect_ladder(env, symbols[4], kSell, eight, "level removed and another taken");
                     Live z;
                     z.msg = second.intent;
                     z.token = second.rsp.token;
                     if (outcome(second) == RSN_NONE) exchange_reject(env, z);
                     expect_ladder(env, symbols[4], kSell, seven, "cleaned up");
                   }});

  // Run every case at every distance, with up to three tries each
  int missed = 0;
  for (int distance = 1; distance <= 6; distance++) {
    for (auto& c : cases) {
      int offset = 0;
      bool reached = false;
      for (int attempt = 0; attempt < 3 && !reached && !env.hung; attempt++) {
        Pair pair = c.setup();
        int first_id = -1, second_id = -1;
        int got = run_pair(env, pair, distance, lat, &first_id, &second_id, offset);
        reached = got == distance;
        const Sent* first = first_id >= 0 ? &env.model->sent[first_id] : nullptr;
        const Sent& second = env.model->sent[second_id];
        char label[128];
        std::snprintf(label, sizeof label, "%s, distance %d (reached %d)", c.name, distance, got);
        report.info("[%8llu] %s", (unsigned long long)env.cycle, label);
        if (first) check(env, *first, c.first_reason, "  first");
        if (got > 0) check(env, second, c.second_reason, "  second");
        else report.fail(env.cycle, "%s: the second operation was decided first", label);
        c.after(first, second);
        if (got > -50 && got < 50) offset += distance - got;
      }
      if (!reached) {
        missed++;
        report.fail(env.cycle, "%s: distance %d never reached in three tries", c.name, distance);
      }
    }
  }
  report.info("[%8llu] %zu cases at distances 1 to 6, %d not reached", (unsigned long long)env.cycle, cases.size(),
              missed);

  for (auto& q : quotes) exchange_reject(env, q);
  exchange_reject(env, resting_buy);
  answer(env, DC_CANCELLED, resting_replace, resting_replace.msg.price, 10);
  for (int k = 0; k < 5; k++) expect_empty(env, symbols[k], "all orders finished");
  finish(env);
}

// Eight sell levels quoted and moved away from the market, and depth rejects on the full side only

void scenario_smp_depth(Env& env) {
  if (!start(env)) return;
  int symbol = slot_symbol(40);
  uint32_t p = symbol_price(symbol);
  Trader a = trader(env, 10, 400, symbol, 1);
  Trader b = trader(env, 11, 401, symbol, 2, 1);
  set_participants(env, bit(a.account) | bit(b.account));

  report.info("eight sell levels at p + 1 to p + 8");
  std::vector<Live> quotes;
  Levels sells;
  for (int i = 1; i <= kLevels; i++) {
    quotes.push_back(rest(env, a, kSell, p + i, "sell quote"));
    sells.push_back({p + i, 1});
  }
  expect_ladder(env, symbol, kSell, sells, "eight levels");
  decide(env, a.port, order_of(a, kSell, p + 9), RSN_SELF_MATCH_DEPTH, "ninth sell price");
  Live extra = rest(env, a, kSell, p + 8, "sell at a price that has a level", false);
  expect_ladder(env, symbol, kSell, {{p + 1, 1}, {p + 2, 1}, {p + 3, 1}, {p + 4, 1}, {p + 5, 1}, {p + 6, 1},
                                     {p + 7, 1}, {p + 8, 2}}, "second order at p + 8");
  exchange_reject(env, extra);
  Live b_low = rest(env, b, kBuy, p, "buy at p with the sell side full", false);
  decide(env, b.port, order_of(b, kBuy, p + 1), RSN_SELF_MATCH, "buy at the best sell");
  replace(env, quotes[0], p + 9, 10, RSN_SELF_MATCH_DEPTH, "replace to a ninth price while the old one is held");
  expect_entry(env, quotes[0], ORDER_LIVE, REQ_NONE, 1, 0, "quote after the depth reject");

  report.info("each quote replaced seven ticks away from the market");
  replace(env, quotes[0], p + 8, 10, RSN_NONE, "quote at p + 1 to the level at p + 8");
  replaced(env, quotes[0], p + 8, 10);
  for (int i = 1; i < kLevels; i++) {
    uint32_t from = p + 1 + i;
    char what[64];
    std::snprintf(what, sizeof what, "quote at p + %d to p + %d", i + 1, i + 8);
    replace(env, quotes[i], from + 7, 10, RSN_NONE, what);
    if (i == 1) {
      expect_ladder(env, symbol, kSell, {{p + 2, 1}, {p + 3, 1}, {p + 4, 1}, {p + 5, 1}, {p + 6, 1}, {p + 7, 1},
                                         {p + 8, 2}, {p + 9, 1}}, "old and new price both held");
      decide(env, b.port, order_of(b, kBuy, p + 2), RSN_SELF_MATCH, "buy at a price still held");
    }
    replaced(env, quotes[i], from + 7, 10);
  }
  Levels moved{{p + 8, 1}};
  for (int i = 9; i <= 15; i++) moved.push_back({p + i, 1});
  expect_ladder(env, symbol, kSell, moved, "quotes moved");

  report.info("buys cross-checked against the moved quotes");
  Live b5 = rest(env, b, kBuy, p + 5, "buy at an old quote price", false);
  Live b7 = rest(env, b, kBuy, p + 7, "buy just under the moved quotes", false);
  decide(env, b.port, order_of(b, kBuy, p + 8), RSN_SELF_MATCH, "buy at the best moved quote");
  decide(env, a.port, order_of(a, kSell, p + 16), RSN_SELF_MATCH_DEPTH, "ninth sell price after the moves");
  Live s12 = rest(env, a, kSell, p + 12, "sell at a level that exists", false);

  report.info("a full buy side rejects only buys");
  std::vector<Live> buys{b_low, b5, b7};
  for (int i = 1; i <= 5; i++) buys.push_back(rest(env, b, kBuy, p - i, "buy level", false));
  expect_ladder(env, symbol, kBuy, {{p + 7, 1}, {p + 5, 1}, {p, 1}, {p - 1, 1}, {p - 2, 1}, {p - 3, 1}, {p - 4, 1},
                                    {p - 5, 1}}, "eight buy levels");
  decide(env, b.port, order_of(b, kBuy, p - 6), RSN_SELF_MATCH_DEPTH, "ninth buy price");
  decide(env, b.port, order_of(b, kBuy, p + 9), RSN_SELF_MATCH, "buy that crosses and needs a level");
  decide(env, a.port, order_of(a, kSell, p + 7), RSN_SELF_MATCH, "sell that crosses with both sides full");
  decide(env, a.port, order_of(a, kSell, p + 6), RSN_SELF_MATCH, "sell under the best buy");
  Live s13 = rest(env, a, kSell, p + 13, "sell at an existing level with both sides full", false);

  report.info("levels freed by the exchange are taken again");
  answer(env, DC_CANCELLED, quotes[7], quotes[7].msg.price, 10);
  Live s16 = rest(env, a, kSell, p + 16, "sell at p + 16 once p + 15 is gone", false);
  exchange_reject(env, buys.back());
  buys.pop_back();
  Live b6 = rest(env, b, kBuy, p - 6, "buy at p - 6 once p - 5 is gone", false);
  buys.push_back(b6);

  for (auto& o : buys) exchange_reject(env, o);
  for (Live* o : {&s12, &s13, &s16}) exchange_reject(env, *o);
  for (int i = 0; i < kLevels - 1; i++) answer(env, DC_CANCELLED, quotes[i], quotes[i].msg.price, 10);
  expect_empty(env, symbol, "all orders finished");
  finish(env);
}

// Participation written in the select cycle of an order and in the cycle after

void scenario_smp_participation(Env& env) {
  if (!start(env)) return;
  int symbol = slot_symbol(44);
  uint32_t p = symbol_price(symbol);
  Trader a = trader(env, 10, 440, symbol, 1);
  Trader b = trader(env, 11, 441, symbol, 2, 1);
  uint32_t others = bit(b.account);
  set_participants(env, others);
  Latency lat = measure_latency(env, 15);

  // Measure the cycles from a write's issue to its bvalid on an idle desk port
  auto probe = env.post_write(DESK, reg::SMP_ACCOUNTS, others);
  env.run_until([&] { return probe->done; }, 200, "SMP_ACCOUNTS write");
  uint64_t write_lead = probe->bvalid_cycle - probe->issue_cycle;
  report.info("[%8llu] bvalid %llu cycles after the write is issued", (unsigned long long)env.cycle,
              (unsigned long long)write_lead);

  // Runs one order of account 10 with the write's bvalid in its decision cycle plus the given offset. The bit is
  // sampled at select, 6 cycles before the decision, and a select in the bvalid cycle sees the new value
  const int select_offset = -6;
  auto aligned = [&](const Msg& m, uint32_t value, int offset, int* id) {
    int tries = 0;
    int shift = 0;
    while (tries++ < 3 && !env.hung) {
      env.wait_quiet(4000);
      env.run(32);
      uint64_t decision = env.cycle + 80;
      *id = message_at(env, a.port, m, decision, lat);
      uint64_t issue = decision + offset - write_lead + shift;
      env.run_until([&] { return env.cycle >= issue; }, 200, "the write's issue cycle");
      auto op = env.post_write(DESK, reg::SMP_ACCOUNTS, value);
      env.run_until([&] { return op->done && env.model->sent[*id].responded; }, 4000, "the order and the write");
      env.wait_quiet(4000);
      int got = int(int64_t(op->bvalid_cycle) - int64_t(env.model->sent[*id].decision_cycle));
      report.info("[%8llu] order decided in cycle %llu, bvalid in cycle %llu (offset %d, wanted %d)",
                  (unsigned long long)env.cycle, (unsigned long long)env.model->sent[*id].decision_cycle,
                  (unsigned long long)op->bvalid_cycle, got, offset);
      if (op->resp) report.fail(env.cycle, "SMP_ACCOUNTS write answered SLVERR");
      if (got == offset) return true;
      shift += offset - got;

      // Put the order and the bit back as they were before this try
      const Sent& s = env.model->sent[*id];
      if (outcome(s) == RSN_NONE) {
        Live o;
        o.msg = s.intent;
        o.token = s.rsp.token;
        exchange_reject(env, o);
      }
      set_participants(env, value ^ bit(a.account));
    }
    report.fail(env.cycle, "bvalid never came %d cycles after the order's decision", offset);
    return false;
  };

  for (bool joining : {true, false}) {
    for (int offset : {select_offset, select_offset + 1}) {
      uint32_t before = joining ? others : others | bit(a.account);
      uint32_t after = before ^ bit(a.account);
      bool new_value = offset == select_offset;
      bool participates = new_value ? joining : !joining;
      const char* change = joining ? "joins" : "leaves";
      report.info("account 10 %s with bvalid %s its order's select", change, new_value ? "in" : "one cycle after");

      // Tracking side: account 10's sell is tracked only if its select saw the bit set
      set_participants(env, before);
      int id = -1;
      if (!aligned(order_of(a, kSell, p), after, offset, &id)) continue;
      Live sell;
      sell.msg = env.model->sent[id].intent;
      sell.token = env.model->sent[id].rsp.token;
      check(env, env.model->sent[id], RSN_NONE, "sell of account 10");
      expect_entry(env, sell, ORDER_LIVE, REQ_NEW, participates, 0, "sell read back");
      expect_ladder(env, symbol, kSell, participates ? Levels{{p, 1}} : Levels{}, "sell read back");
      const Sent& cross = decide(env, b.port, order_of(b, kBuy, p), participates ? RSN_SELF_MATCH : RSN_NONE,
                                 "account 11 buys at the sell's price");
      if (outcome(cross) == RSN_NONE) {
        Live o;
        o.msg = cross.intent;
        o.token = cross.rsp.token;
        exchange_reject(env, o);
      }
      exchange_reject(env, sell);

      // Checking side: account 10's buy onto account 11's tracked sell is checked only if its select saw the bit
      set_participants(env, before);
      Live resting = rest(env, b, kSell, p + 3, "account 11 sells at p + 3", false);
      if (!aligned(order_of(a, kBuy, p + 3), after, offset, &id)) {
        exchange_reject(env, resting);
        continue;
      }
      check(env, env.model->sent[id], participates ? RSN_SELF_MATCH : RSN_NONE, "account 10 buys at p + 3");
      if (outcome(env.model->sent[id]) == RSN_NONE) {
        Live buy;
        buy.msg = env.model->sent[id].intent;
        buy.token = env.model->sent[id].rsp.token;
        expect_entry(env, buy, ORDER_LIVE, REQ_NEW, 0, 0, "unchecked buy is untracked");
        exchange_reject(env, buy);
      }
      exchange_reject(env, resting);
      expect_empty(env, symbol, "cleaned up");
    }
  }

  report.info("tracked prices stay when an account leaves, and a later replace of an untracked order is tracked");
  set_participants(env, others | bit(a.account));
  Live kept = rest(env, a, kSell, p, "account 10 sells at p while participating");
  set_participants(env, others);
  decide(env, b.port, order_of(b, kBuy, p), RSN_SELF_MATCH, "account 11 buys onto the kept price");
  Live own = rest(env, a, kBuy, p, "account 10, no longer participating, buys at p");
  expect_entry(env, own, ORDER_LIVE, REQ_NONE, 0, 0, "untracked buy");
  set_participants(env, others | bit(a.account));
  replace(env, own, p - 2, 10, RSN_NONE, "account 10 joins again and replaces its buy to p - 2");
  expect_entry(env, own, ORDER_LIVE, REQ_REPLACE, 0, 1, "only the new price tracked");
  expect_ladder(env, symbol, kBuy, {{p - 2, 1}}, "only the new price tracked");
  replaced(env, own, p - 2, 10);
  expect_entry(env, own, ORDER_LIVE, REQ_NONE, 1, 0, "replace confirmed");
  answer(env, DC_CANCELLED, own, own.msg.price, 10);
  answer(env, DC_CANCELLED, kept, p, 10);
  expect_empty(env, symbol, "all orders finished");
  finish(env);
}

// A full order table at one price, every order with a same-price replace pending

void scenario_smp_table_full(Env& env) {
  Setup s;
  s.quota = 2048;
  s.port_depth = 1024;
  if (!start(env, s)) return;
  int symbol = slot_symbol(50);
  uint32_t p = symbol_price(symbol);
  Trader buyers[4];
  for (int k = 0; k < 4; k++) buyers[k] = trader(env, 10 + k, 500 + k, symbol, k);
  Trader seller = trader(env, 14, 504, symbol, 15);
  set_participants(env, bit(10) | bit(11) | bit(12) | bit(13) | bit(14));

  // Fill both lanes to their HANDLE_DEPTH/2 handles. The sell's slot is in lane 0, so lane 0 takes one buy fewer
  env.exchange.policy.enabled = true;
  quiet_exchange(env);
  Live sell = rest(env, seller, kSell, p + 5, "sell at p + 5", false);
  const int target = kHandles - 1;
  int room[kLanes] = {kLaneHandles, kLaneHandles};
  room[lane_of(uint32_t(seller.slot))]--;
  report.info("[%8llu] filling the order table with %d buys at p, each acked by the exchange",
              (unsigned long long)env.cycle, target);
  std::vector<int> ids;
  size_t shown = 0;
  while (int(ids.size()) < target && !env.hung) {
    for (int port = 0; port < 15 && int(ids.size()) < target; port++) {
      int lane = lane_of(uint32_t(buyers[port % 4].slot));
      if (env.strategies[port].ingress.depth() >= 2 || room[lane] == 0) continue;
      room[lane]--;

      // Ports that share an account and session send the same fields, so the client id tells them apart
      Msg m = order_of(buyers[port % 4], kBuy, p, 1);
      m.session = port % kSessions;
      m.client_id = (uint32_t(port) << 24) | uint32_t(ids.size());
      ids.push_back(env.send(port, m));
    }
    env.tick();
    if (ids.size() >= shown + 4096) {
      shown = ids.size();
      report.info("[%8llu] %zu buys sent", (unsigned long long)env.cycle, shown);
    }
  }
  env.wait_quiet(400000);
  disable_exchange(env);
  std::vector<Live> orders;
  int rejected = 0;
  for (int id : ids) {
    const Sent& x = env.model->sent[id];
    if (outcome(x) != RSN_NONE) {
      rejected++;
      continue;
    }
    Live o;
    o.msg = x.intent;
    o.token = x.rsp.token;
    o.port = x.port;
    orders.push_back(o);
  }
  report.info("[%8llu] %zu buys acked, %d rejected", (unsigned long long)env.cycle, orders.size(), rejected);
  if (rejected) report.fail(env.cycle, "%d of the buys filling the table were rejected", rejected);
  uint32_t count = uint32_t(orders.size());
  expect_ladder(env, symbol, kBuy, {{p, count}}, "table full of buys at p");
  decide(env, buyers[0].port, order_of(buyers[0], kBuy, p, 1), RSN_TABLE_FULL, "another buy at p");
  decide(env, seller.port, order_of(seller, kSell, p, 1), RSN_TABLE_FULL, "crossing sell meets TABLE_FULL first");

  report.info("[%8llu] a same-price replace for every buy", (unsigned long long)env.cycle);
  std::vector<std::vector<size_t>> by_port(kPorts);
  for (size_t i = 0; i < orders.size(); i++) by_port[orders[i].port].push_back(i);
  std::vector<size_t> cursor(kPorts, 0);
  std::vector<int> replace_ids;
  while (replace_ids.size() < orders.size() && !env.hung) {
    for (int port = 0; port < kPorts; port++) {
      if (cursor[port] >= by_port[port].size() || env.strategies[port].ingress.depth() >= 2) continue;
      const Live& o = orders[by_port[port][cursor[port]++]];
      replace_ids.push_back(env.send(port, replace_of(o.msg, o.token, p, 2)));
    }
    env.tick();
  }
  env.wait_quiet(200000);
  int refused = 0;
  for (int id : replace_ids) refused += outcome(env.model->sent[id]) != RSN_NONE;
  report.info("[%8llu] %zu replaces sent, %d rejected", (unsigned long long)env.cycle, replace_ids.size(), refused);
  if (refused) report.fail(env.cycle, "%d same-price replaces were rejected", refused);
  expect_ladder(env, symbol, kBuy, {{p, count}}, "every buy with a same-price replace pending");
  for (size_t i : {size_t(0), orders.size() / 2, orders.size() - 1})
    if (i < orders.size()) expect_entry(env, orders[i], ORDER_LIVE, REQ_REPLACE, 1, 0, "buy with a replace pending");

  report.info("cross-checks against the full level");
  replace(env, sell, p, 10, RSN_SELF_MATCH, "sell replaced to p");
  replace(env, sell, p + 1, 10, RSN_NONE, "sell replaced to p + 1");
  expect_entry(env, sell, ORDER_LIVE, REQ_REPLACE, 1, 1, "sell with its replace pending");
  expect_ladder(env, symbol, kSell, {{p + 1, 1}, {p + 5, 1}}, "sell with its replace pending");

  report.info("one buy finished and its handle freed");
  Live& gone = orders.front();
  answer(env, DC_CANCELLED, gone, p, 1);
  expect_ladder(env, symbol, kBuy, {{p, count - 1}}, "one buy cancelled");
  answer(env, DC_REPLACE_REJECT, gone, p, 2);
  env.run(16);
  decide(env, seller.port, order_of(seller, kSell, p, 1), RSN_SELF_MATCH, "sell at p with a handle free");
  rest(env, buyers[2], kBuy, p, "buy at p takes the free handle of its lane", false, 1);
  expect_ladder(env, symbol, kBuy, {{p, count}}, "level full again");
  env.run(16);
  decide(env, buyers[2].port, order_of(buyers[2], kBuy, p, 1), RSN_TABLE_FULL, "table full again");
  check_smp_counters(env);
  check_ring(env);
}

// A kill flush and a mass-cancel walk over tracked orders

void scenario_smp_kill(Env& env) {
  const int account = 10;
  Setup s;
  s.kill_action0 = 1u << scope_of_account(account);
  if (!start(env, s)) return;
  int symbol = slot_symbol(46);
  uint32_t p = symbol_price(symbol);
  Trader a = trader(env, account, 460, symbol, 1, 2);
  Trader b = trader(env, 11, 461, symbol, 2, 0);
  int scope = scope_of_account(account);
  set_participants(env, bit(account) | bit(b.account));

  report.info("account 10 buys on session 2, one with a replace at the exchange");
  Live first = rest(env, a, kBuy, p, "buy at p");
  Live second = rest(env, a, kBuy, p - 1, "buy at p - 1");
  replace(env, second, p - 2, 10, RSN_NONE, "replace to p - 2, sent");
  Live third = rest(env, a, kBuy, p - 4, "buy at p - 4");
  Live other = rest(env, b, kBuy, p - 6, "account 11 buys at p - 6", false);

  report.info("session 2 held with a new order and a replace of account 10 queued");
  uint64_t lag = env.model->lag;
  env.model->lag = ~0ULL >> 2;
  int blocker = hold_session(env, 2);
  int queued_new = env.send(a.port, order_of(a, kBuy, p - 3));
  int queued_replace = env.send(a.port, replace_of(third.msg, third.token, p - 5, 10));
  env.run(120);

  // The model learns of the queued messages only when they start or are killed, so it cannot check this read
  expect_ladder(env, symbol, kBuy, {{p, 1}, {p - 1, 1}, {p - 2, 1}, {p - 3, 1}, {p - 4, 1}, {p - 5, 1}, {p - 6, 1}},
                "queued messages tracked from their decisions", false);
  auto trip = env.post_write(DESK, reg::TRIP, scope);
  env.run_until([&] { return trip->done; }, 1000, "TRIP write");
  env.run(40);
  release_session(env, 2, blocker);
  env.model->lag = lag;
  env.run(2000);
  env.wait_quiet(20000);
  check(env, env.model->sent[queued_new], RSN_KILLED, "queued new order");
  check(env, env.model->sent[queued_replace], RSN_KILLED, "queued replace");
  expect_entry(env, third, ORDER_LIVE, REQ_NONE, 1, 0, "order behind the unwound replace");

  report.info("gate cancels sent, no answer yet");
  env.model->settle(env.cycle);
  size_t gates = env.model->gate_cancels.size();
  report.info("[%8llu] %zu gate cancels sent", (unsigned long long)env.cycle, gates);
  if (gates != 3) report.fail(env.cycle, "%zu gate cancels for account 10's three live orders", gates);
  expect_ladder(env, symbol, kBuy, {{p, 1}, {p - 1, 1}, {p - 2, 1}, {p - 4, 1}, {p - 6, 1}},
                "after the flush, before the exchange answers");

  report.info("the exchange answers the gate cancels and the replace");
  for (const Live* o : {&first, &second, &third}) answer(env, DC_CANCELLED, *o, o->msg.price, 10, 0, 1);
  expect_entry(env, second, ORDER_FINISHED, REQ_REPLACE, 0, 0, "cancelled with its replace outstanding");
  answer(env, DC_REPLACE_REJECT, second, p - 2, 10);
  expect_ladder(env, symbol, kBuy, {{p - 6, 1}}, "once the exchange has answered");
  wait_walk(env, 20000);
  exchange_reject(env, other);
  expect_empty(env, symbol, "every order finished");
  two_key_reset(env, scope);
  arm(env, scope);
  expect_scope(env, scope, SCOPE_ARMED, "after the walk");
  finish(env);
}

// Reset in mid-traffic with tracked orders, an order in the first cycle ports accept, and empty ladders

void scenario_smp_reset(Env& env) {
  env.strict_reset = true;
  if (!start(env)) return;
  int symbol = slot_symbol(48);
  uint32_t p = symbol_price(symbol);
  Trader a = trader(env, 10, 480, symbol, 1);
  Trader b = trader(env, 11, 481, symbol, 2, 1);
  uint32_t mask = bit(a.account) | bit(b.account);
  for (int account = 8; account < 16; account++) mask |= bit(account);
  set_participants(env, mask);

  report.info("four buy levels and a full sell side tracked");
  for (int i = 0; i < 4; i++) rest(env, a, kBuy, p - i, "buy level");
  for (int i = 5; i < 5 + kLevels; i++) rest(env, b, kSell, p + i, "sell level");
  expect_ladder(env, symbol, kBuy, {{p, 1}, {p - 1, 1}, {p - 2, 1}, {p - 3, 1}}, "before the reset");
  decide(env, b.port, order_of(b, kSell, p + 20), RSN_SELF_MATCH_DEPTH, "ninth sell price before the reset");

  report.info("random traffic of participating accounts 8 to 15 on ports 8 to 15");
  env.exchange.policy = ExchangePolicy();
  for (int port = 8; port < kPorts; port++) start_traffic(env, port, 0.05);
  env.run(4000);
  report.info("[%8llu] asserting reset in mid-traffic", (unsigned long long)env.cycle);
  stop_traffic(env);

  // Present an order, a price and the configuration the order needs from the first cycle after release
  env.dut_reset_begin();
  Msg first_order;
  first_order.type = MSG_NEW;
  first_order.side = kSell;
  first_order.price = 5000;
  first_order.qty = 1;
  int first_id = env.send(0, first_order);
  PxRecord px;
  px.symbol = 0;
  px.seq = 0;
  px.price = 5000;
  env.exchange.refprice.queue.push_back({pack_px(px), -1, 0});
  env.exchange.px_seq = 1;
  env.dut_reset_end(6);
  Setup s;
  env.post_write(DESK, reg::EPOCH, env.epoch_value());
  env.post_write(DESK, reg::SESSION_MODE, MODE_LIVE);
  env.post_write(DESK, reg::SMP_ACCOUNTS, mask | bit(0));
  uint32_t port0 = reg::PORT_BASE;
  env.post_write(DESK, port0 + 0x04, s.port_rate);
  env.post_write(DESK, port0 + 0x08, s.port_depth);
  env.post_write(DESK, port0 + 0x14, s.quota);
  uint32_t account0 = reg::ACCOUNT_BASE;
  env.post_write(DESK, account0 + 0x10, uint32_t(s.max_notional));
  env.post_write(DESK, account0 + 0x14, uint32_t(s.max_notional >> 32));
  env.post_write(DESK, account0 + 0x18, s.max_qty);
  env.post_write(DESK, account0 + 0x1C, s.account_rate);
  auto last_config = env.post_write(DESK, account0 + 0x20, s.account_depth);
  auto index = env.post_write(SAFETY, reg::TABLE_INDEX, ladder_index(symbol, kSell, false));
  auto go = env.post_write(SAFETY, reg::TABLE_CMD, uint32_t(TABLE_SMP) | (1u << 8));
  env.run_until([&] { return go->done && last_config->done; }, 400, "writes in the first cycles after reset");
  report.info("[%8llu] configuration and a ladder read issued from cycle %llu after release",
              (unsigned long long)env.cycle, (unsigned long long)(index->issue_cycle - env.reset_release_cycle));
  for (auto* op : {&index, &go, &last_config})
    if ((*op)->resp) report.fail(env.cycle, "a write in the first cycles after reset answered SLVERR");

  // The ladder read waits for initialization and then finds the ladder empty
  uint64_t waited = env.cycle;
  uint32_t cmd = env.read(SAFETY, reg::TABLE_CMD);
  while ((cmd & (1u << 8)) && !env.hung && env.cycle - waited < uint64_t(kSlots) + 400) {
    env.run(64);
    cmd = env.read(SAFETY, reg::TABLE_CMD);
  }
  uint64_t done = env.cycle;
  uint32_t data[8];
  for (int i = 0; i < 8; i++) data[i] = env.read(SAFETY, reg::TABLE_DATA + 4 * i);
  env.model->settle(env.cycle);
  env.model->check_ladder_read(ladder_index(symbol, kSell, false), data, (cmd >> 9) & 1, go->accept_cycle, done);
  bool empty = !(cmd & (3u << 8));
  for (int i = 0; i < 8; i++) empty = empty && !data[i];
  if (!empty) report.fail(env.cycle, "ladder read issued during initialization: TABLE_CMD 0x%x, level 0 0x%08x", cmd,
                          data[0]);
  else report.info("[%8llu] ladder read issued during initialization answers empty", (unsigned long long)env.cycle);

  // The order taken in the first cycle the ports accept finds slot 0 cleared by reset
  env.run_until([&] { return env.model->sent[first_id].responded; }, 4000, "the first order after reset");
  const Sent& first = env.model->sent[first_id];
  report.info("[%8llu] first order's first beat taken %llu cycles after release", (unsigned long long)env.cycle,
              (unsigned long long)(first.first_cycle - env.reset_release_cycle));
  check(env, first, RSN_SLOT_LIMIT, "order taken in the first cycle, slot 0 limits cleared");

  report.info("bring-up after reset");
  Setup again;
  again.epoch = false;
  if (!bring_up(env, again)) return;
  disable_exchange(env);
  a = trader(env, 10, 480, symbol, 1);
  b = trader(env, 11, 481, symbol, 2, 1);
  set_participants(env, mask);
  expect_empty(env, symbol, "after reset");
  for (int port = 8; port < kPorts; port++)
    for (int k = 0; k < 4; k++) {
      int traffic_symbol = slot_symbol(port + 16 * k);
      expect_ladder(env, traffic_symbol, kBuy, {}, "random traffic symbol after reset");
      expect_ladder(env, traffic_symbol, kSell, {}, "random traffic symbol after reset");
    }

  report.info("orders at every price tracked before the reset");
  Live sell = rest(env, a, kSell, p - 3, "account 10 sells under every old buy", false);
  exchange_reject(env, sell);
  Live buy = rest(env, b, kBuy, p + 12, "account 11 buys above every old sell", false);
  exchange_reject(env, buy);
  Live ninth = rest(env, b, kSell, p + 20, "the old ninth sell price", false);
  expect_ladder(env, symbol, kSell, {{p + 20, 1}}, "one sell after reset");
  exchange_reject(env, ninth);
  expect_empty(env, symbol, "all orders finished");
  finish(env);
}

// An order admitted untracked, replaced at its own price once its account participates

void scenario_smp_same_price_join(Env& env) {
  if (!start(env)) return;
  int symbol = slot_symbol(52);
  uint32_t p = symbol_price(symbol);
  Trader a = trader(env, 10, 520, symbol, 1);
  Trader b = trader(env, 11, 521, symbol, 2, 1);

  report.info("account 10 buys before it participates");
  set_participants(env, 0);
  Live buy = rest(env, a, kBuy, p, "account 10 buys 10 at p, not participating");
  expect_entry(env, buy, ORDER_LIVE, REQ_NONE, 0, 0, "untracked buy");
  expect_empty(env, symbol, "untracked buy");

  report.info("both accounts join and account 10 replaces at the same price");
  set_participants(env, bit(a.account) | bit(b.account));
  replace(env, buy, p, 20, RSN_NONE, "account 10 replaces to 20 at p");
  expect_entry(env, buy, ORDER_LIVE, REQ_REPLACE, 0, 1, "same-price replace pending");
  expect_ladder(env, symbol, kBuy, {{p, 1}}, "same-price replace pending");
  decide(env, b.port, order_of(b, kSell, p), RSN_SELF_MATCH, "account 11 sells at p, replace pending");

  report.info("REPLACED keeps the price tracked");
  replaced(env, buy, p, 20);
  expect_entry(env, buy, ORDER_LIVE, REQ_NONE, 1, 0, "same-price replace confirmed");
  expect_ladder(env, symbol, kBuy, {{p, 1}}, "same-price replace confirmed");
  expect_ladder(env, symbol, kSell, {}, "same-price replace confirmed");
  decide(env, b.port, order_of(b, kSell, p), RSN_SELF_MATCH, "account 11 sells at p onto the confirmed buy");

  answer(env, DC_CANCELLED, buy, p, 20);
  expect_entry(env, buy, ORDER_FREE, REQ_NONE, 0, 0, "buy cancelled");
  expect_empty(env, symbol, "buy cancelled");
  finish(env);
}

// A fill that reaches the larger quantity of a pending replace removes both prices

// Runs one case on its own symbol: a buy of 10 at p, a replace to new_qty at p + 1, a fill of fill_qty at p, a
// crossing sell of account 11, then the replace's answer
void fill_reaches_replace(Env& env, const Trader& a, const Trader& b, uint32_t new_qty, uint32_t fill_qty,
                          int answer_type) {
  int symbol = a.symbol;
  uint32_t p = symbol_price(symbol);

  Live buy = rest(env, a, kBuy, p, "account 10 buys 10 at p");
  char what[80];
  std::snprintf(what, sizeof what, "replace to %u at p + 1", new_qty);
  replace(env, buy, p + 1, new_qty, RSN_NONE, what);
  expect_entry(env, buy, ORDER_LIVE, REQ_REPLACE, 1, 1, "replace pending");
  expect_ladder(env, symbol, kBuy, {{p + 1, 1}, {p, 1}}, "replace pending");

  // Apply the fill and check that it left the order live and untracked
  answer(env, DC_FILL, buy, p, fill_qty, fill_qty);
  expect_scope(env, scope_of_account(a.account), SCOPE_ARMED, "after the fill");
  expect_entry(env, buy, ORDER_LIVE, REQ_REPLACE, 0, 0, "filled to the larger quantity, replace pending");
  expect_empty(env, symbol, "filled to the larger quantity, replace pending");

  // Cross the removed prices from another participating account
  Live sell = rest(env, b, kSell, p, "account 11 sells at p", false);
  expect_ladder(env, symbol, kSell, {{p, 1}}, "account 11's sell tracked");
  exchange_reject(env, sell);

  // Finish the order with the replace's answer
  if (answer_type == DC_REPLACED) replaced(env, buy, p + 1, new_qty);
  else answer(env, DC_REPLACE_REJECT, buy, p + 1, new_qty, fill_qty);
  expect_entry(env, buy, ORDER_FREE, REQ_NONE, 0, 0, "replace answered");
  expect_empty(env, symbol, "replace answered");
}

void scenario_smp_fill_replace(Env& env) {
  if (!start(env)) return;
  Trader a[2], b[2];
  for (int k = 0; k < 2; k++) {
    int symbol = slot_symbol(54 + k);
    a[k] = trader(env, 10, 540 + 2 * k, symbol, 1);
    b[k] = trader(env, 11, 541 + 2 * k, symbol, 2, 1);
  }
  set_participants(env, bit(10) | bit(11));

  report.info("replace to a smaller quantity, fill of the original 10, REPLACE_REJECT");
  fill_reaches_replace(env, a[0], b[0], 6, 10, DC_REPLACE_REJECT);

  report.info("replace to a larger quantity, fill of the new 20, REPLACED");
  fill_reaches_replace(env, a[1], b[1], 20, 20, DC_REPLACED);
  finish(env);
}

// A price tracked for an account that has stopped participating

void scenario_smp_leave(Env& env) {
  if (!start(env)) return;
  int symbol = slot_symbol(56);
  uint32_t p = symbol_price(symbol);
  Trader a = trader(env, 10, 560, symbol, 1);
  Trader b = trader(env, 11, 561, symbol, 2, 1);
  set_participants(env, bit(a.account) | bit(b.account));

  Live buy = rest(env, a, kBuy, p, "account 10 buys at p");
  expect_entry(env, buy, ORDER_LIVE, REQ_NONE, 1, 0, "tracked buy");

  report.info("account 10 leaves, its price still crosses");
  set_participants(env, bit(b.account));
  decide(env, b.port, order_of(b, kSell, p), RSN_SELF_MATCH, "account 11 sells at p");
  expect_entry(env, buy, ORDER_LIVE, REQ_NONE, 1, 0, "buy after account 10 left");
  expect_ladder(env, symbol, kBuy, {{p, 1}}, "buy after account 10 left");
  expect_ladder(env, symbol, kSell, {}, "after the rejected sell");

  report.info("account 10 cancels, and the price goes only with the exchange's answer");
  decide(env, a.port, cancel_of(buy.token, a.session), RSN_NONE, "cancel of account 10's buy");
  expect_ladder(env, symbol, kBuy, {{p, 1}}, "cancel pending");
  answer(env, DC_CANCELLED, buy, p, 10, 0, 1);
  expect_entry(env, buy, ORDER_FREE, REQ_NONE, 0, 0, "buy cancelled");
  expect_empty(env, symbol, "buy cancelled");

  Live sell = rest(env, b, kSell, p, "account 11 sells at p once the buy is gone", false);
  expect_ladder(env, symbol, kSell, {{p, 1}}, "account 11's sell tracked");
  exchange_reject(env, sell);
  expect_empty(env, symbol, "all orders finished");
  finish(env);
}

// Ladder changes that take their symbol from the order entry

// Entry data bits, which are also codeword bits, of the fields a flip is planted in
constexpr int kEntryNewPrice = 32;
constexpr int kEntryPrice = 128;
constexpr int kEntrySide = 160;
constexpr int kEntrySymbol = 163;

// Closest lane distances to an earlier operation on the same entry. Records never wait, so one can follow
// another 4 cycles behind on the stream. A strategy message is held from the cycle after a record's token beat,
// which leaves at least 5 cycles between the two in either order
constexpr int kRecordAfterRecord = 4;
constexpr int kRecordAfterMessage = 5;

enum Flip { FLIP_NONE, FLIP_SYMBOL, FLIP_OTHER };
enum CaseKind { ACK_FILL, CANCEL_CANCELLED, REPLACE_FILL, UNWIND_NEW, UNWIND_REPLACE, FILL_CANCEL };
const char* flip_name(Flip f) { return f == FLIP_NONE ? "clean" : f == FLIP_SYMBOL ? "symbol flip" : "other flip"; }

// One symbol of each ladder bank. Account 10 keeps a buy at the anchor price for the whole test and trades the
// records cases from a lane 1 slot and the unwind cases from a lane 0 slot on session 2. Account 11 sells
struct BankCase {
  int bank = 0;
  int symbol = 0;
  uint32_t price = 0;
  uint32_t anchor = 0;
  Trader records;
  Trader unwinds;
  Trader crosser;
};

struct EntrySymbolTest {
  Env& env;
  Latency lat;
  BankCase banks[4];
  // Lane 0 frees only by this test's own orders, so its free list is known: new orders take its oldest handle,
  // or the never-used counter when it is empty
  std::deque<uint32_t> free_lane0;
  // Correction of the timing of cancels and of replaces against their records, learned from the distances reached
  int offset[2] = {};
  int cases = 0;
  int flipped = 0;

  explicit EntrySymbolTest(Env& e) : env(e) {}

  const BankCase* bank_of(int symbol) const {
    for (const auto& b : banks)
      if (b.symbol == symbol) return &b;
    return nullptr;
  }

  uint32_t next_lane0_handle() {
    env.model->settle(env.cycle);
    return free_lane0.empty() ? uint32_t(2 * env.model->handles_fresh(0)) : free_lane0.front();
  }

  void took_lane0(uint32_t handle) {
    auto it = std::find(free_lane0.begin(), free_lane0.end(), handle);
    if (it != free_lane0.end()) free_lane0.erase(it);
  }

  // Every ladder of the case's symbol, and of the symbol a flipped symbol bit would name, holds the anchor alone
  void expect_settled(const BankCase& b, int flipped_symbol, const char* what) {
    expect_ladder(env, b.symbol, kBuy, {{b.anchor, 1}}, what);
    expect_ladder(env, b.symbol, kSell, {}, what);
    if (flipped_symbol < 0 || flipped_symbol == b.symbol) return;
    const BankCase* other = bank_of(flipped_symbol);
    Levels want;
    if (other) want.push_back({other->anchor, 1});
    expect_ladder(env, flipped_symbol, kBuy, want, "symbol named by the flipped bit");
    expect_ladder(env, flipped_symbol, kSell, {}, "symbol named by the flipped bit");
  }

  // Sells of account 11 at the removed prices pass, and one at the anchor is still rejected
  void cross(const BankCase& b, std::vector<uint32_t> removed, const char* what) {
    for (uint32_t price : removed) {
      char label[120];
      std::snprintf(label, sizeof label, "%s: sell at p%+d", what, int(price) - int(b.price));
      Live sell;
      sell.msg = order_of(b.crosser, kSell, price);
      sell.port = b.crosser.port;
      const Sent& s = decide(env, b.crosser.port, sell.msg, RSN_NONE, label);
      if (outcome(s) == RSN_NONE) {
        sell.token = s.rsp.token;
        exchange_reject(env, sell);
      }
    }
    char label[120];
    std::snprintf(label, sizeof label, "%s: sell at the anchor", what);
    decide(env, b.crosser.port, order_of(b.crosser, kSell, b.anchor), RSN_SELF_MATCH, label);
  }

  int flip_position(Flip flip, int kind, int bank) const {
    if (flip == FLIP_SYMBOL) {
      const int bits[4] = {0, 1, 11, 1};
      return kEntrySymbol + bits[bank];
    }
    switch (kind) {
      case ACK_FILL: return kEntrySide;
      case CANCEL_CANCELLED: return kEntryPrice + bank;
      case REPLACE_FILL: return kEntryNewPrice + bank;
      case UNWIND_NEW: return kEntryPrice + 8 + bank;
      case UNWIND_REPLACE: return kEntryNewPrice + 8 + bank;
      default: return kEntryPrice + 16 + bank;
    }
  }

  int flipped_symbol(const BankCase& b, Flip flip, int kind) const {
    if (flip != FLIP_SYMBOL) return -1;
    return b.symbol ^ (1 << (flip_position(flip, kind, b.bank) - kEntrySymbol));
  }

  // Arms a flip of the entry, whose next write lands it, and returns the counters to compare with afterwards
  MemCounts plant(Flip flip, int kind, const BankCase& b, uint32_t handle) {
    MemCounts before = read_counts(env);
    if (flip == FLIP_NONE) return before;
    int position = flip_position(flip, kind, b.bank);
    report.info("[%8llu] flip of entry bit %d armed for handle %u", (unsigned long long)env.cycle, position, handle);
    arm_injection(env, MEM_ENTRY, lane_of(handle), lane_index(handle), position);
    return before;
  }

  // The flip was corrected by exactly one read, and the entry now reads clean
  void settle_flip(Flip flip, uint32_t handle, const MemCounts& before, const char* what) {
    if (flip != FLIP_NONE) injection_landed(env, what);
    env.wait_quiet(4000);
    MemCounts after = read_counts(env);
    expect_counts(env, before, after, lane_of(handle), MEM_ENTRY, false, flip == FLIP_NONE ? 0 : 1, what);
    if (flip != FLIP_NONE) {
      expect_clean(env, TABLE_ORDER, handle, what);
      flipped++;
    }
  }

  // Sends a strategy message and a record on its order, timed on an idle gate so that the record is decided the
  // given distance after the message. Returns the distance reached
  int timed_pair(int port, const Msg& m, const DcRecord& r, int distance, int* id) {
    env.wait_quiet(4000);
    env.run(32);
    int which = m.type == MSG_CANCEL ? 0 : 1;
    uint64_t base = env.cycle + 64;
    *id = message_at(env, port, m, base, lat);
    record_at(env, r, base + distance + offset[which]);
    env.run_until([&] { return env.model->sent[*id].responded && env.exchange.dropcopy.depth() == 0; }, 4000,
                  "a message and its record");
    env.wait_quiet(4000);
    const Sent& s = env.model->sent[*id];
    int reached = int(int64_t(env.last_dropcopy_cycle + env.model->dc_latency) - int64_t(s.decision_cycle));
    if (reached > -50 && reached < 50) offset[which] += distance - reached;
    return reached;
  }

  // ACK and a FILL to the full quantity back to back on the stream, the FILL meeting the ACK's write
  void ack_fill(BankCase& b, Flip flip) {
    const int kind = ACK_FILL;
    char what[120];
    std::snprintf(what, sizeof what, "bank %d, ACK then finishing FILL %d apart, %s", b.bank, kRecordAfterRecord,
                  flip_name(flip));
    report.info("[%8llu] %s", (unsigned long long)env.cycle, what);
    Live o = rest(env, b.records, kBuy, b.price, "buy 10 at p, not acked", false);
    if (!o.token) return;
    expect_ladder(env, b.symbol, kBuy, {{b.price, 1}, {b.anchor, 1}}, "buy tracked");
    uint32_t handle = token_handle(o.token);
    MemCounts before = plant(flip, kind, b, handle);

    // Both records go out back to back, so that their last beats are 4 cycles apart
    uint64_t start = env.cycle + 16;
    for (const DcRecord& r : {record_of(DC_ACK, o, b.price, 10, 0, 0), record_of(DC_FILL, o, b.price, 10, 10, 0)}) {
      StreamSource::Item item;
      item.beats = pack_dc(r);
      item.not_before = start;
      env.exchange.dropcopy.queue.push_back(item);
    }
    env.run_until([&] { return env.exchange.dropcopy.depth() <= 1; }, 1000, "the ACK");
    uint64_t ack_beat = env.last_dropcopy_cycle;
    env.run_until([&] { return env.exchange.dropcopy.depth() == 0 && env.last_dropcopy_cycle != ack_beat; }, 1000,
                  "the FILL");
    int reached = int(env.last_dropcopy_cycle - ack_beat);
    if (reached != kRecordAfterRecord)
      report.fail(env.cycle, "%s: the records were decided %d cycles apart, not %d", what, reached,
                  kRecordAfterRecord);
    env.wait_quiet(4000);
    settle_flip(flip, handle, before, what);
    expect_entry(env, o, ORDER_FREE, REQ_NONE, 0, 0, "filled");
    expect_settled(b, flipped_symbol(b, flip, kind), "after the FILL");
    cross(b, {b.price}, "after the FILL");
    cases++;
  }

  // A cancel, then an unsolicited CANCELLED at the closest distance, then the answer to the cancel
  bool cancel_cancelled(BankCase& b, Flip flip) {
    const int kind = CANCEL_CANCELLED;
    char what[120];
    std::snprintf(what, sizeof what, "bank %d, cancel then CANCELLED %d apart, %s", b.bank, kRecordAfterMessage,
                  flip_name(flip));
    report.info("[%8llu] %s", (unsigned long long)env.cycle, what);
    Live o = rest(env, b.records, kBuy, b.price, "buy 10 at p");
    if (!o.token) return true;
    uint32_t handle = token_handle(o.token);
    MemCounts before = plant(flip, kind, b, handle);
    int id = -1;
    int reached = timed_pair(b.records.port, cancel_of(o.token, b.records.session),
                             record_of(DC_CANCELLED, o, b.price, 10, 0, 0), kRecordAfterMessage, &id);
    const Sent& c = env.model->sent[id];
    report.info("[%8llu] %s: reached %d", (unsigned long long)env.cycle, what, reached);
    if (reached != kRecordAfterMessage) {
      if (flip != FLIP_NONE && (checked_read(env, DESK, reg::INJECT_BITS) >> 31)) disarm_injection(env);
      if (outcome(c) == RSN_NONE) answer(env, DC_CANCEL_REJECT, o, b.price, 10);
      env.wait_quiet(4000);
      return false;
    }
    check(env, c, RSN_NONE, "cancel ahead of the record");
    settle_flip(flip, handle, before, what);
    expect_entry(env, o, ORDER_FINISHED, REQ_NONE, 0, 0, "cancelled with the cancel still outstanding");
    expect_settled(b, flipped_symbol(b, flip, kind), "after the CANCELLED");
    answer(env, DC_CANCEL_REJECT, o, b.price, 10);
    expect_entry(env, o, ORDER_FREE, REQ_NONE, 0, 0, "cancel answered");
    cross(b, {b.price}, "after the CANCELLED");
    cases++;
    return true;
  }

  // A partial FILL, then a cancel that the handle rule holds until 5 cycles after the FILL, so that it meets the
  // FILL's write. The cancel must leave the ladders alone, and the exchange's CANCELLED then removes the price
  void fill_cancel(BankCase& b, Flip flip) {
    const int kind = FILL_CANCEL;
    char what[120];
    std::snprintf(what, sizeof what, "bank %d, partial FILL then cancel %d apart, %s", b.bank, kRecordAfterMessage,
                  flip_name(flip));
    report.info("[%8llu] %s", (unsigned long long)env.cycle, what);
    Live o = rest(env, b.records, kBuy, b.price, "buy 10 at p");
    if (!o.token) return;
    uint32_t handle = token_handle(o.token);
    MemCounts before = plant(flip, kind, b, handle);
    env.wait_quiet(4000);
    env.run(32);

    // Unheld, the cancel would be selected 2 cycles after the record, while the record holds its handle
    uint64_t base = env.cycle + 64;
    record_at(env, record_of(DC_FILL, o, b.price, 4, 4, 0), base);
    int id = message_at(env, b.records.port, cancel_of(o.token, b.records.session), base + 2, lat);
    env.run_until([&] { return env.model->sent[id].responded && env.exchange.dropcopy.depth() == 0; }, 4000,
                  "a record and a cancel");
    env.wait_quiet(4000);
    const Sent& c = env.model->sent[id];
    int reached = int(int64_t(c.decision_cycle) - int64_t(env.last_dropcopy_cycle + env.model->dc_latency));
    report.info("[%8llu] %s: reached %d", (unsigned long long)env.cycle, what, reached);
    if (reached != kRecordAfterMessage)
      report.fail(env.cycle, "%s: the cancel was decided %d cycles after the FILL, but the handle rule releases it "
                  "%d cycles after (Operations on one handle)", what, reached, kRecordAfterMessage);
    check(env, c, RSN_NONE, "cancel held behind the FILL");
    settle_flip(flip, handle, before, what);
    expect_entry(env, o, ORDER_LIVE, REQ_NONE, 1, 0, "partly filled, cancel outstanding");
    expect_ladder(env, b.symbol, kBuy, {{b.price, 1}, {b.anchor, 1}}, "cancel outstanding");
    expect_ladder(env, b.symbol, kSell, {}, "cancel outstanding");
    decide(env, b.crosser.port, order_of(b.crosser, kSell, b.price), RSN_SELF_MATCH,
           "cancel outstanding: sell at p, still tracked");
    answer(env, DC_CANCELLED, o, b.price, 10, 0, 1);
    expect_entry(env, o, ORDER_FREE, REQ_NONE, 0, 0, "cancelled");
    expect_settled(b, flipped_symbol(b, flip, kind), "after the CANCELLED");
    cross(b, {b.price}, "after the CANCELLED");
    cases++;
  }

  // A replace to p + 1, then a FILL to the larger quantity at the closest distance, which removes both prices
  bool replace_fill(BankCase& b, Flip flip) {
    const int kind = REPLACE_FILL;
    char what[120];
    std::snprintf(what, sizeof what, "bank %d, replace then FILL to the larger quantity %d apart, %s", b.bank,
                  kRecordAfterMessage, flip_name(flip));
    report.info("[%8llu] %s", (unsigned long long)env.cycle, what);
    Live o = rest(env, b.records, kBuy, b.price, "buy 10 at p");
    if (!o.token) return true;
    uint32_t handle = token_handle(o.token);
    MemCounts before = plant(flip, kind, b, handle);
    int id = -1;
    int reached = timed_pair(b.records.port, replace_of(o.msg, o.token, b.price + 1, 10),
                             record_of(DC_FILL, o, b.price, 10, 10, 0), kRecordAfterMessage, &id);
    const Sent& r = env.model->sent[id];
    report.info("[%8llu] %s: reached %d", (unsigned long long)env.cycle, what, reached);
    if (reached != kRecordAfterMessage) {
      if (flip != FLIP_NONE && (checked_read(env, DESK, reg::INJECT_BITS) >> 31)) disarm_injection(env);
      if (outcome(r) == RSN_NONE) answer(env, DC_REPLACE_REJECT, o, b.price + 1, 10, 10);
      env.wait_quiet(4000);
      return false;
    }
    check(env, r, RSN_NONE, "replace ahead of the record");
    settle_flip(flip, handle, before, what);
    expect_entry(env, o, ORDER_LIVE, REQ_REPLACE, 0, 0, "filled to the larger quantity, replace pending");
    expect_settled(b, flipped_symbol(b, flip, kind), "after the FILL");
    answer(env, DC_REPLACE_REJECT, o, b.price + 1, 10, 10);
    expect_entry(env, o, ORDER_FREE, REQ_NONE, 0, 0, "replace refused");
    cross(b, {b.price, b.price + 1}, "after the FILL");
    cases++;
    return true;
  }

  // Holds session 2, sends the message, trips the port so that egress marks it dead, and releases the session.
  // While the message waits, the buy ladder must hold the levels given, its new price among them
  const Sent& kill_on_egress(const BankCase& b, const Msg& m, const Levels& held) {
    uint64_t lag = env.model->lag;
    env.model->lag = ~0ULL >> 2;
    int blocker = hold_session(env, b.unwinds.session);
    int id = env.send(b.unwinds.port, m);
    env.run(100);

    // The model learns of the held message only at its KILLED reject, so it cannot check this read
    expect_ladder(env, b.symbol, kBuy, held, "message passed its lane and waits", false);
    auto trip = env.post_write(DESK, reg::TRIP, uint32_t(scope_of_port(b.unwinds.port)));
    env.run_until([&] { return trip->done; }, 1000, "TRIP write");
    env.run(40);
    release_session(env, b.unwinds.session, blocker);
    env.model->lag = lag;
    env.wait_quiet(8000);
    const Sent& s = env.model->sent[id];
    check(env, s, RSN_KILLED, "message marked dead in the held session");
    if (s.responded && s.decision_cycle < trip->accept_cycle)
      report.fail(env.cycle, "the held message's KILLED is stamped in cycle %llu, before the TRIP write in cycle "
                  "%llu, so egress did not kill it and no unwind ran", (unsigned long long)s.decision_cycle,
                  (unsigned long long)trip->accept_cycle);
    two_key_reset(env, scope_of_port(b.unwinds.port));
    arm(env, scope_of_port(b.unwinds.port));
    return env.model->sent[id];
  }

  uint32_t entry_generation(uint32_t handle) {
    uint32_t data[8] = {};
    read_table(env, TABLE_ORDER, handle, data);
    return data[7] & 0x3FF;
  }

  // A new order at p + 2 killed on egress, whose unwind removes its price
  void unwind_new(BankCase& b, Flip flip) {
    const int kind = UNWIND_NEW;
    char what[120];
    std::snprintf(what, sizeof what, "bank %d, new order unwound, %s", b.bank, flip_name(flip));
    report.info("[%8llu] %s", (unsigned long long)env.cycle, what);
    uint32_t handle = next_lane0_handle();
    uint32_t generation = entry_generation(handle);
    MemCounts before = plant(flip, kind, b, handle);
    kill_on_egress(b, order_of(b.unwinds, kBuy, b.price + 2), {{b.price + 2, 1}, {b.anchor, 1}});
    settle_flip(flip, handle, before, what);

    // The unwind frees the handle at once, so it reads free at the next generation
    uint32_t after = entry_generation(handle);
    if (after != ((generation + 1) & 0x3FF))
      report.fail(env.cycle, "%s: handle %u reads generation %u after the unwind, expected %u (Handles)", what,
                  handle, after, (generation + 1) & 0x3FF);
    took_lane0(handle);
    free_lane0.push_back(handle);
    expect_settled(b, flipped_symbol(b, flip, kind), "after the unwind");
    cross(b, {b.price + 2}, "after the unwind");
    cases++;
  }

  // A replace to p + 1 killed on egress, whose unwind removes the new price and keeps p
  void unwind_replace(BankCase& b, Flip flip) {
    const int kind = UNWIND_REPLACE;
    char what[120];
    std::snprintf(what, sizeof what, "bank %d, replace unwound, %s", b.bank, flip_name(flip));
    report.info("[%8llu] %s", (unsigned long long)env.cycle, what);
    Live o = rest(env, b.unwinds, kBuy, b.price, "buy 10 at p on session 2");
    if (!o.token) return;
    uint32_t handle = token_handle(o.token);
    took_lane0(handle);
    MemCounts before = plant(flip, kind, b, handle);
    kill_on_egress(b, replace_of(o.msg, o.token, b.price + 1, 10), {{b.price + 1, 1}, {b.price, 1}, {b.anchor, 1}});
    settle_flip(flip, handle, before, what);
    expect_entry(env, o, ORDER_LIVE, REQ_NONE, 1, 0, "replace unwound");
    expect_ladder(env, b.symbol, kBuy, {{b.price, 1}, {b.anchor, 1}}, "replace unwound");
    expect_ladder(env, b.symbol, kSell, {}, "replace unwound");
    decide(env, b.crosser.port, order_of(b.crosser, kSell, b.price), RSN_SELF_MATCH,
           "after the unwind: sell at p, still tracked");
    answer(env, DC_CANCELLED, o, b.price, 10);
    expect_entry(env, o, ORDER_FREE, REQ_NONE, 0, 0, "cancelled");
    free_lane0.push_back(handle);
    expect_settled(b, flipped_symbol(b, flip, kind), "after the CANCELLED");
    cross(b, {b.price, b.price + 1}, "after the CANCELLED");
    cases++;
  }
};

void scenario_smp_entry_symbol(Env& env) {
  if (!start(env)) return;

  // Scrub reads off, so that each flip is met only by the operation under test
  env.write(DESK, reg::SCRUB_INTERVAL, 0);
  env.run(8);
  EntrySymbolTest t(env);
  for (int k = 0; k < 4; k++) {
    BankCase& b = t.banks[k];
    b.bank = k;
    b.symbol = slot_symbol(20 + k);
    if ((b.symbol & 3) != k) report.fail(env.cycle, "symbol %d is not in ladder bank %d", b.symbol, k);
    b.price = symbol_price(b.symbol);
    b.anchor = b.price - 40;
    b.records = trader(env, 10, 601 + 4 * k, b.symbol, 4 + k, 0);
    b.unwinds = trader(env, 10, 600 + 4 * k, b.symbol, 8 + k, 2);
    b.crosser = trader(env, 11, 603 + 4 * k, b.symbol, 12, 1);
  }
  set_participants(env, bit(10) | bit(11));
  t.lat = measure_latency(env, 15);
  for (auto& b : t.banks) {
    rest(env, b.records, kBuy, b.anchor, "anchor buy");
    t.expect_settled(b, -1, "anchor");
  }

  const Flip flips[3] = {FLIP_NONE, FLIP_SYMBOL, FLIP_OTHER};
  int missed = 0;
  for (Flip flip : flips) {
    for (auto& b : t.banks) {
      if (env.hung) return;
      t.ack_fill(b, flip);
      bool reached = false;
      for (int attempt = 0; attempt < 3 && !reached; attempt++) reached = t.cancel_cancelled(b, flip);
      if (!reached) missed++;
      t.fill_cancel(b, flip);
      reached = false;
      for (int attempt = 0; attempt < 3 && !reached; attempt++) reached = t.replace_fill(b, flip);
      if (!reached) missed++;
      t.unwind_new(b, flip);
      t.unwind_replace(b, flip);
    }
  }
  if (missed) report.fail(env.cycle, "%d cases never reached the record %d cycles behind its message", missed,
                          kRecordAfterMessage);
  report.info("[%8llu] %d cases in four ladder banks, %d of them with a corrected flip in the entry",
              (unsigned long long)env.cycle, t.cases, t.flipped);
  for (auto& b : t.banks) t.expect_settled(b, -1, "every case done");
  finish(env);
}

}  // namespace

void smp_scenarios(std::vector<ScenarioEntry>& list) {
  list.push_back({"smp-cross", scenario_smp_cross});
  list.push_back({"smp-nonparticipant", scenario_smp_nonparticipant});
  list.push_back({"smp-replace", scenario_smp_replace});
  list.push_back({"smp-finish", scenario_smp_finish});
  list.push_back({"smp-distance", scenario_smp_distance});
  list.push_back({"smp-depth", scenario_smp_depth});
  list.push_back({"smp-participation", scenario_smp_participation});
  list.push_back({"smp-table-full", scenario_smp_table_full});
  list.push_back({"smp-kill", scenario_smp_kill});
  list.push_back({"smp-reset", scenario_smp_reset});
  list.push_back({"smp-same-price-join", scenario_smp_same_price_join});
  list.push_back({"smp-fill-replace", scenario_smp_fill_replace});
  list.push_back({"smp-leave", scenario_smp_leave});
  list.push_back({"smp-entry-symbol", scenario_smp_entry_symbol});
}

}  // namespace pl
