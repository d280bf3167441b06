// Event ring checker

module pl_kill_ring_checker
  import pl_pkg::*;
  import pl_control_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         batch_push,
    input logic                         batch_pop,
    input logic                         batch_full,
    input logic                         batch_empty,
    input logic [NUM_EVENT_SOURCES-1:0] batch_valid_in,
    input logic                         record_valid_q,
    input logic                         ram_write,
    input logic                         ring_read,
    input logic [                 31:0] count_q
);

  localparam int unsigned TALLY_W = 40;

  logic [TALLY_W-1:0] events_in_q;
  logic [TALLY_W-1:0] records_out_q;

  // Count events accepted and records written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_in_q   <= '0;
      records_out_q <= '0;
    end else begin
      if (batch_push) begin
        events_in_q <= events_in_q + TALLY_W'($countones(batch_valid_in));
      end
      if (ram_write) begin
        records_out_q <= records_out_q + 1'b1;
      end
    end
  end

  // Never lose a record
  assert property (@(posedge clk) disable iff (!rst_n) batch_push |-> !batch_full || batch_pop)
  else $error("pl_kill_ring_checker: event batch dropped on a full queue");

  // Once drained, every event has been written exactly once
  assert property (@(posedge clk) disable iff (!rst_n)
      batch_empty && !record_valid_q |-> events_in_q == records_out_q)
  else $error("pl_kill_ring_checker: %0d events in, %0d records out", events_in_q, records_out_q);

  assert property (@(posedge clk) disable iff (!rst_n) count_q == records_out_q[31:0])
  else $error("pl_kill_ring_checker: record count disagrees with writes");

  // Reads and writes share the port, reads first
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_write && ring_read))
  else $error("pl_kill_ring_checker: read and write in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) record_valid_q && !ring_read |-> ram_write)
  else $error("pl_kill_ring_checker: record held with the port free");

endmodule
