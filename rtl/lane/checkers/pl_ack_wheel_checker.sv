// Ack-deadline wheel checker

module pl_ack_wheel_checker
  import pl_pkg::*;
#(
    parameter int unsigned HANDLE_ADDR_W = 14,
    parameter int unsigned BUCKET_W = 10,
    parameter int unsigned VALUE_W = 15,
    parameter int unsigned UNLINK_DEPTH = 4,
    parameter int unsigned UNLINK_COUNT_W = 3
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  off_q,
    input logic [   TIMEOUT_W-1:0]               cfg_ack_timeout,
    input logic [NUM_SESSIONS-1:0]               slot_capture,
    input logic [NUM_SESSIONS-1:0][HANDLE_W-1:0] egr_wheel_start_handle,
    input logic [NUM_SESSIONS-1:0]               egr_wheel_start_cancel,
    input logic                                  unlink_push,
    input logic                                  unlink_pop,
    input logic [ HANDLE_ADDR_W:0]               unlink_in,
    input logic [UNLINK_COUNT_W-1:0]             unlink_count_q,
    input logic [               2:0]             state_q,
    input logic [ HANDLE_ADDR_W:0]               op_timer_q,
    input logic [      BUCKET_W-1:0]             op_bucket_q,
    input logic                                  removing,
    input logic [         VALUE_W:0]             prev_data,
    input logic [ HANDLE_ADDR_W+1:0]             next_data,
    input logic [ HANDLE_ADDR_W:0]               head_data,
    input logic                                  head_valid_link,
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
  localparam logic [2:0] ENGINE_LINK = 3'd2;
  localparam logic [2:0] ENGINE_LOAD = 3'd4;
  localparam logic [2:0] ENGINE_STEP = 3'd5;

  typedef logic [TIMER_W-1:0] timer_t;

  // Shadow of the lists: which timers are linked and in which bucket, the exact due
  // cycle of each start, and whether its answer has arrived
  logic                shadow_linked [TIMERS];
  logic [BUCKET_W-1:0] shadow_bucket [TIMERS];
  logic [        63:0] shadow_due    [TIMERS];
  logic                shadow_live   [TIMERS];
  logic [        63:0] cycle_q;

  timer_t              prev_timer;
  timer_t              next_timer;
  logic                prev_is_timer;
  logic                next_valid;
  timer_t              report_timer;

  assign prev_is_timer = prev_data[VALUE_W];
  assign prev_timer = prev_data[TIMER_W-1:0];
  assign next_valid = next_data[TIMER_W];
  assign next_timer = next_data[TIMER_W-1:0];
  assign report_timer = {wheel_lane_report_cancel, wheel_lane_report_handle[HANDLE_ADDR_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      for (int unsigned i = 0; i < TIMERS; i++) begin
        shadow_linked[i] <= 1'b0;
        shadow_live[i]   <= 1'b0;
      end
    end else begin
      cycle_q <= cycle_q + 1'b1;
      for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
        if (slot_capture[s]) begin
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
      end else begin
        if (removing) begin
          shadow_linked[op_timer_q] <= 1'b0;
        end
        if (state_q == ENGINE_LINK) begin
          shadow_linked[op_timer_q] <= 1'b1;
          shadow_bucket[op_timer_q] <= op_bucket_q;
        end
      end
    end
  end

  // A timer is linked into one bucket at a time
  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      state_q == ENGINE_LINK |-> !shadow_linked[op_timer_q])
  else $error("pl_ack_wheel_checker: timer linked while already in a bucket");

  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      state_q == ENGINE_LINK && head_valid_link |->
      shadow_linked[head_data] && shadow_bucket[head_data] == op_bucket_q)
  else $error("pl_ack_wheel_checker: bucket head is not a timer of that bucket");

  // A removal finds the timer and its neighbours linked in one bucket
  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      removing |-> shadow_linked[op_timer_q])
  else $error("pl_ack_wheel_checker: removal of a timer that is not linked");

  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      removing && !prev_is_timer |-> shadow_bucket[op_timer_q] == prev_data[BUCKET_W-1:0])
  else $error("pl_ack_wheel_checker: head timer points at another bucket");

  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      removing && prev_is_timer |->
      shadow_linked[prev_timer] && shadow_bucket[prev_timer] == shadow_bucket[op_timer_q])
  else $error("pl_ack_wheel_checker: previous link leaves the bucket");

  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      removing && next_valid |->
      shadow_linked[next_timer] && shadow_bucket[next_timer] == shadow_bucket[op_timer_q])
  else $error("pl_ack_wheel_checker: next link leaves the bucket");

  // The walk visits only timers of the bucket it walks
  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      state_q == ENGINE_STEP |-> shadow_linked[op_timer_q] &&
      shadow_bucket[op_timer_q] == walk_bucket)
  else $error("pl_ack_wheel_checker: walk visited a timer outside its bucket");

  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      state_q == ENGINE_LOAD |-> shadow_linked[head_data] && shadow_bucket[head_data] == walk_bucket)
  else $error("pl_ack_wheel_checker: walk loaded a head outside its bucket");

  // Never reported before the due cycle
  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      report_push |-> step_due && cycle_q >= shadow_due[op_timer_q])
  else
    $error(
        "pl_ack_wheel_checker: timer %0d reported in cycle %0d before its due cycle %0d",
        op_timer_q,
        cycle_q,
        shadow_due[op_timer_q]
    );

  // A timer whose answer has arrived is never reported to the lane
  assert property (@(posedge clk) disable iff (!rst_n)
      wheel_lane_report_valid && lane_wheel_report_take |-> shadow_live[report_timer])
  else $error("pl_ack_wheel_checker: report of a timer already answered");

  // A move goes to another bucket
  assert property (@(posedge clk) disable iff (!rst_n || off_q)
      state_q == ENGINE_STEP && step_move |-> !step_due)
  else $error("pl_ack_wheel_checker: due timer moved");

  // Unlinks never overflow their queue
  assert property (@(posedge clk) disable iff (!rst_n)
      unlink_push |-> 32'(unlink_count_q) < UNLINK_DEPTH || unlink_pop)
  else $error("pl_ack_wheel_checker: unlink queue overflow");

endmodule
