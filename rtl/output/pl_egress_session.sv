// Egress session queue

module pl_egress_session
  import pl_pkg::*;
#(
    parameter int unsigned SESSION = 0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic             [STAMP_W-1:0] kill_stamp,
    input  pl_kill_state_t                 kill_state,
    input  logic                           write_valid,
    input  logic                           write_dead,
    input  pl_egress_entry_t               write_entry,
    input  logic                           hold,
    output logic                           egress_tvalid,
    input  logic                           egress_tready,
    output logic             [ BEAT_W-1:0] egress_tdata,
    output logic                           egress_tlast,
    output logic                           rsp_valid,
    input  logic                           rsp_ready,
    output pl_rsp_req_t                    rsp,
    output logic                           unwind_valid,
    output pl_unwind_t                     unwind,
    input  logic                           unwind_ready,
    output logic                           release_credit,
    output logic                           gate_cancel_start,
    output logic                           gate_cancel_done,
    output logic                           wheel_start,
    output logic             [HANDLE_W-1:0] wheel_start_handle,
    output logic                           wheel_start_cancel
);

  localparam int unsigned DEPTH = EGRESS_FIFO_DEPTH;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned BEAT_INDEX_W = 2;
  localparam int unsigned ACK_QUEUE_DEPTH = 4;
  localparam int unsigned KILLED_QUEUE_DEPTH = 2;
  localparam logic [SESSION_W-1:0] SESSION_ID = SESSION_W'(SESSION);
  localparam logic [BEAT_INDEX_W-1:0] ORDER_LAST_BEAT = BEAT_INDEX_W'(ORDER_BEATS - 1);
  localparam logic [BEAT_INDEX_W-1:0] CANCEL_LAST_BEAT = BEAT_INDEX_W'(CANCEL_BEATS - 1);

  typedef struct packed {
    pl_msg_t             msg;
    logic [HANDLE_W-1:0] handle;
    logic                gate;
  } body_t;

  // Entry storage and per-entry state
  body_t                          body_q              [DEPTH];
  logic        [     STAMP_W-1:0] stamp_q             [DEPTH];
  logic        [       DEPTH-1:0] valid_q;
  logic        [       DEPTH-1:0] dead_q;
  logic        [       DEPTH-1:0] rsp_pending_q;
  logic        [       DEPTH-1:0] unwind_pending_q;
  logic        [     INDEX_W-1:0] write_index_q;
  logic        [     INDEX_W-1:0] read_index_q;
  logic        [BEAT_INDEX_W-1:0] beat_index_q;

  // Output beat register
  logic                           out_valid_q;
  logic        [      BEAT_W-1:0] out_data_q;
  logic                           out_last_q;

  // Combinational state
  logic        [       DEPTH-1:0] closed;
  logic        [       DEPTH-1:0] mark;
  logic        [       DEPTH-1:0] write_select;
  logic        [       DEPTH-1:0] dead_select;
  logic        [       DEPTH-1:0] pop_select;
  logic        [       DEPTH-1:0] rsp_taken_select;
  logic        [       DEPTH-1:0] unwind_taken_select;
  logic        [       DEPTH-1:0] valid_next;
  logic        [       DEPTH-1:0] dead_next;
  logic        [       DEPTH-1:0] rsp_pending_next;
  logic        [       DEPTH-1:0] unwind_pending_next;
  logic                           flags_enable;

  body_t                          head;
  logic        [     STAMP_W-1:0] head_stamp;
  logic                           head_valid;
  logic                           head_dead;
  logic                           head_closed;
  logic                           head_started;
  logic                           head_order;
  logic                           head_last_beat;
  logic                           out_free;
  logic                           ack_space;
  logic                           head_start;
  logic                           beat_load;
  logic                           pop_sent;
  logic                           pop_dead;
  logic                           pop;

  logic        [     INDEX_W-1:0] rsp_index;
  logic        [     INDEX_W-1:0] unwind_index;
  body_t                          rsp_body;
  body_t                          unwind_body;

  logic                           ack_queue_full;
  logic                           ack_queue_empty;
  logic                           ack_pop;
  pl_rsp_req_t                    ack_head;
  logic                           killed_queue_full;
  logic                           killed_queue_empty;
  logic                           killed_pop;
  pl_rsp_req_t                    killed_head;
  logic                           select_killed;
  logic                           select_killed_q;
  logic                           presented_q;
  logic                           prefer_killed_q;
  logic                           ack_push;
  logic                           killed_push;
  pl_rsp_req_t                    ack;
  pl_rsp_req_t                    killed;

  // Pick the oldest flagged entry, counting from the head
  function automatic logic [INDEX_W-1:0] oldest(logic [DEPTH-1:0] flags, logic [INDEX_W-1:0] first);
    logic [INDEX_W-1:0] pick;
    logic [INDEX_W-1:0] index;
    pick = first;
    for (int offset = DEPTH - 1; offset >= 0; offset--) begin
      index = first + INDEX_W'(offset);
      if (flags[index]) begin
        pick = index;
      end
    end
    return pick;
  endfunction

  // Check every queued entry against the kill state
  for (genvar i = 0; i < DEPTH; i++) begin : g_scope
    pl_egress_scope u_scope (
        .kill_state(kill_state),
        .mtype     (body_q[i].msg.mtype),
        .port      (body_q[i].msg.port),
        .account   (body_q[i].msg.account),
        .session   (SESSION_ID),
        .gate      (body_q[i].gate),
        .closed    (closed[i])
    );
  end

  // Read the head of the queue
  assign head = body_q[read_index_q];
  assign head_stamp = stamp_q[read_index_q];
  assign head_valid = valid_q[read_index_q];
  assign head_dead = dead_q[read_index_q];
  assign head_closed = closed[read_index_q];
  assign head_started = beat_index_q != '0;
  assign head_order = (head.msg.mtype == MSG_NEW) || (head.msg.mtype == MSG_REPLACE);
  assign head_last_beat = beat_index_q == (head_order ? ORDER_LAST_BEAT : CANCEL_LAST_BEAT);

  // Mark unstarted entries of a closed scope dead. The head cannot start in the same
  // cycle because its start also requires the scope to be open.
  always_comb begin
    mark = valid_q & ~dead_q & closed;
    if (head_started) begin
      mark[read_index_q] = 1'b0;
    end
  end

  // Start and continue messages
  assign out_free = !out_valid_q || egress_tready;
  assign ack_space = !ack_queue_full;
  assign head_start = out_free && head_valid && !head_started && !head_dead && !head_closed
      && !hold && (head.gate || ack_space);
  assign beat_load = (out_free && head_valid && head_started) || head_start;
  assign pop_sent = beat_load && head_last_beat;

  // Remove a dead head once its response and unwind have been taken
  assign pop_dead = head_valid && head_dead && !rsp_pending_q[read_index_q]
      && !unwind_pending_q[read_index_q];
  assign pop = pop_sent || pop_dead;

  // Report dead entries oldest first
  assign rsp_index = oldest(rsp_pending_q, read_index_q);
  assign unwind_index = oldest(unwind_pending_q, read_index_q);
  assign rsp_body = body_q[rsp_index];
  assign unwind_body = body_q[unwind_index];

  // Queue acks and KILLED rejects apart, so that the late start decision only
  // enables the ack write and never steers write data.
  assign ack_push = head_start && !head.gate;
  assign killed_push = (|rsp_pending_q) && !killed_queue_full;

  always_comb begin
    ack.port = head.msg.port;
    ack.rsp.kind = RSP_ACK;
    ack.rsp.mtype = head.msg.mtype;
    ack.rsp.reason = RSN_NONE;
    ack.rsp.seq = head.msg.seq;
    ack.rsp.stamp = head_stamp;
    ack.rsp.token = head.msg.token;
  end

  always_comb begin
    killed.port = rsp_body.msg.port;
    killed.rsp.kind = RSP_REJECT;
    killed.rsp.mtype = rsp_body.msg.mtype;
    killed.rsp.reason = RSN_KILLED;
    killed.rsp.seq = rsp_body.msg.seq;
    killed.rsp.stamp = stamp_q[rsp_index];
    killed.rsp.token = (rsp_body.msg.mtype == MSG_NEW) ? '0 : rsp_body.msg.token;
  end

  pl_fifo #(
      .WIDTH($bits(pl_rsp_req_t)),
      .DEPTH(ACK_QUEUE_DEPTH)
  ) u_ack_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ack_push),
      .push_data(ack),
      .pop      (ack_pop),
      .pop_data (ack_head),
      .empty    (ack_queue_empty),
      .full     (ack_queue_full),
      .count    ()
  );

  pl_fifo #(
      .WIDTH($bits(pl_rsp_req_t)),
      .DEPTH(KILLED_QUEUE_DEPTH)
  ) u_killed_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (killed_push),
      .push_data(killed),
      .pop      (killed_pop),
      .pop_data (killed_head),
      .empty    (killed_queue_empty),
      .full     (killed_queue_full),
      .count    ()
  );

  // Alternate between the queues, and keep a presented response until it is taken
  assign rsp_valid = !ack_queue_empty || !killed_queue_empty;
  assign select_killed = presented_q ? select_killed_q
      : !killed_queue_empty && (ack_queue_empty || prefer_killed_q);
  assign rsp = select_killed ? killed_head : ack_head;
  assign ack_pop = rsp_valid && rsp_ready && !select_killed;
  assign killed_pop = rsp_valid && rsp_ready && select_killed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presented_q <= 1'b0;
      select_killed_q <= 1'b0;
      prefer_killed_q <= 1'b0;
    end else begin
      presented_q <= rsp_valid && !rsp_ready;
      select_killed_q <= select_killed;
      if (rsp_valid && rsp_ready) begin
        prefer_killed_q <= !select_killed;
      end
    end
  end

  // Offer the unwind of the oldest dead entry
  assign unwind_valid = |unwind_pending_q;
  assign unwind.mtype = unwind_body.msg.mtype;
  assign unwind.handle = unwind_body.handle;
  assign unwind.port = unwind_body.msg.port;
  assign unwind.session = SESSION_ID;
  assign unwind.account = unwind_body.msg.account;
  assign unwind.symbol = unwind_body.msg.symbol;

  // Update the per-entry flags
  always_comb begin
    write_select = '0;
    dead_select = '0;
    pop_select = '0;
    rsp_taken_select = '0;
    unwind_taken_select = '0;
    write_select[write_index_q] = write_valid;
    dead_select[write_index_q] = write_valid && write_dead;
    pop_select[read_index_q] = pop;
    rsp_taken_select[rsp_index] = killed_push;
    unwind_taken_select[unwind_index] = unwind_valid && unwind_ready;
  end

  assign valid_next = (valid_q | write_select) & ~pop_select;
  assign dead_next = (dead_q | mark | dead_select) & ~pop_select;
  assign rsp_pending_next = (rsp_pending_q | mark | dead_select) & ~rsp_taken_select;
  assign unwind_pending_next = (unwind_pending_q | mark | dead_select) & ~unwind_taken_select;
  assign flags_enable = write_valid || pop || (|mark) || killed_push || unwind_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      dead_q <= '0;
      rsp_pending_q <= '0;
      unwind_pending_q <= '0;
    end else if (flags_enable) begin
      valid_q <= valid_next;
      dead_q <= dead_next;
      rsp_pending_q <= rsp_pending_next;
      unwind_pending_q <= unwind_pending_next;
    end
  end

  // Store entry data, without reset
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (write_select[i]) begin
        body_q[i].msg <= write_entry.msg;
        body_q[i].handle <= write_entry.handle;
        body_q[i].gate <= write_entry.gate;
      end
    end

    // Stamp a dead entry with the cycle it is written or marked dead
    always_ff @(posedge clk) begin
      if (dead_select[i]) begin
        stamp_q[i] <= kill_stamp;
      end else if (write_select[i]) begin
        stamp_q[i] <= write_entry.stamp;
      end else if (mark[i]) begin
        stamp_q[i] <= kill_stamp;
      end
    end
  end

  // Advance the queue pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
    end else if (write_valid) begin
      write_index_q <= write_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q <= '0;
    end else if (pop) begin
      read_index_q <= read_index_q + 1'b1;
    end
  end

  // Count beats within the head message
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (beat_load) begin
      beat_index_q <= head_last_beat ? '0 : beat_index_q + 1'b1;
    end
  end

  // Register the output beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= beat_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_last_q <= 1'b0;
    end else if (beat_load) begin
      out_last_q <= head_last_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      out_data_q <= pl_msg_beat(head.msg, beat_index_q);
    end
  end

  assign egress_tvalid = out_valid_q;
  assign egress_tdata = out_data_q;
  assign egress_tlast = out_last_q;

  assign release_credit = pop;
  assign gate_cancel_start = head_start && head.gate;
  assign gate_cancel_done = pop_sent && head.gate;

  // Report each start to the timer wheel in the cycle its first beat is presented
  logic                wheel_start_q;
  logic [HANDLE_W-1:0] wheel_start_handle_q;
  logic                wheel_start_cancel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wheel_start_q <= 1'b0;
    end else begin
      wheel_start_q <= head_start && head.msg.mtype != MSG_HEARTBEAT;
    end
  end

  always_ff @(posedge clk) begin
    if (head_start) begin
      wheel_start_handle_q <= head.handle;
      wheel_start_cancel_q <= head.msg.mtype == MSG_CANCEL || head.msg.mtype == MSG_GATE_CANCEL;
    end
  end

  assign wheel_start = wheel_start_q;
  assign wheel_start_handle = wheel_start_handle_q;
  assign wheel_start_cancel = wheel_start_cancel_q;

endmodule
