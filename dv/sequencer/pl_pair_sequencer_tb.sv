// Pair sequencer unit testbench

module pl_pair_sequencer_tb #(
    parameter int unsigned SLOT_DEPTH   = 40,
    parameter int unsigned HANDLE_DEPTH = 56
);

  import pl_pkg::*;
  import pl_lane_pkg::*;
  import pl_scrub_model_pkg::*;

  localparam int unsigned GAP = HANDLE_GAP - 1;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned REPORT_DEPTH = 4;
  localparam int unsigned TABLE_BOUND = 11;
  localparam int unsigned TABLE_HELD_BOUND = 8;
  localparam int unsigned REPORT_RUN_BOUND = 3;
  localparam int unsigned TURN_BOUND = NUM_SESSIONS - 1;
  localparam int unsigned URGENT_RUN_BOUND = 3;
  localparam int unsigned SCRUB_READS = (SLOT_DEPTH > HANDLE_DEPTH ? SLOT_DEPTH : HANDLE_DEPTH) / 2;
  localparam int unsigned INTERVAL_CHOICES = 7;

  // Sources as the model names them, highest priority first apart from the urgent command
  typedef enum int {
    KIND_DROPCOPY,
    KIND_REPORT,
    KIND_UNWIND,
    KIND_TABLE,
    KIND_WALK,
    KIND_MESSAGE,
    KIND_SCRUB,
    KIND_NONE
  } kind_e;

  // A source offered in this cycle
  typedef struct {
    kind_e       kind;
    int          index;
    bit          ready;
    bit          lane;
    pl_lane_op_t op;
  } offer_t;

  // Reasons a ready operation was kept out of the other lane
  typedef enum int {
    BLOCK_TABLE,
    BLOCK_KIND,
    BLOCK_PORT,
    BLOCK_SESSION,
    BLOCK_ACCOUNT,
    BLOCK_BANK,
    BLOCK_COUNT
  } block_e;

  // Run settings
  int unsigned seed = 1;
  int unsigned cycles = 20000;
  int unsigned resets = 0;
  int unsigned ports = 4;
  int unsigned accounts = 4;
  int unsigned handles = 24;
  int unsigned symbols = 8;
  int unsigned dc_percent = 20;
  int unsigned dc_stall_percent = 20;
  int unsigned unwind_percent = 3;
  int unsigned table_percent = 10;
  int unsigned report_percent = 10;
  int unsigned walk_percent = 1;
  int unsigned message_percent = 40;
  int unsigned smp_percent = 50;
  int unsigned same_slot_percent = 0;
  int unsigned scrub_interval = 0;
  int unsigned scrub_change_permille = 0;
  int unsigned fresh_percent = 2;
  bit          trace = 1'b0;

  // Clock, reset and the unit
  logic                                                     clk = 1'b0;
  logic                                                     rst_n = 1'b0;
  logic                                                     init_done;
  logic          [NUM_ACCOUNTS-1:0]                         cfg_seq_smp_accounts;
  logic          [            31:0]                         cfg_seq_scrub_interval;
  logic          [   NUM_LANES-1:0][   QUOTA_W-1:0]         lane_seq_fresh_count;
  logic                                                     dc_seq_valid_s0;
  pl_dc_rec_t                                               dc_seq_record_s0;
  logic          [             2:0]                         dc_seq_ahead_valid;
  logic          [             2:0][  HANDLE_W-1:0]         dc_seq_ahead_handle;
  logic                                                     unwind_seq_valid;
  pl_unwind_t                                               unwind_seq_data;
  logic                                                     seq_unwind_take;
  logic                                                     table_seq_valid;
  pl_table_cmd_t                                            table_seq_command;
  logic                                                     seq_table_take;
  logic                                                     walk_seq_valid;
  logic          [    HANDLE_W-1:0]                         walk_seq_handle;
  logic                                                     seq_walk_take;
  logic          [   NUM_LANES-1:0]                         wheel_seq_valid;
  logic          [   NUM_LANES-1:0][  HANDLE_W-1:0]         wheel_seq_handle;
  logic          [   NUM_LANES-1:0]                         wheel_seq_cancel;
  logic          [   NUM_LANES-1:0]                         seq_wheel_take;
  logic          [NUM_SESSIONS-1:0]                         arb_lane_valid;
  pl_msg_t       [NUM_SESSIONS-1:0]                         arb_lane_msg;
  logic          [NUM_SESSIONS-1:0]                         lane_arb_pop;
  logic          [   NUM_LANES-1:0][HANDLE_GAP-2:0]         lane_seq_busy_valid;
  logic          [   NUM_LANES-1:0][HANDLE_GAP-2:0][HANDLE_W-1:0] lane_seq_busy_handle;
  logic          [   NUM_LANES-1:0]                         seq_lane_valid_s0;
  pl_lane_op_t   [   NUM_LANES-1:0]                         seq_lane_op_s0;

  always #1 clk = ~clk;

  pl_pair_sequencer #(
      .SLOT_DEPTH  (SLOT_DEPTH),
      .HANDLE_DEPTH(HANDLE_DEPTH)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .cfg_seq_smp_accounts  (cfg_seq_smp_accounts),
      .cfg_seq_scrub_interval(cfg_seq_scrub_interval),
      .lane_seq_fresh_count  (lane_seq_fresh_count),
      .dc_seq_valid_s0     (dc_seq_valid_s0),
      .dc_seq_record_s0    (dc_seq_record_s0),
      .dc_seq_ahead_valid  (dc_seq_ahead_valid),
      .dc_seq_ahead_handle (dc_seq_ahead_handle),
      .unwind_seq_valid    (unwind_seq_valid),
      .unwind_seq_data     (unwind_seq_data),
      .seq_unwind_take     (seq_unwind_take),
      .table_seq_valid     (table_seq_valid),
      .table_seq_command   (table_seq_command),
      .seq_table_take      (seq_table_take),
      .walk_seq_valid      (walk_seq_valid),
      .walk_seq_handle     (walk_seq_handle),
      .seq_walk_take       (seq_walk_take),
      .wheel_seq_valid     (wheel_seq_valid),
      .wheel_seq_handle    (wheel_seq_handle),
      .wheel_seq_cancel    (wheel_seq_cancel),
      .seq_wheel_take      (seq_wheel_take),
      .arb_lane_valid      (arb_lane_valid),
      .arb_lane_msg        (arb_lane_msg),
      .lane_arb_pop        (lane_arb_pop),
      .lane_seq_busy_valid (lane_seq_busy_valid),
      .lane_seq_busy_handle(lane_seq_busy_handle),
      .seq_lane_valid_s0   (seq_lane_valid_s0),
      .seq_lane_op_s0      (seq_lane_op_s0)
  );

  // ---------------------------------------------------------------------------
  // Environment state
  // ---------------------------------------------------------------------------

  // Admission queues, unwind queue, wheel report queues
  pl_msg_t     admission          [NUM_SESSIONS][$];
  pl_unwind_t  unwinds            [$];
  logic [HANDLE_W-1:0] reports    [NUM_LANES][$];
  bit          report_cancel      [NUM_LANES][$];
  bit          report_gap         [NUM_LANES];

  // Held table command, with the cycles it must stay away after a take
  bit            table_held;
  pl_table_cmd_t table_command;
  int unsigned   table_rest;

  // Walk over the handles
  bit          walk_active;
  int unsigned walk_next;

  // Drop-copy stream: beats of the record being received, then three delay stages
  bit          dc_receiving;
  int unsigned dc_beats;
  bit          dc_discard;
  pl_dc_rec_t  dc_record;
  bit         [2:0] dc_delay_valid;
  pl_dc_rec_t       dc_delay_record[3];

  // Lane pipeline after select, stages 1 to 4
  bit          pipe_valid [NUM_LANES][1:GAP];
  pl_lane_op_t pipe_op    [NUM_LANES][1:GAP];

  // Initialization and participation
  int unsigned             init_wait;
  logic [NUM_ACCOUNTS-1:0] smp_accounts;

  // Scrubbers, the never-used counters they read, and the interval in force
  pl_scrub_model scrub          [NUM_LANES];
  int unsigned   fresh_count    [NUM_LANES];
  bit            scrub_taken    [NUM_LANES];
  int unsigned   interval_choice[INTERVAL_CHOICES] = '{0, 1, 2, 5, 17, 40, 256};

  // ---------------------------------------------------------------------------
  // Model state and results
  // ---------------------------------------------------------------------------

  int unsigned model_table_wait;
  bit          model_phase;
  int unsigned model_pointer;

  int unsigned errors;
  longint unsigned cycle;
  int unsigned table_age;
  int unsigned table_since_held;
  int unsigned table_age_max;
  int unsigned report_run[NUM_LANES];
  int unsigned report_run_max;
  int unsigned turn_wait[NUM_SESSIONS];
  int unsigned turn_wait_max;
  int unsigned pair_count[KIND_NONE][KIND_NONE];
  int unsigned block_count[BLOCK_COUNT];
  int unsigned lane_count[NUM_LANES];
  int unsigned paired_cycles;
  int unsigned second_messages;
  int unsigned cross_replaces;
  int unsigned resets_done;
  int unsigned scrub_reads;
  int unsigned scrub_entries;
  int unsigned scrub_passes;
  int unsigned scrub_urgent_reads;
  int unsigned scrub_over_message;
  int unsigned scrub_handle_waits;
  int unsigned scrub_bubble_waits;
  int unsigned scrub_while_off;
  int unsigned scrub_beside_type[3];
  int unsigned scrub_run[NUM_LANES];
  int unsigned scrub_run_max;
  int unsigned scrub_urgent_wait[NUM_LANES];
  int unsigned scrub_urgent_wait_max;
  bit          init_seen;
  longint unsigned pass_start[NUM_LANES];
  bit          pass_steady[NUM_LANES];
  int unsigned passes_timed;
  longint unsigned pass_longest;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic int unsigned pick_range(int unsigned count);
    return count == 0 ? 0 : $urandom_range(count - 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [HANDLE_W-1:0] random_handle();
    return HANDLE_W'(pick_range(handles));
  endfunction

  function automatic string kind_name(kind_e kind);
    case (kind)
      KIND_DROPCOPY: return "record";
      KIND_REPORT:   return "report";
      KIND_UNWIND:   return "unwind";
      KIND_TABLE:    return "table";
      KIND_WALK:     return "walk";
      KIND_MESSAGE:  return "message";
      KIND_SCRUB:    return "scrub";
      default:       return "none";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic pl_msg_t random_message(int unsigned session);
    pl_msg_t     msg;
    int unsigned roll;
    msg = '0;
    roll = $urandom_range(99);
    msg.mtype = roll < 40 ? MSG_NEW : roll < 60 ? MSG_REPLACE : MSG_CANCEL;
    msg.port = PORT_W'(pick_range(ports));
    msg.session = SESSION_W'(session);
    msg.account = ACCOUNT_W'(pick_range(accounts));
    msg.seq = SEQ_W'($urandom);
    msg.client_id = $urandom;
    msg.slot = SLOT_W'($urandom);
    msg.symbol = SYMBOL_W'(pick_range(symbols));
    msg.price = $urandom;
    msg.quantity = $urandom;
    msg.token = {EPOCH_W'($urandom), GEN_W'($urandom), random_handle()};
    if (chance(same_slot_percent)) begin
      msg.slot[0] = msg.token[0];
    end
    return msg;
  endfunction

  function automatic pl_unwind_t random_unwind();
    pl_unwind_t unwind;
    int unsigned roll;
    roll = $urandom_range(99);
    unwind.mtype = roll < 40 ? MSG_NEW : roll < 60 ? MSG_REPLACE : roll < 90 ? MSG_CANCEL :
        MSG_GATE_CANCEL;
    unwind.handle = random_handle();
    unwind.port = PORT_W'(pick_range(ports));
    unwind.session = SESSION_W'(pick_range(NUM_SESSIONS));
    unwind.account = ACCOUNT_W'(pick_range(accounts));
    unwind.symbol = SYMBOL_W'(pick_range(symbols));
    return unwind;
  endfunction

  function automatic pl_table_cmd_t random_command();
    pl_table_cmd_t command;
    int unsigned   roll;
    command = '0;
    roll = $urandom_range(99);
    command.table_id = roll < 35 ? TABLE_SLOT : roll < 70 ? TABLE_ORDER : roll < 85 ? TABLE_SYMBOL :
        TABLE_SMP;
    command.requester = 1'($urandom);
    command.write = 1'($urandom);
    command.error = chance(10);
    command.index = random_handle();
    command.long_limit = $urandom;
    command.position = $urandom;
    command.account = ACCOUNT_W'($urandom);
    command.symbol = SYMBOL_W'($urandom);
    command.generation = GEN_W'($urandom);
    return command;
  endfunction

  function automatic logic [HANDLE_W-1:0] lane_handle(int unsigned lane);
    logic [HANDLE_W-1:0] handle;
    handle = random_handle();
    handle[0] = 1'(lane);
    return handle;
  endfunction

  // Drive the sources from the environment state
  function automatic void drive_inputs();
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      arb_lane_valid[s] = admission[s].size() != 0;
      arb_lane_msg[s] = arb_lane_valid[s] ? admission[s][0] : pl_msg_t'($urandom);
    end
    unwind_seq_valid = unwinds.size() != 0;
    unwind_seq_data = unwind_seq_valid ? unwinds[0] : pl_unwind_t'($urandom);
    table_seq_valid = table_held;
    table_seq_command = table_command;
    walk_seq_valid = walk_active;
    walk_seq_handle = HANDLE_W'(walk_next);
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      wheel_seq_valid[l] = reports[l].size() != 0 && !report_gap[l];
      wheel_seq_handle[l] = reports[l].size() != 0 ? reports[l][0] : lane_handle(l);
      wheel_seq_cancel[l] = reports[l].size() != 0 ? report_cancel[l][0] : 1'b0;
    end
    dc_seq_valid_s0 = dc_delay_valid[2];
    dc_seq_record_s0 = dc_delay_record[2];
    dc_seq_ahead_valid[0] = dc_delay_valid[1];
    dc_seq_ahead_handle[0] = dc_delay_record[1].token[HANDLE_W-1:0];
    dc_seq_ahead_valid[1] = dc_delay_valid[0];
    dc_seq_ahead_handle[1] = dc_delay_record[0].token[HANDLE_W-1:0];
    dc_seq_ahead_valid[2] = dc_receiving && dc_beats >= 2;
    dc_seq_ahead_handle[2] = dc_record.token[HANDLE_W-1:0];
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned i = 0; i < GAP; i++) begin
        lane_seq_busy_valid[l][i] = pipe_valid[l][i+1] && pipe_op[l][i+1].uses_handle;
        lane_seq_busy_handle[l][i] = pipe_op[l][i+1].handle;
      end
    end
    init_done = init_wait == 0;
    cfg_seq_smp_accounts = smp_accounts;
    cfg_seq_scrub_interval = scrub_interval;
    for (int unsigned l = 0; l < NUM_LANES; l++) lane_seq_fresh_count[l] = QUOTA_W'(fresh_count[l]);
  endfunction

  // Clear what the reset clears: every queue and stage in front of the lanes and in them
  function automatic void reset_environment();
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) admission[s].delete();
    unwinds.delete();
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      reports[l].delete();
      report_cancel[l].delete();
      report_gap[l] = 1'b0;
      for (int unsigned i = 1; i <= GAP; i++) pipe_valid[l][i] = 1'b0;
    end
    table_held = 1'b0;
    table_rest = 0;
    walk_active = 1'b0;
    dc_receiving = 1'b0;
    dc_delay_valid = '0;
    init_wait = $urandom_range(12);
    model_table_wait = 0;
    model_phase = 1'b0;
    model_pointer = 0;
    table_age = 0;
    table_since_held = TABLE_BOUND;
    for (int unsigned l = 0; l < NUM_LANES; l++) report_run[l] = 0;
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) turn_wait[s] = 0;
    init_seen = 1'b0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      scrub[l].reset();
      fresh_count[l] = 0;
      scrub_taken[l] = 1'b0;
      scrub_run[l] = 0;
      scrub_urgent_wait[l] = 0;
      pass_steady[l] = 1'b0;
    end
  endfunction

  // Move the environment one cycle on, given what the unit took
  function automatic void advance_environment();
    // Scrubbers see this cycle's initialization, interval and the model's own selection
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      scrub[l].step(init_done, 64'(scrub_interval), scrub_taken[l]);
    end

    // Remove what was taken
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      if (lane_arb_pop[s]) void'(admission[s].pop_front());
    end
    if (seq_unwind_take) void'(unwinds.pop_front());
    if (seq_table_take) begin
      table_held = 1'b0;
      table_rest = 1;
    end
    if (seq_walk_take) begin
      walk_next++;
      if (walk_next >= handles) walk_active = 1'b0;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      report_gap[l] = 1'b0;
      if (seq_wheel_take[l]) begin
        void'(reports[l].pop_front());
        void'(report_cancel[l].pop_front());
      end else if (reports[l].size() != 0 && chance(2)) begin
        // Withdraw the head report, which leaves one cycle with nothing offered
        void'(reports[l].pop_front());
        void'(report_cancel[l].pop_front());
        report_gap[l] = 1'b1;
      end
    end

    // Shift the lane pipelines
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned i = GAP; i > 1; i--) begin
        pipe_valid[l][i] = pipe_valid[l][i-1];
        pipe_op[l][i] = pipe_op[l][i-1];
      end
      pipe_valid[l][1] = seq_lane_valid_s0[l];
      pipe_op[l][1] = seq_lane_op_s0[l];
    end

    // Drop-copy stream: delay stages, then beats of the next record
    dc_delay_valid[2] = dc_delay_valid[1];
    dc_delay_record[2] = dc_delay_record[1];
    dc_delay_valid[1] = dc_delay_valid[0];
    dc_delay_record[1] = dc_delay_record[0];
    dc_delay_valid[0] = 1'b0;
    if (!dc_receiving && chance(dc_percent)) begin
      dc_receiving = 1'b1;
      dc_beats = 0;
      dc_discard = chance(10);
      dc_record = pl_dc_rec_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      dc_record.token[HANDLE_W-1:0] = random_handle();
    end
    if (dc_receiving && !chance(dc_stall_percent)) begin
      dc_beats++;
      if (dc_beats == DROPCOPY_BEATS) begin
        dc_receiving = 1'b0;
        dc_delay_valid[0] = !dc_discard;
        dc_delay_record[0] = dc_record;
      end
    end

    // New arrivals
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      if (admission[s].size() < QUEUE_DEPTH && chance(message_percent)) begin
        admission[s].push_back(random_message(s));
      end
    end
    if (chance(unwind_percent)) begin
      repeat ($urandom_range(1, 4)) unwinds.push_back(random_unwind());
    end
    if (table_rest != 0) begin
      table_rest--;
    end else if (!table_held && chance(table_percent)) begin
      table_held = 1'b1;
      table_command = random_command();
    end
    if (!walk_active && chance(walk_percent)) begin
      walk_active = 1'b1;
      walk_next = 0;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (reports[l].size() < REPORT_DEPTH && chance(report_percent)) begin
        reports[l].push_back(lane_handle(l));
        report_cancel[l].push_back(1'($urandom));
      end
    end
    if (chance(1)) smp_accounts = random_accounts();
    if (init_wait != 0) init_wait--;

    // Never-used counters only grow, and a new interval may be written at any time
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (fresh_count[l] < HANDLE_DEPTH / 2 && chance(fresh_percent)) fresh_count[l]++;
    end
    if ($urandom_range(999) < scrub_change_permille) begin
      scrub_interval = interval_choice[pick_range(INTERVAL_CHOICES)];
      for (int unsigned l = 0; l < NUM_LANES; l++) pass_steady[l] = 1'b0;
    end
  endfunction

  function automatic logic [NUM_ACCOUNTS-1:0] random_accounts();
    logic [NUM_ACCOUNTS-1:0] value;
    for (int unsigned a = 0; a < NUM_ACCOUNTS; a++) value[a] = chance(smp_percent);
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the selection
  // ---------------------------------------------------------------------------

  // A handle waits while its own lane has an operation on it in the 4 stages after select,
  // or a drop-copy record on it is about to enter
  function automatic bit handle_waits(logic [HANDLE_W-1:0] handle);
    bit lane;
    lane = handle[0];
    for (int unsigned i = 1; i <= GAP; i++) begin
      if (pipe_valid[lane][i] && pipe_op[lane][i].uses_handle && pipe_op[lane][i].handle == handle)
        return 1'b1;
    end
    for (int unsigned i = 0; i < 3; i++) begin
      if (dc_seq_ahead_valid[i] && dc_seq_ahead_handle[i] == handle) return 1'b1;
    end
    return 1'b0;
  endfunction

  // An offered report of either wheel keeps other operations off its handle
  function automatic bit report_on(logic [HANDLE_W-1:0] handle);
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (wheel_seq_valid[l] && wheel_seq_handle[l] == handle) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit lane_in_bubble(bit lane);
    pl_table_cmd_t command;
    command = pipe_op[lane][1].payload.table_cmd.command;
    return pipe_valid[lane][1] && pipe_op[lane][1].source == SRC_TABLE &&
        command.table_id == TABLE_SLOT && command.write && !command.error;
  endfunction

  function automatic bit new_order_in_gap(bit lane);
    for (int unsigned i = 1; i <= GAP; i++) begin
      if (pipe_valid[lane][i] && pipe_op[lane][i].source == SRC_MESSAGE &&
          pipe_op[lane][i].payload.msg.mtype == MSG_NEW)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit record_near(bit lane, logic [HANDLE_W-1:0] handle);
    for (int unsigned i = 1; i <= GAP; i++) begin
      if (pipe_valid[lane][i] && pipe_op[lane][i].source == SRC_DROPCOPY &&
          pipe_op[lane][i].handle == handle)
        return 1'b1;
    end
    for (int unsigned i = 0; i < 3; i++) begin
      if (dc_seq_ahead_valid[i] && dc_seq_ahead_handle[i] == handle) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit command_lane(pl_table_cmd_t command);
    if (command.table_id == TABLE_SLOT || command.table_id == TABLE_ORDER) return command.index[0];
    return 1'b0;
  endfunction

  // Every source's offer, with its lane and the operation it would become
  function automatic void build_offers(ref offer_t offers[$]);
    offer_t        offer;
    pl_table_cmd_t command;
    bit            order_command;
    bit            hold_handle;
    bit            hold_new;
    bit            hold_urgent;
    bit            table_side;

    command = table_seq_command;
    order_command = command.table_id == TABLE_ORDER && !command.error;
    table_side = command_lane(command);
    hold_handle = table_seq_valid && order_command && init_done;
    hold_new = hold_handle && !record_near(table_side, command.index);
    hold_urgent = hold_handle && model_table_wait >= 8;
    offers.delete();

    offer = '{kind: KIND_DROPCOPY, index: 0, ready: dc_seq_valid_s0, default: '0};
    offer.op.source = SRC_DROPCOPY;
    offer.op.uses_handle = 1'b1;
    offer.op.handle = dc_seq_record_s0.token[HANDLE_W-1:0];
    offer.op.payload.dropcopy.record = dc_seq_record_s0;
    offer.lane = offer.op.handle[0];
    offers.push_back(offer);

    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      offer = '{kind: KIND_REPORT, index: l, lane: 1'(l), default: '0};
      offer.op.source = SRC_DEADLINE;
      offer.op.uses_handle = 1'b1;
      offer.op.handle = wheel_seq_handle[l];
      offer.op.payload.unwind.unwind.handle = wheel_seq_handle[l];
      offer.op.payload.unwind.unwind.mtype = wheel_seq_cancel[l] ? MSG_CANCEL : MSG_NEW;
      offer.ready = wheel_seq_valid[l] && init_done && !model_phase &&
          !handle_waits(wheel_seq_handle[l]);
      offers.push_back(offer);
    end

    offer = '{kind: KIND_UNWIND, index: 0, default: '0};
    offer.op.source = SRC_UNWIND;
    offer.op.uses_handle = 1'b1;
    offer.op.handle = unwind_seq_data.handle;
    offer.op.payload.unwind.unwind = unwind_seq_data;
    offer.lane = unwind_seq_data.handle[0];
    offer.ready = unwind_seq_valid && !lane_in_bubble(offer.lane) &&
        !handle_waits(unwind_seq_data.handle) && !report_on(unwind_seq_data.handle) &&
        !(hold_urgent && unwind_seq_data.handle == command.index);
    offers.push_back(offer);

    offer = '{kind: KIND_TABLE, index: 0, default: '0};
    offer.op.source = SRC_TABLE;
    offer.op.uses_handle = order_command;
    offer.op.handle = command.index;
    offer.op.payload.table_cmd.command = command;
    offer.lane = table_side;
    offer.ready = table_seq_valid && init_done && !lane_in_bubble(1'b0) && !lane_in_bubble(1'b1);
    if (order_command && report_on(command.index)) offer.ready = 1'b0;
    if (command.table_id == TABLE_SLOT && command.write && !command.error &&
        dc_seq_ahead_valid[0] && dc_seq_ahead_handle[0][0] == table_side)
      offer.ready = 1'b0;
    if (order_command && (new_order_in_gap(table_side) || handle_waits(command.index)))
      offer.ready = 1'b0;
    offers.push_back(offer);

    offer = '{kind: KIND_WALK, index: 0, default: '0};
    offer.op.source = SRC_WALK;
    offer.op.uses_handle = 1'b1;
    offer.op.handle = walk_seq_handle;
    offer.lane = walk_seq_handle[0];
    offer.ready = walk_seq_valid && !unwind_seq_valid && !lane_in_bubble(offer.lane) &&
        !handle_waits(walk_seq_handle) && !(hold_urgent && walk_seq_handle == command.index) &&
        !report_on(walk_seq_handle);
    if ((pipe_valid[0][1] && pipe_op[0][1].source == SRC_WALK) ||
        (pipe_valid[1][1] && pipe_op[1][1].source == SRC_WALK)) begin
      if (arb_lane_valid != '0) offer.ready = 1'b0;
    end
    offers.push_back(offer);

    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      pl_msg_t msg;
      bit      new_order;
      msg = arb_lane_msg[s];
      new_order = msg.mtype == MSG_NEW;
      offer = '{kind: KIND_MESSAGE, index: s, default: '0};
      offer.op.source = SRC_MESSAGE;
      offer.op.participate = cfg_seq_smp_accounts[msg.account];
      offer.op.uses_handle = !new_order;
      offer.op.handle = msg.token[HANDLE_W-1:0];
      offer.op.payload.msg = msg;
      offer.lane = msg.mtype == MSG_CANCEL ? msg.token[0] : msg.slot[0];
      offer.ready = arb_lane_valid[s] && !lane_in_bubble(offer.lane);
      if (new_order && hold_new && offer.lane == table_side) offer.ready = 1'b0;
      if (!new_order && hold_handle && offer.op.handle == command.index) offer.ready = 1'b0;
      if (!new_order && handle_waits(offer.op.handle)) offer.ready = 1'b0;
      if (!new_order && report_on(offer.op.handle)) offer.ready = 1'b0;
      offers.push_back(offer);
    end

    // Scrub reads: the entry is named only below the never-used counter, and a read that
    // names it waits like a walk read
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      bit entry;
      entry = scrub[l].index < fresh_count[l];
      offer = '{kind: KIND_SCRUB, index: l, lane: 1'(l), default: '0};
      offer.op.source = SRC_SCRUB;
      offer.op.uses_handle = entry;
      offer.op.handle = {(HANDLE_W - 1)'(scrub[l].index), 1'(l)};
      offer.op.payload.scrub.scrub.last = scrub[l].last();
      offer.op.payload.scrub.scrub.entry = entry;
      offer.op.payload.scrub.scrub.slot_index = (SLOT_W - 1)'(scrub[l].slot_index());
      offer.ready = scrub[l].offered && init_done && !lane_in_bubble(offer.lane);
      if (entry && (handle_waits(offer.op.handle) || report_on(offer.op.handle) ||
                    (hold_urgent && offer.op.handle == command.index))) begin
        offer.ready = 1'b0;
      end
      offers.push_back(offer);
    end
  endfunction

  function automatic int scrub_offer(offer_t offers[$], int unsigned lane);
    foreach (offers[i]) begin
      if (offers[i].kind == KIND_SCRUB && offers[i].index == int'(lane)) return i;
    end
    return -1;
  endfunction

  // The pairing rule, with the reason a pair is refused
  function automatic block_e refusal(offer_t one, offer_t two);
    bit          one_strategy;
    bit          two_strategy;
    pl_unwind_t  one_unwind;
    pl_unwind_t  two_unwind;
    bit [PORT_W-1:0] one_port, two_port;
    bit [SESSION_W-1:0] one_session, two_session;
    bit [ACCOUNT_W-1:0] one_account, two_account;
    bit [SYMBOL_W-1:0] one_symbol, two_symbol;
    bit          one_account_op, two_account_op;
    bit          one_ladder, two_ladder;

    if (one.kind == KIND_TABLE || two.kind == KIND_TABLE) return BLOCK_TABLE;
    if (one.kind == KIND_REPORT || two.kind == KIND_REPORT) return BLOCK_COUNT;
    if (one.kind == KIND_SCRUB || two.kind == KIND_SCRUB) return BLOCK_COUNT;
    if (one.kind == KIND_DROPCOPY || two.kind == KIND_DROPCOPY) begin
      offer_t other;
      other = one.kind == KIND_DROPCOPY ? two : one;
      if (other.kind == KIND_WALK) return BLOCK_COUNT;
      if (other.kind == KIND_MESSAGE && other.op.payload.msg.mtype == MSG_CANCEL) return BLOCK_COUNT;
      return BLOCK_KIND;
    end
    if (one.kind == KIND_WALK || two.kind == KIND_WALK) return BLOCK_KIND;

    one_unwind = one.op.payload.unwind.unwind;
    two_unwind = two.op.payload.unwind.unwind;
    if (one.kind == KIND_MESSAGE) begin
      one_port = one.op.payload.msg.port;
      one_session = one.op.payload.msg.session;
      one_account = one.op.payload.msg.account;
      one_symbol = one.op.payload.msg.symbol;
      one_account_op = one.op.payload.msg.mtype != MSG_CANCEL;
      one_ladder = one_account_op && one.op.participate;
    end else begin
      one_port = one_unwind.port;
      one_session = one_unwind.session;
      one_account = one_unwind.account;
      one_symbol = one_unwind.symbol;
      one_account_op = one_unwind.mtype == MSG_NEW || one_unwind.mtype == MSG_REPLACE;
      one_ladder = one_account_op;
    end
    if (two.kind == KIND_MESSAGE) begin
      two_port = two.op.payload.msg.port;
      two_session = two.op.payload.msg.session;
      two_account = two.op.payload.msg.account;
      two_symbol = two.op.payload.msg.symbol;
      two_account_op = two.op.payload.msg.mtype != MSG_CANCEL;
      two_ladder = two_account_op && two.op.participate;
    end else begin
      two_port = two_unwind.port;
      two_session = two_unwind.session;
      two_account = two_unwind.account;
      two_symbol = two_unwind.symbol;
      two_account_op = two_unwind.mtype == MSG_NEW || two_unwind.mtype == MSG_REPLACE;
      two_ladder = two_account_op;
    end
    if (one_port == two_port) return BLOCK_PORT;
    if (one_session == two_session) return BLOCK_SESSION;
    if (one_account_op && two_account_op && one_account == two_account) return BLOCK_ACCOUNT;
    if (one_ladder && two_ladder && one_symbol[1:0] == two_symbol[1:0]) return BLOCK_BANK;
    return BLOCK_COUNT;
  endfunction

  // Offers in the order they are considered: first pick, then second pick
  function automatic int first_choice(offer_t offers[$]);
    int order[$];
    order.push_back(KIND_DROPCOPY);
    for (int i = 0; i < offers.size(); i++) begin
      if (offers[i].kind == KIND_REPORT) order.push_back(i);
    end
    for (int i = 0; i < offers.size(); i++) begin
      if (offers[i].kind == KIND_TABLE && model_table_wait >= 8) order.push_back(i);
    end
    for (int i = 0; i < offers.size(); i++) begin
      if (offers[i].kind inside {KIND_UNWIND, KIND_TABLE, KIND_WALK}) order.push_back(i);
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (scrub[l].urgent()) order.push_back(scrub_offer(offers, l));
    end
    for (int unsigned n = 0; n < NUM_SESSIONS; n++) begin
      order.push_back(message_offer(offers, (model_pointer + n) % NUM_SESSIONS));
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (!scrub[l].urgent()) order.push_back(scrub_offer(offers, l));
    end
    foreach (order[i]) begin
      if (offers[order[i]].ready) return order[i];
    end
    return -1;
  endfunction

  function automatic int message_offer(offer_t offers[$], int unsigned session);
    foreach (offers[i]) begin
      if (offers[i].kind == KIND_MESSAGE && offers[i].index == int'(session)) return i;
    end
    return -1;
  endfunction

  function automatic int second_choice(offer_t offers[$], int first, ref bit counted);
    int order[$];
    foreach (offers[i]) begin
      if (offers[i].kind inside {KIND_REPORT, KIND_UNWIND, KIND_WALK}) order.push_back(i);
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (scrub[l].urgent()) order.push_back(scrub_offer(offers, l));
    end
    for (int unsigned n = 0; n < NUM_SESSIONS; n++) begin
      order.push_back(message_offer(offers, (model_pointer + n) % NUM_SESSIONS));
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (!scrub[l].urgent()) order.push_back(scrub_offer(offers, l));
    end
    foreach (order[i]) begin
      offer_t candidate;
      block_e reason;
      candidate = offers[order[i]];
      if (order[i] == first || !candidate.ready || candidate.lane == offers[first].lane) continue;
      reason = refusal(offers[first], candidate);
      if (reason == BLOCK_COUNT) return order[i];
      if (!counted) block_count[reason]++;
    end
    counted = 1'b1;
    return -1;
  endfunction

  // Scrub bounds and the cases the scrub tests must reach, from the model's choice
  function automatic void check_scrub(offer_t offers[$], int first, int second);
    if (init_done && !init_seen) begin
      init_seen = 1'b1;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        pass_start[l] = cycle;
        pass_steady[l] = 1'b1;
      end
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      offer_t offer;
      bit     other;
      bit     taken_before;
      bit     lane_message_ready;
      offer = offers[scrub_offer(offers, l)];
      other = !1'(l);

      // Count why an offered read was held back
      if (scrub[l].offered && init_done) begin
        if (lane_in_bubble(1'(l))) scrub_bubble_waits++;
        else if (!offer.ready) scrub_handle_waits++;
      end

      // What took the lane ahead of the read: a record, report, table command, unwind or walk
      taken_before = 1'b0;
      lane_message_ready = 1'b0;
      foreach (offers[i]) begin
        if (i != first && i != second) continue;
        if (offers[i].kind == KIND_TABLE) taken_before = 1'b1;
        if (offers[i].lane == 1'(l) && offers[i].kind inside {KIND_DROPCOPY, KIND_REPORT,
                                                                 KIND_UNWIND, KIND_WALK}) begin
          taken_before = 1'b1;
        end
      end
      foreach (offers[i]) begin
        if (offers[i].kind == KIND_MESSAGE && offers[i].ready && offers[i].lane == 1'(l)) begin
          lane_message_ready = 1'b1;
        end
      end

      // An urgent read that is ready goes in the first cycle nothing above it takes its lane,
      // and under records at most one every 4 cycles and reports in even cycles it waits at
      // most 3 such cycles in a row
      if (scrub[l].urgent() && offer.ready && !scrub_taken[l] && !taken_before) begin
        fail($sformatf("urgent scrub read of lane %0d passed over with its lane free", l));
      end
      if (scrub[l].urgent() && offer.ready && !scrub_taken[l] && !seq_table_take &&
          !(seq_lane_valid_s0[l] && seq_lane_op_s0[l].source inside {SRC_UNWIND, SRC_WALK})) begin
        scrub_run[l]++;
        if (scrub_run[l] > scrub_run_max) scrub_run_max = scrub_run[l];
        if (scrub_run[l] > URGENT_RUN_BOUND) begin
          fail($sformatf("urgent scrub read of lane %0d waited", l));
        end
      end else begin
        scrub_run[l] = 0;
      end
      if (scrub[l].urgent() && !scrub_taken[l]) begin
        scrub_urgent_wait[l]++;
        if (scrub_urgent_wait[l] > scrub_urgent_wait_max) begin
          scrub_urgent_wait_max = scrub_urgent_wait[l];
        end
      end else begin
        scrub_urgent_wait[l] = 0;
      end

      if (!scrub_taken[l]) continue;
      scrub_reads++;
      if (seq_lane_valid_s0[other] && seq_lane_op_s0[other].source == SRC_MESSAGE) begin
        case (seq_lane_op_s0[other].payload.msg.mtype)
          MSG_NEW:     scrub_beside_type[0]++;
          MSG_REPLACE: scrub_beside_type[1]++;
          MSG_CANCEL:  scrub_beside_type[2]++;
          default: ;
        endcase
      end
      if (offer.op.payload.scrub.scrub.entry) scrub_entries++;
      if (scrub[l].urgent()) begin
        scrub_urgent_reads++;
        if (lane_message_ready) scrub_over_message++;
      end
      if (scrub_interval == 0) scrub_while_off++;

      // Time each pass from the end of the one before, or from initialization
      if (offer.op.payload.scrub.scrub.last) begin
        longint unsigned span;
        longint unsigned limit;
        scrub_passes++;
        span = cycle - pass_start[l];
        limit = 64'(SCRUB_READS) * scrub_interval;
        if (pass_steady[l] && scrub_interval >= 256) begin
          passes_timed++;
          if (span > pass_longest) pass_longest = span;
          if (100 * span > 101 * limit) begin
            fail($sformatf("scrub pass of lane %0d took %0d cycles, bound %0d plus 1 percent",
                           l, span, limit));
          end
        end
        pass_start[l] = cycle;
        pass_steady[l] = 1'b1;
      end
    end
  endfunction

  // Compare the unit with the model for this cycle, then move the model on
  function automatic void check_cycle();
    offer_t      offers[$];
    int          first;
    int          second;
    int          winner;
    bit          counted;
    bit          expect_valid [NUM_LANES];
    pl_lane_op_t expect_op    [NUM_LANES];
    logic [NUM_SESSIONS-1:0] expect_pop;
    bit          expect_unwind;
    bit          expect_table;
    bit          expect_walk;
    logic [NUM_LANES-1:0] expect_report;
    bit          messages_only;
    kind_e       kinds[NUM_LANES];

    build_offers(offers);
    first = first_choice(offers);
    counted = 1'b0;
    second = first < 0 ? -1 : second_choice(offers, first, counted);

    expect_valid = '{default: 1'b0};
    expect_op = '{default: '0};
    expect_pop = '0;
    expect_unwind = 1'b0;
    expect_table = 1'b0;
    expect_walk = 1'b0;
    expect_report = '0;
    scrub_taken = '{default: 1'b0};
    foreach (offers[i]) begin
      if (i != first && i != second) continue;
      expect_valid[offers[i].lane] = 1'b1;
      expect_op[offers[i].lane] = offers[i].op;
      case (offers[i].kind)
        KIND_MESSAGE: expect_pop[offers[i].index] = 1'b1;
        KIND_UNWIND:  expect_unwind = 1'b1;
        KIND_TABLE:   expect_table = 1'b1;
        KIND_WALK:    expect_walk = 1'b1;
        KIND_REPORT:  expect_report[offers[i].index] = 1'b1;
        KIND_SCRUB:   scrub_taken[offers[i].index] = 1'b1;
        default: ;
      endcase
    end

    if (trace) begin
      foreach (offers[i]) begin
        if (i == first || i == second) begin
          $display("trace %0d: lane %0d %s %0d source %0d port %0d session %0d account %0d symbol %0d participate %0b",
                   cycle, offers[i].lane, kind_name(offers[i].kind), offers[i].index,
                   offers[i].op.source, offers[i].op.payload.msg.port,
                   offers[i].op.payload.msg.session, offers[i].op.payload.msg.account,
                   offers[i].op.payload.msg.symbol, offers[i].op.participate);
        end
      end
      if (table_seq_valid) begin
        $display("trace %0d: table %0d index %0d write %0b error %0b waited %0d", cycle,
                 table_seq_command.table_id, table_seq_command.index, table_seq_command.write,
                 table_seq_command.error, model_table_wait);
      end
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (seq_lane_valid_s0[l]) begin
          $display("trace %0d: unit lane %0d source %0d handle %0d", cycle, l,
                   seq_lane_op_s0[l].source, seq_lane_op_s0[l].handle);
        end
      end
    end

    // Compare
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (seq_lane_valid_s0[l] !== expect_valid[l]) begin
        fail($sformatf("lane %0d valid %b, model %b", l, seq_lane_valid_s0[l], expect_valid[l]));
      end else if (expect_valid[l] && seq_lane_op_s0[l] !== expect_op[l]) begin
        fail($sformatf("lane %0d operation source %0d handle %0d, model source %0d handle %0d", l,
                       seq_lane_op_s0[l].source, seq_lane_op_s0[l].handle, expect_op[l].source,
                       expect_op[l].handle));
      end
    end
    if (lane_arb_pop !== expect_pop) fail($sformatf("pops %b, model %b", lane_arb_pop, expect_pop));
    if (seq_unwind_take !== expect_unwind) fail("unwind take differs from the model");
    if (seq_table_take !== expect_table) fail("table take differs from the model");
    if (seq_walk_take !== expect_walk) fail("walk take differs from the model");
    if (seq_wheel_take !== expect_report) fail("report take differs from the model");

    // Wait bounds, measured on the unit's own outputs
    if (init_done && table_seq_valid && !seq_table_take) begin
      bit held;
      held = table_seq_command.table_id == TABLE_ORDER && !table_seq_command.error &&
          (handle_waits(table_seq_command.index) || report_on(table_seq_command.index));
      if (!held && table_age >= TABLE_BOUND && table_since_held >= TABLE_HELD_BOUND) begin
        fail($sformatf("table command waited %0d cycles, %0d since its handle was held",
                       table_age, table_since_held));
      end
      table_age++;
      table_since_held = held ? 1 : table_since_held + 1;
      if (table_age > table_age_max) table_age_max = table_age;
    end else begin
      table_age = 0;
      table_since_held = TABLE_BOUND;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (wheel_seq_valid[l] && init_done && !handle_waits(wheel_seq_handle[l]) &&
          !seq_wheel_take[l]) begin
        report_run[l]++;
        if (report_run[l] > report_run_max) report_run_max = report_run[l];
        if (report_run[l] > REPORT_RUN_BOUND) fail($sformatf("report of lane %0d waited", l));
      end else begin
        report_run[l] = 0;
      end
    end
    messages_only = seq_lane_valid_s0 != '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (seq_lane_valid_s0[l] && seq_lane_op_s0[l].source != SRC_MESSAGE) messages_only = 1'b0;
    end
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      int index;
      index = message_offer(offers, s);
      if (!offers[index].ready || lane_arb_pop[s]) begin
        turn_wait[s] = 0;
      end else if (messages_only) begin
        turn_wait[s]++;
        if (turn_wait[s] > turn_wait_max) turn_wait_max = turn_wait[s];
        if (turn_wait[s] > TURN_BOUND) fail($sformatf("queue %0d passed over out of turn", s));
      end
    end

    check_scrub(offers, first, second);

    // Statistics
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      kinds[l] = KIND_NONE;
      if (seq_lane_valid_s0[l]) begin
        lane_count[l]++;
        foreach (offers[i]) begin
          if ((i == first || i == second) && offers[i].lane == 1'(l)) kinds[l] = offers[i].kind;
        end
      end
    end
    if (kinds[0] != KIND_NONE && kinds[1] != KIND_NONE) begin
      paired_cycles++;
      pair_count[kinds[0] < kinds[1] ? kinds[0] : kinds[1]][kinds[0] < kinds[1] ? kinds[1] :
          kinds[0]]++;
    end
    if (second >= 0 && offers[second].kind == KIND_MESSAGE) second_messages++;
    foreach (offers[i]) begin
      if ((i == first || i == second) && offers[i].kind == KIND_MESSAGE &&
          offers[i].op.payload.msg.mtype == MSG_REPLACE &&
          offers[i].op.payload.msg.slot[0] != offers[i].op.payload.msg.token[0])
        cross_replaces++;
    end

    // Move the model on: urgency count, phase and round-robin pointer
    model_phase = !model_phase;
    if (seq_table_take || !table_seq_valid) model_table_wait = 0;
    else if (model_table_wait < 8) model_table_wait++;
    winner = -1;
    for (int unsigned n = 0; n < NUM_SESSIONS; n++) begin
      int index;
      index = message_offer(offers, (model_pointer + n) % NUM_SESSIONS);
      if (winner < 0 && offers[index].ready) winner = index;
    end
    if (first >= 0 && offers[first].kind == KIND_MESSAGE) begin
      model_pointer = (offers[first].index + 1) % NUM_SESSIONS;
    end else if (second >= 0 && offers[second].kind == KIND_MESSAGE && second == winner) begin
      model_pointer = (offers[second].index + 1) % NUM_SESSIONS;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  function automatic void require(bit condition, string what);
    if (!condition) fail($sformatf("stimulus never reached: %s", what));
  endfunction

  // Each scrub test insists on the cases it is written for
  function automatic void require_scrub(string test_name);
    require(scrub_reads != 0, "a scrub read");
    case (test_name)
      "scrub": begin
        for (int a = 0; a < KIND_NONE; a++) begin
          kind_e kind;
          kind = kind_e'(a);
          if (kind == KIND_TABLE) begin
            require(pair_count[KIND_TABLE][KIND_SCRUB] == 0,
                    "no scrub read beside a table command");
          end else begin
            require(pair_count[kind][KIND_SCRUB] != 0,
                    $sformatf("a scrub read beside a %s", kind_name(kind)));
          end
        end
        require(scrub_beside_type[0] != 0, "a scrub read beside a new order");
        require(scrub_beside_type[1] != 0, "a scrub read beside a replace");
        require(scrub_beside_type[2] != 0, "a scrub read beside a cancel");
        require(scrub_entries != 0 && scrub_entries != scrub_reads,
                "scrub reads with and without their entry");
        require(scrub_handle_waits != 0, "a scrub read held by its handle");
        require(scrub_bubble_waits != 0, "a scrub read held after a slot write");
        require(scrub_while_off != 0, "a scrub read taken after the interval was set to 0");
        require(scrub_passes != 0, "a scrub pass that wraps");
      end
      "scrub_load": begin
        require(scrub_over_message != 0, "an urgent scrub read ahead of a ready message");
        require(scrub_run_max != 0, "an urgent scrub read passed over");
      end
      "scrub_pass": require(passes_timed >= 4, "four timed scrub passes");
      "scrub_full": require(scrub_passes >= 2, "two full-size scrub passes");
      default: ;
    endcase
  endfunction

  task automatic reset_pulse();
    rst_n = 1'b0;
    reset_environment();
    drive_inputs();
    repeat ($urandom_range(1, 3)) @(negedge clk);
    rst_n = 1'b1;
    resets_done++;
  endtask

  initial begin
    longint unsigned reset_at[$];
    string           test_name;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("ports=%d", ports));
    void'($value$plusargs("accounts=%d", accounts));
    void'($value$plusargs("handles=%d", handles));
    void'($value$plusargs("symbols=%d", symbols));
    void'($value$plusargs("dc=%d", dc_percent));
    void'($value$plusargs("dc_stall=%d", dc_stall_percent));
    void'($value$plusargs("unwinds=%d", unwind_percent));
    void'($value$plusargs("tables=%d", table_percent));
    void'($value$plusargs("reports=%d", report_percent));
    void'($value$plusargs("walks=%d", walk_percent));
    void'($value$plusargs("messages=%d", message_percent));
    void'($value$plusargs("smp=%d", smp_percent));
    void'($value$plusargs("same_slot=%d", same_slot_percent));
    void'($value$plusargs("scrub_interval=%d", scrub_interval));
    void'($value$plusargs("scrub_change=%d", scrub_change_permille));
    void'($value$plusargs("fresh=%d", fresh_percent));
    trace = $test$plusargs("trace");
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("pl_pair_sequencer_tb: %s, seed %0d, %0d cycles, %0d resets, %0d ports, %0d accounts,",
             test_name, seed, cycles, resets, ports, accounts);
    $display("  %0d handles, %0d symbols, percent: record %0d, unwind %0d, table %0d, report %0d,",
             handles, symbols, dc_percent, unwind_percent, table_percent, report_percent);
    $display("  walk %0d, message %0d, participation %0d", walk_percent, message_percent,
             smp_percent);
    $display("  scrub interval %0d, %0d changes per 1000 cycles, %0d reads a pass, never-used %0d",
             scrub_interval, scrub_change_permille, SCRUB_READS, fresh_percent);

    for (int unsigned r = 0; r < resets; r++) reset_at.push_back(64'($urandom_range(100, cycles - 100)));
    smp_accounts = random_accounts();
    for (int unsigned l = 0; l < NUM_LANES; l++) scrub[l] = new(SLOT_DEPTH, HANDLE_DEPTH);
    reset_environment();
    drive_inputs();
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < 64'(cycles); cycle++) begin
      foreach (reset_at[r]) begin
        if (reset_at[r] == cycle) begin
          $display("pl_pair_sequencer_tb: reset in cycle %0d", cycle);
          reset_pulse();
        end
      end
      drive_inputs();
      #0.2;
      check_cycle();
      advance_environment();
      @(negedge clk);
      if (cycle % 20000 == 19999) begin
        $display("pl_pair_sequencer_tb: %0d cycles, %0d paired, %0d errors", cycle + 1,
                 paired_cycles, errors);
      end
    end

    // Report what the run reached, and insist on the cases it is meant to reach
    $display("pl_pair_sequencer_tb: lane operations %0d and %0d, %0d paired cycles",
             lane_count[0], lane_count[1], paired_cycles);
    for (int a = 0; a < KIND_NONE; a++) begin
      for (int b = a; b < KIND_NONE; b++) begin
        if (pair_count[a][b] != 0) begin
          $display("  pair %-8s %-8s %0d", kind_name(kind_e'(a)), kind_name(kind_e'(b)),
                   pair_count[a][b]);
        end
      end
    end
    $display("  refused beside the first: table %0d, kind %0d, port %0d, session %0d,",
             block_count[BLOCK_TABLE], block_count[BLOCK_KIND], block_count[BLOCK_PORT],
             block_count[BLOCK_SESSION]);
    $display("  account %0d, bank %0d", block_count[BLOCK_ACCOUNT], block_count[BLOCK_BANK]);
    $display("  longest waits: table %0d, free report %0d, queue in turn %0d (bounds %0d or held, %0d, %0d)",
             table_age_max, report_run_max, turn_wait_max, TABLE_BOUND, REPORT_RUN_BOUND,
             TURN_BOUND);
    $display("  %0d second-pick messages, %0d cross-lane replaces, %0d resets", second_messages,
             cross_replaces, resets_done);

    $display("  scrub reads %0d (%0d with entry, %0d urgent, %0d ahead of a message), %0d passes",
             scrub_reads, scrub_entries, scrub_urgent_reads, scrub_over_message, scrub_passes);
    $display("  scrub waits: handle %0d, slot write %0d cycles, %0d reads while off, %0d dropped",
             scrub_handle_waits, scrub_bubble_waits, scrub_while_off,
             scrub[0].dropped + scrub[1].dropped);
    $display("  longest urgent scrub wait %0d, in a free run %0d (bound %0d)",
             scrub_urgent_wait_max, scrub_run_max, URGENT_RUN_BOUND);
    $display("  %0d scrub passes timed, longest %0d cycles", passes_timed, pass_longest);

    require(paired_cycles != 0, "a paired cycle");
    require(pair_count[KIND_MESSAGE][KIND_MESSAGE] != 0, "two messages paired");
    require(block_count[BLOCK_PORT] != 0, "a pair refused for its port");
    require(block_count[BLOCK_ACCOUNT] != 0, "a pair refused for its account");
    require(block_count[BLOCK_BANK] != 0, "a pair refused for its ladder bank");
    if (dc_percent != 0) begin
      require(pair_count[KIND_DROPCOPY][KIND_MESSAGE] != 0, "a record beside a cancel");
      require(block_count[BLOCK_KIND] != 0, "a pair refused for its kinds");
    end
    if (report_percent != 0) begin
      require(pair_count[KIND_REPORT][KIND_REPORT] != 0, "two reports paired");
      require(pair_count[KIND_REPORT][KIND_MESSAGE] != 0, "a report beside a message");
    end
    if (unwind_percent != 0) begin
      require(pair_count[KIND_UNWIND][KIND_MESSAGE] != 0, "an unwind beside a message");
      require(block_count[BLOCK_SESSION] != 0, "a pair refused for its session");
    end
    if (walk_percent != 0 && dc_percent != 0) begin
      require(pair_count[KIND_DROPCOPY][KIND_WALK] != 0, "a walk read beside a record");
    end
    if (table_percent != 0) begin
      require(block_count[BLOCK_TABLE] != 0, "a table command alone");
    end
    if (resets != 0) require(resets_done == resets, "every reset");
    if (scrub_interval != 0 || scrub_change_permille != 0) require_scrub(test_name);

    if (errors == 0) begin
      $display("PASS pair sequencer %s (%0d cycles, %0d paired)", test_name, cycles,
               paired_cycles);
    end else begin
      $display("FAIL pair sequencer %s (%0d errors)", test_name, errors);
      $fatal(1, "pl_pair_sequencer_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
