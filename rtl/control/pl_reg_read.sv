// Register read multiplexer

module pl_reg_read
  import pl_pkg::*;
  import pl_control_pkg::*;
(
    input  pl_reg_decode_t                                           decode,
    input  logic                                                     port,
    input  pl_cfg_t                                                  cfg,
    input  logic                                                     init_done,
    input  logic                                                     walk_active,
    input  logic                                                     ring_overflow,
    input  logic                                                     epoch_written,
    input  logic           [       NUM_SCOPES-1:0][             1:0] scope_state,
    input  logic           [          NONCE_W-1:0]                   nonce,
    input  logic           [NUM_CONTROL_PORTS-1:0][ AXIL_ADDR_W-1:0] error_addr,
    input  logic           [NUM_CONTROL_PORTS-1:0][ AXIL_DATA_W-1:0] table_cmd_word,
    input  logic           [NUM_CONTROL_PORTS-1:0][    HANDLE_W-1:0] table_index,
    input  logic           [NUM_CONTROL_PORTS-1:0][TABLE_DATA_W-1:0] table_data,
    input  logic           [     NUM_ACCOUNTS-1:0][ AXIL_DATA_W-1:0] open_buy_low,
    input  logic           [     NUM_ACCOUNTS-1:0][ AXIL_DATA_W-1:0] open_sell_low,
    input  logic           [NUM_CONTROL_PORTS-1:0][ AXIL_DATA_W-1:0] open_buy_high,
    input  logic           [NUM_CONTROL_PORTS-1:0][ AXIL_DATA_W-1:0] open_sell_high,
    input  logic           [                 31:0]                   ring_count,
    input  logic           [                 31:0]                   ring_lost,
    input  logic           [NUM_CONTROL_PORTS-1:0][             7:0] ring_select,
    input  logic                                                     mem_error_held,
    input  logic           [      AXIL_DATA_W-1:0]                   mem_error_word,
    input  logic           [      AXIL_DATA_W-1:0]                   inject_index_word,
    input  logic           [      AXIL_DATA_W-1:0]                   inject_bits_word,
    input  pl_mem_counts_t [        NUM_LANES-1:0]                   mem_count,
    input  logic           [        NUM_LANES-1:0][ AXIL_DATA_W-1:0] scrub_passes,
    output logic           [      AXIL_DATA_W-1:0]                   read_data,
    output logic                                                     read_error,
    output logic                                                     read_stats,
    output logic                                                     read_ring
);

  localparam int unsigned WORD_W = AXIL_DATA_W;
  localparam int unsigned SCOPES_PER_WORD = WORD_W / 2;

  // Word and index ranges padded to powers of two, so that no read passes an array's end
  localparam int unsigned PORT_SLOTS = 2 ** 3;
  localparam int unsigned ACCOUNT_SLOTS = 2 ** 4;
  localparam int unsigned WATCHDOG_SLOTS = 2 ** 5;
  localparam int unsigned MEM_COUNT_SLOTS = 2 ** 3;

  // STATUS bits
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_TRIPPED = 1;
  localparam int unsigned STATUS_WALK = 2;
  localparam int unsigned STATUS_RING_OVERFLOW = 3;
  localparam int unsigned STATUS_EPOCH_SET = 4;
  localparam int unsigned STATUS_MEM_ERROR = 5;

  logic [WORD_W-1:0] status_word;
  logic [NUM_SCOPES-1:0] scope_tripped;
  logic [WORD_W-1:0] port_word;
  logic [WORD_W-1:0] account_word;
  logic [4:0] index;
  logic [NUM_ACCOUNTS-1:0][ACCOUNT_SLOTS-1:0][WORD_W-1:0] account_words;
  logic [NUM_PORTS-1:0][PORT_SLOTS-1:0][WORD_W-1:0] port_words;
  logic [WATCHDOG_SLOTS-1:0][TIMEOUT_W-1:0] watchdog_timeouts;
  logic [2*WORD_W-1:0] kill_action_words;
  logic [SCOPES_PER_WORD*4-1:0][1:0] scope_state_padded;
  logic [NUM_LANES-1:0][MEM_COUNT_SLOTS-1:0][WORD_W-1:0] mem_count_padded;

  assign index = decode.index;

  // Build the status word
  for (genvar i = 0; i < NUM_SCOPES; i++) begin : g_tripped
    assign scope_tripped[i] = scope_state[i] == SCOPE_TRIPPED;
  end

  always_comb begin
    status_word = '0;
    status_word[STATUS_INIT_DONE] = init_done;
    status_word[STATUS_TRIPPED] = |scope_tripped;
    status_word[STATUS_WALK] = walk_active;
    status_word[STATUS_RING_OVERFLOW] = ring_overflow;
    status_word[STATUS_EPOCH_SET] = epoch_written;
    status_word[STATUS_MEM_ERROR] = mem_error_held;
  end

  // Gather port block words
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_words[p][PORT_WEIGHT] = WORD_W'(cfg.port_weight[p]);
    assign port_words[p][PORT_RATE] = WORD_W'(cfg.port_rate[p]);
    assign port_words[p][PORT_DEPTH] = WORD_W'(cfg.port_depth[p]);
    assign port_words[p][PORT_CANCEL_RATE] = WORD_W'(cfg.port_cancel_rate[p]);
    assign port_words[p][PORT_CANCEL_DEPTH] = WORD_W'(cfg.port_cancel_depth[p]);
    assign port_words[p][PORT_QUOTA] = WORD_W'(cfg.port_quota[p]);
    assign port_words[p][PORT_SLOTS-1:PORT_WORDS] = '0;
  end

  // Gather account block words
  for (genvar a = 0; a < NUM_ACCOUNTS; a++) begin : g_account
    assign account_words[a][ACCOUNT_BUY_LO] = cfg.account_buy_limit[a][0+:WORD_W];
    assign account_words[a][ACCOUNT_BUY_HI] = cfg.account_buy_limit[a][WORD_W+:WORD_W];
    assign account_words[a][ACCOUNT_SELL_LO] = cfg.account_sell_limit[a][0+:WORD_W];
    assign account_words[a][ACCOUNT_SELL_HI] = cfg.account_sell_limit[a][WORD_W+:WORD_W];
    assign account_words[a][ACCOUNT_NOTIONAL_LO] = cfg.account_max_notional[a][0+:WORD_W];
    assign account_words[a][ACCOUNT_NOTIONAL_HI] = cfg.account_max_notional[a][WORD_W+:WORD_W];
    assign account_words[a][ACCOUNT_MAX_QTY] = cfg.account_max_qty[a];
    assign account_words[a][ACCOUNT_RATE] = WORD_W'(cfg.account_rate[a]);
    assign account_words[a][ACCOUNT_DEPTH] = WORD_W'(cfg.account_depth[a]);
    assign account_words[a][ACCOUNT_TENANT] = WORD_W'(cfg.account_tenant[a]);
    assign account_words[a][ACCOUNT_OPEN_BUY_LO] = open_buy_low[a];
    assign account_words[a][ACCOUNT_OPEN_BUY_HI] = open_buy_high[port];
    assign account_words[a][ACCOUNT_OPEN_SELL_LO] = open_sell_low[a];
    assign account_words[a][ACCOUNT_OPEN_SELL_HI] = open_sell_high[port];
    assign account_words[a][ACCOUNT_SLOTS-1:ACCOUNT_WORDS] = '0;
  end

  assign watchdog_timeouts = $bits(watchdog_timeouts)'(cfg.watchdog_timeout);

  // Select within the block
  assign port_word = port_words[index[3:0]][decode.word[2:0]];
  assign account_word = account_words[index][decode.word];

  // Gather the memory counters of each lane
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_mem_count
    assign mem_count_padded[lane] = $bits(mem_count_padded[lane])'(mem_count[lane]);
  end

  assign kill_action_words  = (2 * WORD_W)'(cfg.kill_action);
  assign scope_state_padded = $bits(scope_state_padded)'(scope_state);

  // Select the word
  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    read_stats = 1'b0;
    read_ring  = 1'b0;
    case (decode.select)
      SEL_ID: read_data = BLOCK_ID;
      SEL_VERSION: read_data = BLOCK_VERSION;
      SEL_STATUS: read_data = status_word;
      SEL_NONCE: read_data = WORD_W'(nonce);
      SEL_RESET_WINDOW: read_data = cfg.reset_window;
      SEL_ECHO_TIMEOUT: read_data = cfg.echo_timeout;
      SEL_ACK_TIMEOUT: read_data = cfg.ack_timeout;
      SEL_WALK_TIMEOUT: read_data = cfg.walk_timeout;
      SEL_ERROR_ADDR: read_data = WORD_W'(error_addr[port]);
      SEL_EPOCH: read_data = '0;
      SEL_SMP_ACCOUNTS: read_data = cfg.smp_accounts;
      SEL_SESSION_MODE: read_data = WORD_W'(cfg.session_mode[index[1:0]]);
      SEL_KILL_ACTION: read_data = kill_action_words[index[0]*WORD_W+:WORD_W];
      SEL_SCOPE_STATE: read_data = scope_state_padded[index[1:0]*SCOPES_PER_WORD+:SCOPES_PER_WORD];
      SEL_TABLE_CMD: read_data = table_cmd_word[port];
      SEL_TABLE_INDEX: read_data = WORD_W'(table_index[port]);
      SEL_TABLE_DATA: read_data = table_data[port][index[2:0]*WORD_W+:WORD_W];
      SEL_PORT: read_data = port_word;
      SEL_WATCHDOG: read_data = watchdog_timeouts[index];
      SEL_ACCOUNT: read_data = account_word;
      SEL_TENANT: begin
        if (cfg.account_tenant[index] == decode.tenant) begin
          read_data = account_word;
        end else begin
          read_error = 1'b1;
        end
      end
      SEL_PORT_STATS, SEL_SESSION_STATS, SEL_FEED_STATS, SEL_LANE_STATS: read_stats = 1'b1;
      SEL_RING_COUNT: read_data = ring_count;
      SEL_RING_SELECT: read_data = WORD_W'(ring_select[port]);
      SEL_RING_LOST: read_data = ring_lost;
      SEL_RING_RECORD: read_ring = 1'b1;
      SEL_SCRUB_INTERVAL: read_data = cfg.scrub_interval;
      SEL_MEM_ERROR: read_data = mem_error_word;
      SEL_INJECT_INDEX: read_data = inject_index_word;
      SEL_INJECT_BITS: read_data = inject_bits_word;
      SEL_MEM_COUNT: read_data = mem_count_padded[index[0]][decode.word[2:0]];
      SEL_SCRUB_PASSES: read_data = scrub_passes[index[0]];
      SEL_HEARTBEAT, SEL_RESET_KEY, SEL_TRIP, SEL_ARM, SEL_MEM_ERROR_CLEAR: read_data = '0;
      default: read_error = 1'b1;
    endcase
  end

endmodule
