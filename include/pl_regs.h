/* Puelo-PTR register map */

#ifndef PL_REGS_H
#define PL_REGS_H

/* Block sizes */
#define PL_NUM_PORTS 16u
#define PL_NUM_SESSIONS 4u
#define PL_NUM_ACCOUNTS 32u
#define PL_NUM_TENANTS 8u
#define PL_NUM_SLOTS 8192u
#define PL_NUM_SYMBOLS 4096u
#define PL_NUM_HANDLES 16384u
#define PL_NUM_SCOPES 53u
#define PL_NUM_SMP_LEVELS 8u
#define PL_NUM_WATCHDOGS 24u
#define PL_NUM_LANES 2u
#define PL_EVENT_RING_DEPTH 256u

/* Identification */
#define PL_BLOCK_ID 0x504C5054u
#define PL_BLOCK_VERSION 0x00010003u

/* Common registers */
#define PL_REG_ID 0x0000u
#define PL_REG_VERSION 0x0004u
#define PL_REG_STATUS 0x0008u
#define PL_REG_HEARTBEAT 0x0010u
#define PL_REG_NONCE 0x0014u
#define PL_REG_RESET_KEY 0x0018u
#define PL_REG_TRIP 0x001Cu
#define PL_REG_ARM 0x0020u
#define PL_REG_RESET_WINDOW 0x0024u
#define PL_REG_ECHO_TIMEOUT 0x0028u
#define PL_REG_ACK_TIMEOUT 0x002Cu
#define PL_REG_WALK_TIMEOUT 0x0030u
#define PL_REG_ERROR_ADDR 0x0034u
#define PL_REG_EPOCH 0x0038u
#define PL_REG_SMP_ACCOUNTS 0x003Cu
#define PL_REG_SESSION_MODE(s) (0x0040u + 4u * (unsigned)(s))
#define PL_REG_KILL_ACTION 0x0060u
#define PL_REG_KILL_ACTION0 0x0060u
#define PL_REG_KILL_ACTION1 0x0064u
#define PL_REG_SCOPE_STATE(k) (0x0070u + 4u * (unsigned)(k))

/* STATUS fields */
#define PL_STATUS_INIT_DONE 0x00000001u
#define PL_STATUS_TRIPPED 0x00000002u
#define PL_STATUS_WALK_ACTIVE 0x00000004u
#define PL_STATUS_RING_OVERFLOW 0x00000008u
#define PL_STATUS_EPOCH_SET 0x00000010u
#define PL_STATUS_MEM_ERROR 0x00000020u

/* EPOCH field */
#define PL_EPOCH_MASK 0x00FFFFFFu

/* NONCE and RESET_KEY fields */
#define PL_NONCE_MASK 0x00FFFFFFu
#define PL_RESET_KEY_SCOPE_SHIFT 24u
#define PL_RESET_KEY_SCOPE_MASK 0xFF000000u
#define PL_RESET_KEY_NONCE_MASK 0x00FFFFFFu
#define PL_RESET_KEY(scope, nonce)                                            \
  ((((unsigned)(scope) << PL_RESET_KEY_SCOPE_SHIFT) &                         \
    PL_RESET_KEY_SCOPE_MASK) |                                                \
   ((unsigned)(nonce) & PL_RESET_KEY_NONCE_MASK))

/* TRIP and ARM fields */
#define PL_SCOPE_FIELD_MASK 0x000000FFu

/* SMP_ACCOUNTS, one participation bit per account */
#define PL_SMP_ACCOUNT_BIT(a) (1u << ((unsigned)(a) & 31u))

/* SESSION_MODE values */
#define PL_SESSION_MODE_MASK 0x3u
#define PL_MODE_LIVE 0u
#define PL_MODE_CANCEL_ONLY 1u
#define PL_MODE_INHIBITED 2u

/* KILL_ACTION bits, one per scope */
#define PL_KILL_ACTION_REG(scope) ((scope) < 32u ? PL_REG_KILL_ACTION0 : PL_REG_KILL_ACTION1)
#define PL_KILL_ACTION_BIT(scope) (1u << ((unsigned)(scope) & 31u))
#define PL_ACTION_INHIBIT 0u
#define PL_ACTION_CANCEL_ON_KILL 1u

