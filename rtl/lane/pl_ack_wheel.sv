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

  // The walk reports a timer 2 cycles after its bucket's tick begins at the earliest,
  // so due ticks are rounded up from 2 cycles before the due cycle
  localparam int unsigned WALK_LATENCY = 2;

  // A timer is {cancel, handle}. Due times are kept in ticks of 2^TICK_W cycles, with
  // two bits above the longest timeout so that a modular compare is exact.
  localparam int unsigned TIMER_W = HANDLE_ADDR_W + 1;
  localparam int unsigned TIMERS = 2 ** TIMER_W;
  localparam int unsigned BUCKETS = 2 ** BUCKET_W;
  localparam int unsigned DUE_W = TIMEOUT_W - TICK_W + 2;
  localparam int unsigned NOW_W = DUE_W + TICK_W;
  localparam int unsigned VALUE_W = (TIMER_W > BUCKET_W) ? TIMER_W : BUCKET_W;
  localparam int unsigned UNLINK_DEPTH = 4;
  localparam int unsigned REPORT_DEPTH = 4;
  localparam int unsigned REPORT_PTR_W = $clog2(REPORT_DEPTH);
  localparam int unsigned UNLINK_COUNT_W = $clog2(UNLINK_DEPTH + 1);
  localparam int unsigned REPORT_COUNT_W = $clog2(REPORT_DEPTH + 1);
  localparam logic [NOW_W-1:0] TICK_ROUND = NOW_W'(2 ** TICK_W - 1 - WALK_LATENCY);
  localparam int unsigned LINKED_BIT_W = 6;
  localparam int unsigned LINKED_WORDS = TIMERS / 2 ** LINKED_BIT_W;

  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [DUE_W-1:0] due_t;
  typedef logic [BUCKET_W-1:0] bucket_t;

  // Next link: the following timer in the bucket, if any
  typedef struct packed {
    logic   valid;
    timer_t timer;
  } next_t;

  // Previous link: a timer, or the bucket whose head this timer is
  typedef struct packed {
    logic                is_timer;
    logic [VALUE_W-1:0] value;
  } prev_t;

  typedef enum logic [2:0] {
    ENGINE_IDLE   = 3'd0,
    ENGINE_UNLINK = 3'd1,
    ENGINE_LINK   = 3'd2,
    ENGINE_FIX    = 3'd3,
    ENGINE_LOAD   = 3'd4,
    ENGINE_STEP   = 3'd5
  } engine_e;

  function automatic timer_t timer_of(logic [HANDLE_W-1:0] handle, logic cancel);
    return {cancel, handle[HANDLE_ADDR_W-1:0]};
  endfunction

  // True when tick a is after tick b
  function automatic logic after(due_t a, due_t b);
    due_t difference;
    difference = a - b;
    return difference != '0 && !difference[DUE_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Time and the off state
  // ---------------------------------------------------------------------------

  logic [NOW_W-1:0] now_q;
  due_t             now_tick;
  logic             timeout_on;
  logic             off_q;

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
  // Start slots, one per session
  // ---------------------------------------------------------------------------

  logic   [NUM_SESSIONS-1:0] slot_valid_q;
  timer_t [NUM_SESSIONS-1:0] slot_timer_q;
  due_t   [NUM_SESSIONS-1:0] slot_due_q;
  logic   [NUM_SESSIONS-1:0] slot_capture;
  logic   [NUM_SESSIONS-1:0] slot_take;
  logic   [NUM_SESSIONS-1:0] slot_cancel;
  logic   [   SESSION_W-1:0] slot_rr_q;
  logic   [   SESSION_W-1:0] slot_pick;
  logic                      slot_any;
  logic   [       NOW_W-1:0] due_cycle_round;
  due_t                      start_due;

  // Round the due cycle up to a whole tick, so no report can be made before it
  assign due_cycle_round = now_q + NOW_W'(cfg_ack_timeout) + TICK_ROUND;
  assign start_due = due_cycle_round[NOW_W-1:TICK_W];

  assign slot_capture = timeout_on ? egr_wheel_start_valid : '0;

  // Hold a session's next start while its slot is in use
  assign wheel_egr_hold = slot_valid_q | slot_capture;

  always_comb begin
    logic found;
    found = 1'b0;
    slot_pick = '0;
    for (int unsigned i = 0; i < NUM_SESSIONS; i++) begin
      logic [SESSION_W-1:0] session;
      session = slot_rr_q + SESSION_W'(i);
      if (!found && slot_valid_q[session]) begin
        found = 1'b1;
        slot_pick = session;
      end
    end
    slot_any = found;
  end

  // ---------------------------------------------------------------------------
  // Unlink queue from the lane
  // ---------------------------------------------------------------------------

  timer_t                      unlink_in;
  logic                        unlink_push;
  logic                        unlink_pop;
  timer_t [UNLINK_DEPTH-1:0]   unlink_timer_q;
  logic   [UNLINK_COUNT_W-1:0] unlink_count_q;
  timer_t                      unlink_head;

  assign unlink_in = timer_of(lane_wheel_unlink_handle, lane_wheel_unlink_cancel);
  assign unlink_push = lane_wheel_unlink_valid && !off_q;
  assign unlink_head = unlink_timer_q[0];

  // An unlink withdraws a start still waiting in its slot
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_slot
    assign slot_cancel[s] = unlink_push && slot_valid_q[s] && slot_timer_q[s] == unlink_in;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[s] <= 1'b0;
      end else if (slot_capture[s]) begin
        slot_valid_q[s] <= 1'b1;
      end else if (off_q || slot_take[s] || slot_cancel[s]) begin
        slot_valid_q[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (slot_capture[s]) begin
        slot_timer_q[s] <= timer_of(egr_wheel_start_handle[s], egr_wheel_start_cancel[s]);
        slot_due_q[s]   <= start_due;
      end
    end
  end

  // True when an unlink for the timer is queued or arriving
  function automatic logic unlink_pending(timer_t timer, timer_t [UNLINK_DEPTH-1:0] queue,
                                          logic [UNLINK_COUNT_W-1:0] count, logic push,
                                          timer_t incoming);
    logic hit;
    hit = push && incoming == timer;
    for (int unsigned i = 0; i < UNLINK_DEPTH; i++) begin
      hit |= UNLINK_COUNT_W'(i) < count && queue[i] == timer;
    end
    return hit;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlink_count_q <= '0;
    end else if (off_q) begin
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
  assign wheel_lane_report_valid = report_count_q != '0 && report_live_q[report_read_q];
  always_comb begin
    wheel_lane_report_handle = '0;
    wheel_lane_report_handle[HANDLE_ADDR_W-1:0] = report_head[HANDLE_ADDR_W-1:0];
  end
  assign wheel_lane_report_cancel = report_head[TIMER_W-1];

  // Pop a taken report, and drop a withdrawn one without offering it
  assign report_pop = report_count_q != '0 &&
      (!report_live_q[report_read_q] || lane_wheel_report_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_read_q  <= '0;
      report_write_q <= '0;
      report_count_q <= '0;
      report_live_q  <= '0;
    end else if (off_q) begin
      report_read_q  <= '0;
      report_write_q <= '0;
      report_count_q <= '0;
      report_live_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < REPORT_DEPTH; i++) begin
        if (unlink_push && report_timer_q[i] == unlink_in) begin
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
  // Link RAMs, bucket heads and linked bits
  // ---------------------------------------------------------------------------

  logic                next_read;
  timer_t              next_read_addr;
  next_t               next_data;
  logic                next_write;
  timer_t              next_write_addr;
  next_t               next_write_data;
  logic                prev_read;
  prev_t               prev_data;
  prev_t               prev_ram_data;
  logic                prev_forward_q;
  prev_t               prev_forward_data_q;
  logic                prev_write;
  timer_t              prev_write_addr;
  prev_t               prev_write_data;
  logic                due_write;
  due_t                op_due_q;
  due_t                due_data;
  logic                head_read;
  bucket_t             head_read_addr;
  timer_t              head_data;
  logic                head_write;
  bucket_t             head_write_addr;
  timer_t              head_write_data;

  // Linked bits and head valid bits are flops, so reset clears them and no RAM word is
  // ever read for a timer that is not linked
  logic [2**LINKED_BIT_W-1:0] linked_q    [LINKED_WORDS];
  logic [       BUCKETS-1:0] head_valid_q;
  logic                      unlink_head_linked;
  logic                      slot_timer_linked;

  function automatic logic [TIMER_W-LINKED_BIT_W-1:0] linked_word(timer_t timer);
    return timer[TIMER_W-1:LINKED_BIT_W];
  endfunction

  pl_ram_1r1w #(
      .WIDTH($bits(next_t)),
      .DEPTH(TIMERS)
  ) u_next_ram (
      .clk         (clk),
      .read_enable (next_read),
      .read_addr   (next_read_addr),
      .read_data   (next_data),
      .write_enable(next_write),
      .write_addr  (next_write_addr),
      .write_data  (next_write_data)
  );

  pl_ram_1r1w #(
      .WIDTH($bits(prev_t)),
      .DEPTH(TIMERS)
  ) u_prev_ram (
      .clk         (clk),
      .read_enable (prev_read),
      .read_addr   (next_read_addr),
      .read_data   (prev_ram_data),
      .write_enable(prev_write),
      .write_addr  (prev_write_addr),
      .write_data  (prev_write_data)
  );

  pl_ram_1r1w #(
      .WIDTH(DUE_W),
      .DEPTH(TIMERS)
  ) u_due_ram (
      .clk         (clk),
      .read_enable (prev_read),
      .read_addr   (next_read_addr),
      .read_data   (due_data),
      .write_enable(due_write),
      .write_addr  (next_write_addr),
      .write_data  (op_due_q)
  );

  pl_ram_1r1w #(
      .WIDTH(TIMER_W),
      .DEPTH(BUCKETS)
  ) u_head_ram (
      .clk         (clk),
      .read_enable (head_read),
      .read_addr   (head_read_addr),
      .read_data   (head_data),
      .write_enable(head_write),
      .write_addr  (head_write_addr),
      .write_data  (head_write_data)
  );

  // A read of a previous link written in the same cycle takes the new value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_forward_q <= 1'b0;
    end else begin
      prev_forward_q <= prev_read && prev_write && prev_write_addr == next_read_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (prev_write) begin
      prev_forward_data_q <= prev_write_data;
    end
  end

  assign prev_data = prev_forward_q ? prev_forward_data_q : prev_ram_data;

  // ---------------------------------------------------------------------------
  // Engine: one unlink, link or walk step at a time
  // ---------------------------------------------------------------------------

  engine_e state_q;
  engine_e state_next;
  timer_t  op_timer_q;
  bucket_t op_bucket_q;
  timer_t  fix_timer_q;

  // Walk position: the tick whose bucket is walked next or now, and the cursor in it
  due_t    walk_tick_q;
  logic    walk_loaded_q;
  logic    cursor_valid_q;
  timer_t  cursor_q;

  bucket_t walk_bucket;
  logic    walk_open;
  logic    walk_ready;
  logic    walk_turn_q;
  due_t    slot_due;
  timer_t  slot_timer;
  bucket_t link_bucket;

  // Decisions of the engine in this cycle
  logic    start_unlink;
  logic    start_link;
  logic    start_load;
  logic    start_step;
  logic    skip_unlink;
  logic    skip_bucket;
  logic    end_bucket;
  logic    removing;
  logic    step_due;
  logic    step_move;
  logic    step_suppressed;
  logic    load_go;
  logic    step_go;
  bucket_t step_bucket;

  assign walk_bucket = walk_tick_q[BUCKET_W-1:0];
  assign walk_open = !after(walk_tick_q, now_tick);
  assign slot_due = slot_due_q[slot_pick];
  assign slot_timer = slot_timer_q[slot_pick];

  // A start due at or before the walk position goes to the bucket walked next
  always_comb begin
    if (after(slot_due, walk_tick_q)) begin
      link_bucket = slot_due[BUCKET_W-1:0];
    end else if (walk_loaded_q) begin
      link_bucket = walk_bucket + 1'b1;
    end else begin
      link_bucket = walk_bucket;
    end
  end

  assign unlink_head_linked = linked_q[linked_word(unlink_head)][unlink_head[LINKED_BIT_W-1:0]];
  assign slot_timer_linked = linked_q[linked_word(slot_timer)][slot_timer[LINKED_BIT_W-1:0]];

  // The walk has work when its bucket has begun or it holds a cursor
  assign walk_ready = walk_loaded_q ? (!cursor_valid_q || report_space) : walk_open;

  // Choose the next operation: unlinks first, then starts and the walk in turn
  always_comb begin
    start_unlink = 1'b0;
    start_link = 1'b0;
    start_load = 1'b0;
    start_step = 1'b0;
    skip_unlink = 1'b0;
    skip_bucket = 1'b0;
    end_bucket = 1'b0;
    if (state_q == ENGINE_IDLE && !off_q) begin
      if (unlink_count_q != '0) begin
        start_unlink = unlink_head_linked;
        skip_unlink  = !unlink_head_linked;
      end else if (slot_any && !(walk_turn_q && walk_ready)) begin
        // A start of a timer still linked restarts it, so unlink it first
        start_unlink = slot_timer_linked;
        start_link   = !slot_timer_linked;
      end else if (!walk_loaded_q) begin
        start_load  = walk_open && head_valid_q[walk_bucket];
        skip_bucket = walk_open && !head_valid_q[walk_bucket];
      end else if (cursor_valid_q) begin
        start_step = report_space;
      end else begin
        end_bucket = 1'b1;
      end
    end
  end

  assign unlink_pop = (start_unlink && unlink_count_q != '0) || skip_unlink;

  always_comb begin
    slot_take = '0;
    slot_take[slot_pick] = start_link;
  end

  // Step outcome: report a due timer, move one due in another bucket, else pass it
  assign step_due = !after(due_data, walk_tick_q);
  assign step_move = !step_due && due_data[BUCKET_W-1:0] != walk_bucket;
  assign step_suppressed = unlink_pending(
      op_timer_q, unlink_timer_q, unlink_count_q, unlink_push, unlink_in
  );
  assign step_bucket = due_data[BUCKET_W-1:0];
  assign removing = state_q == ENGINE_UNLINK || (state_q == ENGINE_STEP && (step_due || step_move));

  assign report_push = state_q == ENGINE_STEP && step_due && !step_suppressed;

  // The walk reads the first timer as the head arrives, and goes on to the next timer
  // in the same cycle while nothing else waits and a report would still fit
  assign load_go = state_q == ENGINE_LOAD && report_space;
  assign step_go = state_q == ENGINE_STEP && !step_move && next_data.valid &&
      unlink_count_q == '0 && !slot_any &&
      32'(report_count_q) + 32'(report_push) < REPORT_DEPTH;
  assign report_push_timer = op_timer_q;

  // RAM reads
  always_comb begin
    next_read = 1'b0;
    prev_read = 1'b0;
    next_read_addr = cursor_q;
    head_read = 1'b0;
    head_read_addr = link_bucket;
    if (start_unlink) begin
      next_read = 1'b1;
      prev_read = 1'b1;
      next_read_addr = (unlink_count_q != '0) ? unlink_head : slot_timer;
    end else if (start_step) begin
      next_read = 1'b1;
      prev_read = 1'b1;
      next_read_addr = cursor_q;
    end else if (load_go) begin
      next_read = 1'b1;
      prev_read = 1'b1;
      next_read_addr = head_data;
    end else if (step_go) begin
      next_read = 1'b1;
      prev_read = 1'b1;
      next_read_addr = next_data.timer;
    end else if (start_link) begin
      head_read = 1'b1;
      head_read_addr = link_bucket;
    end else if (start_load) begin
      head_read = 1'b1;
      head_read_addr = walk_bucket;
    end else if (state_q == ENGINE_STEP && step_move) begin
      head_read = 1'b1;
      head_read_addr = step_bucket;
    end
  end

  // RAM writes: a removal splices the neighbours, a link puts the timer at the head
  always_comb begin
    next_write = 1'b0;
    next_write_addr = op_timer_q;
    next_write_data = '{valid: head_valid_q[op_bucket_q], timer: head_data};
    prev_write = 1'b0;
    prev_write_addr = op_timer_q;
    prev_write_data = '{is_timer: 1'b0, value: VALUE_W'(op_bucket_q)};
    due_write = 1'b0;
    head_write = 1'b0;
    head_write_addr = op_bucket_q;
    head_write_data = op_timer_q;
    if (removing) begin
      if (prev_data.is_timer) begin
        next_write = 1'b1;
        next_write_addr = prev_data.value[TIMER_W-1:0];
        next_write_data = next_data;
      end else begin
        head_write = 1'b1;
        head_write_addr = prev_data.value[BUCKET_W-1:0];
        head_write_data = next_data.timer;
      end
      prev_write = next_data.valid;
      prev_write_addr = next_data.timer;
      prev_write_data = prev_data;
    end else if (state_q == ENGINE_LINK) begin
      next_write = 1'b1;
      prev_write = 1'b1;
      due_write  = 1'b1;
      head_write = 1'b1;
    end else if (state_q == ENGINE_FIX) begin
      prev_write = 1'b1;
      prev_write_addr = fix_timer_q;
      prev_write_data = '{is_timer: 1'b1, value: VALUE_W'(op_timer_q)};
    end
  end

  always_comb begin
    state_next = ENGINE_IDLE;
    case (state_q)
      ENGINE_IDLE: begin
        if (start_unlink) begin
          state_next = ENGINE_UNLINK;
        end else if (start_link) begin
          state_next = ENGINE_LINK;
        end else if (start_load) begin
          state_next = ENGINE_LOAD;
        end else if (start_step) begin
          state_next = ENGINE_STEP;
        end
      end
      ENGINE_LINK: begin
        if (head_valid_q[op_bucket_q]) begin
          state_next = ENGINE_FIX;
        end
      end
      ENGINE_LOAD: begin
        if (load_go) begin
          state_next = ENGINE_STEP;
        end
      end
      ENGINE_STEP: begin
        if (step_move) begin
          state_next = ENGINE_LINK;
        end else if (step_go) begin
          state_next = ENGINE_STEP;
        end
      end
      default: begin
      end
    endcase
    if (off_q) begin
      state_next = ENGINE_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ENGINE_IDLE;
      slot_rr_q      <= '0;
      walk_turn_q    <= 1'b0;
      walk_tick_q    <= '0;
      walk_loaded_q  <= 1'b0;
      cursor_valid_q <= 1'b0;
      for (int unsigned i = 0; i < LINKED_WORDS; i++) begin
        linked_q[i] <= '0;
      end
      head_valid_q   <= '0;
    end else if (off_q) begin
      state_q        <= ENGINE_IDLE;
      walk_tick_q    <= now_tick;
      walk_loaded_q  <= 1'b0;
      cursor_valid_q <= 1'b0;
      for (int unsigned i = 0; i < LINKED_WORDS; i++) begin
        linked_q[i] <= '0;
      end
      head_valid_q   <= '0;
    end else begin
      state_q <= state_next;
      if (start_link) begin
        slot_rr_q   <= slot_pick + 1'b1;
        walk_turn_q <= 1'b1;
      end else if (start_load || start_step || skip_bucket || end_bucket) begin
        walk_turn_q <= 1'b0;
      end

      // Walk position
      if (skip_bucket || end_bucket) begin
        walk_tick_q   <= walk_tick_q + 1'b1;
        walk_loaded_q <= 1'b0;
      end
      if (state_q == ENGINE_LOAD) begin
        walk_loaded_q  <= 1'b1;
        cursor_valid_q <= 1'b1;
        cursor_q       <= head_data;
      end
      if (state_q == ENGINE_STEP && !step_due && !step_move) begin
        cursor_valid_q <= next_data.valid;
        cursor_q       <= next_data.timer;
      end

      // A removal of the cursor's timer moves the cursor to the next one
      if (removing && walk_loaded_q && cursor_valid_q && cursor_q == op_timer_q) begin
        cursor_valid_q <= next_data.valid;
        cursor_q       <= next_data.timer;
      end

      // Bucket heads and linked bits
      if (removing && !prev_data.is_timer) begin
        head_valid_q[prev_data.value[BUCKET_W-1:0]] <= next_data.valid;
      end
      if (state_q == ENGINE_LINK) begin
        head_valid_q[op_bucket_q] <= 1'b1;
        linked_q[linked_word(op_timer_q)][op_timer_q[LINKED_BIT_W-1:0]] <= 1'b1;
      end
      if (state_q == ENGINE_UNLINK || (state_q == ENGINE_STEP && step_due)) begin
        linked_q[linked_word(op_timer_q)][op_timer_q[LINKED_BIT_W-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_unlink) begin
      op_timer_q <= (unlink_count_q != '0) ? unlink_head : slot_timer;
    end else if (start_link) begin
      op_timer_q  <= slot_timer;
      op_due_q    <= slot_due;
      op_bucket_q <= link_bucket;
    end else if (start_step) begin
      op_timer_q <= cursor_q;
    end else if (load_go) begin
      op_timer_q <= head_data;
    end else if (step_go) begin
      op_timer_q <= next_data.timer;
    end else if (state_q == ENGINE_STEP && step_move) begin
      op_due_q    <= due_data;
      op_bucket_q <= step_bucket;
    end
    if (state_q == ENGINE_LINK) begin
      fix_timer_q <= head_data;
    end
  end

endmodule
