// Directed top-level tests

#include <algorithm>
#include <cmath>
#include <set>

#include "pl_tb_scenarios.h"
#include "pl_tb_steps.h"

namespace pl {

namespace {

// Sends a raw message, taking the next sequence number when asked to
const Sent& raw(Env& env, int port, Msg m, const std::function<void(std::vector<uint64_t>&)>& mutate, bool sequenced,
                int reason, const char* what) {
  if (sequenced) m.seq = env.strategies[port].next_seq++;
  std::vector<uint64_t> beats = pack_msg(m);
  mutate(beats);
  int id = env.send_raw(port, beats, m);
  env.run_until([&] { return env.model->sent[id].responded; }, 4000, what);
  expect_reason(env, env.model->sent[id], reason, what);
  return env.model->sent[id];
}

const Sent& expect(Env& env, int port, const Msg& m, int reason, const char* what) {
  const Sent& s = transact(env, port, m);
  expect_reason(env, s, reason, what);
  return s;
}

void dc(Env& env, int type, const Msg& order, uint64_t token, uint32_t price, uint32_t qty, uint32_t cum = 0,
        int solicited = 0) {
  DcRecord r;
  r.type = type;
  r.session = order.session;
  r.side = order.side;
  r.symbol = order.symbol;
  r.token = token;
  r.price = price;
  r.qty = qty;
  r.cum = cum;
  r.solicited = solicited;
  env.send_dropcopy(r);
  env.wait_quiet(4000);
}

uint64_t place(Env& env, int port, const Msg& m, const char* what) {
  const Sent& s = expect(env, port, m, RSN_NONE, what);
  env.wait_quiet(4000);
  return s.rsp.token;
}

void readback(Env& env, uint64_t token, int slot) {
  env.wait_quiet(4000);
  readback_orders(env, {token});
  uint32_t data[8];
  bool ok = env.table_read(DESK, TABLE_SLOT, slot, data);
  env.model->check_table_read(TABLE_SLOT, slot, data, !ok, env.cycle);
}

void finish_with_ring(Env& env) {
  env.wait_quiet(20000);
  readback_slots(env, 64);
  check_ring(env);
  check_stats(env);
  env.model->check_inhibit(env.init_done_cycle, env.cycle);
}

// Every framer and lane reject reason

void scenario_reasons(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  auto none = [](std::vector<uint64_t>&) {};
  int port = 15;
  Msg base = new_order(15, 0, 5);

  report.info("framer reasons on port %d", port);
  raw(env, port, base, [](std::vector<uint64_t>& b) { b[0] = (b[0] & ~0xFULL) | 0x9; }, false, RSN_BAD_TYPE,
      "BAD_TYPE (type 9)");
  raw(env, port, base, [](std::vector<uint64_t>& b) { b.pop_back(); }, false, RSN_BAD_LENGTH, "BAD_LENGTH (short)");
  raw(env, port, base, [](std::vector<uint64_t>& b) { b.push_back(0); }, false, RSN_BAD_LENGTH, "BAD_LENGTH (long)");
  Msg hb;
  hb.type = MSG_HEARTBEAT;
  raw(env, port, hb, [](std::vector<uint64_t>& b) { b.push_back(0); }, false, RSN_BAD_LENGTH,
      "BAD_LENGTH (two-beat heartbeat)");
  raw(env, port, hb, [](std::vector<uint64_t>& b) { b[0] |= 1ULL << 40; }, false, RSN_BAD_RESERVED,
      "BAD_RESERVED (heartbeat)");
  expect(env, port, base, RSN_NONE, "in-order new order");
  Msg dup = base;
  dup.seq = env.strategies[port].next_seq - 1;
  raw(env, port, dup, none, false, RSN_SEQ_DUPLICATE, "SEQ_DUPLICATE");
  Msg gap = base;
  gap.seq = env.strategies[port].next_seq + 5;
  env.strategies[port].next_seq = gap.seq + 1;
  raw(env, port, gap, none, false, RSN_SEQ_GAP, "SEQ_GAP");
  expect(env, port, base, RSN_NONE, "in order after the gap");
  raw(env, port, base, [](std::vector<uint64_t>& b) { b[0] |= 1ULL << 60; }, true, RSN_BAD_RESERVED,
      "BAD_RESERVED (header)");
  raw(env, port, base, [](std::vector<uint64_t>& b) { b[3] = 1; }, true, RSN_BAD_RESERVED,
      "BAD_RESERVED (new order token beat)");
  Msg bad_cancel = cancel_of(0x123, 0);
  raw(env, port, bad_cancel, [](std::vector<uint64_t>& b) { b[1] |= 1ULL << 50; }, true, RSN_BAD_RESERVED,
      "BAD_RESERVED (cancel token beat)");
  raw(env, port, base, [](std::vector<uint64_t>& b) { b[0] |= 5ULL << 8; }, true, RSN_BAD_SESSION, "BAD_SESSION");
  raw(env, port, base, [](std::vector<uint64_t>& b) { b[0] = (b[0] & ~(0xFFULL << 16)) | (40ULL << 16); }, true,
      RSN_BAD_ACCOUNT, "BAD_ACCOUNT");
  raw(env, port, base, [](std::vector<uint64_t>& b) { b[1] = (b[1] & ~(0xFFFFULL << 32)) | (9000ULL << 32); }, true,
      RSN_BAD_SLOT, "BAD_SLOT");
  raw(env, port, base, [](std::vector<uint64_t>& b) { b[1] = (b[1] & ~(0xFFFFULL << 48)) | (5000ULL << 48); }, true,
      RSN_BAD_SYMBOL, "BAD_SYMBOL");
  raw(env, port, base, [](std::vector<uint64_t>& b) { b[2] &= 0xFFFFFFFFULL; }, true, RSN_ZERO_QTY, "ZERO_QTY");

  report.info("lane reasons");
  // KILLED, then cancel-only
  env.write(DESK, reg::TRIP, 9);
  env.run(12);
  expect(env, 9, new_order(9, 0, 5), RSN_KILLED, "KILLED (port tripped)");
  expect(env, 9, cancel_of(0x123, 0), RSN_KILLED, "KILLED (cancel, port tripped)");
  two_key_reset(env, 9);
  expect(env, 9, new_order(9, 0, 5), RSN_KILLED, "KILLED (new order, port cancel-only)");
  expect(env, 9, cancel_of(0x123, 0), RSN_UNKNOWN_ORDER, "cancel passes a cancel-only port");
  arm(env, 9);
  expect(env, 9, new_order(9, 0, 5), RSN_NONE, "new order after ARM");

  // A cancel takes its account scope from the order, not from its own header
  Msg o17 = new_order(17, 0, 5);
  uint64_t t17 = place(env, 1, o17, "order of account 17");
  env.write(DESK, reg::TRIP, scope_of_account(0));
  env.run(12);
  expect(env, 1, cancel_of(t17, 0), RSN_NONE, "cancel of account 17 while account 0 is tripped");
  env.write(DESK, reg::TRIP, scope_of_account(17));
  env.run(12);
  expect(env, 1, cancel_of(t17, 0), RSN_KILLED, "second cancel once account 17 is tripped");
  for (int a : {0, 17}) {
    two_key_reset(env, scope_of_account(a));
    arm(env, scope_of_account(a));
  }

  // SESSION_MODE
  env.write(DESK, reg::SESSION_MODE + 12, MODE_INHIBITED);
  env.run(4);
  expect(env, 3, new_order(3, 0, 5, 3), RSN_SESSION_MODE, "SESSION_MODE (inhibited)");
  expect(env, 3, cancel_of(0x123, 3), RSN_SESSION_MODE, "SESSION_MODE (cancel, inhibited)");
  env.write(DESK, reg::SESSION_MODE + 12, MODE_CANCEL_ONLY);
  env.run(4);
  expect(env, 3, new_order(3, 0, 5, 3), RSN_SESSION_MODE, "SESSION_MODE (cancel-only)");
  expect(env, 3, cancel_of(0x123, 3), RSN_UNKNOWN_ORDER, "cancel passes a cancel-only session");
  env.write(DESK, reg::SESSION_MODE + 12, MODE_LIVE);
  env.run(4);

  // Static checks
  Msg owner = new_order(1, 0, 5);
  owner.account = 5;
  expect(env, 1, owner, RSN_SLOT_OWNER, "SLOT_OWNER (account)");
  owner = new_order(1, 0, 5);
  owner.symbol = slot_symbol(2);
  owner.price = symbol_price(owner.symbol);
  expect(env, 1, owner, RSN_SLOT_OWNER, "SLOT_OWNER (symbol)");
  write_symbol(env, slot_symbol(4), s.band, true);
  expect(env, 4, new_order(4, 0, 5), RSN_RESTRICTED, "RESTRICTED");
  write_symbol(env, slot_symbol(4), s.band, false);
  expect(env, 4, new_order(4, 0, 5), RSN_NONE, "symbol no longer restricted");
  write_slot(env, 64, 0, 200, 1000, 1000, 0);
  Msg unpriced = new_order(64, 0, 5);
  unpriced.account = 0;
  unpriced.symbol = 200;
  unpriced.price = 5000;
  expect(env, 0, unpriced, RSN_NO_PRICE, "NO_PRICE");
  uint32_t ref = symbol_price(slot_symbol(6));
  uint32_t band = uint32_t((uint64_t(ref) * s.band) >> 16);
  int off = int(band);
  expect(env, 6, new_order(6, 0, 5, 0, off + 1), RSN_COLLAR, "COLLAR (above the band)");
  expect(env, 6, new_order(6, 0, 5, 0, off), RSN_NONE, "price at the top of the band");
  expect(env, 6, new_order(6, 1, 5, 0, -off - 1), RSN_COLLAR, "COLLAR (below the band)");
  expect(env, 6, new_order(6, 1, 5, 0, -off), RSN_NONE, "price at the bottom of the band");
  expect(env, 6, new_order(6, 0, s.max_qty + 1), RSN_MAX_QTY, "MAX_QTY");
  uint32_t acct = slot_account(8);
  uint32_t price8 = symbol_price(slot_symbol(8));
  write64(env, reg::ACCOUNT_BASE + acct * reg::ACCOUNT_STRIDE + 0x10, uint64_t(price8) * 4);
  expect(env, 8, new_order(8, 0, 5), RSN_MAX_NOTIONAL, "MAX_NOTIONAL");
  expect(env, 8, new_order(8, 0, 4), RSN_NONE, "notional at the maximum");
  write64(env, reg::ACCOUNT_BASE + acct * reg::ACCOUNT_STRIDE + 0x10, s.max_notional);

  // Order checks
  Msg o7 = new_order(7, 0, 20);
  uint64_t t7 = place(env, 7, o7, "order for the order checks");
  expect(env, 7, cancel_of(0x123, 0), RSN_UNKNOWN_ORDER, "UNKNOWN_ORDER");
  expect(env, 8, cancel_of(t7, 0), RSN_NOT_OWNER, "NOT_OWNER");
  expect(env, 7, cancel_of(t7, 2), RSN_ORDER_MISMATCH, "ORDER_MISMATCH (cancel session)");
  Msg flip = replace_of(o7, t7, o7.price, 25);
  flip.side = 1;
  expect(env, 7, flip, RSN_ORDER_MISMATCH, "ORDER_MISMATCH (replace side)");
  expect(env, 7, replace_of(o7, t7, o7.price, 25), RSN_ORDER_STATE, "ORDER_STATE (replace, new order pending)");
  dc(env, DC_ACK, o7, t7, o7.price, o7.qty);
  expect(env, 7, cancel_of(t7, 0), RSN_NONE, "cancel");
  expect(env, 7, cancel_of(t7, 0), RSN_ORDER_STATE, "ORDER_STATE (second cancel)");
  expect(env, 7, replace_of(o7, t7, o7.price, 25), RSN_ORDER_STATE, "ORDER_STATE (replace, cancel pending)");
  dc(env, DC_CANCELLED, o7, t7, o7.price, o7.qty, 0, 1);
  Msg o10 = new_order(10, 0, 50);
  uint64_t t10 = place(env, 10, o10, "order for BELOW_FILLED");
  dc(env, DC_ACK, o10, t10, o10.price, o10.qty);
  dc(env, DC_FILL, o10, t10, o10.price, 30, 30);
  expect(env, 10, replace_of(o10, t10, o10.price, 30), RSN_BELOW_FILLED, "BELOW_FILLED (equal)");
  expect(env, 10, replace_of(o10, t10, o10.price, 31), RSN_NONE, "replace just above the filled quantity");

  // Exposure
  write_slot(env, 11, slot_account(11), slot_symbol(11), 100, 100, 0);
  expect(env, 11, new_order(11, 0, 60), RSN_NONE, "buy 60 of a 100 long limit");
  expect(env, 11, new_order(11, 0, 41), RSN_SLOT_LIMIT, "SLOT_LIMIT (buy 41 more)");
  expect(env, 11, new_order(11, 0, 40), RSN_NONE, "buy up to the long limit");
  expect(env, 11, new_order(11, 1, 100), RSN_NONE, "sell up to the short limit");
  expect(env, 11, new_order(11, 1, 1), RSN_SLOT_LIMIT, "SLOT_LIMIT (sell)");
  uint32_t a12 = slot_account(12);
  uint32_t p12 = symbol_price(slot_symbol(12));
  write64(env, reg::ACCOUNT_BASE + a12 * reg::ACCOUNT_STRIDE + 0x00, uint64_t(p12) * 25);
  expect(env, 12, new_order(12, 0, 20), RSN_NONE, "buy 20 of a 25-lot notional limit");
  expect(env, 12, new_order(12, 0, 6), RSN_ACCOUNT_LIMIT, "ACCOUNT_LIMIT");
  expect(env, 12, new_order(12, 0, 5), RSN_NONE, "buy up to the notional limit");
  write64(env, reg::ACCOUNT_BASE + a12 * reg::ACCOUNT_STRIDE + 0x00, s.buy_limit);

  // Rate buckets and quota
  env.write(DESK, reg::PORT_BASE + 13 * reg::PORT_STRIDE + 0x04, 0);
  env.write(DESK, reg::PORT_BASE + 13 * reg::PORT_STRIDE + 0x08, 0);
  env.run(4);
  expect(env, 13, new_order(13, 0, 5), RSN_PORT_RATE, "PORT_RATE (rate 0)");
  env.write(DESK, reg::ACCOUNT_BASE + 14 * reg::ACCOUNT_STRIDE + 0x1C, 0);
  env.write(DESK, reg::ACCOUNT_BASE + 14 * reg::ACCOUNT_STRIDE + 0x20, 0);
  env.run(4);
  expect(env, 14, new_order(14, 0, 5), RSN_ACCOUNT_RATE, "ACCOUNT_RATE (rate 0)");
  env.write(DESK, reg::PORT_BASE + 5 * reg::PORT_STRIDE + 0x14, 1);
  env.run(4);
  expect(env, 5, new_order(5, 0, 5), RSN_NONE, "first order of a one-handle quota");
  expect(env, 5, new_order(5, 0, 5), RSN_QUOTA, "QUOTA");
  finish_with_ring(env);
}

// Order lifecycles and crossings

void scenario_lifecycle(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  int port = 2;
  int slot = 2;

  report.info("ack, partial fill, full fill");
  Msg a = new_order(slot, 0, 100);
  uint64_t ta = place(env, port, a, "order A");
  dc(env, DC_ACK, a, ta, a.price, a.qty);
  dc(env, DC_FILL, a, ta, a.price, 30, 30);
  readback(env, ta, slot);
  dc(env, DC_FILL, a, ta, a.price, 70, 100);
  readback(env, ta, slot);
  expect(env, port, cancel_of(ta, 0), RSN_UNKNOWN_ORDER, "cancel of a filled order (stale token)");

  report.info("cancel");
  Msg b = new_order(slot, 1, 40);
  uint64_t tb = place(env, port, b, "order B");
  dc(env, DC_ACK, b, tb, b.price, b.qty);
  expect(env, port, cancel_of(tb, 0), RSN_NONE, "cancel B");
  readback(env, tb, slot);
  dc(env, DC_CANCELLED, b, tb, b.price, b.qty, 0, 1);
  readback(env, tb, slot);

  report.info("replace, then a refused replace");
  Msg c = new_order(slot, 0, 100);
  uint64_t tc = place(env, port, c, "order C");
  dc(env, DC_ACK, c, tc, c.price, c.qty);
  expect(env, port, replace_of(c, tc, c.price + 1, 150), RSN_NONE, "replace C up");
  readback(env, tc, slot);
  dc(env, DC_REPLACED, c, tc, c.price + 1, 150);
  readback(env, tc, slot);
  Msg c2 = c;
  c2.price = c.price + 1;
  expect(env, port, replace_of(c2, tc, c.price - 1, 120), RSN_NONE, "replace C down");
  dc(env, DC_REPLACE_REJECT, c2, tc, c.price - 1, 120);
  readback(env, tc, slot);

  report.info("exchange reject and unsolicited cancel");
  Msg d = new_order(slot, 0, 10);
  uint64_t td = place(env, port, d, "order D");
  dc(env, DC_EXCH_REJECT, d, td, d.price, d.qty);
  readback(env, td, slot);
  Msg e = new_order(slot, 1, 10);
  uint64_t te = place(env, port, e, "order E");
  dc(env, DC_ACK, e, te, e.price, e.qty);
  dc(env, DC_CANCELLED, e, te, e.price, e.qty, 0, 0);
  readback(env, te, slot);

  report.info("cancel crossing a full fill");
  Msg f = new_order(slot, 0, 30);
  uint64_t tf = place(env, port, f, "order F");
  dc(env, DC_ACK, f, tf, f.price, f.qty);
  expect(env, port, cancel_of(tf, 0), RSN_NONE, "cancel F");
  dc(env, DC_FILL, f, tf, f.price, 30, 30);
  readback(env, tf, slot);
  dc(env, DC_CANCEL_REJECT, f, tf, f.price, f.qty);
  readback(env, tf, slot);

  report.info("replace crossing a full fill");
  Msg g = new_order(slot, 0, 100);
  uint64_t tg = place(env, port, g, "order G");
  dc(env, DC_ACK, g, tg, g.price, g.qty);
  expect(env, port, replace_of(g, tg, g.price, 120), RSN_NONE, "replace G");
  dc(env, DC_FILL, g, tg, g.price, 100, 100);
  readback(env, tg, slot);
  dc(env, DC_REPLACE_REJECT, g, tg, g.price, 120);
  readback(env, tg, slot);

  report.info("replace below the filled quantity");
  Msg h = new_order(slot, 1, 100);
  uint64_t th = place(env, port, h, "order H");
  dc(env, DC_ACK, h, th, h.price, h.qty);
  dc(env, DC_FILL, h, th, h.price, 60, 60);
  expect(env, port, replace_of(h, th, h.price, 50), RSN_BELOW_FILLED, "replace H to 50 with 60 filled");
  expect(env, port, replace_of(h, th, h.price, 60), RSN_BELOW_FILLED, "replace H to 60 with 60 filled");
  expect(env, port, replace_of(h, th, h.price, 61), RSN_NONE, "replace H to 61 with 60 filled");
  readback(env, th, slot);

  report.info("fill before the exchange ack");
  Msg i = new_order(slot, 0, 10);
  uint64_t ti = place(env, port, i, "order I");
  dc(env, DC_FILL, i, ti, i.price, 10, 10);
  readback(env, ti, slot);
  dc(env, DC_ACK, i, ti, i.price, i.qty);
  readback(env, ti, slot);

  report.info("unsolicited cancel while a cancel is pending");
  Msg j = new_order(slot, 0, 10);
  uint64_t tj = place(env, port, j, "order J");
  dc(env, DC_ACK, j, tj, j.price, j.qty);
  expect(env, port, cancel_of(tj, 0), RSN_NONE, "cancel J");
  dc(env, DC_CANCELLED, j, tj, j.price, j.qty, 0, 0);
  readback(env, tj, slot);
  dc(env, DC_CANCEL_REJECT, j, tj, j.price, j.qty);
  readback(env, tj, slot);

  report.info("fills above the old quantity while a replace is pending");
  Msg k = new_order(slot, 0, 100);
  uint64_t tk = place(env, port, k, "order K");
  dc(env, DC_ACK, k, tk, k.price, k.qty);
  expect(env, port, replace_of(k, tk, k.price, 150), RSN_NONE, "replace K to 150");
  dc(env, DC_FILL, k, tk, k.price, 120, 120);
  readback(env, tk, slot);
  dc(env, DC_REPLACED, k, tk, k.price, 150);
  dc(env, DC_FILL, k, tk, k.price, 30, 150);
  readback(env, tk, slot);

  report.info("malformed drop-copy records are discarded without a trip");
  DcRecord bad;
  bad.type = DC_FILL;
  bad.token = 0x3ABC;
  bad.qty = 1;
  bad.cum = 1;
  StreamSource::Item item;
  item.beats = pack_dc(bad);
  item.beats.pop_back();
  env.exchange.dropcopy.queue.push_back(item);
  item.beats = pack_dc(bad);
  item.beats[0] = (item.beats[0] & ~0xFULL) | 0x9;
  env.exchange.dropcopy.queue.push_back(item);
  Msg l = new_order(slot, 0, 10);
  uint64_t tl = place(env, port, l, "order L");
  dc(env, DC_ACK, l, tl, l.price, l.qty);
  readback(env, tl, slot);
  expect_scope(env, kScopeGlobal, SCOPE_ARMED, "after the malformed records");
  finish_with_ring(env);
}

// Drop-copy anomalies, each tripping its scope, then a two-key reset

void scenario_dc_anomaly(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  std::string fault = env.opt.fault.empty() ? "overfill" : env.opt.fault;
  int port = 7;
  int slot = 7;
  Msg a = new_order(slot, 0, 10);
  uint64_t ta = place(env, port, a, "order for the anomaly");
  dc(env, DC_ACK, a, ta, a.price, a.qty);

  // Keep the scope busy so the kill bound is exercised
  start_traffic(env, port, 0.2);
  env.run(300);
  int scope = scope_of_account(slot_account(slot));
  DcRecord r;
  r.type = DC_FILL;
  r.session = a.session;
  r.side = a.side;
  r.symbol = a.symbol;
  r.token = ta;
  r.price = a.price;
  r.qty = 1;
  r.cum = 1;
  if (fault == "overfill") {
    r.qty = r.cum = 11;
  } else if (fault == "mismatch") {
    r.qty = 5;
    r.cum = 4;
  } else if (fault == "unknown-token") {
    r.token = (ta & ~0x3FFFULL) | 0x3FF0;
    scope = kScopeGlobal;
  } else if (fault == "stale-generation") {
    r.token = ta ^ (1ULL << 14);
    scope = kScopeGlobal;
  } else if (fault == "epoch") {
    r.token = ta ^ (1ULL << 30);
    scope = kScopeGlobal;
  } else {
    report.fail(env.cycle, "unknown --fault=%s for dc-anomaly", fault.c_str());
    return;
  }
  env.send_dropcopy(r);
  env.run(300);
  stop_traffic(env);
  env.wait_quiet(20000);
  env.model->check_kill_bound(env.cycle);
  expect_scope(env, scope, SCOPE_TRIPPED, "after the anomaly");
  expect(env, port, new_order(slot, 0, 1), RSN_KILLED, "new order in the tripped scope");
  check_ring(env);
  two_key_reset(env, scope);
  expect_scope(env, scope, SCOPE_CANCEL_ONLY, "after the two-key reset");
  arm(env, scope);
  expect_scope(env, scope, SCOPE_ARMED, "after ARM");
  expect(env, port, new_order(slot, 0, 1), RSN_NONE, "new order after re-arming");
  finish_with_ring(env);
}

// A full order table, and a port at its quota while others trade

void scenario_table_full(Env& env) {
  env.reset(8);
  Setup s;
  s.quota = 32767;
  s.port_depth = 1024;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  env.write(DESK, reg::PORT_BASE + 5 * reg::PORT_STRIDE + 0x14, 3);
  env.run(4);

  report.info("port 5 at a quota of 3 while the others fill the table");
  for (int n = 0; n < 3; n++) expect(env, 5, new_order(5, 0, 1), RSN_NONE, "order within the quota");
  expect(env, 5, new_order(5, 0, 1), RSN_QUOTA, "order above the quota");

  // Fill the rest of the table from every other port
  int target = kHandles - 3;
  int sent = 0;
  for (auto& st : env.strategies) st.traffic.enabled = false;
  while (sent < target && !env.hung) {
    for (int p = 0; p < kPorts && sent < target; p++) {
      if (p == 5 || env.strategies[p].ingress.depth() >= 2) continue;
      env.send(p, new_order(p, sent & 1, 1, sent % 4));
      sent++;
    }
    env.tick();
    if ((sent & 2047) == 0) report.info("[%8llu] %d orders sent", (unsigned long long)env.cycle, sent);
  }
  env.wait_quiet(100000);
  env.model->settle(env.cycle);
  report.info("[%8llu] %d handles in use by the model", (unsigned long long)env.cycle, env.model->handles_in_use());
  expect(env, 0, new_order(0, 0, 1), RSN_TABLE_FULL, "TABLE_FULL");
  expect(env, 5, new_order(5, 0, 1), RSN_QUOTA, "QUOTA ahead of TABLE_FULL");

  // Free one handle of port 5 and use it again after the free-list gap
  const Sent* first = nullptr;
  for (const auto& m : env.model->sent)
    if (m.port == 5 && m.responded && m.rsp.kind == RSP_ACK) {
      first = &m;
      break;
    }
  if (first) {
    dc(env, DC_EXCH_REJECT, first->intent, first->rsp.token, first->intent.price, first->intent.qty);
    env.run(16);
    expect(env, 5, new_order(5, 0, 1), RSN_NONE, "order after a handle was freed");
    expect(env, 0, new_order(0, 0, 1), RSN_TABLE_FULL, "table full again");
  }

  // A mass cancel of account 1 with the table full, which account 2 joins while it runs.
  // The exchange stays silent until a new order has met the full table during the walk.
  if (env.opt.expect_walk) {
    int scope = scope_of_account(1);
    int joined = scope_of_account(2);
    env.write(DESK, reg::KILL_ACTION, (1u << scope) | (1u << joined));
    env.write(DESK, reg::TRIP, scope);
    expect(env, 0, new_order(0, 0, 1), RSN_TABLE_FULL, "TABLE_FULL while the walk runs");
    env.exchange.policy.enabled = true;
    quiet_exchange(env);
    env.run(200);
    report.info("[%8llu] account 2 tripped while the walk runs", (unsigned long long)env.cycle);
    env.write(DESK, reg::TRIP, joined);
    env.run(20000);
    env.wait_quiet(100000);
    wait_walk(env, 200000);
    env.wait_quiet(100000);
    env.model->settle(env.cycle);
    int left = env.model->live_orders_in_scope(scope) + env.model->live_orders_in_scope(joined);
    report.info("[%8llu] gate cancels sent: %zu, live orders of accounts 1 and 2 left without a cancel: %d",
                (unsigned long long)env.cycle, env.model->gate_cancels.size(), left);
    if (left || env.model->gate_cancels.empty())
      report.fail(env.cycle, "the walk left %d live orders of accounts 1 and 2 with the table full (Mass-cancel walk)",
                  left);
  }
  env.wait_quiet(20000);
  check_ring(env);
}

// A gap in the price feed fails closed until each symbol is priced again

void scenario_price_gap(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  expect(env, 0, new_order(0, 0, 5), RSN_NONE, "order before the gap");
  expect(env, 1, new_order(1, 0, 5), RSN_NONE, "order on another symbol before the gap");
  env.send_price(slot_symbol(0), symbol_price(slot_symbol(0)), true);
  env.wait_quiet(2000);
  env.run(32);
  expect(env, 0, new_order(0, 0, 5), RSN_NONE, "symbol priced by the gap record");
  expect(env, 1, new_order(1, 0, 5), RSN_NO_PRICE, "other symbol after the gap");
  env.send_price(slot_symbol(1), symbol_price(slot_symbol(1)) + 10);
  env.wait_quiet(2000);
  env.run(32);
  expect(env, 1, new_order(1, 0, 5, 0, 10), RSN_NONE, "symbol repriced after the gap");

  // Malformed price records change nothing, not even the expected sequence number
  PxRecord bad;
  bad.symbol = slot_symbol(2);
  bad.seq = env.exchange.px_seq + 7;
  bad.price = 1;
  StreamSource::Item item;
  item.beats = pack_px(bad);
  item.beats.push_back(0);
  env.exchange.refprice.queue.push_back(item);
  item.beats = pack_px(bad);
  item.beats[0] = (item.beats[0] & ~0xFULL) | 0x5;
  env.exchange.refprice.queue.push_back(item);
  env.send_px_heartbeat();
  env.send_price(slot_symbol(2), symbol_price(slot_symbol(2)));
  env.wait_quiet(2000);
  env.run(32);
  expect(env, 1, new_order(1, 0, 5, 0, 10), RSN_NONE, "no gap after malformed records");
  expect(env, 2, new_order(2, 0, 5), RSN_NONE, "symbol priced after malformed records");
  uint32_t data[8];
  env.model->settle(env.cycle);
  bool ok = env.table_read(DESK, TABLE_SYMBOL, slot_symbol(2), data);
  env.model->check_table_read(TABLE_SYMBOL, slot_symbol(2), data, !ok, env.cycle);
  ok = env.table_read(DESK, TABLE_SYMBOL, slot_symbol(1), data);
  env.model->check_table_read(TABLE_SYMBOL, slot_symbol(1), data, !ok, env.cycle);
  finish_with_ring(env);
}

// Rate buckets at their edges

void scenario_rate_edge(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  int port = 4;
  uint32_t base = reg::PORT_BASE + port * reg::PORT_STRIDE;
  env.write(DESK, base + 0x04, 65536 / 400);
  env.write(DESK, base + 0x08, 2);
  env.run(2000);
  report.info("port %d: one token per 400 cycles, depth 2", port);
  int ids[3];
  for (int n = 0; n < 3; n++) ids[n] = env.send(port, new_order(port, 0, 1));
  env.wait_quiet(4000);
  expect_reason(env, env.model->sent[ids[0]], RSN_NONE, "first of a burst of 3");
  expect_reason(env, env.model->sent[ids[1]], RSN_NONE, "second of a burst of 3");
  expect_reason(env, env.model->sent[ids[2]], RSN_PORT_RATE, "third of a burst of 3");
  env.run(300);
  expect(env, port, new_order(port, 0, 1), RSN_PORT_RATE, "300 cycles later");
  env.run(160);
  expect(env, port, new_order(port, 0, 1), RSN_NONE, "after a full refill period");

  report.info("account 9: one token per 500 cycles, depth 1");
  uint32_t acct = reg::ACCOUNT_BASE + 9 * reg::ACCOUNT_STRIDE;
  env.write(DESK, acct + 0x1C, 65536 / 500);
  env.write(DESK, acct + 0x20, 1);
  env.run(1000);
  expect(env, 9, new_order(9, 0, 1), RSN_NONE, "account token available");
  expect(env, 9, new_order(9, 0, 1), RSN_ACCOUNT_RATE, "account bucket empty");
  expect(env, 9, cancel_of(0x77, 0), RSN_UNKNOWN_ORDER, "cancels are not rate-checked");
  env.run(560);
  expect(env, 9, new_order(9, 0, 1), RSN_NONE, "account token refilled");

  report.info("rejected orders take no token");
  env.write(DESK, base + 0x08, 1);
  env.run(900);
  expect(env, port, new_order(port, 0, s.max_qty + 1), RSN_MAX_QTY, "reject ahead of the rate check");
  expect(env, port, new_order(port, 0, 1), RSN_NONE, "token still there");
  finish_with_ring(env);
}

// Echo faults, each followed by a two-key reset and clean traffic

// Require one trip record of the scope since reset, with the given cause and detail
void expect_trip_cause(Env& env, int scope, int cause, uint32_t detail) {
  uint32_t count = 0;
  std::vector<TripRecord> records = read_ring(env, DESK, &count);
  int trips = 0;
  for (const auto& r : records) {
    if (r.kind != 1 || r.scope != scope) continue;
    trips++;
    if (r.cause != cause || r.detail != detail)
      report.fail(env.cycle, "%s: trip record #%u has cause %s detail 0x%08x, expected %s detail 0x%08x",
                  scope_name(scope).c_str(), r.serial, cause_name(r.cause), r.detail, cause_name(cause), detail);
    else
      report.info("[%8llu] %s: trip record #%u has cause %s detail 0x%08x", (unsigned long long)env.cycle,
                  scope_name(scope).c_str(), r.serial, cause_name(r.cause), r.detail);
  }
  if (trips != 1)
    report.fail(env.cycle, "%s: %d trip records in the event ring, expected 1 with cause %s", scope_name(scope).c_str(),
                trips, cause_name(cause));
}

// An echo is extra only when the session has nothing in flight, so the extra echo is sent once
// every message has been echoed, as the session's own counters show
bool send_extra_echo(Env& env, int session, uint32_t* crc) {
  stop_traffic(env);
  if (!env.wait_quiet(20000)) return false;
  env.run(100);
  uint32_t base = reg::SESSION_STATS_BASE + session * reg::SESSION_STATS_STRIDE;
  uint32_t sent = env.read(SAFETY, base);
  uint32_t matched = env.read(SAFETY, base + 0x04);
  uint32_t trips = env.read(SAFETY, base + 0x08);
  report.info("[%8llu] session %d: %u messages sent, %u echoes matched, %u echo trips", (unsigned long long)env.cycle,
              session, sent, matched, trips);
  if (sent == 0 || sent != matched || trips != 0) {
    report.fail(env.cycle, "session %d still has messages in flight before the extra echo", session);
    return false;
  }

  StreamSource::Item extra;
  extra.beats = {MSG_HEARTBEAT, 0x0123456789ABCDEFULL};
  *crc = crc_of(extra.beats);
  env.sessions[session].echo.queue.push_back(extra);
  report.info("[%8llu] extra echo on session %d with nothing in flight, CRC 0x%08x", (unsigned long long)env.cycle,
              session, *crc);
  env.run(1000);
  return true;
}

void scenario_echo(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  quiet_exchange(env);
  std::string fault = env.opt.fault.empty() ? "corrupt" : env.opt.fault;
  int session = 1;
  env.write(DESK, reg::ECHO_TIMEOUT, 400);
  for (int p = 0; p < 4; p++) start_traffic(env, p, 0.05, {session});
  env.run(2000);
  EchoFault f = ECHO_CORRUPT;
  if (fault == "lost") f = ECHO_LOST;
  else if (fault == "duplicate") f = ECHO_DUPLICATE;
  else if (fault == "extra") f = ECHO_EXTRA;
  else if (fault == "delayed") f = ECHO_DELAYED;
  else if (fault != "corrupt") {
    report.fail(env.cycle, "unknown --fault=%s for echo", fault.c_str());
    return;
  }

  // Inject the fault
  uint32_t extra_crc = 0;
  if (f == ECHO_EXTRA) {
    env.run(3000);
    if (!send_extra_echo(env, session, &extra_crc)) return;
  } else {
    env.sessions[session].faults.push_back(f);
    report.info("[%8llu] next echo on session %d: %s", (unsigned long long)env.cycle, session, fault.c_str());
    env.run(3000);
    stop_traffic(env);
  }
  env.wait_quiet(20000);
  env.run(1000);
  env.model->check_kill_bound(env.cycle);

  // Check the trip and its record
  int scope = scope_of_session(session);
  expect_scope(env, scope, SCOPE_TRIPPED, "after the echo fault");
  check_ring(env);
  if (f == ECHO_EXTRA) expect_trip_cause(env, scope, CAUSE_ECHO_EXTRA, extra_crc);

  // Reset, re-arm and run clean traffic
  two_key_reset(env, scope);
  expect_scope(env, scope, SCOPE_CANCEL_ONLY, "after the two-key reset");
  arm(env, scope);
  expect_scope(env, scope, SCOPE_ARMED, "after ARM");
  for (int p = 0; p < 4; p++) start_traffic(env, p, 0.05, {session});
  env.run(3000);
  stop_traffic(env);
  env.wait_quiet(20000);
  env.run(500);
  expect_scope(env, scope, SCOPE_ARMED, "after clean traffic");
  finish_with_ring(env);
}

// The kill bound from every cause, under traffic

void scenario_kill_bound(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  quiet_exchange(env);
  env.write(DESK, reg::ECHO_TIMEOUT, 200);
  for (int p = 0; p < kPorts; p++) start_traffic(env, p, 0.05);
  env.run(1000);

  report.info("manual trip from the desk");
  env.write(DESK, reg::TRIP, scope_of_account(3));
  env.run(500);
  report.info("manual trip from the safety port");
  env.write(SAFETY, reg::TRIP, scope_of_port(6));
  env.run(500);
  report.info("echo mismatch on session 2");
  env.sessions[2].faults.push_back(ECHO_CORRUPT);
  env.run(500);
  report.info("drop-copy anomaly for account 10");
  Msg victim = new_order(42, 0, 10);
  const Sent& placed = transact(env, 10, victim);
  uint64_t victim_token = placed.rsp.token;
  env.run(40);
  DcRecord r;
  r.type = DC_FILL;
  r.session = victim.session;
  r.side = victim.side;
  r.symbol = victim.symbol + 1;
  r.token = victim_token;
  r.price = victim.price;
  r.qty = 1;
  r.cum = 1;
  env.send_dropcopy(r);
  env.run(500);
  report.info("watchdog of port 12 (200 cycles)");
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 12, 200);
  env.run(1000);
  stop_traffic(env);
  env.wait_quiet(20000);
  env.model->check_kill_bound(env.cycle);
  expect_scope(env, scope_of_account(3), SCOPE_TRIPPED, "desk trip");
  expect_scope(env, scope_of_port(6), SCOPE_TRIPPED, "safety trip");
  expect_scope(env, scope_of_session(2), SCOPE_TRIPPED, "echo trip");
  expect_scope(env, scope_of_port(12), SCOPE_TRIPPED, "watchdog trip");
  expect_scope(env, scope_of_account(10), SCOPE_TRIPPED, "drop-copy trip");
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 12, 0);
  check_ring(env);
  for (int scope : {scope_of_account(3), scope_of_port(6), scope_of_session(2), scope_of_port(12),
                    scope_of_account(10)}) {
    two_key_reset(env, scope);
    arm(env, scope);
    expect_scope(env, scope, SCOPE_ARMED, "after reset and ARM");
  }
  finish_with_ring(env);
}

