// Ack-deadline wheel engine

module pl_ack_wheel_engine
  import pl_pkg::*;
#(
    parameter  int unsigned TIMER_W     = 15,
    parameter  int unsigned BUCKET_W    = 10,
    parameter  int unsigned DUE_W       = 26,
    parameter  int unsigned STATE_BANKS = 4,
    localparam int unsigned SWEEP_ROWS  = 2 ** TIMER_W / STATE_BANKS,
    localparam int unsigned SWEEP_W     = (SWEEP_ROWS > 1) ? $clog2(SWEEP_ROWS) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 off,
    input  logic                 stop,
    input  logic [    DUE_W-1:0] now_tick,
    output logic                 running,
    output logic                 sweep_hold,
    output logic                 init_done,
    input  logic                 start_valid,
    input  logic [  TIMER_W-1:0] start_timer,
    input  logic [    DUE_W-1:0] start_due,
    input  logic [SESSION_W-1:0] start_session,
    output logic                 start_issue,
    output logic                 start_busy,
    output logic [SESSION_W-1:0] start_busy_session,
    output logic                 start_take,
    input  logic                 unlink_valid,
    input  logic [  TIMER_W-1:0] unlink_timer,
    output logic                 unlink_pop,
    input  logic                 unlink_arrive,
    input  logic [  TIMER_W-1:0] unlink_arrive_timer,
    output logic [  TIMER_W-1:0] write_timer,
    input  logic                 step_suppressed,
    input  logic                 report_space,
    output logic                 report_push,
    output logic [  TIMER_W-1:0] report_timer
);

  localparam int unsigned TIMERS = 2 ** TIMER_W;
  localparam int unsigned BUCKETS = 2 ** BUCKET_W;

  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [DUE_W-1:0] due_t;
  typedef logic [BUCKET_W-1:0] bucket_t;

  // Timer state word: a linked timer is its bucket's head when its mark equals the
  // mark in its previous word
  typedef struct packed {
    logic    linked;
    logic    mark;
    due_t    due;
    bucket_t bucket;
  } state_t;

  // Next word, with the next timer's own mark
  typedef struct packed {
    logic   valid;
    logic   mark;
    timer_t timer;
  } next_t;

  // Previous word and bucket head word
  typedef struct packed {
    logic   mark;
    timer_t timer;
  } link_t;

  typedef enum logic [1:0] {
    OP_LINK   = 2'd0,
    OP_REMOVE = 2'd1,
    OP_LOAD   = 2'd2,
    OP_STEP   = 2'd3
  } op_e;

  // True when tick a is after tick b
  function automatic logic after(due_t a, due_t b);
    due_t difference;
    difference = a - b;
    return difference != '0 && !difference[DUE_W-1];
  endfunction

  // A timer due at or before the walk position goes to the bucket walked next
  function automatic bucket_t bucket_of(due_t due, due_t walk_tick, logic loaded);
    if (after(due, walk_tick)) begin
      return due[BUCKET_W-1:0];
    end else if (loaded) begin
      return walk_tick[BUCKET_W-1:0] + 1'b1;
    end
    return walk_tick[BUCKET_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Sweep of the state and previous words
  // ---------------------------------------------------------------------------

  logic               sweep_q;
  logic [SWEEP_W-1:0] sweep_row_q;
  logic               dirty_q;
  logic               init_done_q;
  logic               sweep_start;
  logic               sweep_last;
  logic               write_link;

  // Sweep after reset, and after the wheel is turned off with any timer linked since
  assign sweep_start = !sweep_q && off && dirty_q;
  assign sweep_last = sweep_row_q == SWEEP_W'(SWEEP_ROWS - 1);
  assign running = !off && !sweep_q;
  assign sweep_hold = sweep_q || (off && dirty_q);
  assign init_done = init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q     <= 1'b1;
      sweep_row_q <= '0;
      dirty_q     <= 1'b0;
      init_done_q <= 1'b0;
    end else begin
      if (sweep_start) begin
        sweep_q <= 1'b1;
      end else if (sweep_q && sweep_last) begin
        sweep_q     <= 1'b0;
        init_done_q <= 1'b1;
      end
      if (sweep_q) begin
        sweep_row_q <= sweep_row_q + 1'b1;
      end
      if (sweep_start) begin
        dirty_q <= 1'b0;
      end else if (write_link) begin
        dirty_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------

  logic    timer_read;
  logic    head_read;
  timer_t  issue_timer;
  bucket_t issue_bucket;
  state_t  state_data;
  next_t   next_data;
  link_t   prev_data;
  link_t   head_data;
  logic    state_write;
  state_t  state_write_data;
  logic    next_write;
  timer_t  next_write_addr;
  next_t   next_write_data;
  logic    prev_write;
  timer_t  prev_write_addr;
  link_t   prev_write_data;
  logic    head_write;
  bucket_t head_write_addr;
  link_t   head_write_data;
  timer_t  write_timer_q;

  pl_ack_wheel_ram #(
      .WIDTH($bits(state_t)),
      .DEPTH(TIMERS),
      .BANKS(STATE_BANKS)
  ) u_state_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_enable (timer_read),
      .read_addr   (issue_timer),
      .read_data   (state_data),
      .write_enable(state_write),
      .write_addr  (write_timer_q),
      .write_data  (state_write_data),
      .sweep       (sweep_q),
      .sweep_row   (sweep_row_q)
  );

  pl_ack_wheel_ram #(
      .WIDTH($bits(link_t)),
      .DEPTH(TIMERS),
      .BANKS(STATE_BANKS)
  ) u_prev_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_enable (timer_read),
      .read_addr   (issue_timer),
      .read_data   (prev_data),
      .write_enable(prev_write),
      .write_addr  (prev_write_addr),
      .write_data  (prev_write_data),
      .sweep       (sweep_q),
      .sweep_row   (sweep_row_q)
  );

  pl_ack_wheel_ram #(
      .WIDTH($bits(next_t)),
      .DEPTH(TIMERS)
  ) u_next_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_enable (timer_read),
      .read_addr   (issue_timer),
      .read_data   (next_data),
      .write_enable(next_write),
      .write_addr  (next_write_addr),
      .write_data  (next_write_data),
      .sweep       (1'b0),
      .sweep_row   ('0)
  );

  pl_ack_wheel_ram #(
      .WIDTH($bits(link_t)),
      .DEPTH(BUCKETS)
  ) u_head_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_enable (head_read),
      .read_addr   (issue_bucket),
      .read_data   (head_data),
      .write_enable(head_write),
      .write_addr  (head_write_addr),
      .write_data  (head_write_data),
      .sweep       (1'b0),
      .sweep_row   ('0)
  );

  // ---------------------------------------------------------------------------
  // Issue: one operation a cycle
  // ---------------------------------------------------------------------------

  // Walk position: the tick whose bucket is walked next or now, and the cursor in it
  due_t           walk_tick_q;
  logic           walk_loaded_q;
  logic           cursor_valid_q;
  timer_t         cursor_q;
  logic           walk_turn_q;
  logic [BUCKETS-1:0] head_valid_q;

  // Timer moved by the walk, waiting to be linked into its own bucket
  logic           relink_valid_q;
  timer_t         relink_timer_q;
  due_t           relink_due_q;

  // Operation in the write stage
  logic           write_valid_q;
  op_e            write_op_q;
  logic           write_start_q;
  logic [SESSION_W-1:0] write_session_q;
  bucket_t        write_bucket_q;
  due_t           write_due_q;

  logic           issue;
  op_e            issue_op;
  logic           issue_start;
  due_t           issue_due;
  logic           skip_bucket;
  logic           end_bucket;
  logic           walk_act;
  bucket_t        walk_bucket;
  logic           walk_open;
  logic           walk_busy;
  logic           walk_wants;
  logic           head_filling;

  assign walk_bucket = walk_tick_q[BUCKET_W-1:0];
  assign walk_open = !after(walk_tick_q, now_tick);

  // A bucket being linked into may not be empty, though its valid bit is set only now
  assign head_filling = write_valid_q && write_op_q == OP_LINK && write_bucket_q == walk_bucket;

  // The walk issues one load or step at a time and waits while a moved timer is relinked
  assign walk_busy = write_valid_q && (write_op_q == OP_LOAD || write_op_q == OP_STEP);
  assign walk_wants = !walk_busy && !relink_valid_q &&
      (walk_loaded_q ? (!cursor_valid_q || report_space) : walk_open);

  // Choose the operation: unlinks first, then relinks, then starts and the walk in turn
  always_comb begin
    issue = 1'b0;
    issue_op = OP_LINK;
    issue_start = 1'b0;
    issue_timer = start_timer;
    issue_due = start_due;
    issue_bucket = bucket_of(start_due, walk_tick_q, walk_loaded_q);
    skip_bucket = 1'b0;
    end_bucket = 1'b0;
    walk_act = 1'b0;
    if (running) begin
      if (unlink_valid) begin
        issue = 1'b1;
        issue_op = OP_REMOVE;
        issue_timer = unlink_timer;
      end else if (relink_valid_q) begin
        issue = 1'b1;
        issue_timer = relink_timer_q;
        issue_due = relink_due_q;
        issue_bucket = bucket_of(relink_due_q, walk_tick_q, walk_loaded_q);
      end else if (start_valid && !(walk_turn_q && walk_wants)) begin
        issue = 1'b1;
        issue_start = 1'b1;
      end else if (walk_wants) begin
        walk_act = 1'b1;
        issue_bucket = walk_bucket;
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

  assign timer_read = issue && issue_op != OP_LOAD;
  assign head_read = issue && (issue_op == OP_LINK || issue_op == OP_LOAD);
  assign unlink_pop = issue && issue_op == OP_REMOVE;
  assign start_issue = issue_start;

  // ---------------------------------------------------------------------------
  // Write stage: act on the words read at issue
  // ---------------------------------------------------------------------------

  logic    write_active;
  logic    write_linked;
  logic    write_is_head;
  logic    head_valid_link;
  logic    step_due;
  logic    step_move;
  logic    step_pass;
  logic    restart;
  logic    removing;
  logic    relink_set;
  logic    cursor_removed;

  // Turning the wheel off drops the operation in its write stage at once, so nothing is
  // written or reported in the cycle the timeout reads 0
  assign write_active = write_valid_q && running && !stop;
  assign write_timer = write_timer_q;
  assign write_linked = state_data.linked;
  assign write_is_head = prev_data.mark == state_data.mark;
  assign head_valid_link = head_valid_q[write_bucket_q];

  // Step outcome: report a due timer, move one due in another bucket, else pass it
  assign step_due = !after(state_data.due, walk_tick_q);
  assign step_move = !step_due && state_data.due[BUCKET_W-1:0] != walk_bucket;
  assign step_pass = write_active && write_op_q == OP_STEP && write_linked && !step_due &&
      !step_move;

  // A start that finds its timer linked removes it first and stays queued
  assign write_link = write_active && write_op_q == OP_LINK && !write_linked;
  assign restart = write_active && write_op_q == OP_LINK && write_start_q && write_linked;
  assign start_take = write_active && write_op_q == OP_LINK && write_start_q && !write_linked;
  assign start_busy = write_valid_q && write_op_q == OP_LINK && write_start_q;
  assign start_busy_session = write_session_q;

  // A removal of a timer unlinked since its issue does nothing
  assign removing = restart || (write_active && write_linked &&
      (write_op_q == OP_REMOVE || (write_op_q == OP_STEP && (step_due || step_move))));

  // ---------------------------------------------------------------------------
  // Bucket laps
  // ---------------------------------------------------------------------------

  logic write_load;
  logic load_pass;

  assign write_load = write_active && write_op_q == OP_LOAD;

  pl_ack_wheel_lap #(
      .BUCKET_W(BUCKET_W),
      .DUE_W   (DUE_W)
  ) u_lap (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (!running || stop),
      .read_enable    (head_read),
      .read_bucket    (issue_bucket),
      .walk_tick      (walk_tick_q),
      .walk_loaded    (walk_loaded_q),
      .link           (write_link),
      .link_bucket    (write_bucket_q),
      .link_due       (write_due_q),
      .link_head_valid(head_valid_link),
      .load           (write_load),
      .load_head_valid(head_valid_q[walk_bucket]),
      .load_pass      (load_pass),
      .step_pass      (step_pass),
      .step_due       (state_data.due),
      .end_bucket     (end_bucket)
  );

  assign report_push = write_active && write_op_q == OP_STEP && write_linked && step_due &&
      !step_suppressed;
  assign report_timer = write_timer_q;
  assign relink_set = write_active && write_op_q == OP_STEP && write_linked && step_move &&
      !step_suppressed;
  assign cursor_removed = removing && walk_loaded_q && cursor_valid_q &&
      cursor_q == write_timer_q;

  // A removal splices the neighbours, a link puts the timer at the head
  always_comb begin
    state_write = 1'b0;
    state_write_data = state_data;
    next_write = 1'b0;
    next_write_addr = write_timer_q;
    next_write_data = '{valid: head_valid_link, mark: head_data.mark, timer: head_data.timer};
    prev_write = 1'b0;
    prev_write_addr = head_data.timer;
    prev_write_data = '{mark: !head_data.mark, timer: write_timer_q};
    head_write = 1'b0;
    head_write_addr = write_bucket_q;
    head_write_data = '{mark: prev_data.mark, timer: write_timer_q};
    if (removing) begin
      state_write = 1'b1;
      state_write_data.linked = 1'b0;
      if (write_is_head) begin
        head_write = 1'b1;
        head_write_addr = state_data.bucket;
        head_write_data = '{mark: next_data.mark, timer: next_data.timer};
      end else begin
        next_write = 1'b1;
        next_write_addr = prev_data.timer;
        next_write_data = next_data;
      end
      prev_write = next_data.valid;
      prev_write_addr = next_data.timer;
      prev_write_data = '{mark: next_data.mark ^ !write_is_head, timer: prev_data.timer};
    end else if (write_link) begin
      state_write = 1'b1;
      state_write_data = '{linked: 1'b1, mark: prev_data.mark, due: write_due_q,
                           bucket: write_bucket_q};
      next_write = 1'b1;
      prev_write = head_valid_link;
      head_write = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q  <= 1'b0;
      relink_valid_q <= 1'b0;
      walk_turn_q    <= 1'b0;
      walk_tick_q    <= '0;
      walk_loaded_q  <= 1'b0;
      cursor_valid_q <= 1'b0;
      head_valid_q   <= '0;
    end else if (!running || stop) begin
      write_valid_q  <= 1'b0;
      relink_valid_q <= 1'b0;
      walk_tick_q    <= now_tick;
      walk_loaded_q  <= 1'b0;
      cursor_valid_q <= 1'b0;
      head_valid_q   <= '0;
    end else begin
      write_valid_q <= issue;
      if (issue_start) begin
        walk_turn_q <= 1'b1;
      end else if (walk_act) begin
        walk_turn_q <= 1'b0;
      end

      // Walk position
      if (skip_bucket || end_bucket || load_pass) begin
        walk_tick_q   <= walk_tick_q + 1'b1;
        walk_loaded_q <= 1'b0;
      end
      if (issue && issue_op == OP_LOAD) begin
        walk_loaded_q <= 1'b1;
      end
      if (write_load) begin
        cursor_valid_q <= head_valid_q[walk_bucket];
        cursor_q       <= head_data.timer;
      end
      if (step_pass) begin
        cursor_valid_q <= next_data.valid;
        cursor_q       <= next_data.timer;
      end

      // A removal of the cursor's timer moves the cursor to the next one
      if (cursor_removed) begin
        cursor_valid_q <= next_data.valid;
        cursor_q       <= next_data.timer;
      end

      // A moved timer waits to be linked again, unless its answer has come
      if (relink_valid_q && issue && !unlink_valid) begin
        relink_valid_q <= 1'b0;
      end
      if (unlink_arrive && relink_timer_q == unlink_arrive_timer) begin
        relink_valid_q <= 1'b0;
      end
      if (relink_set) begin
        relink_valid_q <= 1'b1;
      end

      // Bucket head valid bits
      if (removing && write_is_head) begin
        head_valid_q[state_data.bucket] <= next_data.valid;
      end
      if (write_link) begin
        head_valid_q[write_bucket_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      write_op_q      <= issue_op;
      write_start_q   <= issue_start;
      write_session_q <= start_session;
      write_timer_q   <= issue_timer;
      write_bucket_q  <= issue_bucket;
      write_due_q     <= issue_due;
    end
    if (relink_set) begin
      relink_timer_q <= write_timer_q;
      relink_due_q   <= state_data.due;
    end
  end

endmodule
