// Ack-deadline wheel testbench

`timescale 1ns / 1ps

module pl_ack_wheel_tb;
  import pl_pkg::*;

  parameter int unsigned HANDLE_DEPTH = 256;
  parameter int unsigned BUCKET_W = 4;
  parameter int unsigned TICK_W = 4;

  localparam int unsigned HANDLE_ADDR_W = $clog2(HANDLE_DEPTH);
  localparam int unsigned TIMERS = 2 * HANDLE_DEPTH;
  localparam longint unsigned TICK = 2 ** TICK_W;
  localparam longint unsigned SPAN = TICK * 2 ** BUCKET_W;

  // Timer states in the model
  localparam int IDLE = 0;
  localparam int TIMED = 1;
  localparam int UNTIMED = 2;
  localparam int EXPIRED = 3;
  localparam int COOLING = 4;

  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  logic [   TIMEOUT_W-1:0]               ack_timeout = '0;
  logic [NUM_SESSIONS-1:0]               start_valid = '0;
  logic [NUM_SESSIONS-1:0][HANDLE_W-1:0] start_handle = '0;
  logic [NUM_SESSIONS-1:0]               start_cancel = '0;
  logic [NUM_SESSIONS-1:0]               hold;
  logic                                  unlink_valid = 1'b0;
  logic [    HANDLE_W-1:0]               unlink_handle = '0;
  logic                                  unlink_cancel = 1'b0;
  logic                                  report_valid;
  logic [    HANDLE_W-1:0]               report_handle;
  logic                                  report_cancel;
  logic                                  report_take = 1'b0;
  logic                                  init_done;

  pl_ack_wheel #(
      .HANDLE_DEPTH(HANDLE_DEPTH),
      .BUCKET_W    (BUCKET_W),
      .TICK_W      (TICK_W)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_ack_timeout         (ack_timeout),
      .wheel_lane_init_done    (init_done),
      .egr_wheel_start_valid   (start_valid),
      .egr_wheel_start_handle  (start_handle),
      .egr_wheel_start_cancel  (start_cancel),
      .wheel_egr_hold          (hold),
      .lane_wheel_unlink_valid (unlink_valid),
      .lane_wheel_unlink_handle(unlink_handle),
      .lane_wheel_unlink_cancel(unlink_cancel),
      .wheel_lane_report_valid (report_valid),
      .wheel_lane_report_handle(report_handle),
      .wheel_lane_report_cancel(report_cancel),
      .lane_wheel_report_take  (report_take)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  int              state        [TIMERS];
  longint unsigned due          [TIMERS];
  longint unsigned started      [TIMERS];
  longint unsigned ready_at     [TIMERS];
  longint unsigned due_stall    [TIMERS];
  int              due_load     [TIMERS];
  bit              due_seen     [TIMERS];

  longint unsigned cycle = 0;
  longint unsigned stall_total = 0;
  longint unsigned no_take_until = 0;
  longint unsigned next_unlink_at = 0;
  longint unsigned session_free_at [NUM_SESSIONS];
  int              timed_count = 0;
  int              errors = 0;
  int              starts = 0;
  int              timed_starts = 0;
  int              reports = 0;
  int              unlinks = 0;
  int              resets = 0;
  int              off_periods = 0;
  int              long_reports = 0;
  longint unsigned worst_late = 0;
  longint unsigned worst_quiet_late = 0;
  int              quiet_reports = 0;
  bit              quiet = 1'b0;
  int              due_waiting  [TIMERS];
  longint unsigned due_work     [TIMERS];
  longint unsigned work_total = 0;

  // Answers close behind their starts, and restarts of running timers
  int              answer_gap = 10;
  int              restart_percent = 0;
  int              recent       [16];
  int              recent_next = 0;
  int              gap_answers  [8];
  int              restarts = 0;
  int              engine_restarts = 0;
  int              suppressed_steps = 0;
  int              sweeps = 0;
  longint unsigned sweep_hold_cycles = 0;

  int unsigned     seed = 1;
  longint unsigned cycles = 200000;
  int              start_percent = 10;
  int              take_percent = 70;
  longint unsigned timeout_max = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, what);
  endfunction

  function automatic int timer_of(logic [HANDLE_W-1:0] handle, logic cancel);
    return int'({cancel, handle[HANDLE_ADDR_W-1:0]});
  endfunction

  function automatic void set_state(int timer, int next);
    if (state[timer] == TIMED) timed_count--;
    if (next == TIMED) timed_count++;
    state[timer] = next;
  endfunction

  function automatic void clear_model();
    for (int t = 0; t < TIMERS; t++) begin
      state[t] = IDLE;
    end
    timed_count = 0;
  endfunction

  // Pick a timeout: short, near the span, past the span, or several spans
  function automatic longint unsigned pick_timeout();
    int kind;
    kind = $urandom_range(0, 9);
    if (kind < 4) return longint'($urandom_range(1, 4 * TICK));
    if (kind < 7) return longint'($urandom_range(SPAN - 2 * TICK, SPAN + 2 * TICK));
    if (kind < 9) return longint'($urandom_range(1, int'(timeout_max)));
    return longint'($urandom_range(int'(2 * SPAN), int'(3 * SPAN)));
  endfunction

  // Lateness a report may have: one tick, the engine's time for every timer linked
  // at the due time, and the cycles the lane refused reports since then. A timer due
  // while the lane held reports back, or soon after, need only be reported once the
  // wheel has caught up.
  longint unsigned relaxed_until = 0;

  function automatic longint unsigned allowed_late(int timer);
    longint unsigned late;
    late = TICK + 8 * longint'(due_load[timer]) + 2 * (stall_total - due_stall[timer]) + 64;
    if (due[timer] < relaxed_until) late += relaxed_until - due[timer];
    return late;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks, once a cycle
  // ---------------------------------------------------------------------------

  task automatic step();
    int chosen [NUM_SESSIONS];
    @(negedge clk);
    cycle++;

    // Take a report when the lane has a slot
    report_take = 1'b0;
    if (rst_n && report_valid) begin
      if (cycle >= no_take_until && $urandom_range(0, 99) < take_percent) begin
        int timer;
        report_take = 1'b1;
        timer = timer_of(report_handle, report_cancel);
        reports++;
        if (state[timer] != TIMED) begin
          fail($sformatf("report of timer %0d in model state %0d", timer, state[timer]));
        end else begin
          if (cycle < due[timer]) begin
            fail($sformatf("timer %0d reported at %0d before its due cycle %0d", timer, cycle,
                           due[timer]));
          end else if (cycle - due[timer] > allowed_late(timer)) begin
            fail($sformatf("timer %0d reported %0d cycles late, allowed %0d", timer,
                           cycle - due[timer], allowed_late(timer)));
          end
          if (cycle - due[timer] > worst_late) worst_late = cycle - due[timer];

          // With light traffic and a lane that takes every report, the report comes
          // within a tick plus 3 cycles for each other running timer, 16 for each report
          // that was waiting, and one for each start or answer the wheel took in between
          if (quiet && due[timer] >= relaxed_until) begin
            longint unsigned bound;
            bound = TICK + 3 * longint'(due_load[timer]) + 16 * longint'(due_waiting[timer]) +
                (work_total - due_work[timer]) + 4;
            quiet_reports++;
            if (cycle - due[timer] > worst_quiet_late) worst_quiet_late = cycle - due[timer];
            if (cycle - due[timer] > bound) begin
              fail($sformatf("quiet: timer %0d reported %0d cycles late, bound %0d", timer,
                             cycle - due[timer], bound));
            end
          end
          if (due[timer] - started[timer] > SPAN) long_reports++;
          set_state(timer, EXPIRED);
        end
      end else begin
        stall_total++;
      end
    end

    // Answer one outstanding request now and then, no closer than every 4 cycles. Every
    // fourth handle is answered only once its timer has expired.
    unlink_valid = 1'b0;
    if (rst_n && cycle >= next_unlink_at && $urandom_range(0, 99) < 30) begin
      int timer;
      timer = $urandom_range(0, TIMERS - 1);
      if (answer_gap < 10 && $urandom_range(0, 1) == 0) begin
        timer = recent[$urandom_range(0, 15)];
      end
      if ((state[timer] == TIMED || state[timer] == UNTIMED || state[timer] == EXPIRED) &&
          (timer % 4 != 0 || state[timer] == EXPIRED || answer_gap < 10) &&
          cycle >= started[timer] + longint'(answer_gap)) begin
        if (cycle - started[timer] < 8) gap_answers[cycle-started[timer]]++;
        unlink_valid = 1'b1;
        unlink_handle = HANDLE_W'(timer % HANDLE_DEPTH);
        unlink_cancel = timer >= HANDLE_DEPTH;
        next_unlink_at = cycle + 4;
        unlinks++;
        work_total++;
        set_state(timer, COOLING);
        ready_at[timer] = cycle + 6;
      end
    end

    // Decide this cycle's starts where egress is not held; they reach the wheel in the
    // next cycle
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      chosen[s] = -1;
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (rst_n && !hold[s] && cycle >= session_free_at[s] &&
          $urandom_range(0, 99) < start_percent) begin
        int timer;
        bit restart;
        timer = $urandom_range(0, TIMERS - 1);
        restart = state[timer] == TIMED && due[timer] > cycle + 4 * TICK &&
            $urandom_range(0, 99) < restart_percent;
        if (state[timer] == IDLE || (state[timer] == COOLING && cycle >= ready_at[timer]) ||
            (state[timer] == EXPIRED && timer >= HANDLE_DEPTH && $urandom_range(0, 3) == 0) ||
            restart) begin
          if (restart) restarts++;
          recent[recent_next] = timer;
          recent_next = (recent_next + 1) % 16;
          chosen[s] = timer;
          session_free_at[s] = cycle + 2;
          set_state(timer, IDLE);
          state[timer] = -1;
        end
      end
    end

    @(posedge clk);
    #0.1;
    apply_timeout();
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      start_valid[s] = 1'b0;
      if (chosen[s] >= 0) begin
        int timer;
        timer = chosen[s];
        start_valid[s] = 1'b1;
        start_handle[s] = HANDLE_W'(timer % HANDLE_DEPTH);
        start_cancel[s] = timer >= HANDLE_DEPTH;
        started[timer] = cycle + 1;
        starts++;
        work_total++;
        if (ack_timeout != 0) begin
          due[timer] = cycle + 1 + longint'(ack_timeout);
          due_seen[timer] = 1'b0;
          timed_starts++;
          state[timer] = IDLE;
          set_state(timer, TIMED);
        end else begin
          state[timer] = UNTIMED;
        end
      end
    end
  endtask

  // Note the load at each due time, and catch timers never reported
  task automatic watch();
    for (int t = 0; t < TIMERS; t++) begin
      if (state[t] == TIMED) begin
        if (!due_seen[t] && cycle >= due[t]) begin
          due_seen[t] = 1'b1;
          due_stall[t] = stall_total;
          due_load[t] = timed_count;
          due_waiting[t] = int'(dut.report_count_q);
          due_work[t] = work_total;
        end
        if (due_seen[t] && cycle > due[t] + allowed_late(t)) begin
          fail($sformatf("timer %0d due at %0d never reported (load %0d, stall %0d)", t, due[t],
                         due_load[t], stall_total - due_stall[t]));
          set_state(t, EXPIRED);
        end
      end
    end
  endtask

  // A new timeout applies from the start of the next cycle
  logic [TIMEOUT_W-1:0] pending_timeout;
  bit                   timeout_change = 1'b0;

  task automatic set_timeout(logic [TIMEOUT_W-1:0] value);
    pending_timeout = value;
    timeout_change = 1'b1;
  endtask

  function automatic void apply_timeout();
    logic [TIMEOUT_W-1:0] value;
    if (!timeout_change) return;
    timeout_change = 1'b0;
    value = pending_timeout;
    ack_timeout = value;
    if (value == 0) begin
      // Running timers stop; reports already offered are left alone
      no_take_until = cycle + 4;
      for (int t = 0; t < TIMERS; t++) begin
        if (state[t] == TIMED) set_state(t, UNTIMED);
      end
      off_periods++;
    end
  endfunction

  task automatic reset_pulse(int length);
    @(negedge clk);
    rst_n = 1'b0;
    start_valid = '0;
    unlink_valid = 1'b0;
    report_take = 1'b0;
    clear_model();
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    resets++;
    check_sweep("reset");
  endtask

  // A sweep clears HANDLE_DEPTH/2 rows, one of each of the 4 banks a cycle. Count the
  // rising edges until initialization is done, or until the sweep after a turn-off ends.
  task automatic check_sweep(string cause);
    int edges;
    edges = 0;
    while (!dut.u_engine.sweep_q && edges < 4) begin
      step();
      edges++;
    end
    if (!dut.u_engine.sweep_q) begin
      fail($sformatf("no sweep after %s", cause));
      return;
    end
    // The first step after a reset also covers the edge that starts the sweep
    edges = cause == "reset" ? 1 : 0;
    while (dut.u_engine.sweep_q && edges <= TIMERS) begin
      step();
      edges++;
      if (dut.u_engine.sweep_q && ack_timeout != 0) begin
        sweep_hold_cycles++;
        if (!(&hold)) fail("egress not held during a sweep");
      end
    end
    sweeps++;
    if (edges != TIMERS / 4) begin
      fail($sformatf("sweep after %s took %0d cycles, expected %0d", cause, edges, TIMERS / 4));
    end
    if (cause == "reset" && !init_done) fail("initialization not done after the sweep");
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  bit              directed = 1'b0;
  bit              report_seen  [TIMERS];
  longint unsigned report_cycle [TIMERS];
  int              report_count [TIMERS];
  int              directed_reports = 0;

  // Note every report the lane takes while a directed case runs
  always @(posedge clk) begin
    if (directed && rst_n && report_valid && report_take) begin
      int timer;
      timer = timer_of(report_handle, report_cancel);
      report_seen[timer] = 1'b1;
      report_cycle[timer] = cycle;
      report_count[timer]++;
      directed_reports++;
    end
  end

  // Move to the middle of the next cycle with idle inputs, and take any report offered
  task automatic directed_cycle();
    @(negedge clk);
    cycle++;
    start_valid = '0;
    unlink_valid = 1'b0;
    report_take = report_valid;
  endtask

  task automatic directed_start(int session, int timer);
    start_valid[session] = 1'b1;
    start_handle[session] = HANDLE_W'(timer % HANDLE_DEPTH);
    start_cancel[session] = timer >= HANDLE_DEPTH;
  endtask

  task automatic directed_unlink(int timer);
    unlink_valid = 1'b1;
    unlink_handle = HANDLE_W'(timer % HANDLE_DEPTH);
    unlink_cancel = timer >= HANDLE_DEPTH;
  endtask

  // Reset, then drive the ports by hand with every report taken at once
  task automatic directed_begin(string what, logic [TIMEOUT_W-1:0] timeout);
    $display("[%0d] directed: %s", cycle, what);
    start_percent = 0;
    take_percent = 100;
    ack_timeout = timeout;
    reset_pulse(2);
    directed = 1'b1;
    for (int t = 0; t < TIMERS; t++) begin
      report_seen[t] = 1'b0;
      report_count[t] = 0;
    end
    directed_reports = 0;
    directed_cycle();
  endtask

  task automatic directed_end();
    repeat (4) directed_cycle();
    directed = 1'b0;
  endtask

  // A start in the cycle the timeout is set during a sweep keeps its due time. For the
  // window it is due a tick after the last sweep cycle, so it must not wait a full turn.
  task automatic case_start_during_sweep();
    int              timer;
    longint unsigned due_at;
    longint unsigned sweep_end;
    longint unsigned window_due;
    directed_begin("a start in the cycle the timeout is set during a sweep", TIMEOUT_W'(SPAN / 2));
    for (int k = 0; k < 4; k++) begin
      directed_start(k, k);
      directed_cycle();
    end
    repeat (8) directed_cycle();
    ack_timeout = '0;
    directed_cycle();
    while (!dut.u_engine.sweep_q) directed_cycle();
    repeat (4) directed_cycle();

    timer = 10;
    ack_timeout = TIMEOUT_W'(2);
    directed_start(1, timer);
    due_at = cycle + 2;
    #0.1;
    if (!(&hold)) fail("sweep: egress not held in the cycle the timeout is set");
    directed_cycle();
    while (dut.u_engine.sweep_q) directed_cycle();
    sweep_end = cycle;

    while (!report_seen[timer] && cycle < sweep_end + 2 * SPAN) directed_cycle();
    if (!report_seen[timer]) begin
      fail("sweep: start that waited for the sweep never reported");
    end else begin
      $display("[%0d] sweep ended in cycle %0d, timer due in cycle %0d reported in cycle %0d",
               cycle, sweep_end, due_at, report_cycle[timer]);
      if (report_cycle[timer] < due_at) fail("sweep: report before the due time");
      window_due = sweep_end - 1 + TICK;
      if (due_at > window_due) window_due = due_at;
      if (report_cycle[timer] > window_due + TICK + 4) begin
        fail($sformatf("sweep: report %0d cycles after the sweep ended, window %0d",
                       report_cycle[timer] - sweep_end, window_due + TICK + 4 - sweep_end));
      end
    end
    if (directed_reports != 1) fail("sweep: a stopped timer was reported");
    directed_end();
  endtask

  // Nearly a tick of due timers in one bucket delays a lone timer in the next one by
  // more than a tick, and the window counts every timer the walk reaches first
  task automatic case_backlog();
    int              count;
    int              lone;
    int              waiting;
    longint unsigned timeout;
    longint unsigned first_start;
    longint unsigned lone_due;
    longint unsigned window;
    count = int'(TICK) - 8;
    lone = count;
    timeout = 4 * TICK;
    directed_begin("a lone timer behind a bucket of due timers", TIMEOUT_W'(timeout));

    // Start the first timer so that its bucket opens a tick less 4 cycles after its due
    // time, and the others in the cycles after it
    while ((dut.now_q + timeout - 3) % TICK != 1) directed_cycle();
    first_start = cycle;
    for (int i = 0; i < count; i++) begin
      directed_start(i % NUM_SESSIONS, i);
      directed_cycle();
    end
    while (cycle < first_start + TICK) directed_cycle();
    directed_start(0, lone);
    lone_due = cycle + timeout;
    directed_cycle();

    while (cycle < lone_due) directed_cycle();
    waiting = int'(dut.report_count_q);
    while (!report_seen[lone] && cycle < lone_due + 2 * SPAN) directed_cycle();
    window = TICK + 3 * longint'(count) + 3 + 16 * longint'(waiting) + 2;
    if (!report_seen[lone]) begin
      fail("backlog: lone timer never reported");
    end else begin
      $display("[%0d] lone timer reported %0d cycles after its due time, window %0d", cycle,
               report_cycle[lone] - lone_due, window);
      if (report_cycle[lone] - lone_due > window) fail("backlog: lone timer reported late");
      if (report_cycle[lone] - lone_due <= TICK + 4) fail("backlog: the walk was not behind");
    end
    if (directed_reports != count + 1) begin
      fail($sformatf("backlog: %0d reports, expected %0d", directed_reports, count + 1));
    end
    directed_end();
  endtask

  // An answer in the cycle a restart is first issued withdraws the start
  task automatic case_answer_at_restart();
    int timer;
    bit restarted;
    timer = 7;
    directed_begin("an answer in the cycle a restart is first issued", TIMEOUT_W'(TICK));
    directed_start(2, timer);
    directed_cycle();
    repeat (8) directed_cycle();
    directed_start(2, timer);
    directed_cycle();
    while (!(dut.u_engine.start_issue && dut.u_engine.issue_timer == timer)) directed_cycle();
    directed_unlink(timer);
    directed_cycle();
    restarted = dut.u_engine.restart;
    repeat (8) directed_cycle();
    if (!restarted) fail("restart: the first issue did not find the timer linked");
    if (dut.u_ack_wheel_checker.shadow_linked[timer]) fail("restart: answered timer linked");
    repeat (2 * SPAN) directed_cycle();
    if (report_seen[timer]) fail("restart: answered timer reported");
    directed_end();
  endtask

  // Turning the wheel off drops a step or a link in its write stage
  task automatic case_turn_off_in_write_stage();
    int              timer;
    bit              dropped;
    longint unsigned limit;
    directed_begin("the timeout set to 0 with a step in its write stage", TIMEOUT_W'(2));
    timer = 3;
    directed_start(0, timer);
    directed_cycle();
    limit = cycle + 4 * SPAN;
    while (!(dut.u_engine.issue && dut.u_engine.issue_op == 2'd3 &&
             dut.u_engine.issue_timer == timer) && cycle < limit) begin
      directed_cycle();
    end
    @(posedge clk);
    #0.1;
    ack_timeout = '0;
    dropped = dut.u_engine.write_valid_q && dut.u_engine.write_op_q == 2'd3;
    directed_cycle();
    if (!dropped) fail("turn-off: no step in its write stage");
    repeat (2 * TIMERS) directed_cycle();
    if (directed_reports != 0) fail("turn-off: a report was taken after the wheel was off");

    $display("[%0d] directed: the timeout set to 0 with a link in its write stage", cycle);
    ack_timeout = TIMEOUT_W'(SPAN / 2);
    directed_cycle();
    directed_start(1, timer);
    directed_cycle();
    limit = cycle + 4 * SPAN;
    while (!(dut.u_engine.issue && dut.u_engine.issue_start && dut.u_engine.issue_timer == timer)
           && cycle < limit) begin
      directed_cycle();
    end
    @(posedge clk);
    #0.1;
    ack_timeout = '0;
    dropped = dut.u_engine.write_valid_q && dut.u_engine.write_start_q;
    directed_cycle();
    directed_cycle();
    if (!dropped) fail("turn-off: no link in its write stage");
    if (dut.u_engine.head_valid_q != '0) fail("turn-off: a bucket head survived the turn-off");
    directed_end();
  endtask

  // ---------------------------------------------------------------------------
  // Starts due at or before the walk position
  // ---------------------------------------------------------------------------

  localparam int unsigned DUE_W = TIMEOUT_W - TICK_W + 2;

  // Where each start stood against the walk when it was issued: its due tick after the
  // walk tick, in the bucket being walked, or in a bucket the walk has not loaded yet
  localparam int AHEAD = 0;
  localparam int IN_WALKED = 1;
  localparam int IN_UNLOADED = 2;

  bit behind_watch = 1'b0;
  int behind_place [TIMERS];
  int behind_places [3];

  function automatic bit due_after(logic [DUE_W-1:0] a, logic [DUE_W-1:0] b);
    logic [DUE_W-1:0] difference;
    difference = a - b;
    return difference != '0 && !difference[DUE_W-1];
  endfunction

  // Note the walk position at each start's issue
  always @(negedge clk) begin
    if (behind_watch && rst_n && dut.u_engine.issue && dut.u_engine.issue_start) begin
      int timer;
      int place;
      timer = int'(dut.u_engine.issue_timer);
      if (due_after(dut.u_engine.issue_due, dut.u_engine.walk_tick_q)) begin
        place = AHEAD;
      end else if (dut.u_engine.walk_loaded_q) begin
        place = IN_WALKED;
      end else begin
        place = IN_UNLOADED;
      end
      behind_place[timer] = place;
      behind_places[place]++;
    end
  end

  // Check one report against its due cycle and window
  function automatic void check_behind_report(string name, int timer, longint unsigned due_at,
                                              longint unsigned window);
    if (report_count[timer] != 1) begin
      fail($sformatf("behind: %s timer %0d due at %0d reported %0d times", name, timer, due_at,
                     report_count[timer]));
    end else if (report_cycle[timer] < due_at) begin
      fail($sformatf("behind: %s timer %0d reported at %0d before its due cycle %0d", name, timer,
                     report_cycle[timer], due_at));
    end else if (report_cycle[timer] - due_at > window) begin
      fail($sformatf("behind: %s timer %0d due at %0d reported %0d cycles late, window %0d", name,
                     timer, due_at, report_cycle[timer] - due_at, window));
    end
  endfunction

  // A start captured in the first cycles of its own due tick finds the walk already at that
  // tick. With a timer due in the same bucket the walk has loaded the bucket, and the start
  // must go to the next bucket, because the cursor has passed the head. With an empty bucket
  // the walk has skipped it, and the start goes to the bucket it waits at. Either way the
  // report comes within a tick, plus 3 cycles for the other timer and 3 for its bucket.
  task automatic case_link_behind_walk();
    int              trial;
    longint unsigned tick;
    directed_begin("starts due at or before the walk position", TIMEOUT_W'(TICK));
    behind_watch = 1'b1;
    for (int place = 0; place < 3; place++) behind_places[place] = 0;
    trial = 0;
    for (int shared = 0; shared < 2; shared++) begin
      for (int offset = 0; offset < 3; offset++) begin
        for (int timeout = 1; offset + timeout <= 3; timeout++) begin
          int              first;
          int              second;
          longint unsigned first_due;
          longint unsigned second_due;
          longint unsigned limit;
          string           what;
          first = trial;
          second = HANDLE_DEPTH + trial;
          behind_place[first] = -1;
          behind_place[second] = -1;

          // Start the first timer due in the middle of the tick before the bucket's tick
          while (longint'(dut.now_q) % TICK != TICK / 2) directed_cycle();
          tick = longint'(dut.now_q) / TICK + 2;
          if (shared == 1) begin
            ack_timeout = TIMEOUT_W'(tick * TICK - TICK / 2 - longint'(dut.now_q));
            directed_start(trial % NUM_SESSIONS, first);
            first_due = cycle + longint'(ack_timeout);
          end
          directed_cycle();

          // Start the second a few cycles into the bucket's tick, due in that tick
          while (longint'(dut.now_q) != tick * TICK + longint'(offset)) directed_cycle();
          ack_timeout = TIMEOUT_W'(timeout);
          directed_start((trial + 1) % NUM_SESSIONS, second);
          second_due = cycle + longint'(timeout);
          directed_cycle();

          limit = cycle + 2 * SPAN;
          while (!report_seen[second] && cycle < limit) directed_cycle();
          repeat (4) directed_cycle();
          what = "alone";
          if (shared == 1) what = "after a due timer";
          $display("[%0d] behind: offset %0d, timeout %0d, %s: start placed %0d, reported %0d cycles after its due cycle",
                   cycle, offset, timeout, what, behind_place[second], report_cycle[second] - second_due);
          if (shared == 1) begin
            check_behind_report("first", first, first_due, TICK + 1 + 4);
            check_behind_report("second", second, second_due, TICK + 3 + 3 + 1 + 4);
            if (behind_place[first] != AHEAD) begin
              fail($sformatf("behind: first timer %0d placed %0d", first, behind_place[first]));
            end
          end else begin
            check_behind_report("lone", second, second_due, TICK + 1 + 4);
          end
          trial++;
        end
      end
    end
    behind_watch = 1'b0;
    $display("[%0d] behind: %0d starts ahead of the walk, %0d in the bucket walked, %0d in a bucket not yet loaded",
             cycle, behind_places[AHEAD], behind_places[IN_WALKED], behind_places[IN_UNLOADED]);
    if (behind_places[IN_WALKED] == 0 || behind_places[IN_UNLOADED] == 0) begin
      fail("behind: no start in the bucket walked, or none in a bucket not yet loaded");
    end
    if (directed_reports != trial + trial / 2) begin
      fail($sformatf("behind: %0d reports, expected %0d", directed_reports, trial + trial / 2));
    end
    directed_end();
  endtask

  // ---------------------------------------------------------------------------
  // Timeouts longer than the span
  // ---------------------------------------------------------------------------

  bit              plan_used    [TIMERS];
  longint unsigned plan_start   [TIMERS];
  longint unsigned plan_due     [TIMERS];
  longint unsigned plan_answer  [TIMERS];
  longint unsigned plan_restart [TIMERS];
  longint unsigned plan_due_restarted [TIMERS];
  longint unsigned started_at   [TIMERS];
  longint unsigned answered_at  [TIMERS];
  bit              answered     [TIMERS];
  int              event_timer  [$];
  int              event_kind   [$];
  longint unsigned event_at     [$];
  int              long_checked = 0;
  int              long_reported = 0;
  int              long_answered = 0;
  int              long_restarts = 0;
  int              long_passes [4];

  // Add a timer to the plan, with an answer before its due time or none (answer 0)
  function automatic void plan_timer(int timer, longint unsigned start, longint unsigned due_at,
                                     longint unsigned answer);
    if (plan_used[timer]) fail($sformatf("long: timer %0d planned twice", timer));
    plan_used[timer] = 1'b1;
    plan_start[timer] = start;
    plan_due[timer] = due_at;
    plan_answer[timer] = answer;
    plan_restart[timer] = 0;
  endfunction

  // Start a planned timer again while it runs, with a new due time
  function automatic void plan_again(int timer, longint unsigned restart, longint unsigned due_at);
    plan_restart[timer] = restart;
    plan_due_restarted[timer] = due_at;
  endfunction

  // Put the starts, answers and restarts of the plan in time order
  function automatic void plan_events();
    event_timer.delete();
    event_kind.delete();
    event_at.delete();
    for (int t = 0; t < TIMERS; t++) begin
      if (!plan_used[t]) continue;
      for (int kind = 0; kind < 3; kind++) begin
        longint unsigned at;
        int position;
        if (kind == 1 && plan_answer[t] == 0) continue;
        if (kind == 2 && plan_restart[t] == 0) continue;
        at = kind == 2 ? plan_restart[t] : kind == 1 ? plan_answer[t] : plan_start[t];
        position = event_at.size();
        for (int i = 0; i < event_at.size(); i++) begin
          if (event_at[i] > at) begin
            position = i;
            break;
          end
        end
        event_timer.insert(position, t);
        event_kind.insert(position, kind);
        event_at.insert(position, at);
      end
    end
  endfunction

  // Set the timeout that gives the planned due time, then start the timer a cycle later.
  // The timeout is held for a few cycles after the start so the link sees the same value.
  task automatic long_start(int timer);
    int session;
    session = timer % NUM_SESSIONS;
    ack_timeout = TIMEOUT_W'(plan_due[timer] - (cycle + 1));
    directed_cycle();
    if (hold[session]) fail($sformatf("long: session %0d held at the start of timer %0d", session, timer));
    directed_start(session, timer);
    started_at[timer] = cycle;
    if (cycle + longint'(ack_timeout) != plan_due[timer]) begin
      fail($sformatf("long: timer %0d due at %0d, planned %0d", timer, cycle + longint'(ack_timeout),
                     plan_due[timer]));
    end
    directed_cycle();
    repeat (3) directed_cycle();
  endtask

  task automatic long_answer(int timer);
    if (cycle >= plan_due[timer]) fail($sformatf("long: answer of timer %0d came after its due time", timer));
    directed_unlink(timer);
    answered[timer] = 1'b1;
    answered_at[timer] = cycle;
    long_answered++;
    directed_cycle();
  endtask

  // Window of a report as the specification gives it for every report taken at once: a tick,
  // 3 cycles for each other timer linked at the due time in the timer's own or the previous
  // bucket, 16 for each earlier report still waiting, and one for each start or answer in
  // between. The 4 extra cycles cover the issue and write stages and the lane's take.
  function automatic longint unsigned long_window(int timer, longint unsigned reported);
    longint unsigned due_at;
    int others;
    int waiting;
    int work;
    due_at = plan_due[timer];
    others = 0;
    waiting = 0;
    work = 0;
    for (int u = 0; u < TIMERS; u++) begin
      longint unsigned distance;
      if (!plan_used[u] || u == timer) continue;
      distance = (due_at - plan_due[u]) % SPAN;
      if (started_at[u] != 0 && started_at[u] <= due_at && (!answered[u] || answered_at[u] > due_at) &&
          (report_count[u] == 0 || report_cycle[u] >= due_at) &&
          (distance < 2 * TICK || SPAN - distance < 2 * TICK)) begin
        others++;
      end
      if (report_count[u] != 0 && plan_due[u] < due_at && report_cycle[u] >= due_at) waiting++;
      if (started_at[u] != 0 && started_at[u] >= due_at && started_at[u] <= reported) work++;
      if (answered[u] && answered_at[u] >= due_at && answered_at[u] <= reported) work++;
    end
    return TICK + 3 * longint'(others) + 16 * longint'(waiting) + longint'(work) + 4;
  endfunction

  // Timers of 300,000 and 600,000 cycles are passed over by the walk once or twice before they
  // fall due. Some are left unanswered, some are answered after a pass, and one bucket holds
  // timers due in three turns of the wheel together with short ones due in the first. Timers
  // of another bucket are started again while the walk passes it.
  task automatic case_long_timeouts();
    longint unsigned begin_at;
    longint unsigned shared_due;
    longint unsigned last_due;
    int              sweep_first;
    int              sweep_count;
    longint unsigned restart_due;
    if (SPAN >= 300000 || 3 * SPAN <= 600000) begin
      fail($sformatf("long: needs a span between 200,000 and 300,000 cycles, not %0d", SPAN));
      return;
    end
    directed_begin("timeouts longer than the span", TIMEOUT_W'(SPAN / 2));
    for (int t = 0; t < TIMERS; t++) begin
      plan_used[t] = 1'b0;
      answered[t] = 1'b0;
      started_at[t] = 0;
    end
    begin_at = cycle + 16;
    shared_due = begin_at + 310000;

    // Unanswered timers past the span
    plan_timer(0, begin_at, begin_at + 300000, 0);
    plan_timer(256 + 1, begin_at + 10, begin_at + 10 + 600000, 0);

    // One bucket in three turns, with short and long timeouts in the first
    plan_timer(2, begin_at + 20, shared_due, 0);
    plan_timer(256 + 3, begin_at + 30, shared_due + SPAN, 0);
    plan_timer(4, begin_at + 40, shared_due + 2 * SPAN, 0);
    plan_timer(256 + 5, begin_at + 50, shared_due + 2, 0);
    plan_timer(6, begin_at + 60, shared_due + SPAN + 5, 0);
    plan_timer(256 + 7, shared_due - 1000, shared_due, 0);
    plan_timer(8, shared_due - SPAN - 1000, shared_due, 0);

    // Answered after one pass and after two
    plan_timer(10, begin_at + 80, begin_at + 80 + 300000, begin_at + 150000);
    plan_timer(256 + 11, begin_at + 90, begin_at + 90 + 600000, begin_at + 400000);
    plan_timer(12, begin_at + 100, shared_due + SPAN, shared_due + 1000);

    // Timers of the shared bucket's next turn, answered 4 cycles apart while the walk passes
    sweep_first = 16;
    sweep_count = 80;
    for (int k = 0; k < sweep_count; k++) begin
      int timer;
      timer = (k % 2 == 0) ? sweep_first + k : 256 + sweep_first + k;
      plan_timer(timer, begin_at + 110 + 10 * k, shared_due + SPAN + 3,
                 shared_due - 40 + 4 * longint'(k));
    end

    // Timers of a second bucket, started again 8 cycles apart while the walk passes it
    restart_due = shared_due + 10000;
    for (int k = 0; k < 48; k++) begin
      int timer;
      longint unsigned again;
      timer = (k % 2 == 0) ? 100 + k : 256 + 100 + k;
      again = restart_due - 16 + 8 * longint'(k);
      plan_timer(timer, begin_at + 1000 + 10 * k, restart_due + SPAN, 0);
      plan_again(timer, again, again + 300000);
    end

    // Drive the plan, then wait out the last window
    plan_events();
    $display("[%0d] long: %0d starts and answers planned, shared bucket due at %0d", cycle,
             event_at.size(), shared_due);
    for (int i = 0; i < event_at.size(); i++) begin
      while (cycle < event_at[i]) directed_cycle();
      if (event_kind[i] == 1) begin
        long_answer(event_timer[i]);
      end else begin
        if (event_kind[i] == 2) begin
          plan_due[event_timer[i]] = plan_due_restarted[event_timer[i]];
          long_restarts++;
        end
        long_start(event_timer[i]);
      end
      if (i % 20 == 19) $display("[%0d] long: %0d events applied", cycle, i + 1);
    end
    last_due = 0;
    for (int t = 0; t < TIMERS; t++) begin
      if (plan_used[t] && plan_due[t] > last_due) last_due = plan_due[t];
    end
    while (cycle < last_due + 4 * TICK) begin
      directed_cycle();
      if (cycle % 100000 == 0) $display("[%0d] long: %0d reports so far", cycle, directed_reports);
    end

    // Check every timer of the plan
    for (int t = 0; t < TIMERS; t++) begin
      if (!plan_used[t] && report_count[t] != 0) fail($sformatf("long: unplanned timer %0d reported", t));
      if (!plan_used[t]) continue;
      long_checked++;
      if (answered[t]) begin
        if (report_count[t] != 0) begin
          fail($sformatf("long: timer %0d answered at %0d, due at %0d, reported at %0d", t,
                         answered_at[t], plan_due[t], report_cycle[t]));
        end
      end else if (report_count[t] != 1) begin
        fail($sformatf("long: timer %0d due at %0d reported %0d times", t, plan_due[t],
                       report_count[t]));
      end else begin
        longint unsigned late;
        longint unsigned window;
        int passes;
        passes = int'((plan_due[t] - started_at[t]) / SPAN);
        if (passes < 4) long_passes[passes]++;
        long_reported++;
        if (report_cycle[t] < plan_due[t]) begin
          fail($sformatf("long: timer %0d reported at %0d before its due time %0d (started %0d)", t,
                         report_cycle[t], plan_due[t], started_at[t]));
        end else begin
          late = report_cycle[t] - plan_due[t];
          window = long_window(t, report_cycle[t]);
          $display("[%0d] long: timer %0d started %0d, due %0d, %0d full turns, reported %0d cycles late, window %0d",
                   cycle, t, started_at[t], plan_due[t], passes, late, window);
          if (late > window) fail($sformatf("long: timer %0d reported outside its window", t));
        end
      end
    end
    $display("[%0d] long: %0d timers, %0d reported (%0d after one full turn, %0d after two, %0d after three), %0d answered, %0d started again",
             cycle, long_checked, long_reported, long_passes[1], long_passes[2], long_passes[3], long_answered,
             long_restarts);
    if (long_passes[1] == 0 || long_passes[2] == 0) fail("long: no report after one and after two full turns");
    if (directed_reports != long_reported) begin
      fail($sformatf("long: %0d reports taken, %0d timers reported", directed_reports, long_reported));
    end
    directed_end();
  endtask

  task automatic run(longint unsigned count);
    for (longint unsigned i = 0; i < count; i++) begin
      step();
      if (dut.u_engine.restart) engine_restarts++;
      if (dut.u_engine.write_active && dut.u_engine.write_op_q == 2'd3 &&
          dut.u_engine.write_linked && dut.step_suppressed) begin
        suppressed_steps++;
      end
      if (quiet || cycle % 4 == 0) watch();
    end
  endtask

  initial begin
    longint unsigned phase;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($urandom(seed));
    timeout_max = 3 * SPAN;
    for (int s = 0; s < NUM_SESSIONS; s++) session_free_at[s] = 0;
    clear_model();
    $display("wheel test: %0d handles, %0d buckets of %0d cycles, seed %0d, %0d cycles",
             HANDLE_DEPTH, 2 ** BUCKET_W, TICK, seed, cycles);

    // Start from the random initial state the simulator gives the RAMs
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    ack_timeout = TIMEOUT_W'(pick_timeout());
    phase = cycles / 8;
    if (init_done) fail("initialization done at reset");
    check_sweep("reset");

    // Run only the long timeouts, or only the starts behind the walk, when asked
    if ($test$plusargs("long")) begin
      case_long_timeouts();
    end else if ($test$plusargs("behind")) begin
      case_link_behind_walk();
    end else begin
      $display("[%0d] random starts, answers and timeouts", cycle);
      run(phase);
      for (int k = 0; k < 4; k++) begin
        set_timeout(TIMEOUT_W'(pick_timeout()));
        run(phase / 8);
      end

      $display("[%0d] lane takes no reports for a while, so the wheel falls behind", cycle);
      take_percent = 0;
      start_percent = 40;
      relaxed_until = cycle + 64 * SPAN;
      run(2 * SPAN);
      relaxed_until = cycle + 8 * SPAN;
      take_percent = 70;
      start_percent = 10;
      run(phase);

      $display("[%0d] timeout 0 turns the wheel off, then on again", cycle);
      set_timeout('0);
      run(phase / 4);
      set_timeout(TIMEOUT_W'(pick_timeout()));
      run(phase);

      $display("[%0d] timeout off for one cycle with timers running", cycle);
      for (int k = 0; k < 3; k++) begin
        int running_before;
        running_before = timed_count;
        set_timeout('0);
        run(1);
        set_timeout(TIMEOUT_W'(pick_timeout()));
        check_sweep("turn-off");
        if (running_before == 0) fail("no timer running when the timeout was turned off");
        run(phase / 8);
      end

      $display("[%0d] answers close behind their starts, and restarts", cycle);
      answer_gap = 0;
      restart_percent = 20;
      start_percent = 20;
      set_timeout(TIMEOUT_W'(SPAN / 2));
      run(phase);
      answer_gap = 10;
      restart_percent = 0;
      start_percent = 10;

      $display("[%0d] reset in mid-traffic", cycle);
      reset_pulse(3);
      run(phase);
      reset_pulse(1);
      set_timeout(TIMEOUT_W'(SPAN + TICK / 2));
      run(phase);

      $display("[%0d] timeouts longer than the span", cycle);
      set_timeout(TIMEOUT_W'(2 * SPAN + 3));
      run(phase);

      $display("[%0d] light traffic, every report taken at once", cycle);
      take_percent = 100;
      start_percent = 1;
      relaxed_until = cycle + 4 * SPAN;
      run(4 * SPAN);
      quiet = 1'b1;
      set_timeout(TIMEOUT_W'(3 * TICK / 2));
      run(phase / 2);
      set_timeout(TIMEOUT_W'(SPAN - 5));
      run(phase / 2);
      quiet = 1'b0;
      take_percent = 70;

      $display("[%0d] drain: no more starts", cycle);
      start_percent = 0;
      run(4 * SPAN + 1000);
      for (int t = 0; t < TIMERS; t++) begin
        if (state[t] == TIMED) fail($sformatf("timer %0d still running at the end", t));
      end

      case_start_during_sweep();
      case_backlog();
      case_answer_at_restart();
      case_turn_off_in_write_stage();

      $display("starts %0d (timed %0d), reports %0d (%0d past the span), answers %0d",
               starts, timed_starts, reports, long_reports, unlinks);
      $display("resets %0d, off periods %0d, worst lateness %0d cycles", resets, off_periods,
               worst_late);
      $display("light traffic: %0d reports, worst lateness %0d cycles", quiet_reports,
               worst_quiet_late);
      $display("answers 0 to 7 cycles after their starts: %0d %0d %0d %0d %0d %0d %0d %0d",
               gap_answers[0], gap_answers[1], gap_answers[2], gap_answers[3], gap_answers[4],
               gap_answers[5], gap_answers[6], gap_answers[7]);
      $display("restarts %0d (%0d found linked), steps on answered timers %0d", restarts,
               engine_restarts, suppressed_steps);
      $display("sweeps %0d, cycles held by a sweep %0d", sweeps, sweep_hold_cycles);
      if (reports == 0 || unlinks == 0 || long_reports == 0 || quiet_reports == 0) begin
        fail("traffic did not reach every case");
      end
      for (int g = 0; g < 8; g++) begin
        if (gap_answers[g] == 0) fail($sformatf("no answer %0d cycles after its start", g));
      end
      if (engine_restarts == 0 || sweeps < 6 || sweep_hold_cycles == 0) begin
        fail("restarts or sweeps not reached");
      end
    end

    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "wheel test failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
