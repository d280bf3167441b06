// Notional check at its edges

#include <algorithm>

#include "pl_tb_scenarios.h"
#include "pl_tb_steps.h"

namespace pl {

namespace {

constexpr uint32_t kAllOnes = 0xFFFFFFFFu;
constexpr uint64_t kNoLimit = ~0ULL;
constexpr int kBuy = 0;
constexpr int kSell = 1;

// Symbol H takes prices 0x10000 to 0xFFFFFFFF and symbol L prices 1 to 0x1FFFD, so every price passes COLLAR on one
// of them. A reference price with a band of 0xFFFF / 65,536 leaves the band from ref - band to ref + band
constexpr int kSymbolHigh = 300;
constexpr int kSymbolLow = 301;
constexpr int kSymbolRestricted = 302;
constexpr int kSymbolUnpriced = 303;
constexpr uint32_t kRefHigh = kAllOnes;
constexpr uint32_t kRefLow = 0xFFFF;
constexpr uint32_t kWideBand = 0xFFFF;

const char* outcome_name(int reason) { return reason == RSN_NONE ? "ack" : reason_name(reason); }

int outcome(const Sent& s) {
  if (!s.responded) return -1;
  return s.rsp.kind == RSP_ACK ? RSN_NONE : s.rsp.reason;
}

uint32_t account_base(int account) { return reg::ACCOUNT_BASE + account * reg::ACCOUNT_STRIDE; }

// One account's four slots: symbol H and L, buy and sell. A buy slot starts at position -2^31 and a sell slot at
// 2^31 - 1, so that one order of any quantity up to 2^32 - 1 fits inside the slot caps and its notional decides
struct Book {
  int account = 0;
  int slot[2][2] = {};
};

int slot_of(const Book& b, uint32_t price, int side) { return b.slot[price < 0x10000 ? 1 : 0][side]; }
int symbol_of(uint32_t price) { return price < 0x10000 ? kSymbolLow : kSymbolHigh; }

void write_book_slot(Env& env, int slot, int account, int symbol, int side) {
  if (side == kBuy) write_slot(env, slot, account, symbol, kAllOnes, 0, INT32_MIN);
  else write_slot(env, slot, account, symbol, 0, kAllOnes, INT32_MAX);
}

Book book(Env& env, int account, int first_slot) {
  Book b;
  b.account = account;

  // Buys of symbol H sit in lane 0 and buys of symbol L in lane 1
  b.slot[0][kBuy] = first_slot;
  b.slot[0][kSell] = first_slot + 1;
  b.slot[1][kBuy] = first_slot + 3;
  b.slot[1][kSell] = first_slot + 2;
  for (int sym = 0; sym < 2; sym++)
    for (int side = 0; side < 2; side++)
      write_book_slot(env, b.slot[sym][side], account, sym ? kSymbolLow : kSymbolHigh, side);

  uint32_t base = account_base(account);
  write64(env, base + 0x00, kNoLimit);
  write64(env, base + 0x08, kNoLimit);
  env.write(DESK, base + 0x18, kAllOnes);
  return b;
}

Msg order_on(const Book& b, int side, uint32_t price, uint32_t qty, int session) {
  Msg m;
  m.type = MSG_NEW;
  m.session = session;
  m.side = side;
  m.account = b.account;
  m.slot = slot_of(b, price, side);
  m.symbol = symbol_of(price);
  m.price = price;
  m.qty = qty;
  return m;
}

void set_max_notional(Env& env, int account, uint64_t limit) {
  write64(env, account_base(account) + 0x10, limit);
}

// The reason ahead of MAX_NOTIONAL for orders that pass the checks ranked before it
int notional_reason(uint32_t price, uint32_t qty, uint64_t limit) {
  return uint64_t(price) * qty > limit ? RSN_MAX_NOTIONAL : RSN_NONE;
}

// Fails unless the outcome is MAX_NOTIONAL exactly when the product is above the limit, or, with exact set, unless
// it is that reason
bool check_notional(Env& env, const Sent& s, uint64_t limit, const char* what, int exact = -1) {
  const Msg& m = s.intent;
  uint64_t product = uint64_t(m.price) * m.qty;
  int got = outcome(s);
  bool above = product > limit;
  bool ok = exact >= 0 ? got == exact : got >= 0 && (above ? got == RSN_MAX_NOTIONAL : got != RSN_MAX_NOTIONAL);
  char expected[64];
  if (exact >= 0) std::snprintf(expected, sizeof expected, "%s", outcome_name(exact));
  else std::snprintf(expected, sizeof expected, "%s", above ? "MAX_NOTIONAL" : "no MAX_NOTIONAL");
  if (!ok)
    report.fail(env.cycle, "%s: account %d %s price 0x%08x qty 0x%08x, product 0x%016llx, limit 0x%016llx: got %s, "
                "expected %s (Static checks)", what, m.account, m.side ? "sell" : "buy", m.price, m.qty,
                (unsigned long long)product, (unsigned long long)limit, got < 0 ? "no response" : outcome_name(got),
                expected);
  else
    report.info("[%8llu] %-44s 0x%08x x 0x%08x = 0x%016llx %s 0x%016llx: %s", (unsigned long long)env.cycle, what,
                m.price, m.qty, (unsigned long long)product, above ? "> " : "<=", (unsigned long long)limit,
                outcome_name(got));
  return ok;
}

void exchange_reject(Env& env, const Sent& s) {
  if (outcome(s) != RSN_NONE) return;
  DcRecord r;
  r.type = DC_EXCH_REJECT;
  r.session = s.intent.session;
  r.side = s.intent.side;
  r.symbol = s.intent.symbol;
  r.token = s.rsp.token;
  r.price = s.intent.price;
  r.qty = s.intent.qty;
  env.send_dropcopy(r);
}

// Reads both open notionals of an account, checks them against the model and against the sums given
void expect_open(Env& env, int account, uint64_t buy, uint64_t sell, const char* what) {
  env.wait_quiet(4000);
  env.model->settle(env.cycle);
  uint32_t base = account_base(account);
  uint64_t got_buy = env.read(DESK, base + 0x28);
  got_buy |= uint64_t(env.read(DESK, base + 0x2C)) << 32;
  uint64_t got_sell = env.read(DESK, base + 0x30);
  got_sell |= uint64_t(env.read(DESK, base + 0x34)) << 32;
  env.model->check_account_notional(account, got_buy, got_sell, env.cycle);
  if (got_buy != buy || got_sell != sell)
    report.fail(env.cycle, "%s: account %d open notional reads buy 0x%016llx sell 0x%016llx, the admitted orders "
                "hold buy 0x%016llx sell 0x%016llx (Exposure arithmetic)", what, account,
                (unsigned long long)got_buy, (unsigned long long)got_sell, (unsigned long long)buy,
                (unsigned long long)sell);
  else
    report.info("[%8llu] %s: account %d open notional buy 0x%016llx sell 0x%016llx", (unsigned long long)env.cycle,
                what, account, (unsigned long long)got_buy, (unsigned long long)got_sell);
}

void readback_book(Env& env, const Book& b) {
  env.model->settle(env.cycle);
  for (int sym = 0; sym < 2; sym++)
    for (int side = 0; side < 2; side++) {
      uint32_t data[8];
      int slot = b.slot[sym][side];
      bool ok = env.table_read(DESK, TABLE_SLOT, slot, data);
      env.model->check_table_read(TABLE_SLOT, slot, data, !ok, env.cycle, nullptr, env.last_table_decision);
    }
}

// Operand pairs and the boundaries they press on
struct Operands {
  uint32_t price;
  uint32_t qty;
  const char* what;
};

const Operands kCases[] = {
    {0x000000FF, 0x000000FF, "all-ones bytes, product inside 16 bits"},
    {0x00000100, 0x000000FF, "power of two at bit 8 times an all-ones byte"},
    {0x0000FFFF, 0x0000FFFF, "all-ones halves, largest 16 x 16 product"},
    {0x0000FFFF, 0x00010001, "product 2^32 - 1, the limit one above it is 2^32"},
    {0x00010000, 0x00010000, "product 2^32, the limit one below it has a zero high word"},
    {0x00FFFFFF, 0x00000101, "24-bit all ones times two bytes, carry into bit 32"},
    {0x01000000, 0x000000FF, "power of two at bit 24, product in the top byte"},
    {0x80000000, 0x00000002, "top price bit times two, product 2^32"},
    {0x7FFFFFFF, 0x00000002, "one less than the top bit, product 2^32 - 2"},
    {kAllOnes, 0x00000001, "largest price, unit quantity"},
    {0x00000001, kAllOnes, "unit price, largest quantity"},
    {0x00010000, kAllOnes, "power of two at bit 16 times all ones"},
    {0x0001FFFF, 0x0001FFFF, "17-bit all ones, carry out of the low half"},
    {0x00FFFFFF, 0x00FFFFFF, "24-bit all ones, carries through every byte"},
    {kAllOnes, 0x00010001, "all-ones price times two 16-bit ones"},
    {0x01010101, kAllOnes, "carries rippling through every product byte"},
    {0xFF00FF00, 0x00FF00FF, "alternating all-ones bytes"},
    {0x80000000, 0x80000000, "top bits, product 2^62"},
    {0xFFFF0000, 0xFFFF0000, "all-ones high halves, zero low halves"},
    {kAllOnes, 0xFFFFFFFE, "largest price, quantity 2^32 - 2"},
    {kAllOnes, kAllOnes, "largest price and quantity, product 2^64 - 2^33 + 1"},
};

// Each round writes the limits of three accounts around one product and sends, in one burst from up to nine ports,
// the pair on each account, the swapped pair and pairs one step off. Their decisions follow each other closely in
// both lanes, so a multiply that mixed the pieces of neighbouring operations would show.
struct RoundOrder {
  int account_index;
  int side;
  uint32_t price;
  uint32_t qty;
};

// Returns how many of the round's decisions came in the cycle after another of the round in the same lane
int notional_round(Env& env, const Book books[3], const Operands& c) {
  uint64_t product = uint64_t(c.price) * c.qty;
  uint64_t limits[3] = {product, product - 1, product + 1};
  for (int k = 0; k < 3; k++) set_max_notional(env, books[k].account, limits[k]);
  env.run(8);
  report.info("[%8llu] round 0x%08x x 0x%08x = 0x%016llx: %s", (unsigned long long)env.cycle, c.price, c.qty,
              (unsigned long long)product, c.what);

  // Account 0 holds the limit at the product, account 1 one below it and account 2 one above
  std::vector<RoundOrder> plan = {
      {0, kBuy, c.price, c.qty}, {1, kBuy, c.price, c.qty}, {2, kBuy, c.price, c.qty},
      {0, kSell, c.qty, c.price}, {1, kSell, c.qty, c.price}, {2, kSell, c.qty, c.price},
  };
  if (c.qty < kAllOnes) plan.push_back({0, kBuy, c.price, c.qty + 1});
  if (c.price < kAllOnes) plan.push_back({0, kSell, c.price + 1, c.qty});
  if (c.qty > 1) plan.push_back({2, kBuy, c.price, c.qty - 1});

  std::vector<int> ids;
  for (size_t i = 0; i < plan.size(); i++) {
    const RoundOrder& o = plan[i];
    int port = int(i);
    ids.push_back(env.send(port, order_on(books[o.account_index], o.side, o.price, o.qty, port % kSessions)));
  }
  env.wait_quiet(8000);

  // The admitted orders hold their notional on their account and side
  uint64_t open[3][2] = {};
  for (size_t i = 0; i < plan.size(); i++) {
    const Sent& s = env.model->sent[ids[i]];
    const RoundOrder& o = plan[i];
    char what[64];
    std::snprintf(what, sizeof what, "account %d limit %s, %s", books[o.account_index].account,
                  o.account_index == 0 ? "at the product" : o.account_index == 1 ? "one below" : "one above",
                  o.side == kBuy ? "buy" : "sell");
    check_notional(env, s, limits[o.account_index], what);
    if (outcome(s) == RSN_NONE) open[o.account_index][o.side] += uint64_t(o.price) * o.qty;
  }
  for (int k = 0; k < 3; k++) expect_open(env, books[k].account, open[k][kBuy], open[k][kSell], "orders admitted");
  readback_book(env, books[0]);

  // Count the decisions that directly followed another in their lane
  std::vector<uint64_t> decided[kLanes];
  for (int id : ids) {
    const Sent& s = env.model->sent[id];
    if (s.responded) decided[lane_of(s.intent.slot)].push_back(s.decision_cycle);
  }
  int adjacent = 0;
  for (auto& cycles : decided) {
    std::sort(cycles.begin(), cycles.end());
    for (size_t i = 1; i < cycles.size(); i++) adjacent += cycles[i] == cycles[i - 1] + 1;
  }
  report.info("[%8llu] %d decisions of the round directly behind another in their lane", (unsigned long long)env.cycle,
              adjacent);

  for (int id : ids) exchange_reject(env, env.model->sent[id]);
  env.wait_quiet(8000);
  for (int k = 0; k < 3; k++) expect_open(env, books[k].account, 0, 0, "orders rejected by the exchange");
  return adjacent;
}

// Sends one order and checks it
const Sent& single(Env& env, int port, const Msg& m, uint64_t limit, const char* what, int exact = -1) {
  const Sent& s = transact(env, port, m);
  env.wait_quiet(4000);
  check_notional(env, s, limit, what, exact);
  return s;
}

// A resting order replaced to the operands given, with the limit one below, at and one above the new product
void replace_round(Env& env, const Book& b, int port, uint32_t price, uint32_t qty, const char* what) {
  int session = port % kSessions;
  Msg base = order_on(b, kBuy, price < 0x10000 ? 1 : 0x10000, 1, session);
  set_max_notional(env, b.account, kNoLimit);
  const Sent& placed = single(env, port, base, kNoLimit, "resting order for the replaces", RSN_NONE);
  if (outcome(placed) != RSN_NONE) return;
  uint64_t token = placed.rsp.token;
  DcRecord ack;
  ack.type = DC_ACK;
  ack.session = session;
  ack.side = kBuy;
  ack.symbol = base.symbol;
  ack.token = token;
  ack.price = base.price;
  ack.qty = base.qty;
  env.send_dropcopy(ack);
  env.wait_quiet(4000);

  uint64_t product = uint64_t(price) * qty;
  report.info("[%8llu] replace to 0x%08x x 0x%08x = 0x%016llx: %s", (unsigned long long)env.cycle, price, qty,
              (unsigned long long)product, what);
  uint64_t limits[3] = {product - 1, product, product + 1};
  const char* names[3] = {"replace, limit one below", "replace, limit at the product", "replace, limit one above"};
  for (int k = 0; k < 3; k++) {
    set_max_notional(env, b.account, limits[k]);
    env.run(8);
    const Sent& s = single(env, port, replace_of(base, token, price, qty), limits[k], names[k],
                           k == 0 ? RSN_MAX_NOTIONAL : RSN_NONE);
    if (outcome(s) != RSN_NONE) continue;

    // The replace holds the larger price and quantity until the exchange refuses it
    expect_open(env, b.account, product, 0, "replace pending");
    DcRecord refuse = ack;
    refuse.type = DC_REPLACE_REJECT;
    refuse.price = price;
    refuse.qty = qty;
    env.send_dropcopy(refuse);
    env.wait_quiet(4000);
    expect_open(env, b.account, uint64_t(base.price) * base.qty, 0, "replace refused");
  }
  DcRecord cancelled = ack;
  cancelled.type = DC_CANCELLED;
  env.send_dropcopy(cancelled);
  env.wait_quiet(4000);
  expect_open(env, b.account, 0, 0, "resting order cancelled");
}

// Reasons ranked around MAX_NOTIONAL, each tried with a product one step above a limit of 2^32 - 1 and then at it
void reason_order(Env& env, const Book& b, const Setup& s) {
  const uint64_t limit = 0xFFFFFFFFULL;
  const int port = 12;
  const int session = port % kSessions;
  set_max_notional(env, b.account, limit);
  env.run(8);
  Msg above = order_on(b, kBuy, 0x10000, 0x10000, session);
  Msg at = order_on(b, kBuy, 0x10001, 0xFFFF, session);
  report.info("[%8llu] reason order: limit 0x%08llx, above 0x10000 x 0x10000, at 0x10001 x 0xFFFF",
              (unsigned long long)env.cycle, (unsigned long long)limit);

  // Limits of 0 and of all ones
  set_max_notional(env, b.account, 0);
  env.run(8);
  single(env, port, order_on(b, kBuy, 1, 1, session), 0, "limit 0, product 1", RSN_MAX_NOTIONAL);
  set_max_notional(env, b.account, kNoLimit);
  env.run(8);
  const Sent& largest = single(env, port, order_on(b, kBuy, kAllOnes, kAllOnes, session), kNoLimit,
                               "limit all ones, largest product", RSN_NONE);
  expect_open(env, b.account, uint64_t(kAllOnes) * kAllOnes, 0, "largest product admitted");
  exchange_reject(env, largest);
  env.wait_quiet(4000);
  set_max_notional(env, b.account, limit);
  env.run(8);

  // Reasons ranked ahead of MAX_NOTIONAL
  Msg owner = above;
  owner.symbol = kSymbolLow;
  single(env, port, owner, limit, "SLOT_OWNER ahead", RSN_SLOT_OWNER);
  Msg restricted = above;
  restricted.slot = b.slot[0][kBuy] + 4;
  restricted.symbol = kSymbolRestricted;
  write_book_slot(env, restricted.slot, b.account, kSymbolRestricted, kBuy);
  write_symbol(env, kSymbolRestricted, kWideBand, true);
  single(env, port, restricted, limit, "RESTRICTED ahead", RSN_RESTRICTED);
  write_symbol(env, kSymbolRestricted, kWideBand, false);
  single(env, port, restricted, limit, "restricted flag cleared", RSN_MAX_NOTIONAL);
  Msg unpriced = above;
  unpriced.slot = b.slot[0][kBuy] + 6;
  unpriced.symbol = kSymbolUnpriced;
  write_book_slot(env, unpriced.slot, b.account, kSymbolUnpriced, kBuy);
  write_symbol(env, kSymbolUnpriced, kWideBand, false);
  single(env, port, unpriced, limit, "NO_PRICE ahead", RSN_NO_PRICE);
  Msg collar = order_on(b, kBuy, 0x10000, 0x10002, session);
  collar.price = 0xFFFF;
  single(env, port, collar, limit, "COLLAR ahead (0xFFFF on symbol H)", RSN_COLLAR);
  env.write(DESK, account_base(b.account) + 0x18, 0xFFFF);
  env.run(8);
  single(env, port, above, limit, "MAX_QTY ahead", RSN_MAX_QTY);
  Msg quantity_edge = order_on(b, kBuy, 0x10001, 0xFFFF, session);
  single(env, port, order_on(b, kBuy, 0x10002, 0xFFFF, session), limit, "quantity at MAX_QTY, product above",
         RSN_MAX_NOTIONAL);
  const Sent& edge = single(env, port, quantity_edge, limit, "quantity at MAX_QTY, product at the limit", RSN_NONE);
  exchange_reject(env, edge);
  env.wait_quiet(4000);
  env.write(DESK, account_base(b.account) + 0x18, kAllOnes);
  env.write(DESK, reg::TRIP, uint32_t(scope_of_account(b.account)));
  env.run(12);
  single(env, port, above, limit, "KILLED ahead (account tripped)", RSN_KILLED);
  two_key_reset(env, scope_of_account(b.account));
  arm(env, scope_of_account(b.account));

  // Reasons ranked behind it
  write_slot(env, at.slot, b.account, kSymbolHigh, 0x8000, 0, 0);
  single(env, port, above, limit, "MAX_NOTIONAL ahead of SLOT_LIMIT", RSN_MAX_NOTIONAL);
  single(env, port, at, limit, "SLOT_LIMIT behind", RSN_SLOT_LIMIT);
  write_book_slot(env, at.slot, b.account, kSymbolHigh, kBuy);
  write64(env, account_base(b.account) + 0x00, limit - 1);
  single(env, port, above, limit, "MAX_NOTIONAL ahead of ACCOUNT_LIMIT", RSN_MAX_NOTIONAL);
  single(env, port, at, limit, "ACCOUNT_LIMIT behind", RSN_ACCOUNT_LIMIT);
  write64(env, account_base(b.account) + 0x00, kNoLimit);
  uint32_t port_base = reg::PORT_BASE + port * reg::PORT_STRIDE;
  env.write(DESK, port_base + 0x04, 0);
  env.write(DESK, port_base + 0x08, 0);
  env.run(8);
  single(env, port, above, limit, "MAX_NOTIONAL ahead of PORT_RATE", RSN_MAX_NOTIONAL);
  single(env, port, at, limit, "PORT_RATE behind", RSN_PORT_RATE);
  env.write(DESK, port_base + 0x04, s.port_rate);
  env.write(DESK, port_base + 0x08, s.port_depth);
  env.write(DESK, port_base + 0x14, 0);
  env.run(200);
  single(env, port, above, limit, "MAX_NOTIONAL ahead of QUOTA", RSN_MAX_NOTIONAL);
  single(env, port, at, limit, "QUOTA behind", RSN_QUOTA);
  env.write(DESK, port_base + 0x14, s.quota);
  env.run(8);

  // Replaces: across lanes, with an unknown token, from another port and with a request pending
  Msg sell = order_on(b, kSell, 0x10000, 1, session);
  const Sent& resting = single(env, port, sell, limit, "resting sell in lane 1", RSN_NONE);
  uint64_t token = resting.rsp.token;
  Msg across = replace_of(above, token, above.price, above.qty);
  single(env, port, across, limit, "replace across lanes, product above", RSN_MAX_NOTIONAL);
  across = replace_of(at, token, at.price, at.qty);
  single(env, port, across, limit, "replace across lanes, product at the limit", RSN_ORDER_MISMATCH);
  Msg pending_above = replace_of(sell, token, 0x10000, 0x10000);
  Msg pending_at = replace_of(sell, token, 0x10001, 0xFFFF);
  single(env, port, pending_above, limit, "replace, new order pending, product above", RSN_MAX_NOTIONAL);
  single(env, port, pending_at, limit, "replace, new order pending, product at", RSN_ORDER_STATE);
  single(env, port + 1, pending_above, limit, "replace from another port, product above", RSN_MAX_NOTIONAL);
  single(env, port + 1, pending_at, limit, "replace from another port, product at", RSN_NOT_OWNER);
  uint64_t unknown = make_token(env.epoch_value(), 0, 1001);
  single(env, port, replace_of(sell, unknown, 0x10000, 0x10000), limit, "replace of an unknown token, above",
         RSN_MAX_NOTIONAL);
  single(env, port, replace_of(sell, unknown, 0x10001, 0xFFFF), limit, "replace of an unknown token, at",
         RSN_UNKNOWN_ORDER);
  exchange_reject(env, resting);
  env.wait_quiet(4000);
  expect_open(env, b.account, 0, 0, "reason order done");
}

void scenario_notional_edges(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);