/* SCOPE_STATE, two bits per scope, 16 scopes per word */
#define PL_SCOPE_STATE_REG(scope) PL_REG_SCOPE_STATE((unsigned)(scope) / 16u)
#define PL_SCOPE_STATE_SHIFT(scope) (2u * ((unsigned)(scope) % 16u))
#define PL_SCOPE_STATE_MASK 0x3u
#define PL_SCOPE_ARMED 0u
#define PL_SCOPE_TRIPPED 1u
#define PL_SCOPE_CANCEL_ONLY 2u

/* Scope numbering */
#define PL_SCOPE_PORT(p) (0u + (unsigned)(p))
#define PL_SCOPE_ACCOUNT(a) (16u + (unsigned)(a))
#define PL_SCOPE_SESSION(s) (48u + (unsigned)(s))
#define PL_SCOPE_GLOBAL 52u

/* Table access, one set per control port */
#define PL_REG_TABLE_CMD 0x0100u
#define PL_REG_TABLE_INDEX 0x0104u
#define PL_REG_TABLE_DATA(i) (0x0120u + 4u * (unsigned)(i))
#define PL_TABLE_DATA_WORDS 8u

#define PL_TABLE_CMD_TABLE_MASK 0x00000003u
#define PL_TABLE_CMD_WRITE 0x00000010u
#define PL_TABLE_CMD_REPAIR 0x00000020u
#define PL_TABLE_CMD_GO 0x00000100u
#define PL_TABLE_CMD_BUSY 0x00000100u
#define PL_TABLE_CMD_ERROR 0x00000200u
#define PL_TABLE_CMD_MEM_ERROR 0x00000400u
#define PL_TABLE_INDEX_MASK 0x00003FFFu

#define PL_TABLE_SLOT 0u
#define PL_TABLE_SYMBOL 1u
#define PL_TABLE_ORDER 2u
#define PL_TABLE_SMP 3u

/*
 * Table fields are given as the bit offset of the field's lowest bit in the
 * 256-bit table data and its width. Bit b is in TABLE_DATA word b / 32.
 */
#define PL_TABLE_WORD(lsb) ((unsigned)(lsb) / 32u)
#define PL_TABLE_SHIFT(lsb) ((unsigned)(lsb) % 32u)

/* Slot table */
#define PL_SLOT_LONG_LIMIT_LSB 0u
#define PL_SLOT_LONG_LIMIT_W 32u
#define PL_SLOT_SHORT_LIMIT_LSB 32u
#define PL_SLOT_SHORT_LIMIT_W 32u
#define PL_SLOT_POSITION_LSB 64u
#define PL_SLOT_POSITION_W 32u
#define PL_SLOT_OPEN_BUY_LSB 96u
#define PL_SLOT_OPEN_BUY_W 32u
#define PL_SLOT_OPEN_SELL_LSB 128u
#define PL_SLOT_OPEN_SELL_W 32u
#define PL_SLOT_ACCOUNT_LSB 160u
#define PL_SLOT_ACCOUNT_W 5u
#define PL_SLOT_SYMBOL_LSB 176u
#define PL_SLOT_SYMBOL_W 12u

/* Symbol table */
#define PL_SYMBOL_REF_PRICE_LSB 0u
#define PL_SYMBOL_REF_PRICE_W 32u
#define PL_SYMBOL_BAND_LSB 32u
#define PL_SYMBOL_BAND_W 16u
#define PL_SYMBOL_RESTRICTED_LSB 48u
#define PL_SYMBOL_PRICE_VALID_LSB 49u