// A reset key and a new trip in the same cycle, and other same-cycle requests

void scenario_same_cycle(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  int scope = scope_of_port(2);

  report.info("TRIP from both ports in one cycle");
  auto d = env.post_write(DESK, reg::TRIP, scope);
  auto f = env.post_write(SAFETY, reg::TRIP, scope_of_port(3));
  env.run_until([&] { return d->done && f->done; }, 1000, "both TRIP writes");
  if (d->accept_cycle != f->accept_cycle)
    report.fail(env.cycle, "the two TRIP writes were accepted in cycles %llu and %llu, not together",
                (unsigned long long)d->accept_cycle, (unsigned long long)f->accept_cycle);
  env.run(8);
  check_ring(env);

  report.info("second reset key in the same cycle as a trip of another scope");
  uint32_t nonce = env.read(DESK, reg::NONCE) & 0xFFFFFF;
  env.write(SAFETY, reg::RESET_KEY, (uint32_t(scope) << 24) | nonce);
  auto key = env.post_write(DESK, reg::RESET_KEY, (uint32_t(scope) << 24) | nonce);
  auto trip = env.post_write(SAFETY, reg::TRIP, scope_of_port(4));
  env.run_until([&] { return key->done && trip->done; }, 1000, "key and trip");
  if (key->accept_cycle != trip->accept_cycle)
    report.fail(env.cycle, "the key and the trip were accepted in cycles %llu and %llu, not together",
                (unsigned long long)key->accept_cycle, (unsigned long long)trip->accept_cycle);
  env.run(8);
  expect_scope(env, scope, SCOPE_TRIPPED, "reset refused because of the trip");
  expect_scope(env, scope_of_port(4), SCOPE_TRIPPED, "the trip was applied");

  report.info("keys with a stale nonce and outside the window");
  env.write(DESK, reg::RESET_WINDOW, 10);
  nonce = env.read(DESK, reg::NONCE) & 0xFFFFFF;
  env.write(DESK, reg::RESET_KEY, (uint32_t(scope) << 24) | ((nonce + 1) & 0xFFFFFF));
  env.write(SAFETY, reg::RESET_KEY, (uint32_t(scope) << 24) | nonce);
  env.run(8);
  expect_scope(env, scope, SCOPE_TRIPPED, "a wrong nonce is discarded");
  two_key_reset(env, scope, 40);
  expect_scope(env, scope, SCOPE_TRIPPED, "the second key came after the window");
  env.write(DESK, reg::RESET_WINDOW, 64);
  two_key_reset(env, scope, 20);
  expect_scope(env, scope, SCOPE_CANCEL_ONLY, "keys within the window");

  report.info("both keys for a scope that is not tripped");
  two_key_reset(env, scope_of_port(9));
  expect_scope(env, scope_of_port(9), SCOPE_ARMED, "keys for an armed scope are refused");

  report.info("ARM and TRIP of one scope in the same cycle");
  auto armw = env.post_write(DESK, reg::ARM, scope);
  auto trip2 = env.post_write(SAFETY, reg::TRIP, scope);
  env.run_until([&] { return armw->done && trip2->done; }, 1000, "ARM and TRIP");
  env.run(8);
  expect_scope(env, scope, SCOPE_TRIPPED, "the trip wins over ARM");

  report.info("both ports write the same configuration register");
  auto w1 = env.post_write(DESK, reg::RESET_WINDOW, 33);
  auto w2 = env.post_write(SAFETY, reg::RESET_WINDOW, 77);
  env.run_until([&] { return w1->done && w2->done; }, 1000, "RESET_WINDOW writes");
  if (w1->resp != 0 || w2->resp != 2)
    report.fail(env.cycle, "RESET_WINDOW writes answered %d (desk) and %d (safety)", w1->resp, w2->resp);
  if (env.read(SAFETY, reg::RESET_WINDOW) != 33) report.fail(env.cycle, "RESET_WINDOW does not hold the desk value");

  report.info("both ports start a table command in the same cycle");
  uint32_t data[8] = {500, 600, 0, 0, 0, uint32_t(slot_account(20)) | (uint32_t(slot_symbol(20)) << 16), 0, 0};
  for (int i = 0; i < 8; i++) {
    env.write(DESK, reg::TABLE_DATA + 4 * i, data[i]);
    env.write(SAFETY, reg::TABLE_DATA + 4 * i, data[i] + 1);
  }
  env.write(DESK, reg::TABLE_INDEX, 20);
  env.write(SAFETY, reg::TABLE_INDEX, 20);
  auto c1 = env.post_write(DESK, reg::TABLE_CMD, TABLE_SLOT | (1u << 4) | (1u << 8));
  auto c2 = env.post_write(SAFETY, reg::TABLE_CMD, TABLE_SLOT | (1u << 4) | (1u << 8));
  env.run_until([&] { return c1->done && c2->done; }, 1000, "table commands");
  env.run(60);
  uint32_t cmd = env.read(SAFETY, reg::TABLE_CMD);
  if (!(cmd & (1u << 9))) report.fail(env.cycle, "the safety port's table write did not end with an error");
  if (env.read(DESK, reg::TABLE_CMD) & (1u << 9)) report.fail(env.cycle, "the desk's table write ended with an error");
  env.model->on_table_write(DESK, TABLE_SLOT, 20, data, false, env.cycle);
  readback_slots(env, 24);
  finish_with_ring(env);
}

