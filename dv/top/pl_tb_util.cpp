// Harness message packing and helpers

#include <zlib.h>

#include <algorithm>
#include <cstdarg>

#include "pl_tb.h"

namespace pl {

Report report;

void Report::fail(uint64_t cycle, const char* fmt, ...) {
  errors++;
  // Print the first errors, and the first few of every kind so one flood does not hide the rest
  int& seen = kinds[fmt];
  seen++;
  if (quiet) return;
  if (errors > max_print && seen > 3) return;
  va_list args;
  va_start(args, fmt);
  std::printf("[%8llu] ERROR: ", (unsigned long long)cycle);
  std::vprintf(fmt, args);
  std::printf("\n");
  va_end(args);
  if (errors == max_print) std::printf("  (from here on, only the first 3 errors of each kind are printed)\n");
  std::fflush(stdout);
}

void Report::info(const char* fmt, ...) {
  if (quiet) return;
  va_list args;
  va_start(args, fmt);
  std::vprintf(fmt, args);
  std::printf("\n");
  va_end(args);
  std::fflush(stdout);
}

void Report::debug(const char* fmt, ...) {
  if (!verbose || quiet) return;
  va_list args;
  va_start(args, fmt);
  std::vprintf(fmt, args);
  std::printf("\n");
  va_end(args);
}

std::vector<uint64_t> pack_msg(const Msg& m) {
  std::vector<uint64_t> beats;
  uint64_t b0 = uint64_t(m.type & 0xF) | (uint64_t(m.session & 0xF) << 8) | (uint64_t(m.seq) << 32);
  if (m.type == MSG_HEARTBEAT) {
    beats.push_back(MSG_HEARTBEAT);
    return beats;
  }
  if (m.type == MSG_NEW || m.type == MSG_REPLACE) {
    b0 |= (uint64_t(m.side & 1) << 12) | (uint64_t(m.account & 0xFF) << 16);
    beats.push_back(b0);
    beats.push_back(uint64_t(m.client_id) | (uint64_t(m.slot & 0xFFFF) << 32) | (uint64_t(m.symbol & 0xFFFF) << 48));
    beats.push_back(uint64_t(m.price) | (uint64_t(m.qty) << 32));
    beats.push_back(m.type == MSG_NEW ? m.token : (m.token & kTokenMask));
    return beats;
  }
  beats.push_back(b0);
  beats.push_back(m.token & kTokenMask);
  return beats;
}

Msg unpack_msg(const std::vector<uint64_t>& beats) {
  Msg m;
  if (beats.empty()) return m;
  uint64_t b0 = beats[0];
  m.type = b0 & 0xF;
  m.session = (b0 >> 8) & 0xF;
  m.side = (b0 >> 12) & 1;
  m.account = (b0 >> 16) & 0xFF;
  m.seq = (b0 >> 32) & 0xFFFF;
  if ((m.type == MSG_NEW || m.type == MSG_REPLACE) && beats.size() >= 4) {
    m.client_id = beats[1] & 0xFFFFFFFF;
    m.slot = (beats[1] >> 32) & 0xFFFF;
    m.symbol = (beats[1] >> 48) & 0xFFFF;
    m.price = beats[2] & 0xFFFFFFFF;
    m.qty = beats[2] >> 32;
    m.token = beats[3];
  } else if (beats.size() >= 2) {
    m.token = beats[1];
  }
  return m;
}

Response unpack_response(const std::vector<uint64_t>& beats) {
  Response r;
  if (beats.size() != 2) {
    r.well_formed = false;
    if (beats.empty()) return r;
  }
  uint64_t b0 = beats[0];
  r.kind = b0 & 0xF;
  r.type = (b0 >> 4) & 0xF;
  r.reason = (b0 >> 8) & 0xFF;
  r.seq = (b0 >> 16) & 0xFFFF;
  r.stamp = b0 >> 32;
  if (beats.size() > 1) {
    r.token = beats[1] & kTokenMask;
    if (beats[1] >> 48) r.well_formed = false;
  }
  return r;
}

std::vector<uint64_t> pack_dc(const DcRecord& r) {
  std::vector<uint64_t> beats(4);
  beats[0] = uint64_t(r.type & 0xF) | (uint64_t(r.session & 0x3) << 8) | (uint64_t(r.side & 1) << 12) |
             (uint64_t(r.solicited & 1) << 13) | (uint64_t(r.symbol & 0xFFF) << 48);
  beats[1] = r.token & kTokenMask;
  beats[2] = uint64_t(r.price) | (uint64_t(r.qty) << 32);
  beats[3] = r.cum;
  return beats;
}

std::vector<uint64_t> pack_px(const PxRecord& r) {
  std::vector<uint64_t> beats(2);
  beats[0] = uint64_t(r.type & 0xF) | (uint64_t(r.symbol & 0xFFF) << 16) | (uint64_t(r.seq) << 32);
  beats[1] = r.price;
  return beats;
}

TripRecord unpack_trip(const uint32_t words[4]) {
  TripRecord t;
  t.serial = words[0] & 0xFF;
  t.scope = (words[0] >> 8) & 0x3F;
  t.cause = (words[0] >> 16) & 0xFF;
  t.kind = (words[0] >> 24) & 0xFF;
  t.detail = words[1];
  t.tod = uint64_t(words[2]) | (uint64_t(words[3]) << 32);
  return t;
}

uint32_t crc_of(const std::vector<uint64_t>& beats) {
  std::vector<uint8_t> bytes;
  for (uint64_t b : beats)
    for (int k = 0; k < 8; k++) bytes.push_back((b >> (8 * k)) & 0xFF);
  return crc32(crc32(0L, Z_NULL, 0), bytes.data(), bytes.size());
}

const char* reason_name(int reason) {
  switch (reason) {
    case RSN_NONE: return "NONE";
    case RSN_BAD_TYPE: return "BAD_TYPE";
    case RSN_BAD_LENGTH: return "BAD_LENGTH";
    case RSN_SEQ_DUPLICATE: return "SEQ_DUPLICATE";
    case RSN_SEQ_GAP: return "SEQ_GAP";
    case RSN_BAD_RESERVED: return "BAD_RESERVED";
    case RSN_BAD_SESSION: return "BAD_SESSION";
    case RSN_BAD_ACCOUNT: return "BAD_ACCOUNT";
    case RSN_BAD_SLOT: return "BAD_SLOT";
    case RSN_BAD_SYMBOL: return "BAD_SYMBOL";
    case RSN_ZERO_QTY: return "ZERO_QTY";
    case RSN_KILLED: return "KILLED";
    case RSN_SESSION_MODE: return "SESSION_MODE";
    case RSN_SLOT_OWNER: return "SLOT_OWNER";
    case RSN_RESTRICTED: return "RESTRICTED";
    case RSN_NO_PRICE: return "NO_PRICE";
    case RSN_COLLAR: return "COLLAR";
    case RSN_MAX_QTY: return "MAX_QTY";
    case RSN_MAX_NOTIONAL: return "MAX_NOTIONAL";
    case RSN_UNKNOWN_ORDER: return "UNKNOWN_ORDER";
    case RSN_NOT_OWNER: return "NOT_OWNER";
    case RSN_ORDER_MISMATCH: return "ORDER_MISMATCH";
    case RSN_ORDER_STATE: return "ORDER_STATE";
    case RSN_BELOW_FILLED: return "BELOW_FILLED";
    case RSN_SLOT_LIMIT: return "SLOT_LIMIT";
    case RSN_ACCOUNT_LIMIT: return "ACCOUNT_LIMIT";
    case RSN_PORT_RATE: return "PORT_RATE";
    case RSN_ACCOUNT_RATE: return "ACCOUNT_RATE";
    case RSN_QUOTA: return "QUOTA";
    case RSN_TABLE_FULL: return "TABLE_FULL";
    case RSN_SELF_MATCH: return "SELF_MATCH";
    case RSN_SELF_MATCH_DEPTH: return "SELF_MATCH_DEPTH";
    case RSN_MEMORY_ERROR: return "MEMORY_ERROR";
    default: return "?";
  }
}

const char* cause_name(int cause) {
  static const char* names[] = {"NONE", "MANUAL_DESK", "MANUAL_SAFETY", "WDOG_PORT", "WDOG_DESK",
                                "WDOG_SAFETY", "WDOG_DROPCOPY", "WDOG_ECHO", "WDOG_REFPRICE",
                                "ECHO_MISMATCH", "ECHO_MISSING", "ECHO_EXTRA", "DC_UNKNOWN_TOKEN",
                                "DC_FIELD_MISMATCH", "DC_OVERFILL", "DC_ACK_DEADLINE", "MEMORY_ERROR"};
  return (cause >= 0 && cause < 17) ? names[cause] : "?";
}

const char* type_name(int type) {
  static const char* names[] = {"none", "new", "replace", "cancel", "heartbeat", "gate-cancel"};
  return (type >= 0 && type < 6) ? names[type] : "bad";
}

int scope_of_port(int p) { return p; }
int scope_of_account(int a) { return kScopeAccountBase + a; }
int scope_of_session(int s) { return kScopeSessionBase + s; }

std::string scope_name(int scope) {
  char text[32];
  if (scope < kScopeAccountBase)
    std::snprintf(text, sizeof text, "port:%d", scope);
  else if (scope < kScopeSessionBase)
    std::snprintf(text, sizeof text, "account:%d", scope - kScopeAccountBase);
  else if (scope < kScopeGlobal)
    std::snprintf(text, sizeof text, "session:%d", scope - kScopeSessionBase);
  else if (scope == kScopeGlobal)
    std::snprintf(text, sizeof text, "global");
  else
    std::snprintf(text, sizeof text, "scope%d", scope);
  return text;
}

bool parse_scope(const std::string& text, int* scope) {
  if (text == "global") {
    *scope = kScopeGlobal;
    return true;
  }
  size_t colon = text.find(':');
  if (colon == std::string::npos) return false;
  std::string kind = text.substr(0, colon);
  int index = std::atoi(text.c_str() + colon + 1);
  if (kind == "port" && index >= 0 && index < kPorts) *scope = index;
  else if (kind == "account" && index >= 0 && index < kAccounts) *scope = kScopeAccountBase + index;
  else if (kind == "session" && index >= 0 && index < kSessions) *scope = kScopeSessionBase + index;
  else return false;
  return true;
}

uint64_t percentile(std::vector<uint64_t> values, double pct) {
  if (values.empty()) return 0;
  std::sort(values.begin(), values.end());
  size_t rank = size_t(pct / 100.0 * values.size() + 0.999999);
  if (rank < 1) rank = 1;
  if (rank > values.size()) rank = values.size();
  return values[rank - 1];
}

}  // namespace pl