/* Order table */
#define PL_ORDER_PRICE_LSB 0u
#define PL_ORDER_PRICE_W 32u
#define PL_ORDER_QUANTITY_LSB 32u
#define PL_ORDER_QUANTITY_W 32u
#define PL_ORDER_FILLED_LSB 64u
#define PL_ORDER_FILLED_W 32u
#define PL_ORDER_NEW_PRICE_LSB 96u
#define PL_ORDER_NEW_PRICE_W 32u
#define PL_ORDER_NEW_QTY_LSB 128u
#define PL_ORDER_NEW_QTY_W 32u
#define PL_ORDER_SLOT_LSB 160u
#define PL_ORDER_SLOT_W 13u
#define PL_ORDER_SYMBOL_LSB 176u
#define PL_ORDER_SYMBOL_W 12u
#define PL_ORDER_ACCOUNT_LSB 192u
#define PL_ORDER_ACCOUNT_W 5u
#define PL_ORDER_PORT_LSB 200u
#define PL_ORDER_PORT_W 4u
#define PL_ORDER_SESSION_LSB 208u
#define PL_ORDER_SESSION_W 2u
#define PL_ORDER_SIDE_LSB 212u
#define PL_ORDER_PRICE_TRACKED_LSB 213u
#define PL_ORDER_NEW_PRICE_TRACKED_LSB 214u
#define PL_ORDER_STATE_LSB 216u
#define PL_ORDER_STATE_W 2u
#define PL_ORDER_REQUEST_LSB 218u
#define PL_ORDER_REQUEST_W 2u
#define PL_ORDER_REQUEST_EXPIRED_LSB 221u
#define PL_ORDER_CANCEL_EXPIRED_LSB 222u
#define PL_ORDER_CANCEL_GATE_LSB 223u
#define PL_ORDER_GENERATION_LSB 224u
#define PL_ORDER_GENERATION_W 10u
#define PL_ORDER_CANCELS_LSB 234u
#define PL_ORDER_CANCELS_W 2u

#define PL_ORDER_STATE_FREE 0u
#define PL_ORDER_STATE_LIVE 1u
#define PL_ORDER_STATE_FINISHED 2u
#define PL_ORDER_REQUEST_NONE 0u
#define PL_ORDER_REQUEST_NEW 1u
#define PL_ORDER_REQUEST_REPLACE 2u

/* Self-match ladders: the index selects symbol, side and half, word i holds level i */
#define PL_SMP_INDEX_SYMBOL_MASK 0x00000FFFu
#define PL_SMP_INDEX_SELL 0x00001000u
#define PL_SMP_INDEX_COUNTS 0x00002000u
#define PL_SMP_INDEX(symbol, sell, counts)                                    \
  (((unsigned)(symbol) & PL_SMP_INDEX_SYMBOL_MASK) |                          \
   ((sell) ? PL_SMP_INDEX_SELL : 0u) | ((counts) ? PL_SMP_INDEX_COUNTS : 0u))
#define PL_SMP_LEVEL_LSB(i) (32u * (unsigned)(i))
#define PL_SMP_PRICE_W 32u
#define PL_SMP_COUNT_W 15u

/* Port registers */
#define PL_REG_PORT_BASE 0x0200u
#define PL_REG_PORT_STRIDE 0x0020u
#define PL_REG_PORT(p, off) (PL_REG_PORT_BASE + PL_REG_PORT_STRIDE * (unsigned)(p) + (off))
#define PL_PORT_WEIGHT 0x00u
#define PL_PORT_RATE 0x04u
#define PL_PORT_DEPTH 0x08u
#define PL_PORT_CANCEL_RATE 0x0Cu
#define PL_PORT_CANCEL_DEPTH 0x10u
#define PL_PORT_QUOTA 0x14u
#define PL_PORT_WEIGHT_MASK 0x0000000Fu
#define PL_RATE_MASK 0x0001FFFFu
#define PL_DEPTH_MASK 0x0000FFFFu
#define PL_QUOTA_MASK 0x00007FFFu

/* Rate units: a bucket gains rate / 65536 token per cycle */
#define PL_RATE_ONE_TOKEN 65536u

/* Watchdog timeouts */
#define PL_REG_WATCHDOG_BASE 0x0400u
#define PL_REG_WATCHDOG(i) (PL_REG_WATCHDOG_BASE + 4u * (unsigned)(i))
#define PL_WDOG_PORT(p) (0u + (unsigned)(p))
#define PL_WDOG_DESK 16u
#define PL_WDOG_SAFETY 17u
#define PL_WDOG_DROPCOPY 18u
#define PL_WDOG_ECHO(s) (19u + (unsigned)(s))
#define PL_WDOG_REFPRICE 23u