// Every session mode, and mode 3

void scenario_session_modes(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  int session = 2;
  Msg o = new_order(2, 0, 10, session);
  uint64_t t = place(env, 2, o, "order on a live session");
  dc(env, DC_ACK, o, t, o.price, o.qty);
  struct Step {
    int mode;
    int new_reason;
    int replace_reason;
    int cancel_reason;
  } steps[] = {{MODE_LIVE, RSN_NONE, RSN_NONE, RSN_NONE},
               {MODE_CANCEL_ONLY, RSN_SESSION_MODE, RSN_SESSION_MODE, RSN_NONE},
               {MODE_INHIBITED, RSN_SESSION_MODE, RSN_SESSION_MODE, RSN_SESSION_MODE},
               {3, RSN_SESSION_MODE, RSN_SESSION_MODE, RSN_SESSION_MODE}};
  for (const auto& st : steps) {
    env.write(DESK, reg::SESSION_MODE + 4 * session, st.mode);
    env.run(4);
    uint32_t got = env.read(SAFETY, reg::SESSION_MODE + 4 * session);
    if (got != uint32_t(st.mode)) report.fail(env.cycle, "SESSION_MODE reads %u after writing %d", got, st.mode);
    report.info("[%8llu] session %d mode %d", (unsigned long long)env.cycle, session, st.mode);
    Msg fresh = new_order(2, 1, 5, session);
    const Sent& n = expect(env, 2, fresh, st.new_reason, "new order");
    env.wait_quiet(4000);
    if (n.rsp.kind == RSP_ACK) dc(env, DC_EXCH_REJECT, fresh, n.rsp.token, fresh.price, fresh.qty);
    const Sent& r = expect(env, 2, replace_of(o, t, o.price, o.qty + 1), st.replace_reason, "replace");
    env.wait_quiet(4000);
    if (r.rsp.kind == RSP_ACK) dc(env, DC_REPLACE_REJECT, o, t, o.price, o.qty + 1);
    if (st.cancel_reason == RSN_NONE && st.mode != MODE_LIVE) {
      const Sent& c = expect(env, 2, cancel_of(t, session), st.cancel_reason, "cancel");
      env.wait_quiet(4000);
      if (c.rsp.kind == RSP_ACK) dc(env, DC_CANCEL_REJECT, o, t, o.price, o.qty);
    } else if (st.mode != MODE_LIVE) {
      expect(env, 2, cancel_of(t, session), st.cancel_reason, "cancel");
    }
  }
  finish_with_ring(env);
}

