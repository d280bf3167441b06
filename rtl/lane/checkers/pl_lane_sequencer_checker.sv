// Lane sequencer checker

module pl_lane_sequencer_checker
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       init_done,
    input logic                                       dc_seq_valid_s0,
    input logic                                       pick_dropcopy,
    input logic                                       pick_unwind,
    input logic                                       pick_table,
    input logic                                       pick_walk,
    input logic                                       pick_message,
    input logic                                       bubble_q,
    input logic                                       seq_lane_valid_s0,
    input pl_lane_op_t                                seq_lane_op_s0,
    input logic        [HANDLE_GAP-2:0]               lane_seq_busy_valid,
    input logic        [HANDLE_GAP-2:0][HANDLE_W-1:0] lane_seq_busy_handle,
    input logic        [           2:0]               dc_seq_ahead_valid,
    input logic        [           2:0][HANDLE_W-1:0] dc_seq_ahead_handle,
    input logic                                       table_seq_valid,
    input pl_table_cmd_t                              table_seq_command,
    input logic        [HANDLE_GAP-2:0]               new_order_q,
    input logic        [           3:0]               table_wait_q,
    input logic        [NUM_SESSIONS-1:0]             arb_lane_valid,
    input logic                                       unwind_seq_valid
);

  localparam int unsigned TABLE_WAIT_BOUND = 16;

  logic spaced;
  logic ahead_clear;
  logic [4:0] table_age_q;

  // One source per cycle, and a record is never held back
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pick_dropcopy, pick_unwind, pick_table, pick_walk, pick_message}
  ))
  else $error("pl_lane_sequencer_checker: two sources picked");

  assert property (@(posedge clk) disable iff (!rst_n) dc_seq_valid_s0 |-> pick_dropcopy)
  else $error("pl_lane_sequencer_checker: drop-copy record delayed");

  assert property (@(posedge clk) disable iff (!rst_n) bubble_q |-> !pick_dropcopy)
  else $error("pl_lane_sequencer_checker: record in the cycle after a slot write");

  // Walk reads come behind every waiting unwind, and never twice running while messages wait
  assert property (@(posedge clk) disable iff (!rst_n) pick_walk |-> !unwind_seq_valid)
  else $error("pl_lane_sequencer_checker: walk read ahead of a waiting unwind");

  assert property (@(posedge clk) disable iff (!rst_n)
      pick_walk && (|arb_lane_valid) |-> !$past(pick_walk))
  else $error("pl_lane_sequencer_checker: walk reads in adjacent cycles while messages wait");

  // Same-handle operations other than records keep their distance
  always_comb begin
    spaced = 1'b1;
    ahead_clear = 1'b1;
    for (int unsigned i = 0; i < HANDLE_GAP - 1; i++) begin
      if (lane_seq_busy_valid[i] && lane_seq_busy_handle[i] == seq_lane_op_s0.handle) begin
        spaced = 1'b0;
      end
    end
    for (int unsigned i = 0; i < 3; i++) begin
      if (dc_seq_ahead_valid[i] && dc_seq_ahead_handle[i] == seq_lane_op_s0.handle) begin
        ahead_clear = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) seq_lane_valid_s0 &&
      seq_lane_op_s0.uses_handle && seq_lane_op_s0.source != SRC_DROPCOPY |-> spaced && ahead_clear)
  else $error("pl_lane_sequencer_checker: operation on a handle still in flight");

  // A record finds its handle only in a record four stages ahead
  logic near_clear;

  always_comb begin
    near_clear = 1'b1;
    for (int unsigned i = 0; i < HANDLE_GAP - 2; i++) begin
      if (lane_seq_busy_valid[i] && lane_seq_busy_handle[i] == seq_lane_op_s0.handle) begin
        near_clear = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) pick_dropcopy |-> near_clear &&
      (spaced || $past(
      pick_dropcopy, HANDLE_GAP - 1
  )))
  else $error("pl_lane_sequencer_checker: record too close behind another operation");

  // Order commands stay out of the gap behind a new order, and hold new orders back
  logic order_command;

  assign order_command = table_seq_valid && table_seq_command.table_id == TABLE_ORDER &&
      !table_seq_command.error;

  assert property (@(posedge clk) disable iff (!rst_n)
      pick_table && seq_lane_op_s0.uses_handle |-> new_order_q == '0)
  else $error("pl_lane_sequencer_checker: order command behind an unallocated new order");

  // Track drop-copy records close to the waiting command's order
  logic [HANDLE_GAP-2:0]               record_q;
  logic [HANDLE_GAP-2:0][HANDLE_W-1:0] record_handle_q;
  logic                                record_close;
  logic [3:0]                          settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else begin
      record_q <= {record_q[HANDLE_GAP-3:0], pick_dropcopy};
    end
  end

  always_ff @(posedge clk) begin
    record_handle_q <= {record_handle_q[HANDLE_GAP-3:0], seq_lane_op_s0.handle};
  end

  always_comb begin
    record_close = 1'b0;
    for (int unsigned i = 0; i < HANDLE_GAP - 1; i++) begin
      if (record_q[i] && record_handle_q[i] == table_seq_command.index) begin
        record_close = 1'b1;
      end
    end
    for (int unsigned i = 0; i < 3; i++) begin
      if (dc_seq_ahead_valid[i] && dc_seq_ahead_handle[i] == table_seq_command.index) begin
        record_close = 1'b1;
      end
    end
    record_close &= order_command;
  end

  // While an order command waits, new orders wait too unless a record on its order is close
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && order_command && !record_close && pick_message |->
      seq_lane_op_s0.payload.msg.mtype != MSG_NEW)
  else $error("pl_lane_sequencer_checker: new order taken while an order command waits");

  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && order_command && pick_message && seq_lane_op_s0.uses_handle |->
      seq_lane_op_s0.handle != table_seq_command.index)
  else $error("pl_lane_sequencer_checker: message on the handle of a waiting order command");

  // Once initialized, a table command gets a slot within 16 cycles of its arrival, or of the
  // last drop-copy record close to its order. An order command may first wait up to 4 cycles
  // for new orders ahead to be allocated, which ends before it turns urgent at 8 and so
  // leaves the bound as it was.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_age_q <= '0;
    end else if (!init_done || !table_seq_valid || pick_table || record_close) begin
      table_age_q <= '0;
    end else if (table_age_q != '1) begin
      table_age_q <= table_age_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(table_age_q) < TABLE_WAIT_BOUND)
  else $error("pl_lane_sequencer_checker: table command waited 16 cycles");

  // An urgent order command with no close record is selected within 8 cycles, not counting
  // cycles taken by records on other orders. New orders are held, so the gap clears within 4
  // cycles, and an unwind, walk read or missed-deadline report on its handle taken in the last
  // of them keeps the handle busy for 4 more.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!init_done || !order_command || pick_table || record_close ||
                 table_wait_q != 4'd8) begin
      settle_q <= '0;
    end else if (!pick_dropcopy && settle_q != '1) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) settle_q <= 4'd8)
  else $error("pl_lane_sequencer_checker: urgent order command waited 9 cycles after its records");

endmodule
