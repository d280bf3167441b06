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

  // The walk reports a timer 3 cycles after its bucket's tick begins at the earliest,
  // so due ticks are rounded up from 3 cycles before the due cycle
  localparam int unsigned WALK_LATENCY = 3;

  // A timer is {cancel, handle}. Due times are kept in ticks of 2^TICK_W cycles, with
  // two bits above the longest timeout so that a modular compare is exact.
  localparam int unsigned TIMER_W = HANDLE_ADDR_W + 1;
  localparam int unsigned TIMERS = 2 ** TIMER_W;
  localparam int unsigned BUCKETS = 2 ** BUCKET_W;
  localparam int unsigned DUE_W = TIMEOUT_W - TICK_W + 2;
  localparam int unsigned NOW_W = DUE_W + TICK_W;
  localparam int unsigned START_DEPTH = 8;
  localparam int unsigned START_PTR_W = $clog2(START_DEPTH);
  localparam int unsigned START_COUNT_W = $clog2(START_DEPTH + 1);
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

  // Due tick and the bucket the timer is linked into
  typedef struct packed {
    due_t    due;
    bucket_t bucket;
  } place_t;

  typedef enum logic [1:0] {
    OP_LINK   = 2'd0,
    OP_REMOVE = 2'd1,
    OP_LOAD   = 2'd2,
    OP_STEP   = 2'd3
  } op_e;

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
  // Start queues, one per session
  // ---------------------------------------------------------------------------

  timer_t                    unlink_in;
  logic                      unlink_push;
  logic   [       NOW_W-1:0] due_cycle_round;
  due_t                      start_due;
  logic   [NUM_SESSIONS-1:0] start_capture;
  logic   [NUM_SESSIONS-1:0] start_pop;
  logic   [NUM_SESSIONS-1:0] start_ready;
  logic   [NUM_SESSIONS-1:0] start_full;
  timer_t [NUM_SESSIONS-1:0] start_head_timer;
  due_t   [NUM_SESSIONS-1:0] start_head_due;
  logic   [   SESSION_W-1:0] start_rr_q;
  logic   [   SESSION_W-1:0] start_pick;
  logic                      start_any;

  assign unlink_in = timer_of(lane_wheel_unlink_handle, lane_wheel_unlink_cancel);
  assign unlink_push = lane_wheel_unlink_valid && !off_q;

  // Round the due cycle up to a whole tick, so no report can be made before it
  assign due_cycle_round = now_q + NOW_W'(cfg_ack_timeout) + TICK_ROUND;
  assign start_due = due_cycle_round[NOW_W-1:TICK_W];

  assign start_capture = timeout_on ? egr_wheel_start_valid : '0;

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_start
    timer_t                     timer_q [START_DEPTH];
    due_t                       due_q   [START_DEPTH];
    logic   [  START_DEPTH-1:0] live_q;
    logic   [  START_PTR_W-1:0] read_q;
    logic   [  START_PTR_W-1:0] write_q;
    logic   [START_COUNT_W-1:0] count_q;
    logic                       pop;

    assign start_head_timer[s] = timer_q[read_q];
    assign start_head_due[s] = due_q[read_q];
    assign start_ready[s] = count_q != '0 && live_q[read_q];
    assign start_full[s] = count_q == START_COUNT_W'(START_DEPTH);

    // Drop a withdrawn start without offering it
    assign pop = count_q != '0 && (!live_q[read_q] || start_pop[s]);

    // Hold the session's next start while its queue is full
    assign wheel_egr_hold[s] = start_full[s] ||
        (count_q == START_COUNT_W'(START_DEPTH - 1) && start_capture[s]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q  <= '0;
        write_q <= '0;
        count_q <= '0;
        live_q  <= '0;
      end else if (off_q) begin
        read_q  <= '0;
        write_q <= '0;
        count_q <= '0;
        live_q  <= '0;
      end else begin
        // An unlink withdraws a start still waiting in the queue
        for (int unsigned i = 0; i < START_DEPTH; i++) begin
          if (unlink_push && timer_q[i] == unlink_in) begin
            live_q[i] <= 1'b0;
          end
        end
        if (start_capture[s]) begin
          live_q[write_q] <= 1'b1;
          write_q <= write_q + 1'b1;
        end
        if (pop) begin
          read_q <= read_q + 1'b1;
        end
        if (start_capture[s] != pop) begin
          count_q <= start_capture[s] ? count_q + 1'b1 : count_q - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (start_capture[s]) begin
        timer_q[write_q] <= timer_of(egr_wheel_start_handle[s], egr_wheel_start_cancel[s]);
        due_q[write_q]   <= start_due;
      end
    end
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

  // ---------------------------------------------------------------------------
  // Unlink queue from the lane
  // ---------------------------------------------------------------------------

  logic                        unlink_pop;
  timer_t [UNLINK_DEPTH-1:0]   unlink_timer_q;
  logic   [UNLINK_COUNT_W-1:0] unlink_count_q;
  timer_t                      unlink_head;

  assign unlink_head = unlink_timer_q[0];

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
  // Link RAMs, bucket heads, linked and head bits
  // ---------------------------------------------------------------------------

  logic    next_read;
  logic    head_read;
  timer_t  read_timer;
  bucket_t read_bucket;
  next_t   next_ram_data;
  timer_t  prev_ram_data;
  place_t  place_ram_data;
  timer_t  head_ram_data;
  next_t   next_data;
  timer_t  prev_data;
  place_t  place_data;
  timer_t  head_data;
  logic    next_write;
  timer_t  next_write_addr;
  next_t   next_write_data;
  logic    prev_write;
  timer_t  prev_write_addr;
  timer_t  prev_write_data;
  logic    place_write;
  timer_t  place_write_addr;
  place_t  place_write_data;
  logic    head_write;
  bucket_t head_write_addr;
  timer_t  head_write_data;

  // Linked, head and head valid bits are flops, so reset clears them and no RAM word
  // is ever used for a timer that is not linked
  logic [2**LINKED_BIT_W-1:0] linked_q    [LINKED_WORDS];
  logic [2**LINKED_BIT_W-1:0] is_head_q   [LINKED_WORDS];
  logic [       BUCKETS-1:0] head_valid_q;

  function automatic logic [TIMER_W-LINKED_BIT_W-1:0] linked_word(timer_t timer);
    return timer[TIMER_W-1:LINKED_BIT_W];
  endfunction

  function automatic logic [LINKED_BIT_W-1:0] linked_bit(timer_t timer);
    return timer[LINKED_BIT_W-1:0];
  endfunction

  pl_ram_1r1w #(
      .WIDTH($bits(next_t)),
      .DEPTH(TIMERS)
  ) u_next_ram (
      .clk         (clk),
      .read_enable (next_read),
      .read_addr   (read_timer),
      .read_data   (next_ram_data),
      .write_enable(next_write),
      .write_addr  (next_write_addr),
      .write_data  (next_write_data)
  );

  pl_ram_1r1w #(
      .WIDTH(TIMER_W),
      .DEPTH(TIMERS)
  ) u_prev_ram (
      .clk         (clk),
      .read_enable (next_read),
      .read_addr   (read_timer),
      .read_data   (prev_ram_data),
      .write_enable(prev_write),
      .write_addr  (prev_write_addr),
      .write_data  (prev_write_data)
  );

  pl_ram_1r1w #(
      .WIDTH($bits(place_t)),
      .DEPTH(TIMERS)
  ) u_place_ram (
      .clk         (clk),
      .read_enable (next_read),
      .read_addr   (read_timer),
      .read_data   (place_ram_data),
      .write_enable(place_write),
      .write_addr  (place_write_addr),
      .write_data  (place_write_data)
  );

  pl_ram_1r1w #(
      .WIDTH(TIMER_W),
      .DEPTH(BUCKETS)
  ) u_head_ram (
      .clk         (clk),
      .read_enable (head_read),
      .read_addr   (read_bucket),
      .read_data   (head_ram_data),
      .write_enable(head_write),
      .write_addr  (head_write_addr),
      .write_data  (head_write_data)
  );

  // A read of a word written in the same cycle gets the old data from the RAM, so the
  // written value is kept for one cycle and used in its place
  logic   next_forward_q;
  logic   prev_forward_q;
  logic   place_forward_q;
  logic   head_forward_q;
  next_t  next_forward_data_q;
  timer_t prev_forward_data_q;
  place_t place_forward_data_q;
  timer_t head_forward_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_forward_q  <= 1'b0;
      prev_forward_q  <= 1'b0;
      place_forward_q <= 1'b0;
      head_forward_q  <= 1'b0;
    end else begin
      next_forward_q  <= next_read && next_write && next_write_addr == read_timer;
      prev_forward_q  <= next_read && prev_write && prev_write_addr == read_timer;
      place_forward_q <= next_read && place_write && place_write_addr == read_timer;
      head_forward_q  <= head_read && head_write && head_write_addr == read_bucket;
    end
  end

  always_ff @(posedge clk) begin
    if (next_write) begin
      next_forward_data_q <= next_write_data;
    end
    if (prev_write) begin
      prev_forward_data_q <= prev_write_data;
    end
    if (place_write) begin
      place_forward_data_q <= place_write_data;
    end
    if (head_write) begin
      head_forward_data_q <= head_write_data;
    end
  end

  assign next_data  = next_forward_q ? next_forward_data_q : next_ram_data;
  assign prev_data  = prev_forward_q ? prev_forward_data_q : prev_ram_data;
  assign place_data = place_forward_q ? place_forward_data_q : place_ram_data;
  assign head_data  = head_forward_q ? head_forward_data_q : head_ram_data;

  // ---------------------------------------------------------------------------
  // Engine: issue one operation a cycle, read in the issue cycle, write in the next
  // ---------------------------------------------------------------------------

  // Walk position: the tick whose bucket is walked next or now, and the cursor in it
  due_t    walk_tick_q;
  logic    walk_loaded_q;
  logic    cursor_valid_q;
  timer_t  cursor_q;
  logic    walk_turn_q;
  bucket_t walk_bucket;
  logic    walk_open;

  // Timer moved by the walk, waiting to be linked into its own bucket
  logic    relink_valid_q;
  timer_t  relink_timer_q;
  due_t    relink_due_q;

  // Operation in the write stage
  logic    write_valid_q;
  op_e     write_op_q;
  timer_t  write_timer_q;
  bucket_t write_bucket_q;
  due_t    write_due_q;

  // Issue decisions of this cycle
  logic    issue;
  op_e     issue_op;
  timer_t  issue_timer;
  bucket_t issue_bucket;
  due_t    issue_due;
  logic    skip_unlink;
  logic    skip_bucket;
  logic    end_bucket;
  logic    walk_act;
  logic    start_act;
  logic    walk_busy;
  logic    walk_wants;
  logic    start_wants;
  timer_t  start_timer;
  due_t    start_timer_due;
  logic    start_timer_linked;
  logic    start_timer_writing;
  logic    unlink_head_live;
  logic    head_filling;
  bucket_t link_bucket;

  assign walk_bucket = walk_tick_q[BUCKET_W-1:0];
  assign walk_open = !after(walk_tick_q, now_tick);
  assign start_timer = start_head_timer[start_pick];
  assign start_timer_due = start_head_due[start_pick];

  // A timer due at or before the walk position goes to the bucket walked next
  function automatic bucket_t bucket_of(due_t due, due_t walk_tick, logic loaded);
    if (after(due, walk_tick)) begin
      return due[BUCKET_W-1:0];
    end else if (loaded) begin
      return walk_tick[BUCKET_W-1:0] + 1'b1;
    end
    return walk_tick[BUCKET_W-1:0];
  endfunction

  assign start_timer_linked = linked_q[linked_word(start_timer)][linked_bit(start_timer)];
  assign start_timer_writing = write_valid_q && write_timer_q == start_timer;

  // An unlink of a timer whose link is being written goes ahead, the link lands first
  assign unlink_head_live = linked_q[linked_word(unlink_head)][linked_bit(unlink_head)] ||
      (write_valid_q && write_op_q == OP_LINK && write_timer_q == unlink_head);

  // A bucket being linked into is not empty, though its valid bit is set only now
  assign head_filling = write_valid_q && write_op_q == OP_LINK && write_bucket_q == walk_bucket;

  // The walk issues one load or step at a time and waits while a moved timer is relinked
  assign walk_busy = write_valid_q && (write_op_q == OP_LOAD || write_op_q == OP_STEP);
  assign walk_wants = !walk_busy && !relink_valid_q &&
      (walk_loaded_q ? (!cursor_valid_q || report_space) : walk_open);
  assign start_wants = start_any && !start_timer_writing;

  // Choose the operation: unlinks first, then relinks, then starts and the walk in turn
  always_comb begin
    issue = 1'b0;
    issue_op = OP_LINK;
    issue_timer = start_timer;
    issue_due = start_timer_due;
    issue_bucket = walk_bucket;
    skip_unlink = 1'b0;
    skip_bucket = 1'b0;
    end_bucket = 1'b0;
    walk_act = 1'b0;
    start_act = 1'b0;
    start_pop = '0;
    link_bucket = bucket_of(start_timer_due, walk_tick_q, walk_loaded_q);
    if (!off_q) begin
      if (unlink_count_q != '0) begin
        issue = unlink_head_live;
        issue_op = OP_REMOVE;
        issue_timer = unlink_head;
        skip_unlink = !unlink_head_live;
      end else if (relink_valid_q) begin
        issue = 1'b1;
        issue_op = OP_LINK;
        issue_timer = relink_timer_q;
        issue_due = relink_due_q;
        link_bucket = bucket_of(relink_due_q, walk_tick_q, walk_loaded_q);
        issue_bucket = link_bucket;
      end else if (start_wants && !(walk_turn_q && walk_wants)) begin
        // A start of a timer still linked restarts it, so unlink it first
        start_act = 1'b1;
        issue = 1'b1;
        issue_op = start_timer_linked ? OP_REMOVE : OP_LINK;
        issue_bucket = link_bucket;
        start_pop[start_pick] = !start_timer_linked;
      end else if (walk_wants) begin
        walk_act = 1'b1;
        if (!walk_loaded_q) begin
          issue = head_valid_q[walk_bucket] || head_filling;
          issue_op = OP_LOAD;
          skip_bucket = !issue;
        end else if (cursor_valid_q) begin
          issue = 1'b1;
          issue_op = OP_STEP;
          issue_timer = cursor_q;
        end else begin
          end_bucket = 1'b1;
        end
      end
    end
  end

  assign unlink_pop = (issue && issue_op == OP_REMOVE && unlink_count_q != '0) || skip_unlink;

  // RAM reads of the issued operation
  assign next_read = issue && (issue_op == OP_REMOVE || issue_op == OP_STEP);
  assign head_read = issue && (issue_op == OP_LINK || issue_op == OP_LOAD);
  assign read_timer = issue_timer;
  assign read_bucket = issue_bucket;

  // Write stage: a removal splices the neighbours, a link puts the timer at the head
  logic   write_linked;
  logic   write_is_head;
  logic   write_link;
  logic   removing;
  logic   step_due;
  logic   step_move;
  logic   step_pass;
  logic   step_suppressed;
  logic   head_valid_link;

  assign write_linked = linked_q[linked_word(write_timer_q)][linked_bit(write_timer_q)];
  assign write_is_head = is_head_q[linked_word(write_timer_q)][linked_bit(write_timer_q)];
  assign write_link = write_valid_q && write_op_q == OP_LINK;
  assign head_valid_link = head_valid_q[write_bucket_q];

  // Step outcome: report a due timer, move one due in another bucket, else pass it
  assign step_due = !after(place_data.due, walk_tick_q);
  assign step_move = !step_due && place_data.due[BUCKET_W-1:0] != walk_bucket;
  assign step_pass = write_valid_q && write_op_q == OP_STEP && write_linked && !step_due &&
      !step_move;
  assign step_suppressed = unlink_pending(
      write_timer_q, unlink_timer_q, unlink_count_q, unlink_push, unlink_in
  );

  // A removal of a timer unlinked since its issue does nothing
  assign removing = write_valid_q && write_linked &&
      (write_op_q == OP_REMOVE || (write_op_q == OP_STEP && (step_due || step_move)));

  assign report_push = write_valid_q && write_op_q == OP_STEP && write_linked && step_due &&
      !step_suppressed;
  assign report_push_timer = write_timer_q;

  always_comb begin
    next_write = 1'b0;
    next_write_addr = write_timer_q;
    next_write_data = '{valid: head_valid_link, timer: head_data};
    prev_write = 1'b0;
    prev_write_addr = head_data;
    prev_write_data = write_timer_q;
    place_write = 1'b0;
    place_write_addr = write_timer_q;
    place_write_data = '{due: write_due_q, bucket: write_bucket_q};
    head_write = 1'b0;
    head_write_addr = write_bucket_q;
    head_write_data = write_timer_q;
    if (removing) begin
      if (write_is_head) begin
        head_write = 1'b1;
        head_write_addr = place_data.bucket;
        head_write_data = next_data.timer;
      end else begin
        next_write = 1'b1;
        next_write_addr = prev_data;
        next_write_data = next_data;
      end
      prev_write = next_data.valid && !write_is_head;
      prev_write_addr = next_data.timer;
      prev_write_data = prev_data;
    end else if (write_link) begin
      next_write = 1'b1;
      prev_write = head_valid_link;
      place_write = 1'b1;
      head_write = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q  <= 1'b0;
      relink_valid_q <= 1'b0;
      start_rr_q     <= '0;
      walk_turn_q    <= 1'b0;
      walk_tick_q    <= '0;
      walk_loaded_q  <= 1'b0;
      cursor_valid_q <= 1'b0;
      for (int unsigned i = 0; i < LINKED_WORDS; i++) begin
        linked_q[i] <= '0;
      end
      head_valid_q   <= '0;
    end else if (off_q) begin
      write_valid_q  <= 1'b0;
      relink_valid_q <= 1'b0;
      walk_tick_q    <= now_tick;
      walk_loaded_q  <= 1'b0;
      cursor_valid_q <= 1'b0;
      for (int unsigned i = 0; i < LINKED_WORDS; i++) begin
        linked_q[i] <= '0;
      end
      head_valid_q   <= '0;
    end else begin
      write_valid_q <= issue;
      if (start_act) begin
        start_rr_q  <= start_pick + 1'b1;
        walk_turn_q <= 1'b1;
      end else if (walk_act) begin
        walk_turn_q <= 1'b0;
      end

      // Walk position
      if (skip_bucket || end_bucket) begin
        walk_tick_q   <= walk_tick_q + 1'b1;
        walk_loaded_q <= 1'b0;
      end
      if (issue && issue_op == OP_LOAD) begin
        walk_loaded_q <= 1'b1;
      end
      if (write_valid_q && write_op_q == OP_LOAD) begin
        cursor_valid_q <= head_valid_q[walk_bucket];
        cursor_q       <= head_data;
      end
      if (step_pass) begin
        cursor_valid_q <= next_data.valid;
        cursor_q       <= next_data.timer;
      end

      // A removal of the cursor's timer moves the cursor to the next one
      if (removing && walk_loaded_q && cursor_valid_q && cursor_q == write_timer_q) begin
        cursor_valid_q <= next_data.valid;
        cursor_q       <= next_data.timer;
      end

      // A moved timer waits to be linked again, unless its answer has come
      if (relink_valid_q && issue && issue_op == OP_LINK && unlink_count_q == '0) begin
        relink_valid_q <= 1'b0;
      end
      if (unlink_push && relink_timer_q == unlink_in) begin
        relink_valid_q <= 1'b0;
      end
      if (removing && write_op_q == OP_STEP && step_move && !step_suppressed) begin
        relink_valid_q <= 1'b1;
      end

      // Bucket heads, linked and head bits
      if (removing) begin
        linked_q[linked_word(write_timer_q)][linked_bit(write_timer_q)] <= 1'b0;
        if (write_is_head) begin
          head_valid_q[place_data.bucket] <= next_data.valid;
        end
      end
      if (write_link) begin
        head_valid_q[write_bucket_q] <= 1'b1;
        linked_q[linked_word(write_timer_q)][linked_bit(write_timer_q)] <= 1'b1;
      end
    end
  end

  // Head bits are reset flops like the linked bits, and each is written when its timer
  // is linked or becomes the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < LINKED_WORDS; i++) begin
        is_head_q[i] <= '0;
      end
    end else begin
      if (removing && write_is_head && next_data.valid) begin
        is_head_q[linked_word(next_data.timer)][linked_bit(next_data.timer)] <= 1'b1;
      end
      if (write_link) begin
        is_head_q[linked_word(write_timer_q)][linked_bit(write_timer_q)] <= 1'b1;
        if (head_valid_link) begin
          is_head_q[linked_word(head_data)][linked_bit(head_data)] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      write_op_q     <= issue_op;
      write_timer_q  <= issue_timer;
      write_bucket_q <= issue_bucket;
      write_due_q    <= issue_due;
    end
    if (removing && write_op_q == OP_STEP && step_move) begin
      relink_timer_q <= write_timer_q;
      relink_due_q   <= place_data.due;
    end
  end

endmodule
