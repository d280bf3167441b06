// Lane interface checker

module pl_lane_checker
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               init_done,
    input logic            [NUM_SESSIONS-1:0] arb_lane_valid,
    input logic            [NUM_SESSIONS-1:0] lane_arb_pop,
    input logic                               lane_arb_credit_valid,
    input logic                               dropcopy_tready,
    input logic                               refprice_tready,
    input logic                               lane_egr_valid,
    input logic                               lane_rsp_valid,
    input logic                               reg_lane_req_valid,
    input logic                               lane_reg_req_ready,
    input logic                               lane_reg_rsp_valid,
    input logic            [     EPOCH_W-1:0] epoch,
    input logic                               valid_s7,
    input logic                               commit_s7_q,
    input logic                               allocate_s7_q,
    input logic            [    HANDLE_W-1:0] allocated_handle_s7,
    input logic                               valid_s6,
    input pl_lane_op_t                        op_s6,
    input logic                               decide_trip_s6,
    input logic                               decide_commit_s6,
    input pl_smp_update_t                     smp_update_s6,
    input logic                               entry_write_s7,
    input pl_order_entry_t                    entry_final_s7
);

  localparam int unsigned OUTSTANDING_W = 4;
  localparam int unsigned LANE_CAPACITY = 9;
  localparam int unsigned REUSE_DEPTH = 8;

  logic [OUTSTANDING_W-1:0] table_outstanding_q;

  // Streams stay closed until the tables are cleared
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !dropcopy_tready &&
      !refprice_tready)
  else $error("pl_lane_checker: stream ready before init_done");

  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("pl_lane_checker: init_done fell");

  // Commit and allocation flags only ride on an operation in the stage
  assert property (@(posedge clk) disable iff (!rst_n) commit_s7_q |-> valid_s7)
  else $error("pl_lane_checker: commit with no operation in the commit stage");

  assert property (@(posedge clk) disable iff (!rst_n) allocate_s7_q |-> commit_s7_q)
  else $error("pl_lane_checker: handle allocated without a commit");

  // Admission queue pops: one per cycle, only from a queue with a head
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_arb_pop))
  else $error("pl_lane_checker: more than one admission queue popped");

  assert property (@(posedge clk) disable iff (!rst_n) (lane_arb_pop & ~arb_lane_valid) == '0)
  else $error("pl_lane_checker: pop of an empty admission queue");

  // One decision per message: an egress write or a reject, never both
  assert property (@(posedge clk) disable iff (!rst_n) !(lane_egr_valid && lane_rsp_valid))
  else $error("pl_lane_checker: one operation wrote egress and a reject");

  assert property (@(posedge clk) disable iff (!rst_n) lane_arb_credit_valid == lane_rsp_valid)
  else $error("pl_lane_checker: credit return differs from the reject");

  // Every table command taken gets exactly one response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_outstanding_q <= '0;
    end else begin
      table_outstanding_q <= table_outstanding_q +
          OUTSTANDING_W'(reg_lane_req_valid && lane_reg_req_ready) -
          OUTSTANDING_W'(lane_reg_rsp_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) lane_reg_rsp_valid |->
      table_outstanding_q != '0)
  else $error("pl_lane_checker: table response without a command");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(table_outstanding_q) <= LANE_CAPACITY)
  else $error("pl_lane_checker: table commands lost in the lane");

  // A finished or free entry holds no tracked price, and a live one never tracks one price twice
  assert property (@(posedge clk) disable iff (!rst_n) entry_write_s7 &&
      entry_final_s7.state != ORDER_LIVE |->
      !entry_final_s7.price_tracked && !entry_final_s7.new_price_tracked)
  else $error("pl_lane_checker: finished or free entry written with a tracked price");

  assert property (@(posedge clk) disable iff (!rst_n) entry_write_s7 &&
      entry_final_s7.price_tracked && entry_final_s7.new_price_tracked |->
      entry_final_s7.price != entry_final_s7.new_price)
  else $error("pl_lane_checker: entry tracks one price twice");

  // A committed ladder update inserts or removes, and removes two distinct prices
  assert property (@(posedge clk) disable iff (!rst_n) decide_commit_s6 && smp_update_s6.insert |->
      !smp_update_s6.remove_price && !smp_update_s6.remove_new_price)
  else $error("pl_lane_checker: ladder update inserts and removes together");

  assert property (@(posedge clk) disable iff (!rst_n) decide_commit_s6 &&
      smp_update_s6.remove_price && smp_update_s6.remove_new_price |->
      smp_update_s6.price != smp_update_s6.new_price)
  else $error("pl_lane_checker: ladder update removes one price twice");

  // Handles taken by the last decisions
  logic [REUSE_DEPTH-2:0]               reuse_valid_q;
  logic [REUSE_DEPTH-2:0][HANDLE_W-1:0] reuse_handle_q;
  logic                                 report_reused_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reuse_valid_q <= '0;
    end else begin
      reuse_valid_q <= {reuse_valid_q[REUSE_DEPTH-3:0], allocate_s7_q};
    end
  end

  always_ff @(posedge clk) begin
    reuse_handle_q <= {reuse_handle_q[REUSE_DEPTH-3:0], allocated_handle_s7};
  end

  always_comb begin
    report_reused_s6 = allocate_s7_q && allocated_handle_s7 == op_s6.handle;
    for (int unsigned i = 0; i < REUSE_DEPTH - 1; i++) begin
      report_reused_s6 |= reuse_valid_q[i] && reuse_handle_q[i] == op_s6.handle;
    end
  end

  // A report decided within 8 cycles of a new order taking its handle belongs to the order
  // before, and must be discarded. A report is decided at most 8 cycles after the record that
  // freed its handle, and the new order's own report at least 16 cycles after its decision.
  assert property (@(posedge clk) disable iff (!rst_n) valid_s6 && op_s6.source == SRC_DEADLINE &&
      report_reused_s6 |-> !decide_trip_s6)
  else $error("pl_lane_checker: missed-deadline report tripped on a handle a new order just took");

  // The epoch moves only from its reset value, by its one write
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(epoch) |-> $past(epoch) == '0)
  else $error("pl_lane_checker: epoch changed after it was written");

endmodule
