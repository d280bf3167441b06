// Pair sequencer

module pl_pair_sequencer
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH   = NUM_SLOTS,
    parameter int unsigned HANDLE_DEPTH = NUM_HANDLES
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           init_done,
    input  logic          [NUM_ACCOUNTS-1:0]                               cfg_seq_smp_accounts,
    input  logic          [            31:0]                               cfg_seq_scrub_interval,
    input  logic          [   NUM_LANES-1:0][   QUOTA_W-1:0]               lane_seq_fresh_count,
    input  logic                                                           dc_seq_valid_s0,
    input  pl_dc_rec_t                                                     dc_seq_record_s0,
    input  logic          [             2:0]                               dc_seq_ahead_valid,
    input  logic          [             2:0][  HANDLE_W-1:0]               dc_seq_ahead_handle,
    input  logic                                                           unwind_seq_valid,
    input  pl_unwind_t                                                     unwind_seq_data,
    output logic                                                           seq_unwind_take,
    input  logic                                                           table_seq_valid,
    input  pl_table_cmd_t                                                  table_seq_command,
    output logic                                                           seq_table_take,
    input  logic                                                           walk_seq_valid,
    input  logic          [    HANDLE_W-1:0]                               walk_seq_handle,
    output logic                                                           seq_walk_take,
    input  logic          [   NUM_LANES-1:0]                               wheel_seq_valid,
    input  logic          [   NUM_LANES-1:0][  HANDLE_W-1:0]               wheel_seq_handle,
    input  logic          [   NUM_LANES-1:0]                               wheel_seq_cancel,
    output logic          [   NUM_LANES-1:0]                               seq_wheel_take,
    input  logic          [NUM_SESSIONS-1:0]                               arb_lane_valid,
    input  pl_msg_t       [NUM_SESSIONS-1:0]                               arb_lane_msg,
    output logic          [NUM_SESSIONS-1:0]                               lane_arb_pop,
    input  logic          [   NUM_LANES-1:0][HANDLE_GAP-2:0]               lane_seq_busy_valid,
    input  logic          [   NUM_LANES-1:0][HANDLE_GAP-2:0][HANDLE_W-1:0] lane_seq_busy_handle,
    output logic          [   NUM_LANES-1:0]                               seq_lane_valid_s0,
    output pl_lane_op_t   [   NUM_LANES-1:0]                               seq_lane_op_s0
);

  localparam int unsigned AHEAD = 3;
  localparam int unsigned WAIT_W = 4;
  localparam logic [WAIT_W-1:0] TABLE_URGENT = WAIT_W'(8);
  localparam int unsigned BANK_W = 2;

  // Candidate numbering, in source priority order apart from the urgent table command and
  // urgent scrub reads
  localparam int unsigned CAND_DROPCOPY = 0;
  localparam int unsigned CAND_REPORT = 1;
  localparam int unsigned CAND_UNWIND = CAND_REPORT + NUM_LANES;
  localparam int unsigned CAND_TABLE = CAND_UNWIND + 1;
  localparam int unsigned CAND_WALK = CAND_TABLE + 1;
  localparam int unsigned CAND_MESSAGE = CAND_WALK + 1;
  localparam int unsigned CAND_SCRUB = CAND_MESSAGE + NUM_SESSIONS;
  localparam int unsigned NUM_CANDIDATES = CAND_SCRUB + NUM_LANES;

  // What the pairing rule needs to know of an operation at select
  typedef struct packed {
    logic                 dropcopy;
    logic                 report;
    logic                 table_cmd;
    logic                 walk;
    logic                 scrub;
    logic                 cancel;
    logic                 account_op;
    logic [ACCOUNT_W-1:0] account;
    logic                 ladder;
    logic [BANK_W-1:0]    bank;
    logic [PORT_W-1:0]    port;
    logic [SESSION_W-1:0] session;
  } pairing_t;

  // Two operations may share a cycle only when neither can see or change what the other does
  function automatic logic independent(pairing_t first, pairing_t second);
    logic account_clash;
    logic bank_clash;
    if (first.table_cmd || second.table_cmd) begin
      return 1'b0;
    end
    if (first.report || second.report || first.scrub || second.scrub) begin
      return 1'b1;
    end
    if (first.dropcopy) begin
      return second.cancel || second.walk;
    end
    if (second.dropcopy) begin
      return first.cancel || first.walk;
    end
    if (first.walk || second.walk) begin
      return 1'b0;
    end
    account_clash = first.account_op && second.account_op && first.account == second.account;
    bank_clash = first.ladder && second.ladder && first.bank == second.bank;
    return first.port != second.port && first.session != second.session && !account_clash &&
        !bank_clash;
  endfunction

  // A handle is busy while an operation on it is in the 4 stages after select of its own
  // lane, or a drop-copy record on it will enter within 4 cycles
  function automatic logic handle_busy(
      logic [HANDLE_W-1:0] handle, logic [NUM_LANES-1:0][HANDLE_GAP-2:0] busy_valid,
      logic [NUM_LANES-1:0][HANDLE_GAP-2:0][HANDLE_W-1:0] busy_handle,
      logic [AHEAD-1:0] ahead_valid, logic [AHEAD-1:0][HANDLE_W-1:0] ahead_handle);
    logic hit;
    hit = 1'b0;
    for (int unsigned i = 0; i < HANDLE_GAP - 1; i++) begin
      hit |= busy_valid[lane_of(handle)][i] && busy_handle[lane_of(handle)][i] == handle;
    end
    for (int unsigned i = 0; i < AHEAD; i++) begin
      hit |= ahead_valid[i] && ahead_handle[i] == handle;
    end
    return hit;
  endfunction

  // An offered report keeps every other operation off its handle, so that it waits only
  // for what was selected before it was offered
  function automatic logic report_holds(logic [HANDLE_W-1:0] handle,
                                        logic [NUM_LANES-1:0] report_valid,
                                        logic [NUM_LANES-1:0][HANDLE_W-1:0] report_handle);
    logic hit;
    hit = 1'b0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      hit |= report_valid[l] && report_handle[l] == handle;
    end
    return hit;
  endfunction

  // First ready queue in round-robin order from the pointer
  function automatic logic [NUM_SESSIONS-1:0] round_robin(logic [NUM_SESSIONS-1:0] queue_ready,
                                                          logic [SESSION_W-1:0] pointer);
    logic [NUM_SESSIONS-1:0] winner;
    logic                    found;
    winner = '0;
    found  = 1'b0;
    for (int unsigned i = 0; i < NUM_SESSIONS; i++) begin
      logic [SESSION_W-1:0] queue;
      queue = pointer + SESSION_W'(i);
      if (!found && queue_ready[queue]) begin
        found         = 1'b1;
        winner[queue] = 1'b1;
      end
    end
    return winner;
  endfunction

  function automatic logic [SESSION_W-1:0] queue_of(logic [NUM_SESSIONS-1:0] queue_pick);
    logic [SESSION_W-1:0] queue;
    queue = '0;
    for (int unsigned i = 0; i < NUM_SESSIONS; i++) begin
      if (queue_pick[i]) begin
        queue = SESSION_W'(i);
      end
    end
    return queue;
  endfunction

  logic        [     NUM_LANES-1:0]                     bubble_q;
  logic                                                 phase_q;
  logic        [        WAIT_W-1:0]                     table_wait_q;
  logic        [     SESSION_W-1:0]                     rr_q;
  logic                                                 walk_last_q;
  logic        [     NUM_LANES-1:0][    HANDLE_GAP-2:0] new_order_q;
  logic        [     NUM_LANES-1:0][    HANDLE_GAP-2:0] record_q;

  logic        [NUM_CANDIDATES-1:0]                     ready;
  logic        [NUM_CANDIDATES-1:0]                     candidate_lane;
  pairing_t    [NUM_CANDIDATES-1:0]                     pairing;
  pl_lane_op_t [NUM_CANDIDATES-1:0]                     candidate_op;
  logic        [NUM_CANDIDATES-1:0]                     first_pick;
  logic        [NUM_CANDIDATES-1:0]                     second_pick;
  logic        [NUM_CANDIDATES-1:0]                     pick;
  logic        [     NUM_LANES-1:0][NUM_CANDIDATES-1:0] lane_pick;

  logic                                                 table_lane;
  logic                                                 table_is_slot_write;
  logic                                                 table_is_order;
  logic                                                 table_urgent;
  logic        [    HANDLE_GAP-2:0]                     table_busy_hit;
  logic                                                 table_ahead_hit;
  logic                                                 table_blocked;
  logic                                                 table_record_close;
  logic                                                 hold_order_handle;
  logic                                                 hold_new_order;
  logic                                                 hold_urgent_handle;
  logic                                                 report_hold_table;
  logic        [  NUM_SESSIONS-1:0]                     message_ready;
  logic        [  NUM_SESSIONS-1:0]                     message_new;
  logic        [  NUM_SESSIONS-1:0]                     message_winner;
  logic                                                 first_message;
  logic                                                 second_message;
  logic                                                 second_in_turn;
  logic        [     NUM_LANES-1:0]                     scrub_offer;
  logic        [     NUM_LANES-1:0]                     scrub_urgent;
  logic        [     NUM_LANES-1:0]                     scrub_entry;
  logic        [     NUM_LANES-1:0][      HANDLE_W-2:0] scrub_index;

  // Route table commands: slot and order tables by index bit 0, the rest to lane 0
  assign table_lane = (table_seq_command.table_id == TABLE_SLOT ||
      table_seq_command.table_id == TABLE_ORDER) && table_seq_command.index[0];
  assign table_is_slot_write = table_seq_command.table_id == TABLE_SLOT &&
      table_seq_command.write && !table_seq_command.error;
  assign table_is_order = table_seq_command.table_id == TABLE_ORDER && !table_seq_command.error;
  assign table_urgent = table_wait_q >= TABLE_URGENT;

  // Compare the order command's handle once, splitting out the records
  always_comb begin
    for (int unsigned i = 0; i < HANDLE_GAP - 1; i++) begin
      table_busy_hit[i] = lane_seq_busy_valid[table_lane][i] &&
          lane_seq_busy_handle[table_lane][i] == table_seq_command.index;
    end
    table_ahead_hit = 1'b0;
    for (int unsigned i = 0; i < AHEAD; i++) begin
      table_ahead_hit |= dc_seq_ahead_valid[i] && dc_seq_ahead_handle[i] == table_seq_command.index;
    end
  end

  assign table_blocked = |table_busy_hit || table_ahead_hit;
  assign table_record_close = table_ahead_hit || |(table_busy_hit & record_q[table_lane]);

  // An order command waits out the gap behind new orders of its lane, and holds them back
  // while it waits unless a drop-copy record on its order is close. Messages naming its
  // handle are always held, so none takes the handle while the gap clears.
  assign hold_order_handle = table_seq_valid && table_is_order && init_done;
  assign hold_new_order = hold_order_handle && !table_record_close;

  // Once the command is urgent, unwinds and walk reads on its handle wait too. Otherwise one
  // of them can pair with a record in the cycle the handle clears and keep the command out
  // for ever.
  assign hold_urgent_handle = hold_order_handle && table_urgent;

  // Drop-copy record
  pl_lane_op_t dropcopy_op;
  pairing_t    dropcopy_rule;

  always_comb begin
    dropcopy_op = '0;
    dropcopy_op.source = SRC_DROPCOPY;
    dropcopy_op.payload.dropcopy.record = dc_seq_record_s0;
    dropcopy_op.uses_handle = 1'b1;
    dropcopy_op.handle = dc_seq_record_s0.token[HANDLE_W-1:0];
    dropcopy_rule = '0;
    dropcopy_rule.dropcopy = 1'b1;
  end

  assign ready[CAND_DROPCOPY] = dc_seq_valid_s0;
  assign candidate_lane[CAND_DROPCOPY] = lane_of(dropcopy_op.handle);
  assign pairing[CAND_DROPCOPY] = dropcopy_rule;
  assign candidate_op[CAND_DROPCOPY] = dropcopy_op;

  // Missed-deadline reports, one wheel a lane, only in even cycles. A report makes no
  // exposure request, so the bubble after a slot write does not hold it.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_report
    pl_lane_op_t op;
    pairing_t    rule;

    always_comb begin
      op = '0;
      op.source = SRC_DEADLINE;
      op.payload.unwind.unwind.mtype = wheel_seq_cancel[l] ? MSG_CANCEL : MSG_NEW;
      op.payload.unwind.unwind.handle = wheel_seq_handle[l];
      op.uses_handle = 1'b1;
      op.handle = wheel_seq_handle[l];
      rule = '0;
      rule.report = 1'b1;
    end

    assign ready[CAND_REPORT+l] = wheel_seq_valid[l] && init_done && !phase_q && !handle_busy(
        wheel_seq_handle[l],
        lane_seq_busy_valid,
        lane_seq_busy_handle,
        dc_seq_ahead_valid,
        dc_seq_ahead_handle
    );
    assign candidate_lane[CAND_REPORT+l] = 1'(l);
    assign pairing[CAND_REPORT+l] = rule;
    assign candidate_op[CAND_REPORT+l] = op;
  end

  // Unwind, which may touch the ladders whatever the account's participation now
  pl_lane_op_t unwind_op;
  pairing_t    unwind_rule;
  logic        unwind_lane;

  always_comb begin
    unwind_op = '0;
    unwind_op.source = SRC_UNWIND;
    unwind_op.payload.unwind.unwind = unwind_seq_data;
    unwind_op.uses_handle = 1'b1;
    unwind_op.handle = unwind_seq_data.handle;
    unwind_rule = '0;
    unwind_rule.account_op = unwind_seq_data.mtype inside {MSG_NEW, MSG_REPLACE};
    unwind_rule.account = unwind_seq_data.account;
    unwind_rule.ladder = unwind_rule.account_op;
    unwind_rule.bank = unwind_seq_data.symbol[BANK_W-1:0];
    unwind_rule.port = unwind_seq_data.port;
    unwind_rule.session = unwind_seq_data.session;
  end

  assign unwind_lane = lane_of(unwind_seq_data.handle);
  assign ready[CAND_UNWIND] = unwind_seq_valid && !bubble_q[unwind_lane] &&
      !(hold_urgent_handle && unwind_seq_data.handle == table_seq_command.index) &&
      !report_holds(
      unwind_seq_data.handle, wheel_seq_valid, wheel_seq_handle
  ) && !handle_busy(
      unwind_seq_data.handle,
      lane_seq_busy_valid,
      lane_seq_busy_handle,
      dc_seq_ahead_valid,
      dc_seq_ahead_handle
  );
  assign candidate_lane[CAND_UNWIND] = unwind_lane;
  assign pairing[CAND_UNWIND] = unwind_rule;
  assign candidate_op[CAND_UNWIND] = unwind_op;

  // Table command, which goes alone and never in a bubble. A slot write is kept off a record
  // that would enter the bubble behind it.
  pl_lane_op_t table_op;
  pairing_t    table_rule;
  logic        record_after_write;

  always_comb begin
    table_op = '0;
    table_op.source = SRC_TABLE;
    table_op.payload.table_cmd.command = table_seq_command;
    table_op.uses_handle = table_is_order;
    table_op.handle = table_seq_command.index;
    table_rule = '0;
    table_rule.table_cmd = 1'b1;
  end

  assign record_after_write = table_is_slot_write && dc_seq_ahead_valid[0] && lane_of(
      dc_seq_ahead_handle[0]
  ) == table_lane;
  assign report_hold_table = table_is_order && report_holds(
      table_seq_command.index, wheel_seq_valid, wheel_seq_handle
  );
  assign ready[CAND_TABLE] = table_seq_valid && init_done && bubble_q == '0 &&
      !record_after_write && !report_hold_table &&
      !(table_is_order && (|new_order_q[table_lane] || table_blocked));
  assign candidate_lane[CAND_TABLE] = table_lane;
  assign pairing[CAND_TABLE] = table_rule;
  assign candidate_op[CAND_TABLE] = table_op;

  // Walk read: behind every unwind, and every other cycle while messages wait
  pl_lane_op_t walk_op;
  pairing_t    walk_rule;
  logic        walk_lane;

  always_comb begin
    walk_op = '0;
    walk_op.source = SRC_WALK;
    walk_op.uses_handle = 1'b1;
    walk_op.handle = walk_seq_handle;
    walk_rule = '0;
    walk_rule.walk = 1'b1;
  end

  assign walk_lane = lane_of(walk_seq_handle);
  assign ready[CAND_WALK] = walk_seq_valid && !unwind_seq_valid &&
      !(walk_last_q && |arb_lane_valid) && !bubble_q[walk_lane] &&
      !(hold_urgent_handle && walk_seq_handle == table_seq_command.index) &&
      !report_holds(
      walk_seq_handle, wheel_seq_valid, wheel_seq_handle
  ) && !handle_busy(
      walk_seq_handle,
      lane_seq_busy_valid,
      lane_seq_busy_handle,
      dc_seq_ahead_valid,
      dc_seq_ahead_handle
  );
  assign candidate_lane[CAND_WALK] = walk_lane;
  assign pairing[CAND_WALK] = walk_rule;
  assign candidate_op[CAND_WALK] = walk_op;

  // Admission queue heads. New orders and replaces go to the lane of their slot, cancels to
  // the lane of their handle.
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_message
    pl_msg_t                    msg;
    logic                       names_order;
    logic                       names_slot;
    logic                       lane;
    logic        [HANDLE_W-1:0] handle;
    pl_lane_op_t                op;
    pairing_t                   rule;

    assign msg = arb_lane_msg[s];
    assign names_order = msg.mtype != MSG_NEW;
    assign names_slot = msg.mtype inside {MSG_NEW, MSG_REPLACE};
    assign handle = msg.token[HANDLE_W-1:0];
    assign lane = names_slot ? msg.slot[0] : lane_of(handle);
    assign message_new[s] = !names_order;

    assign message_ready[s] = arb_lane_valid[s] && !bubble_q[lane] &&
        !(!names_order && hold_new_order && lane == table_lane) &&
        !(names_order && hold_order_handle && handle == table_seq_command.index) &&
        !(names_order && report_holds(
        handle, wheel_seq_valid, wheel_seq_handle
    )) && !(names_order && handle_busy(
        handle, lane_seq_busy_valid, lane_seq_busy_handle, dc_seq_ahead_valid, dc_seq_ahead_handle
    ));

    always_comb begin
      op = '0;
      op.source = SRC_MESSAGE;
      op.participate = cfg_seq_smp_accounts[msg.account];
      op.payload.msg = msg;
      op.uses_handle = names_order;
      op.handle = handle;
      rule = '0;
      rule.cancel = msg.mtype == MSG_CANCEL;
      rule.account_op = names_slot;
      rule.account = msg.account;
      rule.ladder = names_slot && op.participate;
      rule.bank = msg.symbol[BANK_W-1:0];
      rule.port = msg.port;
      rule.session = msg.session;
    end

    assign ready[CAND_MESSAGE+s] = message_ready[s];
    assign candidate_lane[CAND_MESSAGE+s] = lane;
    assign pairing[CAND_MESSAGE+s] = rule;
    assign candidate_op[CAND_MESSAGE+s] = op;
  end

  // Scrub reads, one scrubber a lane. A read that names its entry waits like a walk read.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_scrub
    logic                       last;
    logic        [  SLOT_W-2:0] slot_index;
    logic        [HANDLE_W-1:0] handle;
    logic                       handle_free;
    pl_lane_op_t                op;
    pairing_t                   rule;

    pl_scrubber #(
        .SLOT_DEPTH  (SLOT_DEPTH),
        .HANDLE_DEPTH(HANDLE_DEPTH)
    ) u_scrubber (
        .clk                 (clk),
        .rst_n               (rst_n),
        .init_done           (init_done),
        .cfg_scrub_interval  (cfg_seq_scrub_interval),
        .seq_scrub_take      (pick[CAND_SCRUB+l]),
        .scrub_seq_valid     (scrub_offer[l]),
        .scrub_seq_urgent    (scrub_urgent[l]),
        .scrub_seq_last      (last),
        .scrub_seq_index     (scrub_index[l]),
        .scrub_seq_slot_index(slot_index)
    );

    // Read the entry only below the lane's never-used counter at select
    assign scrub_entry[l] = QUOTA_W'(scrub_index[l]) < lane_seq_fresh_count[l];
    assign handle = {scrub_index[l], 1'(l)};

    always_comb begin
      op = '0;
      op.source = SRC_SCRUB;
      op.uses_handle = scrub_entry[l];
      op.handle = handle;
      op.payload.scrub.scrub.last = last;
      op.payload.scrub.scrub.entry = scrub_entry[l];
      op.payload.scrub.scrub.slot_index = slot_index;
      rule = '0;
      rule.scrub = 1'b1;
    end

    assign handle_free = !(hold_urgent_handle && handle == table_seq_command.index) &&
        !report_holds(
        handle, wheel_seq_valid, wheel_seq_handle
    ) && !handle_busy(
        handle, lane_seq_busy_valid, lane_seq_busy_handle, dc_seq_ahead_valid, dc_seq_ahead_handle
    );

    assign ready[CAND_SCRUB+l] = scrub_offer[l] && init_done && !bubble_q[l] &&
        (!scrub_entry[l] || handle_free);
    assign candidate_lane[CAND_SCRUB+l] = 1'(l);
    assign pairing[CAND_SCRUB+l] = rule;
    assign candidate_op[CAND_SCRUB+l] = op;
  end

  assign message_winner = round_robin(message_ready, rr_q);

  // Pick the first operation by source priority
  always_comb begin
    first_pick = '0;
    if (ready[CAND_DROPCOPY]) begin
      first_pick[CAND_DROPCOPY] = 1'b1;
    end else if (ready[CAND_REPORT]) begin
      first_pick[CAND_REPORT] = 1'b1;
    end else if (ready[CAND_REPORT+1]) begin
      first_pick[CAND_REPORT+1] = 1'b1;
    end else if (ready[CAND_TABLE] && table_urgent) begin
      first_pick[CAND_TABLE] = 1'b1;
    end else if (ready[CAND_UNWIND]) begin
      first_pick[CAND_UNWIND] = 1'b1;
    end else if (ready[CAND_TABLE]) begin
      first_pick[CAND_TABLE] = 1'b1;
    end else if (ready[CAND_WALK]) begin
      first_pick[CAND_WALK] = 1'b1;
    end else if (ready[CAND_SCRUB] && scrub_urgent[0]) begin
      first_pick[CAND_SCRUB] = 1'b1;
    end else if (ready[CAND_SCRUB+1] && scrub_urgent[1]) begin
      first_pick[CAND_SCRUB+1] = 1'b1;
    end else if (|message_ready) begin
      first_pick[CAND_MESSAGE+:NUM_SESSIONS] = message_winner;
    end else if (ready[CAND_SCRUB]) begin
      first_pick[CAND_SCRUB] = 1'b1;
    end else begin
      first_pick[CAND_SCRUB+1] = ready[CAND_SCRUB+1];
    end
  end

  // Pick the second operation for every possible first one in parallel, then keep the one
  // that belongs to the actual first pick, so no compare follows the first choice. Only the
  // scrub read of the other lane can be allowed beside a first pick.
  logic [NUM_CANDIDATES-1:0][NUM_CANDIDATES-1:0] second_for;

  for (genvar f = 0; f < NUM_CANDIDATES; f++) begin : g_second
    logic [NUM_CANDIDATES-1:0] allowed;

    always_comb begin
      for (int unsigned c = 0; c < NUM_CANDIDATES; c++) begin
        allowed[c] = ready[c] && candidate_lane[c] != candidate_lane[f] &&
            independent(pairing[f], pairing[c]);
      end
      second_for[f] = '0;
      if (allowed[CAND_REPORT]) begin
        second_for[f][CAND_REPORT] = 1'b1;
      end else if (allowed[CAND_REPORT+1]) begin
        second_for[f][CAND_REPORT+1] = 1'b1;
      end else if (allowed[CAND_UNWIND]) begin
        second_for[f][CAND_UNWIND] = 1'b1;
      end else if (allowed[CAND_WALK]) begin
        second_for[f][CAND_WALK] = 1'b1;
      end else if (|(allowed[CAND_SCRUB+:NUM_LANES] & scrub_urgent)) begin
        second_for[f][CAND_SCRUB+:NUM_LANES] = allowed[CAND_SCRUB+:NUM_LANES] & scrub_urgent;
      end else if (|allowed[CAND_MESSAGE+:NUM_SESSIONS]) begin
        second_for[f][CAND_MESSAGE+:NUM_SESSIONS] =
            round_robin(allowed[CAND_MESSAGE+:NUM_SESSIONS], rr_q);
      end else begin
        second_for[f][CAND_SCRUB+:NUM_LANES] = allowed[CAND_SCRUB+:NUM_LANES];
      end
    end
  end

  always_comb begin
    second_pick = '0;
    for (int unsigned f = 0; f < NUM_CANDIDATES; f++) begin
      if (first_pick[f]) begin
        second_pick |= second_for[f];
      end
    end
  end

  assign pick = first_pick | second_pick;

  // Steer each pick into its lane
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    always_comb begin
      pl_lane_op_t op;
      op = '0;
      for (int unsigned c = 0; c < NUM_CANDIDATES; c++) begin
        lane_pick[l][c] = pick[c] && candidate_lane[c] == 1'(l);
        if (lane_pick[l][c]) begin
          op |= candidate_op[c];
        end
      end
      seq_lane_op_s0[l] = op;
    end

    assign seq_lane_valid_s0[l] = |lane_pick[l];
  end

  assign seq_unwind_take = pick[CAND_UNWIND];
  assign seq_table_take = pick[CAND_TABLE];
  assign seq_walk_take = pick[CAND_WALK];
  assign seq_wheel_take = pick[CAND_REPORT+:NUM_LANES];
  assign lane_arb_pop = pick[CAND_MESSAGE+:NUM_SESSIONS];

  // Move the pointer past a first-pick message. A second-pick message moves it only when it
  // was the queue in turn, so a queue passed over for the first pick's lane keeps its turn.
  assign first_message = |first_pick[CAND_MESSAGE+:NUM_SESSIONS];
  assign second_message = |second_pick[CAND_MESSAGE+:NUM_SESSIONS];
  assign second_in_turn = second_pick[CAND_MESSAGE+:NUM_SESSIONS] == message_winner;

  // Sequencer state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bubble_q     <= '0;
      phase_q      <= 1'b0;
      table_wait_q <= '0;
      walk_last_q  <= 1'b0;
      new_order_q  <= '0;
      record_q     <= '0;
      rr_q         <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        bubble_q[l] <= lane_pick[l][CAND_TABLE] && table_is_slot_write;
        new_order_q[l] <= {
          new_order_q[l][HANDLE_GAP-3:0], |(lane_pick[l][CAND_MESSAGE+:NUM_SESSIONS] & message_new)
        };
        record_q[l] <= {record_q[l][HANDLE_GAP-3:0], lane_pick[l][CAND_DROPCOPY]};
      end
      phase_q <= !phase_q;
      walk_last_q <= pick[CAND_WALK];
      if (pick[CAND_TABLE] || !table_seq_valid) begin
        table_wait_q <= '0;
      end else if (table_wait_q != TABLE_URGENT) begin
        table_wait_q <= table_wait_q + 1'b1;
      end
      if (first_message) begin
        rr_q <= queue_of(first_pick[CAND_MESSAGE+:NUM_SESSIONS]) + 1'b1;
      end else if (second_message && second_in_turn) begin
        rr_q <= queue_of(second_pick[CAND_MESSAGE+:NUM_SESSIONS]) + 1'b1;
      end
    end
  end

endmodule
