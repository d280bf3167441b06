// Memory protection register checker

module pl_mem_status_checker
  import pl_pkg::*;
  import pl_control_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   write_apply,
    input pl_reg_decode_t                         write_decode,
    input logic           [AXIL_DATA_W-1:0]       write_data,
    input logic           [  NUM_LANES-1:0]       lane_reg_inject_done,
    input logic           [  NUM_LANES-1:0]       lane_mem_event_valid,
    input pl_mem_event_t  [  NUM_LANES-1:0]       lane_mem_event,
    input logic           [  NUM_LANES-1:0]       lane_mem_scrub_pass,
    input logic                                   mem_kill_trip_valid,
    input pl_trip_t                               mem_kill_trip,
    input logic                                   mem_kill_held,
    input pl_inject_t                             reg_lane_inject,
    input pl_mem_counts_t [  NUM_LANES-1:0]       mem_count,
    input logic           [  NUM_LANES-1:0][31:0] scrub_passes
);

  localparam int unsigned INJECT_ARMED_BIT = 31;

  logic clear;
  logic bits_write;
  logic [NUM_LANES-1:0] uncorrectable;
  logic tripped_q;
  logic past_valid_q;
  logic [AXIL_DATA_W-1:0] data_past_q;

  assign clear = write_apply && write_decode.select == SEL_MEM_ERROR_CLEAR;
  assign bits_write = write_apply && write_decode.select == SEL_INJECT_BITS;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_uncorrectable
    assign uncorrectable[lane] = lane_mem_event_valid[lane] &&
        lane_mem_event[lane].uncorrectable != '0;
  end

  // Track a trip since the last clear, independently of the record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tripped_q <= 1'b0;
    end else if (mem_kill_trip_valid || clear) begin
      tripped_q <= mem_kill_trip_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // Lane events name a table, and an uncorrectable one names its lowest table
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_event
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_mem_event_valid[lane] |->
        (lane_mem_event[lane].corrected | lane_mem_event[lane].uncorrectable) != '0)
    else $error("pl_mem_status_checker: lane %0d event with no table", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        uncorrectable[lane] |->
        lane_mem_event[lane].uncorrectable[lane_mem_event[lane].table_id] &&
        (lane_mem_event[lane].uncorrectable &
        ((MEM_TABLES'(1) << lane_mem_event[lane].table_id) - 1'b1)) == '0)
    else $error("pl_mem_status_checker: lane %0d event records a table it did not meet", lane);
  end

  // A trip comes only from an open record, once until the next clear
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_kill_trip_valid |-> !mem_kill_held || clear)
  else $error("pl_mem_status_checker: memory trip while the record was held");

  assert property (@(posedge clk) disable iff (!rst_n) mem_kill_trip_valid |-> !tripped_q || clear)
  else $error("pl_mem_status_checker: second memory trip without a clear between");

  assert property (@(posedge clk) disable iff (!rst_n) mem_kill_held == tripped_q)
  else $error("pl_mem_status_checker: record held disagrees with the trips and clears");

  // Every uncorrectable word meeting an open record trips, in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      uncorrectable != '0 && (!mem_kill_held || clear) |-> mem_kill_trip_valid)
  else $error("pl_mem_status_checker: uncorrectable word raised no trip");

  assert property (@(posedge clk) disable iff (!rst_n) mem_kill_trip_valid |-> uncorrectable != '0)
  else $error("pl_mem_status_checker: memory trip without an uncorrectable word");

  // The trip names global, its cause and the word of lane 0 first
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_kill_trip_valid |-> mem_kill_trip.cause == CAUSE_MEMORY_ERROR &&
      mem_kill_trip.scope == SCOPE_W'(SCOPE_GLOBAL))
  else $error("pl_mem_status_checker: memory trip with the wrong cause or scope");

  assert property (@(posedge clk) disable iff (!rst_n)
      mem_kill_trip_valid && uncorrectable[0] |->
      mem_kill_trip.detail == {13'b0, lane_mem_event[0].table_id, 1'b0, 3'b0,
      lane_mem_event[0].index})
  else $error("pl_mem_status_checker: memory trip detail is not lane 0's word");

  assert property (@(posedge clk) disable iff (!rst_n)
      mem_kill_trip_valid && !uncorrectable[0] |->
      mem_kill_trip.detail == {13'b0, lane_mem_event[1].table_id, 1'b1, 3'b0,
      lane_mem_event[1].index})
  else $error("pl_mem_status_checker: memory trip detail is not lane 1's word");

  // Counters never wrap: each moves only by a count of one or a desk write. The previous
  // values are kept in registers here, because the simulator shares one sampled copy
  // between the loop iterations of a $past in a generate loop.
  always_ff @(posedge clk) begin
    data_past_q <= write_data;
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    for (genvar w = 0; w < MEM_COUNT_WORDS; w++) begin : g_count
      logic count_write;
      logic count_write_q;
      logic [31:0] count_past_q;

      assign count_write = write_apply && write_decode.select == SEL_MEM_COUNT &&
          write_decode.index == 5'(lane) && write_decode.word == 4'(w);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_write_q <= 1'b0;
        end else begin
          count_write_q <= count_write;
        end
      end

      always_ff @(posedge clk) begin
        count_past_q <= mem_count[lane][w];
      end

      assert property (@(posedge clk) disable iff (!rst_n)
          past_valid_q && !count_write_q |->
          mem_count[lane][w] == count_past_q || mem_count[lane][w] == count_past_q + 1'b1)
      else $error("pl_mem_status_checker: counter %0d of lane %0d jumped", w, lane);

      assert property (@(posedge clk) disable iff (!rst_n)
          past_valid_q && !count_write_q && count_past_q == '1 |-> mem_count[lane][w] == '1)
      else $error("pl_mem_status_checker: counter %0d of lane %0d wrapped", w, lane);

      assert property (@(posedge clk) disable iff (!rst_n)
          past_valid_q && count_write_q |-> mem_count[lane][w] == data_past_q)
      else $error("pl_mem_status_checker: counter %0d of lane %0d lost a desk write", w, lane);
    end

    // Pass counters step by one at most and only on a pass two cycles before
    logic [ 1:0] pass_seen_q;
    logic [31:0] passes_past_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pass_seen_q <= '0;
      end else begin
        pass_seen_q <= {pass_seen_q[0], lane_mem_scrub_pass[lane]};
      end
    end

    always_ff @(posedge clk) begin
      passes_past_q <= scrub_passes[lane];
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && scrub_passes[lane] != passes_past_q |->
        scrub_passes[lane] == passes_past_q + 1'b1 && pass_seen_q[1])
    else $error("pl_mem_status_checker: scrub pass counter of lane %0d moved without a pass", lane);
  end

  // The injection register arms only on a write, and disarms only on a done or a write
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && !$past(
      reg_lane_inject.armed
  ) && reg_lane_inject.armed |-> $past(
      bits_write && write_data[INJECT_ARMED_BIT] && lane_reg_inject_done == '0
  ))
  else $error("pl_mem_status_checker: injection armed without an arming write");

  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      reg_lane_inject.armed
  ) && !reg_lane_inject.armed |-> $past(
      bits_write || lane_reg_inject_done != '0
  ))
  else $error("pl_mem_status_checker: injection disarmed without a done or a write");

  assert property (@(posedge clk) disable iff (!rst_n)
      lane_reg_inject_done != '0 |=> !reg_lane_inject.armed)
  else $error("pl_mem_status_checker: injection still armed after a done");

  // The lanes see one injection target, so at most one of them is done in a cycle
  assert property (@(posedge clk) disable iff (!rst_n) lane_reg_inject_done != '0 |-> $onehot(
      lane_reg_inject_done
  ))
  else $error("pl_mem_status_checker: injection done from both lanes in one cycle");

endmodule
