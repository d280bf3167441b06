// Lane sequencer

module pl_lane_sequencer
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           init_done,
    input  logic                                           dc_seq_valid_s0,
    input  pl_dc_rec_t                                     dc_seq_record_s0,
    input  logic          [             2:0]               dc_seq_ahead_valid,
    input  logic          [             2:0][HANDLE_W-1:0] dc_seq_ahead_handle,
    input  logic                                           unwind_seq_valid,
    input  pl_unwind_t                                     unwind_seq_data,
    output logic                                           seq_unwind_take,
    input  logic                                           table_seq_valid,
    input  pl_table_cmd_t                                  table_seq_command,
    output logic                                           seq_table_take,
    input  logic                                           walk_seq_valid,
    input  logic          [    HANDLE_W-1:0]               walk_seq_handle,
    output logic                                           seq_walk_take,
    input  logic                                           wheel_seq_valid,
    input  logic          [    HANDLE_W-1:0]               wheel_seq_handle,
    input  logic                                           wheel_seq_cancel,
    output logic                                           seq_wheel_take,
    input  logic          [NUM_SESSIONS-1:0]               arb_lane_valid,
    input  pl_msg_t       [NUM_SESSIONS-1:0]               arb_lane_msg,
    output logic          [NUM_SESSIONS-1:0]               lane_arb_pop,
    input  logic          [  HANDLE_GAP-2:0]               lane_seq_busy_valid,
    input  logic          [  HANDLE_GAP-2:0][HANDLE_W-1:0] lane_seq_busy_handle,
    output logic                                           seq_lane_valid_s0,
    output pl_lane_op_t                                    seq_lane_op_s0
);

  localparam int unsigned AHEAD = 3;
  localparam int unsigned WAIT_W = 4;
  localparam logic [WAIT_W-1:0] TABLE_URGENT = WAIT_W'(8);

  // A handle is blocked while an operation on it is within the gap ahead, or a
  // drop-copy record on it will enter within the gap
  function automatic logic blocked(logic [HANDLE_W-1:0] handle, logic [HANDLE_GAP-2:0] busy_valid,
                                   logic [HANDLE_GAP-2:0][HANDLE_W-1:0] busy_handle,
                                   logic [AHEAD-1:0] ahead_valid,
                                   logic [AHEAD-1:0][HANDLE_W-1:0] ahead_handle);
    logic hit;
    hit = 1'b0;
    for (int unsigned i = 0; i < HANDLE_GAP - 1; i++) begin
      hit |= busy_valid[i] && busy_handle[i] == handle;
    end
    for (int unsigned i = 0; i < AHEAD; i++) begin
      hit |= ahead_valid[i] && ahead_handle[i] == handle;
    end
    return hit;
  endfunction

  logic                           bubble_q;
  logic        [      WAIT_W-1:0] table_wait_q;
  logic        [      WAIT_W-1:0] deadline_wait_q;
  logic        [   SESSION_W-1:0] rr_q;
  logic                           walk_last_q;
  logic        [  HANDLE_GAP-2:0] new_order_q;
  logic        [  HANDLE_GAP-2:0] record_q;

  logic                           unwind_ready;
  logic                           table_ready;
  logic                           table_is_slot_write;
  logic                           table_is_order;
  logic                           new_order_ahead;
  logic        [  HANDLE_GAP-2:0] table_busy_hit;
  logic                           table_ahead_hit;
  logic                           table_blocked;
  logic                           table_record_close;
  logic                           hold_order_handle;
  logic                           hold_new_order;
  logic                           walk_ready;
  logic                           deadline_ready;
  logic                           pick_deadline;
  logic        [NUM_SESSIONS-1:0] message_ready;
  logic        [NUM_SESSIONS-1:0] message_pick;
  logic                           pick_dropcopy;
  logic                           pick_unwind;
  logic                           pick_table;
  logic                           pick_walk;
  logic                           pick_message;
  logic        [   SESSION_W-1:0] message_queue;
  pl_lane_op_t                    op;

  // Readiness of each source
  assign unwind_ready = unwind_seq_valid && !blocked(
      unwind_seq_data.handle,
      lane_seq_busy_valid,
      lane_seq_busy_handle,
      dc_seq_ahead_valid,
      dc_seq_ahead_handle
  );

  // A slot write must be followed by a cycle without an exposure request
  assign table_is_slot_write = table_seq_command.table_id == TABLE_SLOT &&
      table_seq_command.write && !table_seq_command.error;
  assign table_is_order = table_seq_command.table_id == TABLE_ORDER && !table_seq_command.error;

  // Compare the order command's handle once, splitting out the records
  always_comb begin
    for (int unsigned i = 0; i < HANDLE_GAP - 1; i++) begin
      table_busy_hit[i] = lane_seq_busy_valid[i] &&
          lane_seq_busy_handle[i] == table_seq_command.index;
    end
    table_ahead_hit = 1'b0;
    for (int unsigned i = 0; i < AHEAD; i++) begin
      table_ahead_hit |= dc_seq_ahead_valid[i] && dc_seq_ahead_handle[i] == table_seq_command.index;
    end
  end

  assign table_blocked = |table_busy_hit || table_ahead_hit;
  assign table_record_close = table_ahead_hit || |(table_busy_hit & record_q);

  // A new order names its handle only at its decision, so an order command stays out of the
  // gap behind every new order. While the command waits, new orders are held back unless a
  // drop-copy record on its handle is close, so a burst of fills on the order cannot hold
  // every port. Messages naming its handle are held back always, so none takes the handle
  // while the gap clears.
  assign new_order_ahead = |new_order_q;
  assign hold_order_handle = table_seq_valid && table_is_order && init_done;
  assign hold_new_order = hold_order_handle && !table_record_close;

  assign table_ready = table_seq_valid && init_done &&
      !(table_is_slot_write && dc_seq_ahead_valid[0]) &&
      !(table_is_order && (new_order_ahead || table_blocked));

  // A walk read waits behind every unwind, and leaves every other cycle to waiting messages
  assign walk_ready = walk_seq_valid && !unwind_seq_valid && !(walk_last_q && |arb_lane_valid) &&
      !blocked(
      walk_seq_handle,
      lane_seq_busy_valid,
      lane_seq_busy_handle,
      dc_seq_ahead_valid,
      dc_seq_ahead_handle
  );

  assign deadline_ready = wheel_seq_valid && init_done && !blocked(
      wheel_seq_handle,
      lane_seq_busy_valid,
      lane_seq_busy_handle,
      dc_seq_ahead_valid,
      dc_seq_ahead_handle
  );

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_message
    logic names_order;

    assign names_order = arb_lane_msg[s].mtype != MSG_NEW;
    assign message_ready[s] = arb_lane_valid[s] && !(!names_order && hold_new_order) &&
        !(names_order && hold_order_handle &&
          arb_lane_msg[s].token[HANDLE_W-1:0] == table_seq_command.index) &&
        !(names_order && blocked(
        arb_lane_msg[s].token[HANDLE_W-1:0],
        lane_seq_busy_valid,
        lane_seq_busy_handle,
        dc_seq_ahead_valid,
        dc_seq_ahead_handle
    ));
  end

  // Round robin over the admission queues, starting at the queue after the last pick
  always_comb begin
    logic found;
    found = 1'b0;
    message_queue = '0;
    for (int unsigned i = 0; i < NUM_SESSIONS; i++) begin
      logic [SESSION_W-1:0] queue;
      queue = rr_q + SESSION_W'(i);
      if (!found && message_ready[queue]) begin
        found = 1'b1;
        message_queue = queue;
      end
    end
    message_pick = '0;
    message_pick[message_queue] = found;
  end

  // Source priority: drop copy, then unwinds, table commands and missed-deadline
  // reports, walk reads, and messages. A command or report that has waited goes ahead
  // of unwinds.
  always_comb begin
    pick_dropcopy = dc_seq_valid_s0;
    pick_unwind = 1'b0;
    pick_table = 1'b0;
    pick_walk = 1'b0;
    pick_deadline = 1'b0;
    pick_message = 1'b0;
    if (!dc_seq_valid_s0 && !bubble_q) begin
      if (table_ready && table_wait_q >= TABLE_URGENT) begin
        pick_table = 1'b1;
      end else if (deadline_ready && deadline_wait_q >= TABLE_URGENT) begin
        pick_deadline = 1'b1;
      end else if (table_ready && !unwind_ready) begin
        pick_table = 1'b1;
      end else if (deadline_ready && !unwind_ready) begin
        pick_deadline = 1'b1;
      end else if (unwind_ready) begin
        pick_unwind = 1'b1;
      end else if (walk_ready) begin
        pick_walk = 1'b1;
      end else if (|message_ready) begin
        pick_message = 1'b1;
      end
    end
  end

  // Form the operation
  always_comb begin
    op = '0;
    if (pick_dropcopy) begin
      op.source = SRC_DROPCOPY;
      op.payload.dropcopy.record = dc_seq_record_s0;
      op.uses_handle = 1'b1;
      op.handle = dc_seq_record_s0.token[HANDLE_W-1:0];
    end else if (pick_unwind) begin
      op.source = SRC_UNWIND;
      op.payload.unwind.unwind = unwind_seq_data;
      op.uses_handle = 1'b1;
      op.handle = unwind_seq_data.handle;
    end else if (pick_table) begin
      op.source = SRC_TABLE;
      op.payload.table_cmd.command = table_seq_command;
      op.uses_handle = table_is_order;
      op.handle = table_seq_command.index;
    end else if (pick_walk) begin
      op.source = SRC_WALK;
      op.uses_handle = 1'b1;
      op.handle = walk_seq_handle;
    end else if (pick_deadline) begin
      op.source = SRC_DEADLINE;
      op.payload.unwind.unwind.mtype = wheel_seq_cancel ? MSG_CANCEL : MSG_NEW;
      op.payload.unwind.unwind.handle = wheel_seq_handle;
      op.uses_handle = 1'b1;
      op.handle = wheel_seq_handle;
    end else if (pick_message) begin
      op.source = SRC_MESSAGE;
      op.payload.msg = arb_lane_msg[message_queue];
      op.uses_handle = arb_lane_msg[message_queue].mtype != MSG_NEW;
      op.handle = arb_lane_msg[message_queue].token[HANDLE_W-1:0];
    end
  end

  assign seq_lane_valid_s0 = pick_dropcopy || pick_unwind || pick_table || pick_deadline ||
      pick_walk || pick_message;
  assign seq_lane_op_s0 = op;
  assign seq_unwind_take = pick_unwind;
  assign seq_table_take = pick_table;
  assign seq_walk_take = pick_walk;
  assign seq_wheel_take = pick_deadline;
  assign lane_arb_pop = pick_message ? message_pick : '0;

  // Sequencer state: bubble after a slot write, table wait count, last walk read, new orders
  // and records in the gap, round robin
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bubble_q        <= 1'b0;
      table_wait_q    <= '0;
      walk_last_q     <= 1'b0;
      deadline_wait_q <= '0;
      new_order_q     <= '0;
      record_q        <= '0;
      rr_q            <= '0;
    end else begin
      bubble_q <= pick_table && table_is_slot_write;
      walk_last_q <= pick_walk;
      new_order_q <= {new_order_q[HANDLE_GAP-3:0], pick_message && op.payload.msg.mtype == MSG_NEW};
      record_q <= {record_q[HANDLE_GAP-3:0], pick_dropcopy};
      if (pick_table || !table_seq_valid) begin
        table_wait_q <= '0;
      end else if (table_wait_q != TABLE_URGENT) begin
        table_wait_q <= table_wait_q + 1'b1;
      end
      if (pick_deadline || !wheel_seq_valid) begin
        deadline_wait_q <= '0;
      end else if (deadline_wait_q != TABLE_URGENT) begin
        deadline_wait_q <= deadline_wait_q + 1'b1;
      end
      if (pick_message) begin
        rr_q <= message_queue + 1'b1;
      end
    end
  end

endmodule
