// Lane internal types

package pl_lane_pkg;

  import pl_pkg::*;

  // Arithmetic widths
  localparam int unsigned ROOM_W = 35;
  localparam int unsigned DELTA_W = 35;
  localparam int unsigned HEAD_W = NOTIONAL_W + 2;
  localparam int unsigned PRODUCT_W = PRICE_W + QTY_W;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned LEVEL_W = DEPTH_W + 16;
  localparam int unsigned QUOTA_W = HANDLE_W + 1;

  // Self-match ladder level count, one per handle at most
  localparam int unsigned SMP_COUNT_W = HANDLE_W + 1;

  // Self-match ladder readback index: symbol, side, prices or counts
  localparam int unsigned SMP_INDEX_SIDE_BIT = SYMBOL_W;
  localparam int unsigned SMP_INDEX_COUNTS_BIT = SYMBOL_W + 1;

  // Effective slot limits keep the 32-bit position and open fields from overflowing
  localparam logic [31:0] LONG_CAP_MAX = 32'h7FFF_FFFF;
  localparam logic [31:0] SHORT_CAP_MAX = 32'h8000_0000;

  // Handle spacing: a strategy operation, unwind or order table command waits until
  // every earlier operation on its handle is at least this far ahead
  localparam int unsigned HANDLE_GAP = 5;

  // Exposure request kinds
  typedef enum logic [1:0] {
    EXP_CHECK = 2'd0,
    EXP_APPLY = 2'd1,
    EXP_READ  = 2'd2,
    EXP_WRITE = 2'd3
  } pl_exp_op_e;

  // Slot entry as the desk sees it
  typedef struct packed {
    logic [31:0]          long_limit;
    logic [31:0]          short_limit;
    logic [31:0]          position;
    logic [31:0]          open_buy;
    logic [31:0]          open_sell;
    logic [ACCOUNT_W-1:0] account;
    logic [SYMBOL_W-1:0]  symbol;
  } pl_slot_view_t;

  // Slot entry as stored, with the headroom under each effective limit
  typedef struct packed {
    pl_slot_view_t     view;
    logic [ROOM_W-1:0] long_room;
    logic [ROOM_W-1:0] short_room;
  } pl_slot_entry_t;

  // Change an operation makes to a slot
  typedef struct packed {
    logic [DELTA_W-1:0] position;
    logic [DELTA_W-1:0] open_buy;
    logic [DELTA_W-1:0] open_sell;
    logic [DELTA_W-1:0] long_room;
    logic [DELTA_W-1:0] short_room;
  } pl_slot_delta_t;


  // Order entry states and requests
  typedef enum logic [1:0] {
    ORDER_FREE     = 2'd0,
    ORDER_LIVE     = 2'd1,
    ORDER_FINISHED = 2'd2
  } pl_order_state_e;

  typedef enum logic [1:0] {
    REQUEST_NONE    = 2'd0,
    REQUEST_NEW     = 2'd1,
    REQUEST_REPLACE = 2'd2
  } pl_request_e;

  typedef struct packed {
    pl_order_state_e      state;
    pl_request_e          request;
    logic                 request_expired;
    logic [1:0]           cancels;
    logic                 cancel_expired;
    logic                 cancel_gate;
    logic                 price_tracked;
    logic                 new_price_tracked;
    logic [GEN_W-1:0]     generation;
    logic [PORT_W-1:0]    port;
    logic [ACCOUNT_W-1:0] account;
    logic [SLOT_W-1:0]    slot;
    logic [SYMBOL_W-1:0]  symbol;
    logic [SESSION_W-1:0] session;
    logic                 side;
    logic [PRICE_W-1:0]   price;
    logic [QTY_W-1:0]     quantity;
    logic [QTY_W-1:0]     filled;
    logic [PRICE_W-1:0]   new_price;
    logic [QTY_W-1:0]     new_qty;
  } pl_order_entry_t;

  // Ladder change an operation makes if it commits: one insert, or removal of the
  // entry's tracked price and new price, all on one side of the operation's symbol
  typedef struct packed {
    logic               insert;
    logic               remove_price;
    logic               remove_new_price;
    logic               side;
    logic [PRICE_W-1:0] insert_price;
    logic [PRICE_W-1:0] price;
    logic [PRICE_W-1:0] new_price;
  } pl_smp_update_t;

  // Free list element: a handle and the generation it carries when next allocated
  typedef struct packed {
    logic [GEN_W-1:0]    generation;
    logic [HANDLE_W-1:0] handle;
  } pl_free_handle_t;

  // Protected word as an operation met it, or as a forwarded copy stands
  typedef struct packed {
    logic                  corrected;
    logic                  uncorrectable;
    logic [SYNDROME_W-1:0] syndrome;
  } pl_mem_status_t;

  // Lane operation sources
  typedef enum logic [2:0] {
    SRC_NONE     = 3'd0,
    SRC_MESSAGE  = 3'd1,
    SRC_DROPCOPY = 3'd2,
    SRC_UNWIND   = 3'd3,
    SRC_TABLE    = 3'd4,
    SRC_WALK     = 3'd5,
    SRC_DEADLINE = 3'd6,
    SRC_SCRUB    = 3'd7
  } pl_source_e;

  // Table command as it travels down the lane
  typedef struct packed {
    logic                 requester;
    pl_table_e            table_id;
    logic                 write;
    logic                 repair;
    logic                 error;
    logic [HANDLE_W-1:0]  index;
    logic [31:0]          long_limit;
    logic [31:0]          short_limit;
    logic [31:0]          position;
    logic [ACCOUNT_W-1:0] account;
    logic [SYMBOL_W-1:0]  symbol;
    logic [BAND_W-1:0]    band;
    logic                 restricted;
    logic [GEN_W-1:0]     generation;
  } pl_table_cmd_t;

  localparam int unsigned PAYLOAD_W = $bits(pl_msg_t);

  typedef struct packed {
    logic [PAYLOAD_W-$bits(pl_dc_rec_t)-1:0] pad;
    pl_dc_rec_t                              record;
  } pl_dc_payload_t;

  typedef struct packed {
    logic [PAYLOAD_W-$bits(pl_unwind_t)-1:0] pad;
    pl_unwind_t                              unwind;
  } pl_unwind_payload_t;

  typedef struct packed {
    logic [PAYLOAD_W-$bits(pl_table_cmd_t)-1:0] pad;
    pl_table_cmd_t                              command;
  } pl_table_payload_t;

  // Scrub read: a slot word and, when entry is set, the entry of the operation's handle
  typedef struct packed {
    logic              last;
    logic              entry;
    logic [SLOT_W-2:0] slot_index;
  } pl_scrub_t;

  typedef struct packed {
    logic [PAYLOAD_W-$bits(pl_scrub_t)-1:0] pad;
    pl_scrub_t                              scrub;
  } pl_scrub_payload_t;

  typedef union packed {
    pl_msg_t            msg;
    pl_scrub_payload_t  scrub;
    pl_dc_payload_t     dropcopy;
    pl_unwind_payload_t unwind;
    pl_table_payload_t  table_cmd;
  } pl_payload_u;

  // Lane of a handle or slot: its lowest bit
  function automatic logic lane_of(logic [HANDLE_W-1:0] index);
    return index[0];
  endfunction

  // Order entry from the order table layout, every field as a repair writes it
  function automatic pl_order_entry_t order_entry_of(logic [TABLE_DATA_W-1:0] data);
    pl_order_entry_t entry;
    entry = '0;
    entry.price = data[31:0];
    entry.quantity = data[63:32];
    entry.filled = data[95:64];
    entry.new_price = data[127:96];
    entry.new_qty = data[159:128];
    entry.slot = data[160+:SLOT_W];
    entry.symbol = data[176+:SYMBOL_W];
    entry.account = data[192+:ACCOUNT_W];
    entry.port = data[200+:PORT_W];
    entry.session = data[208+:SESSION_W];
    entry.side = data[212];
    entry.price_tracked = data[213];
    entry.new_price_tracked = data[214];
    entry.state = pl_order_state_e'(data[217:216]);
    entry.request = pl_request_e'(data[219:218]);
    entry.request_expired = data[221];
    entry.cancel_expired = data[222];
    entry.cancel_gate = data[223];
    entry.generation = data[224+:GEN_W];
    entry.cancels = data[235:234];
    return entry;
  endfunction

  // State, request and cancel fields that no operation leaves together. A strategy cancel
  // takes the third place only after a gate cancel.
  function automatic logic order_flags_unreachable(pl_order_entry_t entry);
    return 2'(entry.state) == 2'd3 || 2'(entry.request) == 2'd3 ||
        (entry.request == REQUEST_NONE && entry.request_expired) ||
        (entry.cancels == 2'd0 && (entry.cancel_expired || entry.cancel_gate)) ||
        (entry.cancels == 2'd3 && !entry.cancel_gate);
  endfunction

  // Operation as it travels down the lane; participation is sampled at select
  typedef struct packed {
    pl_source_e          source;
    logic                participate;
    logic                uses_handle;
    logic [HANDLE_W-1:0] handle;
    pl_payload_u         payload;
  } pl_lane_op_t;

endpackage
