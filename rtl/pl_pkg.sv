// Puelo-PTR shared definitions

package pl_pkg;

  // Block sizes
  localparam int unsigned NUM_PORTS = 16;
  localparam int unsigned NUM_SESSIONS = 4;
  localparam int unsigned NUM_ACCOUNTS = 32;
  localparam int unsigned NUM_TENANTS = 8;
  localparam int unsigned NUM_SLOTS = 8192;
  localparam int unsigned NUM_SYMBOLS = 4096;
  localparam int unsigned NUM_HANDLES = 16384;
  localparam int unsigned NUM_SMP_LEVELS = 8;
  localparam int unsigned NUM_SCOPES = 53;
  localparam int unsigned NUM_WATCHDOGS = 24;
  localparam int unsigned NUM_LANES = 2;

  // Field widths
  localparam int unsigned BEAT_W = 64;
  localparam int unsigned PORT_W = 4;
  localparam int unsigned SESSION_W = 2;
  localparam int unsigned ACCOUNT_W = 5;
  localparam int unsigned TENANT_W = 3;
  localparam int unsigned SLOT_W = 13;
  localparam int unsigned SYMBOL_W = 12;
  localparam int unsigned HANDLE_W = 14;
  localparam int unsigned GEN_W = 10;
  localparam int unsigned EPOCH_W = 24;
  localparam int unsigned TOKEN_W = HANDLE_W + GEN_W + EPOCH_W;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned CLIENT_ID_W = 32;
  localparam int unsigned PRICE_W = 32;
  localparam int unsigned QTY_W = 32;
  localparam int unsigned NOTIONAL_W = 64;
  localparam int unsigned TOD_W = 64;
  localparam int unsigned STAMP_W = 32;
  localparam int unsigned SCOPE_W = 6;
  localparam int unsigned REASON_W = 8;
  localparam int unsigned CAUSE_W = 8;
  localparam int unsigned NONCE_W = 24;
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned TAG_W = 24;
  localparam int unsigned BAND_W = 16;
  localparam int unsigned RATE_W = 17;
  localparam int unsigned DEPTH_W = 16;
  localparam int unsigned TIMEOUT_W = 32;
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned TABLE_DATA_W = 256;

  // Queue depths
  localparam int unsigned ORDER_QUEUE_DEPTH = 4;
  localparam int unsigned CANCEL_QUEUE_DEPTH = 4;
  localparam int unsigned RESPONSE_CREDITS = 8;
  localparam int unsigned SESSION_CREDITS = 8;
  localparam int unsigned EGRESS_FIFO_DEPTH = 8;
  localparam int unsigned ADMISSION_QUEUE_DEPTH = 8;
  localparam int unsigned INFLIGHT_DEPTH = 64;
  localparam int unsigned EVENT_RING_DEPTH = 256;

  // Strategy message types, low nibble of beat 0
  typedef enum logic [3:0] {
    MSG_NONE        = 4'd0,
    MSG_NEW         = 4'd1,
    MSG_REPLACE     = 4'd2,
    MSG_CANCEL      = 4'd3,
    MSG_HEARTBEAT   = 4'd4,
    MSG_GATE_CANCEL = 4'd5
  } pl_msg_type_e;

  // Beats per message
  localparam int unsigned ORDER_BEATS = 4;
  localparam int unsigned CANCEL_BEATS = 2;
  localparam int unsigned HEARTBEAT_BEATS = 1;
  localparam int unsigned RESPONSE_BEATS = 2;
  localparam int unsigned DROPCOPY_BEATS = 4;
  localparam int unsigned REFPRICE_BEATS = 2;

  // Side
  localparam logic SIDE_BUY = 1'b0;
  localparam logic SIDE_SELL = 1'b1;

  // Message header fields, beat 0
  localparam int unsigned HDR_TYPE_LSB = 0;
  localparam int unsigned HDR_SESSION_LSB = 8;
  localparam int unsigned HDR_SESSION_FIELD_W = 4;
  localparam int unsigned HDR_SIDE_BIT = 12;
  localparam int unsigned HDR_ACCOUNT_LSB = 16;
  localparam int unsigned HDR_ACCOUNT_FIELD_W = 8;
  localparam int unsigned HDR_SEQ_LSB = 32;

  // Reserved bits of beat 0 for each type (a set bit must be zero)
  localparam logic [63:0] HDR_ORDER_RSVD_MASK = 64'hFFFF_0000_FF00_E0F0;
  localparam logic [63:0] HDR_CANCEL_RSVD_MASK = 64'hFFFF_0000_FFFF_F0F0;
  localparam logic [63:0] HDR_HEARTBEAT_RSVD_MASK = 64'hFFFF_FFFF_FFFF_FFF0;

  // Order body fields, beats 1 and 2
  localparam int unsigned B1_CLIENT_ID_LSB = 0;
  localparam int unsigned B1_SLOT_LSB = 32;
  localparam int unsigned B1_SLOT_FIELD_W = 16;
  localparam int unsigned B1_SYMBOL_LSB = 48;
  localparam int unsigned B1_SYMBOL_FIELD_W = 16;
  localparam int unsigned B2_PRICE_LSB = 0;
  localparam int unsigned B2_QTY_LSB = 32;

  // Token beat: bits above the token are reserved
  localparam logic [63:0] TOKEN_RSVD_MASK = 64'hFFFF_0000_0000_0000;

  // Parsed strategy message, as queued, granted and sent
  typedef struct packed {
    logic [PORT_W-1:0]      port;
    pl_msg_type_e           mtype;
    logic [SESSION_W-1:0]   session;
    logic                   side;
    logic [ACCOUNT_W-1:0]   account;
    logic [SEQ_W-1:0]       seq;
    logic [CLIENT_ID_W-1:0] client_id;
    logic [SLOT_W-1:0]      slot;
    logic [SYMBOL_W-1:0]    symbol;
    logic [PRICE_W-1:0]     price;
    logic [QTY_W-1:0]       quantity;
    logic [TOKEN_W-1:0]     token;
  } pl_msg_t;

  // Token fields
  typedef struct packed {
    logic [EPOCH_W-1:0]  epoch;
    logic [GEN_W-1:0]    generation;
    logic [HANDLE_W-1:0] handle;
  } pl_token_t;

  // Reject reasons, each group in its fixed order of choice
  typedef enum logic [REASON_W-1:0] {
    RSN_NONE           = 8'h00,
    // framer, checked in this order
    RSN_BAD_TYPE       = 8'h01,
    RSN_BAD_LENGTH     = 8'h02,
    RSN_SEQ_DUPLICATE  = 8'h03,
    RSN_SEQ_GAP        = 8'h04,
    RSN_BAD_RESERVED   = 8'h05,
    RSN_BAD_SESSION    = 8'h06,
    RSN_BAD_ACCOUNT    = 8'h07,
    RSN_BAD_SLOT       = 8'h08,
    RSN_BAD_SYMBOL     = 8'h09,
    RSN_ZERO_QTY       = 8'h0A,
    // lane, settled before the decision stage, in this order
    RSN_KILLED         = 8'h10,
    RSN_SESSION_MODE   = 8'h11,
    RSN_SLOT_OWNER     = 8'h12,
    RSN_RESTRICTED     = 8'h13,
    RSN_NO_PRICE       = 8'h14,
    RSN_COLLAR         = 8'h15,
    RSN_MAX_QTY        = 8'h16,
    RSN_MAX_NOTIONAL   = 8'h17,
    // lane, decision stage, in this order
    RSN_UNKNOWN_ORDER  = 8'h20,
    RSN_NOT_OWNER      = 8'h21,
    RSN_ORDER_MISMATCH = 8'h22,
    RSN_ORDER_STATE    = 8'h23,
    RSN_BELOW_FILLED   = 8'h24,
    RSN_SLOT_LIMIT     = 8'h25,
    RSN_ACCOUNT_LIMIT  = 8'h26,
    RSN_PORT_RATE      = 8'h27,
    RSN_ACCOUNT_RATE   = 8'h28,
    RSN_QUOTA          = 8'h29,
    RSN_TABLE_FULL     = 8'h2A,
    RSN_SELF_MATCH     = 8'h2B,
    RSN_SELF_MATCH_DEPTH = 8'h2C,
    RSN_MEMORY_ERROR   = 8'h2D
  } pl_reason_e;

  // Response kinds, low nibble of response beat 0
  typedef enum logic [3:0] {
    RSP_ACK    = 4'd1,
    RSP_REJECT = 4'd2
  } pl_rsp_kind_e;

  // Response, two beats
  typedef struct packed {
    pl_rsp_kind_e       kind;
    pl_msg_type_e       mtype;
    pl_reason_e         reason;
    logic [SEQ_W-1:0]   seq;
    logic [STAMP_W-1:0] stamp;
    logic [TOKEN_W-1:0] token;
  } pl_rsp_t;

  // Response addressed to a port
  typedef struct packed {
    logic [PORT_W-1:0] port;
    pl_rsp_t           rsp;
  } pl_rsp_req_t;

  // Drop-copy record types
  typedef enum logic [3:0] {
    DC_NONE           = 4'd0,
    DC_ACK            = 4'd1,
    DC_EXCH_REJECT    = 4'd2,
    DC_FILL           = 4'd3,
    DC_CANCELLED      = 4'd4,
    DC_REPLACED       = 4'd5,
    DC_CANCEL_REJECT  = 4'd6,
    DC_REPLACE_REJECT = 4'd7,
    DC_HEARTBEAT      = 4'd8
  } pl_dc_type_e;

  // Drop-copy record, four beats
  localparam int unsigned DC_SOLICITED_BIT = 13;

  typedef struct packed {
    pl_dc_type_e          rtype;
    logic [SESSION_W-1:0] session;
    logic                 side;
    logic                 solicited;
    logic [SYMBOL_W-1:0]  symbol;
    logic [TOKEN_W-1:0]   token;
    logic [PRICE_W-1:0]   price;
    logic [QTY_W-1:0]     quantity;
    logic [QTY_W-1:0]     cum_quantity;
  } pl_dc_rec_t;

  // Reference-price record types
  typedef enum logic [3:0] {
    PX_PRICE     = 4'd1,
    PX_HEARTBEAT = 4'd2
  } pl_px_type_e;

  // Reference-price record, two beats
  typedef struct packed {
    pl_px_type_e         rtype;
    logic [31:0]         seq;
    logic [SYMBOL_W-1:0] symbol;
    logic [PRICE_W-1:0]  price;
  } pl_px_rec_t;

  // Scope numbering
  localparam int unsigned SCOPE_PORT_BASE = 0;
  localparam int unsigned SCOPE_ACCOUNT_BASE = 16;
  localparam int unsigned SCOPE_SESSION_BASE = 48;
  localparam int unsigned SCOPE_GLOBAL = 52;

  typedef enum logic [1:0] {
    SCOPE_ARMED       = 2'd0,
    SCOPE_TRIPPED     = 2'd1,
    SCOPE_CANCEL_ONLY = 2'd2
  } pl_scope_state_e;

  typedef enum logic {
    ACTION_INHIBIT        = 1'b0,
    ACTION_CANCEL_ON_KILL = 1'b1
  } pl_kill_action_e;

  // Closed and cancel-only scope vectors seen by the lane and egress
  typedef struct packed {
    logic [NUM_PORTS-1:0]    port_tripped;
    logic [NUM_ACCOUNTS-1:0] account_tripped;
    logic [NUM_SESSIONS-1:0] session_tripped;
    logic                    global_tripped;
    logic [NUM_PORTS-1:0]    port_cancel_only;
    logic [NUM_ACCOUNTS-1:0] account_cancel_only;
    logic [NUM_SESSIONS-1:0] session_cancel_only;
    logic                    global_cancel_only;
  } pl_kill_state_t;

  // Session modes
  typedef enum logic [1:0] {
    MODE_LIVE        = 2'd0,
    MODE_CANCEL_ONLY = 2'd1,
    MODE_INHIBITED   = 2'd2
  } pl_session_mode_e;

  // Trip causes
  typedef enum logic [CAUSE_W-1:0] {
    CAUSE_NONE              = 8'h00,
    CAUSE_MANUAL_DESK       = 8'h01,
    CAUSE_MANUAL_SAFETY     = 8'h02,
    CAUSE_WDOG_PORT         = 8'h03,
    CAUSE_WDOG_DESK         = 8'h04,
    CAUSE_WDOG_SAFETY       = 8'h05,
    CAUSE_WDOG_DROPCOPY     = 8'h06,
    CAUSE_WDOG_ECHO         = 8'h07,
    CAUSE_WDOG_REFPRICE     = 8'h08,
    CAUSE_ECHO_MISMATCH     = 8'h09,
    CAUSE_ECHO_MISSING      = 8'h0A,
    CAUSE_ECHO_EXTRA        = 8'h0B,
    CAUSE_DC_UNKNOWN_TOKEN  = 8'h0C,
    CAUSE_DC_FIELD_MISMATCH = 8'h0D,
    CAUSE_DC_OVERFILL       = 8'h0E,
    CAUSE_DC_ACK_DEADLINE   = 8'h0F,
    CAUSE_MEMORY_ERROR      = 8'h10
  } pl_cause_e;

  // Trip request from a cause to the kill controller
  typedef struct packed {
    pl_cause_e          cause;
    logic [SCOPE_W-1:0] scope;
    logic [31:0]        detail;
  } pl_trip_t;

  // Event ring record, 128 bits
  typedef struct packed {
    logic [TOD_W-1:0]   time_of_day;
    logic [31:0]        detail;
    logic [7:0]         kind;
    pl_cause_e          cause;
    logic [1:0]         reserved;
    logic [SCOPE_W-1:0] scope;
    logic [7:0]         serial;
  } pl_event_t;

  // Watchdog numbering
  localparam int unsigned WDOG_PORT_BASE = 0;
  localparam int unsigned WDOG_DESK = 16;
  localparam int unsigned WDOG_SAFETY = 17;
  localparam int unsigned WDOG_DROPCOPY = 18;
  localparam int unsigned WDOG_ECHO_BASE = 19;
  localparam int unsigned WDOG_REFPRICE = 23;

  // Entry written into an egress FIFO by the lane
  typedef struct packed {
    pl_msg_t             msg;
    logic [HANDLE_W-1:0] handle;
    logic [STAMP_W-1:0]  stamp;
    logic                gate;
  } pl_egress_entry_t;

  // Unwind of a message dropped by a kill; account and symbol let it pair with another lane
  typedef struct packed {
    pl_msg_type_e         mtype;
    logic [HANDLE_W-1:0]  handle;
    logic [PORT_W-1:0]    port;
    logic [SESSION_W-1:0] session;
    logic [ACCOUNT_W-1:0] account;
    logic [SYMBOL_W-1:0]  symbol;
  } pl_unwind_t;

  // Indirect table access
  typedef enum logic [1:0] {
    TABLE_SLOT   = 2'd0,
    TABLE_SYMBOL = 2'd1,
    TABLE_ORDER  = 2'd2,
    TABLE_SMP    = 2'd3
  } pl_table_e;

  typedef struct packed {
    logic                    requester;
    pl_table_e               table_id;
    logic                    write;
    logic                    repair;
    logic [HANDLE_W-1:0]     index;
    logic [TABLE_DATA_W-1:0] wdata;
  } pl_table_req_t;

  typedef struct packed {
    logic                    requester;
    logic                    error;
    logic                    mem_error;
    logic [TABLE_DATA_W-1:0] rdata;
  } pl_table_rsp_t;

  // Configuration from the register file
  typedef struct packed {
    pl_session_mode_e [NUM_SESSIONS-1:0]     session_mode;
    logic [NUM_PORTS-1:0][WEIGHT_W-1:0]      port_weight;
    logic [NUM_PORTS-1:0][RATE_W-1:0]        port_rate;
    logic [NUM_PORTS-1:0][DEPTH_W-1:0]       port_depth;
    logic [NUM_PORTS-1:0][RATE_W-1:0]        port_cancel_rate;
    logic [NUM_PORTS-1:0][DEPTH_W-1:0]       port_cancel_depth;
    logic [NUM_PORTS-1:0][HANDLE_W:0]        port_quota;
    logic [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] account_buy_limit;
    logic [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] account_sell_limit;
    logic [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] account_max_notional;
    logic [NUM_ACCOUNTS-1:0][QTY_W-1:0]      account_max_qty;
    logic [NUM_ACCOUNTS-1:0][RATE_W-1:0]     account_rate;
    logic [NUM_ACCOUNTS-1:0][DEPTH_W-1:0]    account_depth;
    logic [NUM_ACCOUNTS-1:0][TENANT_W-1:0]   account_tenant;
    logic [NUM_SCOPES-1:0]                   kill_action;
    logic [NUM_WATCHDOGS-1:0][TIMEOUT_W-1:0] watchdog_timeout;
    logic [TIMEOUT_W-1:0]                    echo_timeout;
    logic [TIMEOUT_W-1:0]                    ack_timeout;
    logic [TIMEOUT_W-1:0]                    walk_timeout;
    logic [TIMEOUT_W-1:0]                    reset_window;
    logic [EPOCH_W-1:0]                      epoch;
    logic [NUM_ACCOUNTS-1:0]                 smp_accounts;
    logic [31:0]                             scrub_interval;
  } pl_cfg_t;

  // Register map, byte offsets, identical on both control ports
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_HEARTBEAT = 16'h0010;
  localparam logic [15:0] REG_NONCE = 16'h0014;
  localparam logic [15:0] REG_RESET_KEY = 16'h0018;
  localparam logic [15:0] REG_TRIP = 16'h001C;
  localparam logic [15:0] REG_ARM = 16'h0020;
  localparam logic [15:0] REG_RESET_WINDOW = 16'h0024;
  localparam logic [15:0] REG_ECHO_TIMEOUT = 16'h0028;
  localparam logic [15:0] REG_ACK_TIMEOUT = 16'h002C;
  localparam logic [15:0] REG_WALK_TIMEOUT = 16'h0030;
  localparam logic [15:0] REG_ERROR_ADDR = 16'h0034;
  localparam logic [15:0] REG_EPOCH = 16'h0038;
  localparam logic [15:0] REG_SMP_ACCOUNTS = 16'h003C;
  localparam logic [15:0] REG_SESSION_MODE = 16'h0040;
  localparam logic [15:0] REG_KILL_ACTION = 16'h0060;
  localparam logic [15:0] REG_SCOPE_STATE = 16'h0070;
  localparam logic [15:0] REG_TABLE_CMD = 16'h0100;
  localparam logic [15:0] REG_TABLE_INDEX = 16'h0104;
  localparam logic [15:0] REG_TABLE_DATA = 16'h0120;
  localparam logic [15:0] REG_PORT_BASE = 16'h0200;
  localparam logic [15:0] REG_PORT_STRIDE = 16'h0020;
  localparam logic [15:0] REG_WATCHDOG_BASE = 16'h0400;
  localparam logic [15:0] REG_ACCOUNT_BASE = 16'h0800;
  localparam logic [15:0] REG_ACCOUNT_STRIDE = 16'h0040;
  localparam logic [15:0] REG_PORT_STATS_BASE = 16'h1000;
  localparam logic [15:0] REG_PORT_STATS_STRIDE = 16'h0020;
  localparam logic [15:0] REG_SESSION_STATS_BASE = 16'h1200;
  localparam logic [15:0] REG_SESSION_STATS_STRIDE = 16'h0020;
  localparam logic [15:0] REG_RING_BASE = 16'h1300;
  localparam logic [15:0] REG_SCRUB_INTERVAL = 16'h1400;
  localparam logic [15:0] REG_MEM_ERROR = 16'h1404;
  localparam logic [15:0] REG_MEM_ERROR_CLEAR = 16'h1408;
  localparam logic [15:0] REG_INJECT_INDEX = 16'h140C;
  localparam logic [15:0] REG_INJECT_BITS = 16'h1410;
  localparam logic [15:0] REG_MEM_COUNT_BASE = 16'h1440;
  localparam logic [15:0] REG_MEM_COUNT_STRIDE = 16'h0020;
  localparam logic [15:0] REG_SCRUB_PASSES = 16'h1480;
  localparam logic [15:0] REG_TENANT_BASE = 16'h4000;
  localparam logic [15:0] REG_TENANT_STRIDE = 16'h0800;

  localparam logic [31:0] BLOCK_ID = 32'h504C_5054;
  localparam logic [31:0] BLOCK_VERSION = 32'h0001_0003;

  // Beat packing
  function automatic logic [SESSION_W-1:0] pl_session_of(logic [63:0] beat0);
    return beat0[HDR_SESSION_LSB+:SESSION_W];
  endfunction

  function automatic int unsigned pl_msg_beats(pl_msg_type_e mtype);
    case (mtype)
      MSG_NEW, MSG_REPLACE: return ORDER_BEATS;
      MSG_CANCEL, MSG_GATE_CANCEL: return CANCEL_BEATS;
      MSG_HEARTBEAT: return HEARTBEAT_BEATS;
      default: return 0;
    endcase
  endfunction

  function automatic logic [63:0] pl_msg_beat(pl_msg_t msg, logic [1:0] index);
    logic [63:0] beat;
    beat = '0;
    if (index == 2'd0) begin
      beat[HDR_TYPE_LSB+:4] = msg.mtype;
      beat[HDR_SESSION_LSB+:SESSION_W] = msg.session;
      beat[HDR_SEQ_LSB+:SEQ_W] = msg.seq;
      if (msg.mtype == MSG_NEW || msg.mtype == MSG_REPLACE) begin
        beat[HDR_SIDE_BIT] = msg.side;
        beat[HDR_ACCOUNT_LSB+:ACCOUNT_W] = msg.account;
      end
    end else if (msg.mtype == MSG_CANCEL || msg.mtype == MSG_GATE_CANCEL) begin
      beat[TOKEN_W-1:0] = msg.token;
    end else if (index == 2'd1) begin
      beat[B1_CLIENT_ID_LSB+:CLIENT_ID_W] = msg.client_id;
      beat[B1_SLOT_LSB+:SLOT_W] = msg.slot;
      beat[B1_SYMBOL_LSB+:SYMBOL_W] = msg.symbol;
    end else if (index == 2'd2) begin
      beat[B2_PRICE_LSB+:PRICE_W] = msg.price;
      beat[B2_QTY_LSB+:QTY_W] = msg.quantity;
    end else begin
      beat[TOKEN_W-1:0] = msg.token;
    end
    return beat;
  endfunction

  function automatic logic [63:0] pl_rsp_beat(pl_rsp_t rsp, logic index);
    logic [63:0] beat;
    beat = '0;
    if (!index) begin
      beat[3:0]   = rsp.kind;
      beat[7:4]   = rsp.mtype;
      beat[15:8]  = rsp.reason;
      beat[31:16] = rsp.seq;
      beat[63:32] = rsp.stamp;
    end else begin
      beat[TOKEN_W-1:0] = rsp.token;
    end
    return beat;
  endfunction

  function automatic pl_dc_rec_t pl_dc_unpack(logic [3:0][63:0] beats);
    pl_dc_rec_t rec;
    rec.rtype = pl_dc_type_e'(beats[0][3:0]);
    rec.session = beats[0][HDR_SESSION_LSB+:SESSION_W];
    rec.side = beats[0][HDR_SIDE_BIT];
    rec.solicited = beats[0][DC_SOLICITED_BIT];
    rec.symbol = beats[0][B1_SYMBOL_LSB+:SYMBOL_W];
    rec.token = beats[1][TOKEN_W-1:0];
    rec.price = beats[2][B2_PRICE_LSB+:PRICE_W];
    rec.quantity = beats[2][B2_QTY_LSB+:QTY_W];
    rec.cum_quantity = beats[3][QTY_W-1:0];
    return rec;
  endfunction

  function automatic pl_px_rec_t pl_px_unpack(logic [1:0][63:0] beats);
    pl_px_rec_t rec;
    rec.rtype = pl_px_type_e'(beats[0][3:0]);
    rec.seq = beats[0][63:32];
    rec.symbol = beats[0][B1_SYMBOL_LSB-32+:SYMBOL_W];
    rec.price = beats[1][PRICE_W-1:0];
    return rec;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory protection
  // ---------------------------------------------------------------------------

  // Protected tables, numbered as in the MEM_ERROR and INJECT_INDEX registers
  typedef enum logic [1:0] {
    MEM_SLOT  = 2'd0,
    MEM_ENTRY = 2'd1,
    MEM_FREE  = 2'd2
  } pl_mem_table_e;

  localparam int unsigned MEM_TABLES = 3;
  localparam int unsigned MEM_INDEX_W = HANDLE_W - 1;
  localparam int unsigned SYNDROME_W = 9;
  localparam int unsigned CODE_POS_W = 8;
  localparam logic [31:0] SCRUB_INTERVAL_RESET = 32'd256;

  // Injection register as the lanes see it: flip the enabled codeword bits of the next
  // write of the named word, or of the next free-list push of the named lane
  typedef struct packed {
    logic                             armed;
    pl_mem_table_e                    table_id;
    logic                             lane;
    logic [MEM_INDEX_W-1:0]           index;
    logic [1:0]                       enable;
    logic [1:0][CODE_POS_W-1:0]       position;
  } pl_inject_t;

  // Protected words one lane operation met, presented in its commit stage. Bit t of each
  // mask is table t. The recorded word is the uncorrectable one of the lowest table number.
  typedef struct packed {
    logic [MEM_TABLES-1:0]  corrected;
    logic [MEM_TABLES-1:0]  uncorrectable;
    pl_mem_table_e          table_id;
    logic [MEM_INDEX_W-1:0] index;
    logic [SYNDROME_W-1:0]  syndrome;
  } pl_mem_event_t;

endpackage
