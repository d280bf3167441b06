// Pair sequencer proof

module pl_pair_sequencer_formal
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned HANDLES  = 8,
    parameter int unsigned PORTS    = 4,
    parameter int unsigned ACCOUNTS = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    init_done,
    input logic          [NUM_ACCOUNTS-1:0]        cfg_seq_smp_accounts,
    input logic          [            31:0]        cfg_seq_scrub_interval,
    input logic          [   NUM_LANES-1:0][QUOTA_W-1:0] lane_seq_fresh_count,
    // Drop-copy record whose last beat is accepted, and a token beat in hand
    input logic                                    record_valid,
    input pl_dc_rec_t                              record,
    input logic                                    token_valid,
    input logic          [    HANDLE_W-1:0]        token_handle,
    input logic                                    unwind_seq_valid,
    input pl_unwind_t                              unwind_seq_data,
    input logic                                    table_seq_valid,
    input pl_table_cmd_t                           table_seq_command,
    input logic                                    walk_seq_valid,
    input logic          [    HANDLE_W-1:0]        walk_seq_handle,
    input logic          [   NUM_LANES-1:0]        wheel_seq_valid,
    input logic          [   NUM_LANES-1:0][HANDLE_W-1:0] wheel_seq_handle,
    input logic          [   NUM_LANES-1:0]        wheel_seq_cancel,
    input logic          [NUM_SESSIONS-1:0]        arb_lane_valid,
    input pl_msg_t       [NUM_SESSIONS-1:0]        arb_lane_msg,
    output logic                                   seq_unwind_take,
    output logic                                   seq_table_take,
    output logic                                   seq_walk_take,
    output logic         [   NUM_LANES-1:0]        seq_wheel_take,
    output logic         [NUM_SESSIONS-1:0]        lane_arb_pop,
    output logic         [   NUM_LANES-1:0]        seq_lane_valid_s0
);

  localparam int unsigned GAP = HANDLE_GAP - 1;
  localparam int unsigned TABLE_BOUND = 11;
  localparam int unsigned TABLE_HELD_BOUND = 8;
  localparam int unsigned REPORT_RUN_BOUND = 3;
  localparam int unsigned TURN_BOUND = NUM_SESSIONS - 1;
  localparam int unsigned SCRUB_URGENT_AGE = 16;
  localparam int unsigned SCRUB_RUN_BOUND = 3;
  localparam int unsigned SCRUB_INTERVAL_MAX = 7;

  // What the proof keeps of an operation in the stages after select
  typedef struct packed {
    logic                valid;
    logic                uses_handle;
    logic [HANDLE_W-1:0] handle;
    logic                record;
    logic                new_order;
    logic                slot_write;
    logic                walk;
  } stage_t;

  logic                                                 dc_seq_valid_s0;
  pl_dc_rec_t                                           dc_seq_record_s0;
  logic          [             2:0]                     dc_seq_ahead_valid;
  logic          [             2:0][  HANDLE_W-1:0]     dc_seq_ahead_handle;
  logic          [   NUM_LANES-1:0][HANDLE_GAP-2:0]     lane_seq_busy_valid;
  logic          [   NUM_LANES-1:0][HANDLE_GAP-2:0][HANDLE_W-1:0] lane_seq_busy_handle;
  pl_lane_op_t   [   NUM_LANES-1:0]                     seq_lane_op_s0;

  pl_pair_sequencer u_sequencer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .cfg_seq_smp_accounts(cfg_seq_smp_accounts),
      .cfg_seq_scrub_interval(cfg_seq_scrub_interval),
      .lane_seq_fresh_count(lane_seq_fresh_count),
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
  // Environment
  // ---------------------------------------------------------------------------

  // Start in reset, then stay out of it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started == rst_n);

  // Small size: few handles, ports and accounts, so that operations meet often
  assume property (@(posedge clk) !rst_n || 32'(token_handle) < HANDLES &&
                   32'(record.token[HANDLE_W-1:0]) < HANDLES &&
                   32'(unwind_seq_data.handle) < HANDLES && 32'(walk_seq_handle) < HANDLES &&
                   32'(wheel_seq_handle[0]) < HANDLES && 32'(wheel_seq_handle[1]) < HANDLES &&
                   32'(table_seq_command.index) < HANDLES);

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_small_message
    assume property (@(posedge clk) !rst_n || 32'(arb_lane_msg[s].token[HANDLE_W-1:0]) < HANDLES &&
                     32'(arb_lane_msg[s].port) < PORTS && 32'(arb_lane_msg[s].account) < ACCOUNTS &&
                     arb_lane_msg[s].session == SESSION_W'(s) &&
                     arb_lane_msg[s].mtype inside {MSG_NEW, MSG_REPLACE, MSG_CANCEL});
  end

  assume property (@(posedge clk) !rst_n || 32'(unwind_seq_data.port) < PORTS &&
                   32'(unwind_seq_data.account) < ACCOUNTS);

  // Short scrub intervals, so that reads fall due within the depth of the covers. The
  // never-used counters are free.
  assume property (@(posedge clk) !rst_n || 32'(cfg_seq_scrub_interval) <= SCRUB_INTERVAL_MAX);

  // Each wheel offers handles of its own lane
  assume property (@(posedge clk) !rst_n || wheel_seq_handle[0][0] == 1'b0 && wheel_seq_handle[1][0] == 1'b1);

  // Initialization ends once and stays ended
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done;
    end
  end

  assume property (@(posedge clk) !rst_n || !init_done_q || init_done);

  // Drop-copy ingest: a record's token beat is in hand at least one cycle before its last
  // beat, records come at most one every 4 cycles, then pass three delay stages
  logic [3:0]               record_gap_q;
  logic                     token_valid_q;
  logic [HANDLE_W-1:0]      token_handle_q;
  logic [2:0]               delay_valid_q;
  pl_dc_rec_t               delay_record_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_gap_q  <= '0;
      token_valid_q <= 1'b0;
      delay_valid_q <= '0;
    end else begin
      record_gap_q  <= {record_gap_q[2:0], record_valid};
      token_valid_q <= token_valid && !record_valid;
      delay_valid_q <= {delay_valid_q[1:0], record_valid};
    end
  end

  always_ff @(posedge clk) begin
    token_handle_q <= token_handle;
    delay_record_q[0] <= record;
    delay_record_q[1] <= delay_record_q[0];
    delay_record_q[2] <= delay_record_q[1];
  end

  assume property (@(posedge clk) !rst_n || !record_valid || (token_valid_q && token_valid &&
                   token_handle == token_handle_q && record.token[HANDLE_W-1:0] == token_handle));
  assume property (@(posedge clk) !rst_n || !token_valid_q || !token_valid ||
                   token_handle == token_handle_q);
  assume property (@(posedge clk) !rst_n || !(token_valid && |record_gap_q[1:0]));
  assume property (@(posedge clk) !rst_n || !record_valid || record_gap_q[2:0] == '0);

  assign dc_seq_valid_s0 = delay_valid_q[2];
  assign dc_seq_record_s0 = delay_record_q[2];
  assign dc_seq_ahead_valid = {token_valid, delay_valid_q[0], delay_valid_q[1]};
  assign dc_seq_ahead_handle = {
    token_handle, delay_record_q[0].token[HANDLE_W-1:0], delay_record_q[1].token[HANDLE_W-1:0]
  };

  // Lane stages after select, as each lane reports them
  stage_t [NUM_LANES-1:0][GAP:1] stage_q;
  stage_t [NUM_LANES-1:0]        stage_now;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_stage
    pl_table_cmd_t command;

    assign command = seq_lane_op_s0[l].payload.table_cmd.command;
    assign stage_now[l].valid = seq_lane_valid_s0[l];
    assign stage_now[l].uses_handle = seq_lane_op_s0[l].uses_handle;
    assign stage_now[l].handle = seq_lane_op_s0[l].handle;
    assign stage_now[l].record = seq_lane_op_s0[l].source == SRC_DROPCOPY;
    assign stage_now[l].new_order = seq_lane_op_s0[l].source == SRC_MESSAGE &&
        seq_lane_op_s0[l].payload.msg.mtype == MSG_NEW;
    assign stage_now[l].slot_write = seq_lane_op_s0[l].source == SRC_TABLE &&
        command.table_id == TABLE_SLOT && command.write && !command.error;
    assign stage_now[l].walk = seq_lane_op_s0[l].source == SRC_WALK;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q[l] <= '0;
      end else begin
        stage_q[l] <= {stage_q[l][GAP-1:1], stage_now[l]};
      end
    end

    for (genvar i = 0; i < GAP; i++) begin : g_busy
      assign lane_seq_busy_valid[l][i]  = stage_q[l][i+1].valid && stage_q[l][i+1].uses_handle;
      assign lane_seq_busy_handle[l][i] = stage_q[l][i+1].handle;
    end
  end

  // Sources hold what they offer until it is taken. A table command is followed by one
  // idle cycle, and a wheel may withdraw its report.
  logic                                    table_valid_q;
  logic                                    table_take_q;
  pl_table_cmd_t                           table_command_q;
  logic                                    unwind_valid_q;
  logic                                    unwind_take_q;
  pl_unwind_t                              unwind_q;
  logic                                    walk_valid_q;
  logic                                    walk_take_q;
  logic          [    HANDLE_W-1:0]        walk_handle_q;
  logic          [   NUM_LANES-1:0]        wheel_valid_q;
  logic          [   NUM_LANES-1:0]        wheel_take_q;
  logic          [   NUM_LANES-1:0][HANDLE_W-1:0] wheel_handle_q;
  logic          [NUM_SESSIONS-1:0]        message_valid_q;
  logic          [NUM_SESSIONS-1:0]        message_pop_q;
  pl_msg_t       [NUM_SESSIONS-1:0]        message_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_q   <= 1'b0;
      table_take_q    <= 1'b0;
      unwind_valid_q  <= 1'b0;
      unwind_take_q   <= 1'b0;
      walk_valid_q    <= 1'b0;
      walk_take_q     <= 1'b0;
      wheel_valid_q   <= '0;
      wheel_take_q    <= '0;
      message_valid_q <= '0;
      message_pop_q   <= '0;
    end else begin
      table_valid_q   <= table_seq_valid;
      table_take_q    <= seq_table_take;
      unwind_valid_q  <= unwind_seq_valid;
      unwind_take_q   <= seq_unwind_take;
      walk_valid_q    <= walk_seq_valid;
      walk_take_q     <= seq_walk_take;
      wheel_valid_q   <= wheel_seq_valid;
      wheel_take_q    <= seq_wheel_take;
      message_valid_q <= arb_lane_valid;
      message_pop_q   <= lane_arb_pop;
    end
  end

  always_ff @(posedge clk) begin
    table_command_q <= table_seq_command;
    unwind_q        <= unwind_seq_data;
    walk_handle_q   <= walk_seq_handle;
    wheel_handle_q  <= wheel_seq_handle;
    message_q       <= arb_lane_msg;
  end

  assume property (@(posedge clk) !rst_n || !table_valid_q || table_take_q ||
                   (table_seq_valid && table_seq_command == table_command_q));
  assume property (@(posedge clk) !rst_n || !table_take_q || !table_seq_valid);
  assume property (@(posedge clk) !rst_n || !unwind_valid_q || unwind_take_q ||
                   (unwind_seq_valid && unwind_seq_data == unwind_q));
  assume property (@(posedge clk) !rst_n || !walk_valid_q || walk_take_q ||
                   (walk_seq_valid && walk_seq_handle == walk_handle_q));

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_wheel_hold
    assume property (@(posedge clk) !rst_n || !wheel_valid_q[l] || wheel_take_q[l] ||
                     !wheel_seq_valid[l] || wheel_seq_handle[l] == wheel_handle_q[l]);
  end

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_message_hold
    assume property (@(posedge clk) !rst_n || !message_valid_q[s] || message_pop_q[s] ||
                     (arb_lane_valid[s] && arb_lane_msg[s] == message_q[s]));
  end

  // ---------------------------------------------------------------------------
  // Reference rules
  // ---------------------------------------------------------------------------

  function automatic logic strategy(pl_lane_op_t op);
    return op.source == SRC_MESSAGE || op.source == SRC_UNWIND;
  endfunction

  function automatic pl_msg_type_e type_of(pl_lane_op_t op);
    return op.source == SRC_MESSAGE ? op.payload.msg.mtype : op.payload.unwind.unwind.mtype;
  endfunction

  function automatic logic account_change(pl_lane_op_t op);
    return strategy(op) && (type_of(op) == MSG_NEW || type_of(op) == MSG_REPLACE);
  endfunction

  function automatic logic ladder_change(pl_lane_op_t op);
    return account_change(op) && (op.source == SRC_UNWIND || op.participate);
  endfunction

  function automatic logic record_partner(pl_lane_op_t op);
    return op.source == SRC_WALK || op.source == SRC_DEADLINE ||
        (op.source == SRC_MESSAGE && op.payload.msg.mtype == MSG_CANCEL);
  endfunction

  function automatic logic allowed(pl_lane_op_t one, pl_lane_op_t two);
    pl_msg_t    one_msg;
    pl_msg_t    two_msg;
    pl_unwind_t one_unwind;
    pl_unwind_t two_unwind;
    logic [PORT_W-1:0] one_port;
    logic [PORT_W-1:0] two_port;
    logic [SESSION_W-1:0] one_session;
    logic [SESSION_W-1:0] two_session;
    logic [ACCOUNT_W-1:0] one_account;
    logic [ACCOUNT_W-1:0] two_account;
    logic [1:0] one_bank;
    logic [1:0] two_bank;
    one_msg = one.payload.msg;
    two_msg = two.payload.msg;
    one_unwind = one.payload.unwind.unwind;
    two_unwind = two.payload.unwind.unwind;
    one_port = one.source == SRC_MESSAGE ? one_msg.port : one_unwind.port;
    two_port = two.source == SRC_MESSAGE ? two_msg.port : two_unwind.port;
    one_session = one.source == SRC_MESSAGE ? one_msg.session : one_unwind.session;
    two_session = two.source == SRC_MESSAGE ? two_msg.session : two_unwind.session;
    one_account = one.source == SRC_MESSAGE ? one_msg.account : one_unwind.account;
    two_account = two.source == SRC_MESSAGE ? two_msg.account : two_unwind.account;
    one_bank = one.source == SRC_MESSAGE ? one_msg.symbol[1:0] : one_unwind.symbol[1:0];
    two_bank = two.source == SRC_MESSAGE ? two_msg.symbol[1:0] : two_unwind.symbol[1:0];
    if (one.source == SRC_TABLE || two.source == SRC_TABLE) return 1'b0;
    if (one.source == SRC_DEADLINE || two.source == SRC_DEADLINE) return 1'b1;
    if (one.source == SRC_SCRUB || two.source == SRC_SCRUB) return 1'b1;
    if (one.source == SRC_DROPCOPY) return record_partner(two);
    if (two.source == SRC_DROPCOPY) return record_partner(one);
    if (!strategy(one) || !strategy(two)) return 1'b0;
    return one_port != two_port && one_session != two_session &&
        !(account_change(one) && account_change(two) && one_account == two_account) &&
        !(ladder_change(one) && ladder_change(two) && one_bank == two_bank);
  endfunction

  function automatic logic lane_wanted(pl_lane_op_t op);
    if (op.source == SRC_MESSAGE && op.payload.msg.mtype != MSG_CANCEL) return op.payload.msg.slot[0];
    if (op.source == SRC_MESSAGE) return op.payload.msg.token[0];
    if (op.source == SRC_TABLE) begin
      return (op.payload.table_cmd.command.table_id == TABLE_SLOT ||
              op.payload.table_cmd.command.table_id == TABLE_ORDER) &&
          op.payload.table_cmd.command.index[0];
    end
    return op.handle[0];
  endfunction

  // A handle is in flight in its own lane, or a record on it is about to enter
  function automatic logic in_flight(stage_t [NUM_LANES-1:0][GAP:1] stages, logic [2:0] ahead_valid,
                                     logic [2:0][HANDLE_W-1:0] ahead_handle,
                                     logic [HANDLE_W-1:0] handle);
    logic hit;
    hit = 1'b0;
    for (int unsigned i = 1; i <= GAP; i++) begin
      hit |= stages[handle[0]][i].valid && stages[handle[0]][i].uses_handle &&
          stages[handle[0]][i].handle == handle;
    end
    for (int unsigned i = 0; i < 3; i++) begin
      hit |= ahead_valid[i] && ahead_handle[i] == handle;
    end
    return hit;
  endfunction

  function automatic logic record_close_to(stage_t [NUM_LANES-1:0][GAP:1] stages,
                                           logic [2:0] ahead_valid,
                                           logic [2:0][HANDLE_W-1:0] ahead_handle,
                                           logic [HANDLE_W-1:0] handle);
    logic hit;
    hit = 1'b0;
    for (int unsigned i = 1; i <= GAP; i++) begin
      hit |= stages[handle[0]][i].valid && stages[handle[0]][i].record &&
          stages[handle[0]][i].handle == handle;
    end
    for (int unsigned i = 0; i < 3; i++) begin
      hit |= ahead_valid[i] && ahead_handle[i] == handle;
    end
    return hit;
  endfunction

  // Order table command and its lane
  logic table_lane;
  logic order_command;
  logic record_close;
  logic [3:0] table_wait_q;
  logic order_urgent;

  assign table_lane = (table_seq_command.table_id == TABLE_SLOT ||
      table_seq_command.table_id == TABLE_ORDER) && table_seq_command.index[0];
  assign order_command = table_seq_valid && table_seq_command.table_id == TABLE_ORDER &&
      !table_seq_command.error;
  assign record_close = order_command && record_close_to(
      stage_q, dc_seq_ahead_valid, dc_seq_ahead_handle, table_seq_command.index
  );
  assign order_urgent = init_done && order_command && table_wait_q == 4'd8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_wait_q <= '0;
    end else if (!table_seq_valid || seq_table_take) begin
      table_wait_q <= '0;
    end else if (table_wait_q != 4'd8) begin
      table_wait_q <= table_wait_q + 1'b1;
    end
  end

  // Even cycles, counted from the first clock edge out of reset
  logic phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  function automatic logic report_offered(logic [NUM_LANES-1:0] valid,
                                          logic [NUM_LANES-1:0][HANDLE_W-1:0] handles,
                                          logic [HANDLE_W-1:0] handle);
    return (valid[0] && handles[0] == handle) || (valid[1] && handles[1] == handle);
  endfunction

  // Whether each admission queue head may be selected in this cycle
  logic [NUM_SESSIONS-1:0] message_ready;
  logic                    messages_only;

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_ready
    pl_msg_t msg;
    logic    lane;

    assign msg = arb_lane_msg[s];
    assign lane = msg.mtype == MSG_CANCEL ? msg.token[0] : msg.slot[0];
    assign message_ready[s] = arb_lane_valid[s] &&
        !(stage_q[lane][1].valid && stage_q[lane][1].slot_write) &&
        !(msg.mtype == MSG_NEW && init_done && order_command && !record_close && lane == table_lane) &&
        !(msg.mtype != MSG_NEW && init_done && order_command &&
          msg.token[HANDLE_W-1:0] == table_seq_command.index) &&
        !(msg.mtype != MSG_NEW &&
          report_offered(wheel_seq_valid, wheel_seq_handle, msg.token[HANDLE_W-1:0])) &&
        !(msg.mtype != MSG_NEW && in_flight(
        stage_q, dc_seq_ahead_valid, dc_seq_ahead_handle, msg.token[HANDLE_W-1:0]
    ));
  end

  assign messages_only = |seq_lane_valid_s0 &&
      (!seq_lane_valid_s0[0] || seq_lane_op_s0[0].source == SRC_MESSAGE) &&
      (!seq_lane_valid_s0[1] || seq_lane_op_s0[1].source == SRC_MESSAGE);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Never two operations the rule forbids
  assert property (@(posedge clk) !rst_n || !(&seq_lane_valid_s0) ||
                   allowed(seq_lane_op_s0[0], seq_lane_op_s0[1]));

  // Each operation in its lane, each source taken once and only when offered
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    pl_lane_op_t op;

    assign op = seq_lane_op_s0[l];

    assert property (@(posedge clk) !rst_n || !seq_lane_valid_s0[l] ||
                     (op.source != SRC_NONE && lane_wanted(op) == 1'(l)));

    // Operations on one handle keep their distance, and a record may follow only a record
    assert property (@(posedge clk) !rst_n || !seq_lane_valid_s0[l] || !op.uses_handle ||
                     op.source == SRC_DROPCOPY ||
                     !in_flight(stage_q, dc_seq_ahead_valid, dc_seq_ahead_handle, op.handle));

    // Nothing but a report in the cycle after a slot write of the lane, and no table command
    assert property (@(posedge clk) !rst_n || !(stage_q[l][1].valid && stage_q[l][1].slot_write) ||
                     ((!seq_lane_valid_s0[l] || op.source == SRC_DEADLINE) && !seq_table_take));

    // No operation but a record or a report on the handle of an offered report
    assert property (@(posedge clk) !rst_n || !seq_lane_valid_s0[l] || !op.uses_handle ||
                     op.source == SRC_DROPCOPY || op.source == SRC_DEADLINE ||
                     !report_offered(wheel_seq_valid, wheel_seq_handle, op.handle));

    // No unwind, walk read or scrub read of an entry on the handle of an order command that
    // has waited 8 cycles
    assert property (@(posedge clk) !rst_n || !order_urgent || !seq_lane_valid_s0[l] ||
                     !(op.source == SRC_UNWIND || op.source == SRC_WALK ||
                       (op.source == SRC_SCRUB && op.uses_handle)) ||
                     op.handle != table_seq_command.index);

    assert property (@(posedge clk) !rst_n || seq_wheel_take[l] == (seq_lane_valid_s0[l] &&
                     op.source == SRC_DEADLINE));
    assert property (@(posedge clk) !rst_n || !seq_wheel_take[l] || wheel_seq_valid[l]);
  end

  assert property (@(posedge clk) !rst_n ||
                   (seq_unwind_take == ((seq_lane_valid_s0[0] && seq_lane_op_s0[0].source == SRC_UNWIND) ||
                    (seq_lane_valid_s0[1] && seq_lane_op_s0[1].source == SRC_UNWIND)) &&
                    (!seq_unwind_take || unwind_seq_valid)));
  assert property (@(posedge clk) !rst_n ||
                   (seq_table_take == ((seq_lane_valid_s0[0] && seq_lane_op_s0[0].source == SRC_TABLE) ||
                    (seq_lane_valid_s0[1] && seq_lane_op_s0[1].source == SRC_TABLE)) &&
                    (!seq_table_take || table_seq_valid)));
  assert property (@(posedge clk) !rst_n ||
                   (seq_walk_take == ((seq_lane_valid_s0[0] && seq_lane_op_s0[0].source == SRC_WALK) ||
                    (seq_lane_valid_s0[1] && seq_lane_op_s0[1].source == SRC_WALK)) &&
                    (!seq_walk_take || walk_seq_valid)));
  assert property (@(posedge clk) !rst_n || ((lane_arb_pop & ~arb_lane_valid) == '0 &&
                   $countones(lane_arb_pop) == 32'(seq_lane_valid_s0[0] &&
                   seq_lane_op_s0[0].source == SRC_MESSAGE) + 32'(seq_lane_valid_s0[1] &&
                   seq_lane_op_s0[1].source == SRC_MESSAGE)));

  // A drop-copy record never waits
  assert property (@(posedge clk) !rst_n || !dc_seq_valid_s0 ||
                   (seq_lane_valid_s0[dc_seq_record_s0.token[0]] &&
                    seq_lane_op_s0[dc_seq_record_s0.token[0]].source == SRC_DROPCOPY));

  // Walk reads wait behind unwinds and leave every other cycle to waiting messages
  assert property (@(posedge clk) !rst_n || !seq_walk_take || !unwind_seq_valid);
  assert property (@(posedge clk) !rst_n || !seq_walk_take || arb_lane_valid == '0 ||
                   !(stage_q[0][1].valid && stage_q[0][1].walk) &&
                   !(stage_q[1][1].valid && stage_q[1][1].walk));

  // An order command waits out new orders of its lane and holds them and its handle
  assert property (@(posedge clk) !rst_n || !seq_table_take || !order_command ||
                   !(stage_q[table_lane][1].new_order || stage_q[table_lane][2].new_order ||
                     stage_q[table_lane][3].new_order || stage_q[table_lane][4].new_order));
  assert property (@(posedge clk) !rst_n || !init_done || !order_command || record_close ||
                   !(seq_lane_valid_s0[table_lane] &&
                     seq_lane_op_s0[table_lane].source == SRC_MESSAGE &&
                     seq_lane_op_s0[table_lane].payload.msg.mtype == MSG_NEW));

  // A table command is taken within 11 cycles of its first offer, and an order command
  // within 8 cycles of the last cycle in which its handle is held
  logic       table_held;
  logic [3:0] table_age_q;
  logic [3:0] table_free_q;

  assign table_held = order_command && (in_flight(
      stage_q, dc_seq_ahead_valid, dc_seq_ahead_handle, table_seq_command.index
  ) || report_offered(
      wheel_seq_valid, wheel_seq_handle, table_seq_command.index
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_age_q  <= '0;
      table_free_q <= '1;
    end else if (!init_done || !table_seq_valid || seq_table_take) begin
      table_age_q  <= '0;
      table_free_q <= '1;
    end else begin
      if (table_age_q != '1) begin
        table_age_q <= table_age_q + 1'b1;
      end
      if (table_held) begin
        table_free_q <= 4'd1;
      end else if (table_free_q != '1) begin
        table_free_q <= table_free_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) !rst_n || !init_done || !table_seq_valid || table_held ||
                   32'(table_age_q) < TABLE_BOUND || 32'(table_free_q) < TABLE_HELD_BOUND ||
                   seq_table_take);

  // A report goes only in even cycles. Once its handle is free it goes in the first even
  // cycle in which no record takes its lane, so within 3 cycles.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_report
    logic       free;
    logic [1:0] run_q;

    assign free = init_done && wheel_seq_valid[l] &&
        !in_flight(stage_q, dc_seq_ahead_valid, dc_seq_ahead_handle, wheel_seq_handle[l]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_q <= '0;
      end else if (!free || seq_wheel_take[l]) begin
        run_q <= '0;
      end else if (run_q != '1) begin
        run_q <= run_q + 1'b1;
      end
    end

    assert property (@(posedge clk) !rst_n || !seq_wheel_take[l] || !phase_q);
    assert property (@(posedge clk) !rst_n || !free || phase_q || seq_wheel_take[l] ||
                     (dc_seq_valid_s0 && dc_seq_record_s0.token[0] == 1'(l)));
    assert property (@(posedge clk) !rst_n || !free || 32'(run_q) < REPORT_RUN_BOUND ||
                     seq_wheel_take[l]);

    // Three passes run odd, even with a record, odd
    assert property (@(posedge clk) !rst_n || 32'(run_q) < REPORT_RUN_BOUND || !phase_q);
  end

  // A ready queue head is passed over in at most 3 cycles that issue only messages
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_turn
    logic [2:0] turn_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turn_q <= '0;
      end else if (!message_ready[s] || lane_arb_pop[s]) begin
        turn_q <= '0;
      end else if (messages_only && turn_q != '1) begin
        turn_q <= turn_q + 1'b1;
      end
    end

    assert property (@(posedge clk) !rst_n || 32'(turn_q) <= TURN_BOUND);
  end

  // ---------------------------------------------------------------------------
  // Invariants that make the bounds inductive
  // ---------------------------------------------------------------------------

  // The sequencer's own history agrees with the stages the lanes report
  assert property (@(posedge clk) !rst_n || (u_sequencer.table_wait_q == table_wait_q &&
                   table_wait_q <= 4'd8));
  assert property (@(posedge clk) !rst_n || u_sequencer.walk_last_q ==
                   ((stage_q[0][1].valid && stage_q[0][1].walk) ||
                    (stage_q[1][1].valid && stage_q[1][1].walk)));

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_history
    assert property (@(posedge clk) !rst_n || u_sequencer.bubble_q[l] ==
                     (stage_q[l][1].valid && stage_q[l][1].slot_write));

    for (genvar i = 0; i < GAP; i++) begin : g_stage
      assert property (@(posedge clk) !rst_n || (u_sequencer.new_order_q[l][i] ==
                       (stage_q[l][i+1].valid && stage_q[l][i+1].new_order) &&
                       u_sequencer.record_q[l][i] == (stage_q[l][i+1].valid && stage_q[l][i+1].record)));
    end
  end

  // A queue that has waited its turn n times is at most 3 - n places from the pointer
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_turn_distance
    assert property (@(posedge clk) !rst_n || g_turn[s].turn_q == '0 ||
                     32'(g_turn[s].turn_q) + 32'(SESSION_W'(SESSION_W'(s) - u_sequencer.rr_q)) <=
                     TURN_BOUND);
  end

  // The phase, the urgency count and the records seen agree with the sequencer's own
  assert property (@(posedge clk) !rst_n || u_sequencer.phase_q == phase_q);
  assert property (@(posedge clk) !rst_n || !table_seq_valid ||
                   table_wait_q >= (table_age_q >= 4'd8 ? 4'd8 : table_age_q));
  assert property (@(posedge clk) !rst_n || (record_gap_q[2:0] == delay_valid_q &&
                   (record_gap_q & (record_gap_q - 4'd1)) == '0));

  // A new order in the gap of an order command's lane was let in beside a record on its
  // handle, so the handle was held when it was selected
  for (genvar i = 1; i <= GAP; i++) begin : g_new_order_stage
    assert property (@(posedge clk) !rst_n || !order_command || 32'(table_age_q) < i ||
                     !(stage_q[table_lane][i].valid && stage_q[table_lane][i].new_order) ||
                     32'(table_free_q) <= i);
  end

  // ---------------------------------------------------------------------------
  // Scrub reads
  // ---------------------------------------------------------------------------

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_scrub
    pl_lane_op_t         op;
    logic                took;
    logic [HANDLE_W-1:0] handle;
    logic                entry;
    logic                ready;
    logic                taken_above;
    logic                free_run;
    logic [         4:0] age_q;
    logic [         1:0] run_q;

    assign op = seq_lane_op_s0[l];
    assign took = seq_lane_valid_s0[l] && op.source == SRC_SCRUB;
    assign handle = {u_sequencer.scrub_index[l], 1'(l)};
    assign entry = QUOTA_W'(u_sequencer.scrub_index[l]) < lane_seq_fresh_count[l];
    assign ready = u_sequencer.scrub_offer[l] && init_done &&
        !(stage_q[l][1].valid && stage_q[l][1].slot_write) &&
        !(entry && (in_flight(stage_q, dc_seq_ahead_valid, dc_seq_ahead_handle, handle) ||
                    report_offered(wheel_seq_valid, wheel_seq_handle, handle) ||
                    (order_urgent && table_seq_command.index == handle)));
    assign taken_above = seq_table_take || (seq_lane_valid_s0[l] &&
        (op.source == SRC_DROPCOPY || op.source == SRC_DEADLINE || op.source == SRC_UNWIND ||
         op.source == SRC_WALK));
    assign free_run = u_sequencer.scrub_urgent[l] && ready && !seq_table_take &&
        !(seq_lane_valid_s0[l] && (op.source == SRC_UNWIND || op.source == SRC_WALK));

    // A read is taken only while offered, names its entry only below the never-used counter,
    // and never goes beside a table command
    assert property (@(posedge clk) !rst_n || !took || (u_sequencer.scrub_offer[l] &&
                     op.handle == handle && op.uses_handle == entry &&
                     op.payload.scrub.scrub.entry == entry && !seq_table_take));

    // A ready read never leaves its lane empty beside anything but a table command, and an
    // urgent one goes whenever no record, report, table command, unwind or walk read takes
    // its lane
    assert property (@(posedge clk) !rst_n || !ready || seq_table_take || seq_lane_valid_s0[l]);
    assert property (@(posedge clk) !rst_n || !u_sequencer.scrub_urgent[l] || !ready || took ||
                     taken_above);

    // Urgent once offered for 16 cycles
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q <= '0;
      end else if (!u_sequencer.scrub_offer[l] || took) begin
        age_q <= '0;
      end else if (32'(age_q) < SCRUB_URGENT_AGE) begin
        age_q <= age_q + 1'b1;
      end
    end

    assert property (@(posedge clk) !rst_n || u_sequencer.scrub_urgent[l] ==
                     (u_sequencer.scrub_offer[l] && 32'(age_q) >= SCRUB_URGENT_AGE));

    // Once urgent and ready, at most 3 cycles in a row without a table command, unwind or
    // walk read in its lane pass it over
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_q <= '0;
      end else if (!free_run || took) begin
        run_q <= '0;
      end else if (run_q != '1) begin
        run_q <= run_q + 1'b1;
      end
    end

    assert property (@(posedge clk) !rst_n || !free_run || 32'(run_q) < SCRUB_RUN_BOUND || took);

    // The harness's age agrees with the scrubber's own
    assert property (@(posedge clk) !rst_n || u_sequencer.g_scrub[l].u_scrubber.age_q == age_q);
  end

  // ---------------------------------------------------------------------------
  // Covers: each pairing case and each rule that refuses one
  // ---------------------------------------------------------------------------

  cover property (@(posedge clk) rst_n && &seq_lane_valid_s0 &&
                  seq_lane_op_s0[0].source == SRC_MESSAGE && seq_lane_op_s0[1].source == SRC_MESSAGE);
  cover property (@(posedge clk) rst_n && &seq_lane_valid_s0 &&
                  seq_lane_op_s0[0].source == SRC_DROPCOPY && seq_lane_op_s0[1].source == SRC_MESSAGE);
  cover property (@(posedge clk) rst_n && &seq_lane_valid_s0 &&
                  seq_lane_op_s0[1].source == SRC_DROPCOPY && seq_lane_op_s0[0].source == SRC_WALK);
  cover property (@(posedge clk) rst_n && &seq_lane_valid_s0 &&
                  seq_lane_op_s0[0].source == SRC_DEADLINE && seq_lane_op_s0[1].source == SRC_DEADLINE);
  cover property (@(posedge clk) rst_n && &seq_lane_valid_s0 &&
                  seq_lane_op_s0[0].source == SRC_UNWIND && seq_lane_op_s0[1].source == SRC_MESSAGE);
  cover property (@(posedge clk) rst_n && seq_table_take && order_command && table_wait_q == 4'd8);
  cover property (@(posedge clk) rst_n && 32'(table_age_q) == TABLE_BOUND - 2);
  cover property (@(posedge clk) rst_n && arb_lane_valid[0] && arb_lane_valid[1] &&
                  !lane_arb_pop[1] && lane_arb_pop[0] && message_ready[1] &&
                  arb_lane_msg[1].port == arb_lane_msg[0].port);
  cover property (@(posedge clk) rst_n && &seq_lane_valid_s0 &&
                  seq_lane_op_s0[0].source == SRC_SCRUB && seq_lane_op_s0[1].source == SRC_SCRUB);
  cover property (@(posedge clk) rst_n && &seq_lane_valid_s0 &&
                  seq_lane_op_s0[1].source == SRC_SCRUB && seq_lane_op_s0[1].uses_handle &&
                  seq_lane_op_s0[0].source == SRC_DROPCOPY);
  cover property (@(posedge clk) rst_n && g_scrub[0].took && u_sequencer.scrub_urgent[0] &&
                  seq_lane_valid_s0[1] && seq_lane_op_s0[1].source == SRC_MESSAGE);

endmodule
