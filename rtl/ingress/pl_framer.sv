// Ingress framer

module pl_framer
  import pl_pkg::*;
  import pl_ingress_pkg::*;
#(
    parameter int unsigned PORT_ID = 0,
    parameter int unsigned SLOT_DEPTH = NUM_SLOTS,
    parameter int unsigned SYMBOL_DEPTH = NUM_SYMBOLS
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    init_done,
    input  logic    [    TOD_W-1:0] tod,
    input  logic                    ingress_tvalid,
    output logic                    ingress_tready,
    input  logic    [   BEAT_W-1:0] ingress_tdata,
    input  logic                    ingress_tlast,
    output logic                    frm_rsp_valid,
    input  logic                    frm_rsp_ready,
    output pl_rsp_t                 frm_rsp,
    input  logic                    rsp_frm_credit,
    output logic                    frm_wdog_heartbeat,
    output logic                    frm_stats_accepted,
    output logic                    frm_arb_order_valid,
    output pl_msg_t                 frm_arb_order_msg,
    output logic                    frm_arb_order_next_valid,
    output logic    [SESSION_W-1:0] frm_arb_order_next_session,
    output logic                    frm_arb_cancel_valid,
    output pl_msg_t                 frm_arb_cancel_msg,
    output logic                    frm_arb_cancel_next_valid,
    output logic    [SESSION_W-1:0] frm_arb_cancel_next_session,
    input  logic                    arb_frm_order_pop,
    input  logic                    arb_frm_cancel_pop
);

  localparam int unsigned IndexW = 3;
  localparam logic [IndexW-1:0] IndexBeyond = IndexW'(ORDER_BEATS);
  localparam int unsigned CreditW = $clog2(RESPONSE_CREDITS + 1);

  // Beat skid
  logic                         skid_in_ready;
  logic                         beat_valid;
  logic                         beat_ready;
  logic           [ BEAT_W-1:0] beat_data;
  logic                         beat_last;
  logic                         beat_fire;

  // Message state
  logic           [ IndexW-1:0] index_q;
  logic           [        3:0] type_q;
  pl_frm_errors_t               errors_q;
  pl_msg_t                      msg_q;
  logic           [  SEQ_W-1:0] expected_seq_q;
  logic           [CreditW-1:0] credits_q;

  // Current beat
  logic           [        3:0] beat_type;
  logic                         type_order;
  logic                         type_cancel;
  logic                         type_heartbeat;
  logic                         type_sequenced;
  logic           [ IndexW-1:0] last_index;
  pl_frm_errors_t               beat_errors;
  pl_frm_errors_t               errors;
  pl_msg_t                      msg;
  logic           [  SEQ_W-1:0] seq_diff;
  logic                         length_error;
  pl_reason_e                   reason;

  // End of message
  logic                         reject;
  logic                         heartbeat_ok;
  logic                         push_order;
  logic                         push_cancel;
  logic                         take_credit;
  logic                         stall;
  logic                         order_full;
  logic                         cancel_full;

  // Outputs
  logic                         rsp_valid_q;
  pl_rsp_t                      rsp_q;
  logic                         heartbeat_q;
  logic                         accepted_q;

  // Cancel queue entries
  pl_frm_cancel_t               cancel_push;
  pl_frm_cancel_t               cancel_head;

  // Hold tready low until the tables behind the port are initialized
  pl_skid #(
      .WIDTH(BEAT_W + 1)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ingress_tvalid && init_done),
      .in_ready (skid_in_ready),
      .in_data  ({ingress_tlast, ingress_tdata}),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data ({beat_last, beat_data})
  );

  assign ingress_tready = skid_in_ready && init_done;
  assign beat_fire = beat_valid && beat_ready;

  // Decode the type from the header beat
  assign beat_type = (index_q == '0) ? beat_data[HDR_TYPE_LSB+:4] : type_q;
  assign type_order = beat_type == MSG_NEW || beat_type == MSG_REPLACE;
  assign type_cancel = beat_type == MSG_CANCEL;
  assign type_heartbeat = beat_type == MSG_HEARTBEAT;
  assign type_sequenced = type_order || type_cancel;

  always_comb begin
    if (type_order) last_index = IndexW'(ORDER_BEATS - 1);
    else if (type_cancel) last_index = IndexW'(CANCEL_BEATS - 1);
    else last_index = IndexW'(HEARTBEAT_BEATS - 1);
  end

  // Check the fields of the current beat
  assign seq_diff = beat_data[HDR_SEQ_LSB+:SEQ_W] - expected_seq_q;

  always_comb begin
    beat_errors = '0;
    case (index_q)
      IndexW'(0): begin
        beat_errors.bad_type = !(type_sequenced || type_heartbeat);
        if (type_order) begin
          beat_errors.reserved = |(beat_data & HDR_ORDER_RSVD_MASK);
          beat_errors.account = beat_data[HDR_ACCOUNT_LSB+:HDR_ACCOUNT_FIELD_W] >=
              HDR_ACCOUNT_FIELD_W'(NUM_ACCOUNTS);
        end else if (type_cancel) begin
          beat_errors.reserved = |(beat_data & HDR_CANCEL_RSVD_MASK);
        end else if (type_heartbeat) begin
          beat_errors.reserved = |(beat_data & HDR_HEARTBEAT_RSVD_MASK);
        end
        if (type_sequenced) begin
          beat_errors.session = beat_data[HDR_SESSION_LSB+:HDR_SESSION_FIELD_W] >=
              HDR_SESSION_FIELD_W'(NUM_SESSIONS);
          beat_errors.seq_duplicate = seq_diff[SEQ_W-1];
          beat_errors.seq_gap = seq_diff != '0 && !seq_diff[SEQ_W-1];
        end
      end
      IndexW'(1): begin
        if (type_order) begin
          beat_errors.slot = beat_data[B1_SLOT_LSB+:B1_SLOT_FIELD_W] >=
              B1_SLOT_FIELD_W'(SLOT_DEPTH);
          beat_errors.symbol = beat_data[B1_SYMBOL_LSB+:B1_SYMBOL_FIELD_W] >=
              B1_SYMBOL_FIELD_W'(SYMBOL_DEPTH);
        end else if (type_cancel) begin
          beat_errors.reserved = |(beat_data & TOKEN_RSVD_MASK);
        end
      end
      IndexW'(2): begin
        if (type_order) begin
          beat_errors.zero_qty = beat_data[B2_QTY_LSB+:QTY_W] == '0;
        end
      end
      IndexW'(3): begin
        if (beat_type == MSG_NEW) begin
          beat_errors.reserved = |beat_data;
        end else if (beat_type == MSG_REPLACE) begin
          beat_errors.reserved = |(beat_data & TOKEN_RSVD_MASK);
        end
      end
      default: ;
    endcase
  end

  assign errors = (index_q == '0) ? beat_errors : (errors_q | beat_errors);

  // Assemble the message
  always_comb begin
    msg = msg_q;
    case (index_q)
      IndexW'(0): begin
        msg = '0;
        msg.port = PORT_W'(PORT_ID);
        msg.mtype = pl_msg_type_e'(beat_data[HDR_TYPE_LSB+:4]);
        msg.session = beat_data[HDR_SESSION_LSB+:SESSION_W];
        msg.seq = beat_data[HDR_SEQ_LSB+:SEQ_W];
        if (type_order) begin
          msg.side = beat_data[HDR_SIDE_BIT];
          msg.account = beat_data[HDR_ACCOUNT_LSB+:ACCOUNT_W];
        end
      end
      IndexW'(1): begin
        if (type_order) begin
          msg.client_id = beat_data[B1_CLIENT_ID_LSB+:CLIENT_ID_W];
          msg.slot = beat_data[B1_SLOT_LSB+:SLOT_W];
          msg.symbol = beat_data[B1_SYMBOL_LSB+:SYMBOL_W];
        end else if (type_cancel) begin
          msg.token = beat_data[TOKEN_W-1:0];
        end
      end
      IndexW'(2): begin
        if (type_order) begin
          msg.price = beat_data[B2_PRICE_LSB+:PRICE_W];
          msg.quantity = beat_data[B2_QTY_LSB+:QTY_W];
        end
      end
      IndexW'(3): begin
        if (beat_type == MSG_REPLACE) begin
          msg.token = beat_data[TOKEN_W-1:0];
        end
      end
      default: ;
    endcase
  end

  // Pick the first reject reason in the fixed order
  assign length_error = !errors.bad_type && index_q != last_index;

  always_comb begin
    if (errors.bad_type) reason = RSN_BAD_TYPE;
    else if (length_error) reason = RSN_BAD_LENGTH;
    else if (errors.seq_duplicate) reason = RSN_SEQ_DUPLICATE;
    else if (errors.seq_gap) reason = RSN_SEQ_GAP;
    else if (errors.reserved) reason = RSN_BAD_RESERVED;
    else if (errors.session) reason = RSN_BAD_SESSION;
    else if (errors.account) reason = RSN_BAD_ACCOUNT;
    else if (errors.slot) reason = RSN_BAD_SLOT;
    else if (errors.symbol) reason = RSN_BAD_SYMBOL;
    else if (errors.zero_qty) reason = RSN_ZERO_QTY;
    else reason = RSN_NONE;
  end

  // Decide at the tlast beat, stalling it until the credit and the space are there
  assign reject = reason != RSN_NONE;
  assign heartbeat_ok = !reject && type_heartbeat;
  assign push_order = beat_fire && beat_last && !reject && type_order;
  assign push_cancel = beat_fire && beat_last && !reject && type_cancel;
  assign take_credit = beat_fire && beat_last && !heartbeat_ok;

  assign stall = (!heartbeat_ok && credits_q == '0) || (reject && rsp_valid_q) ||
      (!reject && type_order && order_full) || (!reject && type_cancel && cancel_full);
  assign beat_ready = !(beat_last && stall);

  // Track the beat position, saturating past the longest message
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (beat_fire) begin
      if (beat_last) begin
        index_q <= '0;
      end else if (index_q != IndexBeyond) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      type_q   <= '0;
      errors_q <= '0;
    end else if (beat_fire) begin
      type_q   <= beat_type;
      errors_q <= errors;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      msg_q <= msg;
    end
  end

  // Sequence check, consumed by every sequenced message of the right length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_seq_q <= '0;
    end else if (beat_fire && beat_last && type_sequenced && !length_error &&
                 !errors.seq_duplicate) begin
      expected_seq_q <= msg.seq + 1'b1;
    end
  end

  // Response credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CreditW'(RESPONSE_CREDITS);
    end else if (take_credit != rsp_frm_credit) begin
      credits_q <= take_credit ? credits_q - 1'b1 : credits_q + 1'b1;
    end
  end

  // Reject response, stamped in the cycle of the reject
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else if (beat_fire && beat_last && reject) begin
      rsp_valid_q <= 1'b1;
    end else if (frm_rsp_ready) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire && beat_last && reject) begin
      rsp_q.kind   <= RSP_REJECT;
      rsp_q.mtype  <= msg.mtype;
      rsp_q.reason <= reason;
      rsp_q.seq    <= type_heartbeat ? '0 : msg.seq;
      rsp_q.stamp  <= tod[STAMP_W-1:0];
      rsp_q.token  <= (beat_type == MSG_CANCEL || beat_type == MSG_REPLACE) ? msg.token : '0;
    end
  end

  // Event pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heartbeat_q <= 1'b0;
      accepted_q  <= 1'b0;
    end else begin
      heartbeat_q <= beat_fire && beat_last && heartbeat_ok;
      accepted_q  <= beat_fire && beat_last;
    end
  end

  // Port queues
  pl_framer_queue #(
      .WIDTH($bits(pl_msg_t)),
      .DEPTH(ORDER_QUEUE_DEPTH)
  ) u_order_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push_order),
      .push_data   (msg),
      .push_session(msg.session),
      .pop         (arb_frm_order_pop),
      .head_valid  (frm_arb_order_valid),
      .head_data   (frm_arb_order_msg),
      .next_valid  (frm_arb_order_next_valid),
      .next_session(frm_arb_order_next_session),
      .full        (order_full)
  );

  // Queue only the variable fields of a cancel
  assign cancel_push = '{session: msg.session, seq: msg.seq, token: msg.token};

  pl_framer_queue #(
      .WIDTH($bits(pl_frm_cancel_t)),
      .DEPTH(CANCEL_QUEUE_DEPTH)
  ) u_cancel_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push_cancel),
      .push_data   (cancel_push),
      .push_session(msg.session),
      .pop         (arb_frm_cancel_pop),
      .head_valid  (frm_arb_cancel_valid),
      .head_data   (cancel_head),
      .next_valid  (frm_arb_cancel_next_valid),
      .next_session(frm_arb_cancel_next_session),
      .full        (cancel_full)
  );

  always_comb begin
    frm_arb_cancel_msg = '0;
    frm_arb_cancel_msg.port = PORT_W'(PORT_ID);
    frm_arb_cancel_msg.mtype = MSG_CANCEL;
    frm_arb_cancel_msg.session = cancel_head.session;
    frm_arb_cancel_msg.seq = cancel_head.seq;
    frm_arb_cancel_msg.token = cancel_head.token;
  end

  assign frm_rsp_valid = rsp_valid_q;
  assign frm_rsp = rsp_q;
  assign frm_wdog_heartbeat = heartbeat_q;
  assign frm_stats_accepted = accepted_q;

endmodule