/* Account registers */
#define PL_REG_ACCOUNT_BASE 0x0800u
#define PL_REG_ACCOUNT_STRIDE 0x0040u
#define PL_REG_ACCOUNT(a, off) (PL_REG_ACCOUNT_BASE + PL_REG_ACCOUNT_STRIDE * (unsigned)(a) + (off))
#define PL_ACCT_BUY_LIMIT_LO 0x00u
#define PL_ACCT_BUY_LIMIT_HI 0x04u
#define PL_ACCT_SELL_LIMIT_LO 0x08u
#define PL_ACCT_SELL_LIMIT_HI 0x0Cu
#define PL_ACCT_MAX_NOTIONAL_LO 0x10u
#define PL_ACCT_MAX_NOTIONAL_HI 0x14u
#define PL_ACCT_MAX_QTY 0x18u
#define PL_ACCT_RATE 0x1Cu
#define PL_ACCT_DEPTH 0x20u
#define PL_ACCT_TENANT 0x24u
#define PL_ACCT_OPEN_BUY_LO 0x28u
#define PL_ACCT_OPEN_BUY_HI 0x2Cu
#define PL_ACCT_OPEN_SELL_LO 0x30u
#define PL_ACCT_OPEN_SELL_HI 0x34u
#define PL_ACCT_TENANT_MASK 0x00000007u

/* Tenant read windows */
#define PL_REG_TENANT_BASE 0x4000u
#define PL_REG_TENANT_STRIDE 0x0800u
#define PL_REG_TENANT(t, a, off)                                              \
  (PL_REG_TENANT_BASE + PL_REG_TENANT_STRIDE * (unsigned)(t) +                \
   PL_REG_ACCOUNT_STRIDE * (unsigned)(a) + (off))

/* Statistics */
#define PL_REG_PORT_STATS_BASE 0x1000u
#define PL_REG_PORT_STATS_STRIDE 0x0020u
#define PL_REG_PORT_STATS(p, off) (PL_REG_PORT_STATS_BASE + PL_REG_PORT_STATS_STRIDE * (unsigned)(p) + (off))
#define PL_STAT_PORT_ACCEPTED 0x00u
#define PL_STAT_PORT_ACKS 0x04u
#define PL_STAT_PORT_REJECTS 0x08u
#define PL_STAT_PORT_KILLED 0x0Cu
#define PL_STAT_PORT_SELF_MATCH 0x10u
#define PL_STAT_PORT_SELF_MATCH_DEPTH 0x14u

#define PL_REG_SESSION_STATS_BASE 0x1200u
#define PL_REG_SESSION_STATS_STRIDE 0x0020u
#define PL_REG_SESSION_STATS(s, off) (PL_REG_SESSION_STATS_BASE + PL_REG_SESSION_STATS_STRIDE * (unsigned)(s) + (off))
#define PL_STAT_SESSION_SENT 0x00u
#define PL_STAT_SESSION_ECHO_MATCH 0x04u
#define PL_STAT_SESSION_ECHO_FAULT 0x08u
#define PL_STAT_SESSION_GATE_CANCELS 0x0Cu

#define PL_REG_FEED_STATS_BASE 0x1280u
#define PL_REG_DC_APPLIED 0x1280u
#define PL_REG_DC_DISCARDED 0x1284u
#define PL_REG_PX_APPLIED 0x1288u
#define PL_REG_PX_GAPS 0x128Cu

#define PL_REG_LANE_STATS_BASE 0x1290u
#define PL_REG_LANE_OPS(l) (PL_REG_LANE_STATS_BASE + 4u * (unsigned)(l))
#define PL_REG_LANE_PAIRED 0x1298u

/* Event ring */
#define PL_REG_RING_BASE 0x1300u
#define PL_REG_RING_COUNT 0x1300u
#define PL_REG_RING_SELECT 0x1304u
#define PL_REG_RING_LOST 0x1308u
#define PL_REG_RING_WORD(i) (0x1310u + 4u * (unsigned)(i))
#define PL_RING_SELECT_MASK 0x000000FFu

/* Event record word 0 */
#define PL_EVENT_SERIAL_SHIFT 0u
#define PL_EVENT_SERIAL_MASK 0x000000FFu
#define PL_EVENT_SCOPE_SHIFT 8u
#define PL_EVENT_SCOPE_MASK 0x00003F00u
#define PL_EVENT_CAUSE_SHIFT 16u
#define PL_EVENT_CAUSE_MASK 0x00FF0000u
#define PL_EVENT_KIND_SHIFT 24u
#define PL_EVENT_KIND_MASK 0xFF000000u

