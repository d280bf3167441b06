// Kill controller random testbench

module pl_kill_tb;
  import pl_pkg::*;

  localparam int CYCLES = 20000;
  localparam int LATENCY = 2;
  localparam int ARMED = 0;
  localparam int TRIPPED = 1;
  localparam int CANCEL_ONLY = 2;
  localparam int KIND_TRIP = 1;
  localparam int KIND_RESET = 2;
  localparam int KIND_ARM = 3;

  logic clk;
  logic rst_n = 1'b1;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever @(posedge clk) cycle <= cycle + 1;
  end

  // Inputs, driven at the falling edge
  pl_cfg_t cfg;
  logic [1:0] trip_valid = '0;
  logic [1:0][SCOPE_W-1:0] trip_scope = '0;
  logic [1:0] key_valid = '0;
  logic [1:0][31:0] key = '0;
  logic arm_valid = 1'b0;
  logic [SCOPE_W-1:0] arm_scope = '0;
  logic [NUM_SESSIONS-1:0] echo_valid = '0;
  pl_trip_t [NUM_SESSIONS-1:0] echo_trip = '0;
  logic [NUM_SESSIONS-1:0] echo_clear = '1;
  logic [NUM_LANES-1:0] lane_valid = '0;
  pl_trip_t [NUM_LANES-1:0] lane_trip = '0;
  logic [NUM_WATCHDOGS-1:0] wdog_expire = '0;
  logic [NUM_WATCHDOGS-1:0] wdog_clear = '1;
  logic mem_valid = 1'b0;
  pl_trip_t mem_trip = '0;
  logic mem_held_next = 1'b0;
  logic mem_held = 1'b0;
  logic ring_read = 1'b0;
  logic [7:0] ring_select = '0;

  // Outputs
  pl_kill_state_t kill_state;
  logic [NUM_SCOPES-1:0][1:0] scope_state;
  logic [NONCE_W-1:0] nonce;
  pl_event_t ring_record;
  logic [31:0] ring_count;
  logic [31:0] ring_lost;
  logic ring_overflow;
  logic [NUM_SESSIONS-1:0] session_inhibit;

  // The memory error record is a register that rises with its trip at the kill controller
  always_ff @(posedge clk) mem_held <= mem_held_next;

  // Walk side: a stand-in lane that reports each read a fixed time after it takes it
  localparam int WALK_LATENCY = 10;
  logic [HANDLE_W:0] walk_count = '0;
  logic walk_ready = 1'b1;
  logic [NUM_SESSIONS-1:0] walk_no_credit = '0;
  logic [NUM_SESSIONS-1:0] walk_send = '0;
  logic [NUM_SESSIONS-1:0] gate_done = '0;
  logic walk_valid;
  logic [HANDLE_W-1:0] walk_handle;
  logic walk_active;
  logic [WALK_LATENCY-1:0] walk_pipe = '0;
  logic [WALK_LATENCY-1:0][HANDLE_W-1:0] walk_pipe_handle = '0;
  logic walk_done;
  logic [SESSION_W-1:0] walk_session;
  logic [NUM_SESSIONS-1:0] walk_sent_once = '0;

  always_ff @(posedge clk) begin
    walk_pipe <= {walk_pipe[WALK_LATENCY-2:0], walk_valid && walk_ready};
    walk_pipe_handle <= {walk_pipe_handle[WALK_LATENCY-2:0], walk_handle};
    if (walk_done && walk_send[walk_session] && !walk_no_credit[walk_session]) begin
      walk_sent_once[walk_session] <= 1'b1;
    end
  end

  // Reads taken per handle, for checking that a join reads every handle again
  localparam int COUNTED_HANDLES = 64;
  int unsigned handle_reads[COUNTED_HANDLES];

  initial foreach (handle_reads[h]) handle_reads[h] = 0;

  always @(posedge clk) begin
    if (walk_valid && walk_ready && 32'(walk_handle) < COUNTED_HANDLES) begin
      handle_reads[int'(walk_handle)] <= handle_reads[int'(walk_handle)] + 1;
    end
  end

  // A read of handle h is an order of session h mod 4
  assign walk_done = walk_pipe[WALK_LATENCY-1];
  assign walk_session = walk_pipe_handle[WALK_LATENCY-1][SESSION_W-1:0];

  pl_kill u_kill (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tod                 (64'(cycle)),
      .init_done           (1'b1),
      .cfg                 (cfg),
      .reg_kill_trip_valid (trip_valid),
      .reg_kill_trip_scope (trip_scope),
      .reg_kill_key_valid  (key_valid),
      .reg_kill_key        (key),
      .reg_kill_arm_valid  (arm_valid),
      .reg_kill_arm_scope  (arm_scope),
      .echo_kill_trip_valid(echo_valid),
      .echo_kill_trip      (echo_trip),
      .echo_kill_clear     (echo_clear),
      .lane_kill_trip_valid(lane_valid),
      .lane_kill_trip      (lane_trip),
      .mem_kill_trip_valid (mem_valid),
      .mem_kill_trip       (mem_trip),
      .mem_kill_held       (mem_held),
      .wdog_kill_expire    (wdog_expire),
      .wdog_kill_clear     (wdog_clear),
      .kill_state          (kill_state),
      .kill_reg_scope_state(scope_state),
      .kill_reg_nonce      (nonce),
      .reg_kill_ring_read  (ring_read),
      .reg_kill_ring_select(ring_select),
      .kill_reg_ring_record(ring_record),
      .kill_reg_ring_count (ring_count),
      .kill_reg_ring_lost  (ring_lost),
      .kill_reg_ring_overflow(ring_overflow),
      .lane_kill_handle_count(walk_count),
      .egr_kill_unwind_idle(1'b1),
      .kill_lane_walk_valid(walk_valid),
      .kill_lane_walk_handle(walk_handle),
      .lane_kill_walk_ready(walk_ready),
      .kill_lane_walked    (),
      .lane_kill_walk_done (walk_done),
      .lane_kill_walk_left (walk_no_credit[walk_session]),
      .lane_kill_walk_sent (walk_send[walk_session] && !walk_no_credit[walk_session] &&
                            !walk_sent_once[walk_session]),
      .lane_kill_walk_session(walk_session),
      .egr_kill_gate_done  (gate_done),
      .kill_reg_walk_active(walk_active),
      .session_inhibit     (session_inhibit)
  );

  // Reference model, written from the kill controller rules
  typedef struct {
    int kind;
    int cause;
    int scope;
    longint unsigned detail;
    longint unsigned tod;
  } record_t;

  typedef struct {
    int state[NUM_SCOPES];
    int unsigned nonce;
  } snapshot_t;

  int state[NUM_SCOPES];
  int unsigned model_nonce = 0;
  int next_window = 6;

  // Scope the keys aim at, and the trip load from 0 (none) to 3
  int target;
  int load;
  bit held_valid[2];
  int held_scope[2];
  longint unsigned held_time[2];
  record_t records[$];
  snapshot_t history[$];
  int errors = 0;
  int checks = 0;
  int resets_done = 0;
  int resets_refused = 0;
  int arms_done = 0;
  int mem_trips = 0;
  int mem_refusals = 0;
  int mem_resets = 0;

  // Event ring queue: records left to write in each queued cycle, the records written and lost
  localparam int RING_QUEUE_CYCLES = 8;
  int queue_left[$];
  record_t written[$];
  longint unsigned model_lost = 0;
  int storm_left = 0;
  int storms = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 20) $display("[%0d] FAIL: %s", cycle, message);
    end
  endfunction

  function automatic int wdog_scope(int w);
    if (w < WDOG_DESK) return SCOPE_PORT_BASE + w;
    if (w >= WDOG_ECHO_BASE && w < WDOG_REFPRICE) return SCOPE_SESSION_BASE + w - WDOG_ECHO_BASE;
    return SCOPE_GLOBAL;
  endfunction

  function automatic pl_cause_e wdog_cause(int w);
    if (w < WDOG_DESK) return CAUSE_WDOG_PORT;
    if (w >= WDOG_ECHO_BASE && w < WDOG_REFPRICE) return CAUSE_WDOG_ECHO;
    if (w == WDOG_DESK) return CAUSE_WDOG_DESK;
    if (w == WDOG_SAFETY) return CAUSE_WDOG_SAFETY;
    if (w == WDOG_DROPCOPY) return CAUSE_WDOG_DROPCOPY;
    return CAUSE_WDOG_REFPRICE;
  endfunction

  function automatic void add_record(int kind, pl_cause_e cause, int scope, logic [31:0] detail);
    record_t record;
    record.kind = kind;
    record.cause = int'(cause);
    record.scope = scope;
    record.detail = 64'(detail);
    record.tod = cycle + 1;
    records.push_back(record);
  endfunction

  // A scope's cause holds while any watchdog or echo source that closes it is unhealthy
  function automatic bit cause_clear(int scope);
    for (int w = 0; w < NUM_WATCHDOGS; w++) begin
      if (!wdog_clear[w] && wdog_scope(w) == scope) return 0;
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (!echo_clear[s] && scope == SCOPE_SESSION_BASE + s) return 0;
    end
    if (mem_held_next && scope == SCOPE_GLOBAL) return 0;
    return 1;
  endfunction

  // Apply the inputs of this cycle to the model
  function automatic void model_step();
    bit hit[NUM_SCOPES];
    bit trip_any = 0;
    bit key_now[2];
    bit live[2];
    int scope_of[2];
    bit pair;
    bit reset = 0;
    int pair_scope;
    snapshot_t snapshot;
    foreach (hit[i]) hit[i] = 0;
    for (int p = 0; p < 2; p++) begin
      if (trip_valid[p]) begin
        hit[trip_scope[p]] = 1;
        add_record(KIND_TRIP, p == 0 ? CAUSE_MANUAL_DESK : CAUSE_MANUAL_SAFETY, int'(trip_scope[p]),
                   0);
      end
    end
    for (int w = 0; w < NUM_WATCHDOGS; w++) begin
      if (wdog_expire[w]) begin
        hit[wdog_scope(w)] = 1;
        add_record(KIND_TRIP, wdog_cause(w), wdog_scope(w), 32'(w));
      end
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (echo_valid[s]) begin
        hit[echo_trip[s].scope] = 1;
        add_record(KIND_TRIP, echo_trip[s].cause, int'(echo_trip[s].scope), echo_trip[s].detail);
      end
    end
    if (mem_valid) begin
      hit[mem_trip.scope] = 1;
      add_record(KIND_TRIP, mem_trip.cause, int'(mem_trip.scope), mem_trip.detail);
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_valid[lane]) begin
        hit[lane_trip[lane].scope] = 1;
        add_record(KIND_TRIP, lane_trip[lane].cause, int'(lane_trip[lane].scope),
                   lane_trip[lane].detail);
      end
    end
    foreach (hit[i]) trip_any |= hit[i];
    // Keys against the nonce of this cycle, held keys within the window
    for (int p = 0; p < 2; p++) begin
      key_now[p] = key_valid[p] && key[p][23:0] == 24'(model_nonce) && 32'(key[p][31:24]) < NUM_SCOPES;
      live[p] = held_valid[p] && cycle - held_time[p] <= longint'(next_window);
      scope_of[p] = key_now[p] ? int'(key[p][31:24]) : held_scope[p];
    end
    pair = (key_now[0] || key_now[1]) && (key_now[0] || live[0]) && (key_now[1] || live[1])
        && scope_of[0] == scope_of[1];
    pair_scope = scope_of[0];
    if (mem_valid) mem_trips++;
    if (pair && pair_scope == SCOPE_GLOBAL && state[pair_scope] == TRIPPED && !trip_any) begin
      if (mem_held_next) mem_refusals++;
      else if (cause_clear(pair_scope)) mem_resets++;
    end
    if (pair) begin
      if (state[pair_scope] == TRIPPED && cause_clear(pair_scope) && !trip_any) begin
        reset = 1;
        resets_done++;
        add_record(KIND_RESET, CAUSE_NONE, pair_scope, model_nonce);
      end else begin
        resets_refused++;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (trip_any || pair) begin
        held_valid[p] = 0;
      end else if (key_now[p]) begin
        held_valid[p] = 1;
        held_scope[p] = int'(key[p][31:24]);
        held_time[p]  = cycle;
      end else if (!live[p]) begin
        held_valid[p] = 0;
      end
    end
    // Arm, then the new states
    if (arm_valid && 32'(arm_scope) < NUM_SCOPES && state[arm_scope] == CANCEL_ONLY && !hit[arm_scope])
    begin
      state[arm_scope] = ARMED;
      arms_done++;
      add_record(KIND_ARM, CAUSE_NONE, int'(arm_scope), 0);
    end
    if (reset) state[pair_scope] = CANCEL_ONLY;
    foreach (hit[i]) if (hit[i]) state[i] = TRIPPED;
    if (trip_any || reset) model_nonce++;
    snapshot.state = state;
    snapshot.nonce = model_nonce;
    history.push_back(snapshot);
  endfunction

  // Queue one cycle's records: the head writes one record a cycle, and a cycle that finds the
  // queue full while no queued cycle leaves loses all its records
  function automatic void ring_step(int first);
    bit leaves = 0;
    int count = records.size() - first;
    if (queue_left.size() != 0) begin
      queue_left[0]--;
      leaves = queue_left[0] == 0;
    end
    if (count != 0) begin
      if (queue_left.size() == RING_QUEUE_CYCLES && !leaves) begin
        model_lost += longint'(count);
      end else begin
        queue_left.push_back(count);
        for (int n = first; n < records.size(); n++) written.push_back(records[n]);
      end
    end
    if (leaves) void'(queue_left.pop_front());
  endfunction

  // Compare the unit with the model state of LATENCY cycles ago
  task automatic compare(snapshot_t expected);
    logic [NUM_SCOPES-1:0] tripped;
    logic [NUM_SCOPES-1:0] cancel_only;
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
      check(
          tripped[i] == (expected.state[i] == TRIPPED)
            && cancel_only[i] == (expected.state[i] == CANCEL_ONLY)
            && scope_state[i] == 2'(expected.state[i]),
          $sformatf(
          "scope %0d: tripped %b cancel-only %b, expected state %0d",
          i,
          tripped[i],
          cancel_only[i],
          expected.state[i]
          ));
    end
    check(nonce == 24'(expected.nonce), $sformatf("nonce %0d, expected %0d", nonce, expected.nonce
          ));
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      check(
          session_inhibit[s] == (expected.state[SCOPE_SESSION_BASE+s] == TRIPPED
                                   || expected.state[SCOPE_GLOBAL] == TRIPPED),
          $sformatf("session_inhibit %0d", s));
    end
  endtask

  // Pick a key that is usually right
  function automatic logic [31:0] pick_key(logic [7:0] aim);
    logic [ 7:0] scope;
    logic [23:0] value;
    scope = aim;
    value = 24'(model_nonce);
    if ($urandom_range(0, 9) >= 8) scope = 8'($urandom_range(0, NUM_SCOPES - 1));
    if ($urandom_range(0, 9) >= 8) value = value + 1'b1;
    return {scope, value};
  endfunction

  // Random inputs for one cycle
  task automatic drive();
    bit quiet = load == 0;
    if (target < 0 || target >= NUM_SCOPES) $fatal(1, "drive: no scope %0d", target);
    trip_valid  = '0;
    key_valid   = '0;
    arm_valid   = 1'b0;
    echo_valid  = '0;
    lane_valid  = '0;
    wdog_expire = '0;
    mem_valid   = 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (!quiet && $urandom_range(0, 99) < 2) begin
        trip_valid[p] = 1'b1;
        trip_scope[p] = SCOPE_W'($urandom_range(0, NUM_SCOPES - 1));
      end
      if ($urandom_range(0, 99) < 12) begin
        key_valid[p] = 1'b1;
        key[p] = pick_key(8'(target));
      end
    end
    if ($urandom_range(0, 99) < 10) begin
      arm_valid = 1'b1;
      arm_scope = $urandom_range(0, 3) == 0 ? SCOPE_W'($urandom_range(0, 63)) : SCOPE_W'(target);
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (!quiet && $urandom_range(0, 999) < 5) begin
        echo_valid[s] = 1'b1;
        echo_trip[s].scope = SCOPE_W'(SCOPE_SESSION_BASE + s);
        echo_trip[s].cause = pl_cause_e'(32'(CAUSE_ECHO_MISMATCH) + $urandom_range(0, 2));
        echo_trip[s].detail = $urandom();
        echo_clear[s] = 1'b0;
        if ($urandom_range(0, 1) == 0) target = SCOPE_SESSION_BASE + s;
      end else if (!echo_clear[s] && $urandom_range(0, 99) < 8) begin
        echo_clear[s] = 1'b1;
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!quiet && $urandom_range(0, 99) < 3 * load) begin
        lane_valid[lane] = 1'b1;
        lane_trip[lane].scope = $urandom_range(0, 1) == 0 ? SCOPE_W'(target) :
            SCOPE_W'($urandom_range(0, NUM_SCOPES - 1));
        lane_trip[lane].cause =
            pl_cause_e'($urandom_range(32'(CAUSE_DC_UNKNOWN_TOKEN), 32'(CAUSE_DC_ACK_DEADLINE)));
        lane_trip[lane].detail = $urandom();
      end
    end
    // A memory error trips global and holds its cause until the desk clears it, which can
    // come in the cycle of the next error
    if (!quiet && $urandom_range(0, 999) < 2 * load) begin
      if (!mem_held_next || $urandom_range(0, 3) == 0) begin
        mem_valid = 1'b1;
        mem_trip.cause = CAUSE_MEMORY_ERROR;
        mem_trip.scope = SCOPE_W'(SCOPE_GLOBAL);
        mem_trip.detail = $urandom() & 32'h0007_1FFF;
        mem_held_next = 1'b1;
        if ($urandom_range(0, 1) == 0) target = SCOPE_GLOBAL;
      end
    end else if (mem_held_next && $urandom_range(0, 99) < 3) begin
      mem_held_next = 1'b0;
    end
    // Now and then every watchdog expires in each of 12 cycles, more than the ring queue holds
    if (!quiet && storm_left == 0 && $urandom_range(0, 2999) == 0) begin
      storm_left = 12;
      storms++;
    end
    for (int w = 0; w < NUM_WATCHDOGS; w++) begin
      if (storm_left != 0) begin
        wdog_expire[w] = 1'b1;
        wdog_clear[w]  = 1'b0;
      end else if (!quiet && wdog_clear[w] && $urandom_range(0, 9999) < 4) begin
        wdog_expire[w] = 1'b1;
        wdog_clear[w]  = 1'b0;
        if ($urandom_range(0, 1) == 0) target = wdog_scope(w);
      end else if (!wdog_clear[w] && $urandom_range(0, 99) < 8) begin
        wdog_clear[w] = 1'b1;
      end
    end
    if (storm_left != 0) storm_left--;
    // The unit compares a key one cycle after it arrives, with the window of that cycle
    cfg.reset_window = TIMEOUT_W'(next_window);
    if ($urandom_range(0, 499) == 0) next_window = $urandom_range(0, 24);
  endtask

  // Read one ring entry through the read port
  task automatic read_ring(logic [7:0] index, output pl_event_t record);
    @(negedge clk);
    ring_read   = 1'b1;
    ring_select = 8'(index);
    @(negedge clk);
    ring_read = 1'b0;
    record = ring_record;
  endtask

  int seed = 1;

  // Trip one scope from the desk port for a cycle
  task automatic trip_scope_now(int scope);
    trip_valid[0] = 1'b1;
    trip_scope[0] = SCOPE_W'(scope);
    @(negedge clk);
    trip_valid[0] = 1'b0;
  endtask

  task automatic restart();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Walk completion per session, gate cancels leaving, inhibit-only and the walk timeout
  task automatic walk_directed();
    $display("[%0d] pl_kill_tb: directed walk", cycle);
    cfg = pl_cfg_t'('0);
    cfg.kill_action[SCOPE_SESSION_BASE+1] = 1'b1;
    walk_count = (HANDLE_W + 1)'(8);
    walk_ready = 1'b1;
    walk_no_credit = 4'b0010;
    walk_send = '0;
    restart();

    // Session 1 has no credit, so its walk never completes and its inhibit stays low
    trip_scope_now(SCOPE_SESSION_BASE + 1);
    repeat (300) @(negedge clk);
    check(scope_state[SCOPE_SESSION_BASE+1] == 2'(TRIPPED), "session 1 not tripped");
    check(walk_active, "walk not active while session 1 is left");
    check(!session_inhibit[1], "session 1 inhibited before its walk completed");

    // Credit returns and one gate cancel is written; the inhibit waits for it to leave
    walk_no_credit = '0;
    walk_send = 4'b0010;
    repeat (200) @(negedge clk);
    check(!walk_active, "walk still active after a pass that left nothing");
    check(walk_sent_once[1], "no gate cancel reported for session 1");
    check(!session_inhibit[1], "session 1 inhibited with its gate cancel still queued");
    gate_done[1] = 1'b1;
    @(negedge clk);
    gate_done[1] = 1'b0;
    repeat (3) @(negedge clk);
    check(session_inhibit[1], "session 1 not inhibited once its gate cancel left");
    check(session_inhibit == 4'b0010, "inhibit on a session that was not tripped");

    // An inhibit-only scope raises its inhibit with the scope state
    trip_scope_now(SCOPE_SESSION_BASE + 2);
    @(negedge clk);
    check(session_inhibit[2] && scope_state[SCOPE_SESSION_BASE+2] == 2'(TRIPPED),
          "inhibit-only session 2 not inhibited with its scope state");

    // A walk the lane never takes is cut short by the walk timeout
    cfg = pl_cfg_t'('0);
    cfg.kill_action[SCOPE_GLOBAL] = 1'b1;
    cfg.walk_timeout = 100;
    walk_ready = 1'b0;
    restart();
    trip_scope_now(SCOPE_GLOBAL);
    repeat (95) @(negedge clk);
    check(walk_active && session_inhibit == '0, "inhibit before the walk timeout");
    repeat (15) @(negedge clk);
    check(session_inhibit == '1, "inhibit not raised by the walk timeout");
    walk_ready = 1'b1;
    $display("[%0d] pl_kill_tb: directed walk done", cycle);
  endtask

  // Both keys for one scope in the same cycle, with the current nonce
  task automatic send_key_pair(int scope);
    key_valid = 2'b11;
    key[0] = {8'(scope), nonce};
    key[1] = {8'(scope), nonce};
    @(negedge clk);
    key_valid = 2'b00;
    repeat (4) @(negedge clk);
  endtask

  // Wait for the walk to end, and give the cycle it was first seen idle
  task automatic wait_walk_end(int limit, output longint unsigned seen);
    for (int c = 0; c < limit && walk_active; c++) @(negedge clk);
    check(!walk_active, $sformatf("walk still active after %0d cycles", limit));
    seen = cycle;
  endtask

  // A walked scope is refused a reset until its walk ends, by completion or by the timeout
  task automatic walk_reset_directed();
    localparam int SESSION1 = SCOPE_SESSION_BASE + 1;
    localparam int TIMEOUT = 200;
    logic [NONCE_W-1:0] nonce_before;
    longint unsigned first_join;
    longint unsigned last_join;
    longint unsigned ended;
    $display("[%0d] pl_kill_tb: reset during a walk", cycle);
    cfg = pl_cfg_t'('0);
    cfg.reset_window = 6;
    cfg.kill_action[SESSION1] = 1'b1;
    cfg.kill_action[3] = 1'b1;
    walk_count = (HANDLE_W + 1)'(8);
    walk_ready = 1'b1;
    walk_no_credit = 4'b0010;
    walk_send = '0;
    gate_done = '0;
    restart();

    // Session 1 has no credit, so its walk runs on and both keys are refused
    trip_scope_now(SESSION1);
    repeat (50) @(negedge clk);
    check(walk_active && scope_state[SESSION1] == 2'(TRIPPED), "session 1 walk not running");
    nonce_before = nonce;
    send_key_pair(SESSION1);
    check(scope_state[SESSION1] == 2'(TRIPPED) && nonce == nonce_before,
          "reset of a walked scope accepted");

    // The refused pair is cleared, so one more key does not complete it
    key_valid = 2'b01;
    key[0] = {8'(SESSION1), nonce};
    @(negedge clk);
    key_valid = 2'b00;
    repeat (4) @(negedge clk);
    check(scope_state[SESSION1] == 2'(TRIPPED), "a key of a refused pair was kept");

    // Credit returns, the walk completes and the same keys now reset the scope
    walk_no_credit = '0;
    wait_walk_end(300, ended);
    send_key_pair(SESSION1);
    check(scope_state[SESSION1] == 2'(CANCEL_ONLY) && nonce == nonce_before + 1'b1,
          "reset refused after the walk completed");

    // With a timeout the walk gives up on session 1, counted from the last scope to join
    cfg.walk_timeout = TIMEOUT;
    walk_no_credit = 4'b0010;
    first_join = cycle + 1;
    trip_scope_now(SESSION1);
    repeat (100) @(negedge clk);
    nonce_before = nonce;
    send_key_pair(SESSION1);
    check(scope_state[SESSION1] == 2'(TRIPPED) && nonce == nonce_before,
          "reset accepted before the walk timeout");
    last_join = cycle + 1;
    trip_scope_now(3);
    while (cycle < first_join + longint'(TIMEOUT) + 30) @(negedge clk);
    check(walk_active, "walk timed out from the first join, not the last");
    check(session_inhibit[1], "session 1 not inhibited after its own walk timeout");
    nonce_before = nonce;
    send_key_pair(SESSION1);
    check(scope_state[SESSION1] == 2'(TRIPPED) && nonce == nonce_before,
          "reset accepted while a later join keeps the walk running");
    while (cycle < last_join + longint'(TIMEOUT) - 1) @(negedge clk);
    check(walk_active, "walk ended before its timeout");
    wait_walk_end(WALK_LATENCY + 10, ended);
    check(ended >= last_join + longint'(TIMEOUT) &&
          ended <= last_join + longint'(TIMEOUT) + longint'(WALK_LATENCY) + 4,
          $sformatf("walk ended %0d cycles after the last join, timeout %0d", ended - last_join,
                    TIMEOUT));
    send_key_pair(SESSION1);
    check(scope_state[SESSION1] == 2'(CANCEL_ONLY) && nonce == nonce_before + 1'b1,
          "reset refused after the walk gave up");
    check(scope_state[3] == 2'(TRIPPED), "port 3 left TRIPPED without keys");
    walk_no_credit = '0;
    $display("[%0d] pl_kill_tb: reset during a walk done", cycle);
  endtask

  // Wait for a scope to show TRIPPED, and give that cycle
  task automatic wait_tripped(int scope, output longint unsigned seen);
    for (int c = 0; c < 10 && scope_state[scope] != 2'(TRIPPED); c++) @(negedge clk);
    check(scope_state[scope] == 2'(TRIPPED), $sformatf("scope %0d never tripped", scope));
    seen = cycle;
  endtask

  // Snapshot the reads per handle, and check each of the first count handles was read since
  task automatic snapshot_reads(output int unsigned snapshot[COUNTED_HANDLES]);
    snapshot = handle_reads;
  endtask

  task automatic check_all_read(int unsigned snapshot[COUNTED_HANDLES], int count, string what);
    int missing = 0;
    for (int h = 0; h < count; h++) begin
      if (handle_reads[h] == snapshot[h]) missing++;
    end
    check(missing == 0, $sformatf("%0d handles not read again after %s", missing, what));
  endtask

  // A join after the walk gave up, or in the cycle it completes, keeps the walk running
  task automatic walk_join_directed();
    localparam int ACCOUNT3 = SCOPE_ACCOUNT_BASE + 3;
    localparam int ACCOUNT7 = SCOPE_ACCOUNT_BASE + 7;
    localparam int TIMEOUT = 40;
    localparam int HANDLES = 8;
    int unsigned reads_before[COUNTED_HANDLES];
    logic [NONCE_W-1:0] nonce_before;
    longint unsigned changed;
    longint unsigned ended;
    bit found;
    $display("[%0d] pl_kill_tb: joins at the walk's end", cycle);
    cfg = pl_cfg_t'('0);
    cfg.reset_window = 6;
    cfg.kill_action[ACCOUNT3] = 1'b1;
    cfg.kill_action[ACCOUNT7] = 1'b1;
    cfg.walk_timeout = TIMEOUT;
    walk_count = (HANDLE_W + 1)'(HANDLES);
    walk_ready = 1'b1;
    walk_no_credit = 4'b0001;
    walk_send = '0;
    gate_done = '0;
    restart();

    // Session 0 never completes, so the walk gives up; join while its reads are in the lane
    trip_scope_now(ACCOUNT3);
    found = 0;
    for (int c = 0; c < 4 * TIMEOUT && !found; c++) begin
      found = u_kill.u_walk.give_up && u_kill.u_walk.outstanding_q >= 2;
      if (!found) @(negedge clk);
    end
    check(found, "walk never gave up with reads in the lane");
    snapshot_reads(reads_before);
    trip_scope_now(ACCOUNT7);
    check(u_kill.u_walk.scope_joins && u_kill.u_walk.timeout_left_q == '0 &&
          u_kill.u_walk.outstanding_q != '0, "join not after the timeout ran out");
    wait_tripped(ACCOUNT7, changed);
    check(walk_active, "walk ended at a join after its timeout");

    // The walked account 7 is refused while the restarted timeout runs
    nonce_before = nonce;
    send_key_pair(ACCOUNT7);
    check(scope_state[ACCOUNT7] == 2'(TRIPPED) && nonce == nonce_before,
          "reset of a scope that joined after the timeout accepted");
    while (cycle < changed + longint'(TIMEOUT) - 1) @(negedge clk);
    check(walk_active, "walk timeout not restarted by a join after it ran out");
    check_all_read(reads_before, HANDLES, "a join past the timeout");
    wait_walk_end(WALK_LATENCY + 10, ended);
    check(ended >= changed + longint'(TIMEOUT) &&
          ended <= changed + longint'(TIMEOUT) + longint'(WALK_LATENCY) + 4,
          $sformatf("walk ended %0d cycles after the late join, timeout %0d", ended - changed,
                    TIMEOUT));
    send_key_pair(ACCOUNT7);
    check(scope_state[ACCOUNT7] == 2'(CANCEL_ONLY), "reset refused after the restarted walk");

    // Without a timeout every session completes; join in the cycle the walk would end
    cfg.walk_timeout = '0;
    walk_no_credit = '0;
    restart();
    trip_scope_now(ACCOUNT3);
    found = 0;
    for (int c = 0; c < 200 && !found; c++) begin
      found = u_kill.u_walk.state_q == 2'd3 && u_kill.u_walk.outstanding_q == 1 && walk_done &&
          (&(u_kill.u_walk.complete_q | ~u_kill.u_walk.left_q));
      if (!found) @(negedge clk);
    end
    check(found, "walk never reached its last report");
    snapshot_reads(reads_before);
    trip_scope_now(ACCOUNT7);
    check(u_kill.u_walk.settled && u_kill.u_walk.scope_joins,
          "join not in the cycle the walk completes");
    wait_tripped(ACCOUNT7, changed);
    check(walk_active, "walk ended in the cycle a scope joined");
    nonce_before = nonce;
    send_key_pair(ACCOUNT7);
    check(scope_state[ACCOUNT7] == 2'(TRIPPED) && nonce == nonce_before,
          "reset of a scope that joined at the walk's end accepted");
    wait_walk_end(200, ended);
    check_all_read(reads_before, HANDLES, "a join at the walk's end");
    send_key_pair(ACCOUNT7);
    check(scope_state[ACCOUNT7] == 2'(CANCEL_ONLY), "reset refused after the walk completed");
    $display("[%0d] pl_kill_tb: joins at the walk's end done", cycle);
  endtask

  // The inhibit follows its conditions: a join drops it, completion raises it again
  task automatic inhibit_join_directed();
    localparam int SESSION1 = SCOPE_SESSION_BASE + 1;
    localparam int SESSION2 = SCOPE_SESSION_BASE + 2;
    localparam int ACCOUNT7 = SCOPE_ACCOUNT_BASE + 7;
    localparam int TIMEOUT = 50;
    longint unsigned changed;
    longint unsigned fell;
    longint unsigned ended;
    $display("[%0d] pl_kill_tb: inhibit across a join", cycle);
    cfg = pl_cfg_t'('0);
    cfg.reset_window = 6;
    cfg.kill_action[SESSION1] = 1'b1;
    cfg.kill_action[ACCOUNT7] = 1'b1;
    walk_count = (HANDLE_W + 1)'(8);
    walk_ready = 1'b1;
    walk_no_credit = '0;
    walk_send = '0;
    gate_done = '0;
    restart();

    // Session 1's walk completes and its inhibit rises
    trip_scope_now(SESSION1);
    wait_tripped(SESSION1, changed);
    check(walk_active, "session 1 walk not started");
    wait_walk_end(200, ended);
    repeat (2) @(negedge clk);
    check(session_inhibit == 4'b0010, "session 1 not inhibited after its walk completed");

    // Account 7 joins and session 1 has no credit, so its walk stays incomplete
    walk_no_credit = 4'b0010;
    trip_scope_now(ACCOUNT7);
    wait_tripped(ACCOUNT7, changed);
    check(session_inhibit[1], "session 1 inhibit fell before the join's state change");
    @(negedge clk);
    fell = cycle;
    check(!session_inhibit[1] && fell == changed + 1,
          $sformatf("session 1 inhibit %b %0d cycles after the join's state change",
                    session_inhibit[1], fell - changed));
    repeat (100) @(negedge clk);
    check(walk_active && !session_inhibit[1], "session 1 inhibited while its walk is incomplete");

    // Credit returns, the walk completes again and the inhibit rises with it
    walk_no_credit = '0;
    wait_walk_end(200, ended);
    repeat (2) @(negedge clk);
    check(session_inhibit == 4'b0010, "session 1 inhibit not raised again after completion");

    // An output raised by the timeout survives a later write of the timeout
    cfg.walk_timeout = TIMEOUT;
    cfg.kill_action[SESSION2] = 1'b1;
    walk_ready = 1'b0;
    trip_scope_now(SESSION2);
    wait_tripped(SESSION2, changed);
    while (cycle < changed + longint'(TIMEOUT)) @(negedge clk);
    check(!session_inhibit[2], "session 2 inhibited before its timeout");
    repeat (2) @(negedge clk);
    check(session_inhibit[2], "session 2 not inhibited by its timeout");
    cfg.walk_timeout = '0;
    repeat (5) @(negedge clk);
    check(session_inhibit[2], "session 2 inhibit dropped by a later timeout write");
    walk_ready = 1'b1;
    $display("[%0d] pl_kill_tb: inhibit across a join done", cycle);
  endtask

  // A lane cause changes the scope state in c+2; the walk timeout and the inhibit count from it
  task automatic lane_cause_directed();
    localparam int SESSION2 = SCOPE_SESSION_BASE + 2;
    localparam int TIMEOUT = 30;
    longint unsigned cause_cycle;
    $display("[%0d] pl_kill_tb: lane cause timing", cycle);
    cfg = pl_cfg_t'('0);
    cfg.reset_window = 6;
    walk_count = (HANDLE_W + 1)'(8);
    walk_ready = 1'b0;
    walk_no_credit = '0;
    walk_send = '0;
    gate_done = '0;
    restart();

    // Inhibit only: the state and the output change together in c+2
    cause_cycle = cycle;
    lane_valid[0] = 1'b1;
    lane_trip[0].scope = SCOPE_W'(SESSION2);
    lane_trip[0].cause = CAUSE_DC_FIELD_MISMATCH;
    lane_trip[0].detail = '0;
    @(negedge clk);
    lane_valid = '0;
    check(scope_state[SESSION2] == 2'(ARMED) && !session_inhibit[2], "lane trip seen in c+1");
    @(negedge clk);
    check(cycle == cause_cycle + 2 && scope_state[SESSION2] == 2'(TRIPPED) && session_inhibit[2],
          "inhibit-only lane trip not seen in state and output in c+2");

    // Cancel-on-kill global scope by an unknown token: the walk gives up c+2+T
    cfg.kill_action[SCOPE_GLOBAL] = 1'b1;
    cfg.walk_timeout = TIMEOUT;
    restart();
    cause_cycle = cycle;
    lane_valid[0] = 1'b1;
    lane_trip[0].scope = SCOPE_W'(SCOPE_GLOBAL);
    lane_trip[0].cause = CAUSE_DC_UNKNOWN_TOKEN;
    @(negedge clk);
    lane_valid = '0;
    @(negedge clk);
    check(scope_state[SCOPE_GLOBAL] == 2'(TRIPPED) && walk_active && session_inhibit == '0,
          "cancel-on-kill lane trip not seen in c+2");
    while (cycle < cause_cycle + 2 + longint'(TIMEOUT)) @(negedge clk);
    check(walk_active && session_inhibit == '0, "walk gave up before c+2+T");
    @(negedge clk);
    check(!walk_active, "walk not given up at c+2+T");
    @(negedge clk);
    check(session_inhibit == '1, "inhibit not raised within 2 cycles of c+2+T");
    walk_ready = 1'b1;
    $display("[%0d] pl_kill_tb: lane cause timing done", cycle);
  endtask

  // Trips from both lanes in one cycle: both scopes close together, both are recorded,
  // lane 0 first
  task automatic two_lane_trips_directed();
    localparam int ACCOUNT3 = SCOPE_ACCOUNT_BASE + 3;
    localparam int PORT9 = SCOPE_PORT_BASE + 9;
    longint unsigned cause_cycle;
    logic [63:0] cause_tod;
    pl_event_t record;
    $display("[%0d] pl_kill_tb: two lane trips in one cycle", cycle);
    cfg = pl_cfg_t'('0);
    cfg.reset_window = 6;
    walk_ready = 1'b1;
    restart();

    // Different scopes
    cause_cycle = cycle;
    lane_valid = '1;
    lane_trip[0] = '{cause: CAUSE_DC_OVERFILL, scope: SCOPE_W'(ACCOUNT3), detail: 32'h0000_0101};
    lane_trip[1] = '{cause: CAUSE_DC_ACK_DEADLINE, scope: SCOPE_W'(PORT9), detail: 32'h0010_0203};
    @(negedge clk);
    lane_valid = '0;
    cause_tod = 64'(cause_cycle + 1);
    @(negedge clk);
    check(cycle == cause_cycle + 2 && scope_state[ACCOUNT3] == 2'(TRIPPED) &&
          scope_state[PORT9] == 2'(TRIPPED) && kill_state.account_tripped[3] &&
          kill_state.port_tripped[9], "two lane trips not both latched in c+2");
    repeat (4) @(negedge clk);
    check(ring_count == 32'd2, $sformatf("two lane trips wrote %0d records", ring_count));
    read_ring(8'd0, record);
    check(record.kind == 8'(KIND_TRIP) && record.cause == CAUSE_DC_OVERFILL &&
          record.scope == SCOPE_W'(ACCOUNT3) && record.detail == 32'h0000_0101 &&
          record.time_of_day == cause_tod, "record 0 is not the lane 0 trip");
    read_ring(8'd1, record);
    check(record.kind == 8'(KIND_TRIP) && record.cause == CAUSE_DC_ACK_DEADLINE &&
          record.scope == SCOPE_W'(PORT9) && record.detail == 32'h0010_0203 &&
          record.time_of_day == cause_tod, "record 1 is not the lane 1 trip");

    // One scope from both lanes: tripped once, two records
    cause_cycle = cycle;
    lane_valid = '1;
    lane_trip[0] = '{cause: CAUSE_DC_UNKNOWN_TOKEN, scope: SCOPE_W'(SCOPE_GLOBAL), detail: 32'h5};
    lane_trip[1] = '{cause: CAUSE_DC_FIELD_MISMATCH, scope: SCOPE_W'(SCOPE_GLOBAL), detail: 32'h6};
    @(negedge clk);
    lane_valid = '0;
    @(negedge clk);
    check(scope_state[SCOPE_GLOBAL] == 2'(TRIPPED) && kill_state.global_tripped,
          "global scope not tripped by two lane trips");
    repeat (4) @(negedge clk);
    check(ring_count == 32'd4, $sformatf("same-scope lane trips left %0d records", ring_count));
    read_ring(8'd2, record);
    check(record.cause == CAUSE_DC_UNKNOWN_TOKEN && record.detail == 32'h5,
          "record 2 is not the lane 0 trip");
    read_ring(8'd3, record);
    check(record.cause == CAUSE_DC_FIELD_MISMATCH && record.detail == 32'h6,
          "record 3 is not the lane 1 trip");
    $display("[%0d] pl_kill_tb: two lane trips done", cycle);
  endtask

  initial begin
    cfg = pl_cfg_t'('0);
    foreach (state[i]) state[i] = ARMED;
    held_valid[0] = 0;
    held_valid[1] = 0;
    cfg.reset_window = 6;
    // Give reset a falling edge before the first clock edge
    #0.5 rst_n = 1'b0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("[0] seed %0d", seed);
    $display("[0] pl_kill_tb: reset");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    target = 0;
    load   = 1;
    for (int c = 0; c < CYCLES; c++) begin
      if (c % 2000 == 0) begin
        $display("[%0d] pl_kill_tb: cycle %0d, %0d records, %0d resets, %0d refused, %0d arms",
                 cycle, c, records.size(), resets_done, resets_refused, arms_done);
      end
      // Focus the keys on a tripped scope now and then, and vary the load
      if ($urandom_range(0, 63) == 0) target = $urandom_range(0, NUM_SCOPES - 1);
      if ($urandom_range(0, 255) == 0) load = $urandom_range(0, 3);
      drive();
      begin
        int first;
        first = records.size();
        model_step();
        ring_step(first);
      end
      if (history.size() > LATENCY) compare(history.pop_front());
      @(negedge clk);
    end
    // Drain the pipeline and the ring
    trip_valid  = '0;
    key_valid   = '0;
    arm_valid   = 1'b0;
    echo_valid  = '0;
    lane_valid  = '0;
    wdog_expire = '0;
    mem_valid   = 1'b0;
    for (int c = 0; c < 300; c++) begin
      int first;
      first = records.size();
      model_step();
      ring_step(first);
      if (history.size() > LATENCY) compare(history.pop_front());
      @(negedge clk);
    end
    check(ring_count == 32'(written.size()), $sformatf(
          "ring count %0d, expected %0d", ring_count, written.size()));
    check(ring_lost == 32'(model_lost) && ring_overflow == (model_lost != 0), $sformatf(
          "ring lost %0d overflow %b, expected %0d", ring_lost, ring_overflow, model_lost));
    check(64'(ring_count) + 64'(ring_lost) == 64'(records.size()),
          "written and lost records do not add up to the records generated");
    check(storms > 0 && model_lost > 0, "no ring overflow exercised");
    for (int n = written.size() - 256; n < written.size(); n++) begin
      pl_event_t record;
      if (n < 0) continue;
      read_ring(8'(n), record);
      check(
          record.serial == 8'(n) && record.reserved == '0 && record.kind == 8'(written[n].kind)
            && record.cause == pl_cause_e'(written[n].cause) && record.scope == SCOPE_W'(written[n].scope)
            && record.detail == 32'(written[n].detail) && record.time_of_day == written[n].tod,
          $sformatf(
          "record %0d: kind %0d cause %0d scope %0d detail %0h time %0d",
          n,
          record.kind,
          record.cause,
          record.scope,
          record.detail,
          record.time_of_day
          ));
    end
    $display("[%0d] pl_kill_tb: %0d records, %0d written, %0d lost in %0d storms", cycle,
             records.size(), written.size(), model_lost, storms);
    $display("[%0d] pl_kill_tb: %0d resets, %0d refused, %0d arms", cycle, resets_done,
             resets_refused, arms_done);
    check(resets_done > 20 && arms_done > 10 && resets_refused > 20, "too few resets exercised");
    $display("[%0d] pl_kill_tb: %0d memory trips, %0d global resets refused while held, %0d done",
             cycle, mem_trips, mem_refusals, mem_resets);
    check(mem_trips > 5 && mem_refusals > 0 && mem_resets > 0,
          $sformatf("memory error: %0d trips, %0d global resets refused while held, %0d done",
                    mem_trips, mem_refusals, mem_resets));
    mem_held_next = 1'b0;
    walk_directed();
    walk_reset_directed();
    walk_join_directed();
    inhibit_join_directed();
    lane_cause_directed();
    two_lane_trips_directed();
    if (errors == 0) begin
      $display("[%0d] pl_kill_tb: PASS (%0d checks)", cycle, checks);
      $finish;
    end else begin
      $display("[%0d] pl_kill_tb: FAIL (%0d of %0d checks failed)", cycle, errors, checks);
      $fatal(1, "pl_kill_tb failed");
    end
  end

endmodule