// Backpressure on every stream, and one port whose responses stall

void scenario_backpressure(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  for (auto& st : env.strategies) {
    st.response.ready_prob = 0.3;
    st.ingress.gap_prob = 0.5;
  }
  for (auto& se : env.sessions) {
    se.egress.ready_prob = 0.3;
    se.mac_stall_prob = 0.001;
  }
  env.exchange.dropcopy.gap_prob = 0.6;
  env.masters[DESK].ready_prob = 0.3;
  for (int p = 0; p < kPorts; p++) start_traffic(env, p, 0.03);
  env.run(env.opt.cycles / 2);
  report.info("[%8llu] port 0 stops reading responses for 1500 cycles", (unsigned long long)env.cycle);
  env.strategies[0].response.hold = true;
  size_t before[kPorts];
  for (int p = 0; p < kPorts; p++) before[p] = env.model->gate_latency[p].size();
  env.run(1500);
  for (int p = 1; p < kPorts; p++)
    if (env.model->gate_latency[p].size() == before[p])
      report.fail(env.cycle, "port %d sent nothing while port 0's responses stalled", p);
  env.strategies[0].response.hold = false;
  env.run(env.opt.cycles / 2);
  stop_traffic(env);
  env.wait_quiet(40000);
  set_backpressure(env, false);
  env.masters[DESK].ready_prob = 1.0;
  finish_with_ring(env);
}

// Weighted shares with 16 backlogged ports on one session

void scenario_fairness(Env& env) {
  env.reset(8);
  Setup s;
  s.quota = 32767;
  s.port_depth = 1024;
  for (int p = 0; p < kPorts; p++) s.weight[p] = 1 + p % 8;
  if (!bring_up(env, s)) return;
  disable_exchange(env);

  // Every order is checked and tracked, buys a tick below the reference and sells a tick above it, so none crosses
  // and each side of a symbol holds one level
  if (env.opt.smp) write_smp_accounts(env, 0xFFFFFFFF);
  for (int p = 0; p < kPorts; p++) {
    start_traffic(env, p, 1.0, {0});
    Traffic& t = env.strategies[p].traffic;
    t.cancel_frac = 0;
    t.replace_frac = 0;
    t.heartbeat_frac = 0;
    t.max_queue = 4;
    if (env.opt.smp)
      t.price = [](const Msg& m, Rng&) { return symbol_price(m.symbol) + (m.side ? 1 : -1); };
  }
  uint64_t cycles = env.opt.cycles < 20000 ? 40000 : env.opt.cycles;
  env.run(cycles / 2);

  // Table commands still get their lane slot under full load
  uint64_t slowest = 0;
  for (int i = 0; i < 8; i++) {
    env.write(DESK, reg::TABLE_INDEX, i);
    auto go = env.post_write(DESK, reg::TABLE_CMD, TABLE_SLOT | (1u << 8));
    env.run_until([&] { return go->done; }, 2000, "table command");
    uint64_t issued = go->accept_cycle;
    while (env.read(DESK, reg::TABLE_CMD) & (1u << 8)) {
      if (env.hung || env.cycle - issued > 2000) break;
    }
    slowest = std::max(slowest, env.cycle - issued);
  }
  report.info("[%8llu] slowest table command under load: %llu cycles including polling", (unsigned long long)env.cycle,
              (unsigned long long)slowest);
  if (slowest > 40 + 16) report.fail(env.cycle, "a table command took %llu cycles under load (Table access)",
                                     (unsigned long long)slowest);
  env.run(cycles / 2);
  stop_traffic(env);
  env.wait_quiet(40000);
  const auto& order = env.model->egress_ports[0];
  report.info("session 0 sent %zu messages", order.size());
  const size_t window = 4096;
  if (order.size() < window + 1024) {
    report.fail(env.cycle, "only %zu messages on session 0, too few for a 4,096-message window", order.size());
    return;
  }
  double total = 0;
  for (int p = 0; p < kPorts; p++) total += s.weight[p];
  double worst = 0;
  int worst_port = 0;
  // Skip the start, while queues fill
  for (size_t start = 512; start + window <= order.size() - 256; start += 256) {
    int count[kPorts] = {};
    for (size_t i = start; i < start + window; i++)
      if (order[i] >= 0) count[order[i]]++;
    for (int p = 0; p < kPorts; p++) {
      double error = std::fabs(double(count[p]) / window - s.weight[p] / total);
      if (error > worst) worst = error, worst_port = p;
    }
  }
  report.info("largest share error over 4,096-message windows: %.2f%% of capacity (port %d, weight %u)",
              100 * worst, worst_port, s.weight[worst_port]);
  if (worst > 0.02) report.fail(env.cycle, "fairness: share error %.2f%% exceeds 2%% (Targets)", 100 * worst);
  print_latency(env);
  if (env.opt.smp) readback_ladders(env, {slot_symbol(0), slot_symbol(7), slot_symbol(15)});
}

// Missed ack deadlines, a late answer, and the release command

