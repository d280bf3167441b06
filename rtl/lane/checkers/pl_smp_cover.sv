// Self-match cover points

module pl_smp_cover
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned SMP_LEVELS = NUM_SMP_LEVELS
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic           [NUM_LANES-1:0]                   read_s1,
    input logic           [NUM_LANES-1:0][             7:2] valid,
    input logic           [NUM_LANES-1:0][    SYMBOL_W-1:0] symbol_s2,
    input logic           [NUM_LANES-1:0][    SYMBOL_W-1:0] symbol_s3,
    input logic           [NUM_LANES-1:0][    SYMBOL_W-1:0] symbol_s4,
    input logic           [NUM_LANES-1:0][    SYMBOL_W-1:0] symbol_s5,
    input logic           [NUM_LANES-1:0][    SYMBOL_W-1:0] symbol_s6,
    input logic           [NUM_LANES-1:0][    SYMBOL_W-1:0] symbol_s7,
    input logic           [NUM_LANES-1:0]                   write_s7,
    input pl_smp_update_t [NUM_LANES-1:0]                   update_s7,
    input logic           [NUM_LANES-1:0]                   insert_found_s7,
    input logic           [NUM_LANES-1:0][  SMP_LEVELS-1:0] closed_s7,
    input logic           [NUM_LANES-1:0]                   full_after_s7,
    input logic           [NUM_LANES-1:0]                   check_s6,
    input logic           [NUM_LANES-1:0][   NUM_LANES-1:0] same_s7_s6,
    input logic           [NUM_LANES-1:0]                   cross_s6,
    input logic           [NUM_LANES-1:0]                   depth_s6,
    input logic           [NUM_LANES-1:0]                   view_counts_s7,
    input logic           [NUM_LANES-1:0][TABLE_DATA_W-1:0] view_s7
);

  // Same-symbol reach of a commit, [reader][writer] by distance in cycles
  logic [NUM_LANES-1:0][NUM_LANES-1:0][6:1] reach;
  logic [6:1] same_lane;
  logic [6:1] cross_lane;
  logic [NUM_LANES-1:0] ahead_insert_s6;
  logic [NUM_LANES-1:0] ahead_removal_s6;
  logic [NUM_LANES-1:0] ahead_other_lane_s6;
  logic [NUM_LANES-1:0] write_s8_q;
  logic [NUM_LANES-1:0][SYMBOL_W-1:0] symbol_s8_q;

  // Keep each write a cycle longer, because a symbol reaches the unit only in S2. A
  // change that met a read in S1 is counted a cycle later, when the reader is in S2.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s8_q <= '0;
    end else begin
      write_s8_q <= write_s7;
    end
  end

  for (genvar writer = 0; writer < NUM_LANES; writer++) begin : g_written
    always_ff @(posedge clk) begin
      if (write_s7[writer]) begin
        symbol_s8_q[writer] <= symbol_s7[writer];
      end
    end
  end

  for (genvar reader = 0; reader < NUM_LANES; reader++) begin : g_reader
    for (genvar writer = 0; writer < NUM_LANES; writer++) begin : g_writer
      assign reach[reader][writer][1] = write_s7[writer] && valid[reader][6] &&
          symbol_s6[reader] == symbol_s7[writer];
      assign reach[reader][writer][2] = write_s7[writer] && valid[reader][5] &&
          symbol_s5[reader] == symbol_s7[writer];
      assign reach[reader][writer][3] = write_s7[writer] && valid[reader][4] &&
          symbol_s4[reader] == symbol_s7[writer];
      assign reach[reader][writer][4] = write_s7[writer] && valid[reader][3] &&
          symbol_s3[reader] == symbol_s7[writer];
      assign reach[reader][writer][5] = write_s7[writer] && valid[reader][2] &&
          symbol_s2[reader] == symbol_s7[writer];
      assign reach[reader][writer][6] = write_s8_q[writer] && valid[reader][2] &&
          symbol_s2[reader] == symbol_s8_q[writer];
    end

    // Check resolved against the operation one ahead, from either lane
    always_comb begin
      ahead_insert_s6[reader]  = 1'b0;
      ahead_removal_s6[reader] = 1'b0;
      for (int unsigned writer = 0; writer < NUM_LANES; writer++) begin
        if (write_s7[writer] && same_s7_s6[reader][writer]) begin
          ahead_insert_s6[reader] = update_s7[writer].insert;
          ahead_removal_s6[reader] = update_s7[writer].remove_price ||
              update_s7[writer].remove_new_price;
        end
      end
    end

    assign ahead_other_lane_s6[reader] = write_s7[NUM_LANES-1-reader] &&
        same_s7_s6[reader][NUM_LANES-1-reader];
  end

  always_comb begin
    same_lane  = '0;
    cross_lane = '0;
    for (int unsigned reader = 0; reader < NUM_LANES; reader++) begin
      for (int unsigned writer = 0; writer < NUM_LANES; writer++) begin
        if (reader == writer) begin
          same_lane = same_lane | reach[reader][writer];
        end else begin
          cross_lane = cross_lane | reach[reader][writer];
        end
      end
    end
  end

  // Ladder change reaching a later operation on its symbol in the same lane
  cover_forward_distance_1 :
  cover property (@(posedge clk) disable iff (!rst_n) same_lane[1]);
  cover_forward_distance_2 :
  cover property (@(posedge clk) disable iff (!rst_n) same_lane[2]);
  cover_forward_distance_3 :
  cover property (@(posedge clk) disable iff (!rst_n) same_lane[3]);
  cover_forward_distance_4 :
  cover property (@(posedge clk) disable iff (!rst_n) same_lane[4]);
  cover_forward_distance_5 :
  cover property (@(posedge clk) disable iff (!rst_n) same_lane[5]);
  cover_forward_distance_6 :
  cover property (@(posedge clk) disable iff (!rst_n) same_lane[6]);

  // The same from the other lane
  cover_cross_lane_distance_1 :
  cover property (@(posedge clk) disable iff (!rst_n) cross_lane[1]);
  cover_cross_lane_distance_2 :
  cover property (@(posedge clk) disable iff (!rst_n) cross_lane[2]);
  cover_cross_lane_distance_3 :
  cover property (@(posedge clk) disable iff (!rst_n) cross_lane[3]);
  cover_cross_lane_distance_4 :
  cover property (@(posedge clk) disable iff (!rst_n) cross_lane[4]);
  cover_cross_lane_distance_5 :
  cover property (@(posedge clk) disable iff (!rst_n) cross_lane[5]);
  cover_cross_lane_distance_6 :
  cover property (@(posedge clk) disable iff (!rst_n) cross_lane[6]);

  // Both lanes on the banks in one cycle
  cover_two_reads :
  cover property (@(posedge clk) disable iff (!rst_n) &read_s1);
  cover_two_writes :
  cover property (@(posedge clk) disable iff (!rst_n) &write_s7);

  // Check resolved against the operation one ahead
  cover_ahead_insert :
  cover property (@(posedge clk) disable iff (!rst_n) |(check_s6 & ahead_insert_s6));
  cover_ahead_removal :
  cover property (@(posedge clk) disable iff (!rst_n) |(check_s6 & ahead_removal_s6));
  cover_ahead_other_lane_insert :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(check_s6 & ahead_other_lane_s6 & ahead_insert_s6));
  cover_ahead_other_lane_removal :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(check_s6 & ahead_other_lane_s6 & ahead_removal_s6));

  // Ladder changes
  cover_side_full :
  cover property (@(posedge clk) disable iff (!rst_n) |(write_s7 & full_after_s7));
  cover_insert_new_level :
  cover property (@(posedge clk) disable iff (!rst_n)
      (write_s7[0] && update_s7[0].insert && !insert_found_s7[0]) ||
      (write_s7[1] && update_s7[1].insert && !insert_found_s7[1]));
  cover_insert_existing_level :
  cover property (@(posedge clk) disable iff (!rst_n)
      (write_s7[0] && update_s7[0].insert && insert_found_s7[0]) ||
      (write_s7[1] && update_s7[1].insert && insert_found_s7[1]));
  cover_removal_closes_one :
  cover property (@(posedge clk) disable iff (!rst_n) (write_s7[0] && $countones(
      closed_s7[0]
  ) == 1) || (write_s7[1] && $countones(
      closed_s7[1]
  ) == 1));
  cover_removal_closes_two :
  cover property (@(posedge clk) disable iff (!rst_n) (write_s7[0] && $countones(
      closed_s7[0]
  ) == 2) || (write_s7[1] && $countones(
      closed_s7[1]
  ) == 2));

  // Answers of the check, SELF_MATCH ranking above SELF_MATCH_DEPTH
  cover_self_match :
  cover property (@(posedge clk) disable iff (!rst_n) |cross_s6);
  cover_self_match_depth :
  cover property (@(posedge clk) disable iff (!rst_n) |(depth_s6 & ~cross_s6));

  // Counts read back from a ladder that holds a level
  cover_readback_counts :
  cover property (@(posedge clk) disable iff (!rst_n)
      (valid[0][7] && !write_s7[0] && view_counts_s7[0] && view_s7[0] != '0) ||
      (valid[1][7] && !write_s7[1] && view_counts_s7[1] && view_s7[1] != '0));

endmodule