  // Two wide-band symbols that together take every price, and two for the reasons ranked ahead
  write_symbol(env, kSymbolHigh, kWideBand, false);
  write_symbol(env, kSymbolLow, kWideBand, false);
  env.send_price(kSymbolHigh, kRefHigh);
  env.send_price(kSymbolLow, kRefLow);
  env.send_price(kSymbolRestricted, kRefHigh);
  env.run_until([&] { return env.exchange.refprice.depth() == 0; }, 4000, "price feed");
  env.run(32);

  Book books[3] = {book(env, 4, 400), book(env, 5, 410), book(env, 6, 420)};
  Book replacer = book(env, 7, 430);
  Book ranked = book(env, 8, 440);
  report.info("[%8llu] accounts 4, 5 and 6 for the rounds, 7 for replaces, 8 for the reason order",
              (unsigned long long)env.cycle);

  // The rounds are worth little unless some decisions follow each other in one lane
  int adjacent = 0;
  for (const Operands& c : kCases) {
    if (env.hung) return;
    adjacent += notional_round(env, books, c);
  }
  if (!adjacent) report.fail(env.cycle, "no decision of any round came directly behind another in its lane");

  replace_round(env, replacer, 13, kAllOnes, kAllOnes, "largest price and quantity");
  replace_round(env, replacer, 13, 0x00010000, 0x00010000, "product 2^32");
  replace_round(env, replacer, 13, 0xFFFF0000, 0xFFFF0000, "all-ones high halves");
  replace_round(env, replacer, 13, 0x0000FFFF, 0x0000FFFF, "all-ones low halves, symbol L");
  replace_round(env, replacer, 13, 0x000000FF, 0x01010101, "all-ones byte times ones in every byte, symbol L");

  reason_order(env, ranked, s);

  env.wait_quiet(20000);
  for (const Book& b : books) readback_book(env, b);
  readback_book(env, replacer);
  readback_book(env, ranked);
  readback_slots(env, 64);
  check_ring(env);
  check_stats(env);
}

}  // namespace

void notional_scenarios(std::vector<ScenarioEntry>& list) {
  list.push_back({"notional-edges", scenario_notional_edges});
}

}  // namespace pl
