// Top-level harness definitions

#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../../include/pl_regs.h"

namespace pl {

// Block sizes and codes, as in the specification
constexpr int kPorts = 16;
constexpr int kSessions = 4;
constexpr int kAccounts = 32;
constexpr int kSlots = 8192;
constexpr int kSymbols = 4096;
constexpr int kHandles = 16384;
constexpr int kLanes = 2;
constexpr int kLaneHandles = kHandles / kLanes;
constexpr int kScopes = 53;
constexpr int kWatchdogs = 24;
constexpr int kScopeAccountBase = 16;
constexpr int kScopeSessionBase = 48;
constexpr int kScopeGlobal = 52;
constexpr int kResponseCredits = 8;
constexpr int kSessionCredits = 8;
constexpr int kInflightDepth = 64;
constexpr int kRingDepth = 256;
constexpr int kKillBound = 8;
constexpr uint64_t kTokenMask = (1ULL << 48) - 1;
constexpr int kSmpLevelsMax = 8;

enum MsgType { MSG_NONE = 0, MSG_NEW = 1, MSG_REPLACE = 2, MSG_CANCEL = 3, MSG_HEARTBEAT = 4, MSG_GATE_CANCEL = 5 };
enum RspKind { RSP_ACK = 1, RSP_REJECT = 2 };

enum Reason {
  RSN_NONE = 0x00,
  RSN_BAD_TYPE = 0x01,
  RSN_BAD_LENGTH = 0x02,
  RSN_SEQ_DUPLICATE = 0x03,
  RSN_SEQ_GAP = 0x04,
  RSN_BAD_RESERVED = 0x05,
  RSN_BAD_SESSION = 0x06,
  RSN_BAD_ACCOUNT = 0x07,
  RSN_BAD_SLOT = 0x08,
  RSN_BAD_SYMBOL = 0x09,
  RSN_ZERO_QTY = 0x0A,
  RSN_KILLED = 0x10,
  RSN_SESSION_MODE = 0x11,
  RSN_SLOT_OWNER = 0x12,
  RSN_RESTRICTED = 0x13,
  RSN_NO_PRICE = 0x14,
  RSN_COLLAR = 0x15,
  RSN_MAX_QTY = 0x16,
  RSN_MAX_NOTIONAL = 0x17,
  RSN_UNKNOWN_ORDER = 0x20,
  RSN_NOT_OWNER = 0x21,
  RSN_ORDER_MISMATCH = 0x22,
  RSN_ORDER_STATE = 0x23,
  RSN_BELOW_FILLED = 0x24,
  RSN_SLOT_LIMIT = 0x25,
  RSN_ACCOUNT_LIMIT = 0x26,
  RSN_PORT_RATE = 0x27,
  RSN_ACCOUNT_RATE = 0x28,
  RSN_QUOTA = 0x29,
  RSN_TABLE_FULL = 0x2A,
  RSN_SELF_MATCH = 0x2B,
  RSN_SELF_MATCH_DEPTH = 0x2C,
  RSN_MEMORY_ERROR = 0x2D
};

enum DcType {
  DC_ACK = 1,
  DC_EXCH_REJECT = 2,
  DC_FILL = 3,
  DC_CANCELLED = 4,
  DC_REPLACED = 5,
  DC_CANCEL_REJECT = 6,
  DC_REPLACE_REJECT = 7,
  DC_HEARTBEAT = 8
};

enum ScopeState { SCOPE_ARMED = 0, SCOPE_TRIPPED = 1, SCOPE_CANCEL_ONLY = 2 };
enum SessionMode { MODE_LIVE = 0, MODE_CANCEL_ONLY = 1, MODE_INHIBITED = 2 };

enum Cause {
  CAUSE_NONE = 0x00,
  CAUSE_MANUAL_DESK = 0x01,
  CAUSE_MANUAL_SAFETY = 0x02,
  CAUSE_WDOG_PORT = 0x03,
  CAUSE_WDOG_DESK = 0x04,
  CAUSE_WDOG_SAFETY = 0x05,
  CAUSE_WDOG_DROPCOPY = 0x06,
  CAUSE_WDOG_ECHO = 0x07,
  CAUSE_WDOG_REFPRICE = 0x08,
  CAUSE_ECHO_MISMATCH = 0x09,
  CAUSE_ECHO_MISSING = 0x0A,
  CAUSE_ECHO_EXTRA = 0x0B,
  CAUSE_DC_UNKNOWN_TOKEN = 0x0C,
  CAUSE_DC_FIELD_MISMATCH = 0x0D,
  CAUSE_DC_OVERFILL = 0x0E,
  CAUSE_DC_ACK_DEADLINE = 0x0F,
  CAUSE_MEMORY_ERROR = 0x10
};

// Causes that a lane presents in its decision cycle, one cycle ahead of the others
inline bool lane_cause(int cause) { return cause >= CAUSE_DC_UNKNOWN_TOKEN && cause <= CAUSE_DC_ACK_DEADLINE; }

// Register map, byte offsets
namespace reg {
constexpr uint32_t ID = 0x0000;
constexpr uint32_t VERSION = 0x0004;
constexpr uint32_t STATUS = 0x0008;
constexpr uint32_t HEARTBEAT = 0x0010;
constexpr uint32_t NONCE = 0x0014;
constexpr uint32_t RESET_KEY = 0x0018;
constexpr uint32_t TRIP = 0x001C;
constexpr uint32_t ARM = 0x0020;
constexpr uint32_t RESET_WINDOW = 0x0024;
constexpr uint32_t ECHO_TIMEOUT = 0x0028;
constexpr uint32_t ACK_TIMEOUT = 0x002C;
constexpr uint32_t WALK_TIMEOUT = 0x0030;
constexpr uint32_t ERROR_ADDR = 0x0034;
constexpr uint32_t EPOCH = PL_REG_EPOCH;
constexpr uint32_t SMP_ACCOUNTS = 0x003C;
constexpr uint32_t SESSION_MODE = 0x0040;
constexpr uint32_t KILL_ACTION = 0x0060;
constexpr uint32_t SCOPE_STATE = 0x0070;
constexpr uint32_t TABLE_CMD = 0x0100;
constexpr uint32_t TABLE_INDEX = 0x0104;
constexpr uint32_t TABLE_DATA = 0x0120;
constexpr uint32_t PORT_BASE = 0x0200;
constexpr uint32_t PORT_STRIDE = 0x0020;
constexpr uint32_t WATCHDOG_BASE = 0x0400;
constexpr uint32_t ACCOUNT_BASE = 0x0800;
constexpr uint32_t ACCOUNT_STRIDE = 0x0040;
constexpr uint32_t PORT_STATS_BASE = 0x1000;
constexpr uint32_t PORT_STATS_STRIDE = 0x0020;
constexpr uint32_t SESSION_STATS_BASE = 0x1200;
constexpr uint32_t SESSION_STATS_STRIDE = 0x0020;
constexpr uint32_t RING_BASE = 0x1300;
constexpr uint32_t RING_LOST = PL_REG_RING_LOST;
constexpr uint32_t LANE_OPS = PL_REG_LANE_OPS(0);
constexpr uint32_t LANE_PAIRED = PL_REG_LANE_PAIRED;
constexpr uint32_t SCRUB_INTERVAL = 0x1400;
constexpr uint32_t MEM_ERROR = 0x1404;
constexpr uint32_t MEM_ERROR_CLEAR = 0x1408;
constexpr uint32_t INJECT_INDEX = 0x140C;
constexpr uint32_t INJECT_BITS = 0x1410;
constexpr uint32_t MEM_COUNT = 0x1440;
constexpr uint32_t MEM_COUNT_STRIDE = 0x20;
constexpr uint32_t SCRUB_PASSES = 0x1480;
constexpr uint32_t TENANT_BASE = 0x4000;
constexpr uint32_t TENANT_STRIDE = 0x0800;
constexpr uint32_t BLOCK_ID = 0x504C5054;
constexpr uint32_t BLOCK_VERSION = 0x00010003;

// STATUS fields
constexpr uint32_t STATUS_INIT_DONE = PL_STATUS_INIT_DONE;
constexpr uint32_t STATUS_TRIPPED = PL_STATUS_TRIPPED;
constexpr uint32_t STATUS_WALK_ACTIVE = PL_STATUS_WALK_ACTIVE;
constexpr uint32_t STATUS_RING_OVERFLOW = PL_STATUS_RING_OVERFLOW;
constexpr uint32_t STATUS_EPOCH_SET = PL_STATUS_EPOCH_SET;
constexpr uint32_t STATUS_MEM_ERROR = 0x00000020;

// TABLE_CMD fields
constexpr uint32_t CMD_WRITE = 1u << 4;
constexpr uint32_t CMD_REPAIR = 1u << 5;
constexpr uint32_t CMD_GO = 1u << 8;
constexpr uint32_t CMD_ERROR = 1u << 9;
constexpr uint32_t CMD_MEM_ERROR = 1u << 10;
}  // namespace reg

enum Table { TABLE_SLOT = 0, TABLE_SYMBOL = 1, TABLE_ORDER = 2, TABLE_SMP = 3 };
enum CtlPort { DESK = 0, SAFETY = 1 };

// Run options
struct Options {
  std::string scenario = "idle-latency";
  uint64_t seed = 1;
  int flood_port = 0;
  std::string scope = "global";
  std::string action = "inhibit";
  uint64_t cycles = 20000;
  uint64_t watchdog = 0;
  bool verbose = false;
  bool backpressure = true;
  int ports = kPorts;
  int reset_cycle = 0;
  int dc_latency = -1;
  std::string fault = "";
  bool expect_walk = false;
  int stall_session = -1;
  bool trip_flood = false;
  uint32_t ack_timeout = 0;
  uint32_t walk_timeout = 0;
  double load = 0.04;
  bool targets = false;
  bool smp = false;
  int smp_levels = kSmpLevelsMax;
  uint64_t tod_offset = 0x1000;
  std::string mac = "25g";
  std::string mix = "orders";
  std::string dropcopy = "full";
  std::string sessions = "random";
  bool layout_sizes = false;
  bool wheel_off_on = false;
  int flood_slot = -1;
  uint32_t quota = 0;
  bool scrub_pass = false;
};

// Error accounting shared by all checkers
struct Report {
  int errors = 0;
  std::map<const char*, int> kinds;
  int max_print = 40;
  bool verbose = false;
  // Counts failures but prints nothing, while the model replays a cycle in another order
  bool quiet = false;
  void fail(uint64_t cycle, const char* fmt, ...) __attribute__((format(printf, 3, 4)));
  void info(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void debug(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
};
extern Report report;

// Strategy message fields
struct Msg {
  int type = MSG_NEW;
  int session = 0;
  int side = 0;
  int account = 0;
  uint16_t seq = 0;
  uint32_t client_id = 0;
  int slot = 0;
  int symbol = 0;
  uint32_t price = 0;
  uint32_t qty = 0;
  uint64_t token = 0;
};

// Beat packing
std::vector<uint64_t> pack_msg(const Msg& m);
Msg unpack_msg(const std::vector<uint64_t>& beats);

struct Response {
  int kind = 0;
  int type = 0;
  int reason = 0;
  uint16_t seq = 0;
  uint32_t stamp = 0;
  uint64_t token = 0;
  bool well_formed = true;
};
Response unpack_response(const std::vector<uint64_t>& beats);

struct DcRecord {
  int type = DC_ACK;
  int session = 0;
  int side = 0;
  int solicited = 0;
  int symbol = 0;
  uint64_t token = 0;
  uint32_t price = 0;
  uint32_t qty = 0;
  uint32_t cum = 0;
};
std::vector<uint64_t> pack_dc(const DcRecord& r);

struct PxRecord {
  int type = 1;
  int symbol = 0;
  uint32_t seq = 0;
  uint32_t price = 0;
};
std::vector<uint64_t> pack_px(const PxRecord& r);

// Event ring record
struct TripRecord {
  uint8_t serial = 0;
  int scope = 0;
  int cause = 0;
  int kind = 0;
  uint32_t detail = 0;
  uint64_t tod = 0;
};
TripRecord unpack_trip(const uint32_t words[4]);

inline uint32_t token_handle(uint64_t t) { return t & 0x3FFF; }
// Lane of a handle or a slot, and the index inside its lane
inline int lane_of(uint32_t index) { return index & 1; }
inline uint32_t lane_index(uint32_t index) { return index >> 1; }
inline uint32_t token_generation(uint64_t t) { return (t >> 14) & 0x3FF; }
inline uint32_t token_epoch(uint64_t t) { return (t >> 24) & 0xFFFFFF; }
inline uint64_t make_token(uint32_t epoch, uint32_t gen, uint32_t handle) {
  return (uint64_t(epoch & 0xFFFFFF) << 24) | (uint64_t(gen & 0x3FF) << 14) | (handle & 0x3FFF);
}

uint32_t crc_of(const std::vector<uint64_t>& beats);
const char* reason_name(int reason);
const char* cause_name(int cause);
const char* type_name(int type);

int scope_of_port(int p);
int scope_of_account(int a);
int scope_of_session(int s);
std::string scope_name(int scope);
bool parse_scope(const std::string& text, int* scope);

// Percentile of a sample set, nearest rank
uint64_t percentile(std::vector<uint64_t> values, double pct);

using Rng = std::mt19937_64;

}  // namespace pl
