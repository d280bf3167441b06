// Two-lane random test against a transaction model

module pl_lane_tb;
  import pl_pkg::*;

  localparam int unsigned SLOT_DEPTH = 256;
  localparam int unsigned SYMBOL_DEPTH = 64;
  localparam int unsigned HANDLE_DEPTH = 1024;
  localparam int unsigned N_SLOTS = 16;
  localparam int unsigned N_SYMBOLS = 8;
  localparam int unsigned N_ACCOUNTS = 4;
  localparam int unsigned LANES = NUM_LANES;
  localparam int unsigned LANE_HANDLES = HANDLE_DEPTH / LANES;

  int unsigned seed;
  int unsigned cycles_to_run;
  longint unsigned cycle;
  int errors;

  logic clk = 0;
  logic rst_n = 0;
  logic [63:0] tod;
  pl_cfg_t cfg;
  pl_kill_state_t kill_state;
  logic init_done;

  logic [3:0] arb_lane_valid;
  pl_msg_t [3:0] arb_lane_msg;
  logic [3:0] lane_arb_pop;
  logic [LANES-1:0] lane_arb_credit_valid;
  logic [LANES-1:0][1:0] lane_arb_credit_session;
  logic [3:0] lane_arb_gate_request;
  logic lane_kill_walk_ready;
  logic walk_valid;
  logic [HANDLE_W-1:0] walk_handle;
  logic [NUM_SCOPES-1:0] walked;
  logic lane_kill_walk_done, lane_kill_walk_left, lane_kill_walk_sent;
  logic [1:0] lane_kill_walk_session;
  logic [14:0] lane_kill_handle_count;
  logic dropcopy_tvalid, dropcopy_tready, dropcopy_tlast;
  logic [63:0] dropcopy_tdata;
  logic refprice_tvalid, refprice_tready, refprice_tlast;
  logic [63:0] refprice_tdata;
  logic [LANES-1:0] lane_egr_valid;
  pl_egress_entry_t [LANES-1:0] lane_egr_entry;
  logic egr_lane_unwind_valid;
  pl_unwind_t egr_lane_unwind;
  logic lane_egr_unwind_ready;
  logic [LANES-1:0] lane_rsp_valid;
  pl_rsp_req_t [LANES-1:0] lane_rsp;
  logic [LANES-1:0] lane_kill_trip_valid;
  pl_trip_t [LANES-1:0] lane_kill_trip;
  logic reg_lane_req_valid;
  pl_table_req_t reg_lane_req;
  logic lane_reg_req_ready;
  logic lane_reg_rsp_valid;
  pl_table_rsp_t lane_reg_rsp;
  logic [31:0][63:0] lane_reg_open_buy, lane_reg_open_sell;
  logic lane_wdog_dropcopy, lane_wdog_refprice;
  logic st_dc_applied, st_dc_discarded, st_px_applied, st_px_gap;
  logic [LANES-1:0] wheel_report_valid;
  logic [LANES-1:0][HANDLE_W-1:0] wheel_report_handle;
  logic [LANES-1:0] wheel_report_cancel;
  logic [LANES-1:0] lane_wheel_report_take;
  logic [LANES-1:0] lane_wheel_unlink_valid;
  logic [LANES-1:0][HANDLE_W-1:0] lane_wheel_unlink_handle;
  logic [LANES-1:0] lane_wheel_unlink_cancel;
  logic [LANES-1:0] st_operation;
  logic st_paired;
  pl_inject_t reg_lane_inject;
  logic [LANES-1:0] lane_reg_inject_done;
  logic [LANES-1:0] lane_mem_event_valid;
  pl_mem_event_t [LANES-1:0] lane_mem_event;
  logic [LANES-1:0] lane_mem_scrub_pass;

  pl_lane #(
      .SLOT_DEPTH  (SLOT_DEPTH),
      .SYMBOL_DEPTH(SYMBOL_DEPTH),
      .HANDLE_DEPTH(HANDLE_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tod(tod),
      .cfg(cfg),
      .kill_state(kill_state),
      .init_done(init_done),
      .wheel_lane_init_done('1),
      .arb_lane_valid(arb_lane_valid),
      .arb_lane_msg(arb_lane_msg),
      .lane_arb_pop(lane_arb_pop),
      .lane_arb_credit_valid(lane_arb_credit_valid),
      .lane_arb_credit_session(lane_arb_credit_session),
      .lane_arb_gate_request(lane_arb_gate_request),
      .arb_lane_gate_grant(lane_arb_gate_request),
      .kill_lane_walk_valid(walk_valid),
      .kill_lane_walk_handle(walk_handle),
      .lane_kill_walk_ready(lane_kill_walk_ready),
      .kill_lane_walked(walked),
      .lane_kill_walk_done(lane_kill_walk_done),
      .lane_kill_walk_left(lane_kill_walk_left),
      .lane_kill_walk_sent(lane_kill_walk_sent),
      .lane_kill_walk_session(lane_kill_walk_session),
      .lane_kill_handle_count(lane_kill_handle_count),
      .dropcopy_tvalid(dropcopy_tvalid),
      .dropcopy_tready(dropcopy_tready),
      .dropcopy_tdata(dropcopy_tdata),
      .dropcopy_tlast(dropcopy_tlast),
      .refprice_tvalid(refprice_tvalid),
      .refprice_tready(refprice_tready),
      .refprice_tdata(refprice_tdata),
      .refprice_tlast(refprice_tlast),
      .lane_egr_valid(lane_egr_valid),
      .lane_egr_entry(lane_egr_entry),
      .egr_lane_unwind_valid(egr_lane_unwind_valid),
      .egr_lane_unwind(egr_lane_unwind),
      .lane_egr_unwind_ready(lane_egr_unwind_ready),
      .lane_rsp_valid(lane_rsp_valid),
      .lane_rsp(lane_rsp),
      .lane_kill_trip_valid(lane_kill_trip_valid),
      .lane_kill_trip(lane_kill_trip),
      .reg_lane_req_valid(reg_lane_req_valid),
      .reg_lane_req(reg_lane_req),
      .lane_reg_req_ready(lane_reg_req_ready),
      .lane_reg_rsp_valid(lane_reg_rsp_valid),
      .lane_reg_rsp(lane_reg_rsp),
      .lane_reg_open_buy(lane_reg_open_buy),
      .lane_reg_open_sell(lane_reg_open_sell),
      .lane_wdog_dropcopy(lane_wdog_dropcopy),
      .lane_wdog_refprice(lane_wdog_refprice),
      .lane_stats_dropcopy_applied(st_dc_applied),
      .lane_stats_dropcopy_discarded(st_dc_discarded),
      .lane_stats_refprice_applied(st_px_applied),
      .lane_stats_refprice_gap(st_px_gap),
      .lane_stats_operation(st_operation),
      .lane_stats_paired(st_paired),
      .wheel_lane_report_valid(wheel_report_valid),
      .wheel_lane_report_handle(wheel_report_handle),
      .wheel_lane_report_cancel(wheel_report_cancel),
      .lane_wheel_report_take(lane_wheel_report_take),
      .lane_wheel_unlink_valid(lane_wheel_unlink_valid),
      .lane_wheel_unlink_handle(lane_wheel_unlink_handle),
      .lane_wheel_unlink_cancel(lane_wheel_unlink_cancel),
      .reg_lane_inject(reg_lane_inject),
      .lane_reg_inject_done(lane_reg_inject_done),
      .lane_mem_event_valid(lane_mem_event_valid),
      .lane_mem_event(lane_mem_event),
      .lane_mem_scrub_pass(lane_mem_scrub_pass)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  typedef struct {
    int state;  // 0 free 1 live 2 finished
    int request;  // 0 none 1 new 2 replace
    bit request_expired;
    int cancels;
    bit cancel_expired;
    bit cancel_gate;
    int gen;
    int port, account, slot, symbol, session, side;
    longint unsigned p, q, f, np, nq;
  } m_entry_t;

  typedef struct {
    longint unsigned long_limit, short_limit;
    int pos;  // signed 32
    longint unsigned buy, sell;
    int account, symbol;
  } m_slot_t;

  m_entry_t m_entry[int];
  int m_gen[int];
  int m_fresh[LANES];
  m_slot_t m_slot[int];
  longint unsigned m_px[int];
  bit m_pxv[int];
  int m_band[int];
  bit m_restricted[int];
  longint unsigned m_open[32][2];
  int m_held[LANES][16];
  longint unsigned m_level[48];
  int m_epoch;
  bit m_seq_known;
  int unsigned m_seq_expected;

  // Operations in the lane, in select order
  typedef struct {
    longint unsigned select_cycle;
    int lane;
    pl_lane_pkg::pl_lane_op_t op;
    longint unsigned px;
    bit pxv;
    int band;
    bit restricted;
  } m_op_t;

  longint unsigned reset_edge;
  longint unsigned open_history[longint unsigned][8];
  bit init_seen;
  bit trace;
  m_entry_t pending_new[longint unsigned];
  bit consumed[48];
  m_op_t lane_ops[$];
  string last_ops[$];
  m_op_t selected[LANES];
  bit [LANES-1:0] selected_valid;

  typedef struct {
    longint unsigned due;
    int lane;
    int kind;  // 0 egress 1 response 2 table response 3 trip
    pl_egress_entry_t egress;
    pl_rsp_req_t rsp;
    logic [1:0] credit_session;
    pl_table_rsp_t table_rsp;
    pl_trip_t trip;
    bit new_order;
  } m_expect_t;

  m_expect_t expects[$];

  // Statistics
  int n_admit, n_reject, n_trip, n_table, n_dc, n_paired;
  int n_deadline_trips, n_walk_reads, n_gate_cancels, n_releases;

  // Walked scopes as the lane's walk sees them, one cycle after the input
  logic [NUM_SCOPES-1:0] walked_model;

  // Data of the last repair of each handle, which the command itself does not carry
  logic [255:0] repair_data[int];

  // Wheel stand-in, which reports the timer of a request or cancel that a record has just answered
  bit reports_mode;
  bit report_pending;
  int report_handle;
  bit report_is_cancel;
  int n_report_offered, n_report_withdrawn, n_report_taken, n_report_discarded;
  bit readback_hold[int];
  bit readback_freed;
  bit gap_mode;
  bit reuse_mode;
  bit reuse_armed;
  int reuse_offset;
  int reuse_handle = -1;
  bit reuse_offer_odd;
  logic [47:0] last_new_token;
  int n_new_tokens;
  bit gap_flood;
  bit gap_flood_dropcopy;
  int reasons[256];
  int causes [256];

  function automatic longint unsigned held_qty(m_entry_t e);
    longint unsigned top;
    if (e.state != 1) return 0;
    top = (e.request == 2 && e.nq > e.q) ? e.nq : e.q;
    return top - e.f;
  endfunction

  function automatic longint unsigned held_price(m_entry_t e);
    if (e.state != 1) return 0;
    return (e.request == 2 && e.np > e.p) ? e.np : e.p;
  endfunction

  function automatic longint unsigned min64(longint unsigned a, longint unsigned b);
    return a < b ? a : b;
  endfunction

  // Apply a change of held values to the slot and account
  function automatic void move_exposure(m_entry_t prior, m_entry_t after, longint signed fill);
    longint signed dq;
    longint unsigned nb, na;
    m_slot_t s;
    s = m_slot[prior.slot];
    dq = longint'(held_qty(after)) - longint'(held_qty(prior));
    nb = held_price(prior) * held_qty(prior);
    na = held_price(after) * held_qty(after);
    s.pos = s.pos + int'(prior.side ? -fill : fill);
    if (prior.side) s.sell = (s.sell + dq) & 64'hFFFF_FFFF;
    else s.buy = (s.buy + dq) & 64'hFFFF_FFFF;
    m_slot[prior.slot] = s;
    m_open[prior.account][prior.side] = m_open[prior.account][prior.side] + na - nb;
  endfunction

  int op_index;
  int m_allocated;
  int freed_op[int];
  int pending_alloc[LANES];
  int op_count[LANES];

  // A port's handle count falls 4 decisions after the release
  typedef struct {
    longint unsigned due;
    int lane;
    int port;
  } m_lower_t;

  m_lower_t lowers[$];
  bit table_full_either;

  // Handles of a lane free for more than three of its operations, and all its free handles
  function automatic int free_settled(int lane);
    int n;
    n = LANE_HANDLES - m_fresh[lane] - pending_alloc[lane];
    foreach (freed_op[k]) if (k % 2 == lane && freed_op[k] + 3 < op_count[lane]) n++;
    return n;
  endfunction

  function automatic int free_total(int lane);
    int n;
    n = LANE_HANDLES - m_fresh[lane] - pending_alloc[lane];
    foreach (freed_op[k]) if (k % 2 == lane) n++;
    return n;
  endfunction

  // A handle is current in its own lane below that lane's never-used count
  function automatic bit current(int handle);
    return handle < HANDLE_DEPTH && handle / 2 < m_fresh[handle%2];
  endfunction

  // Lower the cancel count; the expired bit and gate mark go with the last cancel
  function automatic m_entry_t cancel_lowered(m_entry_t e);
    if (e.cancels != 0) e.cancels--;
    if (e.cancels == 0) begin
      e.cancel_expired = 0;
      e.cancel_gate = 0;
    end
    return e;
  endfunction

  // Order table word of an entry no operation leaves, which a repair must refuse
  function automatic bit repair_unreachable(logic [255:0] d);
    logic [255:0] fields;
    fields = d;
    fields[255:236] = '0;
    fields[233:224] = '0;
    fields[220] = 1'b0;
    fields[215] = 1'b0;
    fields[211:210] = '0;
    fields[207:204] = '0;
    fields[199:197] = '0;
    fields[191:188] = '0;
    fields[175:173] = '0;
    return d[217:216] == 2'd3 || d[219:218] == 2'd3 || (d[219:218] == 2'd0 && d[221]) ||
        (d[235:234] == 2'd0 && (d[222] || d[223])) || (d[235:234] == 2'd3 && !d[223]) ||
        (d[217:216] == 2'd0 && fields != '0);
  endfunction

  // Cycle of the decision that last took each handle
  longint unsigned m_alloc_cycle[int];

  function automatic void release_handle(int handle);
    m_entry_t e;
    e = m_entry[handle];
    if (e.state == 2 && e.request == 0 && e.cancels == 0) begin
      freed_op[handle] = op_count[handle%2];
      lowers.push_back('{due: cycle + 4, lane: handle % 2, port: e.port});
      e.state = 0;
      e.gen = (e.gen + 1) % 1024;
      m_gen[handle] = e.gen;
      m_entry[handle] = e;
    end
  endfunction

  function automatic bit token_known(logic [47:0] token);
    pl_token_t t;
    t = token;
    if (t.epoch != m_epoch[23:0]) return 0;
    if (!current(int'(t.handle))) return 0;
    if (!m_entry.exists(int'(t.handle))) return 0;
    if (m_entry[int'(t.handle)].state == 0) return 0;
    return m_entry[int'(t.handle)].gen == int'(t.generation);
  endfunction

  // Check whether a slot admission stays inside its limits
  function automatic bit slot_ok(m_entry_t prior, m_entry_t after);
    longint signed dq, cap;
    m_slot_t s;
    s  = m_slot[after.slot];
    dq = longint'(held_qty(after)) - longint'(held_qty(prior));
    if (dq <= 0) return 1;
    if (after.side == 0) begin
      cap = longint'(min64(s.long_limit, 64'h7FFF_FFFF));
      return longint'(s.pos) + longint'(s.buy) + dq <= cap;
    end
    cap = longint'(min64(s.short_limit, 64'h8000_0000));
    return longint'(s.sell) + dq - longint'(s.pos) <= cap;
  endfunction

  function automatic bit account_ok(m_entry_t prior, m_entry_t after);
    longint unsigned nb, na, limit, open;
    nb = held_price(prior) * held_qty(prior);
    na = held_price(after) * held_qty(after);
    if (na <= nb) return 1;
    limit = after.side ? cfg.account_sell_limit[after.account] :
        cfg.account_buy_limit[after.account];
    open = m_open[after.account][after.side];
    // Compare without overflow
    return (na - nb) <= limit && open <= limit - (na - nb);
  endfunction

  // Decision of a lane as the design made it
  function automatic pl_reason_e dut_reason_s6(int lane);
    return (lane == 0) ? dut.g_lane[0].u_core.u_commit.decide_reason_s6 :
        dut.g_lane[1].u_core.u_commit.decide_reason_s6;
  endfunction

  // Decide one operation at its decision cycle
  // Wheel unlinks due, by cycle and lane, as twice the handle plus the cancel bit
  int unsigned unlink_expect[longint];

  function automatic void decide(m_op_t o);
    m_expect_t x;
    pl_msg_t msg;
    pl_token_t tok;
    int h;
    m_entry_t e, a;
    bit known, is_order, killed, co;
    int acct;
    pl_reason_e reason;
    longint unsigned band, upper;
    x = '{default: 0};
    x.due = o.select_cycle + 8;
    x.lane = o.lane;
    h = int'(o.op.handle);
    op_index++;
    op_count[o.lane]++;
    while (lowers.size() != 0 && lowers[0].due <= cycle) begin
      m_lower_t w;
      w = lowers.pop_front();
      m_held[w.lane][w.port]--;
    end
    table_full_either = 0;
    last_ops.push_back(
        $sformatf("cycle %0d lane %0d src %0d handle %0d payload %h", cycle, o.lane, o.op.source, h,
                  o.op.payload));
    if (last_ops.size() > 12) void'(last_ops.pop_front());
    case (o.op.source)
      pl_lane_pkg::SRC_MESSAGE: begin
        msg = o.op.payload.msg;
        tok = msg.token;
        is_order = msg.mtype != MSG_CANCEL;
        known = (msg.mtype != MSG_NEW) && token_known(msg.token);
        if (known) e = m_entry[int'(tok.handle)];
        acct = is_order ? int'(msg.account) : (known ? e.account : -1);
        killed = kill_state.port_tripped[msg.port] || kill_state.session_tripped[msg.session] ||
            kill_state.global_tripped || (acct >= 0 && kill_state.account_tripped[acct]);
        co = kill_state.port_cancel_only[msg.port] || kill_state.session_cancel_only[msg.session]
            || kill_state.global_cancel_only || (acct >= 0 && kill_state.account_cancel_only[acct]);
        reason = RSN_NONE;
        // Build the entry after admission
        if (msg.mtype == MSG_NEW) begin
          e = '{default: 0};
          e.slot = msg.slot;
          e.account = msg.account;
          e.side = msg.side;
          a = e;
          a.state = 1;
          a.request = 1;
          a.port = msg.port;
          a.symbol = msg.symbol;
          a.session = msg.session;
          a.p = msg.price;
          a.q = msg.quantity;
        end else begin
          a = e;
          if (msg.mtype == MSG_REPLACE) begin
            a.np = msg.price;
            a.nq = msg.quantity;
            a.request = 2;
            a.request_expired = 0;
          end else begin
            a.cancels = e.cancels + 1;
            a.cancel_expired = 0;
          end
        end
        band  = (o.px * longint'(o.band)) >> 16;
        upper = o.px + band;
        if (killed || (is_order && co)) reason = RSN_KILLED;
        else if (cfg.session_mode[msg.session] != MODE_LIVE &&
                 (cfg.session_mode[msg.session] != MODE_CANCEL_ONLY || is_order))
          reason = RSN_SESSION_MODE;
        else if (is_order && (m_slot[msg.slot].account != msg.account ||
                              m_slot[msg.slot].symbol != msg.symbol))
          reason = RSN_SLOT_OWNER;
        else if (is_order && o.restricted) reason = RSN_RESTRICTED;
        else if (is_order && !o.pxv) reason = RSN_NO_PRICE;
        else if (is_order && (msg.price > upper || msg.price + band < o.px)) reason = RSN_COLLAR;
        else if (is_order && msg.quantity > cfg.account_max_qty[msg.account]) reason = RSN_MAX_QTY;
        else if (is_order && longint'(msg.price) * msg.quantity >
                 cfg.account_max_notional[msg.account])
          reason = RSN_MAX_NOTIONAL;
        else if (msg.mtype == MSG_REPLACE && msg.slot[0] != tok.handle[0])
          reason = RSN_ORDER_MISMATCH;
        else if (msg.mtype != MSG_NEW && !known) reason = RSN_UNKNOWN_ORDER;
        else if (msg.mtype != MSG_NEW && e.port != msg.port) reason = RSN_NOT_OWNER;
        else if (msg.mtype != MSG_NEW && (e.session != msg.session || (msg.mtype == MSG_REPLACE &&
                 (e.account != msg.account || e.slot != msg.slot || e.symbol != msg.symbol ||
                  e.side != msg.side))))
          reason = RSN_ORDER_MISMATCH;
        else if (msg.mtype != MSG_NEW && (e.state != 1 ||
                 (msg.mtype == MSG_CANCEL && ((e.cancels != 0 && !e.cancel_expired) ||
                  e.cancels == 3 || (e.cancels == 2 && !e.cancel_gate))) ||
                 (msg.mtype == MSG_REPLACE && (e.request != 0 || e.cancels != 0))))
          reason = RSN_ORDER_STATE;
        else if (msg.mtype == MSG_REPLACE && msg.quantity <= e.f) reason = RSN_BELOW_FILLED;
        else if (is_order && !slot_ok(e, a)) reason = RSN_SLOT_LIMIT;
        else if (is_order && !account_ok(e, a)) reason = RSN_ACCOUNT_LIMIT;
        else if (is_order && m_level[msg.port] < 65536) reason = RSN_PORT_RATE;
        else if (is_order && m_level[16+msg.account] < 65536) reason = RSN_ACCOUNT_RATE;
        else if (msg.mtype == MSG_NEW &&
                 m_held[o.lane][msg.port] >= int'(cfg.port_quota[msg.port]))
          reason = RSN_QUOTA;
        else if (msg.mtype == MSG_NEW && free_settled(o.lane) <= 0) begin
          if (free_total(o.lane) <= 0) reason = RSN_TABLE_FULL;
          else table_full_either = 1;
        end
        // A handle freed in the last three operations of its lane may or may not be back on
        // the free list; the specification leaves it open, so the lane's own answer is taken
        if (table_full_either && reason == RSN_NONE && dut_reason_s6(o.lane) == RSN_TABLE_FULL)
          reason = RSN_TABLE_FULL;
        reasons[reason]++;
        if (reason == RSN_NONE) begin
          n_admit++;
          if (is_order) move_exposure(e, a, 0);
          if (is_order) begin
            m_level[msg.port] -= 65536;
            m_level[16+msg.account] -= 65536;
            consumed[msg.port] = 1;
            consumed[16+msg.account] = 1;
          end
          x.kind = 0;
          x.egress.msg = msg;
          x.egress.stamp = tod[31:0];
          x.egress.gate = 0;
          if (msg.mtype == MSG_NEW) begin
            x.new_order = 1;
            pending_new[2*(o.select_cycle+8)+o.lane] = a;
            pending_alloc[o.lane]++;
            m_held[o.lane][msg.port]++;
          end else begin
            x.egress.handle = tok.handle;
            if (msg.mtype == MSG_CANCEL) x.egress.msg.account = 5'(e.account);
            m_entry[int'(tok.handle)] = a;
          end
        end else begin
          n_reject++;
          x.kind = 1;
          x.rsp.port = msg.port;
          x.rsp.rsp.kind = RSP_REJECT;
          x.rsp.rsp.mtype = msg.mtype;
          x.rsp.rsp.reason = reason;
          x.rsp.rsp.seq = msg.seq;
          x.rsp.rsp.stamp = tod[31:0];
          x.rsp.rsp.token = msg.mtype == MSG_NEW ? '0 : msg.token;
          x.credit_session = msg.session;
        end
        expects.push_back(x);
      end
      pl_lane_pkg::SRC_DROPCOPY: begin
        pl_dc_rec_t r;
        pl_cause_e  cause;
        longint unsigned fsum, top;
        bit fails, over;
        bit stops_request, stops_cancel;
        r   = o.op.payload.dropcopy.record;
        tok = r.token;
        n_dc++;
        known = token_known(r.token);
        cause = CAUSE_NONE;
        if (!known) cause = CAUSE_DC_UNKNOWN_TOKEN;
        else begin
          e = m_entry[int'(tok.handle)];
          a = e;
          fsum = e.f + r.quantity;
          fails = r.session != e.session || r.side != e.side || r.symbol != e.symbol;
          over = 0;
          case (r.rtype)
            DC_ACK: begin
              fails |= e.request != 1 || r.price != e.p || r.quantity != e.q;
              a.request = 0;
              a.request_expired = 0;
            end
            DC_EXCH_REJECT: begin
              fails |= e.request != 1;
              a.request = 0;
              a.request_expired = 0;
              a.state   = 2;
            end
            DC_FILL: begin
              fails |= e.state != 1 || r.quantity == 0 || (r.side == 0 ? r.price > held_price(
                  e
              ) : (r.price < e.p && (e.request != 2 || r.price < e.np))) || r.cum_quantity != fsum;
              top  = (e.request == 2 && e.nq > e.q) ? e.nq : e.q;
              over = fsum > top;
              a.f  = fsum;
              if (e.request != 2 && fsum >= e.q) a.state = 2;
            end
            DC_CANCELLED: begin
              fails |= e.state != 1 || (r.solicited && e.cancels == 0);
              if (r.solicited) a = cancel_lowered(e);
              a.state = 2;
            end
            DC_REPLACED: begin
              fails |= e.request != 2 || r.price != e.np || r.quantity != e.nq;
              over = e.f > e.nq;
              a.p = e.np;
              a.q = e.nq;
              a.request = 0;
              a.request_expired = 0;
              if (e.f >= e.nq) a.state = 2;
            end
            DC_CANCEL_REJECT: begin
              fails |= e.cancels == 0;
              a = cancel_lowered(e);
            end
            default: begin
              fails |= e.request != 2;
              a.request = 0;
              a.request_expired = 0;
              if (e.f >= e.q) a.state = 2;
            end
          endcase
          if (fails) cause = CAUSE_DC_FIELD_MISMATCH;
          else if (over) cause = CAUSE_DC_OVERFILL;
          if (trace)
            $display(
                "model %0d: dc h %0d type %0d before p%0d q%0d f%0d np%0d nq%0d rq%0d st%0d held %0d/%0d after held %0d/%0d",
                cycle,
                h,
                r.rtype,
                e.p,
                e.q,
                e.f,
                e.np,
                e.nq,
                e.request,
                e.state,
                held_price(
                    e
                ),
                held_qty(
                    e
                ),
                held_price(
                    a
                ),
                held_qty(
                    a
                )
            );
          if (cause == CAUSE_NONE) begin
            move_exposure(e, a, r.rtype == DC_FILL ? longint'(r.quantity) : 0);
            m_entry[int'(tok.handle)] = a;
            release_handle(int'(tok.handle));

            // Expect the unlink of the timer the record stops, from stage 8. An answer that
            // leaves a cancel outstanding, or ends an expired one, stops none.
            stops_request = e.request != 0 && a.request == 0 && !e.request_expired;
            stops_cancel = e.cancels != 0 && a.cancels == 0 && !e.cancel_expired;
            if (stops_request || stops_cancel) begin
              unlink_expect[longint'(o.select_cycle + 8) * LANES + o.lane] =
                  2 * int'(tok.handle) + int'(stops_cancel);
            end

            // Report the answered timer before the lane's unlink can withdraw it
            if (reports_mode && !report_pending && (stops_request || stops_cancel)) begin
              report_pending = 1;
              report_handle = h;
              report_is_cancel = stops_cancel;
              n_report_offered++;
            end
          end
        end
        causes[cause]++;
        if (cause != CAUSE_NONE) begin
          n_trip++;
          x.kind = 3;
          x.due = o.select_cycle + 6;
          x.trip.cause = cause;
          x.trip.scope = cause == CAUSE_DC_UNKNOWN_TOKEN ? 6'd52 : 6'(16 + e.account);
          x.trip.detail = {12'd0, r.rtype, 2'd0, tok.handle};
          expects.push_back(x);
        end
      end
      pl_lane_pkg::SRC_UNWIND: begin
        pl_unwind_t u;
        u = o.op.payload.unwind.unwind;
        e = m_entry[h];
        a = e;
        case (u.mtype)
          MSG_NEW: begin
            a.request = 0;
            a.request_expired = 0;
            a.state   = 2;
          end
          MSG_REPLACE: begin
            a.request = 0;
            a.request_expired = 0;
            if (e.f >= e.q) a.state = 2;
          end
          // The newest cancel is unwound, so the ones left have expired
          default: begin
            a = cancel_lowered(e);
            if (e.cancels >= 2) a.cancel_expired = 1;
          end
        endcase
        move_exposure(e, a, 0);
        m_entry[h] = a;
        release_handle(h);
      end
      pl_lane_pkg::SRC_DEADLINE: begin
        bit cancel, outstanding, reused;
        cancel = o.op.payload.unwind.unwind.mtype == MSG_CANCEL;

        // A report counts while its request or newest cancel is outstanding and not expired. One
        // decided within 8 cycles of a new order taking the handle is the order before's.
        e = (m_entry.exists(h) && current(h)) ? m_entry[h] : '{default: 0};
        reused = m_alloc_cycle.exists(h) && cycle <= m_alloc_cycle[h] + 8;
        outstanding = e.state != 0 && (cancel ? e.cancels != 0 && !e.cancel_expired :
                                                e.request != 0 && !e.request_expired);
        if (outstanding && !reused) begin
          a = e;
          if (cancel) a.cancel_expired = 1;
          else a.request_expired = 1;
          m_entry[h] = a;
          n_trip++;
          n_deadline_trips++;
          causes[CAUSE_DC_ACK_DEADLINE]++;
          x.kind = 3;
          x.due = o.select_cycle + 6;
          x.trip.cause = CAUSE_DC_ACK_DEADLINE;
          x.trip.scope = 6'(16 + e.account);
          x.trip.detail = '0;
          x.trip.detail[HANDLE_W-1:0] = HANDLE_W'(h);
          x.trip.detail[20] = cancel;
          expects.push_back(x);
          return;
        end
        n_report_discarded++;
        if (outstanding)
          $display("pl_lane_tb: cycle %0d: report of handle %0d (%s) meets a %s admitted after its answer",
                   cycle, h, cancel ? "cancel" : "request", cancel ? "cancel" : "request");

        // Read the entry back while it holds the order. A freed handle can be taken again by a new
        // order just ahead of the read, which the lane answers with the free entry.
        if (e.state != 0 || readback_freed) begin
          readback_handle.push_back(h);
          readback_due.push_back(cycle + 16);
          readback_hold[h] = 1;
        end
      end
      pl_lane_pkg::SRC_TABLE: begin
        pl_lane_pkg::pl_table_cmd_t c;
        c = o.op.payload.table_cmd.command;
        n_table++;
        if (c.table_id == TABLE_ORDER) readback_hold.delete(int'(c.index));
        x.kind = 2;
        x.table_rsp.requester = c.requester;
        x.table_rsp.error = (c.write && c.requester) ||
            int'(c.index) >= (c.table_id == TABLE_SLOT ? SLOT_DEPTH :
                              c.table_id == TABLE_SYMBOL ? SYMBOL_DEPTH :
                              c.table_id == TABLE_ORDER ? HANDLE_DEPTH : 0);
        c.error = x.table_rsp.error;
        if (!c.error && c.table_id == TABLE_SLOT) begin
          m_slot_t s;
          s = '{default: 0};
          if (m_slot.exists(int'(c.index))) s = m_slot[int'(c.index)];
          if (c.write) begin
            s.long_limit = c.long_limit;
            s.short_limit = c.short_limit;
            s.pos = c.position;
            s.account = c.account;
            s.symbol = c.symbol;
            m_slot[int'(c.index)] = s;
          end
          x.table_rsp.rdata[31:0] = s.long_limit;
          x.table_rsp.rdata[63:32] = s.short_limit;
          x.table_rsp.rdata[95:64] = s.pos;
          x.table_rsp.rdata[127:96] = s.buy;
          x.table_rsp.rdata[159:128] = s.sell;
          x.table_rsp.rdata[164:160] = s.account;
          x.table_rsp.rdata[187:176] = s.symbol;
        end else if (!c.error && c.table_id == TABLE_SYMBOL) begin
          x.table_rsp.rdata[31:0] = o.px;
          x.table_rsp.rdata[47:32] = o.band;
          x.table_rsp.rdata[48] = o.restricted;
          x.table_rsp.rdata[49] = o.pxv;
        end else if (!c.error && c.table_id == TABLE_ORDER) begin
          if (current(h) && m_entry.exists(h)) begin
            e = m_entry[h];
            if (e.state == 0) x.table_rsp.rdata[233:224] = e.gen;
            else begin
              x.table_rsp.rdata[31:0] = e.p;
              x.table_rsp.rdata[63:32] = e.q;
              x.table_rsp.rdata[95:64] = e.f;
              x.table_rsp.rdata[127:96] = e.np;
              x.table_rsp.rdata[159:128] = e.nq;
              x.table_rsp.rdata[172:160] = e.slot;
              x.table_rsp.rdata[187:176] = e.symbol;
              x.table_rsp.rdata[196:192] = e.account;
              x.table_rsp.rdata[203:200] = e.port;
              x.table_rsp.rdata[209:208] = e.session;
              x.table_rsp.rdata[212] = e.side;
              x.table_rsp.rdata[217:216] = e.state;
              x.table_rsp.rdata[219:218] = e.request;
              x.table_rsp.rdata[221] = e.request_expired;
              x.table_rsp.rdata[222] = e.cancel_expired;
              x.table_rsp.rdata[223] = e.cancel_gate;
              x.table_rsp.rdata[233:224] = e.gen;
              x.table_rsp.rdata[235:234] = 2'(e.cancels);
            end
          end
          if (c.write && c.repair) begin
            // A repair writes every field from its data, unless no operation leaves that entry
            logic [255:0] d;
            d = repair_data[int'(c.index)];
            x.table_rsp.error = repair_unreachable(d) || !current(h);
            if (!x.table_rsp.error) begin
              a = '{default: 0};
              if (m_entry.exists(h)) a = m_entry[h];
              a.p = d[31:0];
              a.q = d[63:32];
              a.f = d[95:64];
              a.np = d[127:96];
              a.nq = d[159:128];
              a.slot = int'(d[172:160]);
              a.symbol = int'(d[187:176]);
              a.account = int'(d[196:192]);
              a.port = int'(d[203:200]);
              a.session = int'(d[209:208]);
              a.side = int'(d[212]);
              a.state = int'(d[217:216]);
              a.request = int'(d[219:218]);
              a.request_expired = d[221];
              a.cancel_expired = d[222];
              a.cancel_gate = d[223];
              a.gen = int'(d[233:224]);
              a.cancels = int'(d[235:234]);
              m_entry[h] = a;
            end
          end else if (c.write) begin
            // A release frees a finished order whose every outstanding request has expired
            bit release_ok;
            release_ok = current(h) && m_entry.exists(h);
            if (release_ok) begin
              e = m_entry[h];
              release_ok = e.state == 2 && (e.request == 0 || e.request_expired) &&
                  (e.cancels == 0 || e.cancel_expired) && int'(c.generation) == e.gen;
            end
            x.table_rsp.error = !release_ok;
            if (release_ok) begin
              e.request = 0;
              e.request_expired = 0;
              e.cancels = 0;
              e.cancel_expired = 0;
              e.cancel_gate = 0;
              m_entry[h] = e;
              release_handle(h);
              n_releases++;
            end
          end
        end
        expects.push_back(x);
      end
      pl_lane_pkg::SRC_WALK: begin
        // A gate cancel goes to a live order of a walked scope with no cancel outstanding, or
        // only expired strategy cancels; the testbench grants every gate credit asked for
        bit want;
        e = (m_entry.exists(h) && current(h)) ? m_entry[h] : '{default: 0};
        want = e.state == 1 && (walked_model[SCOPE_PORT_BASE+e.port] ||
            walked_model[SCOPE_ACCOUNT_BASE+e.account] || walked_model[SCOPE_SESSION_BASE+e.session] ||
            walked_model[SCOPE_GLOBAL]) && !e.cancel_gate && (e.cancels == 0 || e.cancel_expired);
        n_walk_reads++;
        if (want) begin
          pl_token_t gate_token;
          a = e;
          a.cancels = e.cancels + 1;
          a.cancel_expired = 0;
          a.cancel_gate = 1;
          m_entry[h] = a;
          n_gate_cancels++;
          gate_token = '0;
          gate_token.epoch = EPOCH_W'(m_epoch);
          gate_token.generation = GEN_W'(e.gen);
          gate_token.handle = HANDLE_W'(h);
          x.kind = 0;
          x.egress = '0;
          x.egress.msg.port = 4'(e.port);
          x.egress.msg.mtype = MSG_GATE_CANCEL;
          x.egress.msg.session = 2'(e.session);
          x.egress.msg.account = 5'(e.account);
          x.egress.msg.token = gate_token;
          x.egress.handle = HANDLE_W'(h);
          x.egress.stamp = tod[31:0];
          x.egress.gate = 1;
          expects.push_back(x);
        end
      end
      default: ;
    endcase
  endfunction


  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  pl_msg_t queue_msgs[4][$];
  logic [63:0] dc_beats[$];
  logic dc_lasts[$];
  logic [63:0] px_beats[$];
  logic px_lasts[$];
  pl_unwind_t unwinds[$];
  pl_table_req_t table_reqs[$];
  logic [47:0] issued_tokens[$];

  // Exchange view of each order it has seen
  typedef struct {
    logic [47:0] token;
    int session, side, symbol;
    longint unsigned p, q, f, np, nq;
    bit acked, done, replace_open, cancel_open;
  } x_order_t;

  x_order_t exch[int];
  int unsigned px_seq;

  // Order entries to read back once a drop-copy record that ends a replace has landed
  int readback_handle[$];
  longint unsigned readback_due[$];

  // The two slots of a pair lie in different lanes and share account and symbol, so every
  // account and symbol trades in both lanes
  function automatic int slot_account(int slot);
    return (slot / 2) % N_ACCOUNTS;
  endfunction

  function automatic int slot_symbol(int slot);
    return (slot / 2) % N_SYMBOLS;
  endfunction

  function automatic void push_dc(pl_dc_rec_t r, bit short_record);
    logic [63:0] b0, b1, b2, b3;
    b0 = '0;
    b0[3:0] = r.rtype;
    b0[9:8] = r.session;
    b0[12] = r.side;
    b0[13] = r.solicited;
    b0[59:48] = r.symbol;
    b1 = {16'd0, r.token};
    b2 = {r.quantity, r.price};
    b3 = {32'd0, r.cum_quantity};
    dc_beats.push_back(b0);
    dc_lasts.push_back(0);
    dc_beats.push_back(b1);
    dc_lasts.push_back(0);
    dc_beats.push_back(b2);
    dc_lasts.push_back(short_record);
    if (!short_record) begin
      dc_beats.push_back(b3);
      dc_lasts.push_back(1);
    end
  endfunction

  function automatic void push_price(int symbol, longint unsigned price, int unsigned seq);
    logic [63:0] b0;
    b0 = '0;
    b0[3:0] = 4'd1;
    b0[27:16] = 12'(symbol);
    b0[63:32] = seq;
    px_beats.push_back(b0);
    px_lasts.push_back(0);
    px_beats.push_back({32'd0, 32'(price)});
    px_lasts.push_back(1);
  endfunction

  function automatic void push_table(bit requester, pl_table_e id, bit write, int index,
                                     logic [255:0] data);
    pl_table_req_t t;
    t.requester = requester;
    t.table_id = id;
    t.write = write;
    t.repair = 0;
    t.index = 14'(index);
    t.wdata = data;
    table_reqs.push_back(t);
  endfunction

  function automatic void push_repair(int index, logic [255:0] data);
    pl_table_req_t t;
    t.requester = 0;
    t.table_id = TABLE_ORDER;
    t.write = 1;
    t.repair = 1;
    t.index = 14'(index);
    t.wdata = data;
    repair_data[index] = data;
    table_reqs.push_back(t);
  endfunction

  // New strategy message on a random slot
  function automatic void make_message();
    pl_msg_t m;
    int slot, choice, q;
    m = '0;
    m.port = 4'($urandom_range(0, 15));
    m.session = 2'($urandom_range(0, 3));
    m.seq = 16'($urandom);
    choice = $urandom_range(0, 99);
    slot = $urandom_range(0, N_SLOTS - 1);
    m.slot = 13'(slot);
    m.account = 5'(slot_account(slot));
    m.symbol = 12'(slot_symbol(slot));
    if ($urandom_range(0, 99) < 3) m.account = 5'($urandom_range(0, N_ACCOUNTS - 1));
    m.side = $urandom_range(0, 1);
    m.price = 32'(1000 + $urandom_range(0, 300));
    m.quantity = 32'($urandom_range(1, 60));
    m.client_id = $urandom;
    if (choice < 55 || issued_tokens.size() == 0) begin
      m.mtype = MSG_NEW;
    end else begin
      pl_token_t t;
      q = $urandom_range(0, issued_tokens.size() - 1);
      t = issued_tokens[q];
      m.token = t;
      if ($urandom_range(0, 99) < 3) m.token[13:0] = 14'($urandom_range(0, 1023));
      if (m_entry.exists(int'(t.handle))) begin
        m_entry_t e;
        e = m_entry[int'(t.handle)];
        if ($urandom_range(0, 99) < 90) begin
          m.port = 4'(e.port);
          m.session = 2'(e.session);
          m.slot = 13'(e.slot);
          m.account = 5'(e.account);
          m.symbol = 12'(e.symbol);
          m.side = e.side;
        end
      end
      m.mtype = (choice < 80) ? MSG_CANCEL : MSG_REPLACE;
      if (m.mtype == MSG_CANCEL) begin
        m.slot = '0;
        m.account = '0;
        m.symbol = '0;
        m.side = 0;
        m.price = 0;
        m.quantity = 0;
        m.client_id = 0;
      end
    end
    queue_msgs[m.session].push_back(m);
  endfunction

  // Exchange behaviour for records
  function automatic void exchange_step();
    int keys[$];
    int h;
    pl_dc_rec_t r;
    x_order_t o;
    foreach (exch[k]) keys.push_back(k);
    if (keys.size() == 0) return;
    h = keys[$urandom_range(0, keys.size()-1)];

    // Hold the records of an order whose readback waits, because records close on one order hold
    // a table command back without limit
    if (readback_hold.exists(h)) return;
    o = exch[h];
    r = '0;
    r.token = o.token;
    r.session = 2'(o.session);
    r.side = o.side;
    r.symbol = 12'(o.symbol);
    r.price = 32'(o.p);
    r.quantity = 32'(o.q);
    if (!o.acked && !o.done && $urandom_range(0, 99) < 15) begin
      r.rtype = DC_FILL;
      r.quantity = 32'(o.q - o.f);
      o.f = o.q;
      r.cum_quantity = 32'(o.f);
      o.done = 1;
      o.acked = 0;
      if ($urandom_range(0, 1)) begin
        exch[h] = o;
        push_dc(r, 0);
        return;
      end
      r.rtype = DC_ACK;
      r.quantity = 32'(o.q);
      r.cum_quantity = 0;
      o.acked = 1;
    end else if (!o.acked) begin
      r.rtype = ($urandom_range(0, 99) < 8) ? DC_EXCH_REJECT : DC_ACK;
      o.acked = 1;
      if (r.rtype == DC_EXCH_REJECT) o.done = 1;
    end else if (o.cancel_open) begin
      r.rtype = o.done ? DC_CANCEL_REJECT : DC_CANCELLED;
      r.solicited = 1;
      o.cancel_open = 0;
      o.done = 1;
    end else if (o.replace_open) begin
      if (!o.done && $urandom_range(0, 99) < 70 && o.f <= o.nq) begin
        r.rtype = DC_REPLACED;
        r.price = 32'(o.np);
        r.quantity = 32'(o.nq);
        o.p = o.np;
        o.q = o.nq;
        if (o.f >= o.q) o.done = 1;
      end else begin
        r.rtype = DC_REPLACE_REJECT;
        if (o.f >= o.q) o.done = 1;
      end
      o.replace_open = 0;
      readback_handle.push_back(int'(o.token[HANDLE_W-1:0]));
      readback_due.push_back(cycle + 64);
    end else if (!o.done) begin
      longint unsigned rest, qty;
      rest = o.q - o.f;
      if ($urandom_range(0, 99) < 10) begin
        r.rtype = DC_CANCELLED;
        r.solicited = 0;
        o.done = 1;
      end else begin
        qty = (rest <= 1 || $urandom_range(0, 1)) ? rest : $urandom_range(1, int'(rest));
        r.rtype = DC_FILL;
        if ($urandom_range(0, 99) == 0) qty = rest + 1;
        r.quantity = 32'(qty);
        o.f += qty;
        r.cum_quantity = 32'(o.f);
        if (o.f >= o.q) o.done = 1;
      end
    end else begin
      exch.delete(h);
      return;
    end
    // Occasional corruption
    if ($urandom_range(0, 199) == 0) r.symbol = r.symbol + 1;
    if ($urandom_range(0, 199) == 0) r.token[13:0] = 14'($urandom_range(0, 1023));
    exch[h] = o;
    push_dc(r, $urandom_range(0, 299) == 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  // Inputs change at the falling edge, from the queues as every rising-edge process left them
  always @(negedge clk) begin
    for (int s = 0; s < 4; s++) begin
      arb_lane_valid[s] = queue_msgs[s].size() != 0;
      arb_lane_msg[s]   = (queue_msgs[s].size() != 0) ? queue_msgs[s][0] : '0;
    end
  end

  bit full_mode;
  bit cancels_mode;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_to_run)) cycles_to_run = 40000;
    void'($urandom(seed));
    $display("pl_lane_tb: seed %0d, %0d cycles", seed, cycles_to_run);
    cfg = '0;
    cfg.epoch = EPOCH_W'($urandom);
    for (int s = 0; s < 4; s++) cfg.session_mode[s] = MODE_LIVE;
    full_mode = $test$plusargs("full");
    reports_mode = $test$plusargs("reports");
    readback_freed = $test$plusargs("readback-freed");
    gap_flood = $test$plusargs("gap-flood");
    gap_flood_dropcopy = $test$plusargs("gap-flood-dropcopy");
    gap_mode = gap_flood || $test$plusargs("gap-cases");
    reuse_mode = $test$plusargs("reuse");
    cancels_mode = $test$plusargs("cancels");
    flips_mode = $test$plusargs("flips");
    if ($value$plusargs("scrub=%d", scrub_interval)) cfg.scrub_interval = scrub_interval;
    for (int p = 0; p < 16; p++) begin
      cfg.port_rate[p]  = (p < 3) ? 17'(65536 / 60) : 17'(65536 / 6);
      cfg.port_depth[p] = (p == 15) ? 16'd0 : 16'd4;
      cfg.port_quota[p] = full_mode ? 15'd1000 : (p == 5) ? 15'd3 : 15'd40;
    end
    for (int a = 0; a < 32; a++) begin
      cfg.account_buy_limit[a] = full_mode ? 64'd1 << 40 : 64'(600000 + 50000 * a);
      cfg.account_sell_limit[a] = full_mode ? 64'd1 << 40 : 64'(500000 + 50000 * a);
      cfg.account_max_notional[a] = 64'd70000;
      cfg.account_max_qty[a] = 32'd55;
      cfg.account_rate[a] = (a == 3 && !full_mode) ? 17'(65536 / 50) : 17'(65536 / 3);
      cfg.account_depth[a] = 16'd6;
    end
    kill_state = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    // Slot and symbol set-up through table commands
    for (int i = 0; i < N_SLOTS; i++) begin
      logic [255:0] d;
      d = '0;
      d[31:0] = full_mode ? 32'hFFFF_FFFF : 32'($urandom_range(150, 400));
      d[63:32] = full_mode ? 32'h9000_0000 : 32'($urandom_range(150, 400));
      d[95:64] = 32'($urandom_range(0, 40)) - 32'd20;
      d[164:160] = 5'(slot_account(i));
      d[187:176] = 12'(slot_symbol(i));
      push_table(0, TABLE_SLOT, 1, i, d);
    end
    for (int i = 0; i < N_SYMBOLS; i++) begin
      logic [255:0] d;
      d = '0;
      d[47:32] = 16'(6553 + 1000 * i);
      d[48] = (i == 7);
      push_table(0, TABLE_SYMBOL, 1, i, d);
    end
    px_seq = 100;
    for (int i = 0; i < N_SYMBOLS; i++) begin
      push_price(i, 1100 + 20 * i, px_seq);
      px_seq++;
    end
  end

  // Per-cycle stimulus
  always @(posedge clk) begin
    if (rst_n && init_done) begin
      // Admission queue pops
      for (int s = 0; s < 4; s++) begin
        if (lane_arb_pop[s]) void'(queue_msgs[s].pop_front());
      end
      // Random stimulus, unless a directed case drives its own
      if (!gap_mode && !reuse_mode && !cancels_mode) begin
        if ($urandom_range(0, 99) < 60 && cycle > 400) make_message();
        if ($urandom_range(0, 99) < (full_mode ? 3 : 20) && dc_beats.size() < 8) exchange_step();
        if ($urandom_range(0, 999) < 3 && dc_beats.size() < 8) begin
          pl_dc_rec_t r;
          r = '0;
          r.rtype = pl_dc_type_e'($urandom_range(1, 7));
          r.token = {$urandom, $urandom};
          push_dc(r, 0);
        end
        if ($urandom_range(0, 999) < 5 && px_beats.size() < 4) begin
          if ($urandom_range(0, 9) == 0) px_seq += 3;
          push_price($urandom_range(0, N_SYMBOLS - 1), 1000 + $urandom_range(0, 300), px_seq);
          px_seq++;
        end
        // Read back an entry after its replace has ended
        if (readback_due.size() != 0 && readback_due[0] <= cycle && table_reqs.size() < 2) begin
          void'(readback_due.pop_front());
          push_table(0, TABLE_ORDER, 0, readback_handle.pop_front(), '0);
        end
        if ($urandom_range(0, 999) < 4 && table_reqs.size() < 2) begin
          int which;
          which = $urandom_range(0, 3);
          if (which == 0)
            push_table($urandom_range(0, 1), TABLE_SLOT, 0, $urandom_range(0, N_SLOTS - 1), '0);
          else if (which == 1) push_table(0, TABLE_SYMBOL, 0, $urandom_range(0, N_SYMBOLS), '0);
          else if (which == 2)
            push_table($urandom_range(0, 1), TABLE_ORDER, 0, $urandom_range(0, 1100), '0);
          else if (!full_mode) begin
            logic [255:0] d;
            int i;
            i = $urandom_range(0, N_SLOTS - 1);
            d = '0;
            d[31:0] = 32'($urandom_range(150, 400));
            d[63:32] = 32'($urandom_range(150, 400));
            d[95:64] = 32'($urandom_range(0, 40)) - 32'd20;
            d[164:160] = 5'(slot_account(i));
            d[187:176] = 12'(slot_symbol(i));
            push_table(0, TABLE_SLOT, 1, i, d);
          end
        end
        // Kill state changes now and then
        if ($urandom_range(0, 1999) == 0) begin
          kill_state.port_tripped[$urandom_range(0, 15)] <= 1'b1;
        end
        if ($urandom_range(0, 1999) == 0) begin
          kill_state.account_cancel_only[$urandom_range(0, N_ACCOUNTS-1)] <= 1'b1;
        end
        if ($urandom_range(0, 2999) == 0) kill_state <= '0;
        if ($urandom_range(0, 4999) == 0) kill_state.global_tripped <= 1'b1;
        if ($urandom_range(0, 1999) == 0) begin
          kill_state.account_tripped[$urandom_range(0, N_ACCOUNTS-1)] <= 1'b1;
        end
        if ($urandom_range(0, 2999) == 0)
          kill_state.session_cancel_only[$urandom_range(0, 3)] <= 1'b1;
        if ($urandom_range(0, 2999) == 0)
          cfg.session_mode[$urandom_range(0, 3)] <= pl_session_mode_e'($urandom_range(0, 3));
        if ($urandom_range(0, 999) == 0) for (int k = 0; k < 4; k++) cfg.session_mode[k] <= MODE_LIVE;
      end
    end
  end

  // Stream drivers
  always @(posedge clk) begin
    if (dropcopy_tvalid && dropcopy_tready) begin
      void'(dc_beats.pop_front());
      void'(dc_lasts.pop_front());
    end
    if (refprice_tvalid && refprice_tready) begin
      void'(px_beats.pop_front());
      void'(px_lasts.pop_front());
    end
    if (egr_lane_unwind_valid && lane_egr_unwind_ready) void'(unwinds.pop_front());
    if (reg_lane_req_valid && lane_reg_req_ready) void'(table_reqs.pop_front());
  end

  always @(negedge clk) begin
    dropcopy_tvalid = dc_beats.size() != 0;
    dropcopy_tdata = dc_beats.size() != 0 ? dc_beats[0] : '0;
    dropcopy_tlast = dc_lasts.size() != 0 ? dc_lasts[0] : 0;
    refprice_tvalid = px_beats.size() != 0;
    refprice_tdata = px_beats.size() != 0 ? px_beats[0] : '0;
    refprice_tlast = px_lasts.size() != 0 ? px_lasts[0] : 0;
    if (reuse_offer_now()) begin
      reuse_armed = 0;
      reuse_offer_odd = dut.u_sequencer.phase_q;
      report_pending = 1;
      report_handle = reuse_handle;
      report_is_cancel = 0;
      n_report_offered++;
    end
    // Each lane's wheel reports only its own handles
    for (int l = 0; l < LANES; l++) begin
      wheel_report_valid[l] = report_pending && report_handle % 2 == l;
      wheel_report_handle[l] = HANDLE_W'(report_handle);
      wheel_report_cancel[l] = report_is_cancel;
    end
    egr_lane_unwind_valid = unwinds.size() != 0;
    egr_lane_unwind = unwinds.size() != 0 ? unwinds[0] : '0;
    reg_lane_req_valid = table_reqs.size() != 0;
    reg_lane_req = table_reqs.size() != 0 ? table_reqs[0] : '0;
  end

  // ---------------------------------------------------------------------------
  // Model timing and checks
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned due;
    int symbol;
    longint unsigned price;
    int unsigned seq;
  } px_write_t;

  px_write_t px_writes[$];
  logic [63:0] px_first;
  int px_beat;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    tod   <= tod + 1;
  end

  // Model and stimulus state starts known, whatever the simulator's initial values
  initial begin
    cycle = 0;
    tod = 64'h1234_5000;
    px_beat = 0;
    px_first = '0;
    selected_valid = 0;
    foreach (pending_alloc[l]) pending_alloc[l] = 0;
    foreach (op_count[l]) op_count[l] = 0;
    op_index = 0;
    table_full_either = 0;
    foreach (m_fresh[l]) m_fresh[l] = 0;
    m_epoch = 0;
    m_seq_known = 0;
    m_seq_expected = 0;
    n_admit = 0;
    n_reject = 0;
    n_trip = 0;
    n_table = 0;
    n_dc = 0;
    n_paired = 0;
    init_seen = 0;
    reset_edge = 0;
    report_pending = 0;
    report_handle = 0;
    report_is_cancel = 0;
    n_report_offered = 0;
    n_report_withdrawn = 0;
    n_report_taken = 0;
    n_report_discarded = 0;
    foreach (reasons[i]) reasons[i] = 0;
    foreach (causes[i]) causes[i] = 0;
    foreach (m_held[l, i]) m_held[l][i] = 0;
    foreach (m_level[i]) m_level[i] = 0;
    foreach (consumed[i]) consumed[i] = 0;
    foreach (m_open[a, s]) m_open[a][s] = 0;
    arb_lane_valid = '0;
    arb_lane_msg = '0;
    dropcopy_tvalid = 0;
    dropcopy_tdata = '0;
    dropcopy_tlast = 0;
    refprice_tvalid = 0;
    refprice_tdata = '0;
    refprice_tlast = 0;
    egr_lane_unwind_valid = 0;
    egr_lane_unwind = '0;
    reg_lane_req_valid = 0;
    reg_lane_req = '0;
    reg_lane_inject = '0;
    walk_valid = 0;
    walk_handle = '0;
    walked = '0;
    walked_model = '0;
    n_deadline_trips = 0;
    n_walk_reads = 0;
    n_gate_cancels = 0;
    n_releases = 0;
  end

  always @(posedge clk) begin
    m_op_t o;
    if (!rst_n) begin
      foreach (m_fresh[l]) m_fresh[l] = 0;
      m_seq_known = 0;
      foreach (m_level[i]) m_level[i] = 0;
      report_pending = 0;
    end else begin
      // Retire the report once the lane takes it or an unlink of its timer withdraws it
      if (report_pending && lane_wheel_report_take[report_handle%2]) begin
        report_pending = 0;
        n_report_taken++;
      end else if (report_pending && lane_wheel_unlink_valid[report_handle%2] &&
                   int'(lane_wheel_unlink_handle[report_handle%2]) == report_handle &&
                   lane_wheel_unlink_cancel[report_handle%2] == report_is_cancel) begin
        report_pending = 0;
        n_report_withdrawn++;
      end

      // Take the epoch from its register, and the walked scopes as the walk holds them
      m_epoch = int'(cfg.epoch);
      walked_model = walked;

      // Take the lane order from select, with the symbol state its read a cycle later
      // sees. The order itself follows the source priority and round robin; every
      // result is the model's.
      // The two operations of a cycle are independent, so lane 0's goes first
      for (int l = 0; l < LANES; l++) begin
        if (selected_valid[l]) begin
          int sym;
          o = selected[l];
          sym = (o.op.source == pl_lane_pkg::SRC_TABLE) ?
              int'(o.op.payload.table_cmd.command.index) : int'(o.op.payload.msg.symbol);
          if (o.op.source == pl_lane_pkg::SRC_TABLE &&
              o.op.payload.table_cmd.command.table_id == TABLE_SYMBOL &&
              o.op.payload.table_cmd.command.write && !o.op.payload.table_cmd.command.error) begin
            m_band[sym] = o.op.payload.table_cmd.command.band;
            m_restricted[sym] = o.op.payload.table_cmd.command.restricted;
          end
          o.px = m_px.exists(sym) ? m_px[sym] : 0;
          o.pxv = m_pxv.exists(sym) ? m_pxv[sym] : 0;
          o.band = m_band.exists(sym) ? m_band[sym] : 0;
          o.restricted = m_restricted.exists(sym) ? m_restricted[sym] : 0;
          lane_ops.push_back(o);
        end
      end
      selected_valid = dut.seq_lane_valid_s0;
      if (&selected_valid) n_paired++;
      for (int l = 0; l < LANES; l++) begin
        selected[l].select_cycle = cycle;
        selected[l].lane = l;
        selected[l].op = dut.seq_lane_op_s0[l];
      end

      // Decide operations at their decision cycle
      foreach (consumed[i]) consumed[i] = 0;
      while (lane_ops.size() != 0 && lane_ops[0].select_cycle + 6 == cycle) begin
        decide(lane_ops.pop_front());
      end

      // Outputs due this cycle
      check_outputs();
      for (int a = 0; a < N_ACCOUNTS; a++) begin
        open_history[cycle][2*a]   = m_open[a][0];
        open_history[cycle][2*a+1] = m_open[a][1];
      end

      // Price records: applied at the edge after the last beat
      if (refprice_tvalid && refprice_tready) begin
        if (!refprice_tlast) begin
          px_first = refprice_tdata;
          px_beat  = 1;
        end else begin
          if (px_beat == 1) begin
            px_write_t w;
            w.due = cycle + 1;
            w.symbol = int'(px_first[27:16]);
            w.price = refprice_tdata[31:0];
            w.seq = px_first[63:32];
            px_writes.push_back(w);
          end
          px_beat = 0;
        end
      end
      while (px_writes.size() != 0 && px_writes[0].due == cycle) begin
        px_write_t w;
        w = px_writes.pop_front();
        if (m_seq_known && w.seq != m_seq_expected) begin
          foreach (m_pxv[k]) m_pxv[k] = 0;
        end
        m_seq_known = 1;
        m_seq_expected = w.seq + 1;
        if (w.symbol < SYMBOL_DEPTH) begin
          m_px[w.symbol]  = w.price;
          m_pxv[w.symbol] = 1;
        end
      end

      // Rate buckets refill after the decision
      for (int b = 0; b < 48; b++) begin
        longint unsigned rate, cap, level;
        rate = b < 16 ? cfg.port_rate[b] : cfg.account_rate[b-16];
        cap = (b < 16 ? longint'(cfg.port_depth[b]) : longint'(cfg.account_depth[b-16])) << 16;
        level = m_level[b] + (consumed[b] ? 65536 : 0);
        level = min64(level + rate, cap);
        m_level[b] = level - (consumed[b] ? 65536 : 0);
      end
    end
  end

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $display("pl_lane_tb: FAIL cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check_outputs();
    bit [LANES-1:0] seen_egress, seen_rsp, seen_trip;
    bit seen_table;
    m_expect_t due_now[$];
    m_expect_t later  [$];
    seen_egress = '0;
    seen_rsp = '0;
    seen_table = 0;
    seen_trip = '0;
    // Trips are due two cycles before the other outputs of their operation
    foreach (expects[i]) begin
      if (expects[i].due <= cycle) due_now.push_back(expects[i]);
      else later.push_back(expects[i]);
    end
    expects = later;
    while (due_now.size() != 0) begin
      m_expect_t x;
      int l;
      x = due_now.pop_front();
      l = x.lane;
      if (x.due < cycle) begin
        fail($sformatf("expectation kind %0d due %0d never seen", x.kind, x.due));
        continue;
      end
      case (x.kind)
        0: begin
          seen_egress[l] = 1;
          if (!lane_egr_valid[l])
            fail($sformatf(
                 "egress missing in lane %0d, type %0d, lane says %s; acct %0d side %0d model open %0d dut open %0d/%0d p %0d q %0d",
                 l,
                 x.egress.msg.mtype,
                 lane_rsp_valid[l] ? lane_rsp[l].rsp.reason.name() : "nothing",
                 x.egress.msg.account,
                 x.egress.msg.side,
                 m_open[x.egress.msg.account][x.egress.msg.side],
                 lane_reg_open_buy[x.egress.msg.account],
                 lane_reg_open_sell[x.egress.msg.account],
                 x.egress.msg.price,
                 x.egress.msg.quantity
                 ));
          else if (x.new_order) begin
            pl_token_t t;
            int h;
            t = lane_egr_entry[l].msg.token;
            h = int'(t.handle);
            if (t.epoch != m_epoch[23:0]) fail("new token epoch");
            if (h % 2 != l) begin
              fail($sformatf("lane %0d allocated handle %0d of the other lane", l, h));
            end else if (h / 2 == m_fresh[l]) begin
              if (t.generation != 0) fail("fresh handle generation");
              m_fresh[l]++;
            end else if (freed_op.exists(h)) begin
              if (int'(t.generation) != m_gen[h]) fail("reused handle generation");
              freed_op.delete(h);
            end else fail($sformatf("allocated handle %0d not free", h));
            pending_alloc[l]--;
            begin
              m_entry_t a;
              a = pending_new[2*cycle+l];
              a.gen = int'(t.generation);
              m_entry[h] = a;
              pending_new.delete(2*cycle+l);
            end
            x.egress.msg.token = t;
            x.egress.handle = t.handle;
            if (lane_egr_entry[l] !== x.egress) fail("new order egress entry");
            issued_tokens.push_back(t);
            if (issued_tokens.size() > 64) void'(issued_tokens.pop_front());
            last_new_token = t;
            n_new_tokens++;
            // The exchange sees it, unless egress kills it
            m_alloc_cycle[h] = cycle - 2;
            if (!gap_mode && !reuse_mode && !cancels_mode && $urandom_range(0, 99) < 5) begin
              pl_unwind_t u;
              u.mtype = MSG_NEW;
              u.handle = t.handle;
              u.port = x.egress.msg.port;
              u.session = x.egress.msg.session;
              u.account = x.egress.msg.account;
              u.symbol = x.egress.msg.symbol;
              unwinds.push_back(u);
            end else begin
              x_order_t xo;
              xo = '{default: 0};
              xo.token = t;
              xo.session = x.egress.msg.session;
              xo.side = x.egress.msg.side;
              xo.symbol = x.egress.msg.symbol;
              xo.p = x.egress.msg.price;
              xo.q = x.egress.msg.quantity;
              exch[h] = xo;
            end
          end else begin
            if (lane_egr_entry[l] !== x.egress) fail("egress entry");
            if (!cancels_mode && exch.exists(
                    int'(x.egress.handle)
                ) && exch[int'(x.egress.handle)].token == x.egress.msg.token) begin
              if ($urandom_range(0, 99) < 5) begin
                pl_unwind_t u;
                u.mtype = x.egress.msg.mtype;
                u.handle = x.egress.handle;
                u.port = x.egress.msg.port;
                u.session = x.egress.msg.session;
                u.account = x.egress.msg.account;
                u.symbol = x.egress.msg.symbol;
                unwinds.push_back(u);
              end else if (x.egress.msg.mtype == MSG_CANCEL) begin
                exch[int'(x.egress.handle)].cancel_open = 1;
              end else begin
                exch[int'(x.egress.handle)].replace_open = 1;
                exch[int'(x.egress.handle)].np = x.egress.msg.price;
                exch[int'(x.egress.handle)].nq = x.egress.msg.quantity;
              end
            end
          end
        end
        1: begin
          seen_rsp[l] = 1;
          if (!lane_rsp_valid[l])
            fail($sformatf(
                 "response missing in lane %0d: expected %s type %0d port %0d",
                 l,
                 x.rsp.rsp.reason.name(),
                 x.rsp.rsp.mtype,
                 x.rsp.port
                 ));
          else if (lane_rsp[l] !== x.rsp) begin
            fail($sformatf(
                 "response in lane %0d: got reason %s type %0d, expected %s type %0d",
                 l,
                 lane_rsp[l].rsp.reason.name(),
                 lane_rsp[l].rsp.mtype,
                 x.rsp.rsp.reason.name(),
                 x.rsp.rsp.mtype
                 ));
          end
          if (!lane_arb_credit_valid[l] || lane_arb_credit_session[l] != x.credit_session)
            fail("credit");
        end
        2: begin
          seen_table = 1;
          if (!lane_reg_rsp_valid) fail("table response missing");
          else if (lane_reg_rsp !== x.table_rsp) begin
            fail($sformatf("table response: got %h exp %h", lane_reg_rsp, x.table_rsp));
          end
        end
        default: begin
          seen_trip[l] = 1;
          if (!lane_kill_trip_valid[l]) fail($sformatf("trip missing in lane %0d", l));
          else if (lane_kill_trip[l] !== x.trip)
            fail($sformatf("trip in lane %0d: got %h exp %h", l, lane_kill_trip[l], x.trip));
        end
      endcase
    end
    for (int l = 0; l < LANES; l++) begin
      if (lane_egr_valid[l] && !seen_egress[l]) fail($sformatf("unexpected egress in lane %0d", l));
      if (lane_rsp_valid[l] && !seen_rsp[l]) fail($sformatf("unexpected response in lane %0d", l));
      if (lane_kill_trip_valid[l] && !seen_trip[l]) fail($sformatf("unexpected trip in lane %0d", l));
    end
    if (lane_reg_rsp_valid && !seen_table) fail("unexpected table response");
  endfunction

  // Open notional comparison: a decision in cycle d shows from cycle d + 2

  always @(posedge clk) begin
    if (rst_n) begin
      if (open_history.exists(cycle - 2)) begin
        for (int a = 0; a < N_ACCOUNTS; a++) begin
          if (lane_reg_open_buy[a] != open_history[cycle-2][2*a] ||
              lane_reg_open_sell[a] != open_history[cycle-2][2*a+1]) begin
            fail($sformatf(
                 "open notional account %0d: dut %0d/%0d model %0d/%0d",
                 a,
                 lane_reg_open_buy[a],
                 lane_reg_open_sell[a],
                 open_history[cycle-2][2*a],
                 open_history[cycle-2][2*a+1]
                 ));
            if (errors < 20) foreach (last_ops[i]) $display("    %s", last_ops[i]);
          end
        end
        open_history.delete(cycle - 2);
      end
    end
  end

  // Unlinks: exactly those of timers that committed records answered. Registers hold their
  // start values until the first edge in reset, so checks begin at the second.

  always @(posedge clk) begin
    for (int l = 0; l < LANES && cycle != 0; l++) begin
      longint key;
      bit due;
      key = longint'(cycle) * LANES + l;
      due = unlink_expect.exists(key);
      if (lane_wheel_unlink_valid[l] !== due) begin
        fail($sformatf("lane %0d unlink valid %b, expected %b%s", l, lane_wheel_unlink_valid[l], due,
                       due ? $sformatf(" for handle %0d", unlink_expect[key] / 2) : ""));
      end else if (due && (int'(lane_wheel_unlink_handle[l]) != unlink_expect[key] / 2 ||
                           lane_wheel_unlink_cancel[l] != unlink_expect[key][0])) begin
        fail($sformatf("lane %0d unlink of handle %0d cancel %b, expected handle %0d cancel %b", l,
                       lane_wheel_unlink_handle[l], lane_wheel_unlink_cancel[l],
                       unlink_expect[key] / 2, unlink_expect[key][0]));
      end
      if (due) unlink_expect.delete(key);
    end
  end

  // Without injection every protected word reads clean, so no memory event and no injection
  // pulse may appear. With single flips planted in live entries and free-list words every
  // output stays as the model has it, and no word reads uncorrectable.
  bit flips_mode;
  int unsigned scrub_interval = 0;
  int n_scrub_reads[LANES] = '{default: 0};
  int n_scrub_passes[LANES] = '{default: 0};
  bit injection_used = 0;
  int n_armed = 0;
  int n_flipped = 0;
  int n_corrected[3] = '{default: 0};
  longint unsigned next_arm = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (lane_mem_event_valid[l] && !injection_used)
          fail($sformatf("lane %0d memory event %h in a run without injection", l,
                         lane_mem_event[l]));
        if (lane_mem_event_valid[l] && lane_mem_event[l].uncorrectable != '0)
          fail($sformatf("lane %0d uncorrectable event %h from single flips", l, lane_mem_event[l]));
        if (lane_mem_event_valid[l]) begin
          for (int t = 0; t < 3; t++) n_corrected[t] += int'(lane_mem_event[l].corrected[t]);
        end
        if (lane_reg_inject_done[l] && !reg_lane_inject.armed)
          fail($sformatf("lane %0d injection pulse while disarmed", l));
        if (lane_reg_inject_done[l] && reg_lane_inject.lane != 1'(l))
          fail($sformatf("lane %0d injection pulse for the other lane", l));
      end
      if (lane_reg_inject_done == '1) fail("injection pulses in both lanes");

      // Scrub reads, and the passes their last reads complete
      for (int l = 0; l < LANES; l++) begin
        if (dut.seq_lane_valid_s0[l] && dut.seq_lane_op_s0[l].source == pl_lane_pkg::SRC_SCRUB)
          n_scrub_reads[l]++;
        if (lane_mem_scrub_pass[l]) n_scrub_passes[l]++;
      end

      // Disarm at the end of the done cycle, then arm again after a pause
      if (|lane_reg_inject_done) begin
        reg_lane_inject.armed <= 1'b0;
        n_flipped++;
        next_arm = cycle + 20 + $urandom_range(0, 100);
      end else if (reg_lane_inject.armed && cycle >= next_arm + 600) begin
        // Give up on a word nothing writes again
        reg_lane_inject.armed <= 1'b0;
        next_arm = cycle + 2;
      end else if (flips_mode && init_done && !reg_lane_inject.armed && cycle >= next_arm &&
                   cycle > 500) begin
        int lane;
        int handles[$];
        pl_inject_t i;
        lane = $urandom_range(0, LANES - 1);
        foreach (exch[k]) if (k % 2 == lane && current(k)) handles.push_back(k);
        i = '0;
        i.armed = 1'b1;
        i.lane = 1'(lane);
        i.enable = 2'b01;
        if ($urandom_range(0, 99) < 30) begin
          i.table_id = MEM_SLOT;
          i.index = 13'($urandom_range(0, N_SLOTS / 2 - 1));
          i.position[0] = 8'($urandom_range(0, 255));
        end else if ($urandom_range(0, 99) < 40 || handles.size() == 0) begin
          i.table_id = MEM_FREE;
          i.position[0] = 8'($urandom_range(0, 28));
        end else begin
          i.table_id = MEM_ENTRY;
          i.index = 13'(handles[$urandom_range(0, handles.size() - 1)] / 2);
          i.position[0] = 8'($urandom_range(0, 226));
        end
        reg_lane_inject <= i;
        next_arm = cycle;
        injection_used = 1;
        n_armed++;
      end
    end
  end

  // Price feed pulses: a good record accepted in cycle c shows in cycle c + 2

  bit   px_good_history [int];
  bit   px_price_history[int];
  int   px_check_beat = 0;
  logic [3:0] px_check_type;

  always @(posedge clk) begin
    bit good_due, price_due;

    // Follow the records the feed accepts
    if (!rst_n) begin
      px_check_beat = 0;
    end else if (refprice_tvalid && refprice_tready) begin
      if (px_check_beat == 0) px_check_type = refprice_tdata[3:0];
      if (refprice_tlast) begin
        if (px_check_beat == 1 && (px_check_type == 4'd1 || px_check_type == 4'd2)) begin
          px_good_history[cycle] = 1;
          px_price_history[cycle] = px_check_type == 4'd1;
        end
        px_check_beat = 0;
      end else begin
        px_check_beat++;
      end
    end

    // Compare the watchdog and applied pulses, in reset too
    good_due = px_good_history.exists(cycle - 2);
    price_due = good_due && px_price_history[cycle-2];
    if (cycle != 0 && lane_wdog_refprice !== good_due)
      fail($sformatf("price feed watchdog pulse %b, expected %b", lane_wdog_refprice, good_due));
    if (cycle != 0 && st_px_applied !== price_due)
      fail($sformatf("price applied pulse %b, expected %b", st_px_applied, price_due));
    if (good_due) begin
      px_good_history.delete(cycle - 2);
      px_price_history.delete(cycle - 2);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) reset_edge <= cycle + 1;
    if (init_done && !init_seen) begin
      init_seen <= 1;
      $display(
          "pl_lane_tb: init_done high in the cycle after edge %0d of the internal reset (SLOT_DEPTH %0d)",
          cycle - reset_edge, SLOT_DEPTH);
    end
  end

  initial trace = $test$plusargs("trace");
  for (genvar l = 0; l < LANES; l++) begin : g_trace
    always @(posedge clk) begin
      if (trace && dut.g_lane[l].u_core.match_exp_valid_s3) begin
        $display(
            "dut   %0d: lane %0d s3 h %0d src %0d before %0d/%0d after %0d/%0d fill %0d acct %0d side %0d",
            cycle, l, dut.g_lane[l].u_core.op_q[3].handle, dut.g_lane[l].u_core.op_q[3].source,
            dut.g_lane[l].u_core.match_exp_price_before_s3,
            dut.g_lane[l].u_core.match_exp_qty_before_s3,
            dut.g_lane[l].u_core.match_exp_price_after_s3,
            dut.g_lane[l].u_core.match_exp_qty_after_s3, dut.g_lane[l].u_core.match_exp_fill_s3,
            dut.g_lane[l].u_core.match_exp_account_s3, dut.g_lane[l].u_core.match_exp_side_s3);
      end
    end
  end

  // Measure how long table commands wait for a lane slot
  int unsigned table_wait_now = 0;
  int unsigned table_wait_order_max = 0;
  int unsigned table_wait_other_max = 0;
  int unsigned n_order_gap_held = 0;
  bit          order_gap_seen = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_sequencer.table_seq_valid && dut.init_done_q) begin
      if (dut.u_sequencer.table_is_order &&
          |dut.u_sequencer.new_order_q[dut.u_sequencer.table_lane] && !order_gap_seen) begin
        order_gap_seen = 1;
        n_order_gap_held++;
      end
      if (dut.u_sequencer.seq_table_take) begin
        if (dut.u_sequencer.table_is_order) begin
          if (table_wait_now > table_wait_order_max) table_wait_order_max = table_wait_now;
        end else if (table_wait_now > table_wait_other_max) begin
          table_wait_other_max = table_wait_now;
        end
        table_wait_now = 0;
        order_gap_seen = 0;
      end else begin
        table_wait_now++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Directed order commands around new orders
  // ---------------------------------------------------------------------------

  typedef struct {
    int  handle;
    int  port;
    bit  write;
    bit  check_entry;
    bit  expect_live;
    bit  expect_error;
  } gap_check_t;

  gap_check_t      gap_checks[$];
  longint unsigned gap_accepts[$];
  longint unsigned last_new_select[LANES] = '{default: 0};
  longint unsigned last_close_record = 0;
  bit              new_seen[LANES] = '{default: 0};
  bit              gap_started = 0;
  bit              table_valid_before = 0;
  bit              distance_seen[8];
  int unsigned     n_gap_reads = 0;
  int unsigned     n_gap_writes = 0;
  int unsigned     command_latency_max = 0;
  int unsigned     hold_now = 0;
  int unsigned     hold_max = 0;
  int unsigned     hold_after_record_max = 0;
  int unsigned     n_polls = 0;

  // A new order that passes every check on its slot
  function automatic pl_msg_t gap_new_order(int port, int session, int slot);
    pl_msg_t m;
    m = '0;
    m.mtype = MSG_NEW;
    m.port = 4'(port);
    m.session = 2'(session);
    m.seq = 16'($urandom);
    m.slot = 13'(slot);
    m.account = 5'(slot_account(slot));
    m.symbol = 12'(slot_symbol(slot));
    m.side = 0;
    m.price = 32'(1100 + 20 * slot_symbol(slot));
    m.quantity = 32'd5;
    m.client_id = $urandom;
    return m;
  endfunction

  function automatic int gap_slot(int n);
    int slot;
    slot = n % N_SLOTS;
    if (slot_symbol(slot) == 7) slot -= 4;
    return slot;
  endfunction

  // Place a new order and an order command k cycles apart, the command first for negative k
  task automatic gap_case(int k, bit write, int handle, int port);
    logic [255:0] d;
    gap_check_t c;
    d = '0;
    if (k < 0) begin
      push_table(0, TABLE_ORDER, write, handle, d);
      repeat (-k) @(posedge clk);
      queue_msgs[0].push_back(gap_new_order(port, 0, gap_slot(handle)));
    end else begin
      queue_msgs[0].push_back(gap_new_order(port, 0, gap_slot(handle)));
      repeat (k) @(posedge clk);
      push_table(0, TABLE_ORDER, write, handle, d);
    end
    c.handle = handle;
    c.port = port;
    c.write = write;
    c.check_entry = 1;
    c.expect_live = k >= 0;
    c.expect_error = 0;
    gap_checks.push_back(c);
    if (write) begin
      // Read the entry back after the refused release
      repeat (30) @(posedge clk);
      push_table(0, TABLE_ORDER, 0, handle, d);
      c.write = 0;
      c.expect_live = 1;
      gap_checks.push_back(c);
    end
    repeat (60) @(posedge clk);
  endtask

  // Keep every admission queue stocked with new orders and poll allocated entries
  task automatic gap_flood_run(int unsigned length);
    int unsigned n;
    n = 0;
    for (int unsigned t = 0; t < length; t++) begin
      @(posedge clk);
      for (int s = 0; s < 4; s++) begin
        while (queue_msgs[s].size() < 4) begin
          int port;
          port = $urandom_range(3, 14);
          if (port == 5) port = 6;
          queue_msgs[s].push_back(gap_new_order(port, s, gap_slot(n)));
          n++;
        end
      end
      if (t % 50 == 49 && m_fresh[0] != 0 && m_fresh[1] != 0 && table_reqs.size() == 0) begin
        int h;
        int lane;
        gap_check_t c;
        lane = $urandom_range(0, LANES - 1);
        h = 2 * $urandom_range(0, m_fresh[lane] - 1) + lane;
        c = '{handle: h, port: 0, write: 0, check_entry: 0, expect_live: 0, expect_error: 0};
        n_polls++;
        // Every fourth poll comes from both control ports back to back
        push_table(0, TABLE_ORDER, 0, h, '0);
        gap_checks.push_back(c);
        if (t % 200 == 199) begin
          push_table(1, TABLE_ORDER, 0, (h + 2) % (2 * m_fresh[lane]), '0);
          c.handle = (h + 2) % (2 * m_fresh[lane]);
          gap_checks.push_back(c);
        end
        // Records on the polled order every 4 cycles, in the drop-copy variant
        if (gap_flood_dropcopy && t % 200 == 99 && dc_beats.size() == 0) begin
          for (int r = 0; r < 25; r++) begin
            pl_dc_rec_t rec;
            pl_token_t tok;
            rec = '0;
            rec.rtype = DC_FILL;
            tok = '0;
            tok.handle = HANDLE_W'(h);
            tok.epoch = ~cfg.epoch;
            rec.token = tok;
            push_dc(rec, 0);
          end
        end
      end
    end
  endtask

  initial begin
    if (gap_mode) begin
      wait (init_done);
      wait (cycle >= 400 && table_reqs.size() == 0);
      repeat (100) @(posedge clk);
      gap_started = 1;
      if (gap_flood) begin
        $display("pl_lane_tb: flood of new orders with order table polls every 50 cycles%0s",
                 gap_flood_dropcopy ? ", 25 records on every fourth polled order" : "");
        gap_flood_run(cycles_to_run - 2000);
      end else begin
        int handle;
        handle = 0;
        for (int write = 0; write < 2; write++) begin
          for (int k = -2; k <= 6; k++) begin
            $display("pl_lane_tb: order %0s %0d cycles %0s the new order that takes handle %0d",
                     write ? "release" : "read", k < 0 ? -k : k, k < 0 ? "before" : "after",
                     handle);
            gap_case(k, write, handle, 3 + handle % 2);
            handle++;
          end
        end

        // A refused order command and a slot read neither wait behind a new order nor hold one
        for (int k = -1; k <= 1; k++) begin
          gap_check_t c;
          $display("pl_lane_tb: order read beyond the table and slot read %0d cycles from a new order", k);
          c = '{handle: HANDLE_DEPTH + 5, port: 0, write: 0, check_entry: 0, expect_live: 0,
                expect_error: 1};
          if (k < 0) push_table(0, TABLE_ORDER, 0, HANDLE_DEPTH + 5, '0);
          queue_msgs[1].push_back(gap_new_order(6, 1, gap_slot(handle)));
          handle++;
          if (k > 0) @(posedge clk);
          if (k >= 0) push_table(0, TABLE_ORDER, 0, HANDLE_DEPTH + 5, '0);
          gap_checks.push_back(c);
          push_table(0, TABLE_SLOT, 0, 3, '0);
          c.handle = 3;
          c.expect_error = 0;
          gap_checks.push_back(c);
          repeat (60) @(posedge clk);
        end
      end
    end
  end

  // Distances between a new order's select and an order command's arrival, and the hold
  always @(posedge clk) begin
    if (gap_mode && rst_n) begin
      int command_lane;
      command_lane = int'(dut.u_sequencer.table_seq_command.index[0]);
      for (int l = 0; l < LANES; l++) begin
        if (dut.seq_lane_valid_s0[l] && dut.seq_lane_op_s0[l].source == pl_lane_pkg::SRC_DROPCOPY &&
            dut.seq_lane_op_s0[l].handle == dut.u_sequencer.table_seq_command.index)
          last_close_record = cycle;
      end

      // New orders and order commands meet only on the handles of one lane
      if (dut.u_sequencer.table_seq_valid && !table_valid_before &&
          dut.u_sequencer.table_is_order && new_seen[command_lane] &&
          cycle - last_new_select[command_lane] < 8) begin
        distance_seen[cycle-last_new_select[command_lane]] = 1;
      end
      if (dut.u_sequencer.seq_table_take && dut.u_sequencer.table_is_order &&
          new_seen[command_lane] && cycle - last_new_select[command_lane] < 5) begin
        fail($sformatf("order command selected %0d cycles after a new order in its lane",
                       cycle - last_new_select[command_lane]));
      end
      for (int l = 0; l < LANES; l++) begin
        if (dut.seq_lane_valid_s0[l] && dut.seq_lane_op_s0[l].source == pl_lane_pkg::SRC_MESSAGE &&
            dut.seq_lane_op_s0[l].payload.msg.mtype == MSG_NEW) begin
          last_new_select[l] = cycle;
          new_seen[l] = 1;
        end
      end
      table_valid_before = dut.u_sequencer.table_seq_valid && !dut.u_sequencer.seq_table_take;

      // Count cycles in which a new order at a queue head is held back
      begin
        bit held;
        held = 0;
        for (int s = 0; s < 4; s++) begin
          if (arb_lane_valid[s] && arb_lane_msg[s].mtype == MSG_NEW &&
              arb_lane_msg[s].slot[0] == dut.u_sequencer.table_lane &&
              dut.u_sequencer.hold_new_order)
            held = 1;
        end
        if (held) begin
          hold_now++;
          if (hold_now > hold_max) hold_max = hold_now;
        end else if (hold_now != 0) begin
          if (last_close_record + hold_now >= cycle &&
              cycle - last_close_record > hold_after_record_max)
            hold_after_record_max = int'(cycle - last_close_record);
          hold_now = 0;
        end
      end

      // Command latency from acceptance to response
      if (gap_started && reg_lane_req_valid && lane_reg_req_ready) gap_accepts.push_back(cycle);
      if (gap_started && lane_reg_rsp_valid && gap_accepts.size() != 0) begin
        int unsigned latency;
        latency = int'(cycle - gap_accepts.pop_front());
        if (latency > command_latency_max) command_latency_max = latency;
      end

      // Directed responses
      if (lane_reg_rsp_valid && gap_checks.size() != 0) begin
        gap_check_t c;
        c = gap_checks.pop_front();
        if (c.write) begin
          n_gap_writes++;
          if (!lane_reg_rsp.error) fail($sformatf("release of handle %0d not refused", c.handle));
        end else begin
          n_gap_reads++;
          if (lane_reg_rsp.error != c.expect_error)
            fail($sformatf("read of index %0d: error bit %0d", c.handle, lane_reg_rsp.error));
          // A command ahead of the new order reads the free entry, one behind it the allocation
          if (c.check_entry && c.expect_live && (lane_reg_rsp.rdata[217:216] != 2'd1 ||
                                                 int'(lane_reg_rsp.rdata[203:200]) != c.port ||
                                                 lane_reg_rsp.rdata[219:218] != 2'd1))
            fail($sformatf("read of handle %0d: state %0d request %0d port %0d, expected live new order of port %0d",
                           c.handle, lane_reg_rsp.rdata[217:216], lane_reg_rsp.rdata[219:218],
                           lane_reg_rsp.rdata[203:200], c.port));
          if (c.check_entry && !c.expect_live && lane_reg_rsp.rdata[217:216] != 2'd0)
            fail($sformatf("read of handle %0d ahead of its new order: state %0d, expected free",
                           c.handle, lane_reg_rsp.rdata[217:216]));
        end
      end
    end
  end

  function automatic void gap_report();
    $display("pl_lane_tb: %0d order reads and %0d releases checked, %0d polls, longest command latency %0d cycles",
             n_gap_reads, n_gap_writes, n_polls, command_latency_max);
    $display("pl_lane_tb: new orders held at most %0d cycles, ending at most %0d cycles after a close record",
             hold_max, hold_after_record_max);
    if (gap_checks.size() != 0) fail($sformatf("%0d directed commands never answered", gap_checks.size()));
    if (!gap_flood) begin
      for (int d = 1; d <= 5; d++) begin
        $display("pl_lane_tb: order command arriving %0d cycles after a new order: %0s", d,
                 distance_seen[d] ? "seen" : "not seen");
        if (!distance_seen[d]) fail($sformatf("no order command arrived %0d cycles after a new order", d));
      end
      if (n_gap_reads != 24 || n_gap_writes != 9) fail("directed responses missing");
      if (hold_max > 1) fail($sformatf("new orders held %0d cycles in the directed cases", hold_max));
      if (table_wait_other_max != 0)
        fail("a slot read or refused order command waited");
    end else begin
      if (n_polls < 10) fail("too few polls");
      if (!gap_flood_dropcopy && command_latency_max > 40)
        fail($sformatf("command latency %0d above 40 cycles", command_latency_max));
      // Records on the polled order keep the command waiting but must not hold new orders
      if (hold_max > 16)
        fail($sformatf("new orders held %0d cycles behind an order command", hold_max));
      if (hold_after_record_max > 16)
        fail($sformatf("new orders held %0d cycles after the last close record", hold_after_record_max));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reports of answered timers whose handle a new order takes again at once
  // ---------------------------------------------------------------------------

  longint unsigned reuse_free_cycle;
  longint unsigned reuse_select_cycle;
  longint unsigned reuse_alloc_cycle;
  longint unsigned reuse_decide_cycle;
  int unsigned     n_reuse_cases = 0;
  int unsigned     n_reuse_taken_again = 0;
  int unsigned     n_reuse_latest = 0;
  int unsigned     n_reuse_orders = 0;
  int unsigned     n_reuse_withdrawn = 0;

  // Whether either lane holds an operation of the given source on a handle in a stage
  function automatic bit dut_stage_has(int stage, pl_lane_pkg::pl_source_e source, int handle);
    return (dut.g_lane[0].u_core.valid_q[stage] &&
            dut.g_lane[0].u_core.op_q[stage].source == source &&
            int'(dut.g_lane[0].u_core.op_q[stage].handle) == handle) ||
        (dut.g_lane[1].u_core.valid_q[stage] &&
         dut.g_lane[1].u_core.op_q[stage].source == source &&
         int'(dut.g_lane[1].u_core.op_q[stage].handle) == handle);
  endfunction

  // Offer the report from the cycle with the record in stage 5, 6 or 7, or from the unlink's arrival
  function automatic bit reuse_offer_now();
    int stage;
    int lane;
    if (!reuse_armed) return 0;
    lane = reuse_handle % 2;
    if (reuse_offset == 2)
      return lane_wheel_unlink_valid[lane] && int'(lane_wheel_unlink_handle[lane]) == reuse_handle &&
          !lane_wheel_unlink_cancel[lane];
    stage = 6 + reuse_offset;
    return dut_stage_has(stage, pl_lane_pkg::SRC_DROPCOPY, reuse_handle);
  endfunction

  // Note when the target handle is freed, taken again and reported
  always @(posedge clk) begin
    if (reuse_mode && rst_n && reuse_handle >= 0) begin
      if ((dut.g_lane[0].u_core.decide_release_s6 &&
           int'(dut.g_lane[0].u_core.op_q[6].handle) == reuse_handle) ||
          (dut.g_lane[1].u_core.decide_release_s6 &&
           int'(dut.g_lane[1].u_core.op_q[6].handle) == reuse_handle))
        reuse_free_cycle = cycle;
      if (((dut.g_lane[0].u_core.decide_allocate_s6 &&
            int'(dut.g_lane[0].u_core.ord_lane_free_handle_s6.handle) == reuse_handle) ||
           (dut.g_lane[1].u_core.decide_allocate_s6 &&
            int'(dut.g_lane[1].u_core.ord_lane_free_handle_s6.handle) == reuse_handle)) &&
          reuse_free_cycle != 0 && reuse_alloc_cycle == 0)
        reuse_alloc_cycle = cycle;
      if (lane_wheel_report_take[reuse_handle%2] && report_handle == reuse_handle)
        reuse_select_cycle = cycle;
      if (dut_stage_has(6, pl_lane_pkg::SRC_DEADLINE, reuse_handle)) reuse_decide_cycle = cycle;
    end
  end

  // Queue a new order on the next port and slot, skipping the ports with a small quota or rate
  function automatic void reuse_order();
    int port;
    int slot;
    port = 3 + int'(n_reuse_orders % 11);
    if (port >= 5) port++;

    // Keep to the lane of the handle under test, so the next new order there takes it
    slot = gap_slot(int'(n_reuse_orders));
    if (reuse_handle >= 0 && slot % 2 != reuse_handle % 2) slot = gap_slot(slot + 1);
    queue_msgs[0].push_back(gap_new_order(port, 0, slot));
    n_reuse_orders++;
  endfunction

  // Keep admission queue 0 stocked with new orders
  task automatic reuse_stock(int unsigned length);
    for (int unsigned t = 0; t < length; t++) begin
      while (queue_msgs[0].size() < 2) reuse_order();
      @(posedge clk);
    end
  endtask

  // Answer an order with an exchange reject, which frees its handle, offer the report of its
  // request at the given cycle from the record's decision, and have new orders take the handle
  task automatic reuse_case(int offset, bit shift);
    pl_dc_rec_t r;
    pl_token_t  t;
    int         tokens;
    longint signed select_at, alloc_at, decide_at;

    // Place the order and wait for its token
    tokens = n_new_tokens;
    reuse_order();
    while (n_new_tokens == tokens) @(posedge clk);
    t = last_new_token;

    // Start with an empty free list, so the freed handle is the next one given out
    while (t.handle[0] == 1'b0 ? (dut.g_lane[0].u_core.u_order_table.stored_q != 0 ||
                                  dut.g_lane[0].u_core.u_order_table.prefetch_count_q != 0 ||
                                  dut.g_lane[0].u_core.u_order_table.inflight_q ||
                                  dut.g_lane[0].u_core.u_order_table.push_q) :
                                 (dut.g_lane[1].u_core.u_order_table.stored_q != 0 ||
                                  dut.g_lane[1].u_core.u_order_table.prefetch_count_q != 0 ||
                                  dut.g_lane[1].u_core.u_order_table.inflight_q ||
                                  dut.g_lane[1].u_core.u_order_table.push_q))
      @(posedge clk);

    reuse_handle = int'(t.handle);
    reuse_offset = offset;
    reuse_free_cycle = 0;
    reuse_select_cycle = 0;
    reuse_alloc_cycle = 0;
    reuse_decide_cycle = 0;
    reuse_armed = 1;

    // Exchange reject of the new order
    r = '0;
    r.rtype = DC_EXCH_REJECT;
    r.token = t;
    r.session = 2'(exch[reuse_handle].session);
    r.side = 1'(exch[reuse_handle].side);
    r.symbol = 12'(exch[reuse_handle].symbol);
    r.price = 32'(exch[reuse_handle].p);
    r.quantity = 32'(exch[reuse_handle].q);
    exch.delete(reuse_handle);

    // Align the record to the sequencer's report phase, so each offset meets both phases
    @(negedge clk);
    while (dut.u_sequencer.phase_q != shift) @(negedge clk);
    push_dc(r, 0);

    // New orders from the cycle after the record's select
    while (!dut_stage_has(1, pl_lane_pkg::SRC_DROPCOPY, reuse_handle)) @(posedge clk);
    reuse_stock(10);
    repeat (20) @(posedge clk);

    // Read the entry back: the new order's request must be pending and not expired
    push_table(0, TABLE_ORDER, 0, reuse_handle, '0);
    repeat (30) @(posedge clk);

    n_reuse_cases++;
    select_at = longint'(reuse_select_cycle) - longint'(reuse_free_cycle);
    alloc_at = longint'(reuse_alloc_cycle) - longint'(reuse_free_cycle);
    decide_at = longint'(reuse_decide_cycle) - longint'(reuse_free_cycle);
    $display("pl_lane_tb: handle %0d freed in cycle %0d, then report offered %0d, selected %0d, handle taken again %0d and report decided %0d cycles from it",
             reuse_handle, reuse_free_cycle, offset, select_at, alloc_at, decide_at);
    // Reports are selected in even cycles only, so one offered in an odd cycle goes a cycle
    // later, and one offered with the unlink in an odd cycle is withdrawn by it
    if (offset == 2 && reuse_offer_odd) begin
      if (reuse_free_cycle == 0 || reuse_select_cycle != 0 || reuse_decide_cycle != 0)
        fail($sformatf("reuse case of handle %0d: report offered with its unlink in an odd cycle was selected",
                       reuse_handle));
      else n_reuse_withdrawn++;
    end else if (reuse_free_cycle == 0 || reuse_select_cycle == 0 || reuse_decide_cycle == 0)
      fail($sformatf("reuse case of handle %0d: record or report missing", reuse_handle));
    else if (select_at != offset + int'(reuse_offer_odd))
      fail($sformatf("reuse case of handle %0d: report selected at %0d, aimed at %0d",
                     reuse_handle, select_at, offset + int'(reuse_offer_odd)));
    else if (reuse_alloc_cycle == 0 || alloc_at >= decide_at)
      fail($sformatf("reuse case of handle %0d: handle not taken again before the report",
                     reuse_handle));
    else n_reuse_taken_again++;
    if (offset == 2 && select_at == 2 && alloc_at == 4) n_reuse_latest++;
    reuse_handle = -1;
  endtask

  initial begin
    if (reuse_mode) begin
      wait (init_done);
      wait (cycle >= 400 && table_reqs.size() == 0);
      repeat (100) @(posedge clk);
      $display("pl_lane_tb: 12 answered reports offered around the decision of the record that frees their handle");
      for (int n = 0; n < 12; n++) reuse_case(n % 4 - 1, n / 4 == 1);
    end
  end

  function automatic void reuse_report();
    $display("pl_lane_tb: %0d reuse cases, %0d with the handle taken again before the report, %0d withdrawn by the unlink, %0d at the latest select and earliest reuse",
             n_reuse_cases, n_reuse_taken_again, n_reuse_withdrawn, n_reuse_latest);
    if (n_reuse_cases != 12 || n_reuse_taken_again + n_reuse_withdrawn != n_reuse_cases)
      fail("a reuse case missed its aim");
    if (n_reuse_latest == 0) fail("no report selected in the unlink's cycle met the earliest reuse");
  endfunction

  // ---------------------------------------------------------------------------
  // Further cancels over expired ones, their answers, unwinds, walks, releases and repairs
  // ---------------------------------------------------------------------------

  localparam int CX_PORT = 8;

  bit         cx_done = 0;
  int         cx_trips_expected = 0;
  pl_trip_t   cx_trips[$];
  int         cx_gates[$];
  logic [255:0] cx_rdata;
  bit         cx_error;

  // Trips and gate cancels as the lane sends them
  always @(posedge clk) begin
    if (cancels_mode && rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (lane_kill_trip_valid[l]) cx_trips.push_back(lane_kill_trip[l]);
        if (lane_egr_valid[l] && lane_egr_entry[l].gate) cx_gates.push_back(int'(lane_egr_entry[l].handle));
      end
    end
  end

  // Place a new order of a slot and have the exchange ack it
  task automatic cx_order(int slot, output pl_token_t t);
    int tokens;
    pl_dc_rec_t r;
    tokens = n_new_tokens;
    queue_msgs[0].push_back(gap_new_order(CX_PORT, 0, slot));
    while (n_new_tokens == tokens) @(posedge clk);
    t = last_new_token;
    repeat (4) @(posedge clk);
    r = '0;
    r.rtype = DC_ACK;
    r.token = t;
    r.session = 2'(exch[int'(t.handle)].session);
    r.side = 1'(exch[int'(t.handle)].side);
    r.symbol = 12'(exch[int'(t.handle)].symbol);
    r.price = 32'(exch[int'(t.handle)].p);
    r.quantity = 32'(exch[int'(t.handle)].q);
    push_dc(r, 0);
    repeat (20) @(posedge clk);
  endtask

  // Send a strategy cancel and check that it egresses or is refused with the reason given
  task automatic cx_cancel(pl_token_t t, pl_reason_e want, string what);
    pl_msg_t m;
    bit seen;
    m = '0;
    m.mtype = MSG_CANCEL;
    m.port = 4'(CX_PORT);
    m.session = 2'(m_entry[int'(t.handle)].session);
    m.seq = 16'($urandom);
    m.token = t;
    queue_msgs[m.session].push_back(m);
    seen = 0;
    for (int c = 0; c < 40 && !seen; c++) begin
      @(posedge clk);
      for (int l = 0; l < LANES; l++) begin
        if (lane_egr_valid[l] && !lane_egr_entry[l].gate && lane_egr_entry[l].msg.mtype == MSG_CANCEL &&
            lane_egr_entry[l].msg.token == t) begin
          seen = 1;
          if (want != RSN_NONE) fail($sformatf("%s: cancel sent, expected %s", what, want.name()));
        end
        if (lane_rsp_valid[l] && lane_rsp[l].rsp.token == t) begin
          seen = 1;
          if (lane_rsp[l].rsp.reason != want)
            fail($sformatf("%s: cancel refused %s, expected %s", what, lane_rsp[l].rsp.reason.name(),
                           want == RSN_NONE ? "sent" : want.name()));
        end
      end
    end
    if (!seen) fail($sformatf("%s: cancel neither sent nor refused", what));
    repeat (12) @(posedge clk);
  endtask

  // Report the missed deadline of the order's newest cancel, as the wheel would
  task automatic cx_report(pl_token_t t, bit trips);
    @(negedge clk);
    report_pending = 1;
    report_handle = int'(t.handle);
    report_is_cancel = 1;
    n_report_offered++;
    while (report_pending) @(posedge clk);
    if (trips) cx_trips_expected++;
    repeat (16) @(posedge clk);
  endtask

  // Offer one walk read of the handle and check whether it writes a gate cancel
  task automatic cx_walk(pl_token_t t, bit writes, string what);
    int gates_before;
    gates_before = cx_gates.size();
    @(negedge clk);
    walk_valid = 1;
    walk_handle = t.handle;
    do @(posedge clk); while (!lane_kill_walk_ready);
    @(negedge clk);
    walk_valid = 0;
    repeat (16) @(posedge clk);
    if (cx_gates.size() != gates_before + int'(writes))
      fail($sformatf("%s: walk wrote %0d gate cancels, expected %0d", what, cx_gates.size() - gates_before,
                     writes));
  endtask

  // Answer a cancel: a solicited CANCELLED or a CANCEL_REJECT
  task automatic cx_answer(pl_token_t t, pl_dc_type_e rtype, bit solicited);
    pl_dc_rec_t r;
    r = '0;
    r.rtype = rtype;
    r.solicited = solicited;
    r.token = t;
    r.session = 2'(exch[int'(t.handle)].session);
    r.side = 1'(exch[int'(t.handle)].side);
    r.symbol = 12'(exch[int'(t.handle)].symbol);
    push_dc(r, 0);
    repeat (20) @(posedge clk);
  endtask

  // Egress kills the order's newest strategy cancel
  task automatic cx_unwind(pl_token_t t);
    pl_unwind_t u;
    u = '0;
    u.mtype = MSG_CANCEL;
    u.handle = t.handle;
    u.port = 4'(CX_PORT);
    u.session = 2'(m_entry[int'(t.handle)].session);
    u.account = 5'(m_entry[int'(t.handle)].account);
    unwinds.push_back(u);
    repeat (20) @(posedge clk);
  endtask

  // Run one order table command and keep its response
  task automatic cx_command(bit write, bit repair, int handle, logic [255:0] data);
    if (repair) push_repair(handle, data);
    else push_table(0, TABLE_ORDER, write, handle, data);
    do @(posedge clk); while (!lane_reg_rsp_valid);
    cx_rdata = lane_reg_rsp.rdata;
    cx_error = lane_reg_rsp.error;
    repeat (4) @(posedge clk);
  endtask

  // Read the entry and check the fields the cancel count keeps
  task automatic cx_expect(pl_token_t t, int state, int cancels, bit expired, bit gate, string what);
    cx_command(0, 0, int'(t.handle), '0);
    if (int'(cx_rdata[217:216]) != state || int'(cx_rdata[235:234]) != cancels ||
        cx_rdata[222] != expired || cx_rdata[223] != gate || cx_rdata[220] != 1'b0)
      fail($sformatf("%s: entry %0d reads state %0d cancels %0d expired %0d gate %0d bit 220 %0d, expected %0d %0d %0d %0d 0",
                     what, t.handle, cx_rdata[217:216], cx_rdata[235:234], cx_rdata[222], cx_rdata[223],
                     cx_rdata[220], state, cancels, expired, gate));
    if (state == 0 && int'(cx_rdata[233:224]) != (int'(t.generation) + 1) % 1024)
      fail($sformatf("%s: freed entry %0d reads generation %0d, expected %0d", what, t.handle,
                     cx_rdata[233:224], (int'(t.generation) + 1) % 1024));
  endtask

  task automatic cx_release(pl_token_t t, int generation, bit refused, string what);
    logic [255:0] d;
    d = '0;
    d[233:224] = 10'(generation);
    cx_command(1, 0, int'(t.handle), d);
    if (cx_error != refused)
      fail($sformatf("%s: release error bit %0d, expected %0d", what, cx_error, refused));
  endtask

  task automatic cx_repair(pl_token_t t, logic [255:0] d, bit refused, string what);
    cx_command(1, 1, int'(t.handle), d);
    if (cx_error != refused)
      fail($sformatf("%s: repair error bit %0d, expected %0d", what, cx_error, refused));
  endtask

  task automatic cx_check_trips(string what);
    int deadline_trips;
    deadline_trips = 0;
    foreach (cx_trips[i]) begin
      if (cx_trips[i].cause != CAUSE_DC_ACK_DEADLINE)
        fail($sformatf("%s: trip %s on handle %0d", what, cx_trips[i].cause.name(),
                       cx_trips[i].detail[HANDLE_W-1:0]));
      else deadline_trips++;
    end
    if (deadline_trips != cx_trips_expected)
      fail($sformatf("%s: %0d missed-deadline trips, expected %0d", what, deadline_trips,
                     cx_trips_expected));
    $display("pl_lane_tb: cycle %0d: %s done, %0d trips", cycle, what, cx_trips.size());
  endtask

  initial begin
    pl_token_t t;
    logic [255:0] d;
    logic [255:0] read;
    if (cancels_mode) begin
      wait (init_done);
      wait (cycle >= 400 && table_reqs.size() == 0);
      repeat (100) @(posedge clk);

      // Walk over an expired strategy cancel: CANCELLED, then CANCEL_REJECT 40 cycles later
      cx_order(0, t);
      walked[SCOPE_ACCOUNT_BASE+m_entry[int'(t.handle)].account] = 1'b1;
      cx_cancel(t, RSN_NONE, "walk case");
      cx_report(t, 1);
      cx_expect(t, 1, 1, 1, 0, "walk case, cancel expired");
      cx_walk(t, 1, "walk case");
      cx_expect(t, 1, 2, 0, 1, "walk case, gate cancel written");
      cx_walk(t, 0, "walk case, second pass");
      cx_answer(t, DC_CANCELLED, 1);
      cx_expect(t, 2, 1, 0, 1, "walk case, first answer");
      repeat (20) @(posedge clk);
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_expect(t, 0, 0, 0, 0, "walk case, second answer");
      walked = '0;
      cx_check_trips("walk case");

      // Re-send over an expired cancel under cancel-only, a third cancel refused, then both answered
      cx_order(1, t);
      kill_state.account_cancel_only[m_entry[int'(t.handle)].account] <= 1'b1;
      cx_cancel(t, RSN_NONE, "re-send case");
      cx_cancel(t, RSN_ORDER_STATE, "re-send case, cancel over an outstanding one");
      cx_report(t, 1);
      cx_cancel(t, RSN_NONE, "re-send case, cancel over the expired one");
      cx_expect(t, 1, 2, 0, 0, "re-send case, second cancel");
      cx_cancel(t, RSN_ORDER_STATE, "re-send case, third cancel");
      cx_answer(t, DC_CANCELLED, 1);
      cx_expect(t, 2, 1, 0, 0, "re-send case, first answer");
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_expect(t, 0, 0, 0, 0, "re-send case, second answer");
      kill_state <= '0;
      cx_check_trips("re-send case");

      // Two CANCEL_REJECTs, with the newer cancel expired too
      cx_order(2, t);
      cx_cancel(t, RSN_NONE, "two rejects case");
      cx_report(t, 1);
      cx_cancel(t, RSN_NONE, "two rejects case, second cancel");
      cx_report(t, 1);
      cx_expect(t, 1, 2, 1, 0, "two rejects case, both expired");
      cx_cancel(t, RSN_ORDER_STATE, "two rejects case, third cancel");
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_expect(t, 1, 1, 1, 0, "two rejects case, first reject");
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_expect(t, 1, 0, 0, 0, "two rejects case, second reject");
      cx_answer(t, DC_CANCELLED, 0);
      cx_expect(t, 0, 0, 0, 0, "two rejects case, unsolicited CANCELLED");
      cx_check_trips("two rejects case");

      // Release with two cancels outstanding, the newer not yet expired and then expired
      cx_order(3, t);
      cx_cancel(t, RSN_NONE, "release case");
      cx_report(t, 1);
      cx_cancel(t, RSN_NONE, "release case, second cancel");
      cx_answer(t, DC_CANCELLED, 0);
      cx_expect(t, 2, 2, 0, 0, "release case, unsolicited CANCELLED");
      cx_release(t, int'(t.generation), 1, "release case, newer cancel not expired");
      cx_report(t, 1);
      cx_release(t, (int'(t.generation) + 1) % 1024, 1, "release case, wrong generation");
      cx_release(t, int'(t.generation), 0, "release case, both expired");
      cx_expect(t, 0, 0, 0, 0, "release case, released");
      cx_check_trips("release case");

      // Release with one cancel outstanding, not yet expired and then expired
      cx_order(6, t);
      cx_cancel(t, RSN_NONE, "one cancel release case");
      cx_answer(t, DC_CANCELLED, 0);
      cx_expect(t, 2, 1, 0, 0, "one cancel release case, unsolicited CANCELLED");
      cx_release(t, int'(t.generation), 1, "one cancel release case, cancel not expired");
      cx_report(t, 1);
      cx_release(t, int'(t.generation), 0, "one cancel release case, cancel expired");
      cx_expect(t, 0, 0, 0, 0, "one cancel release case, released");
      cx_check_trips("one cancel release case");

      // A second strategy cancel killed on egress, then the walk
      cx_order(4, t);
      walked[SCOPE_ACCOUNT_BASE+m_entry[int'(t.handle)].account] = 1'b1;
      cx_cancel(t, RSN_NONE, "unwind case");
      cx_report(t, 1);
      cx_cancel(t, RSN_NONE, "unwind case, second cancel");
      cx_unwind(t);
      cx_expect(t, 1, 1, 1, 0, "unwind case, second cancel unwound");
      cx_walk(t, 1, "unwind case");
      cx_expect(t, 1, 2, 0, 1, "unwind case, gate cancel written");
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_answer(t, DC_CANCELLED, 1);
      cx_expect(t, 0, 0, 0, 0, "unwind case, both answered");
      walked = '0;
      cx_check_trips("unwind case");

      // The walk never goes over its own expired gate cancel; a strategy cancel may
      cx_order(5, t);
      walked[SCOPE_SESSION_BASE+m_entry[int'(t.handle)].session] = 1'b1;
      cx_walk(t, 1, "gate case");
      cx_report(t, 1);
      cx_expect(t, 1, 1, 1, 1, "gate case, gate cancel expired");
      cx_walk(t, 0, "gate case, over the expired gate cancel");
      cx_cancel(t, RSN_NONE, "gate case, strategy cancel over the expired gate cancel");
      cx_expect(t, 1, 2, 0, 1, "gate case, strategy cancel");
      cx_unwind(t);
      cx_expect(t, 1, 1, 1, 1, "gate case, strategy cancel unwound");
      cx_walk(t, 0, "gate case, after the unwind");
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_expect(t, 1, 0, 0, 0, "gate case, gate cancel answered");
      cx_walk(t, 1, "gate case, next pass");
      cx_answer(t, DC_CANCELLED, 1);
      cx_expect(t, 0, 0, 0, 0, "gate case, freed");
      walked = '0;
      cx_check_trips("gate case");

      // The newer cancel answered first: the older one's deadline is reported again
      cx_order(8, t);
      cx_cancel(t, RSN_NONE, "answer order case");
      cx_report(t, 1);
      cx_cancel(t, RSN_NONE, "answer order case, second cancel");
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_expect(t, 1, 1, 0, 0, "answer order case, newer answered");
      cx_report(t, 1);
      cx_expect(t, 1, 1, 1, 0, "answer order case, older reported again");
      cx_answer(t, DC_CANCELLED, 1);
      cx_expect(t, 0, 0, 0, 0, "answer order case, freed");
      cx_check_trips("answer order case");

      // Two lost strategy cancels, then the walk takes the third place
      cx_order(10, t);
      cx_cancel(t, RSN_NONE, "two lost cancels case");
      cx_report(t, 1);
      cx_cancel(t, RSN_NONE, "two lost cancels case, second cancel");
      cx_report(t, 1);
      cx_cancel(t, RSN_ORDER_STATE, "two lost cancels case, third strategy cancel");
      walked[SCOPE_PORT_BASE+CX_PORT] = 1'b1;
      cx_walk(t, 1, "two lost cancels case");
      cx_expect(t, 1, 3, 0, 1, "two lost cancels case, gate cancel written");
      cx_report(t, 1);
      cx_expect(t, 1, 3, 1, 1, "two lost cancels case, gate cancel expired");
      cx_walk(t, 0, "two lost cancels case, over its own gate cancel");
      walked = '0;
      cx_cancel(t, RSN_ORDER_STATE, "two lost cancels case, cancel over three");
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_expect(t, 1, 2, 1, 1, "two lost cancels case, first answer");
      cx_answer(t, DC_CANCELLED, 1);
      cx_expect(t, 2, 1, 1, 1, "two lost cancels case, second answer");
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_expect(t, 0, 0, 0, 0, "two lost cancels case, third answer");
      cx_check_trips("two lost cancels case");

      // A strategy cancel in the third place after a gate cancel, unwound and sent again
      cx_order(11, t);
      walked[SCOPE_SESSION_BASE+m_entry[int'(t.handle)].session] = 1'b1;
      cx_cancel(t, RSN_NONE, "third cancel case");
      cx_report(t, 1);
      cx_walk(t, 1, "third cancel case");
      walked = '0;
      cx_report(t, 1);
      cx_expect(t, 1, 2, 1, 1, "third cancel case, both expired");
      cx_cancel(t, RSN_NONE, "third cancel case, third cancel");
      cx_expect(t, 1, 3, 0, 1, "third cancel case, third cancel");
      cx_cancel(t, RSN_ORDER_STATE, "third cancel case, cancel over an outstanding third");
      cx_unwind(t);
      cx_expect(t, 1, 2, 1, 1, "third cancel case, third cancel unwound");
      cx_cancel(t, RSN_NONE, "third cancel case, third cancel sent again");
      cx_report(t, 1);
      cx_expect(t, 1, 3, 1, 1, "third cancel case, all expired");
      cx_cancel(t, RSN_ORDER_STATE, "third cancel case, fourth cancel");
      cx_answer(t, DC_CANCELLED, 1);
      cx_expect(t, 2, 2, 1, 1, "third cancel case, first answer");
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_expect(t, 2, 1, 1, 1, "third cancel case, second answer");
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_expect(t, 0, 0, 0, 0, "third cancel case, third answer");
      cx_check_trips("third cancel case");

      // An unwind that finds no cancel outstanding, after the exchange answered the cancel
      cx_order(12, t);
      cx_cancel(t, RSN_NONE, "early answer case");
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_expect(t, 1, 0, 0, 0, "early answer case, answered");
      cx_unwind(t);
      cx_expect(t, 1, 0, 0, 0, "early answer case, unwound");
      cx_cancel(t, RSN_NONE, "early answer case, next cancel");
      cx_answer(t, DC_CANCELLED, 1);
      cx_expect(t, 0, 0, 0, 0, "early answer case, freed");
      cx_check_trips("early answer case");

      // Repairs of an entry no operation leaves are refused, a repair of the entry as read is not
      cx_order(9, t);
      cx_command(0, 0, int'(t.handle), '0);
      read = cx_rdata;
      d = read;
      d[235:234] = 2'd3;
      cx_repair(t, d, 1, "repair of three cancels without a gate cancel");
      d = read;
      d[222] = 1'b1;
      cx_repair(t, d, 1, "repair of no cancel, expired");
      d = read;
      d[223] = 1'b1;
      cx_repair(t, d, 1, "repair of no cancel, gate");
      d = read;
      d[217:216] = 2'd3;
      cx_repair(t, d, 1, "repair of state 3");
      d = read;
      d[219:218] = 2'd3;
      cx_repair(t, d, 1, "repair of request 3");
      d = read;
      d[219:218] = 2'd0;
      d[221] = 1'b1;
      cx_repair(t, d, 1, "repair of no request, expired");
      d = read;
      d[217:216] = 2'd0;
      cx_repair(t, d, 1, "repair of a free entry with fields");
      cx_command(0, 0, int'(t.handle), '0);
      if (cx_rdata != read) fail("repair case: a refused repair changed the entry");
      d = '0;
      d[233:224] = 10'(t.generation + 1);
      cx_repair(t, d, 0, "repair of a free entry");
      cx_expect(t, 0, 0, 0, 0, "repair of a free entry");
      d = read;
      cx_repair(t, d, 0, "repair of the entry as read");
      d[235:234] = 2'd3;
      d[222] = 1'b1;
      d[223] = 1'b1;
      cx_repair(t, d, 0, "repair of three cancels after a gate cancel");
      cx_expect(t, 1, 3, 1, 1, "repair of three cancels after a gate cancel");
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_expect(t, 1, 2, 1, 1, "repair case, answer from three");
      d[235:234] = 2'd2;
      d[222] = 1'b1;
      d[223] = 1'b1;
      cx_repair(t, d, 0, "repair of two cancels");
      cx_expect(t, 1, 2, 1, 1, "repair of two cancels");
      cx_answer(t, DC_CANCELLED, 1);
      cx_answer(t, DC_CANCEL_REJECT, 0);
      cx_expect(t, 0, 0, 0, 0, "repair case, both answered");
      cx_check_trips("repair case");
      cx_done = 1;
    end
  end

  function automatic void cancels_report();
    $display("pl_lane_tb: %0d missed-deadline trips, %0d walk reads, %0d gate cancels, %0d releases",
             n_deadline_trips, n_walk_reads, n_gate_cancels, n_releases);
    if (!cx_done) fail("the cancel cases did not finish");
  endfunction

  // Progress
  always @(posedge clk) begin
    if (cycle != 0 && cycle % 25000 == 0) begin
      $display("pl_lane_tb: cycle %0d, %0d admitted, %0d rejected, %0d records, %0d errors", cycle,
               n_admit, n_reject, n_dc, errors);
    end
  end

  // Finish
  initial begin
    errors = 0;
    wait (rst_n);
    repeat (cycles_to_run) @(posedge clk);
    $display("pl_lane_tb: admitted %0d, rejected %0d, records %0d, trips %0d, table %0d, paired cycles %0d",
             n_admit, n_reject, n_dc, n_trip, n_table, n_paired);
    for (int r = 0; r < 256; r++) begin
      if (reasons[r] != 0) $display("  reason %s: %0d", pl_reason_e'(r), reasons[r]);
      if (causes[r] != 0) $display("  cause %s: %0d", pl_cause_e'(r), causes[r]);
    end
    $display("pl_lane_tb: longest table wait %0d cycles (order), %0d (slot and symbol), %0d order commands behind a new order",
             table_wait_order_max, table_wait_other_max, n_order_gap_held);
    if (readback_freed && n_order_gap_held == 0) fail("no order command met a new order within the gap");
    if (gap_mode) gap_report();
    if (reuse_mode) reuse_report();
    if (cancels_mode) cancels_report();
    if (reports_mode) begin
      $display("pl_lane_tb: %0d answered timers reported, %0d withdrawn by an unlink, %0d taken, %0d discarded",
               n_report_offered, n_report_withdrawn, n_report_taken, n_report_discarded);
      if (n_report_discarded == 0) fail("no report of an answered timer reached the lane");
    end
    if (scrub_interval != 0) begin
      $display("pl_lane_tb: scrub interval %0d: %0d and %0d scrub reads, %0d and %0d passes",
               scrub_interval, n_scrub_reads[0], n_scrub_reads[1], n_scrub_passes[0],
               n_scrub_passes[1]);
      for (int l = 0; l < LANES; l++) begin
        if (n_scrub_passes[l] != n_scrub_reads[l] / (HANDLE_DEPTH / 2) &&
            n_scrub_passes[l] + 1 != n_scrub_reads[l] / (HANDLE_DEPTH / 2))
          fail($sformatf("lane %0d: %0d scrub passes for %0d reads", l, n_scrub_passes[l],
                         n_scrub_reads[l]));
        if (n_scrub_passes[l] == 0) fail($sformatf("lane %0d completed no scrub pass", l));
      end
    end
    if (flips_mode) begin
      $display("pl_lane_tb: %0d single flips armed, %0d planted, corrected words met: %0d slot, %0d entry, %0d free list",
               n_armed, n_flipped, n_corrected[0], n_corrected[1], n_corrected[2]);
      if (n_flipped < 20 || n_corrected[0] == 0 || n_corrected[1] == 0 || n_corrected[2] == 0)
        fail("too few flips planted or met");
    end
    if (errors != 0) $fatal(1, "pl_lane_tb: FAIL (%0d errors)", errors);
    $display("pl_lane_tb: PASS");
    $finish;
  end

endmodule