void scenario_ack_deadline(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  uint32_t timeout = 1000;
  env.write(DESK, reg::ACK_TIMEOUT, timeout);
  int port = 4;
  int slot = 20;
  int scope = scope_of_account(slot_account(slot));

  report.info("order with no exchange ack");
  Msg a = new_order(slot, 0, 10);
  uint64_t ta = place(env, port, a, "order A");
  env.run(timeout + 400);
  env.wait_quiet(4000);
  expect_scope(env, scope, SCOPE_TRIPPED, "after the missed ack");
  readback(env, ta, slot);
  dc(env, DC_ACK, a, ta, a.price, a.qty);
  readback(env, ta, slot);

  // Keep fills of one order streaming on the drop copy, so some reports wait for a lane slot.
  // Fills 5 cycles apart meet each 256-cycle wheel bucket at another phase.
  report.info("missed deadlines while fills of another order keep the lane busy");
  Msg busy = new_order(21, 0, 4000);
  uint64_t busy_token = place(env, port, busy, "order D");
  dc(env, DC_ACK, busy, busy_token, busy.price, busy.qty);
  for (uint32_t n = 1; n <= 1200; n++) {
    DcRecord fill;
    fill.type = DC_FILL;
    fill.session = busy.session;
    fill.side = busy.side;
    fill.symbol = busy.symbol;
    fill.token = busy_token;
    fill.price = busy.price;
    fill.qty = 1;
    fill.cum = n;
    env.send_dropcopy(fill, 5 * n);
  }

  // Place each order in an account and a wheel bucket of its own, because the model applies a
  // missed deadline at the late end of its window and expects reports in due order
  for (int n = 0; n < 8; n++) {
    expect(env, port, new_order(22 + n, 0, 1), RSN_NONE, "order without an ack");
    env.run(300);
  }
  env.wait_quiet(8000);
  for (int n = 0; n < 8; n++)
    expect_scope(env, scope_of_account(slot_account(22 + n)), SCOPE_TRIPPED, "after the missed ack");

  report.info("cancel with no answer, then an unsolicited cancel and a release");
  two_key_reset(env, scope);
  Msg b = new_order(slot, 1, 10);
  arm(env, scope);
  uint64_t tb = place(env, port, b, "order B");
  dc(env, DC_ACK, b, tb, b.price, b.qty);
  expect(env, port, cancel_of(tb, 0), RSN_NONE, "cancel B");
  env.run(timeout + 400);
  env.wait_quiet(4000);
  dc(env, DC_CANCELLED, b, tb, b.price, b.qty, 0, 0);
  readback(env, tb, slot);
  uint32_t data[8] = {};
  data[7] = token_generation(tb) ^ 1;
  bool ok = env.table_write(DESK, TABLE_ORDER, token_handle(tb), data);
  report.info("[%8llu] release with a wrong generation: %s", (unsigned long long)env.cycle, ok ? "done" : "error");
  data[7] = token_generation(tb);
  ok = env.table_write(DESK, TABLE_ORDER, token_handle(tb), data);
  report.info("[%8llu] release with the right generation: %s", (unsigned long long)env.cycle, ok ? "done" : "error");
  env.run(16);
  readback(env, tb, slot);
  report.info("late answer to the released cancel");
  dc(env, DC_CANCEL_REJECT, b, tb, b.price, b.qty);
  env.run(32);
  expect_scope(env, kScopeGlobal, SCOPE_TRIPPED, "late answer names an unknown token");
  env.write(DESK, reg::ACK_TIMEOUT, 0);
  finish_with_ring(env);
}

// Timers one lap apart in one bucket

void scenario_wheel_laps(Env& env) {
  const uint64_t span = 262144;
  const uint32_t far = uint32_t(2 * span + 5000);
  int port = 4;
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  uint64_t write_from = env.cycle;
  env.write(DESK, reg::ACK_TIMEOUT, far);
  uint64_t write_cycles = env.cycle - write_from;
  uint64_t base = env.model->release_cycle;

  // Start order A two laps ahead and learn the start latency of an idle gate
  report.info("order A with a timeout above two wheel spans");
  uint64_t sent_at = env.cycle;
  int a = expect(env, port, new_order(20, 0, 10), RSN_NONE, "order A").id;
  env.wait_quiet(4000);
  uint64_t start_a = env.model->sent[a].egress_start;
  uint64_t latency = start_a - sent_at;
  uint64_t tick_a = (start_a + far - base + 250) / 256;
  report.info("[%8llu] A started in cycle %llu, due in tick %llu (bucket %llu, lap %llu)", (unsigned long long)env.cycle,
              (unsigned long long)start_a, (unsigned long long)tick_a, (unsigned long long)(tick_a % 1024),
              (unsigned long long)(tick_a / 1024));

  // Aim orders B of the same lane into A's bucket one lap earlier, so that each lowers the bucket's lap
  uint64_t bucket_start = base + 256 * (tick_a - 1024) - 250;
  int shared = 0;
  for (int n = 0; n < 6; n++) {
    uint64_t wanted = bucket_start + 96 + 24 * n;
    uint32_t timeout = uint32_t(wanted - (env.cycle + write_cycles + latency));
    env.write(DESK, reg::ACK_TIMEOUT, timeout);
    int b = expect(env, port, new_order(22 + 2 * n, 0, 10), RSN_NONE, "order B").id;
    env.wait_quiet(4000);
    uint64_t start_b = env.model->sent[b].egress_start;
    uint64_t tick_b = (start_b + timeout - base + 250) / 256;
    if (tick_b + 1024 == tick_a) shared++;
    report.info("[%8llu] B%d started in cycle %llu with timeout %u, due in tick %llu", (unsigned long long)env.cycle, n,
                (unsigned long long)start_b, timeout, (unsigned long long)tick_b);
  }
  if (shared < 2) report.fail(env.cycle, "only %d of the orders B share A's bucket one lap before it", shared);

  // Run past A's due tick while the model checks each report against its placement
  uint64_t end = base + 256 * (tick_a + 1) + 2000;
  while (env.cycle < end && !env.hung) env.run(std::min<uint64_t>(65536, end - env.cycle));
  for (int n = 0; n < 6; n++)
    expect_scope(env, scope_of_account(slot_account(22 + 2 * n)), SCOPE_TRIPPED, "after B's deadline");
  expect_scope(env, scope_of_account(slot_account(20)), SCOPE_TRIPPED, "after A's deadline");
  if (!env.model->wheel_buckets_passed()) report.fail(env.cycle, "the wheel model never passed A's bucket on its lap");
  env.write(DESK, reg::ACK_TIMEOUT, 0);
  finish_with_ring(env);
}

// An expired cancel under cancel-on-kill, walked again and then answered

void scenario_expired_cancel_walk(Env& env) {
  int port = 6;
  int slot = 9;
  int other_slot = 10;
  int session = 1;
  int scope = scope_of_account(slot_account(slot));
  env.reset(8);
  Setup s;
  s.kill_action0 = 1u << scope;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  uint32_t timeout = env.opt.ack_timeout ? env.opt.ack_timeout : 1000;
  if (!env.opt.ack_timeout) env.write(DESK, reg::ACK_TIMEOUT, timeout);

  report.info("acknowledged orders H and G in account %d, K in account %d", slot_account(slot),
              slot_account(other_slot));
  Msg h = new_order(slot, 0, 50, session);
  uint64_t th = place(env, port, h, "order H");
  dc(env, DC_ACK, h, th, h.price, h.qty);
  Msg g = new_order(slot, 1, 20, session);
  uint64_t tg = place(env, port, g, "order G");
  dc(env, DC_ACK, g, tg, g.price, g.qty);
  Msg k = new_order(other_slot, 0, 30, session);
  uint64_t tk = place(env, port, k, "order K");
  dc(env, DC_ACK, k, tk, k.price, k.qty);
  readback(env, th, slot);
  int held = env.model->held_by_port(port);

  report.info("cancel H with no answer from the exchange");
  size_t gate_before = env.model->gate_cancels.size();
  size_t egress_before = env.model->egress_log.size();
  const Sent& cancel = expect(env, port, cancel_of(th, session), RSN_NONE, "cancel H");
  readback(env, th, slot);
  uint64_t cancel_start = cancel.egress_start;
  if (!cancel.egressed) report.fail(env.cycle, "cancel of H was acknowledged but never sent");
  expect_scope(env, scope, SCOPE_ARMED, "before the cancel's deadline");

  // Wait for the missed deadline, its trip and the walk's gate cancels
  env.run_until([&] { return env.model->gate_cancels.size() >= gate_before + 2; }, timeout + 2000,
                "gate cancels after the missed cancel deadline");
  report.info("[%8llu] cancel of H started in cycle %llu, %zu gate cancels seen", (unsigned long long)env.cycle,
              (unsigned long long)cancel_start, env.model->gate_cancels.size() - gate_before);
  wait_walk(env, 20000);
  env.wait_quiet(4000);
  expect_scope(env, scope, SCOPE_TRIPPED, "after the missed cancel deadline");
  expect_scope(env, kScopeGlobal, SCOPE_ARMED, "after the missed cancel deadline");

  // Check each gate cancel beat against its order
  bool gate_h = false, gate_g = false;
  for (size_t i = egress_before; i < env.model->egress_log.size(); i++) {
    const EgressRecord& rec = env.model->egress_log[i];
    if (rec.type != MSG_GATE_CANCEL) continue;
    report.info("[%8llu] gate cancel on session %d for token 0x%012llx, started in cycle %llu",
                (unsigned long long)env.cycle, rec.session, (unsigned long long)rec.token,
                (unsigned long long)rec.start);
    if (rec.session != session)
      report.fail(env.cycle, "gate cancel for token 0x%012llx on session %d, the order is on session %d",
                  (unsigned long long)rec.token, rec.session, session);
    if (rec.token == th) {
      gate_h = true;
      if (rec.start < cancel_start + timeout)
        report.fail(env.cycle, "gate cancel for H started in cycle %llu, before the cancel's due time %llu "
                    "(Ack-deadline wheel)", (unsigned long long)rec.start,
                    (unsigned long long)(cancel_start + timeout));
    } else if (rec.token == tg) {
      gate_g = true;
    } else {
      report.fail(env.cycle, "gate cancel for token 0x%012llx, which is not an order of %s",
                  (unsigned long long)rec.token, scope_name(scope).c_str());
    }
  }
  if (!gate_h)
    report.fail(env.cycle, "no gate cancel for H, whose cancel had expired (Mass-cancel walk)");
  if (!gate_g) report.fail(env.cycle, "no gate cancel for G (Mass-cancel walk)");
  env.model->settle(env.cycle);
  int left = env.model->live_orders_in_scope(scope);
  if (left)
    report.fail(env.cycle, "%d live orders of %s still have no cancel after the walk (Mass-cancel walk)", left,
                scope_name(scope).c_str());
  readback_orders(env, {th, tg, tk});

  report.info("exchange answers the gate cancels");
  dc(env, DC_CANCELLED, h, th, h.price, h.qty, 0, 1);
  dc(env, DC_CANCELLED, g, tg, g.price, g.qty, 0, 1);
  readback(env, th, slot);
  readback_orders(env, {tg, tk});

  // H keeps its handle until the lost strategy cancel is answered too
  env.model->settle(env.cycle);
  if (env.model->order_entry(token_handle(th)).state != ORDER_FINISHED)
    report.fail(env.cycle, "handle %u of H is not held finished with its strategy cancel outstanding (Handles)",
                token_handle(th));
  report.info("exchange answers the lost strategy cancel");
  dc(env, DC_CANCEL_REJECT, h, th, h.price, h.qty);
  readback(env, th, slot);
  env.model->settle(env.cycle);
  if (env.model->order_by_token(th) && env.model->order_by_token(th)->state != ORDER_FREE)
    report.fail(env.cycle, "handle %u of H is still held after both its cancels were answered", token_handle(th));
  if (env.model->held_by_port(port) != held - 2)
    report.fail(env.cycle, "port %d holds %d handles, expected %d", port, env.model->held_by_port(port), held - 2);

  // Outlast the gate cancels' own deadlines, which their answers must have stopped
  env.run(timeout + 600);
  env.wait_quiet(4000);
  expect_scope(env, kScopeGlobal, SCOPE_ARMED, "after the answers");
  expect_scope(env, scope_of_account(slot_account(other_slot)), SCOPE_ARMED, "after the answers");
  check_ring(env);

  report.info("reset and re-arm the account");
  two_key_reset(env, scope);
  expect_scope(env, scope, SCOPE_CANCEL_ONLY, "after the two-key reset");
  arm(env, scope);
  expect_scope(env, scope, SCOPE_ARMED, "after ARM");
  Msg n = new_order(slot, 0, 5, session);
  uint64_t tn = place(env, port, n, "new order after re-arming");
  dc(env, DC_ACK, n, tn, n.price, n.qty);
  readback(env, tn, slot);
  env.write(DESK, reg::ACK_TIMEOUT, 0);
  finish_with_ring(env);
}

// Register access rules, tenant windows and table command errors

