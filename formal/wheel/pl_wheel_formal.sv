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
  // Invariants that tie the shadow to the engine's words
  // ---------------------------------------------------------------------------

  localparam int unsigned BUCKETS = 2 ** BUCKET_W;
  localparam int unsigned LAP_W = DUE_W - BUCKET_W;
  localparam int unsigned SWEEP_W = (TIMERS / STATE_BANKS > 1) ? $clog2(TIMERS / STATE_BANKS) : 1;
  localparam int unsigned TICKS_AHEAD = LAG_MAX + AHEAD_MAX;
  localparam int unsigned TICKS_BEHIND = BEHIND_MAX + 2;
  localparam int unsigned LAPS_AHEAD = (BUCKETS - 1 + TICKS_AHEAD) / BUCKETS;
  localparam int unsigned LAPS_BEHIND = (BUCKETS - 1 + TICKS_BEHIND) / BUCKETS + 1;

  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [LAP_W-1:0] lap_t;

  // Operation codes of the engine's write stage
  localparam logic [1:0] OP_LINK = 2'd0;
  localparam logic [1:0] OP_REMOVE = 2'd1;
  localparam logic [1:0] OP_LOAD = 2'd2;
  localparam logic [1:0] OP_STEP = 2'd3;

  typedef struct packed {
    logic    linked;
    logic    mark;
    due_t    due;
    bucket_t bucket;
  } state_word_t;

  typedef struct packed {
    logic   valid;
    logic   mark;
    timer_t timer;
  } next_word_t;

  typedef struct packed {
    logic   mark;
    timer_t timer;
  } link_word_t;

  state_word_t [ TIMERS-1:0] state_word;
  link_word_t  [ TIMERS-1:0] prev_word;
  next_word_t  [ TIMERS-1:0] next_word;
  link_word_t  [BUCKETS-1:0] head_word;
  lap_t        [BUCKETS-1:0] lap_word;
  lap_t        [BUCKETS-1:0] bucket_lap;
  logic        [BUCKETS-1:0] head_valid;
  logic        [ TIMERS-1:0] word_linked;
  logic        [ TIMERS-1:0] word_head;
  logic                      write_valid;
  logic        [        1:0] write_op;
  timer_t                    write_timer_stage;
  bucket_t                   write_bucket;
  bucket_t                   walk_bucket;
  lap_t                      walk_lap;
  logic                      cursor_valid;
  timer_t                    cursor;
  logic                      lap_valid;
  lap_t                      running_lap;
  logic                      write_load;
  logic                      write_step;
  logic                      write_link;

  function automatic lap_t lap_of(due_t due);
    return due[DUE_W-1:BUCKET_W];
  endfunction

  function automatic logic lap_after(lap_t a, lap_t b);
    lap_t difference;
    difference = a - b;
    return difference != '0 && !difference[LAP_W-1];
  endfunction

  // Read the words of the engine's RAMs and its walk state
  for (genvar t = 0; t < TIMERS; t++) begin : g_word
    localparam int unsigned BANK = t % STATE_BANKS;
    localparam int unsigned ROW = t / STATE_BANKS;
    assign state_word[t] = u_engine.u_state_ram.g_bank[BANK].u_ram.g_flops.memory_q[ROW];
    assign prev_word[t] = u_engine.u_prev_ram.g_bank[BANK].u_ram.g_flops.memory_q[ROW];
    assign next_word[t] = u_engine.u_next_ram.g_bank[0].u_ram.g_flops.memory_q[t];
    assign word_linked[t] = state_word[t].linked;
    assign word_head[t] = prev_word[t].mark == state_word[t].mark;
  end

  // A lap held for the end's write counts as written
  for (genvar b = 0; b < BUCKETS; b++) begin : g_bucket_word
    assign head_word[b] = u_engine.u_head_ram.g_bank[0].u_ram.g_flops.memory_q[b];
    assign lap_word[b] = u_engine.u_lap.u_lap_ram.g_bank[0].u_ram.g_flops.memory_q[b];
    assign bucket_lap[b] =
        u_engine.u_lap.end_write_q && u_engine.u_lap.end_bucket_q == bucket_t'(b) ?
        u_engine.u_lap.running_lap_q : lap_word[b];
  end

  assign head_valid = u_engine.head_valid_q;
  assign write_valid = u_engine.write_valid_q;
  assign write_op = u_engine.write_op_q;
  assign write_timer_stage = u_engine.write_timer_q;
  assign write_bucket = u_engine.write_bucket_q;
  assign walk_bucket = walk_tick[BUCKET_W-1:0];
  assign walk_lap = lap_of(walk_tick);
  assign cursor_valid = u_engine.cursor_valid_q;
  assign cursor = u_engine.cursor_q;
  assign lap_valid = u_engine.u_lap.running_valid_q;
  assign running_lap = u_engine.u_lap.running_lap_q;
  assign write_load = write_valid && write_op == OP_LOAD;
  assign write_step = write_valid && write_op == OP_STEP;
  assign write_link = u_engine.write_link;

  // Order of the links, and the timers the walk has met in the loaded bucket
  logic [TIMERS-1:0][TIMERS-1:0] older_q;
  logic [TIMERS-1:0]             met_q;

  for (genvar a = 0; a < TIMERS; a++) begin : g_older
    for (genvar b = 0; b < TIMERS; b++) begin : g_than
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) older_q[a][b] <= 1'b0;
        else if (write_link && write_timer_stage == TIMER_W'(b) && a != b) older_q[a][b] <= 1'b1;
        else if (write_link && write_timer_stage == TIMER_W'(a)) older_q[a][b] <= 1'b0;
      end
    end
  end

  logic met_clear;
  assign met_clear = !running || stop || u_engine.skip_bucket || u_engine.end_bucket ||
      u_engine.load_pass;
  for (genvar t = 0; t < TIMERS; t++) begin : g_met
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) met_q[t] <= 1'b0;
      else if (met_clear) met_q[t] <= 1'b0;
      else if (write_link && write_timer_stage == TIMER_W'(t))
        met_q[t] <= walk_loaded && write_bucket == walk_bucket;
      else if (u_engine.step_pass && write_timer_stage == TIMER_W'(t)) met_q[t] <= 1'b1;
    end
  end

  // Unlinks still queued, or issued and in the write stage
  logic [TIMERS-1:0] unlink_held;
  always_comb begin
    for (int t = 0; t < TIMERS; t++) begin
      unlink_held[t] = write_valid && write_op == OP_REMOVE && write_timer_stage == TIMER_W'(t);
      for (int i = 0; i < UNLINK_DEPTH; i++) begin
        if (queue_valid_q[i] && queue_timer_q[i] == TIMER_W'(t)) unlink_held[t] = 1'b1;
      end
    end
  end

  // Lap in which the walk next loads each bucket
  lap_t [BUCKETS-1:0] visit_lap;
  for (genvar b = 0; b < BUCKETS; b++) begin : g_visit
    assign visit_lap[b] = walk_lap + lap_t'(bucket_t'(b) < walk_bucket);
  end

  // Engine idle and cleared while stopped, and swept before it runs again
  assert property (@(posedge clk) !rst_n || running_q ||
                   (head_valid == '0 && !write_valid && !u_engine.relink_valid_q && !walk_loaded &&
                    !cursor_valid && !lap_valid && !u_engine.u_lap.end_write_q &&
                    queue_valid_q == '0 && linked_q == '0 && !issued_q && met_q == '0));
  assert property (@(posedge clk) !rst_n || !running_q || running);
  assert property (@(posedge clk) !rst_n || !u_engine.sweep_q || !u_engine.dirty_q);
  assert property (@(posedge clk) !rst_n || u_engine.sweep_q || u_engine.sweep_row_q == '0);
  assert property (@(posedge clk) !rst_n || u_engine.sweep_q || u_engine.dirty_q ||
                   word_linked == '0);
  for (genvar t = 0; t < TIMERS; t++) begin : g_sweep
    assert property (@(posedge clk) !rst_n || !u_engine.sweep_q || !word_linked[t] ||
                     u_engine.sweep_row_q <= SWEEP_W'(t / STATE_BANKS));
  end

  // Unlink queue filled from the front
  for (genvar i = 1; i < UNLINK_DEPTH; i++) begin : g_queue
    assert property (@(posedge clk) !rst_n || !queue_valid_q[i] || queue_valid_q[i-1]);
  end

  // Clock no more than LAG_MAX ahead of the walk nor one tick behind it, and not behind a
  // loaded bucket
  assert property (@(posedge clk) !rst_n || !running ||
                   due_t'(now_q - walk_tick + 1'b1) <= due_t'(LAG_MAX + 1));
  assert property (@(posedge clk) !rst_n || !walk_loaded || !after(walk_tick, now_q));

  // Write stage: the words read at issue are the words held now. The compare is exact because
  // the next and head words of timers never linked are unknown in simulation.
  assert property (@(posedge clk) !rst_n || !write_valid || running_q);
  assert property (@(posedge clk) !rst_n || !write_valid || write_op == OP_LOAD ||
                   (u_engine.state_data === state_word[write_timer_stage] &&
                    u_engine.prev_data === prev_word[write_timer_stage] &&
                    u_engine.next_data === next_word[write_timer_stage]));
  assert property (@(posedge clk) !rst_n || !write_valid || write_op == OP_REMOVE ||
                   write_op == OP_STEP ||
                   (u_engine.head_data === head_word[write_bucket] &&
                    u_engine.u_lap.bucket_lap === lap_word[write_bucket]));
  assert property (@(posedge clk) !rst_n || !write_load ||
                   (walk_loaded && write_bucket == walk_bucket && !lap_valid && met_q == '0));
  assert property (@(posedge clk) !rst_n || !write_step ||
                   (walk_loaded && (!word_linked[write_timer_stage] ||
                                    (cursor_valid && cursor == write_timer_stage))));

  // No timer is moved, because every due tick lies within range of the walk. A link in the
  // write stage is therefore a start, with the shadow's due tick and bucket.
  assert property (@(posedge clk) !rst_n || !u_engine.relink_valid_q);
  assert property (@(posedge clk) !rst_n ||
                   issued_q == (write_valid && write_op == OP_LINK && u_engine.write_start_q));
  assert property (@(posedge clk) !rst_n || !issued_q ||
                   (write_timer_stage == issued_timer_q && u_engine.write_due_q == issued_due_q &&
                    write_bucket == issued_deadline_q[BUCKET_W-1:0] &&
                    !after(walk_tick, issued_deadline_q) &&
                    !after(issued_due_q, issued_deadline_q) &&
                    (issued_due_q == issued_deadline_q ||
                     (!after(issued_due_q, walk_tick) &&
                      !after(issued_deadline_q, walk_tick + 1'b1) &&
                      due_t'(issued_deadline_q - issued_due_q) <= due_t'(TICKS_BEHIND))) &&
                    due_t'(issued_due_q - walk_tick + due_t'(TICKS_BEHIND)) <=
                        due_t'(TICKS_AHEAD + TICKS_BEHIND) &&
                    !(issued_deadline_q == walk_tick && walk_loaded)));

  // Link order: strict and total over every timer linked since reset
  for (genvar a = 0; a < TIMERS; a++) begin : g_order
    assert property (@(posedge clk) !rst_n || !older_q[a][a]);
    for (genvar b = 0; b < TIMERS; b++) begin : g_pair
      assert property (@(posedge clk) !rst_n || !(older_q[a][b] && older_q[b][a]));
      assert property (@(posedge clk) !rst_n || !running_q || a == b || !word_linked[a] ||
                       !word_linked[b] ||
                       older_q[a][b] || older_q[b][a]);
      for (genvar c = 0; c < TIMERS; c++) begin : g_third
        assert property (@(posedge clk) !rst_n || !older_q[a][b] || !older_q[b][c] ||
                         older_q[a][c]);
      end
    end
  end

  // Lists, shadow and laps of the linked timers
  for (genvar t = 0; t < TIMERS; t++) begin : g_timer
    state_word_t state;
    link_word_t  prev;
    next_word_t  next;
    assign state = state_word[t];
    assign prev = prev_word[t];
    assign next = next_word[t];

    // Head of its bucket
    assert property (@(posedge clk) !rst_n || !running_q || !state.linked || !word_head[t] ||
                     (head_valid[state.bucket] && head_word[state.bucket].timer == TIMER_W'(t) &&
                      head_word[state.bucket].mark == state.mark));

    // Previous timer links back to it
    assert property (@(posedge clk) !rst_n || !running_q || !state.linked || word_head[t] ||
                     (word_linked[prev.timer] && state_word[prev.timer].bucket == state.bucket &&
                      next_word[prev.timer].valid && next_word[prev.timer].timer == TIMER_W'(t) &&
                      next_word[prev.timer].mark == state.mark));

    // Next timer links back to it, is older and follows it directly
    assert property (@(posedge clk) !rst_n || !running_q || !state.linked || !next.valid ||
                     (word_linked[next.timer] && state_word[next.timer].bucket == state.bucket &&
                      !word_head[next.timer] && prev_word[next.timer].timer == TIMER_W'(t) &&
                      next.mark == state_word[next.timer].mark &&
                      older_q[next.timer][t]));
    for (genvar u = 0; u < TIMERS; u++) begin : g_other
      assert property (@(posedge clk) !rst_n || !running_q || !state.linked ||
                       !word_linked[u] || state_word[u].bucket != state.bucket || u == t ||
                       (next.valid ? !(older_q[next.timer][u] && older_q[u][t]) :
                                     !older_q[u][t]));
      assert property (@(posedge clk) !rst_n || !running_q || !state.linked || !word_head[t] ||
                       !word_linked[u] || state_word[u].bucket != state.bucket || u == t ||
                       older_q[u][t]);
    end

    // Shadow: due tick, bucket of the deadline, and the walk not past the deadline
    assert property (@(posedge clk) !rst_n || !running_q || !state.linked ||
                     (linked_q[t] && state.due == due_q[t] &&
                      state.bucket == deadline_q[t][BUCKET_W-1:0] &&
                      !after(walk_tick, deadline_q[t]) &&
                      due_t'(state.due - walk_tick + due_t'(TICKS_BEHIND)) <=
                          due_t'(TICKS_AHEAD + TICKS_BEHIND)));
    assert property (@(posedge clk) !rst_n || !linked_q[t] || answered_q[t] || state.linked);
    assert property (@(posedge clk) !rst_n || !unlink_held[t] || answered_q[t]);
    assert property (@(posedge clk) !rst_n || !running_q || !state.linked || !answered_q[t] ||
                     unlink_held[t]);
    assert property (@(posedge clk) !rst_n || !running_q || !state.linked ||
                     (!after(due_q[t], deadline_q[t]) &&
                      (due_q[t] == deadline_q[t] ||
                       (!after(due_q[t], walk_tick) && !after(deadline_q[t], walk_tick + 1'b1) &&
                        due_t'(deadline_q[t] - due_q[t]) <= due_t'(TICKS_BEHIND)))));

    // Bucket lap not after the timer's, unless the walk has met it and holds its lap
    assert property (@(posedge clk) !rst_n || !running_q || !state.linked || met_q[t] ||
                     !lap_after(bucket_lap[state.bucket], lap_of(state.due)));
    assert property (@(posedge clk) !rst_n || !running_q || !state.linked || !met_q[t] ||
                     (walk_loaded && state.bucket == walk_bucket && after(state.due, walk_tick) &&
                      lap_valid && !lap_after(running_lap, lap_of(state.due))));

    // Walk cursor: met timers are those linked after it
    assert property (@(posedge clk) !rst_n || !walk_loaded || write_load || !cursor_valid ||
                     cursor != TIMER_W'(t) ||
                     (state.linked && state.bucket == walk_bucket && !met_q[t]));
    assert property (@(posedge clk) !rst_n || !walk_loaded || write_load || !cursor_valid ||
                     cursor == TIMER_W'(t) ||
                     !state.linked || state.bucket != walk_bucket ||
                     older_q[cursor][t] == met_q[t]);
    assert property (@(posedge clk) !rst_n || !running_q || !walk_loaded || cursor_valid ||
                     write_load || !state.linked || state.bucket != walk_bucket || met_q[t]);
  end

  // Buckets: a head-valid bit set exactly when the bucket holds a timer, and laps close to
  // the walk's
  for (genvar b = 0; b < BUCKETS; b++) begin : g_bucket
    link_word_t head;
    assign head = head_word[b];
    assert property (@(posedge clk) !rst_n || !running_q || !head_valid[b] ||
                     (word_linked[head.timer] && state_word[head.timer].bucket == bucket_t'(b) &&
                      word_head[head.timer] && head.mark == state_word[head.timer].mark));
    for (genvar t = 0; t < TIMERS; t++) begin : g_empty
      assert property (@(posedge clk) !rst_n || !running_q || head_valid[b] ||
                       !word_linked[t] || state_word[t].bucket != bucket_t'(b));
    end
    logic unmet;
    always_comb begin
      unmet = 1'b0;
      for (int t = 0; t < TIMERS; t++) begin
        if (word_linked[t] && state_word[t].bucket == bucket_t'(b) && !met_q[t]) unmet = 1'b1;
      end
    end

    // The loaded bucket's lap word counts only for timers the walk has not met
    assert property (@(posedge clk) !rst_n || !running_q || !head_valid[b] ||
                     (walk_loaded && walk_bucket == bucket_t'(b) && !unmet) ||
                     lap_t'(bucket_lap[b] - visit_lap[b] + lap_t'(LAPS_BEHIND)) <=
                         lap_t'(LAPS_BEHIND + LAPS_AHEAD));
  end

  // Met timers and the running lap only while a bucket is loaded
  assert property (@(posedge clk) !rst_n || walk_loaded || met_q == '0);
  assert property (@(posedge clk) !rst_n || !lap_valid || walk_loaded ||
                   u_engine.u_lap.end_write_q);
  assert property (@(posedge clk) !rst_n || !lap_valid || !walk_loaded ||
                   lap_t'(running_lap - walk_lap) <= lap_t'(LAPS_AHEAD));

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
