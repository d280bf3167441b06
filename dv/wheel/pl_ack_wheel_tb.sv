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
  // Cycle model, checked against every report offer and hold bit
  // ---------------------------------------------------------------------------

  localparam int unsigned MODEL_DUE_W = TIMEOUT_W - TICK_W + 2;

  pl_ack_wheel_model_pkg::pl_ack_wheel_model model;
  int              model_errors = 0;
  longint unsigned model_offers = 0;
  bit              model_hold_check = 1'b1;
  longint unsigned model_trace = 0;

  // Start issues of the wheel in model cycles, noted while a laps case asks
  bit              issue_watch = 1'b0;
  longint unsigned issue_cycles [$];
  int              issue_timers [$];

  function automatic void model_fail(string what);
    model_errors++;
    if (model_errors <= 20) $display("[%0d] ERROR model cycle %0d: %s", cycle, model.cycle, what);
  endfunction

  // Check the start issues noted since the watch began against the cycles and timers given
  function automatic void expect_issues(string name, longint unsigned at[], int timer[]);
    string seen;
    string expected;
    seen = "";
    expected = "";
    foreach (issue_cycles[i]) seen = {seen, $sformatf(" %0d (timer %0d)", issue_cycles[i], issue_timers[i])};
    foreach (at[i]) expected = {expected, $sformatf(" %0d (timer %0d)", at[i], timer[i])};
    $display("[%0d] %s: start issues in cycles%s, expected%s", cycle, name, seen, expected);
    if (issue_cycles.size() != at.size()) begin
      fail($sformatf("%s: %0d start issues, expected %0d", name, issue_cycles.size(), at.size()));
      return;
    end
    foreach (at[i]) begin
      if (issue_cycles[i] != at[i] || issue_timers[i] != timer[i]) begin
        fail($sformatf("%s: start issue %0d of timer %0d in cycle %0d, expected timer %0d in %0d", name, i,
                       issue_timers[i], issue_cycles[i], timer[i], at[i]));
      end
    end
  endfunction

  // Step the model with what the wheel samples at this edge, and compare the offer it made
  always @(posedge clk) begin
    if (!rst_n) begin
      model.reset();
    end else begin
      bit valid[NUM_SESSIONS];
      int timer[NUM_SESSIONS];
      int offered;
      if (model_hold_check) begin
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          if (hold[s] != model.hold(s, longint'(ack_timeout))) begin
            model_fail($sformatf("hold of session %0d is %0d, model %0d (sweep end %0d, queue %0d)", s,
                                 hold[s], !hold[s], model.sweep_end, model.starts[s].size()));
          end
        end
      end
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        valid[s] = start_valid[s];
        timer[s] = {start_cancel[s], start_handle[s][HANDLE_ADDR_W-1:0]};
      end
      offered = {report_cancel, report_handle[HANDLE_ADDR_W-1:0]};
      if (model_trace != 0 && model.cycle + 4 >= model_trace && model.cycle <= model_trace + 4) begin
        $display("[%0d] trace cycle %0d: starts %b, unlink %0d timer %0d, dut start issue %0d",
                 cycle, model.cycle, start_valid, unlink_valid,
                 {unlink_cancel, unlink_handle[HANDLE_ADDR_W-1:0]}, dut.u_engine.start_issue);
        model.show();
      end
      if (issue_watch && dut.u_engine.start_issue) begin
        issue_cycles.push_back(model.cycle);
        issue_timers.push_back(int'(dut.u_engine.issue_timer));
      end
      model.step(longint'(ack_timeout), valid, timer, unlink_valid,
                 {unlink_cancel, unlink_handle[HANDLE_ADDR_W-1:0]}, report_take && report_valid);
      if (model.offer_valid) model_offers++;
      if (dut.u_engine.start_issue != model.start_issued) begin
        model_fail($sformatf("start issue %0d, model %0d", dut.u_engine.start_issue,
                             model.start_issued));
        if (model_errors <= 6) model.show();
      end
      if (report_valid != model.offer_valid) begin
        model_fail($sformatf("report offered %0d (timer %0d), model %0d (timer %0d)", report_valid,
                             offered, model.offer_valid, model.offer_timer));
      end else if (report_valid && offered != model.offer_timer) begin
        model_fail($sformatf("report of timer %0d offered, model timer %0d", offered,
                             model.offer_timer));
      end
    end
  end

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
    int              timer;
    int              next;
    bit              restarted;
    longint unsigned first;
    longint unsigned at [];
    int              issued [];
    timer = 7;
    next = 9;
    directed_begin("an answer in the cycle a restart is first issued", TIMEOUT_W'(TICK));
    directed_start(2, timer);
    directed_cycle();
    repeat (8) directed_cycle();
    directed_start(2, timer);
    directed_cycle();
    directed_start(2, next);
    while (!(dut.u_engine.start_issue && dut.u_engine.issue_timer == timer)) directed_cycle();

    // The withdrawn restart is dropped in the write stage of its first issue, so the session's
    // next start is issued two cycles after it
    first = model.cycle;
    issue_cycles.delete();
    issue_timers.delete();
    issue_watch = 1'b1;
    directed_unlink(timer);
    directed_cycle();
    restarted = dut.u_engine.restart;
    repeat (8) directed_cycle();
    issue_watch = 1'b0;
    at = '{first, first + 2};
    issued = '{timer, next};
    expect_issues("restart", at, issued);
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
  // Bucket laps
  // ---------------------------------------------------------------------------

  localparam longint unsigned BUCKETS = 2 ** BUCKET_W;
  localparam int FILL_FIRST = TIMERS / 2;

  longint unsigned offer_at    [TIMERS];
  int              offer_total [TIMERS];
  int              fill_next = FILL_FIRST;
  bit              feeding = 1'b0;
  longint unsigned feed_timeout = 0;
  longint unsigned window_from = 0;
  longint unsigned window_to = 0;
  int              window_issues = 0;
  int              laps_checks = 0;

  // Note each offer taken by the lane in model cycles, and the wheel's start issues in a window
  always @(posedge clk) begin
    if (rst_n && report_valid && report_take) begin
      int timer;
      timer = {report_cancel, report_handle[HANDLE_ADDR_W-1:0]};
      offer_at[timer] = model.cycle;
      offer_total[timer]++;
    end
    if (rst_n && model.cycle >= window_from && model.cycle < window_to &&
        dut.u_engine.start_issue) begin
      window_issues++;
    end
  end

  // Check that no lap word is written while the wheel sweeps
  function automatic void check_lap_sweep();
    if (dut.u_engine.sweep_q && dut.u_engine.u_lap.lap_write) begin
      fail($sformatf("lap of bucket %0d written during a sweep", dut.u_engine.u_lap.lap_write_bucket));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) check_lap_sweep();
  end

  // Model cycle that the inputs set now are sampled in
  function automatic longint unsigned now_cycle();
    return model.cycle;
  endfunction

  function automatic longint unsigned timeout_to(longint unsigned due_tick, longint unsigned slack);
    return due_tick * TICK - now_cycle() - slack;
  endfunction

  // Move to the cycle given, feeding filler starts while asked
  task automatic laps_cycle();
    directed_cycle();
    if (feeding) begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (model.starts[s].size() < 2 && !hold[s] && fill_next < TIMERS) begin
          ack_timeout = TIMEOUT_W'(feed_timeout);
          directed_start(s, fill_next);
          fill_next++;
        end
      end
    end
  endtask

  task automatic laps_wait(longint unsigned at);
    if (now_cycle() > at) fail($sformatf("laps: cycle %0d already past", at));
    while (now_cycle() < at) laps_cycle();
  endtask

  // Start one timer due in the tick given, in the cycle it is called for
  task automatic laps_start(int session, int timer, longint unsigned due_tick, longint unsigned slack);
    ack_timeout = TIMEOUT_W'(timeout_to(due_tick, slack));
    directed_start(session, timer);
    offer_total[timer] = 0;
  endtask

  function automatic void laps_expect(string name, int timer, longint unsigned at);
    laps_checks++;
    if (offer_total[timer] != 1) begin
      fail($sformatf("laps: %s timer %0d offered %0d times, expected once in cycle %0d", name, timer,
                     offer_total[timer], at));
    end else if (offer_at[timer] != at) begin
      fail($sformatf("laps: %s timer %0d offered in cycle %0d, expected %0d", name, timer,
                     offer_at[timer], at));
    end
  endfunction

  function automatic void laps_expect_none(string name, int timer);
    laps_checks++;
    if (offer_total[timer] != 0) begin
      fail($sformatf("laps: %s timer %0d offered in cycle %0d, expected no report", name, timer,
                     offer_at[timer]));
    end
  endfunction

  // Keep every session supplied with starts through the visit of tick, and count the wheel's
  // start issues in its first cycles. A passed bucket costs the starts one cycle, its load.
  task automatic laps_window(string name, longint unsigned tick, int length, int expected);
    feed_timeout = 5 * SPAN + 8 * TICK;
    laps_wait(tick * TICK - 8);
    feeding = 1'b1;
    window_issues = 0;
    window_from = tick * TICK;
    window_to = tick * TICK + longint'(length);
    laps_wait(window_to + 1);
    feeding = 1'b0;
    laps_checks++;
    $display("[%0d] laps: %s, %0d start issues in the %0d cycles from %0d, expected %0d", cycle, name,
             window_issues, length, window_from, expected);
    if (window_issues != expected) begin
      fail($sformatf("laps: %s, %0d start issues in the window, expected %0d", name, window_issues,
                     expected));
    end
    window_to = 0;
    if (fill_next >= TIMERS) fail("laps: filler timers ran out");

    // Answer the fillers, one every 4 cycles, so they can start again
    for (int t = FILL_FIRST; t < fill_next; t++) begin
      directed_unlink(t);
      repeat (4) laps_cycle();
    end
    fill_next = FILL_FIRST;
  endtask

  // EW-3: a bucket keeps lap C from an unlinked timer and holds a timer of lap C + 15. The
  // timeout is then rewritten short, and a start linked while the walk is in the bucket must
  // lower the lap that the end of the bucket writes.
  task automatic case_laps_ew3();
    longint unsigned bucket;
    longint unsigned lap_c;
    longint unsigned tick_u;
    longint unsigned tick_a;
    longint unsigned tick_n;
    longint unsigned load;
    int              unlinked;
    int              kept;
    int              late;
    directed_begin("laps: a start linked into the loaded bucket lowers its lap", TIMEOUT_W'(SPAN));
    bucket = 5;
    lap_c = 2;
    tick_u = lap_c * BUCKETS + bucket;
    tick_a = (lap_c + 15) * BUCKETS + bucket;
    tick_n = (lap_c + 1) * BUCKETS + bucket;
    unlinked = 1;
    kept = 2;
    late = 3;

    // Timer U sets the lap, A joins at lap C + 15, then U is answered
    laps_wait(2 * TICK);
    laps_start(0, unlinked, tick_u, 0);
    laps_cycle();
    laps_start(1, kept, tick_a, 7);
    laps_cycle();
    laps_wait(4 * TICK);
    directed_unlink(unlinked);
    laps_cycle();

    // The walk loads the bucket at lap C. A start captured in the load's issue cycle is linked
    // in the cycle after the load's write stage, with ACK_TIMEOUT below the span.
    load = tick_u * TICK;
    laps_wait(load);
    laps_start(2, late, tick_n, 100);
    if (longint'(ack_timeout) >= SPAN) fail("laps: EW-3 timeout not below the span");
    laps_cycle();
    laps_wait(tick_n * TICK + 16);
    laps_expect("EW-3 late-lap start", late, tick_n * TICK + 4);
    laps_expect_none("EW-3 answered", unlinked);
    if (model.link_beside[1] == 0) fail("laps: EW-3 start not linked after the load's write stage");
    laps_wait(tick_a * TICK + 16);
    laps_expect("EW-3 lap C + 15", kept, tick_a * TICK + 4);
    directed_end();
  endtask

  // EW-4: after reset, and after the wheel is turned off and on, timers between one and two
  // spans out are passed one span before they are due, however their lap words were left
  task automatic case_laps_ew4();
    longint unsigned due;
    int              count;
    count = 24;
    directed_begin("laps: links after reset with timeouts between one and two spans",
                   TIMEOUT_W'(SPAN));
    fill_next = FILL_FIRST;

    // A burst into bucket 12 at lap 1 while the walk is at lap 0, one start a cycle so that
    // the timers are linked in order
    due = BUCKETS + 12;
    laps_wait(TICK + 2);
    for (int i = 0; i < count; i++) begin
      laps_start(i % NUM_SESSIONS, 8 + i, due, longint'(i));
      laps_cycle();
    end
    laps_cycle();
    if (timeout_to(due, 0) <= SPAN || timeout_to(due, 0) >= 2 * SPAN) begin
      fail("laps: EW-4 burst not between one and two spans");
    end
    laps_window("EW-4 after reset, bucket passed one span early", 12, 32, 31);

    // Every timer of the burst reported at its due tick, two cycles apart, last linked first
    laps_wait(due * TICK + 4 + 2 * longint'(count) + 8);
    for (int i = 0; i < count; i++) begin
      laps_expect("EW-4 burst", 8 + i, due * TICK + 4 + 2 * longint'(count - 1 - i));
    end

    // Leave a lap word behind, turn the wheel off and on, then fill the bucket again
    $display("[%0d] directed: laps after an off and on sweep", cycle);
    laps_wait(30 * TICK);
    laps_start(0, 40, 34, 0);
    laps_cycle();
    laps_wait(31 * TICK);
    ack_timeout = '0;
    laps_cycle();
    ack_timeout = TIMEOUT_W'(SPAN);
    laps_cycle();
    laps_wait(model.sweep_end + 2);
    due = 4 * BUCKETS + 2;
    laps_wait(40 * TICK);
    for (int i = 0; i < count; i++) begin
      laps_start(i % NUM_SESSIONS, 8 + i, due, 0);
      laps_cycle();
    end
    laps_cycle();
    laps_window("EW-4 after an off and on sweep, bucket passed one span early", 50, 32, 31);
    laps_wait(due * TICK + 4 + 2 * longint'(count) + 8);
    laps_expect_none("EW-4 stopped", 40);
    for (int i = 0; i < count; i++) begin
      laps_expect("EW-4 burst after the sweep", 8 + i, due * TICK + 4 + 2 * longint'(count - 1 - i));
    end
    directed_end();
  endtask

  // A bucket holding due timers and timers of later laps. The walk reports the due ones,
  // passes the others and writes the earliest of their laps, which it then passes until due.
  task automatic case_laps_mixed();
    longint unsigned bucket;
    longint unsigned lap_c;
    longint unsigned due_tick [6];
    longint unsigned load;
    int              position;
    directed_begin("laps: a bucket of due and not yet due timers", TIMEOUT_W'(SPAN));
    fill_next = FILL_FIRST;
    bucket = 9;
    lap_c = 3;
    due_tick[0] = lap_c * BUCKETS + bucket;
    due_tick[1] = (lap_c + 2) * BUCKETS + bucket;
    due_tick[2] = lap_c * BUCKETS + bucket;
    due_tick[3] = (lap_c + 5) * BUCKETS + bucket;
    due_tick[4] = (lap_c + 3) * BUCKETS + bucket;
    due_tick[5] = lap_c * BUCKETS + bucket;
    laps_wait(2 * TICK);
    for (int i = 0; i < 6; i++) begin
      laps_start(i % NUM_SESSIONS, 16 + i, due_tick[i], 3);
      laps_cycle();
    end

    // Lap C: the list runs from the last linked, a step of two cycles each
    load = due_tick[0] * TICK;
    laps_wait(load + 40);
    for (int i = 0; i < 6; i++) begin
      position = 5 - i;
      if (due_tick[i] == due_tick[0]) begin
        laps_expect("mixed, due at lap C", 16 + i, load + 4 + 2 * longint'(position));
      end
    end

    // Lap C + 1 is passed; at C + 2 the list holds timers 4, 3 and 1 in that order
    laps_window("mixed, lap C + 1 passed", due_tick[1] - BUCKETS, 32, 31);
    laps_wait(due_tick[1] * TICK + 40);
    laps_expect("mixed, due at lap C + 2", 17, due_tick[1] * TICK + 4 + 4);
    laps_wait(due_tick[4] * TICK + 40);
    laps_expect("mixed, due at lap C + 3", 20, due_tick[4] * TICK + 4);
    laps_window("mixed, lap C + 4 passed", due_tick[3] - BUCKETS, 32, 31);
    laps_wait(due_tick[3] * TICK + 40);
    laps_expect("mixed, due at lap C + 5", 19, due_tick[3] * TICK + 4);
    directed_end();
  endtask

  // Links to one bucket while the walk loads it, at every offset around the load and the end.
  // The bucket holds one due timer, and each link is of the next lap, reported one span later.
  task automatic case_laps_beside_load();
    int trial;
    trial = 0;
    directed_begin("laps: links beside the load and the end of a bucket", TIMEOUT_W'(SPAN));
    for (int offset = -4; offset <= 6; offset++) begin
      for (int pair = 0; pair < 2; pair++) begin
        longint unsigned tick;
        longint unsigned load;
        int              due_timer;
        int              first;
        tick = BUCKETS + 2 + longint'(trial) * 3;
        load = tick * TICK;
        due_timer = 32 + 3 * trial;
        first = due_timer + 1;
        laps_wait(load - 2 * TICK);
        laps_start(0, due_timer, tick, 0);
        laps_cycle();

        // One link, or two back to back from two sessions
        laps_wait(longint'(load) + longint'(offset));
        laps_start(1, first, tick + BUCKETS, 0);
        if (pair == 1) laps_start(2, first + 1, tick + BUCKETS, 1);
        laps_cycle();
        laps_wait(load + 40);
        laps_checks++;
        if (offer_total[due_timer] != 1 || offer_at[due_timer] < load + 4 ||
            offer_at[due_timer] > load + 12) begin
          fail($sformatf("laps: beside, due timer %0d offered %0d times, last in cycle %0d", due_timer,
                         offer_total[due_timer], offer_at[due_timer]));
        end
        trial++;
      end
    end
    laps_wait((BUCKETS + 2 + longint'(trial) * 3 + BUCKETS) * TICK + 64);
    $display("[%0d] laps: links beside a load: %0d in its issue cycle, %0d after its write stage, %0d in the end cycle",
             cycle, model.link_beside[0], model.link_beside[1], model.link_beside[2]);
    if (model.link_beside[0] == 0 || model.link_beside[1] == 0 || model.link_beside[2] == 0) begin
      fail("laps: a link beside the load or the end was not reached");
    end
    for (int t = 0; t < trial; t++) begin
      laps_checks++;
      if (offer_total[33 + 3 * t] != 1) fail($sformatf("laps: beside, timer %0d not reported once", 33 + 3 * t));
    end
    directed_end();
  endtask

  // A start linked behind the walk into the next bucket, in the cycle of the end of the
  // walk's bucket. The next bucket last held a timer of a later lap that was answered, so its
  // lap word must be set by the link, or the walk bypasses the due start.
  task automatic case_laps_end_next();
    longint unsigned tick;
    longint unsigned load;
    int              later;
    int              due_timer;
    int              behind;
    longint unsigned end_next_before;
    directed_begin("laps: a link behind the walk into the next bucket in the end cycle",
                   TIMEOUT_W'(SPAN));
    end_next_before = model.link_beside[3];
    tick = 2 * BUCKETS + 6;
    later = 50;
    due_timer = 51;
    behind = 52;

    // Leave lap C + 5 in the next bucket, then empty it
    laps_wait(TICK + 3);
    laps_start(0, later, tick + 1 + 5 * BUCKETS, 0);
    laps_cycle();
    laps_wait(2 * TICK);
    directed_unlink(later);
    laps_cycle();

    // One due timer in the walk's bucket, and a start due by the walk's tick captured two
    // cycles after the load, so that its link is in its write stage in the end's cycle
    laps_wait((tick - 4) * TICK);
    laps_start(1, due_timer, tick, 0);
    laps_cycle();
    load = tick * TICK;
    laps_wait(load + 2);
    ack_timeout = TIMEOUT_W'(1);
    directed_start(2, behind);
    offer_total[behind] = 0;
    laps_cycle();
    laps_wait((tick + 1) * TICK + 16);
    laps_expect("end-next, due timer", due_timer, load + 4);
    laps_expect("end-next, start behind the walk", behind, (tick + 1) * TICK + 4);
    if (model.link_beside[3] != end_next_before + 1) fail("laps: end-next link not in the end cycle");
    laps_wait((tick + 1 + 6 * BUCKETS) * TICK);
    laps_expect_none("end-next, answered", later);
    directed_end();
  endtask

  // A link into another bucket in its write stage in the end cycle of a bucket whose walk
  // passed a timer. The end must write the running lap into the walk's bucket, not the
  // bucket of the link, or the link's due timer is bypassed.
  task automatic case_laps_end_other();
    longint unsigned tick     [3];
    int              passed   [3];
    int              due_timer[3];
    int              other    [3];
    longint unsigned end_other_before;
    directed_begin("laps: a link into another bucket in the end cycle after a passed timer",
                   TIMEOUT_W'(SPAN));
    end_other_before = model.link_beside[3];
    for (int trial = 0; trial < 3; trial++) begin
      tick[trial] = 2 * BUCKETS + 3 + 4 * longint'(trial);
      passed[trial] = 20 + 3 * trial;
      due_timer[trial] = passed[trial] + 1;
      other[trial] = passed[trial] + 2;
    end

    // Link a timer of the next lap, then a due one that heads the list
    laps_wait(TICK + 3);
    for (int trial = 0; trial < 3; trial++) begin
      laps_start(0, passed[trial], tick[trial] + BUCKETS, 0);
      laps_cycle();
      laps_start(1, due_timer[trial], tick[trial], 0);
      laps_cycle();
    end

    // Capture a start due two buckets ahead, 3 to 5 cycles after each load
    for (int trial = 0; trial < 3; trial++) begin
      laps_wait(tick[trial] * TICK + 3 + longint'(trial));
      laps_start(2, other[trial], tick[trial] + 2, 0);
      laps_cycle();
    end

    // Check each report at its tick
    laps_wait((tick[2] + BUCKETS) * TICK + 16);
    for (int trial = 0; trial < 3; trial++) begin
      laps_expect("end-other, due timer", due_timer[trial], tick[trial] * TICK + 4);
      laps_expect("end-other, link into another bucket", other[trial], (tick[trial] + 2) * TICK + 4);
      laps_expect("end-other, passed timer", passed[trial], (tick[trial] + BUCKETS) * TICK + 4);
    end
    if (model.link_beside[3] == end_other_before) fail("laps: end-other link not in an end cycle");
    directed_end();
  endtask

  // A turn-off with no link since the reset sweep leaves every lap word and RAM as it is, so
  // the wheel does not sweep again and holds no session when it is turned on
  task automatic case_laps_off_unlinked();
    longint unsigned sweep_before;
    directed_begin("laps: a turn-off with no link since reset", TIMEOUT_W'(SPAN));
    sweep_before = model.sweep_end;
    laps_wait(TICK);
    ack_timeout = '0;
    laps_cycle();
    laps_cycle();
    ack_timeout = TIMEOUT_W'(SPAN);
    for (int i = 0; i < TIMERS; i++) begin
      laps_cycle();
      if (dut.u_engine.sweep_q || hold != '0) begin
        fail("laps: a turn-off with no link since reset swept the wheel");
        break;
      end
    end
    laps_checks++;
    if (model.sweep_end != sweep_before) fail("laps: model swept after a turn-off with no link");
    directed_end();
  endtask

  // ACK_TIMEOUT 0xFFFF_FFFF, in a bucket with a short timer. The bucket is passed lap after lap.
  task automatic case_laps_longest();
    longint unsigned short_tick;
    int              longest;
    int              short_timer;
    directed_begin("laps: ACK_TIMEOUT 0xFFFF_FFFF", TIMEOUT_W'(SPAN));
    fill_next = FILL_FIRST;
    longest = 3;
    short_timer = 4;
    laps_wait(TICK + 5);
    ack_timeout = '1;
    directed_start(0, longest);
    offer_total[longest] = 0;
    laps_cycle();
    short_tick = (now_cycle() - 1 + 64'hFFFF_FFFF + TICK - 4) / TICK % BUCKETS + BUCKETS;
    laps_start(1, short_timer, short_tick, 0);
    laps_cycle();
    laps_wait(short_tick * TICK + 20);
    laps_expect("longest, short timer beside it", short_timer, short_tick * TICK + 4);
    laps_window("longest, bucket passed a lap later", short_tick + BUCKETS, 32, 31);
    laps_window("longest, bucket passed two laps later", short_tick + 2 * BUCKETS, 32, 31);
    laps_wait((short_tick + 4 * BUCKETS) * TICK);
    laps_expect_none("longest", longest);
    directed_unlink(longest);
    laps_cycle();
    directed_end();
  endtask

  // A link in its write stage in the cycle of the end of its bucket, with a lap earlier than
  // the running lap of a timer passed in the bucket. The end must write the link's lap, so the
  // next lap's visit reports the link rather than bypassing the bucket.
  task automatic case_laps_end_link();
    longint unsigned bucket;
    longint unsigned lap_c;
    longint unsigned tick;
    longint unsigned load;
    longint unsigned end_links_before;
    int              due_timer;
    int              passed;
    int              linked_late;
    directed_begin("laps: a link in the end cycle with a lap before the running lap", TIMEOUT_W'(SPAN));
    bucket = 11;
    lap_c = 2;
    tick = lap_c * BUCKETS + bucket;
    load = tick * TICK;
    due_timer = 24;
    passed = 25;
    linked_late = 26;

    // Timer due at lap C, then one of lap C + 2 at the head of the bucket
    laps_wait(2 * TICK);
    laps_start(0, due_timer, tick, 0);
    laps_cycle();
    laps_start(1, passed, tick + 2 * BUCKETS, 0);
    laps_cycle();

    // The walk loads in the tick's first cycle, passes the head in load + 2, reports the due
    // timer in load + 4 and ends in load + 6. A start captured in load + 4 is issued in
    // load + 5, so its write stage is the end's cycle.
    end_links_before = model.link_beside[2];
    laps_wait(load + 4);
    laps_start(2, linked_late, tick + BUCKETS, 0);
    laps_cycle();
    laps_wait(load + 16);
    laps_expect("end-link, due at lap C", due_timer, load + 6);
    if (model.link_beside[2] != end_links_before + 1) fail("laps: end-link start not in its write stage at the end");

    // Lap C + 1 reports the link first, then passes the lap C + 2 timer again
    laps_wait((tick + BUCKETS) * TICK + 16);
    laps_expect("end-link, link of lap C + 1", linked_late, (tick + BUCKETS) * TICK + 4);
    laps_wait((tick + 2 * BUCKETS) * TICK + 16);
    laps_expect("end-link, passed at lap C and C + 1", passed, (tick + 2 * BUCKETS) * TICK + 4);
    directed_end();
  endtask

  // A restart aimed at an empty bucket, with its write stage in the first cycle of that
  // bucket's tick. The walk loads the bucket, finds it empty and ends it, which takes a cycle
  // from the starts. The first bucket's lap word is left as the simulator filled the RAM. The
  // second's holds a lap after the walk's from a timer that was answered, so a bypass there
  // would save that cycle.
  task automatic case_laps_restart_empty();
    longint unsigned tick [2];
    int              restarted;
    int              other;
    int              answered;
    tick[0] = 4;
    tick[1] = 10;
    restarted = 40;
    other = 41;
    answered = 42;
    directed_begin("laps: a restart aimed at an empty bucket in its tick's first cycle", TIMEOUT_W'(SPAN));
    for (int trial = 0; trial < 2; trial++) begin
      longint unsigned first;
      longint unsigned at [];
      int              timer [];
      first = tick[trial] * TICK;

      // Link the timer far from the bucket, and leave a later lap in the second bucket
      laps_wait((tick[trial] - 3) * TICK + 10);
      laps_start(0, restarted, tick[trial] + 3, 0);
      if (trial == 1) laps_start(1, answered, tick[trial] + 3 * BUCKETS, 0);
      laps_cycle();
      if (trial == 1) begin
        laps_wait((tick[trial] - 3) * TICK + 20);
        directed_unlink(answered);
        laps_cycle();
      end

      // The restart is captured two cycles before the tick and issued in its last cycle. The
      // other start, captured a cycle later, waits for the load and is issued in its write
      // stage, then the end takes first + 2 and the restart's second issue first + 3.
      laps_wait(first - 2);
      issue_cycles.delete();
      issue_timers.delete();
      issue_watch = 1'b1;
      laps_start(0, restarted, tick[trial], 0);
      laps_cycle();
      laps_start(1, other, tick[trial] + 1, 0);
      laps_cycle();
      laps_wait(first + 8);
      issue_watch = 1'b0;
      at = '{first - 1, first + 1, first + 3};
      timer = '{restarted, other, restarted};
      laps_checks++;
      expect_issues(trial == 0 ? "laps: restart-empty, lap word from reset" :
                    "laps: restart-empty, later lap word", at, timer);

      // Both go into the next bucket, the restart at its head
      laps_wait((tick[trial] + 1) * TICK + 16);
      laps_expect("restart-empty, restarted timer", restarted, (tick[trial] + 1) * TICK + 4);
      laps_expect("restart-empty, other start", other, (tick[trial] + 1) * TICK + 6);
    end
    laps_wait((tick[1] + 3 * BUCKETS) * TICK + 16);
    laps_expect_none("restart-empty, answered", answered);
    directed_end();
  endtask

  // A bucket keeps lap C from a timer that is answered after a timer of lap C + 3 joined. The
  // walk loads it at lap C, passes that timer and ends, writing lap C + 3, so the visits of
  // laps C + 1 and C + 2 are bypassed in one load.
  task automatic case_laps_answered_first();
    longint unsigned bucket;
    longint unsigned lap_c;
    longint unsigned tick_u;
    longint unsigned tick_a;
    int              unlinked;
    int              kept;
    directed_begin("laps: a bucket whose lap was set by an answered timer", TIMEOUT_W'(SPAN));
    fill_next = FILL_FIRST;
    bucket = 6;
    lap_c = 2;
    tick_u = lap_c * BUCKETS + bucket;
    tick_a = (lap_c + 3) * BUCKETS + bucket;
    unlinked = 28;
    kept = 29;
    laps_wait(2 * TICK);
    laps_start(0, unlinked, tick_u, 0);
    laps_cycle();
    laps_start(1, kept, tick_a, 0);
    laps_cycle();
    laps_wait(4 * TICK);
    directed_unlink(unlinked);
    laps_cycle();

    // Lap C costs the starts the load, the step and the end, later laps only the load
    laps_window("answered-first, lap C loaded and the later timer passed", tick_u, 32, 29);
    laps_window("answered-first, lap C + 1 passed", tick_u + BUCKETS, 32, 31);
    laps_window("answered-first, lap C + 2 passed", tick_u + 2 * BUCKETS, 32, 31);
    laps_wait(tick_a * TICK + 16);
    laps_expect("answered-first, lap C + 3", kept, tick_a * TICK + 4);
    laps_expect_none("answered-first, answered", unlinked);
    directed_end();
  endtask

  task automatic case_laps();
    case_laps_restart_empty();
    case_laps_ew3();
    case_laps_ew4();
    case_laps_mixed();
    case_laps_beside_load();
    case_laps_end_next();
    case_laps_end_other();
    case_laps_off_unlinked();
    case_laps_longest();
    case_laps_end_link();
    case_laps_answered_first();
    $display("[%0d] laps: %0d checks", cycle, laps_checks);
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
    model = new(BUCKET_W, TICK_W, MODEL_DUE_W, TIMERS, !$test$plusargs("nolaps"));
    void'($value$plusargs("model_trace=%d", model_trace));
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
    end else if ($test$plusargs("laps")) begin
      case_laps();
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

    $display("model: %0d offers compared, %0d loads, %0d passes, %0d steps, %0d ends, %0d skips, %0d mismatches",
             model_offers, model.count_loads, model.count_passes, model.count_steps,
             model.count_ends, model.count_skips, model_errors);
    errors += model_errors;
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "wheel test failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
