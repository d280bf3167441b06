// Event ring checker

module pl_kill_ring_checker
  import pl_pkg::*;
  import pl_control_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         batch_event,
    input logic                         batch_push,
    input logic                         batch_pop,
    input logic                         batch_full,
    input logic                         batch_empty,
    input logic [NUM_EVENT_SOURCES-1:0] batch_valid_in,
    input logic                         record_valid_q,
    input logic                         ram_write,
    input logic                         ring_read,
    input logic [                 31:0] count_q,
    input logic [                 31:0] ring_lost,
    input logic                         ring_overflow
);

  localparam int unsigned TALLY_W = 40;
  localparam logic [TALLY_W-1:0] LOST_MAX = TALLY_W'(32'hFFFF_FFFF);

  logic               dropped;
  logic [TALLY_W-1:0] events_in_q;
  logic [TALLY_W-1:0] records_out_q;
  logic [TALLY_W-1:0] records_lost_q;

  // A cycle's records are lost only on a full queue that nothing leaves
  assign dropped = batch_event && batch_full && !batch_pop;

  // Count events accepted, records written and records lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_in_q    <= '0;
      records_out_q  <= '0;
      records_lost_q <= '0;
    end else begin
      if (batch_event) begin
        events_in_q <= events_in_q + TALLY_W'($countones(batch_valid_in));
      end
      if (ram_write) begin
        records_out_q <= records_out_q + 1'b1;
      end
      if (dropped) begin
        records_lost_q <= records_lost_q + TALLY_W'($countones(batch_valid_in));
      end
    end
  end

  // A cycle's records are queued unless they are lost
  assert property (@(posedge clk) disable iff (!rst_n) batch_push == (batch_event && !dropped))
  else $error("pl_kill_ring_checker: queue push disagrees with the loss rule");

  // Once drained, every event has been written or counted as lost, once
  assert property (@(posedge clk) disable iff (!rst_n)
      batch_empty && !record_valid_q |-> events_in_q == records_out_q + records_lost_q)
  else
    $error(
        "pl_kill_ring_checker: %0d events in, %0d records out, %0d lost",
        events_in_q,
        records_out_q,
        records_lost_q
    );

  assert property (@(posedge clk) disable iff (!rst_n) count_q == records_out_q[31:0])
  else $error("pl_kill_ring_checker: record count disagrees with writes");

  // The lost count saturates, and the overflow flag follows the first loss
  assert property (@(posedge clk) disable iff (!rst_n)
      TALLY_W'(ring_lost) == (records_lost_q > LOST_MAX ? LOST_MAX : records_lost_q))
  else $error("pl_kill_ring_checker: lost count %0d, expected %0d", ring_lost, records_lost_q);

  assert property (@(posedge clk) disable iff (!rst_n) ring_overflow == (records_lost_q != '0))
  else $error("pl_kill_ring_checker: overflow flag disagrees with lost records");

  // Reads and writes share the port, reads first
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_write && ring_read))
  else $error("pl_kill_ring_checker: read and write in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) record_valid_q && !ring_read |-> ram_write)
  else $error("pl_kill_ring_checker: record held with the port free");

endmodule