/* Event record words 1 to 3 */
#define PL_EVENT_WORD_DETAIL 1u
#define PL_EVENT_WORD_TIME_LO 2u
#define PL_EVENT_WORD_TIME_HI 3u

#define PL_EVENT_KIND_TRIP 1u
#define PL_EVENT_KIND_RESET 2u
#define PL_EVENT_KIND_ARM 3u

/* Event detail of a two-key reset record */
#define PL_DETAIL_NONCE_MASK 0x00FFFFFFu

/* Event detail of lane anomalies */
#define PL_DETAIL_HANDLE_MASK 0x00003FFFu
#define PL_DETAIL_RECORD_TYPE_SHIFT 16u
#define PL_DETAIL_RECORD_TYPE_MASK 0x000F0000u
#define PL_DETAIL_CANCEL_TIMER 0x00100000u

/* Trip causes */
#define PL_CAUSE_NONE 0x00u
#define PL_CAUSE_MANUAL_DESK 0x01u
#define PL_CAUSE_MANUAL_SAFETY 0x02u
#define PL_CAUSE_WDOG_PORT 0x03u
#define PL_CAUSE_WDOG_DESK 0x04u
#define PL_CAUSE_WDOG_SAFETY 0x05u
#define PL_CAUSE_WDOG_DROPCOPY 0x06u
#define PL_CAUSE_WDOG_ECHO 0x07u
#define PL_CAUSE_WDOG_REFPRICE 0x08u
#define PL_CAUSE_ECHO_MISMATCH 0x09u
#define PL_CAUSE_ECHO_MISSING 0x0Au
#define PL_CAUSE_ECHO_EXTRA 0x0Bu
#define PL_CAUSE_DC_UNKNOWN_TOKEN 0x0Cu
#define PL_CAUSE_DC_FIELD_MISMATCH 0x0Du
#define PL_CAUSE_DC_OVERFILL 0x0Eu
#define PL_CAUSE_DC_ACK_DEADLINE 0x0Fu
#define PL_CAUSE_MEMORY_ERROR 0x10u

/* Reject reasons, framer group in order of choice */
#define PL_RSN_NONE 0x00u
#define PL_RSN_BAD_TYPE 0x01u
#define PL_RSN_BAD_LENGTH 0x02u
#define PL_RSN_SEQ_DUPLICATE 0x03u
#define PL_RSN_SEQ_GAP 0x04u
#define PL_RSN_BAD_RESERVED 0x05u
#define PL_RSN_BAD_SESSION 0x06u
#define PL_RSN_BAD_ACCOUNT 0x07u
#define PL_RSN_BAD_SLOT 0x08u
#define PL_RSN_BAD_SYMBOL 0x09u
#define PL_RSN_ZERO_QTY 0x0Au

/* Reject reasons, lane group in order of choice */
#define PL_RSN_KILLED 0x10u
#define PL_RSN_SESSION_MODE 0x11u
#define PL_RSN_SLOT_OWNER 0x12u
#define PL_RSN_RESTRICTED 0x13u
#define PL_RSN_NO_PRICE 0x14u
#define PL_RSN_COLLAR 0x15u
#define PL_RSN_MAX_QTY 0x16u
#define PL_RSN_MAX_NOTIONAL 0x17u
#define PL_RSN_UNKNOWN_ORDER 0x20u
#define PL_RSN_NOT_OWNER 0x21u
#define PL_RSN_ORDER_MISMATCH 0x22u
#define PL_RSN_ORDER_STATE 0x23u
#define PL_RSN_BELOW_FILLED 0x24u
#define PL_RSN_SLOT_LIMIT 0x25u
#define PL_RSN_ACCOUNT_LIMIT 0x26u
#define PL_RSN_PORT_RATE 0x27u
#define PL_RSN_ACCOUNT_RATE 0x28u
#define PL_RSN_QUOTA 0x29u
#define PL_RSN_TABLE_FULL 0x2Au
#define PL_RSN_SELF_MATCH 0x2Bu
#define PL_RSN_SELF_MATCH_DEPTH 0x2Cu
#define PL_RSN_MEMORY_ERROR 0x2Du

/* Strategy and egress message types */
#define PL_MSG_NEW 1u
#define PL_MSG_REPLACE 2u
#define PL_MSG_CANCEL 3u
#define PL_MSG_HEARTBEAT 4u
#define PL_MSG_GATE_CANCEL 5u

