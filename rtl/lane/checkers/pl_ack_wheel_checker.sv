// Ack-deadline wheel checker

module pl_ack_wheel_checker
  import pl_pkg::*;
#(
    parameter int unsigned HANDLE_ADDR_W  = 14,
    parameter int unsigned BUCKET_W       = 10,
    parameter int unsigned TICK_W         = 8,
    parameter int unsigned DUE_W          = 26,
    parameter int unsigned SWEEP_W        = 13,
    parameter int unsigned UNLINK_DEPTH   = 4,
    parameter int unsigned UNLINK_COUNT_W = 3
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [   TIMEOUT_W-1:0]               cfg_ack_timeout,
    input logic                                  init_done,
    input logic [NUM_SESSIONS-1:0]               start_capture,
    input logic [NUM_SESSIONS-1:0]               start_full,
    input logic [NUM_SESSIONS-1:0][HANDLE_W-1:0] egr_wheel_start_handle,
    input logic [NUM_SESSIONS-1:0]               egr_wheel_start_cancel,
    input logic [NUM_SESSIONS-1:0]               wheel_egr_hold,
    input logic                                  unlink_arrive,
    input logic                                  unlink_push,
    input logic                                  unlink_pop,
    input logic [ HANDLE_ADDR_W:0]               unlink_in,
    input logic [UNLINK_COUNT_W-1:0]             unlink_count_q,
    input logic                                  unlink_pending,
    input logic                                  report_space,
    input logic                                  report_push,
    input logic                                  wheel_lane_report_valid,
    input logic [      HANDLE_W-1:0]             wheel_lane_report_handle,
    input logic                                  wheel_lane_report_cancel,
    input logic                                  lane_wheel_report_take,
    input logic                                  running,
    input logic                                  sweep_q,
    input logic [       SWEEP_W-1:0]             sweep_row_q,
    input logic                                  issue,
    input logic [               1:0]             issue_op,
    input logic                                  issue_start,
    input logic                                  skip_bucket,
    input logic                                  end_bucket,
    input logic                                  write_active,
    input logic [               1:0]             write_op_q,
    input logic                                  write_start_q,
    input logic [ HANDLE_ADDR_W:0]               write_timer_q,
    input logic [      BUCKET_W-1:0]             write_bucket_q,
    input logic                                  write_link,
    input logic                                  write_linked,
    input logic                                  write_is_head,
    input logic                                  restart,
    input logic                                  start_take,
    input logic                                  removing,
    input logic [ HANDLE_ADDR_W+1:0]             prev_data,
    input logic [ HANDLE_ADDR_W+2:0]             next_data,
    input logic [DUE_W+BUCKET_W+1:0]             state_data,
    input logic [ HANDLE_ADDR_W+1:0]             head_data,
    input logic                                  head_valid_link,
    input logic                                  head_valid_walk,
    input logic [      BUCKET_W-1:0]             walk_bucket,
    input logic                                  walk_loaded_q,
    input logic                                  cursor_valid_q,
    input logic                                  step_due,
    input logic                                  step_move,
    input logic [         DUE_W-1:0]             walk_tick_q,
    input logic [         DUE_W-1:0]             write_due_q,
    input logic                                  write_load,
    input logic                                  step_pass,
    input logic                                  load_pass,
    input logic [DUE_W-BUCKET_W-1:0]             bucket_lap,
    input logic                                  link_write,
    input logic                                  lap_write,
    input logic [      BUCKET_W-1:0]             lap_write_bucket,
    input logic [DUE_W-BUCKET_W-1:0]             lap_write_data,
    input logic                                  end_write_q,
    input logic                                  running_valid_q,
    input logic [DUE_W-BUCKET_W-1:0]             running_lap_q
);

  localparam int unsigned TIMER_W = HANDLE_ADDR_W + 1;
  localparam int unsigned TIMERS = 2 ** TIMER_W;
  localparam int unsigned BUCKETS = 2 ** BUCKET_W;
  localparam logic [1:0] OP_LINK = 2'd0;
  localparam logic [1:0] OP_REMOVE = 2'd1;
  localparam logic [1:0] OP_LOAD = 2'd2;
  localparam logic [1:0] OP_STEP = 2'd3;
  localparam longint HISTORY = 2 ** 20;
  localparam longint LATE_MARGIN = longint'(2 ** TICK_W) + 8;

  typedef logic [TIMER_W-1:0] timer_t;

  // Shadow of the lists: which timers are linked and in which bucket, each bucket's
  // head, the exact due cycle of each linked timer and of its latest start, and
  // whether its answer has arrived
  logic                shadow_linked    [TIMERS];
  logic [BUCKET_W-1:0] shadow_bucket    [TIMERS];
  longint              shadow_due       [TIMERS];
  longint              start_due        [TIMERS];
  logic                shadow_live      [TIMERS];
  logic                shadow_head_valid[BUCKETS];
  timer_t              shadow_head      [BUCKETS];
  longint              cycle_q;

  // Each bucket's timers as a list, and the due tick of each linked timer
  timer_t              member_next      [TIMERS];
  logic                member_next_valid[TIMERS];
  timer_t              member_prev      [TIMERS];
  logic                member_prev_valid[TIMERS];
  logic [   DUE_W-1:0] shadow_tick      [TIMERS];

  timer_t              prev_timer;
  timer_t              next_timer;
  logic                next_valid;
  logic [BUCKET_W-1:0] state_bucket;
  timer_t              report_timer;
  timer_t              head_timer;
  logic                write_step;
  logic                timeout_on;

  assign prev_timer = prev_data[TIMER_W-1:0];
  assign next_valid = next_data[TIMER_W+1];
  assign next_timer = next_data[TIMER_W-1:0];
  assign state_bucket = state_data[BUCKET_W-1:0];
  assign head_timer = head_data[TIMER_W-1:0];
  assign report_timer = {wheel_lane_report_cancel, wheel_lane_report_handle[HANDLE_ADDR_W-1:0]};
  assign write_step = write_active && write_op_q == OP_STEP;
  assign timeout_on = cfg_ack_timeout != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      for (int unsigned i = 0; i < TIMERS; i++) begin
        shadow_linked[i] <= 1'b0;
        shadow_live[i]   <= 1'b0;
      end
      for (int unsigned i = 0; i < BUCKETS; i++) begin
        shadow_head_valid[i] <= 1'b0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
        if (start_capture[s]) begin
          timer_t timer;
          timer = {egr_wheel_start_cancel[s], egr_wheel_start_handle[s][HANDLE_ADDR_W-1:0]};
          start_due[timer]   <= cycle_q + longint'(cfg_ack_timeout);
          shadow_live[timer] <= 1'b1;
        end
      end
      if (unlink_arrive) begin
        shadow_live[unlink_in] <= 1'b0;
      end
      if (!running) begin
        for (int unsigned i = 0; i < TIMERS; i++) begin
          shadow_linked[i] <= 1'b0;
        end
        for (int unsigned i = 0; i < BUCKETS; i++) begin
          shadow_head_valid[i] <= 1'b0;
        end
      end else begin
        if (removing) begin
          shadow_linked[write_timer_q] <= 1'b0;
          if (shadow_head_valid[shadow_bucket[write_timer_q]] &&
              shadow_head[shadow_bucket[write_timer_q]] == write_timer_q) begin
            shadow_head_valid[shadow_bucket[write_timer_q]] <= member_next_valid[write_timer_q];
            shadow_head[shadow_bucket[write_timer_q]]       <= member_next[write_timer_q];
          end
          if (member_prev_valid[write_timer_q]) begin
            member_next[member_prev[write_timer_q]]       <= member_next[write_timer_q];
            member_next_valid[member_prev[write_timer_q]] <= member_next_valid[write_timer_q];
          end
          if (member_next_valid[write_timer_q]) begin
            member_prev[member_next[write_timer_q]]       <= member_prev[write_timer_q];
            member_prev_valid[member_next[write_timer_q]] <= member_prev_valid[write_timer_q];
          end
        end
        if (write_link) begin
          shadow_linked[write_timer_q]      <= 1'b1;
          shadow_bucket[write_timer_q]      <= write_bucket_q;
          shadow_tick[write_timer_q]        <= write_due_q;
          shadow_head_valid[write_bucket_q] <= 1'b1;
          shadow_head[write_bucket_q]       <= write_timer_q;
          member_next[write_timer_q]        <= shadow_head[write_bucket_q];
          member_next_valid[write_timer_q]  <= shadow_head_valid[write_bucket_q];
          member_prev_valid[write_timer_q]  <= 1'b0;
          if (shadow_head_valid[write_bucket_q]) begin
            member_prev[shadow_head[write_bucket_q]]       <= write_timer_q;
            member_prev_valid[shadow_head[write_bucket_q]] <= 1'b1;
          end
          if (write_start_q) begin
            shadow_due[write_timer_q] <= start_due[write_timer_q];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------

  // The linked bit read from RAM agrees with the shadow, also right after a sweep
  assert property (@(posedge clk) disable iff (!rst_n)
      write_active && write_op_q != OP_LOAD |-> write_linked == shadow_linked[write_timer_q])
  else $error("pl_ack_wheel_checker: linked bit of timer %0d disagrees with the lists",
              write_timer_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      write_link && head_valid_link |->
      shadow_linked[head_timer] && shadow_bucket[head_timer] == write_bucket_q)
  else $error("pl_ack_wheel_checker: bucket head is not a timer of that bucket");

  // A link sees the head left by the operation just before it
  assert property (@(posedge clk) disable iff (!rst_n)
      write_link |-> head_valid_link == shadow_head_valid[write_bucket_q] &&
      (!head_valid_link || head_timer == shadow_head[write_bucket_q]))
  else $error("pl_ack_wheel_checker: link read a stale bucket head");

  // A removal finds the timer and its neighbours linked in one bucket
  assert property (@(posedge clk) disable iff (!rst_n)
      removing |-> shadow_linked[write_timer_q])
  else $error("pl_ack_wheel_checker: removal of a timer that is not linked");

  assert property (@(posedge clk) disable iff (!rst_n)
      removing |-> write_is_head == (shadow_head_valid[shadow_bucket[write_timer_q]] &&
      shadow_head[shadow_bucket[write_timer_q]] == write_timer_q))
  else $error("pl_ack_wheel_checker: head mark of timer %0d disagrees with the bucket head",
              write_timer_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      removing |-> shadow_bucket[write_timer_q] == state_bucket)
  else $error("pl_ack_wheel_checker: timer points at another bucket");

  assert property (@(posedge clk) disable iff (!rst_n)
      removing && !write_is_head |->
      shadow_linked[prev_timer] && shadow_bucket[prev_timer] == shadow_bucket[write_timer_q])
  else $error("pl_ack_wheel_checker: previous link leaves the bucket");

  assert property (@(posedge clk) disable iff (!rst_n)
      removing && next_valid |->
      shadow_linked[next_timer] && shadow_bucket[next_timer] == shadow_bucket[write_timer_q])
  else $error("pl_ack_wheel_checker: next link leaves the bucket");

  assert property (@(posedge clk) disable iff (!rst_n)
      removing |-> next_valid == member_next_valid[write_timer_q] &&
      (!next_valid || next_timer == member_next[write_timer_q]) &&
      write_is_head == !member_prev_valid[write_timer_q] &&
      (write_is_head || prev_timer == member_prev[write_timer_q]))
  else $error("pl_ack_wheel_checker: neighbours of timer %0d disagree with the lists",
              write_timer_q);

  // A start that finds its timer linked removes it and stays queued
  assert property (@(posedge clk) disable iff (!rst_n)
      restart |-> write_start_q && removing && !start_take)
  else $error("pl_ack_wheel_checker: restart took its start");

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  assert property (@(posedge clk) disable iff (!rst_n)
      write_step && write_linked |-> shadow_bucket[write_timer_q] == walk_bucket)
  else $error("pl_ack_wheel_checker: walk visited a timer outside its bucket");

  assert property (@(posedge clk) disable iff (!rst_n)
      write_load |-> head_valid_walk == shadow_head_valid[walk_bucket] &&
      (!head_valid_walk || head_timer == shadow_head[walk_bucket]))
  else $error("pl_ack_wheel_checker: walk loaded a head outside its bucket");

  assert property (@(posedge clk) disable iff (!rst_n)
      skip_bucket |-> !shadow_head_valid[walk_bucket])
  else $error("pl_ack_wheel_checker: walk skipped a bucket holding timers");

  assert property (@(posedge clk) disable iff (!rst_n)
      write_step && step_move |-> !step_due)
  else $error("pl_ack_wheel_checker: due timer moved");

  // ---------------------------------------------------------------------------
  // Bucket laps
  // ---------------------------------------------------------------------------

  localparam int unsigned LAP_W = DUE_W - BUCKET_W;

  typedef logic [LAP_W-1:0] lap_t;

  function automatic logic lap_after(lap_t a, lap_t b);
    lap_t difference;
    difference = a - b;
    return difference != '0 && !difference[LAP_W-1];
  endfunction

  function automatic lap_t lap_of(logic [DUE_W-1:0] tick);
    return tick[DUE_W-1:BUCKET_W];
  endfunction

  lap_t walk_lap;
  lap_t link_lap;
  lap_t step_lap;
  logic link_loaded;
  logic link_to_lap;

  assign walk_lap = lap_of(walk_tick_q);
  assign link_lap = lap_of(write_due_q);
  assign step_lap = lap_of(shadow_tick[write_timer_q]);
  assign link_loaded = walk_loaded_q && write_bucket_q == walk_bucket;
  assign link_to_lap = write_link && !link_loaded && head_valid_link;

  // Reference laps, kept by the rules from the links, passed steps, loads and ends
  lap_t expect_lap             [BUCKETS];
  logic expect_set             [BUCKETS];
  logic expect_running_valid_q;
  lap_t expect_running_q;
  logic expect_running_valid;
  lap_t expect_running;

  always_comb begin
    expect_running_valid = expect_running_valid_q;
    expect_running = expect_running_q;
    if (write_link && link_loaded &&
        (!expect_running_valid_q || lap_after(expect_running_q, link_lap))) begin
      expect_running_valid = 1'b1;
      expect_running = link_lap;
    end
    if (step_pass && (!expect_running_valid_q || lap_after(expect_running_q, step_lap))) begin
      expect_running_valid = 1'b1;
      expect_running = step_lap;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_running_valid_q <= 1'b0;
      for (int unsigned i = 0; i < BUCKETS; i++) begin
        expect_set[i] <= 1'b0;
      end
    end else if (!running || !timeout_on) begin
      expect_running_valid_q <= 1'b0;
      if (!running) begin
        for (int unsigned i = 0; i < BUCKETS; i++) begin
          expect_set[i] <= 1'b0;
        end
      end
    end else begin
      expect_running_valid_q <= expect_running_valid;
      expect_running_q       <= expect_running;
      if (write_link && !link_loaded && (!shadow_head_valid[write_bucket_q] ||
                                         lap_after(expect_lap[write_bucket_q], link_lap))) begin
        expect_lap[write_bucket_q] <= link_lap;
        expect_set[write_bucket_q] <= 1'b1;
      end
      if (write_load && !load_pass) begin
        expect_running_valid_q <= 1'b0;
      end
      if (end_bucket) begin
        expect_running_valid_q <= 1'b0;
        if (expect_running_valid) begin
          expect_lap[walk_bucket] <= expect_running;
          expect_set[walk_bucket] <= 1'b1;
        end
      end
    end
  end

  // Walk the list of the bucket that a lap is read from or written to, for the earliest
  // lap of its timers and for a timer whose lap has come
  logic                scan_enable;
  logic [BUCKET_W-1:0] scan_bucket;
  lap_t                scan_lap;
  logic                scan_ok;
  logic                scan_due;

  always_comb begin
    timer_t timer;
    logic   more;
    scan_enable = 1'b1;
    scan_bucket = walk_bucket;
    scan_lap = bucket_lap;
    if (link_to_lap) begin
      scan_bucket = write_bucket_q;
    end else if (end_write_q) begin
      scan_bucket = lap_write_bucket;
      scan_lap = lap_write_data;
    end else if (!write_load) begin
      scan_enable = 1'b0;
    end
    scan_ok = 1'b1;
    scan_due = 1'b0;
    more = scan_enable && shadow_head_valid[scan_bucket];
    timer = shadow_head[scan_bucket];
    for (int unsigned i = 0; i < TIMERS && more; i++) begin
      if (lap_after(scan_lap, lap_of(shadow_tick[timer]))) begin
        scan_ok = 1'b0;
      end
      if (!lap_after(lap_of(shadow_tick[timer]), walk_lap)) begin
        scan_due = 1'b1;
      end
      more  = member_next_valid[timer];
      timer = member_next[timer];
    end
  end

  // Never pass a bucket that holds a timer due in the walk's lap
  assert property (@(posedge clk) disable iff (!rst_n)
      write_load && load_pass |-> !scan_due)
  else $error("pl_ack_wheel_checker: walk passed bucket %0d holding a timer due by its lap",
              walk_bucket);

  // A bucket's lap is never after the lap of a timer in it
  assert property (@(posedge clk) disable iff (!rst_n)
      write_load || link_to_lap || end_write_q |-> scan_ok)
  else $error("pl_ack_wheel_checker: lap of bucket %0d is after the lap of one of its timers",
              scan_bucket);

  // Laps follow the rules, and a load of a bucket holding timers reads a lap set since
  // the last stop. A restart can have an empty bucket loaded, which is never passed.
  assert property (@(posedge clk) disable iff (!rst_n)
      write_load |-> (!shadow_head_valid[walk_bucket] && !load_pass) ||
      (expect_set[walk_bucket] && bucket_lap == expect_lap[walk_bucket] &&
       load_pass == lap_after(expect_lap[walk_bucket], walk_lap)))
  else $error("pl_ack_wheel_checker: load of bucket %0d read lap %0d, expected %0d",
              walk_bucket, bucket_lap, expect_lap[walk_bucket]);

  assert property (@(posedge clk) disable iff (!rst_n)
      link_to_lap |-> bucket_lap == expect_lap[write_bucket_q])
  else $error("pl_ack_wheel_checker: link into bucket %0d read lap %0d, expected %0d",
              write_bucket_q, bucket_lap, expect_lap[write_bucket_q]);

  assert property (@(posedge clk) disable iff (!rst_n)
      walk_loaded_q |-> running_valid_q == expect_running_valid_q &&
      (!running_valid_q || running_lap_q == expect_running_q))
  else $error("pl_ack_wheel_checker: running lap disagrees with the rules");

  // The running lap is never after the lap of a passed timer or one linked into the
  // loaded bucket, and never rises while the bucket is loaded
  assert property (@(posedge clk) disable iff (!rst_n)
      step_pass |=> running_valid_q && !lap_after(running_lap_q, $past(step_lap)))
  else $error("pl_ack_wheel_checker: running lap after the lap of a passed timer");

  assert property (@(posedge clk) disable iff (!rst_n)
      write_link && link_loaded |=> running_valid_q && !lap_after(running_lap_q, $past(link_lap)))
  else $error("pl_ack_wheel_checker: running lap after the lap of a timer linked behind it");

  assert property (@(posedge clk) disable iff (!rst_n)
      running_valid_q && walk_loaded_q && running && timeout_on |=>
      running_valid_q && !lap_after(running_lap_q, $past(running_lap_q)))
  else $error("pl_ack_wheel_checker: running lap rose");

  assert property (@(posedge clk) disable iff (!rst_n)
      running_valid_q |-> walk_loaded_q || end_write_q)
  else $error("pl_ack_wheel_checker: running lap kept outside a loaded bucket");

  // An end of a bucket that still holds timers writes its lap in the next cycle, when the
  // write port is free
  assert property (@(posedge clk) disable iff (!rst_n)
      end_bucket && timeout_on &&
      (shadow_head_valid[walk_bucket] || (write_link && link_loaded)) |=>
      end_write_q && lap_write && lap_write_bucket == $past(walk_bucket))
  else $error("pl_ack_wheel_checker: end of a bucket holding timers wrote no lap");

  assert property (@(posedge clk) disable iff (!rst_n)
      end_write_q |-> !link_write && !write_active)
  else $error("pl_ack_wheel_checker: end's lap write met a link's");

  // ---------------------------------------------------------------------------
  // Report window
  // ---------------------------------------------------------------------------

  // Work the wheel does that may delay a report, as the window counts it: one unit per
  // start or answer taken, 3 per timer the walk reaches (a relink is part of its step),
  // 3 per bucket walked (2 for its load and one as it ends), one per empty bucket, and
  // one per cycle the wheel is off or sweeping. The lane's slot rate is not the wheel's,
  // so each cycle the walk waits for report space counts one unit instead of 16 per
  // waiting report. The slack is the cycle count less the work. From a timer's due cycle
  // to its report it may grow by at most one tick and a few cycles of pipeline.
  longint work_q;
  longint slack;
  longint work_step;
  int     slack_history[HISTORY];
  longint due_slack;
  longint late;
  logic   late_ok;

  always_comb begin
    work_step = 0;
    if (!running) begin
      work_step = 1;
    end else if (issue) begin
      case (issue_op)
        OP_STEP: work_step = 3;
        OP_LOAD: work_step = 2;
        OP_LINK: work_step = issue_start ? 1 : 0;
        default: work_step = 1;
      endcase
    end else if (skip_bucket || end_bucket) begin
      work_step = 1;
    end else if (walk_loaded_q && cursor_valid_q && !report_space) begin
      work_step = 1;
    end
  end

  assign slack = cycle_q - work_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_q <= 0;
    end else begin
      work_q <= work_q + work_step;
      slack_history[int'(cycle_q % HISTORY)] <= int'(slack);
    end
  end

  // Slack at the due cycle of the timer being reported, from the history
  always_comb begin
    longint due;
    due = shadow_due[write_timer_q];
    late = cycle_q - due;
    due_slack = slack;
    late_ok = 1'b0;
    if (late >= 0 && late < HISTORY - 1) begin
      late_ok = 1'b1;
      if (late > 0) begin
        due_slack = longint'(slack_history[int'(due % HISTORY)]);
      end
    end
  end

  // Never reported before the due cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      report_push |-> step_due && cycle_q >= shadow_due[write_timer_q])
  else
    $error(
        "pl_ack_wheel_checker: timer %0d reported in cycle %0d before its due cycle %0d",
        write_timer_q,
        cycle_q,
        shadow_due[write_timer_q]
    );

  // Reported within a tick of its due cycle, plus the work done in between
  assert property (@(posedge clk) disable iff (!rst_n)
      report_push && late >= 0 |-> late_ok && slack - due_slack <= LATE_MARGIN)
  else
    $error(
        "pl_ack_wheel_checker: timer %0d reported %0d cycles after its due cycle %0d, slack grew by %0d",
        write_timer_q,
        late,
        shadow_due[write_timer_q],
        slack - due_slack
    );

  // ---------------------------------------------------------------------------
  // Answers, queues and the sweep
  // ---------------------------------------------------------------------------

  // Nothing is written or reported from the cycle the timeout reads 0
  assert property (@(posedge clk) disable iff (!rst_n)
      !timeout_on |-> !write_active && !report_push && !wheel_lane_report_valid)
  else $error("pl_ack_wheel_checker: wheel acted with the timeout at 0");

  // A timer whose answer has arrived is never reported to the lane
  assert property (@(posedge clk) disable iff (!rst_n)
      wheel_lane_report_valid && lane_wheel_report_take |-> shadow_live[report_timer])
  else $error("pl_ack_wheel_checker: report of a timer already answered");

  // A timer whose answer has arrived is linked again only by an operation issued
  // before the answer, whose unlink then waits to remove it
  assert property (@(posedge clk) disable iff (!rst_n)
      write_link |-> shadow_live[write_timer_q] || unlink_pending)
  else $error("pl_ack_wheel_checker: link of a timer already answered");

  assert property (@(posedge clk) disable iff (!rst_n)
      unlink_push |-> 32'(unlink_count_q) < UNLINK_DEPTH || unlink_pop)
  else $error("pl_ack_wheel_checker: unlink queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      (start_capture & start_full) == '0)
  else $error("pl_ack_wheel_checker: start queue overflow");

  // No operation while sweeping, and no start while a sweep runs with the timeout on
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_q |-> !issue && !write_active)
  else $error("pl_ack_wheel_checker: operation during a sweep");

  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_q && timeout_on |-> &wheel_egr_hold)
  else $error("pl_ack_wheel_checker: egress not held during a sweep");

  // Initialization is done only when a sweep has written its last row
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(init_done) |-> $past(sweep_q && sweep_row_q == '1))
  else $error("pl_ack_wheel_checker: initialization done before the sweep ended");

  // Bucket lap cover points
  cover_wheel_lap_bypass: cover property (@(posedge clk) disable iff (!rst_n)
      write_load && load_pass);
  cover_wheel_lap_load_empty: cover property (@(posedge clk) disable iff (!rst_n)
      write_load && !head_valid_walk);
  cover_wheel_lap_link_set: cover property (@(posedge clk) disable iff (!rst_n)
      write_link && !link_loaded && !head_valid_link);
  cover_wheel_lap_link_lower: cover property (@(posedge clk) disable iff (!rst_n)
      link_to_lap && lap_after(bucket_lap, link_lap));
  cover_wheel_lap_link_loaded: cover property (@(posedge clk) disable iff (!rst_n)
      write_link && link_loaded && running_valid_q && lap_after(running_lap_q, link_lap));
  cover_wheel_lap_link_end: cover property (@(posedge clk) disable iff (!rst_n)
      write_link && link_loaded && end_bucket);
  cover_wheel_lap_step_lower: cover property (@(posedge clk) disable iff (!rst_n)
      step_pass && running_valid_q && lap_after(running_lap_q, step_lap));
  cover_wheel_lap_end_write: cover property (@(posedge clk) disable iff (!rst_n)
      end_write_q && lap_after(lap_write_data, walk_lap));

endmodule
