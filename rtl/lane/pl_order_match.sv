// Order entry checks and drop-copy matcher

module pl_order_match
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned LANE         = 0,
    parameter int unsigned HANDLE_DEPTH = NUM_HANDLES / NUM_LANES
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic            [  EPOCH_W-1:0] epoch,
    input  logic            [  QUOTA_W-1:0] ord_match_fresh_count,
    input  logic                            lane_match_valid_s2,
    input  pl_lane_op_t                     lane_match_op_s2,
    input  pl_order_entry_t                 lane_match_entry_s2,
    input  logic                            lane_match_unreadable_s2,
    output logic                            match_exp_valid_s3,
    output pl_exp_op_e                      match_exp_op_s3,
    output logic            [   SLOT_W-1:0] match_exp_slot_s3,
    output logic            [ACCOUNT_W-1:0] match_exp_account_s3,
    output logic                            match_exp_side_s3,
    output logic            [ SYMBOL_W-1:0] match_exp_symbol_s3,
    output logic            [  PRICE_W-1:0] match_exp_price_before_s3,
    output logic            [    QTY_W-1:0] match_exp_qty_before_s3,
    output logic            [  PRICE_W-1:0] match_exp_price_after_s3,
    output logic            [    QTY_W-1:0] match_exp_qty_after_s3,
    output logic            [    QTY_W-1:0] match_exp_fill_s3,
    output logic                            match_lane_known_s3,
    output pl_reason_e                      match_lane_reason_s4,
    output pl_cause_e                       match_lane_cause_s4,
    output logic                            match_lane_release_ok_s4,
    output logic                            match_lane_frees_s4,
    output pl_order_entry_t                 match_lane_before_s4,
    output pl_order_entry_t                 match_lane_after_s4,
    output pl_order_entry_t                 match_lane_final_s4,
    output logic                            match_lane_remove_price_s4,
    output logic                            match_lane_remove_new_price_s4,
    output logic                            match_lane_same_price_s4
);

  localparam int unsigned SUM_W = QTY_W + 1;
  localparam int unsigned REST_W = QTY_W + 2;

  // ---------------------------------------------------------------------------
  // S2: token, held values and the entry as the operation would leave it
  // ---------------------------------------------------------------------------

  pl_order_entry_t               entry;
  pl_msg_t                       msg;
  pl_dc_rec_t                    record;
  pl_unwind_t                    unwind;
  pl_table_cmd_t                 command;
  pl_token_t                     token;
  logic                          names_token;
  logic                          known;
  logic                          cross_lane;
  logic                          token_current;
  logic                          handle_current;

  logic                          live;
  logic                          holds_before;
  logic                          replace_pending;
  logic            [PRICE_W-1:0] top_price;
  logic            [  QTY_W-1:0] open_old;
  logic            [  QTY_W-1:0] open_new;
  logic            [  QTY_W-1:0] open_message;
  logic            [ REST_W-1:0] fill_rest;
  logic            [ REST_W-1:0] fill_rest_new;
  logic                          fill_reaches_top;
  logic            [  QTY_W-1:0] open_after_fill_old;
  logic            [  QTY_W-1:0] open_after_fill_new;
  logic            [  QTY_W-1:0] open_old_floor;
  logic                          new_above_old;
  logic                          message_above_old;
  logic            [  SUM_W-1:0] filled_sum;

  logic            [PRICE_W-1:0] price_before;
  logic            [  QTY_W-1:0] qty_before;
  logic            [PRICE_W-1:0] price_after;
  logic            [  QTY_W-1:0] qty_after;
  logic            [  QTY_W-1:0] fill;
  pl_order_entry_t               after;
  logic                          frees;
  logic                          exp_valid;
  pl_exp_op_e                    exp_op;
  logic                          deadline_cancel;
  logic                          deadline_live;
  logic                          tracks;
  logic                          same_price;
  logic                          replaced_same_price;
  logic                          remove_price;
  logic                          remove_new_price;
  logic                          unreadable;
  logic                          repair;

  assign entry = lane_match_entry_s2;
  assign msg = lane_match_op_s2.payload.msg;
  assign record = lane_match_op_s2.payload.dropcopy.record;
  assign unwind = lane_match_op_s2.payload.unwind.unwind;
  assign command = lane_match_op_s2.payload.table_cmd.command;

  // An uncorrectable entry is never taken for data, and a repair reads none
  assign unreadable = lane_match_unreadable_s2;
  assign repair = lane_match_op_s2.source == SRC_TABLE && command.repair;

  // Only handles of this lane that it has allocated since reset are current
  function automatic logic current(logic [HANDLE_W-1:0] handle, logic [QUOTA_W-1:0] fresh_count);
    return handle[0] == 1'(LANE) && 32'(handle >> 1) < HANDLE_DEPTH &&
        QUOTA_W'(handle >> 1) < fresh_count;
  endfunction

  // A token is known when it carries this epoch and names a live or finished handle
  // of its generation
  assign names_token = lane_match_op_s2.source == SRC_DROPCOPY ||
      (lane_match_op_s2.source == SRC_MESSAGE && msg.mtype != MSG_NEW);
  assign token = (lane_match_op_s2.source == SRC_DROPCOPY) ? record.token : msg.token;
  assign token_current = current(token.handle, ord_match_fresh_count);
  assign known = token.epoch == epoch && token_current && entry.state != ORDER_FREE &&
      token.generation == entry.generation && !unreadable;

  // A replace sits in the lane of its slot, so a token of the other lane cannot name its order
  assign cross_lane = lane_match_op_s2.source == SRC_MESSAGE && msg.mtype == MSG_REPLACE &&
      msg.slot[0] != msg.token[0];

  // A missed-deadline report counts only while its request is still outstanding and
  // not yet expired; otherwise an earlier operation answered it and it is dropped
  assign deadline_cancel = unwind.mtype == MSG_CANCEL;
  assign handle_current = current(lane_match_op_s2.handle, ord_match_fresh_count);
  assign deadline_live = lane_match_op_s2.source == SRC_DEADLINE && handle_current &&
      !unreadable && entry.state != ORDER_FREE && (deadline_cancel ?
      (entry.cancels != 2'd0 && !entry.cancel_expired) :
      (entry.request != REQUEST_NONE && !entry.request_expired));

  // Cancel count after an answer or unwind; only the one that ends the count clears the
  // expired bit and the gate mark. The count holds at 0, because an exchange can answer a
  // cancel that egress then kills, and a desk repair can lower the count.
  pl_order_entry_t cancel_answered;

  always_comb begin
    cancel_answered = entry;
    if (entry.cancels != 2'd0) begin
      cancel_answered.cancels = entry.cancels - 2'd1;
    end
    if (entry.cancels == 2'd1) begin
      cancel_answered.cancel_expired = 1'b0;
      cancel_answered.cancel_gate = 1'b0;
    end
  end

  // Held values: the larger of old and new while a replace is pending
  assign live = entry.state == ORDER_LIVE;
  assign replace_pending = entry.request == REQUEST_REPLACE;
  assign new_above_old = entry.new_qty > entry.quantity;
  assign message_above_old = msg.quantity > entry.quantity;
  assign top_price = (replace_pending && entry.new_price > entry.price) ? entry.new_price :
      entry.price;
  assign open_old = entry.quantity - entry.filled;
  assign open_new = entry.new_qty - entry.filled;
  assign open_message = msg.quantity - entry.filled;
  assign fill_rest = {2'b00, entry.quantity} - {2'b00, entry.filled} - {2'b00, record.quantity};
  assign open_after_fill_old = fill_rest[QTY_W-1:0];
  assign open_after_fill_new = entry.new_qty - entry.filled - record.quantity;
  assign fill_rest_new = {2'b00, entry.new_qty} - {2'b00, entry.filled} - {2'b00, record.quantity};

  // A fill up to the larger of the old and new quantity leaves nothing to rest at either price
  assign fill_reaches_top = (replace_pending && new_above_old) ?
      (fill_rest_new[REST_W-1] || fill_rest_new == '0) : (fill_rest[REST_W-1] || fill_rest == '0);
  assign open_old_floor = (entry.quantity > entry.filled) ? open_old : '0;
  assign filled_sum = SUM_W'(entry.filled) + SUM_W'(record.quantity);

  // A new order reads no entry, so it holds nothing before
  assign holds_before = live && !(lane_match_op_s2.source == SRC_MESSAGE && msg.mtype == MSG_NEW);
  assign price_before = holds_before ? top_price : '0;
  assign qty_before = !holds_before ? '0 : (replace_pending && new_above_old) ? open_new : open_old;

  // Only answers, unwinds and the release command remove tracked prices. Other sources can
  // read an entry of a handle never allocated, whose flags are stale.
  assign tracks = lane_match_op_s2.source == SRC_DROPCOPY ||
      lane_match_op_s2.source == SRC_UNWIND ||
      (lane_match_op_s2.source == SRC_TABLE && command.table_id == TABLE_ORDER && !repair);

  // Compare prices here, so the decision and commit stages only select
  assign same_price = entry.price_tracked && msg.price == entry.price;
  assign replaced_same_price = entry.new_price == entry.price;

  // Held values and entry after the operation, if it is applied
  always_comb begin
    price_after = price_before;
    qty_after = qty_before;
    fill = '0;
    after = entry;
    exp_valid = 1'b0;
    exp_op = EXP_APPLY;
    case (lane_match_op_s2.source)
      SRC_MESSAGE: begin
        case (msg.mtype)
          MSG_NEW: begin
            price_after = msg.price;
            qty_after = msg.quantity;
            after = '0;
            after.state = ORDER_LIVE;
            after.request = REQUEST_NEW;
            after.port = msg.port;
            after.account = msg.account;
            after.slot = msg.slot;
            after.symbol = msg.symbol;
            after.session = msg.session;
            after.side = msg.side;
            after.price = msg.price;
            after.quantity = msg.quantity;
            exp_valid = 1'b1;
            exp_op = EXP_CHECK;
          end
          MSG_REPLACE: begin
            price_after = (msg.price > entry.price) ? msg.price : entry.price;
            qty_after = message_above_old ? open_message : open_old;
            after.new_price = msg.price;
            after.new_qty = msg.quantity;
            after.request = REQUEST_REPLACE;
            after.request_expired = 1'b0;
            exp_valid = 1'b1;
            exp_op = EXP_CHECK;
          end
          default: begin
            after.cancels = entry.cancels + 2'd1;
            after.cancel_expired = 1'b0;
          end
        endcase
      end
      SRC_DROPCOPY: begin
        case (record.rtype)
          DC_ACK: begin
            after.request = REQUEST_NONE;
            after.request_expired = 1'b0;
          end
          DC_EXCH_REJECT: begin
            after.request = REQUEST_NONE;
            after.request_expired = 1'b0;
            after.state = ORDER_FINISHED;
            price_after = '0;
            qty_after = '0;
            exp_valid = 1'b1;
          end
          DC_FILL: begin
            after.filled = filled_sum[QTY_W-1:0];
            // Finished when nothing of the quantity is left, judged without the sum
            if (!replace_pending && (fill_rest[REST_W-1] || fill_rest == '0)) begin
              after.state = ORDER_FINISHED;
            end
            qty_after = (replace_pending && new_above_old) ? open_after_fill_new :
                open_after_fill_old;
            fill = record.quantity;
            exp_valid = 1'b1;
          end
          DC_CANCELLED: begin
            after.state = ORDER_FINISHED;
            if (record.solicited) begin
              after.cancels = cancel_answered.cancels;
              after.cancel_expired = cancel_answered.cancel_expired;
              after.cancel_gate = cancel_answered.cancel_gate;
            end
            price_after = '0;
            qty_after   = '0;
            exp_valid   = 1'b1;
          end
          DC_REPLACED: begin
            after.price = entry.new_price;
            after.quantity = entry.new_qty;
            after.request = REQUEST_NONE;
            after.request_expired = 1'b0;
            if (entry.filled >= entry.new_qty) begin
              after.state = ORDER_FINISHED;
            end
            price_after = live ? entry.new_price : '0;
            qty_after   = (live && entry.new_qty > entry.filled) ? open_new : '0;
            exp_valid   = 1'b1;
          end
          DC_CANCEL_REJECT: begin
            after = cancel_answered;
          end
          default: begin
            after.request = REQUEST_NONE;
            after.request_expired = 1'b0;
            if (entry.filled >= entry.quantity) begin
              after.state = ORDER_FINISHED;
            end
            price_after = live ? entry.price : '0;
            qty_after   = live ? open_old_floor : '0;
            exp_valid   = 1'b1;
          end
        endcase
      end
      SRC_UNWIND: begin
        case (unwind.mtype)
          MSG_NEW: begin
            after.request = REQUEST_NONE;
            after.request_expired = 1'b0;
            after.state = ORDER_FINISHED;
            price_after = '0;
            qty_after = '0;
            exp_valid = 1'b1;
          end
          MSG_REPLACE: begin
            after.request = REQUEST_NONE;
            after.request_expired = 1'b0;
            if (entry.filled >= entry.quantity) begin
              after.state = ORDER_FINISHED;
            end
            price_after = live ? entry.price : '0;
            qty_after   = live ? open_old_floor : '0;
            exp_valid   = 1'b1;
          end
          // Only a strategy cancel is unwound, and it is always the newest, so the ones left
          // have expired
          default: begin
            after = cancel_answered;
            if (entry.cancels[1]) begin
              after.cancel_expired = 1'b1;
            end
          end
        endcase
      end
      SRC_DEADLINE: begin
        if (deadline_cancel) begin
          after.cancel_expired = 1'b1;
        end else begin
          after.request_expired = 1'b1;
        end
      end
      SRC_TABLE: begin
        if (command.table_id == TABLE_ORDER) begin
          after.request = REQUEST_NONE;
          after.request_expired = 1'b0;
          after.cancels = 2'd0;
          after.cancel_expired = 1'b0;
          after.cancel_gate = 1'b0;
        end else if (command.table_id == TABLE_SLOT && !command.error) begin
          exp_valid = 1'b1;
          exp_op = command.write ? EXP_WRITE : EXP_READ;
        end
      end
      SRC_WALK: begin
        after.cancels = entry.cancels + 2'd1;
        after.cancel_expired = 1'b0;
        after.cancel_gate = 1'b1;
      end
      SRC_SCRUB: begin
        exp_valid = 1'b1;
        exp_op = EXP_READ;
      end
      default: begin
      end
    endcase

    // Free the handle once the order is finished with nothing outstanding
    frees = lane_match_op_s2.uses_handle && after.state == ORDER_FINISHED &&
        after.request == REQUEST_NONE && after.cancels == 2'd0 && !repair;
    if (frees) begin
      after.state = ORDER_FREE;
      after.generation = entry.generation + 1'b1;
    end

    // Clear tracked prices that the operation removes
    remove_price = 1'b0;
    remove_new_price = 1'b0;
    if (tracks) begin
      if (lane_match_op_s2.source == SRC_DROPCOPY && record.rtype == DC_REPLACED) begin
        after.price_tracked = entry.new_price_tracked || (entry.price_tracked && replaced_same_price);
        after.new_price_tracked = 1'b0;
        remove_price = entry.price_tracked && !replaced_same_price;
      end else if (after.request == REQUEST_NONE && entry.request == REQUEST_REPLACE) begin
        after.new_price_tracked = 1'b0;
        remove_new_price = entry.new_price_tracked;
      end
      if (after.state != ORDER_LIVE || (lane_match_op_s2.source == SRC_DROPCOPY &&
          record.rtype == DC_FILL && fill_reaches_top)) begin
        after.price_tracked = 1'b0;
        after.new_price_tracked = 1'b0;
        remove_price = entry.price_tracked;
        remove_new_price = entry.new_price_tracked;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S3 registers
  // ---------------------------------------------------------------------------

  logic                          valid_s3_q;
  pl_lane_op_t                   op_s3_q;
  pl_order_entry_t               entry_s3_q;
  pl_order_entry_t               after_s3_q;
  logic                          known_s3_q;
  logic                          unreadable_s3_q;
  logic                          cross_lane_s3_q;
  logic                          frees_s3_q;
  logic                          deadline_live_s3_q;
  logic            [  SUM_W-1:0] filled_sum_s3_q;
  logic            [PRICE_W-1:0] top_price_s3_q;
  logic                          exp_valid_s3_q;
  pl_exp_op_e                    exp_op_s3_q;
  logic            [PRICE_W-1:0] price_before_s3_q;
  logic            [  QTY_W-1:0] qty_before_s3_q;
  logic            [PRICE_W-1:0] price_after_s3_q;
  logic            [  QTY_W-1:0] qty_after_s3_q;
  logic            [  QTY_W-1:0] fill_s3_q;
  logic                          remove_price_s3_q;
  logic                          remove_new_price_s3_q;
  logic                          same_price_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q     <= 1'b0;
      exp_valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= lane_match_valid_s2;
      exp_valid_s3_q <= lane_match_valid_s2 && exp_valid &&
          (known || lane_match_op_s2.source != SRC_DROPCOPY) &&
          !(unreadable && lane_match_op_s2.source == SRC_UNWIND);
    end
  end

  always_ff @(posedge clk) begin
    if (lane_match_valid_s2) begin
      op_s3_q               <= lane_match_op_s2;
      entry_s3_q            <= entry;
      after_s3_q            <= after;
      known_s3_q            <= known || !names_token;
      unreadable_s3_q       <= unreadable;
      cross_lane_s3_q       <= cross_lane;
      frees_s3_q            <= frees;
      deadline_live_s3_q    <= deadline_live;
      filled_sum_s3_q       <= filled_sum;
      top_price_s3_q        <= top_price;
      exp_op_s3_q           <= exp_op;
      price_before_s3_q     <= price_before;
      qty_before_s3_q       <= qty_before;
      price_after_s3_q      <= price_after;
      qty_after_s3_q        <= qty_after;
      fill_s3_q             <= fill;
      remove_price_s3_q     <= remove_price;
      remove_new_price_s3_q <= remove_new_price;
      same_price_s3_q       <= same_price;
    end
  end

  // Exposure request; a new order or replace names its own slot and account. A record
  // whose token is unknown sends none, so a stale entry never reaches the slot table.
  pl_msg_t       msg_s3;
  pl_dc_rec_t    record_s3;
  pl_table_cmd_t command_s3;
  logic          from_message_s3;

  assign msg_s3 = op_s3_q.payload.msg;
  assign record_s3 = op_s3_q.payload.dropcopy.record;
  assign command_s3 = op_s3_q.payload.table_cmd.command;
  assign from_message_s3 = op_s3_q.source == SRC_MESSAGE;

  always_comb begin
    match_exp_slot_s3 = entry_s3_q.slot;
    match_exp_account_s3 = entry_s3_q.account;
    match_exp_side_s3 = entry_s3_q.side;
    match_exp_symbol_s3 = entry_s3_q.symbol;
    if (from_message_s3) begin
      match_exp_slot_s3 = msg_s3.slot;
      match_exp_account_s3 = msg_s3.account;
      match_exp_side_s3 = msg_s3.side;
      match_exp_symbol_s3 = msg_s3.symbol;
    end else if (op_s3_q.source == SRC_TABLE) begin
      match_exp_slot_s3 = command_s3.index[SLOT_W-1:0];
      match_exp_account_s3 = command_s3.account;
      match_exp_side_s3 = 1'b0;
      match_exp_symbol_s3 = command_s3.symbol;
    end else if (op_s3_q.source == SRC_SCRUB) begin
      match_exp_slot_s3 = {op_s3_q.payload.scrub.scrub.slot_index, 1'(LANE)};
    end
  end

  assign match_exp_valid_s3 = exp_valid_s3_q;
  assign match_exp_op_s3 = exp_op_s3_q;
  assign match_exp_price_before_s3 = price_before_s3_q;
  assign match_exp_qty_before_s3 = qty_before_s3_q;
  assign match_exp_price_after_s3 = price_after_s3_q;
  assign match_exp_qty_after_s3 = qty_after_s3_q;
  assign match_exp_fill_s3 = fill_s3_q;
  assign match_lane_known_s3 = known_s3_q;

  // ---------------------------------------------------------------------------
  // S3: order checks for cancels and replaces
  // ---------------------------------------------------------------------------

  pl_reason_e reason;
  logic       is_replace_s3;
  logic       owner_differs;
  logic       fields_differ;
  logic       state_blocks;

  assign is_replace_s3 = msg_s3.mtype == MSG_REPLACE;
  assign owner_differs = entry_s3_q.port != msg_s3.port;
  assign fields_differ = entry_s3_q.session != msg_s3.session || (is_replace_s3 && (
      entry_s3_q.account != msg_s3.account || entry_s3_q.slot != msg_s3.slot ||
      entry_s3_q.symbol != msg_s3.symbol || entry_s3_q.side != msg_s3.side));
  // A further cancel goes only over expired ones, and the third only after a gate cancel
  assign state_blocks = entry_s3_q.state != ORDER_LIVE || (is_replace_s3 ?
      (entry_s3_q.request != REQUEST_NONE || entry_s3_q.cancels != 2'd0) :
      ((entry_s3_q.cancels != 2'd0 && !entry_s3_q.cancel_expired) ||
      (entry_s3_q.cancels[1] && (entry_s3_q.cancels[0] || !entry_s3_q.cancel_gate))));

  always_comb begin
    reason = RSN_NONE;
    if (from_message_s3 && msg_s3.mtype != MSG_NEW) begin
      if (cross_lane_s3_q) begin
        reason = RSN_ORDER_MISMATCH;
      end else if (!known_s3_q) begin
        reason = RSN_UNKNOWN_ORDER;
      end else if (owner_differs) begin
        reason = RSN_NOT_OWNER;
      end else if (fields_differ) begin
        reason = RSN_ORDER_MISMATCH;
      end else if (state_blocks) begin
        reason = RSN_ORDER_STATE;
      end else if (is_replace_s3 && msg_s3.quantity <= entry_s3_q.filled) begin
        reason = RSN_BELOW_FILLED;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S3: drop-copy record checks
  // ---------------------------------------------------------------------------

  pl_cause_e cause;
  logic      record_fields_differ;
  logic      type_fails;
  logic      overfill;
  logic      sell_floor_fails;
  logic      request_new_s3;
  logic      request_replace_s3;
  logic      live_s3;

  assign request_new_s3 = entry_s3_q.request == REQUEST_NEW;
  assign request_replace_s3 = entry_s3_q.request == REQUEST_REPLACE;
  assign live_s3 = entry_s3_q.state == ORDER_LIVE;
  assign record_fields_differ = record_s3.session != entry_s3_q.session ||
      record_s3.side != entry_s3_q.side || record_s3.symbol != entry_s3_q.symbol;

  // A sell fill must not be below the lower of the old and new prices
  assign sell_floor_fails = record_s3.price < entry_s3_q.price &&
      (!request_replace_s3 || record_s3.price < entry_s3_q.new_price);

  always_comb begin
    type_fails = 1'b0;
    overfill   = 1'b0;
    case (record_s3.rtype)
      DC_ACK: begin
        type_fails = !request_new_s3 || record_s3.price != entry_s3_q.price ||
            record_s3.quantity != entry_s3_q.quantity;
      end
      DC_EXCH_REJECT: begin
        type_fails = !request_new_s3;
      end
      DC_FILL: begin
        type_fails = !live_s3 || record_s3.quantity == '0 ||
            (record_s3.side == SIDE_BUY ? record_s3.price > top_price_s3_q : sell_floor_fails) ||
            SUM_W'(record_s3.cum_quantity) != filled_sum_s3_q;
        overfill = filled_sum_s3_q > SUM_W'(entry_s3_q.quantity) && !(request_replace_s3 &&
            filled_sum_s3_q <= SUM_W'(entry_s3_q.new_qty));
      end
      DC_CANCELLED: begin
        type_fails = !live_s3 || (record_s3.solicited && entry_s3_q.cancels == 2'd0);
      end
      DC_REPLACED: begin
        type_fails = !request_replace_s3 || record_s3.price != entry_s3_q.new_price ||
            record_s3.quantity != entry_s3_q.new_qty;
        overfill = entry_s3_q.filled > entry_s3_q.new_qty;
      end
      DC_CANCEL_REJECT: begin
        type_fails = entry_s3_q.cancels == 2'd0;
      end
      default: begin
        type_fails = !request_replace_s3;
      end
    endcase
  end

  always_comb begin
    cause = CAUSE_NONE;
    if (op_s3_q.source == SRC_DROPCOPY) begin
      if (!known_s3_q) begin
        cause = CAUSE_DC_UNKNOWN_TOKEN;
      end else if (record_fields_differ || type_fails) begin
        cause = CAUSE_DC_FIELD_MISMATCH;
      end else if (overfill) begin
        cause = CAUSE_DC_OVERFILL;
      end
    end else if (op_s3_q.source == SRC_DEADLINE && deadline_live_s3_q) begin
      cause = CAUSE_DC_ACK_DEADLINE;
    end
  end

  // ---------------------------------------------------------------------------
  // S3: release command
  // ---------------------------------------------------------------------------

  logic release_ok;
  logic index_current;

  // A repair needs only a handle below the never-used count
  assign index_current = current(command_s3.index, ord_match_fresh_count);
  assign release_ok = command_s3.repair ? index_current : entry_s3_q.state == ORDER_FINISHED &&
      (entry_s3_q.request == REQUEST_NONE || entry_s3_q.request_expired) &&
      (entry_s3_q.cancels == 2'd0 || entry_s3_q.cancel_expired) &&
      command_s3.generation == entry_s3_q.generation && index_current && !unreadable_s3_q;

  // ---------------------------------------------------------------------------
  // S4 registers
  // ---------------------------------------------------------------------------

  logic applied_early;

  // Records and unwinds are settled here; messages wait for the decision
  assign applied_early = (op_s3_q.source == SRC_DROPCOPY && cause == CAUSE_NONE) ||
      (op_s3_q.source == SRC_UNWIND && !unreadable_s3_q);

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      match_lane_reason_s4           <= reason;
      match_lane_cause_s4            <= cause;
      match_lane_release_ok_s4       <= release_ok;
      match_lane_frees_s4            <= frees_s3_q;
      match_lane_before_s4           <= entry_s3_q;
      match_lane_after_s4            <= after_s3_q;
      match_lane_final_s4            <= applied_early ? after_s3_q : entry_s3_q;
      match_lane_remove_price_s4     <= remove_price_s3_q;
      match_lane_remove_new_price_s4 <= remove_new_price_s3_q;
      match_lane_same_price_s4       <= same_price_s3_q;
    end
  end

endmodule