/* Response kinds */
#define PL_RSP_ACK 1u
#define PL_RSP_REJECT 2u

/* Drop-copy record types */
#define PL_DC_ACK 1u
#define PL_DC_EXCH_REJECT 2u
#define PL_DC_FILL 3u
#define PL_DC_CANCELLED 4u
#define PL_DC_REPLACED 5u
#define PL_DC_CANCEL_REJECT 6u
#define PL_DC_REPLACE_REJECT 7u
#define PL_DC_HEARTBEAT 8u

/* Reference-price record types */
#define PL_PX_PRICE 1u
#define PL_PX_HEARTBEAT 2u

/* Token fields */
#define PL_TOKEN_HANDLE_SHIFT 0u
#define PL_TOKEN_HANDLE_MASK 0x000000003FFFull
#define PL_TOKEN_GEN_SHIFT 14u
#define PL_TOKEN_GEN_MASK 0x000000FFC000ull
#define PL_TOKEN_EPOCH_SHIFT 24u
#define PL_TOKEN_EPOCH_MASK 0xFFFFFF000000ull
#define PL_TOKEN_MASK 0xFFFFFFFFFFFFull

/* Reserved bits of strategy beat 0 by type */
#define PL_HDR_ORDER_RSVD_MASK 0xFFFF0000FF00E0F0ull
#define PL_HDR_CANCEL_RSVD_MASK 0xFFFF0000FFFFF0F0ull
#define PL_HDR_HEARTBEAT_RSVD_MASK 0xFFFFFFFFFFFFFFF0ull
#define PL_TOKEN_BEAT_RSVD_MASK 0xFFFF000000000000ull

/* Memory protection */
#define PL_REG_SCRUB_INTERVAL 0x1400u
#define PL_REG_MEM_ERROR 0x1404u
#define PL_REG_MEM_ERROR_CLEAR 0x1408u
#define PL_REG_INJECT_INDEX 0x140Cu
#define PL_REG_INJECT_BITS 0x1410u
#define PL_REG_MEM_COUNT_CORRECTED(lane, table) \
  (0x1440u + 0x20u * (unsigned)(lane) + 8u * (unsigned)(table))
#define PL_REG_MEM_COUNT_UNCORRECTABLE(lane, table) \
  (0x1444u + 0x20u * (unsigned)(lane) + 8u * (unsigned)(table))
#define PL_REG_SCRUB_PASSES(lane) (0x1480u + 4u * (unsigned)(lane))
#define PL_SCRUB_INTERVAL_RESET 256u

#define PL_MEM_TABLE_SLOT 0u
#define PL_MEM_TABLE_ENTRY 1u
#define PL_MEM_TABLE_FREE 2u

#define PL_MEM_ERROR_HELD 0x80000000u
#define PL_MEM_ERROR_TABLE_SHIFT 28u
#define PL_MEM_ERROR_TABLE_MASK 0x30000000u
#define PL_MEM_ERROR_LANE 0x01000000u
#define PL_MEM_ERROR_SYNDROME_SHIFT 13u
#define PL_MEM_ERROR_SYNDROME_MASK 0x003FE000u
#define PL_MEM_ERROR_INDEX_MASK 0x00001FFFu

#define PL_INJECT_INDEX(table, lane, index) \
  (((unsigned)(table) << 28) | ((unsigned)(lane) << 16) | ((unsigned)(index) & 0x1FFFu))
#define PL_INJECT_ARMED 0x80000000u
#define PL_INJECT_FLIP_FIRST 0x00010000u
#define PL_INJECT_FLIP_SECOND 0x00020000u
#define PL_INJECT_BITS(first, second) \
  (((unsigned)(first) & 0xFFu) | (((unsigned)(second) & 0xFFu) << 8))

/* Codeword widths: data bits, then check bits */
#define PL_SLOT_WORD_DATA_W 247u
#define PL_ENTRY_WORD_DATA_W 218u
#define PL_FREE_WORD_DATA_W 23u
#define PL_SLOT_WORD_CHECK_W 9u
#define PL_ENTRY_WORD_CHECK_W 9u
#define PL_FREE_WORD_CHECK_W 6u

#endif /* PL_REGS_H */
