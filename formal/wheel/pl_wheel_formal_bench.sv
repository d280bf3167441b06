// Ack-deadline wheel proof harness under random inputs

module pl_wheel_formal_bench
  import pl_pkg::*;
#(
    parameter int unsigned TIMER_W     = 2,
    parameter int unsigned BUCKET_W    = 1,
    parameter int unsigned DUE_W       = 4,
    parameter int unsigned LAG_MAX     = 1,
    parameter int unsigned AHEAD_MAX   = 3,
    parameter int unsigned BEHIND_MAX  = 0,
    parameter int unsigned STATE_BANKS = 2,
    parameter int          CYCLES      = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int unsigned TIMERS = 2 ** TIMER_W;

  logic                 stop = 1'b0;
  logic                 tick_advance = 1'b0;
  logic [    DUE_W-1:0] tick_first = '0;
  logic                 start_valid = 1'b0;
  logic [  TIMER_W-1:0] start_timer = '0;
  logic [    DUE_W-1:0] start_offset = '0;
  logic [SESSION_W-1:0] start_session = '0;
  logic                 unlink_arrive = 1'b0;
  logic [  TIMER_W-1:0] unlink_timer = '0;
  logic                 report_space = 1'b1;
  int                   reports = 0;
  int                   wraps = 0;
  int                   stops = 0;
  int                   links = 0;
  int                   lap_leaves = 0;

  pl_wheel_formal #(
      .TIMER_W    (TIMER_W),
      .BUCKET_W   (BUCKET_W),
      .DUE_W      (DUE_W),
      .LAG_MAX    (LAG_MAX),
      .AHEAD_MAX  (AHEAD_MAX),
      .BEHIND_MAX (BEHIND_MAX),
      .STATE_BANKS(STATE_BANKS)
  ) u_formal (
      .clk          (clk),
      .rst_n        (rst_n),
      .stop         (stop),
      .tick_advance (tick_advance),
      .tick_first   (tick_first),
      .start_valid  (start_valid),
      .start_timer  (start_timer),
      .start_offset (start_offset),
      .start_session(start_session),
      .unlink_arrive(unlink_arrive),
      .unlink_timer (unlink_timer),
      .report_space (report_space)
  );

  // Queued unlink of a timer
  function automatic bit queued(logic [TIMER_W-1:0] timer);
    for (int i = 0; i < 2; i++) begin
      if (u_formal.queue_valid_q[i] && u_formal.queue_timer_q[i] == timer) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Drive legal inputs after each falling edge: stops now and then, a tick every few cycles,
  // starts due up to AHEAD_MAX ticks ahead, unlinks, and a lane that sometimes takes no report
  initial begin
    done = 1'b0;
    tick_first = DUE_W'($urandom);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (!rst_n) continue;
      if (stop) begin
        stop = $urandom_range(0, 19) != 0;
      end else begin
        stop = $urandom_range(0, 1999) == 0;
        if (stop) stops++;
      end
      tick_advance = $urandom_range(0, 5) == 0;
      report_space = $urandom_range(0, 9) != 0;

      unlink_arrive = !u_formal.queue_valid_q[1] && $urandom_range(0, 39) == 0;
      unlink_timer = TIMER_W'($urandom_range(0, TIMERS - 1));

      start_valid = 1'b0;
      if ($urandom_range(0, 3 * TIMERS) == 0) begin
        start_timer = TIMER_W'($urandom_range(0, TIMERS - 1));
        start_session = SESSION_W'($urandom_range(0, NUM_SESSIONS - 1));
        start_offset = DUE_W'($urandom_range(0, AHEAD_MAX + BEHIND_MAX));
        start_valid = !queued(start_timer) && !(unlink_arrive && unlink_timer == start_timer) &&
            !(u_formal.start_busy && u_formal.start_busy_session == start_session);
      end
    end
    $display("pl_wheel_formal_bench (%0d timers, %0d buckets, %0d-bit ticks): %0d links, %0d reports, %0d timers left a lap early, %0d tick wraps with timers, %0d stops",
             TIMERS, 2 ** BUCKET_W, DUE_W, links, reports, lap_leaves, wraps, stops);
    if (reports == 0 || lap_leaves == 0 || wraps == 0 || stops == 0) begin
      $fatal(1, "pl_wheel_formal_bench: a report, a timer left a lap early, a wrap or a stop was not reached");
    end
    done = 1'b1;
  end

  // Count what the properties met
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_formal.report_push) reports++;
      if (u_formal.issued_q && u_formal.start_take) links++;
      if (u_formal.running && u_formal.now_q == '1 && tick_advance && |u_formal.linked_q) wraps++;
      for (int t = 0; t < TIMERS; t++) begin
        if (u_formal.running_q && u_formal.running && u_formal.walk_tick != u_formal.walk_tick_q &&
            u_formal.linked_q[t] && !u_formal.answered_q[t] &&
            u_formal.walk_tick_q[BUCKET_W-1:0] == u_formal.deadline_q[t][BUCKET_W-1:0] &&
            u_formal.after(u_formal.deadline_q[t], u_formal.walk_tick_q)) begin
          lap_leaves++;
        end
      end
    end
  end

endmodule