void scenario_registers(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  auto check_read = [&](int port, uint32_t addr, uint32_t want, int want_resp, const char* what) {
    int resp = 0;
    uint32_t got = env.read(port, addr, &resp);
    if (got != want || resp != want_resp)
      report.fail(env.cycle, "%s: %s read of 0x%04x gave 0x%08x %s, expected 0x%08x %s (Registers)", what,
                  port == DESK ? "desk" : "safety", addr, got, resp ? "SLVERR" : "OKAY", want,
                  want_resp ? "SLVERR" : "OKAY");
    else
      report.info("[%8llu] %-44s 0x%08x %s", (unsigned long long)env.cycle, what, got, resp ? "SLVERR" : "OKAY");
  };
  check_read(DESK, reg::STATUS, reg::STATUS_INIT_DONE | reg::STATUS_EPOCH_SET, 0, "STATUS after bring-up");
  check_read(SAFETY, reg::VERSION, reg::BLOCK_VERSION, 0, "VERSION");
  check_read(DESK, 0x000C, 0, 2, "unmapped read");
  check_read(DESK, reg::ERROR_ADDR, 0x000C, 0, "ERROR_ADDR after it");
  check_read(SAFETY, reg::ERROR_ADDR, 0, 0, "ERROR_ADDR of the other port");
  env.write(SAFETY, 0x3000, 1);
  check_read(SAFETY, reg::ERROR_ADDR, 0x3000, 0, "ERROR_ADDR after an unmapped write");
  env.write(DESK, reg::ID, 5);
  check_read(DESK, reg::ID, reg::BLOCK_ID, 0, "ID after a write");
  env.write(SAFETY, reg::RESET_WINDOW, 99);
  check_read(SAFETY, reg::RESET_WINDOW, 64, 0, "RESET_WINDOW after a safety write");
  env.write(SAFETY, reg::ARM, 3);
  env.write(DESK, reg::TRIP, 53);
  check_read(DESK, reg::SCOPE_STATE + 12, 0, 0, "SCOPE_STATE after a TRIP of scope 53");
  auto strobe = env.post_write(DESK, reg::RESET_WINDOW, 7);
  strobe->strb = 0x3;
  env.run_until([&] { return strobe->done; }, 1000, "partial-strobe write");
  if (strobe->resp != 2) report.fail(env.cycle, "a write with wstrb 0x3 got OKAY");
  check_read(DESK, reg::RESET_WINDOW, 64, 0, "RESET_WINDOW after a partial write");
  check_read(SAFETY, reg::TRIP, 0, 0, "TRIP reads 0");
  check_read(SAFETY, reg::HEARTBEAT, 0, 0, "HEARTBEAT reads 0");
  env.write(DESK, reg::PORT_BASE + 0x20 * 3, 0xFF);
  check_read(SAFETY, reg::PORT_BASE + 0x20 * 3, 0xF, 0, "PORT_WEIGHT keeps [3:0]");
  env.write(DESK, reg::PORT_BASE + 0x20 * 3, 1);
  env.write(DESK, reg::KILL_ACTION + 4, 0xFFFFFFFF);
  check_read(DESK, reg::KILL_ACTION + 4, 0x1FFFFF, 0, "KILL_ACTION1 keeps [20:0]");
  env.write(DESK, reg::KILL_ACTION + 4, 0);
  check_read(SAFETY, reg::SMP_ACCOUNTS, 0, 0, "SMP_ACCOUNTS after reset");
  env.write(SAFETY, reg::SMP_ACCOUNTS, 0x5);
  check_read(DESK, reg::SMP_ACCOUNTS, 0, 0, "SMP_ACCOUNTS after a safety write");
  write_smp_accounts(env, 0xFFFFFFFF);
  check_read(SAFETY, reg::SMP_ACCOUNTS, 0xFFFFFFFF, 0, "SMP_ACCOUNTS keeps all 32 bits");
  write_smp_accounts(env, 0);
  env.write(DESK, reg::SESSION_MODE + 4, 3);
  check_read(DESK, reg::SESSION_MODE + 4, 3, 0, "SESSION_MODE 3 reads back");
  expect(env, 1, new_order(1, 0, 5, 1), RSN_SESSION_MODE, "mode 3 acts as inhibited");
  env.write(DESK, reg::SESSION_MODE + 4, 0);

  // Tenant windows: account a belongs to tenant a mod 8
  uint32_t qty_off = 0x18;
  check_read(SAFETY, reg::TENANT_BASE + 3 * reg::TENANT_STRIDE + 11 * 0x40 + qty_off, s.max_qty, 0,
             "account 11 through tenant 3");
  check_read(SAFETY, reg::TENANT_BASE + 4 * reg::TENANT_STRIDE + 11 * 0x40 + qty_off, 0, 2,
             "account 11 through tenant 4");
  env.write(DESK, reg::TENANT_BASE + 3 * reg::TENANT_STRIDE + 11 * 0x40 + qty_off, 1);
  check_read(DESK, reg::ACCOUNT_BASE + 11 * 0x40 + qty_off, s.max_qty, 0, "account 11 after a window write");

  // Open notional read as one value
  Msg m = new_order(11, 0, 7);
  expect(env, 11, m, RSN_NONE, "order on account 11");
  env.wait_quiet(4000);
  env.model->settle(env.cycle);
  uint64_t want = env.model->open_buy_notional(11);
  uint32_t lo = env.read(DESK, reg::ACCOUNT_BASE + 11 * 0x40 + 0x28);
  uint32_t hi = env.read(DESK, reg::ACCOUNT_BASE + 11 * 0x40 + 0x2C);
  if ((uint64_t(hi) << 32 | lo) != want)
    report.fail(env.cycle, "open buy notional of account 11 reads %llu, model %llu",
                (unsigned long long)(uint64_t(hi) << 32 | lo), (unsigned long long)want);

  // Table command errors
  uint32_t data[8] = {};
  if (env.table_write(DESK, TABLE_SMP, 100, data)) report.fail(env.cycle, "table 3 write without error");
  readback_ladders(env, {100, 4095});
  if (env.table_read(DESK, TABLE_SLOT, kSlots, data)) report.fail(env.cycle, "slot index 8192 read without error");
  if (env.table_write(SAFETY, TABLE_SYMBOL, 5, data)) report.fail(env.cycle, "safety table write without error");
  bool ok = env.table_read(SAFETY, TABLE_SLOT, 11, data);
  env.model->check_table_read(TABLE_SLOT, 11, data, !ok, env.cycle);

  // Ring select is held per port
  env.write(DESK, reg::TRIP, 9);
  env.run(20);
  env.write(DESK, reg::RING_BASE + 4, 0);
  env.write(SAFETY, reg::RING_BASE + 4, 5);
  check_read(DESK, reg::RING_BASE + 4, 0, 0, "desk RING_SELECT");
  check_read(SAFETY, reg::RING_BASE + 4, 5, 0, "safety RING_SELECT");
  finish_with_ring(env);
}

// Back-to-back pairs on one slot or account where the first is rejected, and replaces at the notional limit

void scenario_pairs(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  int slot = 20;
  int account = slot_account(slot);
  uint32_t price = symbol_price(slot_symbol(slot));
  write_slot(env, slot, account, slot_symbol(slot), 100, 100, 0);

  // Sends the pair in consecutive cycles and checks both
  auto pair = [&](int port_a, const Msg& a, int reason_a, int port_b, const Msg& b, const char* what) {
    int ia = env.send(port_a, a);
    int ib = env.send(port_b, b);
    env.wait_quiet(4000);
    char label[96];
    std::snprintf(label, sizeof label, "%s: first", what);
    expect_reason(env, env.model->sent[ia], reason_a, label);
    std::snprintf(label, sizeof label, "%s: second", what);
    expect_reason(env, env.model->sent[ib], RSN_NONE, label);
    const Sent& sb = env.model->sent[ib];
    if (sb.responded && sb.rsp.kind == RSP_ACK) dc(env, DC_EXCH_REJECT, b, sb.rsp.token, b.price, b.qty);
  };
  pair(1, new_order(slot, 0, 101), RSN_SLOT_LIMIT, 1, new_order(slot, 0, 100), "SLOT_LIMIT then the full limit");
  pair(1, new_order(slot, 1, s.max_qty + 1), RSN_MAX_QTY, 1, new_order(slot, 1, 100), "MAX_QTY then the full limit");
  pair(1, new_order(slot, 0, 50, 0, 20000), RSN_COLLAR, 1, new_order(slot, 0, 100), "COLLAR then the full limit");

  // A port without rate or quota in front of a port that trades
  uint32_t base = reg::PORT_BASE + 2 * reg::PORT_STRIDE;
  env.write(DESK, base + 0x04, 0);
  env.write(DESK, base + 0x08, 0);
  env.run(4);
  pair(2, new_order(slot, 0, 60), RSN_PORT_RATE, 3, new_order(slot, 0, 100), "PORT_RATE then the full limit");
  env.write(DESK, base + 0x04, s.port_rate);
  env.write(DESK, base + 0x08, s.port_depth);
  env.write(DESK, base + 0x14, 0);
  env.run(200);
  pair(2, new_order(slot, 0, 60), RSN_QUOTA, 3, new_order(slot, 0, 100), "QUOTA then the full limit");
  env.write(DESK, base + 0x14, s.quota);

  // The account's buy limit just above ten lots
  uint32_t acct = reg::ACCOUNT_BASE + account * reg::ACCOUNT_STRIDE;
  write64(env, acct + 0x00, uint64_t(price) * 10 + 9);
  pair(4, new_order(slot, 0, 11), RSN_ACCOUNT_LIMIT, 4, new_order(slot, 0, 10), "ACCOUNT_LIMIT then the full limit");

  // Replaces that raise only the price, or lower the quantity but raise the notional
  Msg o = new_order(slot, 0, 10);
  uint64_t t = place(env, 4, o, "ten lots at the account limit");
  dc(env, DC_ACK, o, t, o.price, o.qty);
  expect(env, 4, replace_of(o, t, price + 1, 10), RSN_ACCOUNT_LIMIT, "replace up in price only");
  expect(env, 4, replace_of(o, t, price + 1, 9), RSN_ACCOUNT_LIMIT, "replace down in quantity, up in notional");
  expect(env, 4, replace_of(o, t, price, 9), RSN_NONE, "replace down in quantity at the same price");
  readback(env, t, slot);
  write64(env, acct + 0x00, s.buy_limit);
  finish_with_ring(env);
}

// Watchdogs of the control ports, the feeds and an echo stream

void scenario_watchdogs(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  auto heartbeats = [&](int port, int cycles) {
    for (int i = 0; i < cycles / 100; i++) {
      if (port >= 0) env.write(port, reg::HEARTBEAT, 1);
      env.run(100);
    }
  };

  report.info("safety port silent while the desk keeps its heartbeat");
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 16, 400);
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 17, 400);
  heartbeats(DESK, 800);
  expect_scope(env, kScopeGlobal, SCOPE_TRIPPED, "safety watchdog expired");
  two_key_reset(env, kScopeGlobal);
  expect_scope(env, kScopeGlobal, SCOPE_TRIPPED, "reset refused while the safety port is silent");
  env.write(SAFETY, reg::HEARTBEAT, 1);
  env.run(8);
  two_key_reset(env, kScopeGlobal);
  expect_scope(env, kScopeGlobal, SCOPE_CANCEL_ONLY, "reset after the safety heartbeat");
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 16, 0);
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 17, 0);
  arm(env, kScopeGlobal);

  report.info("desk port silent while the safety port keeps its heartbeat");
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 16, 400);
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 17, 400);
  heartbeats(SAFETY, 800);
  expect_scope(env, kScopeGlobal, SCOPE_TRIPPED, "desk watchdog expired");
  two_key_reset(env, kScopeGlobal);
  expect_scope(env, kScopeGlobal, SCOPE_TRIPPED, "reset refused while the desk port is silent");
  env.write(DESK, reg::HEARTBEAT, 1);
  env.run(8);
  two_key_reset(env, kScopeGlobal);
  expect_scope(env, kScopeGlobal, SCOPE_CANCEL_ONLY, "reset after the desk heartbeat");
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 16, 0);
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 17, 0);
  arm(env, kScopeGlobal);

  report.info("every strategy port silent");
  for (int p = 0; p < kPorts; p++) env.write(DESK, reg::WATCHDOG_BASE + 4 * p, 200);
  env.run(400);
  for (int p = 0; p < kPorts; p++) expect_scope(env, scope_of_port(p), SCOPE_TRIPPED, "port watchdog expired");
  for (int p = 0; p < kPorts; p++) env.write(DESK, reg::WATCHDOG_BASE + 4 * p, 0);
  for (int p = 0; p < kPorts; p++) {
    two_key_reset(env, scope_of_port(p));
    arm(env, scope_of_port(p));
  }

  report.info("reference-price feed silent");
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 23, 300);
  env.run(500);
  expect_scope(env, kScopeGlobal, SCOPE_TRIPPED, "price watchdog expired");
  env.send_px_heartbeat();
  env.run(20);
  two_key_reset(env, kScopeGlobal);
  expect_scope(env, kScopeGlobal, SCOPE_CANCEL_ONLY, "reset after a price heartbeat");
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 23, 0);
  arm(env, kScopeGlobal);

  report.info("drop-copy feed silent");
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 18, 300);
  env.run(500);
  expect_scope(env, kScopeGlobal, SCOPE_TRIPPED, "drop-copy watchdog expired");
  DcRecord hb;
  hb.type = DC_HEARTBEAT;
  env.send_dropcopy(hb);
  env.run(20);
  two_key_reset(env, kScopeGlobal);
  expect_scope(env, kScopeGlobal, SCOPE_CANCEL_ONLY, "reset after a drop-copy heartbeat");
  env.write(DESK, reg::WATCHDOG_BASE + 4 * 18, 0);
  arm(env, kScopeGlobal);

  for (int k = 0; k < kSessions; k++) {
    report.info("echo of session %d late while a message is in flight", k);
    env.write(DESK, reg::WATCHDOG_BASE + 4 * (19 + k), 300);
    env.run(600);
    expect_scope(env, scope_of_session(k), SCOPE_ARMED, "nothing in flight, no expiry");
    env.sessions[k].faults.push_back(ECHO_DELAYED);
    expect(env, 1, new_order(1, 0, 1, k), RSN_NONE, "order on the session");
    env.run(600);
    expect_scope(env, scope_of_session(k), SCOPE_TRIPPED, "echo watchdog expired");
    env.wait_quiet(4000);
    two_key_reset(env, scope_of_session(k));
    expect_scope(env, scope_of_session(k), SCOPE_CANCEL_ONLY, "reset after the late echo");
    env.write(DESK, reg::WATCHDOG_BASE + 4 * (19 + k), 0);
    arm(env, scope_of_session(k));
  }
  finish_with_ring(env);
}

