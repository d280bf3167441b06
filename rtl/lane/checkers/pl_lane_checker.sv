// Two-lane interface checker

module pl_lane_checker
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               init_done,
    input logic             [NUM_SESSIONS-1:0]                arb_lane_valid,
    input logic             [NUM_SESSIONS-1:0]                lane_arb_pop,
    input logic             [   NUM_LANES-1:0]                lane_arb_credit_valid,
    input logic             [   NUM_LANES-1:0][SESSION_W-1:0] lane_arb_credit_session,
    input logic                                               dropcopy_tready,
    input logic                                               refprice_tready,
    input logic             [   NUM_LANES-1:0]                lane_egr_valid,
    input pl_egress_entry_t [   NUM_LANES-1:0]                lane_egr_entry,
    input logic             [   NUM_LANES-1:0]                lane_rsp_valid,
    input pl_rsp_req_t      [   NUM_LANES-1:0]                lane_rsp,
    input logic                                               reg_lane_req_valid,
    input logic                                               lane_reg_req_ready,
    input logic                                               lane_reg_rsp_valid,
    input logic             [   NUM_LANES-1:0]                core_reg_rsp_valid,
    input logic             [NUM_SESSIONS-1:0]                lane_arb_gate_request,
    input logic             [NUM_SESSIONS-1:0]                arb_lane_gate_grant,
    input logic             [   NUM_LANES-1:0]                core_walk_done,
    input logic             [   NUM_LANES-1:0]                seq_lane_valid_s0,
    input pl_lane_op_t      [   NUM_LANES-1:0]                seq_lane_op_s0,
    input logic             [   NUM_LANES-1:0]                lane_stats_operation,
    input logic                                               lane_stats_paired,
    input logic             [     EPOCH_W-1:0]                epoch
);

  localparam int unsigned OUTSTANDING_W = 4;
  localparam int unsigned LANE_CAPACITY = 9;

  logic [OUTSTANDING_W-1:0] table_outstanding_q;

  // Streams stay closed until the tables are cleared
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !dropcopy_tready &&
      !refprice_tready)
  else $error("pl_lane_checker: stream ready before init_done");

  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("pl_lane_checker: init_done fell");

  // Nothing enters a lane before the tables are cleared
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> seq_lane_valid_s0 == '0)
  else $error("pl_lane_checker: operation selected before init_done");

  // Admission queue pops: one per lane at most, only from a queue with a head
  assert property (@(posedge clk) disable iff (!rst_n) $countones(lane_arb_pop) <= NUM_LANES)
  else $error("pl_lane_checker: more admission queues popped than lanes");

  assert property (@(posedge clk) disable iff (!rst_n) (lane_arb_pop & ~arb_lane_valid) == '0)
  else $error("pl_lane_checker: pop of an empty admission queue");

  // One decision per message in each lane: an egress write or a reject, never both
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n) !(lane_egr_valid[l] && lane_rsp_valid[l]))
    else $error("pl_lane_checker: lane %0d wrote egress and a reject", l);

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_arb_credit_valid[l] == lane_rsp_valid[l])
    else $error("pl_lane_checker: lane %0d credit return differs from the reject", l);
  end

  // The two lanes of a cycle write different session FIFOs and response FIFOs
  assert property (@(posedge clk) disable iff (!rst_n) &lane_egr_valid |->
      lane_egr_entry[0].msg.session != lane_egr_entry[1].msg.session)
  else $error("pl_lane_checker: both lanes wrote one session FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) &lane_rsp_valid |->
      lane_rsp[0].port != lane_rsp[1].port)
  else $error("pl_lane_checker: both lanes wrote one response FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) &lane_arb_credit_valid |->
      lane_arb_credit_session[0] != lane_arb_credit_session[1])
  else $error("pl_lane_checker: both lanes returned credit to one session");

  // Every table command taken gets exactly one response, from one lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_outstanding_q <= '0;
    end else begin
      table_outstanding_q <= table_outstanding_q +
          OUTSTANDING_W'(reg_lane_req_valid && lane_reg_req_ready) -
          OUTSTANDING_W'(lane_reg_rsp_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(core_reg_rsp_valid))
  else $error("pl_lane_checker: both lanes answered a table command in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) lane_reg_rsp_valid |->
      table_outstanding_q != '0)
  else $error("pl_lane_checker: table response without a command");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(table_outstanding_q) <= LANE_CAPACITY)
  else $error("pl_lane_checker: table commands lost in the lane");

  // One walk read completes per cycle, and one gate credit is asked and granted
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(core_walk_done))
  else $error("pl_lane_checker: walk reads of both lanes completed in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_arb_gate_request))
  else $error("pl_lane_checker: gate credit asked for two sessions");

  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_lane_gate_grant & ~lane_arb_gate_request) == '0)
  else $error("pl_lane_checker: gate credit granted without a request");

  // Lane statistics follow the selections a cycle later, leaving out scrub reads
  logic [NUM_LANES-1:0] counted;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_counted
    assign counted[l] = seq_lane_valid_s0[l] && seq_lane_op_s0[l].source != SRC_SCRUB;
  end

  assert property (@(posedge clk) disable iff (!rst_n) lane_stats_operation == $past(
      counted
  ) && lane_stats_paired == &lane_stats_operation)
  else $error("pl_lane_checker: lane statistics differ from the selections");

  // The epoch moves only from its reset value, by its one write
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(epoch) |-> $past(epoch) == '0)
  else $error("pl_lane_checker: epoch changed after it was written");

endmodule
