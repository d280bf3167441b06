// Directed memory protection test of the two lanes

module pl_lane_ecc_tb;
  import pl_pkg::*;

  localparam int unsigned SLOT_DEPTH = 64;
  localparam int unsigned SYMBOL_DEPTH = 16;
  localparam int unsigned HANDLE_DEPTH = 64;
  localparam int unsigned LANES = NUM_LANES;
  localparam int unsigned N_SLOTS = 8;
  localparam int unsigned ENTRY_W = $bits(pl_lane_pkg::pl_order_entry_t);
  localparam int unsigned FREE_W = GEN_W + HANDLE_W - 1;
  localparam int unsigned SLOT_W_DATA = $bits(pl_lane_pkg::pl_slot_entry_t);
  localparam int unsigned STEP_CYCLES = 24;

  longint unsigned cycle;
  int errors;
  int checks;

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
  logic kill_lane_walk_valid;
  logic [HANDLE_W-1:0] kill_lane_walk_handle;
  logic lane_kill_walk_ready;
  logic [NUM_SCOPES-1:0] kill_lane_walked;
  logic lane_kill_walk_done, lane_kill_walk_left, lane_kill_walk_sent;
  logic [ 1:0] lane_kill_walk_session;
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
  logic [LANES-1:0] st_operation;
  logic st_paired;
  logic [LANES-1:0] wheel_report_valid;
  logic [LANES-1:0][HANDLE_W-1:0] wheel_report_handle;
  logic [LANES-1:0] wheel_report_cancel;
  logic [LANES-1:0] lane_wheel_report_take;
  logic [LANES-1:0] lane_wheel_unlink_valid;
  logic [LANES-1:0][HANDLE_W-1:0] lane_wheel_unlink_handle;
  logic [LANES-1:0] lane_wheel_unlink_cancel;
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
      .kill_lane_walk_valid(kill_lane_walk_valid),
      .kill_lane_walk_handle(kill_lane_walk_handle),
      .lane_kill_walk_ready(lane_kill_walk_ready),
      .kill_lane_walked(kill_lane_walked),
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

  always @(posedge clk) begin
    cycle <= cycle + 1;
    tod   <= tod + 1;
  end

  // ---------------------------------------------------------------------------
  // Stimulus queues and drivers
  // ---------------------------------------------------------------------------

  pl_msg_t queue_msgs[4][$];
  logic [63:0] dc_beats[$];
  logic dc_lasts[$];
  logic [63:0] px_beats[$];
  logic px_lasts[$];
  pl_unwind_t unwinds[$];
  pl_table_req_t table_reqs[$];
  int walk_handles[$];
  int report_handles[$];
  bit report_cancels[$];

  // Inputs change at the falling edge
  always @(negedge clk) begin
    for (int s = 0; s < 4; s++) begin
      arb_lane_valid[s] = queue_msgs[s].size() != 0;
      arb_lane_msg[s]   = (queue_msgs[s].size() != 0) ? queue_msgs[s][0] : '0;
    end
    dropcopy_tvalid = dc_beats.size() != 0;
    dropcopy_tdata = dc_beats.size() != 0 ? dc_beats[0] : '0;
    dropcopy_tlast = dc_lasts.size() != 0 ? dc_lasts[0] : 0;
    refprice_tvalid = px_beats.size() != 0;
    refprice_tdata = px_beats.size() != 0 ? px_beats[0] : '0;
    refprice_tlast = px_lasts.size() != 0 ? px_lasts[0] : 0;
    egr_lane_unwind_valid = unwinds.size() != 0;
    egr_lane_unwind = unwinds.size() != 0 ? unwinds[0] : '0;
    reg_lane_req_valid = table_reqs.size() != 0;
    reg_lane_req = table_reqs.size() != 0 ? table_reqs[0] : '0;
    kill_lane_walk_valid = walk_handles.size() != 0;
    kill_lane_walk_handle = walk_handles.size() != 0 ? HANDLE_W'(walk_handles[0]) : '0;
    for (int l = 0; l < LANES; l++) begin
      wheel_report_valid[l]  = report_handles.size() != 0 && report_handles[0] % 2 == l;
      wheel_report_handle[l] = report_handles.size() != 0 ? HANDLE_W'(report_handles[0]) : '0;
      wheel_report_cancel[l] = report_cancels.size() != 0 ? report_cancels[0] : 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < 4; s++) begin
        if (lane_arb_pop[s]) void'(queue_msgs[s].pop_front());
      end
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
      if (kill_lane_walk_valid && lane_kill_walk_ready) void'(walk_handles.pop_front());
      if (report_handles.size() != 0 && lane_wheel_report_take[report_handles[0]%2]) begin
        void'(report_handles.pop_front());
        void'(report_cancels.pop_front());
      end
    end
  end

  // The control unit disarms injection at the end of a cycle with a done pulse
  always @(posedge clk) begin
    if (|lane_reg_inject_done) reg_lane_inject.armed <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Output logs
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned cycle;
    int lane;
    pl_egress_entry_t entry;
  } egress_log_t;

  typedef struct {
    longint unsigned cycle;
    int lane;
    pl_rsp_req_t rsp;
  } rsp_log_t;

  typedef struct {
    longint unsigned cycle;
    int lane;
    pl_trip_t trip;
  } trip_log_t;

  typedef struct {
    longint unsigned cycle;
    int lane;
    pl_mem_event_t mem_event;
  } event_log_t;

  egress_log_t egress_log[$];
  rsp_log_t rsp_log[$];
  trip_log_t trip_log[$];
  event_log_t event_log[$];
  pl_table_rsp_t table_log[$];
  longint unsigned table_cycle_log[$];
  longint unsigned done_log[LANES][$];
  int unlink_log[$];
  int walk_done_log[$];
  int walk_sent_log[$];
  int pass_log[LANES];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (lane_egr_valid[l])
          egress_log.push_back('{cycle: cycle, lane: l, entry: lane_egr_entry[l]});
        if (lane_rsp_valid[l]) rsp_log.push_back('{cycle: cycle, lane: l, rsp: lane_rsp[l]});
        if (lane_kill_trip_valid[l])
          trip_log.push_back('{cycle: cycle, lane: l, trip: lane_kill_trip[l]});
        if (lane_mem_event_valid[l])
          event_log.push_back('{cycle: cycle, lane: l, mem_event: lane_mem_event[l]});
        if (lane_reg_inject_done[l]) done_log[l].push_back(cycle);
        if (lane_wheel_unlink_valid[l]) unlink_log.push_back(int'(lane_wheel_unlink_handle[l]));
        if (lane_mem_scrub_pass[l]) pass_log[l]++;
      end
      if (lane_reg_rsp_valid) begin
        table_log.push_back(lane_reg_rsp);
        table_cycle_log.push_back(cycle);
      end
      if (lane_kill_walk_done) walk_done_log.push_back(int'(lane_kill_walk_sent));
    end
  end

  function automatic void clear_logs();
    egress_log.delete();
    rsp_log.delete();
    trip_log.delete();
    event_log.delete();
    table_log.delete();
    table_cycle_log.delete();
    for (int l = 0; l < LANES; l++) done_log[l].delete();
    unlink_log.delete();
    walk_done_log.delete();
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("pl_lane_ecc_tb: FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------

  int unsigned seq_next = 1;
  int frees[LANES];

  function automatic int slot_account(int slot);
    return (slot / 2) % 4;
  endfunction

  function automatic int slot_symbol(int slot);
    return slot / 2;
  endfunction

  function automatic pl_msg_t order_msg(pl_msg_type_e mtype, int port, int slot, int qty,
                                        logic [47:0] token);
    pl_msg_t m;
    m = '0;
    m.mtype = mtype;
    m.port = 4'(port);
    m.session = 2'(port % 4);
    m.seq = 16'(seq_next++);
    m.slot = 13'(slot);
    m.account = 5'(slot_account(slot));
    m.symbol = 12'(slot_symbol(slot));
    m.side = SIDE_BUY;
    m.price = 32'd1000;
    m.quantity = 32'(qty);
    m.token = token;
    if (mtype == MSG_CANCEL) begin
      m.slot = '0;
      m.account = '0;
      m.symbol = '0;
      m.price = '0;
      m.quantity = '0;
    end
    return m;
  endfunction

  task automatic step();
    repeat (STEP_CYCLES) @(posedge clk);
  endtask

  task automatic send(pl_msg_t m);
    clear_logs();
    queue_msgs[m.session].push_back(m);
    step();
  endtask

  // Place a new order and return its token
  task automatic new_order(int port, int slot, int qty, output pl_token_t token);
    send(order_msg(MSG_NEW, port, slot, qty, '0));
    check(egress_log.size() == 1 && rsp_log.size() == 0, $sformatf(
          "new order on slot %0d not admitted (%0d egress, %0d responses%s)",
          slot,
          egress_log.size(),
          rsp_log.size(),
          rsp_log.size() != 0 ? $sformatf(
              ", reason %s", rsp_log[0].rsp.rsp.reason.name()
          ) : ""
          ));
    token = (egress_log.size() != 0) ? egress_log[0].entry.msg.token : '0;
  endtask

  task automatic expect_reject(pl_msg_t m, pl_reason_e reason, string what);
    send(m);
    check(egress_log.size() == 0 && rsp_log.size() == 1 && rsp_log[0].rsp.rsp.reason == reason,
          $sformatf(
          "%s: expected reject %s, got %0d egress and %0d responses%s",
          what,
          reason.name(),
          egress_log.size(),
          rsp_log.size(),
          rsp_log.size() != 0 ? $sformatf(
              ", reason %s", rsp_log[0].rsp.rsp.reason.name()
          ) : ""
          ));
  endtask

  task automatic expect_admit(pl_msg_t m, string what);
    send(m);
    check(egress_log.size() == 1 && rsp_log.size() == 0, $sformatf(
          "%s: expected egress, got %0d egress and %0d responses%s",
          what,
          egress_log.size(),
          rsp_log.size(),
          rsp_log.size() != 0 ? $sformatf(
              ", reason %s", rsp_log[0].rsp.rsp.reason.name()
          ) : ""
          ));
  endtask

  function automatic void push_dc(pl_dc_rec_t r);
    logic [63:0] b0;
    b0 = '0;
    b0[3:0] = r.rtype;
    b0[9:8] = r.session;
    b0[12] = r.side;
    b0[13] = r.solicited;
    b0[59:48] = r.symbol;
    dc_beats.push_back(b0);
    dc_lasts.push_back(0);
    dc_beats.push_back({16'd0, r.token});
    dc_lasts.push_back(0);
    dc_beats.push_back({r.quantity, r.price});
    dc_lasts.push_back(0);
    dc_beats.push_back({32'd0, r.cum_quantity});
    dc_lasts.push_back(1);
  endfunction

  task automatic record(pl_dc_type_e rtype, pl_token_t token, int port, int slot, int qty, int cum);
    pl_dc_rec_t r;
    r = '0;
    r.rtype = rtype;
    r.session = 2'(port % 4);
    r.side = SIDE_BUY;
    r.solicited = rtype == DC_CANCELLED;
    r.symbol = 12'(slot_symbol(slot));
    r.token = token;
    r.price = 32'd1000;
    r.quantity = 32'(qty);
    r.cum_quantity = 32'(cum);
    clear_logs();
    push_dc(r);
    step();
  endtask

  task automatic table_command(pl_table_e id, bit write, bit repair, int index, logic [255:0] data,
                               output pl_table_rsp_t rsp);
    pl_table_req_t t;
    t.requester = 1'b0;
    t.table_id = id;
    t.write = write;
    t.repair = repair;
    t.index = 14'(index);
    t.wdata = data;
    clear_logs();
    table_reqs.push_back(t);
    repeat (2 * STEP_CYCLES) @(posedge clk);
    check(table_log.size() == 1, $sformatf(
          "table command on index %0d: %0d responses", index, table_log.size()));
    rsp = (table_log.size() != 0) ? table_log[0] : '0;
  endtask

  // Arm injection as the control unit presents it, from the cycle after the register write
  task automatic arm(pl_mem_table_e id, int lane, int index, int first, int second);
    @(negedge clk);
    reg_lane_inject.table_id = id;
    reg_lane_inject.lane = 1'(lane);
    reg_lane_inject.index = MEM_INDEX_W'(index);
    reg_lane_inject.enable = {second >= 0, first >= 0};
    reg_lane_inject.position[0] = CODE_POS_W'(first >= 0 ? first : 0);
    reg_lane_inject.position[1] = CODE_POS_W'(second >= 0 ? second : 0);
    reg_lane_inject.armed = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // Syndrome of flips at two codeword positions of a word of the given data width
  function automatic logic [SYNDROME_W-1:0] column_of(int data_w, int position);
    if (position < data_w) return SYNDROME_W'(pl_secded_pkg::column(data_w, position));
    return SYNDROME_W'(1) << (position - data_w);
  endfunction

  function automatic logic [SYNDROME_W-1:0] syndrome_of(int data_w, int first, int second);
    return column_of(data_w, first) ^ column_of(data_w, second);
  endfunction

  // Exactly one event, with the given masks and, for an uncorrectable word, its record
  function automatic void expect_event(int lane, logic [2:0] corrected, logic [2:0] uncorrectable,
                                       pl_mem_table_e id, int index,
                                       logic [SYNDROME_W-1:0] syndrome, string what);
    pl_mem_event_t e;
    if (event_log.size() != 1) begin
      check(0, $sformatf("%s: %0d memory events, expected 1", what, event_log.size()));
      return;
    end
    e = event_log[0].mem_event;
    check(event_log[0].lane == lane && e.corrected == corrected && e.uncorrectable == uncorrectable,
          $sformatf(
          "%s: event in lane %0d corrected %b uncorrectable %b, expected lane %0d %b %b",
          what,
          event_log[0].lane,
          e.corrected,
          e.uncorrectable,
          lane,
          corrected,
          uncorrectable
          ));
    if (uncorrectable != '0) begin
      check(e.table_id == id && int'(e.index) == index && e.syndrome == syndrome, $sformatf(
            "%s: event records table %0d index %0d syndrome %h, expected %0d %0d %h",
            what,
            e.table_id,
            e.index,
            e.syndrome,
            id,
            index,
            syndrome
            ));
    end
  endfunction

  function automatic void expect_no_event(string what);
    check(event_log.size() == 0, $sformatf(
          "%s: %0d memory events, expected none", what, event_log.size()));
  endfunction

  // The flip lands in the commit stage of the writer, one cycle before its outputs
  function automatic void expect_done(int lane, longint unsigned output_cycle, string what);
    check(
        done_log[lane].size() == 1 && done_log[lane][0] == output_cycle - 1 &&
          done_log[1-lane].size() == 0,
        $sformatf(
        "%s: injection pulses %0d/%0d in lanes 0/1, expected one in lane %0d at cycle %0d",
        what,
        done_log[0].size(),
        done_log[1].size(),
        lane,
        output_cycle - 1
        ));
  endfunction

  // Order table layout of a live order with cancels or nothing pending
  function automatic logic [255:0] order_view(pl_token_t token, int port, int slot, int qty,
                                              int filled, int state, int request, int cancels);
    logic [255:0] d;
    d = '0;
    d[31:0] = 32'd1000;
    d[63:32] = 32'(qty);
    d[95:64] = 32'(filled);
    d[160+:SLOT_W] = SLOT_W'(slot);
    d[176+:SYMBOL_W] = SYMBOL_W'(slot_symbol(slot));
    d[192+:ACCOUNT_W] = ACCOUNT_W'(slot_account(slot));
    d[200+:PORT_W] = PORT_W'(port);
    d[208+:SESSION_W] = SESSION_W'(port % 4);
    d[217:216] = 2'(state);
    d[219:218] = 2'(request);
    d[224+:GEN_W] = token.generation;
    d[235:234] = 2'(cancels);
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  // A single flip planted by a cancel's write is corrected, counted and written back
  task automatic entry_single_flip();
    pl_token_t t;
    pl_table_rsp_t rsp;
    int h;
    $display("pl_lane_ecc_tb: single flip in an entry, planted by a cancel");
    new_order(1, 2, 10, t);
    h = int'(t.handle);
    arm(MEM_ENTRY, h % 2, h / 2, 100, -1);
    send(order_msg(MSG_CANCEL, 1, 0, 0, t));
    check(egress_log.size() == 1 && rsp_log.size() == 0, "cancel over the flipped write not sent");
    if (egress_log.size() != 0) expect_done(h % 2, egress_log[0].cycle, "cancel write");
    expect_no_event("cancel that writes the flip");
    table_command(TABLE_ORDER, 0, 0, h, '0, rsp);
    check(!rsp.error && !rsp.mem_error && rsp.rdata == order_view(t, 1, 2, 10, 0, 1, 1, 1),
          $sformatf(
          "read of corrected entry: error %b memory error %b data %h",
          rsp.error,
          rsp.mem_error,
          rsp.rdata
          ));
    expect_event(h % 2, 3'b010, 3'b000, MEM_SLOT, 0, '0, "read of corrected entry");
    table_command(TABLE_ORDER, 0, 0, h, '0, rsp);
    expect_no_event("read after the write-back");
    check(!rsp.error && rsp.rdata == order_view(t, 1, 2, 10, 0, 1, 1, 1), "second read data");

    // A flip carried by forwarding: record right behind the flipped write of another
    arm(MEM_ENTRY, h % 2, h / 2, 3, -1);
    clear_logs();
    push_dc('{rtype: DC_CANCEL_REJECT, session: 2'd1, side: SIDE_BUY, solicited: 1'b0,
            symbol: 12'(slot_symbol(2)), token: t, price: 32'd1000, quantity: 32'd10,
            cum_quantity: 32'd0});
    step();
    check(trip_log.size() == 0 && unlink_log.size() == 1, "cancel reject of a flipped write");
    check(done_log[h%2].size() == 1, "cancel reject write flipped");
    expect_no_event("cancel reject that writes the flip");
    send(order_msg(MSG_CANCEL, 1, 0, 0, t));
    check(egress_log.size() == 1, "cancel over a corrected entry not sent");
    expect_event(h % 2, 3'b010, 3'b000, MEM_SLOT, 0, '0, "cancel over corrected entry");
  endtask

  // A double flip: every operation on the entry sees an uncorrectable word
  task automatic entry_double_flip();
    pl_token_t t;
    pl_table_rsp_t rsp;
    logic [255:0] view;
    logic [255:0] repaired;
    logic [SYNDROME_W-1:0] syndrome;
    int h;
    $display("pl_lane_ecc_tb: double flip in an entry, planted by a cancel");
    new_order(2, 3, 12, t);
    h = int'(t.handle);

    // Flip data bit 0 (new quantity bit 0, table bit 128) and a check bit
    arm(MEM_ENTRY, h % 2, h / 2, 0, ENTRY_W + 4);
    syndrome = syndrome_of(ENTRY_W, 0, ENTRY_W + 4);
    send(order_msg(MSG_CANCEL, 2, 0, 0, t));
    check(egress_log.size() == 1, "cancel over the double flip not sent");
    if (egress_log.size() != 0) expect_done(h % 2, egress_log[0].cycle, "cancel double flip");
    expect_no_event("cancel that writes the double flip");

    expect_reject(order_msg(MSG_CANCEL, 2, 0, 0, t), RSN_MEMORY_ERROR, "cancel of bad entry");
    expect_event(h % 2, 3'b000, 3'b010, MEM_ENTRY, h / 2, syndrome, "cancel of bad entry");
    expect_reject(order_msg(MSG_REPLACE, 2, 3, 20, t), RSN_MEMORY_ERROR, "replace of bad entry");
    expect_event(h % 2, 3'b000, 3'b010, MEM_ENTRY, h / 2, syndrome, "replace of bad entry");

    // Only port, session and global scopes are checked ahead of the memory error
    kill_state.account_tripped[slot_account(3)] = 1'b1;
    expect_reject(order_msg(MSG_REPLACE, 2, 3, 20, t), RSN_MEMORY_ERROR,
                  "replace of bad entry, account tripped");
    expect_reject(order_msg(MSG_CANCEL, 2, 0, 0, t), RSN_MEMORY_ERROR,
                  "cancel of bad entry, account tripped");
    kill_state.account_tripped = '0;
    kill_state.port_tripped[2] = 1'b1;
    expect_reject(order_msg(MSG_CANCEL, 2, 0, 0, t), RSN_KILLED,
                  "cancel of bad entry, port tripped");
    expect_event(h % 2, 3'b000, 3'b010, MEM_ENTRY, h / 2, syndrome, "killed cancel of bad entry");
    kill_state.port_tripped = '0;

    // A record or report on it is discarded without an anomaly
    record(DC_ACK, t, 2, 3, 12, 0);
    check(trip_log.size() == 0 && unlink_log.size() == 0, "ack of bad entry not discarded");
    expect_event(h % 2, 3'b000, 3'b010, MEM_ENTRY, h / 2, syndrome, "ack of bad entry");
    clear_logs();
    report_handles.push_back(h);
    report_cancels.push_back(1'b0);
    step();
    check(trip_log.size() == 0, "report on bad entry tripped");
    expect_event(h % 2, 3'b000, 3'b010, MEM_ENTRY, h / 2, syndrome, "report on bad entry");

    // A walk read discards it and counts it walked
    clear_logs();
    kill_lane_walked[SCOPE_GLOBAL] = 1'b1;
    walk_handles.push_back(h);
    step();
    kill_lane_walked = '0;
    check(walk_done_log.size() == 1 && walk_done_log[0] == 0 && egress_log.size() == 0,
          "walk read of bad entry not discarded as walked");
    expect_event(h % 2, 3'b000, 3'b010, MEM_ENTRY, h / 2, syndrome, "walk read of bad entry");

    // An unwind is discarded
    clear_logs();
    unwinds.push_back('{mtype: MSG_CANCEL, handle: HANDLE_W'(h), port: 4'd2, session: 2'd2,
                      account: 5'(slot_account(3)), symbol: 12'(slot_symbol(3))});
    step();
    expect_event(h % 2, 3'b000, 3'b010, MEM_ENTRY, h / 2, syndrome, "unwind of bad entry");

    // Table reads show the raw data bits with both error bits, releases are refused
    view = order_view(t, 2, 3, 12, 0, 1, 1, 1);
    view[128] = 1'b1;
    table_command(TABLE_ORDER, 0, 0, h, '0, rsp);
    check(rsp.error && rsp.mem_error && rsp.rdata == view, $sformatf(
          "read of bad entry: error %b memory error %b data %h, expected %h",
          rsp.error,
          rsp.mem_error,
          rsp.rdata,
          view
          ));
    expect_event(h % 2, 3'b000, 3'b010, MEM_ENTRY, h / 2, syndrome, "read of bad entry");
    table_command(TABLE_ORDER, 1, 0, h, view, rsp);
    check(rsp.error && rsp.mem_error, "release of bad entry not refused with memory error");
    expect_event(h % 2, 3'b000, 3'b010, MEM_ENTRY, h / 2, syndrome, "release of bad entry");

    // A repair writes every field and reads nothing; the entry then reads clean
    repaired = order_view(t, 2, 3, 12, 12, 2, 1, 0);
    repaired[221] = 1'b1;
    table_command(TABLE_ORDER, 1, 1, h, repaired, rsp);
    check(!rsp.error && !rsp.mem_error, "repair refused");
    expect_no_event("repair");
    table_command(TABLE_ORDER, 0, 0, h, '0, rsp);
    check(!rsp.error && !rsp.mem_error && rsp.rdata == repaired, $sformatf(
          "read after repair: error %b data %h, expected %h", rsp.error, rsp.rdata, repaired));
    expect_no_event("read after repair");

    // The repaired entry is finished with its request expired, so a release frees it
    table_command(TABLE_ORDER, 1, 0, h, repaired, rsp);
    check(!rsp.error && !rsp.mem_error, "release of repaired entry refused");
    frees[h%2]++;
    table_command(TABLE_ORDER, 0, 0, h, '0, rsp);
    check(!rsp.error && rsp.rdata == {22'd0, GEN_W'(t.generation + 1), 224'd0}, $sformatf(
          "released entry reads %h", rsp.rdata));
  endtask

  // A corrected free entry is counted on every read but never written back
  task automatic free_entry_flip();
    pl_token_t t;
    pl_table_rsp_t rsp;
    int h;
    $display("pl_lane_ecc_tb: single flip in a free entry");
    new_order(3, 5, 8, t);
    h = int'(t.handle);
    arm(MEM_ENTRY, h % 2, h / 2, 220, -1);
    record(DC_EXCH_REJECT, t, 3, 5, 8, 0);
    check(trip_log.size() == 0 && done_log[h%2].size() == 1, "exchange reject of flipped write");
    frees[h%2]++;
    for (int n = 0; n < 2; n++) begin
      table_command(TABLE_ORDER, 0, 0, h, '0, rsp);
      check(!rsp.error && rsp.rdata == {22'd0, GEN_W'(t.generation + 1), 224'd0}, $sformatf(
            "read of corrected free entry: %h", rsp.rdata));
      expect_event(h % 2, 3'b010, 3'b000, MEM_SLOT, 0, '0, "read of corrected free entry");
    end
  endtask

  // An uncorrectable free-list word drops its handle and rejects the order that takes it
  task automatic free_list_double_flip();
    pl_token_t t;
    pl_token_t t2;
    int h;
    int lane;
    int address;
    $display("pl_lane_ecc_tb: double flip in a free-list word");
    new_order(4, 7, 8, t);
    h = int'(t.handle);
    lane = h % 2;
    address = frees[lane] % (HANDLE_DEPTH / 2);
    arm(MEM_FREE, lane, 0, 2, 27);
    record(DC_EXCH_REJECT, t, 4, 7, 8, 0);
    check(done_log[lane].size() == 1, "free-list push not flipped");
    frees[lane]++;
    repeat (8) @(posedge clk);

    // An order that fails another check leaves the word in place
    expect_reject(order_msg(MSG_NEW, 4, 7, 500, '0), RSN_MAX_QTY, "new order over max quantity");
    expect_no_event("new order over max quantity");
    expect_reject(order_msg(MSG_NEW, 4, 7, 8, '0), RSN_MEMORY_ERROR, "new order on bad word");
    expect_event(lane, 3'b000, 3'b100, MEM_FREE, address, syndrome_of(FREE_W, 2, 27),
                 "new order on bad word");
    new_order(4, 7, 8, t2);
    check(t2.handle != t.handle, $sformatf("handle %0d of the dropped word given out again", h));
    expect_no_event("new order after the drop");
  endtask

  // A single flip in a free-list word is corrected as the handle is taken
  task automatic free_list_single_flip();
    pl_token_t t;
    pl_token_t t2;
    int h;
    int lane;
    $display("pl_lane_ecc_tb: single flip in a free-list word");
    new_order(5, 1, 8, t);
    h = int'(t.handle);
    lane = h % 2;
    arm(MEM_FREE, lane, 0, 0, -1);
    record(DC_EXCH_REJECT, t, 5, 1, 8, 0);
    check(done_log[lane].size() == 1, "free-list push not flipped");
    frees[lane]++;
    repeat (8) @(posedge clk);
    new_order(5, 1, 8, t2);
    check(t2.handle == t.handle && t2.generation == GEN_W'(t.generation + 1), $sformatf(
          "handle %0d generation %0d taken, expected %0d generation %0d",
          t2.handle,
          t2.generation,
          t.handle,
          t.generation + 1
          ));
    expect_event(lane, 3'b100, 3'b000, MEM_SLOT, 0, '0, "allocation of corrected word");
  endtask

  // A stale token on a free entry read uncorrectable: the result counts, unless a new order just
  // ahead takes the handle
  task automatic allocation_ahead();
    pl_token_t t;
    pl_token_t t2;
    int h;
    $display("pl_lane_ecc_tb: uncorrectable free entry under a stale token");
    new_order(3, 0, 6, t);
    h = int'(t.handle);
    arm(MEM_ENTRY, h % 2, h / 2, 10, 11);
    record(DC_EXCH_REJECT, t, 3, 0, 6, 0);
    check(done_log[h%2].size() == 1 && trip_log.size() == 0, "freeing write not flipped");
    frees[h%2]++;
    expect_reject(order_msg(MSG_CANCEL, 3, 0, 0, t), RSN_MEMORY_ERROR, "cancel on bad free entry");
    expect_event(h % 2, 3'b000, 3'b010, MEM_ENTRY, h / 2, syndrome_of(ENTRY_W, 10, 11),
                 "cancel on bad free entry");

    // A new order takes the handle one cycle ahead of the cancel
    clear_logs();
    queue_msgs[1].push_back(order_msg(MSG_NEW, 1, 0, 6, '0));
    @(posedge clk);
    queue_msgs[3].push_back(order_msg(MSG_CANCEL, 3, 0, 0, t));
    step();
    check(
        egress_log.size() == 1 && rsp_log.size() == 1 &&
          rsp_log[0].rsp.rsp.reason == RSN_UNKNOWN_ORDER,
        $sformatf(
        "cancel behind the new order taking its handle: %0d egress, %0d responses%s",
        egress_log.size(),
        rsp_log.size(),
        rsp_log.size() != 0 ? $sformatf(
            ", reason %s", rsp_log[0].rsp.rsp.reason.name()
        ) : ""
        ));
    t2 = (egress_log.size() != 0) ? egress_log[0].entry.msg.token : '0;
    check(t2.handle == t.handle, $sformatf(
          "new order took handle %0d, expected %0d", t2.handle, t.handle));
    expect_no_event("cancel behind the new order taking its handle");
  endtask

  // Slot table layout
  function automatic logic [255:0] slot_view(int slot, int position, int open_buy);
    logic [255:0] d;
    d = '0;
    d[31:0] = 32'd100000;
    d[63:32] = 32'd100000;
    d[95:64] = 32'(position);
    d[127:96] = 32'(open_buy);
    d[164:160] = 5'(slot_account(slot));
    d[187:176] = 12'(slot_symbol(slot));
    return d;
  endfunction

  // A single flip in a slot word is corrected and written back by the next operation on it
  task automatic slot_single_flip();
    pl_table_rsp_t rsp;
    pl_token_t t;
    int slot;
    int held;
    slot = 6;
    $display("pl_lane_ecc_tb: single flip in a slot word, planted by a slot write");
    table_command(TABLE_SLOT, 0, 0, slot, '0, rsp);
    held = int'(rsp.rdata[127:96]);
    arm(MEM_SLOT, slot % 2, slot / 2, 120, -1);
    table_command(TABLE_SLOT, 1, 0, slot, slot_view(slot, 0, 0), rsp);
    check(!rsp.error && done_log[slot%2].size() == 1, "slot write over a flip");
    new_order(7, slot, 5, t);
    expect_event(slot % 2, 3'b001, 3'b000, MEM_SLOT, 0, '0, "new order on corrected slot");
    table_command(TABLE_SLOT, 0, 0, slot, '0, rsp);
    check(!rsp.error && !rsp.mem_error && rsp.rdata == slot_view(slot, 0, held + 5),
          $sformatf("read of slot after the new order: %h", rsp.rdata));
    expect_no_event("read of slot after the new order");
  endtask

  // A double flip in a slot word: orders on it are rejected, records and unwinds of good
  // entries change everything but the slot word, and a repair restores it
  task automatic slot_double_flip();
    pl_table_rsp_t rsp;
    pl_token_t t;
    pl_token_t t2;
    int slot;
    int account;
    int held;
    longint unsigned notional;
    logic [SYNDROME_W-1:0] syndrome;
    slot = 2;
    account = slot_account(slot);
    $display("pl_lane_ecc_tb: double flip in a slot word, planted by a slot write");

    // Start from the quantity and notional that earlier cases left held
    table_command(TABLE_SLOT, 0, 0, slot, '0, rsp);
    held = int'(rsp.rdata[127:96]);
    notional = lane_reg_open_buy[account];
    new_order(8, slot, 10, t);
    new_order(9, slot, 3, t2);
    check(lane_reg_open_buy[account] == notional + 13000,
          $sformatf("open notional before the flip: %0d", lane_reg_open_buy[account]));

    // Flip two bits of the stored short headroom, which the desk does not see
    arm(MEM_SLOT, slot % 2, slot / 2, 0, 1);
    syndrome = syndrome_of(SLOT_W_DATA, 0, 1);
    table_command(TABLE_SLOT, 1, 0, slot, slot_view(slot, 0, 0), rsp);
    check(!rsp.error && done_log[slot%2].size() == 1, "slot write over a double flip");

    expect_reject(order_msg(MSG_NEW, 10, slot, 5, '0), RSN_MEMORY_ERROR, "new order on bad slot");
    expect_event(slot % 2, 3'b000, 3'b001, MEM_SLOT, slot / 2, syndrome, "new order on bad slot");
    expect_reject(order_msg(MSG_REPLACE, 8, slot, 12, t), RSN_MEMORY_ERROR,
                  "replace on bad slot");
    expect_event(slot % 2, 3'b000, 3'b001, MEM_SLOT, slot / 2, syndrome, "replace on bad slot");
    table_command(TABLE_SLOT, 0, 0, slot, '0, rsp);
    check(rsp.error && rsp.mem_error && rsp.rdata == slot_view(slot, 0, held + 13),
          $sformatf("read of bad slot: error %b memory error %b data %h", rsp.error,
                    rsp.mem_error, rsp.rdata));
    expect_event(slot % 2, 3'b000, 3'b001, MEM_SLOT, slot / 2, syndrome, "read of bad slot");
    table_command(TABLE_SLOT, 1, 0, slot, slot_view(slot, 7, 0), rsp);
    check(rsp.error && rsp.mem_error, "write of bad slot not refused");
    expect_event(slot % 2, 3'b000, 3'b001, MEM_SLOT, slot / 2, syndrome, "write of bad slot");

    // A fill changes the entry and the account but leaves the slot word
    record(DC_FILL, t, 8, slot, 4, 4);
    check(trip_log.size() == 0, "fill on bad slot tripped");
    expect_event(slot % 2, 3'b000, 3'b001, MEM_SLOT, slot / 2, syndrome, "fill on bad slot");
    check(lane_reg_open_buy[account] == notional + 9000,
          $sformatf("open notional after the fill: %0d", lane_reg_open_buy[account]));
    table_command(TABLE_ORDER, 0, 0, t.handle, '0, rsp);
    check(!rsp.error && rsp.rdata == order_view(t, 8, slot, 10, 4, 1, 1, 0),
          $sformatf("entry after the fill on bad slot: %h", rsp.rdata));

    // An unwind of the other order frees its handle and its notional
    clear_logs();
    unwinds.push_back('{mtype: MSG_NEW, handle: t2.handle, port: 4'd9, session: 2'(9 % 4),
                        account: 5'(account), symbol: 12'(slot_symbol(slot))});
    step();
    frees[slot%2]++;
    expect_event(slot % 2, 3'b000, 3'b001, MEM_SLOT, slot / 2, syndrome, "unwind on bad slot");
    check(lane_reg_open_buy[account] == notional + 6000,
          $sformatf("open notional after the unwind: %0d", lane_reg_open_buy[account]));
    table_command(TABLE_ORDER, 0, 0, t2.handle, '0, rsp);
    check(!rsp.error && rsp.rdata == {22'd0, GEN_W'(t2.generation + 1), 224'd0},
          $sformatf("entry after the unwind on bad slot: %h", rsp.rdata));

    // The repair writes every field and reads nothing
    table_command(TABLE_SLOT, 1, 1, slot, slot_view(slot, 4, held + 6), rsp);
    check(!rsp.error && !rsp.mem_error, "slot repair refused");
    expect_no_event("slot repair");
    table_command(TABLE_SLOT, 0, 0, slot, '0, rsp);
    check(!rsp.error && rsp.rdata == slot_view(slot, 4, held + 6),
          $sformatf("read of repaired slot: %h", rsp.rdata));
    new_order(10, slot, 5, t2);
    expect_no_event("new order on repaired slot");
    table_command(TABLE_SLOT, 0, 0, slot, '0, rsp);
    check(!rsp.error && rsp.rdata == slot_view(slot, 4, held + 11),
          $sformatf("read of repaired slot after a new order: %h", rsp.rdata));
  endtask

  // Scrub reads find planted errors with no other traffic, write back the single flips and
  // produce nothing but memory events and pass pulses
  task automatic scrubbing();
    pl_token_t t;
    pl_token_t t2;
    pl_table_rsp_t rsp;
    int h;
    int h2;
    int slot;
    int fixed_entry;
    int bad_entry;
    int bad_slot;
    int others;
    slot = 5;
    $display("pl_lane_ecc_tb: scrub reads over planted errors");
    new_order(11, 6, 4, t);
    h = int'(t.handle);
    arm(MEM_ENTRY, h % 2, h / 2, 30, -1);
    record(DC_ACK, t, 11, 6, 4, 0);
    check(done_log[h%2].size() == 1, "ack write not flipped");
    new_order(12, 6, 4, t2);
    h2 = int'(t2.handle);
    arm(MEM_ENTRY, h2 % 2, h2 / 2, 31, 32);
    record(DC_ACK, t2, 12, 6, 4, 0);
    check(done_log[h2%2].size() == 1, "second ack write not flipped");
    arm(MEM_SLOT, slot % 2, slot / 2, 200, 201);
    table_command(TABLE_SLOT, 1, 0, slot, slot_view(slot, 0, 0), rsp);
    check(done_log[slot%2].size() == 1, "slot write not flipped");

    // Scrub every cycle; a pass is 32 reads of each lane
    clear_logs();
    pass_log = '{default: 0};
    cfg.scrub_interval = 32'd1;
    repeat (400) @(posedge clk);
    cfg.scrub_interval = '0;
    repeat (40) @(posedge clk);
    fixed_entry = 0;
    bad_entry = 0;
    bad_slot = 0;
    others = 0;
    foreach (event_log[i]) begin
      pl_mem_event_t e;
      e = event_log[i].mem_event;
      if (event_log[i].lane == h % 2 && e.corrected == 3'b010 && e.uncorrectable == '0) begin
        fixed_entry++;
      end else if (event_log[i].lane == h2 % 2 && e.uncorrectable == 3'b010 &&
                   e.table_id == MEM_ENTRY && int'(e.index) == h2 / 2 &&
                   e.syndrome == syndrome_of(ENTRY_W, 31, 32)) begin
        bad_entry++;
      end else if (event_log[i].lane == slot % 2 && e.uncorrectable == 3'b001 &&
                   e.table_id == MEM_SLOT && int'(e.index) == slot / 2 &&
                   e.syndrome == syndrome_of(SLOT_W_DATA, 200, 201)) begin
        bad_slot++;
      end else begin
        others++;
      end
    end
    $display("pl_lane_ecc_tb: %0d and %0d scrub passes: %0d corrected entry, %0d uncorrectable entry and %0d uncorrectable slot events",
             pass_log[0], pass_log[1], fixed_entry, bad_entry, bad_slot);
    check(pass_log[0] >= 3 && pass_log[1] >= 3, "fewer than 3 scrub passes in a lane");
    check(fixed_entry == 1, $sformatf("corrected entry met %0d times, expected once", fixed_entry));
    check(bad_entry >= pass_log[h2%2] - 1 && bad_slot >= pass_log[slot%2] - 1 && others == 0,
          $sformatf("uncorrectable words met %0d and %0d times in %0d passes, %0d other events",
                    bad_entry, bad_slot, pass_log[h2%2], others));
    check(egress_log.size() == 0 && rsp_log.size() == 0 && trip_log.size() == 0 &&
          table_log.size() == 0 && unlink_log.size() == 0, "scrub reads produced output");

    // Repair what the scrub could not
    table_command(TABLE_SLOT, 1, 1, slot, slot_view(slot, 0, 0), rsp);
    check(!rsp.error, "slot repair after scrub");
    table_command(TABLE_ORDER, 0, 0, h2, '0, rsp);
    rsp.rdata[32] ^= 1'b1;
    rsp.rdata[31] ^= 1'b1;
    table_command(TABLE_ORDER, 1, 1, h2, rsp.rdata, rsp);
    check(!rsp.error, "order repair after scrub");
  endtask

  // Injection into the write of an allocation, which takes its handle from the free list
  task automatic allocation_flip();
    pl_token_t t;
    pl_token_t t2;
    int h;
    $display("pl_lane_ecc_tb: single flip in the entry a new order allocates");
    new_order(13, 1, 7, t);
    h = int'(t.handle);
    record(DC_EXCH_REJECT, t, 13, 1, 7, 0);
    frees[h%2]++;
    repeat (8) @(posedge clk);
    arm(MEM_ENTRY, h % 2, h / 2, 5, -1);
    new_order(13, 1, 7, t2);
    check(t2.handle == t.handle, $sformatf("new order took handle %0d, expected %0d", t2.handle,
                                           t.handle));
    if (egress_log.size() != 0) expect_done(h % 2, egress_log[0].cycle, "allocation write");
    expect_no_event("allocation that writes the flip");
    send(order_msg(MSG_CANCEL, 13, 0, 0, t2));
    check(egress_log.size() == 1, "cancel over the flipped allocation not sent");
    expect_event(h % 2, 3'b010, 3'b000, MEM_SLOT, 0, '0, "cancel over the flipped allocation");
  endtask

  // Repairs the specification refuses
  task automatic repair_errors();
    pl_table_rsp_t rsp;
    $display("pl_lane_ecc_tb: repairs that end with the error bit");
    table_command(TABLE_ORDER, 1, 1, HANDLE_DEPTH - 2, '0, rsp);
    check(rsp.error && !rsp.mem_error, "order repair above the never-used counter not refused");
    table_command(TABLE_SYMBOL, 1, 1, 1, '0, rsp);
    check(rsp.error && !rsp.mem_error, "symbol table repair not refused");
    table_command(TABLE_SMP, 1, 1, 1, '0, rsp);
    check(rsp.error && !rsp.mem_error, "ladder repair not refused");
    expect_no_event("refused repairs");
  endtask

  // Select cycles and sources of operations on one handle, to place forwarding cases
  longint unsigned select_log[$];
  int select_source[$];
  int select_handle = -1;

  always @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (rst_n && dut.seq_lane_valid_s0[l] && dut.seq_lane_op_s0[l].uses_handle &&
          int'(dut.seq_lane_op_s0[l].handle) == select_handle) begin
        select_log.push_back(cycle);
        select_source.push_back(int'(dut.seq_lane_op_s0[l].source));
      end
    end
  end

  int distance_seen[16];
  int forward_port = 6;

  // Two operations on one order, a record and a cancel or two fills, placed a few cycles
  // apart. The first writes the flipped word and the second meets it, through forwarding when
  // it is 4 to 7 cycles behind, else from the RAM.
  task automatic forwarded_flip(int first, int second, int offset, bit two_fills);
    pl_token_t t;
    pl_dc_rec_t fill;
    int h;
    int port;
    int distance;
    bit follower_record;
    bit via_ram;
    port = forward_port;
    forward_port = (forward_port == 15) ? 6 : forward_port + 1;
    new_order(port, 4, 9, t);
    h = int'(t.handle);
    record(DC_ACK, t, port, 4, 9, 0);
    check(trip_log.size() == 0, "ack before the forwarding case");
    arm(MEM_ENTRY, h % 2, h / 2, first, second);
    clear_logs();
    select_log.delete();
    select_source.delete();
    select_handle = h;
    fill = '{
        rtype: DC_FILL,
        session: 2'(port % 4),
        side: SIDE_BUY,
        solicited: 1'b0,
        symbol: 12'(slot_symbol(4)),
        token: t,
        price: 32'd1000,
        quantity: 32'd1,
        cum_quantity: 32'd1
    };
    if (offset < 0) begin
      queue_msgs[port%4].push_back(order_msg(MSG_CANCEL, port, 0, 0, t));
      repeat (-offset) @(posedge clk);
    end
    push_dc(fill);
    if (two_fills) begin
      fill.cum_quantity = 32'd2;
      push_dc(fill);
    end else if (offset >= 0) begin
      repeat (offset) @(posedge clk);
      queue_msgs[port%4].push_back(order_msg(MSG_CANCEL, port, 0, 0, t));
    end
    step();
    select_handle = -1;
    if (select_log.size() != 2) begin
      check(0, $sformatf("forwarding case: %0d selects on the handle", select_log.size()));
      return;
    end
    distance = int'(select_log[1] - select_log[0]);
    follower_record = select_source[1] == int'(pl_lane_pkg::SRC_DROPCOPY);
    via_ram = distance > 7;
    distance_seen[distance<15?distance : 15]++;
    check(done_log[h%2].size() == 1, "first write not flipped");
    if (second < 0) begin
      check(trip_log.size() == 0 && rsp_log.size() == 0 && egress_log.size() == int'(!two_fills),
            "operations over a corrected entry changed outcome");
      expect_event(h % 2, 3'b010, 3'b000, MEM_SLOT, 0, '0, $sformatf(
                   "follower %0d cycles behind a corrected write", distance));
    end else begin
      if (follower_record) begin
        check(trip_log.size() == 0 && egress_log.size() == int'(!two_fills) && rsp_log.size() == 0,
              $sformatf("record %0d cycles behind a bad write not discarded", distance));
      end else begin
        check(
            egress_log.size() == 0 && rsp_log.size() == 1 &&
              rsp_log[0].rsp.rsp.reason == RSN_MEMORY_ERROR,
            $sformatf("cancel %0d cycles behind a bad write not rejected MEMORY_ERROR", distance));
      end
      expect_event(h % 2, 3'b000, 3'b010, MEM_ENTRY, h / 2, via_ram ? syndrome_of(
                   ENTRY_W, first, second) : '0, $sformatf(
                   "follower %0d cycles behind a bad write", distance));
    end
  endtask

  task automatic forwarding_cases();
    $display("pl_lane_ecc_tb: flips met through forwarding and from the RAM");
    for (int offset = -3; offset <= 6; offset++) begin
      forwarded_flip(40, -1, offset, 0);
      forwarded_flip(40, 41, offset, 0);
    end
    forwarded_flip(7, -1, 0, 1);
    forwarded_flip(7, 150, 0, 1);
    for (int d = 4; d <= 8; d++) begin
      $display("pl_lane_ecc_tb: follower %0d cycles behind the flipped write: %0d cases", d,
               distance_seen[d]);
      check(distance_seen[d] != 0, $sformatf("no follower %0d cycles behind", d));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Set-up and run
  // ---------------------------------------------------------------------------

  initial begin
    cycle = 0;
    tod = 64'h2000;
    errors = 0;
    checks = 0;
    frees = '{default: 0};
    pass_log = '{default: 0};
    arb_lane_valid = '0;
    arb_lane_msg = '0;
    kill_state = '0;
    kill_lane_walked = '0;
    reg_lane_inject = '0;
    reg_lane_req_valid = 0;
    reg_lane_req = '0;
    cfg = '0;
    cfg.epoch = 24'h5A5A5;
    cfg.scrub_interval = '0;
    for (int s = 0; s < 4; s++) cfg.session_mode[s] = MODE_LIVE;
    for (int p = 0; p < 16; p++) begin
      cfg.port_rate[p]  = 17'd65536;
      cfg.port_depth[p] = 16'd8;
      cfg.port_quota[p] = 15'd8;
    end
    for (int a = 0; a < 32; a++) begin
      cfg.account_buy_limit[a] = 64'd1 << 40;
      cfg.account_sell_limit[a] = 64'd1 << 40;
      cfg.account_max_notional[a] = 64'd1 << 40;
      cfg.account_max_qty[a] = 32'd100;
      cfg.account_rate[a] = 17'd65536;
      cfg.account_depth[a] = 16'd8;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1;
    wait (init_done);
    $display("pl_lane_ecc_tb: lanes initialized at cycle %0d", cycle);

    // Slots, symbols and prices
    for (int i = 0; i < N_SLOTS; i++) begin
      logic [255:0] d;
      pl_table_rsp_t rsp;
      d = '0;
      d[31:0] = 32'd100000;
      d[63:32] = 32'd100000;
      d[164:160] = 5'(slot_account(i));
      d[187:176] = 12'(slot_symbol(i));
      table_command(TABLE_SLOT, 1, 0, i, d, rsp);
      check(!rsp.error, $sformatf("slot %0d write", i));
    end
    for (int i = 0; i < N_SLOTS / 2; i++) begin
      logic [255:0] d;
      pl_table_rsp_t rsp;
      d = '0;
      d[47:32] = 16'h4000;
      table_command(TABLE_SYMBOL, 1, 0, i, d, rsp);
      px_beats.push_back({32'(100 + i), 4'd0, 12'(i), 12'd0, 4'd1});
      px_lasts.push_back(0);
      px_beats.push_back({32'd0, 32'd1000});
      px_lasts.push_back(1);
    end
    repeat (40) @(posedge clk);

    scrubbing();
    entry_single_flip();
    entry_double_flip();
    free_entry_flip();
    free_list_double_flip();
    free_list_single_flip();
    forwarding_cases();
    allocation_ahead();
    allocation_flip();
    slot_single_flip();
    slot_double_flip();
    repair_errors();

    $display("pl_lane_ecc_tb: %0d checks, %0d failed", checks, errors);
    if (errors != 0) $fatal(1, "pl_lane_ecc_tb: FAIL (%0d errors)", errors);
    $display("pl_lane_ecc_tb: PASS");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "pl_lane_ecc_tb: FAIL, cycle watchdog");
  end

endmodule
