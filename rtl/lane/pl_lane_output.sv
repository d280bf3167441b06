// Lane output stage

module pl_lane_output
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic             [     EPOCH_W-1:0] epoch,
    input  logic                                lane_valid_s7,
    input  pl_lane_op_t                         lane_op_s7,
    input  logic                                lane_commit_s7,
    input  logic                                lane_reject_s7,
    input  pl_reason_e                          lane_reason_s7,
    input  logic             [     STAMP_W-1:0] lane_stamp_s7,
    input  logic                                lane_allocate_s7,
    input  pl_free_handle_t                     lane_allocated_s7,
    input  pl_order_entry_t                     lane_entry_s7,
    input  logic                                lane_entry_used_s7,
    input  logic                                lane_mem_error_s7,
    input  pl_slot_view_t                       exp_lane_slot_s7,
    input  logic             [            63:0] lane_symbol_view_s7,
    input  logic             [TABLE_DATA_W-1:0] smp_lane_view_s7,
    output logic                                lane_egr_valid,
    output pl_egress_entry_t                    lane_egr_entry,
    output logic                                lane_rsp_valid,
    output pl_rsp_req_t                         lane_rsp,
    output logic                                lane_arb_credit_valid,
    output logic             [   SESSION_W-1:0] lane_arb_credit_session,
    output logic                                lane_reg_rsp_valid,
    output pl_table_rsp_t                       lane_reg_rsp
);

  pl_msg_t                             msg_s7;
  pl_table_cmd_t                       command_s7;
  logic             [TABLE_DATA_W-1:0] table_data_s7;
  pl_order_entry_t                     order_view_s7;
  pl_token_t                           token_s7;
  pl_msg_t                             gate_s7;
  logic                                walk_s7;

  logic                                egress_q;
  pl_egress_entry_t                    egress_entry_q;
  logic                                response_q;
  pl_rsp_req_t                         response_entry_q;
  logic                                table_response_q;
  pl_table_rsp_t                       table_response_entry_q;
  logic             [   SESSION_W-1:0] credit_session_q;

  assign msg_s7 = lane_op_s7.payload.msg;
  assign command_s7 = lane_op_s7.payload.table_cmd.command;

  // A new order gets its token here; the others carry the strategy's
  assign token_s7 = lane_allocate_s7 ?
      '{epoch: epoch, generation: lane_allocated_s7.generation, handle: lane_allocated_s7.handle}
      : msg_s7.token;

  // Gate cancel written by a walk read, for the order's session
  assign walk_s7 = lane_op_s7.source == SRC_WALK;

  always_comb begin
    gate_s7 = '0;
    gate_s7.port = lane_entry_s7.port;
    gate_s7.mtype = MSG_GATE_CANCEL;
    gate_s7.session = lane_entry_s7.session;
    gate_s7.account = lane_entry_s7.account;
    gate_s7.token = {epoch, lane_entry_s7.generation, lane_op_s7.handle};
  end

  // Order readback: a free handle shows its generation only, and an uncorrectable entry its
  // data bits as read
  always_comb begin
    order_view_s7 = lane_entry_s7;
    if (lane_mem_error_s7) begin
      order_view_s7 = lane_entry_s7;
    end else if (!lane_entry_used_s7) begin
      order_view_s7 = '0;
    end else if (lane_entry_s7.state == ORDER_FREE) begin
      order_view_s7 = '0;
      order_view_s7.generation = lane_entry_s7.generation;
    end
  end

  // Table layouts as the registers show them
  always_comb begin
    table_data_s7 = '0;
    case (command_s7.table_id)
      TABLE_SLOT: begin
        table_data_s7[31:0] = exp_lane_slot_s7.long_limit;
        table_data_s7[63:32] = exp_lane_slot_s7.short_limit;
        table_data_s7[95:64] = exp_lane_slot_s7.position;
        table_data_s7[127:96] = exp_lane_slot_s7.open_buy;
        table_data_s7[159:128] = exp_lane_slot_s7.open_sell;
        table_data_s7[160+:ACCOUNT_W] = exp_lane_slot_s7.account;
        table_data_s7[176+:SYMBOL_W] = exp_lane_slot_s7.symbol;
      end
      TABLE_SYMBOL: begin
        table_data_s7[63:0] = lane_symbol_view_s7;
      end
      TABLE_ORDER: begin
        table_data_s7[31:0] = order_view_s7.price;
        table_data_s7[63:32] = order_view_s7.quantity;
        table_data_s7[95:64] = order_view_s7.filled;
        table_data_s7[127:96] = order_view_s7.new_price;
        table_data_s7[159:128] = order_view_s7.new_qty;
        table_data_s7[160+:SLOT_W] = order_view_s7.slot;
        table_data_s7[176+:SYMBOL_W] = order_view_s7.symbol;
        table_data_s7[192+:ACCOUNT_W] = order_view_s7.account;
        table_data_s7[200+:PORT_W] = order_view_s7.port;
        table_data_s7[208+:SESSION_W] = order_view_s7.session;
        table_data_s7[212] = order_view_s7.side;
        table_data_s7[213] = order_view_s7.price_tracked;
        table_data_s7[214] = order_view_s7.new_price_tracked;
        table_data_s7[217:216] = order_view_s7.state;
        table_data_s7[219:218] = order_view_s7.request;
        table_data_s7[221] = order_view_s7.request_expired;
        table_data_s7[222] = order_view_s7.cancel_expired;
        table_data_s7[223] = order_view_s7.cancel_gate;
        table_data_s7[224+:GEN_W] = order_view_s7.generation;
        table_data_s7[235:234] = order_view_s7.cancels;
      end
      TABLE_SMP: begin
        table_data_s7 = smp_lane_view_s7;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_q         <= 1'b0;
      response_q       <= 1'b0;
      table_response_q <= 1'b0;
    end else begin
      egress_q <= lane_valid_s7 && lane_commit_s7 && (lane_op_s7.source == SRC_MESSAGE || walk_s7);
      response_q <= lane_valid_s7 && lane_reject_s7;
      table_response_q <= lane_valid_s7 && lane_op_s7.source == SRC_TABLE;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid_s7) begin
      egress_entry_q.msg <= msg_s7;
      egress_entry_q.msg.token <= token_s7;
      // A cancel names no account; it carries its order's, so egress closes the right scope
      if (msg_s7.mtype == MSG_CANCEL) begin
        egress_entry_q.msg.account <= lane_entry_s7.account;
      end
      egress_entry_q.handle <= token_s7[HANDLE_W-1:0];
      egress_entry_q.stamp  <= lane_stamp_s7;
      egress_entry_q.gate   <= walk_s7;
      if (walk_s7) begin
        egress_entry_q.msg <= gate_s7;
        egress_entry_q.handle <= lane_op_s7.handle;
      end
      credit_session_q <= msg_s7.session;
      response_entry_q.port <= msg_s7.port;
      response_entry_q.rsp.kind <= RSP_REJECT;
      response_entry_q.rsp.mtype <= msg_s7.mtype;
      response_entry_q.rsp.reason <= lane_reason_s7;
      response_entry_q.rsp.seq <= msg_s7.seq;
      response_entry_q.rsp.stamp <= lane_stamp_s7;
      response_entry_q.rsp.token <= (msg_s7.mtype == MSG_NEW) ? '0 : msg_s7.token;
      table_response_entry_q.requester <= command_s7.requester;
      table_response_entry_q.error <= command_s7.error || lane_mem_error_s7 ||
          (command_s7.write && command_s7.table_id == TABLE_ORDER && !lane_commit_s7);
      table_response_entry_q.mem_error <= lane_mem_error_s7;
      table_response_entry_q.rdata <= table_data_s7;
    end
  end

  assign lane_egr_valid = egress_q;
  assign lane_egr_entry = egress_entry_q;
  assign lane_rsp_valid = response_q;
  assign lane_rsp = response_entry_q;
  assign lane_arb_credit_valid = response_q;
  assign lane_arb_credit_session = credit_session_q;
  assign lane_reg_rsp_valid = table_response_q;
  assign lane_reg_rsp = table_response_entry_q;

endmodule
