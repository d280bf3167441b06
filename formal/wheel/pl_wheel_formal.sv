// Ack-deadline wheel proof

module pl_wheel_formal
  import pl_pkg::*;
#(
    parameter int unsigned TIMER_W   = 2,
    parameter int unsigned BUCKET_W  = 1,
    parameter int unsigned DUE_W     = 4,
    parameter int unsigned LAG_MAX   = 1,
    parameter int unsigned AHEAD_MAX = 3,
    parameter int unsigned BEHIND_MAX = 0,
    parameter int unsigned STATE_BANKS = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 stop,
    input logic                 tick_advance,
    input logic [    DUE_W-1:0] tick_first,
    input logic                 start_valid,
    input logic [  TIMER_W-1:0] start_timer,
    input logic [    DUE_W-1:0] start_offset,
    input logic [SESSION_W-1:0] start_session,
    input logic                 unlink_arrive,
    input logic [  TIMER_W-1:0] unlink_timer,
    input logic                 report_space
);

  localparam int unsigned TIMERS = 2 ** TIMER_W;
  localparam int unsigned UNLINK_DEPTH = 2;

  typedef logic [DUE_W-1:0] due_t;

  // Engine outputs
  logic                 running;
  logic                 sweep_hold;
  logic                 init_done;
  logic                 start_issue;
  logic                 start_busy;
  logic [SESSION_W-1:0] start_busy_session;
  logic                 start_take;
  logic                 unlink_pop;
  logic [  TIMER_W-1:0] write_timer;
  logic                 report_push;
  logic [  TIMER_W-1:0] report_timer;

  // Harness state
  logic                 started = 1'b0;
  logic                 off_q;
  due_t                 now_q;
  due_t                 start_due;
  logic [UNLINK_DEPTH-1:0]              queue_valid_q;
  logic [UNLINK_DEPTH-1:0][TIMER_W-1:0] queue_timer_q;
  logic                 step_suppressed;
  logic                 unlink_push;
  due_t                 walk_tick;
  logic                 walk_loaded;

  function automatic logic after(due_t a, due_t b);
    due_t difference;
    difference = a - b;
    return difference != '0 && !difference[DUE_W-1];
  endfunction

  assign walk_tick = u_engine.walk_tick_q;
  assign walk_loaded = u_engine.walk_loaded_q;
  assign start_due = now_q - due_t'(BEHIND_MAX) + start_offset;

  pl_ack_wheel_engine #(
      .TIMER_W    (TIMER_W),
      .BUCKET_W   (BUCKET_W),
      .DUE_W      (DUE_W),
      .STATE_BANKS(STATE_BANKS)
  ) u_engine (
      .clk                (clk),
      .rst_n              (rst_n),
      .off                (off_q),
      .stop               (stop),
      .now_tick           (now_q),
      .running            (running),
      .sweep_hold         (sweep_hold),
      .init_done          (init_done),
      .start_valid        (start_valid),
      .start_timer        (start_timer),
      .start_due          (start_due),
      .start_session      (start_session),
      .start_issue        (start_issue),
      .start_busy         (start_busy),
      .start_busy_session (start_busy_session),
      .start_take         (start_take),
      .unlink_valid       (queue_valid_q[0]),
      .unlink_timer       (queue_timer_q[0]),
      .unlink_pop         (unlink_pop),
      .unlink_arrive      (unlink_arrive),
      .unlink_arrive_timer(unlink_timer),
      .write_timer        (write_timer),
      .step_suppressed    (step_suppressed),
      .report_space       (report_space),
      .report_push        (report_push),
      .report_timer       (report_timer)
  );

  // Reset in the first cycle only
  always_ff @(posedge clk) started <= 1'b1;
  assume property (@(posedge clk) started == rst_n);

  // Register the stop as the wheel's off flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) off_q <= 1'b1;
    else off_q <= stop;
  end

  // Start the tick anywhere, so that laps wrap early, and advance it by 0 or 1, no further
  // than LAG_MAX ahead of the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_q <= tick_first;
    else if (tick_advance && after(walk_tick + due_t'(LAG_MAX), now_q)) now_q <= now_q + 1'b1;
  end

  // Queue the unlinks as the wheel does while it runs
  logic queue_pop;
  assign unlink_push = unlink_arrive && running && !stop;
  assign queue_pop = unlink_pop && queue_valid_q[0];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
      queue_timer_q <= '0;
    end else if (stop) begin
      queue_valid_q <= '0;
    end else begin
      logic [UNLINK_DEPTH-1:0]              valid;
      logic [UNLINK_DEPTH-1:0][TIMER_W-1:0] timer;
      valid = queue_valid_q;
      timer = queue_timer_q;
      if (queue_pop) begin
        valid = {1'b0, valid[UNLINK_DEPTH-1:1]};
        timer = {timer[UNLINK_DEPTH-1], timer[UNLINK_DEPTH-1:1]};
      end
      if (unlink_push) begin
        for (int i = UNLINK_DEPTH - 1; i >= 0; i--) begin
          if (!valid[i] && (i == 0 || valid[i-1])) begin
            valid[i] = 1'b1;
            timer[i] = unlink_timer;
          end
        end
      end
      queue_valid_q <= valid;
      queue_timer_q <= timer;
    end
  end

  // Unlink of a timer queued or arriving now
  function automatic logic unlink_pending(logic [TIMER_W-1:0] timer);
    logic pending;
    pending = unlink_arrive && unlink_timer == timer;
    for (int i = 0; i < UNLINK_DEPTH; i++) begin
      if (queue_valid_q[i] && queue_timer_q[i] == timer) pending = 1'b1;
    end
    return pending;
  endfunction

  assign step_suppressed = unlink_pending(write_timer);

  // Inputs the wheel never sees: a full unlink queue taking another, a session offering in
  // the cycle its start is in the write stage, a start of a timer with an unlink pending,
  // and a due tick outside the timeout range
  assume property (@(posedge clk) !(unlink_arrive && queue_valid_q[UNLINK_DEPTH-1] && !queue_pop));
  assume property (@(posedge clk) !(start_valid && start_busy && start_session == start_busy_session));
  assume property (@(posedge clk) !(start_valid && unlink_pending(start_timer)));
  assume property (@(posedge clk) start_offset <= due_t'(AHEAD_MAX + BEHIND_MAX));

  // ---------------------------------------------------------------------------
  // Shadow of the linked timers
  // ---------------------------------------------------------------------------

  logic [TIMERS-1:0]            linked_q;
  logic [TIMERS-1:0]            answered_q;
  due_t [TIMERS-1:0]            due_q;
  due_t [TIMERS-1:0]            deadline_q;
  logic                         issued_q;
  logic [TIMER_W-1:0]           issued_timer_q;
  due_t                         issued_due_q;
  due_t                         issued_deadline_q;
  due_t                         walk_tick_q;
  logic                         running_q;
  due_t                         issue_deadline;

  // Tick by which a link issued now must be reported: its own, or the walk's bucket
  assign issue_deadline = after(start_due, walk_tick) ? start_due :
      walk_loaded ? walk_tick + 1'b1 : walk_tick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linked_q <= '0;
      answered_q <= '0;
      due_q <= '0;
      deadline_q <= '0;
      issued_q <= 1'b0;
      issued_timer_q <= '0;
      issued_due_q <= '0;
      issued_deadline_q <= '0;
      walk_tick_q <= '0;
      running_q <= 1'b0;
    end else begin
      walk_tick_q <= walk_tick;
      running_q <= running && !stop;
      issued_q <= start_issue && !stop;
      if (start_issue) begin
        issued_timer_q <= start_timer;
        issued_due_q <= start_due;
        issued_deadline_q <= issue_deadline;
      end
      if (stop) begin
        linked_q <= '0;
        answered_q <= '0;
      end else begin
        for (int t = 0; t < TIMERS; t++) begin
          if (issued_q && issued_timer_q == TIMER_W'(t)) begin
            if (start_take) begin
              linked_q[t] <= 1'b1;
              due_q[t] <= issued_due_q;
              deadline_q[t] <= issued_deadline_q;
              answered_q[t] <= unlink_pending(TIMER_W'(t));
            end else begin
              linked_q[t] <= 1'b0;
            end
          end
          if (report_push && report_timer == TIMER_W'(t)) linked_q[t] <= 1'b0;
          if (unlink_arrive && unlink_timer == TIMER_W'(t) &&
              !(issued_q && issued_timer_q == TIMER_W'(t) && start_take &&
                !unlink_pending(TIMER_W'(t)))) begin
            answered_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // A start is taken only in the write stage of its issue
  assert property (@(posedge clk) !rst_n || !start_take || issued_q);

  // A report names a linked, unanswered timer
  assert property (@(posedge clk) !rst_n || !report_push ||
                   (linked_q[report_timer] && !answered_q[report_timer] &&
                    !(unlink_arrive && unlink_timer == report_timer)));

  // Never early: the timer's due tick is not after the walk, nor the walk after the clock. The
  // walk waits one tick ahead of the clock once it has left a bucket.
  assert property (@(posedge clk) !rst_n || !report_push || !after(due_q[report_timer], walk_tick));
  assert property (@(posedge clk) !rst_n || !report_push || !after(walk_tick, now_q));
  assert property (@(posedge clk) !rst_n || !running || !after(walk_tick, now_q + 1'b1));

  // Never late: the walk leaves no tick while a timer due by it is linked and unanswered
  for (genvar t = 0; t < TIMERS; t++) begin : g_late
    assert property (@(posedge clk) !rst_n || !running_q || !running || walk_tick == walk_tick_q ||
                     !linked_q[t] || answered_q[t] || after(deadline_q[t], walk_tick_q));
  end

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------

  logic wrapped_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wrapped_q <= 1'b0;
    else if (running && walk_tick == '1 && |linked_q) wrapped_q <= 1'b1;
  end

  // A report, a timer left linked as the walk leaves its bucket a lap early, and a report
  // after the due ticks have wrapped
  cover property (@(posedge clk) rst_n && report_push);
  for (genvar t = 0; t < TIMERS; t++) begin : g_cover
    cover property (@(posedge clk) rst_n && running_q && running && walk_tick != walk_tick_q &&
                    linked_q[t] && !answered_q[t] &&
                    walk_tick_q[BUCKET_W-1:0] == deadline_q[t][BUCKET_W-1:0] &&
                    after(deadline_q[t], walk_tick_q));
  end
  cover property (@(posedge clk) rst_n && wrapped_q && report_push);
  cover property (@(posedge clk) rst_n && report_push && due_q[report_timer] != deadline_q[report_timer]);

endmodule
