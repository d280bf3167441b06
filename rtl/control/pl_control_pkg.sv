// Control area definitions

package pl_control_pkg;

  import pl_pkg::*;

  // Event record kinds
  localparam logic [7:0] EVENT_TRIP = 8'd1;
  localparam logic [7:0] EVENT_RESET = 8'd2;
  localparam logic [7:0] EVENT_ARM = 8'd3;

  // Event sources, in the order records are written within one cycle
  localparam int unsigned EVENT_DESK = 0;
  localparam int unsigned EVENT_SAFETY = 1;
  localparam int unsigned EVENT_WDOG_BASE = 2;
  localparam int unsigned EVENT_ECHO_BASE = EVENT_WDOG_BASE + NUM_WATCHDOGS;
  localparam int unsigned EVENT_MEMORY = EVENT_ECHO_BASE + NUM_SESSIONS;
  localparam int unsigned EVENT_LANE_BASE = EVENT_MEMORY + 1;
  localparam int unsigned EVENT_RESET_SOURCE = EVENT_LANE_BASE + NUM_LANES;
  localparam int unsigned EVENT_ARM_SOURCE = EVENT_RESET_SOURCE + 1;
  localparam int unsigned NUM_EVENT_SOURCES = EVENT_ARM_SOURCE + 1;

  // Control ports
  localparam int unsigned NUM_CONTROL_PORTS = 2;
  localparam int unsigned CONTROL_DESK = 0;
  localparam int unsigned CONTROL_SAFETY = 1;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Map a watchdog to the scope it closes
  function automatic logic [SCOPE_W-1:0] pl_wdog_scope(int unsigned index);
    if (index < WDOG_DESK) begin
      return SCOPE_W'(SCOPE_PORT_BASE + index);
    end
    if (index >= WDOG_ECHO_BASE && index < WDOG_REFPRICE) begin
      return SCOPE_W'(SCOPE_SESSION_BASE + index - WDOG_ECHO_BASE);
    end
    return SCOPE_W'(SCOPE_GLOBAL);
  endfunction

  // Map a watchdog to its cause
  function automatic pl_cause_e pl_wdog_cause(int unsigned index);
    if (index < WDOG_DESK) begin
      return CAUSE_WDOG_PORT;
    end
    if (index >= WDOG_ECHO_BASE && index < WDOG_REFPRICE) begin
      return CAUSE_WDOG_ECHO;
    end
    case (index)
      WDOG_DESK: return CAUSE_WDOG_DESK;
      WDOG_SAFETY: return CAUSE_WDOG_SAFETY;
      WDOG_DROPCOPY: return CAUSE_WDOG_DROPCOPY;
      default: return CAUSE_WDOG_REFPRICE;
    endcase
  endfunction

  // Register groups
  typedef enum logic [5:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_STATUS,
    SEL_HEARTBEAT,
    SEL_NONCE,
    SEL_RESET_KEY,
    SEL_TRIP,
    SEL_ARM,
    SEL_RESET_WINDOW,
    SEL_ECHO_TIMEOUT,
    SEL_ACK_TIMEOUT,
    SEL_WALK_TIMEOUT,
    SEL_ERROR_ADDR,
    SEL_EPOCH,
    SEL_SMP_ACCOUNTS,
    SEL_SESSION_MODE,
    SEL_KILL_ACTION,
    SEL_SCOPE_STATE,
    SEL_TABLE_CMD,
    SEL_TABLE_INDEX,
    SEL_TABLE_DATA,
    SEL_PORT,
    SEL_WATCHDOG,
    SEL_ACCOUNT,
    SEL_TENANT,
    SEL_PORT_STATS,
    SEL_SESSION_STATS,
    SEL_FEED_STATS,
    SEL_LANE_STATS,
    SEL_RING_COUNT,
    SEL_RING_SELECT,
    SEL_RING_LOST,
    SEL_RING_RECORD,
    SEL_SCRUB_INTERVAL,
    SEL_MEM_ERROR,
    SEL_MEM_ERROR_CLEAR,
    SEL_INJECT_INDEX,
    SEL_INJECT_BITS,
    SEL_MEM_COUNT,
    SEL_SCRUB_PASSES
  } pl_reg_select_e;

  // Words of a port block
  localparam int unsigned PORT_WEIGHT = 0;
  localparam int unsigned PORT_RATE = 1;
  localparam int unsigned PORT_DEPTH = 2;
  localparam int unsigned PORT_CANCEL_RATE = 3;
  localparam int unsigned PORT_CANCEL_DEPTH = 4;
  localparam int unsigned PORT_QUOTA = 5;
  localparam int unsigned PORT_WORDS = 6;

  // Words of an account block
  localparam int unsigned ACCOUNT_BUY_LO = 0;
  localparam int unsigned ACCOUNT_BUY_HI = 1;
  localparam int unsigned ACCOUNT_SELL_LO = 2;
  localparam int unsigned ACCOUNT_SELL_HI = 3;
  localparam int unsigned ACCOUNT_NOTIONAL_LO = 4;
  localparam int unsigned ACCOUNT_NOTIONAL_HI = 5;
  localparam int unsigned ACCOUNT_MAX_QTY = 6;
  localparam int unsigned ACCOUNT_RATE = 7;
  localparam int unsigned ACCOUNT_DEPTH = 8;
  localparam int unsigned ACCOUNT_TENANT = 9;
  localparam int unsigned ACCOUNT_OPEN_BUY_LO = 10;
  localparam int unsigned ACCOUNT_OPEN_BUY_HI = 11;
  localparam int unsigned ACCOUNT_OPEN_SELL_LO = 12;
  localparam int unsigned ACCOUNT_OPEN_SELL_HI = 13;
  localparam int unsigned ACCOUNT_WORDS = 14;

  // Words of a statistics block, port blocks and the others
  localparam int unsigned PORT_STATS_WORDS = 6;
  localparam int unsigned STATS_WORDS = 4;

  // Feed statistics follow the session blocks, lane statistics the feed's
  localparam logic [15:0] FEED_STATS_BASE = 16'h1280;
  localparam logic [15:0] LANE_STATS_BASE = 16'h1290;
  localparam int unsigned LANE_STATS_WORDS = NUM_LANES + 1;

  // Memory counters of a lane: corrected then uncorrectable words, per table
  localparam int unsigned MEM_COUNT_WORDS = 2 * MEM_TABLES;
  typedef logic [MEM_COUNT_WORDS-1:0][31:0] pl_mem_counts_t;

  // Decoded register address
  typedef struct packed {
    pl_reg_select_e      select;
    logic [4:0]          index;
    logic [3:0]          word;
    logic [TENANT_W-1:0] tenant;
  } pl_reg_decode_t;

  // Decode a byte address, ignoring the two low bits
  function automatic pl_reg_decode_t pl_reg_decode(logic [AXIL_ADDR_W-1:0] addr);
    pl_reg_decode_t decode;
    decode = '0;
    decode.select = SEL_NONE;
    if (addr[15:8] == 8'h00) begin
      if (addr[7:4] == REG_SESSION_MODE[7:4]) begin
        decode.select = SEL_SESSION_MODE;
        decode.index  = 5'(addr[3:2]);
      end else if (addr[7:3] == REG_KILL_ACTION[7:3]) begin
        decode.select = SEL_KILL_ACTION;
        decode.index  = 5'(addr[2]);
      end else if (addr[7:4] == REG_SCOPE_STATE[7:4]) begin
        decode.select = SEL_SCOPE_STATE;
        decode.index  = 5'(addr[3:2]);
      end else begin
        case ({
          addr[7:2], 2'b00
        })
          REG_ID[7:0]: decode.select = SEL_ID;
          REG_VERSION[7:0]: decode.select = SEL_VERSION;
          REG_STATUS[7:0]: decode.select = SEL_STATUS;
          REG_HEARTBEAT[7:0]: decode.select = SEL_HEARTBEAT;
          REG_NONCE[7:0]: decode.select = SEL_NONCE;
          REG_RESET_KEY[7:0]: decode.select = SEL_RESET_KEY;
          REG_TRIP[7:0]: decode.select = SEL_TRIP;
          REG_ARM[7:0]: decode.select = SEL_ARM;
          REG_RESET_WINDOW[7:0]: decode.select = SEL_RESET_WINDOW;
          REG_ECHO_TIMEOUT[7:0]: decode.select = SEL_ECHO_TIMEOUT;
          REG_ACK_TIMEOUT[7:0]: decode.select = SEL_ACK_TIMEOUT;
          REG_WALK_TIMEOUT[7:0]: decode.select = SEL_WALK_TIMEOUT;
          REG_ERROR_ADDR[7:0]: decode.select = SEL_ERROR_ADDR;
          REG_EPOCH[7:0]: decode.select = SEL_EPOCH;
          REG_SMP_ACCOUNTS[7:0]: decode.select = SEL_SMP_ACCOUNTS;
          default: decode.select = SEL_NONE;
        endcase
      end
    end else if (addr[15:8] == REG_TABLE_CMD[15:8]) begin
      if (addr[7:5] == REG_TABLE_DATA[7:5]) begin
        decode.select = SEL_TABLE_DATA;
        decode.index  = 5'(addr[4:2]);
      end else if ({addr[7:2], 2'b00} == REG_TABLE_CMD[7:0]) begin
        decode.select = SEL_TABLE_CMD;
      end else if ({addr[7:2], 2'b00} == REG_TABLE_INDEX[7:0]) begin
        decode.select = SEL_TABLE_INDEX;
      end
    end else if (addr[15:9] == REG_PORT_BASE[15:9]) begin
      if (32'(addr[4:2]) < PORT_WORDS) begin
        decode.select = SEL_PORT;
        decode.index  = 5'(addr[8:5]);
        decode.word   = 4'(addr[4:2]);
      end
    end else if (addr[15:7] == REG_WATCHDOG_BASE[15:7]) begin
      if (32'(addr[6:2]) < NUM_WATCHDOGS) begin
        decode.select = SEL_WATCHDOG;
        decode.index  = addr[6:2];
      end
    end else if (addr[15:11] == REG_ACCOUNT_BASE[15:11]) begin
      if (32'(addr[5:2]) < ACCOUNT_WORDS) begin
        decode.select = SEL_ACCOUNT;
        decode.index  = addr[10:6];
        decode.word   = addr[5:2];
      end
    end else if (addr[15:9] == REG_PORT_STATS_BASE[15:9]) begin
      if (32'(addr[4:2]) < PORT_STATS_WORDS) begin
        decode.select = SEL_PORT_STATS;
        decode.index  = 5'(addr[8:5]);
        decode.word   = 4'(addr[4:2]);
      end
    end else if (addr[15:7] == REG_SESSION_STATS_BASE[15:7]) begin
      if (32'(addr[4:2]) < STATS_WORDS) begin
        decode.select = SEL_SESSION_STATS;
        decode.index  = 5'(addr[6:5]);
        decode.word   = 4'(addr[4:2]);
      end
    end else if (addr[15:4] == FEED_STATS_BASE[15:4]) begin
      decode.select = SEL_FEED_STATS;
      decode.word   = 4'(addr[3:2]);
    end else if (addr[15:4] == LANE_STATS_BASE[15:4]) begin
      if (32'(addr[3:2]) < LANE_STATS_WORDS) begin
        decode.select = SEL_LANE_STATS;
        decode.word   = 4'(addr[3:2]);
      end
    end else if (addr[15:4] == REG_RING_BASE[15:4]) begin
      if (addr[3:2] == 2'd0) begin
        decode.select = SEL_RING_COUNT;
      end else if (addr[3:2] == 2'd1) begin
        decode.select = SEL_RING_SELECT;
      end else if (addr[3:2] == 2'd2) begin
        decode.select = SEL_RING_LOST;
      end
    end else if (addr[15:4] == REG_RING_BASE[15:4] + 12'd1) begin
      decode.select = SEL_RING_RECORD;
      decode.word   = 4'(addr[3:2]);
    end else if (addr[15:8] == REG_SCRUB_INTERVAL[15:8]) begin
      if (addr[7:6] == REG_MEM_COUNT_BASE[7:6]) begin
        if (32'(addr[4:2]) < MEM_COUNT_WORDS) begin
          decode.select = SEL_MEM_COUNT;
          decode.index  = 5'(addr[5]);
          decode.word   = 4'(addr[4:2]);
        end
      end else if (addr[7:3] == REG_SCRUB_PASSES[7:3]) begin
        decode.select = SEL_SCRUB_PASSES;
        decode.index  = 5'(addr[2]);
      end else begin
        case ({
          addr[7:2], 2'b00
        })
          REG_SCRUB_INTERVAL[7:0]: decode.select = SEL_SCRUB_INTERVAL;
          REG_MEM_ERROR[7:0]: decode.select = SEL_MEM_ERROR;
          REG_MEM_ERROR_CLEAR[7:0]: decode.select = SEL_MEM_ERROR_CLEAR;
          REG_INJECT_INDEX[7:0]: decode.select = SEL_INJECT_INDEX;
          REG_INJECT_BITS[7:0]: decode.select = SEL_INJECT_BITS;
          default: decode.select = SEL_NONE;
        endcase
      end
    end else if (addr[15:14] == REG_TENANT_BASE[15:14]) begin
      if (32'(addr[5:2]) < ACCOUNT_WORDS) begin
        decode.select = SEL_TENANT;
        decode.tenant = addr[13:11];
        decode.index  = addr[10:6];
        decode.word   = addr[5:2];
      end
    end
    return decode;
  endfunction

  // Tell the registers only the desk may write
  function automatic logic pl_reg_desk_only(pl_reg_select_e select);
    case (select)
      SEL_ARM, SEL_RESET_WINDOW, SEL_ECHO_TIMEOUT, SEL_ACK_TIMEOUT, SEL_WALK_TIMEOUT,
          SEL_EPOCH, SEL_SMP_ACCOUNTS, SEL_SESSION_MODE, SEL_KILL_ACTION, SEL_PORT, SEL_WATCHDOG,
          SEL_ACCOUNT, SEL_SCRUB_INTERVAL, SEL_MEM_ERROR_CLEAR, SEL_INJECT_INDEX, SEL_INJECT_BITS,
          SEL_MEM_COUNT:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Tell the registers that take writes
  function automatic logic pl_reg_writable(pl_reg_decode_t decode);
    case (decode.select)
      SEL_HEARTBEAT, SEL_RESET_KEY, SEL_TRIP, SEL_ARM, SEL_RESET_WINDOW, SEL_ECHO_TIMEOUT,
          SEL_ACK_TIMEOUT, SEL_WALK_TIMEOUT, SEL_EPOCH, SEL_SMP_ACCOUNTS, SEL_SESSION_MODE,
          SEL_KILL_ACTION,
          SEL_TABLE_CMD, SEL_TABLE_INDEX, SEL_TABLE_DATA, SEL_PORT, SEL_WATCHDOG,
          SEL_RING_SELECT, SEL_SCRUB_INTERVAL, SEL_MEM_ERROR_CLEAR, SEL_INJECT_INDEX,
          SEL_INJECT_BITS, SEL_MEM_COUNT:
      return 1'b1;
      SEL_ACCOUNT: return 32'(decode.word) <= ACCOUNT_TENANT;
      default: return 1'b0;
    endcase
  endfunction

endpackage