// A drop-copy record against a strategy decision a few cycles either side of its lane decision

void scenario_dc_timing(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  int slot = 25;
  write_slot(env, slot, slot_account(slot), slot_symbol(slot), 100, 100, 0);
  report.info("offset = decision of the second order less the record's last beat");
  for (int delay = 0; delay < 24; delay++) {
    Msg a = new_order(slot, 0, 100);
    uint64_t ta = place(env, 9, a, "order filling the slot");
    dc(env, DC_ACK, a, ta, a.price, a.qty);
    expect(env, 9, cancel_of(ta, 0), RSN_NONE, "cancel");
    env.wait_quiet(2000);

    // The cancel confirmation frees the slot; the second order races it
    DcRecord r;
    r.type = DC_CANCELLED;
    r.solicited = 1;
    r.session = 0;
    r.side = 0;
    r.symbol = a.symbol;
    r.token = ta;
    env.send_dropcopy(r, 20);
    env.run(uint64_t(delay));
    Msg b = new_order(slot, 0, 50);
    int id = env.send(10, b);
    env.wait_quiet(4000);
    const Sent& sb = env.model->sent[id];
    int64_t offset = int64_t(sb.decision_cycle) - int64_t(env.last_dropcopy_cycle);
    report.info("  offset %3lld: %s", (long long)offset, sb.rsp.kind == RSP_ACK ? "ack" : reason_name(sb.rsp.reason));
    if (sb.rsp.kind == RSP_ACK) dc(env, DC_EXCH_REJECT, b, sb.rsp.token, b.price, b.qty);
  }
  finish_with_ring(env);
}

// Fills while a replace is pending, at the edges of the price and quantity rules

void scenario_fill_during_replace(Env& env) {
  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;
  disable_exchange(env);
  struct Case {
    int side;
    int new_price_offset;
    uint32_t new_qty;
    int fill_price_offset;
    uint32_t fill_qty;
    const char* what;
  } cases[] = {
      {1, 2, 10, 0, 1, "sell, replace up in price, fill at the old price"},
      {1, -2, 20, -2, 1, "sell, replace down in price, fill at the new price"},
      {0, 2, 10, 2, 1, "buy, replace up in price, fill at the new price"},
      {0, -2, 20, 0, 1, "buy, replace down in price, fill at the old price"},
      {1, 0, 10, 0, 16, "sell, replace down in quantity, fill above the new quantity"},
      {0, 0, 30, 0, 25, "buy, replace up in quantity, fill above the old quantity"},
  };
  // Each case has a slot, account and port of its own, so one trip does not hide the next case
  int slot = 26;
  for (const auto& c : cases) {
    report.info("%s", c.what);
    int port = slot - 16;
    Msg o = new_order(slot, c.side, 16);
    uint64_t t = place(env, port, o, "order");
    dc(env, DC_ACK, o, t, o.price, o.qty);
    expect(env, port, replace_of(o, t, o.price + c.new_price_offset, c.new_qty), RSN_NONE, "replace");
    dc(env, DC_FILL, o, t, o.price + c.fill_price_offset, c.fill_qty, c.fill_qty);
    readback(env, t, slot);
    expect_scope(env, scope_of_account(slot_account(slot)), SCOPE_ARMED, "no anomaly");
    dc(env, DC_REPLACE_REJECT, o, t, o.price + c.new_price_offset, c.new_qty);
    if (c.fill_qty < o.qty) dc(env, DC_CANCELLED, o, t, o.price, o.qty, 0, 0);
    readback(env, t, slot);
    slot++;
  }
  finish_with_ring(env);
}

// Kill bound with messages of the tripped scope waiting in a held egress FIFO

struct QueuedMessage {
  int id = -1;
  int port = 0;
  int account = 0;
  bool cancel = false;
  bool closed = false;
};

// Cause of a queued round's trip
enum QueuedCause { QUEUED_WRITE, QUEUED_MISMATCH, QUEUED_OVERFILL, QUEUED_DEADLINE };

struct QueuedTrip {
  int kind = QUEUED_WRITE;
  int trip_port = DESK;
  int latency = 0;
  int silent_session = 3;
  uint32_t ack_timeout = 0;

  // A missed deadline comes when the wheel's walk reaches the timer's bucket, so its cycle is learned from a
  // first round, and later orders are sent in the same phase of the 256-cycle buckets
  bool calibrated = false;
  uint64_t first_send = 0;
  uint64_t report_delay = 0;
  std::map<int, int64_t> correction;

  bool lane() const { return kind != QUEUED_WRITE; }
  int cause() const {
    if (kind == QUEUED_MISMATCH) return CAUSE_DC_FIELD_MISMATCH;
    if (kind == QUEUED_OVERFILL) return CAUSE_DC_OVERFILL;
    if (kind == QUEUED_DEADLINE) return CAUSE_DC_ACK_DEADLINE;
    return trip_port == DESK ? CAUSE_MANUAL_DESK : CAUSE_MANUAL_SAFETY;
  }
};

// Measures the cycles from posting a write to its acceptance, with a HEARTBEAT write
int trip_write_latency(Env& env, int port) {
  uint64_t posted = env.cycle;
  auto probe = env.post_write(port, reg::HEARTBEAT, 1);
  env.run_until([&] { return probe->done; }, 1000, "latency probe write");
  env.run(4);
  return int(probe->accept_cycle - posted);
}

// Measures the cycles from posting a drop-copy record to its lane decision, with a HEARTBEAT record
int dropcopy_latency(Env& env) {
  uint64_t posted = env.cycle;
  uint64_t before = env.last_dropcopy_cycle;
  DcRecord probe;
  probe.type = DC_HEARTBEAT;
  env.send_dropcopy(probe);
  env.run_until([&] { return env.last_dropcopy_cycle != before; }, 1000, "drop-copy latency probe");
  env.run(4);
  return int(env.last_dropcopy_cycle + env.model->dc_latency - posted);
}

