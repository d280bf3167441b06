// Exposure unit checker

module pl_exposure_checker
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       init_done_q,
    input logic       lane_exp_valid_s3,
    input pl_exp_op_e lane_exp_op_s3,
    input logic       valid_s7_q,
    input pl_exp_op_e write_op_s7,
    input logic       uncorrectable_s7,
    input logic       lane_exp_commit_s7
);

  // No request before the slot table is cleared
  assert property (@(posedge clk) disable iff (!rst_n) lane_exp_valid_s3 |-> init_done_q)
  else $error("pl_exposure_checker: request during initialization");

  // A slot write needs the next cycle free, and commits unless it met an uncorrectable word
  assert property (@(posedge clk) disable iff (!rst_n) lane_exp_valid_s3 &&
      lane_exp_op_s3 == EXP_WRITE |=> !lane_exp_valid_s3)
  else $error("pl_exposure_checker: request right behind a slot write");

  assert property (@(posedge clk) disable iff (!rst_n) valid_s7_q && write_op_s7 == EXP_WRITE &&
      !uncorrectable_s7 |-> lane_exp_commit_s7)
  else $error("pl_exposure_checker: slot write not committed");

endmodule
