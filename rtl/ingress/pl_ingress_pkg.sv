// Ingress and arbiter definitions

package pl_ingress_pkg;

  import pl_pkg::*;

  // Start tag offset carried in the key, live offsets stay below 2^22
  localparam int unsigned OFFSET_W = TAG_W - 1;

  // Charge per message, up to 4 * 65536
  localparam int unsigned STEP_W = 17;
  localparam int unsigned CHARGE_W = STEP_W + 2;

  // Message classes in the key
  localparam logic CLASS_PRIORITY = 1'b0;
  localparam logic CLASS_ORDER = 1'b1;

  // Port queues
  localparam logic QUEUE_ORDER = 1'b0;
  localparam logic QUEUE_CANCEL = 1'b1;

  // Network sizes, two levels per register stage. The port count must be a power of two
  // and the session count no larger.
  localparam int unsigned SORT_WORDS = NUM_PORTS;
  localparam int unsigned SORT_PHASES = $clog2(NUM_PORTS);
  localparam int unsigned SORT_LEVELS = SORT_PHASES * (SORT_PHASES + 1) / 2;
  localparam int unsigned SORT_STAGES = (SORT_LEVELS + 1) / 2;
  localparam int unsigned MERGE_WORDS = NUM_PORTS + NUM_SESSIONS;
  localparam int unsigned MERGE_LEVELS = SORT_PHASES + 1;
  localparam int unsigned MERGE_STAGES = (MERGE_LEVELS + 1) / 2;

  // Cycles from request word formation to the landing of its grant
  localparam int unsigned LANDING_DELAY = 1 + SORT_STAGES + MERGE_STAGES + 1;

  localparam int unsigned NETWORK_SORT = 0;
  localparam int unsigned NETWORK_MERGE = 1;

  // Framer checks gathered over the beats of a message
  typedef struct packed {
    logic bad_type;
    logic seq_duplicate;
    logic seq_gap;
    logic reserved;
    logic session;
    logic account;
    logic slot;
    logic symbol;
    logic zero_qty;
  } pl_frm_errors_t;

  // Queued cancel, the rest of its message is constant
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0]     seq;
    logic [TOKEN_W-1:0]   token;
  } pl_frm_cancel_t;

  // Sort key, most significant field first
  typedef struct packed {
    logic                 inactive;
    logic [SESSION_W-1:0] session;
    logic                 control;
    logic                 message_class;
    logic [OFFSET_W-1:0]  offset;
    logic [PORT_W-1:0]    port;
  } pl_arb_key_t;

  typedef struct packed {
    pl_arb_key_t key;
    logic        source_queue;
  } pl_arb_word_t;

  localparam pl_arb_word_t ARB_IDLE_WORD = '{
      key: '{inactive: 1'b1, default: '0},
      source_queue: 1'b0
  };

  // Queue head as seen by the arbiter after any pop in flight
  typedef struct packed {
    logic                 valid;
    logic [SESSION_W-1:0] session;
  } pl_arb_head_t;

  // Registered grant of one session
  typedef struct packed {
    logic                valid;
    logic [PORT_W-1:0]   port;
    logic                source_queue;
    logic                message_class;
    logic [OFFSET_W-1:0] offset;
  } pl_arb_grant_t;

  // Compare keys, every live key is unique
  function automatic logic pl_arb_less(pl_arb_key_t left, pl_arb_key_t right);
    return left < right;
  endfunction

  // Odd-even merge comparator between positions low and low + distance at merge size
  // span, where span and distance are powers of two (Batcher, Sorting networks and their
  // applications, section Odd-even merging networks). Positions at or above limit hold
  // no word, and the comparators that reach them are left out.
  function automatic bit pl_batcher_pair(int unsigned low, int unsigned span, int unsigned distance,
                                         int unsigned limit);
    int unsigned high;
    int unsigned first;
    high  = low + distance;
    first = (distance == span) ? 0 : distance;
    if (high >= limit || low < first) return 1'b0;
    if (((low - first) & distance) != 0) return 1'b0;
    return (low & ~(2 * span - 1)) == (high & ~(2 * span - 1));
  endfunction

  // Merge phase of a sort level, phase p holds levels p(p+1)/2 to p(p+1)/2 + p
  function automatic int unsigned pl_level_phase(int unsigned level);
    int unsigned phase;
    phase = 0;
    for (int unsigned next = 1; next < SORT_PHASES; next++) begin
      if (next * (next + 1) / 2 <= level) phase = next;
    end
    return phase;
  endfunction

  // Merge size and distance of a level
  function automatic int unsigned pl_level_span(int unsigned network, int unsigned level);
    if (network == NETWORK_MERGE) return NUM_PORTS;
    return 1 << pl_level_phase(level);
  endfunction

  function automatic int unsigned pl_level_distance(int unsigned network, int unsigned level);
    int unsigned phase;
    if (network == NETWORK_MERGE) return NUM_PORTS >> level;
    phase = pl_level_phase(level);
    return (1 << phase) >> (level - phase * (phase + 1) / 2);
  endfunction

  // Partner of a position at a level, or the position itself when it is not compared
  function automatic int unsigned pl_partner(int unsigned network, int unsigned level,
                                             int unsigned position);
    int unsigned span;
    int unsigned distance;
    int unsigned limit;
    span = pl_level_span(network, level);
    distance = pl_level_distance(network, level);
    limit = (network == NETWORK_MERGE) ? MERGE_WORDS : SORT_WORDS;
    if (pl_batcher_pair(position, span, distance, limit)) return position + distance;
    if (position >= distance && pl_batcher_pair(position - distance, span, distance, limit)) begin
      return position - distance;
    end
    return position;
  endfunction

endpackage
