// Ack-deadline timer wheel

module pl_ack_wheel
  import pl_pkg::*;
#(
    parameter  int unsigned HANDLE_DEPTH  = NUM_HANDLES,
    parameter  int unsigned BUCKET_W      = 10,
    parameter  int unsigned TICK_W        = 8,
    localparam int unsigned HANDLE_ADDR_W = (HANDLE_DEPTH > 1) ? $clog2(HANDLE_DEPTH) : 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [   TIMEOUT_W-1:0]               cfg_ack_timeout,
    output logic                                  wheel_lane_init_done,
    input  logic [NUM_SESSIONS-1:0]               egr_wheel_start_valid,
    input  logic [NUM_SESSIONS-1:0][HANDLE_W-1:0] egr_wheel_start_handle,
    input  logic [NUM_SESSIONS-1:0]               egr_wheel_start_cancel,
    output logic [NUM_SESSIONS-1:0]               wheel_egr_hold,
    input  logic                                  lane_wheel_unlink_valid,
    input  logic [    HANDLE_W-1:0]               lane_wheel_unlink_handle,
    input  logic                                  lane_wheel_unlink_cancel,
    output logic                                  wheel_lane_report_valid,
    output logic [    HANDLE_W-1:0]               wheel_lane_report_handle,
    output logic                                  wheel_lane_report_cancel,
    input  logic                                  lane_wheel_report_take
);

  // The walk reports a timer 3 cycles after its bucket's tick begins at the earliest,
  // so due ticks are rounded up from 3 cycles before the due cycle
  localparam int unsigned WALK_LATENCY = 3;

  // A timer is {cancel, handle}. Due times are kept in ticks of 2^TICK_W cycles, with
  // two bits above the longest timeout so that a modular compare is exact.
  localparam int unsigned TIMER_W = HANDLE_ADDR_W + 1;
  localparam int unsigned DUE_W = TIMEOUT_W - TICK_W + 2;
  localparam int unsigned NOW_W = DUE_W + TICK_W;
  localparam int unsigned STATE_BANKS = 4;
  localparam int unsigned START_DEPTH = 8;
  localparam int unsigned UNLINK_DEPTH = 4;
  localparam int unsigned UNLINK_COUNT_W = $clog2(UNLINK_DEPTH + 1);
  localparam int unsigned REPORT_DEPTH = 4;
  localparam int unsigned REPORT_PTR_W = $clog2(REPORT_DEPTH);
  localparam int unsigned REPORT_COUNT_W = $clog2(REPORT_DEPTH + 1);
  localparam logic [NOW_W-1:0] TICK_ROUND = NOW_W'(2 ** TICK_W - 1 - WALK_LATENCY);

  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [DUE_W-1:0] due_t;

  function automatic timer_t timer_of(logic [HANDLE_W-1:0] handle, logic cancel);
    return {cancel, handle[HANDLE_ADDR_W-1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Time and the off state
  // ---------------------------------------------------------------------------

  logic [NOW_W-1:0] now_q;
  due_t             now_tick;
  logic             timeout_on;
  logic             off_q;
  logic             running;
  logic             sweep_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      off_q <= 1'b1;
    end else begin
      now_q <= now_q + 1'b1;
      off_q <= !timeout_on;
    end
  end

  assign now_tick = now_q[NOW_W-1:TICK_W];
  assign timeout_on = cfg_ack_timeout != '0;

  // ---------------------------------------------------------------------------
  // Start queues, one per session
  // ---------------------------------------------------------------------------

  timer_t                    unlink_in;
  logic                      unlink_arrive;
  logic                      unlink_push;
  logic   [       NOW_W-1:0] due_cycle_round;
  due_t                      capture_due;
  logic   [NUM_SESSIONS-1:0] start_capture;
  logic   [NUM_SESSIONS-1:0] start_take;
  logic   [NUM_SESSIONS-1:0] start_ready;
  logic   [NUM_SESSIONS-1:0] start_full;
  logic   [NUM_SESSIONS-1:0] start_last;
  timer_t [NUM_SESSIONS-1:0] start_head_timer;
  due_t   [NUM_SESSIONS-1:0] start_head_due;
  logic   [   SESSION_W-1:0] start_rr_q;
  logic   [   SESSION_W-1:0] start_pick;
  logic                      start_any;
  logic                      start_issue;
  logic                      start_busy;
  logic   [   SESSION_W-1:0] start_busy_session;
  logic                      start_taken;

  // An answer withdraws queued starts and reports at once, and is queued only for a
  // running wheel, because a sweep leaves no timer linked
  assign unlink_in = timer_of(lane_wheel_unlink_handle, lane_wheel_unlink_cancel);
  assign unlink_arrive = lane_wheel_unlink_valid && timeout_on;
  assign unlink_push = lane_wheel_unlink_valid && running;

  // Round the due cycle up to a whole tick, so no report can be made before it
  assign due_cycle_round = now_q + NOW_W'(cfg_ack_timeout) + TICK_ROUND;
  assign capture_due = due_cycle_round[NOW_W-1:TICK_W];

  assign start_capture = timeout_on ? egr_wheel_start_valid : '0;

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_start
    logic head_valid;

    assign start_take[s] = start_taken && start_busy_session == SESSION_W'(s);

    pl_ack_wheel_start_queue #(
        .TIMER_W(TIMER_W),
        .DUE_W  (DUE_W),
        .DEPTH  (START_DEPTH)
    ) u_queue (
        .clk           (clk),
        .rst_n         (rst_n),
        .flush         (!timeout_on),
        .capture       (start_capture[s]),
        .capture_timer (timer_of(egr_wheel_start_handle[s], egr_wheel_start_cancel[s])),
        .capture_due   (capture_due),
        .withdraw      (unlink_arrive),
        .withdraw_timer(unlink_in),
        .take          (start_take[s]),
        .head_valid    (head_valid),
        .head_timer    (start_head_timer[s]),
        .head_due      (start_head_due[s]),
        .full          (start_full[s]),
        .last          (start_last[s])
    );

    // A start in the write stage is not offered again until it is settled
    assign start_ready[s] = head_valid && !(start_busy && start_busy_session == SESSION_W'(s));

    // Hold the session's next start while its queue is full, and every session while a
    // sweep runs, so that no start waits behind it
    assign wheel_egr_hold[s] = start_full[s] || (start_last[s] && start_capture[s]) ||
        (timeout_on && sweep_hold);
  end

  always_comb begin
    logic found;
    found = 1'b0;
    start_pick = '0;
    for (int unsigned i = 0; i < NUM_SESSIONS; i++) begin
      logic [SESSION_W-1:0] session;
      session = start_rr_q + SESSION_W'(i);
      if (!found && start_ready[session]) begin
        found = 1'b1;
        start_pick = session;
      end
    end
    start_any = found;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_rr_q <= '0;
    end else if (start_issue) begin
      start_rr_q <= start_pick + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Unlink queue from the lane
  // ---------------------------------------------------------------------------

  logic                        unlink_pop;
  timer_t [UNLINK_DEPTH-1:0]   unlink_timer_q;
  logic   [UNLINK_COUNT_W-1:0] unlink_count_q;
  timer_t                      write_timer;
  logic                        step_suppressed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlink_count_q <= '0;
    end else if (!running || !timeout_on) begin
      unlink_count_q <= '0;
    end else if (unlink_push != unlink_pop) begin
      unlink_count_q <= unlink_push ? unlink_count_q + 1'b1 : unlink_count_q - 1'b1;
    end
  end

  // Shift the queue down on a pop and write behind the last entry
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < UNLINK_DEPTH; i++) begin
      logic [UNLINK_COUNT_W-1:0] slot;
      slot = unlink_pop ? UNLINK_COUNT_W'(i + 1) : UNLINK_COUNT_W'(i);
      if (unlink_push && slot == unlink_count_q) begin
        unlink_timer_q[i] <= unlink_in;
      end else if (unlink_pop && i + 1 < UNLINK_DEPTH) begin
        unlink_timer_q[i] <= unlink_timer_q[i+1];
      end
    end
  end

  // A step on a timer whose unlink is queued or arriving removes it without a report
  always_comb begin
    step_suppressed = unlink_push && unlink_in == write_timer;
    for (int unsigned i = 0; i < UNLINK_DEPTH; i++) begin
      step_suppressed |= UNLINK_COUNT_W'(i) < unlink_count_q && unlink_timer_q[i] == write_timer;
    end
  end

  // ---------------------------------------------------------------------------
  // Report queue to the lane
  // ---------------------------------------------------------------------------

  timer_t [  REPORT_DEPTH-1:0] report_timer_q;
  logic   [  REPORT_DEPTH-1:0] report_live_q;
  logic   [  REPORT_PTR_W-1:0] report_read_q;
  logic   [  REPORT_PTR_W-1:0] report_write_q;
  logic   [REPORT_COUNT_W-1:0] report_count_q;
  logic                        report_push;
  timer_t                      report_push_timer;
  logic                        report_pop;
  logic                        report_space;
  timer_t                      report_head;

  assign report_head = report_timer_q[report_read_q];
  assign report_space = report_count_q != REPORT_COUNT_W'(REPORT_DEPTH);
  assign wheel_lane_report_valid = report_count_q != '0 && report_live_q[report_read_q] &&
      timeout_on;
  always_comb begin
    wheel_lane_report_handle = '0;
    wheel_lane_report_handle[HANDLE_ADDR_W-1:0] = report_head[HANDLE_ADDR_W-1:0];
  end
  assign wheel_lane_report_cancel = report_head[TIMER_W-1];

  // Pop a taken report, and drop a withdrawn one without offering it
  assign report_pop = report_count_q != '0 &&
      (!report_live_q[report_read_q] || (timeout_on && lane_wheel_report_take));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_read_q  <= '0;
      report_write_q <= '0;
      report_count_q <= '0;
      report_live_q  <= '0;
    end else if (off_q || !timeout_on) begin
      report_read_q  <= '0;
      report_write_q <= '0;
      report_count_q <= '0;
      report_live_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < REPORT_DEPTH; i++) begin
        if (unlink_arrive && report_timer_q[i] == unlink_in) begin
          report_live_q[i] <= 1'b0;
        end
      end
      if (report_push) begin
        report_live_q[report_write_q] <= 1'b1;
        report_write_q <= report_write_q + 1'b1;
      end
      if (report_pop) begin
        report_read_q <= report_read_q + 1'b1;
      end
      if (report_push != report_pop) begin
        report_count_q <= report_push ? report_count_q + 1'b1 : report_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (report_push) begin
      report_timer_q[report_write_q] <= report_push_timer;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------

  pl_ack_wheel_engine #(
      .TIMER_W    (TIMER_W),
      .BUCKET_W   (BUCKET_W),
      .DUE_W      (DUE_W),
      .STATE_BANKS(STATE_BANKS)
  ) u_engine (
      .clk                (clk),
      .rst_n              (rst_n),
      .off                (off_q),
      .stop               (!timeout_on),
      .now_tick           (now_tick),
      .running            (running),
      .sweep_hold         (sweep_hold),
      .init_done          (wheel_lane_init_done),
      .start_valid        (start_any),
      .start_timer        (start_head_timer[start_pick]),
      .start_due          (start_head_due[start_pick]),
      .start_session      (start_pick),
      .start_issue        (start_issue),
      .start_busy         (start_busy),
      .start_busy_session (start_busy_session),
      .start_take         (start_taken),
      .unlink_valid       (unlink_count_q != '0),
      .unlink_timer       (unlink_timer_q[0]),
      .unlink_pop         (unlink_pop),
      .unlink_arrive      (unlink_arrive),
      .unlink_arrive_timer(unlink_in),
      .write_timer        (write_timer),
      .step_suppressed    (step_suppressed),
      .report_space       (report_space),
      .report_push        (report_push),
      .report_timer       (report_push_timer)
  );

endmodule
