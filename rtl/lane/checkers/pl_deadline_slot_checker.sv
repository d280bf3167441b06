// Missed-deadline lane slot checker

module pl_deadline_slot_checker (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic pick_dropcopy,
    input logic pick_unwind,
    input logic pick_table,
    input logic pick_deadline,
    input logic pick_message,
    input logic wheel_seq_valid
);

  localparam int unsigned REPORT_WAIT_BOUND = 16;

  logic [4:0] report_age_q;

  // One source per cycle, the report included
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pick_dropcopy, pick_unwind, pick_table, pick_deadline, pick_message}
  ))
  else $error("pl_deadline_slot_checker: two sources picked");

  assert property (@(posedge clk) disable iff (!rst_n) pick_deadline |-> wheel_seq_valid)
  else $error("pl_deadline_slot_checker: report taken while none is offered");

  // Once initialized, an offered report gets a slot within the bound
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_age_q <= '0;
    end else if (!init_done || !wheel_seq_valid || pick_deadline) begin
      report_age_q <= '0;
    end else if (report_age_q != '1) begin
      report_age_q <= report_age_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(report_age_q) < REPORT_WAIT_BOUND)
  else $error("pl_deadline_slot_checker: report waited 16 cycles for a lane slot");

endmodule
