// Pair sequencer checker

module pl_pair_sequencer_checker
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH   = NUM_SLOTS,
    parameter int unsigned HANDLE_DEPTH = NUM_HANDLES
) (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic                                                           init_done,
    input logic          [NUM_ACCOUNTS-1:0]                               cfg_seq_smp_accounts,
    input logic          [            31:0]                               cfg_seq_scrub_interval,
    input logic          [   NUM_LANES-1:0][   QUOTA_W-1:0]               lane_seq_fresh_count,
    input logic                                                           dc_seq_valid_s0,
    input pl_dc_rec_t                                                     dc_seq_record_s0,
    input logic          [             2:0]                               dc_seq_ahead_valid,
    input logic          [             2:0][  HANDLE_W-1:0]               dc_seq_ahead_handle,
    input logic                                                           unwind_seq_valid,
    input logic                                                           seq_unwind_take,
    input logic                                                           table_seq_valid,
    input pl_table_cmd_t                                                  table_seq_command,
    input logic                                                           seq_table_take,
    input logic                                                           walk_seq_valid,
    input logic                                                           seq_walk_take,
    input logic          [   NUM_LANES-1:0]                               wheel_seq_valid,
    input logic          [   NUM_LANES-1:0][  HANDLE_W-1:0]               wheel_seq_handle,
    input logic          [   NUM_LANES-1:0]                               seq_wheel_take,
    input logic          [NUM_SESSIONS-1:0]                               arb_lane_valid,
    input logic          [NUM_SESSIONS-1:0]                               lane_arb_pop,
    input logic          [   NUM_LANES-1:0][HANDLE_GAP-2:0]               lane_seq_busy_valid,
    input logic          [   NUM_LANES-1:0][HANDLE_GAP-2:0][HANDLE_W-1:0] lane_seq_busy_handle,
    input logic          [   NUM_LANES-1:0]                               seq_lane_valid_s0,
    input pl_lane_op_t   [   NUM_LANES-1:0]                               seq_lane_op_s0,
    input logic          [   NUM_LANES-1:0]                               scrub_offer,
    input logic          [   NUM_LANES-1:0]                               scrub_urgent,
    input logic          [   NUM_LANES-1:0][  HANDLE_W-2:0]               scrub_index
);

  localparam int unsigned GAP = HANDLE_GAP - 1;
  localparam int unsigned TABLE_WAIT_BOUND = 11;
  localparam int unsigned TABLE_HELD_BOUND = 8;
  localparam int unsigned REPORT_RUN_BOUND = 3;

  // Operation kinds as the pairing rule names them
  function automatic logic is_message(pl_lane_op_t op, pl_msg_type_e mtype);
    return op.source == SRC_MESSAGE && op.payload.msg.mtype == mtype;
  endfunction

  function automatic logic is_strategy(pl_lane_op_t op);
    return op.source inside {SRC_MESSAGE, SRC_UNWIND};
  endfunction

  function automatic logic [PORT_W-1:0] port_of(pl_lane_op_t op);
    return op.source == SRC_MESSAGE ? op.payload.msg.port : op.payload.unwind.unwind.port;
  endfunction

  function automatic logic [SESSION_W-1:0] session_of(pl_lane_op_t op);
    return op.source == SRC_MESSAGE ? op.payload.msg.session : op.payload.unwind.unwind.session;
  endfunction

  function automatic logic [ACCOUNT_W-1:0] account_of(pl_lane_op_t op);
    return op.source == SRC_MESSAGE ? op.payload.msg.account : op.payload.unwind.unwind.account;
  endfunction

  // Ladder bank: the symbol's two low bits
  function automatic logic [1:0] bank_of(pl_lane_op_t op);
    logic [SYMBOL_W-1:0] symbol;
    symbol = op.source == SRC_MESSAGE ? op.payload.msg.symbol : op.payload.unwind.unwind.symbol;
    return symbol[1:0];
  endfunction

  // New order, replace, or an unwind of one
  function automatic logic changes_account(pl_lane_op_t op);
    pl_msg_type_e mtype;
    mtype = op.source == SRC_MESSAGE ? op.payload.msg.mtype : op.payload.unwind.unwind.mtype;
    return is_strategy(op) && mtype inside {MSG_NEW, MSG_REPLACE};
  endfunction

  function automatic logic may_touch_ladder(pl_lane_op_t op);
    return changes_account(op) && (op.source == SRC_UNWIND || op.participate);
  endfunction

  // Whether two operations may share a cycle
  function automatic logic pair_allowed(pl_lane_op_t one, pl_lane_op_t two);
    logic record_pair;
    logic walk_pair;
    if (one.source == SRC_TABLE || two.source == SRC_TABLE) begin
      return 1'b0;
    end
    if (one.source inside {SRC_DEADLINE, SRC_SCRUB} ||
        two.source inside {SRC_DEADLINE, SRC_SCRUB}) begin
      return 1'b1;
    end
    record_pair = (one.source == SRC_DROPCOPY &&
                   (is_message(two, MSG_CANCEL) || two.source == SRC_WALK)) ||
        (two.source == SRC_DROPCOPY && (is_message(one, MSG_CANCEL) || one.source == SRC_WALK));
    walk_pair = (one.source == SRC_WALK && two.source == SRC_DROPCOPY) ||
        (two.source == SRC_WALK && one.source == SRC_DROPCOPY);
    if (!is_strategy(one) || !is_strategy(two)) begin
      return record_pair || walk_pair;
    end
    return port_of(
        one
    ) != port_of(
        two
    ) && session_of(
        one
    ) != session_of(
        two
    ) && !(changes_account(
        one
    ) && changes_account(
        two
    ) && account_of(
        one
    ) == account_of(
        two
    )) && !(may_touch_ladder(
        one
    ) && may_touch_ladder(
        two
    ) && bank_of(
        one
    ) == bank_of(
        two
    ));
  endfunction

  // Lane an operation belongs in
  function automatic logic lane_for(pl_lane_op_t op);
    case (op.source)
      SRC_MESSAGE: begin
        if (op.payload.msg.mtype inside {MSG_NEW, MSG_REPLACE}) begin
          return op.payload.msg.slot[0];
        end
        return op.payload.msg.token[0];
      end
      SRC_TABLE: begin
        return op.payload.table_cmd.command.table_id inside {TABLE_SLOT, TABLE_ORDER} &&
            op.payload.table_cmd.command.index[0];
      end
      default: return op.handle[0];
    endcase
  endfunction

  function automatic logic busy_in_lane(logic [NUM_LANES-1:0][GAP-1:0] busy_valid,
                                        logic [NUM_LANES-1:0][GAP-1:0][HANDLE_W-1:0] busy_handle,
                                        logic [HANDLE_W-1:0] handle, int unsigned stages);
    logic hit;
    hit = 1'b0;
    for (int unsigned i = 0; i < stages; i++) begin
      hit |= busy_valid[handle[0]][i] && busy_handle[handle[0]][i] == handle;
    end
    return hit;
  endfunction

  function automatic logic record_ahead(
      logic [2:0] ahead_valid, logic [2:0][HANDLE_W-1:0] ahead_handle, logic [HANDLE_W-1:0] handle);
    return (ahead_valid[0] && ahead_handle[0] == handle) ||
        (ahead_valid[1] && ahead_handle[1] == handle) ||
        (ahead_valid[2] && ahead_handle[2] == handle);
  endfunction

  // History of each lane: new orders, records and slot writes taken
  logic [NUM_LANES-1:0][GAP-1:0]               took_new_q;
  logic [NUM_LANES-1:0][GAP-1:0]               took_record_q;
  logic [NUM_LANES-1:0][GAP-1:0][HANDLE_W-1:0] record_handle_q;
  logic [NUM_LANES-1:0]                        slot_write_q;
  logic [NUM_LANES-1:0]                        took_new;
  logic [NUM_LANES-1:0]                        took_record;
  logic [NUM_LANES-1:0]                        took_slot_write;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_history
    pl_table_cmd_t command;

    assign command = seq_lane_op_s0[l].payload.table_cmd.command;
    assign took_new[l] = seq_lane_valid_s0[l] && is_message(seq_lane_op_s0[l], MSG_NEW);
    assign took_record[l] = seq_lane_valid_s0[l] && seq_lane_op_s0[l].source == SRC_DROPCOPY;
    assign took_slot_write[l] = seq_lane_valid_s0[l] && seq_lane_op_s0[l].source == SRC_TABLE &&
        command.table_id == TABLE_SLOT && command.write && !command.error;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        took_new_q[l]    <= '0;
        took_record_q[l] <= '0;
        slot_write_q[l]  <= 1'b0;
      end else begin
        took_new_q[l]    <= {took_new_q[l][GAP-2:0], took_new[l]};
        took_record_q[l] <= {took_record_q[l][GAP-2:0], took_record[l]};
        slot_write_q[l]  <= took_slot_write[l];
      end
    end

    always_ff @(posedge clk) begin
      record_handle_q[l] <= {record_handle_q[l][GAP-2:0], seq_lane_op_s0[l].handle};
    end
  end

  // Each lane: right lane, fields sampled at select, spacing, bubble
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    pl_lane_op_t op;
    logic        spaced;
    logic        near_clear;

    assign op = seq_lane_op_s0[l];
    assign spaced = !busy_in_lane(lane_seq_busy_valid, lane_seq_busy_handle, op.handle, GAP);
    assign near_clear = !busy_in_lane(
        lane_seq_busy_valid, lane_seq_busy_handle, op.handle, GAP - 1
    );

    assert property (@(posedge clk) disable iff (!rst_n)
        seq_lane_valid_s0[l] |-> op.source != SRC_NONE && lane_for(
        op
    ) == 1'(l))
    else $error("pl_pair_sequencer_checker: operation in the wrong lane");

    assert property (@(posedge clk) disable iff (!rst_n)
        seq_lane_valid_s0[l] && op.source == SRC_MESSAGE |->
        op.participate == cfg_seq_smp_accounts[op.payload.msg.account] &&
        op.uses_handle == (op.payload.msg.mtype != MSG_NEW) &&
        op.handle == op.payload.msg.token[HANDLE_W-1:0])
    else $error("pl_pair_sequencer_checker: message fields not taken at select");

    assert property (@(posedge clk) disable iff (!rst_n)
        seq_lane_valid_s0[l] && op.uses_handle && op.source != SRC_DROPCOPY |->
        spaced && !record_ahead(
        dc_seq_ahead_valid, dc_seq_ahead_handle, op.handle
    ))
    else $error("pl_pair_sequencer_checker: operation on a handle still in flight");

    // A record finds its handle only in a record four stages ahead
    assert property (@(posedge clk) disable iff (!rst_n)
        took_record[l] |-> near_clear && (spaced || $past(
        took_record[l], GAP
    )))
    else $error("pl_pair_sequencer_checker: record too close behind another operation");


    assert property (@(posedge clk) disable iff (!rst_n) wheel_seq_valid[l] |->
        wheel_seq_handle[l][0] == 1'(l))
    else $error("pl_pair_sequencer_checker: report offered to the wrong lane");

    assert property (@(posedge clk) disable iff (!rst_n) seq_wheel_take[l] |->
        wheel_seq_valid[l] && seq_lane_valid_s0[l] && op.source == SRC_DEADLINE &&
        op.handle == wheel_seq_handle[l])
    else $error("pl_pair_sequencer_checker: report taken but not issued");
  end

  // Pairing rule
  assert property (@(posedge clk) disable iff (!rst_n) &seq_lane_valid_s0 |-> pair_allowed(
      seq_lane_op_s0[0], seq_lane_op_s0[1]
  ))
  else $error("pl_pair_sequencer_checker: two operations the pairing rule forbids");

  // Takes match what is issued, each source at most once
  logic [NUM_LANES-1:0] issued_unwind;
  logic [NUM_LANES-1:0] issued_table;
  logic [NUM_LANES-1:0] issued_walk;
  logic [NUM_LANES-1:0] issued_message;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_issued
    assign issued_unwind[l]  = seq_lane_valid_s0[l] && seq_lane_op_s0[l].source == SRC_UNWIND;
    assign issued_table[l]   = seq_lane_valid_s0[l] && seq_lane_op_s0[l].source == SRC_TABLE;
    assign issued_walk[l]    = seq_lane_valid_s0[l] && seq_lane_op_s0[l].source == SRC_WALK;
    assign issued_message[l] = seq_lane_valid_s0[l] && seq_lane_op_s0[l].source == SRC_MESSAGE;
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      issued_unwind
  ) && seq_unwind_take == |issued_unwind && (!seq_unwind_take || unwind_seq_valid) && $onehot0(
      issued_table
  ) && seq_table_take == |issued_table && (!seq_table_take || table_seq_valid) && $onehot0(
      issued_walk
  ) && seq_walk_take == |issued_walk && (!seq_walk_take || walk_seq_valid) && $countones(
      lane_arb_pop
  ) == $countones(
      issued_message
  ) && (lane_arb_pop & ~arb_lane_valid) == '0)
  else $error("pl_pair_sequencer_checker: takes differ from the operations issued");

  // A drop-copy record is never held back, and goes to the lane of its handle
  assert property (@(posedge clk) disable iff (!rst_n) dc_seq_valid_s0 |->
      took_record[dc_seq_record_s0.token[0]] &&
      seq_lane_op_s0[dc_seq_record_s0.token[0]].handle == dc_seq_record_s0.token[HANDLE_W-1:0])
  else $error("pl_pair_sequencer_checker: drop-copy record delayed");

  // Walk reads come behind every waiting unwind, and never twice running while messages wait
  assert property (@(posedge clk) disable iff (!rst_n) seq_walk_take |-> !unwind_seq_valid)
  else $error("pl_pair_sequencer_checker: walk read ahead of a waiting unwind");

  assert property (@(posedge clk) disable iff (!rst_n)
      seq_walk_take && (|arb_lane_valid) |-> !$past(
      seq_walk_take
  ))
  else $error("pl_pair_sequencer_checker: walk reads in adjacent cycles while messages wait");

  // Order commands stay out of the gap behind a new order in their lane, and hold new orders
  // of that lane back
  logic table_lane;
  logic order_command;
  logic record_close;

  assign table_lane = table_seq_command.table_id inside {TABLE_SLOT, TABLE_ORDER} &&
      table_seq_command.index[0];
  assign order_command = table_seq_valid && table_seq_command.table_id == TABLE_ORDER &&
      !table_seq_command.error;

  always_comb begin
    record_close = record_ahead(dc_seq_ahead_valid, dc_seq_ahead_handle, table_seq_command.index);
    for (int unsigned i = 0; i < GAP; i++) begin
      if (took_record_q[table_lane][i] &&
          record_handle_q[table_lane][i] == table_seq_command.index) begin
        record_close = 1'b1;
      end
    end
    record_close &= order_command;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      seq_table_take && order_command |-> took_new_q[table_lane] == '0)
  else $error("pl_pair_sequencer_checker: order command behind an unallocated new order");

  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && order_command && !record_close |-> !took_new[table_lane])
  else $error("pl_pair_sequencer_checker: new order taken while an order command waits");

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_order_handle
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done && order_command && issued_message[l] && seq_lane_op_s0[l].uses_handle |->
        seq_lane_op_s0[l].handle != table_seq_command.index)
    else $error("pl_pair_sequencer_checker: message on the handle of a waiting order command");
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

  // Cycles a command has waited, as the urgency rule counts them
  logic [3:0] table_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_wait_q <= '0;
    end else if (!table_seq_valid || seq_table_take) begin
      table_wait_q <= '0;
    end else if (table_wait_q != 4'd8) begin
      table_wait_q <= table_wait_q + 1'b1;
    end
  end

  // Nothing but a report enters a lane in the cycle after its slot write, and no table
  // command goes then
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_bubble
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_write_q[l] |-> !seq_lane_valid_s0[l] || seq_lane_op_s0[l].source == SRC_DEADLINE)
    else $error("pl_pair_sequencer_checker: operation in the cycle after a slot write");
  end

  assert property (@(posedge clk) disable iff (!rst_n) |slot_write_q |-> !seq_table_take)
  else $error("pl_pair_sequencer_checker: table command in the cycle after a slot write");

  // An offered report keeps every other operation off its handle
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_report_hold
    pl_lane_op_t op;

    assign op = seq_lane_op_s0[l];

    assert property (@(posedge clk) disable iff (!rst_n)
        seq_lane_valid_s0[l] && op.uses_handle && !(op.source inside {SRC_DROPCOPY, SRC_DEADLINE})
        |-> !(wheel_seq_valid[0] && wheel_seq_handle[0] == op.handle) &&
        !(wheel_seq_valid[1] && wheel_seq_handle[1] == op.handle))
    else $error("pl_pair_sequencer_checker: operation on the handle of an offered report");

    // Once an order command has waited 8 cycles, unwinds and walk reads keep off its handle
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done && order_command && table_wait_q == 4'd8 && seq_lane_valid_s0[l] &&
        op.source inside {SRC_UNWIND, SRC_WALK} |-> op.handle != table_seq_command.index)
    else $error("pl_pair_sequencer_checker: unwind or walk read on an urgent command's handle");
  end

  // A table command is taken within 11 cycles of its first offer, and an order command
  // within 8 cycles of the last cycle its handle is held
  logic       table_held;
  logic [3:0] table_age_q;
  logic [3:0] table_free_q;

  assign table_held = order_command && (busy_in_lane(
      lane_seq_busy_valid, lane_seq_busy_handle, table_seq_command.index, GAP
  ) || record_ahead(
      dc_seq_ahead_valid, dc_seq_ahead_handle, table_seq_command.index
  ) || (wheel_seq_valid[0] && wheel_seq_handle[0] == table_seq_command.index) ||
      (wheel_seq_valid[1] && wheel_seq_handle[1] == table_seq_command.index));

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

  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && table_seq_valid && !table_held && 32'(table_age_q) >= TABLE_WAIT_BOUND &&
      32'(table_free_q) >= TABLE_HELD_BOUND |-> seq_table_take)
  else $error("pl_pair_sequencer_checker: table command waited past its bound");

  // A report goes only in an even cycle. Once free of operations and records on its handle,
  // it goes in the first even cycle in which no record takes its lane, so within 3 cycles.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_report
    logic       report_free;
    logic [1:0] run_q;

    assign report_free = init_done && wheel_seq_valid[l] && !busy_in_lane(
        lane_seq_busy_valid, lane_seq_busy_handle, wheel_seq_handle[l], GAP
    ) && !record_ahead(
        dc_seq_ahead_valid, dc_seq_ahead_handle, wheel_seq_handle[l]
    );

    assert property (@(posedge clk) disable iff (!rst_n) seq_wheel_take[l] |-> !phase_q)
    else $error("pl_pair_sequencer_checker: report in an odd cycle");

    assert property (@(posedge clk) disable iff (!rst_n)
        report_free && !phase_q && !took_record[l] |-> seq_wheel_take[l])
    else $error("pl_pair_sequencer_checker: free report passed over");

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_q <= '0;
      end else if (!report_free || seq_wheel_take[l]) begin
        run_q <= '0;
      end else if (run_q != '1) begin
        run_q <= run_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) report_free && 32'(run_q) >= REPORT_RUN_BOUND |-> seq_wheel_take[l])
    else $error("pl_pair_sequencer_checker: free report waited past its bound");
  end

  // Scrub reads
  localparam int unsigned SCRUB_DEPTH = (SLOT_DEPTH > HANDLE_DEPTH) ? SLOT_DEPTH : HANDLE_DEPTH;
  localparam int unsigned SCRUB_READS = SCRUB_DEPTH / 2;
  localparam int unsigned SCRUB_SLOT_WORDS = SLOT_DEPTH / 2;
  localparam int unsigned SCRUB_URGENT_AGE = 16;
  localparam int unsigned SCRUB_RUN_BOUND = 3;
  localparam int unsigned SCRUB_TIMED_INTERVAL = 256;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_scrub
    pl_lane_op_t                op;
    pl_scrub_t                  scrub;
    logic                       took;
    logic        [HANDLE_W-1:0] handle;
    logic                       entry;
    logic                       held;
    logic                       ready;
    logic                       lane_taken;
    logic                       free_run;
    logic        [HANDLE_W-2:0] next_index_q;
    logic        [        31:0] count_q;
    logic                       reach;
    logic                       due_q;
    logic                       offer_q;
    logic        [         4:0] age_q;
    logic        [         1:0] run_q;
    logic        [        63:0] pass_cycles_q;
    logic        [        31:0] pass_interval_q;
    logic                       pass_steady_q;

    assign op = seq_lane_op_s0[l];
    assign scrub = op.payload.scrub.scrub;
    assign took = seq_lane_valid_s0[l] && op.source == SRC_SCRUB;
    assign handle = {scrub_index[l], 1'(l)};
    assign entry = QUOTA_W'(scrub_index[l]) < lane_seq_fresh_count[l];

    // The handle rule of a walk read: operations and records on the handle, an offered
    // report on it, an order command on it that has waited 8 cycles
    assign held = busy_in_lane(
        lane_seq_busy_valid, lane_seq_busy_handle, handle, GAP
    ) || record_ahead(
        dc_seq_ahead_valid, dc_seq_ahead_handle, handle
    ) || (wheel_seq_valid[0] && wheel_seq_handle[0] == handle) ||
        (wheel_seq_valid[1] && wheel_seq_handle[1] == handle) ||
        (init_done && order_command && table_wait_q == 4'd8 && table_seq_command.index == handle);
    assign ready = scrub_offer[l] && init_done && !slot_write_q[l] && !(entry && held);

    // Sources that rank above an urgent read, and cycles in which only they can keep it out
    assign lane_taken = seq_table_take || (seq_lane_valid_s0[l] &&
        op.source inside {SRC_DROPCOPY, SRC_DEADLINE, SRC_UNWIND, SRC_WALK});
    assign free_run = scrub_urgent[l] && ready && !seq_table_take &&
        !(seq_lane_valid_s0[l] && op.source inside {SRC_UNWIND, SRC_WALK});

    assert property (@(posedge clk) disable iff (!rst_n) took |-> !seq_table_take)
    else $error("pl_pair_sequencer_checker: scrub read beside a table command");

    assert property (@(posedge clk) disable iff (!rst_n) took |-> !slot_write_q[l])
    else $error("pl_pair_sequencer_checker: scrub read in the cycle after a slot write");

    assert property (@(posedge clk) disable iff (!rst_n) took && op.uses_handle |-> !held)
    else $error("pl_pair_sequencer_checker: scrub read on a held handle");

    // Fields of the read: its entry only below the never-used counter, the slot word of its
    // index, the last read of a pass marked
    assert property (@(posedge clk) disable iff (!rst_n)
        took |-> scrub_offer[l] && op.handle == handle && op.uses_handle == entry &&
        scrub.entry == entry && !op.participate &&
        scrub.last == (32'(scrub_index[l]) == SCRUB_READS - 1) &&
        32'(scrub.slot_index) == 32'(scrub_index[l]) % SCRUB_SLOT_WORDS)
    else $error("pl_pair_sequencer_checker: scrub read with the wrong fields");

    // Count every cycle from initialization. A read falls due when the count reaches the
    // interval, and is offered from the next cycle unless one is offered then.
    assign reach = cfg_seq_scrub_interval != '0 && count_q + 1'b1 >= cfg_seq_scrub_interval;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
        due_q   <= 1'b0;
        offer_q <= 1'b0;
      end else begin
        if (init_done) begin
          count_q <= reach ? '0 : count_q + 1'b1;
          due_q   <= reach;
        end
        offer_q <= scrub_offer[l] ? !took : due_q;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) scrub_offer[l] == offer_q)
    else $error("pl_pair_sequencer_checker: scrub read offered in the wrong cycle");

    // Reads in address order from 0, wrapping after the last
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_index_q <= '0;
      end else if (took) begin
        next_index_q <= scrub.last ? '0 : scrub_index[l] + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) took |-> scrub_index[l] == next_index_q)
    else $error("pl_pair_sequencer_checker: scrub read out of order");

    // Urgent once offered for 16 cycles
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q <= '0;
      end else if (!scrub_offer[l] || took) begin
        age_q <= '0;
      end else if (32'(age_q) < SCRUB_URGENT_AGE) begin
        age_q <= age_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        scrub_urgent[l] == (scrub_offer[l] && 32'(age_q) >= SCRUB_URGENT_AGE))
    else $error("pl_pair_sequencer_checker: scrub read urgent at the wrong age");

    // A ready read never leaves its lane empty beside anything but a table command, and an
    // urgent one goes whenever nothing that ranks above it takes its lane
    assert property (@(posedge clk) disable iff (!rst_n)
        ready && !seq_table_take |-> seq_lane_valid_s0[l])
    else $error("pl_pair_sequencer_checker: lane left empty beside a ready scrub read");

    assert property (@(posedge clk) disable iff (!rst_n)
        scrub_urgent[l] && ready && !lane_taken |-> took)
    else $error("pl_pair_sequencer_checker: urgent scrub read passed over");

    // Records come at most one every 4 cycles and reports only in even cycles, so once
    // urgent and ready a read waits at most 3 cycles in a row in which no table command,
    // unwind or walk read takes its lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_q <= '0;
      end else if (!free_run || took) begin
        run_q <= '0;
      end else if (run_q != '1) begin
        run_q <= run_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        free_run && 32'(run_q) >= SCRUB_RUN_BOUND |-> took)
    else $error("pl_pair_sequencer_checker: urgent scrub read waited past its bound");

    // Time each pass from initialization or the end of the pass before, while the interval
    // stays at one value of at least 256
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pass_cycles_q   <= '0;
        pass_interval_q <= '0;
        pass_steady_q   <= 1'b0;
      end else if (!init_done || (took && scrub.last)) begin
        pass_cycles_q   <= 64'(init_done);
        pass_interval_q <= cfg_seq_scrub_interval;
        pass_steady_q   <= 1'b1;
      end else begin
        pass_cycles_q <= pass_cycles_q + 1'b1;
        if (cfg_seq_scrub_interval != pass_interval_q) begin
          pass_steady_q <= 1'b0;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        took && scrub.last && pass_steady_q && cfg_seq_scrub_interval == pass_interval_q &&
        pass_interval_q >= SCRUB_TIMED_INTERVAL |->
        100 * pass_cycles_q <= 101 * 64'(SCRUB_READS) * 64'(pass_interval_q))
    else $error("pl_pair_sequencer_checker: scrub pass took longer than its bound");
  end

endmodule
