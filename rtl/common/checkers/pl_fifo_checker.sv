// FIFO checker

module pl_fifo_checker #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               empty,
    input logic               full,
    input logic [COUNT_W-1:0] count
);

  logic               push_taken;
  logic               pop_taken;
  logic [COUNT_W-1:0] count_expected;

  assign push_taken = push && (!full || pop);
  assign pop_taken = pop && !empty;
  assign count_expected = count + COUNT_W'(push_taken) - COUNT_W'(pop_taken);

  // Requests
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop)
  else $error("pl_fifo_checker: push while full without pop");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("pl_fifo_checker: pop while empty");

  // Occupancy
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(count_expected))
  else $error("pl_fifo_checker: count does not follow push and pop");

  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("pl_fifo_checker: count above depth");

  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0))
  else $error("pl_fifo_checker: empty flag disagrees with count");

  assert property (@(posedge clk) disable iff (!rst_n) full == (count == COUNT_W'(DEPTH)))
  else $error("pl_fifo_checker: full flag disagrees with count");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}))
  else $error("pl_fifo_checker: push or pop unknown");

endmodule
