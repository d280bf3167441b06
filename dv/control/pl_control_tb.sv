// Control unit testbench

module pl_control_tb;
  import pl_pkg::*;

  localparam int DESK = 0;
  localparam int SAFETY = 1;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Kill path, cycles from the cause cycle to the kill state
  localparam longint unsigned MANUAL_TO_STATE = 3;
  localparam longint unsigned INPUT_TO_STATE = 2;
  localparam longint unsigned EXPIRE_TO_STATE = 2;

  // Record kinds and table depths
  localparam int KIND_TRIP = 1;
  localparam int KIND_RESET = 2;
  localparam int KIND_ARM = 3;
  localparam int SLOT_DEPTH = 8192;
  localparam int SYMBOL_DEPTH = 4096;
  localparam int ORDER_DEPTH = 16384;

  // Clock, reset and time
  logic clk;
  logic rst_n = 1'b1;
  longint unsigned cycle;
  logic init_done = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever @(posedge clk) cycle <= cycle + 1;
  end

  // Control ports
  logic [1:0] awvalid = '0;
  logic [1:0] awready;
  logic [1:0][15:0] awaddr = '0;
  logic [1:0] wvalid = '0;
  logic [1:0] wready;
  logic [1:0][31:0] wdata = '0;
  logic [1:0][3:0] wstrb = '0;
  logic [1:0] bvalid;
  logic [1:0] bready;
  logic [1:0][1:0] bresp;
  logic [1:0] arvalid = '0;
  logic [1:0] arready;
  logic [1:0][15:0] araddr = '0;
  logic [1:0] rvalid;
  logic [1:0] rready;
  logic [1:0][31:0] rdata;
  logic [1:0][1:0] rresp;

  // Unit connections
  pl_cfg_t cfg;
  logic [1:0] reg_kill_trip_valid;
  logic [1:0][SCOPE_W-1:0] reg_kill_trip_scope;
  logic [1:0] reg_kill_key_valid;
  logic [1:0][31:0] reg_kill_key;
  logic reg_kill_arm_valid;
  logic [SCOPE_W-1:0] reg_kill_arm_scope;
  logic [NUM_SCOPES-1:0][1:0] kill_reg_scope_state;
  logic [NONCE_W-1:0] kill_reg_nonce;
  logic reg_kill_ring_read;
  logic [7:0] reg_kill_ring_select;
  pl_event_t kill_reg_ring_record;
  logic [31:0] kill_reg_ring_count;
  logic [31:0] kill_reg_ring_lost;
  logic kill_reg_ring_overflow;
  logic kill_reg_walk_active;
  logic reg_lane_req_valid;
  pl_table_req_t reg_lane_req;
  logic lane_reg_req_ready;
  logic lane_reg_rsp_valid;
  pl_table_rsp_t lane_reg_rsp = '0;
  logic [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] lane_reg_open_buy = '0;
  logic [NUM_ACCOUNTS-1:0][NOTIONAL_W-1:0] lane_reg_open_sell = '0;
  logic [15:0] reg_stats_addr;
  logic [31:0] stats_reg_rdata;
  logic [1:0] reg_wdog_heartbeat;
  logic [NUM_WATCHDOGS-1:0] reg_wdog_timeout_write;
  logic [NUM_WATCHDOGS-1:0] wdog_heartbeat;
  logic [NUM_WATCHDOGS-1:0] wdog_qualify;
  logic [NUM_WATCHDOGS-1:0] wdog_kill_expire;
  logic [NUM_WATCHDOGS-1:0] wdog_kill_clear;
  pl_kill_state_t kill_state;
  logic [NUM_SESSIONS-1:0] session_inhibit;

  // Driven sources
  logic [NUM_PORTS-1:0] port_heartbeat = '0;
  logic dropcopy_heartbeat = 1'b0;
  logic refprice_heartbeat = 1'b0;
  logic [NUM_SESSIONS-1:0] echo_heartbeat = '0;
  logic [NUM_SESSIONS-1:0] echo_inflight = '0;
  logic [NUM_SESSIONS-1:0] echo_kill_trip_valid = '0;
  pl_trip_t [NUM_SESSIONS-1:0] echo_kill_trip = '0;
  logic [NUM_SESSIONS-1:0] echo_kill_clear = '1;
  logic [NUM_LANES-1:0] lane_kill_trip_valid = '0;
  pl_trip_t [NUM_LANES-1:0] lane_kill_trip = '0;
  logic [NUM_PORTS-1:0] frm_stats_accepted = '0;
  logic [NUM_PORTS-1:0] response_tvalid = '0;
  logic [NUM_PORTS-1:0] response_tready = '0;
  logic [NUM_PORTS-1:0][63:0] response_tdata = '0;
  logic [NUM_PORTS-1:0] response_tlast = '0;
  logic [NUM_SESSIONS-1:0] egress_tvalid = '0;
  logic [NUM_SESSIONS-1:0] egress_tready = '0;
  logic [NUM_SESSIONS-1:0] egress_tlast = '0;
  logic [NUM_SESSIONS-1:0] egr_stats_gate_cancel = '0;
  logic [NUM_SESSIONS-1:0] echo_stats_match = '0;
  logic [NUM_SESSIONS-1:0] echo_stats_fault = '0;
  logic [3:0] feed_pulse = '0;
  logic [NUM_LANES-1:0] lane_pulse = '0;

  // Memory protection
  pl_inject_t reg_lane_inject;
  logic [NUM_LANES-1:0] lane_reg_inject_done = '0;
  logic [NUM_LANES-1:0] lane_mem_event_valid = '0;
  pl_mem_event_t [NUM_LANES-1:0] lane_mem_event = '0;
  logic [NUM_LANES-1:0] lane_mem_scrub_pass = '0;
  logic mem_kill_trip_valid;
  pl_trip_t mem_kill_trip;
  logic mem_kill_held;

  assign wdog_heartbeat = {
    refprice_heartbeat, echo_heartbeat, dropcopy_heartbeat, reg_wdog_heartbeat, port_heartbeat
  };
  assign wdog_qualify = {1'b1, echo_inflight, 19'h7FFFF};

  pl_regfile u_regfile (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .desk_awvalid          (awvalid[DESK]),
      .desk_awready          (awready[DESK]),
      .desk_awaddr           (awaddr[DESK]),
      .desk_awprot           (3'b000),
      .desk_wvalid           (wvalid[DESK]),
      .desk_wready           (wready[DESK]),
      .desk_wdata            (wdata[DESK]),
      .desk_wstrb            (wstrb[DESK]),
      .desk_bvalid           (bvalid[DESK]),
      .desk_bready           (bready[DESK]),
      .desk_bresp            (bresp[DESK]),
      .desk_arvalid          (arvalid[DESK]),
      .desk_arready          (arready[DESK]),
      .desk_araddr           (araddr[DESK]),
      .desk_arprot           (3'b000),
      .desk_rvalid           (rvalid[DESK]),
      .desk_rready           (rready[DESK]),
      .desk_rdata            (rdata[DESK]),
      .desk_rresp            (rresp[DESK]),
      .safety_awvalid        (awvalid[SAFETY]),
      .safety_awready        (awready[SAFETY]),
      .safety_awaddr         (awaddr[SAFETY]),
      .safety_awprot         (3'b000),
      .safety_wvalid         (wvalid[SAFETY]),
      .safety_wready         (wready[SAFETY]),
      .safety_wdata          (wdata[SAFETY]),
      .safety_wstrb          (wstrb[SAFETY]),
      .safety_bvalid         (bvalid[SAFETY]),
      .safety_bready         (bready[SAFETY]),
      .safety_bresp          (bresp[SAFETY]),
      .safety_arvalid        (arvalid[SAFETY]),
      .safety_arready        (arready[SAFETY]),
      .safety_araddr         (araddr[SAFETY]),
      .safety_arprot         (3'b000),
      .safety_rvalid         (rvalid[SAFETY]),
      .safety_rready         (rready[SAFETY]),
      .safety_rdata          (rdata[SAFETY]),
      .safety_rresp          (rresp[SAFETY]),
      .cfg                   (cfg),
      .reg_kill_trip_valid   (reg_kill_trip_valid),
      .reg_kill_trip_scope   (reg_kill_trip_scope),
      .reg_kill_key_valid    (reg_kill_key_valid),
      .reg_kill_key          (reg_kill_key),
      .reg_kill_arm_valid    (reg_kill_arm_valid),
      .reg_kill_arm_scope    (reg_kill_arm_scope),
      .kill_reg_scope_state  (kill_reg_scope_state),
      .kill_reg_nonce        (kill_reg_nonce),
      .reg_kill_ring_read    (reg_kill_ring_read),
      .reg_kill_ring_select  (reg_kill_ring_select),
      .kill_reg_ring_record  (kill_reg_ring_record),
      .kill_reg_ring_count   (kill_reg_ring_count),
      .kill_reg_ring_lost    (kill_reg_ring_lost),
      .kill_reg_ring_overflow(kill_reg_ring_overflow),
      .kill_reg_walk_active  (kill_reg_walk_active),
      .reg_lane_req_valid    (reg_lane_req_valid),
      .reg_lane_req          (reg_lane_req),
      .lane_reg_req_ready    (lane_reg_req_ready),
      .lane_reg_rsp_valid    (lane_reg_rsp_valid),
      .lane_reg_rsp          (lane_reg_rsp),
      .lane_reg_open_buy     (lane_reg_open_buy),
      .lane_reg_open_sell    (lane_reg_open_sell),
      .reg_lane_inject       (reg_lane_inject),
      .lane_reg_inject_done  (lane_reg_inject_done),
      .lane_mem_event_valid  (lane_mem_event_valid),
      .lane_mem_event        (lane_mem_event),
      .lane_mem_scrub_pass   (lane_mem_scrub_pass),
      .mem_kill_trip_valid   (mem_kill_trip_valid),
      .mem_kill_trip         (mem_kill_trip),
      .mem_kill_held         (mem_kill_held),
      .reg_stats_addr        (reg_stats_addr),
      .stats_reg_rdata       (stats_reg_rdata),
      .reg_wdog_heartbeat    (reg_wdog_heartbeat),
      .reg_wdog_timeout_write(reg_wdog_timeout_write)
  );

  pl_kill u_kill (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tod                 (64'(cycle)),
      .init_done           (init_done),
      .cfg                 (cfg),
      .reg_kill_trip_valid (reg_kill_trip_valid),
      .reg_kill_trip_scope (reg_kill_trip_scope),
      .reg_kill_key_valid  (reg_kill_key_valid),
      .reg_kill_key        (reg_kill_key),
      .reg_kill_arm_valid  (reg_kill_arm_valid),
      .reg_kill_arm_scope  (reg_kill_arm_scope),
      .echo_kill_trip_valid(echo_kill_trip_valid),
      .echo_kill_trip      (echo_kill_trip),
      .echo_kill_clear     (echo_kill_clear),
      .lane_kill_trip_valid(lane_kill_trip_valid),
      .lane_kill_trip      (lane_kill_trip),
      .mem_kill_trip_valid (mem_kill_trip_valid),
      .mem_kill_trip       (mem_kill_trip),
      .mem_kill_held       (mem_kill_held),
      .wdog_kill_expire    (wdog_kill_expire),
      .wdog_kill_clear     (wdog_kill_clear),
      .kill_state          (kill_state),
      .kill_reg_scope_state(kill_reg_scope_state),
      .kill_reg_nonce      (kill_reg_nonce),
      .reg_kill_ring_read  (reg_kill_ring_read),
      .reg_kill_ring_select(reg_kill_ring_select),
      .kill_reg_ring_record(kill_reg_ring_record),
      .kill_reg_ring_count (kill_reg_ring_count),
      .kill_reg_ring_lost  (kill_reg_ring_lost),
      .kill_reg_ring_overflow(kill_reg_ring_overflow),
      .lane_kill_handle_count('0),
      .egr_kill_unwind_idle(1'b1),
      .kill_lane_walk_valid(),
      .kill_lane_walk_handle(),
      .lane_kill_walk_ready(1'b1),
      .kill_lane_walked    (),
      .lane_kill_walk_done (1'b0),
      .lane_kill_walk_left (1'b0),
      .lane_kill_walk_sent (1'b0),
      .lane_kill_walk_session('0),
      .egr_kill_gate_done  ('0),
      .kill_reg_walk_active(kill_reg_walk_active),
      .session_inhibit     (session_inhibit)
  );

  pl_watchdog u_watchdog (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .wdog_heartbeat        (wdog_heartbeat),
      .wdog_qualify          (wdog_qualify),
      .reg_wdog_timeout_write(reg_wdog_timeout_write),
      .wdog_kill_expire      (wdog_kill_expire),
      .wdog_kill_clear       (wdog_kill_clear)
  );

  pl_stats u_stats (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .frm_stats_accepted     (frm_stats_accepted),
      .response_tvalid        (response_tvalid),
      .response_tready        (response_tready),
      .response_tdata         (response_tdata),
      .response_tlast         (response_tlast),
      .egress_tvalid          (egress_tvalid),
      .egress_tready          (egress_tready),
      .egress_tlast           (egress_tlast),
      .egr_stats_gate_cancel  (egr_stats_gate_cancel),
      .echo_stats_match       (echo_stats_match),
      .echo_stats_fault       (echo_stats_fault),
      .lane_stats_dc_applied  (feed_pulse[0]),
      .lane_stats_dc_discarded(feed_pulse[1]),
      .lane_stats_px_applied  (feed_pulse[2]),
      .lane_stats_px_gap      (feed_pulse[3]),
      .lane_stats_operation   (lane_pulse),
      .lane_stats_paired      (&lane_pulse),
      .reg_stats_addr         (reg_stats_addr),
      .stats_reg_rdata        (stats_reg_rdata)
  );

  // Response backpressure, changed at the rising edge so the bench samples it settled
  bit random_ready = 1'b0;

  always @(posedge clk) begin
    bready <= random_ready ? 2'($urandom_range(0, 3)) : 2'b11;
    rready <= random_ready ? 2'($urandom_range(0, 3)) : 2'b11;
  end

  // Reference model of the kill controller state
  typedef struct {
    int kind;
    int cause;
    int scope;
    longint unsigned detail;
    longint unsigned tod;
  } record_t;

  int model_state[NUM_SCOPES];
  int unsigned model_nonce;
  record_t model_records[$];
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("[%0d] FAIL: %s", cycle, message);
    end
  endfunction

  function automatic void model_trip(int scope, pl_cause_e cause, logic [31:0] detail,
                                     longint unsigned tod);
    record_t record;
    model_state[scope] = 1;
    record.kind = KIND_TRIP;
    record.cause = int'(cause);
    record.scope = scope;
    record.detail = 64'(detail);
    record.tod = tod;
    model_records.push_back(record);
  endfunction

  function automatic void model_record(int kind, int scope, logic [31:0] detail,
                                       longint unsigned tod);
    record_t record;
    record.kind = kind;
    record.cause = 0;
    record.scope = scope;
    record.detail = 64'(detail);
    record.tod = tod;
    model_records.push_back(record);
  endfunction

  // Outcome of the last write on each port
  logic [1:0] last_resp[2];
  longint unsigned last_accept[2];

  // Cycle helpers; the bench drives and samples at the falling edge
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // AXI4-Lite write. It leaves the response and the cycle the later of AW and W was
  // taken in last_resp and last_accept.
  task automatic axi_write(input int port, input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input int data_delay = 0,
                           input int addr_delay = 0);
    bit aw_done = 0;
    bit w_done = 0;
    int waited = 0;
    @(negedge clk);
    while (!(aw_done && w_done)) begin
      bit aw_fire;
      bit w_fire;
      if (!aw_done && waited >= addr_delay) begin
        awvalid[port] = 1'b1;
        awaddr[port]  = addr;
      end
      if (!w_done && waited >= data_delay) begin
        wvalid[port] = 1'b1;
        wdata[port]  = data;
        wstrb[port]  = strb;
      end
      aw_fire = awvalid[port] && awready[port];
      w_fire  = wvalid[port] && wready[port];
      if (aw_fire) aw_done = 1;
      if (w_fire) w_done = 1;
      if (aw_done && w_done) last_accept[port] = cycle;
      @(negedge clk);
      waited++;
      if (aw_fire) awvalid[port] = 1'b0;
      if (w_fire) wvalid[port] = 1'b0;
    end
    while (!(bvalid[port] && bready[port])) @(negedge clk);
    last_resp[port] = bresp[port];
  endtask

  task automatic axi_read(input int port, input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    arvalid[port] = 1'b1;
    araddr[port]  = addr;
    while (!arready[port]) @(negedge clk);
    @(negedge clk);
    arvalid[port] = 1'b0;
    while (!(rvalid[port] && rready[port])) @(negedge clk);
    data = rdata[port];
    resp = rresp[port];
  endtask

  task automatic write_ok(input int port, input logic [15:0] addr, input logic [31:0] data);
    axi_write(port, addr, data);
    check(last_resp[port] == OKAY, $sformatf(
          "write 0x%04h from port %0d got %0d", addr, port, last_resp[port]));
  endtask

  task automatic write_expect(input int port, input logic [15:0] addr, input logic [31:0] data,
                              input logic [1:0] expected);
    axi_write(port, addr, data);
    check(
        last_resp[port] == expected, $sformatf(
        "write 0x%04h from port %0d: resp %0d, expected %0d", addr, port, last_resp[port], expected
        ));
  endtask

  task automatic read_expect(input int port, input logic [15:0] addr, input logic [31:0] expected,
                             input logic [1:0] expected_resp = OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(port, addr, data, resp);
    check(data == expected && resp == expected_resp, $sformatf(
          "read 0x%04h port %0d: 0x%08h/%0d, expected 0x%08h/%0d",
          addr,
          port,
          data,
          resp,
          expected,
          expected_resp
          ));
  endtask

  task automatic read_word(input int port, input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(port, addr, data, resp);
    check(resp == OKAY, $sformatf("read 0x%04h port %0d got resp %0d", addr, port, resp));
  endtask

  // Wait for a kill state bit to rise and return the cycle it is first seen
  task automatic watch_scope(input int scope, input longint unsigned limit,
                             output longint unsigned seen);
    logic [NUM_SCOPES-1:0] tripped;
    if (scope < 0 || scope >= NUM_SCOPES) $fatal(1, "watch_scope: no scope %0d", scope);
    seen = 0;
    for (longint unsigned i = 0; i < limit; i++) begin
      tripped = {
        kill_state.global_tripped,
        kill_state.session_tripped,
        kill_state.account_tripped,
        kill_state.port_tripped
      };
      if (tripped[scope]) begin
        seen = cycle;
        return;
      end
      @(negedge clk);
    end
  endtask

  // Compare every scope state and the nonce with the model
  task automatic check_states(string where);
    logic [31:0] word;
    logic [NUM_SCOPES-1:0] tripped;
    logic [NUM_SCOPES-1:0] cancel_only;
    read_expect(SAFETY, REG_NONCE, model_nonce);
    for (int k = 0; k < 4; k++) begin
      logic [31:0] expected = '0;
      for (int i = 0; i < 16; i++) begin
        if (16 * k + i < NUM_SCOPES) expected[2*i+:2] = 2'(model_state[16*k+i]);
      end
      read_word(DESK, REG_SCOPE_STATE + 16'(4 * k), word);
      check(word == expected, $sformatf(
            "%s: scope state word %0d 0x%08h, expected 0x%08h", where, k, word, expected));
    end
    // The kill state has settled by the time the register reads return
    tripped = {
      kill_state.global_tripped,
      kill_state.session_tripped,
      kill_state.account_tripped,
      kill_state.port_tripped
    };
    cancel_only = {
      kill_state.global_cancel_only,
      kill_state.session_cancel_only,
      kill_state.account_cancel_only,
      kill_state.port_cancel_only
    };
    for (int i = 0; i < NUM_SCOPES; i++) begin
      check(tripped[i] == (model_state[i] == 1) && cancel_only[i] == (model_state[i] == 2),
            $sformatf("%s: kill state of scope %0d, expected state %0d", where, i, model_state[i]));
    end
  endtask

  // Read ring record n and compare with the model
  task automatic check_record(int port, int n);
    logic [31:0] words[4];
    record_t expected;
    expected = model_records[n];
    write_ok(port, REG_RING_BASE + 16'h4, 32'(n % 256));
    for (int w = 0; w < 4; w++) read_word(port, REG_RING_BASE + 16'h10 + 16'(4 * w), words[w]);
    check(
        words[0][7:0] == 8'(n) && words[0][13:8] == 6'(expected.scope)
          && words[0][23:16] == 8'(expected.cause) && words[0][31:24] == 8'(expected.kind)
          && words[1] == 32'(expected.detail) && {words[3], words[2]} == expected.tod,
        $sformatf(
        "record %0d: kind %0d cause %0d scope %0d detail 0x%0h time %0d serial %0d; expected kind %0d cause %0d scope %0d detail 0x%0h time %0d",
        n,
        words[0][31:24],
        words[0][23:16],
        words[0][13:8],
        words[1],
        {
          words[3], words[2]
        },
        words[0][7:0],
        expected.kind,
        expected.cause,
        expected.scope,
        expected.detail,
        expected.tod
        ));
  endtask

  task automatic check_ring(string where);
    logic [31:0] count;
    read_word(DESK, REG_RING_BASE, count);
    check(count == 32'(model_records.size()), $sformatf(
          "%s: ring count %0d, expected %0d", where, count, model_records.size()));
  endtask

  // Two-key reset helper: both keys, one after the other
  task automatic send_keys(int scope, int unsigned nonce, int gap);
    if (scope < 0 || scope > 255 || nonce >= 32'h100_0000) $fatal(1, "send_keys: bad key");
    write_ok(DESK, REG_RESET_KEY, {8'(scope), 24'(nonce)});
    wait_cycles(gap);
    write_ok(SAFETY, REG_RESET_KEY, {8'(scope), 24'(nonce)});
    wait_cycles(4);
  endtask

  // Keys whose accept cycles are exactly gap cycles apart
  task automatic keys_apart(int scope, int gap);
    if (scope < 0 || scope > 255) $fatal(1, "keys_apart: bad scope %0d", scope);
    fork
      axi_write(DESK, REG_RESET_KEY, {8'(scope), 24'(model_nonce)});
      begin
        wait_cycles(gap);
        axi_write(SAFETY, REG_RESET_KEY, {8'(scope), 24'(model_nonce)});
      end
    join
    check(last_resp[DESK] == OKAY && last_resp[SAFETY] == OKAY, "key write refused");
    check(last_accept[SAFETY] == last_accept[DESK] + longint'(gap), $sformatf(
          "keys accepted %0d cycles apart, wanted %0d", last_accept[SAFETY] - last_accept[DESK], gap
          ));
    wait_cycles(4);
  endtask

  // Lane model for table commands
  typedef struct {
    longint unsigned due;
    pl_table_req_t   request;
  } lane_job_t;

  lane_job_t lane_jobs[$];
  pl_table_req_t lane_seen[$];
  bit lane_random_ready = 1'b1;
  int lane_delay = 3;

  // Index whose word the lane model meets uncorrectable, on a read or a write other than a repair
  int lane_bad_index = -1;

  function automatic logic [TABLE_DATA_W-1:0] table_pattern(int table_id, int index);
    logic [TABLE_DATA_W-1:0] data;
    for (int w = 0; w < 8; w++) data[32*w+:32] = 32'(index * 8 + w) ^ (32'(table_id) << 28);
    return data;
  endfunction

  function automatic int table_depth(int table_id);
    case (table_id)
      0: return SLOT_DEPTH;
      1: return SYMBOL_DEPTH;
      default: return ORDER_DEPTH;
    endcase
  endfunction

  // Ready for this cycle is chosen first, so the take below matches the unit's handshake
  initial begin
    lane_reg_req_ready = 1'b0;
    lane_reg_rsp_valid = 1'b0;
    forever begin
      @(negedge clk);
      lane_reg_rsp_valid = 1'b0;
      if (rst_n) begin
        lane_reg_req_ready = lane_random_ready ? 1'($urandom_range(0, 1)) : 1'b1;
        if (reg_lane_req_valid && lane_reg_req_ready) begin
          lane_job_t job;
          job.due = cycle + longint'(lane_delay) + longint'($urandom_range(0, 12));
          job.request = reg_lane_req;
          lane_jobs.push_back(job);
          lane_seen.push_back(reg_lane_req);
        end
        if (lane_jobs.size() != 0 && lane_jobs[0].due <= cycle) begin
          lane_job_t job;
          job = lane_jobs.pop_front();
          lane_reg_rsp_valid = 1'b1;
          lane_reg_rsp.requester = job.request.requester;
          lane_reg_rsp.error = 32'(job.request.index) >= table_depth(int'(job.request.table_id));
          lane_reg_rsp.mem_error = int'(job.request.index) == lane_bad_index &&
              !job.request.repair && !lane_reg_rsp.error;
          lane_reg_rsp.error = lane_reg_rsp.error || lane_reg_rsp.mem_error;
          lane_reg_rsp.rdata = job.request.write ? '0 :
              table_pattern(int'(job.request.table_id), int'(job.request.index));
        end
      end
    end
  end

  // Tests

  task automatic test_reset_values();
    $display("[%0d] test: reset values", cycle);
    check(session_inhibit == '1, "session_inhibit low before init done");
    read_expect(DESK, REG_ID, BLOCK_ID);
    read_expect(SAFETY, REG_VERSION, BLOCK_VERSION);
    read_expect(DESK, REG_STATUS, 32'h0);
    for (int s = 0; s < NUM_SESSIONS; s++) read_expect(DESK, REG_SESSION_MODE + 16'(4 * s), 2);
    read_expect(SAFETY, REG_KILL_ACTION, 0);
    read_expect(SAFETY, REG_KILL_ACTION + 16'h4, 0);
    read_expect(DESK, REG_RESET_WINDOW, 0);
    read_expect(DESK, REG_WATCHDOG_BASE + 16'h5c, 0);
    read_expect(DESK, REG_PORT_BASE + 16'h20 * 7 + 16'h14, 0);
    read_expect(DESK, REG_ACCOUNT_BASE + 16'h40 * 31 + 16'h24, 0);
    read_expect(DESK, REG_TABLE_CMD, 0);
    read_expect(SAFETY, REG_ERROR_ADDR, 0);
    read_expect(DESK, REG_RING_BASE, 0);
    for (int w = 0; w < 4; w++) read_expect(SAFETY, REG_RING_BASE + 16'h10 + 16'(4 * w), 0);
    read_expect(DESK, REG_PORT_STATS_BASE + 16'h20 * 15 + 16'hC, 0);
    read_expect(SAFETY, REG_PORT_STATS_BASE + 16'h20 * 15 + 16'h14, 0);
    read_expect(SAFETY, REG_SMP_ACCOUNTS, 0);
    check(cfg.smp_accounts == '0, "cfg.smp_accounts not 0 after reset");
    check(cfg.session_mode == {NUM_SESSIONS{MODE_INHIBITED}}, "cfg session modes not inhibited");
    check_states("reset");
    init_done = 1'b1;
    wait_cycles(2);
    read_expect(SAFETY, REG_STATUS, 32'h1);
    check(session_inhibit == '0, "session_inhibit high after init with no trip");
  endtask

  task automatic test_epoch();
    $display("[%0d] test: token epoch, and session modes before it", cycle);
    // No session leaves inhibited before the epoch is written
    write_expect(DESK, REG_SESSION_MODE, 32'd0, SLVERR);
    read_expect(DESK, REG_ERROR_ADDR, 32'(REG_SESSION_MODE));
    write_expect(DESK, REG_SESSION_MODE + 16'h4, 32'd1, SLVERR);
    write_expect(DESK, REG_SESSION_MODE + 16'h8, 32'h4, SLVERR);
    read_expect(SAFETY, REG_SESSION_MODE + 16'h4, 2);
    check(cfg.session_mode == {NUM_SESSIONS{MODE_INHIBITED}}, "session enabled before the epoch");
    write_ok(DESK, REG_SESSION_MODE + 16'hC, 32'd3);
    read_expect(SAFETY, REG_SESSION_MODE + 16'hC, 3);
    write_ok(DESK, REG_SESSION_MODE + 16'hC, 32'd2);

    // Only the desk writes the epoch, and it reads as zero
    write_expect(SAFETY, REG_EPOCH, 32'h00AB_CDEF, SLVERR);
    read_expect(SAFETY, REG_ERROR_ADDR, 32'(REG_EPOCH));
    read_expect(SAFETY, REG_STATUS, 32'h1);
    check(cfg.epoch == '0, "epoch taken from the safety port");
    write_ok(DESK, REG_EPOCH, 32'hFFAB_CDEF);
    check(cfg.epoch == 24'hAB_CDEF, "cfg.epoch not written");
    read_expect(SAFETY, REG_STATUS, 32'h11);
    read_expect(DESK, REG_EPOCH, 0);

    // A second write is refused and changes nothing
    write_expect(DESK, REG_EPOCH, 32'h0000_1234, SLVERR);
    read_expect(DESK, REG_ERROR_ADDR, 32'(REG_EPOCH));
    check(cfg.epoch == 24'hAB_CDEF, "second epoch write took effect");

    // Sessions can now be enabled
    write_ok(DESK, REG_SESSION_MODE, 32'd0);
    write_ok(DESK, REG_SESSION_MODE + 16'h4, 32'd1);
    check(cfg.session_mode[0] == MODE_LIVE && cfg.session_mode[1] == MODE_CANCEL_ONLY,
          "session modes refused after the epoch");
    write_ok(DESK, REG_SESSION_MODE, 32'd2);
    write_ok(DESK, REG_SESSION_MODE + 16'h4, 32'd2);

    // The lost record count is read only
    read_expect(SAFETY, REG_RING_BASE + 16'h8, 0);
    write_expect(DESK, REG_RING_BASE + 16'h8, 32'h1, SLVERR);
  endtask

  // Self-match participation: the new value is in cfg from the cycle bvalid rises
  task automatic test_smp_accounts();
    logic [31:0] value;
    logic [31:0] before_rise;
    logic [31:0] at_rise;
    value = $urandom() | 32'h1;
    fork
      write_ok(DESK, REG_SMP_ACCOUNTS, value);
      begin
        logic [31:0] previous;
        previous = cfg.smp_accounts;
        @(negedge clk);
        while (!bvalid[DESK]) begin
          previous = cfg.smp_accounts;
          @(negedge clk);
        end
        before_rise = previous;
        at_rise = cfg.smp_accounts;
      end
    join
    check(before_rise == '0 && at_rise == value, $sformatf(
          "cfg.smp_accounts 0x%08h before bvalid and 0x%08h with it, wanted 0 and 0x%08h",
          before_rise, at_rise, value));
    read_expect(SAFETY, REG_SMP_ACCOUNTS, value);
    write_expect(SAFETY, REG_SMP_ACCOUNTS, 32'h0, SLVERR);
    read_expect(DESK, REG_SMP_ACCOUNTS, value);
    check(cfg.smp_accounts == value, "cfg.smp_accounts changed by a safety write");
    write_ok(DESK, REG_SMP_ACCOUNTS, 32'h0);
    check(cfg.smp_accounts == '0, "cfg.smp_accounts not cleared");
  endtask

  task automatic test_config();
    logic [31:0] value;
    $display("[%0d] test: configuration registers", cycle);
    // Port block words and their widths
    for (int p = 0; p < NUM_PORTS; p += 5) begin
      int widths[6] = '{4, 17, 16, 17, 16, 15};
      for (int w = 0; w < 6; w++) begin
        value = $urandom();
        write_ok(DESK, REG_PORT_BASE + 16'(32 * p + 4 * w), value);
        read_expect(SAFETY, REG_PORT_BASE + 16'(32 * p + 4 * w),
                    value & ((32'h1 << widths[w]) - 1));
        if (w == 1) check(cfg.port_rate[p] == value[16:0], "cfg.port_rate");
        if (w == 5) check(cfg.port_quota[p] == value[14:0], "cfg.port_quota");
      end
    end
    // Account block, 64-bit halves
    value = $urandom();
    write_ok(DESK, REG_ACCOUNT_BASE + 16'h40 * 9 + 16'h04, value);
    write_ok(DESK, REG_ACCOUNT_BASE + 16'h40 * 9 + 16'h00, 32'h1234_5678);
    check(cfg.account_buy_limit[9] == {value, 32'h1234_5678}, "cfg.account_buy_limit");
    write_ok(DESK, REG_ACCOUNT_BASE + 16'h40 * 9 + 16'h18, 32'hCAFE_0001);
    check(cfg.account_max_qty[9] == 32'hCAFE_0001, "cfg.account_max_qty");
    read_expect(DESK, REG_ACCOUNT_BASE + 16'h40 * 9 + 16'h04, value);
    // Every account word, on a few accounts
    for (int acct = 0; acct < NUM_ACCOUNTS; acct += 7) begin
      int widths[10] = '{32, 32, 32, 32, 32, 32, 32, 17, 16, 3};
      logic [31:0] words[10];
      for (int w = 0; w < 10; w++) begin
        words[w] = $urandom();
        write_ok(DESK, REG_ACCOUNT_BASE + 16'(64 * acct + 4 * w), words[w]);
      end
      for (int w = 0; w < 10; w++) begin
        logic [31:0] mask = widths[w] == 32 ? '1 : (32'h1 << widths[w]) - 1;
        read_expect(w % 2, REG_ACCOUNT_BASE + 16'(64 * acct + 4 * w), words[w] & mask);
      end
      check(
          cfg.account_buy_limit[acct] == {words[1], words[0]}
            && cfg.account_sell_limit[acct] == {words[3], words[2]}
            && cfg.account_max_notional[acct] == {words[5], words[4]}
            && cfg.account_max_qty[acct] == words[6] && cfg.account_rate[acct] == words[7][16:0]
            && cfg.account_depth[acct] == words[8][15:0]
            && cfg.account_tenant[acct] == words[9][2:0],
          $sformatf("cfg of account %0d", acct));
    end
    // Timeouts
    for (int r = 0; r < 4; r++) begin
      logic [15:0] addr = REG_RESET_WINDOW + 16'(4 * r);
      logic [31:0] timeout_value = $urandom();
      write_ok(DESK, addr, timeout_value);
      read_expect(SAFETY, addr, timeout_value);
    end
    check(cfg.reset_window != 0 || cfg.echo_timeout != 0, "timeouts not written");
    write_ok(DESK, REG_RESET_WINDOW, 32'd0);
    write_ok(DESK, REG_ACK_TIMEOUT, 32'd0);
    write_ok(DESK, REG_WALK_TIMEOUT, 32'd0);
    // Per-port copies read back on their own port
    write_ok(DESK, REG_TABLE_INDEX, 32'hFFFF_1234);
    write_ok(SAFETY, REG_TABLE_INDEX, 32'd99);
    read_expect(DESK, REG_TABLE_INDEX, 32'h1234);
    read_expect(SAFETY, REG_TABLE_INDEX, 32'd99);
    write_ok(DESK, REG_RING_BASE + 16'h4, 32'h0000_01A5);
    read_expect(DESK, REG_RING_BASE + 16'h4, 32'hA5);
    read_expect(SAFETY, REG_RING_BASE + 16'h4, 32'h0);
    write_ok(DESK, REG_RING_BASE + 16'h4, 32'h0);
    // Timeouts, modes, actions
    write_ok(DESK, REG_ECHO_TIMEOUT, 32'd777);
    check(cfg.echo_timeout == 777, "cfg.echo_timeout");
    write_ok(DESK, REG_SESSION_MODE + 16'h8, 32'd0);
    check(cfg.session_mode[2] == MODE_LIVE, "cfg.session_mode[2]");
    write_ok(DESK, REG_SESSION_MODE + 16'hC, 32'd3);
    read_expect(SAFETY, REG_SESSION_MODE + 16'hC, 3);
    write_ok(DESK, REG_KILL_ACTION + 16'h4, 32'hFFFF_FFFF);
    read_expect(DESK, REG_KILL_ACTION + 16'h4, 32'h001F_FFFF);
    check(cfg.kill_action == {21'h1F_FFFF, 32'h0}, "cfg.kill_action");
    write_ok(DESK, REG_KILL_ACTION + 16'h4, 32'h0);
    test_smp_accounts();
    // Access errors and the error address
    write_expect(SAFETY, REG_PORT_BASE + 16'h4, 32'h1, SLVERR);
    read_expect(SAFETY, REG_ERROR_ADDR, 32'(REG_PORT_BASE + 16'h4));
    read_expect(DESK, REG_ERROR_ADDR, 32'(REG_RING_BASE + 16'h8));
    write_expect(SAFETY, REG_ARM, 32'd3, SLVERR);
    write_expect(DESK, REG_ID, 32'h1, SLVERR);
    write_expect(DESK, REG_NONCE, 32'h1, SLVERR);
    write_expect(DESK, REG_ACCOUNT_BASE + 16'h28, 32'h1, SLVERR);
    write_expect(DESK, REG_PORT_STATS_BASE, 32'h1, SLVERR);
    write_expect(DESK, 16'h2000, 32'h1, SLVERR);
    read_expect(DESK, REG_ERROR_ADDR, 32'h2000);
    read_expect(DESK, 16'h3FFC, 0, SLVERR);
    read_expect(DESK, REG_ERROR_ADDR, 32'h3FFC);
    read_expect(DESK, REG_PORT_BASE + 16'h18, 0, SLVERR);
    read_expect(DESK, REG_ACCOUNT_BASE + 16'h38, 0, SLVERR);
    read_expect(DESK, REG_WATCHDOG_BASE + 16'h60, 0, SLVERR);
    begin
      logic [31:0] old;
      read_word(SAFETY, REG_PORT_BASE + 16'h4, old);
      axi_write(DESK, REG_PORT_BASE + 16'h4, 32'h1FFFF, 4'h3);
      check(last_resp[DESK] == SLVERR, "partial strobe accepted");
      read_expect(DESK, REG_PORT_BASE + 16'h4, old);
      // Data late, then address late
      axi_write(DESK, REG_PORT_BASE + 16'h8, 32'h0000_BEEF, 4'hF, 3);
      check(last_resp[DESK] == OKAY && cfg.port_depth[0] == 16'hBEEF, "late write data");
      axi_write(DESK, REG_PORT_BASE + 16'h8, 32'h0000_CAFE, 4'hF, 0, 2);
      check(last_resp[DESK] == OKAY && cfg.port_depth[0] == 16'hCAFE, "late write address");
    end
    write_expect(DESK, REG_TRIP, 32'd53, SLVERR);
    write_expect(SAFETY, REG_RESET_KEY, {8'd60, 24'd0}, SLVERR);
    write_expect(DESK, REG_ARM, 32'd200, SLVERR);
    // Write-only registers read as zero
    read_expect(SAFETY, REG_TRIP, 0);
    read_expect(DESK, REG_HEARTBEAT, 0);
  endtask

  task automatic test_tenant();
    $display("[%0d] test: tenant windows and open notional", cycle);
    write_ok(DESK, REG_ACCOUNT_BASE + 16'h40 * 3 + 16'h24, 32'd5);
    write_ok(DESK, REG_ACCOUNT_BASE + 16'h40 * 3 + 16'h18, 32'd4321);
    read_expect(SAFETY, REG_TENANT_BASE + 16'h800 * 5 + 16'h40 * 3 + 16'h18, 32'd4321);
    read_expect(SAFETY, REG_TENANT_BASE + 16'h800 * 4 + 16'h40 * 3 + 16'h18, 0, SLVERR);
    read_expect(DESK, REG_TENANT_BASE + 16'h800 * 0 + 16'h40 * 4 + 16'h24, 0);
    write_expect(DESK, REG_TENANT_BASE + 16'h800 * 5 + 16'h40 * 3 + 16'h18, 32'd1, SLVERR);
    // The low word captures the high word for the same port only
    lane_reg_open_buy[3]  = 64'h0000_0011_0000_0022;
    lane_reg_open_sell[3] = 64'h0000_0033_0000_0044;
    read_expect(DESK, REG_ACCOUNT_BASE + 16'h40 * 3 + 16'h28, 32'h22);
    lane_reg_open_buy[3] = 64'h0000_0099_0000_0088;
    read_expect(DESK, REG_ACCOUNT_BASE + 16'h40 * 3 + 16'h2C, 32'h11);
    read_expect(SAFETY, REG_ACCOUNT_BASE + 16'h40 * 3 + 16'h2C, 32'h0);
    read_expect(SAFETY, REG_TENANT_BASE + 16'h800 * 5 + 16'h40 * 3 + 16'h30, 32'h44);
    read_expect(SAFETY, REG_TENANT_BASE + 16'h800 * 5 + 16'h40 * 3 + 16'h34, 32'h33);
  endtask

  task automatic test_manual_trip();
    longint unsigned seen;
    $display("[%0d] test: manual trip timing and record", cycle);
    fork
      axi_write(DESK, REG_TRIP, 32'd5);
      watch_scope(5, 40, seen);
    join
    check(last_resp[DESK] == OKAY, "trip write refused");
    check(seen == last_accept[DESK] + MANUAL_TO_STATE, $sformatf(
          "port scope 5 closed at cycle %0d, write accepted at %0d", seen, last_accept[DESK]));
    model_trip(5, CAUSE_MANUAL_DESK, 0, last_accept[DESK] + 2);
    model_nonce++;
    read_expect(SAFETY, REG_STATUS, 32'h13);
    check_states("manual trip");
    check_ring("manual trip");
    check_record(SAFETY, 0);
    // The next entry has not been written since reset and reads as zero
    write_ok(DESK, REG_RING_BASE + 16'h4, 32'd1);
    for (int w = 0; w < 4; w++) read_expect(DESK, REG_RING_BASE + 16'h10 + 16'(4 * w), 0);
    // A trip from the safety port, of an account scope
    fork
      axi_write(SAFETY, REG_TRIP, 32'(SCOPE_ACCOUNT_BASE + 7));
      watch_scope(SCOPE_ACCOUNT_BASE + 7, 40, seen);
    join
    check(seen == last_accept[SAFETY] + MANUAL_TO_STATE, "account scope closed late");
    model_trip(SCOPE_ACCOUNT_BASE + 7, CAUSE_MANUAL_SAFETY, 0, last_accept[SAFETY] + 2);
    model_nonce++;
    check_states("safety trip");
    check_record(DESK, 1);
    // Both ports in the same cycle: both applied, one nonce step, desk record first
    begin
      fork
        axi_write(DESK, REG_TRIP, 32'(SCOPE_GLOBAL));
        axi_write(SAFETY, REG_TRIP, 32'd9);
      join
      check(
          last_accept[DESK] == last_accept[SAFETY] && last_resp[DESK] == OKAY
          && last_resp[SAFETY] == OKAY,
          "same-cycle trips not accepted together");
      model_trip(SCOPE_GLOBAL, CAUSE_MANUAL_DESK, 0, last_accept[DESK] + 2);
      model_trip(9, CAUSE_MANUAL_SAFETY, 0, last_accept[DESK] + 2);
      model_nonce++;
    end
    wait_cycles(4);
    check(session_inhibit == '1, "global trip did not raise every session inhibit");
    check_states("same-cycle trips");
    check_ring("same-cycle trips");
    check_record(DESK, 2);
    check_record(SAFETY, 3);
  endtask

  task automatic full_reset(int scope, int gap);
    send_keys(scope, model_nonce, gap);
    model_state[scope] = 2;
    model_record(KIND_RESET, scope, model_nonce, 0);
    model_nonce++;
  endtask

  task automatic test_two_key();
    $display("[%0d] test: two-key reset and arm", cycle);
    write_ok(DESK, REG_RESET_WINDOW, 32'd12);
    // A desk key with a wrong nonce is discarded and the safety key stays held
    write_ok(SAFETY, REG_RESET_KEY, {8'd5, 24'(model_nonce)});
    write_ok(DESK, REG_RESET_KEY, {8'd5, 24'(model_nonce + 1)});
    check(kill_state.port_tripped[5], "reset with a wrong desk nonce");
    write_ok(DESK, REG_RESET_KEY, {8'd5, 24'(model_nonce)});
    wait_cycles(4);
    model_state[5] = 2;
    model_record(KIND_RESET, 5, model_nonce, 0);
    model_nonce++;
    check_states("after reset");
    check(kill_state.port_cancel_only[5] && !kill_state.port_tripped[5],
          "kill state of port 5 not cancel-only");
    // Arm from the desk
    write_ok(DESK, REG_ARM, 32'd5);
    wait_cycles(3);
    model_state[5] = 0;
    model_record(KIND_ARM, 5, 0, 0);
    check_states("after arm");
    // Arm of a tripped scope does nothing and writes no record
    write_ok(DESK, REG_ARM, 32'd9);
    check_states("arm of tripped");
    check_ring("arm of tripped");
    // Keys outside the window
    write_ok(DESK, REG_RESET_KEY, {8'd9, 24'(model_nonce)});
    wait_cycles(20);
    write_ok(SAFETY, REG_RESET_KEY, {8'd9, 24'(model_nonce)});
    wait_cycles(3);
    check_states("keys outside window");
    // Keys for different scopes
    write_ok(DESK, REG_RESET_KEY, {8'd9, 24'(model_nonce)});
    write_ok(SAFETY, REG_RESET_KEY, {8'(SCOPE_GLOBAL), 24'(model_nonce)});
    wait_cycles(3);
    check_states("keys for different scopes");
    // Window 0: same cycle only
    write_ok(DESK, REG_RESET_WINDOW, 32'd0);
    send_keys(9, model_nonce, 0);
    check_states("window 0, keys apart");
    begin
      fork
        axi_write(DESK, REG_RESET_KEY, {8'd9, 24'(model_nonce)});
        axi_write(SAFETY, REG_RESET_KEY, {8'd9, 24'(model_nonce)});
      join
      check(
          last_accept[DESK] == last_accept[SAFETY] && last_resp[DESK] == OKAY
          && last_resp[SAFETY] == OKAY,
          "same-cycle keys not accepted together");
      model_state[9] = 2;
      model_record(KIND_RESET, 9, model_nonce, 0);
      model_nonce++;
    end
    wait_cycles(3);
    check_states("window 0, same cycle");
    // Window edge: one cycle late is refused, exactly reset_window cycles apart is accepted
    write_ok(DESK, REG_RESET_WINDOW, 32'd12);
    keys_apart(SCOPE_ACCOUNT_BASE + 7, 13);
    check_states("keys one cycle outside the window");
    keys_apart(SCOPE_ACCOUNT_BASE + 7, 12);
    model_state[SCOPE_ACCOUNT_BASE+7] = 2;
    model_record(KIND_RESET, SCOPE_ACCOUNT_BASE + 7, model_nonce, 0);
    model_nonce++;
    check_states("keys at the window edge");
  endtask

  task automatic test_trip_wins();
    $display("[%0d] test: a trip in the cycle of the second key", cycle);
    write_ok(SAFETY, REG_RESET_KEY, {8'(SCOPE_GLOBAL), 24'(model_nonce)});
    fork
      axi_write(DESK, REG_RESET_KEY, {8'(SCOPE_GLOBAL), 24'(model_nonce)});
      axi_write(SAFETY, REG_TRIP, 32'd20);
    join
    check(
        last_accept[DESK] == last_accept[SAFETY] && last_resp[DESK] == OKAY
          && last_resp[SAFETY] == OKAY,
        "key and trip not accepted together");
    model_trip(20, CAUSE_MANUAL_SAFETY, 0, last_accept[DESK] + 2);
    model_nonce++;
    wait_cycles(3);
    check_states("trip wins");
    check_ring("trip wins");
    // Keys were cleared: one new key alone does nothing
    write_ok(DESK, REG_RESET_KEY, {8'(SCOPE_GLOBAL), 24'(model_nonce)});
    wait_cycles(3);
    check_states("keys cleared by the trip");
    // A trip of another scope between the keys also drops the held key
    write_ok(SAFETY, REG_RESET_KEY, {8'(SCOPE_GLOBAL), 24'(model_nonce)});
    lane_trip_at(0, CAUSE_DC_UNKNOWN_TOKEN, 32'h55);
    write_ok(DESK, REG_RESET_KEY, {8'(SCOPE_GLOBAL), 24'(model_nonce)});
    wait_cycles(3);
    check_states("held key dropped by a trip");
    // Then a clean pair works
    full_reset(SCOPE_GLOBAL, 2);
    check_states("global reset");
    check(session_inhibit == '0, "session_inhibit still high after the global reset");
  endtask

  // Drive one lane trip and update the model
  task automatic lane_trip_at(int scope, pl_cause_e cause, logic [31:0] detail);
    longint unsigned start;
    longint unsigned seen;
    bit was_tripped;
    @(negedge clk);
    lane_kill_trip_valid[0] = 1'b1;
    lane_kill_trip[0].scope = SCOPE_W'(scope);
    lane_kill_trip[0].cause = cause;
    lane_kill_trip[0].detail = detail;
    was_tripped = model_state[scope] == 1;
    model_trip(scope, cause, detail, cycle + 1);
    model_nonce++;
    start = cycle;
    @(negedge clk);
    lane_kill_trip_valid = '0;
    if (!was_tripped) begin
      watch_scope(scope, 10, seen);
      check(seen == start + INPUT_TO_STATE, $sformatf(
            "lane trip of scope %0d at cycle %0d closed it at %0d", scope, start, seen));
    end
  endtask

  task automatic test_causes();
    longint unsigned start;
    longint unsigned seen;
    longint unsigned timeout;
    $display("[%0d] test: watchdog and echo causes", cycle);
    // Port watchdog: heartbeat in the expiry cycle prevents it
    timeout = 10;
    write_ok(DESK, REG_WATCHDOG_BASE + 16'(4 * 2), 32'(timeout));
    @(negedge clk);
    port_heartbeat[2] = 1'b1;
    start = cycle;
    @(negedge clk);
    port_heartbeat[2] = 1'b0;
    wait_cycles(int'(timeout));
    check(cycle == start + timeout + 1, "bench timing");
    port_heartbeat[2] = 1'b1;
    @(negedge clk);
    port_heartbeat[2] = 1'b0;
    start = cycle - 1;
    watch_scope(2, 40, seen);
    check(seen == start + timeout + 1 + 1 + EXPIRE_TO_STATE, $sformatf(
          "port watchdog closed scope at %0d, heartbeat at %0d", seen, start));
    model_trip(2, CAUSE_WDOG_PORT, 2, start + timeout + 1 + 2);
    model_nonce++;
    wait_cycles(3);
    check_states("port watchdog");
    // Cause holds until the heartbeat
    send_keys(2, model_nonce, 1);
    check_states("port watchdog cause held");
    @(negedge clk);
    port_heartbeat[2] = 1'b1;
    @(negedge clk);
    port_heartbeat[2] = 1'b0;
    write_ok(DESK, REG_WATCHDOG_BASE + 16'(4 * 2), 32'd0);
    full_reset(2, 1);
    check_states("port watchdog reset");
    // Safety watchdog closes the global scope, the heartbeat register clears it
    write_ok(DESK, REG_WATCHDOG_BASE + 16'(4 * 17), 32'd30);
    begin
      axi_write(SAFETY, REG_HEARTBEAT, 32'd0);
      watch_scope(SCOPE_GLOBAL, 100, seen);
      check(seen == last_accept[SAFETY] + 1 + 30 + 1 + 1 + EXPIRE_TO_STATE, $sformatf(
            "safety watchdog closed global at %0d, heartbeat write accepted at %0d",
            seen,
            last_accept[SAFETY]
            ));
      model_trip(SCOPE_GLOBAL, CAUSE_WDOG_SAFETY, 17, last_accept[SAFETY] + 1 + 30 + 1 + 2);
      model_nonce++;
    end
    wait_cycles(3);
    send_keys(SCOPE_GLOBAL, model_nonce, 1);
    check_states("safety watchdog cause held");
    write_ok(SAFETY, REG_HEARTBEAT, 32'd0);
    write_ok(DESK, REG_WATCHDOG_BASE + 16'(4 * 17), 32'd0);
    full_reset(SCOPE_GLOBAL, 1);
    check_states("safety watchdog reset");
    // Echo watchdog counts only while messages are in flight
    write_ok(DESK, REG_WATCHDOG_BASE + 16'(4 * 20), 32'd5);
    wait_cycles(30);
    check(!kill_state.session_tripped[1], "echo watchdog expired with nothing in flight");
    echo_inflight[1] = 1'b1;
    start = cycle;
    watch_scope(SCOPE_SESSION_BASE + 1, 40, seen);
    check(seen == start + 5 + 1 + EXPIRE_TO_STATE, $sformatf(
          "echo watchdog closed session 1 at %0d, in flight from %0d", seen, start));
    model_trip(SCOPE_SESSION_BASE + 1, CAUSE_WDOG_ECHO, 20, start + 5 + 2);
    model_nonce++;
    echo_inflight[1] = 1'b0;
    // Echo comparator cause on the same session, cleared later
    @(negedge clk);
    echo_kill_trip_valid[1] = 1'b1;
    echo_kill_trip[1].scope = SCOPE_W'(SCOPE_SESSION_BASE + 1);
    echo_kill_trip[1].cause = CAUSE_ECHO_MISMATCH;
    echo_kill_trip[1].detail = 32'hABCD_1234;
    echo_kill_clear[1] = 1'b0;
    model_trip(SCOPE_SESSION_BASE + 1, CAUSE_ECHO_MISMATCH, 32'hABCD_1234, cycle + 1);
    model_nonce++;
    @(negedge clk);
    echo_kill_trip_valid[1] = 1'b0;
    echo_heartbeat[1] = 1'b1;
    @(negedge clk);
    echo_heartbeat[1] = 1'b0;
    wait_cycles(3);
    send_keys(SCOPE_SESSION_BASE + 1, model_nonce, 1);
    check_states("echo cause held");
    echo_kill_clear[1] = 1'b1;
    full_reset(SCOPE_SESSION_BASE + 1, 1);
    write_ok(DESK, REG_WATCHDOG_BASE + 16'(4 * 20), 32'd0);
    check_states("echo reset");
    check_ring("causes");
  endtask

  task automatic test_burst();
    int first;
    $display("[%0d] test: many records in one cycle", cycle);
    first = model_records.size();
    // Both manual trips, every echo and both lanes in one cycle, then four more busy cycles
    fork
      axi_write(DESK, REG_TRIP, 32'd30);
      axi_write(SAFETY, REG_TRIP, 32'd31);
      begin
        while (reg_kill_trip_valid != 2'b11) @(negedge clk);
        for (int c = 0; c < 5; c++) begin
          for (int s = 0; s < NUM_SESSIONS; s++) begin
            echo_kill_trip_valid[s] = 1'b1;
            echo_kill_trip[s].scope = SCOPE_W'(SCOPE_SESSION_BASE + s);
            echo_kill_trip[s].cause = pl_cause_e'(32'(CAUSE_ECHO_MISMATCH) + (c + s) % 3);
            echo_kill_trip[s].detail = 32'(c * 16 + s);
            echo_kill_clear[s] = 1'b0;
          end
          lane_kill_trip_valid     = '1;
          lane_kill_trip[0].scope  = SCOPE_W'(SCOPE_ACCOUNT_BASE + c);
          lane_kill_trip[0].cause  = CAUSE_DC_OVERFILL;
          lane_kill_trip[0].detail = 32'(1000 + c);
          lane_kill_trip[1].scope  = SCOPE_W'(SCOPE_ACCOUNT_BASE + 8 + c);
          lane_kill_trip[1].cause  = CAUSE_DC_ACK_DEADLINE;
          lane_kill_trip[1].detail = 32'(3000 + c);
          if (c == 0) begin
            model_trip(30, CAUSE_MANUAL_DESK, 0, cycle + 1);
            model_trip(31, CAUSE_MANUAL_SAFETY, 0, cycle + 1);
          end
          for (int s = 0; s < NUM_SESSIONS; s++) begin
            model_trip(SCOPE_SESSION_BASE + s, pl_cause_e'(32'(CAUSE_ECHO_MISMATCH) + (c + s) % 3),
                       c * 16 + s, cycle + 1);
          end
          model_trip(SCOPE_ACCOUNT_BASE + c, CAUSE_DC_OVERFILL, 1000 + c, cycle + 1);
          model_trip(SCOPE_ACCOUNT_BASE + 8 + c, CAUSE_DC_ACK_DEADLINE, 3000 + c, cycle + 1);
          model_nonce++;
          @(negedge clk);
        end
        echo_kill_trip_valid = '0;
        lane_kill_trip_valid = '0;
      end
    join
    wait_cycles(60);
    check_ring("burst");
    check_states("burst");
    for (int n = first; n < model_records.size(); n++) check_record(n % 2, n);
    echo_kill_clear = '1;
  endtask

  task automatic test_ring_wrap();
    $display("[%0d] test: ring wrap with back-to-back lane trips", cycle);
    for (int i = 0; i < 300; i++) begin
      @(negedge clk);
      lane_kill_trip_valid[0]  = 1'b1;
      lane_kill_trip[0].scope  = SCOPE_W'(SCOPE_ACCOUNT_BASE + i % NUM_ACCOUNTS);
      lane_kill_trip[0].cause  = CAUSE_DC_FIELD_MISMATCH;
      lane_kill_trip[0].detail = 32'(i);
      model_trip(SCOPE_ACCOUNT_BASE + i % NUM_ACCOUNTS, CAUSE_DC_FIELD_MISMATCH, i, cycle + 1);
      model_nonce++;
    end
    @(negedge clk);
    lane_kill_trip_valid = '0;
    wait_cycles(20);
    check_ring("wrap");
    check_states("wrap");
    // The newest 256 records are readable, each at its own index
    for (int n = model_records.size() - 256; n < model_records.size(); n += 37) begin
      check_record(n % 2, n);
    end
    check_record(DESK, model_records.size() - 1);
    check_record(SAFETY, model_records.size() - 256);
  endtask

  // Five records a cycle for 14 cycles, against a queue of 8 cycles that drains one record a cycle
  task automatic test_ring_overflow();
    localparam int QUEUE_CYCLES = 8;
    int queue_left[$];
    int first;
    int lost;
    logic [31:0] status;
    $display("[%0d] test: event ring overflow", cycle);
    wait_cycles(40);
    first = model_records.size();
    lost = 0;
    for (int c = 0; c < 14 || queue_left.size() != 0; c++) begin
      bit leaves = 0;
      int start = model_records.size();
      @(negedge clk);
      echo_kill_trip_valid = '0;
      lane_kill_trip_valid = '0;
      if (c < 14) begin
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          echo_kill_trip_valid[s] = 1'b1;
          echo_kill_trip[s].scope = SCOPE_W'(SCOPE_SESSION_BASE + s);
          echo_kill_trip[s].cause = CAUSE_ECHO_EXTRA;
          echo_kill_trip[s].detail = 32'(c * 16 + s);
          echo_kill_clear[s] = 1'b0;
          model_trip(SCOPE_SESSION_BASE + s, CAUSE_ECHO_EXTRA, c * 16 + s, cycle + 1);
        end
        lane_kill_trip_valid[0]  = 1'b1;
        lane_kill_trip[0].scope  = SCOPE_W'(SCOPE_ACCOUNT_BASE + c);
        lane_kill_trip[0].cause  = CAUSE_DC_OVERFILL;
        lane_kill_trip[0].detail = 32'(2000 + c);
        model_trip(SCOPE_ACCOUNT_BASE + c, CAUSE_DC_OVERFILL, 2000 + c, cycle + 1);
        model_nonce++;
      end

      // The queue model: the head writes one record, and a full queue that nothing leaves drops
      if (queue_left.size() != 0) begin
        queue_left[0]--;
        leaves = queue_left[0] == 0;
      end
      if (model_records.size() != start) begin
        if (queue_left.size() == QUEUE_CYCLES && !leaves) begin
          lost += model_records.size() - start;
          while (model_records.size() != start) void'(model_records.pop_back());
        end else begin
          queue_left.push_back(model_records.size() - start);
        end
      end
      if (leaves) void'(queue_left.pop_front());
    end
    @(negedge clk);
    echo_kill_trip_valid = '0;
    lane_kill_trip_valid = '0;
    wait_cycles(20);
    echo_kill_clear = '1;

    // The lost count and flag, the written records in order, and the kill state untouched
    check(lost > 0, "the burst lost no record");
    read_expect(DESK, REG_RING_BASE + 16'h8, 32'(lost));
    read_word(SAFETY, REG_STATUS, status);
    check(status[3] == 1'b1, "STATUS[3] not set after an overflow");
    check_ring("overflow");
    check_states("overflow");
    for (int n = first; n < model_records.size(); n++) check_record(n % 2, n);
    $display("[%0d] test: event ring overflow lost %0d records", cycle, lost);
  endtask

  task automatic test_tables();
    logic [31:0] word;
    pl_table_req_t request;
    $display("[%0d] test: table commands", cycle);
    lane_seen.delete();
    // Desk read of a symbol entry
    write_ok(DESK, REG_TABLE_INDEX, 32'd77);
    write_ok(DESK, REG_TABLE_CMD, 32'h101);
    do read_word(DESK, REG_TABLE_CMD, word); while (word[8]);
    check(word[9] == 1'b0 && word[1:0] == 2'd1, $sformatf("symbol read ended 0x%08h", word));
    for (int w = 0; w < 8; w++)
      read_expect(DESK, REG_TABLE_DATA + 16'(4 * w), table_pattern(1, 77) [32*w+:32]);
    check(lane_seen.size() == 1 && lane_seen[0].requester == 1'b0 && lane_seen[0].index == 77,
          "symbol read request");
    // Desk write of a slot entry carries TABLE_DATA
    for (int w = 0; w < 8; w++) write_ok(DESK, REG_TABLE_DATA + 16'(4 * w), 32'(w * 3 + 1));
    write_ok(DESK, REG_TABLE_INDEX, 32'd9000);
    write_ok(DESK, REG_TABLE_CMD, 32'h110);
    do read_word(DESK, REG_TABLE_CMD, word); while (word[8]);
    check(word[9] == 1'b1, "slot write past the table did not end with error");
    request = lane_seen[lane_seen.size()-1];
    check(
        request.requester == 1'b0 && request.write && request.table_id == TABLE_SLOT && request.index == 9000
          && request.wdata[63:32] == 32'd4,
        "slot write request fields");
    read_expect(DESK, REG_TABLE_DATA + 16'h4, 32'd4);
    // Safety writes end in error without reaching the lane
    begin
      int seen_before = lane_seen.size();
      write_ok(SAFETY, REG_TABLE_CMD, 32'h110);
      read_expect(SAFETY, REG_TABLE_CMD, 32'h210);
      check(lane_seen.size() == seen_before, "safety table write reached the lane");
    end
    // Ladder reads reach the lane like any other table
    begin
      int seen_before = lane_seen.size();
      write_ok(DESK, REG_TABLE_INDEX, 32'h2005);
      write_ok(DESK, REG_TABLE_CMD, 32'h103);
      do read_word(DESK, REG_TABLE_CMD, word); while (word[8]);
      check(word == 32'h3, $sformatf("ladder read ended 0x%08h", word));
      check(lane_seen.size() == seen_before + 1 &&
            lane_seen[seen_before].table_id == TABLE_SMP &&
            lane_seen[seen_before].index == 14'h2005 && !lane_seen[seen_before].write,
            "ladder read request fields");
      read_expect(DESK, REG_TABLE_DATA + 16'h4, table_pattern(3, 'h2005) [63:32]);
    end
    // Both ports start in one cycle: desk first; registers locked while busy
    lane_random_ready = 1'b0;
    lane_delay = 40;
    begin
      int seen_before = lane_seen.size();
      write_ok(SAFETY, REG_TABLE_INDEX, 32'd5);
      write_ok(DESK, REG_TABLE_INDEX, 32'd6);
      fork
        axi_write(DESK, REG_TABLE_CMD, 32'h102);
        axi_write(SAFETY, REG_TABLE_CMD, 32'h100);
      join
      check(
          last_accept[DESK] == last_accept[SAFETY] && last_resp[DESK] == OKAY
          && last_resp[SAFETY] == OKAY,
          "table commands not accepted together");
      write_expect(SAFETY, REG_TABLE_DATA, 32'h1, SLVERR);
      write_expect(DESK, REG_TABLE_INDEX, 32'h1, SLVERR);
      do read_word(DESK, REG_TABLE_CMD, word); while (word[8]);
      do read_word(SAFETY, REG_TABLE_CMD, word); while (word[8]);
      check(
          lane_seen.size() == seen_before + 2 && lane_seen[seen_before].requester == 1'b0
            && lane_seen[seen_before+1].requester == 1'b1,
          "desk command not first");
      read_expect(SAFETY, REG_TABLE_DATA + 16'h1C, table_pattern(0, 5) [255:224]);
      read_expect(DESK, REG_TABLE_DATA, table_pattern(2, 6) [31:0]);
    end
    lane_random_ready = 1'b1;
    lane_delay = 3;
  endtask

  task automatic test_stats();
    int accepted[NUM_PORTS];
    int acks[NUM_PORTS];
    int rejects[NUM_PORTS];
    int killed[NUM_PORTS];
    int self_match[NUM_PORTS];
    int self_match_depth[NUM_PORTS];
    int sent[NUM_SESSIONS];
    int gates[NUM_SESSIONS];
    int matched[NUM_SESSIONS];
    int faults[NUM_SESSIONS];
    int feeds[4];
    int lane_ops[NUM_LANES + 1];
    $display("[%0d] test: statistics", cycle);
    foreach (accepted[p]) begin
      accepted[p] = 0;
      acks[p] = 0;
      rejects[p] = 0;
      killed[p] = 0;
      self_match[p] = 0;
      self_match_depth[p] = 0;
    end
    foreach (sent[s]) begin
      sent[s] = 0;
      gates[s] = 0;
      matched[s] = 0;
      faults[s] = 0;
    end
    foreach (feeds[i]) feeds[i] = 0;
    foreach (lane_ops[i]) lane_ops[i] = 0;
    // Random traffic on every tap; a response beat counts at its last beat
    begin
      bit [NUM_PORTS-1:0] second;
      int kind[NUM_PORTS];
      second = '0;
      for (int c = 0; c < 400; c++) begin
        @(negedge clk);
        for (int p = 0; p < NUM_PORTS; p++) begin
          frm_stats_accepted[p] = 1'($urandom_range(0, 3) == 0);
          if (frm_stats_accepted[p]) accepted[p]++;
          response_tvalid[p] = 1'($urandom_range(0, 1));
          response_tready[p] = 1'($urandom_range(0, 2) != 0);
          response_tlast[p]  = second[p];
          if (!second[p]) begin
            kind[p] = $urandom_range(0, 4);
            response_tdata[p] = '0;
            response_tdata[p][3:0] = kind[p] == 0 ? 4'd1 : 4'd2;
            case (kind[p])
              2: response_tdata[p][15:8] = 8'h10;
              3: response_tdata[p][15:8] = 8'h2B;
              4: response_tdata[p][15:8] = 8'h2C;
              default: response_tdata[p][15:8] = 8'h27;
            endcase
          end else begin
            response_tdata[p] = 64'(c);
          end
          if (response_tvalid[p] && response_tready[p]) begin
            if (second[p]) begin
              if (kind[p] == 0) acks[p]++;
              else rejects[p]++;
              if (kind[p] == 2) killed[p]++;
              if (kind[p] == 3) self_match[p]++;
              if (kind[p] == 4) self_match_depth[p]++;
            end
            second[p] = !second[p];
          end
        end
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          egress_tvalid[s] = 1'($urandom_range(0, 1));
          egress_tready[s] = 1'($urandom_range(0, 1));
          egress_tlast[s]  = 1'($urandom_range(0, 1));
          if (egress_tvalid[s] && egress_tready[s] && egress_tlast[s]) sent[s]++;
          egr_stats_gate_cancel[s] = 1'($urandom_range(0, 4) == 0);
          echo_stats_match[s] = 1'($urandom_range(0, 2) == 0);
          echo_stats_fault[s] = 1'($urandom_range(0, 9) == 0);
          gates[s] += int'(egr_stats_gate_cancel[s]);
          matched[s] += int'(echo_stats_match[s]);
          faults[s] += int'(echo_stats_fault[s]);
        end
        for (int i = 0; i < 4; i++) begin
          feed_pulse[i] = 1'($urandom_range(0, 3) == 0);
          feeds[i] += int'(feed_pulse[i]);
        end
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          lane_pulse[lane] = 1'($urandom_range(0, 2) != 0);
          lane_ops[lane] += int'(lane_pulse[lane]);
        end
        lane_ops[NUM_LANES] += int'(&lane_pulse);
      end
      @(negedge clk);
      frm_stats_accepted = '0;
      response_tvalid = '0;
      egress_tvalid = '0;
      egr_stats_gate_cancel = '0;
      echo_stats_match = '0;
      echo_stats_fault = '0;
      feed_pulse = '0;
      lane_pulse = '0;
    end
    wait_cycles(4);
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_expect(p % 2, REG_PORT_STATS_BASE + 16'(32 * p), 32'(accepted[p]));
      read_expect(p % 2, REG_PORT_STATS_BASE + 16'(32 * p + 4), 32'(acks[p]));
      read_expect(p % 2, REG_PORT_STATS_BASE + 16'(32 * p + 8), 32'(rejects[p]));
      read_expect(p % 2, REG_PORT_STATS_BASE + 16'(32 * p + 12), 32'(killed[p]));
      read_expect(p % 2, REG_PORT_STATS_BASE + 16'(32 * p + 16), 32'(self_match[p]));
      read_expect(p % 2, REG_PORT_STATS_BASE + 16'(32 * p + 20), 32'(self_match_depth[p]));
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      read_expect(s % 2, REG_SESSION_STATS_BASE + 16'(32 * s), 32'(sent[s]));
      read_expect(s % 2, REG_SESSION_STATS_BASE + 16'(32 * s + 4), 32'(matched[s]));
      read_expect(s % 2, REG_SESSION_STATS_BASE + 16'(32 * s + 8), 32'(faults[s]));
      read_expect(s % 2, REG_SESSION_STATS_BASE + 16'(32 * s + 12), 32'(gates[s]));
    end
    for (int i = 0; i < 4; i++) read_expect(DESK, 16'h1280 + 16'(4 * i), 32'(feeds[i]));
    for (int i = 0; i <= NUM_LANES; i++) begin
      read_expect(i % 2, 16'h1290 + 16'(4 * i), 32'(lane_ops[i]));
    end
    read_expect(DESK, 16'h129C, 0, SLVERR);
    read_expect(DESK, REG_PORT_STATS_BASE + 16'h18, 0, SLVERR);
    read_expect(SAFETY, REG_PORT_STATS_BASE + 16'h3C, 0, SLVERR);
    read_expect(DESK, REG_SESSION_STATS_BASE + 16'h10, 0, SLVERR);
    // Both ports reading counters in the same cycle
    fork
      read_expect(DESK, REG_SESSION_STATS_BASE + 16'h60, 32'(sent[3]));
      read_expect(SAFETY, REG_PORT_STATS_BASE + 16'h1E0, 32'(accepted[15]));
    join
  endtask

  task automatic test_backpressure();
    logic [31:0] expected[NUM_WATCHDOGS];
    $display("[%0d] test: stalled responses and reordered address and data", cycle);
    random_ready = 1'b1;
    for (int i = 0; i < NUM_WATCHDOGS; i++) begin
      expected[i] = $urandom();
      axi_write(DESK, REG_WATCHDOG_BASE + 16'(4 * i), expected[i], 4'hF, $urandom_range(0, 3),
                $urandom_range(0, 3));
      check(last_resp[DESK] == OKAY, "stalled write refused");
    end
    fork
      for (int i = 0; i < NUM_WATCHDOGS; i += 2) begin
        read_expect(DESK, REG_WATCHDOG_BASE + 16'(4 * i), expected[i]);
      end
      for (int i = 1; i < NUM_WATCHDOGS; i += 2) begin
        read_expect(SAFETY, REG_WATCHDOG_BASE + 16'(4 * i), expected[i]);
      end
      for (int i = 0; i < 8; i++) write_expect(SAFETY, REG_PORT_BASE, 32'h1, SLVERR);
    join
    // Turn every watchdog off again before time runs out on them
    random_ready = 1'b0;
    for (int i = 0; i < NUM_WATCHDOGS; i++) write_ok(DESK, REG_WATCHDOG_BASE + 16'(4 * i), 0);
    wait_cycles(2);
    for (int i = 0; i < NUM_SCOPES; i++) begin
      if (model_state[i] == 1 && i < SCOPE_ACCOUNT_BASE) begin
        check(kill_state.port_tripped[i], "port scope lost its trip");
      end
    end
    // Any watchdog that expired meanwhile tripped its scope; fold that into the model
    begin
      int count;
      logic [31:0] word;
      read_word(DESK, REG_RING_BASE, word);
      count = int'(word);
      while (model_records.size() < count) begin
        record_t record;
        logic [31:0] words[4];
        int n = model_records.size();
        write_ok(DESK, REG_RING_BASE + 16'h4, 32'(n % 256));
        for (int w = 0; w < 4; w++) read_word(DESK, REG_RING_BASE + 16'h10 + 16'(4 * w), words[w]);
        record.kind = int'(words[0][31:24]);
        record.cause = int'(words[0][23:16]);
        record.scope = int'(words[0][13:8]);
        record.detail = longint'(words[1]);
        record.tod = {words[3], words[2]};
        check(
            record.kind == KIND_TRIP && record.cause >= CAUSE_WDOG_PORT
              && record.cause <= CAUSE_WDOG_REFPRICE,
            "unexpected record during the stall test");
        model_records.push_back(record);
        model_state[record.scope] = 1;
        model_nonce++;
      end
    end
  endtask

  task automatic test_reset_mid_traffic();
    int waited;
    $display("[%0d] test: reset in mid-traffic and an access in the first cycle after it", cycle);
    // A table command in flight, lane trips streaming, config set
    lane_delay = 30;
    write_ok(DESK, REG_SESSION_MODE, 32'd0);
    write_ok(DESK, REG_WATCHDOG_BASE, 32'd1000);
    write_ok(SAFETY, REG_TABLE_CMD, 32'h101);
    mem_load_before_reset();
    fork
      for (int i = 0; i < 6; i++) lane_trip_at(SCOPE_ACCOUNT_BASE + i, CAUSE_DC_OVERFILL, i);
      mem_events_until_reset();
    join_none
    wait_cycles(5);
    rst_n = 1'b0;
    init_done = 1'b0;
    disable fork;
    lane_kill_trip_valid = '0;
    lane_mem_event_valid = '0;
    lane_mem_scrub_pass = '0;
    lane_reg_inject_done = '0;
    mem_model_clear_counts();
    lane_jobs.delete();
    wait_cycles(3);
    // Bench model starts again from reset
    for (int i = 0; i < NUM_SCOPES; i++) model_state[i] = 0;
    model_nonce = 0;
    model_records.delete();
    lane_delay = 3;
    // Present a read in the first cycle after release
    rst_n = 1'b1;
    arvalid[DESK] = 1'b1;
    araddr[DESK] = REG_SCOPE_STATE + 16'h4;
    waited = 0;
    while (!arready[DESK]) begin
      @(negedge clk);
      waited++;
    end
    check(waited >= 1, "read accepted in the first cycle after reset");
    @(negedge clk);
    arvalid[DESK] = 1'b0;
    while (!rvalid[DESK]) @(negedge clk);
    check(rdata[DESK] == 0 && rresp[DESK] == OKAY, "scope states survived the reset");
    check(session_inhibit == '1, "session_inhibit low after reset before init");
    // Everything reads as after reset, the old ring entries included
    read_expect(DESK, REG_SESSION_MODE, 2);
    read_expect(SAFETY, REG_WATCHDOG_BASE, 0);
    read_expect(SAFETY, REG_TABLE_CMD, 0);
    read_expect(DESK, REG_RING_BASE, 0);
    for (int n = 0; n < 256; n += 51) begin
      write_ok(SAFETY, REG_RING_BASE + 16'h4, 32'(n));
      for (int w = 0; w < 4; w++) read_expect(SAFETY, REG_RING_BASE + 16'h10 + 16'(4 * w), 0);
    end
    read_expect(DESK, REG_PORT_STATS_BASE + 16'h4, 0);
    read_expect(SAFETY, REG_ERROR_ADDR, 0);
    read_expect(DESK, REG_RING_BASE + 16'h8, 0);
    read_expect(SAFETY, REG_STATUS, 0);
    mem_reset_values("reset in mid-traffic");
    check(cfg.epoch == '0, "epoch survived the reset");
    check_states("after reset");
    init_done = 1'b1;
    wait_cycles(2);
    check(session_inhibit == '0, "session_inhibit high after init");
    // The epoch must be written again before a session is enabled
    write_expect(DESK, REG_SESSION_MODE, 32'd0, SLVERR);
    write_ok(DESK, REG_EPOCH, 32'h0000_0002);
    read_expect(DESK, REG_STATUS, 32'h11);
    write_ok(DESK, REG_SESSION_MODE, 32'd0);
    check(cfg.epoch == 24'h2 && cfg.session_mode[0] == MODE_LIVE, "epoch not written after reset");
    // The unit works again
    begin
      axi_write(DESK, REG_TRIP, 32'd3);
      model_trip(3, CAUSE_MANUAL_DESK, 0, last_accept[DESK] + 2);
      model_nonce++;
    end
    check_states("trip after reset");
    check_record(SAFETY, 0);
  endtask

  `include "pl_control_mem_tests.svh"

  int seed = 1;

  initial begin
    for (int i = 0; i < NUM_SCOPES; i++) model_state[i] = 0;
    model_nonce = 0;
    mem_model_clear_counts();
    // Give reset a falling edge before the first clock edge
    #0.5 rst_n = 1'b0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("[0] seed %0d", seed);
    $display("[0] pl_control_tb: reset");
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
    test_reset_values();
    mem_reset_values("reset");
    test_epoch();
    test_config();
    test_tenant();
    test_manual_trip();
    test_two_key();
    test_trip_wins();
    test_causes();
    test_burst();
    test_ring_wrap();
    test_ring_overflow();
    test_tables();
    test_memory();
    test_stats();
    test_backpressure();
    test_reset_mid_traffic();
    check_states("end");
    check_ring("end");
    if (errors == 0) begin
      $display("[%0d] pl_control_tb: PASS (%0d checks)", cycle, checks);
      $finish;
    end else begin
      $display("[%0d] pl_control_tb: FAIL (%0d of %0d checks failed)", cycle, errors, checks);
      $fatal(1, "pl_control_tb failed");
    end
  end

  // Watchdog on the bench itself
  initial begin
    #100000;
    $fatal(1, "pl_control_tb: FAIL (timeout)");
  end

endmodule
