// Ack-deadline wheel checker

module pl_ack_wheel_checker
  import pl_pkg::*;
#(
    parameter int unsigned HANDLE_ADDR_W = 14,
    parameter int unsigned BUCKET_W = 10,
    parameter int unsigned DUE_W = 26,
    parameter int unsigned UNLINK_DEPTH = 4,
    parameter int unsigned UNLINK_COUNT_W = 3
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  off_q,
    input logic [   TIMEOUT_W-1:0]               cfg_ack_timeout,
    input logic [NUM_SESSIONS-1:0]               start_capture,
    input logic [NUM_SESSIONS-1:0]               start_full,
    input logic [NUM_SESSIONS-1:0][HANDLE_W-1:0] egr_wheel_start_handle,
    input logic [NUM_SESSIONS-1:0]               egr_wheel_start_cancel,
    input logic                                  unlink_push,
    input logic                                  unlink_pop,
    input logic [ HANDLE_ADDR_W:0]               unlink_in,
    input logic [UNLINK_COUNT_W-1:0]             unlink_count_q,
    input logic                                  skip_bucket,
    input logic                                  write_valid_q,
    input logic [               1:0]             write_op_q,
    input logic [ HANDLE_ADDR_W:0]               write_timer_q,
    input logic [      BUCKET_W-1:0]             write_bucket_q,
    input logic                                  write_linked,
    input logic                                  write_is_head,
    input logic                                  removing,
    input logic [ HANDLE_ADDR_W:0]               prev_data,
    input logic [ HANDLE_ADDR_W+1:0]             next_data,
    input logic [DUE_W+BUCKET_W-1:0]             place_data,
    input logic [ HANDLE_ADDR_W:0]               head_data,
    input logic                                  head_valid_link,
    input logic                                  head_valid_walk,
    input logic [      BUCKET_W-1:0]             walk_bucket,
    input logic                                  step_due,
    input logic                                  step_move,
    input logic                                  report_push,
    input logic                                  wheel_lane_report_valid,
    input logic [      HANDLE_W-1:0]             wheel_lane_report_handle,
    input logic                                  wheel_lane_report_cancel,
    input logic                                  lane_wheel_report_take
);

  localparam int unsigned TIMER_W = HANDLE_ADDR_W + 1;
  localparam int unsigned TIMERS = 2 ** TIMER_W;
  localparam int unsigned BUCKETS = 2 ** BUCKET_W;
  localparam logic [1:0] OP_LINK = 2'd0;
  localparam logic [1:0] OP_LOAD = 2'd2;
  localparam logic [1:0] OP_STEP = 2'd3;

  typedef logic [TIMER_W-1:0] timer_t;

  // Shadow of the lists: which timers are linked and in which bucket, each bucket's
  // head, the exact due cycle of each start, and whether its answer has arrived
  logic                shadow_linked    [TIMERS];
  logic [BUCKET_W-1:0] shadow_bucket    [TIMERS];
  logic [        63:0] shadow_due       [TIMERS];
  logic                shadow_live      [TIMERS];
  logic                shadow_head_valid[BUCKETS];
  timer_t              shadow_head      [BUCKETS];
  logic [        63:0] cycle_q;

  timer_t              prev_timer;
  timer_t              next_timer;
  logic                next_valid;
  logic [BUCKET_W-1:0] place_bucket;
  timer_t              report_timer;
  logic                write_link;
  logic                write_load;
  logic                write_step;

  assign prev_timer = prev_data;
  assign next_valid = next_data[TIMER_W];
  assign next_timer = next_data[TIMER_W-1:0];
  assign place_bucket = place_data[BUCKET_W-1:0];
  assign report_timer = {wheel_lane_report_cancel, wheel_lane_report_handle[HANDLE_ADDR_W-1:0]};
  assign write_link = write_valid_q && write_op_q == OP_LINK;
  assign write_load = write_valid_q && write_op_q == OP_LOAD;
  assign write_step = write_valid_q && write_op_q == OP_STEP;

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
      cycle_q <= cycle_q + 1'b1;
      for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
        if (start_capture[s]) begin
          timer_t timer;
          timer = {egr_wheel_start_cancel[s], egr_wheel_start_handle[s][HANDLE_ADDR_W-1:0]};
          shadow_due[timer]  <= cycle_q + 64'(cfg_ack_timeout);
          shadow_live[timer] <= 1'b1;
        end
      end
      if (unlink_push) begin
        shadow_live[unlink_in] <= 1'b0;
      end
      if (off_q) begin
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
            shadow_head_valid[shadow_bucket[write_timer_q]] <= next_valid;
            shadow_head[shadow_bucket[write_timer_q]]       <= next_timer;
          end
        end
        if (write_link) begin
          shadow_linked[write_timer_q]      <= 1'b1;
          shadow_bucket[write_timer_q]      <= write_bucket_q;
          shadow_head_valid[write_bucket_q] <= 1'b1;
          shadow_head[write_bucket_q]       <= write_timer_q;
        end
      end
    end
  end

  // A timer is linked into one bucket at a time
  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      write_link |-> !shadow_linked[write_timer_q])
  else $error("pl_ack_wheel_checker: timer linked while already in a bucket");

  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      write_link && head_valid_link |->
      shadow_linked[head_data] && shadow_bucket[head_data] == write_bucket_q)
  else $error("pl_ack_wheel_checker: bucket head is not a timer of that bucket");

  // A link sees the head left by the operation just before it
  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      write_link |-> head_valid_link == shadow_head_valid[write_bucket_q] &&
      (!head_valid_link || head_data == shadow_head[write_bucket_q]))
  else $error("pl_ack_wheel_checker: link read a stale bucket head");

  // A removal finds the timer and its neighbours linked in one bucket
  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      removing |-> shadow_linked[write_timer_q])
  else $error("pl_ack_wheel_checker: removal of a timer that is not linked");

  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      write_valid_q && !write_link && !write_load |-> write_linked == shadow_linked[write_timer_q])
  else $error("pl_ack_wheel_checker: linked bit disagrees with the lists");

  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      removing |-> write_is_head == (shadow_head_valid[shadow_bucket[write_timer_q]] &&
      shadow_head[shadow_bucket[write_timer_q]] == write_timer_q))
  else $error("pl_ack_wheel_checker: head bit disagrees with the bucket head");

  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      removing |-> shadow_bucket[write_timer_q] == place_bucket)
  else $error("pl_ack_wheel_checker: timer points at another bucket");

  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      removing && !write_is_head |->
      shadow_linked[prev_timer] && shadow_bucket[prev_timer] == shadow_bucket[write_timer_q])
  else $error("pl_ack_wheel_checker: previous link leaves the bucket");

  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      removing && next_valid |->
      shadow_linked[next_timer] && shadow_bucket[next_timer] == shadow_bucket[write_timer_q])
  else $error("pl_ack_wheel_checker: next link leaves the bucket");

  // The walk visits only timers of the bucket it walks
  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      write_step && write_linked |-> shadow_bucket[write_timer_q] == walk_bucket)
  else $error("pl_ack_wheel_checker: walk visited a timer outside its bucket");

  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      write_load |-> head_valid_walk == shadow_head_valid[walk_bucket] &&
      (!head_valid_walk || head_data == shadow_head[walk_bucket]))
  else $error("pl_ack_wheel_checker: walk loaded a head outside its bucket");

  // The walk skips only an empty bucket
  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      skip_bucket |-> !shadow_head_valid[walk_bucket])
  else $error("pl_ack_wheel_checker: walk skipped a bucket holding timers");

  // Never reported before the due cycle
  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      report_push |-> step_due && cycle_q >= shadow_due[write_timer_q])
  else
    $error(
        "pl_ack_wheel_checker: timer %0d reported in cycle %0d before its due cycle %0d",
        write_timer_q,
        cycle_q,
        shadow_due[write_timer_q]
    );

  // A timer whose answer has arrived is never reported to the lane
  assert property (@(posedge clk) disable iff (!rst_n)
      wheel_lane_report_valid && lane_wheel_report_take |-> shadow_live[report_timer])
  else $error("pl_ack_wheel_checker: report of a timer already answered");

  // A timer whose answer has arrived is never linked again
  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      write_link |-> shadow_live[write_timer_q])
  else $error("pl_ack_wheel_checker: link of a timer already answered");

  // A move goes to another bucket
  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      write_step && step_move |-> !step_due)
  else $error("pl_ack_wheel_checker: due timer moved");

  // Unlinks and starts never overflow their queues
  assert property (@(posedge clk) disable iff (!rst_n)
      unlink_push |-> 32'(unlink_count_q) < UNLINK_DEPTH || unlink_pop)
  else $error("pl_ack_wheel_checker: unlink queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      (start_capture & start_full) == '0)
  else $error("pl_ack_wheel_checker: start queue overflow");

endmodule
