// Self-match cover points

module pl_smp_cover
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter int unsigned SMP_LEVELS = NUM_SMP_LEVELS
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              read_s1,
    input logic           [    SYMBOL_W-1:0] symbol_s1,
    input logic           [             7:2] valid,
    input logic           [    SYMBOL_W-1:0] symbol_s2,
    input logic           [    SYMBOL_W-1:0] symbol_s3,
    input logic           [    SYMBOL_W-1:0] symbol_s4,
    input logic           [    SYMBOL_W-1:0] symbol_s5,
    input logic           [    SYMBOL_W-1:0] symbol_s6,
    input logic           [    SYMBOL_W-1:0] symbol_s7,
    input logic                              write_s7,
    input pl_smp_update_t                    update_s7,
    input logic                              insert_found_s7,
    input logic           [  SMP_LEVELS-1:0] closed_s7,
    input logic                              full_after_s7,
    input logic                              check_s6,
    input logic                              ahead_apply_s6,
    input logic                              cross_s6,
    input logic                              depth_s6,
    input logic                              change_s7,
    input logic                              view_counts_s7,
    input logic           [TABLE_DATA_W-1:0] view_s7
);

  logic removal_s7;

  assign removal_s7 = update_s7.remove_price || update_s7.remove_new_price;

  // Ladder change reaching a later operation on its symbol, by distance in lane operations
  cover_forward_distance_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_s7 && valid[6] && symbol_s6 == symbol_s7);
  cover_forward_distance_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_s7 && valid[5] && symbol_s5 == symbol_s7);
  cover_forward_distance_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_s7 && valid[4] && symbol_s4 == symbol_s7);
  cover_forward_distance_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_s7 && valid[3] && symbol_s3 == symbol_s7);
  cover_forward_distance_5 :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_s7 && valid[2] && symbol_s2 == symbol_s7);
  cover_forward_distance_6 :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_s7 && read_s1 && symbol_s1 == symbol_s7);

  // Check resolved against the operation ahead
  cover_ahead_insert :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_s6 && ahead_apply_s6 && update_s7.insert);
  cover_ahead_removal :
  cover property (@(posedge clk) disable iff (!rst_n) check_s6 && ahead_apply_s6 && removal_s7);

  // Ladder changes
  cover_side_full :
  cover property (@(posedge clk) disable iff (!rst_n) write_s7 && full_after_s7);
  cover_insert_new_level :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_s7 && update_s7.insert && !insert_found_s7);
  cover_insert_existing_level :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_s7 && update_s7.insert && insert_found_s7);
  cover_removal_closes_one :
  cover property (@(posedge clk) disable iff (!rst_n) write_s7 && removal_s7 && $countones(
      closed_s7
  ) == 1);
  cover_removal_closes_two :
  cover property (@(posedge clk) disable iff (!rst_n) write_s7 && removal_s7 && $countones(
      closed_s7
  ) == 2);

  // Answers of the check, SELF_MATCH ranking above SELF_MATCH_DEPTH
  cover_self_match :
  cover property (@(posedge clk) disable iff (!rst_n) cross_s6);
  cover_self_match_depth :
  cover property (@(posedge clk) disable iff (!rst_n) depth_s6 && !cross_s6);

  // Counts read back from a ladder that holds a level
  cover_readback_counts :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid[7] && !change_s7 && view_counts_s7 && view_s7 != '0);

endmodule