// Fills the held session with eight messages, trips the scope and releases the session at the offset from the
// cause. Returns the offset reached, or INT32_MIN when the round could not be measured.
int queued_round(Env& env, int scope, int session, int other_session, int offset, QueuedTrip& how) {
  bool by_port = scope < kScopeAccountBase;
  bool by_account = scope >= kScopeAccountBase && scope < kScopeSessionBase;
  int victim_port = by_port ? scope : 3;
  int victim_slot = by_account ? scope - kScopeAccountBase : 10;
  int other_port = by_port ? (scope + 1) % kPorts : 4;
  int other_slot = by_account ? (victim_slot + 1) % kAccounts : 12;
  auto in_scope = [&](int port, int account) {
    if (by_port) return port == scope;
    if (by_account) return scope_of_account(account) == scope;
    return true;
  };
  env.model->settle(env.cycle);
  size_t trips_before = env.model->predicted_trips.size();

  // Place the order that the queued cancel names
  Msg target = new_order(victim_slot, 0, 5, session);
  uint64_t target_token = place(env, victim_port, target, "order for the queued cancel");

  // Start the order whose deadline will be missed, in the bucket phase of the first round
  uint64_t deadline_start = 0;
  if (how.kind == QUEUED_DEADLINE) {
    if (how.calibrated) env.run((256 - (env.cycle - how.first_send) % 256) % 256);
    uint64_t sent_at = env.cycle;
    const Sent& lost = transact(env, victim_port, new_order(victim_slot + 32, 1, 1, how.silent_session));
    expect_reason(env, lost, RSN_NONE, "order the exchange never answers");
    env.run_until([&] { return lost.egressed; }, 1000, "start of the unanswered order");
    if (!lost.egressed) return INT32_MIN;
    deadline_start = lost.egress_start;
    if (!how.calibrated) how.first_send = sent_at;
    report.info("[%8llu] unanswered order of %s sent in cycle %llu, started in cycle %llu, due in cycle %llu",
                (unsigned long long)env.cycle, scope_name(scope).c_str(), (unsigned long long)sent_at,
                (unsigned long long)deadline_start, (unsigned long long)(deadline_start + how.ack_timeout));

    // Fill the FIFO just before the due time, so that the held head's own deadline falls well after the round
    uint64_t fill_at = deadline_start + how.ack_timeout - 600;
    if (env.cycle < fill_at) env.run(fill_at - env.cycle);
  }

  // Fill the held FIFO, spaced so that the lane writes them in this order
  env.sessions[session].egress.hold = true;
  struct Plan {
    int port;
    int slot;
    bool cancel;
  } plan[] = {
      {victim_port, victim_slot, false}, {victim_port, victim_slot + 32, false}, {other_port, other_slot, false},
      {victim_port, victim_slot, false}, {victim_port, victim_slot, true},       {victim_port, victim_slot + 32, false},
      {other_port, other_slot + 32, false}, {victim_port, victim_slot, false},
  };
  std::vector<QueuedMessage> queued;
  for (const auto& p : plan) {
    QueuedMessage q;
    q.port = p.port;
    q.cancel = p.cancel;
    q.account = p.cancel ? target.account : slot_account(p.slot);
    q.closed = in_scope(q.port, q.account);
    q.id = env.send(p.port, p.cancel ? cancel_of(target_token, session) : new_order(p.slot, 1, 3, session));
    queued.push_back(q);
    env.run(40);
  }
  env.run(200);

  // Only the head has started, so only its ack has come back
  for (size_t n = 0; n < queued.size(); n++) {
    const Sent& s = env.model->sent[queued[n].id];
    bool want = n == 0;
    if (s.responded != want || (want && s.rsp.kind != RSP_ACK))
      report.fail(env.cycle, "entry %zu (port %d seq %u) %s before the trip, so the FIFO was not filled as planned",
                  n, s.port, s.intent.seq, s.responded ? "has a response" : "has no ack");
  }

  // A drop-copy record naming the queued cancel's order, which fails its checks
  DcRecord record;
  record.type = DC_FILL;
  record.session = target.session;
  record.side = target.side;
  record.symbol = target.symbol;
  record.token = target_token;
  record.price = target.price;
  record.qty = 1;
  record.cum = 1;
  if (how.kind == QUEUED_MISMATCH) record.symbol = target.symbol + 1;
  if (how.kind == QUEUED_OVERFILL) record.qty = record.cum = target.qty + 1;

  // Post the cause and lower the hold so that they land the offset apart
  uint64_t planned = 0;
  uint64_t release_at = 0;
  std::shared_ptr<AxilMaster::Op> trip;
  if (how.kind == QUEUED_DEADLINE) {
    if (how.calibrated) planned = deadline_start + how.report_delay + how.correction[offset];
    release_at = how.calibrated ? planned + offset : deadline_start + how.ack_timeout + 600;
    if (release_at <= env.cycle) release_at = env.cycle + 1;
    while (!env.hung && env.cycle <= release_at) {
      if (env.cycle == release_at) env.sessions[session].egress.hold = false;
      env.tick();
    }
  } else {
    planned = env.cycle + std::max(how.latency, -offset) + 2;
    uint64_t post_at = planned - how.latency;
    release_at = planned + offset;
    bool posted = false;
    while (!env.hung && (!posted || env.cycle <= release_at)) {
      if (env.cycle == post_at) {
        if (how.kind == QUEUED_WRITE) trip = env.post_write(how.trip_port, reg::TRIP, scope);
        else env.send_dropcopy(record);
        posted = true;
      }
      if (env.cycle == release_at) env.sessions[session].egress.hold = false;
      env.tick();
    }
    if (trip) env.run_until([&] { return trip->done; }, 1000, "TRIP write");
  }

  // Traffic of open scopes after the trip
  int fresh_session = by_port || by_account ? session : other_session;
  int fresh = env.send(other_port, new_order(other_slot, 0, 2, fresh_session));
  env.wait_quiet(20000);
  env.run(64);

  // Take the cause cycle from the write handshake, or from the model's trip for a lane cause
  uint64_t cause = 0;
  if (trip) {
    cause = trip->accept_cycle;
  } else {
    env.model->settle(env.cycle);
    int found = 0;
    for (size_t i = trips_before; i < env.model->predicted_trips.size(); i++) {
      const Trip& t = env.model->predicted_trips[i];
      if (t.scope == scope && t.cause == how.cause() && !found++) {
        cause = t.cycle;
        continue;
      }
      report.fail(t.cycle, "unexpected trip of %s with cause %s in the queued round", scope_name(t.scope).c_str(),
                  cause_name(t.cause));
    }
    if (!found) {
      report.fail(env.cycle, "no %s trip of %s in the queued round", cause_name(how.cause()),
                  scope_name(scope).c_str());
      return INT32_MIN;
    }
  }
  int actual = int(int64_t(release_at) - int64_t(cause));
  std::string plan_text = planned ? "planned " + std::to_string(planned) : "not predicted";
  report.info("[%8llu] %s tripped by %s in cycle %llu (%s), session %d released in cycle %llu (offset %+d)",
              (unsigned long long)env.cycle, scope_name(scope).c_str(), cause_name(how.cause()),
              (unsigned long long)cause, plan_text.c_str(), session, (unsigned long long)release_at, actual);

  // Learn where the report falls, and by how much a release ahead of it moves it
  if (how.kind == QUEUED_DEADLINE) {
    if (!how.calibrated) {
      how.report_delay = cause - deadline_start;
      how.calibrated = true;
      report.info("[%8llu] the missed deadline was reported %llu cycles after its order started",
                  (unsigned long long)env.cycle, (unsigned long long)how.report_delay);
    } else {
      how.correction[offset] += int64_t(cause) - int64_t(planned);
    }
  }

  // A lane cause reaches the kill controller one cycle earlier, so every later step moves up with it
  int lead = how.lane() ? 1 : 0;
  int64_t blocked = 4 - lead;
  int64_t marking = 3 - lead;

  // Each queued message either started before the block or was marked dead with KILLED
  int started = 0, killed = 0, open = 0;
  std::set<int64_t> stamps;
  for (size_t n = 0; n < queued.size(); n++) {
    const QueuedMessage& q = queued[n];
    const Sent& s = env.model->sent[q.id];
    const char* kind = q.cancel ? "cancel" : "order";
    if (!s.responded) {
      report.fail(env.cycle, "entry %zu: %s from port %d seq %u got no response (Response order)", n, kind, s.port,
                  s.intent.seq);
      continue;
    }
    if (!q.closed) {
      if (!s.egressed || s.rsp.kind != RSP_ACK)
        report.fail(env.cycle, "entry %zu: %s of open %s from port %d seq %u %s, expected an ack and a start", n,
                    kind, scope_name(scope_of_account(q.account)).c_str(), s.port, s.intent.seq,
                    s.egressed ? "started without an ack" : "did not start");
      open++;
      continue;
    }
    if (s.egressed) {
      uint64_t start = s.egress_start;
      if (start > cause + kKillBound)
        report.fail(start, "entry %zu: %s of %s started %llu cycles after the cause (Kill bound)", n, kind,
                    scope_name(scope).c_str(), (unsigned long long)(start - cause));
      else if (int64_t(start) >= int64_t(cause) + blocked)
        report.fail(start, "entry %zu: %s of %s started in cycle c+%llu, but egress blocks its starts from c+%lld "
                    "(Kill bound)", n, kind, scope_name(scope).c_str(), (unsigned long long)(start - cause),
                    (long long)blocked);
      if (s.rsp.kind != RSP_ACK)
        report.fail(env.cycle, "entry %zu: %s started in cycle c%+lld but got %s, expected an ack", n, kind,
                    (long long)(int64_t(start) - int64_t(cause)), reason_name(s.rsp.reason));
      started++;
      continue;
    }
    uint64_t want_token = q.cancel ? target_token : 0;
    int64_t marked = int64_t(s.decision_cycle) - int64_t(cause);

    // A register trip's stamp may also be the cycle after its marking
    bool stamp_ok = how.lane() ? marked == marking : marked >= marking && marked <= marking + 1;
    if (s.rsp.kind != RSP_REJECT || s.rsp.reason != RSN_KILLED)
      report.fail(env.cycle, "entry %zu: unsent %s of %s got %s, expected KILLED (Killed messages)", n, kind,
                  scope_name(scope).c_str(), s.rsp.kind == RSP_ACK ? "an ack" : reason_name(s.rsp.reason));
    else if (!stamp_ok)
      report.fail(env.cycle, "entry %zu: KILLED for the %s is stamped c%+lld, expected the marking cycle, c+%lld%s "
                  "(Kill bound)", n, kind, (long long)marked, (long long)marking,
                  how.lane() ? "" : (" or c+" + std::to_string(marking + 1)).c_str());
    else if (s.rsp.token != want_token)
      report.fail(env.cycle, "entry %zu: KILLED for the %s carries token 0x%llx, expected 0x%llx", n, kind,
                  (unsigned long long)s.rsp.token, (unsigned long long)want_token);
    stamps.insert(marked);
    killed++;
  }
  const Sent& after = env.model->sent[fresh];
  if (!after.responded || after.rsp.kind != RSP_ACK || !after.egressed)
    report.fail(env.cycle, "order of an open scope on session %d after the trip was not acked and sent",
                fresh_session);
  std::string marks;
  for (int64_t m : stamps) marks += " c" + std::string(m >= 0 ? "+" : "") + std::to_string(m);
  report.info("[%8llu] offset %+d: %d of the scope started before the block, %d KILLED stamped%s, %d of open "
              "scopes sent", (unsigned long long)env.cycle, actual, started, killed, marks.c_str(), open);
  if (started + killed + open != int(queued.size()))
    report.fail(env.cycle, "only %d of %zu queued messages were accounted for", started + killed + open,
                queued.size());

  // Check the bound and reopen the scope
  env.model->check_kill_bound(env.cycle);
  expect_scope(env, scope, SCOPE_TRIPPED, "after the queued round");
  two_key_reset(env, scope);
  arm(env, scope);
  expect_scope(env, scope, SCOPE_ARMED, "after reset and ARM");
  return actual;
}

void scenario_kill_queued(Env& env) {
  int scope = kScopeGlobal;
  if (!parse_scope(env.opt.scope, &scope) || scope == kScopeGlobal) {
    report.fail(0, "kill-queued needs --scope=port:P, account:A or session:S, not %s", env.opt.scope.c_str());
    return;
  }
  QueuedTrip how;
  const std::string& fault = env.opt.fault;
  if (fault == "mismatch") how.kind = QUEUED_MISMATCH;
  else if (fault == "overfill") how.kind = QUEUED_OVERFILL;
  else if (fault == "deadline") how.kind = QUEUED_DEADLINE;
  else if (!fault.empty()) {
    report.fail(0, "unknown --fault=%s for kill-queued, expected mismatch, overfill or deadline", fault.c_str());
    return;
  }
  bool by_account = scope >= kScopeAccountBase && scope < kScopeSessionBase;
  if (how.lane() && !by_account) {
    report.fail(0, "kill-queued with --fault=%s trips an account, not %s", fault.c_str(), env.opt.scope.c_str());
    return;
  }
  int session = 1;
  if (scope >= kScopeSessionBase) session = scope - kScopeSessionBase;
  else if (env.opt.stall_session >= 0) session = env.opt.stall_session;
  int other_session = (session + 1) % kSessions;
  how.trip_port = scope < kScopeAccountBase ? SAFETY : DESK;
  how.silent_session = (session + 2) % kSessions;

  env.reset(8);
  Setup s;
  if (!bring_up(env, s)) return;

  // Only the order whose deadline is missed goes unanswered, on a session of its own
  if (how.kind == QUEUED_DEADLINE) {
    quiet_exchange(env);
    env.exchange.policy.silent_sessions = 1u << how.silent_session;
    how.ack_timeout = env.opt.ack_timeout ? env.opt.ack_timeout : 1500;
    if (how.ack_timeout < 1000) {
      report.fail(0, "kill-queued with --fault=deadline needs an ack timeout of at least 1000 cycles, not %u",
                  how.ack_timeout);
      return;
    }
    if (!env.opt.ack_timeout) env.write(DESK, reg::ACK_TIMEOUT, how.ack_timeout);
  } else {
    disable_exchange(env);
  }
  if (how.kind == QUEUED_WRITE) {
    how.latency = trip_write_latency(env, how.trip_port);
    report.info("[%8llu] %s, held session %d, a write is accepted %d cycles after it is posted",
                (unsigned long long)env.cycle, scope_name(scope).c_str(), session, how.latency);
  } else if (how.kind == QUEUED_DEADLINE) {
    report.info("[%8llu] %s, held session %d, ack_timeout %u, unanswered orders on session %d",
                (unsigned long long)env.cycle, scope_name(scope).c_str(), session, how.ack_timeout,
                how.silent_session);
  } else {
    how.latency = dropcopy_latency(env);
    report.info("[%8llu] %s by %s, held session %d, a drop-copy record is decided %d cycles after it is posted",
                (unsigned long long)env.cycle, scope_name(scope).c_str(), cause_name(how.cause()), session,
                how.latency);
  }

  // Release from 8 cycles before the cause to 12 after it
  const int first = -8;
  const int last = 12;
  std::vector<int> achieved;
  std::set<int> missing;
  for (int offset = first; offset <= last; offset++) missing.insert(offset);
  auto round = [&](int offset) {
    int actual = queued_round(env, scope, session, other_session, offset, how);
    if (actual == INT32_MIN) return false;
    achieved.push_back(actual);
    missing.erase(actual);

    // Stop at the first failing round, because a late start leaves the FIFO in no known state
    if (report.errors) {
      report.info("[%8llu] stopping after the failing round at offset %+d", (unsigned long long)env.cycle, actual);
      return false;
    }
    return true;
  };
  if (how.kind != QUEUED_DEADLINE) {
    for (int offset = first; offset <= last && !env.hung; offset++)
      if (!round(offset)) break;
  } else {
    // The first round releases the session after the report and learns its cycle. A report can move by a cycle
    // or two when the release comes ahead of it, so each offset is tried up to three times.
    report.info("[%8llu] first round releases the session after the report", (unsigned long long)env.cycle);
    std::map<int, int> tries;
    bool going = round(last + 1000);
    while (going && !env.hung && !missing.empty()) {
      int offset = INT32_MIN;
      for (int wanted : missing)
        if (tries[wanted] < 3) {
          offset = wanted;
          break;
        }
      if (offset == INT32_MIN) break;
      tries[offset]++;
      going = round(offset);
    }
  }
  std::string list;
  for (int a : achieved) list += (list.empty() ? "" : " ") + std::to_string(a);
  report.info("release offsets from the cause: %s", list.c_str());
  if (!report.errors && !env.hung)
    for (int offset : missing)
      report.fail(env.cycle, "no round released the session at offset %+d from the cause, so that case went "
                  "unchecked", offset);
  finish_with_ring(env);
}

}  // namespace

void directed_scenarios(std::vector<ScenarioEntry>& list) {
  list.push_back({"reasons", scenario_reasons});
  list.push_back({"lifecycle", scenario_lifecycle});
  list.push_back({"dc-anomaly", scenario_dc_anomaly});
  list.push_back({"table-full", scenario_table_full});
  list.push_back({"price-gap", scenario_price_gap});
  list.push_back({"rate-edge", scenario_rate_edge});
  list.push_back({"echo", scenario_echo});
  list.push_back({"kill-bound", scenario_kill_bound});
  list.push_back({"kill-queued", scenario_kill_queued});
  list.push_back({"same-cycle", scenario_same_cycle});
  list.push_back({"session-modes", scenario_session_modes});
  list.push_back({"backpressure", scenario_backpressure});
  list.push_back({"fairness", scenario_fairness});
  list.push_back({"ack-deadline", scenario_ack_deadline});
  list.push_back({"expired-cancel-walk", scenario_expired_cancel_walk});
  list.push_back({"wheel-laps", scenario_wheel_laps});
  list.push_back({"registers", scenario_registers});
  list.push_back({"pairs", scenario_pairs});
  list.push_back({"watchdogs", scenario_watchdogs});
  list.push_back({"dc-timing", scenario_dc_timing});
  list.push_back({"fill-during-replace", scenario_fill_during_replace});
}

}  // namespace pl
