// Egress session cover points

module pl_egress_cover #(
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned INDEX_W = $clog2(DEPTH)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               write_valid,
    input logic               write_dead,
    input logic [  DEPTH-1:0] valid,
    input logic [  DEPTH-1:0] dead,
    input logic [  DEPTH-1:0] rsp_pending,
    input logic [  DEPTH-1:0] unwind_pending,
    input logic [INDEX_W-1:0] read_index,
    input logic               killed_queue_full
);

  logic [INDEX_W-1:0] next_index;

  assign next_index = read_index + 1'b1;

  // Closed-scope writes
  cover_dead_at_write: cover property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_dead);
  cover_dead_at_write_full: cover property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_dead && $countones(valid) == DEPTH - 1);

  // Dead entries ahead of a live one
  cover_dead_head_holds_start: cover property (@(posedge clk) disable iff (!rst_n)
      valid[read_index] && dead[read_index] && valid[next_index] && !dead[next_index]);
  cover_dead_head_waits_unwind: cover property (@(posedge clk) disable iff (!rst_n)
      valid[read_index] && dead[read_index] && !rsp_pending[read_index]
      && unwind_pending[read_index]);
  cover_killed_queue_full: cover property (@(posedge clk) disable iff (!rst_n)
      killed_queue_full && rsp_pending != '0);

endmodule
